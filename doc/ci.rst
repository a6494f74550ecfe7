Continuous integration
======================

``.ci/run`` checks the whole project on one machine. It installs the Debian and Python packages
the checks use (rumur, ffmpeg, NumPy), gives the checks an empty home folder, and then runs the
CI steps side by side. Every step is one make target with a log of its own in ``build/ci/``. As a
step ends, the script prints its result and wall time, and the last lines of its log if it
failed. The run ends with a line of the form ``N passed, N failed`` and exits non-zero if any
step failed or none ran.

Steps
-----

The run is sized by the machine. Its budget is one heavy process per core and per 2 GB of
available memory, because a top-level simulation or a compile of the coverage build can hold 1 to
2.5 GB. The steps start longest first, at most ``CI_SLOTS`` at a time (half of the budget
rounded down, at least one and at most five). The coverage and mutant steps run ``CI_JOBS`` jobs
each (a quarter of the budget), and the top-level and acceptance sets run ``CI_TOP_JOBS`` plans at
a time (also a quarter of the budget), each at least one. Each of the three variables can be set to
override its figure. A step that the kernel ended for lack of memory (status 137) says so in its
``FAILED`` line.

================== ==================================================================================
step               what it runs
================== ==================================================================================
``coverage``       every unit testbench and the top-level quick set in the coverage build, with the
                   90 % goals and the cover points of ``doc/coverage.rst``
``mutants``        the one-line faults of ``dv/mutants/mutants.tsv`` against their unit tests
``test-top``       the top-level quick set in the simulator
``test-accept``    the acceptance quick set (``doc/accept.rst``)
``lint``           both linters on every shipped file list
``test-<unit>``    each unit test target, the model self-check and the checker tests
``elab``           the synthesis reader's check for latches, loops and bad nets
``formal``         the proofs of ``doc/formal.rst`` and their simulation versions
================== ==================================================================================

Every step writes to a build folder of its own, so no two steps share a file, with one
exception. The run sets ``SIM_CACHE`` to ``build/sim_cache``, where the simulator keeps every
testbench it compiles, so later runs with the same sources and options start from that image.
The simulator keeps no image of a run from a random two-state start, and every top-level and
acceptance run starts that way, so each of them still compiles its testbench (about 20 s of CPU).
The cache serves the unit runs without a random start, whose compile takes 1 to 2 s of the
8 to 10 s of a short run. The folder is emptied when the run starts and removed when it ends.
Each Verilator testbench is built once per run, in the coverage step. The top-level testbench
and the loopback testbench are built for Verilator inside the ``coverage`` step only, which also runs the loopback plans, so
``test-top`` runs the quick set in the simulator alone (``TOP_SIMULATORS=sim``). ``make
test-top`` on its own still runs the loopback plans in both.

You can run a few steps alone, for example ``CI_STEPS="lint elab" .ci/run``. The long sets
(``test-top-long``, ``test-accept-long``, ``test-accept-rate``, ``test-pcrd-rate-long``),
``formal-extra``, ``model`` and the implementation flow stay outside CI.

Run time
--------

The run must end within 30 minutes on the 8-core development machine. The last runs with the
steps one after another took 41 to 46 minutes, most of it in the mutants and the top-level quick
set. The first parallel run took 3,900 s and the last one 3,538 s, both on a machine shared with
other work. The longest steps were the coverage step (48 minutes), the top-level quick set and the
mutants (37 to 40 minutes), and the acceptance quick set (about 33 minutes, most of it in its
throughput run).

The following changes cut the work of a run without dropping a check:

* The shared simulator cache saves 1 to 2 s of CPU on each unit run without a random start.
* The build check of a mutated copy compiles in the simulator (1.7 s of CPU for rate control)
  instead of the Verilator lint (57 s).
* M25 and M38 are counted from their recorded proofs and no longer run the whole of
  ``test-regs`` and ``test-pcrd``.
* The acceptance quick set codes 128 x 512 per band instead of 256 x 512, which halves the input
  span of its throughput run. The wider run moved to ``test-accept-long`` (``doc/accept.rst``).

Every test that ran in CI before still runs in CI, except that throughput run, which runs in the
long set. The unit tests themselves still run in their own steps, and only the mutated copies of
M25 and M38 are no longer tested while their proofs hold.

The whole run was not timed after these changes, because the machine was shared with other heavy
work at a load average of 40 to 50. Under that load the following was measured with the steps run
alone:

======================================== ============ =============================================================
what                                     wall time    note
======================================== ============ =============================================================
acceptance throughput run, 128 x 512     3,196 s      847,957 cycles, alone in its step
coverage build of the rate-control bench 914 s        the rate and tier-2 bench took 256 s
coverage step, whole                     not measured stopped after 50 minutes, with 5 of the 17 unit benches built
mutants, 44 rows, 2 at a time            1,017 s      M38 left out while its proof ran, since counted in 0 s
slowest mutant rows                      147 to 345 s M08 (waived) ran the whole of ``test-dwt`` in 147 s
======================================== ============ =============================================================

The mutant step took 37 to 40 minutes before these changes and 17 minutes after them, at a load
average of 30 to 50. The aim of 30 minutes for the whole run is not shown to be met.

Mutants
-------

Each row of ``dv/mutants/mutants.tsv`` changes one line of the RTL. ``dv/mutants/run.py`` applies
the row to a copy of the tree in ``build/mutants/<id>/``, checks that the copy still builds, and
runs the row's unit test target there. If a drawn line has moved, the script finds it once
among the files of its unit. The first run that the target reports as failed ends the test,
because one failure kills the mutant. The build check compiles the mutated unit in the simulator
without running it (``make build-check``), which takes a few seconds where the Verilator lint of
the rate-control unit took about a minute. The rows listed in ``KNOWN_ISSUES`` start first,
because they run their whole test target, and every row prints its wall time.

A survivor fails the step unless ``dv/mutants/KNOWN_ISSUES`` lists it with its reason. At most
two rows may be waived there. A row whose line is gone, or whose fault no longer builds, is
reported and leaves the count.

``make mutants-equiv`` runs the listed rows again and checks each survivor for equivalence. The
mutated unit is synthesized in its copy (``make mutant-equiv-<unit>``), and its netlist is proved
equal to the mutated RTL and to the original unit's RTL. A survivor proved equal to the original
counts as passed. The check stays outside CI, because each proof of a whole unit takes from
several minutes to half an hour. A proved row stays listed in ``KNOWN_ISSUES`` with its proof, and
it does not count as a waiver.

Each proof is recorded in ``dv/mutants/proofs.tsv``, which ``run.py`` writes, with a digest of the
row and of the original unit's RTL files and include files. While the digest matches, CI counts
the row as equivalent without running its test, because a test cannot kill a mutant that is
proved equal to its unit. Once the unit changes, the row runs its test again and passes only
through its ``KNOWN_ISSUES`` entry, so you must run ``make mutants-equiv`` again and commit the new
``proofs.tsv``. When a proof runs out of its time budget, you can run it again by hand in the
row's copy with a larger ``EQUIV_BUDGET_S`` and then record the row with ``python3
dv/mutants/run.py --record <id>``. The script records it only when the copy holds the current
unit with just that row applied and both proofs in the copy ended equal.

``dv/mutants/draw.py`` adds rows to the table. It shuffles the candidate lines with a seeded
pseudo-random byte stream and deals the draw across the unit families in turn, so every unit
gets a row before any gets a second. Existing rows are never redrawn.

================================================== ================================================
command                                            use
================================================== ================================================
``make mutants``                                   every row, ``MUTANT_JOBS`` at a time (default 4)
``make mutants-equiv``                             the listed rows, with the equivalence check
``python3 dv/mutants/run.py --ids M02 M11``        the named rows only
``python3 dv/mutants/draw.py --count 15 --seed N`` draw fifteen more rows
================================================== ================================================
