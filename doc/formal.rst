Formal proofs
=============

The proofs cover what random simulation misses most easily: the order of queued words, the
ownership of a job by one engine slot, the routing and ordering of memory bursts, the credit
limit, the masking of a single upset in a voted register, and the retirement of the reorder
buffer. Each proof instantiates one RTL unit in a small harness under ``formal/`` and leaves every
input free, so the solver plays every client, engine and memory at once. Nothing is bound into
``rtl/``.

Every property is written twice. The proof version is an immediate assertion inside
``always @(*)``, because the proof reader takes immediate assertions and single-expression
properties only. The simulation version is a concurrent SVA assertion in a checker that is bound
into the unit and runs with the unit's own testbench.

Most proofs are unbounded. An unbounded proof holds in every state that can be reached from reset,
at the size that the harness gives the unit. A bounded proof holds only for the first cycles after
reset, and its depth is given below with the reason it was chosen.

Running the proofs
------------------

``make formal`` runs ``formal-proofs`` and then ``formal-sim``. ``formal-proofs`` runs the
default tasks of each ``formal/<proof>.sby`` and prints the result of every task. ``formal-sim``
runs the unit testbenches again with the simulation checkers bound. Both end with a line
``N passed, N failed`` and exit non-zero on any failure. A task that ends undecided (a timeout, an
unknown result or a failed induction step) is a failure, and so is a proof file whose tasks are
still running after ``FORMAL_TIMEOUT`` seconds (1,200 by default). The work folders are
``build/formal/<proof>_<task>/``, and a failed task leaves its counterexample there as
``engine_0/trace.vcd`` (or ``trace_induct.vcd`` for an induction step).

``make formal-extra`` runs the tasks that are left out of ``make formal`` for time: the cover
tasks that measure the depths quoted below, and the reorder buffer at eight entries. It fails on
any unreached cover statement.

You can run one task alone from the repository root, for example
``sby -f --prefix build/formal/mem formal/mem.sby routing``.

Harnesses
---------

Every harness starts in reset and may assert ``rst_n`` again at any later cycle, so reset in
mid-traffic is covered. Its scoreboards reset with the unit.

Order and loss are checked with a tagged word (``formal/ij2_fv_queue.sv``). The solver picks any
one word as it enters, through the free input ``pick``, and the scoreboard counts the words ahead
of it. The word must stay inside until its turn, and it must appear at the output with its own
data exactly when no word is ahead of it. A count of words inside must never exceed the depth.
Because the pick is free, the proof holds for every word, so no word is lost, duplicated,
corrupted or reordered.

A voter is checked against a copy of the value that a fault-free register would hold. The proof
script replaces one copy (``copy_a_q``, ``copy_b_q`` or ``copy_c_q``) by a free value in every
cycle with ``cutpoint``, one task per copy. This covers any pattern of upsets confined to one copy,
including a flip that stays. A check with the count of free cells makes sure the cut point is
placed. The scrub task of the word voter starts from any state and checks one step, so it covers a
single upset of any copy at any time.

The memory master harness plays a legal AXI slave. It answers a read or write burst only with the
ID of a burst it holds and sends a write response only after the last W beat of some burst. The
clients are free and need not keep the client rules, so the proofs also hold for a faulty client.
An out-of-range part select (the write order queue and the harness's per-ID counts) is given a
free value instead of ``x``, which only adds behaviors. The requests task follows each client's
slice from its port to the arbiter's grant and each grant to the AXI port, and the other tasks
start from the grants, which the harness reads inside the unit.

The memory master and dispatcher proofs read the units through their file lists
(``rtl/ij2_mem.f`` and ``rtl/ij2_disp.f``), so a new submodule needs no change under ``formal/``.

Reorder buffer
~~~~~~~~~~~~~~

The reorder buffer (``ij2_disp_rob``) takes its size from ``IJ2_JOBID_W`` and ``IJ2_ROB_DEPTH``.
The proof script writes copies of ``ij2_widths.vh`` and ``ij2_defs.vh`` with these two constants
set to 2 and 4 (or 3 and 8), and the buffer reads those copies, so the RTL is proved unchanged at
four or eight entries.
At these sizes the RAM wrapper keeps the words in registers, as it does for every array of 4,096
bits or less. At 64 entries the words sit in memory macros, whose model the proof does not read.

The SECDED encoder and decoder are replaced in this proof by a stand-in
(``formal/ij2_secded_model.sv``) that passes the data through and reports an uncorrectable error
for any word with a check bit set. With the real codec the induction step ran for more than 30
minutes without a result, because the solver has to show in every step that the decoder undoes the
encoder. With the stand-in it takes under a minute. The ``secded``
proof shows exactly that for the real codec at the buffer's 81-bit entry: a word that is encoded
and decoded unchanged comes back with its data, its data bits are stored as they are, and neither
error flag is raised. The buffer never looks inside a stored word, so the two proofs together
cover the buffer with the real codec.

A shadow copy in the harness holds every entry by buffer index and the code words of every word as
they were written to the RAMs. The properties are checked by k-induction with a depth of 2.
Induction needs the following facts about the buffer's own state, which are asserted and proved
with the properties:

* the three copies of the voted control word are equal
* ``count_q`` equals the scoreboard count, and ``tail_q`` is ``head_q`` plus ``count_q``
* a pending word is the word just completed, below the tail, and its odd entry is inside
* a read in flight is of a written word, not the pending one, and the RAM output register holds
  that word
* every written word of the entry RAM and of the key RAM holds the matching codes of its shadow
  word
* the even entry register and each entry inside the pending word hold the code word (entry and
  key copy) of their shadow entry, and so does every entry inside that was written to the RAMs
* a held read-ahead word sits in the register of its parity, its odd entry is inside, it is
  written and not pending, and it equals its shadow word
* every entry inside is found in the even register, the pending word, or the RAM, by where the
  tail and the pending word are, and equals its shadow copy there
* the tagged word equals the shadow copy at its place in the buffer
* when there are entries but none at the head, the head word is either being read or is stored,
  not held, not pending and read in this cycle, and the wait counter matches that stage

Proofs
------

All proofs run at small sizes: FIFOs of depth 2 and 4 with 4-bit words, voters of 4 bits, the
memory master with 3 clients and 4 outstanding bursts, and the reorder buffer with 4 entries. The
memory master keeps its 128-bit data path, because its width is fixed inside the unit. The
dispatcher has no size parameters, so it is checked at full size.

==================== ============= ================================================================ ==============
proof and task       unit          properties                                                       method
==================== ============= ================================================================ ==============
fifo depth2, depth4  ij2_fifo      nothing lost, duplicated or reordered, ``count`` exact, ready    pdr
                                   exactly when there is room, never ready in reset or in the
                                   cycle after it
fifo head2, head4    ij2_fifo      the same with ``HEAD_REG``, the head register counted as one     pdr
                                   more word of room
fifo stage4,         ij2_fifo      the same with ``IN_STAGE``, and with both options, a word in     pdr
stage_head2                        the stage counted but not yet valid
fifo drop4           ij2_fifo      the same with ``DROP_UNC``, a head counted before it is offered  pdr
reg_slice            ij2_reg_slice nothing lost, duplicated or reordered, ready exactly when a      pdr
                                   register is free, never full after a cycle with ``out_ready``
vote_bit copy_a/b/c  ij2_vote_bit  ``q`` equals the fault-free value with any one copy free         pdr
vote_bit fault_free  ij2_vote_bit  ``err`` never rises without an upset                             pdr
vote_word copy_a/b/c ij2_vote_word ``q`` equals the fault-free value and ``err_unc`` stays low      pdr
                                   with any one copy free
vote_word fault_free ij2_vote_word neither error flag rises without an upset                        pdr
vote_word scrub      ij2_vote_word one disagreeing copy is reported by ``err_cor`` and repaired     pdr
                                   in the next cycle unless the register is written
secded               ij2_secded_*  an 81-bit word decodes to itself with no error flag              pdr
rob depth4           ij2_disp_rob  every entry retires exactly once and in order with its data,     k-induction
                                   ready exactly when there is room from the second cycle after
                                   reset, the head entry is offered within 2 cycles, no error flag
                                   without an upset
mem credits          ij2_mem       granted bursts never exceed ``MAX_OUTSTANDING``, bursts open     pdr
                                   on the AXI port never exceed those granted, the unit's count
                                   equals the granted count, one grant per direction and only to
                                   a client slice that holds a request, no ready in reset or in
                                   the first cycle after it
mem routing          ij2_mem       every read beat and write response reaches exactly the client    pdr
                                   whose ID it carries, one cycle later, with its data, last flag
                                   and error flag
mem requests         ij2_mem       every client slice passes the requests taken at its port to the  pdr
                                   arbiter in order, and AR and AW carry the granted requests in
                                   grant order, with the client index as ID, nothing lost or
                                   duplicated
mem beats            ij2_mem       W beats are taken only from the client of the oldest granted     pdr
                                   burst, leave in that order with their data and strobes, and
                                   ``wlast`` falls on beat ``len``
disp retire          ij2_disp      every entry popped from the reorder buffer leaves on             k-induction
                                   ``disp_ret_data`` once and in order with its descriptor, and
                                   ``disp_ret_valid`` is high exactly while one is held
disp progress        ij2_disp      a block at the head of its queue with a free unfenced engine     k-induction
                                   is dispatched in that cycle, unless a re-encode or retry goes
                                   first
disp ownership       ij2_disp      a job id is held by one engine slot at most                      bounded, 9
disp order           ij2_disp      every allocated item retires once and in allocation order        bounded, 6
==================== ============= ================================================================ ==============

The proof ``port_slice`` checks ``ij2_port_slice`` by pdr with 4-bit words: nothing is lost,
duplicated or reordered, valid and ready are low in reset, ready is low in the first cycle after
it and then high exactly when a register is free, and no error flag rises without an upset.

The ``pdr`` engine either finds a counterexample or an inductive invariant of its own, so its
proofs are unbounded. The credit task adds two lemmas that the engine needs (the open bursts per
ID add up to the open bursts on the port, and the granted bursts not yet on the port sit in the
request slices), and they are checked like every other assertion. The beats task adds lemmas
that the voted copies of the write path and of the credit count agree and that the unit's beat
count equals the harness's. Without them the engine ran for more than 19 minutes without a
result, against under 2 minutes with them.

Since the W slice holds its beats with SECDED check bits, the beats task also states that the
slice's valid copies agree, that every held word is a codeword, and that the W outputs equal the
data bits of the main word. With the full 145-bit beat the engine gave no answer within 900 s in
two runs. The task therefore leaves two data bits and two strobe bits of each client free and ties
the others low, which folds most of the check-bit logic away. Every data bit takes the same path
through the arbiter and the slice, and two free bits still tell any two beats apart, so the order,
client and last checks are as strong as before. The SECDED coder (``secded``) and the coded slice
(``reg_slice``) are proved on their own.

The k-induction proofs use the ``smtbmc`` engine. The reorder buffer proof maps its arrays to
registers (``--nomem``). With the arrays left to the solver, the induction step did not finish in
four minutes. The progress task passes at depth 1, because its assertion holds in every state of
the dispatcher, reachable or not. The retirement task also passes at depth 1, with the lemma that
the voted copies of the dispatcher's control word agree. Together with the reorder buffer proof it
covers the dispatcher's retirement order, because allocation drives the buffer's input directly
and the retirement register is the only stage after it.

In the dispatcher proofs the watchdog expiry of every slot (``expired_q``, one bit per slot) is
replaced by a free value with ``cutpoint``, so a job may be killed in any cycle, as in the protocol
models. This removes the timers from the proof and adds behaviors, so a pass still holds for the
real watchdog. The ownership check compares every busy slot with one free job id that is held from
the first cycle, so it covers every id.

Depth of the bounded proofs
---------------------------

The two dispatcher tasks that stay bounded check every behavior of the first cycles after reset.
The ``reach`` task of ``formal/disp.sby`` measures where the first events fall.

================================== ========================
event after reset                  first reached in cycle
================================== ========================
allocation of a reorder entry      2
dispatch to an engine              2
retirement on ``disp_ret_valid``   4
both slots of one engine busy      4
dispatch of a retry                6
================================== ========================

The ownership task runs to depth 9, so it checks every cycle up to cycle 8. A retry is the one
way an id can be handed to a second slot, and the first retry is dispatched in cycle 6, so the
check runs two cycles past it. In one run under heavy load, depth 9 was reached after 74 seconds
and depth 10 after 162 seconds. The order task runs to depth 6, two cycles past the first
retirement. A run of the order task at the same time reached depth 8 after 208 seconds, and an
earlier run to depth 10 did not finish in ten minutes.

These depths do not reach every dispatcher state, and the two tasks remain checks of the first
jobs after reset. The order of every later retirement is covered by the ``rob`` and
``disp retire`` proofs. A job id held by two slots later in a run is caught only in simulation, by
``a_one_slot_per_id`` and the unit testbench's checker.

The reorder buffer's ``reach`` task shows that the proved bounds are tight and that the proof
reaches its hardest states: the head waits 2 cycles (cycle 6), the buffer is full while it retires
(cycle 6), and both read-ahead registers are valid (cycle 8). The proof rules out a longer wait.

Results
-------

The times are the wall-clock times of each task in one run of ``make formal`` (and of
``make formal-extra`` for the extra tasks) on a shared 8-core machine under heavy load.
SymbiYosys runs the tasks of one file in parallel, and ``make formal`` prints the time of each
file. The whole of ``formal-proofs`` took 2.2 minutes. The abc ``pdr`` engine gives up on a
subgoal after a time limit and retries it later, so its run time varies with the load.

=========================== =============================== ========
proof                       result                          time
=========================== =============================== ========
fifo depth2, depth4         proved                          7 s
fifo head2, head4, stage4,  proved                          8 s, all seven fifo tasks
stage_head2, drop4
reg_slice                   proved                          1 s
vote_bit (4 tasks)          proved                          2 s
vote_word (5 tasks)         proved                          1 s
secded                      proved                          2 s
rob depth4                  proved                          16 s
mem routing                 proved                          11 s
mem requests                proved                          18 s
mem credits                 proved                          30 s
mem beats                   proved                          56 s
disp retire                 proved                          32 s
disp progress               proved                          32 s
disp ownership              no failure, 9 cycles            46 s
disp order                  no failure, 6 cycles            33 s
rob depth8 (extra)          proved                          203 s
rob reach (extra)           all 3 covers reached            1 s
disp reach (extra)          all 5 covers reached            185 s
port_slice                  proved                          1 s
=========================== =============================== ========

The memory master's request slices were later voted and the reorder buffer given a key RAM, and
the mem, rob depth4 and disp proofs were run again on that RTL, on a machine shared with other
jobs. Every task passed: the four mem tasks in 417 s together, rob depth4 in 179 s and the four
disp tasks in 224 s. After the memory master gained its client request slices and voted routing,
the four mem tasks were run again and passed (routing 3 s, credits 11 s, beats 19 s, requests
32 s). The other proofs were not run again on that RTL. The rob harness gained the lemmas that every written word of the key RAM
holds the coded key fields of its two entries and that no held word is marked as lost. The
extra tasks were not run again.

The reorder buffer and the dispatcher's queues now hold their readies low from a flop that the
reset clears, so the rob harness expects no ready in the first cycle after reset and ties that
flop to one of its own. rob depth4 and the four disp tasks were run again on that RTL and passed,
in 12 s and 8 s, without the extra tasks.

The reorder buffer then kept every entry as a code word from allocation to retirement, with the
decoders after the head selection, so the rob harness checks the code words in the even entry
register, the pending word and the read-ahead registers against codes of its shadow entries, and
the held error flags are gone. On that RTL rob depth4 (4 s), rob depth8 (27 s) and rob reach (all
three covers) passed, and so did the four disp tasks (order 31 s, the others 6 s or less). The
other proofs were not run again.

Each proof was also run against a copy of its unit with one planted fault (a FIFO count or read
pointer, the slice's skid path, the word voter's scrub, the last memory credit, the poison flag of
a read beat, the reorder buffer's odd-entry select, reading a word before it is complete, freeing a
read-ahead word on the even entry, and a retirement that overwrites a full retirement register).
Every one of those runs failed. A fault that puts ``mem_r_last`` high without a read beat is not
caught, because the routing proof checks the last flag only with a beat. Reading the RAM while a
word is pending does not change the buffer's behavior, because the pending write takes the port.

The port slice proof was run on its own after the slice was added. It fails on a copy whose main
register drops the skid word, and on one whose main register takes the input word instead of the
skid word.

Simulation checkers
-------------------

The checkers below are bound by the files ``formal/ij2_prims_binds.sv``,
``formal/ij2_mem_binds.sv`` and ``formal/ij2_disp_binds.sv``, which ``make formal-sim``
compiles with the unit testbenches. The routing of memory responses was already asserted by the
memory master's own checker, which its testbench binds.

============================ ========================================= =============================
proof property               assertion                                 testbench
============================ ========================================= =============================
FIFO and slice order         ``ij2_queue_sva``: ``a_head_in_order``,   ``tb_fifo`` (FIFOs and slices)
                             ``a_held_in_range``,
                             ``a_no_write_when_full``,
                             ``a_valid_when_held``,
                             ``a_ready_with_room``,
                             ``a_no_ready_in_reset``
voter masking                ``ij2_vote_bit_sva.a_pair_wins``,         ``tb_vote``
                             ``ij2_vote_word_sva``: ``a_pair_wins``,
                             ``a_pair_bc_wins``
word voter scrub             ``ij2_vote_word_sva``: ``a_scrub``,       ``tb_vote``
                             ``a_scrub_reported``
memory credits               ``ij2_mem_sva``: ``a_granted_bound``,     ``tb_mem``
                             ``a_axi_open_bound``
memory grants                ``ij2_mem_chk``: ``a_ar_grant_onehot``,   ``tb_mem``
                             ``a_aw_grant_onehot``,
                             ``a_reset_not_ready``
memory routing               ``ij2_mem_chk``: ``a_r_route``,           ``tb_mem``
                             ``a_b_route``, ``a_r_payload``,
                             ``a_b_payload``
memory request order         ``ij2_mem_sva``: ``a_ar_in_order``,       ``tb_mem``
                             ``a_aw_in_order``
W beat order                 ``ij2_mem_sva``: ``a_w_ready_head``,      ``tb_mem``
                             ``a_w_in_order``
reorder buffer order         ``ij2_disp_rob_sva``: ``a_rob_in_order``, ``tb_disp``
                             ``a_rob_ready_with_room``
reorder buffer head wait     ``ij2_disp_rob_sva.a_rob_head_wait``      ``tb_disp``
reorder buffer flags         ``ij2_disp_rob_sva``:                     ``tb_disp``
                             ``a_rob_clean_entry``,
                             ``a_rob_flip_counted``,
                             ``a_rob_unc_damaged``
SECDED round trip            ``ij2_disp_rob_sva``:                     ``tb_disp``
                             ``a_rob_code_round_trip``
one slot per job id          ``ij2_disp_slots_sva.a_one_slot_per_id``  ``tb_disp``
retirement order             ``ij2_disp_sva``: ``a_retire_in_order``,  ``tb_disp``
                             ``a_items_bounded``
dispatch progress            ``ij2_disp_sva.a_free_engine_dispatches`` ``tb_disp``
============================ ========================================= =============================

The dispatcher testbench injects upsets into the reorder buffer's RAM, so the simulation versions
of the no-upset properties are stated against the words themselves. The checker records every word
written through the RAM port. A word that is read back as written must not raise ``err_cor``, and
an entry offered with ``out_unc`` must come from a word that was read back changed. For such an
entry the descriptor is not compared, in the buffer's checker and in ``a_retire_in_order``,
because the testbench expects it damaged. The voter's ``vote_err`` is covered by the voter
checkers, because the testbench also upsets the voted copies.

Limits
------

The reorder buffer is proved at four entries in ``make formal`` and at eight in
``make formal-extra``, not at 64. The buffer's logic is the same at every size, but the RAM at 64
entries is made of memory macros, whose models are not read by the proof. The codec stand-in is
justified only for fault-free runs, so the proofs say nothing about how the buffer handles a
damaged word. The unit testbench covers that.

The dispatcher's ownership and order tasks are bounded, so a case that needs a longer history (a
fence after two faults within the window, the third failure of a job, a full reorder buffer at 64
entries) is not reached by them. The protocol models and the unit testbench cover those cases.
The ownership check fails its induction step at depth 3 without further lemmas, because it needs
invariants that tie the slots to the retry queue, the job output register and the reorder buffer,
and those are not written. The proofs do not cover the watchdog limits, the events, or the round-robin bound of the memory
arbiters. The memory master is proved with 3 clients and 4 credits, and the last-credit hand-over
between reads and writes is the same logic at every size.
