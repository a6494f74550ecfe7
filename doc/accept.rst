Acceptance results
==================

The three acceptance results of the requirements (throughput, rate control and upsets) are
measured at the top level, on the top-level testbench of ``doc/units/tb.rst``, with the same
sensor, sink, host, memory and upset injector models. The runs live in ``dv/accept``. They add
no model of their own to the testbench. A probe bound into ``tb_top`` watches the pixel inputs and
the codestream output, a second probe bound into ``ij2_disp`` counts the coding cycles of every
engine from its start and result pulses, and small bound modules perform the directed upsets that
the seeded injector cannot aim. Expected codestreams come from the reference model
(``doc/units/model.rst``), and every codestream is decoded with FFmpeg.

Results
-------

The table gives every figure with the set that measured it. The quick set is part of ``make test``
and the long set runs on request. Sizes are per band, in 256 x 256 tiles.

========================== ============================ ======================= ==================== ===========================================
figure                     target                       measured                make target          what was run
========================== ============================ ======================= ==================== ===========================================
pixel input held off       under 1 % of cycles          4 of 2,178,844 cycles   ``test-accept-long`` 512 x 512, four tiles, four bands
engine utilization         reported                     76.3 % (400 jobs)       ``test-accept-long`` the same run, first start to last result
lossless output            equal to the model, decodes  all four bands equal    ``test-accept-long`` the same run
budget use at 3.75:1       at most 100 %, at least 98 % 98.94 % to 99.95 %      ``test-accept-rate`` 512 x 512 (four tiles), ``LAYER_RATE0`` 819
budget use at 7.5:1        at most 100 %, at least 98 % 99.12 % to 99.96 %      ``test-accept-rate`` 512 x 512 (four tiles), ``LAYER_RATE0`` 409
PSNR at 3.75:1             at most 0.2 dB below model   45.751 dB, model 45.824 ``test-accept-rate`` the same run
PSNR at 7.5:1              at most 0.2 dB below model   36.791 dB, model 36.806 ``test-accept-rate`` the same run
budget use, 256 x 256      at most 100 %, at least 98 % 99.20 % and 99.60 %     ``test-accept``      one tile at 3.75:1 and 7.5:1, equal to the model
PSNR, 256 x 256            at most 0.2 dB below model   -0.148 dB and +0.001 dB ``test-accept``      the same runs
eight layers, held off     under 1 % of cycles          0 cycles                ``test-accept-rate`` ``rate_throughput_256``, ``_2048`` and
                                                                                                     ``_strip``
eight layers, budgets      no layer over its budget     none over               ``test-accept-rate`` the same runs, all twelve codestreams equal
                                                                                                     to the model
allocation, 256 x 256      at most 147,456 cycles       33,777 to 37,949        ``test-accept-rate`` ``rate_throughput_256``, 2 sizing runs
allocation, 2048 x 32      at most 147,456 cycles       83,194 to 155,570,      ``test-accept-rate`` ``rate_throughput_2048``, 2 sizing runs,
                                                        missed                                       two of four tiles over
allocation, 16384 x 32     at most 147,456 cycles       91,899 to 206,742,      ``test-accept-rate`` ``rate_throughput_strip``, eight 2048 x 32
                                                        missed                                       tiles a band, 2 or 3 sizing runs, 30 of
                                                                                                     32 tiles over
upsets, identical output   at least 99.5 %              100 % (2,000 of 2,000)  ``test-accept-long`` ``upsets_00`` to ``09``, 200 upsets each, four
                                                                                                     bands of 128 x 128, 5/3 and 9/7 in turn
upsets, rest logged        logged and decodable         no output changed       ``test-accept-long`` the same runs
upsets, slowest tile       at most 1.5 x fault-free     1.006                   ``test-accept-long`` the same runs
upsets, hangs              none                         none                    ``test-accept-long`` the same runs
upsets, quick set          at least 99.5 %              100 % (50 of 50)        ``test-accept``      ``upsets_00`` and ``01``, 25 upsets each on four
                                                                                                     bands of 64 x 64
MQ interval upset          corrected, output unchanged  corrected, unchanged    ``test-accept``      ``mq_interval_upset`` below
AXI error, two fenced      logged, output decodes       logged, decodes         ``test-accept``      ``axi_error_two_fenced`` below
datapath silent corruption reported                     6 of 400 flips (1.5 %)  ``test-accept-long`` ``datapath_000`` to ``399``, 64 x 64 band, 5/3
                                                                                                     and 9/7 in turn
datapath hangs, no decode  listed as known issues       none                    ``test-accept-long`` the same runs
datapath, quick set        reported                     0 of 24 flips (0 %)     ``test-accept``      ``datapath_000`` to ``023``
========================== ============================ ======================= ==================== ===========================================

The throughput run on 512 x 512 per band held each input off for at most 4 of about 2.18 million
cycles (0.0002 %), and every codestream equals the model's. The run on 256 x 512 per band (two
tile rows), now in the long set, gave the same 4 cycles of 1,089,510 and 75.1 % engine
utilization. The run on 128 x 512 per band (two tile rows of 128 x 256 tiles), also in the long
set now, held band 1 off for 4 cycles and band 3 for 3 of about 545,000 (0.0007 %), with 73.0 %
engine utilization over 152 jobs. The quick run on 64 x 512 per band (two tile rows of 64 x 256
tiles) held band 1 off for 4 cycles and band 3 for 3 of about 275,000 (0.0015 %), with 68.6 %
engine utilization over 152 jobs, and ended after 444,949 cycles. On commit b71f0b4 it held no
input off at all, with 70.6 % engine utilization, and ended after 436,293 cycles.

The upset and datapath campaigns ran ``upsets_00`` to ``upsets_09`` and ``datapath_000`` to
``datapath_399`` of the long set on commit 04777bd, with the list of targets generated from that
RTL, started as ``run_accept.py --set long`` with those runs only, four at a
time, in about 11 minutes. Every upset run applied its 200 upsets, 2,000 in all, and a draw of a
target that held nothing to flip was drawn again. All 2,000 upsets left the output equal to the
model's, no run logged an event or hung, and no tile-part left later than 1.002 times its
fault-free time. 580 stores and voted registers took upsets, and the 25 that took none held no
word whenever their turn came, mostly event queues, which fill only after a fault, and staging
queues. Of the 400 datapath flips, 397 left the codestream equal to the model's and 3 changed it
without an event (0.75 %): the vertical lifting's even-row state (``u_dwt.u_vert.state_even_q``),
the position tag of the horizontal 9/7 lifting (``u_dwt.u_horz.u_lift97.meta_q``) and an engine's
job word (``g_eng[3].u_engine.job_q``). None left an undecodable codestream and none hung. The
campaigns meet the requirement.

On the release RTL (the RTL of commit bc44d91) the same campaigns, started the same way four at a
time, gave 2,000 of 2,000 upsets with output equal to the model's, no event, no hang and no
tile-part later than 1.006 times its fault-free time, with 603 stores and voted registers hit and
25 that held no word when drawn. The target list then held 3,030 registers and stores, because the
engine's and the DWT's control registers had been voted. Of the 400 datapath flips, 394 left the
codestream equal to the model's and 6 changed it without an event (1.5 %): three 9/7 sample values
of the vertical lifting (``x_q`` twice, ``prev_y2_q``), a segment beat of the coefficient store
(``u_cstore.u_seg.beat_q``), a stage valid bit of an engine's MQ coder
(``g_eng[7].u_engine.u_mq.m1_valid_q``) and tier-2's header stuffing count
(``u_t2.u_packet.u_header.u_hdr.stuff_cap_q``). None left an undecodable codestream and none hung.
The last two are among the plain control registers listed below.

The same campaigns on commit 12f3d52, one step earlier than 04777bd, gave the same upset result (slowest tile
1.177) and, of the 400 flips, 395 unchanged, 4 silent and one hang: a flip of a valid bit of the
vertical 9/7 lifting pipeline (``u_dwt.u_vert.u_lift97.valid_q``, ``datapath_269``) left the
line counters behind it waiting. Those valid bits are now voted (``doc/units/dwt.rst``). The
flip of the codestream packer's accumulator that left an undecodable codestream on earlier RTL
(``datapath_396``) cannot recur, because the packer's byte lanes are now coded.

The campaigns of commit b71f0b4, before the histogram allocation and the module splits, are
described below with their tables.

The upset campaign ran ``upsets_00`` to ``upsets_09`` of the long set on the RTL of commit
b71f0b4, with its list of targets generated from that RTL. The runs were started
as ``run_accept.py --set long`` with the upset and datapath runs only, three at a time, and the
whole invocation took about 20 minutes. Every run applied its 200 upsets, 2,000 in all, and a draw
of a target that held nothing to flip was drawn again. All 2,000 upsets left the output equal to
the model's, no run logged an event or hung, and no tile-part left later than 1.001 times its
fault-free time. The campaign meets the requirement.

By kind, 727 upsets went to SECDED RAMs, 60 to FIFO stores, 161 to FIFO pointers, 184 to coded
words in flops (the queue heads, the reorder buffer's entries and the RAM read registers), 365 to
voted words and 503 to voted bits. By unit, the engines took 1,019, the register unit 274, the
dispatcher 121, tier-2 108, the coefficient store 101, the codestream unit 86, the memory master
74, rate control 67, the DWT 62, the pixel input 58 and the port slices of the block's edge 30.
554 stores and voted registers took upsets. The 24 that took none held no word whenever their
turn came, mostly the event queues of the engines, rate control, tier-2 and the codestream unit,
which fill only after a fault, and staging queues of the pixel input, the DWT and the coefficient
store's writer.

The datapath campaign ran ``datapath_000`` to ``datapath_399`` of the long set in the same
invocation, on the same RTL and its list of 3,282 registers. Every run flipped exactly one bit.
393 left the codestream equal to the model's, 3 changed it without an event (a silent-corruption
rate of 0.75 %), 3 changed it and logged events or were corrected, and 1 left a codestream that
ffmpeg cannot decode. None hung. The table gives the flips and outcomes per unit.

=========== ===== ========= ====== ====== =========== ================================================
unit        flips unchanged event  silent undecodable flips by instance
=========== ===== ========= ====== ====== =========== ================================================
g_eng       195   191       2      2      0           ``u_t1cm`` 131 (2 silent), ``u_mq`` 48 (2 with
                                                      events), engine 16
u_pcrd      64    64        0      0      0           ``u_alloc`` 50, ``u_hull`` 9, ``u_ret`` 4, other 1
u_dwt       44    43        1      0      0           ``u_vert`` 28 (1 with an event), ``u_horz`` 15,
                                                      ``u_rowbuf`` 1
u_disp      29    29        0      0      0           ``u_retry_q`` 10, ``u_slots`` 9, ``u_events`` 5,
                                                      other 5
u_cstore    25    25        0      0      0           top 21, ``u_quant`` 3, ``u_wr`` 1
u_t2        16    16        0      0      0           ``u_size`` 7, ``u_header`` 5, ``u_regs`` 3,
                                                      ``u_seg`` 1
u_cs        11    9         0      1      1           ``u_pack`` 3 (1 silent, 1 undecodable),
                                                      ``u_writer`` 3, other 5
u_pix       5     5         0      0      0           the lanes 5
u_regs      2     2         0      0      0
u_mem       1     1         0      0      0           ``u_rd`` 1
port slices 8     8         0      0      0           host, memory and pixel port slices and the
                                                      pixel event stage
=========== ===== ========= ====== ====== =========== ================================================

The silent flips hit the window of the context modeler twice (``u_t1cm.u_win.cur_s_q`` in
``datapath_118`` and ``u_t1cm.u_win.prow_sig_q`` in ``datapath_348``) and the byte packer's
accumulator of the codestream unit (``u_cs.u_pack.pack_acc_q``, ``datapath_250``). Another flip of
that accumulator (``datapath_396``) left a codestream that ffmpeg cannot decode, with nothing
logged. Two flips of the MQ record unit's CRC
register (``u_mq.u_rec.crc_q``, ``datapath_225`` and ``291``) logged events for their blocks, and a
flip of a valid flag of the vertical lifting (``u_dwt.u_vert.valid_b_q``, ``datapath_363``) logged
an event. The flips are drawn evenly over the bits, so small units take few of them. An earlier run
of the same campaign on commit cb88958, before the queue heads and port slices were merged, gave
5 silent flips of 400 (1.25 %) and one hang (a flip of the packer's fill count), whose run
passed on commit b71f0b4 because the draw follows the list.

The quick set (``make test-accept``) passed all 34 checks in ``.ci/run`` on commit b71f0b4. Its 50
upsets left the output identical, and none of its 24 datapath flips changed the output. The
throughput runs of the long set were not run again on this RTL, so their figures above come from
earlier RTL. The runs of ``make test-accept-rate`` were run on commit 954cd4d, which allocates
layer by layer, and again on commit adc4acd, which allocates all layers at once. The figures above
are those of commit adc4acd, and the section on rate control at the full input rate gives both.
The figures of the two rate runs at 256 x 256 come from ``make test-accept`` on commit adc4acd.

Both rate runs at 512 x 512 give codestreams equal to the fixed-point model's byte for byte, so
the hardware allocates exactly by the rate control rules. The floating-point model allocates by
exact tier-2 trials instead, and the hardware stays within 0.08 dB of it (-0.073 dB at 3.75:1 and
-0.015 dB at 7.5:1). On commit 954cd4d the same runs gave +0.030 dB and -0.001 dB, with budget
use of 99.92 % to 99.98 % and 99.86 % to 100.00 %.

How the figures are measured
----------------------------

Throughput
~~~~~~~~~~

Four bands carry synthetic 12-bit scenes, lossless 5/3 with five levels and one layer, in
256 x 256 tiles. Each sensor offers a sample on 12 % of cycles, drawn at random every cycle,
which is 54 Msample/s at 450 MHz and slightly above the 50 Msample/s of one band. The memory model
answers reads after 120 cycles, and the sink refuses 30 % of cycles. For each band the probe counts
the cycles with ``tvalid`` high and ``tready`` low from the band's first SOF to its last sample,
and divides them by the length of that span. Engine utilization is the sum of the cycles in which
each engine holds a started job without a result, over eight times the span from the first start
pulse to the last result. Every codestream must equal the model's byte for byte and decode to the
input.

The scenes come from ``dv/accept/scenes.py``: fractal terrain over an illumination gradient,
fields with sharp edges, a river, soft cloud and sensor noise, each fixed by its seed. You can write
one as a 16-bit PGM file::

    python3 dv/accept/scenes.py --width 512 --height 512 --seed 1 scene.pgm

Rate control
~~~~~~~~~~~~

One band is coded with the fixed-point 9/7, five levels and one layer, at ``LAYER_RATE0`` of
``floor(12 * 256 / ratio)``: 819 for 3.75:1 and 409 for 7.5:1. The ``QSTEP`` words are the model's
steps for a base step of 8. The budget of a tile is ``floor(A * LAYER_RATE0 / 2048)`` bytes, with
``A`` the tile's sample count, and it covers the tile-part from the first byte of SOT to the last
byte of its packets, which is the tile-part's ``Psot``. The run walks the received codestream from
SOT to SOT and requires every ``Psot`` to be at most the budget and at least 98 % of it. The
codestream is decoded with FFmpeg, and its PSNR must be no more than 0.2 dB below that of the
model's floating-point 9/7 encoder at the same steps and budget. The fixed-point model's PSNR is
reported beside it. Because the model allocates by the same rate control rules as the hardware,
the codestream must also equal the fixed-point model's byte for byte.

Rate control at the full input rate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three runs code four bands at the sensor rate of the throughput run, with 120-cycle memory and
30 % output backpressure, in the fixed-point 9/7 with five levels, eight budgeted layers, LRCP and
SOP. The cumulative layer rates are 13, 26, 51, 102, 205, 307, 409 and 819, from about 236:1 down
to 3.75:1. The runs are in the long set, and ``make test-accept-rate`` runs them with the two rate
runs at 512 x 512.

========================= ============ ===================================================
run                       per band     tiles
========================= ============ ===================================================
``rate_throughput_256``   256 x 256    one 256 x 256 tile
``rate_throughput_2048``  2048 x 32    one tile of the 2,048-sample size, 32 rows tall
``rate_throughput_strip`` 16384 x 32   eight 2048 x 32 tiles in one tile row
========================= ============ ===================================================

The 2,048-sample runs place eight 4 MB slots at 0x0100_0000 and the staging area at
0x1000_0000. Each staging buffer holds T lines of the image, which is 8 MB for 2,048 samples
(``STAGE_LOG2`` 23) and 64 MB for 16,384 samples (``STAGE_LOG2`` 26), so the twelve buffers of the
strip end at 0x4000_0000.

Each run checks the following:

- Every codestream must equal the model's byte for byte and decode.
- Each layer's size is read from the codestream. In LRCP the SOP marker of the first packet of
  layer ``l + 1`` ends layer ``l``, and ``Psot`` ends the last one. No layer may exceed its
  budget. The run logs every tile's sizes against their budgets and reports the lowest and
  highest use of every layer.
- The pixel inputs are measured per band as in the throughput run, and a band held off 1 % of
  cycles or more fails the run. This is the throughput figure of the requirements, which is
  stated for the lossless case. It is applied unchanged here because a rate control that falls
  behind reaches the sensors only by holding off their inputs. Note that the whole tile row of
  these runs fits in one staging buffer, so within one frame a slow allocation delays the output
  but does not hold the inputs off. The run also reports the cycle at which the inputs end and the
  cycle at which the last tile-part leaves.
- The allocation time of every tile must not exceed the band-tile period at the full input rate,
  2.25 cycles per sample of the tile (147,456 cycles for 256 x 256 and for 2048 x 32).

The probe ``dv/accept/ij2_acc_alloc.sv`` is bound into ij2_pcrd by its port names. It times each
tile from its end-of-tile token on ``disp_ret`` to its tile message in emit mode on
``pcrd_tile``, matched by slot. It also counts the sizing messages in between, notes when the
first of them is taken, and counts the cycles in which a message of the tile waits on
``pcrd_tile`` for tier-2. The four bands end their tiles together, so a tile whose token arrives
while rate control is still busy with an earlier tile is charged only from the earlier tile's emit
message on. This time is the allocation time of the tile, and the run logs it beside the full time
from the token.

The following figures were measured by ``make test-accept-rate``, first on commit 954cd4d, which
allocates layer by layer, and then on commit adc4acd, which allocates all layers at once. The wait
for tier-2 was counted on commit adc4acd only.

.. list-table::
   :header-rows: 1
   :widths: 22 38 20 20

   * - run
     - figure
     - commit 954cd4d
     - commit adc4acd
   * - ``rate_throughput_256``
     - allocation cycles per tile
     - 105,887 to 254,030
     - 32,666 to 37,544
   * - ``rate_throughput_256``
     - tiles over 147,456 cycles, sizing runs
     - 2 of 4, 2 to 5 runs
     - 0 of 4, 2 runs
   * - ``rate_throughput_256``
     - lowest and highest budget use
     - 97.36 % and 100.00 %
     - 95.19 % and 99.60 %
   * - ``rate_throughput_256``
     - inputs end, last tile-part leaves
     - 546,794 and 1,479,358
     - 546,794 and 1,074,457
   * - ``rate_throughput_2048``
     - allocation cycles per tile
     - 286,563 to 413,375
     - 83,303 to 159,901
   * - ``rate_throughput_2048``
     - tiles over 147,456 cycles, sizing runs
     - 4 of 4, 2 or 3 runs
     - 2 of 4, 2 runs
   * - ``rate_throughput_2048``
     - wait for tier-2 per tile
     -
     - 0 to 73,837 cycles
   * - ``rate_throughput_2048``
     - lowest and highest budget use
     - 98.08 % and 99.76 %
     - 98.66 % and 99.64 %
   * - ``rate_throughput_2048``
     - inputs end, last tile-part leaves
     - 546,794 and 2,104,598
     - 546,794 and 1,348,888
   * - ``rate_throughput_strip``
     - allocation cycles per tile
     - 266,953 to 590,231
     - 89,845 to 205,988
   * - ``rate_throughput_strip``
     - tiles over 147,456 cycles, sizing runs
     - 32 of 32, 2 to 4 runs
     - 30 of 32, 2 or 3 runs
   * - ``rate_throughput_strip``
     - wait for tier-2 per tile
     -
     - 0 to 83,077 cycles
   * - ``rate_throughput_strip``
     - allocation cycles less the wait for tier-2
     -
     - 77,686 to 127,538
   * - ``rate_throughput_strip``
     - lowest budget use of layers 0 to 6, of layer 7
     - 96.88 % and 53.20 %
     - 94.95 % and 53.21 %
   * - ``rate_throughput_strip``
     - highest budget use
     - 100.00 %
     - 99.64 %
   * - ``rate_throughput_strip``
     - inputs end, last tile-part leaves
     - 4,375,033 and 15,043,276
     - 4,375,033 and 9,779,329
   * - all three
     - inputs held off, every band
     - 0 cycles
     - 0 cycles
   * - all three
     - codestreams equal to the model
     - 12 of 12
     - 12 of 12
   * - all three
     - wall time of the simulations
     - 26 s, 39 s, 210 s
     - 26 s, 33 s, 178 s

On commit adc4acd every 256 x 256 tile is allocated within its period in two sizing runs, and
``rate_throughput_256`` passes. The first sizing message of a tile leaves 4,110 to 5,222 cycles
after its end-of-tile token, so nearly all of the time is spent in the two sizing runs.

The 2048 x 32 tiles still miss, and both 2,048-sample runs are listed in
``dv/accept/KNOWN_ISSUES``. The first tile of each run starts while tier-2 is idle and takes
83,303 cycles (``rate_throughput_2048``) and 89,845 cycles (``rate_throughput_strip``). Once the
tiles queue up, each starts at the emit message of the tile before and finds tier-2 busy with that
tile. Its first sizing message then waits 65,204 to 83,077 cycles for tier-2 to take it, and the
tile takes 148,882 to 205,988 cycles. Without that wait no tile of the strip takes more than 127,538
cycles. The tiles with three sizing runs are the slowest. In the strip the output falls behind
with every tile, and the last tile-part leaves 5.4 million cycles after the inputs end, where it
left 10.7 million cycles after them on commit 954cd4d. A full 2048 x 2048 tile takes 338,511
cycles against its period of 9,437,184 in the unit testbench (``doc/units/pcrd.rst``).

On the release RTL (commit bc44d91, ``make test-accept-rate``) the three runs gave 33,777 to
37,949, 83,194 to 155,570 and 91,899 to 206,742 allocation cycles per tile, with two of four and
30 of 32 tiles over the period, tier-2 holding a first sizing message for up to 83,791 cycles, and
no input held off. The 512 x 512 runs gave the budget use and PSNR of the table unchanged.

The lowest use of layer 7 in the strip, 13,944 of 26,208 bytes on commit adc4acd, is tile 7 of
band 3. That tile codes to 13,948 bytes with every pass in its last layer, so the budget cannot be
filled. Tile 0 of band 2 (21,380 bytes) and tile 3 of band 0 (24,477 bytes) are limited in the
same way. The lowest use of the other layers, 94.95 %, is layer 0 of tile 4 of band 2 in the strip
(395 of 416 bytes). These runs set no lower limit on budget use.

Upsets
~~~~~~

Each campaign run codes a 128 x 128 frame on each of the four bands (64 x 64 in the quick set)
while the testbench's injector flips single bits at seeded times, so every pixel lane and staging
queue carries data. Even runs code the lossless 5/3, and odd runs the fixed-point 9/7 at 3.75:1
(``LAYER_RATE0`` 819), so the quantizer, the hull stack and the allocation of rate control hold
live data as well. The gap before each upset is drawn evenly from 1 to twice the span over the
upset count, where the span is the cycle at which the fault-free run sent its last tile-part, so
the upsets spread over the whole coding of the frame.

The targets are the SECDED-protected RAMs, the stores and pointers of the FIFOs, the coded words
held in flops and the copies of every voted register. The voted registers include the handshake
flags of every port slice at the block's edge, the interrupt and end-of-codestream stages of the
top, and the three chains of the reset synchronizer. The binds into the primitives register the
RAMs, FIFOs and voted registers of the elaborated design (``doc/units/tb.rst``). A RAM counts as
SECDED-protected when it lies in ``ij2_ram_secded`` or in a module that holds an
``ij2_secded_dec`` of its own. The coded words held in flops come from the generated list of the
datapath campaign below, which marks every register and array that holds a code word together with
its check bits (``coded_flop`` and ``coded_array``). They are the outcome store, the reorder
buffer's even, pending and held entries and the read register of its key RAM, the block summaries
of the coefficient store, the event log and its head register, and the read registers of two small
RAMs in the DWT and tier-2. A module generated from that list registers them with the injector and
flips their bits.

All targets are shuffled once into a deck with a fixed seed, and run ``k`` of a campaign of runs of
``n`` upsets takes the deck from position ``k * n``. Each target therefore takes the same number
of upsets to within one, and each unit and kind takes upsets in proportion to its targets. A
target with nothing to flip (a FIFO that holds no word within 500 cycles, a slot without a job)
waits for the next upset, and the next target of the deck is drawn instead. Every requested upset
is therefore applied, and a run fails when fewer are. A RAM or FIFO target flips a bit of the next
word written within 500 cycles, or else of a word that holds a value. A coded flop target flips
a drawn bit of its register or of a drawn word of its array.

A run without upsets and with the same seed gives the fault-free time at which every tile-part
leaves the output. A run counts as identical when its codestream equals the model's. A run whose
output differs must have logged events and must still decode, and each distinct block named in
its events counts as one upset with changed output. Every run must reach its end within three
times the fault-free cycles (the testbench watchdog), every tile-part must leave within 1.5 times
its fault-free time, counted from the start of the run, no engine may be fenced, and the
correction counters must account for every flipped RAM or FIFO word that was read back and every
flip of a bit-voted copy. A FIFO counts the flips of its pointer copies with its words, in the
memory source of its unit.

Two flips into different copies of one voted word within one scrub round leave it without a
majority, which the design logs as VOTE_UNC (``doc/interface.rst``). In a campaign run the host
takes the VOTE_UNC interrupt when the log holds the event, and the run is judged by its output
like any other. Outside the campaign the interrupt fails the run.

The campaign summary gives the upsets and their share for each target kind (``ram``, ``queue``,
``queue_ptr``, ``flop_store``, ``vote_word``, ``vote_bit``) and unit, beside the share of the
registered targets. It then lists every store and voted register with its upsets and the upsets
that fell in runs whose output changed, the eight engines' alike stores counted together, and
names every registered target that took none. The figures are in ``results.json`` under
``shares``, ``stores`` and ``unreached``.

Silent corruption in unprotected registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The targets of the datapath campaign are every register of the RTL that is neither voted nor part
of an SECDED word. ``dv/accept/dp_targets.py`` elaborates ``rtl/ij2_top.f`` with Yosys and
``read_slang``, flattens it and lists every flop by its hierarchical name and width, and every
array of flops by its shape. It drops the flops of ``ij2_vote_bit``, ``ij2_vote_word`` and
``ij2_regs_vote`` by their source module, and every flop and array that holds a code word with its
check bits. The memories of the macro models and the ROMs are not registers and are left out.

A code word is found by walking back from the code input of every ``ij2_secded_dec`` instance
through multiplexers, shifters and buffers. The walk stops at the first flop or read port it
reaches. A register counts as coded when its bits reach both data and check positions of the code
word (``{check, data}``), and a memory when the memories of its instance do, because a queue keeps
its check bits in an array of their own. The walk goes on through the D input of a coded register
and the write data of a coded memory, under the same rule. A queue computes its check bits from the
data as written, so the registers in front of its encoder reach data positions alone and stay in
the datapath list. The read registers of the macro models split a RAM word into columns and count
as soon as they are reached. You can write the list again with::

    python3 dv/accept/dp_targets.py

``dv/accept/dp_targets.txt`` starts with a line that names its generator, then a hash of the
generator, the file lists, the sources and the include files. ``datapath_target_list``, the first check of both sets,
passes when the hash matches. When it does not, the check elaborates the design again and fails
when the registers differ from the list. The list of commit b71f0b4 held 3,235 registers with
65,402 bits: 2,963 flops, 200 array elements and 72 arrays. It also holds the 6 coded registers
(691 bits) and 6 coded arrays (12,884 bits) of the upset campaign. Seven arrays of the ROI unit of the
coefficient store (2,552 bits) have more than one unpacked dimension, which the testbench cannot
index as a flat array, so they are listed but never flipped.

Each run codes a 64 x 64 band, the 5/3 and the 9/7 at 3.75:1 in turn, with the scene and traffic of
its fault-free reference. The script draws the cycle of the flip evenly over the reference up to
its last tile-part, and eight candidate bits evenly over all listed bits, from the run's seed
(500 plus its number). At that cycle a generated table flips the first candidate whose value
changes, by a hierarchical assignment into the register, so the flip lasts until the design
writes the register again. Each run flips exactly one bit, so its outcome belongs to that bit. The
outcome is unchanged (output equal to the model), event (output changed and an event logged),
silent (output changed, nothing logged), undecodable (the decoder rejects the codestream) or hung
(no codestream within the wait). A stuck engine is retried only when its slot watchdog expires,
after about 790,000 cycles at the reset values of WDOG_BASE and WDOG_BP, so a datapath run waits
1,000,000 cycles beyond three times the fault-free cycles before it counts as hung. The silent
share is reported per unit, per instance below it and overall, and does not fail the run. A hung
or undecodable run fails and is listed in ``dv/accept/KNOWN_ISSUES`` with its register.

The datapath list still holds registers that steer control rather than carry samples. A flip in
one of them can change the output without an event, as the tier-2 header's stuffing count
(``stuff_cap_q``) did in one campaign run. They are, by unit:

=========== ======================================================================================
unit        plain registers that steer control
=========== ======================================================================================
engine      the window's decision and pass flags and segment count, the context and MQ stage
            valid, pass, last and context fields, the byte-out and record lengths, the writer's
            burst address and the loader's request counters (left plain, because the engine meets
            the clock by only a few ps)
DWT         the event output select
dispatcher  the outgoing job word, the retirement words of the slots, the kill port, the result
            words and the descriptor queues ``u_new_q``, ``u_retry_q`` and ``u_reenc_q``
codestream  tile index, addresses and lengths of the tile and padding, the writer's slot, address
            and beat counters, the body lengths and positions with the flag of a piece past its
            codeword area, the re-encode descriptor, the read-back address and the output byte
            counts
coefficient the block geometry stages of ``u_blk`` and the position tags of the quantizer stages
store
rate        the hull builder's job word and indices, the allocator's tile word, the bin and pass
control     tags, block and segment indices and addresses, and the tile geometry
tier-2      the subband register of the locator, the tag-tree positions, sizes and bases, the
            header's stuffing counters, the record and segment addresses and lengths, the
            void flag and zbp of the record burst being issued, and the high-half step of the
            tile size
pixel input the buffer and line group of a taken beat, and the
and top     address and length words of the AXI4 address slices
=========== ======================================================================================

Corner cases
------------

The corner cases of the requirements that the unit and top-level tests do not reach are run in
both sets.

===================== =============================================================================
run                   content
===================== =============================================================================
mq_interval_upset     128 x 128 lossless band. 400 cycles after engine 0 starts its first job, one
                      copy of bit 15 of its bit-voted interval register A is flipped, and the run
                      checks that the engine was still coding. The codestream must equal the
                      model's, COR_COUNT must count the correction, and the log must stay empty.
axi_error_two_fenced  Two 512 x 256 lossless frames. In the first, two words loaded into block
                      memory bank 0 of engines 6 and 7 get two flipped bits each, one word per job,
                      so each engine faults twice and is fenced (FENCE reads 0xC0, four BLKMEM_UNC
                      and two FENCE events). The output must still equal the model's, because the
                      faulted jobs are retried. In the second frame the memory answers SLVERR to
                      the last coefficient row of block 24 (the last block) of tile 1. That block
                      must be logged once as COEF_RERR with band 0, tile 1, resolution 5, subband
                      HH and block 24, the codestream must equal the model's with that block sent
                      with zero passes, and both engines must stay fenced.
===================== =============================================================================

Findings
--------

The four upset runs that failed on the earlier list (``upsets_02``, ``04``, ``07`` and ``08``) now
pass. Three of them flipped the reorder buffer's even and held entry registers, which held plain
words at the time. These registers now hold code words, and the six upsets they took in this
campaign left the output identical. The fourth
flipped the memory master's read data register (``u_mem.u_rd.rd_r_data_q``), which carries no code
and was listed as coded only because the target walk passed through the write data of a coded
queue. It is a datapath register (``doc/units/mem.rst``) and now a target of the datapath
campaign.

Before the codestream unit's byte packer was protected, a single flip there could leave a band
without a codestream. In ``datapath_152`` a flip of the fill count made the sink take the band's
bytes as a transfer outside a codestream, nothing was logged, and the run ended on the testbench
watchdog. The packer now holds every byte lane as an SECDED code word and votes its fill count and
saved offsets (``doc/units/cs.rst``). ``datapath_396`` was run alone on that RTL with the target
list of the campaign, in which the lines of the fill count and the two saved offsets were pointed
at copies of their voter of the same widths so that the draw stayed the same. The same bit 83 of
the accumulator was flipped at cycle 14,536, and the codestream equalled the model's.

A stuck engine is noticed only when its slot watchdog expires. At the reset values of WDOG_BASE
and WDOG_BP, ``datapath_016`` of the campaign on the earlier target list took 658,599 cycles for a 64 x 64 band whose fault-free run takes
35,477, because one block waited that long for its retry.

The earlier datapath runs flipped the codeword beat queue of an engine, and the CRC_MISMATCH that
followed named resolution 0 and subband 0 instead of the block's own. That case is covered at the
top level by the ``crc_mismatch_<k>`` plans of ``doc/units/tb.rst``.

Running
-------

``make test-accept`` runs the quick set and ``make test-accept-long`` the long one, which is not
part of ``make test``. Both print every figure as it is measured, list the results in
``build/accept/<set>/results.json`` and end with ``N passed, N failed``. Every problem is printed
after the name of its check, such as ``model``, ``held_off``, ``layer_budget`` or ``alloc_time``.
An entry of ``dv/accept/KNOWN_ISSUES`` names a run and the check it may fail, and such a run is
reported as a known issue without failing the target only when it fails no other check. A listed
run that passes is reported, so that you can remove its entry. You can run single runs by name::

    python3 dv/accept/run_accept.py --sim "$SIM" --set quick --test rate_3_75_256x256

=============== ========================================================================================
set             runs
=============== ========================================================================================
quick           the target list check, throughput on 64 x 512 per band (two tile rows), rate control
                on 256 x 256 at both ratios, two upset runs of 25 upsets on four bands of 64 x 64
                (5/3 and 9/7), the two corner cases, 24 datapath flips on 64 x 64
long            the target list check, throughput on 128 x 512, 256 x 512 and 512 x 512 per band, rate
                control on 512 x 512 (four tiles) at both ratios, rate control with eight layers at
                the full input rate on 256- and 2,048-sample tiles and on a 16384 x 32 strip, ten
                upset runs of 200 upsets on four bands of 128 x 128 (2,000 upsets, 5/3 and 9/7 in
                turn), the two corner cases, 400 datapath flips on 64 x 64
=============== ========================================================================================

``make test-accept-rate`` runs only the two rate control runs of the long set and the three runs
with eight layers, ``ACCEPT_JOBS`` at a time. On the 8-core development machine, two at a time,
it takes about four minutes, most of it the strip (178 s to 210 s of simulation).

The quick set keeps one throughput run, on 64 x 512 per band. Each band offers a sample on 12 % of
cycles and has two tile rows, as in the wider runs, so the engines carry the same load per cycle
and the second tile row is taken in while the first is coded, which is what holds an input off.
The run checks the same figures as the wider runs (inputs held off under 1 % of cycles,
codestreams equal to the model's and decoded). Its inputs span about 275,000 cycles per band. It
took 688 s of wall time and 580 s of CPU in the simulator at a load average of 35 to 40, where the
run on 128 x 512 took 3,196 s at a load average near 45. The wider runs exist for their figures
and run in the long set only. The runs start with the most input samples first, a run with a
fault-free reference counting twice.

The work files of a run go to ``build/accept/<set>/<run>/``: the command file, the log and the
received and expected codestreams.
