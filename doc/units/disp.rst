Dispatcher
==========

The dispatcher (``ij2_disp``) turns block descriptors into engine jobs. It takes descriptors and
end-of-tile tokens from ij2_cstore and re-encode requests from ij2_cs, gives each item an entry of
a 64-entry reorder buffer in dispatch order, and sends every block to a free job slot of one of the
eight engines. It watches every job with a watchdog, retries failed jobs on other engines, fences
engines that fail repeatedly, and retires every item in dispatch order to ij2_pcrd, one per cycle.

==================== ===========================================================================
module               contents
==================== ===========================================================================
ij2_disp             input queues, retry queue, engine choice, job output register, outcome
                     stage, reorder-buffer pointers and complete bits, retirement, correction
                     counts
ij2_disp_slots       the sixteen engine slots (two per engine): job copy, watchdog, results,
                     kills, and the choice of the next finished slot
ij2_disp_timer       one slot's watchdog counter
ij2_disp_rob         reorder buffer entries (descriptor and re-encode flag) in a single-port RAM
ij2_disp_outcome     outcome of every reorder-buffer entry (zero-pass flag, pass count, length,
                     CRC)
ij2_disp_fence       the voted fence table words and the fencing decision
ij2_disp_events      event holding registers and the event output register
ij2_disp_queue       the descriptor, re-encode and retry queues, with voted pointers, and voted
                     job ids in the retry queue
==================== ===========================================================================

Ports
-----

============================ ====== ==========================================================
port                         dir    use
============================ ====== ==========================================================
``cfg_glb``                  in     ``WDOG_BASE``, ``WDOG_BP`` and ``FENCE_WIN``
``cfg_frame``                in     not used, the frame bank travels in each descriptor
``cst_desc_*``               in     descriptors and end-of-tile tokens (``IJ2_DESC``)
``disp_job_valid[e]``        out    job for engine ``e``, one bit at most
``eng_job_ready[e]``         in     engine ``e`` has a free job slot
``disp_job_data``            out    the job (``IJ2_JOB``), the same word on every lane
``eng_res_*``                in     results (``IJ2_RES``), one per engine per cycle, no ready
``eng_start_*``              in     engine started coding a job id
``disp_kill_*``              out    one-cycle pulse: engine ``e`` must abandon the job id
``disp_ret_*``               out    retired items in dispatch order (``IJ2_RET``)
``cs_reenc_*``               in     a descriptor to encode again
``disp_reenc_done``          out    pulse in the cycle after a re-encoded block retired
``regs_fence_clear``         in     pulse from ``CTRL.FENCE_CLEAR``
``disp_fenced``              out    fenced engines (``FENCE`` register)
``ev_*``                     out    events (``IJ2_EV``)
``cor``                      out    ``cor[IJ2_COR_VOTE]`` pulses once for every corrected voted
                                    copy, ``cor[IJ2_COR_BLKMEM]`` once for every corrected
                                    reorder-buffer or outcome word, the other bits are 0
``mem_vote_err``             in     a corrected voted copy in ij2_mem, counted with the others
============================ ====== ==========================================================

The parameter ``LOG_OMITTED`` (default 0) makes the dispatcher log OMITTED for every block
dropped by the level-1 HH option. The top level leaves it at 0, so that option is not logged.

Normal operation
----------------

Descriptors wait in a four-entry queue, re-encode requests in a two-entry queue and retries in a
sixteen-entry queue. Every cycle the dispatcher takes at most one item, in this order:

#. the oldest re-encode request, if the reorder buffer has a free entry, fewer than 16 jobs are
   out and an engine can take it,
#. the oldest retry, if an engine allowed for it can take it,
#. the oldest descriptor, if no re-encode request waits. A block needs what a re-encode needs.
   A flagged block (``wr_err`` or ``omit``) or an end-of-tile token needs only a free entry.

A higher item that cannot go this cycle does not stop a lower one, with one exception: a waiting
re-encode holds the descriptor queue, so it is dispatched ahead of every descriptor that is queued
when it arrives. Retries never wait behind a re-encode, because a re-encode may be waiting for a
reorder-buffer entry that only a retry can free.

A new item gets the reorder-buffer entry at the tail. Its index is the job id, and its attempt
number starts at 0. An engine can take a job when it is not fenced, ``eng_job_ready`` is high and
fewer than two of its slots in the dispatcher are busy. Idle engines (no busy slot) come first,
then the lowest engine number. The job goes into the job output register and is presented to that
engine alone until it is taken. Dispatch and the slot update happen in the same cycle as the
choice, so the next choice already sees the slot as busy.

A slot stays busy from dispatch until its outcome has been applied. An engine result is matched to
the slot by engine, job id and attempt number in the cycle it arrives. A start pulse restarts the slot's watchdog
with the full limit. Finished slots are taken one per cycle, lowest slot first, into the outcome
stage, which applies them:

========== ===================================================================================
status     outcome
========== ===================================================================================
DONE       the entry is complete with the engine's pass count, length and CRC
LOST       the entry is complete with zero passes, and the engine is not charged
FAULT      the engine is charged, and the job is retried or, after its third failure, complete
           with zero passes and RETRY_LIMIT is logged
CWERR      as FAULT, but the engine is not charged and is not avoided by the retry
watchdog   as FAULT, with a kill pulse and a WATCHDOG event
========== ===================================================================================

A retry carries the same job id and descriptor with the attempt number raised by one.

Each reorder-buffer entry holds the descriptor and a re-encode flag. Entries are kept two to a word
in a 32-word single-port RAM, so that one allocation and one retirement per cycle need the port
only every other cycle. An entry is encoded once, in the cycle it is allocated, and stays a code
word until it retires. The even entry that waits for its odd partner (``even_q``) and a completed
word that waits for the port (``pend_data_q``) are held in registers as code words, and the head is
read from them when it lies there. Two read-ahead registers (``held_data_q``) hold the head word
and the next one as they were read from the RAMs, and a completed word is written before any read
in the same cycle. The head entry is selected first and then decoded, so the retired entry and its
error flags come from the decoders of the selected code words. A complete bit and the outcome
(zero-pass flag, pass count, length, CRC) of every entry are kept in flops, written by the outcome
stage.

The head of the reorder buffer retires when its entry is complete, into a retirement register that
``disp_ret_ready`` empties. Blocks retire with the zero-pass flag set after LOST, after their third
failure and when flagged, and their pass count, length and CRC are then 0. End-of-tile tokens
retire with the flag clear and zero fields.

Job states
----------

=============== ==============================================================================
state           meaning
=============== ==============================================================================
queued          in the descriptor, re-encode or retry queue
presented       dispatched, in the job output register, slot busy
running         taken by the engine, slot busy, watchdog counting
finished        result or watchdog expiry recorded in the slot, waiting for the outcome stage
killed          finished by the watchdog, with the kill pulse on ``disp_kill_valid`` in the
                first cycle of this state
complete        outcome applied, entry waits for the head of the reorder buffer
retired         handed to ij2_pcrd
=============== ==============================================================================

Messages
--------

A message that its state does not expect is a protocol error. The dispatcher drops it and the
bound checker flags it.

=================== ============= ================================================================
message             expected in   effect
=================== ============= ================================================================
descriptor          (any)         queued, and a flagged block or token is complete at allocation
re-encode request   (any)         queued ahead of every queued descriptor
job taken           presented     running
start               running       watchdog restarts with the full limit, ignored in any other
                                  state
DONE, LOST          running       finished
FAULT, CWERR        running       finished
any result          finished      dropped as stale when the slot was killed
result of another   (any)         dropped, whatever its status
attempt
watchdog expiry     running       killed, unless a result arrives in the same cycle
fence clear         (any)         every fence and every charged fault is forgotten
retirement taken    complete      retired
=================== ============= ================================================================

Retry and fencing rules
-----------------------

A retry avoids every engine on which the job was charged a fault, while some unfenced engine has
not been avoided. When every unfenced engine has been avoided, the retry may use any unfenced
engine. A job therefore always has an engine it may use.

Each engine has a voted table word (``ij2_vote_word``) with its fence bit, an armed bit and a
count of jobs dispatched to it since its last charged fault (saturating at 255). A charged fault on
an armed engine whose count is below ``FENCE_WIN`` fences it, unless it is the last unfenced
engine. Any other charged fault arms the engine and clears its count. ``FENCE_WIN`` 0 turns fencing
off. A fenced engine gets no new job, and the jobs it holds still finish or are killed.

A fence clear wins over a fault and a dispatch in the same cycle, and clears every table word. A
fence that the clear overrides in this way is not logged. A fault whose outcome is applied after
the clear counts as the first fault after it.

At most 16 jobs are out at a time (in slots, in the outcome stage or in the retry queue), so the
retry queue never overflows.

Watchdog
--------

A slot's limit after the start pulse is ``WDOG_BASE + WDOG_BP * (Mb - zbp)`` cycles, with
``Mb - zbp`` taken as 0 when ``zbp`` is not below ``Mb``. The slot expires when the job has coded for
longer than the limit. The kill pulse comes at least the limit and at most the limit plus four
cycles after the start pulse.

The counter of each slot is kept in four 8-bit segments, and a segment that wraps passes its borrow
to the next one in the following cycle. No carry ripples further than one segment in a cycle, and
the count stays exact because a borrow reaches the top segment long before the lowest segment
wraps again. A free slot holds its counter at ``WDOG_BASE``, so the engine choice does not reach
the counter in the cycle of a dispatch.

Before its start pulse a job gets ``WDOG_BASE`` cycles, which count only while no job of that engine
is coding, so a job waiting behind a coding job is never charged for it. An engine that stops
without starting its next job is therefore killed too. When both slots of an engine expire in the
same cycle, slot 0 is killed first and slot 1 in the next cycle.

Stale results
-------------

Every engine result carries the job id and the attempt number of the job it answers. A slot takes
a result only when the engine, the job id and the attempt number all match, so the result of a
killed attempt is dropped whenever it arrives, also while the retry of the same job runs on the
same engine. A result that arrives in the cycle of the kill pulse or later finds no slot with its
attempt and is dropped, and the attempt counts as a watchdog fault. A result in the cycle before
the kill would have been sent stops the kill, because a result wins over an expiry in the same
cycle.

The attempt number starts again at 0 when a reorder-buffer entry is reused. A result held back
until its entry has been reused, and then sent by the engine that runs the first attempt of the
new job, would still be taken. The engine contract (``doc/units.rst``) rules this out, because an
engine abandons a killed job at once and sends no result for it.

Note that the engine finishes a write burst that is in progress when a kill arrives. If the retry
runs on another engine, its codeword writes start only after it has read the block and coded it,
long after those last writes of the killed attempt.

Events
------

======================= ====== ================================================================
event                   engine detail
======================= ====== ================================================================
WATCHDOG (0x12)         killed attempt number of the killed attempt (0 to 2)
RETRY_LIMIT (0x16)      last   engines the job was charged on, one bit each
FENCE (0x17)            fenced fence mask including the new fence
OMITTED (0x18)          0xF    0 (only with ``LOG_OMITTED``)
======================= ====== ================================================================

Band, tile index, resolution, subband, block and bank come from the job's descriptor. Each event
has a one-entry holding register. The outcome stage waits while a holding register it needs is
full, and it can wait safely because a slot stays busy until its outcome is applied, so no engine
result can overflow. The holding registers drain to the event port in the order of the table.

Protection
----------

The slot table, the watchdog counters and the control state that orders jobs and retirements are
held as three copies with a bitwise vote (``ij2_vote_bit``). Each of these registers is written
every cycle from its own voted value, so a flipped copy is outvoted at once and rewritten in the
next cycle, and the vote never lacks a majority. The fence table keeps its word vote with scrub.
The stores below are protected, and every correction is counted in ``COR_COUNT``.

============================== ========================== ==========================================
store                          protection                 on error
============================== ========================== ==========================================
reorder-buffer entries in the  SECDED per entry, encoded  corrected at the head and counted on
RAM, the even entry register,  at allocation, checked     ``cor[IJ2_COR_BLKMEM]`` when the entry
the pending word and the       when the entry is the head retires, or the entry retires with zero
read-ahead registers                                      passes and ROB_UNC (detail bit 0)
reorder-buffer key copies      SECDED per key copy,       a key error under a good entry is counted
(``u_key_ram`` and the same    encoded and checked with   on ``cor[IJ2_COR_BLKMEM]``. Both
registers)                     the entry                  uncorrectable sets ROB_UNC detail bit 2
outcome store (64 entries)     SECDED, checked at         corrected and counted on
                               retirement                 ``cor[IJ2_COR_BLKMEM]``, or the block
                                                          retires with zero passes and ROB_UNC
                                                          (detail bit 1)
slot control words: state,     bitwise vote               corrected, ``cor[IJ2_COR_VOTE]``
flags, plane count and the
block's bit-plane total,
status, job id and attempt
slot job words: descriptor     SECDED per slot, checked   corrected and counted on
and avoided engines            when the slot finishes     ``cor[IJ2_COR_BLKMEM]``, or the job is
                                                          finished without a retry and its entry
                                                          retires with zero passes and ROB_UNC
                                                          (detail bit 3)
watchdog counters              bitwise vote               corrected, ``cor[IJ2_COR_VOTE]``
in-flight count, reorder-      bitwise vote               corrected, ``cor[IJ2_COR_VOTE]``
buffer pointers, count and
complete bits, job output and
retirement register control
reorder-buffer pointers, count bitwise vote               corrected, ``cor[IJ2_COR_VOTE]``
pending word and read-ahead
tags
descriptor, re-encode and      bitwise vote               corrected, ``cor[IJ2_COR_VOTE]``
retry queue pointers and
counts
job id, attempt and avoided    bitwise vote               corrected, ``cor[IJ2_COR_VOTE]``
engines of every retry queue
entry
fence table words              word vote with scrub       corrected, ``cor[IJ2_COR_VOTE]``, or the
                                                          word is cleared and STATE_VOTE is logged
                                                          with the engines in its detail
memory arbiter copies          bitwise vote in ij2_mem    counted here on ``cor[IJ2_COR_VOTE]``
============================== ========================== ==========================================

Every entry also has a key copy in a RAM of its own, with separate check bits: kind, bank, band,
tile, slot, resolution, subband, block and the re-encode flag (53 bits). When the entry cannot be
corrected, these fields are taken from the key copy, so the retirement and the ROB_UNC event name
the block that was allocated. The other fields (size, ``Mb``, ``zbp``, ROI mode and the two flags)
stay as read, which does no harm because the block retires with zero passes. Only when the key
copy cannot be corrected either does the event carry the descriptor as read, with detail bit 2
set.

A correction in an entry or its key copy is counted once, in the cycle after the entry retires.
The head entry is decoded in every cycle that it waits, so counting it as it is decoded would
count one upset many times.

Each slot keeps the descriptor and avoided-engine mask of its job as one SECDED word, because a
retry is dispatched from it. The word is decoded once, when the slot finishes, and the corrected
word goes to the retry queue and the events. The watchdog needs the block's bit-plane count
(``Mb - zbp``) while the job runs, so that count is taken from the job as it enters the slot and
kept in the slot's voted control word. A slot word that cannot be corrected would send a damaged
descriptor to a retry, so the job is finished at once. The outcome store then holds the zero-pass
flag with bit 0 of the payload set, and at retirement the entry is given zero passes and ROB_UNC
is logged with detail bit 3 and the fields of the reorder-buffer entry. A job that ended DONE is
treated the same way, and no watchdog or retry-limit event is logged for it.

The descriptor copies in the queue entries and in the job output register, the result payload of
a slot, the retirement data register, the event holding registers and the correction counters are
datapath registers and are not protected. A flip in a queue entry or the job output register can
change the block that an engine codes or the fields of its events, but not the entry it completes.

Reset
-----

Every queue, slot, table, the reorder buffer and the event registers are reset. The input queues
and the reorder buffer refuse transfers during reset and in the first cycle after it, and accept
one from the second cycle on. A job presented to an engine at reset is lost with the engine's own
reset, which the top level applies at the same time.

Protocol models
---------------

The retry and fencing protocol was model-checked with two Murphi models before the retry and
fencing logic was written. ``make model-disp`` generates, compiles and runs both, the pipeline
model twice, and fails if a check fails.

``dv/murphi/disp_msg.m`` is the message-level model: two engines with two slots each, a block, a
second item that is a block, a flagged descriptor or an end-of-tile token, and a re-encode request
that arrives at any time, a two-entry reorder buffer and a fencing window of two jobs. Engines
report any status for any job they hold, hang, and report across a kill. The watchdog may expire
at any time, and software may clear fences at any time. With two engines it covers the states
with two and with one engine unfenced.

``dv/murphi/disp_pipe.m`` is the cycle model of the pipeline as built: the three queues with their
priorities, the job output register, the slot table with results, expiry and kill in the same
cycle, the finished-slot choice, the outcome stage, the fence table, the in-flight count and a
two-entry reorder buffer whose ids are reused, with retirement backpressure. Its engines have one
slot each and report any status in any cycle, including the kill cycle. A second run of the same
model, with ``LATE_KILL`` at 1, also lets a killed job report once in the cycle after its kill. That
run checks every property but progress, which the first run covers.

Both check that a job is held by one slot and one engine at most, that the retired result is the
last attempt's, that the zero-pass flag follows the rules, that items retire exactly once in
dispatch order, that an unfenced engine remains, and that from every state every item can still
retire.

=================== ========== ======== ==========
run                 states     time     result
=================== ========== ======== ==========
message             1,849,400  129 s    no error
pipeline            365,389    167 s    no error
pipeline, late      457,619    127 s    no error
=================== ========== ======== ==========

Two constants of the message model keep rejected choices checkable. Setting
``REQUEUE_AT_EXPIRY`` re-queues a job as soon as its watchdog expires. The model then finds a job
queued for retry while its engine still holds it, which is why the kill goes out before the retry
is queued. Setting ``STRICT_AVOID`` makes a retry avoid every engine it faulted on. The model then
deadlocks after a re-encode faults on both engines, which is the failing case of the fallback
rule. Both are covered by directed tests.

The models leave out the watchdog counters (an expiry is a free choice), start pulses, events
and their backpressure, the cycle of a fence clear relative to the outcome stage, the RAM layout of
the reorder buffer, and the sizes of the design. The pipeline model has one slot per engine and a limit of two jobs out, because with
two slots its liveness check ran past five minutes. The message model has two engines and not
three for the same reason.

Verification
------------

``make test-disp`` runs the testbench ``dv/disp/tb_disp.sv`` with the bound checker
``dv/disp/ij2_disp_chk.sv``, once with seed 1 and once with seed 2 from a random start state. Its
engines take jobs into two slots, load for a random time, code one job at a time for a random time
and give random outcomes, hang, run close to the watchdog limit, and answer a kill in its cycle or
the cycle after. The scoreboard is written from the rules above. It checks retirement order and
exactly-once retirement, the payload of the last attempt, zero passes after the third failure,
the attempt number of each dispatch, the retry placement rule, that a job never runs on two
engines, fences only after two charged faults close together, no new job on a fenced engine, the
watchdog bounds, the events and the re-encode pulses. The checker asserts the handshake rules,
one job lane at a time, no ready during reset, never all engines fenced, no reorder-buffer or
retry-queue overflow, one slot per job id, and in-order retirement against its own shadow of the
reorder buffer.

=============================================== =================================================
test                                            checks
=============================================== =================================================
basic                                           300 items with tokens, flagged blocks and
                                                re-encodes, engine and retirement backpressure
throughput                                      200 flagged blocks stream through, 64 held items
                                                drain from a full reorder buffer, 16 blocks fill
                                                the 16 slots, each at one per cycle
kill then retry                                 a hung job is killed and retried on another
                                                engine (message model, ``REQUEUE_AT_EXPIRY``)
job that never starts                           an engine that never starts its job is killed
                                                after ``WDOG_BASE`` cycles
fence table upset                               one copy of two fence table words flipped at
                                                once gives two correction pulses and no change
voted register upsets                           one copy flipped in a slot control word, a
                                                watchdog counter, the control word of ij2_disp,
                                                that of the reorder buffer and a retry queue
                                                entry, and one pulse on ``mem_vote_err``, under
                                                traffic: six correction pulses and every check
                                                still met
reorder buffer and outcome store upsets         24 blocks complete behind a held retirement, one
                                                bit flipped in a RAM entry, in an outcome word
                                                and in a key copy, and two in another key copy
                                                (four correction pulses, identical
                                                retirements), and two bits in each of three more
                                                (zero passes, one ROB_UNC each with its detail).
                                                The entry whose tile bits were hit retires under
                                                its own tile, named by its key copy
reorder buffer register upsets                  21 blocks complete behind a held retirement, one
                                                bit flipped in a read-ahead entry and in the even
                                                entry register and two in the key copy of a
                                                read-ahead entry (three correction pulses after
                                                200 more cycles of waiting, identical
                                                retirements), and two bits in a read-ahead entry
                                                and in the word waiting for the RAM port (zero
                                                passes, one ROB_UNC each)
faults with two engines unfenced                six engines fenced, a job fails on both others
                                                and reuses one, zero passes after the third
                                                failure (message model, ``STRICT_AVOID``)
faults with one engine unfenced                 the last engine is never fenced, two jobs reach
                                                the retry limit
lost read on a tile's last block, two engines   the tile's last block is lost while engines 6 and
fenced                                          7 are fenced, and it retires with zero passes before
                                                the token and the fence mask is unchanged
results crossing a kill                         results in the kill cycle and the cycle after
stale results long after a kill                 killed attempts answer 6 to 40 cycles after the
                                                kill, first with one engine unfenced so that the
                                                retry runs beside the stale result, then in
                                                random traffic
re-encode ahead of queued jobs                  four queued descriptors, then a re-encode that is
                                                dispatched first
fence clear                                     a fenced engine gets jobs again after the clear
random faults, window 64 and window 6           600 items each with every outcome, event
                                                backpressure and a fence clear every 150 items
reset under traffic                             reset in mid-run, then a descriptor in the first
                                                cycle after it
=============================================== =================================================

All eighteen tests pass with both seeds, and the testbench also runs in Verilator. A third run,
``dv/disp/tb_disp_timer.sv``, compares the segmented watchdog counter with a plain count over
segment edges, random values and loads in mid-count. The throughput
test measured 199 cycles between the first and last of 200 streamed retirements, 63 cycles for the
64 held items and 15 cycles between the first and last of the 16 dispatches.

Synthesis of the unit at the slow corner (``make synth-unit-disp``) gives 83,309 cells, 18,543 flops
and 11,630 um2 besides the RAM macros, with a slack estimate of +22 ps at 450 MHz. Before the
reorder buffer kept its entries as code words, the same target gave 87,044 cells, 18,234 flops and
11,767 um2 (+12 ps). An earlier RTL gave 84,064 cells, 18,230 flops and 11,612 um2 (+2 ps), and the
comparisons below were made on that RTL. The SECDED slot words and the bit-plane totals in the voted
slot words cost 1,300 cells, 372 flops and 234 um2 against 82,800 cells, 17,858 flops and 11,378 um2
(+14 ps) without them. The key copies of the reorder buffer (a 32 x 120-bit array of flops, below
the macro threshold) cost 13,000 cells, 3,965 flops and 1,932 um2 of that, against 69,800 cells,
13,893 flops and 9,446 um2 without them (+2 ps). Before any protection the unit gave 45,300 cells,
10,617 flops and 6,483 um2. The worst path runs from the dispatcher's control word through the
outcome store's decoder into the reorder buffer's pointer voter. The path from the reorder buffer's
pointers through the head selection and the entry decoders into the dispatcher's control word has
36 ps to spare. No watchdog counter is among the 20 worst endpoints.
