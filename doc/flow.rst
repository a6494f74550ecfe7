Implementation flow
===================

The block is synthesized whole at the slow corner and laid out one unit at a time. Synthesis
reads ``rtl/ij2_top.f`` with the memory macros of the RAM wrapper as library cells, at 450 MHz
under ``syn/ij2_top.sdc``. Each unit is built apart inside the whole, which bounds the memory of
the run. The layout is taken unit by unit because the block is far past 40,000 cells (about 1.4
million in the last synthesis, and each engine alone holds about 40,000). Every unit is laid out
whole and alone, from its own file list ``rtl/ij2_<unit>.f``, with the same configuration
``syn/config.mk`` and the same constraints, and its routed netlist is proved equal to its RTL in
its own target, ``make pnr-unit-<unit>``. The commands of the tools are in ``tools/``, and
``tools/README.rst`` names the tool that runs each step.

Running synthesis
-----------------

``make synth`` synthesizes ``ij2_top`` and prints its cells, registers, area and slack. It fails
when synthesis stops with an error or when the estimated slack after layout is negative.
``make synth-unit-<unit>`` does the same for one unit (for example ``make synth-unit-dwt``), and
``make synth-units`` runs every unit that has a file list and prints one line per unit with its
worst path.

The output of a block goes to ``build/synth/ij2_<block>/``:

======================= ===================================================================
file                    contents
======================= ===================================================================
``ij2_<block>.v``       flat gate netlist
``results.txt``         cells, registers, area and slack with ideal clocks before repair
``estimate.txt``        the latest paths of each kind by the estimate of the layout
``paths.txt``           the worst endpoints with ideal clocks, in full
``cells.txt``           cell usage
``registers.tsv``       the fate of every register bit of the RTL (kept, merged, removed)
``stages/``, ``eq/``    inner stages and the reference for the equivalence check
======================= ===================================================================

Two slacks are printed. The estimate includes the clock tree, wire loads and the buffers that
the layout adds, and it decides whether the target passes. The slack with ideal clocks leaves
high-fanout nets unbuffered, so it is usually worse and only ranks the paths.

Running the layout
------------------

Run ``make synth`` first, and then ``make pnr``. ``make pnr`` runs three parts in turn:

#. ``make netlist-check``, the reset test of the synthesized ``ij2_top`` (`Netlist reset test`_);
#. ``make netlist-top``, the netlist plans on the same netlist (`Netlist tests`_);
#. ``make pnr-units``, which lays out every unit that has a file list ``rtl/ij2_<unit>.f``.

Every part runs even when one before it failed, and so does every unit. The target ends with
``pnr: FAILED:`` and the names of the parts that failed, and ``pnr-units`` lists its failed units
the same way. The two netlist tests use the netlist of ``make synth``
(``build/synth/ij2_top/ij2_top.v``) as it stands. They never synthesize one, and they fail when it
is missing or older than any file in ``rtl/`` or ``syn/ij2_top.sdc``.

``make pnr-unit-<unit>`` lays out one unit: it synthesizes the unit, runs the OpenROAD flow
scripts from that netlist to a routed design, signs it off at both corners, and proves the
synthesized netlist equal to the RTL and the routed netlist equal to the synthesized one. The
target fails unless synthesis meets the clock, the sign-off prints ``PASS`` and both proofs pass.
A unit takes from a few minutes to half an hour with three cores, depending on its size and the
load of the machine.

The sign-off prints ``PASS`` only when every check below holds. A check that cannot run, because
its file or figure is missing, fails the block.

================================ ==================================================================
check                            fails when
================================ ==================================================================
routing                          a signal net with two or more pins has no wire, or no routed net
                                 is counted
router DRC                       the router's report ``5_route_drc.rpt`` is missing or lists a
                                 violation, or the route step's metrics (``5_2_route.json``) give
                                 no final count or a count other than 0
corners                          ``WC`` or ``BC`` is missing from ``CORNERS``
setup and hold                   a worst slack at a corner is negative or no finite number (as when
                                 the corner times no path)
parasitics                       ``6_final.spef`` is missing (the estimate then gives the figures)
port delays                      a port other than the clock lacks a minimum or a maximum delay in
                                 the constraints as loaded
constraints                      ``check_setup`` finds a port without a delay or an unconstrained
                                 endpoint
================================ ==================================================================

=============================== ========================================================
setting (``syn/config.mk``)     value
=============================== ========================================================
platform                        ``asap7``, RVT cells
corners                         ``WC`` (slow, for the flow's own steps) and ``BC`` (fast)
macros                          those the netlist instantiates, from the platform's LEF
                                and Liberty files, with a 2 um placement halo
core utilization                45 %, or 25 % where the 2,048-word macro (167 um tall) is
                                used, or 15 % for ``ij2_mem`` whose 3,700 port bits
                                need a long edge
pins                            on every track of M4 and M5
timing repair                   every failing end, with a 10 ps hold margin
port clock                      ``clk_io`` follows the clock tree in every step and in
                                the sign-off
=============================== ========================================================

The layout inserts a few thousand hold buffers in each unit. They pad short paths between flops,
such as a flop that feeds itself through its enable, which at the fast corner are shorter than the
hold time plus the 10 ps margin of the repair. Because the port clock follows the tree, input
paths are padded only as much as paths between flops, and keep their setup time.

The work folder of a unit is ``build/pnr/ij2_<unit>/``, with the flow's logs, reports and results.
``syn/signoff.tcl`` times the final design with the extracted parasitics and writes
``signoff_<corner>_setup.rpt``, ``signoff_<corner>_hold.rpt``, ``signoff_design_rules.rpt``,
``signoff_constraints.rpt`` (the findings of ``check_setup``) and ``signoff_constraints.sdc``
(the constraints as loaded, from which the port delays are read) to the reports folder. Its
summary lines start with ``signoff:`` in ``build/pnr/ij2_<unit>.signoff.log``, and each failed
check has a line ``signoff: failed:`` there. Note that ``check_setup`` passes a port that has only
one of its two delays, which is why the port delays are read back from the constraints.

Constraints
-----------

The clock ``clk`` is 2,222 ps with 50 ps of setup uncertainty and 10 ps of hold uncertainty.
Port budgets are given on a virtual clock ``clk_io`` of the same period, which the layout aligns
with the clock tree, because the peers of every port are flops on the same tree. Every input of
``ij2_top`` but ``clk`` and ``rst_n`` has a maximum delay of 600 ps and a minimum delay of 50 ps,
and every output has the same two budgets. The three copies of every voted register are kept
under ``set_dont_touch``, and so are the three chains of the reset synchronizer, whose
registers carry the same names.

Unit budgets
~~~~~~~~~~~~

When a unit is synthesized or laid out alone, the constraints look up its name in the table
``unit_budgets`` of ``syn/ij2_top.sdc``. The table gives the maximum delay outside the unit for
every port that faces another unit. At every border the sending unit's output delay and the
receiving unit's input delay sum to at least the period, so the unit budgets add up at every
border. The sending unit's layout then holds its part of a path between units to 2,172 ps minus
its output delay, and the receiving unit's layout holds its part to 2,172 ps minus its input
delay. Together the two parts take at most 2,122 ps of the 2,172 ps that the path has after the
setup uncertainty, which leaves at least 50 ps for the wire between the two pins. A unit layout
that meets setup therefore also meets setup on its share of every path between units, and only
the wire between the pins is left to the block.

``make budgets`` runs ``syn/check_budgets.py``, which reads the table and the unit connections of
``rtl/ij2_top.v`` and fails when the two delays of a border sum to less than the period, or when a
port that faces another unit is missing from the table. It finds 212 borders.

The values were set from the port paths of each unit's synthesis. What was left of the cycle at a
border after both sides' logic was split evenly, and the split was then moved until every unit
met the clock in its own synthesis and layout. An even split of 1,111 ps at every port fails in six units,
because some units pass a handshake from an input to an output in the same cycle, and the queue
heads that are decoded on their way to a port need more than half of the cycle.

A unit that passes a signal through in the same cycle gets input and output delays that leave the
logic between them its own time, and the borders on both sides still add up. These paths are:

=============== ======================================== ==========================================
unit            input                                    output
=============== ======================================== ==========================================
``ij2_regs``    ``ev_valid``                             ``ev_ready``
``ij2_cs``      ``t2_tk_valid``, ``t2_tk_data``          ``t2_tk_ready``
``ij2_cs``      ``pcrd_tile_valid``, ``pcrd_tile_data``, ``pcrd_tile_ready``
                ``t2_tile_ready``
``ij2_cs``      ``pcrd_tile_valid``, ``pcrd_tile_data``  ``t2_tile_valid``, ``t2_tile_data``,
                                                         ``t2_replay_valid``
``ij2_pcrd``    ``mem_b_valid``, ``mem_b_err``           ``cs_realloc_ready``, ``cs_zero_ready``
=============== ======================================== ==========================================

Inside the block, every unit input has a minimum delay of 10 ps and every unit output a minimum
delay of 0 ps. The hold check of an output with 0 ps outside and 10 ps of hold uncertainty makes
the sending unit provide at least 10 ps after the clock edge, which covers the 10 ps that the
receiving unit counts on. A path from a unit input straight to a unit output therefore needs no
hold time of its own, and its hold check is cut, while its setup stays timed. The unit ports
that face a port stage of ``ij2_top`` (the host, pixel
and memory slices, the pixel events' stage, the end-of-codestream stage and the ``irq`` stage)
keep a maximum delay of 600 ps, which leaves the stage 550 ps for its flop and the gates in
front of it. The codestream output of ``ij2_cs`` is the block's own port and keeps both of the
top's budgets.

The whole-block synthesis does not use the table. It times the paths between units itself, with
the wires of its estimate (see `Results`_).

Two exceptions apply to the reset. Where the design holds the reset synchronizer (``ij2_top``,
found by its instance ``u_rst_sync``), the port ``rst_n`` is a false path, because it reaches only the synchronizer. A unit laid out alone
has no synchronizer, and its ``rst_n`` port keeps 600 ps and 50 ps. The synchronizer and the reset
tree of ``ij2_top`` must stay within those two figures, which no unit layout checks. In synthesis, the recovery
checks of every asynchronous set and clear pin are false paths, because before placement the reset
is one unbuffered net to every flop and its recovery time says nothing about the logic. Synthesis
sets ``IJ2_BEFORE_PLACEMENT`` in the environment for this, and the layout, which does not, times
recovery on the buffered tree. Uses of the reset as data (ready outputs held low in reset) stay
timed in both.

Port stages
-----------

Every output port of ``ij2_top`` is driven from flops with at most one gate after them, so that
the 600 ps output budget is met however the units drive their side. The units drive their outputs
through voters, SECDED decoders and multiplexers, which left less than the port buffer's delay of
the budget in the whole-block estimate. Each AXI4-Lite, AXI4 and pixel channel of the top passes
through an ``ij2_port_slice``, and the codestream output has its slice inside ``ij2_cs_out``.
``irq`` is held in three flops and driven by their majority.

The slice is a two-entry register slice. Its ``out_data`` comes straight from the main data flops.
Its ``in_ready`` and ``out_valid`` each have three copies in an ``ij2_vote_bit``, and the majority
of the copies drives the port and the slice's own fire terms, so a handshake counts only as the
neighbour saw it. The majority of three flops is the one gate after the flops. A change of one
copy cannot move its output, so a flipped copy never reaches the neighbour, and it is reloaded
from the voted next state at the next edge. The two valid flags behind the port flags are voted
as well. A disagreement of any of these copies is counted with the memory master's votes
(``COR_COUNT``), or with the read queue of the codestream unit for its own slice. The data flops
hold each word without a code, because a port must see the plain word, so an upset in one of them
changes the word it holds.

Two unit-to-unit interfaces also get a stage in ``ij2_top``, because the estimate splits a wire
across the die between the two units and leaves the sending unit little more than its clock to
output delay:

=============================== ================================ =========================
interface                       stage                            added latency
=============================== ================================ =========================
``u_pix`` events to ``u_regs``  ``ij2_port_slice`` ``u_pix_ev``  one cycle
``u_cs`` end of codestream to   ``ij2_vote_bit`` ``u_eoc``       one cycle
``u_regs``
=============================== ================================ =========================

The dispatcher's job ports into the engines are not staged, because a kill (``disp_kill_id``)
only matches a job that has reached an engine slot, and a job held in a stage would miss it.

The readies of the top's ports come from the slices' ready copies, which the synchronized reset
clears and which rise on the first edge after it. Two edges after ``rst_n`` rises go to the
synchronizer and the third sets the ready flops, so a port first takes a transfer at the fourth
rising edge, and ``m_axi_rready`` and ``m_axi_bready`` are high from that edge on. The slices add
one cycle of latency to every channel.

Equivalence
-----------

``make equiv-unit-<unit>`` synthesizes one unit and proves its netlist equal to the RTL, and
``make equiv`` does the same for ``ij2_top``. ``make equiv`` stays outside CI and has failed on
every netlist it was given (see `Equivalence of the whole block`_). The layout target proves the synthesized netlist of
the unit equal to the RTL and then the routed netlist equal to the synthesized one, so the routed
netlist is proved equal to the RTL in two steps. The check compares registers freely (not one to
one), compares the memory macros at their pins, and passes only on a proof. A check that runs out
of its time budget (``EQUIV_BUDGET_S``, 1,800 s by default) gives no answer and fails. The proof
also runs when the synthesis of the block misses the clock, because equivalence does not depend on
timing. With ``EQUIV_REUSE=1`` a netlist that is newer than every file in ``rtl/`` and ``syn/`` is
proved without synthesizing it again. The target prints the wall time and peak memory of the proof.

Netlist reset test
------------------

``make netlist-check`` simulates the synthesized netlist of ``ij2_top`` with the PDK's cell
models and the project's macro models, without timing, from an unknown state. The testbench
``dv/netlist/tb_netlist_reset.sv`` holds reset for 16 cycles with idle inputs, then runs 64 idle
cycles. It requires every valid, ready and interrupt output to be known in every cycle, low in
reset, and every valid and ``irq`` low afterwards. It also counts the unknown payload bits, which
are allowed while no valid is high. The run ends with ``N passed, N failed``, one count for each
checked cycle, and the target passes only on a zero exit status and a closing line with no failure.

Voted registers
---------------

Synthesis merges flops that hold the same value, which would leave each voter reading one flop.
The copies carry a ``keep`` attribute and the constraints keep them, and the register record
(``registers.tsv``) shows that they survive. Every ``copy_a_q``, ``copy_b_q`` and ``copy_c_q`` bit
must have the fate ``kept`` and a flop of its own, or the synthesis target fails. After layout,
``syn/signoff.tcl`` counts the copy flops again. A synthesis of an 8-bit ``ij2_vote_word`` alone
builds 26 flops (three copies and two flags), and 8 when the attributes are ignored, which shows
that the check would catch a merge.

Results
-------

Every figure below comes from one pass of ``make synth`` and of ``make pnr-unit-<unit>`` for each
unit, with ``BUILD=build/flow``. The RTL was still changing during that pass, so the figures must
be taken again for a release. The synthesis of the whole block ran before the port budgets moved
to the virtual clock, which changes only paths from and to its ports. Slacks are in ps.

Synthesis at the slow corner (``make synth`` for the block, ``make synth-unit-<unit>`` for each
unit). The slack is the estimate after layout.

=========== ========= ========= ============ ===========
block       cells     registers area (um2)   slack
=========== ========= ========= ============ ===========
ij2_top     782,672   182,599   232,568      -412
ij2_regs    95,758    13,403    10,744       5
ij2_pix     63,755    20,503    9,884        9
ij2_dwt     58,347    19,187    33,464       6
ij2_cstore  62,971    19,009    10,831       9
ij2_disp    45,266    10,617    6,483        6
ij2_engine  42,392    8,773     15,320       2
ij2_pcrd    49,644    13,031    14,832       14
ij2_t2      22,271    5,610     13,922       10
ij2_cs      36,977    10,510    9,169        33
ij2_mem     4,323     794       558          13
=========== ========= ========= ============ ===========

After the recovery paths and protection were added to the codestream unit, ``make synth-unit-cs``
gave 46,343 cells, 11,706 registers, 10,285 um2 and 18 ps, and ``make synth-unit-pcrd`` with its
zero-pass request 49,462 cells, 13,032 registers, 14,819 um2 and 6 ps. Neither unit was laid out
again, so their rows below are from the earlier RTL.

On the current RTL, ``make synth-unit-pix`` gave 101,862 cells, 24,744 registers, 14,110 um2 and
1 ps, ``make synth-unit-cs`` 46,307 cells, 11,718 registers, 10,292 um2 and 11 ps, and
``make synth-unit-cstore`` 123,741 cells, 24,855 registers, 17,516 um2 and 8 ps. The pixel unit
meets the clock with the least margin, on the configuration port into the write issue state
(``cfg_glb`` to ``u_wr.u_issue``).

Rate control keeps the layer rates of a tile's bank in flops when the allocator starts the tile,
so ``cfg_frame`` no longer reaches the layer budgets and ``u_alloc.u_tile.below_empty``. With
that change and the void list of three sources, ``make synth-unit-pcrd`` gave 295,417 cells,
50,916 registers, 50,114 um2 and 8 ps, on the allocator's reach table into its sizing judgement
(``u_alloc.u_tile.reach_tab_q`` to ``u_alloc.u_judge.less_q``). Its layout is in the table below.

A later ``make synth`` of the whole block, after the port budgets moved to the virtual clock and
the last RTL changes, gave 784,397 cells, 182,890 registers and 232,792 um2, and missed the clock
by 142 ps, still on the dispatcher watchdog timers (``u_disp/u_slots.timer_q``).

After the watchdog counters were split into segments and the dispatcher, engine and memory master
state was voted, the whole block gave 852,544 cells, 187,454 registers and 239,756 um2, and
missed the clock by 120 ps on the read address of the codestream unit
(``u_cs/u_reader.rd_addr_q``). The watchdog counters are no longer among the reported paths. The
worst paths of the dispatcher, engine and memory master blocks in that run are the job data port
of the dispatcher (-21 ps), ``mem_ar_ready`` to the loader's pending count in an engine (-36 ps),
the burst address port of an engine's writer (-18 ps) and the read-beat valid port of the memory
master (-0.4 ps).

With the protection of every unit, the new rate control and the recovery paths merged, the whole
block held 1,062,124 cells and missed the clock by 235 ps in the subband geometry sequencer that
ij2_cstore and ij2_t2 share. With each subband stepped over two cycles the miss fell to 135 ps,
on the quantizer product of ij2_cstore, and with that product registered as two half products to
72 ps, on the voted lane state of ij2_pix (``u_pix/g_lane[2].u_lane.u_lane_state``).

The lane state now holds the last column, line and row index and the first line of the next row,
so its end tests are compares with no subtraction. With that change, the keep and last outputs of
the codestream unit driven from flops, and the reset recovery left out as described under
Constraints, ``make synth`` gave 1,075,337 cells, 210,333 registers and 264,713 um2, and missed the
clock by 183 ps on the zero-fill count of the padding segments (``u_cs/u_pad.seg_left_q``). The
lane state of ij2_pix was no longer among the failing paths. The same report lists:

=========================================================== ============================== ==========
from                                                        to                             slack
=========================================================== ============================== ==========
``u_rst_sync.rst_sync_q``                                   ``rst_n`` pin of ``u_t2``      -101
``mem_ar_ready`` pin of ``u_t2``                            ``u_seg.addr_q`` in ``u_t2``   -85
output flops of ``u_cs``, ``u_pcrd``, ``u_pix``, ``u_disp`` their output pins              -35 to -14
``u_cs`` and ``u_regs`` pins                                output ports of the block      -9
pins of ``u_cs``, ``u_dwt`` and ``u_regs``                  pins of the next unit          -7
=========================================================== ============================== ==========

The paths from output flops to pins and between pins hold no logic, and their slack is the share
of the wire across the die that the estimate gives each unit.

A second run, with the padding flags of the codestream unit registered with their count and the
recovery checks of every asynchronous pin left out, gave 1,075,872 cells, 210,336 registers and
264,762 um2, and missed the clock by 44 ps in the quantizer of ij2_cstore, from the low half
product to the shifted magnitude (``u_cstore/u_quant.p2_prod_low_q`` to ``p3_sm``). The padding
count and the tier-2 burst address (21 ps) no longer fail. This is the best figure of the two
attempts, and the block does not meet 450 MHz in synthesis. The report of that run still lists:

=========================================================== ============================== ==========
from                                                        to                             slack
=========================================================== ============================== ==========
``u_rst_sync.rst_sync_q``                                   ``rst_n`` pin of ``u_t2``      -92
output flops of ``u_pix`` and ``u_disp``                    their output pins              -26, -21
``u_cs`` and ``u_regs`` pins                                output ports of the block      -9
pins of ``u_cs``, ``u_dwt`` and ``u_regs``                  pins of the next unit          -7
=========================================================== ============================== ==========

The reset path kept its slack when every recovery check was left out, so it is the use of the
reset as data inside ``u_t2`` (ready outputs held low in reset), which the constraints keep timed.
These steps are left to resolve the misses:

* Sum the half products of the quantizer in a stage of their own, ahead of the shift and the
  saturation.
* Hold the ready outputs low in reset from a flop of each unit that the reset clears, rather than
  from the reset net, so that no data path crosses the die from the synchronizer.
* Time the port and unit-to-unit paths again in a layout of the whole block, because their misses
  are shares of a wire that the estimate splits between units.

With the FIFO protection, the module splits and the rate-control changes merged, ``make synth``
gave 1,324,588 cells, 222,348 registers and 291,304 um2, and missed the clock by 341 ps. The worst
path runs from a voted pointer copy of the coefficient queue in the context modeler of an engine
(``g_eng[1].u_engine/u_t1cm.u_fetch.u_quad_fifo``) through the SECDED decoder of its 355-bit head
word into the window logic (``u_t1cm.u_win.done_q``). Each engine unit meets the clock in its own
synthesis, so the whole-block estimate adds the wires. Registering the decoded head word ahead of
the window logic, with the queue's abort flushing that register too, is the next step. The reset
path into ``u_t2`` stays at -97 ps and the port paths under 30 ps.

The corrected head word of the coefficient queue and of the MQ item queue in every engine is now
registered ahead of the window and the code register stage, and the readies of ij2_t2 come from a
flop that the reset clears. With these changes ``make synth`` gave 1,274,960 cells, 225,640
registers and 286,719 um2, and missed the clock by 249 ps. The run took 7 minutes with every
module taken from the build cache, at a peak of 6.4 GB. The worst path now runs in the coefficient
store's writer, from a pointer copy of its completion queue through the decoder of the head entry
into the voted release word (``u_cstore/u_wr.u_done_fifo`` to ``u_wr.u_release``). The engine
queues and the reset into ``u_t2`` are no longer among the failing paths. The report of that run
lists these other failing paths:

=========================================================== ============================== ==========
from                                                        to                             slack
=========================================================== ============================== ==========
``u_rst_sync.rst_sync_q``                                   ``rst_n`` pin of ``u_pcrd``    -81
``mem_ar_ready`` pin of ``u_t2``                            ``u_seg.addr_q`` in ``u_t2``   -42
output flops of ``u_pix``, the engines, ``u_disp``,         their output pins              -28 to -12
``u_pcrd`` and ``u_cs``
``cl_aw_addr`` pins of ``u_mem``                            ``u_wr.u_aw_slice`` in         -18
                                                            ``u_mem``
``mem_aw_ready`` pin of ``u_cstore``                        ``u_wr.u_aw_ahead`` in         -3
                                                            ``u_cstore``
pins of ``u_disp`` and ``u_regs``                           pins of the next unit, ports   -1
=========================================================== ============================== ==========

The reset path into ``u_pcrd`` is the same use of the reset as data that ``u_t2`` had (its tile
and retirement readies), and the engines' write address and the arbiter input of ``u_mem`` are the
two halves of one path between units.

The second attempt registered the corrected head entry of that completion queue ahead of the
release logic. ``make synth`` then gave 1,273,779 cells, 225,727 registers and 286,711 um2, and
missed the clock by 145 ps, in 16 minutes at a peak of 7.8 GB with the coefficient store built
anew. This is the best figure of the two attempts, and the block does not meet 450 MHz in
synthesis. The worst path runs in the coefficient store from a subband flop of the quantizer output
(``u_cstore/f2_sb_q``) into the check bits of the writer's job queue
(``u_wr.u_job_fifo.check_q``), which the SECDED encoder computes in the cycle that writes the
entry. The other failing paths of the first attempt are unchanged, except that the completion
queue no longer appears. These steps are left to resolve the misses:

* Register the job entry of the coefficient store writer ahead of its SECDED encoder.
* Hold the readies of ij2_pcrd (and the other units whose readies are gated by ``rst_n``) low from
  a flop that the reset clears, as ij2_t2 now does.
* Shorten the arbiter path of ``u_mem`` from the clients' write addresses into its request slice,
  and the segment address step of ``u_t2`` behind ``mem_ar_ready``.

The third attempt started from ``make synth`` of the tree with the protection and rate-control
changes merged. That run gave 1,302,418 cells, 231,004 registers and 290,285 um2, and missed the
clock by 89 ps in 26 minutes of CPU at a peak of 9.9 GB. Its worst path, by the timing of the
whole block, runs in rate control from a pointer copy of the retirement unit's tag queue into the
check bits of its rewrite queue (``u_pcrd/u_ret.u_tag_fifo.u_state`` to
``u_ret.u_rewrite_fifo.check_q``). The coefficient store's job queue no longer failed (+5 ps in
its module), and neither did the tier-2 segment address (+22 ps).

A job stage ahead of the coefficient store writer's queues was tried next, to take the SECDED
encoders off the front end's segment logic. With that stage and the three registers cleared in
reset for the netlist tests, ``make synth`` gave 1,300,715 cells, 231,232 registers and 290,400 um2,
and missed the clock by 213 ps on the same rate-control path, in 25 minutes of CPU at a peak of
9.9 GB. Rate control was not changed between the two runs, so the two figures show how far the
timing of the whole block moves between runs of nearly the same RTL. Alone, ``make
synth-unit-cstore`` gave -0.06 ps with the stage, on a path from the input queue into the quantizer
that the stage does not touch, and +5 ps without it. A unit that misses in its own synthesis
cannot be laid out, so the stage was taken out again.

The RTL as it stands, with the queues of rate control and the pixel input voted, the slot words of
the dispatcher and the W slices coded, and tier-2 and the codestream unit split, gave 1,437,696
cells, 248,361 registers and 307,762 um2 in ``make synth``, and missed the clock by 134 ps. The
worst path is again the coefficient store's, from a subband flop of the quantizer output into the
check bits of the writer's job queue (``u_cstore/f2_sb_q`` to ``u_wr.u_job_fifo.check_q``). The
rate-control path of the two runs above no longer fails, because those queues are now voted and
carry no check bits. The per-module estimate lists these other failing paths:

=========================================================== ============================== ==========
from                                                        to                             slack
=========================================================== ============================== ==========
``u_rst_sync.rst_sync_q``                                   ``rst_n`` pin of ``u_pcrd``    -128
output flops of ``u_cs`` and ``u_mem``                      their output pins              -14
``mem_aw_len`` pins of ``u_cstore``                         ``cl_aw_len`` of ``u_mem``     -8
=========================================================== ============================== ==========

The best figure of the three attempts is -89 ps, and the block does not meet 450 MHz in
synthesis. Every unit meets the clock in its own synthesis. These steps are left:

* Register the coefficient store writer's job entry ahead of its SECDED encoder in a way that
  keeps the unit's own synthesis within the clock, or move the check-bit encoding of the job
  queue into the cycle after the write.
* Feed the reset gates of the ready outputs from copies of the synchronizer's last stage, so that
  no data path carries the reset net across the die. Every unit that gates a ready with the reset
  (``ij2_fifo``, ``ij2_reg_slice``, ``ij2_mem_slice``, ``ij2_mem_wr``, ``ij2_disp_queue``,
  ``ij2_disp_rob``, ``ij2_pcrd_alloc``, ``ij2_pcrd_ret``, ``ij2_pix_lane``, ``ij2_regs``) then needs
  a port for the copy, because the gates sit deep inside the units.
* Shorten the arbiter path of ``u_mem`` from the clients' write addresses and lengths.

With the port stages described under `Port stages`_, ``make synth`` gave 1,444,242 cells, 249,933
registers and 308,505 um2, and missed the clock by 155 ps. Every unit but ``ij2_cs`` came from the
build cache, and the run took 4 minutes 9 seconds at a peak of 12.9 GB (``/usr/bin/time -v``). A
second run of the same RTL took everything from the cache and gave the same figures in 1 minute
46 seconds at 9.7 GB, because synthesis gives the same netlist for the same inputs. After the
slices' correction flags were gathered by port group, a third run gave 1,444,219 cells, 249,933
registers and 308,503 um2 and the same 155 ps miss, in 2 minutes 22 seconds at 9.8 GB.

The worst path of all three runs is in the coefficient store, from a pointer copy of its input
queue into its voted tile word (``u_cstore/u_in_fifo.u_state`` to ``u_tile.u_tile``). That path
meets the clock in the module's own estimate (+11.7 ps) and misses only in the timing of the
whole. The coefficient store's netlist is the one of the 134 ps run, so the 21 ps between the two
figures come from the stages in ``ij2_top``, which change the timing of the whole die.

The output ports no longer fail (the least margin is 79.5 ps, on ``m_cs_tvalid``), and neither do
the pixel events' port of ``u_pix`` and the end of codestream. The reset into ``u_pcrd`` was not
among the failing paths of the first two runs and misses by 44 ps in the third. The per-module
estimate of the third run lists these failing paths besides the worst one:

=========================================================== ============================== ==========
from                                                        to                             slack
=========================================================== ============================== ==========
``u_rst_sync.rst_sync_q``                                   ``rst_n`` pin of ``u_pcrd``    -44
``u_alloc.tile_q`` in ``u_pcrd``                            ``pcrd_tile_data`` pins        -39
``regs_sof_bank`` pins of ``u_pix``                         ``u_lane.u_lane_state`` copies -30
``u_pix_ev`` flops in ``ij2_top``                           ``ev_valid`` and ``ev_data``   -30
                                                            pins of ``u_regs``
``rst_n`` pin of ``u_disp``                                 ``cs_reenc_ready``             -22
``out_job_q`` and ``ret_data_q`` in ``u_disp``              ``disp_job_data``,             -20
                                                            ``disp_ret_data`` pins
``rst_n`` pin of ``u_mem``                                  ``m_axi_bready``               -14
``cl_w_data`` pins of ``u_mem``                             ``u_wr.u_w_slice``             -11
=========================================================== ============================== ==========

Paths of 7 ps or less fail in ``u_pcrd`` and ``u_dwt`` too. In the first two runs the flops of
the host and memory slices showed the same kind of miss into ``u_regs`` and ``u_mem`` (-16 ps).

The paths from a flop to a pin hold only the flop and its output inverter. FLOW-040 does not
count paths without logic, and their slack is the share of the wire that the estimate gives the
sending unit. The three reset paths are uses of the reset as data, and the bank select of
the register unit feeds the configuration multiplexer of every pixel lane. A stage on that bank
select would need the frame grant to wait for it too, because the register unit would otherwise
see the request a cycle longer and grant it twice.

The current RTL
~~~~~~~~~~~~~~~

After the runs above, the coefficient store sums its slot and region addresses in the cycle after
a tile start, the memory master takes every write beat into a voted stage ahead of its W slice, the
engines add their tile base in the cycle after a job is taken, and the reorder buffer and the
queue heads hold code words. On that RTL, before the engine's codeword beat queue kept its head
coded, ``make synth`` gave 1,535,038 cells, 259,326 registers and 318,631 um2 and missed the clock
by 33 ps, in two runs with the same figures (2 minutes 10 seconds at 13.1 GB, then 1 minute 21
seconds at 9.6 GB from the build cache). Its worst path ran in rate control's hull builder, from
the top vertex register into a product register of the slope compare (``u_pcrd/u_hull.top_q`` to
``prod_new_q``), a 16 x 20 multiply in one cycle that meets in the unit's own synthesis. With the
coded beat queue head in every engine, two runs gave 1,540,188 cells, 260,566 registers and
319,203 um2 and missed the clock by 92 ps, again with the same figures, on another multiply of the
hull builder, from the subband step into the weight register (``u_pcrd/u_hull.step_q`` to
``weight_q``, a 16 x 16 product and its normalization in one cycle).

The hull builder then registered each of its products before the logic that reads it. The
subband weight and the weighted step of each segment are normalized in the cycle after
their product, and the two slope products are formed in halves of the length step one cycle before
they are summed. Two runs of ``make synth`` gave 1,531,469 cells, 260,734 registers and 318,808
um2 and missed the clock by 45 ps, with the same figures (1 minute 50 seconds at 13.5 GB, then 1
minute 13 seconds at 9.7 GB from the build cache). The latest path no longer lies in the hull
builder. It runs in the first engine's context modeller, from the head of the fetch stage's edge
queue into the window's done flags (``g_eng[0].u_engine/u_t1cm.u_fetch.u_edge_fifo.g_head.head_code_q``
to ``u_t1cm.u_win.done_q``).

The engines now read the window's edge bits and the MQ items from corrected copies of their queue
heads (``HEAD_COPY``), and the code register stage adds an item to C before it selects on its busy
flag (the current RTL). Each step was synthesized once with ``make synth``:

========================== ========= ========== ========== ===== ==========================================
RTL                        cells     registers  area (um2) slack worst path
                                                           (ps)
========================== ========= ========== ========== ===== ==========================================
edge queue copy            1,527,365 260,814    318,586    -37   ``g_eng[3].u_engine/u_mq.u_item_fifo``
                                                                 head through its decoder into
                                                                 ``u_mq.u_bout.u_c_vote``
and MQ item queue copy     1,515,966 261,214    317,624    -111  ``g_eng[2].u_engine/u_mq.u_bout.busy_q``
                                                                 through the C adder into ``u_c_vote``
and the add before the     1,517,257 261,214    317,661    -46   ``u_dwt/u_stage.u_uinfo_fifo.u_state``
busy select (current)                                            into ``u_stage.u_reader``
========================== ========= ========== ========== ===== ==========================================

The three runs took 2 minutes 26 seconds at 13.2 GB, 1 minute 37 seconds at 10.9 GB and 1
minute 28 seconds at 11.0 GB, the later two with the build cache. The busy flag path had 10 ps to
spare in the engine's share of the estimate, and the whole-die timing made it 111 ps short. On the
current RTL the latest path has left the engines and lies in the DWT's stage reader, whose RTL has
not changed and which has 19 ps to spare in the DWT's share of the estimate.

The histogram allocation of rate control, tier-2's packet coder, the coded packer of the
codestream unit and the module splits of the hull builder, the coefficient store, the DWT's
stage reader and the codestream unit then joined this RTL. Every unit meets the clock in its own
synthesis (rate control by 0 ps after its layer targets were summed over two cycles, the
coefficient store by 70 ps after its input queue's head was read from a corrected copy). On the
merged RTL, ``make synth`` missed the clock by 124 ps on the coefficient store's input queue into
its quantizer, then, with the input queue's head copy, by 143 ps on the coefficient store's writer,
from its job queue's voted pointers into the check bits of its AW queue. A corrected head copy of
the job queue as well broke the coefficient store's write error test (``options_write_errors``)
and was taken back. After the codestream unit's recovery moved into a module of its own, one run
gave 1,561,752 cells, 274,556 registers and 329,180 um2 and missed the clock by 141 ps, from the
job queue's voted pointers (``u_cstore/u_wr.u_job_fifo.u_state``) into a voted copy register of
the writer (``u_wr.u_copy``). On the current RTL, with the valid bits of the DWT's 9/7 lifting
pipelines voted, one run gave 1,562,252 cells, 274,614 registers and 329,229 um2 and missed the
clock by 132 ps, from the same voted pointers into the check bits of the writer's AW queue
(``u_wr.u_aw_fifo.check_q``).

The writer then took its jobs from a voted head register and registered its AW words, and the run
missed by 76 ps on the codestream unit's sent-beat counter (``u_cs/u_back.u_out.out_beat_q``),
also with ``SYNTH_GOAL=speed``. With that counter split into two parts and a registered carry, the
run missed by 32 ps on the band geometry of the coefficient store, the best figure of the block.
With the geometry's step decode registered, it missed by 58 ps on the DWT's stage reader, whose
RTL had not changed. The engine's and the DWT's new voters then added about 200,000 cells, and on
the release RTL (commit bc44d91) one run gave 1,777,517 cells, 290,131 registers and 352,560 um2
and missed the clock by 80 ps, from the register unit's frame sequencer into its frame counter
(``u_regs/u_frame.u_state`` to ``u_regs/u_frame_count``), whose RTL has not changed either.

Along the way the worst path moved from the coefficient store's input queue (-32 ps, removed by the
address change) to the codestream unit's sent-beat count (-30 ps, the best figure), to the hull
builder (-38, -33 and -92 ps), to the engine's context modeller (-45 ps), to its MQ coder (-37 and
-111 ps), to the DWT's stage reader (-46 ps) and, on the merged RTL, to the coefficient store
(-124, -143, -141 and -132 ps), then to the codestream unit, the band geometry, the DWT and the register unit (-76, -32, -58 and -80 ps). Every unit meets the clock in its own synthesis by 0 to 70 ps, and the
timing of the whole die adds 30 to 210 ps of wire to the closest of them, so the block misses
450 MHz in this estimate. Higher synthesis effort (``SYNTH_EFFORT=high``) gave -102 ps
and a speed goal (``SYNTH_GOAL=speed``) -63 ps on the tree of the -30 ps run, so the default
settings stay.

The estimate's per-module list still shows short budgets at unit borders where a flop drives a pin
through one inverter (``disp_ret_data``, ``pcrd_tile_data``, ``cfg_frame``), and on the reset net
into each unit's ``rst_n`` pin. Behind that pin the reset reaches only asynchronous pins, whose
recovery the layout times on the buffered tree, and the block figure does not count either kind.

Every unit is laid out (``make pnr-unit-<unit>``) under the unit budgets of the current
constraints, with the port clock following the tree. The engine, rate control, tier-2 and the
codestream unit were laid out on the current RTL. The pixel input, the dispatcher, the memory
master and the register unit were laid out on commit ``785a163``, and the DWT and the
coefficient store on the release RTL, whose RTL of these units is the current one. Every unit
routes every net with no router DRC violation and has its synthesized and routed netlists proved
equal to its RTL. Every unit but ``ij2_pcrd`` meets setup and hold at both corners.

``ij2_pcrd`` meets setup at both corners but misses hold at the fast corner by 54.5 ps, from the
tile message flops (``u_alloc.tile_q``) to ``pcrd_tile_data``, through two hold buffers, an
inverter and the output buffer. At the fast corner the port clock keeps the latency of the slow
corner's tree (359 ps against 198 ps at the flop in that report), so an output with almost no
logic fails its hold check there, and the repair of the layout works at the slow corner only.
Its earlier layouts missed the same hold by 50.7 ps and 61.3 ps (``syn/KNOWN_ISSUES``), and the
layout before this one also missed setup by 5.0 ps on ``cfg_frame`` into the allocator's tile
word, which the rates now kept in flops remove.

Tier-2's layout is repaired toward 20 ps of setup slack (``SETUP_SLACK_MARGIN`` in
``syn/config.mk``), because with the default aim of zero its tile message input into the closing
record voter, behind that input's hold buffers, was left 0.7 ps short.

A path from a unit input straight to a unit output is cut from hold checks (see Unit budgets),
because the port clock is timed at the earliest tree arrival where such a path starts and at the
latest where it ends. Without that exception the codestream unit missed hold by 63.3 ps at the
fast corner and 12.0 ps at the slow corner on the tile valid that it passes from
``pcrd_tile_valid`` to ``t2_tile_valid``. The synthesis slack in the table is the estimate of
``make synth-unit-<unit>`` under the same budgets, which the layout target runs first. Slacks are
in ps.

========== ======= ======= ===== ===== ===== ===== ======= === =========== =====
unit       cells   die     WC    WC    BC    BC    routed  DRC equivalence synth
                   (um2)   setup hold  setup hold  nets                    slack
========== ======= ======= ===== ===== ===== ===== ======= === =========== =====
ij2_pix    155,963 45,303  83.5  26.7  450.4 17.9  157,820 0   proved      5
ij2_dwt    135,977 94,713  44.9  26.4  425.9 13.2  139,889 0   proved      9
ij2_cstore 157,698 47,561  55.7  26.0  414.0 19.9  159,942 0   proved      7
ij2_disp   95,361  27,832  231.8 21.3  490.1 16.9  96,473  0   proved      2
ij2_engine 93,622  46,801  60.5  37.0  407.1 15.3  96,481  0   proved      2
ij2_pcrd   316,117 129,124 5.3   27.6  305.2 -54.5 322,782 0   proved      8
ij2_t2     99,244  89,842  32.3  35.4  204.9 19.9  101,277 0   proved      33
ij2_cs     90,402  63,100  9.5   19.6  90.4  16.9  92,971  0   proved      7
ij2_mem    52,862  38,373  37.9  23.6  168.6 13.0  56,090  0   proved      5
ij2_regs   103,052 24,858  11.0  34.7  194.9 6.5   104,337 0   proved      2
========== ======= ======= ===== ===== ===== ===== ======= === =========== =====

Because the budgets add up at every border, these layouts together time every path between two
units, except the wire between the two pins, for which each such path keeps at least 50 ps. Only
the whole-block synthesis estimate times that wire. The worst setup path of each layout at the
slow corner is:

========== ===================================== ======================================== =====
unit       from                                  to                                       slack
========== ===================================== ======================================== =====
ij2_pix    ``cfg_glb[1]``                        ``u_wr.u_issue.u_issue.copy_a_q[198]``   83.5
ij2_dwt    ``ev_lock_q``                         ``ev_valid``                             44.9
ij2_cstore ``cfg_glb[78]``                       ``u_tile.u_tile.copy_c_q[70]``           55.7
ij2_disp   ``u_events.ev_valid_q``               ``ev_valid``                             231.8
ij2_engine ``cfg_glb[120]``                      ``u_setup_vote.copy_c_q[107]``           60.5
ij2_pcrd   ``u_void.u_list_vote.copy_a_q[230]``  ``pcrd_void_list[230]``                  5.3
ij2_t2     ``pcrd_tile_data[16]``                ``u_close.u_close_vote.copy_a_q[76]``    32.3
ij2_cs     ``t2_tk_data[98]``                    ``t2_tk_ready``                          9.5
ij2_mem    ``u_wr.u_route.copy_c_q[3]``          ``cl_b_valid[2]``                        37.9
ij2_regs   ``ev_valid[2]``                       ``ev_ready[9]``                          11.0
========== ===================================== ======================================== =====

The tables below come from earlier layouts, under a uniform 600 ps port budget and with the port
clock left at 0 ps.

Cost of the FIFO protection
~~~~~~~~~~~~~~~~~~~~~~~~~~~

SECDED words and voted pointers in every ``ij2_fifo`` were measured with ``make synth-unit-<unit>``
on the RTL before and after the change, and the table gives the last run of each. The slack is the
estimate after layout. The engine row is for one engine, and the block holds eight.

=========== =============== =============== ================ ====================
unit        registers       added           area (um2)       slack (ps)
            before, after   registers       before, after    before, after
=========== =============== =============== ================ ====================
ij2_pix     24,568, 27,364  2,796 (11.4 %)  14,010, 16,905   8, 6
ij2_dwt     21,002, 22,270  1,268 (6.0 %)   35,369, 37,237   28, 23
ij2_cstore  24,855, 25,649  794 (3.2 %)     17,452, 19,787   8, 5
ij2_engine  8,964, 9,386    422 (4.7 %)     15,839, 17,528   33, 8
ij2_pcrd    17,355, 19,398  2,043 (11.8 %)  18,974, 21,891   2, 7
ij2_t2      9,435, 9,672    237 (2.5 %)     19,697, 21,048   3, 11
ij2_cs      11,706, 12,718  1,012 (8.6 %)   10,285, 11,326   18, 30
=========== =============== =============== ================ ====================

Over the block, with eight engines, the queues add 11,526 registers and 25,914 um2. The decoders
of the queue heads now lie on the latest paths of two units: in ``ij2_engine`` from the MQ item
queue's pointer copies into the MQ code register, and in ``ij2_pcrd`` from the hull write queue's
pointer copies to ``mem_w_data``. Repeated runs of the same units moved their slack by up to 7 ps,
and the lowest seen after the change was 0 ps in ``ij2_cstore`` and ``ij2_pcrd``. The units
without queues (``ij2_regs``, ``ij2_disp``, ``ij2_mem``) are unchanged. The unit layouts were not
run on this RTL. After the module splits of the codestream unit and tier-2 were merged, one run
of each gave 18 ps for ``ij2_cs`` and missed the clock by 18 ps in ``ij2_t2``, on the byte total of
the sizing stage (``u_size.bytes_q`` to ``u_size.total_bytes_q``), a path without a queue. After
the module splits of rate control were merged, ``ij2_pcrd`` met the clock with 30 ps, its latest
path running from the pass-record queue's pointer copies to ``mem_aw_addr``.

Layout of each unit (``make pnr-unit-<unit>``). The RTL column names the commit of the tree that
was laid out. Cells include the buffers of the layout and exclude taps and fill.
Slacks are the worst of the routed design with the extracted parasitics, in ps. Routed nets are
the signal nets with two or more pins that carry wires. The time is the wall time of the whole
target in minutes with three cores, including the synthesis of the unit and both equivalence
checks. The rows of ``ij2_cs``, ``ij2_t2``, ``ij2_engine``, ``ij2_regs``, ``ij2_disp`` and
``ij2_mem`` were run at a load average of 25 to 45 on the eight cores, and the older rows at 35
to 60.

========== =========== ======= ====== ===== ==== ===== ==== ======== === =========== ====
unit       RTL         cells   die    WC    WC   BC    BC   routed   DRC equivalence time
                               (um2)  setup hold setup hold nets
========== =========== ======= ====== ===== ==== ===== ==== ======== === =========== ====
ij2_pix    ``0146a16`` 169,297 46,031 70.9  52.7 583.8 19.1 171,010  0   proved      24
ij2_dwt    ``0146a16`` 119,315 86,101 94.1  45.1 575.5 13.4 123,211  0   proved      18
ij2_cstore ``0146a16`` 153,445 45,910 55.6  50.4 727.0 15.2 155,599  0   proved      38
ij2_disp   ``f7e061e`` 97,098  27,303 555.5 62.4 773.6 21.2 98,215   0   proved      14
ij2_engine ``54a5b53`` 68,322  40,533 122.6 53.5 878.2 15.7 70,727   0   proved      11
ij2_pcrd   ``a7cf701`` 135,704 91,797 14.0  47.2 580.4 11.0 142,592  0   proved      16
ij2_t2     ``54a5b53`` 96,187  88,717 326.4 44.4 979.3 17.4 97,873   0   proved      10
ij2_cs     ``43433ff`` 83,479  55,701 54.8  61.9 623.4 20.3 85,838   0   proved      15
ij2_mem    ``3cb3bd0`` 17,893  10,786 285.2 32.2 670.9 19.5 21,121   0   proved      4
ij2_regs   ``0146a16`` 105,674 25,414 395.3 39.1 693.0 21.4 106,960  0   proved      14
========== =========== ======= ====== ===== ==== ===== ==== ======== === =========== ====

Every unit in the table but ``ij2_pcrd`` routes every net with no router DRC violation, meets
setup and hold at both corners, and has its routed netlist proved equal to its RTL. The rows of
``ij2_pix``, ``ij2_dwt``, ``ij2_cstore`` and ``ij2_regs`` are on the current RTL, and were run at a
load average of 14 to 30. In the other units the only later changes are defines in ``ij2_defs.vh``, shared
modules that the unit does not use, and the SECDED coder's rewrite, which the memory master's
layouts before and after it showed to give the same cells, slacks and nets. In the units the
extraction finds about 1,000 more nets than the summary counts.

The first layout of ``ij2_pcrd`` on the current RTL (``0146a16``) routed every net with no DRC
violation and passed both proofs, but missed WC setup by 45.5 ps (248,774 cells, a die of
144,563 um2, BC hold 13.7 ps). The failing path runs from a pointer copy of the hull write data
queue (``u_hull.u_wr.u_hull_fifo``) through the decoder of its head word to ``mem_w_data``, which
then had the uniform 600 ps output budget of a unit taken alone. The voted queues grew the unit's cells,
and the core, held at 25 % utilization for its 2,048-word macro, grew by 57 %. The second layout
placed rate control at 40 % utilization (``syn/config.mk``), which still holds the macro upright.
It gave 249,173 cells on a die of 90,856 um2, routed 255,995 nets with no DRC violation, passed
both proofs and met hold at both corners (BC hold 14.1 ps), but missed WC setup by 13.5 ps on the
same path, and by 7.4 ps from ``cfg_glb[126]`` into ``u_hull.pass_off_q``. This is the best figure
of the two attempts, and the unit does not meet 450 MHz in its own layout. Registering the memory
write data of rate control ahead of its port would remove the path. The row in the table is the
last layout that met the clock, on the earlier RTL.

The worst setup and hold path of each unit is listed below, with the worst path between its own
flops where that is another path. Slacks are in ps. In these layouts a path from an input port or
to an output port had the uniform 600 ps budget of each port. Every worst hold path ends at a flop or a macro pin,
and none is a reset removal check.

========== ================ ================================================================ ================================================ =====
unit       check            from                                                             to                                               slack
========== ================ ================================================================ ================================================ =====
ij2_dwt    WC setup         ``u_stage.u_row_fifo.u_state.copy_b_q[4]``                       ``u_stage.u_reader.copy_b_q[187]``               94.1
ij2_dwt    BC hold          ``u_horz.u_lift97.value_s14[0]``                                 ``u_horz.coef_payload_q[0]``                     13.4
ij2_cstore WC setup         ``u_in_fifo.u_state.copy_b_q[3]``                                ``u_tile.u_tile.copy_b_q[71]``                   55.6
ij2_cstore BC hold          ``u_quant.p3_y[0]``                                              ``f1_y_q[0]``                                    15.2
ij2_cs     WC setup         ``u_writer.u_write_fifo.u_state.copy_a_q[7]``                    ``mem_w_data[7]``                                54.8
ij2_cs     WC between flops ``u_reenc.rewind_piece_q``                                       ``u_writer.wr_addr_q[30]``                       59.3
ij2_cs     BC hold          ``pcrd_tile_data[44]``                                           ``u_rebuild.u_park.g_copy[0].u_ram`` macro       20.3
ij2_disp   WC setup         ``u_ctl.copy_b_q[71]``                                           ``u_ctl.copy_b_q[72]``                           555.5
ij2_disp   BC hold          ``u_rob.pend_data_q[25]``                                        ``u_rob.u_ram`` macro                            21.2
ij2_mem    WC setup         ``u_wr.u_w_slice.main_code_q[103]``                              ``m_axi_wdata[2]``                               285.2
ij2_mem    WC between flops ``u_wr.u_ctl.copy_b_q[10]``                                      ``u_wr.u_w_slice.main_code_q[146]``              489.4
ij2_mem    BC hold          ``u_wr.u_w_slice.skid_code_q[95]``                               ``u_wr.u_w_slice.main_code_q[95]``               19.5
ij2_t2     WC setup         ``mem_ar_ready``                                                 ``u_seg.addr_q[28]``                             326.4
ij2_t2     WC between flops ``u_tile_vote.copy_b_q[35]``                                     ``u_regs.rem_h_q[14]``                           346.6
ij2_t2     BC hold          ``u_seg.u_seg_ram.rdata_q[15]``                                  ``u_seg.item[15]``                               17.4
ij2_engine WC setup         ``cfg_glb[83]``                                                  ``cw_base_q[31]``                                122.6
ij2_engine WC between flops ``g_slot[1].u_slot_vote.copy_c_q[2]``                            ``ld_roi_base_q[29]``                            161.6
ij2_engine BC hold          ``u_t1cm.u_win.wb_addr_q[3]``                                    ``u_t1cm.g_state[0].u_state_ram.u_ram`` macro    15.7
ij2_pix    WC setup         ``cfg_glb[37]``                                                  ``u_wr.u_issue.u_issue.copy_c_q[215]``           70.9
ij2_pix    WC between flops ``u_wr.u_issue.u_issue.copy_c_q[78]``                            ``u_wr.u_issue.u_issue.copy_c_q[215]``           145.9
ij2_pix    BC hold          ``u_wr.u_w_slice.skid_code_q[26]``                               ``u_wr.u_w_slice.main_code_q[26]``               19.1
ij2_pcrd   WC setup         ``u_alloc.u_run.u_pass.u_rec.u_record_fifo.u_state.copy_c_q[7]`` ``mem_w_data[33]``                               14.0
ij2_pcrd   WC between flops ``u_ret.u_tag_fifo.u_state.copy_c_q[4]``                         ``u_ret.u_job_fifo.check_q[13][5]``              49.0
ij2_pcrd   BC hold          ``u_alloc.u_run.u_pass.sum_wr_data_q[7]``                        ``u_alloc.u_run.u_pass.u_sum.u_block_ram`` macro 11.0
ij2_regs   WC setup         ``rst_n``                                                        ``u_log.log_mem_q[2][67]``                       395.3
ij2_regs   WC between flops ``u_frame.u_state.copy_b_q[18]``                                 ``u_frame.u_state.copy_a_q[18]``                 469.0
ij2_regs   BC hold          ``u_log.head_valid_s1_q``                                        ``u_log.head_cor_q``                             21.4
========== ================ ================================================================ ================================================ =====

The voted copies survive the layout. Every unit of the first table holds after layout as many copy
flops as its synthesis kept copy bits, from 588 in ``ij2_cs`` to 10,791 in ``ij2_regs``.

The cost of the protection is measured by synthesis of each unit (``make synth-unit-<unit>``,
which the layout target also runs first) on this RTL and on the RTL before the SECDED and voting
changes of the units were merged (commit ``32b5727``). Some protection predates that commit (the
voted configuration store of ``ij2_regs`` and the voters of the dispatcher, the engine and
tier-2), so its cost is in both columns.

=========== ========= ========= ======== ======== ========== ========== ========
unit        registers registers added    added    area (um2) area (um2) added
            before    after              (%)      before     after      (%)
=========== ========= ========= ======== ======== ========== ========== ========
ij2_regs    13,403    13,403    0        0        10,744     10,869     1
ij2_pix     20,503    24,568    4,065    20       9,884      14,010     42
ij2_dwt     19,187    21,002    1,815    9        33,464     35,369     6
ij2_cstore  19,009    24,855    5,846    31       10,831     17,452     61
ij2_disp    10,617    13,893    3,276    31       6,483      9,446      46
ij2_engine  8,773     8,964     191      2        15,320     15,839     3
ij2_pcrd    13,031    17,355    4,324    33       14,824     18,974     28
ij2_t2      7,031     9,435     2,404    34       15,560     19,697     27
ij2_cs      10,542    11,706    1,164    11       9,164      10,285     12
ij2_mem     794       1,099     305      38       558        884        58
=========== ========= ========= ======== ======== ========== ========== ========

Critical paths
--------------

The paths below have the least margin. The first three come from the timing of the whole block
in synthesis, with the wire lengths of the full die. The others are the worst setup path of each
unit layout in the table above with less than 300 ps to spare, at the slow corner, and come from
the same runs, whose paths from or to a unit's ports had the uniform 600 ps port budgets.

=========== ================================================ ==================================== ========
unit        from                                             to                                   slack
=========== ================================================ ==================================== ========
ij2_cstore  ``u_in_fifo.u_state.copy_b_q[3]``                ``u_tile.u_tile.copy_a_q[67]``       -155
ij2_pix     ``regs_sof_bank[3]`` pin                         ``g_lane[3].u_lane.u_lane_state``    -30
ij2_disp    ``rst_n`` pin                                    ``cs_reenc_ready``                   -22
ij2_pcrd    ``u_pass.u_rec.u_record_fifo`` state             ``mem_w_data[33]``                   14
ij2_cstore  ``u_wr.u_w_fifo.u_state.copy_b_q[4]``            ``mem_w_data[86]``                   29
ij2_cs      ``u_writer.u_write_fifo.u_state.copy_a_q[7]``    ``mem_w_data[7]``                    55
ij2_cs      ``u_reenc.rewind_piece_q``                       ``u_writer.wr_addr_q[30]``           59
ij2_dwt     ``u_stage.u_row_fifo.u_state.copy_b_q[4]``       ``u_stage.u_reader.copy_b_q[187]``   94
ij2_engine  ``cfg_glb[83]``                                  ``cw_base_q[31]``                    123
ij2_pix     ``cfg_glb[1]``                                   ``u_wr.u_issue.copy_a_q[309]``       209
ij2_mem     ``u_wr.u_w_slice.main_code_q[103]``              ``m_axi_wdata[2]``                   285
ij2_dwt     ``u_vert.u_lift97.meta_q[10][16]``               ``wd_in`` of the line-buffer         see note
                                                             macros in ``u_vert.u_lb``
=========== ================================================ ==================================== ========

In the unit layouts the tightest paths run from the voted pointer copies of a queue through the
decoder of its head word to a memory write port (``mem_w_data``), which had a 600 ps output
budget, or from a configuration port into a register that is computed from it in the cycle that
loads it. The segmented watchdog counters of the dispatcher are not among the five worst internal
paths of its layout, which have 555 ps or more to spare. The DWT path adds the lifting result and
encodes it into the line-buffer write data in one cycle. It is the worst path with ideal clocks
before repair (-2,510 ps in the last ``make synth``), and that figure is an artefact of the report,
not a path to mend. ``report_checks`` leaves every net unbuffered, so a gate with a fan-out of 61
and the drivers of the eight macros' write data pins show slews of 1 to 2 ns. The estimate, which
buffers those nets as the layout does, meets the clock on every DWT path, and the DWT's unit
layout meets setup.

Netlist tests
-------------

``make netlist-top`` runs two plans on the flat netlist with the PDK's cell models, from an
unknown state and without the unit checkers, which bind to RTL modules that the netlist no longer
has. ``netlist_one_band`` codes one lossless 64 x 40 band and compares the codestream with the
model's. ``netlist_voted_copies`` codes a texture band while one copy of each register listed in
``dv/netlist/flip_targets.txt`` (MQ registers A and C of engine 0, the state word of a dispatcher
slot, the tier-2 sequencer state and a configuration word) is flipped for one clock edge.
``dv/netlist/flip_targets.py`` finds the flop that holds each copy bit in the netlist and forces
its output to the inverse of its value from one falling clock edge to the next, so the voter sees
one copy disagree at exactly one rising edge. The run fails when a copy has no flop of its own. The
output must equal the model's, with no event and with at least as many corrections counted as
there were flips. ``dv/netlist/ij2_netlist_stop.sv`` ends either plan at the 100th protocol error
of the memory port, because its checker reports an unknown handshake in every cycle and the run
would otherwise go on to the one-hour wall-time limit.

Note that the D input of a copy flop is no place for the flip. Synthesis may drive the D pins of
all three copies from one net (the dispatcher slot control word is built so), and forcing the pin
of one flop forces that net, which flips every copy alike and leaves nothing to correct.

Correction pulses must never be unknown, because the netlist starts from X and the RTL tests start
from random two-state values, which hide them. Three rules keep them known:

* A voted register never loads a field that may be unknown while its stage is empty. The
  quantizer stages of ``ij2_cstore`` load a constant kind when they take no coefficient.
* A SECDED memory is read only where the word has been written. ``ij2_cs`` reads the prefix CRC of
  a block only for a piece after the first.
* Every bit of a word that enters an ``ij2_fifo`` is known, the unused lanes of a partial word
  included, because the queue codes the whole word into its check bits. The byte packers of the
  MQ coder (``u_mq.u_rec.pack_q``) and of the tier-2 header writer (``u_hdr.pack_bytes_q``) and
  the tile size of tier-2 (``u_size.tile_size``) are cleared in reset for this reason.

Before the first two changes the netlist gave the model's codestream, but ``COR_COUNT[3]``,
``COR_COUNT[5]`` and ``irq`` became unknown during the frame. The third rule is explained below.

``make netlist-xstart`` checks these rules in RTL, in about a minute. It runs
``one_band_single_tile`` from X with ``dv/netlist/ij2_xcheck.sv`` bound to every ``ij2_vote_bit``,
``ij2_vote_word``, ``ij2_ram_secded`` and ``ij2_fifo``, and fails when a correction flag is unknown
after reset. It passes on the current RTL. It fails on a copy whose quantizer loads the queue's kind
when it takes no coefficient, and on the RTL before the three packers were cleared, where the beat
queue of engine 7 reports an unknown flag at 16.75 us and the token queue of tier-2 at 33.9 us.

The unknown AXI4 handshake that stopped ``netlist_one_band`` about 7,500 cycles after reset was
traced in the netlist of the first run of the third attempt below. The fan-in cone of
``m_axi_awvalid`` was dumped for 350 cycles before the failure and followed back from the first
unknown value, cycle by cycle, through the voted request slice of ``u_mem``, the retirement state of
``u_pcrd``, the dispatcher and the voted state of engine 7, to the ``err_unc_q`` flag of the
engine's beat queue (``g_eng[7].u_engine.u_mq.u_wr.u_beat_fifo``). That flag turned unknown when
the queue gave out the first beat of the engine's first codeword, which held 11 bytes. The five
unused lanes of that beat came from the packer ``u_mq.u_rec.pack_q``, which had no reset and had
never been written, so the check bits of the word were unknown and so was the syndrome. In RTL the
same flag was unknown, but every use of it sits in an ``if`` that takes an unknown condition as
false, so the RTL from X passed. In gates the flag reached the engine's voted control and, one
unit after another, the memory master's handshake. Clearing the packer in reset removes the
unknown, and the same check in RTL then found two more cases of the kind in tier-2, which are
cleared in reset too (third rule above).

You can repeat such a trace with two files of ``dv/netlist``. ``x_dump.sv``, added to the simulator
command of a netlist plan, dumps every net of the flat netlist between the cycles given by
``+XDUMP_FROM`` and ``+XDUMP_TO`` into ``+XDUMP_FILE``. ``x_trace.py`` then takes the netlist, the
dump, the unknown net, the time of its first unknown value and the cell models. It follows the
inputs that turned unknown at the same time, steps back one clock edge at every flop, and prints the
places where the unknown began, such as a flop that was already unknown when the dump started or a
gate whose known input let an older unknown through. Both run in a few minutes on the whole block.

Results of the netlist tests on the netlist of ``make synth`` of commit ``39f3ce3``
(1,791,498 cells), in the simulator. The times are wall times of the whole target, and the memory
is the peak of the target.

======================= ====================================================== ==== ======
target                  result                                                 time memory
======================= ====================================================== ==== ======
``make netlist-check``  failed, 8 passed, 57 failed: ``m_axi_awvalid`` unknown 11 s 2.3 GB
                        from cycle 24 to the end at cycle 80, every other
                        control output known
``make netlist-top``    failed, both plans: unknown handshake of the memory    58 s 2.6 GB
                        port from 41,107 ps, no codestream
``make netlist-xstart`` passed, 2,031 bytes equal to the model's               45 s 1.2 GB
======================= ====================================================== ==== ======

Both netlist failures have one cause in the codestream unit's writer
(``u_cs.u_writer``). Its burst room ``wr_room_q`` is cleared in reset, but from the first edge
after reset it loads, in every cycle, a value computed from the staging area end
``u_cs.u_tile.area_end_q``, which has no reset and stays X until a tile-part base and area size are loaded. In RTL the
condition of that ``if`` is X, which takes the ``else`` branch and loads a known page limit, so the
RTL from X passes. In gates the room turns X at the first rising edge after the reset
synchronizer releases, so ``wr_can_issue`` and then ``wr_aw_pending_q`` turn X two edges later,
and ``m_axi_awvalid`` follows through the memory master and the port slice at the eighth rising
edge after ``rst_n`` rises. The expected value is a known low ``m_axi_awvalid`` in every cycle
after reset. A reset of ``area_end_q``, or a room that is loaded only once the area end is known,
would remove the unknown.

The earlier count of 4 corrections for 5 flips came from the flip, not from the dispatcher. In the
netlist the three copies of the dispatcher slot control word share one D net
(``u_disp._064369_`` for bit 0 of slot 0), while the other four targets have a D net per copy.
Forcing the D pin of one copy therefore flipped all three, and nothing was left to correct. The
dispatcher counts a corrected disagreement of every slot control word (``slot_vote_err`` into
``COR_COUNT[5]``). The plan now forces the flop's output, which belongs to that copy alone, and on
the netlist of the final RTL it counts one correction for each of the five flips.

Equivalence of the whole block
------------------------------

``make equiv`` has failed on every whole-block netlist it was given, so the whole block's netlist
is not proved equal to its RTL.

============================================= ===============================================
netlist                                       result of ``make equiv EQUIV_REUSE=1``
============================================= ===============================================
the 249 ps run                                failed: ``INCONCLUSIVE``, no answer within the
                                              1,800 s budget, peak 10.0 GB
the RTL before the voted queues               failed: stopped after 794 s without an answer
the current RTL                               not run
============================================= ===============================================

The target stays in the flow, outside CI. The netlist tests (``make netlist-check`` and
``make netlist-top``) run on this whole-block netlist, and this proof is the only check that ties
their results to the RTL, so removing the target would hide that gap rather than close it. The
layout does not depend on it, because each unit's synthesized and routed netlists are proved in
that unit's own layout target. To try again, you can give a longer budget (``EQUIV_BUDGET_S``) on
a quiet machine.

Not run
-------

The whole block's layout, which is far past 40,000 cells, and simulation of the routed netlists
were not run. The logic of ``ij2_top`` outside the units (the port slices, the reset synchronizer
and the stages ``u_pix_ev``, ``u_eoc`` and ``irq``) has no file list of its own, so ``make pnr``
lays out none of it.
