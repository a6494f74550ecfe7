Wavelet transform (ij2_dwt)
===========================

ij2_dwt reads each staged band-tile from external memory and transforms it with one 2-D lifting
engine that takes one sample per cycle at any level. The engine is shared across the levels of a
tile by a row scheduler and across bands by working band-tiles one after another. Every level
applies the vertical steps first and the horizontal steps second, as ``doc/coding.rst`` requires,
with whole-sample symmetric extension at every tile edge. The wavelet bit of the tile's frame bank
selects the reversible 5/3 path or the fixed-point 9/7 path for the whole band-tile. The
coefficients leave on ``dwt_cs`` towards ij2_cstore.

The unit is split into these modules:

==================== =======================================================================
module               contents
==================== =======================================================================
ij2_dwt              output queue, credits, events, correction pulses
ij2_dwt_stage        staged-row queue, tile sequencing, staging reads, beat queue
ij2_dwt_stage_return burst queue of the staging reads, buffer release, lost-read events
ij2_dwt_stage_unpack tile queue of the unpacker, level-1 sample pairs from the beats
ij2_dwt_sched        slot ring, band-tile start and end, row scheduler, pair issue
ij2_dwt_vert         vertical lifting and the line buffer
ij2_dwt_horz         horizontal lifting and routing of results to subbands or row buffers
ij2_dwt_rowbuf       low-low row buffers of levels 2 to 5
ij2_dwt_lift         four-stage 5/3 lifting step, shared by both directions
ij2_dwt_lift97       fourteen-stage fixed-point 9/7 lifting pipeline, one per direction
ij2_dwt_kind         5/3 step kind of a position within a row or column
==================== =======================================================================

Ports
-----

=================== ===== ================ ==========================================================
port                dir   width            meaning
=================== ===== ================ ==========================================================
cfg_frame           in    2 x IJ2_CFG_W    frame banks; width and tile size code at row start,
                                           level count and wavelet at band-tile start
cfg_glb             in    IJ2_GLB_W        STAGE_BASE, STAGE_LOG2, SLOT_CFG.COUNT
pix_row_*           in    IJ2_ROWMSG_W     staged tile rows (valid/ready), 16 queued at most
dwt_strel_*         out   IJ2_STREL_W      one-cycle pulse: a staging buffer has been read
cs_slot_free        in    1                one-cycle pulse: the oldest slot is free
dwt_cs_*            out   IJ2_DC_W         TILE_START, coefficients, TILE_END (valid/ready)
mem_ar_*, mem_r_*   both                   memory read port (client IJ2_CL_DWT)
ev_*                out   IJ2_EV_W         events STAGE_RERR and DWT_UNC (valid/ready)
cor                 out   IJ2_NCOR         bit IJ2_COR_DWT pulses once per corrected word, bit
                                           IJ2_COR_VOTE when a voter is corrected
=================== ===== ================ ==========================================================

Band-tiles and slots
--------------------

Staged rows are kept in order of arrival, and the tiles of the oldest row are started first, in
tile column order. A band-tile starts only while fewer than ``SLOT_CFG.COUNT`` slots are in use.
It takes the next slot of the ring (0, 1, ... ``COUNT - 1``, 0, ...) and sends TILE_START.
Every ``cs_slot_free`` pulse returns one slot. The next band-tile starts only after the previous
one has sent TILE_END, because the line buffers and row buffers belong to one tile at a time.

Staging reads
-------------

Each line of a tile is read from ``STAGE_BASE + ((3*band + buffer) << STAGE_LOG2) + line*stride +
tx*T*2`` with ``stride = 16*ceil(width/8)``, in bursts of up to 16 beats that never cross a
4 KB page. A burst is requested only when the 32-beat queue has room for every beat still to
come, so read data is never refused. At most 16 bursts are outstanding. The reader runs ahead of
the transform by the depth of that queue, into the next band-tile if one is queued.

Lines of a bad group (``bad`` bit ``g`` covers lines ``g*T/32`` to ``(g+1)*T/32 - 1``) are not
read, and their samples enter the transform as zero. A beat returned with ``mem_r_err`` also
enters as zero and logs STAGE_RERR. The ``dwt_strel`` pulse of a row follows the last beat of the
row's last tile. A row whose reads are all skipped is released as soon as the bursts before it
have returned.

Transform
---------

The scheduler runs a tile as a set of passes. With 5/3, level ``d`` of a tile with ``w x h``
samples at that level takes ``h + 2`` vertical passes. Pass ``r < h`` carries input row ``r``,
and passes ``h`` and ``h + 1`` finish the columns with the mirrored neighbors. Output row ``r - 2``
leaves pass ``r``, so passes 0 and 1 produce nothing. Within a pass, the columns are issued in
pairs, one column per cycle, followed by one more pair in which the horizontal step finishes the
row in the same way. A pass therefore takes ``2*ceil(w/2) + 2`` cycles.

The 9/7 steps reach two samples further on each side, so everything is two samples later. A level
takes ``h + 4`` passes, output row ``r - 4`` leaves pass ``r``, two pairs finish each row, and a
pass takes ``2*ceil(w/2) + 4`` cycles.

Level 1 takes its rows from staging. Every deeper level takes its rows from its own row buffer,
which holds one row of low-low results of the level above. At each pass boundary the scheduler
starts the deepest level that has a pass ready, under three rules:

* an input row of level ``d > 1`` is ready once its last sample has been written;
* a pass of level ``d`` that writes low-low row ``y`` waits until level ``d + 1`` has started
  every row before ``y``, so the single-row buffer is never overwritten before it is read;
* a pass of a level waits until the line-buffer words that the level's previous pass read in its
  first column pairs have been written back. This is the stall that narrow rows need. With 5/3 a
  word is written back seven cycles after its read and the first four pairs count, so rows of
  nine samples or more never wait. With 9/7 the write-back comes thirteen cycles after the read
  and the first seven pairs count, so rows of fifteen samples or more never wait.

The horizontal step works on the column results of each pass and routes every result by its
position: LL, HL, LH or HH from the parity of row and column.

Fixed-point 9/7 path
--------------------

A staged sample enters level 1 shifted left by four bits (``IJ2_97_FRAC``). Both directions use
ij2_dwt_lift97, which takes one position per cycle and runs the four lifting steps and the two
scaling steps of ``doc/coding.rst`` one after another. At an even position ``p`` it computes step
1 at ``p - 1``, step 2 at ``p - 2``, step 3 at ``p - 3`` and step 4 at ``p - 4``, then scales the
step-4 result by 1/K. At an odd position it scales the step-3 result at ``p - 4`` by K. Each step
takes three stages: the neighbor sum, the Q14 multiply in a stage of its own, and the rounded
add. The rounding ``(c * s + 8192) >> 14`` is taken as the product's bits 33:14 plus its bit 13
as a carry in, so it costs no extra adder. A neighbor past either end of the signal is replaced
by the mirrored one, which gives the whole-sample symmetric extension. A one-sample signal leaves
unchanged.

The results of the previous even position feed the next steps. In the vertical direction they
come from the line buffer, as state of the column. In the horizontal direction the previous even
position is only two cycles ahead, so each step keeps its last result in a register and the next
even position takes it two stages before it needs it. An odd position takes the step-3 value one
stage later than an even one, after the even position just ahead of it has written it.

Every intermediate value is held in 20 bits. The product bits above the result and below the
rounding bit are dropped on purpose. Low-low results of a level that is
not the deepest go to the row buffer of the next level. Every other result leaves on ``dwt_cs``.

Line buffer
-----------

The line buffer is one SECDED single-port RAM of 2,048 words. Level 1 uses words 0 to 1,023,
level 2 words 1,024 to 1,535, level 3 from 1,536, level 4 from 1,792 and level 5 from 1,920,
one word per pair of columns. The even column of a pair reads the word, and the word is written
back seven cycles later, in the slot that belongs to the odd column, so reads and writes share
the port at one sample per cycle.

A word holds two columns of six 20-bit fields. The 5/3 steps keep three per column: the last
even sample, the last odd sample and the last high-pass value. The 9/7 steps keep five: the last
even and odd samples and the last results of steps 1, 2 and 3. Unused fields are written as zero.
The RAM is about 0.5 Mbit. With 9/7 the state of a word is taken from the tenth stage of the
lifting pipeline, which puts its write-back thirteen cycles after the read, still in the slot of
an odd column, so reads and writes never meet on the port.

The row buffers are four SECDED RAMs of 20-bit samples, 1,024 words for level 2 and half as many
for each deeper level. A read and a write of the same row buffer never fall in one cycle, which
the bound checker asserts.

Output items
------------

An item is 66 bits. Bits 65:64 carry the type (``IJ2_DC_COEF``, ``IJ2_DC_TILE_START``,
``IJ2_DC_TILE_END``) and bits 63:0 the payload whose fields ``ij2_defs.vh`` names.

============= ===================================================================================
item          payload
============= ===================================================================================
TILE_START    bank, band, tile field (index, column, row), slot, tile width and height
COEF          20-bit signed coefficient (integer with 5/3, four fraction bits with 9/7), level,
              subband, ``x``, ``y``, and bit 47 set on the last coefficient of a subband row
TILE_END      bit 0 set when an uncorrectable line-buffer or row-buffer error hit the tile
============= ===================================================================================

Within a subband the coefficients come in raster order. The subbands of one level interleave at
the sample level, and the levels interleave at the row level. Every coefficient of a tile is sent
exactly once.

Errors and events
-----------------

Every RAM read is checked. A corrected word pulses ``cor[IJ2_COR_DWT]`` once, also when the line
buffer and a row buffer correct a word in the same cycle. The line-buffer word is written back
with its new state on every input pass, which also removes the upset. Words read in the last two
passes and row-buffer words are not written back, because they are rewritten before their next
use.

An uncorrectable word is used as decoded, the tile continues, and its TILE_END carries the corrupt
flag. Each of the two event codes has its own holding entry, kept until ij2_regs takes it.
Events that arrive while an entry waits are counted in the detail field of the next entry of the
same code.

============= =======================================================================================
event         fields
============= =======================================================================================
STAGE_RERR    band, tile, bank; detail bits 11:0 the tile line of the lost burst, bits 22:16 the
              events merged into this one
DWT_UNC       band, tile, bank, resolution of the level; detail bits 11:0 the pass, bits 14:12 the
              level, bits 22:16 the events merged into this one
============= =======================================================================================

Protection
----------

The line buffer and the row buffers are SECDED RAMs, as above. The scheduler and the staging reader
keep their state in bitwise voters (``ij2_vote_bit``), reloaded every cycle from the voted value.
A single upset there is gone after one cycle and pulses ``cor[IJ2_COR_VOTE]``, which ij2_regs
counts in ``COR_COUNT[5]``. A bitwise voter has a majority in every bit, so it has no
uncorrectable case. Corrections in several voters in one cycle count once.

=================================================== ============== ==============================
store                                               protection     on error
=================================================== ============== ==============================
line buffer, row buffers of levels 2 to 5           SECDED         corrected and counted, or
                                                                   DWT_UNC and a corrupt tile
scheduler: state, tile fields, slot ring, progress  bitwise vote   corrected and counted
of every level, pass in work, slot and mark
registers (``u_sched_state``)
staging reader: row and tile fields, line and       bitwise vote   corrected and counted
burst addresses, AR register, reserved beats,
bursts and sequence numbers (``u_reader``)
buffer release sequence and pulse                   bitwise vote   corrected and counted
(``u_return.u_release``)
pair unpacker line and pair counters                bitwise vote   corrected and counted
(``u_samples.u_unpack``)
stage valid bits of both 9/7 lifting pipelines      bitwise vote   corrected and counted
(``u_lift97.u_valid``)
stage flags and position tags of both 9/7 lifting   bitwise vote   corrected and counted
pipelines (``u_lift97.u_tag``)
stage valid, step kind, first flag, emit flag and   bitwise vote   corrected and counted
position tag of both 5/3 lifting pipelines
(``u_lift.u_tag``)
vertical slot alignment: valid, step kind, first    bitwise vote   corrected and counted
flag and position of the two stages before the
line-buffer word (``u_vert.u_align``)
horizontal result routing: slot exit, coefficient   bitwise vote   corrected and counted
valid, row-buffer write enable, level, address and
row done, and the level, subband, ``x``, ``y`` and
row end of every coefficient (``u_horz.u_out_vote``)
count of slots in flight and output credit          bitwise vote   corrected and counted
(``u_credit``)
staged-row queue, beat queue, output queue          none           a coefficient or row message
                                                                   changes silently
lifting pipeline data, column state of the even     none           coefficients change
column (``state_even_q``), coefficient values
level eligibility flags                             none           recomputed every cycle
event holding registers                             none           one event changes
=================================================== ============== ==============================

The staging queues and the output queue are SECDED FIFOs (``doc/units/prims.rst``), counted with
the line buffers. An uncorrectable queue word marks the tile corrupt and logs DWT_UNC, like an
uncorrectable line-buffer word.

The lifting pipelines carry control beside the data: a valid bit, the step to run, and a position
tag (level, pass or row, column, width, height and the deepest flag) that decides which line-buffer
word a state goes to and where a result is sent. A flip of a valid bit loses or adds a sample and
leaves the line counters behind it waiting. A flip of a tag or a step kind moves a coefficient to
another position or runs the wrong step, and nothing downstream can tell. All of these are voted
bitwise and reloaded every cycle, like the scheduler state. The datapath flip campaign found a hang
in a 9/7 valid bit and silent output changes in the position tag of the horizontal 9/7 pipeline.

The samples and lifting values are left unprotected, because voting them would triple the
datapath. This includes the state of the even column (``u_vert.state_even_q``), which the campaign
also found: it holds five lifting values for one cycle until the odd column's state joins it in
the line-buffer word. A flip there is encoded into the word as if it were correct, so it changes
the later coefficients of that column, and those of the levels below, without any event.

Output queue
------------

The output queue holds 64 items. A slot is issued only while the queue has room for every slot
still in the pipeline plus a margin of six, so results are never refused. The 9/7 path keeps
about 34 slots in flight at full rate, which is why the queue has 64 entries. A band-tile ends
with 40 cycles of drain before TILE_END, longer than the 9/7 pipeline, so the wavelet can change
from one band-tile to the next.

Throughput
----------

The engine takes one sample per cycle while a pass runs. The overheads are the cycles of column
finish per pass (two with 5/3, four with 9/7), one cycle on odd widths, two cycles of scheduling
per pass, the vertical finishing passes per level (two or four), the narrow-row wait and the
drain at the end of a band-tile. The rate below is the number of samples over all levels (87,296
for a 256 x 256 tile with five levels) divided by the cycles from TILE_START to TILE_END at the
output. Synthesis of the unit alone with both paths (``make synth-unit-dwt``) estimates that it
meets the 2,222 ps clock with 17 ps of slack, with 120,268 cells of which 27,228 are registers,
in 41,083 um2. The voted lifting tags, slot alignment, result routing and credit added 4,884
registers, 23,523 cells and 3,664 um2 to the 96,745 cells, 22,344 registers and 37,419 um2 (4 ps
of slack) of the unit without them. Each voter copy gets its own input logic, which is most of the added
cells. The worst path runs from the step-3 value of the horizontal 9/7 pipeline into the scaling
product (``prod5_s13``), whose operand is picked by the voted even-position flag.

=============================================== =============================
measurement (test-dwt)                          engine samples per cycle
=============================================== =============================
256 x 256 tile, five levels, 5/3, output ready  0.965
256 x 256 tile, five levels, 9/7, output ready  0.943
256 x 64 tile, five levels, 9/7                 0.879
256 x 24 tiles, five levels, 5/3, slow memory   0.855 to 0.866
1 x 1 to 8 x 8 edge tiles, five levels, 5/3     0.014 to 0.26
1 x 1 to 8 x 8 edge tiles, five levels, 9/7     0.007 to 0.12
=============================================== =============================

Verification
------------

``make test-dwt`` runs the testbench ``dv/dwt/tb_dwt.sv`` with the bound checkers of
``dv/dwt/ij2_dwt_chk.sv``. ``dv/dwt/dwt_cases.py`` draws the staged samples and takes the
expected subbands of every tile from the reference model (``dwt.decompose``). For 9/7 tiles it
also runs its own implementation of the fixed-point steps, written from ``doc/coding.rst``, and
stops when the two disagree. The testbench
writes the samples into the client memory model, sends the row messages, frees slots some time
after each TILE_END and checks every coefficient, the TILE_START fields, the slot order, the
staging releases and the events.

============== ==================================================================================
run            content
============== ==================================================================================
edge           every tile from 1 x 1 to 8 x 8 with five levels
random         whole and partial 256 tiles, 1 to 5 levels, two rows in flight
backpressure   the same with 60 % output readiness, 40 % event readiness, random start state
wide           a 2,047 x 6 edge tile of a 2,048 tiling, and a 1,029-wide row of 1,024 tiles
bands          twelve rows of all four bands queued at once, memory ready half the time with
               gaps in the read data
errors         bad-line groups and lost beats, with the STAGE_RERR count checked
throughput     256 x 256 tile with five levels, fails below 0.90 samples per cycle
upset_single   one bit flipped in a row-buffer word: output unchanged, one correction counted
upset_double   two bits flipped: TILE_END corrupt, one DWT_UNC event
lb_upset_*     one or two bits flipped in a line-buffer word as it is read, same checks
reset          reset in mid-tile, the next row message right after it
edge97         every 9/7 tile from 1 x 1 to 8 x 8 with five levels
random97       whole and partial 9/7 tiles, 1 to 5 levels, and a flat tile at full scale
backpressure97 the same with 60 % output readiness, 40 % event readiness, random start state
wide97         9/7 2,047 x 6 and 1,029-wide rows
mixed          the wavelet changes from row to row in both banks, memory ready 70 % of cycles
throughput97   256 x 256 9/7 tile with five levels, fails below 0.90 samples per cycle
upset97_*      row-buffer and line-buffer upsets of one and two bits during 9/7 tiles
vote_single    one bit of one copy of each voter flipped, 300 cycles apart, lifting tags, slot
               alignment and result routing included: output unchanged, every flip counted
               once; ``vote97_single`` does the same during 9/7 tiles
reset97        reset in the middle of a 9/7 tile, the next row message right after it
flood          160 beats of one row lost while the event output is held, then one beat of the
               next row: the first event carries none merged, the second 127, and the 32 losses
               beyond them are dropped
============== ==================================================================================

The checkers assert the handshakes, that the output queue is never pushed twice or when full,
that every tile's coefficient count equals its area, that items lie between TILE_START and
TILE_END, that the line buffer is never read and written in one cycle, that staging beats
always find their reserved room, and that the wavelet changes only while no slot is in the
pipeline.
