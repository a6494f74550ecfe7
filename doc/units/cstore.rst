Coefficient store (ij2_cstore)
==============================

ij2_cstore takes the coefficients of each band-tile from ij2_dwt, quantizes them when the tile
uses 9/7, converts them to 16-bit sign-magnitude, and writes them to the coefficient areas of the
tile's slot, one code-block row of up to 64 coefficients per 128-byte burst. With ROI on, it also
marks every coefficient that lies in the region and writes the block's ROI bitmap. It follows the largest magnitude of every block,
and once every write of a block has been acknowledged it sends the block's descriptor, with its
zero bit-plane count, to ij2_disp. After the last block of a tile it sends the end-of-tile token.
It takes one coefficient per cycle.

The unit has these modules:

================= ==========================================================================
module            contents
================= ==========================================================================
ij2_cstore        input queue, tile start, write jobs and segment buffer
ij2_cstore_tile   settings and contexts of the open tiles, spoiled-tile flags
ij2_cstore_quant  first three pipeline stages: operands, quantizer product and shift, region
                  test
ij2_cstore_blk    geometry and block stages: block number, block size, summary entry and
                  segment end of each coefficient
ij2_cstore_seg    open segments of the 16 subbands: beat registers, maxima, region summaries,
                  and the two halves with their busy flags
ij2_cstore_sum    column table of block summaries with its check bits
ij2_cstore_roi    ROI ranges of every level, worked out at the start of a tile
ij2_cstore_wr     write bursts from finished segments, write responses, descriptor release
ij2_band_geom     subband sizes, block counts and first block number of each subband
================= ==========================================================================

Ports
-----

=================== ===== ================ ==========================================================
port                dir   width            meaning
=================== ===== ================ ==========================================================
cfg_frame           in    2 x IJ2_CFG_W    frame banks; level count, tile size code, wavelet, omit
                                           option, ROI enable, shift and rectangles at
                                           TILE_START, QSTEP of the tile's bank while it runs
cfg_glb             in    IJ2_GLB_W        SLOT_BASE, SLOT_LOG2, ROI_OFF
dwt_cs_*            in    IJ2_DC_W         items from ij2_dwt (valid/ready)
cst_desc_*          out   IJ2_DESC_W       block descriptors and end-of-tile tokens (valid/ready)
mem_aw_*, mem_w_*,  both                   memory write port (client IJ2_CL_CSTORE)
mem_b_*
ev_*                out   IJ2_EV_W         events COEF_WERR, SEG_UNC, SUM_UNC and CST_VOTE
                                           (valid/ready)
cor                 out   IJ2_NCOR         ``cor[IJ2_COR_DWT]`` pulses for a corrected RAM word,
                                           ``cor[IJ2_COR_VOTE]`` for a corrected voter
=================== ===== ================ ==========================================================

Coefficient pipeline
--------------------

A coefficient passes six stages, all held together when the last one stalls.

============ =======================================================================================
stage        work
============ =======================================================================================
operands     subband number ``b`` in codestream order, magnitude of the coefficient, ``QSTEP[b]``
             of the tile's bank, quantizer shift and ``Mb``, ROI ranges of the level and orientation
multiply     magnitude times ``QSTEP[b][31:16]``, and the test against the four rectangles
shift        9/7: the product shifted down by ``19 + R - eps`` and saturated to ``min(Mb, 15)``
             bits; 5/3: the magnitude itself. The sign is kept and a zero is always positive
geometry     subband size and first block number
block        block ``k = base + (y >> 6) * nbx + (x >> 6)``, its width and height, and whether the
             coefficient ends a segment or lies in the block's last row
commit       the coefficient goes into its subband's segment, and the block summaries are updated
============ =======================================================================================

With 9/7, ``Mb = 2 + eps - 1`` from the exponent of ``QSTEP[b]``. With 5/3, ``Mb`` is 13, 14 or
15 by orientation. A 5-bit exponent keeps the quantizer shift between 0 and 33, so the left shift
of the rule is never needed. The mantissa bits of ``QSTEP`` are not used, because software folds
them into the reciprocal. The coefficients are written unshifted, with ROI too.

A segment is the part of one subband row inside one block: 64 coefficients, or fewer at the right
edge of the subband. Each of the 16 subbands has a 128-bit beat register and two halves of eight
beats in the segment buffer, a single-port SECDED RAM of 256 x 128 bits. A full beat, or the last
beat of a segment, is written to the current half. A finished segment becomes a write job and the
subband moves to its other half. A coefficient waits while its half is still being copied out,
or while the job queue is full.

TILE_START waits until the pipeline is empty, takes one of four tile contexts (bank, band, tile,
slot and, at the end, the block count) and runs ij2_band_geom for 34 cycles (two per subband, so
that the size arithmetic and the block count sit in separate cycles) and ij2_cstore_roi for 7
cycles at the same time. A tile context is
freed when its end-of-tile token leaves, so up to four tiles can have writes outstanding.

Region of interest
------------------

At TILE_START ij2_cstore_roi clips each rectangle of the bank to the tile, using the tile origin
``(tx, ty) * T``, and then maps it through the levels, one level per cycle. At each level the
row range and the column range give a low and a high coefficient range with the reach of the
tile's wavelet, as ``doc/coding.rst`` defines, and the low range, clipped to the low band, goes on
to the next level. The result is a table of 4 rectangles x 5 levels x 2 axes x (low, high)
ranges, each with a flag for an empty range. A coefficient of level ``d`` takes the row ranges
of its orientation (high for LH and HH) and the column ranges (high for HL and HH) of level ``d``,
and it is in the region when it lies inside both ranges of any rectangle. No search is made per
sample.

Every segment keeps the largest magnitude of its background and of its region coefficients
apart, whether any coefficient is in the region, whether all are, and a 64-bit row of region
flags. The block summaries in the column tables collect them over the block's rows. When the
block is released:

* ``roi`` is NONE when no coefficient is in the region, ALL when every one is, MAP otherwise;
* ``Mb`` of every block of the tile is raised by the shift ``s``, because the RGN marker raises it
  for the decoder too;
* ``zbp`` is ``Mb + s`` minus the larger of the bit count of the background maximum and the bit
  count of the region maximum plus ``s`` (a zero maximum counts no bits);
* ``zbp`` stops at 0 should a 5/3 magnitude ever have more bits than its ``Mb``. The 9/7
  saturation keeps every quantized magnitude within ``Mb`` bits.

The bitmap row of every segment of a tile with ROI on is written as a one-beat burst to
``ROI_OFF + (k << 9) + (y >> 1) * 16`` of the slot, after the segment's coefficient bursts. Row
``y`` takes the low eight bytes of the beat for even ``y`` and the high eight bytes for odd ``y``,
with only those strobes set, so sample ``x`` lands in bit ``x % 8`` of byte ``8y + x / 8``. Bits
past the block's width are zero. Rows past the block's height are not written. Bitmaps are
written for NONE and ALL blocks as well, so that no block has to wait for its mode before its
rows can leave. The engine reads the bitmap of MAP blocks only.

Writes
------

A job of ``n`` beats for row ``y`` of block ``k`` is written to ``SLOT_BASE + (slot <<
SLOT_LOG2) + (k << 13) + (y mod 64) * 128``, strobes all set. The bytes of a partial beat past
the block's width are written as zero. A job that would cross a 4 KB page is split into two
bursts. The beats of a burst are copied into a 16-beat W queue before its AW is queued, and its W
beats follow the AW handshake without a gap.

The writer works from a voted head register that holds one job and its bitmap row. Both are
taken from their queues in the same cycle, when the head is empty or its job is done, so the
next job is ready as the current one ends. The job and bitmap queues keep their heads as code
words, and the AW word is registered ahead of the AW queue's encoder. A job therefore passes the
queue's read multiplexer, its decoder, the writer's logic and the AW encoder in four separate
cycles. Each segment read carries two voted flags from its issue, whether it ends the job and
whether it ends the first burst, so the AW and W words are chosen without comparing beat numbers.
A job that finds the queues empty starts one cycle later than it would without the head register,
and the AW stage delays every AW by one cycle. Jobs that wait in the queue follow each other
without a gap.

Each burst leaves a completion entry in AW order. The last burst of a block's last row (the
bitmap burst when ROI is on) carries the block's descriptor fields and its summaries. Write responses return in AW order, so
when that entry's response arrives, every write of the block has been acknowledged, and the
descriptor is released. Blocks of different subbands are released in the order their last rows
were written, which differs from ``k`` order.

Descriptors
-----------

============= ==========================================================================================
field         value
============= ==========================================================================================
kind          block, or end of tile after every block of the tile
bank ... slot from TILE_START
res, sb       resolution of the subband (0 for LL) and orientation
blk           block number ``k``; the block count in the end-of-tile token
width, height block size, 1 to 64
Mb            5/3: 13 for LL, 14 for HL and LH, 15 for HH; 9/7: ``eps + 1`` of ``QSTEP[b]``; plus ``s``
              with ROI on
zbp           ``Mb`` minus the bit count of the block's largest magnitude, region magnitudes counted
              shifted by ``s`` (``Mb`` for an all-zero or omitted block)
roi           NONE, ALL or MAP; NONE with ROI off and for omitted blocks
wr_err        set when any burst of the block had a write error
omit          set for level-1 HH blocks when the frame's omit option is on
============= ==========================================================================================

Blocks of level-1 HH with the omit option are not written. Their coefficients are taken and
dropped, and the descriptor (``zbp = Mb``, ``omit`` set) is released in order with the others
once the block's last row has passed. The option of dropping least significant bit-planes is
applied by the tier-1 engines, so the unit stores full magnitudes and the same ``zbp`` with it.

Errors and events
-----------------

A write error on any burst of a block sets ``wr_err`` in the block's descriptor, and one
COEF_WERR event is logged per block, with band, tile, resolution, subband and block. The event
waits in a holding register until ij2_regs takes it, and the descriptor that raised it waits
with it, so no event is lost.

The segment buffer is read two cycles ahead of the W queue, through the SECDED decoder. A
corrected beat is written as corrected and pulses ``cor[IJ2_COR_DWT]``. A beat with an
uncorrectable error is still written, because its burst length is already fixed, but the block
is then treated as if one of its bursts had failed: ``wr_err`` is set and the block retires with
zero passes. Its one event is SEG_UNC instead of COEF_WERR, with the same fields.

Protection
----------

The segment buffer and the column table carry SECDED check bits. The control state is held in
voters: bitwise voters (``ij2_vote_bit``) for registers updated from their own value every cycle,
and word voters with scrub (``ij2_vote_word``) for the tile contexts and the geometry table, which
are written once per tile. A corrected RAM word pulses ``cor[IJ2_COR_DWT]`` (``COR_COUNT[0]``)
and a corrected voter ``cor[IJ2_COR_VOTE]`` (``COR_COUNT[5]``). Corrections of several stores in
one cycle count once.

=================================================== ================ ===========================
store                                               protection       on uncorrectable error
=================================================== ================ ===========================
segment buffer (256 x 128)                          SECDED RAM       block gets ``wr_err``,
                                                                     SEG_UNC
column table, background maximum (128 x 15)         SECDED, 6 bits   block gets ``wr_err``,
                                                                     SUM_UNC
column table, region maximum and flags (128 x 17)   SECDED, 6 bits   block gets ``wr_err``,
                                                                     SUM_UNC
tile contexts (4 x 46: bank, band, tile, slot,      word vote        rest of the tile gets
block count)                                                         ``wr_err``, CST_VOTE
geometry table in ij2_band_geom (16 x 50)           word vote        rest of the tile gets
                                                                     ``wr_err``, CST_VOTE
tile settings, context pointer and flags, spoiled   bitwise vote     none
tiles, geometry sequencer
valid and kind bits of the coefficient pipeline     bitwise vote     none
segment halves and their busy flags                 bitwise vote     none
writer: job head, copy state, read stages, AW       bitwise vote     none
count, error flags, descriptor register
beat registers (16 x 128), segment summaries        none             a coefficient or the ROI
(16 x 96), coefficient fields in the pipeline                        mode of a block changes
ROI ranges (4 x 5 x 4)                              none             the region of one tile
                                                                     changes
input, job, bitmap, W, AW, completion and           SECDED FIFO      the tile is spoiled,
response queues                                                      CST_VOTE
event holding register                              none             one event changes
=================================================== ================ ===========================

A word voter with no two copies equal shows copy A. Because the context or the geometry of a tile
can then be wrong, every block of that tile released from then on gets ``wr_err``, retires with
zero passes and logs CST_VOTE with its band, tile, resolution, subband and block. An
uncorrectable word taken from any queue of the unit spoils the tile of the next coefficient in
the same way. Note that a word of the write queues can belong to the tile before, whose blocks
are then not flagged. The flag of a
context is set while the context is in use and cleared when it is loaded again. A geometry error
is blamed on the tile whose coefficients are using the table, and not while the table is being
refilled.

The completion queue of the writer keeps its head word as a code word inside the queue
(``HEAD_REG``), and the release logic reads it through the queue's decoder. No register between
that queue and the release logic is outside the code, and an upset of the held word is corrected
and counted, or spoils the tile like any other queue word, when the entry is taken. An entry
taken with an uncorrectable word spoils the tile of the next coefficient, which in a frame of one
tile is every block released after it.

The job queue and the bitmap queue beside it keep their heads as code words as well. The writer
reads neither directly. It takes a job and its row into its voted head register, and each queue
checks and counts its word at that moment, so an uncorrectable word spoils the tile as before.
The bitmap queue gets its word a cycle ahead of the job queue, whose input is registered, and the
two are taken together. The bitmap queue therefore never holds more words than the job queue and
its input stage, and its own ``in_ready`` is not used. Note that the two queues must keep the
same head option. A head register in the job queue alone adds a place there that the bitmap queue
does not have, and a bitmap row is then lost when the job queue fills. These two queues and the
completion queue pass on their decoded word whenever the syndrome is not zero
(``SYNDROME_SELECT``), which gives the same word on a shorter path.

The input queue keeps its head as a code word too, and beside it a corrected copy of its data
(``HEAD_COPY``), which the quantizer reads straight from a flop to meet the clock. The code word
is checked and counted as before when the entry is taken. A copy that differs from the corrected code word at that point
counts as an uncorrectable word and spoils the tile in the same way, because the copy may
already have been used.

The geometry table uses word voters and not check bits, although check bits would cost less area.
An entry read with a double error would place the coefficients of its subband in the wrong blocks,
so that a block of the tile is never released. A voted entry is rewritten in the cycle after a
single upset, so it loses its majority only when two of its copies are hit in the same cycle. The zero bit-plane count and ROI mode of a block that lost its column-table entry are
undefined, because the block has no passes.

The unprotected stores hold data in flight or the region of one tile. Note that a flip of a
coefficient's position in the pipeline can end a segment early or late, which this protection
does not catch.

Per-block state
---------------

================ =========== ================================================================
store            size        contents
================ =========== ================================================================
column table     128 x 44    running largest background and region magnitudes of the block and
                             its any and all region flags, in each block column of each
                             subband, indexed by level, orientation and column, with check bits
error flags      128         a burst of the block in that column failed
segment buffer   256 x 128   two halves of eight beats per subband
beat registers   16 x 128    beat being filled per subband
segment summary  16 x 96     largest magnitudes, region flags and bitmap row per subband
ROI ranges       4 x 5 x 4   low and high row and column ranges per rectangle and level
job queue        8           segments, omitted blocks and tile ends, with each segment's bitmap
                             row and its address
completion queue 32          one entry per burst or marker, in AW order
================ =========== ================================================================

Only one block row of a subband is open at a time, so the column table holds every block still
being filled. Row 0 of a block resets its entry. The error flags are kept per column as well:
the responses of one column come in order, so a flag is cleared by the last burst of its block
before the next block of that column can set it.

A segment end reads its column-table entry in the block stage, one cycle before the commit, and
decodes it there. When the commit writes the same entry in that cycle, the written value is
passed on instead of the array's. Only reads that the commit uses are checked and counted.

Synthesis of the unit alone (``make synth-unit-cstore``) estimates that it meets the 2,222 ps
clock with 7 ps of slack, with 149,894 cells of which 27,306 are registers, in 20,512 um2. Without
the protection it had 63,000 cells, 19,009 registers and 10,831 um2. The worst path runs from the
block stage's orientation into the column table's uncorrectable flag. The geometry sequencer's table input is registered
for one cycle to meet the clock. The writer's job head, the AW stage and the syndrome select of
its three head queues were added after the whole die missed the clock by up to 141 ps on paths
from the job queue's pointer copies through its decoder into the writer's copy state and the AW
queue's check bits. The decoder now ends at the job head. The commit stage's segment write is
written out from the stall terms rather than taken from ``adv``, so the writer's read request,
which yields to it, does not wait for the stall's fan-out tree.

Verification
------------

``make test-cstore`` runs ``dv/cstore/tb_cstore.sv`` with the bound checkers of
``dv/cstore/ij2_cstore_chk.sv``. The testbench works out the subbands and blocks of each tile by
repeated halving, draws per-block magnitude ranges (some blocks all zero), sends the subbands
interleaved in random runs, each in raster order, and checks:

* every descriptor once, with every field, and the end-of-tile token last with the block count;
* that every burst of a block, bitmap bursts included, was acknowledged before its descriptor;
* the block's image in the memory model against the sign-magnitude values, quantized by the
  testbench's own copy of the quantizer rule for 9/7 tiles;
* ``Mb``, ``zbp`` and the ROI mode against the testbench's own ROI masks, which it maps from the
  rectangles level by level as ``doc/coding.rst`` describes;
* every bitmap row of every block of a tile with ROI on, bit by bit;
* no write to an omitted block;
* ``wr_err`` and one COEF_WERR event for exactly the blocks whose bursts failed;
* the input rate: at least 0.95 coefficients per cycle for long runs of one subband.

============== ==================================================================================
run            content
============== ==================================================================================
directed       whole 256 tile, 1 x 1 tile, 3-wide tile, omitted HH, a planned write error, one
               level with one-coefficient runs, a reset in mid-tile followed by a tile start in
               the first cycle after it, then random tiles
backpressure   40 % descriptor readiness, 30 % event readiness, 50 % memory readiness, slot base
               16 bytes past a 4 KB page so that bursts split
random_start   random start state of the unit
write_errors   random write errors on 2 % of the bursts
options        random tiles with random wavelet, steps (exponent 10 to 16, any reciprocal), tile
               position and size code, four random rectangles and shifts of 0 to 14
options_*      the same with the backpressure of ``backpressure`` and a random start state, and
               with 2 % write errors
model          twelve band-tiles from the reference model (``dv/cstore/cstore_cases.py``): the
               model's transform output goes in, and the coefficient images, ``Mb``, ``zbp``,
               ROI modes and bitmaps are checked against the model's blocks
upset_single   one bit flipped in a segment-buffer read: every result unchanged, one correction
               counted in ``cor[IJ2_COR_DWT]``
upset_double   two bits flipped in one read: that block flagged ``wr_err``, one SEG_UNC event
               with its band, tile, resolution, subband and block, every other block unchanged
summary_*      one or two bits flipped in a column-table entry between two rows of a block:
               corrected and counted, or that block flagged with one SUM_UNC event
vote_single    one bit of one copy of each of the thirteen voters flipped, 300 cycles apart: every
               result unchanged, thirteen corrections counted
vote_context   two copies of the current tile context flipped in different bits: every block of
               the tile released 40 cycles later or after flagged, one CST_VOTE each
vote_geometry  the same for a geometry table entry
============== ==================================================================================

The directed run also sends a 256 x 256 9/7 tile, 5/3 and 9/7 tiles with ROI, a tile wholly in
the region with shift 16, so that HH blocks code in 31 planes, and a 5 x 3 tile with ROI. Across
the runs every ROI mode occurs, and a few hundred magnitudes saturate (the testbench prints the
counts).

The checkers assert the handshakes, that the segment buffer is never read and written in one
cycle, that no coefficient is written into a half that is being copied, that write responses
never outnumber the bursts, that a burst entry is released only with its response, that W beats
follow their AW, that each end-of-tile token counts the blocks released before it, that no
coefficient enters while the ROI ranges are being worked out, that a partial strobe appears only
on a one-beat bitmap burst, and that a bitmap beat never overlaps a segment copy.

``make test-geom`` checks ij2_band_geom alone: the sizes, block counts, first block numbers,
levels and orientations of 205 tiles against repeated halving, a flipped copy of the sequencer
and of a table entry, each read back unchanged and counted once, and an entry with two copies
flipped, which must report no majority until the next tile rewrites it.

The measured input rate is 1.000 coefficients per cycle for a 256 x 256 tile sent in runs of up
to 70 coefficients of one subband, with 5/3 and with 9/7, and 0.999 for a 256 x 140 9/7 tile with
ROI, whose bitmap bursts share the write port. Tiles of one to three columns fall to about 0.3, because every
coefficient ends a segment.
