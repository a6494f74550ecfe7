Rate allocation (ij2_pcrd)
==========================

ij2_pcrd turns the retired blocks of each band-tile into the allocation records that ij2_t2
packetizes. Lossless tiles need no search: every block's record is written as it retires, and the
tile is handed to ij2_t2 once the end-of-tile token has retired. For a tile with layer budgets the
unit builds each block's rate-distortion hull at retirement and, when the tile is complete, finds
one slope threshold per layer that fills the layer's byte budget, writes the layer records and
checks the exact sizes with ij2_t2 in sizing mode before the tile is emitted.

The unit has four parts, each in its own module:

================= ===================================================================================
module            job
================= ===================================================================================
ij2_pcrd_ret      takes retirements, writes allocation words (and, for lossless tiles, every layer)
ij2_pcrd_hull     reads a lossy block's pass records, builds its hull, writes the hull segments
ij2_pcrd_alloc    per tile: threshold search, layer records, sizing loop, tile messages to ij2_t2
ij2_pcrd_port     shares the unit's memory client between the three parts
================= ===================================================================================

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
pcrd_tile_*         out   IJ2_TMSG_W     tiles to ij2_t2, mode SIZE or EMIT (valid/ready)
t2_size_valid       in    1              one pulse per layer after a sizing request
t2_size_bytes       in    32             tile-part length up to and including that layer
mem_ar_*, mem_r_*   both                 memory read port (client IJ2_CL_PCRD)
mem_aw_*, mem_w_*,  both                 memory write port
mem_b_*
ev_*                out   IJ2_EV_W       events (valid/ready)
cor                 out   IJ2_NCOR       correctable-error pulses; none in this unit
=================== ===== ============== ============================================================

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
rest in a 128-entry RAM.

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
segments and zero totals.

Threshold search
----------------

The budget of layer ``l`` is ``floor(A * LAYER_RATE[l] / 2048)`` bytes, with ``A`` the tile's
sample count, and it covers the tile-part from the first byte of SOT to the last byte of the
layer's packets.

A threshold is a 19-bit key: an 8-bit exponent and the 11 bits below the leading one of a 12-bit
mantissa, so keys order like thresholds. A segment passes a threshold ``T`` when its weighted
distortion step is at least ``T`` times its length step, a 12 x 20-bit multiply and a compare of
two normalized floats. A block takes the segments up to the first one that fails.

The allocator first reads every block's hull header into a 2,048-entry summary RAM. Then, layer by
layer, it bisects on the key (at most 19 runs, each streaming every segment of the tile once from
memory, one a cycle) for the smallest key whose estimated size fits the layer's target. The
estimate is 14 bytes for SOT and SOD, the bodies, one byte plus the SOP and EPH bytes per packet up
to the layer, and three header bytes per contributing block and layer. A layer searches only keys
at or above the key of the layer below, so layers are nested. A layer of rate 0 (and every layer
after it) takes all passes of every block, with the codeword length and CRC from the summary.

The last layer with a budget is then filled. While its records are written, each block whose run
of passing segments stops at a failing segment takes that one segment as well, in block order, as
long as its cost fits in what the search left of the layer's target. The cost is the segment's
length plus 2 header bytes, or, for a block without a pass so far, plus 4 bytes per layer up to
this one and 4 more. Earlier layers are not filled, so a later layer can never fall below one of
them.

With all layer records written and acknowledged, the tile goes to ij2_t2 in sizing mode, which
answers with the exact tile-part length up to each layer. When every layer fits but the last
budgeted layer uses less than 63/64 of its budget, that layer is filled once more with the measured
slack, less 1/128 of the budget and 8 bytes, and sized again. A refill that does not fit is tried
again with half the slack, up to three more times, and then the previous records are written back
and the tile is emitted without another sizing run. A layer over its budget is handled in this order:

#. The overshoot is taken off the search target of the highest layer at or below it that still
   adds passes, and the search is run again from that layer (at most three times per layer).
#. Then that layer's key is raised by a step of 512 (about a quarter of the threshold), doubling
   on each further step, until the layer holds no passes beyond the layer below.
#. If every layer up to the failing one is already empty, the budget is below the empty
   tile-part. The event BUDGET_LOW is logged and the tile is sent with those layers empty.

Each step is followed by new layer records and a new sizing run, and the tile is emitted only
after a sizing run in which every layer fits, so no layer ever exceeds its budget apart from the
BUDGET_LOW case.

Errors
------

================================= ========================================================
condition                         action (all events PCRD_MERR unless noted)
================================= ========================================================
allocation word write error       detail 0; the block is rewritten once with zero passes
failed rewrite                    detail 1; not retried
pass record read error            detail 2; the block gets an empty hull (zero passes)
hull write error                  detail 3; logged only
hull header read error            detail 4; the block gets zero passes
layer record write error          detail 5; logged only
budget below the empty tile-part  BUDGET_LOW, detail the failing layer
================================= ========================================================

Events of the three parts pass through one two-entry queue, retirement side first. A part whose
own four-entry event queue is full counts the dropped event.

Limits
------

* The fill adds at most one hull segment per block, so a tile whose next segments are all larger
  than the remaining slack can stay below 98 % of its budget (89 to 94 % in the small layers of
  ``one_level`` and ``three_layers``).
* A 256 x 256 tile with three budgeted layers takes about 85,000 cycles from its end-of-tile token
  to the emitted tile message with 80 cycles of memory latency, mostly in the 19 search runs per
  layer.
* The sizing loop can take many tier-2 runs when budgets grow by less than the empty packets of a
  layer, and its fallback then gives up more quality than needed (``slow_growth``).
* Fixed-rate padding is written by ij2_cs from the size that ij2_t2 measures (``doc/units/cs.rst``).

Verification
------------

``make test-pcrd`` runs two testbenches.

``dv/pcrd/tb_pcrd.sv`` retires tiles of random blocks into lossless banks (one layer, and five
layers starting with rate 0) under tile-message backpressure and checks every record against the
retirement. It covers failed record writes (rewritten with zero passes), records across a 4 KB
page, a re-encoded block that retires again with other fields after its tile has gone (its record
must stay as it was and the next tile must not count it) and a reset in the middle of a tile, and runs a second time from a random start state.

``dv/pcrd/tb_pcrd_rate.sv`` connects ij2_pcrd to ij2_t2. ``dv/pcrd/rate_case.py`` codes synthetic
tiles with the reference model and the testbench retires their blocks, with the model's pass
records in memory. After each tile the final layer records are dumped, and the script checks with
the reference model's tier-2 that every layer of nonzero rate fits its budget, that records are
nested and that each record's length and CRC match the block's passes. It also weighs the
distortion that the allocation leaves (the sum of the pass decrements, scaled by plane and
subband weight, of the passes not sent) against the reference model's own allocation at the same
budgets, and fails a tile that keeps more than 0.2 dB more. One case exceeds that and is listed in
``dv/pcrd/KNOWN_ISSUES``, so it is reported without failing the run. A last run repeats
``three_layers`` from a random start state.

================ ====================================== ============================================ =========
case             settings                               bytes used / budget per layer                dB above
                                                                                                     the model
================ ====================================== ============================================ =========
three_layers     256 x 256, 5 levels, rates 64/256/640  2012/2048, 7631/8192, 20345/20480             0.05
tight_markers    300 x 200, RPCL, SOP, EPH, 16/96       355/400, 2394/2400; 65/68, 395/412           0.02, 0.06
last_unlimited   256 x 128, 128 then 0                  2029/2048, all passes                        0.00
near_full        256 x 256, 1100/1300                   35118/35200, 41557/41600                     0.02
one_level        256 x 256, 1 level, SOP, EPH, 30/60/90 903/960, 1813/1920, 2849/2880                0.04
two_tiles_flat   512 x 256, RPCL, EPH, 200/201          6298/6400, 6307/6432; 6372/6400, 6381/6432   0.00, 0.00
slow_growth      256 x 256, SOP, EPH, 8/9/10/11         136/256, 190/288, 275/320, 336/352           1.69
starved          256 x 256, SOP, EPH, 1/40              BUDGET_LOW, layer 0 empty, 1228/1280         -
lost_passes      256 x 256, 4 levels, 200 then 0        6382/6400, all passes; blocks 3 and 11 empty -
================ ====================================== ============================================ =========

The chain test of the codestream unit (``doc/units/cs.rst``) also runs a budgeted band through
ij2_pcrd, ij2_t2 and ij2_cs and decodes it with ffmpeg: 49.87 dB against 49.94 dB for the
reference model at the same budgets.

The bound checker ``dv/pcrd/ij2_pcrd_chk.sv`` checks the handshakes, that a tile end and a
finished tile move on only with no record or hull write outstanding, that a sizing request
follows the acknowledgement of every layer record, and that no more than eight record bursts are
outstanding.
