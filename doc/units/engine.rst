Tier-1 engine
=============

An engine (``ij2_engine``) codes one code-block at a time. It loads the block's coefficients
from the tile slot into one bank of a double-buffered block memory, runs the three coding passes
over it in the context modeler (``ij2_t1cm``), codes the decisions in the MQ coder (``ij2_mq``)
and writes the codeword and the block record back to the slot. While one job is coded, the next
one is loaded into the other bank. The top level has eight engines, told apart by the parameter
``ENGINE_ID``, which appears in their events.

==================== ===========================================================================
module               contents
==================== ===========================================================================
ij2_engine           two job slots, loader and coder control, results, events, error pulses
ij2_t1cm             block memory (two banks of four RAMs), state memory (two RAMs), port muxes
ij2_t1cm_load        coefficient reads, one burst per block row
ij2_t1cm_fetch       pass sequencer and quad reads, four-entry quad queue
ij2_t1cm_win         quad window: sample selection, run mode, state update, write-back
ij2_t1cm_ctx         context labels, sign bit, distortion and the per-pass sum
ij2_mq               context table, interval register A, item queue
ij2_mq_rom           the four state tables, with each state's successors pre-decoded
ij2_mq_bout          code register C, counter CT, byte register B, byte-out and termination
ij2_mq_rec           final bytes, CRC-32, pass lengths and CRCs, record store, beat packing
ij2_mq_wr            codeword and record bursts, write responses
==================== ===========================================================================

Ports
-----

=========================== ====== ============================================================
port                        dir    meaning
=========================== ====== ============================================================
cfg_frame, cfg_glb          in     settings; the job's frame bank gives style, ROI shift, DROP
job_valid, job_ready        in/out a job (``IJ2_JOB_*``); ready while a job slot is free
job_data                    in     descriptor, job id and attempt
start_valid, start_id       out    pulse: the job enters the coder
res_valid, res_data         out    pulse: the job's result (``IJ2_RES_*``)
kill_valid, kill_id         in     pulse: abandon the job
mem_ar_*, mem_r_*           both   coefficient and bitmap reads (client port of ij2_mem)
mem_aw_*, mem_w_*, mem_b_*  both   codeword and record writes
ev_valid, ev_ready, ev_data both   events (``IJ2_EV_*``)
cor                         out    one-cycle pulses on bits ``IJ2_COR_BLKMEM``, ``IJ2_COR_STATE``
                                   and ``IJ2_COR_VOTE``
=========================== ====== ============================================================

Jobs and results
----------------

``job_ready`` is high while one of the two job slots is free. A slot spends the cycle after it
takes a job adding the job's tile base, so the job word from the dispatcher goes straight into
flops. The job is then loaded as soon as the loader is idle, and the older of two loaded jobs is
coded first. A job whose ``zbp`` is not
below ``Mb`` is not loaded at all. ``start_valid`` pulses with the job id when a job enters the
coder, and ``res_valid`` pulses when it leaves it. The result carries:

========= =====================================================================================
status    when
========= =====================================================================================
DONE      every codeword and record write was acknowledged without error
LOST      a coefficient beat came back with an error; nothing is coded or written
FAULT     an uncorrectable block-memory or state-memory word, or an MQ context parity error
CWERR     a codeword or record write failed, or the codeword did not fit its area
========= =====================================================================================

Every result also carries the job id and the attempt number of its job. The pass count, length and
CRC fields are zero for every status but DONE. A LOST job also gets a
``start_valid`` pulse, one cycle before its result, so that every result follows a start.

``kill_valid`` with the id of a job in a slot abandons it. A waiting or loaded job is dropped at
once. A loading job stops issuing reads and its slot is freed when the last beat has arrived. A
coding job is stopped at the next cycle: the write burst in progress is finished, queued beats are
dropped, and the slot is freed when every write response is back. No result is sent for a killed
job.

Events
~~~~~~

A LOST, FAULT or CWERR result logs one event with the code below. Band, tile index, resolution,
subband, block and bank come from the descriptor, and the engine field is ``ENGINE_ID``. Events
wait in a four-entry queue for ``ev_ready``. If the queue is full, the event is dropped and
counted, and the count goes out in the next event. An entry that the queue finds uncorrectable is
dropped before it is offered and counted in the same way.

=========== ============= ==========================================================
code        status        detail bits
=========== ============= ==========================================================
COEF_RERR   LOST          [22:16] events dropped before this one, [1:0] attempt
BLKMEM_UNC  FAULT         as above
STATE_UNC   FAULT         as above
MQ_CTX      FAULT         as above
REC_UNC     FAULT         as above
QUEUE_UNC   FAULT         as above
CW_WERR     CWERR         as above
=========== ============= ==========================================================

Memory use
----------

Coefficients are read from ``SLOT_BASE + (slot << SLOT_LOG2) + (k << 13)``. Each of the block's
rows is one burst of ``ceil(width/8)`` beats, split where it would cross 4 KB. Beats beyond the
block width within the last beat of a row are stored but never coded. Reads are issued without a
credit check because every returning beat is written straight into the block memory.

For a block in ROI mode MAP, one beat of the region bitmap at ``ROI_OFF + (k << 9)`` is read
ahead of every pair of rows, and its bits go into the block memory with the coefficients of those
rows. Mode ALL marks every sample as in the region and mode NONE none, without a bitmap read. An
error on a bitmap beat ends the job with LOST, like one on a coefficient beat.

The codeword goes to ``CW_OFF + (k << CW_LOG2)`` and the record to ``REC_OFF + (k << 11)`` of
the same slot. Codeword beats are packed from the first byte, and the last beat carries only
the codeword's bytes in its strobes. A write burst is requested only when all its beats are
queued, and it never crosses a 256-byte boundary. The record is written after the codeword: the
header beat at offset 0 and one beat per pass from offset 16 (``doc/interface.rst``). An all-zero
block writes only the header, with zero passes, length and CRC. A codeword longer than
``2^CW_LOG2`` bytes is cut at the end of its area and the job ends with CWERR.

Block and state memory
----------------------

Each bank has four RAMs of 128 words of 136 bits, one per row of a stripe. Word
``{stripe, x/8}`` of RAM ``y mod 4`` holds eight samples of row ``y`` and their eight region
bits, so a loaded beat is written to one RAM without any reordering, and one read of all four RAMs
gives two quads of four columns by four rows.

The state memory is two RAMs of 128 words of 64 bits, even stripes in one and odd stripes in the
other, so that a quad and the first row of the quad below it are read in the same cycle. A word
holds one quad as four 16-bit maps: significance, sign, refined and visited, sample ``4c + r``
at column ``c`` and row ``r``. The first pass of a block reads no state and writes every quad.

All six RAMs are SECDED protected. A corrected word is used at once, ``cor[IJ2_COR_BLKMEM]`` or
``cor[IJ2_COR_STATE]`` pulses, and the word is written back: the state word with the quad, the
coefficient word in the cycle after the read. Two corrected words in one cycle give one pulse, and
only the first of them is written back; the other is corrected again on its next read.

Context modeler
---------------

The pass sequencer starts every pass only after the window has written back the last quad of the
previous one. It then reads one quad per cycle, stripe by stripe, into the quad queue, unless the
window is writing back a quad in that cycle.

The window stage holds one quad and the neighbors around it: the final significance and signs
of the previous quad's last column, the last row of the stripe above (kept in a 64-column
register), the first row of the stripe below and the first column of the next quad, which is
at the queue head. Each cycle it picks the first sample still to be coded in scan order, codes
one decision and updates the quad, so a sample that became significant is seen by the next
decision. A quad with nothing to code takes one cycle, which skips four stripe columns. In the
significance pass every sample up to the one coded is marked done, so a sample whose neighbor
became significant behind the scan position waits for the next pass, as the scan order requires.
Run mode is taken when a whole column of a full-height stripe is still to be coded in the cleanup
pass and no sample of it has a significant neighbor.

The context stage turns each record into a context label and a decision, adds the sample's
distortion to the pass sum, and sends a pass-end item with the sum after the last decision of
each pass. The two distortion tables are straight lines in their index, so they are computed
with shifts and adds:

=============== ===========================================================
event           value, ``i`` the index of ``doc/coding.rst``
=============== ===========================================================
significant     ``6144 + 192 i``
refined, b = 0  ``6144 - 64 j``, ``j`` the seven bits below bit ``p``
refined, b = 1  ``64 j - 2048``
=============== ===========================================================

The vertically causal style stops the stripe below from being read, and the segmentation symbol
adds four decisions (1, 0, 1, 0) in the uniform context at the end of every cleanup pass.

A sample in the region of interest is coded with its magnitude shifted up by ``ROI_SHIFT`` of the
job's frame bank, so in plane ``p`` it reads bit ``p - s`` of the stored magnitude, and nothing
below plane ``s``. The descriptor's ``Mb`` and ``zbp`` already count the shift, so a block can
have up to 30 planes and 88 passes.

When ``CODING.DROP`` of the job's frame bank is ``n``, the last pass is the cleanup pass of plane
``n``. A block with no plane at or above ``n`` codes nothing and writes only its record header.

MQ coder
--------

The coder is a three-stage pipeline. The input stage reads the 19-entry context table (state
index, MPS and a parity bit) and decodes the state's row from the constant table: Qe, Qe shifted
to bit 15, the shift, and SWITCH. The interval stage holds A and computes ``A - Qe`` and
``A < 2 Qe`` in parallel, then selects the new A from ``A - Qe`` shifted by at most two or the
pre-shifted Qe, so its loop holds no table read and no leading-zero count. It also picks the
context's next row from the successor rows that the table gives for the current state. When the
next decision uses the same context, that row is forwarded into the interval stage instead of the
stale table entry. The stage passes the addend and shift of every decision to a 16-entry queue.

The code register stage adds the addend to C and shifts it up to the next byte boundary. When CT
reaches zero it runs BYTEOUT, with the carry into B and the 7-bit byte after 0xFF, so a decision
whose shift crosses a byte boundary takes one cycle per byte-out. A byte leaves when the next
BYTEOUT makes it final. Termination runs FLUSH, or predictable termination as ``doc/coding.rst``
gives it, over a few cycles, and sends the last byte unless it is 0xFF, or never with predictable
termination.

The record stage runs the CRC-32 over the final bytes, one per cycle. Each pass's length and
distortion are written to the record store (a 128-word RAM, enough for the 88 passes of a block
with 30 planes) when the pass ends, and the oldest pass still without a CRC is held in registers.
When the byte count reaches its length, the word is written again with the CRC so far, and the
next pass is read. If the last byte counted is 0xFF and the pass is not the block's last, the
pass takes one byte less and the CRC before that byte. Bytes wait while a pass is due or being
read, so that passes of equal length all see the same CRC. After the codeword end, the remaining
passes take the final length and CRC. With termination on each pass every pass is a segment, the
encoder restarts after it (A, C, CT and B, not the contexts) and ``L_p`` is the segment's end.
With the reset style the contexts return to their initial states after every pass.

Code-block styles come from the ``CODING`` field of the job's frame bank. Reset, termination on
each pass, vertically causal contexts, predictable termination and segmentation symbols are
supported in any combination. The bypass bit is ignored.

Protection
----------

=========================== =========================== ========================================
store                       protection                  on error
=========================== =========================== ========================================
block memory                SECDED, word written back   corrected and counted, or FAULT
state memory                SECDED, word written back   corrected and counted, or FAULT
record store                SECDED, checked when a      corrected and counted on
                            record is read for its CRC  ``cor[IJ2_COR_BLKMEM]``, or FAULT with
                            and for its beat            REC_UNC
A, C, CT, B                 bitwise vote, reloaded      corrected, ``cor[IJ2_COR_VOTE]``
job slot and coder states   bitwise vote, reloaded      corrected, ``cor[IJ2_COR_VOTE]``
job word of each slot       word vote, scrubbed while   corrected, ``cor[IJ2_COR_VOTE]``, or
(``g_slot[n].u_job_vote``)  it holds                    FAULT with QUEUE_UNC
slot and coder control      bitwise vote, reloaded      corrected, ``cor[IJ2_COR_VOTE]``
(``u_ctl_vote``)
job addresses and settings  bitwise vote, reloaded      corrected, ``cor[IJ2_COR_VOTE]``
(``u_setup_vote``)
pass sequencer (state,      bitwise vote, reloaded      corrected, ``cor[IJ2_COR_VOTE]``
pass, plane, stripe, quad)
window decision phase       bitwise vote, reloaded      corrected, ``cor[IJ2_COR_VOTE]``
read tags and write-back    bitwise vote, reloaded      corrected, ``cor[IJ2_COR_VOTE]``
of a corrected word
(``u_fetch.u_tag``)
state write-back valid and  bitwise vote, reloaded      corrected, ``cor[IJ2_COR_VOTE]``
address (``u_win.u_wb``)
loader beat position,       bitwise vote, reloaded      corrected, ``cor[IJ2_COR_VOTE]``
bitmap flag and block
memory write (``u_load.u_rx``)
record stage phase and      bitwise vote, reloaded      corrected, ``cor[IJ2_COR_VOTE]``
pointers
writer state, burst counts  bitwise vote, reloaded      corrected, ``cor[IJ2_COR_VOTE]``
and outstanding responses
context table               parity, checked on every    FAULT with MQ_CTX
                            read and at block end
=========================== =========================== ========================================

The job word of a slot holds the descriptor, id and attempt of its job from the cycle it is
taken until the slot is freed. It picks the block's coefficients and its codeword and record
areas, sizes the block and names the result and the event, so a flip there codes or writes the
wrong block and nothing downstream can tell. Each slot's word is therefore kept in a word voter
(``ij2_vote_word``), written when the slot takes a job and scrubbed from the majority in every
other cycle. A single flipped copy is corrected within a cycle and counted on
``cor[IJ2_COR_VOTE]``. When all three copies differ, the job is ended with FAULT and QUEUE_UNC
once it is coded, and the dispatcher retries it. Note that a job that ends LOST or is killed never
runs the coder, so such a word is not found there, and its result or event is built from the
first copy.

The other registers that steer a job are voted bitwise and reloaded every cycle, like the slot
states:

* control (``u_ctl_vote``): the older-slot flag, the kill and lost flags of both slots, the slots
  in the loader and in the coder, the loader and coder start pulses, the empty-block flag, the
  status and event code of the coded job, the start and result pulses and the ready enable;
* setup (``u_setup_vote``): the tile base of both slots, the coefficient and bitmap base of the
  loader, the codeword and record bases, and the style, lowest plane, ROI shift, codeword area
  size, width and height of the coded job.

The start id and the result word are left plain, because each is read only in the cycle after
it is written.

A corrected record word is not written back. A word read for its CRC is rewritten with the CRC
anyway, and a word read for its beat is not read again. An uncorrectable record word ends the job
with FAULT, and the retry writes the whole record again. Corrections of the block memory and of
the record store in the same cycle give one pulse.

The coefficient queue of the fetch stage, the MQ item queue, the codeword beat queue and the event
queue are SECDED FIFOs (``doc/units/prims.rst``). Their corrections count as block-memory
corrections. The coefficient queue, the MQ item queue and the codeword beat queue keep their head
word as a code word in the queue (``HEAD_REG``), and the window, the code register stage and the
memory write port read it through the queue's decoder or from its checked copy. No register
between these queues and their consumers is therefore outside the code. An
abort drains both queues one word per cycle.

The coefficient queue word is 355 bits wide, and its decoder does not fit in front of the window's
decision logic in one cycle. The window reads ten bits of the queue head while it codes the quad
before it: the significance and sign of the next quad's first column and of the sample below that
column. These ten bits are therefore also written into a 10-bit queue of their own
(``u_edge_fifo``), which moves in step with the coefficient queue and also keeps its head coded.
The wide decoder feeds only the window's quad registers.

Even the short decoder of the edge queue left the whole block 45 ps short in the synthesis
estimate, and the MQ item queue's decoder in front of the code register was the next latest path.
Both queues therefore also keep a corrected copy of their head (``HEAD_COPY``), which the window
and the code register stage read directly. A flip of the code word is corrected and counted as
before. A flip of the copy is found when its word is taken and ends the job with QUEUE_UNC, because
the window or the coder may already have used it.

An uncorrectable word from the coefficient, edge, MQ item or codeword beat queue ends the job
with FAULT and event QUEUE_UNC, and the job is retried like one with a block-memory error. The
window's quad registers and the other datapath pipeline registers, the byte count and CRC of the
record stage, the burst address of the writer and the loader's request counters are not
protected.

The tags of the two quad reads in flight (stripe, quad, rows and the own and below flags), the
write-back of a corrected coefficient word, the window's state write-back and the loader's block
memory write all carry a RAM address or say which word a read belongs to. A flip there writes a
word into the wrong place, where its new check bits make it look correct, or codes the wrong quad.
These registers are therefore voted bitwise with the loader's beat position, as the table shows.

The event queue is built with ``DROP_UNC``, so its head is offered only after the decoder found it
correctable. An uncorrectable entry is dropped there and added to ``ev_lost_q``, which the next
event carries. The engine tells a dropped entry from one taken as read by whether the log took an
entry in the cycle before the queue's error flag. An entry that turns uncorrectable after its
head was offered is taken as read.

Throughput
----------

``make test-engine`` measures the decisions per cycle of every block it codes, from the start
pulse to the last decision, with 60-cycle read latency, 25 % of cycles without ready on every
memory channel and random gaps in the read data. Over the first run of the seven natural blocks
(64 x 64 blocks from the first two 5/3 levels of a synthetic 12-bit scene), it reports:

===================================== ===========
measure                               value
===================================== ===========
decisions                             233,218
coding cycles                         260,308
decisions per cycle                   0.896
decisions per cycle, start to result  0.883
===================================== ===========

A word written into the coefficient queue reaches the window one cycle sooner since the queue
keeps its own head, which shortens the bubble at the start of each pass. The RTL before that
change took 261,369 cycles (0.892 decisions per cycle, 0.879 start to result).

The remaining cycles are quads with nothing to code (one cycle for four columns), a bubble of
about five cycles per pass while the next pass's first quads are read, and the cycles in which a
byte-out shift crosses a byte boundary and fills the item queue.

Synthesis of one engine at the slow corner of ASAP7 (``make synth-unit-engine``) meets the
2,222 ps clock by +2 ps in its layout estimate with 84,532 cells, 11,170 of them registers, and
19,705 um2 beside the RAM macros. Its latest path runs from the slot ring base of the
configuration input into a copy of the voted tile base of job slot 1 (``u_setup_vote``). The
voted job words, control and setup registers, read tags and write addresses account for 1,010
registers, about 21,200 cells and 2,200 um2 of this, against 63,363 cells, 10,160 registers and
17,499 um2 (+29 ps) for the engine without them. The voter
copies are kept apart by the synthesis constraints, and each copy gets its own input
multiplexer, which is most of the added cells.

Before these voters the synthesized netlist was placed and routed (``make pnr-unit-engine``). It
met setup by 85.3 ps at WC and hold by 14.7 ps at BC, and both its netlists were proved equal to
the RTL. The layout has not been run on the netlist with the voters.

The code register stage adds an item to C in parallel with the busy flag and selects the sum
afterwards, so the flag no longer leads into the adder.

Before the edge and item queues kept corrected head copies, the same target gave +8 ps with 63,207
cells and 10,095 registers, and its latest path ran from the MQ item queue's head register into
the voted code register. Before the codeword beat queue kept its head coded, the same target gave
+6 ps with 62,411 cells, and its layout missed WC setup by 7.9 ps from the pointer copies of that
queue through its read multiplexer and decoder to ``mem_w_data``, which carries the 600 ps port
budget of a unit taken alone. Before the coded queue heads the same target gave +4 ps with 57,171 cells
and 9,797 registers, with its latest path from the window to the context stage's sum. With the
coded heads but without the edge queue it met by 0 ps, from the coefficient queue's head through
its decoder into the window's decision phase. The loader adds a granted burst to its count of
owed beats one cycle after the grant, so that ``mem_ar_ready`` reaches only a register. The
interval loop, the code register step and the window's sample selection all finish earlier.

Verification
------------

``make test-engine`` runs ``dv/engine/gen_cases.py``, which codes every block case with the
reference model, then the testbench ``dv/engine/tb_engine.sv`` with the client memory model
and the bound checker ``dv/engine/ij2_engine_chk.sv``. The engine starts from a random state.
Every DONE result is compared with the model: pass count, length, CRC, every codeword byte,
the record header and every pass record. The cases are natural blocks, random blocks at every
magnitude depth from 1 to 15 bits, an all-zero block, partial blocks down to 1 x 1, a block with
``Mb = 20``, every supported code-block style, blocks in ROI modes ALL, MAP and NONE (up to
30 planes), and every block of two small bands that the model's command line codes and dumps
(``doc/units/model.rst``), dropped bit-planes, and blocks whose codewords have set lengths
around the area sizes below. The testbench then runs a coefficient read error, a codeword write
error, a codeword larger than its area, codewords that end in the last beat of their area, a kill
while coding, one while loading and one of a loaded job, upsets in A, C and B, in one copy of
the pass sequencer, the window phase, the record stage and the writer state, and in a block
memory word and a state memory word, one and two flipped bits in a stored pass record
(corrected and counted, or FAULT with REC_UNC), uncorrectable block and state memory words, a context parity error, a flipped
head copy of the edge queue and of the MQ item queue (FAULT with QUEUE_UNC), one flipped copy
of the coding job's word (output unchanged, exactly one vote correction), two copies of it
flipped in different bits (FAULT with QUEUE_UNC), one copy each of the read tags, the state
write-back and the loader's write (exactly three corrections), a slot ring base
that is only 16-byte aligned, a full event queue, an event entry with two flipped bits behind the
queue's head, which must be dropped and counted in the next event, and a reset while coding and
loading.
Every result is also checked to carry the attempt number of its job. The whole run is repeated
with slow memory (30 % ready, 120-cycle read latency) and another seed. It also runs in
Verilator, where both runs pass in the coverage build. Reset falls just after time 0, so that
the asynchronous reset acts before the first clock edge from a random start state.

The codewords at the area end are coded with ``CW_LOG2`` set to 8 and to 10. For each area size
there are codewords of ``2^CW_LOG2 - 15``, ``2^CW_LOG2 - 8`` and ``2^CW_LOG2`` bytes, which must
end DONE with the codeword and record compared as above, and one of ``2^CW_LOG2 + 1`` bytes,
which must end with CWERR and its event, with the model's first ``2^CW_LOG2`` bytes in the area
and nothing written past it. A job of these that has not ended 200,000 cycles after it was
offered stops the run.

The checker asserts that no codeword byte after 0xFF exceeds 0x8F, that requests and events are
held until taken, that no burst crosses 4 KB, that a write burst is requested only with all its
beats queued and its beats end with ``mem_w_last``, that results and starts name a job in flight,
and that nothing is offered in reset.
