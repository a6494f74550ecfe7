Rate allocation (ij2_pcrd)
==========================

ij2_pcrd turns the retired blocks of each band-tile into the allocation records that ij2_t2
packetizes. Lossless tiles need no search: every block's record is written as it retires, and the
tile is handed to ij2_t2 once the end-of-tile token has retired. For a tile with layer budgets the
unit builds each block's rate-distortion hull at retirement and, when the tile is complete,
chooses every layer's slope key from one histogram of the tile's hull segments, writes the layer
records in one pass and checks the exact sizes with ij2_t2 in sizing mode before the tile is
emitted.

The unit has five parts, each in its own module. The larger parts are built from smaller
modules, named after their part:

======================= ===========================================================================
module                  job
======================= ===========================================================================
ij2_pcrd_ret            takes retirements, writes allocation words (and, for lossless tiles, every
                        layer)
ij2_pcrd_void           voted list of the blocks whose records can be undefined, and voided slots
ij2_pcrd_hull           reads a lossy block's pass records, builds its hull, writes the hull
                        segments
ij2_pcrd_hull_rd        pass record reads and their queue
ij2_pcrd_hull_wr        hull area write bursts, each tagged with its block until the response
ij2_pcrd_hull_stack     SECDED RAM of the hull vertices below the top two
ij2_pcrd_hull_out       queue of finished tiles to the allocator, and the builder's events
ij2_pcrd_hull_slope     running distortion sums, top two hull vertices and the slope test
ij2_pcrd_hull_weight    subband weight, weighted distortion steps and the hull area beats
ij2_pcrd_alloc          per tile: voted sequencer, targets, corrections, sizing loop, tile
                        messages to ij2_t2
ij2_pcrd_alloc_tile     tile size, layer budgets and reachable sizes
ij2_pcrd_alloc_judge    layers over or short after a sizing run, proposed corrections, fallback
                        layer
ij2_pcrd_alloc_run      pass and walk starts, fill settings of every layer (keys, windows, rooms)
ij2_pcrd_alloc_ev       event queue and the resolution and subband lookup of logged blocks
                        (ij2_pcrd_locate)
ij2_pcrd_pass           passes over a tile's hull segments: summary load, histogram, fill
ij2_pcrd_pass_sum       SECDED RAM of the block summaries
ij2_pcrd_bin            prefix bin of every segment (pipeline)
ij2_pcrd_hist           SECDED histogram RAM, its accumulation and the walk that chooses the keys
ij2_pcrd_fill           two chains of fill stages, one stage per layer in each, and the records
                        of each block
ij2_pcrd_pass_rec       block and record queues, one eight-beat record burst per block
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
cs_free_valid       in    1              pulse from ij2_cs: the slot on ``cs_free_slot`` is free
cs_free_slot        in    8              slot freed, with ``cs_free_valid``
pcrd_void_list      out   IJ2_VOID_W     void record list to ij2_t2: four entries, 256 slot flags
cs_realloc_*        in    IJ2_DESC_W     tiles to allocate again, named by the descriptor of the
                                         block that got zero passes (valid/ready)
pcrd_tile_*         out   IJ2_TMSG_W     tiles to ij2_t2, mode SIZE or EMIT (valid/ready)
t2_size_valid       in    1              one pulse per layer after a sizing request
t2_size_bytes       in    32             tile-part length up to and including that layer
mem_ar_*, mem_r_*   both                 memory read port (client IJ2_CL_PCRD)
mem_aw_*, mem_w_*,  both                 memory write port
mem_b_*
ev_*                out   IJ2_EV_W       events (valid/ready)
cor                 out   IJ2_NCOR       correctable-error pulses: source 3 for a corrected hull stack,
                                         block summary or histogram word, source 5 for a voter copy
                                         that disagreed (one cycle after the read or the upset)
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
1680         [79:0] the retired descriptor (``IJ2_DESC``), 0 after a rewrite with zero
             passes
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

A record write starts only while fewer than eight bursts are in flight or queued as rewrites. A
record that can queue a hull job (a lossy block, or the rewrite of a failed lossy record) also
needs room for that job and for the job of every burst in flight and queued rewrite. A lossless
record or a requested zero-pass rewrite queues no job, so it never waits for the job queue. A
retired lossy block waits for job room before it takes the record writer, with one more entry free
than its own check needs, so a block never holds the writer in front of a zero-pass rewrite. A
lossless block takes the writer at once, because the retirement of a re-encoded block can only
enter once the block ahead of it has left the input register.

Both rules matter while ij2_cs holds the tile messages. The job queue then fills with the jobs of
the tiles waiting behind the held message (end-of-tile jobs of lossless tiles, block jobs of lossy
ones), and it drains only after ij2_cs takes that message, which it does only after
``pcrd_zero_done``.

Void records
------------

A block whose record or hull header can hold undefined bytes is listed on chip, so that neither
this unit nor ij2_t2 takes a length or pass count from it. Three failures list a block:

* its rewrite fails too, whether the unit's own or one requested on ``cs_zero``, so the allocation
  word is undefined as well (detail 1);
* a write of its layer records by the allocator fails (detail 5);
* the rewrite of its hull header as an empty hull fails (detail 3 of that write).

The list has four entries and goes to ij2_t2 on ``pcrd_void_list``. The entry is made in the cycle
of the failed response, so it is in place before the end-of-tile token of its tile can move on,
before the allocator starts on the tile and before any tile message of the tile. The allocator
sends a tile message only once its layer record writes are answered, so its own entries are in
place before ij2_t2 reads the records. An entry stays until ``cs_free_valid`` names its slot. A
block that is already listed takes no second entry, but a rewrite failure of a block listed for
its layer records or hull header sets the entry's ``alloc`` bit and zbp. The three sources list
a block on a write response, and the memory port answers one burst a cycle, so no two of them
add in the same cycle. The unit checker asserts it.

============ ===========================================================================
bits         contents of an entry
============ ===========================================================================
25           ``alloc``: the allocation word is undefined too, so the zbp below is used
24           valid
23:16        slot
15:5         block ``k``
4:0          zbp of the descriptor when ``alloc`` is set, else 0
============ ===========================================================================

When every entry is in use, the block is not listed. Its event has detail 11 in place of its own
detail, and its slot is voided: bit ``s`` of the 256 slot flags that follow the four entries on
``pcrd_void_list`` (bits ``104 + s``) is set until ``cs_free_valid`` names slot ``s``. Every block
of a voided slot counts as listed and takes no entry.

The allocator takes a listed block as one without segments. The summary load does not use the
hull header of a listed block and loads a zero summary, ignoring a read error on it, and every
pass over the tile takes a block that is listed by its lookup as one without segments, whose
records are zero. The allocator compares the list with the tile's slot through a register, so an
entry counts for lookups from the second cycle after it is made. A block listed during an
allocation, after a failed layer record write, is therefore empty from the next pass on.

ij2_t2 takes a listed block with zero passes (``doc/units/t2.rst``), and the sizing runs measure
it that way, so the emitted tile-part stays within the budgets that they checked.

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
hull instead of a header that promises a damaged segment. The segments of the top two vertices
are written from the flops, and their RAM words are not read, because they may never have been
written.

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

Each product of the hull builder is registered before it is normalized or summed. The slope
products are formed in two halves of the length step while the pass is tested, and the subband
weight is normalized while the first stack word is read, so neither adds a cycle. After its
header, the hull is written at five cycles per segment, plus any wait on the write queue.

A block with zero passes, or whose pass records could not be read, has a header with zero
segments and zero totals. A block with a failed hull burst or a damaged beat in the hull write
queue gets the same header, written again after its other bursts (see Errors).

Allocation
----------

The allocator follows the rules of ``doc/coding.rst`` (rate control) and writes the records they
define. It first reads every block's hull header into a 2,048-entry SECDED summary RAM. Every later
pass (ij2_pcrd_pass) streams the hull segments of every block of the tile from memory in block
order, one beat a cycle, and sends each segment through the prefix bin pipeline (ij2_pcrd_bin).

A search takes three passes and one walk:

1. The histogram pass adds every segment's length step to the length sum of its prefix bin, and
   each block's first segment to the block count of its bin (ij2_pcrd_hist).
2. The walk reads the 1,024 bins from the top down, once, and chooses the keys of all budgeted
   layers from the running sums and the targets ``T_l = R_l + a_l``. It clears every bin as it
   reads it, so the histogram is empty for the next search.
3. The first fill pass streams the segments again through the first chain of fill stages, one
   stage per layer. Stage ``l`` sees a segment one cycle after stage ``l - 1``, which tells it
   whether the layer below took the segment. The stage takes the segment when it is forced by the
   layer below, when its prefix bin is at or above the key, or when it lies in the bin just below
   the key and its cost fits the room that is left. This pass writes no records. It only leaves
   the rooms that the first chain does not use.
4. The second fill pass repeats the first chain exactly and sends its result through a second
   chain of eight stages. Stage ``l`` of the second chain starts from the room that layer ``l``
   left in the first pass and fills the rest of the layer's window (four bins below the key,
   bounded by the next smaller key of a layer above). Once a block's last segment has left the
   second chain, its record for every layer is known, and the block is written as one burst of
   eight beats at offset 1552.

The fill settings of each layer (key, window bound and room) are taken from the walk when the
first fill pass starts. A block without segments gets its burst straight from the summary. Beats of
budgeted layers are zero for it, later layers take every pass, and beats past ``LAYERS`` are zero.
A block is issued only when the block queue of the record writer has room for it, so the records
of up to eight blocks in flight always find a place and the stream is never held.

After the second fill pass the records are acknowledged and the tile goes to ij2_t2 in sizing mode,
which answers with the exact tile-part length up to each layer. ij2_pcrd_alloc_judge compares
each length with the reachable size and proposes the new corrections from the estimate of the
written records, which the fill stages sum as they take segments. Each layer keeps the limit
below which its corrections must stay, set when the layer is over. A tile takes at most three
sizing runs. After the third, the fill settings of the latest run without a layer over are
loaded again, or the fallback empties the layers from ``j'`` up by giving them the key of layer
``j' - 1`` and no room. In both cases the two fill passes write the records and the tile is
emitted without a further sizing run. The two fill passes of every search and of the rewrite
sign the positions of the segment beats that they could not read (a CRC-32 with
``ij2_crc32``), and the signature of the fitting run, or of the third run for the fallback, is
kept. When the rewrite ends with another signature, the records are written again with every
budgeted layer empty, because they would not be the measured ones. Both signatures are voted
bitwise, because a flipped bit would empty every budgeted layer of the tile.

The unit logs BUDGET_LOW once per tile, before the first search, when a budgeted layer is
starved.

Histogram and key walk
~~~~~~~~~~~~~~~~~~~~~~

``ij2_pcrd_bin`` gives each hull segment its own bin, the largest key below 1,024 that it passes
(-1 for none), and its prefix bin, the smallest own bin of the block so far. For each residue
``f`` of the key it normalizes ``(4 + f) * dL``, so that one compare of mantissas with ``W`` and
one subtraction of exponents give the largest passing exponent ``e_f``, and the bin is the
largest ``4 e_f + f``. A segment with ``dL = 0`` or ``W = {255, 0xFFFF}`` takes bin 1,023. The
pipeline returns every segment 7 cycles after it was taken.

``ij2_pcrd_hist`` keeps the length sum and block count of every bin in four SECDED RAMs of 512
words of 44 bits. There are two copies of the histogram, and the adds of even and odd cycles go
to different copies, so one copy is read while the other is written back. Each copy holds the
even and the odd bins in separate RAMs. An add that follows an add to the same bin of the same
copy takes that add's sum instead of the RAM word, so the stream never stalls.

The walk reads one bank of both copies per cycle from bin 1,023 down, clears the bin above it in
the other bank, and sums the copies to the bin's cost ``Lh + 3 Nh``. Behind the reads it keeps
the room that the current layer would have after the next bin, so each cycle either moves one bin
down or resolves a layer. The walk ends when the last bin is cleared and the last budgeted layer
is resolved.

================================== ==========================================================
figure                             value
================================== ==========================================================
last add to the earliest walk      4 cycles (``IJ2_PCRD_HIST_DRAIN``)
walk start to its end              max(1,026, 1,032 + z - K_z) cycles, 1,026 to 1,039
reset to an empty histogram        512 cycles
prefix bin latency                 7 cycles
================================== ==========================================================

Allocation time
~~~~~~~~~~~~~~~

With ``S`` hull segments in the tile, ``B`` blocks with segments, ``N`` blocks in all, ``Lr``
cycles of read latency and ``n`` sizing runs, a pass takes about ``S + 3B + Lr`` cycles and the
walk 1,040, so the allocation takes about::

    C = H + N + Lr + n * (3 * (S + 3B + Lr) + 1,040 + C_size) + F

where ``H`` is the time the hull builder needs for the tile's last blocks after the end-of-tile
token, ``C_size`` is the tier-2 sizing time of the tile (``doc/units/t2.rst``) and ``F`` is two
more fill passes when the tile ends with the latest fitting run or the fallback. The number of
layers does not enter the formula. The period of one band-tile with four bands at the full input rate is 2.25 cycles per tile sample:
147,456 cycles for a 256 x 256 tile and for a 2,048 x 32 tile, and 9,437,184 for 2,048 x 2,048.

The second fill pass can wait for the record writer, because at most eight blocks wait for
their records. A tile with many blocks then takes about ``N * (Lr + 30) / 8`` cycles for it in
place of ``S + 3B + Lr``, which the estimates below use where it is larger. The hull building
after the tile end and the sizing runs take most of the time.

============================= ========== ====== ====== ==== ==== ========== ======== =========
case (``make`` target)        tile       layers S      B    runs allocation estimate band-tile
                                                                 cycles              period
============================= ========== ====== ====== ==== ==== ========== ======== =========
three_layers (``test-pcrd``)  256        3      432    25   1    17,769     17,471   147,456
eight_layers (``test-pcrd``)  256        8      432    25   2    37,192     36,784   147,456
edge_2048x32 (``test-pcrd``)  2,048 x 32 8      554    40   2    73,978     73,169   147,456
eight_layers_2048             2,048      8      12,334 709  1    338,511    329,591  9,437,184
(``test-pcrd-rate-long``)
============================= ========== ====== ====== ==== ==== ========== ======== =========

The estimates take ``H`` and ``C_size`` as the testbench measured them: 9,341 and 5,064 cycles
for three_layers, 9,341 and 21,456 (two runs) for eight_layers, 3,510 and 60,663 (two runs) for
edge_2048x32, and 7,270 and 271,775 for eight_layers_2048. The walk took 1,028 cycles in every
case.

The testbench memory answers reads after 120 cycles and writes after 40, with no other client.

Errors
------

================================= ========================================================
condition                         action (all events PCRD_MERR unless noted)
================================= ========================================================
allocation word write error       detail 0; the block is rewritten once with zero passes
failed rewrite                    detail 1; not retried, the block is listed as a void record
                                  with ``alloc`` set
block to list, void list full     detail 11 in place of detail 1, 3 or 5; the block's slot is
                                  voided
pass record read error            detail 2; the block gets an empty hull (zero passes)
hull write error                  detail 3 per failed burst, with its block; the header is
                                  written again as an empty hull, and when that write fails
                                  too the block is listed
hull header read error            detail 4; the block gets zero passes
layer record write error          detail 5, with its block; not retried, the block is listed
hull stack word uncorrectable     detail 6, with its block; the block gets an empty hull
                                  (zero passes)
block summary word uncorrectable  detail 7, with its block; the summary reads as zero, so the
                                  block gets zero passes; only the first in a tile is logged
pass-record queue word            detail 8, with its block; the block gets an empty hull (zero
uncorrectable                     passes), as for a record read error
hull write data queue word        detail 9, with its block; the header is written again as an
uncorrectable                     empty hull (zero passes)
histogram word uncorrectable      detail 10; the word is taken as zero; only the first in a
                                  search is logged
segment beat read error in a      not logged; the segment and the rest of its block get no
pass                              bin, and a fill pass signs its position (see Allocation)
starved layer                     BUDGET_LOW once per tile, detail the highest layer whose
                                  budget is below its empty tile-part
================================= ========================================================

A failed hull burst leaves undefined bytes in the header or in a segment that the header
promises. A hull beat reports its error after it has left the queue, so the beat is already on
its way to memory, and the header written ahead of it can promise a damaged segment. In both
cases the hull builder writes the header again with zero segments and zero totals once every
burst of the block is answered. The allocator reads only the header of such a block, so the
block is allocated as one without passes, as the reference model allocates a block listed in
``Config.zero_blocks``. Should that header write fail too, the block is listed as a void record
with ``alloc`` clear, so the allocator never reads its header (Void records).

The builder does not wait for the write responses of a block before it starts the next one. A
failure that is answered after the block was left is noted with its block, and the header is
written again before the next block is left, or before the tile goes to the allocator. A block
is left only once every burst of the block before it is answered, so at most one such block is
pending. A reallocation job starts only with every hull write answered, so the pending block
always belongs to the slot of the last block set up.

Events of details 4 and 7 name the block's resolution and subband. The allocator looks them up
from the block number in a table of the first block of every subband, which it builds from the
tile size and level count at the start of each budgeted tile (two cycles a subband, before the
first pass over the tile).

Events of the three parts pass through one two-entry queue, retirement side first. A part whose
own four-entry event queue is full counts the dropped event. The allocator's own queue and the
two-entry queue drop an entry that cannot be corrected before they offer it, and count it
(``ev_dropped_q`` of the unit), so a damaged event is never logged.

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
histogram, 2 copies x 2 banks x 512 x  SECDED         word taken as zero, PCRD_MERR detail 10
44 bits (ij2_pcrd_hist)
record writer state, bursts            bitwise vote   none
outstanding (ij2_pcrd_ret)
void record list, 4 x 26 bits and 256  bitwise vote   none
slot flags
(ij2_pcrd_void)
hull builder state, stack depth, read  bitwise vote   none
error, beat loss, done and header
rewrite flags, pass reads left and in
flight, write burst control
(ij2_pcrd_hull)
allocator state, size mode, sizing     bitwise vote   none
count, runs, final, fitting-run and
refit flags, emptied layers
(ij2_pcrd_alloc)
segment issue control: busy flags,     bitwise vote   none
block counter, beats in flight, beats
left (ij2_pcrd_pass)
record bursts: beat, burst end,        bitwise vote   none
address sent, bursts outstanding
(ij2_pcrd_pass_rec)
histogram phase, sweep, layer and      bitwise vote   none
walk control (ij2_pcrd_hist)
subband walk: busy, phase, index,      bitwise vote   none
level, orientation (ij2_pcrd_locate)
W stage of the memory port: valid,     bitwise vote   none
last, data (ij2_pcrd_port)
job, tile, rewrite, burst tag, block,  voted FIFO     none
record and marker queues, with their
pointers
====================================== ============== ============================================

The unit has no tile or slot counter of its own, because the tile, slot and block travel with
every retirement and job. The following stores are not protected:

* The words of the job, tile, rewrite, burst tag, block, record and marker queues carry block
  numbers,
  tiles and addresses that steer record writes and allocation. They are held in voted FIFOs
  (``ij2_fifo_vote``), so flips in one copy of a word are outvoted at the next edge and counted in
  ``COR_COUNT[3]``, and no word of these queues is ever passed on damaged by flips in one copy.
  The pass-record, hull write data and event queues are SECDED FIFOs (``ij2_fifo``) and count
  their corrections in the same counter. The pass-record and hull write data queues have an
  action for an uncorrectable word (details 8 and 9 above). The error of a pass record arrives
  the cycle after the record is taken, while the block's hull is still being built, so the
  block's read-error flag can still be set.
* The block counter of the summary load and the segment index of the stream (``count_k_q``,
  ``seg_index_q`` in ij2_pcrd_pass). Both are cleared at the start of every pass, but a flip of
  the block counter during the summary load writes the later summaries to the wrong blocks.
  Voting them has not been tried against the clock yet.
* The subband table of ij2_pcrd_locate. A wrong entry only changes the resolution and subband
  of a logged event.
* Datapath values rebuilt for every block or pass: the top two hull vertices, the prefix bins,
  the running sums of the walk, the fill stages with their rooms and sums, and the per-layer
  budgets, targets, fill settings, corrections and sizes. A wrong value there changes which
  passes are chosen, and the sizing run still measures every layer against its budget. Only
  the records that the tile sends without a sizing run (the latest fitting run written again,
  or the fallback) are not measured.
* The job room flag of the record writer and the lossless flag of the held retirement
  (``job_room_q`` and ``ret_lossless_q`` in ij2_pcrd_ret). A wrong flag holds a block until the
  job queue has room, or lets it wait for that room inside the writer, where the room check of
  the record still applies.

Synthesis of the unit alone at the slow corner (``make synth-unit-pcrd``) gives 276,345 cells,
49,272 flops and 48,170 um2 besides the RAM macros, and meets 450 MHz with 0 ps to spare by the
layout estimate. The latest path runs from a room result of the walk into the fill settings
(``u_alloc.u_run.room_q``). The voters hold 30,213 copy bits. The voted block and record queues of the
record writer hold 8 words of 71 bits and 8 words of 472 bits, so they are most of the flops that
the histogram allocation adds.

The layout of the unit alone (``make pnr-unit-pcrd``) routes every net with no DRC violation and
meets the clock at both corners, with 99.3 ps of setup slack and 33.1 ps of hold slack at WC and
598.9 ps and 9.1 ps at BC. It holds 290,176 cells (50,265 um2) and 21 macros on a die of
120,197 um2, and both the synthesized and the routed netlist are proved equal to the RTL.

Limits
------

* A layer can end below 98 % of its reachable size. The fill of a layer takes segments only from
  its window (four bins below the key), each only while its cost fits the room left, and a
  correction changes the records only when it moves a key or a room. The cases that show it are
  listed in ``dv/pcrd/KNOWN_ISSUES``.
* The walk takes about 1,040 cycles whatever the size of the tile, so a small tile spends most
  of its allocation in the walk and in the sizing runs.
* A segment beat that fails to read in one pass only gives that pass other prefix bins for its
  block than the other passes of the search. The sizing run measures the records that result,
  and records sent unmeasured are replaced by empty layers when their signature differs from
  that of the run they repeat (see Allocation). Two different sets of lost positions with the
  same CRC-32 would be taken as equal.
* A block summary word that becomes uncorrectable in the middle of a search is not signed, so a
  rewrite after it can differ from its run without being emptied.
* A block summary that becomes uncorrectable between the histogram pass and the fill pass gives
  the block zero passes in every budgeted layer, while the keys were chosen with its segments.
  The records stay nested, and the sizing run measures them.
* A hull stack word is read twice (the check and the output). When the second bit of a word flips
  between the two reads, the damaged segment is written.
* The hull builder takes one event a cycle and holds one failed hull write that arrives with a
  header or beat event. A second failed write that arrives while one is held, and any event that
  finds the builder's event queue full, is dropped and counted in ``ev_lost_q``.
* Fixed-rate padding is written by ij2_cs from the size that ij2_t2 measures (``doc/units/cs.rst``).
* Retirements enter through one input register. While ij2_cs holds the tile messages, a lossy
  block of a later tile can wait there for job room, and the retirement of a re-encoded block
  then cannot enter, so the re-encode never ends. A backlog of budgeted tiles behind a block that
  fails its first codeword read can therefore stop the block. No testbench reproduces it yet.

Verification
------------

``make test-pcrd`` runs two testbenches.

``dv/pcrd/tb_pcrd.sv`` retires tiles of random blocks into lossless banks (one layer, and five
layers starting with rate 0) under tile-message backpressure and checks every record against the
retirement. It covers failed record writes (rewritten with zero passes), records across a 4 KB
page, a re-encoded block that retires again with other fields after its tile has gone (its record
must stay as it was and the next tile must not count it) and a reset in the middle of a tile, and
runs a second time from a random start state. After that reset the retirement ready must be low
in the first cycle and high in the second. The layer records past ``LAYERS`` must read zero. In
four tiles of different slots one block's write and rewrite both fail, and the block must be in
the void record list with ``alloc`` set, its slot and zbp when its tile message leaves. A fifth
such block must log detail 11, stay out of the full list and set the flag of its slot 24 alone.
Freeing each of the four slots must remove its entry and leave the flag, and freeing slot 24
must clear it. One
copy of each record writer voter is flipped during a record write, and exactly two voter
corrections and no memory correction must be counted. After a tile has left, a block of zbp 16
to 30 and a larger Mb is rewritten on ``cs_zero``. Its allocation word must then hold the zbp of
the descriptor sent, zero passes and the forced flag, as after every zero-pass request of the
testbench. In the deep backlog case the tile messages are held while 40 one-block lossless tiles
retire, until retirement has stalled for 1,000 cycles.
A zero-pass request for the block of the first of these tiles must then be answered on
``pcrd_zero_done`` within 5,000 cycles, with the block's record at zero passes, and every tile
message must follow once the messages are taken again. The last case does the same with 24 lossy
tiles of four zero-pass blocks, whose sizing messages are held, so the job queue fills with block
jobs. The hull header of block 1 of the first of these tiles cannot be written, so two
PCRD_MERR of detail 3 must be logged and the block must be the one entry of the list, with
``alloc`` clear and zbp 0. After its zero-pass request, a second request for the block whose
record write fails must log detail 1 and set ``alloc`` and the zbp of the descriptor in that
entry, with no slot voided. These tiles log BUDGET_LOW and are never sized, so the case ends the
run. Every event must carry engine 0xF. Each PCRD_MERR must name the bank, band and tile of the
block whose write failed, and each BUDGET_LOW a lossy tile of bank 0 and band 0, in tile order.

``dv/pcrd/tb_pcrd_rate.sv`` connects ij2_pcrd to ij2_t2. ``dv/pcrd/rate_case.py`` codes synthetic
tiles with the reference model and the testbench retires their blocks, with the model's pass
records in memory. The testbench reports each tile's allocation cycles, from the end-of-tile
token to the emitted tile message, and dumps every sizing run (measured size, key, target,
estimate of the written records, room left and window bound of each budgeted layer) and the
final layer records. Every event of the unit must carry engine 0xF, the code PCRD_MERR or
BUDGET_LOW, bank 0 and band 0, as the testbench drives them, and every PCRD_MERR must name tile 0,
where the cases plant their failures. The script checks the following:

* every layer of nonzero rate fits its budget, measured with the model's tier-2;
* records are nested, and each record's length and CRC match the block's passes;
* every budgeted layer uses at least 98 % of its reachable size;
* every block's cumulative passes equal the model's allocation under the same rules;
* the distortion that the allocation leaves (the sum of the pass decrements, scaled by plane and
  subband weight, of the passes not sent) is within 0.2 dB of the model's allocation;
* no tile takes more than three sizing runs;
* the void record list holds exactly the blocks whose hull header or layer records the case
  leaves undefined, with ``alloc`` clear, and slot 0 is voided when there are more than four;
* when a block is listed, the sizes of the last sizing run equal the model's tier-2 sizes of the
  final records with every listed block empty, which shows that ij2_t2 took those blocks with
  zero passes.

A case listed in ``dv/pcrd/KNOWN_ISSUES`` for one of these checks is reported without failing the
run. A rule review case is listed with the name of the one check it may fail, and every other
check of it still fails the run. In ``lost_passes`` the pass records of two blocks cannot be read, and in ``lost_hull`` the
hull writes of one block fail, so the testbench also checks that every failed hull burst logs
PCRD_MERR detail 3 with that block. The header rewrite of that block fails too, so it is listed. In ``lost_header`` the hull header of block 5 (resolution 2,
subband LH) cannot be read. Exactly one PCRD_MERR of detail 4 must be logged, naming that block
with its resolution and subband, and the block must get zero passes. In ``lost_record`` the first
write of block 5's layer 0 record during allocation fails once, and the testbench leaves that
beat claiming every pass of the block. Exactly one PCRD_MERR of detail 5 must be logged, and the
block is taken with zero passes whatever its records hold. In ``lost_header_write`` the hull
header of block 5 can never be written, so its rewrite as an empty hull fails too, and the
testbench leaves the header claiming one segment with every pass. Two PCRD_MERR of detail 3 must
be logged, and the records must equal the model's allocation with block 5 in
``Config.zero_blocks``. In ``lost_beat`` two bits of
the first segment beat of block 5 are flipped as the beat enters the hull write queue, after the
header that promises it. Exactly one PCRD_MERR of detail 9 must be logged, naming that block
with its tile, band, resolution and subband, and the records of the tile must equal the model's
allocation with block 5 in ``Config.zero_blocks``. In ``lost_bin`` two bits of a histogram word
are flipped after the first histogram pass, and exactly one PCRD_MERR of detail 10 must be logged
for tile 0. In ``realloc`` the block of tile 0 with the longest codeword is rewritten with zero
passes on ``cs_zero`` once the tile is out, and the tile is allocated again on ``cs_realloc``.
The records of the second allocation must equal the model's allocation with that block left
out, and the block's allocation word must show zero passes forced. In ``events_held`` eight
starved tiles are allocated while the unit's event output is held low until every tile is out.
The allocator's four-entry event queue and the unit's two-entry queue keep the BUDGET_LOW events
of tiles 0 to 5. The events of tiles 6 and 7 are dropped, and those two tiles must still be
emitted. Before the output is released, two bits of the held event of tile 1 are flipped, so the
unit's queue must drop it and count it once, and the other events must arrive in tile order. ``edge_2048x32`` is a
2,048 x 32 tile with the budgets of ``eight_layers`` and SOP. A further run repeats
``three_layers`` from a random start state. The last run, ``poisoned_start``, fills every word of
the hull stack, block summary and histogram RAMs before reset with a word of one flipped bit at
even addresses and two at odd ones. No corrected or uncorrectable word may then be read, because
no RAM word is read before it is written after reset.

Ten cases come from the review of the allocation rules, each with a check of its own:

======================== ===================================================================
case                     check
======================== ===================================================================
raised_target_overshoot  a run after one whose only faults were short layers has no layer
                         over its budget
stranded_room            layer 0 uses 98 % of its reachable size, or the room left is below
                         the cost of every block's next segment in the window
slow_growth_reach        every layer below the last ends within its reachable size, and a
                         fallback keeps every layer below the lowest over one
flat_one_run             a tile whose layers take every segment takes one sizing run
equal_keys_forced        in the first run, no layer with the key of the layer below is over
                         its budget
lost_beat_research       a beat lost in an unmeasured fill pass sends every budgeted layer
                         empty, and no layer is over its budget
lost_beat_rewrite        a beat lost in the search of the latest fitting run is never sent
                         again unmeasured, and no layer is over its budget
header_estimate_2048     at most two sizing runs a tile, with the first run's difference
                         between measured and estimated size reported per layer
short_after_over         a layer over in the first run and short in the second is not raised
                         back to the correction of the first, so the tile is sent after two
                         sizing runs
lost_beat_persistent     a beat that no search can read, of a segment that no layer takes,
                         still lets the rewrite of run 2 after a third run over send the
                         records of run 2
======================== ===================================================================

Two cases take upsets in tile 0. In ``three_layers`` one length bit of hull stack word 1 is
flipped after the last pass of a block is pushed, one segment count bit of another block's
summary is flipped before the first histogram pass, and one copy of each of the eleven voters is
flipped while it is in use. The records must equal the model's, both RAMs must report corrected
words, and every voter must report exactly one disagreement, counted in ``COR_COUNT[5]``. In
``lost_passes`` two bits of each of the same words are flipped. Both blocks must get zero passes,
with one PCRD_MERR of detail 6 and one of detail 7, each naming the block, tile, band, resolution
and subband. ``make test-pcrd-rate-long`` runs ``eight_layers_2048`` and ``header_estimate_2048``,
2,048 x 2,048 tiles with 1,024 blocks and the budgets of ``eight_layers``.

======================= ============================== ============================================== ======= ================
case                    settings                       bytes used / budget per layer                  sizing  allocation
                                                                                                      runs    cycles
======================= ============================== ============================================== ======= ================
three_layers            256 x 256, 5 levels,           2035/2048, 8122/8192, 20440/20480              1       17,769
                        64/256/640
tight_markers           300 x 200, RPCL, SOP, EPH,     398/400, 2375/2400; 65/68, 407/412             1; 2    14,548; 17,653
                        16/96
last_unlimited          256 x 128, 128 then 0          2037/2048, all passes                          1       14,954
near_full               256 x 256, SOP, 1100/1300      35195/35200, 41584/41600                       1       16,416
starved                 256 x 256, SOP, EPH, 1/40      layer 0 empty, 1269/1280                       1       14,562
events_held             1024 x 512, SOP, EPH, 1/40,    layer 0 empty, 1259/1280 to 1272/1280          1 or 2  12,841 to 15,009
                        events held
one_level               256 x 256, 1 level, SOP, EPH,  903/960, 1858/1920, 2862/2880                  1       14,352
                        30/60/90
two_tiles_flat          512 x 256, RPCL, EPH, 200/201  6298/6400, 6307/6432; 6313/6400, 6322/6432     1; 1    13,844; 14,189
slow_growth             256 x 256, SOP, EPH, 8/9/10/11 185/256, 239/288, 293/320, 347/352             2       24,458
lost_passes             256 x 256, 4 levels, 200 then  6377/6400, all passes                          1       15,402
                        0
lost_hull               256 x 256, 4 levels, 200 then  6335/6400, all passes                          1       14,837
                        0
lost_header             256 x 256, 4 levels, 200 then  6288/6400, all passes                          1       15,688
                        0
lost_record             256 x 256, 4 levels, 200 then  6288/6400, all passes                          3       27,291
                        0
lost_header_write       256 x 256, 4 levels, 200 then  6399/6400, all passes                          1       14,817
                        0
lost_beat               256 x 256, 4 levels, 200 then  6335/6400, all passes                          1       15,778
                        0
lost_bin                256 x 256, 4 levels, 200 then  6355/6400, all passes                          1       15,916
                        0
eight_layers            256 x 256, 5 levels,           634/640, 1269/1280, 2269/2560, 3798/3840,      2       37,192
                        20/40/80/120/180/260/340/410   5655/5760, 8134/8320, 10612/10880, 12967/13120
realloc                 256 x 256, SOP, 64/256/640     2036/2048, 8079/8192, 20410/20480              1; 1    17,879; 10,508
key_steps               128 x 128, 1 level,            191/208, 193/256, 283/472, 285/584, 618/624    2       9,859
                        26/32/59/73/78
eight_layers_2048       2048 x 2048, rates of          40582/40960, 81154/81920, 162700/163840,       1       338,511
                        eight_layers                   243888/245760, 366152/368640, 529499/532480,
                                                       692865/696320, 835780/839680
edge_2048x32            2048 x 32, SOP, rates of       633/640, 1270/1280, 2531/2560, 3812/3840,      2       73,978
                        eight_layers                   5716/5760, 8257/8320, 10795/10880, 13017/13120
raised_target_overshoot 256 x 256, SOP, 13/26/52       407/416, 827/832, 1651/1664                    2       24,786
stranded_room           256 x 256, SOP, 13             403/416                                        2       18,983
slow_growth_reach       256 x 256, SOP, EPH, 8/9/10/11 186/256, 240/288, 294/320, 348/352             2       24,685
flat_one_run            512 x 256, RPCL, EPH, 200/201  6262/6400, 6271/6432; 6347/6400, 6356/6432     1; 1    13,799; 14,330
equal_keys_forced       256 x 256, 64/66/68/70         2037/2048, 2078/2112, 2124/2176, 2164/2240     2       25,902
lost_beat_research      256 x 256, 4 levels, 200 then  6384/6400, all passes                          1       15,757
                        0
header_estimate_2048    2048 x 2048, rates of          40582/40960, 81162/81920, 162690/163840,       1       338,188
                        eight_layers                   243891/245760, 366158/368640, 529498/532480,
                                                       692875/696320, 835787/839680
lost_beat_rewrite       256 x 256, 34                  1072/1088                                      1       14,704
refit_after_over        three_layers, biased sizes     1429/2048, 8169/8192, 20419/20480              3       35,559
fallback_after_over     three_layers, biased sizes     2038/2048, 2044/8192, 2050/20480               3       35,155
short_after_over        256 x 256, 2, biased sizes     60/64                                          2       18,849
lost_beat_persistent    128 x 128, 3/18/33/46, biased  20/24, 143/144, 261/264, 364/368               3       31,886
                        sizes
lost_queue              256 x 256, 4 levels, 200 then  6308/6400, all passes                          1       16,170
                        0
hull_events_held        256 x 256, 4 levels, 200 then  19/6400 (slot voided), all passes              1       12,181
                        0, events held
zero_length_pass        256 x 256, 4 levels, 200 then  6395/6400, all passes                          1       16,219
                        0
few_segments            256 x 256, 4 levels, DROP 7,   2028/2048, all passes                          1       8,894
                        64 then 0
hull_events_collide     256 x 256, 4 levels, 200 then  6390/6400, all passes                          1       14,695
                        0
poisoned_start          96 x 64, 3 levels, 800,        2396/2400                                      1       9,470
                        poisoned RAMs
======================= ============================== ============================================== ======= ================

In ``short_after_over`` the unit sees layer 0 of tile 0 three bytes above its measured size in
sizing runs 1 and 3, as if a block header took 3 bytes more than its estimate, because no scene of
the testbench gives a first run over at this budget. In ``lost_beat_persistent`` it sees layer 3
of tile 0 twenty bytes below its size in run 2, so a third run is searched, and segment 15 of
block 4, the last of its block, cannot be read from the start of the tile until it is sent. The
model allocates both tiles from the same biased sizes and lost beat, so their records are
compared with the model's, which is not done for the other two biased cases.

Five cases aim at corners of the hull builder:

=================== =========================================================================
case                check
=================== =========================================================================
lost_queue          two bits of block 5's first pass record are flipped in the pass-record
                    queue, so exactly one PCRD_MERR of detail 8 must name the block with its
                    tile, band, resolution and subband, and the records must equal the model's
                    allocation with block 5 in ``Config.zero_blocks``
hull_events_held    the hull writes of blocks 3 to 7 fail (ten bursts by the model's hulls,
                    and five header rewrites) while the unit's events are held until the
                    tile is out. The two-entry queue and the builder's four-entry queue keep
                    six detail 3 events, and the builder's ``ev_lost_q`` must count the other
                    nine. Blocks 3 to 6 fill the list and block 7 voids slot 0, so every
                    block of the tile must be sent with zero passes
zero_length_pass    the first pass of block 5 is reported with length 0 and CRC 0, so its hull
                    starts with a vertex of no length step. Every hull area of the tile
                    (header and segments) must equal the model's hull, and the records the
                    model's allocation of the same pass records
few_segments        the model codes the tile with ``CODING.DROP`` at 7, so five blocks have
                    hulls of two segments, held in the two top flops with no stack RAM word to
                    read before the header. Every hull area must equal the model's hull
hull_events_collide the write responses of block 4, whose hull writes fail, are held back
                    until the header of block 5, whose pass records cannot be read, enters the
                    write queue. The first failed response then arrives in that cycle, and
                    one detail 2 and three detail 3 events (two bursts and the header
                    rewrite) must be logged
=================== =========================================================================

Every case passes, and the model gives the same records block for block. In
``hull_events_collide`` the failed write that meets the header's event is held for one cycle and
logged after it.

Every case that is not listed with a fault in tile 0 gives the model's records block for
block, so the distortion is the model's (0.000 dB). The cases listed in ``dv/pcrd/KNOWN_ISSUES``
use less than 98 % of a reachable size in some layers (from 48.8 % in layer 3 of ``key_steps`` to
97.9 %), and the model gives the same records for all of them. ``lost_beat_research`` and
``lost_beat_rewrite`` never reach the rewrite that they are meant to damage, and are listed
there too. The first run of ``header_estimate_2048`` measures 378 to 3,893 bytes below the
estimate of the written records, from layer 0 to layer 7.

``make test-pcrd-hist`` runs the prefix bin pipeline and the histogram in their own testbenches
(``dv/pcrd_hist``) against an independent Python reference of the key rule and the walk.
Two histogram passes add one-segment blocks in pairs on consecutive cycles to a bin that no other
segment uses, so each copy holds one block of every pair. Two bits of that bin's word are flipped
in copy 0 in the first pass and in copy 1 in the second before the walk reads it, and the keys,
rooms and estimates must equal the reference with the flipped copy's half of the bin taken as
zero.

The chain test of the codestream unit (``doc/units/cs.rst``) also runs a budgeted band through
ij2_pcrd, ij2_t2 and ij2_cs and decodes it with ffmpeg (``make test-chain``): 49.88 dB, the same
as the reference model at the same budgets.

The bound checker ``dv/pcrd/ij2_pcrd_chk.sv`` checks the handshakes, that a tile end and a
finished tile move on only with no record or hull write outstanding, that a sizing request
follows the acknowledgement of every layer record, that no more than eight record bursts are
outstanding, and that no word of the hull stack, block summary or histogram RAMs is read before
it was written after reset.
