Continuous integration
======================

``.ci/run`` checks the whole project on one machine. It installs the Debian and Python packages
the checks use (rumur, ffmpeg, GNU time, NumPy), gives the checks an empty home folder, and then
runs the CI steps side by side. Every step is one make target with a log of its own in
``build/ci/``. As a step ends, the script prints its result, its wall time and the CPU seconds of
the step and its children, and the last lines of its log if it failed. At the end it prints a
timeline of the steps, last end first, so the critical path of the run can be read from the top.
The run ends with a line of the form ``N passed, N failed`` and exits non-zero if any step failed
or none ran.

Steps
-----

==================== ================================================================================
step                 what it runs
==================== ================================================================================
``coverage-top``     the top-level quick set and the loopback plans in the Verilator coverage build
``coverage-units``   every unit testbench in the Verilator coverage build, with the seeds and options
                     of the unit test targets
``test-accept``      the acceptance quick set (``doc/accept.rst``)
``test-top``         the top-level quick set in the simulator
``lint``             both linters on every shipped file list
``mutants``          the one-line faults of ``dv/mutants/mutants.tsv`` against their unit tests
``test-<unit>``      each unit test target, the model self-check and the checker tests
``formal``           the proofs of ``doc/formal.rst`` and their simulation versions
``elab``             the synthesis reader's check for latches, loops and bad nets
``coverage-report``  the merge of both coverage halves, the 90 % goals, the exclusions and the cover
                     points of ``doc/coverage.rst``
==================== ================================================================================

The steps start in the order of the table, at most ``CI_SLOTS`` at a time. A step starts once a
slot is free and the steps it needs have ended. Only ``coverage-report`` needs others, the two
coverage halves, and it runs whether they passed or not, so that a failed run is still reported
with its coverage. A coverage half that wrote no results fails the report. The two coverage
halves are the longest steps and hold the critical path of the run, so they run at normal
priority and every other step runs with ``nice -n 10``. Their builds and runs then get the cores
they can use, and the shorter steps fill the rest.

The run is sized by the machine. Its budget is one heavy process per core and per 2 GB of
available memory, because a top-level simulation or a compile of the coverage build can hold 1 to
2.5 GB. The variables below set the sizes, and each can be set in the environment to override its
figure.

================= ============================ ===================================================
variable          default                      use
================= ============================ ===================================================
``CI_SLOTS``      the budget, at most 6        steps at a time
``CI_JOBS``       a quarter of the budget      jobs in each other step (mutants, lint lists,
                                               top-level and acceptance plans)
``CI_TOP_JOBS``   three eighths of the budget  builds and runs of each coverage half at a time
``CI_BUILD_JOBS`` half of the budget           C++ compile jobs of the top-level coverage build
``CI_STEPS``      every step                   the steps to run, for example ``"lint elab"``
================= ============================ ===================================================

Each figure is at least one. A step that the kernel ended for lack of memory (status 137) says so
in its ``FAILED`` line.

Builds and order
----------------

Every step writes to a build folder of its own, so no two steps share a file, with one
exception. The run sets ``SIM_CACHE`` to ``build/sim_cache``, where the simulator keeps every
testbench it compiles, so later runs with the same sources and options start from that image.
The simulator keeps no image of a run from a random two-state start, and every top-level and
acceptance run starts that way, so each of them still compiles its testbench. The folder is
emptied when the run starts and removed when it ends.

Each Verilator testbench is built once per run. The top-level and loopback testbenches are built
in ``coverage-top``, each in a thread of its own with the top level first, and every plan of the
step runs from that one build. The unit testbenches are built in ``coverage-units``, the largest
sources first, and the runs of a bench are queued as soon as its build ends. The top-level and
acceptance runners start their plans with the most input samples first, a run with a fault-free
reference counting twice.

``lint`` runs each file list as a make target of its own (``lint-ij2_top``, ``lint-ij2_cs`` and so
on), ``LINT_JOBS`` lists at a time, the top level first. The top-level list takes most of the
step, because it elaborates the whole design.

Where each check runs
---------------------

Every test that CI ran before still runs in CI, with one exception that moved to a long set,
where it still runs and must pass:

================================ ======================== ============================================
run                              now in                   what checks the same behaviour in CI
================================ ======================== ============================================
acceptance throughput run on     ``test-accept-long``     ``throughput_64x512`` of the quick set: four
128 x 512 per band                                        bands at the sensor rate, two tile rows, the
                                                          inputs held off under 1 % of cycles and every
                                                          codestream equal to the model's
================================ ======================== ============================================

The loopback plans (``tb_selftest_streams`` and ``tb_selftest_reset``) check the testbench, not
the design. ``coverage-top`` runs them in Verilator and ``test-top`` runs them in the simulator.
Each top-level plan of the quick set runs once in each simulator. The Verilator run is needed for
coverage, and the simulator run checks the same plan with the simulator's own assertion checks, a
four-state testbench and a random start of its own, so neither run checks all that the other
does. ``make test-top`` on its own runs the loopback plans in both simulators.

You can run a few steps alone, for example ``CI_STEPS="lint elab" .ci/run``. The long sets
(``test-top-long``, ``test-accept-long``, ``test-accept-rate``, ``test-pcrd-rate-long``),
``formal-extra``, ``mutants-equiv``, ``model`` and the implementation flow stay outside CI.

Run time
--------

The run must end within 30 minutes on the 8-core development machine. The last whole run before
the changes below took 3,781 s, with every step passed and two upset simulations sharing the
machine. Its longest steps were the coverage step (3,779 s, the unit benches and the top-level
plans in one step), the acceptance quick set (2,699 s), lint (1,632 s), the top-level quick set
(1,577 s) and the mutants (741 s). The coverage step was its critical path.

The following changes cut the work and the critical path without dropping a check:

* Coverage runs as two steps side by side, and the report waits for both. The top-level build
  starts first and compiles with half of the budget in jobs.
* The two coverage halves run at normal priority and every other step runs niced.
* The top-level and acceptance runners start their longest plans first, and the unit benches
  build largest first.
* The lint lists run side by side, and the SECDED coder places its columns in one pass instead
  of one search per data bit. That search was evaluated for every coded width at elaboration, and
  it made up most of the lint time and of the elaboration of every Verilator build.
* The acceptance throughput run in CI codes 64 x 512 per band instead of 128 x 512, and the wider
  run moved to ``test-accept-long`` (see above and ``doc/accept.rst``).

The whole run was not timed after these changes, because the machine was shared with other heavy
work at a load average of 30 to 45 throughout. The steps below were measured alone or in pairs
under that load, so their wall times are two to three times what a quiet machine gives, and the
CPU seconds are the better guide. The figures after the changes were taken on the design with
the one-pass SECDED columns.

=============================================== ================= ==================================
what                                            before            after
=============================================== ================= ==================================
``lint``, lists one after another               1,059 s wall,     263 s wall, 108 s CPU
                                                949 s CPU
``lint-ij2_top``, first linter                  546 s wall,       146 s wall, 59 s CPU, 426 MB
                                                492 s CPU, 2 GB
acceptance throughput run                       3,196 s           688 s wall, 580 s CPU, 2.8 GB
                                                (128 x 512)       (64 x 512, 444,949 cycles)
top-level coverage build, 2 compile jobs        more than 12 min  1,242 s wall (27 s elaboration,
                                                in elaboration    82 s conversion, 1,123 s compile)
unit coverage build of ``tb_chain``, 1 job      not measured      775 s wall (677 s compile)
unit coverage build of ``tb_pcrd_rate``, 1 job  256 s             584 s wall (512 s compile)
unit coverage build of ``tb_pcrd``, 1 job       914 s             801 s wall (760 s compile)
unit coverage build of ``tb_t2``, 1 job         not measured      808 s wall (784 s compile)
longest top-level plans in the coverage build,  not measured      ``budget_layers`` 596 s,
two at a time                                                     ``edge_and_zero_tiles`` 560 s,
                                                                  ``one_band_tiles`` 466 s,
                                                                  ``simple_modes`` 461 s,
                                                                  ``settings_mixed_near`` 391 s,
                                                                  ``tiles_512`` 369 s
``formal-proofs`` up to ``rob``                 not measured      fifo to rob passed, ``rob`` 66 s
=============================================== ================= ==================================

The unit coverage builds ran at ``nice -n 15`` beside the top-level half, so they show the cost
of a build under load rather than its share in a CI run. A top-level plan in the coverage build
holds about 70 MB, against 1.5 to 2.5 GB in the simulator, so the top-level coverage plans are
limited by cores and not by memory. ``make coverage-top`` with two plans and two compile jobs at a
time, niced, took 3,966 s of wall time and 3,504 s of CPU with a peak of 4.4 GB, and all 38 plans
passed. Its build took 21 minutes of that and its plans 45 minutes. With three plans and four
compile jobs on an otherwise idle machine, the same CPU time would take an estimated 20 minutes. The unit
half was not run to its end, and the aim of 30 minutes for the whole run is not shown to be met.

A whole run after these changes took 3,177 s of wall time and 14,035 s of CPU in its steps, with
every step passed except the coverage report, which failed on two exclusion ranges left stale by
the SECDED coder's rewrite. The ranges were corrected, and the report passed on the same coverage
data. Four unit layouts, two netlist simulations and an upset campaign shared the machine during
the run, at a load average of 14 to 30. Every step except the acceptance quick set ended within
1,738 s, which puts the acceptance quick set on the critical path: it took 3,176 s, and its run
``axi_error_two_fenced`` alone took 2,494 s. The coverage halves took 1,475 s (top level) and
949 s (units), the top-level quick set 1,730 s, the mutants 649 s and lint 745 s. The aim of
30 minutes was not shown on a quiet machine.

The run of commit 2c46dc9, with the repairs of the zero-pass rewrites, the void record list, the
voted port flags and the triplicated reset synchronizer, took 1,591 s of wall time and 8,534 s of
CPU in its steps, with every one of its 24 steps passed, while three unit layouts shared the
machine at a load average near 40. Its longest steps were the acceptance quick set (1,456 s), the
top-level quick set (1,434 s) and the top-level coverage half (1,406 s).

The run of commit 8f5b566, the release RTL with ten more mutant rows and a histogram case, took
792 s of wall time and 5,617 s of CPU in its steps, with every one of its 24 steps passed, on a
machine quiet apart from the run. Its longest steps were the acceptance quick set (688 s), the
top-level quick set (657 s) and the mutants (601 s).

The run of commit bc44d91, with the same RTL, took 1,102 s of wall time and 7,848 s of CPU
in its steps, with every one of its 24 steps passed, on a machine quiet apart from the run. Its
longest steps were the acceptance quick set (968 s), the top-level quick set (936 s) and the
top-level coverage half (915 s). A top-level plan now simulates about a third slower than on
commit 04777bd, because the engine's and the DWT's control registers are voted (``tiles_512`` took
43 s against 32 s, measured once on a loaded machine), and the quick set has two more plans. The
rest of the growth was not analysed.

The run of commit 04777bd took 383 s of wall time and 2,704 s of CPU in its steps,
with every one of its 24 steps passed, on a machine quiet apart from the run. Its longest steps
were the acceptance quick set (328 s), the top-level coverage half (312 s) and the top-level quick
set (311 s).

The run of commit 12f3d52, with the histogram allocation of rate control, took
408 s of wall time and 2,853 s of CPU in its steps, with every one of its 24 steps passed (the
prefix bin and histogram testbenches are the new step). Its longest steps were the acceptance quick
set (346 s), the top-level coverage half (330 s) and the top-level quick set (325 s). The machine
was quiet apart from the run. An earlier run of the same round, on commit caddea0, took 549 s
while a unit synthesis and tests of another tree shared the machine.

On a quiet machine the run of commit c62dd0f took 430 s of wall time, with every one of its 23
steps passed, its longest steps being the acceptance quick set (374 s), the top-level quick set
(365 s) and the top-level coverage half (360 s). The run of commit b71f0b4 took 953 s of wall time
and ended with every one of its 23 steps passed,
while a campaign of the long acceptance set, niced, and two netlist simulations shared the machine.
The top-level quick set (751 s), the top-level coverage half (810 s), the unit coverage half
(516 s) and the acceptance quick set (801 s) ran side by side from the start and set the length
of the run. The earlier whole runs were longer mainly because the acceptance quick set then ran
``axi_error_two_fenced`` under a load average of 14 to 45.

Mutants
-------

Each row of ``dv/mutants/mutants.tsv`` changes one line of the RTL. ``dv/mutants/run.py`` applies
the row to a copy of the tree in ``build/mutants/<id>/``, checks that the copy still builds, and
runs the row's unit test target there. If a drawn line has moved, the script finds it again in its
own file, or in another file of its unit when the line is unique there. A line that stood more than
once in its file when the row was written carries a sixth column, such as ``1/2`` for the first of
two copies, and the script takes that copy while the file holds as many copies. The first run that
the target reports as failed ends the test, because one failure kills the mutant. The build check
compiles the mutated unit in the simulator without running it (``make build-check``), which takes a
few seconds where the Verilator lint of the rate-control unit took about a minute. The rows listed
in ``KNOWN_ISSUES`` start first, because they run their whole test target, and every row prints its
wall time.

A survivor fails the step unless ``dv/mutants/KNOWN_ISSUES`` lists it with its reason. At most two
rows may be waived there. A row whose line is gone from its unit, or whose fault no longer builds,
is reported and leaves the count. A row whose line still stands in its unit, but not in a way that
names one copy, cannot be placed and fails the step.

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
gets a row before any gets a second, and numbers the copy of a line that stands more than once in
its file. Existing rows are never redrawn.

================================================== ================================================
command                                            use
================================================== ================================================
``make mutants``                                   every row, ``MUTANT_JOBS`` at a time (default 4)
``make mutants-equiv``                             the listed rows, with the equivalence check
``python3 dv/mutants/run.py --ids M02 M11``        the named rows only
``python3 dv/mutants/draw.py --count 15 --seed N`` draw fifteen more rows
================================================== ================================================
