Rate allocation (ij2_pcrd)
==========================

ij2_pcrd turns the retired blocks of each band-tile into the allocation records that ij2_t2
packetizes. Lossless tiles need no search: every block's record is written as it retires, and the
tile is handed to ij2_t2 once the end-of-tile token has retired. For a tile with layer budgets the
unit builds each block's rate-distortion hull at retirement and, when the tile is complete, finds
one slope threshold per layer that fills the layer's byte budget, writes the layer records and
checks the exact sizes with ij2_t2 in sizing mode before the tile is emitted.

The unit has five parts, each in its own module. The larger parts are built from smaller
modules, named after their part:

======================= ===========================================================================
module                  job
======================= ===========================================================================
ij2_pcrd_ret            takes retirements, writes allocation words (and, for lossless tiles, every
                        layer)
ij2_pcrd_hull           reads a lossy block's pass records, builds its hull, writes the hull
                        segments
ij2_pcrd_hull_rd        pass record reads and their queue
ij2_pcrd_hull_wr        hull area write bursts, each tagged with its block until the response
ij2_pcrd_hull_stack     SECDED RAM of the hull vertices below the top two
ij2_pcrd_hull_out       queue of finished tiles to the allocator, and the builder's events
ij2_pcrd_alloc          per tile: voted sequencer, search and fill control, sizing loop, tile
                        messages to ij2_t2
ij2_pcrd_alloc_tile     tile size, layer budgets and reachable targets
ij2_pcrd_alloc_pick     first layer over its budget, fallback layer and key, lowest fitting
                        candidate
ij2_pcrd_alloc_run      stream settings of each pass, header bytes of the layers below
ij2_pcrd_alloc_gain     refill gains of the layers that measured short
ij2_pcrd_alloc_ev       event queue and the resolution and subband lookup of logged blocks
                        (ij2_pcrd_locate)
ij2_pcrd_pass           passes over a tile's hull segments: candidate keys, fill, estimates
ij2_pcrd_pass_sum       SECDED RAM of the block summaries
ij2_pcrd_pass_rec       layer record queue and its single-beat writes
ij2_pcrd_port           shares the unit's memory client between the three parts, W beats
                        from a voted register stage
======================= ===========================================================================

The float helpers of the hull builder and the passes (``{e, m}`` values, products and the
squared synthesis norms) are functions in ``rtl/include/ij2_pcrd_float.vh``.

Retirement, hull building and allocation are decoupled by queues (a 16-entry job queue and an
8-entry tile queue), so retirement never waits for tier-2 or for the output of an earlier tile.
Only a backlog of eight finished tiles stops it.

Ports
-----

=================== ===== ============== ============================================================
port                dir   width          meaning
=================== ===== ============== ============================================================
cfg_frame           in    2 x IJ2_CFG_W  frame banks: LEVELS, LAYERS, LAYER_RATE, WAVE, QSTEP,
                                         TILING, IMG_SIZE, SOP, EPH of the tile's bank
cfg_glb             in    IJ2_GLB_W      SLOT_BASE, SLOT_LOG2, REC_OFF, HULL_OFF
disp_ret_*          in    IJ2_RET_W      retired blocks and end-of-tile tokens (valid/ready)
cs_reenc_*          in    IJ2_DESC_W     re-encode requests from ij2_cs to ij2_disp, observed only
cs_zero_*           in    IJ2_DESC_W     zero-pass rewrite requests from ij2_cs (valid/ready)
pcrd_zero_done      out   1              pulse: the requested rewrite is answered
cs_realloc_*        in    IJ2_DESC_W     tiles to allocate again, named by the descriptor of the
                                         block that got zero passes (valid/ready)
pcrd_tile_*         out   IJ2_TMSG_W     tiles to ij2_t2, mode SIZE or EMIT (valid/ready)
t2_size_valid       in    1              one pulse per layer after a sizing request
t2_size_bytes       in    32             tile-part length up to and including that layer
mem_ar_*, mem_r_*   both                 memory read port (client IJ2_CL_PCRD)
mem_aw_*, mem_w_*,  both                 memory write port
mem_b_*
ev_*                out   IJ2_EV_W       events (valid/ready)
cor                 out   IJ2_NCOR       correctable-error pulses: source 3 for a corrected hull stack
                                         or block summary word, source 5 for a voter copy that
                                         disagreed (one cycle after the read or the upset)
=================== ===== ============== ============================================================

Every ready output is driven from a flop that the reset clears and that sets on the first clock
edge after reset, never from the reset net. The unit therefore takes its first input on the
second edge after reset ends.

The W beats of the memory port leave from a register stage, one beat deep, which takes the next
beat in the cycle that the memory takes the held one. Beats keep their order and one beat a
cycle can pass.

A bank is lossless when LAYER_RATE[0] is 0. Then every layer takes all passes, because a layer of
rate 0 takes every pass that the layers before it left. Any other bank is lossy.

Allocation records
------------------

The record of block ``k`` in slot ``s`` is at ``SLOT_BASE + (s << SLOT_LOG2) + REC_OFF + (k << 11)``:

============ ===========================================================================
offset       contents
============ ===========================================================================
1536         [7:0] zbp of the descriptor, [15:8] passes, [16] zero passes forced
1552 + 16l   layer ``l``: [31:0] cumulative passes, [63:32] cumulative length,
             [95:64] CRC-32 of the codeword prefix of that length
1680         [79:0] the retired descriptor (``IJ2_DESC``)
============ ===========================================================================

The retirement side writes the record as one run of ten beats, from offset 1536 to the descriptor
at 1680. For a lossless bank the layer beats carry the pass count, length and CRC of the
retirement, and beats past ``LAYERS`` are zero. For a lossy bank the layer beats are zero, and the
allocator writes them later. ij2_cs reads the descriptor back when it asks for a re-encode. A block retired with the zero-pass flag gets zero
passes, length 0 and CRC 0 (the CRC of an empty prefix). A record that would cross a 4 KB page is
written in two bursts.

A re-encoded block retires again through ``disp_ret``. The unit notes the slot and block of every
request it sees on ``cs_reenc`` and takes the matching retirement without a record write or a hull
job, because coding is deterministic and the records already hold its result. Only one request
can be open, since ij2_cs waits for each re-encode to finish.

When a re-encoded block fails again, ij2_cs sends its descriptor on ``cs_zero``. The request joins
the queue of zero-pass rewrites behind any rewrite of a failed record write, and its record is
written as for a lossless bank with zero passes, so no hull job follows for a tile that is already
allocated. ``pcrd_zero_done`` pulses on the response of its last burst, after which ij2_cs has
ij2_t2 code the tile again.

Allocating a tile again
-----------------------

A budgeted tile whose block got zero passes can be allocated again, so the bytes that block leaves
free go to the other blocks. You request it on ``cs_realloc`` with the block's descriptor, after
``pcrd_zero_done`` of the same block. The request is taken once no record write is open, and it
queues one job behind the jobs already waiting. The hull builder writes the block's hull header as
an empty hull (no segment, no pass) and then passes the tile to the allocator with a block count
of 0. The allocator takes the count from its subband walk and allocates the tile as a new one:
targets, search, fill, sizing runs and the EMIT message. The block reads as empty in every step,
so each layer is allocated by the same rules as a tile in which that block has no pass. The other
blocks' records are written again, and the block's records stay at zero passes. A request for a
lossless bank is taken and dropped, because the zero-pass rewrite already updates its records.

The EMIT message of the tile allocated again follows the messages of every tile queued before the
request. ij2_cs must therefore take it as the tile's second emission in place of its own replay
from the records, and must take the emit messages of later tiles before that one. ij2_cs parks
them until the tile's slot is freed (``doc/units/cs.rst``).

Hull building
-------------

For each block of a lossy bank, once its allocation word is acknowledged, the hull builder reads
the block's pass records (offset ``16 + 16p``) and accumulates the distortion decrements. The
decrement of pass ``p`` is scaled by ``4^b``, where ``b`` is the pass's bit-plane: the top plane
``Mb - zbp - 1`` for the first pass, one plane lower for every following group of three. Planes
above 15 (ROI up-shift) are scaled as plane 15. The running sum is a 64-bit integer, added in two
halves over two cycles.

The convex hull of the rate-distortion points (cumulative length, cumulative distortion removed),
starting at the origin, is kept on a stack, so slopes fall along the hull. A point that removes no
further distortion is skipped, and the top of the stack is removed while its slope from the
vertex below does not exceed the slope to the new point. The
slopes are compared by cross-multiplying a 16-bit floating mantissa of each distortion step with
the other step's length, so no division is needed. The top two vertices are held in flops and the
rest in a 128-entry SECDED RAM. Once the last pass is pushed, every RAM word of the hull is read
once before the header is written, so a word that cannot be corrected gives the block an empty
hull instead of a header that promises a damaged segment.

Each hull step is then weighted by the subband weight, the squared synthesis norm of the subband
(a constant table for 5/3 and 9/7 at levels 1 to 5) times, for 9/7, the square of the QSTEP step
size. The hull area of the block at ``SLOT_BASE + (s << SLOT_LOG2) + HULL_OFF + (k << 11)`` holds:

============ ===========================================================================
offset       contents
============ ===========================================================================
0            [6:0] segment count, [15:8] total passes, [51:32] codeword length,
             [95:64] CRC-32 of the codeword
16 + 16i     segment ``i``: [19:0] cumulative length at its end, [63:32] CRC-32 of that
             prefix, [70:64] cumulative passes, [95:72] weighted distortion step as
             ``{e[7:0], m[15:0]}`` meaning ``m * 2^(e - 128)``, [115:96] length step
============ ===========================================================================

A block with zero passes, or whose pass records could not be read, has a header with zero
segments and zero totals. A block with a damaged beat in the hull write queue gets the same
header, written again after its other bursts (see Errors).

Allocation
----------

The allocator follows the rules of ``doc/coding.rst`` (rate control) and writes the records they
define. It first reads every block's hull header into a 2,048-entry SECDED summary RAM. All later work
is done in passes (ij2_pcrd_pass), each streaming the hull segments of every block of the tile
from memory in block order, one beat a cycle. A block with segments first sends one or two record beats of its
own, which give its floor: the record of the layer below and, in a later fill round, its own
record. Blocks without segments are skipped in search passes and get their record straight from
the summary in commit passes.

Search passes test sixteen candidate keys at once. Each candidate has its own multiplier, slope
compare, run flag and length and block sums, so one pass gives the size estimate of all sixteen.
The candidates split the range from ``lo`` to ``hi`` into sixteen parts (candidate ``i`` is
``lo + floor((hi - lo) * (i + 1) / 16)``, the last being ``hi``), and the lowest candidate that
meets the effective target becomes the new ``hi``. Every key below ``lo`` is known to miss the
target. A 19-bit range closes in at most five passes, and the final ``hi`` is the search result,
whose estimate gives the room of the fill. The first pass always tests the upper limit, so its
estimate is known even when no lower key qualifies.

Commit passes use the first candidate at the chosen key and write one record per block. The fill
runs in the same passes. A round that took a segment is followed by another only when the
cheapest segment that it left untried fits in the room left, because otherwise that round would
take nothing.

After the last layer, the records are acknowledged and the tile goes to ij2_t2 in sizing mode,
which answers with the exact tile-part length up to each layer. The sizing loop, the refill and
the fallback then run as specified, each ending in another sizing run. The tile is emitted after
a sizing run in which every layer fits, a layer below its empty tile-part counting as fitting once
BUDGET_LOW is logged.

Allocation time
~~~~~~~~~~~~~~~

With ``S`` hull segments in the tile, ``B`` blocks with segments, ``Lr`` cycles of read latency
and ``n_l`` fill rounds of layer ``l``, a pass takes about ``S + 3B + Lr`` cycles, so a tile with
``z`` sizing runs takes about::

    C = B + Lr + sum over searched layers l of (5 + n_l) * (S + 3B + Lr) + z * C_size

where ``C_size`` is the tier-2 sizing time of the tile (``doc/units/t2.rst``). A refill or a retry
searches the layers from the lowest changed one again, so each counts in the sum. Up to 128 segment
beats are requested ahead of the stream, so a latency of 120 cycles does not stall it. The
period of one band-tile with four bands at the full input rate is 2.25 cycles per tile sample:
147,456 cycles for a 256 x 256 tile and 9,437,184 for 2,048 x 2,048.

Most of the time goes into the passes. For a 256 x 256 tile with five levels (``S`` about 380,
``B`` 25) a pass takes about 575 cycles, so one search of eight layers costs about 30,000 to
37,000 cycles, and a sizing run about 10,000 more. At the top level, with four bands sharing
the memory, each further retry (a search and a sizing run) added about 52,000 cycles in the
eight-layer throughput run. A 2,048 x 32 edge tile (``S`` about 1,088, ``B`` 94) needs about
1,490 cycles a pass, so the 96 passes of its first search and refill alone take about 143,000
of its 147,456 cycles. The formula above grows with ``B`` and ``S`` but the period grows with the
sample count, so a tile that is short or carries many small blocks needs fewer passes per layer,
not only fewer sizing runs.

==================================== ======== ========= ======== ============ ==============
case (``make`` target)               tile     budgeted  sizing   allocation   band-tile
                                              layers    runs     cycles       period
==================================== ======== ========= ======== ============ ==============
eight_layers (``test-pcrd``)         256      8         2        102,431      147,456
eight_layers_2048                    2,048    8         1        1,076,371    9,437,184
(``test-pcrd-rate-long``)
three_layers (``test-pcrd``)         256      3         1        29,264       147,456
==================================== ======== ========= ======== ============ ==============

The testbench memory answers reads after 120 cycles and writes after 40, with no other client.
The read-back of the hull stack costs one cycle per stored vertex, which adds up to 290 cycles
to the allocation time of the 256 x 256 cases.

Errors
------

================================= ========================================================
condition                         action (all events PCRD_MERR unless noted)
================================= ========================================================
allocation word write error       detail 0; the block is rewritten once with zero passes
failed rewrite                    detail 1; not retried
pass record read error            detail 2; the block gets an empty hull (zero passes)
hull write error                  detail 3 per failed burst, with its block; logged only
hull header read error            detail 4; the block gets zero passes
layer record write error          detail 5; logged only
hull stack word uncorrectable     detail 6, with its block; the block gets an empty hull
                                  (zero passes)
block summary word uncorrectable  detail 7, with its block; the summary reads as zero, so the
                                  block gets zero passes; only the first in a tile is logged
pass-record queue word            detail 8, with its block; the block gets an empty hull (zero
uncorrectable                     passes), as for a record read error
hull write data queue word        detail 9, with its block; the header is written again as an
uncorrectable                     empty hull (zero passes)
floor record read error           not logged; that floor is taken as 0 for the pass
budget below the empty tile-part  BUDGET_LOW, detail the failing layer
================================= ========================================================

A hull beat reports its error after it has left the queue, so the beat is already on its way to
memory, and the header written ahead of it can promise a damaged segment. The hull builder sets
a flag for the block, waits until every burst of the block is answered, and writes the header
again with zero segments and zero totals before it takes the next job. The allocator reads only
the header of such a block, so the block is allocated as one without passes, as the reference
model allocates a block listed in ``Config.zero_blocks``. Should the second header write fail,
detail 3 is logged and the damaged header stays in memory.

Events of details 4 and 7 name the block's resolution and subband. The allocator looks them up
from the block number in a table of the first block of every subband, which it builds from the
tile size and level count at the start of each budgeted tile (two cycles a subband, before the
first pass over the tile).

Events of the three parts pass through one two-entry queue, retirement side first. A part whose
own four-entry event queue is full counts the dropped event.

Protection
----------

The RAMs that hold a value across cycles carry SECDED. A corrected word is counted in
``COR_COUNT[3]`` on every read, and the stored word keeps its error until it is written again.
The control state is held in bitwise voters (``ij2_vote_bit``), because each register is a loop
of one cycle from its own value. Every cycle the three copies are reloaded from the next value of
the majority, so a single wrong copy is repaired in the next cycle and counted in
``COR_COUNT[5]``. A bitwise voter always has a majority, so it has no uncorrectable case.

====================================== ============== ============================================
store                                  protection     action on an error that cannot be corrected
====================================== ============== ============================================
hull stack, 128 x 167 bits             SECDED         empty hull, PCRD_MERR detail 6
(ij2_pcrd_hull)
block summary, 2,048 x 66 bits         SECDED         summary read as zero, PCRD_MERR detail 7
(ij2_pcrd_pass)
record writer state, bursts            bitwise vote   none
outstanding (ij2_pcrd_ret)
hull builder state, stack depth, read  bitwise vote   none
error, beat loss and done flags, pass
reads left and in flight, write burst
control (ij2_pcrd_hull)
allocator state, layer, sizing count,  bitwise vote   none
size mode, refill, fallback and
BUDGET_LOW flags (ij2_pcrd_alloc)
segment issue control: busy flags,     bitwise vote   none
block counter, blocks pending, beats
in flight, beats left (ij2_pcrd_pass)
subband walk: busy, phase, index,      bitwise vote   none
level, orientation (ij2_pcrd_locate)
W stage of the memory port: valid,     bitwise vote   none
last, data (ij2_pcrd_port)
job, tile, rewrite, burst tag, record  voted FIFO     none
and marker queues, with their pointers
====================================== ============== ============================================

The unit has no tile or slot counter of its own, because the tile, slot and block travel with
every retirement and job. The following stores are not protected:

* The words of the job, tile, rewrite, burst tag, record and marker queues carry block numbers,
  tiles and addresses that steer record writes and allocation. They are held in voted FIFOs
  (``ij2_fifo_vote``), so flips in one copy of a word are outvoted at the next edge and counted in
  ``COR_COUNT[3]``, and no word of these queues is ever passed on damaged by flips in one copy.
  The pass-record, hull write data and event queues are SECDED FIFOs (``ij2_fifo``) and count
  their corrections in the same counter. The pass-record and hull write data queues have an
  action for an uncorrectable word (details 8 and 9 above). The error of a pass record arrives
  the cycle after the record is taken, while the block's hull is still being built, so the
  block's read-error flag can still be set. An event queue word is logged as read.
* The block counter of the summary load and the segment index of the stream (``count_k_q``,
  ``seg_index_q`` in ij2_pcrd_pass). Both are cleared at the start of every pass, but a flip of
  the block counter during the summary load writes the later summaries to the wrong blocks.
  Voting them has not been tried against the clock yet.
* The subband table of ij2_pcrd_locate. A wrong entry only changes the resolution and subband
  of a logged event.
* Datapath values rebuilt for every block or pass: the top two hull vertices, the candidate keys,
  sums and estimates, and the per-layer budgets, keys, corrections and sizes. A wrong value there
  changes which passes are chosen, and the sizing run still measures every layer against its
  budget.

Synthesis of the unit alone at the slow corner (``make synth-unit-pcrd``) gives 249,254 cells,
34,724 flops and 37,199 um2 besides the RAM macros, and meets 450 MHz with 11 ps to spare by the
layout estimate. The latest path runs from a candidate key of the search (``cand_q``) into the
product register of its slope compare. The voters hold 23,106 copy bits, 390 of them in the W
stage of the memory port. On the RTL before that stage, the voted queues cost 109,300 cells,
14,395 flops and 13,041 um2 against the 112,467 cells, 19,917 flops and 22,232 um2 (+17 ps) of
the unit with SECDED queues. The job, burst tag, rewrite and record queues hold most of it,
because each of their words is a whole job word or record beat of 123 to 128 bits.

The layout of the unit alone (``make pnr-unit-pcrd``) routes every net with no DRC violation and
meets the clock at both corners, with 81.5 ps of setup slack and 47.1 ps of hold slack at WC and
588.4 ps and 10.7 ps at BC. It holds 267,333 cells (39,929 um2) and five macros on a die of
95,736 um2, and both the synthesized and the routed netlist are proved equal to the RTL.

Limits
------

* A floor record that cannot be read is taken as 0, so in that pass the block can fall below its
  count in the layer beneath. The layer record writes before it were acknowledged without error,
  so this needs a read fault of memory that was just written.
* The tile is refilled once, so a layer can end between 63/64 of its reachable size and the
  1/128 margin of the refill. In small budgets with SOP and EPH a whole segment can be larger
  than the room left (``tight_markers``, ``dv/pcrd/KNOWN_ISSUES``).
* A tile that needs retries after its refill searches its layers up to three times. At the top
  level, with four bands sharing the memory, two of the four 256 x 256 bands of the eight-layer
  throughput run took 231,255 and 250,293 cycles (4 and 5 sizing runs) against the period of
  147,456 (review finding R3-5).
* A short edge tile (2,048 x 32) has about four times the blocks per sample of a square tile, and
  the per-block cycles of every pass and sizing run do not shrink with its height. At the top level
  such tiles took 282,965 to 407,973 cycles against their period of 147,456 (review finding R3-6).
  The unit testbench does not run such a tile.
* A block summary that becomes uncorrectable after a lower layer of its tile was written gives
  the block zero passes in the later layers only, so its records are no longer nested. The
  testbench upsets the summary before the first layer is searched.
* A hull stack word is read twice (the check and the output). When the second bit of a word flips
  between the two reads, the damaged segment is written.
* Fixed-rate padding is written by ij2_cs from the size that ij2_t2 measures (``doc/units/cs.rst``).

Verification
------------

``make test-pcrd`` runs two testbenches.

``dv/pcrd/tb_pcrd.sv`` retires tiles of random blocks into lossless banks (one layer, and five
layers starting with rate 0) under tile-message backpressure and checks every record against the
retirement. It covers failed record writes (rewritten with zero passes), records across a 4 KB
page, a re-encoded block that retires again with other fields after its tile has gone (its record
must stay as it was and the next tile must not count it) and a reset in the middle of a tile, and
runs a second time from a random start state. After that reset the retirement ready must be low
in the first cycle and high in the second. The layer records past ``LAYERS`` must read zero. One
copy of each record writer voter is flipped during a record write, and exactly two voter
corrections and no memory correction must be counted.

``dv/pcrd/tb_pcrd_rate.sv`` connects ij2_pcrd to ij2_t2. ``dv/pcrd/rate_case.py`` codes synthetic
tiles with the reference model and the testbench retires their blocks, with the model's pass
records in memory. The testbench reports each tile's allocation cycles, from the end-of-tile
token to the emitted tile message. After each tile the final layer records are dumped, and the
script checks the following:

* every layer of nonzero rate fits its budget, measured with the model's tier-2;
* records are nested, and each record's length and CRC match the block's passes;
* every budgeted layer uses at least 98 % of its reachable size (``doc/coding.rst``);
* every block's cumulative passes equal the model's allocation under the same rules;
* the distortion that the allocation leaves (the sum of the pass decrements, scaled by plane and
  subband weight, of the passes not sent) is within 0.2 dB of the model's allocation.

A case listed in ``dv/pcrd/KNOWN_ISSUES`` for one of these checks is reported without failing the
run. In ``lost_passes`` the pass records of two blocks cannot be read, and in ``lost_hull`` the
hull writes of one block fail, so the testbench also checks that every failed hull burst logs
PCRD_MERR detail 3 with that block. In ``lost_header`` the hull header of block 5 (resolution 2,
subband LH) cannot be read. Exactly one PCRD_MERR of detail 4 must be logged, naming that block
with its resolution and subband, and the block must get zero passes. In ``lost_record`` the first
write of block 5's layer 0 record during allocation fails once. Exactly one PCRD_MERR of detail 5
must be logged, and the records and budgets are checked as usual. In ``lost_beat`` two bits of
the first segment beat of block 5 are flipped as the beat enters the hull write queue, after the
header that promises it. Exactly one PCRD_MERR of detail 9 must be logged, naming that block
with its tile, band, resolution and subband, and the records of the tile must equal the model's
allocation with block 5 in ``Config.zero_blocks``. In ``realloc`` the block of
tile 0 with the longest codeword is rewritten with zero passes on ``cs_zero`` once the tile is out,
and the tile is allocated again on ``cs_realloc``. The records of the second allocation must equal
the model's allocation with that block left out, and the block's allocation word must show zero
passes forced. ``key_steps`` reaches the fallback, a key step after three retries. In
``events_held`` eight starved tiles are allocated while the unit's event output is held low until
every tile is out. The allocator's four-entry event queue and the unit's two-entry queue keep the
BUDGET_LOW events of tiles 0 to 5, which must arrive in tile order once the output is released.
The events of tiles 6 and 7 are dropped, and those two tiles must still be emitted. A last run
repeats ``three_layers`` from a random start state.

Two cases take upsets in tile 0. In ``three_layers`` one length bit of hull stack word 1 is
flipped after the last pass of a block is pushed, one segment count bit of another block's
summary is flipped before the first layer is searched, and one copy of each of the nine voters is
flipped while it is in use. The records must equal the model's, both RAMs must report corrected
words, and every voter must report exactly one disagreement, counted in ``COR_COUNT[5]``. In
``lost_passes`` two bits of each of the same words are flipped. Both blocks must get zero passes,
with one PCRD_MERR of detail 6 and one of detail 7, each naming the block, tile, band, resolution
and subband. ``make test-pcrd-rate-long``
runs ``eight_layers_2048``, a 2,048 x 2,048 tile with 1,024 blocks and the budgets of
``eight_layers``, with the same checks. Its layers use 40582/40960, 80908/81920, 162246/163840,
243827/245760, 366258/368640, 529544/532480, 692631/696320 and 835243/839680 bytes, and its
records equal the model's.

================ ===================================== ============================================ ======== ==========
case             settings                              bytes used / budget per layer                sizing   allocation
                                                                                                    runs     cycles
================ ===================================== ============================================ ======== ==========
three_layers     256 x 256, 5 levels, 64/256/640       2029/2048, 8123/8192, 20397/20480             1        29,264
tight_markers    300 x 200, RPCL, SOP, EPH, 16/96      395/400, 2375/2400; 65/68, 410/412            2; 3     29,029;
                                                                                                             41,072
last_unlimited   256 x 128, 128 then 0                 2029/2048, all passes                        1        15,258
near_full        256 x 256, SOP, 1100/1300             35195/35200, 41581/41600                     2        33,734
one_level        256 x 256, 1 level, SOP, EPH,         946/960, 1902/1920, 2858/2880                1        21,164
                 30/60/90
two_tiles_flat   512 x 256, RPCL, EPH, 200/201         6298/6400, 6307/6432; 6372/6400, 6381/6432   2; 1     24,970;
                                                                                                             23,504
slow_growth      256 x 256, SOP, EPH, 8/9/10/11        181/256, 235/288, 289/320, 343/352 (of        3        66,933
                                                       190, 244, 298 and 352 reachable)
starved          256 x 256, SOP, EPH, 1/40             BUDGET_LOW, layer 0 empty, 1273/1280         2        22,345
events_held      1024 x 512, SOP, EPH, 1/40, event     BUDGET_LOW for tiles 0 to 5, layer 0 empty,  1 or 2   14,704 to
                 output held                           1261/1280 to 1275/1280                                17,042
lost_passes      256 x 256, 4 levels, 200 then 0       6395/6400, all passes; blocks 0, 1, 3 and    1        15,784
                                                       11 empty
lost_hull        256 x 256, 4 levels, 200 then 0       6374/6400, all passes; block 5 empty         1        17,005
lost_header      256 x 256, 4 levels, 200 then 0       6372/6400, all passes; block 5 empty         1        17,539
lost_record      256 x 256, 4 levels, 200 then 0       6393/6400, all passes                        4        38,102
eight_layers     256 x 256, 5 levels, 20/40/80/120/    630/640, 1266/1280, 2537/2560, 3806/3840,    2        102,431
                 180/260/340/410                       5718/5760, 8253/8320, 10719/10880,
                                                       12923/13120
realloc          256 x 256, SOP, 64/256/640            2027/2048, 8129/8192, 20387/20480 after the    1        21,049
                                                       second allocation; block 23 empty
key_steps        128 x 128, 1 level,                   191/208, 248/256, 338/472, 419/584, 562/624   8        54,076
                 26/32/59/73/78
lost_beat        256 x 256, 4 levels, 200 then 0       6374/6400, all passes; block 5 empty         1        17,009
================ ===================================== ============================================ ======== ==========

Every case gives the model's records block for block, so the distortion is the model's
(0.000 dB). Three cases use less than 98 % of a reachable size and are listed in
``dv/pcrd/KNOWN_ISSUES``: layer 0 of the second ``tight_markers`` tile (95.6 %), every layer
of ``slow_growth`` (95.3 % to 97.4 %) and every layer of ``key_steps`` (71.6 % to 96.9 %),
where the key step after the refill gives up bytes that no later step takes back.

The chain test of the codestream unit (``doc/units/cs.rst``) also runs a budgeted band through
ij2_pcrd, ij2_t2 and ij2_cs and decodes it with ffmpeg: 49.87 dB against 49.94 dB for the
reference model at the same budgets.

The bound checker ``dv/pcrd/ij2_pcrd_chk.sv`` checks the handshakes, that a tile end and a
finished tile move on only with no record or hull write outstanding, that a sizing request
follows the acknowledgement of every layer record, and that no more than eight record bursts are
outstanding.
