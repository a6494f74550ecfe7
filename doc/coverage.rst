Coverage
========

Line and branch coverage is measured by building the testbenches with Verilator's coverage
instrumentation and running the same tests as the unit test targets and the top-level quick set.
The coverage files of every run are merged and reported per RTL file, per unit and for the whole
design against the goal of 90 % of lines and 90 % of branches. Cover points from the test plan are bound into the units and counted
in the same runs.

Running coverage
----------------

``make coverage`` builds every unit testbench and the top-level testbench with coverage, runs
their tests in parallel, merges the results and prints the report. Every run, every unit, the
whole design and every cover point is a check, and the report ends with a line of the form ``N
passed, N failed``. The target exits non-zero when any check fails: a run fails, a file under
``rtl/`` is never built, a unit or the design is below the goal in lines or in branches, or a
cover point of the test plan is never hit. The figure of each file is listed too, and the files
below the goal are named at the end of the list, but they do not fail the target, because the
goal binds each unit and the design.
A cover point whose file was never built counts as not hit.

The work can also be run in two halves, which is how CI runs it (``doc/ci.rst``).
``make coverage-units`` builds and runs the unit testbenches, and ``make coverage-top`` builds the
top-level and loopback testbenches and runs the top-level set, each half writing its results to
a file of its own. The halves share nothing and can run side by side. ``make coverage-report``
then merges the coverage files of both and prints the report. A half whose results file is
missing counts as a failed check, so the report never passes on one half alone. The coverage
build is the only Verilator build of the top-level and loopback testbenches in a CI run, and the
loopback plans run there, so CI runs each test once in Verilator.

============================ =================================================================
variable                     use
============================ =================================================================
``VLT_COVERAGE``             the coverage build command
``VLT_COVERAGE_MERGE``       the command that merges coverage files
``COVERAGE_JOBS``            builds and runs at a time (default: every core)
``COVERAGE_BUILD_JOBS``      C++ compile jobs of each Verilator build (default 2)
``COVERAGE_UNITS``           testbenches to build and run, by their names in
                             ``run_coverage.py`` (default: every one)
``COVERAGE_TOP_SET``         top-level plan set (``quick``, ``long``, ``all`` or ``none``)
============================ =================================================================

Everything goes to ``build/coverage/``:

============================ =================================================================
file                         contents
============================ =================================================================
``report.txt``               per-file and per-unit figures, exclusions, cover point hits and
                             every check with its result
``results-units.txt``        the result of every unit run, written by the unit half
``results-top.txt``          the result of every top-level plan, written by the top-level half
``merged.dat``               all coverage points, for ``verilator_coverage --annotate``
``merged.info``              the same points in lcov form
``<bench>/<run>/sim.log``    the log of one unit run
``top/<plan>/verilator/``    the log and output of one top-level plan
============================ =================================================================

To measure a few units, you name their testbenches in ``COVERAGE_UNITS`` and leave out the
top-level plans. For example, ``make coverage COVERAGE_TOP_SET=none COVERAGE_UNITS="cs chain"``
builds only ``tb_cs`` and ``tb_chain``, runs their cases and reports every file they build. The
units and files that no chosen testbench builds then fail as never built, so the target exits
non-zero and only the figures of the built files are meaningful in such a run.

The unit runs are listed in ``dv/coverage/run_coverage.py`` with the seeds and options of each
unit's own test target. A run that the unit's ``KNOWN_ISSUES`` lists as failing is left out,
because every failed run fails the coverage target (none is listed today). Runs
marked as random-start there start from random register values, as the simulator's random
two-state start does in the unit targets. The top-level plans run
through ``dv/tests/run_top.py``. Because that runner starts every plan from the repository root,
the coverage build puts a small launcher in place of the binary, which gives each plan its own
coverage file in its output folder.

How the figures are counted
---------------------------

Verilator places a line point on every block of statements and a branch point on every arm of an
``if``, ``case`` or conditional expression. A source line counts as covered when a point on it was
reached, and a branch point when its arm was taken, in any instance of the module and in any run.
A module that is instantiated with several parameter sets therefore counts once. Only files under
``rtl/`` are reported, and a file that no testbench builds is reported as below the goal. A file
that was built but holds no points at all (``ij2_top.v``) has nothing to measure and passes.

A unit's figure is the sum over the files of its file list (``rtl/ij2_<unit>.f``) that are not
primitives. The primitives of ``rtl/ij2_prims.f`` form a unit of their own, and the ``top`` row
holds the files that only ``rtl/ij2_top.f`` names. The ``design`` row sums every reported file.
A file shared by two units (``ij2_band_geom.v``) counts in both.

The C++ of each coverage build is compiled file by file at ``-O1`` (``--output-groups 0``). With
the default grouping (one file per build job) and ``-Os``, one of the two groups of the top-level
testbench was still compiling after an hour on the shared machine, while the runs themselves are
short.

Exclusions
----------

Every exclusion is a line of ``dv/coverage/exclusions.txt`` with a path, or a path and a line
range, followed by its reason. The report repeats the list. A file whose every point is excluded
is shown as such and does not count against the goal.

=============================== ==============================================================
excluded                        reason
=============================== ==============================================================
``rtl/macros/``                 simulation models of the RAM macros, which synthesis never reads
``rtl/ij2_secded_enc.v:14-37``  constant function of the check rows, evaluated for
                                localparams during elaboration and never called at run time
``rtl/ij2_secded_dec.v:16-39``  the constant function of the code columns in the decoder
``rtl/ij2_ram_sp.v:20-90``      constant functions of the macro tiling choice
``rtl/ij2_regs_cfg.v:54-122``   constant functions of the register masks, widths and reset
                                values
``rtl/ij2_pcrd_hull.v:252``     default arm of the hull builder's next-state case, whose only
                                code (31) the voted state never holds
=============================== ==============================================================

Cover points
------------

The cover points are concurrent ``cover property`` statements in ``dv/coverage/ij2_cov_*.sv``,
each bound into its unit. They are built into that unit's testbench and into the top-level
testbench.

============================== =========== ======================================================
cover point                    unit        reached when
============================== =========== ======================================================
c_one_column_block             ij2_disp    a block one sample wide is queued (an odd tile edge
                                           whose deepest subband is one sample wide)
c_all_zero_block               ij2_disp    a block with every coefficient zero is queued
c_roi_top_plane                ij2_disp    an ROI block whose Mb, shift included, is at the
                                           30-plane limit is queued
c_retry_dispatched             ij2_disp    a retry is taken by an engine
c_kill                         ij2_disp    a watchdog kill is sent
c_fenced                       ij2_disp    an engine is fenced
c_lost_with_two_fenced         ij2_disp    a lost read is reported while two engines are fenced
c_retry_limit                  ij2_disp    a job fails for the third time
c_fence_clear                  ij2_disp    fences are cleared while one is set
c_reencode                     ij2_disp    a re-encoded block retires
c_retire_held                  ij2_disp    retirement is held off
c_credits_used                 ij2_mem     every burst credit is taken
c_read_waits_for_credit        ij2_mem     a read waits for a credit
c_reads_collide                ij2_mem     two reads arrive together and one is granted
c_writes_collide               ij2_mem     two writes arrive together and one is granted
c_read_error                   ij2_mem     an errored read beat is routed
c_write_error                  ij2_mem     an errored write response is routed
c_w_stalled                    ij2_mem     the memory holds off a W beat
c_interval_upset_mid_pass      ij2_mq      the interval register's voter sees an upset while
                                           decisions are coded
c_decision_held                ij2_mq      the MQ coder holds off a decision
============================== =========== ======================================================

Exclusions are checked as well. A line range must begin at a ``function`` line and end at an
``endfunction`` line, and a single line must hold a whole ``default`` arm, so an edit above the
exclusion that moves the code makes the check fail instead of hiding live code.

Known issues
------------

A check that fails for a known cause is listed in ``dv/coverage/KNOWN_ISSUES`` with its symptom.
The report prints the note next to the failure, but the check still counts as failed and the
target still exits non-zero.

Results
-------

The figures below come from one ``make coverage COVERAGE_JOBS=3`` (quick top-level set) on the
shared 8-core machine. The band geometry testbench did not build in that run because it lacked the
include folder. It was built again after that fix and its one run was merged into the same report
with ``make coverage-report``.

==================== ===============================
measure              result
==================== ===============================
checks               162 passed, 28 failed
unit runs            54 passed, 17 failed
top-level plans      12 passed, 0 failed
lines                6,023 of 6,313 (95.4 %)
branch points        2,145 of 2,308 (92.9 %)
cover points         19 of 20 hit
==================== ===============================

=========== ============== ============== ============
unit        lines          branches       status
=========== ============== ============== ============
prims       122 of 122     54 of 54       meets goal
cs          475 of 604     196 of 264     below goal
            (78.6 %)       (74.2 %)
cstore      445 of 446     204 of 206     meets goal
disp        300 of 300     123 of 124     meets goal
dwt         650 of 656     205 of 212     meets goal
engine      1,371 of 1,375 428 of 432     meets goal
mem         75 of 75       26 of 26       meets goal
pcrd        928 of 1,073   298 of 368     below goal
            (86.5 %)       (81.0 %)
pix         312 of 314     127 of 130     meets goal
regs        285 of 285     101 of 102     meets goal
t2          1,131 of 1,134 395 of 402     meets goal
top         no points      no points      meets goal
=========== ============== ============== ============

``ij2_top.v`` holds only instances and constant assignments, on which Verilator places no points.
The whole design is therefore measured in the ``design`` row, which includes every top-level run.
The twelve top-level plans alone reach 82.4 % of lines and 80.9 % of branches of the design.

In that run ``cs`` and ``pcrd`` were below the goal because their unit testbenches failed under
Verilator (the watchdog expired in ``tb_cs`` and ``tb_chain``, and ``tb_pcrd`` and
``tb_pcrd_rate`` found wrong allocations), and the random-start run of ``tb_engine`` failed its
reset assertion. The cover point ``c_roi_top_plane`` first asked for an ROI block with no zero bit-plane, which the two guard bits of every subband rule out, so no plan could reach it. It now asks for an ROI block whose ``Mb``, shift included, is at the 30-plane limit of the engine, which is the corner case of the requirements and what ``roi_single_tile`` and ``corner_roi_top_plane`` send.

After the testbench fixes, those five testbenches were built and run again with coverage,
together with the tier-2 and primitive testbenches and without the top-level plans
(``run_coverage.py --top-set none`` with ``--units`` for each). Every one of their 51 runs passed,
and each unit they cover meets the goal:

=========== ================ ================
unit        lines            branches
=========== ================ ================
prims       115 of 115       52 of 52
cs          747 of 771       346 of 366
            (96.9 %)         (94.5 %)
engine      1,380 of 1,385   443 of 448
            (99.6 %)         (98.9 %)
pcrd        1,245 of 1,289   403 of 430
            (96.6 %)         (93.7 %)
t2          1,135 of 1,138   397 of 404
            (99.7 %)         (98.3 %)
=========== ================ ================

Every ``ij2_pcrd*`` and ``ij2_t2*`` file meets the goal on its own in these runs. The lowest are
``ij2_pcrd_hull.v`` (92.9 % of lines, 90.4 % of branches) and ``ij2_t2_seg.v`` (92.9 % of
branches). One file stays below: ``ij2_cs_hdr.v`` (84.5 % of lines, 5 of 12 branches), which the
unit runs reach less than the top-level plans did in the full run above (87.9 % and 91.7 %). The
top-level coverage build of the current RTL finishes: with two compile jobs it took 16 minutes of
wall time at a load average near 30, and the two ROI quick plans passed in it. The whole target
with the top-level quick set has not been run since the tier-2 and rate units were
split into more files, so the top-level figures and the cover points of ``ij2_disp`` and
``ij2_mem`` are not yet measured on the current RTL.

The long top-level set (``COVERAGE_TOP_SET=long``) was not run with coverage.

Files below the goal
~~~~~~~~~~~~~~~~~~~~

Five files were below the goal in the last full run that the README reports. Their figures below
come from ``make coverage COVERAGE_TOP_SET=none COVERAGE_UNITS="cs chain t2 pix dwt"``, whose 53
runs all passed. The top-level plans can only add to them.

============================== ================ ================= ===========================================
file                           before           now (lines,       reached by
                                                branches)
============================== ================ ================= ===========================================
``ij2_cs_park.v``              63.9 % of lines  36 of 36,         ``realloc_budgeted`` of ``tb_chain`` and
                                                20 of 20          ``seed13_park`` of ``tb_cs``
``ij2_pix_wr.v``               79.7 % of lines  79 of 79,         the two beat queue error phases of
                                                28 of 28          ``tb_pix``
``ij2_cs_event.v``             86.8 % of lines  68 of 68,         ``seed13_park`` (voters without a majority,
                                                10 of 10          damaged parked messages, REALLOC_SKIP)
``ij2_t2_event.v``             86.8 % of lines  53 of 53,         the ``tokens`` and ``late`` runs of
                                                6 of 6            ``tb_t2``
``ij2_dwt_stage_return.v``     83.3 % of        35 of 35,         the ``flood`` run of ``tb_dwt``
                               branches         12 of 12
============================== ================ ================= ===========================================

Two of the gaps came from the run list itself. The ``tokens`` and ``late`` runs of ``test-t2``,
the seed 3 and seed 7 runs of ``test-cs``, the ``realloc_budgeted`` scene of ``test-chain`` and
the ``vote_single`` runs of ``test-dwt`` belonged to their test targets but were missing from
``run_coverage.py``. The tier-2 event entries of broken token words and the parked messages of a
reallocation were therefore never counted. The other gaps needed new cases, which the unit
documents describe. No exclusion was needed, and the unit runs alone now reach every line and
branch of the five files.

The whole target was then run again with these runs (``make coverage COVERAGE_JOBS=2``, quick
top-level set), in 25 minutes on the shared machine. All 186 checks passed, every cover point was
hit and every unit met the goal, the lowest at 98.1 % of lines and 96.8 % of branches (``pcrd``).
The design reached 7,315 of 7,369 lines (99.3 %) and 2,717 of 2,768 branch points (98.2 %). Only
``ij2_pcrd_hull.v`` (84.0 % of branches) and ``ij2_pcrd_hull_out.v`` (81.1 % of lines, 3 of 4
branches) stay below the goal.

Hull builder and pixel lanes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two hull builder files and the lane's loss counter in ``ij2_pix_lane.v`` were closed next.
The figures below come from ``make coverage COVERAGE_TOP_SET=none COVERAGE_UNITS="pcrd pcrd_rate
pix"``, whose 38 runs all passed (the target exits non-zero for the files of the benches it does
not build).

=========================== ======================= ================== ==========================
file                        before                  now (lines,        reached by
                                                    branches)
=========================== ======================= ================== ==========================
``ij2_pcrd_hull.v``         137 of 150 lines,       149 of 149,        ``lost_beat``,
                            40 of 50 branches       48 of 50           ``lost_queue``,
                                                                       ``zero_length_pass`` and
                                                                       ``few_segments`` of
                                                                       ``tb_pcrd_rate``
``ij2_pcrd_hull_out.v``     30 of 37 lines,         37 of 37,          ``lost_beat``,
                            3 of 4 branches         4 of 4             ``lost_queue`` and
                                                                       ``hull_events_held``
``ij2_pix_lane.v``          183 of 184 lines        184 of 184,        the phase of short lines
                                                    87 of 88           with the event output held
                                                                       in ``tb_pix``
=========================== ======================= ================== ==========================

The "before" figures of the hull builder are those of the same benches before the change. The
``lost_beat`` case belonged to ``test-pcrd-rate`` but was missing from ``run_coverage.py``, like
eight other rate cases, so the rewritten header of a damaged hull beat was never counted. Every
case of ``RATE_CASES`` now runs in coverage. The random-start run of ``three_layers`` is not
repeated there.

The default arm of the hull builder's next-state case is excluded, since the voted state never
holds code 31. Two branch points of ``ij2_pcrd_hull.v`` stay open. They are the waits on a full
hull write queue when a header is written (``S_O_HDR`` and ``S_FIX_HDR``), which never occur,
because the builder leaves ``S_DRAIN`` and ``S_FIX_WAIT`` only with the queue empty. The open
branch point of ``ij2_pix_lane.v`` is an abort in the cycle of a line's last sample. With these
runs the ``pcrd`` unit reaches 1,467 of 1,478 lines (99.3 %) and 496 of 510 branch points
(97.3 %), and ``pix`` 353 of 353 lines and 141 of 142 branch points (99.3 %).

Run time
--------

The whole target took 41.7 minutes of wall time with ``COVERAGE_JOBS=3`` at low priority, while
the machine's load average stood between 35 and 53. It used 55 minutes of processor time
(3,139 s user and 150 s system), and its largest process held 1.55 GB.

===================================== ================ ==========================================
step                                  wall time        note
===================================== ================ ==========================================
top-level testbench build             2,143 s          Verilator itself 127 s of processor time
                                                       and 1.13 GB, then 87 C++ files
loopback testbench build              179 s
unit testbench builds                 45 s to 1,558 s  ``tb_cstore`` longest, then ``tb_dwt``
                                                       (1,067 s) and ``tb_disp`` (863 s)
unit runs                             0 s to 128 s     failing runs last until their watchdog
===================================== ================ ==========================================
