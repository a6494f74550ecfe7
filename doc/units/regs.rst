Host registers and frame banks
==============================

``ij2_regs`` is the AXI4-Lite slave through which you configure Iisalmi-J2K. It holds the
register map of ``doc/interface.rst``, fills the two frame banks at the start of each frame,
decides which bank every band's frame uses, collects the events of all units in the event log,
counts corrected errors and drives ``irq``. Every value that other units read from it
(``cfg_frame``, ``cfg_glb``) is the majority of three copies.

The unit is made of five modules:

================= ===================================================================
module            contents
================= ===================================================================
ij2_regs          AXI4-Lite channels, write decode, read multiplexer, interrupt status,
                  corrected-error counters, frame counter
ij2_regs_cfg      configuration store: shadow set, global registers, both frame banks,
                  scrubber, packing of ``cfg_frame`` and ``cfg_glb``
ij2_regs_frame    frame numbering, bank ownership, SOF grants, commit request
ij2_regs_log      event source selection and the 32-entry SECDED log
ij2_regs_vote     one word of the configuration store, three copies up to its highest
                  defined bit
================= ===================================================================

Host access
-----------

AW and W are accepted independently, each into its own holding register, and the write is
carried out in the first cycle in which both are held and no write response is waiting. The
response follows one cycle later. A read address is held for one cycle while the read multiplexer
settles, and the data is returned from a register in the next cycle. One write and one read can
be outstanding at a time, so ``awready`` and ``wready`` stay low while their holding register is
full, and ``arready`` stays low from an accepted read until its data has been taken.

``awready``, ``wready`` and ``arready`` are each the AND of a register and a flop (``ij2_live``)
that the reset clears and the first edge after reset sets. No access is taken in reset or in the
first cycle after it, and all three are high from the second cycle after reset. ``awprot`` and
``arprot`` are ignored. Responses are OKAY except for the refused shadow writes below, which get
SLVERR. Values outside the ranges of ``doc/interface.rst`` are stored as written, and you must not
program them.

Frames and banks
----------------

Every SOF that ``ij2_pix`` takes raises ``pix_sof_req`` for that band until it sees
``regs_sof_grant``. One request is served per cycle, lowest band first, and a request is ignored
in the cycle of its grant and in the cycle in which the same band is aborted. A request that would
be held for a busy bank is served only when no other request can be granted, so a held band never
keeps a lagging band from joining the frame that the busy bank waits for. The grant is
registered, so it comes at the earliest one cycle after the request, and a bank that is filled by
the SOF already holds the new settings when the grant is seen.

For every band the unit keeps how far the band lags behind the newest frame. A band that has
joined the newest frame asks for a new frame with its next SOF. A band that is one frame behind
joins the newest frame, and a band that is two frames behind joins the frame before it. A band that
is further behind, or that has been aborted, opens a new frame, except that an aborted band whose
SOF comes while the newest frame's bank is still held, and which has not been in that frame,
joins it. This keeps a band that is restarted after an abort in step with the others.

A new frame takes the bank that the newest frame does not use. If that bank is still held, the
SOF gets no grant and ``IRQ_STATUS.SOF_HELD`` is set, and the request is retried every cycle. A
free bank is filled from the shadow set when a commit request is pending or is written in the same
cycle, and otherwise from the other bank. The frame then waits for the EOC of every band that is
enabled in the new bank and not aborted.

``cs_eoc_valid`` clears the band from the bank's waiting set. A bank whose waiting set is empty is
released in the next cycle, ``FRAME_COUNT`` is incremented and ``IRQ_STATUS.FRAME_DONE`` is set.
This also holds for a frame whose band mask is empty. ``CTRL.ABORT`` removes the band from every
bank it has not joined, and the band is not waited for in frames opened before its next SOF. A
bank the band has joined still waits for the band's EOC, because ``ij2_pix`` finishes that frame
with mid-scale lines.

Commit request
~~~~~~~~~~~~~~

Writing 1 to ``CTRL.COMMIT`` sets the request, and the next frame that opens takes it and clears
it. While it is pending, every write to 0x100 to 0x18C gets SLVERR and changes nothing. Writing 1
to ``CTRL.WITHDRAW`` clears it. When COMMIT and WITHDRAW are written together, WITHDRAW wins. A
WITHDRAW in the same cycle as a SOF that takes the request has no effect, because the SOF has
already copied the shadow set.

Voted state
-----------

The configuration store holds 124 words, each as three copies in ``ij2_regs_vote``. The
outputs are the bitwise majority of the copies, so a single upset never reaches ``cfg_frame`` or
``cfg_glb``. The scrubber visits one word every ``SCRUB`` cycles (0 counts as 1), in the order of
the word numbers below, so a full round takes ``124 * SCRUB`` cycles. At a visit, a single copy
that differs is rewritten and ``COR_COUNT[5]`` counts it. A word with no two equal copies is
rewritten from the bitwise majority, ``IRQ_STATUS.VOTE_UNC`` is set and a VOTE_UNC event is
logged with the word number in the detail field. A host write or a bank fill in the same cycle as
a visit wins, and the visit of that word is skipped.

The frame and bank state, the log pointers, ``FRAME_COUNT``, ``IRQ_STATUS`` and the
corrected-error counters are ``ij2_vote_word`` registers, which rewrite a disagreeing copy in the
cycle after the upset. Their corrections are counted in ``COR_COUNT[5]`` as well, and a word of
them with no majority logs VOTE_UNC once, when it first fails. The AXI4-Lite handshake flags, the
``irq`` output and the abort and fence-clear pulses are ``ij2_vote_bit`` registers.

``ij2_vote_word`` cannot be used for the configuration store, because it rewrites a copy at once
and has no scrub enable, so ``SCRUB`` would have no effect.

Protection
~~~~~~~~~~

================================================ ================ ==============================
store                                            protection       on uncorrectable error
================================================ ================ ==============================
configuration store and frame banks (124 words)  voted, scrubbed  VOTE_UNC, word rewritten from
                                                 every ``SCRUB``  the bitwise majority
frame and bank state                             word vote        VOTE_UNC, copy A is used
log pointers, FRAME_COUNT, IRQ_STATUS,           word vote        VOTE_UNC, copy A is used
COR_COUNT[0] to COR_COUNT[5]
event log (32 x 64)                              SECDED           entry shown as decoded
AXI4-Lite handshake flags, ``irq``, abort and    bitwise vote     none
fence-clear pulses
AXI4-Lite address, data and read-data registers  none             one access changes
``cor_pulse`` sums, VOTE_UNC event register      none             one count or event changes
================================================ ================ ==============================

The frame and bank state changes from its own value every cycle, which would suit a bitwise
voter, but it is a word voter so that a state with no majority is detected and logged as
VOTE_UNC. The registers left without protection hold one access or one cycle's pulses.

================= ================================================================
word number       contents
================= ================================================================
0 to 35           shadow set, in register order from IMG_SIZE
36 to 71          frame bank 0, same order
72 to 107         frame bank 1, same order
108               CTRL.ENABLE
109               IRQ_ENABLE
110 to 123        STAGE_BASE to SCRUB, in register order
127               scrub timer
128               frame and bank state
129               log pointers, count and loss counter
130               FRAME_COUNT
131               IRQ_STATUS
132 to 137        COR_COUNT[0] to COR_COUNT[5]
================= ================================================================

Event log and counters
----------------------

One event is taken per cycle. The unit's own VOTE_UNC event goes first, then the sources in
order of their index, lowest first. ``ev_ready`` is high for exactly the source that is taken, and
it depends on ``ev_valid`` in the same cycle, so a source must not make ``ev_valid`` depend on
``ev_ready``. When the log holds 32 entries, the event is still taken but dropped, the loss counter
in ``LOG_STATUS`` is incremented (it saturates at 65,535) and ``IRQ_STATUS.LOG_OVF`` is set.

Entries are stored with SECDED check bits. The oldest entry is read and decoded continuously, so
``LOG_DATA_LO`` and ``LOG_DATA_HI`` always show the corrected word, two cycles after the log
changes. A corrected entry is counted in ``COR_COUNT[4]`` when it is popped. An entry with a
double error is shown as decoded. ``IRQ_STATUS.EVENT`` is set in every cycle in which the log is
not empty, so clearing it only has a lasting effect once the log has been emptied. A pop of an
empty log does nothing.

``cor_pulse`` is summed per counter over all sources in one cycle and added to the counter one
cycle later, so ``COR_COUNT[c]`` grows by the number of pulses, not by one per cycle. A host
write to a counter in the same cycle as an addition wins, and the pulses of that cycle are lost.

``STATUS.idle`` reads 1 when no bank is held and no band waits for a grant.

Ports
-----

The unit's ports are those of the ``u_regs`` instance in ``rtl/ij2_top.v``.

================== ====== ============== =======================================================
port               dir    width          meaning
================== ====== ============== =======================================================
s_axil_*           in/out                AXI4-Lite slave, 12-bit address, 32-bit data
irq                out    1              ``|(IRQ_STATUS & IRQ_ENABLE)``, registered
cfg_frame          out    2 x 945        frame banks, ``IJ2_CFG_*`` fields
cfg_glb            out    336            global settings, ``IJ2_GLB_*`` fields
pix_sof_req        in     4              SOF waiting for a grant, per band
regs_sof_grant     out    4              grant pulse
regs_sof_bank      out    4              bank of the grant
regs_abort         out    4              pulse from ``CTRL.ABORT``
regs_fence_clear   out    1              pulse from ``CTRL.FENCE_CLEAR``
disp_fenced        in     8              fenced engines, shown in STATUS and FENCE
cs_eoc_valid       in     1              EOC of a band has left
cs_eoc_band        in     2              its band
cs_eoc_bank        in     1              its bank
ev_valid           in     15             event offered, one bit per source
ev_ready           out    15             event taken
ev_data            in     15 x 64        events, ``IJ2_EV_*`` fields
cor_pulse          in     15 x 6         corrected-error pulses, source ``s`` counter ``c`` at
                                         bit ``6*s+c``
================== ====== ============== =======================================================

A rectangle of ``ROI_RECT[j]`` is packed into ``cfg_frame`` as x0, y0, x1 and y1, 15 bits each,
from the least significant end of its 60-bit field.

Verification
------------

``make test-regs`` runs ``dv/regs/tb_regs.sv`` twice, with seed 1 and with seed 2 from a random
start state, and then ``dv/regs/tb_frames.sv``, which connects the unit to ``ij2_pix`` and the
memory model as the top level does. The checker ``dv/regs/ij2_regs_chk.sv`` is bound to the unit and to its log. It
asserts that nothing is accepted or offered in reset, that responses are held until taken, that
there is never more than one read outstanding, that grants answer requests and last one cycle, that
events are taken one at a time and lowest first, and that the log count stays within 0 to 32 and
moves by at most one per cycle.

================================================ =============================================
test                                             checks
================================================ =============================================
reset values and access types                    every register's reset value, RO, RW, W1C,
                                                 W1P and undefined offsets, partial strobes
commit sequence                                  SOF between shadow writes, SLVERR while
                                                 pending, WITHDRAW, commit meeting a SOF
skewed SOFs                                      two bands of one frame share a bank across a
                                                 commit written between their SOFs
held SOF beside a lagging band                   band 0 held for frame 2 while band 1, two
                                                 frames behind, joins frame 0 and releases it
third bank                                       a SOF held while both banks are busy, granted
                                                 after the release
abort                                            a silent band stops holding banks, rejoins
                                                 with its next SOF
scrub                                            flipped copies of a store word and of a
                                                 control word corrected and counted, pacing of
                                                 16 cycles per word, VOTE_UNC on three copies
event log                                        same-cycle order, overflow and loss count, a
                                                 corrected log entry
counters                                         sums of random pulses, saturation
first cycle after reset                          AW, W and AR held for one cycle, then taken
reset in mid-traffic                             six resets during random host, event and
                                                 frame traffic, then every reset value
with ``ij2_pix``: three skewed frames            every band of a frame staged in bank
                                                 ``f mod 2``, frame 2 held until frame 0's EOCs
with ``ij2_pix``: commit, then a silent band     a shorter frame taken by every band, the
                                                 silent band aborted, padded and logged, and
                                                 the next frame completed without it
================================================ =============================================

Both runs pass with no failed check. The testbench also builds and passes in Verilator.

Synthesis of the unit alone at the slow corner with the block's constraints gives 95,400 cells, of
which 13,400 are flops, and meets the 2,222 ps clock with 23 ps to spare by the layout estimate.
Most of the flops are the three copies of the configuration store and the frame banks.
