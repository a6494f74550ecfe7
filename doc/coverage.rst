Coverage
========

Line and branch coverage is measured by building the testbenches with Verilator's coverage
instrumentation and running the same tests as the unit test targets and the top-level quick set.
The coverage files of every run are merged and reported per RTL file against the goal of 90 % of
lines and 90 % of branches. Cover points from the test plan are bound into the units and counted
in the same runs.

Running coverage
----------------

``make coverage`` builds every unit testbench and the top-level testbench with coverage, runs
their tests in parallel, merges the results and prints the report. Every run, every RTL file, every
unit, the whole design and every cover point is a check, and the report ends with a line of the
form ``N passed, N failed``. The target exits non-zero when any check fails: a run fails, a file or
a unit is below the goal in lines or in branches, or a cover point of the test plan is never hit.
A cover point whose file was never built counts as not hit. ``make coverage-report`` prints the
report again from the coverage files of the last run.

============================ =================================================================
variable                     use
============================ =================================================================
``VLT_COVERAGE``             the coverage build command
``VLT_COVERAGE_MERGE``       the command that merges coverage files
``COVERAGE_JOBS``            builds and runs at a time (default: every core)
``COVERAGE_TOP_SET``         top-level plan set (``quick``, ``long``, ``all`` or ``none``)
============================ =================================================================

Everything goes to ``build/coverage/``:

============================ =================================================================
file                         contents
============================ =================================================================
``report.txt``               per-file figures, exclusions, cover point hits and run results
``merged.dat``               all coverage points, for ``verilator_coverage --annotate``
``merged.info``              the same points in lcov form
``<bench>/<run>/sim.log``    the log of one unit run
``top/<plan>/verilator/``    the log and output of one top-level plan
============================ =================================================================

The unit runs are listed in ``dv/coverage/run_coverage.py`` with the seeds and options of each
unit's own test target. Runs marked as random-start there start from random register values,
as the simulator's random two-state start does in the unit targets. The top-level plans run
through ``dv/tests/run_top.py``. Because that runner starts every plan from the repository root,
the coverage build puts a small launcher in place of the binary, which gives each plan its own
coverage file in its output folder.

How the figures are counted
---------------------------

Verilator places a line point on every block of statements and a branch point on every arm of an
``if``, ``case`` or conditional expression. A source line counts as covered when a point on it was
reached, and a branch point when its arm was taken, in any instance of the module and in any run.
A module that is instantiated with several parameter sets therefore counts once. Only files under
``rtl/`` are reported, and a file that no testbench builds is reported as below the goal.

A unit's figure is the sum over the files of its file list (``rtl/ij2_<unit>.f``) that are not
primitives. The primitives of ``rtl/ij2_prims.f`` form a unit of their own, and the ``top`` row
holds the files that only ``rtl/ij2_top.f`` names. The ``design`` row sums every reported file.
A file shared by two units (``ij2_band_geom.v``) counts in both.

The C++ of each coverage build is compiled file by file at ``-O1`` (``--output-groups 0``). With
the default grouping and ``-Os`` the compiler needs more than an hour for the two groups of the
top-level testbench, while the runs themselves are short.

Exclusions
----------

Every exclusion is a line of ``dv/coverage/exclusions.txt`` with a path, or a path and a line
range, followed by its reason. The report repeats the list. A file whose every point is excluded
is shown as such and does not count against the goal.

=============================== ==============================================================
excluded                        reason
=============================== ==============================================================
``rtl/macros/``                 simulation models of the RAM macros, which synthesis never reads
``rtl/ij2_secded_enc.v:14-39``  constant function of the code columns, evaluated for
                                localparams during elaboration and never called at run time
``rtl/ij2_secded_dec.v:16-41``  the same function in the decoder
``rtl/ij2_ram_sp.v:20-90``      constant functions of the macro tiling choice
``rtl/ij2_regs_cfg.v:77-145``   constant functions of the register masks, widths and reset
                                values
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
c_roi_top_plane                ij2_disp    an ROI block whose top bit-plane is coded is queued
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

Results
-------

The figures below come from the unit runs of one ``make coverage`` on a shared 8-core machine,
where the builds took most of the time (5 to 27 minutes per testbench). The top-level testbench was
still building when they were taken, so they contain no top-level run, and files that only the
top level or a failing testbench reaches show no points.

==================== ==============================
measure              result
==================== ==============================
unit runs            50 passed, 17 failed
lines                5,361 of 5,572 (96.2 %)
branch points        1,858 of 1,988 (93.5 %)
cover points         18 of 20 hit
==================== ==============================

These files are below the goal:

===================== ============== ============== ================================================
file                  lines          branches       cause
===================== ============== ============== ================================================
ij2_pcrd.v            58.3 %         no branches    ``tb_pcrd`` fails in Verilator
ij2_pcrd_alloc.v      84.1 %         74.7 %         ``tb_pcrd`` and eight rate cases fail in Verilator
ij2_pcrd_hull.v       85.0 %         84.4 %         as above
ij2_pcrd_port.v       100 %          89.5 %         as above
ij2_pcrd_ret.v        93.9 %         79.3 %         as above
ij2_cs.v, ij2_cs_hdr. no points                     ``tb_cs`` and ``tb_chain`` time out in
v, ij2_cs_wr.v                                      Verilator
ij2_rst_sync.v,       no points                     reached only by the top-level testbench
ij2_top.v
===================== ============== ============== ================================================

The tier-2 files were measured again in a later run of the tier-2 testbench alone
(``run_coverage.py --units t2 --top-set none``, eight runs, all passed), after the unit was split and
its fault, record, protection and corner sets were added to the runs. Every tier-2 file meets the
goal:

===================== ============== ==============
file                  lines          branches
===================== ============== ==============
ij2_t2.v              339 of 339     76 of 80
ij2_t2_seq.v          254 of 254     131 of 136
ij2_t2_rec.v          121 of 121     53 of 54
ij2_t2_hdr.v          111 of 114     39 of 40
ij2_t2_code.v         52 of 52       20 of 20
ij2_t2_event.v        51 of 51       8 of 8
ij2_t2_close.v        42 of 42       18 of 18
ij2_t2_size.v         35 of 35       10 of 10
ij2_t2_seg.v          32 of 32       13 of 14
ij2_t2_locate.v       23 of 23       10 of 10
all tier-2 files      1,057 of 1,060 378 of 390
                      (99.7 %)       (96.9 %)
===================== ============== ==============

The cover points ``c_one_column_block`` and ``c_roi_top_plane`` were not hit, because no unit
testbench sends such a descriptor to the dispatcher. The top-level edge tiles are expected to hit
the first one.

These unit runs fail in Verilator although they pass in the simulator, and their coverage is
lost because the testbench stops at the failure:

=========================== ===================================================================
run                         failure in Verilator
=========================== ===================================================================
cs seed1, seed2             the testbench watchdog expires at cycle 2,000,001
chain (all four scenes)     the testbench watchdog expires at cycle 4,000,001
pcrd seed1, seed2           allocation word 0 for a block with 53 passes
pcrd_rate starved,          the expected events are missing
lost_passes
pcrd_rate tight_markers,    the testbench watchdog expires at cycle 20,000,001
two_tiles_flat
pcrd_rate three_layers,     the output check finds far more distortion than the model
near_full, one_level,
last_unlimited
engine slow                 ``ij2_engine_chk.a_ready_in_reset`` fails from a random start state
=========================== ===================================================================
