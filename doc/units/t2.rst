Tier-2 packet builder (ij2_t2)
==============================

ij2_t2 turns the allocation of one band-tile into packets. For every tile message from ij2_pcrd it
reads the allocation records of the tile's blocks from the slot, builds the inclusion and zero
bit-plane tag trees of every subband, and then writes the packets in LRCP or RPCL order as
``doc/coding.rst`` describes them. In emit mode the packets go to ij2_cs as tokens. In sizing mode
nothing is sent and the tile-part size is returned on ``t2_size``. One tile is worked at a time.

The unit is split into these modules:

=============== =====================================================================
module          contents
=============== =====================================================================
ij2_t2          tile message, memory port sharing, tile faults and events
ij2_t2_packet   packet coding (holds ij2_t2_seq, ij2_t2_regs, ij2_t2_store, ij2_t2_header and
                ij2_t2_size)
ij2_t2_regs     tile settings, subband geometry select, record reader jobs and the block coding
                registers
ij2_t2_store    tag-tree build, node RAM and packet buffer (holds ij2_t2_tree)
ij2_t2_header   header coding, bit writer and token queue (holds ij2_t2_code, ij2_t2_hdr and
                ij2_t2_items)
ij2_t2_seq      sequencer: voted state, packet position, flags, packet bounds and restarts
ij2_t2_tree     tag-tree build, and the node and packet buffer RAM ports by state
ij2_t2_items    header items, marker bytes, tokens and the token queue
ij2_t2_rec      record reader: read bursts per block, split at 4 KB pages
ij2_t2_seg      pass lengths for termination on each pass, and their RAM
ij2_t2_code     tag-tree step, pass count and length codes of one block
ij2_t2_hdr      header bit writer: bit stuffing, final padding, byte groups
ij2_t2_close    closing-packet record: read, update and write
ij2_t2_size     packet bytes, per-layer sizes and size replies
ij2_t2_event    event entries and the event queue
ij2_t2_locate   subband and resolution of a block whose record read failed
=============== =====================================================================

The sequencer states are listed once in ``rtl/include/ij2_t2_states.vh``. The modules include
``ij2_defs.vh`` inside the module body, and their port lists use the width macros of
``ij2_widths.vh``.

ij2_band_geom supplies the subband sizes, block counts and first block number of each subband.

Ports
-----

=================== ===== ================ ==========================================================
port                dir   width            meaning
=================== ===== ================ ==========================================================
cfg_frame           in    2 x IJ2_CFG_W    frame banks; the tile's bank is read at acceptance
cfg_glb             in    IJ2_GLB_W        SLOT_BASE, SLOT_LOG2, REC_OFF
pcrd_tile_*         in    IJ2_TMSG_W       tile message (valid/ready); accepted only when idle
replay_valid        in    1                a replayed tile is offered (level), see below
replay_slot         in    8                slot of the replayed tile, with ``replay_valid``
pcrd_void_list      in    IJ2_VOID_W       void record list and slot flags of ij2_pcrd
t2_size_valid       out   1                one pulse per layer at the end of a tile in sizing mode
t2_size_bytes       out   32               tile-part length up to the layer, with ``t2_size_valid``
t2_tk_*             out   IJ2_TK_W         tokens to ij2_cs (valid/ready)
mem_ar_*, mem_r_*   both                   memory read port (client IJ2_CL_T2)
mem_aw_*, mem_w_*,  both                   memory write port (client IJ2_CL_T2), closing-packet
mem_b_*                                    record only
ev_*                out   IJ2_EV_W         events (valid/ready)
cor                 out   IJ2_NCOR         correctable-error pulses (tier-2 RAMs, every voter)
=================== ===== ================ ==========================================================

The tile ready, the read request valid and the readies between the unit's own stages are held low
in reset by a flop that the reset clears, not by ``rst_n`` itself, so the reset net reaches only
asynchronous pins. A tile is therefore accepted from the second cycle after reset.

Operation
---------

A tile goes through these steps:

#. The tile size is found from the image size, the tile size code and the tile column and row of
   the tile field, and ij2_band_geom describes the subbands.
#. The pre-pass reads, for every block ``k < nblocks``, the allocation word and the ``L`` layer
   words of its record (``REC_OFF + (k << 11) + 1536``, ``1 + L`` beats). The block's zero
   bit-plane count, its first layer with passes (``L`` when it has none) and its last layer with
   new passes are written to the block's leaf of the node RAM.
#. The tag trees are built bottom up, one subband at a time: every parent node takes the minimum
   of its up to four children, for the inclusion and the zero bit-plane value alike.
#. For every packet the record words of layers ``l - 1`` and ``l`` of every block of the
   resolution are read into the packet buffer. Then the header is coded, block by block in
   codestream order, and finally one BODY token is sent per block with new passes.

A block of the tile's slot that is listed on ``pcrd_void_list``, or any block of a slot whose
flag is set there, has a record that can hold undefined bytes (``doc/units/pcrd.rst``, Void
records). Its record is read as usual, but every layer word is replaced by zero and a read error
on it is ignored. The allocation word is replaced too when the entry has its ``alloc`` bit set,
by the listed zbp with zero passes forced, and in a voided slot, by zbp 0 with zero passes forced,
because no block of that tile is ever included. An entry without ``alloc`` leaves the allocation
word as read, with its read error. A listed block of a voided slot is taken as in a voided slot.
The record reader looks the block up when it forms the burst address and carries the result, the
``alloc`` bit and the zbp in the burst's tag, so the pre-pass, the packet fetches, the sizing runs
and a replay all see the same block with zero passes. The flag of the tile's slot is taken from
a register that follows the list one cycle late. This is safe because rate control sets the flag
before it sends the tile message.

A packet starts only when ij2_cs has taken every token of the packet before it, so the token queue
never holds tokens of two packets. The record fetch of the next packet still runs while ij2_cs
copies the last bodies.

Memory and storage
------------------

=================== ========= ======================================================================
store               size      contents
=================== ========= ======================================================================
node RAM            4096 x 30 SECDED. Leaves at address ``k``; internal nodes of subband ``s`` at
                              ``2048 + 128 s``, level 1 at offset 0 (row pitch 8), level 2 at 64
                              (pitch 4), level 3 at 80 (pitch 2), level 4 at 84
packet buffer       1024 x 86 SECDED. One entry per block of the current resolution: passes and
                              lengths of layers ``l - 1`` and ``l``, CRC of layer ``l``
pass-length RAM     128 x 20  SECDED. Segment lengths of the new passes of one block, with
                              termination on each pass
tile message        47 bits   three voted copies
=================== ========= ======================================================================

A node word holds the inclusion value (4 bits), its lower bound and known flag, the zero bit-plane
value (6 bits), its lower bound and known flag, and on leaves also ``Lblock`` (5 bits) and the last
layer with new passes. A subband has at most 16 x 16 blocks, so a tree has at most five levels.

The record reader keeps up to 16 bursts in flight and takes every returned beat at once, so it
never holds the read channel. A block whose words cross a 4 KB page is read in two bursts.

Header coding
-------------

Each coding step of a block pushes a bit item (up to 32 bits, most significant first) into an
eight-entry queue in front of the bit writer. The steps are: the included bit of a block included
in an earlier layer, the inclusion tree walk from the subband's root down to the leaf with
threshold ``l + 1``, the zero bit-plane tree walk with threshold 32 on first inclusion, the pass
count code, the ``Lblock`` comma code and the segment length in ``Lblock + floor(log2(passes))``
bits. A tree walk visits one node in four cycles (read, decode, update and write back).

The bit writer shifts one bit per cycle into the current byte, which takes seven bits after a
0xFF. At the end of the header it pads with zero bits and appends 0x00 after a final 0xFF. Bytes
are gathered into groups of up to eight, and each group is one HDR token. An SOP marker segment
(``FF 91 00 04`` and the packet number) goes in front of the header and an EPH marker (``FF 92``)
behind it, both unstuffed.

Zero bit-plane counts are limited to 31 on reading, and pass counts to 127.

With termination on each pass (code-block style bit 2) every pass is a codeword segment of its own.
For each included block the unit then reads the pass records of the new passes (offset
``16 + 16p`` of the block record), grows ``Lblock`` until the longest segment fits in ``Lblock``
bits, and codes one length of ``Lblock`` bits per pass. A read error on these records closes the
tile like an uncorrectable state error (PKT_START with the rewind flag, event T2_MERR with
detail 2).

Tokens
------

A token is ``{type, payload}``: the type in bits 98:96 and the payload in bits 95:0.

============ ========================================================================================
type         payload
============ ========================================================================================
TILE_START   [46:0] the tile message; [79:48] tile-part length without padding and [80] set, for a
             tile that is padded
PKT_START    [15:0] packet number in the tile, [19:16] layer, [22:20] resolution, [23] rewind: the
             packet of this number restarts, and the bytes sent since its first PKT_START are void
HDR          [63:0] bytes, first byte in bits 7:0; [67:64] byte count, 1 to 8
BODY         [10:0] block ``k``, [30:11] byte offset in the codeword, [50:31] length, [82:51] CRC-32
             of the codeword prefix that the piece ends, [83] last piece of the block in the tile
TILE_END     [15:0] packets sent, [16] tile closed early
============ ========================================================================================

Every BODY token carries the prefix CRC of its piece, not only the last one. A block with new
passes but a zero-length piece still gets a BODY token of length 0.

Sizing mode
-----------

A tile in emit mode whose bank has fixed-rate padding (CODING.PAD) and a budget on its last layer
is first coded in sizing mode inside the unit, without a reply, and then coded again in emit mode
with its length in the TILE_START token, so ij2_cs can write the padding ahead of SOD. Such a tile
takes two passes.

In sizing mode the tile is coded the same way and no token leaves the unit. The bytes of every
packet (SOP, header, EPH and bodies) are added to its layer's count. At the end of the tile
``t2_size_valid`` pulses ``LAYERS`` times in consecutive cycles, and pulse ``l`` carries 14 (SOT and
SOD) plus the bytes of all packets of layers 0 to ``l``. The last pulse therefore equals the
tile-part length ``Psot`` without COM padding, and the others are the cumulative lengths that the
layer budgets of ij2_pcrd cover, in LRCP and RPCL order alike.

Closing-packet record
---------------------

A tile that is closed by a fault must close at the same packet in every run of that band-tile: in
the sizing runs, in the emit run and in a replay for a spare-area rebuild. Otherwise a fault in a
sizing run alone lets the emitted tile-part grow past the size that the allocation was checked
against, and a rebuild after a fault in the emit run sends packets that the first copy left empty.
The unit therefore keeps the closing packet in one 16-byte word of the slot, at offset
``IJ2_REC_CLOSE_OFF`` (1696) of block 0's record, that is at
``SLOT_BASE + (slot << SLOT_LOG2) + REC_OFF + 1696``. No other unit writes it.

=========== ===============================================================================
bits        contents
=========== ===============================================================================
15:0        closing packet: number in the tile of the first packet sent empty, 0xFFFF when
            the tile is open
16          closed
22:17       event code of the fault that closed the tile (T2_MERR, T2_VOTE or T2_UNC)
58:24       tile message bits 34:0 (bank, band, tile field and slot) of the band-tile
127:59      zero
=========== ===============================================================================

The closing packet of a run is the first packet whose header is coded while the tile is closed.
A fault before or during the header of packet ``p`` closes the tile at ``p``, and a voter failure
after the header of ``p`` has started closes it at ``p + 1``. A damaged token of packet ``p``
closes it at ``p``, wherever the sequencer is when the token reaches the head of the queue. Any
other fault after the last header closes nothing.

A run is the first run of its band-tile when its tile message differs in bits 34:0 from the
previous tile message that the unit accepted, or when it is the first since reset, and it is not a
replay. A first run does not read the record and always writes it, open or closed, so a word left
by an earlier band-tile in the slot is overwritten. Every other run reads the record after
TILE_START and before its first packet, and sends every packet from the recorded one on empty,
without coding it and without an event. It writes the record again only if it closes at an earlier
packet itself. The write is made with one single-beat burst and acknowledged before TILE_END in
emit mode and before the first ``t2_size_valid`` pulse in sizing mode, so ij2_cs holds a valid
record once it has TILE_END.

A replay is a tile message accepted while ``replay_valid`` is high and its slot equals
``replay_slot``. The unit has usually moved on to later tiles by then, so you must mark the replay,
or it is taken for a first run. A replay reads the record like any later run and leaves the
previous tile message on record, so the next run of the tile in progress is not taken for a first
run.

A record that returns a read error, or whose bits 58:24 do not match the tile message, closes the
tile at packet 0 and is written back so. A record whose last write failed is treated the same
way, because the slot can still hold the word of an earlier band-tile with the same tile fields.
All packets are then sent empty, which is never longer than what an earlier run sized. A failed
write is logged and the tile goes on.

Protection
----------

Every RAM of the unit is SECDED, and every register whose upset could lose, repeat or reorder a
packet or a block, or stop the unit, is held in three copies. A correctable RAM word or a single
wrong copy pulses ``cor`` and is repaired. Registers updated in a loop every cycle use bitwise
voting (ij2_vote_bit): each copy is reloaded from the majority, so an upset lasts one cycle.
Registers that are loaded and then held use word voting with scrub (ij2_vote_word), which also
reports a word without majority.

==================================== ================ ============= ===========================
store or register                    module           protection    uncorrectable case
==================================== ================ ============= ===========================
node RAM (tag trees, leaf state)     ij2_t2_store     SECDED        T2_UNC, detail 0
packet buffer                        ij2_t2_store     SECDED        T2_UNC, detail 1
pass-length RAM                      ij2_t2_seg       SECDED        T2_UNC, detail 2
token, header item and record tag    ij2_t2_items,    SECDED        T2_UNC, detail 3, 5 or 6
queues, token type copy              ij2_t2_hdr,
                                     ij2_t2_rec
locate queue                         ij2_t2_locate    SECDED        T2_UNC, detail 4
event queue                          ij2_t2_event     SECDED        logged as read
tile message                         ij2_t2           word vote     T2_VOTE
first and last block of the packet   ij2_t2_seq       word vote     T2_STATE, detail 0
subband geometry of the tile         ij2_band_geom    word vote     T2_STATE, detail 0
closing record: tile fields of this  ij2_t2_close     word vote     T2_STATE, detail 1
and the previous run, closing
packet, cause, write state
sequencer state                      ij2_t2_seq       bit vote      none
packet, layer, resolution, subband,  ij2_t2_seq       bit vote      none
block and block position
closed, sizing and presize flags     ij2_t2_seq       bit vote      none
blocks left and next block, issue    ij2_t2_rec       bit vote      none
and receive side, issue state
item, flush, drop and token state    ij2_t2_hdr       bit vote      none
==================================== ================ ============= ===========================

A bit-voted register has no uncorrectable report. Two copies of one bit upset in the same cycle
give the wrong value. The byte counts, the size replies, the tag-tree build counters and the
bit writer's shift and stuffing registers are not voted, so an upset there can change the bytes
or sizes of one packet without an event.

Errors
------

============================ ======================================================================
condition                    action
============================ ======================================================================
record read error, pre-pass  the block is never included (zero passes) and its zero bit-plane leaf
                             is 31, event T2_MERR with detail 0
record read error, packet    the packet and every later one of the tile are sent empty, event
                             T2_MERR with detail 1
uncorrectable node or buffer the tile is closed: a PKT_START with the rewind flag restarts the
error during a header        current packet, which is sent empty like every later one; event T2_UNC
uncorrectable error in the   the tile is sent with empty packets from the first one, event T2_UNC
tag-tree build
voted tile message without   every packet whose header has not started is sent empty, event
majority                     T2_VOTE; the voter reports a cycle late, so its flag is ignored in
                             the cycle after a new tile message is written
closing-packet record read   the tile is closed at packet 0 and the record written so, event
error, wrong tile or failed  T2_MERR with detail 4
last write
closing-packet record write  event T2_MERR with detail 3, the tile goes on
error
pass-length word             as an uncorrectable node error, event T2_UNC with detail 2
uncorrectable
uncorrectable word of the    the tile is closed, and after its bodies the packet restarts with the
header item queue            rewind flag and is sent empty, event T2_UNC with detail 3
uncorrectable word of the    the tile is closed from the packet whose records are read, event
record tag queue             T2_UNC with detail 3
uncorrectable token word,    the tile is closed at the packet of the token, event T2_UNC with
PKT_START, HDR or BODY       detail 3. A damaged HDR or BODY token is dropped, and a damaged
                             PKT_START is built again from the sequencer's position and the
                             rewind flag of its type copy. Once ij2_cs has taken the packet's last
                             token, a PKT_START with the rewind flag restarts that packet
uncorrectable token word,    the token is built again from the tile's voted message, size and pad
TILE_START                   flag, and the tile goes on, event T2_UNC with detail 5
uncorrectable token word,    the token is sent with its type from the copy and its payload as read,
TILE_END                     which ij2_cs does not use, event T2_UNC with detail 6
uncorrectable word of the    the block's T2_MERR is logged with its fields as read, then T2_UNC with
locate queue                 detail 4 and the band and tile. The block gets zero passes either way
uncorrectable word of the    the event is logged with the word as read, because only the event
event queue                  depends on it
voted packet bounds or       the tile is closed from the current packet like a voter failure, and
closing record without       the word is rewritten from its first copy, event T2_STATE. A broken
majority                     tile field in the record makes later runs close at packet 0
corrected RAM or vote error  ``cor[IJ2_COR_T2]`` or ``cor[IJ2_COR_VOTE]`` pulses
============================ ======================================================================

An empty packet is the single header byte 0x00, with SOP and EPH where enabled. A closed tile
still has every packet, so the codestream stays decodable. A node word is written back on every
tree walk, which also scrubs a corrected leaf or node.

The oldest token waits in a register in front of ij2_cs, and every token also queues its type, with
the rewind flag of a PKT_START, in a word of its own, which waits in a register beside it. The token
queue reports an uncorrectable word in the first cycle the register holds it, so the unit acts on it
before ij2_cs can take the token. Both registers hold their word coded again with check bits of its
own and decode it for ij2_cs. A single upset there while ij2_cs is busy is corrected and counted
when the token is taken or dropped. A double upset is reported at once and handled like an
uncorrectable queue word of its kind (detail 3, 5 or 6).

The token queue does not keep a coded head of its own (``HEAD_REG`` in ``doc/units/prims.rst``).
Such a queue reports a damaged word only when it is taken, which is too late for the rebuild of a
TILE_START or the drop of an HDR or BODY token, so the registers above stay in front of it.

Events that meet a full four-entry event queue are counted in ``ev_lost_q`` and dropped. A block
whose record read fails is queued (four entries) until its subband is found from the subband
bases, and the pre-pass and the packet fetch end only when that queue is empty, so every T2_MERR
names the block's own resolution and subband.

Limits
------

* The selective arithmetic coding bypass style, whose raw passes form segments of their own, is not
  coded: its blocks are coded as one segment per packet.
* A packet buffer of 1,024 entries covers the 768 blocks of the largest resolution.
* The sequencer codes one block at a time, so a header costs about 40 to 60 cycles per included
  block.
* A fifth failed record read that arrives while four are still waiting for their subband is not
  logged and not counted.
* A packet waits for ij2_cs to take the previous packet's tokens, so its header never overlaps
  the copy of the previous packet's bodies.

Verification
------------

``make test-t2`` runs ``dv/t2/tb_t2.sv``. ``dv/t2/t2_case.py`` draws random block tables (tile
sizes down to one sample, one to five levels, one to eight layers, LRCP and RPCL, SOP and EPH,
zero-pass blocks and empty subbands), writes the block records with the reference model's record
writer and the expected packets from the model's tier-2 (``dv/model/ij2model/t2.py``). The
testbench loads the records into the memory model, sends each tile in emit mode and compares every
token, then sends it again in sizing mode and compares every per-layer size with the model's
packet lengths. Lost record reads are injected in the pre-pass (the model's expectation drops the
block and sets its zero bit-plane count to 31) and after it (the expectation empties every packet
from the first one that reads the lost word), and the T2_MERR event must name the block with its
own resolution and subband. The last run starts the unit from a random state. The bound checker
``dv/t2/ij2_t2_chk.sv`` checks the token and event handshakes, the header byte counts, the
TILE_START to TILE_END bracket and that a size reply only follows a tile in sizing mode. The
testbench also runs in Verilator.

============================================ ======= ==========
run                                          tiles   checks
============================================ ======= ==========
seed 1, random tables                        10      111 passed
seed 4, lost record reads                    8       86 passed
seed 5, one codeword segment per pass        8       97 passed
seed 6, broken tag-tree words and votes      8       77 passed
seed 7, faults in mid-header, record         8       135 passed
seed 16, protected stores and voted copies   18      220 passed
seed 21, large and tiny tiles, record faults 12      165 passed
seed 23, broken TILE_START and TILE_END      6       88 passed
seed 24, broken tokens in mid-tile           12      142 passed
seed 25, void records and voided slots       10      112 passed
seed 2, random tables, random start state    6       66 passed
============================================ ======= ==========

In the seed 6 run the testbench either flips two bits of every word of the node RAM as the header
of a chosen packet starts, or makes the three copies of the voted tile message disagree while a
chosen packet is set up. For the broken words the unit must restart that packet with the rewind flag,
send it and every later packet empty and log one T2_UNC. The sizing run that follows must close at
the recorded packet without an event. For the broken vote, which is broken again in the sizing
run, it must send that packet and every later one empty and log one T2_VOTE per run. The expectation is the model's packets up to the chosen one and
empty packets after it.

In the seed 7 run the testbench breaks every node word once part of a long header is out (up to
37 bytes, at least one full header group in emit mode), either in a sizing run that comes first or
in the emit run that follows a fault-free sizing run. The other run must close at the same packet:
the emit run without a restart and without an event, the sizing run with the full sizes that the
model gives. The testbench reads the record word back and checks its packet, flag, event code and
tile fields. Then it resets the unit and sends the tile again as a marked replay, which must give
the same packets without an event.

In the seed 16 run the testbench breaks two bits of every pass-length word once a block's
lengths are written, breaks two copies of the packet bounds, or flips one copy of one voted
register between clock edges, taking each of the seven voters of the unit in turn. Broken pass
lengths must restart the packet and close the tile with T2_UNC detail 2, and broken bounds must
close it with T2_STATE detail 0. The later sizing run must close at the recorded packet without an
event. A flipped copy must leave
every token and size unchanged and pulse ``cor[IJ2_COR_VOTE]``.

The seed 21 run takes tiles of 2,048 and 1,024 samples (tag trees of five and four levels and a
resolution of 768 blocks), tiles one to five samples wide or tall with five levels (empty subbands),
and up to eight layers. Each tile has one of these corners:

* fixed-rate padding, where TILE_START must carry the model's tile-part length and the padded flag
  after the unit has sized the tile by itself,
* a closing record that cannot be read in the sizing run, or whose first write fails, so the
  sizing run must close at packet 0 (the model's sizes of empty packets) and log T2_MERR with
  detail 4 (and detail 3 for the write),
* a lost pass length with termination on each pass, which must restart that packet and close the
  tile there with T2_MERR detail 2,
* six lost allocation words while the testbench holds ``ev_ready`` low, so four events are queued
  and ``ev_lost_q`` must count two.

In the seed 23 run the testbench flips two bits of the token queue word of each tile's TILE_START
(two tile message bits, on tiles that are padded so that the whole word is known from reset) or
TILE_END (two type bits) just after it is written. Every token must still equal the model's, and
one T2_UNC with detail 5 or 6 must be logged.

In the seed 24 run the testbench flips two bits of one token queue word of a coded packet, taking
in turn the packet's last BODY, its PKT_START (the rewind flag and a packet number bit) and its
first HDR. The readiness of the token port varies from 30 % to 90 %, so a damaged last BODY can
reach the head of the queue after the sequencer has moved on to the next packet's records, as in
two of the four BODY cases. The testbench voids the tokens as ij2_cs does at each rewind, and the
rest must equal the model's tile closed at that packet, with one restart and one T2_UNC with
detail 3. The sizing run that follows must close at the recorded packet without an event.

In the seed 25 run every third tile has the flag of its slot set, with every block record
overwritten by random bytes and the reads of three records failing. The expectation is the model's
tile with every block at zero passes, which gives empty packets only, and no event. In the other
tiles one to three coded blocks are listed as void records, alternately with and without
``alloc``. The record of an entry with ``alloc`` is random and every read of it fails, and the
block must take the zbp of its entry. An entry without ``alloc`` has zbp 0, and the block keeps
the allocation word that the model wrote, while its layer words are random and fail on reading.
In half of these tiles the read of one such allocation word fails too, so the block must be
dropped as after a lost pre-pass read (zbp 31, T2_MERR with detail 0). The expectation is the
model's tile with the listed blocks at zero passes. One other coded block is listed under another
slot and the flag of another slot is set, and the tile must not change.

Every third fault-free tile is also reset in the middle of its packets and then sent again, which
checks that no handshake is active in reset and that a tile is accepted in the second cycle after
it.
