External memory master
======================

``ij2_mem`` is the only AXI4 master of the block. It takes read and write bursts from 14 client
ports, issues them on one AXI4 port with the client index as the AXI ID, and routes every read
beat and write response back to the client whose ID it carries. Reads and writes have separate
paths (``ij2_mem_rd`` and ``ij2_mem_wr``), each with its own round-robin arbiter
(``ij2_mem_arb``), and they share one pool of burst credits. The unit sustains one beat per cycle
in each direction.

Operation
---------

A client raises ``cl_ar_valid`` with an address and a length, and the request is taken into the
client's own request slice when ``cl_ar_ready`` is high. The read arbiter chooses among the
requests held in these slices, and the granted request enters a register slice that drives the
AR channel from the next cycle on. A request taken in one cycle is therefore granted in the next
cycle at the earliest and appears on the AR channel in the cycle after that. Read beats are
registered once and then presented to every client on the shared ``mem_r_data``, ``mem_r_last``
and ``mem_r_err``, with ``cl_r_valid`` high only for the client whose ID the beat carries. A read
beat reaches its client one cycle after it arrives on the AXI port, and ``m_axi_rready`` is always
high outside reset. Clients must therefore have room for every beat of a burst before they ask for
it.

Writes are taken and granted in the same way. At the grant, the client index and burst length are
also queued for the W channel, which takes the beats of the oldest granted burst from its client
in order and passes them through a voted stage and a second register slice. The first beat of a
burst can be taken the cycle after its grant, and a new burst can follow the last beat of the
previous one without a gap. ``cl_w_ready`` goes only to the client at the head of that queue. ``m_axi_wlast`` is placed
by the burst length taken with AW, not by ``cl_w_last``, so that a faulty client cannot break an
AXI burst. A write response reaches its client one cycle after it arrives, with ``m_axi_bready``
always high outside reset.

Ports
-----

``NCLIENT`` (14) and ``MAX_OUTSTANDING`` (16) are parameters with the values of ``IJ2_NCLIENT``
and ``IJ2_MAX_OUTSTANDING``. Client ``i`` uses bit ``i`` of each one-bit vector and the slice
``i*W +: W`` of each wider one.

=============== ===== ============== ============================================================
port            dir   width          meaning
=============== ===== ============== ============================================================
clk             in    1              clock
rst_n           in    1              asynchronous reset, active low, released synchronously
cl_ar_valid     in    NCLIENT        read request
cl_ar_ready     out   NCLIENT        read request taken
cl_ar_addr      in    NCLIENT x 32   byte address, 16-byte aligned
cl_ar_len       in    NCLIENT x 4    beats minus one
cl_r_valid      out   NCLIENT        read beat for this client
mem_r_data      out   128            read beat, shared by every client
mem_r_last      out   1              last beat of the burst
mem_r_err       out   1              beat lost (SLVERR, DECERR or poison)
cl_aw_valid     in    NCLIENT        write request
cl_aw_ready     out   NCLIENT        write request taken
cl_aw_addr      in    NCLIENT x 32   byte address, 16-byte aligned
cl_aw_len       in    NCLIENT x 4    beats minus one
cl_w_valid      in    NCLIENT        write beat
cl_w_ready      out   NCLIENT        write beat taken
cl_w_data       in    NCLIENT x 128  write data
cl_w_strb       in    NCLIENT x 16   byte strobes
cl_w_last       in    NCLIENT        last beat, checked but not used
cl_b_valid      out   NCLIENT        write response for this client
mem_b_err       out   1              burst failed (SLVERR or DECERR), shared
m_axi_aw*       out                  AW channel, ``awready`` in
m_axi_w*        out                  W channel, ``wready`` in
m_axi_b*        in                   B channel, ``bready`` out
m_axi_ar*       out                  AR channel, ``arready`` in
m_axi_r*        in                   R channel with ``ruser[0]`` as poison, ``rready`` out
vote_err        out   1              one pulse for every corrected voted copy
=============== ===== ============== ============================================================

Every AXI request is an INCR burst of 1 to 16 beats of 16 bytes (``size`` 4), with
``cache = 0b0011``, ``prot = 0`` and the client index as ID. The address and length are the
client's own, so the 16-byte alignment and the 4 KB rule are the client's to keep. Every AXI
output comes from a flop, from the majority gate of three voted flops for the AW and AR channels
and the W valid, or from the SECDED decoder of the W slice for the W data, strobes and last flag.

Arbitration
-----------

Every client has a request slice for reads and one for writes, each an ``ij2_mem_slice`` of two
entries that holds the address and length. The slices of one direction and its arbiter form
``ij2_mem_req`` (``u_req`` in ``ij2_mem_rd`` and ``ij2_mem_wr``, with the slices at
``g_request[i].u_request``). ``cl_ar_ready`` and ``cl_aw_ready`` are high while the client's
slice has a free entry, so they come from flops and depend on no input. The arbiters see only the
slices' valid flags and words, so arbitration and the selection of the granted request start from
flops. A slice can take a new request in every cycle in which it passes one on, so one client can
still issue a burst in every cycle.

Each arbiter grants at most one client per cycle. It starts its search just above the client it
granted last and wraps around, so when two clients request in the same cycle, the one that comes
first after the last winner, in index order, is granted, and the other is granted later. A client
that keeps its request up is granted before any other client is granted twice, that is within
``NCLIENT - 1`` grants of others. Reads and writes are arbitrated independently, and one client can
be granted a read and a write in the same cycle.

A grant needs a request in the client's slice, room in the AR or AW slice and a free credit, and
a write grant also needs room in the W order queue. All of these come from flops.

Outstanding bursts
------------------

At most ``MAX_OUTSTANDING`` (16) bursts are outstanding in total, reads and writes together. A
burst takes a credit at its grant and returns it with its last read beat or its write response.
A request that waits in its client's slice holds no credit. While two or more credits are free,
both arbiters can grant. When exactly one is left, it belongs to one direction, and it passes to
the other direction each time it is used, so neither direction can be starved of it. Because credits are taken before a request reaches the AXI port, the AXI
port never carries more than 16 bursts.

Error routing
-------------

=============================== ==========================================================
AXI response                    client sees
=============================== ==========================================================
read beat OKAY or EXOKAY        ``mem_r_err`` low
read beat SLVERR or DECERR      ``mem_r_err`` high on that beat only
read beat with ``ruser[0]``     ``mem_r_err`` high on that beat only
write response OKAY or EXOKAY   ``mem_b_err`` low
write response SLVERR or DECERR ``mem_b_err`` high
=============================== ==========================================================

Each flag goes only with the ``cl_r_valid`` or ``cl_b_valid`` of the client whose ID the response
carries. The data of an errored read beat is whatever the memory returned.

Reset
-----

While ``rst_n`` is low, and in the first cycle after it rises, every client ready is low and
``m_axi_rready`` and ``m_axi_bready`` are low, so no port accepts a transfer. From the second
cycle after reset every port can accept one. The readies are held low by flops of the unit's own
(``ij2_live``) that reset clears and the first clock edge sets, so that the reset net is not used
as data. The request and response state is dropped by reset, which is safe because the memory
shares the reset.

Protection
----------

The credit count, the last-credit direction, the write order queue (entries, pointers and count),
the beat count of the W channel, the client request slices, the AW and AR request slices and the
routing registers of read beats and write responses are held as three copies with a bitwise vote
(``ij2_vote_bit``). Every one of them is written each cycle from its own voted value or from the
AXI inputs, so a flipped copy is outvoted and rewritten in the next cycle, and no vote lacks a
majority. A correction pulses ``vote_err``, which the top level passes to the dispatcher, where it
is counted in ``COR_COUNT[5]``. A flip in the write order queue once sent the beats of one
client's burst under another client's ID, which left a codestream that does not decode, and so did
a flip of an ID bit held in the AW slice.

The request slices (``ij2_mem_slice``) vote both words of the slice with their valid flags, so a
flipped address, length or ID bit is outvoted in the next cycle, before the burst can be taken with
it. The AXI address, length, ID and valid outputs come from the majority of three flops.

The routing registers are the flags that name the client of a returning read beat
(``cl_r_valid``), with the last and error flags of the beat, and the flags that name the client of
a write response (``cl_b_valid``), with its error flag. Without the vote, one flip there would
hand a burst to the wrong client, or to none.

========================== ================ ====================================================
store                      protection       on error
========================== ================ ====================================================
credit count, last-credit  bitwise vote     corrected, ``vote_err``
direction
write order queue          bitwise vote     corrected, ``vote_err``
W beat count               bitwise vote     corrected, ``vote_err``
client request slices      bitwise vote     corrected, ``vote_err``
AW and AR request slices   bitwise vote     corrected, ``vote_err``
W beat slice (data,        SECDED           corrected on the way out, ``vote_err``. A word with
strobes and last flag)                      two flips is written as read
W beat slice valid flags   bitwise vote     corrected, ``vote_err``
W beat stage (valid,       bitwise vote     corrected, ``vote_err``
data, strobes, last flag)
read beat routing (client, bitwise vote     corrected, ``vote_err``
last and error flags)
write response routing     bitwise vote     corrected, ``vote_err``
(client and error flag)
========================== ================ ====================================================

The selected client's beat is first taken into a voted stage, so the wires from the clients end
in flops. The W slice makes its check bits from that stage as the beat enters the slice and
corrects the beat on its way to the port, so a flip of the data, strobes or last flag while the
beat waits is repaired. A beat stays in the slice for one cycle, or longer only under W
backpressure, so two flips in one beat are outside the upset model.

The following state stays unprotected.

=========================== ==============================================================
state                       why it is left single
=========================== ==============================================================
arbiter priority masks      a flip changes only which client is granted next, and the
                            round-robin search is back in order after one grant
read data register          a datapath register that holds a beat for one cycle. Every
(``rd_r_data_q``)           client checks what it reads (SECDED records, codeword CRC), or
                            codes the staging rows again from it, and voting it would put
                            a majority gate on 128 bits of every client's read path
ready-after-reset flops     a flip can only clear the flop, which holds one ready low for
(``ij2_live``)              a cycle, and every handshake waits for it. The response
                            readies are also the handshakes of the routing, so a beat
                            that is not taken is not routed
correction flags            a flip gives one extra or one missed count in
                            ``COR_COUNT[5]``, and changes nothing else
=========================== ==============================================================

Measured results
----------------

The testbench measures beats per cycle on the AXI port with a memory of 120 cycles latency that
is always ready.

================================== ============ =============
traffic                            read beats   write beats
================================== ============ =============
one client reading 16-beat bursts  1.000        0
one client writing 16-beat bursts  0            1.000
all 14 clients, both directions    1.000        1.000
================================== ============ =============

The unit was synthesized alone at the slow corner (``make synth-unit-mem``), with 600 ps input
and output budgets on every port, and laid out alone (``make pnr-unit-mem``).

=================================== ==================== =====================================
figure                              with client slices   before them
=================================== ==================== =====================================
cells after synthesis               39,883               12,143
flops                               7,793                1,453
area after synthesis                5,319.3 um2          1,496 um2
synthesis slack estimate            +86 ps               +9 ps
cells after layout                  58,349               17,893
die                                 36,981.2 um2         10,786 um2
WC setup and hold slack             286.9 ps, 57.4 ps    285.2 ps, 32.2 ps
BC setup and hold slack             695.6 ps, 26.1 ps    670.9 ps, 19.5 ps
routed nets, router DRC violations  61,577, 0            21,121, 0
routed netlist against the RTL      proved equivalent    proved equivalent
=================================== ==================== =====================================

The 28 voted client request slices account for most of the growth. The worst path after
synthesis runs from the write order queue to a client's ``cl_w_ready``, and no path runs from a
client input to a client ready. The right-hand column gives the figures recorded for the unit
before the client slices, whose layout was made on earlier RTL.

Memory models for testbenches
-----------------------------

``dv/common`` holds the models and checkers that other testbenches use.

``ij2_client_mem`` speaks the client interface directly, for a unit testbench that does not want
the AXI path. It stores 128-bit words sparsely, returns read bursts in order after
``READ_LATENCY`` cycles (default 120) with up to ``MAX_READS`` bursts outstanding, returns write
responses ``WRITE_LATENCY`` cycles (default 40) after the last beat, stalls its ready signals at
random (``READY_PCT``) and leaves random gaps between read beats and responses (``GAP_PCT``). It
asserts the client rules: alignment, the 4 KB rule, request payload stable until accepted, W beats
held valid through every burst and ``mem_w_last`` on the right beat.

``ij2_axi_mem`` is the AXI4 slave for the top-level testbench. It takes INCR bursts of 16-byte
beats, accepts W beats before or after their AW, returns data after ``READ_LATENCY`` cycles plus a
random jitter of up to ``JITTER`` cycles, keeps responses of one ID in order and reorders different
IDs, and interleaves read beats of different IDs unless ``INTERLEAVE`` is 0.

Both models offer the same tasks and functions, called through the instance.

=============================================== ============================================
call                                            effect
=============================================== ============================================
``backdoor_write_word(addr, data)``             write a 128-bit word
``backdoor_read_word(addr)``                    read a 128-bit word, 0 if never written
``backdoor_write_byte(addr, value)``            write one byte
``backdoor_read_byte(addr)``                    read one byte
``add_read_error(lo, hi)``                      read beats touching the range fail
``add_write_error(lo, hi)``                     write bursts touching the range fail
``set_error_rate(read_ppm, write_ppm)``         random failures per beat and per burst
``clear_errors()``                              remove every range and rate
``idle()``                                      nothing outstanding
=============================================== ============================================

In ``ij2_axi_mem`` the error calls take a kind as a last argument (``ERR_SLVERR``, ``ERR_DECERR``
or ``ERR_POISON``, the last only for reads) and ``set_error_rate`` also takes a seed. Random rates
can also be given as plusargs (``+ij2_mem_rerr_ppm=``, ``+ij2_mem_werr_ppm=`` for the client model,
``+ij2_axi_rerr_ppm=``, ``+ij2_axi_werr_ppm=`` for the AXI model). A failed write burst leaves the
memory unchanged.

``ij2_axi_chk`` checks an AXI4 port: valid held and payload stable until accepted on all five
channels, ``wlast`` and ``rlast`` on the right beats, no burst across 4 KB, read data and write
responses only for IDs with bursts open, and no valid in reset. ``ij2_vr_chk`` checks one
valid/ready channel and can be bound onto any handshake::

    bind ij2_unit ij2_vr_chk #(.WIDTH(66), .NAME("unit output")) u_out_chk (
        .clk(clk), .rst_n(rst_n), .valid(out_valid), .ready(out_ready), .data(out_data));

Tests
-----

``make test-mem`` runs the tests below and ends with the count of passed and failed runs, and
``make test-mem-vlt`` builds and runs the first two with Verilator. The
checker ``ij2_mem_chk`` is bound into ``ij2_mem`` and compares every AXI request and W beat with
what the clients were granted, the routing of every response, the one-hot grants, the burst shape,
the round-robin bound and the outstanding count. It follows the requests taken at each client port
through the client's slice to the arbiter's grant, whose signals the bind connects.

======================== ==================================================================
run                      contents
======================== ==================================================================
client_mem               self-test of ``ij2_client_mem``: random bursts, strobes, backdoor
                         access and injected errors
mem_seed1                ``tb_mem``: 14 clients with random traffic, strobes, backpressure and
                         read and write errors in ranges owned by five clients, checked against
                         a reference memory per client, reset in mid-traffic, a read and a
                         write waiting at each reset, refused in the first cycle after it and
                         taken in the second, a phase without read interleaving, one flipped
                         copy each in the write order queue, the credit count, the AW and AR
                         slices, a read and a write client slice, and the read and write
                         routing (eight ``vote_err`` pulses, every beat still checked), and
                         the throughput measurements
mem_seed2_random_start   the same from a random start state of ``ij2_mem``, seed 2
mem_seed3_random_start   the same from a random start state of ``ij2_mem``, seed 3
======================== ==================================================================
