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
corners                          ``WC`` or ``BC`` is missing from ``IJ2_CORNERS``, or a corner is
                                 not timed in a mode of its own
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
corners                         ``WC`` (slow, for the flow's own steps) and ``BC`` (fast),
                                each timed in a mode of its own (``IJ2_CORNERS``)
macros                          those the netlist instantiates, from the platform's LEF
                                and Liberty files, with a 2 um placement halo
core utilization                45 %, or 25 % where the 2,048-word macro (167 um tall) is
                                used, or 15 % for ``ij2_mem`` whose 3,700 port bits
                                need a long edge
pins                            on every track of M4 and M5
timing repair                   every failing end, with a 10 ps hold margin
port clock                      ``clk_io`` follows the clock tree of its own corner in
                                every step and in the sign-off
=============================== ========================================================

The layout inserts a few thousand hold buffers in each unit. They pad short paths between flops,
such as a flop that feeds itself through its enable, which at the fast corner are shorter than the
hold time plus the 10 ps margin of the repair. Because the port clock follows the tree, input
paths are padded only as much as paths between flops, and keep their setup time.

The tree reaches the registers about 150 ps later at the slow corner than at the fast one, and
the flops of a neighbouring unit sit on the same tree at the same corner. Each corner is therefore
timed in a mode of its own, read from the same constraints, and the port clock of each mode spans
the soonest to the last late arrival of its own corner's tree. With one mode for both corners the
port clock spanned the fast corner's soonest arrival and a slow corner arrival, so a fast-corner
output hold check captured at a slow-corner latency and a slow-corner output setup check at the
fast corner's soonest arrival. The flow's own ``CORNERS`` is left unset, because it would put both
corners into one mode, and the port clock hook builds the modes from ``IJ2_CORNERS``
(``tools/README.rst``).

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

Slacks are in ps.

Synthesis of the whole block (``make synth``) on commit ``53d33b9`` gave 1,766,636 cells, 293,090
registers and 352,116 um2, and misses 450 MHz in its estimate by 40 ps, from the register unit's
frame state into its frame counter (``u_regs/u_frame.u_state`` to ``u_regs/u_frame_count``). The
best figure, -16 ps, came from commit ``bb04f66``, one DWT change earlier, on the DWT's horizontal
9/7 lifting product (``u_dwt/u_horz.u_lift97.sum4_s10`` to ``prod4_s11``). Neither path changed in
RTL between the two runs, and the worst path of the whole block moves from unit to unit by a few
tens of ps with any change elsewhere. Every unit meets the clock in its own synthesis (the last
column of the layout table), and the timing of the whole die adds the wire across it. The last
steps, each aimed at the worst path of the run before, gave:

============================================================================ =============
change                                                                       whole block
============================================================================ =============
none (frame state written only on a change, through a 40-bit compare)        -222
frame and bank state of ``u_regs/u_frame`` written every cycle               -138
last layer's rate registered ahead of the padding budget of ``u_cs/u_pad``   -62
coded block size held in the engine's setup voter                            -55
DWT staging reader's head buffer index registered                             -104
rate allocator's layer rate selected a budget step ahead                     -36
the same, with the codestream unit's tile-part base cleared in reset         -16
the same, with the DWT reader's index loaded only from a queue head          -40
============================================================================ =============

The DWT step moved the worst path into rate control, whose RTL had not changed, which shows the
spread of the estimate. The whole block is not laid out, because it is far past 40,000 cells.

Layout of each unit (``make pnr-unit-<unit>``), under the unit budgets of the current constraints
and the port clock per corner. The register unit and the DWT were laid out on commit ``53d33b9``,
and the engine, rate control and the codestream unit on commit ``bb04f66``, whose RTL of these
units is the current one. The pixel input, the coefficient store, the dispatcher, tier-2 and the
memory master were laid out on commit ``8a10f7e``, whose RTL of these units and flow settings are
the current ones, and their sign-off was run again with the current ``syn/signoff.tcl``. Every
unit routes every net with no router DRC violation and has its synthesized and routed netlists
proved equal to its RTL. Every unit but the DWT passes. The DWT misses slow-corner hold by 3.7 ps,
and its layout on the RTL before the last two DWT changes met it with 4.5 ps, so ``make pnr``
fails. Cells include the buffers of the layout and exclude taps and fill. The synthesis slack is
the estimate of ``make synth-unit-<unit>``, which the layout target runs first.

========== ======= ======= ===== ===== ===== ===== ======= === =========== =====
unit       cells   die     WC    WC    BC    BC    routed  DRC equivalence synth
                   (um2)   setup hold  setup hold  nets                    slack
========== ======= ======= ===== ===== ===== ===== ======= === =========== =====
ij2_pix    152,998 45,303  336.7 44.5  593.0 16.5  154,855 0   proved      5
ij2_dwt    130,559 94,652  182.7 -3.7  475.4 9.2   134,503 0   proved      21
ij2_cstore 154,664 47,561  194.2 53.9  515.0 20.9  156,908 0   proved      7
ij2_disp   91,269  27,832  273.9 39.6  480.1 13.6  92,381  0   proved      2
ij2_engine 87,729  46,086  232.2 49.9  502.7 16.3  90,502  0   proved      6
ij2_pcrd   310,744 128,512 164.3 38.9  326.8 12.4  316,973 0   proved      36
ij2_t2     96,466  89,842  111.9 58.5  333.4 20.7  98,505  0   proved      33
ij2_cs     81,744  62,906  75.1  42.4  175.3 11.7  84,337  0   proved      5
ij2_mem    48,093  38,373  173.4 25.7  288.4 10.1  51,321  0   proved      5
ij2_regs   97,795  24,889  195.1 58.0  333.4 21.7  99,078  0   proved      1
========== ======= ======= ===== ===== ===== ===== ======= === =========== =====

Because the budgets add up at every border, these layouts together time every path between two
units, except the wire between the two pins, for which each such path keeps at least 50 ps. Only
the whole-block synthesis estimate times that wire.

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

Results of the netlist tests on the netlist of ``make synth`` of commit ``53d33b9``
(1,766,636 cells), in the simulator:

======================= ===========================================================
target                  result
======================= ===========================================================
``make netlist-check``  passed, 65 passed, 0 failed
``make netlist-top``    passed, both plans: 2,031 bytes equal to the model's, and
                        2,859 bytes equal with five copy flips (7 minutes, 4.0 GB)
``make netlist-xstart`` passed on commit ``53d33b9``, 2,031 bytes equal to the model's
======================= ===========================================================

On the netlist of commit ``39f3ce3`` both netlist tests failed. The codestream unit's tile-part
base had no reset, and the staging area end that is summed from it made the writer's burst room
and then ``m_axi_awvalid`` unknown eight cycles after reset. The base is now cleared in reset. On
the RTL of commit ``bb04f66`` ``make netlist-xstart`` failed on the DWT reader, which loaded the
row queue's head while the queue was empty. It now loads it only from a head.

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
