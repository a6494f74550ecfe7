Formal proofs
=============

The proofs cover what random simulation misses most easily: the order of queued words, the
ownership of a job by one engine slot, the routing and ordering of memory bursts, the credit
limit, and the masking of a single upset in a voted register. Each proof instantiates one RTL unit
in a small harness under ``formal/`` and leaves every input free, so the solver plays every
client, engine and memory at once. Nothing is bound into ``rtl/``.

Every property is written twice. The proof version is an immediate assertion inside
``always @(*)``, because the proof reader takes immediate assertions and single-expression
properties only. The simulation version is a concurrent SVA assertion in a checker that is bound
into the unit and runs with the unit's own testbench.

Running the proofs
------------------

``make formal`` runs ``formal-proofs`` and then ``formal-sim``. ``formal-proofs`` runs each
``formal/<proof>.sby`` and prints the result of every task. ``formal-sim`` runs the unit
testbenches again with the simulation checkers bound. Both end with a line ``N passed, N failed``
and exit non-zero on any failure. A task that ends undecided (a timeout or an unknown result) is a
failure. The work folders are ``build/formal/<proof>_<task>/``, and a failed task leaves its
counterexample there as ``engine_0/trace.vcd``.

You can run one proof alone from the repository root, for example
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

Proofs
------

All proofs run at small sizes: FIFOs of depth 2 and 4 with 4-bit words, voters of 4 bits, and the
memory master with 3 clients and 4 outstanding bursts. The memory master keeps its 128-bit data
path, because its width is fixed inside the unit. The dispatcher has no size parameters, so it is
checked at full size by a bounded run.

==================== ============= ================================================================ =======
proof and task       unit          properties                                                       method
==================== ============= ================================================================ =======
fifo depth2, depth4  ij2_fifo      nothing lost, duplicated or reordered, ``count`` exact, ready    prove
                                   exactly when there is room, never ready in reset
reg_slice            ij2_reg_slice nothing lost, duplicated or reordered, ready exactly when a      prove
                                   register is free, never full after a cycle with ``out_ready``
vote_bit copy_a/b/c  ij2_vote_bit  ``q`` equals the fault-free value with any one copy free         prove
vote_bit fault_free  ij2_vote_bit  ``err`` never rises without an upset                             prove
vote_word copy_a/b/c ij2_vote_word ``q`` equals the fault-free value and ``err_unc`` stays low      prove
                                   with any one copy free
vote_word fault_free ij2_vote_word neither error flag rises without an upset                        prove
vote_word scrub      ij2_vote_word one disagreeing copy is reported by ``err_cor`` and repaired     prove
                                   in the next cycle unless the register is written
mem credits          ij2_mem       granted bursts never exceed ``MAX_OUTSTANDING``, bursts open     prove
                                   on the AXI port never exceed those granted, the unit's count
                                   equals the granted count, one grant per direction and only to
                                   a requester, no ready in reset
mem routing          ij2_mem       every read beat and write response reaches exactly the client    prove
                                   whose ID it carries, one cycle later, with its data, last fla    g
                                   and error flag
mem requests         ij2_mem       AR and AW carry the granted requests in grant order, with the    prove
                                   client index as ID, nothing lost or duplicated
mem beats            ij2_mem       W beats are taken only from the client of the oldest granted     prove
                                   burst, leave in that order with their data and strobes, and
                                   ``wlast`` falls on beat ``len``
disp ownership       ij2_disp      a job id is held by one engine slot at most                      bounded
disp order           ij2_disp      every allocated item retires once and in allocation order        bounded
disp progress        ij2_disp      a block at the head of its queue with a free unfenced engine     bounded
                                   is dispatched in that cycle, unless a re-encode or retry goes
                                   first
==================== ============= ================================================================ =======

Prove mode uses the abc ``pdr`` engine, which either finds a counterexample or an inductive
invariant. The credit task adds two lemmas that the engine needs (the open bursts per ID add up
to the open bursts on the port, and the granted bursts not yet on the port sit in the request
slices), and they are checked like every other assertion.

The dispatcher proofs are bounded and use the ``smtbmc`` engine. They check every behavior of the
first cycles after reset, to the depth given in the results. The watchdog expiry of every slot is
replaced by a free value with ``cutpoint``, so a job may be killed in any cycle, as in the
protocol models. This removes the timers from the proof and adds behaviors, so a bounded pass
still holds for the real watchdog. The ownership check compares every busy slot with one free job
id that is held from the first cycle, so it covers every id.

Results
-------

The times were taken on a shared 8-core machine under heavy load, on the voted versions of the
memory master and the dispatcher.

=========================== ===================== ================
proof                       result                time
=========================== ===================== ================
fifo depth2, depth4         proved                under 1 minute
reg_slice                   proved                under 1 minute
vote_bit (4 tasks)          proved                under 1 minute
vote_word (5 tasks)         proved                under 1 minute
mem routing                 proved                under 1 minute
mem requests                proved                under 1 minute
mem beats                   proved                1 minute
mem credits                 proved                under 1 minute
disp progress               no failure, 12 cycles 3 minutes
disp order                  no failure, 10 cycles 26 minutes
disp ownership              no failure, 5 cycles  1 minute
=========================== ===================== ================

Each proof was also run against a copy of its unit with one planted fault (a FIFO count or read
pointer, the slice's skid path, the word voter's scrub, the last memory credit, and the poison
flag of a read beat). Every one of those runs failed with a counterexample. A fault that puts
``mem_r_last`` high without a read beat is not caught, because the routing proof checks the last
flag only with a beat.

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
one slot per job id          ``ij2_disp_slots_sva.a_one_slot_per_id``  ``tb_disp``
retirement order             ``ij2_disp_sva``: ``a_retire_in_order``,  ``tb_disp``
                             ``a_items_bounded``
dispatch progress            ``ij2_disp_sva.a_free_engine_dispatches`` ``tb_disp``
============================ ========================================= =============================

Limits
------

The dispatcher proofs are bounded, so a case that needs a longer history (a fence after two faults
within the window, the third failure of a job, a full reorder buffer) is not reached by them. The
ownership task is the shallowest, because the solver time grew steeply with depth (step 6 did not
finish within 10 minutes), and 5 cycles reach only the first dispatches after reset. The
protocol models and the unit testbench cover those cases. The proofs do not cover the watchdog
limits, the events, or the round-robin bound of the memory arbiters. The memory master is proved
with 3 clients and 4 credits, and the last-credit hand-over between reads and writes is the same
logic at every size.
