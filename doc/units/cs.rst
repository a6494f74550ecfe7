Codestream assembly (ij2_cs)
============================

ij2_cs builds each band-tile's tile-part in the slot's tile-part area and then streams it out.
It takes the tokens of one tile from ij2_t2, writes the main header (on the band's tile 0), SOT
with a zero ``Psot``, SOD, the header bytes and the code-block bodies, and EOC after the band's
last tile. When every write is acknowledged it patches ``Psot``, reads the staged bytes back and
sends them on ``m_cs_*`` as one ``tlast``-delimited transfer. Tiles are handled one at a time, in
token order, which is band-tile order, so slots are freed in the order they were taken.

The unit is split into these modules:

=============== ==================================================================================
module          contents
=============== ==================================================================================
ij2_cs          token handshake and the connections between the modules below
ij2_cs_tile     tile registers, tile message and block number votes, staged length, staging area
                ends, ``Psot`` bytes, slot free and EOC pulses
ij2_cs_feed     main header, marker, COM, token and body bytes into the packer
ij2_cs_back     codeword, descriptor and read-back read requests, and the output
ij2_cs_seq      sequencer: voted state and next-state logic
ij2_cs_body     body copy with its CRC check and the prefix CRC RAM
ij2_cs_pack     byte packer, and the rewind to a packet or piece start
ij2_cs_recovery re-encode, spare-area rebuild and event log
ij2_cs_reenc    descriptor read, re-encode request and the failing block's resolution and
                subband (inside ij2_cs_recovery)
ij2_cs_rebuild  spare-area rebuild, zero-pass request, reallocation requests and the tile
                messages to ij2_t2 (inside ij2_cs_recovery)
ij2_cs_park     park queue of tile messages, two SECDED copies in RAM (inside ij2_cs_rebuild)
ij2_cs_event    event entries and the event queue (inside ij2_cs_recovery)
ij2_cs_hdr      main header bytes, a table computed from the tile's frame bank
ij2_cs_pad      tile size, tile position in the band and the COM segments of fixed-rate padding
                (inside ij2_cs_tile)
ij2_cs_wr       write queue, data bursts, replay of a failed burst, ``Psot`` writes, beats dropped
                at the area end
ij2_cs_rd       codeword, descriptor and read-back bursts, their read queue and the zero beats
                past the area end (inside
                ij2_cs_back)
ij2_cs_out      output beats, the skipped prefix of a rebuilt tile-part and the CRC-32 of the
                bytes sent (inside ij2_cs_back)
=============== ==================================================================================

The sequencer states and the token fields that the unit reads are listed once in
``rtl/include/ij2_cs_states.vh``. Every module includes ``ij2_defs.vh`` inside its
body, and its port list uses the width macros of ``ij2_widths.vh``.

Ports
-----

=================== ===== ============== ============================================================
port                dir   width          meaning
=================== ===== ============== ============================================================
cfg_frame           in    2 x IJ2_CFG_W  frame banks, read through the tile's bank
cfg_glb             in    IJ2_GLB_W      SLOT_BASE, SLOT_LOG2, CW_LOG2, CW_OFF, REC_OFF, HULL_OFF,
                                         TP_OFF, SPARE_OFF, ROI_OFF
t2_tk_*             in    IJ2_TK_W       tokens from ij2_t2 (valid/ready)
pcrd_tile_*         in    IJ2_TMSG_W     tile messages from ij2_pcrd (valid/ready)
t2_tile_*           out   IJ2_TMSG_W     tile messages to ij2_t2 (valid/ready), with the replay of a
                                         tile that is rebuilt
m_cs_tdata          out   64             codestream bytes, first byte in bits 7:0
m_cs_tkeep          out   8              valid bytes, contiguous from bit 0
m_cs_tlast          out   1              last beat of a tile-part
m_cs_tdest          out   2              band
m_cs_tvalid/tready  both  1              output handshake
cs_slot_free        out   1              pulse: the tile's last byte has left, its slot is free
cs_free_slot        out   8              slot of the tile, valid with ``cs_slot_free``
cs_eoc_valid        out   1              pulse: the band's EOC of this frame has left
cs_eoc_band/bank    out   2, 1           band and bank of ``cs_eoc_valid``
cs_reenc_*          out   IJ2_DESC_W     re-encode request, the block's descriptor (valid/ready)
disp_reenc_done     in    1              pulse: the re-encoded block has retired
cs_zero_*           out   IJ2_DESC_W     zero-pass request to ij2_pcrd, the block's descriptor
                                         (valid/ready)
pcrd_zero_done      in    1              pulse: the block's record is rewritten with zero passes
t2_replay_valid     out   1              the tile message on ``t2_tile_*`` is a replay
t2_replay_slot      out   8              slot of that replay
cs_realloc_*        out   IJ2_DESC_W     reallocation request to ij2_pcrd for a budgeted tile, named
                                         by a block that got zero passes (valid/ready)
mem_ar_*, mem_r_*   both                 codeword, descriptor and read-back reads (client IJ2_CL_CS)
mem_aw_*, mem_w_*,  both                 tile-part and Psot writes
mem_b_*
ev_*                out   IJ2_EV_W       events (valid/ready)
cor                 out   IJ2_NCOR       correctable-error pulses: RAMs in ``IJ2_COR_T2``, voters in
                                         ``IJ2_COR_VOTE``
=================== ===== ============== ============================================================

The token ready and the output valid are held low in reset by a flop that the reset clears, not
by ``rst_n`` itself, so the reset net reaches only asynchronous pins. A token is therefore taken
from the second cycle after reset.

Staged layout
-------------

The tile-part area starts at ``SLOT_BASE + (slot << SLOT_LOG2) + TP_OFF``, which must be 16-byte
aligned. It holds exactly the bytes that leave the output, in order:

=================== =======================================================================
bytes               contents
=================== =======================================================================
main header         band's tile 0 only: SOC, SIZ, COD, QCD and, with ROI enabled, RGN
SOT                 12 bytes; ``Psot`` is written as zero and patched at the end
COM segments        fixed-rate padding, when enabled and the tile-part is short of its budget
SOD                 2 bytes
packets             HDR token bytes and body pieces, in token order
EOC                 the band's last tile only (tile index ``ntx * nty - 1``)
=================== =======================================================================

``Psot`` counts from the first byte of SOT to the last byte of the last packet. The main header,
EOC and tile-part all ride in one output transfer.

Fixed-rate padding
------------------

When CODING.PAD is set and the last layer has a nonzero rate, ij2_t2 sizes the tile before it
codes it and sends the tile-part length in its TILE_START token (payload bits 79:48, with bit 80
set). The unit then computes the budget of the last layer, ``floor(A * LAYER_RATE[LAYERS-1] /
2048)`` with ``A`` the tile's sample count, and fills the difference with COM marker segments
between SOT and SOD: ``FF 64``, ``Lcom``, ``Rcom = 0`` and zero bytes. Every segment but the last
two is 65,537 bytes long. When the rest would leave a last segment below 6 bytes, the one before
it is shortened so that the last is 6 bytes. A tile-part
less than 6 bytes short of its budget is not padded. ``Psot`` includes the padding.

Assembly
--------

Bytes are gathered by a packer that takes up to 8 bytes a cycle and hands out 16-byte beats to a
32-beat write queue. The write side sends a burst once 16 beats are queued, or fewer when the
burst would cross a 4 KB page, and at the end of the tile-part sends the partial last beat with
its byte strobes. Each data burst keeps a copy of its beats in one of two replay slots (a 32-beat
RAM) until its write response, so at most two data bursts are outstanding. A replayed burst is
read from that RAM through a four-beat queue and sent once three beats (or all of a shorter burst)
are queued, so its write data never pauses inside the burst.

The byte strobes travel in a queue of their own beside the data. Both queues keep their head in a
register (``HEAD_REG``), so each holds up to 33 beats and both always hold the same beats. With a
head register on the data queue alone, a write channel that was held long enough let the data
queue take a 33rd beat that the 32-beat strobe queue refused. Every later strobe of the tile-part
then moved one beat early, and the partial strobes of the last beat were placed on the beat before
it, so bytes of that beat were never written.

A BODY token copies ``length`` bytes from ``CW_OFF + (k << CW_LOG2) + offset`` in the slot. The
codeword is read in bursts of up to 16 beats, with room for every beat reserved in a 32-beat read
queue before the burst is requested. The beats are taken half a beat per cycle, and the first one
is shifted to drop the bytes in front of ``offset``. A CRC-32 runs over the copied bytes, eight
at most per cycle. It starts at 0xFFFFFFFF when ``offset`` is 0 and
otherwise continues from the value stored for block ``k`` after its previous piece (a 2,048-entry
RAM), so at the end of every piece it is the CRC of the codeword prefix that the piece ends and is
compared with the CRC of the token.

A piece whose offset plus length exceeds ``2^CW_LOG2`` would end past the block's codeword area,
which only an undefined record can give. It is never read: no read is issued, nothing is staged,
and the piece fails as a codeword read error (CW_RERR with detail 2), so the block is re-encoded
and, when the piece is outside again, given zero passes.

Staging area end
~~~~~~~~~~~~~~~~

The tile-part area and the spare area each end at the lowest offset of another area of the slot
above their own (``CW_OFF``, ``REC_OFF``, ``HULL_OFF``, ``TP_OFF``, ``SPARE_OFF``, ``ROI_OFF``),
or else at the end of the slot (``doc/interface.rst``). The unit works both ends out from
``cfg_glb`` by comparing one offset a cycle, in a scan of seven cycles that runs all the time. A
change of these registers therefore takes effect within 14 cycles, and you must not make one
while a tile is open. The unit never writes or reads the area in use at or past its end:

* A BODY token whose piece would end past the area end, counted from the staged offset where it
  starts, is never read and fails as a codeword read error (CW_RERR with detail 4), as a piece
  past the codeword area does. The block is re-encoded and, when it fails again, given zero
  passes, and the tile is emitted again without it. An empty piece writes nothing and never
  fails this way.
* No data beat that ends past the area end is written. A burst that would cross the end is cut
  at it, and the beats behind the end are taken from the write queue and dropped. A ``Psot``
  beat past the end is skipped. The first dropped beat of a tile-part logs TP_WERR with detail 4.
* Read-back reads only the beats that end inside the area. The reader sends zero beats for the
  rest, so the output keeps the length of ``Psot``.

An area end that is not 16-byte aligned drops the beat that it cuts, as well as every beat behind
it.

With every record defined (``doc/units/pcrd.rst``, Void records) a tile-part reaches the area end
only when the area is smaller than the largest tile-part, which the layout rules forbid, or after
faults that the protection does not correct. The tile-part is then not decodable, but no byte
outside the area is touched.

A PKT_START token records the staged offset of the packet and the bytes of the partial beat in
front of it. A PKT_START with the rewind flag drains the write queue and then restores that
offset and partial beat, so the bytes written since the packet started are overwritten by what
follows. Bytes past the final length are never read back.

When TILE_END arrives, EOC is added if the tile is the band's last, the partial beat is written and
every write response is awaited. Then ``Psot`` (4 bytes, big-endian, at SOT + 6) is written with
byte strobes as one or two single-beat bursts, depending on whether it crosses a 16-byte line.

Re-encoding
-----------

A piece that fails its CRC, or whose codeword read returns an error, is logged and its block is
coded again once. The unit reads the block's descriptor from offset 1680 of its block record
(``REC_OFF + (k << 11)``) and logs the failure with the resolution and subband of that descriptor.
It then sends the descriptor on ``cs_reenc`` and rewinds the staged tile-part to the offset where
the piece began, in the same way as a packet rewind. When ``disp_reenc_done`` pulses, the piece is
copied again from the start. Coding is deterministic, so the codeword, its length and the allocation
do not change and the tokens already taken stay valid. Pieces of the same block that were copied
earlier were checked by their own prefix CRCs and are kept.

The prefix CRC of a failed piece is not stored, so the retry starts from the CRC of the previous
piece. A descriptor counts as unreadable when its read returns an error or when it names another
slot or block. Its events then carry the resolution of the current packet (from PKT_START) and
subband 0, because the record was the only source of the subband.

The unit remembers the last block it sent for re-encoding in the tile-part. A second failure of
that block, or a descriptor that cannot be read, is logged as REENCODE_FAIL, and the block is
given zero passes. The unit asks ij2_pcrd on ``cs_zero`` to rewrite the block's record with zero
passes, waits for ``pcrd_zero_done`` and takes the rest of the tile's tokens as usual. While it
waits, the unit takes no EMIT message of another tile. Rate control still answers the request,
because a zero-pass rewrite never waits for room in its job queue (``doc/units/pcrd.rst``). Once
the tile-part is drained, the tile is emitted a second time and staged in the tile-part area again.
No REBUILD is logged for this second emission. In it a second failure of any block is sent as
read, so a tile is emitted again at most once.

A lossless tile (``LAYER_RATE[0]`` of its bank is 0) is coded again from its records, because the
zero-pass rewrite has already updated them. The unit sends the tile's own message to ij2_t2 as a
replay, as for a rebuild.

Reallocation of a budgeted tile
-------------------------------

A budgeted tile whose block got zero passes is allocated again, so that the bytes the block leaves
free go to the other blocks. The unit lists the resolution, subband and number of every block of
the tile that got zero passes, up to four blocks. Once the tile-part is drained it sends one
request per listed block on ``cs_realloc``, named by the tile's bank, band, tile, slot and the
block's fields. The requests wait for the drain because rate control rewrites the records that
ij2_t2 reads while it codes the first emission. Every request makes ij2_pcrd allocate the tile
once more and send one EMIT message for it. Only the last of these allocations leaves every listed
block empty, so the unit takes and drops the earlier messages and passes the last one to ij2_t2,
marked as a replay of the tile's slot.

Before the first request the unit passes every list entry once through the list queue, so that a
damaged entry is found before any request leaves. The tile is not allocated again when its list
overflowed (a fifth block got zero passes) or an entry is uncorrectable. No request is sent, the
unit logs REALLOC_SKIP once for the tile, and the tile is emitted a second time from its first
allocation, as a lossless tile is. That emission equals the first allocation of the tile with every
block that got zero passes left empty, because their records were rewritten with zero passes and
no other record changed. It is never longer than the first emission, so every layer stays within
its budget. The list is emptied one entry a cycle while the tile is replayed, and the overflow and
damage notes stay set until the next tile starts, so no entry of this tile reaches the next one.

============ ===============================================================================
detail bit   meaning of the REALLOC_SKIP event
============ ===============================================================================
0            more than four blocks of the tile got zero passes
1            an entry of the zero-pass list was uncorrectable
============ ===============================================================================

The event names the tile's band, tile and bank, with resolution, subband and block 0.

Rate control sends the EMIT messages of tiles whose jobs were queued ahead of a request before the
message the request brings. While the unit sends its requests and waits for that message, it
therefore takes the EMIT messages of other tiles into a park queue, so rate control is never held
on them. Once the tile's slot is freed, the parked messages go to ij2_t2 first, in the order they
came, and a new message from ij2_pcrd waits until the last of them has left. Sizing messages pass
at all other times. Every parked tile holds a slot of its own, so at most ``SLOT_CFG.COUNT - 1``
messages can be parked. The queue holds 255, which covers every count the register allows.

The park queue keeps each message in two RAMs of 256 words, each word coded on its own. A message
is read only once parked messages are released, so it never waits in the unprotected head
register while the tile is open. A copy with an uncorrectable word is replaced by the other copy
and logged as CS_VOTE_UNC with detail bit 2, naming the band, tile and bank of the message. Both
copies uncorrectable set detail bit 3 as well, and the first copy is used as read.

Rebuild in the spare area
-------------------------

A tile-part that cannot be staged or read back is built again in the slot's spare area
(``SLOT_BASE + (slot << SLOT_LOG2) + SPARE_OFF``) from a replay of the tile by ij2_t2. Three
faults start a rebuild:

* a data burst whose write fails twice (noted, and acted on once the tile-part is drained),
* a ``Psot`` write that fails twice,
* a staged beat that fails its read-back twice.

The tile messages from ij2_pcrd pass through this unit on their way to ij2_t2. While a tile is open,
from its TILE_START until its slot is freed, emit messages are held back and sizing messages pass,
so ij2_t2 is always free for a replay once its sizing run ends. For the replay the unit sends the
tile's own message in emit mode and holds ``t2_replay_valid`` with the tile's slot on
``t2_replay_slot``, so that ij2_t2 can tell a replay from a first run. ij2_t2 reads the recorded
allocation and pass records again, so the replayed tokens match the first ones, and the unit stages
them in the spare area exactly as before. In the rebuild a piece is never re-encoded: a beat that
cannot be read is copied as zero bytes, which keeps every length, and a piece that fails is logged
(CW_RERR or CRC_MISMATCH with detail 1) and kept as read. A piece past the codeword area or the
area end is logged as CW_RERR with detail 3 and copied as zero bytes without a read, as a beat
that cannot be read, so every length is kept. Bytes at or past the area end are dropped as
above.

Output of the rebuilt tile-part resumes at the byte offset the first output reached, which is 0
after a write failure. The bytes in front of it are read back but not sent, and their CRC-32 is
compared with that of the bytes already sent. Then REBUILD is logged and output goes on, whether
the CRCs match or not, so the output never waits on a match that cannot come. When a zero-filled
block lies inside the prefix already sent, the mismatch is expected and the event says so. A
fault in the spare area is handled as before the rebuild: the bytes are written or sent as read.

============ ===============================================================================
detail bit   meaning of the REBUILD event
============ ===============================================================================
1:0          cause: 0 data burst, 1 ``Psot``, 2 read-back
2            the CRC-32 of the rebuilt prefix equals that of the bytes sent
3            a zero-filled block lies inside the prefix already sent
============ ===============================================================================

Output
------

Once the ``Psot`` write is acknowledged, the staged bytes are read back in bursts and sent 8 bytes
per cycle. ``tkeep`` is 0xFF on every beat but the last, and ``tlast`` marks the last beat.
``tvalid`` can fall inside a transfer while reads are outstanding. After the last beat
``cs_slot_free`` pulses, and ``cs_eoc_valid`` as well when the tile carried EOC.

Errors
------

=============================== ====================================================================
condition                       action
=============================== ====================================================================
copied piece fails its CRC      event CRC_MISMATCH (block ``k``); the block is re-encoded and the
                                piece copied again
codeword read error             event CW_RERR (block ``k``); as for a CRC mismatch
piece past the codeword area    event CW_RERR (block ``k``) with detail 2; the piece is not read and
                                is handled as a codeword read error
piece past the area end         event CW_RERR (block ``k``) with detail 4; as above
piece past the codeword area or event CW_RERR (block ``k``) with detail 3; the piece is copied as
the area end, in a rebuild      zero bytes without a read
data beat at or past the area   event TP_WERR with detail 4, once per tile-part; the beat is not
end                             written, and read-back sends zero bytes in its place
second failure of a block       event REENCODE_FAIL (block ``k``) after the CRC_MISMATCH or CW_RERR,
                                detail 1 when the descriptor read failed; the block gets zero
                                passes, a budgeted tile is allocated again, and the tile is
                                emitted again
Psot write error                event TP_WERR with detail 1; ``Psot`` is written once more, and a
                                second failure logs TP_WERR with detail 3 and starts a rebuild
tile-part data write error      event TP_WERR with detail 0; the burst is written once more from its
                                replay slot, ahead of any new burst. A second failure logs TP_WERR
                                with detail 2 and starts a rebuild after the tile-part is drained
read-back error on a beat       event READBACK_ERR with detail 0; before any byte of that beat leaves,
                                the reads in flight are dropped and read-back starts again at that
                                beat. A second error in the same tile-part logs READBACK_ERR with
                                detail 1 and starts a rebuild
rebuilt tile-part resumes       event REBUILD with the detail of the table above
uncorrectable prefix CRC        event CS_CRC_UNC (block ``k``); the piece is copied without its CRC
                                check, and the CRC computed over it is stored for the next piece
uncorrectable word of the write event REPLAY_UNC with detail 1; the beat is written as read and the
or strobe queue, the replay     tile-part is rebuilt in the spare area, as for a replay RAM error
queue or the replay slot queue
uncorrectable read queue word   the beat counts as a memory read error of its kind: a codeword beat
                                logs CW_RERR and the block is re-encoded, a descriptor beat makes the
                                descriptor unreadable, and a read-back beat logs READBACK_ERR and is
                                read again
uncorrectable parked message    event CS_VOTE_UNC with detail bit 2 for the parked tile; the other
                                copy is used
uncorrectable zero-pass list    event REALLOC_SKIP with detail bit 1; the tile is emitted again from
entry, or more than four        its first allocation (detail bit 0 for the overflow)
zero-pass blocks
uncorrectable byte of a beat    event REPLAY_UNC with detail 2; the beat is written as read and the
leaving the packer              tile-part is rebuilt in the spare area
=============================== ====================================================================

Events that meet a full four-entry event queue are counted in ``ev_lost_q`` and dropped.

Protection
----------

================== ============ ===================================================================
store              size         protection
================== ============ ===================================================================
prefix CRC RAM     2048 x 32    SECDED. A single error is corrected and counted with the tier-2
                                memories, a double error logs CS_CRC_UNC
replay RAM         32 x 144     SECDED, counted as above. A replayed beat is read, decoded and
                                written one at a time. A double error logs REPLAY_UNC and the
                                tile-part is rebuilt
sequencer state    6 bits       three copies voted bit by bit (ij2_vote_bit), a disagreement
                                counted with the voted registers
replay state       3 bits       as the sequencer state, in ij2_cs_wr
tile message       47 bits      three copies voted by word with scrub (ij2_vote_word). No majority
                                logs CS_VOTE_UNC (detail bit 0)
block number       11 bits      as the tile message (detail bit 1)
reallocation state 9 bits       requests in flight, list overflow, list check count, checked and
                                damaged flags, voted bit by bit
write, strobe,     SECDED words an uncorrectable word rebuilds the tile-part (REPLAY_UNC, detail 1).
replay and replay               The write and strobe queues keep their heads coded (``HEAD_REG``),
slot queues                     so the data output starts from that register and not from the read
                                multiplexer
park queue         2 x 256 x 47 two SECDED copies of each message. The read stage and the head hold
                                both copies as code words, decoded only behind the head. An
                                uncorrectable copy is replaced by the other (CS_VOTE_UNC, detail bit
                                2, and bit 3 when both are damaged). Pointers, count and read
                                stage flags are voted bit by bit
zero-pass list     SECDED words every entry is checked before the first request. An uncorrectable entry
                                cancels the reallocation (REALLOC_SKIP, detail bit 1)
packer             32 x 13      SECDED on each byte lane, corrected as the beat leaves and counted
accumulator                     with the tier-2 memories. An uncorrectable byte rebuilds the
                                tile-part (REPLAY_UNC, detail 2)
saved partial      2 x 16 x 13  the code words of the accumulator's low half, copied at each
beats                           packet and piece start and put back by a rewind
packer fill count  69 bits      voted bit by bit, counted with the voted registers
and saved offsets
read queue         SECDED words the queue keeps its head coded (``HEAD_REG``). The oldest beat is held
                                in a register behind it, where an uncorrectable word is known before
                                any of it is used, and the beat counts as a read error. That
                                register holds the beat and its error flag coded again, and a double
                                upset there is handled in the same way
================== ============ ===================================================================

The park queue checks both copies of a message when the unit takes it and reports a damaged copy
in the next cycle, while the head still holds the message, so the event names its tile. A message
whose two copies are both damaged is used as read from the first copy.

The packer codes each byte on its way in, before it is placed above the filled lanes, so a byte
is never held without its check bits. Empty lanes hold the zero code word, and a byte is merged
into its lane with an OR. A flip in an empty lane is therefore either covered by the byte that
arrives there or becomes a single error in that byte's code word. Lanes are checked only when
their beat is taken by the write queue, and only the lanes that the beat's strobes write, so a
flip past the end of a partial beat is neither corrected nor counted. A flip in a saved partial
beat is corrected when a rewind puts it back and its beat leaves, and it is never seen when no
rewind comes. The bytes that the feed logic presents to the packer come from registers of the
body copy and the token port that carry no code, so a flip there is written as if it were data.
In the spare area an uncorrectable byte is logged and written as read, as every other fault
there is.

Verification
------------

``make test-cs`` runs two testbenches.

``dv/cs/tb_cs.sv`` feeds hand-built token streams written by ``dv/cs/cs_case.py``: three bands of
one, two and four tiles, one to six packets per tile, header groups of one to eight bytes, body
pieces of 0 to 700 bytes that continue each block's codeword, rewound packets, flipped codeword
bytes, a failing first ``Psot`` write, a failing first data burst and a staged beat lost on its
first read-back. The four tile-parts of the last band are padded to budgets of up to 160,000 bytes,
so they carry up to three COM segments. The script builds the expected transfer from the same tokens
with the reference model's main header and tile-part writers. A flipped byte is either repaired by
the re-encode, and the original codeword is expected, or stuck, and the block's bodies are left out
of the expected transfer, with a REENCODE_FAIL for each failing piece. After the first pass of such
a tile the script lists its tokens again without those bodies, as ij2_t2 would send them for the
block at zero passes. A codeword beat lost on its read fails its piece once, and the re-encode
clears the error. The testbench stands in for the dispatcher. It checks that every request carries
the descriptor it placed in the block record and names the tile's slot, repairs the byte or clears
the read error after 20 to 300 cycles unless the byte is stuck, and pulses ``disp_reenc_done``. It
also stands in for ij2_pcrd, whose zero-pass request must name the block of the last REENCODE_FAIL,
and for ij2_t2, whose replay request must carry the tile's own message. For a budgeted tile
(a single padded layer, so ``LAYER_RATE[0]`` is set) the testbench takes one reallocation request
per zero-pass block, which must name the block, tile and slot, then sends the tile's emit message
once per request and checks that only the last one reaches ij2_t2 (seed 7). The testbench compares every
output byte, ``tdest``, the events of each tile, the freed slots and the EOC pulses, under 30 %
output backpressure. It resets the unit once while a tile-part is leaving and sends that tile again.
The second run starts the unit from a random state. In the third run the descriptor of two failing
blocks cannot be read, which must end with REENCODE_FAIL (detail 1) and the blocks at zero passes.
In the fourth run the first two tiles of the last band carry one block each, with the same block
number. The first has an unreadable descriptor and ends at zero passes, and the second fails its
CRC once and must still be re-encoded, because the unit remembers its re-encoded block only within
a tile-part.
The fifth run gives the first and last bands the irreversible wavelet with random QCD steps
(exponent 0 to 31, mantissa 0 to 2047) and the first two bands an RGN segment with a random shift
of 1 to 31. Every band also gets a random code-block style. The expected main headers come from
the model's SIZ, COD, QCD and RGN writers for the same settings. Where a block sends its second
piece before any other fault of the tile, the testbench forces the uncorrectable output of the
prefix CRC memory for the cycle of that piece's read (once in this seed). The tile-part must be
sent unchanged with one CS_CRC_UNC event.
Because the stored CRC is still right, this run does not show that the check is skipped.
Every block event must name the tile, band, resolution and subband of its block record, or the
packet's resolution and subband 0 when the record is unreadable.
In the run of seed 3 the first data burst of band 0's only tile fails its write and its replay,
and TILE_END is held back until the second failure, so the unit takes tokens after the loss. A
replay request with the tile's own message must follow, the same tile-part bytes must come from
the spare area, and TP_WERR details 0 and 2 and REBUILD detail 4 must be logged.

The run of seed 13 directs six tiles and gives the last band one layer, so that it is budgeted. In
the first band's tile two copies of the voted tile message are made to differ from the third and
from each other before TILE_END, and in the second band's second tile the same is done to the
block number. Each tile-part must leave unchanged with one CS_VOTE_UNC event (detail 1 and 2)
naming its tile. The first three tiles of the last band each have one block whose byte is stuck
and whose descriptor cannot be read, so the block gets zero passes. In the first, the testbench
sends the EMIT messages of four later tiles before it takes the reallocation request. It damages
the first copy of one message, both copies of the next and the second copy of the third (two bits
of each copy in the park RAM). The four messages must be parked while the tile is open
and reach ij2_t2 in order once its slot is free, the one with both copies damaged as read from
its first copy, and each damaged one must log CS_VOTE_UNC with detail 4, or 0xC for both copies,
naming its own band, tile and bank. In the second, two bits of the block's zero-pass list entry
are flipped, so no request may leave, REALLOC_SKIP with detail 2 is logged and the unit replays
the tile itself from its first allocation. In the third, 255 messages are parked, the queue must
take no 256th, and all must leave in order.

In the run of seed 15 the second piece of band 0's tile runs past its block's 16 KB codeword area.
The piece must fail before any read with CW_RERR (detail 2), again after its re-encode, and then
log REENCODE_FAIL, so the tile is emitted again without that block's bodies. In every run the
testbench checks that each codeword read lies inside the area of the block being copied, that
every write lies inside a staging area of the open tile's slot, and that every read lies inside
its codeword, block record or staging areas. It works the area ends out from its own offsets,
and it ends a tile-part area early by moving ``ROI_OFF`` just above ``TP_OFF`` for one tile.

In the run of seed 16 the tile-part area of band 0's tile ends inside the tile's last piece, at
the first 16-byte boundary behind the EOC of the tile without that piece. The piece must
fail before any read with CW_RERR (detail 4), again after its re-encode, and then log
REENCODE_FAIL, so the tile is emitted again without that block's bodies and fits the area.

In the run of seed 20 the tile-part area of band 1's first tile ends 16 bytes in, inside the main
header, so its ``Psot`` beat lies past the end too. The unit must log one TP_WERR (detail 4) and
nothing else, and the bytes past the end must leave as zeros with the length of ``Psot``.

In the run of seed 17 band 0's tile is rebuilt as in seed 3. In the replay the testbench, standing
in for ij2_t2, gives the first piece a length that ends 1 to 400 bytes past its block's codeword
area. The piece must be copied as that many zero bytes without a read and logged as CW_RERR
(detail 3) between the TP_WERR events and REBUILD.

The run of seed 12 gives the first tile of the last band five such blocks, one more than the
list holds, and the second tile one. The first must log REALLOC_SKIP with detail 1, send no
request and leave the list empty, and the second must be allocated again for its own block.

``dv/cs/tb_chain.sv`` connects ij2_pcrd, ij2_t2 and ij2_cs. ``dv/cs/chain_case.py`` encodes a
synthetic band with the reference model, and the testbench retires its blocks into ij2_pcrd with
the model's pass counts, lengths and CRCs, puts the codewords into the slots and collects the
output. The codestream must equal the model's byte for byte, and ffmpeg must decode it to the input
samples. For the budgeted and padded scenes the allocation is the unit's own, so the check is
instead that every tile-part fits its budget (and, padded, is within 5 bytes of it) and that the
decoded band is within 0.2 dB of the reference model's own allocation at the same budgets, with
the zero-pass block left out of it in ``realloc_budgeted``.

================ ============================================================ ====================
scene            contents                                                     result
================ ============================================================ ====================
two_tiles        300 x 200, three levels, LRCP                                lossless
rpcl_markers     256 x 256, five levels, RPCL, SOP and EPH                    lossless
edge_grid        520 x 270 (six tiles down to 8 x 14), EPH, two blocks empty  equal to model
budgeted         512 x 300, five levels, EPH, layers of 0.625 and 2.5 bit     49.87 dB (model
                 per sample, allocated by ij2_pcrd                            49.94 dB), 98 to 99 %
                                                                              of each budget
padded           512 x 300, five levels, RPCL, SOP, one layer of 9.4 bit per  90.53 dB (model
                 sample, fixed-rate padding                                   90.53 dB), every
                                                                              tile-part exactly
                                                                              at its budget
flipped_beat     two_tiles with one codeword bit of a tile-1 block flipped    lossless, one
                 in memory after its CRC was taken                            CRC_MISMATCH
rebuild_readback two_tiles. After 5,000 bytes of tile 0 have left, its staged lossless, rebuilt,
                 bytes from 5,632 on and the codeword of block 3 (sent at     REBUILD detail 0xA
                 bytes 2,535 to 3,298) cannot be read
rebuild_match    rebuild_readback with every codeword readable                lossless, rebuilt,
                                                                              REBUILD detail 6
rebuild_psot     two_tiles, every ``Psot`` write of tile 1 fails              lossless, rebuilt,
                                                                              REBUILD detail 5
reencode_fail    flipped_beat, but the bit sticks, so the re-encoded block    equal to the model
                 fails again                                                  with that block at
                                                                              zero passes
realloc_budgeted budgeted, with a stuck bit in block 0 of tile 2, so rate     31.72 dB, the
                 control allocates tile 2 again while the emit message of     model's allocation
                 tile 3 is parked                                             without the block
                                                                              gives 31.72 dB
rewrite_fail     two_tiles, the record write of block 3 of tile 1 and its     equal to the model
                 zero-pass rewrite both fail, and each failure fills the      with that block at
                 record with random bytes                                     zero passes
================ ============================================================ ====================

In ``flipped_beat`` the testbench stands in for the dispatcher. On the re-encode request it
checks the descriptor, restores the codeword, retires the block into ij2_pcrd a second time and
pulses ``disp_reenc_done``. The codestream must still equal the model's, and the one event must be
a CRC_MISMATCH naming the block's tile, resolution and subband.

In the rebuild scenes, ``reencode_fail`` and ``realloc_budgeted`` the testbench arms the fault, and the events of the
codestream unit must come in the order the scene lists, with their codes, details, tiles and
blocks. In ``reencode_fail`` the rewritten record is copied to the tier-2 memory, and the model
encodes the band with the failing block at zero passes. The rebuilt
codestream must equal the model's byte for byte and decode to the input. In ``rewrite_fail`` rate
control must log PCRD_MERR with details 0 and 1 for the block and nothing else may be logged, so
tier-2 must take the block from the void record list and never hand its undefined record to this
unit.

The bound checker ``dv/cs/ij2_cs_chk.sv`` checks the output and event handshakes, the shape of
``tkeep``, that a partial beat is always the last, that ``tlast`` ends the tile-part and that
read-back starts only with no write outstanding.
