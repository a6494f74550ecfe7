Units and internal interfaces
=============================

Iisalmi-J2K is a chain of units joined by valid/ready channels, with one AXI4 master (ij2_mem)
shared by every unit that uses external memory. The field layouts of every channel are localparams
in ``rtl/include/ij2_defs.vh``, and ``rtl/ij2_top.v`` shows how the units connect. Each unit has its
own document in ``doc/units/``.

Work flows as band-tiles. Every work item carries the one-bit frame-bank tag of its frame, and a
unit reads its per-frame settings from ``cfg_frame`` through that tag (bank ``b`` in bits
``b*IJ2_CFG_W +: IJ2_CFG_W``). Global settings are in ``cfg_glb``. Both buses come from voted
registers in ij2_regs and change only when a bank is filled or software writes a global register.

A port list is read before its module body, so the widths it needs are macros in
``rtl/include/ij2_widths.vh``. A file includes that header before ``module`` and writes the width
as ```IJ2_DESC_W``. Inside the body, a module includes ``ij2_defs.vh`` (and ``ij2_regmap.vh`` for
register offsets), where each of these macros is also a localparam of the same name. You change
such a value in ``ij2_widths.vh`` only. A new width for a port list goes there as well, and its
line in ``ij2_defs.vh`` takes the value from the macro.

Channels
--------

Every channel below transfers when valid and ready are both high, except the ones marked as pulses,
which the receiver always accepts. A sender holds valid and data until the transfer.

============================= ============== =====================================================
channel                       from, to       item
============================= ============== =====================================================
pix_sof_req / regs_sof_grant  pix, regs      per band: SOF waiting for a bank (level); grant is a
                                             pulse with ``regs_sof_bank`` the bank
regs_abort                    regs, pix      per band pulse from ``CTRL.ABORT``
pix_row (IJ2_ROWMSG)          pix, dwt       a tile row of a band is staged: bank, band, buffer,
                                             tile row ``ty``, line count, bad-line mask, last row
                                             of the frame
dwt_strel (pulse)             dwt, pix       a staging buffer has been read completely
dwt_cs (IJ2_DC)               dwt, cstore    TILE_START, then every coefficient, then TILE_END
cs_slot_free (pulse)          cs, dwt        the oldest slot is free again
cst_desc (IJ2_DESC)           cstore, disp   block descriptors, then the end-of-tile token
disp_job / eng_job_ready      disp, engine   a job (descriptor, job id, attempt)
eng_start (pulse)             engine, disp   the engine starts coding job id
eng_res (pulse)               engine, disp   the job's outcome
disp_kill (pulse)             disp, engine   abandon job id (watchdog)
disp_ret (IJ2_RET)            disp, pcrd     retired blocks in dispatch order, and end-of-tile
                                             tokens
cs_reenc / disp_reenc_done    cs, disp       a descriptor to encode again, and its retirement
pcrd_tile (IJ2_TMSG)          pcrd, t2       a tile's allocation is written; mode emit or size
t2_size (pulse)               t2, pcrd       tile-part size found in sizing mode
t2_tk (IJ2_TK)                t2, cs         tile-part tokens
cs_eoc (pulse)                cs, regs       a band's EOC of a frame has left (band, bank)
ev, cor                       every unit,    events (IJ2_EV) and one-cycle correctable-error
                              regs           pulses, one bit per counter source
============================= ============== =====================================================

Staging rows
~~~~~~~~~~~~

ij2_pix writes each band's lines into the band's staging buffers in turn (0, 1, 2, 0, ...) and
sends ``pix_row`` when the last line of a tile row has been written and acknowledged. ``lines`` is
the tile row's height, ``T`` or less for the last row. Bit ``g`` of ``bad`` marks lines ``g*T/32``
to ``(g+1)*T/32 - 1`` of the row as lost, and the DWT reads those lines as zero. ``last`` marks the
frame's last tile row. The DWT sends ``dwt_strel`` once it has read every tile of the row.

Band-tiles and coefficients
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The DWT starts the oldest fully staged band-tile when a slot is free, taking the next slot of the
ring. It sends TILE_START (bank, band, tile field, slot, tile width and height), then every
coefficient of the band-tile once, then TILE_END with the corrupt flag. A COEF item carries the
coefficient (signed, 5/3 integer or 9/7 with ``IJ2_97_FRAC`` fraction bits), the level (1 to
``L``; the LL band has level ``L``), the subband, and ``x`` and ``y`` inside the subband.
Coefficients of one subband arrive in raster order. Subbands can interleave in any way.

Block descriptors
~~~~~~~~~~~~~~~~~

ij2_cstore sends one descriptor per code-block once every coefficient write of the block has been
acknowledged, in any order, and then one end-of-tile token (kind EOT, ``blk`` the block count of
the tile) after the last descriptor of the tile. A descriptor carries bank, band, tile, slot,
resolution, subband, block number ``k``, block width and height, ``Mb``, ``zbp``, ROI mode, and two
flags: ``wr_err`` (a coefficient write failed) and ``omit`` (level-1 HH omitted). A flagged block
retires with zero passes and never reaches an engine. A block whose coefficients are all zero has
``zbp = Mb`` and goes to an engine like any other, which codes no pass.

Jobs and results
~~~~~~~~~~~~~~~~

A job is a descriptor with its job id (the reorder-buffer entry) and attempt number. An engine's
``job_ready`` is high while it has a free job slot; it holds two jobs, one coding and one loading.
The engine pulses ``start`` when it begins coding a job and ``res`` when it finishes, with status
DONE, FAULT (uncorrectable block or state memory error, MQ context parity), LOST (a coefficient or
bitmap read error) or CWERR (a codeword or record write error), the job id and attempt number of the
job, the pass count, the codeword length and the CRC-32 of the whole codeword. A DONE result is sent only after every codeword and record
write of the job has been acknowledged. After ``kill`` the engine abandons that job and sends no
result for it. A result already on its way can still arrive after the kill, and the dispatcher
drops it whenever it comes, because it takes a result only for the attempt that a slot holds.

Engine memory use: the engine reads the block's coefficients (and its ROI bitmap), writes the
codeword to its codeword area and the pass records and record header to its block record
(``doc/interface.rst``).

Retirement and allocation
~~~~~~~~~~~~~~~~~~~~~~~~~

ij2_disp retires jobs and tokens in dispatch order. A retired block carries its descriptor, the
zero-pass flag, the pass count, the length and the CRC. ij2_pcrd writes every block's allocation
record (offset 1536 of the block record) and its descriptor (offset 1680) and, at the tile's
end-of-tile token, once every record write is acknowledged, sends ``pcrd_tile``. A block that
ij2_cs sent back for a re-encode retires again, and ij2_pcrd takes it without a record write. A
layer of rate 0 takes every pass that earlier layers left, so with one layer of rate 0 the
allocation is all passes and no search runs.

Tier-2 and assembly tokens
~~~~~~~~~~~~~~~~~~~~~~~~~~

For each tile ij2_t2 reads the allocation records and sends to ij2_cs: TILE_START (the tile
message), then for each packet PKT_START, the header bytes as HDR items (up to 8 bytes, first byte
in bits 7:0, count in ``IJ2_TK_HDR_BYTES``), the SOP marker segment and the EPH marker inside the
HDR items where enabled, and one BODY item per included block (block ``k``, byte offset and length
of the piece, and on the block's last piece in the tile-part the CRC-32 of the codeword prefix it
ends and the last flag), and finally TILE_END. ij2_cs writes SOT, SOD and the tokens into the slot's
tile-part area, copies bodies from the codeword area, checks each block's CRC, patches Psot,
reads the tile-part back onto the output, and frees the slot.

Recovery
--------

Every upset or error that can reach a stored value has one action, chosen so that the codestream
still decodes. Each event is logged once with the band, tile, resolution, subband, block and
engine that apply (``doc/interface.rst``, "Event log").

========================================== =============================================================
condition                                  action
========================================== =============================================================
correctable SECDED error, single voted     corrected in place and counted in ``COR_COUNT``, never an
copy wrong                                 engine fault
uncorrectable block-memory or state        engine fault: the job is retried, on another engine while an
error, MQ context parity, watchdog         unfenced one remains, zero passes after the third fault, and
                                           an engine with two faults within ``FENCE_WIN`` jobs is fenced
                                           (never the last unfenced engine)
coefficient or bitmap read lost            the block retires with zero passes, no engine fault
coefficient or bitmap write error          the descriptor is flagged and the block retires with zero
                                           passes
codeword or record write error             the job is retried without counting against the engine, zero
                                           passes after the third attempt
staging write error                        the lines of that group read as zero
staging read error                         the lost samples read as zero
uncorrectable word of a pixel-input beat   the beat's line group reads as zero, or the whole tile
queue                                      row when the half with the group field is lost (PIX_UNC)
uncorrectable line-buffer error            the tile continues and its TILE_END is marked corrupt
hull, allocation or record access error    the block gets zero passes before assembly
tier-2 voter without majority or           the tile-part rewinds to the start of the current packet, and
uncorrectable tier-2 RAM error             that packet and every later one are sent empty. The closing
                                           packet is recorded in the slot, and every later sizing, emit
                                           or replayed run of the band-tile closes there
CRC mismatch or codeword read error        the block is re-encoded from its coefficients and the piece is
during assembly                            copied again; a second failure gives the block zero passes and
                                           the tile is reallocated
tile-part or Psot write error              the burst is written once more, then the tile-part is rebuilt
                                           in the spare area before output starts
staged read-back error                     the burst is read once more, then the tile-part is rebuilt in
                                           the spare area by replaying the recorded allocation, zero-pass
                                           decisions and closing packet
uncorrectable coefficient segment-buffer   the beat is written as read, the descriptor is flagged
error                                      ``wr_err`` and the block retires with zero passes (SEG_UNC)
uncorrectable block-summary error in the   the block is flagged ``wr_err`` and retires with zero passes
coefficient store                          (SUM_UNC)
coefficient-store tile context or          every block of the tile released afterwards is flagged
geometry entry without majority            ``wr_err`` and retires with zero passes, each logged
                                           (CST_VOTE)
uncorrectable pass-record store error      engine fault (REC_UNC): the job is retried like a block-memory
                                           error, and the retry rewrites the whole record
uncorrectable reorder-buffer entry or      the entry retires with zero passes (ROB_UNC), named by the
outcome word                               key copy of its descriptor, and the event carries that
                                           block's fields
uncorrectable job word of a dispatcher     the job is finished without a retry and its entry retires
slot                                       with zero passes (ROB_UNC, detail bit 3), named by the
                                           reorder-buffer entry
dispatcher fence table word without        the word is cleared, so the engine is unfenced with no charged
majority                                   fault, and STATE_VOTE names the engines in its detail
uncorrectable tier-2 pass-length word      as for the other tier-2 RAMs: the packet restarts and the
                                           tile closes (T2_UNC, detail 2)
tier-2 packet bounds or closing record     the tile closes from the current packet and the word is
without majority                           rewritten from its first copy (T2_STATE)
tier-2 closing record unreadable, of       the tile closes at packet 0, so no packet is longer than
another tile or not written                sized (T2_MERR, detail 4)
tier-2 closing record write error          logged, the tile goes on (T2_MERR, detail 3)
uncorrectable prefix CRC of a block in the the piece is copied without its CRC check and the CRC it
codestream unit                            computes is stored for the next piece (CS_CRC_UNC)
uncorrectable beat in the replay RAM of    the burst is written as read and the tile-part is rebuilt in
the codestream unit                        the spare area (REPLAY_UNC)
tile message or block number of the        logged once (CS_VOTE_UNC) and the first copy is used; a wrong
codestream unit without a majority         block number fails its CRC check and is handled as a CRC
                                           mismatch
uncorrectable rate-control hull stack or   the block gets zero passes (PCRD_MERR, detail 6 or 7)
block summary word
uncorrectable word of the rate-control     the block gets zero passes (PCRD_MERR, detail 8)
pass-record queue
uncorrectable word of a tier-1 engine's    engine fault (QUEUE_UNC): the job is retried like a
coefficient, MQ item or codeword beat      block-memory error
queue
uncorrectable word of a DWT staging or     the tile continues and its TILE_END is marked corrupt, as for
output queue                               a line-buffer error (DWT_UNC)
uncorrectable word of a coefficient-store  every block of the tile that the next coefficient belongs
queue                                      to, released from then on, is flagged ``wr_err`` and retires
                                           with zero passes, each logged (CST_VOTE)
uncorrectable word of the event queue of   the entry is dropped before it is offered and counted in the
tier-2, the codestream unit or a tier-1    queue's ``ev_lost_q`` like an entry that met a full queue, and
engine                                     the codestream does not depend on it
uncorrectable word of the event queue of   the entry is logged as read, and the codestream does not
rate control                               depend on it
uncorrectable word of a tier-2 token,      the tile closes from the current packet as for a tier-2 RAM
header item or record tag queue            error (T2_UNC, detail 3)
uncorrectable TILE_START or TILE_END token the TILE_START is built again from the voted tile message,
word of tier-2                             the TILE_END takes its type from a copy, and the tile goes on
                                           (T2_UNC, detail 5 or 6)
uncorrectable word of tier-2's locate      the block's T2_MERR carries its fields as read and is
queue                                      followed by T2_UNC with detail 4
uncorrectable word of a write queue of the the burst is written as read and the tile-part is rebuilt in
codestream unit                            the spare area (REPLAY_UNC, detail 1)
uncorrectable word of the codestream       the beat counts as a memory read error of its kind (CW_RERR
unit's read queue                          and a re-encode, an unreadable descriptor, or READBACK_ERR
                                           and a second read)
uncorrectable parked tile message          the second copy of the message is used (CS_VOTE_UNC, detail
                                           bit 2)
uncorrectable zero-pass list entry, or     no reallocation: the tile is emitted again from its first
more than four zero-pass blocks in a       allocation with those blocks empty, within every budget
budgeted tile                              (REALLOC_SKIP)
uncorrectable word of the rate-control     the block's hull header is written again as an empty hull,
hull write data queue                      so the block gets zero passes (PCRD_MERR, detail 9)
uncorrectable byte of a beat leaving the   the beat is written as read and the tile-part is rebuilt in
codestream unit's packer                   the spare area (REPLAY_UNC, detail 2)
uncorrectable word of any other queue      the word is passed on as read without an event
========================================== =============================================================

A rebuilt tile-part resumes output at the byte offset already reached, once the CRC-32 of its
rebuilt prefix equals that of the bytes already sent. When a block that could not be read back is
sent as zero bytes of its recorded length and lies inside the prefix already sent, the lengths are
unchanged, so output resumes at the same offset without the CRC match and the event is logged. The
output therefore never waits on a match that cannot come.

The small queues that steer bursts, rows, jobs and records have no entry in the table, because
their words are voted and not coded (``ij2_fifo_vote``). These are the row, W burst, tracking and
row message queues of the pixel input and the job, tile, rewrite, burst tag, record and marker
queues of rate control. Flips in one copy of such a word are outvoted and counted.

The rows for the event queue of rate control and the last row are remaining weaknesses. A damaged
entry of that event queue is logged as read.

Queue heads
~~~~~~~~~~~

The heads of the coded queues that a consumer holds a word in stay inside a code until the
consumer takes the word. The engine's coefficient and MQ item queues, the coefficient store's
completion queue and the codestream unit's read and write queues keep their head as a code word in
the queue (``HEAD_REG``). Tier-2's token register and the codestream unit's beat register hold their word
coded again, because those units must know of an uncorrectable word before the next unit takes
it, and the queue reports it only when the word is taken. The park queue holds both copies of a
message as code words up to the decoders behind its head. The following stays unprotected.

=============================================== ==================================================
case                                            reason
=============================================== ==================================================
a parked tile message whose two copies are both a third copy would add another 256-word RAM for a
damaged                                         case that needs two upsets in one parked message.
                                                The message is used as read from the first copy
                                                and CS_VOTE_UNC carries detail bits 2 and 3
a queue word flipped once in the array and once the word is uncorrectable when it is taken, and
more in the head register                       the queue's own action applies
the quad registers that the engine's window     they are datapath registers of the window, like
loads from the coefficient queue's head         the other pipeline registers of the engine
the decoded read register inside every SECDED   its word is used only in the cycle after the read
RAM wrapper (``ij2_ram_secded``)
=============================================== ==================================================
