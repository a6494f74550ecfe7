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
budget use at 3.75:1       at most 100 %, at least 98 % 99.92 % to 99.98 %      ``test-accept-rate`` 512 x 512 (four tiles), ``LAYER_RATE0`` 819
budget use at 7.5:1        at most 100 %, at least 98 % 99.86 % to 100.00 %     ``test-accept-rate`` 512 x 512 (four tiles), ``LAYER_RATE0`` 409
PSNR at 3.75:1             at most 0.2 dB below model   45.854 dB, model 45.824 ``test-accept-rate`` the same run
PSNR at 7.5:1              at most 0.2 dB below model   36.805 dB, model 36.806 ``test-accept-rate`` the same run
budget use, 256 x 256      at most 100 %, at least 98 % 99.92 % and 99.76 %     ``test-accept``      one tile at 3.75:1 and 7.5:1, equal to the model
PSNR, 256 x 256            at most 0.2 dB below model   -0.002 dB and -0.003 dB ``test-accept``      the same runs
eight layers, held off     under 1 % of cycles          0 cycles                ``test-accept-rate`` ``rate_throughput_256`` and ``_2048``
eight layers, budgets      no layer over its budget     none over, lowest use   ``test-accept-rate`` the same runs, all eight codestreams equal
                                                        97.36 % (256, layer 0)                       to the model
                                                        and 98.08 % (2048)
allocation, 256 x 256      at most 147,456 cycles       104,255 to 250,293      ``test-accept-rate`` ``rate_throughput_256``, 2 to 5 sizing runs
allocation, 2048 x 32      at most 147,456 cycles       282,965 to 407,973      ``test-accept-rate`` ``rate_throughput_2048``, 2 or 3 sizing runs
upsets, identical output   at least 99.5 %              100 % (1,980 of 1,980)  ``test-accept-long`` the ten runs of 200 on 256 x 256
upsets, slowest tile       at most 1.5 x fault-free     1.001                   ``test-accept-long`` the same runs
upsets, hangs              none                         none                    ``test-accept-long`` the same runs
MQ interval upset          corrected, output unchanged  corrected, unchanged    ``test-accept``      ``mq_interval_upset`` below
AXI error, two fenced      logged, output decodes       logged, decodes         ``test-accept``      ``axi_error_two_fenced`` below
datapath silent corruption reported                     12 of 31 flips (38.7 %) ``test-accept-long`` ``datapath_007`` to ``019`` and ``022`` to
                                                                                                     ``039``, 64 x 64 band, RTL before the W slices were coded
datapath, all forty runs   reported                     17 of 40 flips (42.5 %) ``test-accept-long`` the same, and ``000`` to ``006``, ``020``
                                                                                                     and ``021`` on earlier RTL, all before the W slices were coded
========================== ============================ ======================= ==================== ===========================================

The throughput run on 512 x 512 per band held each input off for at most 4 of about 2.18 million
cycles (0.0002 %), and every codestream equals the model's. The run on 256 x 512 per band (two
tile rows), now in the long set, gave the same 4 cycles of 1,089,510 and 75.1 % engine
utilization. The run on 128 x 512 per band (two tile rows of 128 x 256 tiles), also in the long
set now, held band 1 off for 4 cycles and band 3 for 3 of about 545,000 (0.0007 %), with 73.0 %
engine utilization over 152 jobs. The quick run on 64 x 512 per band (two tile rows of 64 x 256
tiles) held band 1 off for 4 cycles and band 3 for 3 of about 275,000 (0.0015 %), with 68.6 %
engine utilization over 152 jobs, and ended after 444,949 cycles.

The ten runs were made again on the current RTL, with the voted queues of the pixel input and
rate control, the coded slot words and write-data slices, and the new actions of tier-2 and the
codestream unit (``run_accept.py --set long`` with the ten upset runs, three at a time, at a load
average of 14 to 30). They applied 1,980 upsets (20 were skipped because the chosen queue held no
word), and every output equals the model's, with no event, no hang and no tile over 1.001 times
its fault-free cycles. By kind, 30.1 % of them went to SECDED RAMs, 18.8 % to FIFO words, 8.9 % to
FIFO pointers, 20.3 % to voted words and 21.9 % to voted bits. By unit, the engines took 686, the
register unit 306, the pixel input 203, the codestream unit 191, the coefficient store 171, the
dispatcher 110, the DWT 95, tier-2 86, the memory master 84 and rate control 48. The paragraphs
below give the earlier runs.

The campaign was run before on the design with protected queues, voted FSM states and the new
SECDED stores, where the injector registers 448 RAMs under SECDED (the FIFO stores among them), 184
voted words and 267 voted bit groups. ``upsets_00`` to ``03``
applied 797 upsets (three were skipped because the chosen queue held no word). Every output equals
the model's, nothing was logged, no engine was fenced and no tile took more than 1.001 times its
fault-free cycles. ``upsets_04`` to ``09`` were run later, on the design with the new actions
for uncorrectable queue words, the key copy of the reorder buffer, the voted request slices of the
memory master and the registered queue heads, each with the new spread. They applied 1,191 upsets
(nine were skipped because the chosen queue held no word), and every output equals the model's,
with no event and no tile over 1.002 times its fault-free cycles. By kind, 21.7 % of them went to
SECDED RAMs, 28.0 % to FIFO stores, 11.3 % to FIFO pointers, 19.8 % to voted words and 19.2 % to
voted bits. By unit, the engines took 410, the register unit 179, the pixel input 167, the
codestream unit 136, the coefficient store 105, the dispatcher 59, the DWT 48, tier-2 46, rate
control 38 and the memory master 3. ``upsets_09``, which raised VOTE_UNC in the campaign before
the queue protection, passed with no event.

``upsets_00`` and ``upsets_01`` ran with the earlier spread of the upsets, which drew every gap
from 1 to twice the frame's sample count over the upset count. Their 399 upsets therefore all
landed within the first 73,000 cycles, while the pixels were still coming in and before the first
engine started at cycle 114,195, so no engine RAM and nothing of rate control, tier-2 or the
codestream unit was flipped. Half of them went to the staging beat queues of the pixel input,
which are written on every cycle of the input. The spread now covers the fault-free run up to
its last tile-part (see below), and ``upsets_02`` and ``upsets_03`` ran with it. Their 398 upsets
landed as follows, given as upsets out of the registered targets of each kind in each unit.

========== ========= ========= ============= ========== =========
unit       SECDED    FIFO      FIFO pointers voted word voted bit
           RAM       store
========== ========= ========= ============= ========== =========
g_eng      68 of 304 22 of 32  23 of 32                 35 of 88
u_cs       11 of 7   19 of 7   5 of 7        0 of 2     1 of 2
u_cstore   6 of 5    10 of 7   5 of 7        4 of 20    6 of 12
u_disp     0 of 7                            4 of 8     21 of 38
u_dwt      4 of 16   6 of 7    4 of 7                   4 of 4
u_mem                                                   0 of 2
u_pcrd     0 of 5    0 of 16   5 of 16                  5 of 10
u_pix                37 of 15  10 of 15                 4 of 13
u_regs                                       63 of 135  0 of 1
u_t2       0 of 15   1 of 5    4 of 5        4 of 19    7 of 8
========== ========= ========= ============= ========== =========

By kind, 22.4 % of these upsets went to SECDED RAMs, 23.9 % to FIFO stores, 14.1 % to FIFO
pointers, 18.8 % to voted words and 20.9 % to voted bits. The reorder buffer and outcome store of
the dispatcher, the hull stack and block summaries of rate control, the tier-2 RAMs and the
rate-control FIFO stores took no upset in either run. The injector sends a RAM upset to a RAM
written in the last 2,000 ns whenever there is one, and these stores are written in short bursts
per block or per tile, so the RAMs written on every cycle take their share. Their protection is
tested by the directed plans of ``doc/units/tb.rst`` instead.

An earlier run of all ten runs, on the design before the queues were protected, gave 2,000 of
2,000 identical outputs. Two of its runs (``upsets_02`` and ``upsets_09``) raised VOTE_UNC when
two flips hit different copies of one configuration word within one scrub round, which the host
model then failed on. The host now takes a logged VOTE_UNC in a campaign run, and ``upsets_02``
passed in this rerun with no event.

The datapath runs reach only the output registers of the pipeline slices, because every FIFO word
is SECDED-protected and the memory master's request slices are voted (three copies reloaded from
their majority every cycle). The remaining targets are the write-data slices of the memory master
(``u_mem.u_wr.u_w_slice``, 145 bits) and of the pixel input (``u_pix.u_wr.u_w_slice``, 129 bits).

``datapath_007`` to ``019`` and ``022`` to ``039`` were run on the RTL before the write-data
slices were coded, with
``run_accept.py --set long --jobs 2``. Every one of the 31 flips was applied. 26 hit the memory
master's slice and 5 the pixel input's. 19 left the output unchanged and 12 changed it without an
event (38.7 %), 7 of them in the memory master and all 5 in the pixel input. None hung the block,
and every codestream decodes. The silent flips changed between 6 and 5,419 bytes of a codestream of
about 5,600 bytes. ``datapath_000`` to ``006``, ``020`` and ``021`` were not run again. They
ran earlier, with the request slices already voted, and hit the same two slices: 4 left the output unchanged and 5 changed it without
an event, with no hang and every codestream decoding. Over all forty runs 17 of 40 flips (42.5 %)
were silent.

Twelve of the 19 unchanged outputs come from a flipped codeword beat, which the block's CRC caught
when the codestream unit copied it: one CRC_MISMATCH was logged and the block was coded again.
The silent share was high because a write-data beat is written to memory as it leaves the slice,
and no later check covers a staging line or a coefficient row.

Both write-data slices now hold their beats with SECDED check bits and correct a single flip,
counted in COR_COUNT (``protect_ram_mem_w_slice`` and ``protect_ram_pix_w_slice`` in
``doc/units/tb.rst``). The datapath probe still forces the slice's output, after its decoder, so on
the current RTL a datapath run no longer models an upset of a register, and its result is not a
figure of the design. The registers left without protection, the read and response routing
registers of the memory master, have no module of their own for the probe to bind to, so no
datapath figure exists for the current RTL.

Both rate runs at 512 x 512 give codestreams equal to the fixed-point model's byte for byte, so
the hardware allocates exactly by the rate control rules. The floating-point model allocates by
exact tier-2 trials instead, and the hardware stays within 0.03 dB of it (+0.030 dB at 3.75:1 and
-0.001 dB at 7.5:1).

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

Two runs code four bands at the sensor rate of the throughput run, with 120-cycle memory and 30 %
output backpressure, in the fixed-point 9/7 with five levels, eight budgeted layers, LRCP and SOP.
The cumulative layer rates are 13, 26, 51, 102, 205, 307, 409 and 819, from about 236:1 down to
3.75:1. ``rate_throughput_256`` codes 256 x 256 per band (one 256-sample tile each), and
``rate_throughput_2048`` codes 2048 x 32 per band (one tile of the 2,048-sample size each, 32 rows
tall, so the run stays within an hour of simulation).

The pixel inputs are measured as in the throughput run and must be held off under 1 % of cycles.
Each layer's size is read from the codestream: in LRCP the SOP marker of the first packet of layer
``l + 1`` ends layer ``l``, and ``Psot`` ends the last one. No layer may exceed its budget, and the
lowest use of every layer is reported. Every codestream must equal the model's and decode.

A probe bound into ij2_pcrd by its port names times each tile from its end-of-tile token on
``disp_ret`` to its tile message in emit mode on ``pcrd_tile``, matched by slot, and counts the
sizing messages in between. The four bands end their tiles together, so a tile that waits for
the tile before it is charged only from that tile's message on. That allocation time must not
exceed the band-tile period at the full input rate, 2.25 cycles per sample of the tile (147,456
cycles for 256 x 256 and for 2048 x 32).

Both runs hold no pixel input off and keep every layer within its budget, and all eight
codestreams equal the model's. Both miss the allocation time (``dv/accept/KNOWN_ISSUES``). On
256 x 256, the tiles that need retries after the refill take 231,255 and 250,293 cycles, and the
two that need none take 104,255 and 127,690. The 2048 x 32 tiles carry 94 blocks each, about four
times the blocks per sample of a square tile, and take 282,965 to 407,973 cycles. A full
2048 x 2048 tile takes 1,076,266 cycles against its period of 9,437,184 in the unit testbench
(``doc/units/pcrd.rst``). The lowest layer use of the 256 x 256 run, 97.36 %, is layer 0 of
band 3, 405 of 416 bytes.

Upsets
~~~~~~

Each campaign run codes one band lossless while the testbench's injector flips single bits at
seeded times. The gap before each upset is drawn evenly from 1 to twice the span over the upset
count, where the span is the cycle at which the fault-free run sent its last tile-part, so the
upsets spread over the whole coding of the frame and reach the engines, rate control, tier-2 and
the codestream unit as well as the input and the transform. The injector draws its targets
among the SECDED-protected RAMs, the stores of the FIFOs and the copies of every voted register,
the pointers of every FIFO included. Its targets are registered by binds into the primitives, so
every instance of the elaborated design is a target. A RAM counts as SECDED-protected when it lies
in ``ij2_ram_secded`` or in a module that holds an ``ij2_secded_dec`` of its own, which takes in
the reorder buffer, the pass-record stores and the rate-control hull stack and block summaries.
SECDED stores built from flops (event log, outcome store, coefficient-store summaries) are not
targets. A run without upsets and
with the same seed gives the fault-free time at which every tile-part leaves the output. A run
counts as identical when its codestream equals the model's. A run whose output differs must have
logged events and must still decode, and each distinct block named in its events counts as one
upset with changed output. Every run must reach its end within three times the fault-free cycles
(the testbench watchdog), every tile-part must leave within 1.5 times its fault-free time, counted
from the start of the run, no engine may be fenced, and the correction counters must account for
every flipped RAM or FIFO word that was read back and every flip of a bit-voted copy. A FIFO counts
the flips of its pointer copies with its words, in the memory source of its unit.

Two flips into different copies of one voted word within one scrub round leave it without a
majority, which the design logs as VOTE_UNC (``doc/interface.rst``). In a campaign run the host
takes the VOTE_UNC interrupt when the log holds the event, and the run is judged by its output
like any other: identical, or changed with events logged and still decodable. Outside the
campaign the interrupt fails the run.

The campaign summary gives, for each target kind (SECDED RAM, FIFO store, FIFO pointers, voted
word, voted bit) and each
unit, the number of upsets that landed there and their share of the campaign, beside that unit's
share of the registered targets. A kind and unit without upsets is listed with zero. Because the
injector aims a RAM flip at a RAM written in the last 2,000 ns, busy RAMs take more than their
share of the targets. The same figures are in ``results.json`` under ``shares``.

Silent corruption in unprotected registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unprotected registers are found in the elaborated design by binding a probe into every
``ij2_reg_slice``, which gives the output registers of the pipeline slices. The FIFOs are no
longer probed, because their words are SECDED-protected and they are targets of the upset
campaign. Their outputs are nets driven by the register, so a flip is modeled by forcing the output
to the flipped value until the item is taken and releasing it after that edge. Each run codes a
64 x 64 band and flips one bit of a queue that holds an item at a seeded time. The outcome is
masked (output equal to the model), detected (output changed and an event logged), silent (output
changed, nothing logged) or a hang. The silent share is reported and does not fail the run. The
summary also counts flips and silent outcomes per unit.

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

The earlier datapath runs flipped the codeword beat queue of an engine (``datapath_000``), and the
CRC_MISMATCH that followed named resolution 0 and subband 0 instead of the block's own, and the
block was not coded again. That case is now covered at the top level by the ``crc_mismatch_<k>``
plans of ``doc/units/tb.rst``, which require the block's resolution and subband, a second coding
and the model's output. Because every queue word is now SECDED-protected, no datapath run reaches
the codeword beat queue any more. None of the forty datapath runs left a codestream that fails to
decode or hung the block.

Running
-------

``make test-accept`` runs the quick set and ``make test-accept-long`` the long one, which is not
part of ``make test``. Both print every figure as it is measured, list the results in
``build/accept/<set>/results.json`` and end with ``N passed, N failed``. A failing run listed in
``dv/accept/KNOWN_ISSUES`` is reported there and does not fail the target. You can run single
runs by name::

    python3 dv/accept/run_accept.py --sim "$SIM" --set quick --test rate_3_75_256x256

=============== ========================================================================================
set             runs
=============== ========================================================================================
quick           throughput on 64 x 512 per band (two tile rows), rate control on 256 x 256 at both
                ratios, two upset runs of 25 upsets on 128 x 128, the two corner cases, four datapath
                flips
long            throughput on 128 x 512, 256 x 512 and 512 x 512 per band, rate control on 512 x 512 (four
                tiles) at both ratios, rate control with eight layers at the full input rate on
                256- and 2,048-sample tiles, ten upset runs of 200 upsets on 256 x 256 (2,000
                upsets), the two corner cases, forty datapath flips
=============== ========================================================================================

``make test-accept-rate`` runs only the two rate control runs of the long set and the two runs
with eight layers.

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
