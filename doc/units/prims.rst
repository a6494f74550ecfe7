Shared primitives
=================

Every unit builds its storage and protection from the same small set of modules: a single-port RAM
wrapper and its SECDED variant, a SECDED encoder and decoder, two voted registers, a FIFO, a
register slice, a CRC-32 update and a reset synchronizer. You get all of them, together with the
simulation models of the RAM macros, by adding ``-f rtl/ij2_prims.f`` to your unit's file list.

Single-port RAM
---------------

``ij2_ram_sp`` is the only way to place a RAM. It has one port and no write mask, and its contents
are not reset.

========= ===== ========== ==============================================================
port      dir   width      meaning
========= ===== ========== ==============================================================
clk       in    1          clock
en        in    1          access this cycle
we        in    1          write when ``en`` is high, read otherwise
addr      in    ADDR_W     word address
wdata     in    WIDTH      write data
rdata     out   WIDTH      read data, registered
========= ===== ========== ==============================================================

Read data appears the cycle after ``en && !we`` and stays until the next read, so writes and idle
cycles leave it unchanged. A read and a write never happen in the same cycle. You must register
``rdata`` before any logic, because the macro output arrives late in the cycle. An address at or
above ``DEPTH`` reaches no word.

An array of at most 4,096 bits is a behavioral array. A larger one is tiled from the ASAP7
fakeram macros below. The wrapper tries each macro, covers ``WIDTH`` with columns and ``DEPTH``
with rows, and keeps the tiling with the smallest total footprint, each macro counted with its
2 um placement halo. Rows are selected by the upper address bits, and only the addressed row is
enabled. Unused bits of the last column are written as zero.

================= ===== ====== ==================
macro             words bits   footprint (um2)
================= ===== ====== ==================
fakeram7_2048x39  2048  39     4151
fakeram7_256x256  256   256    3278
fakeram7_256x34   256   34     595
fakeram7_256x32   256   32     569
fakeram7_128x64   128   64     530
fakeram7_64x28    64    28     186
fakeram7_64x25    64    25     171
fakeram7_64x21    64    21     145
================= ===== ====== ==================

For example, 2,048 words of 26 bits take one 2048x39 macro, 1,024 words of 72 bits take twelve
256x32 macros in four rows and three columns, and 20 words of 300 bits take eleven 64x28 macros
side by side. The macros have no simulation models in the PDK, so ``rtl/macros/`` holds one
behavioral model per macro with the pin names of its Liberty file. Synthesis must take these
modules from the macro libraries and never from the models, and the layout configuration must list
the LEF of every macro that a unit's sizes select.

SECDED RAM
----------

``ij2_ram_secded`` wraps ``ij2_ram_sp`` with the SECDED encoder on the write side and the decoder
on the read side. It has ``DATA_W``, ``DEPTH`` and ``ADDR_W`` as parameters.

========= ===== ========== ==============================================================
port      dir   width      meaning
========= ===== ========== ==============================================================
clk       in    1          clock
rst_n     in    1          asynchronous reset, active low
en        in    1          access this cycle
we        in    1          write when ``en`` is high, read otherwise
addr      in    ADDR_W     word address
wdata     in    DATA_W     write data
rd_valid  out   1          pulse, two cycles after a read
rdata     out   DATA_W     corrected read data, valid with ``rd_valid``
err_cor   out   1          pulse with ``rd_valid``, a single-bit error was corrected
err_unc   out   1          pulse with ``rd_valid``, the word has an uncorrectable error
========= ===== ========== ==============================================================

The first cycle is the RAM access and the second the registered decode, so the read latency is
two cycles and one read can be started every cycle. The stored word is not repaired. If you need
the corrected value in the array, write ``rdata`` back yourself. ``rdata`` of a word with
``err_unc`` is undefined.

SECDED code
-----------

``ij2_secded_enc`` and ``ij2_secded_dec`` implement a Hsiao code. Every data bit has a distinct
column of odd weight, three or more, so any single-bit error gives an odd syndrome that names the
bit and any double-bit error gives a nonzero even syndrome. Columns are taken in order of weight,
weight 3 first, and within a weight in ascending value. Both modules are combinational, and the
decoder must have a register stage of its own after a RAM read.

=========== ===== ============= ==============================================================
port        dir   width         meaning
=========== ===== ============= ==============================================================
data        in    DATA_W        encoder input
code        out   DATA_W + r    encoder output, ``{check, data}``
code        in    DATA_W + r    decoder input, same layout
data        out   DATA_W        decoder output, corrected
err_cor     out   1             decoder, a single-bit error in data or check bits was corrected
err_unc     out   1             decoder, an error that cannot be corrected
=========== ===== ============= ==============================================================

The check-bit count ``r`` is the smallest value with ``2^(r-1) >= DATA_W + r``. In Verilog-2005
you can compute it as a constant for any ``DATA_W`` of 3 or more::

    localparam CHK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1;

======== ========== ===========
DATA_W   check bits code width
======== ========== ===========
4        4          8
8        5          13
16       6          22
26       6          32
32       7          39
64       8          72
128      9          137
======== ========== ===========

Voted registers
---------------

Both voted registers hold three copies, ``copy_a_q``, ``copy_b_q`` and ``copy_c_q``, and take
``WIDTH`` and ``RESET_VALUE`` as parameters. Every copy resets to ``RESET_VALUE``.

``ij2_vote_bit`` is for registers inside single-cycle loops, such as the MQ interval and code
registers and state machine state. Each copy is reloaded every cycle from ``d``, which you compute
from the voted ``q``. ``q`` is the bitwise majority. ``err`` is a registered flag that is high for
one cycle after any copy disagreed, by which time the disagreeing copy has already been reloaded.

========= ===== ========== ==============================================================
port      dir   width      meaning
========= ===== ========== ==============================================================
clk       in    1          clock
rst_n     in    1          asynchronous reset, active low
d         in    WIDTH      next value, loaded into every copy each cycle
q         out   WIDTH      bitwise majority of the copies
err       out   1          one cycle after any disagreement
========= ===== ========== ==============================================================

``ij2_vote_word`` is for configuration, tables and counters outside single-cycle loops. The copies
are written together when ``we`` is high. ``q`` is the word held by at least two copies. When the
register is not written and exactly one copy differs, all three are rewritten from the majority at
the next edge. ``err_cor`` is a one-cycle pulse in the cycle after a single disagreeing copy was
seen, whether it was scrubbed or overwritten by a write. ``err_unc`` is high from the cycle after
no two copies agree until the cycle after they agree again, and ``q`` then shows ``copy_a_q``.

========= ===== ========== ==============================================================
port      dir   width      meaning
========= ===== ========== ==============================================================
clk       in    1          clock
rst_n     in    1          asynchronous reset, active low
we        in    1          write every copy
d         in    WIDTH      write data
q         out   WIDTH      majority word
err_cor   out   1          pulse, one copy disagreed and was repaired
err_unc   out   1          level, no two copies agree
========= ===== ========== ==============================================================

Synthesis merges flops that always hold the same value, which would turn a voter into a wire. The
copies carry a ``keep`` attribute, and the constraints in ``syn/`` must also mark every
``copy_a_q``, ``copy_b_q`` and ``copy_c_q`` as don't-touch.

FIFO
----

``ij2_fifo`` is a synchronous FIFO of ``DEPTH`` words of ``WIDTH`` bits. ``DEPTH`` must be a power
of two of at least 2. It is built from flops, so keep ``DEPTH * WIDTH`` small. Every word is
stored with SECDED check bits, and the write pointer, read pointer and count are held in one
``ij2_vote_bit`` (``u_state``), because they step every cycle.

========== ===== ================ ========================================================
port       dir   width            meaning
========== ===== ================ ========================================================
clk        in    1                clock
rst_n      in    1                asynchronous reset, active low
in_valid   in    1                write request
in_ready   out   1                room for a word, low in reset and in the cycle after it
in_data    in    WIDTH            word to write
out_valid  out   1                a word is available
out_ready  in    1                the word is taken
out_data   out   WIDTH            oldest word, corrected
count      out   $clog2(DEPTH)+1  words held
err_cor    out   1                pulse, a corrected word was taken or a pointer copy disagreed
err_unc    out   1                pulse, a word with an uncorrectable error was taken
========== ===== ================ ========================================================

A word written in one cycle can be read from the next, and ``out_data`` is driven from the store
through a read multiplexer and the SECDED decoder, with no path from ``in_data``. ``in_ready``
depends only on ``count`` and on the queue's live flop (``u_live``, an ``ij2_live``), so a full
FIFO does not take a word in the same cycle that one leaves. A FIFO of depth 2 or more moves one
word per cycle.

The reset net never reaches ``in_ready``. The live flop is cleared by the reset and sets on the
first clock edge after reset ends, and ``in_ready`` rises with it. The first word can therefore be
written in the second cycle after reset. A testbench should wait for ``in_ready`` rather than count
cycles from the end of reset.

The data bits are kept in ``store_q`` and the check bits in ``check_q``, so a queue whose data fills
the flop array limit of synthesis still builds. A word narrower than 4 bits is coded as 4 bits with
zero padding, and the padding is not stored. The oldest word is decoded in every cycle, but
``err_cor`` and ``err_unc`` are raised once per word, in the cycle after it is taken. The stored word
is not repaired, because it leaves the queue when it is taken. ``out_data`` of a word with
``err_unc`` is the word as read. A flip of one pointer or count copy is outvoted at the next edge
and raises ``err_cor`` one cycle later.

Every unit counts ``err_cor`` of its queues in the ``COR_COUNT`` source of its own memories
(``doc/interface.rst``), together with the flips of the queue pointers. The recovery table of
``doc/units.rst`` gives the action for ``err_unc``.

Registered head
~~~~~~~~~~~~~~~

Set ``HEAD_REG`` to 1 (the default is 0) where your unit would otherwise register the head of a
queue after its decoder. Such a register lies outside any code, so an upset there is silent. With
the option, the FIFO keeps its oldest word in a head register (``g_head.head_code_q``) in front of
the array and decodes ``out_data`` from that register. The register holds the code word as
stored, data and check bits, so a flip in it is corrected or flagged when the word is taken, like
a flip in the array.

The head register loads from the array whenever it is empty or its word is taken. A word that
arrives while the array is empty and the register is empty or being emptied goes straight into
the register through the encoder. The queue therefore holds ``DEPTH + 1`` words, and ``count``
includes the head word. ``in_ready`` still depends only on the array's own count and the live
flop. A word written in one cycle can be read from the next, the queue moves one word per cycle,
and ``out_data`` has the decoder's delay after the clock, as in a queue without the option. The
head valid flag is voted together with the pointers and the count. Note that a word flipped once
in the array and once more in the head register is uncorrectable.

Corrected head copy
~~~~~~~~~~~~~~~~~~~

Set ``HEAD_COPY`` to 1 as well (the default is 0) where the logic behind the queue leaves no time
for the decoder. The head then keeps its data twice: the code word in ``head_code_q`` and a
corrected copy in ``g_head.g_copy.head_copy_q``, which loads in the same cycle. A word taken from
the array is corrected on its way into the copy by a second decoder, and a word that goes straight
to the head is copied as written. ``out_data`` comes from the copy, so it is valid shortly after
the clock edge. The option changes neither the capacity nor the timing of the handshakes.

The head's own decoder keeps checking the code word, and it reports and counts a flip in the code
word or in the array exactly as without the option. The copy is compared with the corrected code
word, and a copy that differs when its word is taken raises ``err_unc``, because the consumer may
already have acted on the wrong value. A flip in the copy is therefore detected but not corrected,
and the unit must treat it like any uncorrectable word.

Syndrome select
~~~~~~~~~~~~~~~

The queue passes the array's word through unless a correction was made, so that a word with
unknown bits keeps its known bits in simulation. The choice waits for the syndrome to be matched
against every column and for the OR of the matches, and that select then fans out to every data
bit. Set ``SYNDROME_SELECT`` to 1 (the default is 0) where the logic behind the queue is short of
time. The corrected word is then chosen whenever the syndrome is not zero. A zero syndrome
corrects no bit, so both choices give the same word, and the same known bits of a word with
unknown bits. ``err_cor`` and ``err_unc`` do not change.

Input stage
~~~~~~~~~~~

Set ``IN_STAGE`` to 1 (the default is 0) where the logic in front of a queue leaves no time for the
SECDED encoder in the cycle that writes the entry. The word is then registered in an input stage
(``g_stage.u_stage``), and it is coded and written into the array, or into an empty head register,
from that stage in the next cycle. ``in_ready`` comes from the voted count and stage flag only. It
keeps a place for the word in the stage, which therefore always moves on at the next edge.

The stage adds no capacity. The queue holds ``DEPTH`` words with the stage included, and ``count``
includes the word in the stage. A word can be read two cycles after it was written, one cycle later
than without the option, and the queue still moves one word per cycle.

In the cycle in which a word waits in the stage it has no check bits. The stage is therefore an
``ij2_vote_bit`` of the word and its valid flag, so the word is held in three copies. A flip of one
copy is outvoted before the encoder sees it and raises ``err_cor`` one cycle later, as for the
pointers. A flip of the same bit in two copies would be coded into the word and pass unseen.

Dropping uncorrectable words
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Set ``DROP_UNC`` to 1 (the default is 0) in a queue whose consumer cannot act on a damaged word.
The queue then drops an uncorrectable word instead of passing it on as read, and raises
``err_unc`` once for it. The option applies to a queue without ``HEAD_REG``.

A new head is offered only after one cycle in which the decoder found it correctable, and the
result of that check is kept in a voted head flag (``head_ok``, the top bit of ``u_state``).
``out_valid`` therefore still comes from flops. A head that fails the check is dropped in that
cycle. Every new head needs that cycle of checking, so the queue moves one word every two cycles.
This suits a queue of rare words such as events. A word written into an empty queue can be read two
cycles after it was written, one cycle later than without the option. Once a head has been offered
it stays offered, as the handshake requires, and a word damaged after its check leaves as read.

Voted FIFO
----------

``ij2_fifo_vote`` has the ports of ``ij2_fifo`` without ``err_unc``, and the same timing, the
first cycle after reset included. It keeps
every word, both pointers and the count in one ``ij2_vote_bit`` (``u_state``), so flips confined to
one copy are outvoted at the next edge and raise ``err_cor`` one cycle later. Use it for a small
queue whose damaged word could lose, duplicate or misroute a burst, a row or a job, where SECDED
would only detect the damage. It holds three copies of every bit, so keep ``DEPTH * WIDTH`` to a
few thousand bits. A cleared queue reads as zero words.

Register slice
--------------

``ij2_reg_slice`` holds one word in a main register and one in a skid register. ``out_valid``
comes from the voted valid flag and ``in_ready`` only from the voted skid flag, so the slice breaks
every combinational path in both directions. It adds one cycle of latency and moves one word per
cycle. Its ports are those of the FIFO without ``count``. Like the FIFO, it holds ``in_ready`` low
from its own live flop in reset and in the first cycle after it.

Each word is coded with SECDED check bits as it enters the slice and corrected by a decoder
between the main register and ``out_data``, so ``out_data`` has the decoder's delay after the
clock. ``err_cor`` pulses in the cycle after a corrected word is taken or a valid flag copy
disagreed, and ``err_unc`` in the cycle after a word with an uncorrectable error is taken. Such a
word leaves as read.

CRC-32
------

``ij2_crc32`` advances a CRC-32 state over the lowest ``count`` bytes of ``data``, lane 0 first,
with the reflected polynomial 0xEDB88320 of IEEE 802.3. Start from 0xFFFFFFFF. The CRC of a string
is the inverted final state, which equals Python's ``zlib.crc32`` (0xCBF43926 for ``123456789``).

========= ===== ==================== ====================================================
port      dir   width                meaning
========= ===== ==================== ====================================================
crc_in    in    32                   state before the update
data      in    8 * BYTES            bytes, lane 0 in bits 7:0
count     in    $clog2(BYTES + 1)    bytes to take, 0 to BYTES
crc_out   out   32                   state after the update
========= ===== ==================== ====================================================

The module is combinational. Eight bytes make a deep XOR network, so register ``crc_out`` and feed
it back from the register.

Reset synchronizer
------------------

``ij2_rst_sync`` asserts ``rst_n_out`` as soon as ``rst_n_in`` falls and releases it on the second
clock edge after ``rst_n_in`` rises. It holds three chains of two flops (``copy_a_q`` to
``copy_c_q``, bit 0 the first stage), each cleared by ``rst_n_in``, and ``rst_n_out`` is the
majority of their second stages. A flip of any one flop therefore never reaches ``rst_n_out``. The
chains can release one edge apart when ``rst_n_in`` rises close to an edge, so a disagreement is
not an upset and is not counted.

========== ===== ====== ========================================
port       dir   width  meaning
========== ===== ====== ========================================
clk        in    1      clock
rst_n_in   in    1      asynchronous reset, active low
rst_n_out  out   1      reset for the logic, released synchronously
========== ===== ====== ========================================

Upset injection
---------------

The upset injector of the testbench flips bits through hierarchical references, so the storage of
every primitive has a fixed name.

============================== ================================================================
primitive                      storage
============================== ================================================================
ij2_ram_sp, array              ``<ram>.g_array.mem_q[word]``
ij2_ram_sp, macros             ``<ram>.g_macro.g_row[r].g_col[c].g_kind.u_macro.mem_q[word]``
ij2_ram_secded                 ``<ram>.u_ram`` followed by one of the two names above
ij2_vote_bit, ij2_vote_word    ``<reg>.copy_a_q``, ``<reg>.copy_b_q``, ``<reg>.copy_c_q``
ij2_fifo                       ``<fifo>.store_q[slot]`` and ``<fifo>.check_q[slot]``, pointers
                               in ``<fifo>.u_state``
ij2_fifo with ``HEAD_REG``     also ``<fifo>.g_head.head_code_q`` as ``{check, data}``, and the
                               head valid flag as the top bit of ``<fifo>.u_state``
ij2_fifo with ``HEAD_COPY``    also ``<fifo>.g_head.g_copy.head_copy_q``, data bits only
ij2_fifo with ``IN_STAGE``     also ``<fifo>.g_stage.u_stage``, valid flag above the word
ij2_fifo with ``DROP_UNC``     the head flag as the top bit of ``<fifo>.u_state``
ij2_fifo_vote                  ``<fifo>.u_state``, words first and entry 0 lowest
ij2_reg_slice                  ``<slice>.main_code_q`` and ``<slice>.skid_code_q``, valid flags
                               in ``<slice>.u_flags``
ij2_port_slice                 valid flags in ``<slice>.u_flags``, ``in_ready`` and ``out_valid``
                               as bits 1 and 0 of ``<slice>.u_port``
ij2_rst_sync                   ``<sync>.copy_a_q``, ``<sync>.copy_b_q``, ``<sync>.copy_c_q``
============================== ================================================================

Each macro instance has its own array, so every stored bit can be reached. In a macro tiling,
word ``w`` of the wrapper lives in row ``r = w / D`` at macro word ``w mod D``, where ``D`` is the
macro depth, and bit ``b`` lives in column ``c = b / W`` at macro bit ``b mod W``, where ``W`` is
the macro width. In a SECDED RAM the stored word is ``{check, data}``.

Live flop and event queue
-------------------------

``ij2_live`` is a flop that the reset clears and that rises on the first clock edge after it.
Units hold their readies and valids low with it, so the reset net reaches only asynchronous pins.
No logic may use the reset net as data. The FIFOs and the register slice each contain one.

``ij2_event_queue`` is the four-entry event queue of tier-2 and the codestream unit. It is an
``ij2_fifo`` of event words with ``DROP_UNC`` set, together with ``ev_lost_q``, a 16-bit count of
the entries that were lost. An entry is lost when it meets a full queue or when it is
uncorrectable and dropped by the queue. The count stops at its largest value. The queue tells a
dropped entry from one taken as read by whether it offered a word in the cycle before
``queue_unc``.

Tests
-----

``make test-prims`` runs the primitive tests in the simulator and ends with the count of passed
and failed testbenches. ``make test-prims-vlt`` builds and runs the same testbenches with
Verilator, where coverage is measured. ``make lint-ij2_prims`` runs both linters with each of a
few primitives as the top, which between them contain every module of ``rtl/ij2_prims.f``.

=================== ===========================================================================
testbench           checks
=================== ===========================================================================
tb_fifo             FIFOs of depth 2, 4, 16 and 32, a 2-bit FIFO, two FIFOs with a head register
                    (depth 2, and depth 8 with 3-bit words), one with an input stage (depth 4),
                    one with both (depth 2, 3-bit words), one that drops uncorrectable words
                    (depth 4, every double-flipped word dropped and no other) and the register
                    slice under random
                    valid and ready against a scoreboard, full-rate streaming, every lane filled
                    to its capacity and drained, every ``in_ready`` low in reset and up to the
                    first edge after it and high from that edge, at power-on and after a reset in
                    mid-traffic, single and double flips in held words (head registers, arrays
                    and one copy of an input stage all hit) and flips of pointer copies with every
                    ``err_cor`` and ``err_unc`` pulse counted, single flips in the slice's held word
                    and its valid flag copies with every correction counted, run again from a
                    random start state
tb_secded           widths 4, 8, 16, 26, 39, 64 and 128 over random and constant words: every
                    single-bit error corrected and flagged, every double-bit error flagged as
                    uncorrectable, code width against an independent count
tb_vote             reset values, a flip of every bit of every copy out-voted, ``err`` and
                    ``err_cor`` pulses, scrub repair, ``err_unc`` held without a majority
tb_port_slice       ``ij2_port_slice`` with one copy of ``in_ready`` flipped for a cycle while both
                    words are held and a third waits, and one copy of ``out_valid`` flipped while
                    the slice is empty and the sink ready, for each copy, then 2,000 words of
                    random traffic with a port copy flipped on one cycle in seven. Every word
                    must leave once and in order, and every flip must be counted on ``err_cor``
tb_rst_sync         assertion without a clock edge and release on the second edge, then a flip of
                    every stage of every chain and 100 random single flips, none of which may
                    drop ``rst_n_out``
tb_crc32            the check value of ``123456789`` and 2,000 random updates of 8 and 16 bytes
                    against a byte-table reference
tb_ram              random traffic on one array and four macro tilings against a reference,
                    read data held across writes, the tiling each size selects, and upsets
                    injected into the SECDED RAM in array and macro form
=================== ===========================================================================
