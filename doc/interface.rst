Iisalmi-J2K interface
=====================

Iisalmi-J2K (``ij2_top``) encodes four 12-bit bands into four JPEG2000 Part 1 codestreams. You
configure it through an AXI4-Lite register port, feed pixels on four AXI4-Stream inputs, give it
an AXI4 master port into external memory, and take the codestreams from one AXI4-Stream output.
Everything runs on one clock, ``clk``, with one active-low asynchronous reset, ``rst_n``.

Ports
-----

================== ===== ====== ===============================================================
port               dir   width  meaning
================== ===== ====== ===============================================================
clk                in    1      clock, 450 MHz in the reference flow
rst_n              in    1      asynchronous reset, active low, released synchronously inside
s_axil_*           both  -      AXI4-Lite slave, 12-bit address, 32-bit data (AW, W, B, AR, R)
irq                out   1      level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``
s_pix_tvalid       in    4      one bit per band
s_pix_tready       out   4      one bit per band
s_pix_tdata        in    64     band ``b`` in bits ``16*b+15:16*b``, the sample in bits 11:0
s_pix_tuser        in    4      start of frame, on the first sample of a frame
s_pix_tlast        in    4      end of line, on the last sample of each line
m_axi_aw*/w*/b*    both  -      AXI4 write channels, 4-bit ID, 32-bit address, 128-bit data
m_axi_ar*/r*       both  -      AXI4 read channels, ``m_axi_ruser[0]`` marks a poisoned beat
m_cs_tdata         out   64     codestream bytes, first byte in bits 7:0
m_cs_tkeep         out   8      valid bytes, contiguous from bit 0
m_cs_tlast         out   1      last beat of a tile-part transfer
m_cs_tdest         out   2      band
m_cs_tvalid        out   1
m_cs_tready        in    1
================== ===== ====== ===============================================================

The AXI4 master issues INCR bursts of 1 to 16 beats with ``arsize``/``awsize`` of 16 bytes,
16-byte aligned addresses, no burst crossing a 4 KB boundary, ``cache = 0b0011`` and
``prot = 0``. The ID is the issuing unit (table below). At most 16 bursts are outstanding.
``m_axi_rready`` and ``m_axi_bready`` are held high outside reset, so the memory can return data
whenever it likes. Responses with the same ID return in order, as AXI requires, and responses with
different IDs may return in any order. SLVERR and DECERR on a read beat, and ``ruser[0]`` on a
beat, mark that beat as lost. SLVERR and DECERR on a write response mark the whole burst as failed.

==== ============================== ====
ID   client                         dir
==== ============================== ====
0    pixel staging (ij2_pix)        W
1    DWT staging read (ij2_dwt)     R
2    coefficient store (ij2_cstore) W
3-10 tier-1 engines 0 to 7          R, W
11   rate control (ij2_pcrd)        R, W
12   tier-2 (ij2_t2)                R, W
13   codestream (ij2_cs)            R, W
==== ============================== ====

Reset
-----

``rst_n`` resets every flop that holds control state. The configuration registers return to their
reset values, both frame banks are freed, every queue is emptied and external memory is no longer
referenced. A frame in progress is lost, and the next frame starts from its SOF. Memory contents and
the RAM arrays are not reset and are never read before they are written.

``rst_n`` is released through three two-flop synchronizers inside the block, and their majority
resets the logic, so an upset in one synchronizer flop resets nothing. Every unit then holds its
readies low from a flop of its own, which the reset clears and the first clock edge after the
synchronizer's release sets. The table gives the edge of ``clk`` at which a transfer that you
offer from the release of ``rst_n`` is taken, counting the first rising edge after ``rst_n``
rises as edge 1. Every ready and valid output is low while ``rst_n`` is low and up to the edge
before the one in the table, so a transfer is held until that edge and then taken.

========================== ================================================ ====
port                       first transfer                                   edge
========================== ================================================ ====
AXI4-Lite AW, W and AR     access accepted                                  4
AXI4-Lite B and R          response to that write and read                  8
each pixel input           sample accepted                                  4
AXI4 master R and B        response accepted                                4
AXI4 master AW and AR      request offered, not before this edge            7
AXI4 master W              beat offered, not before this edge               8
codestream output          beat offered, not before this edge               4
========================== ================================================ ====

The AXI4 master and the codestream output have nothing to offer until you have enabled the block
and a frame has come in, so their rows give the first edge at which a transfer is possible. A
request passes three register slices on its way out, the client's own, that of its channel and
the port slice, and each takes it only once its ready flop has set. Every channel of the
AXI4-Lite slave, the AXI4 master and the pixel inputs passes a port slice at the block's edge, so
an AXI4-Lite response leaves two edges after the unit behind it would send it. A W beat cannot leave before the AW of its burst
has been granted. If ``rst_n`` rises within the recovery time of an edge, the synchronizer may not
count that edge, and every port then starts one edge later.

Because ``CTRL.ENABLE`` resets to 0, a sample taken before software sets it is dropped without an
event. Because the AXI4 memory, the stream peers and the host share ``rst_n``, a memory response
for a burst issued before reset can never arrive after it.

Pixel input
-----------

Each band is an independent stream of lines of ``width`` samples. While ``CTRL.ENABLE`` is 0 every
input accepts and drops its samples, ignores SOF and logs nothing, so a disabled block never fills
the event log. ``tuser`` marks the first sample
of a frame and ``tlast`` the last sample of each line. A band that is not enabled in the frame's
band mask still has its input accepted and dropped, so its sensor never stalls.

``tready`` of a band falls only while that band's next staging buffer is still being read by the
DWT, while a line is being padded, while the band's SOF waits for a frame bank, for two cycles
after a bank grant, and while the band's 32-beat write queue is full under memory backpressure. The input checks
are:

================================= ==========================================================
condition                         action
================================= ==========================================================
line shorter than ``width``       padded with mid-scale (2,048) samples, event LINE_SHORT
line longer than ``width``        excess samples dropped, event LINE_LONG
SOF before the frame's last line  frame finished with mid-scale lines, event SOF_EARLY
samples outside a frame           dropped until a SOF, event NO_SOF once between the end of a
                                  frame (or reset) and the next SOF
staging write error               lines of that burst read back as zero, event STAGE_WERR
================================= ==========================================================

Frames and banks
----------------

Settings are written to a shadow set and reach the hardware through one of two frame banks. Every
band numbers its frames. The first SOF of a band that opens a new frame number takes a bank for
that frame. When ``CTRL.COMMIT`` is pending, the shadow set is copied into the bank and the request
is cleared; otherwise the bank gets a copy of the previous frame's settings. After reset both banks
hold the reset values of the shadow set, so a first frame without a commit is coded with them.
The SOFs of the other
bands with the same frame number join that bank, so every band of one frame is coded with one set
of settings, whatever the skew between bands. Frame ``f`` uses bank ``f mod 2``. A SOF that opens
frame ``f`` while bank ``f mod 2`` still holds frame ``f - 2`` is held off (``tready`` low) until
the bank is released, and ``IRQ_STATUS.SOF_HELD`` is set.

A frame waits for the EOC of every band that is enabled in its band mask and not aborted, and its
bank is released in the cycle after the last of them. A band that lags behind asks for the frame
after its last one: one frame behind, it joins the newest frame, two behind, the frame before it.
``CTRL.ABORT`` for a band ends the band's open frame at once with mid-scale lines (its EOC still
follows), and removes the band from every frame it has not joined. A returning aborted band whose
SOF comes while the newest frame's bank is still held joins that frame, and otherwise opens a new
one.

While a commit request is pending, writes to the shadow registers are refused with SLVERR and leave
them unchanged. Writing ``CTRL.WITHDRAW`` cancels the request. A commit that meets a SOF in the same
cycle is taken by that SOF. A write to the shadow set in the same cycle as the SOF that takes a
commit is refused, because the request is still pending in that cycle.

Registers
---------

Every register is 32 bits wide. Reads of undefined offsets return 0 with OKAY, writes to them are
ignored with OKAY. Writes with a partial ``wstrb`` update only the enabled bytes. Bits outside the
fields of an RW register read as 0, and writes to them are ignored. RO registers ignore writes.
W1C bits clear where a 1 is written. W1P bits act once where a 1 is written and read as 0.

========= ============== ======= ===================================================================
offset    name           access  fields
========= ============== ======= ===================================================================
0x000     ID             RO      0x494A3200
0x004     VERSION        RO      [31:16] major, [15:0] minor, 0x00010000 for release 1.0
0x008     CTRL           RW      [0] ENABLE (reset 0), [1] COMMIT (write 1 to request, reads 1 while
                                 pending), [2] WITHDRAW (W1P), [3] FENCE_CLEAR (W1P), [7:4] ABORT
                                 per band (W1P)
0x00C     STATUS         RO      [1:0] bank busy, [2] commit pending, [3] idle, [15:8] fenced
                                 engines, [19:16] bands in a frame
0x010     IRQ_STATUS     W1C     [0] EVENT (log not empty), [1] LOG_OVF, [2] FRAME_DONE,
                                 [3] SOF_HELD, [4] VOTE_UNC
0x014     IRQ_ENABLE     RW      same bits, reset 0
0x018     LOG_STATUS     RO      [5:0] entries in the log, [31:16] entries lost to overflow
                                 (saturating, cleared by reset)
0x01C     LOG_DATA_LO    RO      bits 31:0 of the oldest entry (0 when empty)
0x020     LOG_DATA_HI    RO      bits 63:32 of the oldest entry
0x024     LOG_POP        W1P     [0] removes the oldest entry
0x028     FENCE          RO      [7:0] fenced engines
0x02C     FRAME_COUNT    RO      frames completed (all joined bands sent EOC), wraps
0x030+4i  COR_COUNT[i]   RW      corrected errors of source i (0 DWT and coefficient-store memories,
                                 1 T1 block memories, pass-record stores and dispatcher memories,
                                 2 T1 state memories, 3 T2, rate-control and codestream-unit
                                 memories, 4 event log, 5 voted registers and the memory
                                 master's W slice; the queues of a unit count with its
                                 memories, the pixel input's in 0);
                                 saturating at 0xFFFFFFFF; a write sets the value
0x060     STAGE_BASE     RW      staging area base, bits 3:0 read 0
0x064     STAGE_LOG2     RW      [4:0] log2 of one staging buffer in bytes
0x068     SLOT_BASE      RW      tile slot ring base, bits 3:0 read 0
0x06C     SLOT_CFG       RW      [7:0] slot count (4 to 255, reset 4, at least 8 for four bands at
                                 the full input rate), [12:8] log2 of the slot size,
                                 [20:16] log2 of the per-block codeword area (4 or more, reset 14)
0x070     CW_OFF         RW      codeword area offset in a slot
0x074     REC_OFF        RW      block record area offset in a slot
0x078     HULL_OFF       RW      hull segment area offset in a slot
0x07C     TP_OFF         RW      tile-part staging offset in a slot
0x080     SPARE_OFF      RW      spare tile-part offset in a slot
0x084     ROI_OFF        RW      ROI bitmap area offset in a slot
0x088     WDOG_BASE      RW      watchdog base, cycles (reset 0x0004_0000)
0x08C     WDOG_BP        RW      [15:0] watchdog allowance per bit-plane, cycles (reset 0x8000)
0x090     FENCE_WIN      RW      [7:0] fencing window in jobs (reset 64)
0x094     SCRUB          RW      [15:0] cycles between scrub steps of the voted registers (reset 16)
0x100     IMG_SIZE       RW, S   [14:0] width, [30:16] height (1 to 16,384)
0x104     TILING         RW, S   [1:0] tile size code (T = 256 << code), [6:4] levels (1 to 5),
                                 [8] wavelet (0 for 5/3, 1 for 9/7), [9] progression (0 LRCP,
                                 1 RPCL), [15:12] layers (1 to 8)
0x108     CODING         RW, S   [3:0] band enable, [13:8] code-block style (COD bits), [16] SOP,
                                 [17] EPH, [23:20] LSB planes dropped, [24] omit level-1 HH,
                                 [25] fixed-rate padding, [26] ROI enable
0x10C     ROI_SHIFT      RW, S   [4:0] ROI up-shift
0x110+8j  ROI_RECT[j]    RW, S   word 0: [14:0] x0, [30:16] y0; word 1: [14:0] x1, [30:16] y1
                                 (x1, y1 exclusive), j = 0 to 3
0x130+4l  LAYER_RATE[l]  RW, S   [15:0] cumulative rate of layer l in 1/256 bit per sample, 0 for
                                 every remaining pass
0x150+4i  QSTEP[i]       RW, S   [15:0] QCD step (exponent in 15:11, mantissa in 10:0), [31:16]
                                 reciprocal of the step, unsigned 1.15; subband order of QCD
========= ============== ======= ===================================================================

Registers marked S are the shadow set. Their reset values give a 256 x 256 single-band lossless
frame: IMG_SIZE 256 x 256, TILING code 0, five levels, 5/3, LRCP, one layer, CODING band mask
0x1 and everything else 0, LAYER_RATE 0, QSTEP 0.

A job's watchdog also runs while its reads wait behind other clients' bursts, so WDOG_BASE must
exceed the longest time that the memory can hold a read.

The configuration registers, the frame banks and the control state are held as three voted copies.
A scrubber compares the copies of one register every SCRUB cycles and rewrites a single disagreeing
copy, counting it in COR_COUNT[5]. A register whose three copies all differ raises VOTE_UNC and
logs event VOTE_UNC. A host write in the same cycle as a scrub of the same register wins, and the
scrub of that register is skipped for that round.

Event log
---------

Every event is one 64-bit entry in a 32-entry SECDED FIFO. When it is full, a new entry is dropped,
LOG_STATUS counts it and IRQ_STATUS.LOG_OVF is set. Several events in one cycle are taken in a
fixed order, lowest source first, and none is lost while the FIFO has room.

======= ====== =============================================================================
bits    field  meaning
======= ====== =============================================================================
63:58   code   event code (table below)
57:56   band
55:44   tile   tile index
43:41   res    resolution (0 for the lowest)
40:39   sb     subband (0 LL, 1 HL, 2 LH, 3 HH)
38:28   block  block number k within the tile
27:24   engine tier-1 engine, 0xF when none
23      bank   frame bank
22:0    detail event specific (line number, count, address bits)
======= ====== =============================================================================

The engine field names the tier-1 engine of the job for codes 0x10 to 0x17, 0x19 and 0x31, and is
0xF for every other code.

==== ================ ===================================================================
code name             meaning
==== ================ ===================================================================
0x01 LINE_SHORT       line padded with mid-scale; detail is the line number
0x02 LINE_LONG        excess samples dropped; detail is the line number
0x03 SOF_EARLY        frame finished with mid-scale lines; detail is the line reached
0x04 NO_SOF           samples dropped before a SOF
0x05 STAGE_WERR       staging write failed, lines read as zero
0x06 BAND_ABORT       band frame ended by CTRL.ABORT
0x07 PIX_UNC          uncorrectable pixel-input beat queue word, lines read as zero (detail in
                      ``doc/units/pix.rst``)
0x08 STAGE_RERR       staging read lost, samples read as zero
0x09 DWT_UNC          uncorrectable line-buffer error, tile marked corrupt
0x0C COEF_WERR        coefficient write failed, block sent with zero passes
0x0D SEG_UNC          uncorrectable coefficient segment-buffer error, block sent with zero passes
0x0E CST_VOTE         coefficient-store tile context or geometry voter without majority, block
                      sent with zero passes
0x0F SUM_UNC          uncorrectable block-summary error in the coefficient store, block sent with
                      zero passes
0x10 BLKMEM_UNC       uncorrectable block-memory error, job retried
0x11 STATE_UNC        uncorrectable context-state error, job retried
0x12 WATCHDOG         job exceeded its watchdog, retried
0x13 COEF_RERR        coefficient or bitmap read lost, block sent with zero passes
0x14 CW_WERR          codeword or pass-record write failed, job retried
0x15 MQ_CTX           MQ context-state parity error, job retried
0x16 RETRY_LIMIT      third fault of a job, block sent with zero passes
0x17 FENCE            engine fenced
0x18 OMITTED          block omitted by the level-1 HH option (logged only in a build with the
                      dispatcher parameter LOG_OMITTED set)
0x19 REC_UNC          uncorrectable pass-record store error, job retried
0x1A ROB_UNC          uncorrectable reorder-buffer, outcome or slot job word, block sent with
                      zero passes
0x1B STATE_VOTE       dispatcher fence table word without majority, word cleared
0x1C PCRD_MERR        hull, allocation or record access failed, or a hull stack (detail 6),
                      block summary word (detail 7), pass-record queue word (detail 8) or
                      hull write data queue word (detail 9) uncorrectable, block given zero
                      passes; detail 11 when the void record list was full and the block's
                      slot was voided
0x1D BUDGET_LOW       budget below the empty tile-part, tile sent with empty packets
0x20 T2_MERR          tier-2 record read failed, block given zero passes or tile closed
                      (detail in ``doc/units/t2.rst``)
0x21 T2_VOTE          tier-2 voter without majority, tile closed with empty packets
0x22 T2_UNC           uncorrectable tier-2 memory error, tile closed with empty packets; detail
                      0 node RAM, 1 packet buffer, 2 pass-length RAM, 3 queue word
0x23 T2_STATE         voted tier-2 packet bounds, subband geometry or closing record without
                      majority, tile closed with empty packets; detail 0 bounds or geometry, 1
                      closing record
0x24 CRC_MISMATCH     copied codeword failed its CRC, block re-encoded
0x25 CW_RERR          codeword read failed during assembly, block re-encoded; detail 2 when
                      the piece would end past its block's codeword area and was not read,
                      detail 4 when past the end of the staging area
0x26 TP_WERR          tile-part or Psot write failed, rewritten or rebuilt; detail 4 when
                      bytes at or past the end of the staging area were dropped
0x27 READBACK_ERR     staged tile-part read-back failed, burst retried or tile-part rebuilt
0x28 REENCODE_FAIL    second failure of a block, block given zero passes, tile reallocated
0x29 REBUILD          tile-part rebuilt in the spare area
0x2A CS_CRC_UNC       uncorrectable prefix CRC in the codestream unit, piece sent unchecked
0x2B REPLAY_UNC       uncorrectable beat of a replayed tile-part burst (detail 0), write queue
                      word (detail 1) or packer byte (detail 2), tile-part rebuilt
0x2C CS_VOTE_UNC      codestream unit's tile message or block number without a majority, or an
                      uncorrectable copy of a parked tile message
0x2D REALLOC_SKIP     budgeted tile emitted again from its first allocation, because more than
                      four of its blocks got zero passes (detail bit 0) or a zero-pass list entry
                      was uncorrectable (detail bit 1)
0x30 VOTE_UNC         voted register without majority
0x31 QUEUE_UNC        uncorrectable word taken from a tier-1 engine's queue, job retried
==== ================ ===================================================================

External memory
---------------

You reserve the staging area and the tile slot ring and program their bases. The block never
touches memory outside them.

Staging. Each band has three tile-row staging buffers of ``2^STAGE_LOG2`` bytes at
``STAGE_BASE + (3*band + buffer) << STAGE_LOG2``. A buffer holds the lines of one tile row, line
``r`` at byte ``r * stride`` with ``stride = 16 * ceil(width/8)``, one 16-bit two's complement
sample per column, padding at the end of a line undefined. A buffer must hold ``T * stride``
bytes. Three buffers let a band stage a short last tile row and the next frame's first row while
the previous full row is still read.

Tile slots. There are ``SLOT_CFG.COUNT`` slots of ``2^SLOT_LOG2`` bytes, slot ``s`` at
``SLOT_BASE + s << SLOT_LOG2``. Inside a slot, with ``k`` the block number and ``N`` the largest
block count of a tile (at most ``T*T/4096 + 3L + 1``):

================ ================================ ===================================================
area             address in the slot              contents
================ ================================ ===================================================
coefficients     ``k << 13``                      64 rows of 128 bytes, row ``y`` at ``y*128``, column
                                                  ``x`` at ``2x``, 16-bit sign-magnitude; only the
                                                  block's own width and height are defined
codewords        ``CW_OFF + k << CW_LOG2``        the block's codeword bytes
block records    ``REC_OFF + k << 11``            pass records and allocation (below)
hull segments    ``HULL_OFF + k << 11``           rate-control hull of the block
ROI bitmaps      ``ROI_OFF + k << 9``             one bit per sample, row ``y`` at ``8y``
tile-part        ``TP_OFF``                       the staged tile-part
spare            ``SPARE_OFF``                    second tile-part area for rebuilds
================ ================================ ===================================================

Each area must be large enough for ``N`` blocks, and the tile-part areas for the largest
tile-part. Every record field is little-endian.

================== ======================================================================
record offset      contents
================== ======================================================================
0                  [31:0] pass count, [63:32] codeword length, [95:64] CRC-32 of the codeword
16 + 16p           pass p: [31:0] length ``L_p``, [63:32] distortion ``D_p`` (signed),
                   [95:64] CRC-32 ``C_p``, [127:96] 0
1536               allocation: [7:0] zbp, [15:8] total passes, [16] zero passes forced,
                   [17] re-encoded
1552 + 16l         layer l: [31:0] cumulative passes, [63:32] cumulative length,
                   [95:64] CRC-32 of the prefix of that length
1680               [79:0] the block's retired descriptor, 0 after a rewrite with zero
                   passes
1696               block 0 only: closing packet of a tier-2 fault (``doc/units/t2.rst``)
================== ======================================================================

Units write a slot area only while the slot belongs to the band-tile they work on, and a unit
reads an area only after the write that produced it was acknowledged. Two units never write the
same area of a slot. The slot ring is used in band-tile order: a slot is taken when the DWT starts
a band-tile and freed when that band-tile's tile-part has left the output, so slots are freed in
the order they were taken.

A location whose write answered SLVERR or DECERR holds undefined bytes, and no unit takes a
length, a pass count or a zbp from it. Rate control lists on chip, until the codestream unit frees
the slot, every block whose record or hull header can be undefined: a block whose allocation
record write and zero-pass rewrite both failed, a block whose layer record write failed, and a
block whose hull header write failed again after its rewrite. Rate control allocates a listed
block as one without passes, and tier-2 takes it with zero passes, with the zbp of the list entry
when the allocation word is undefined too. The list holds four blocks. A block that finds it full
voids its slot instead: every block of that band-tile is then taken with zero passes, so its
tile-part holds empty packets only.

The codestream unit never reads a body piece that would end past its block's codeword area
(``2^CW_LOG2`` bytes). Such a piece counts as a failed codeword read (CW_RERR, detail 2). A
staging area (tile-part or spare) ends at the lowest offset of another area of the slot that lies
above its own offset (``CW_OFF``, ``REC_OFF``, ``HULL_OFF``, ``TP_OFF``, ``SPARE_OFF`` or
``ROI_OFF``, whether or not that area is in use), or else at the end of the slot. The codestream
unit never writes or reads a staging area at or past its end (``doc/units/cs.rst``).

Codestream output
-----------------

Each enabled band and frame gives one codestream, in tile-part transfers as ``doc/coding.rst``
describes. Transfers of different bands interleave only at ``tlast`` boundaries. Output follows
band-tile order, the order in which the DWT started the band-tiles, so each band's tile-parts
leave in tile order. ``tvalid`` can fall inside a transfer, and the sink must accept such gaps.
