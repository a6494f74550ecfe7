Pixel input
===========

``ij2_pix`` takes the four sensor streams, checks their line and frame structure, applies the DC
level shift and writes each band's lines, packed eight samples to a 128-bit beat, into the band's
staging buffers in external memory. When every write of a tile row has been acknowledged, it tells
the DWT with a ``pix_row`` message. Each band runs in its own lane (``ij2_pix_lane``) at one sample
per cycle, and the four lanes share one memory write port (``ij2_pix_wr``), whose bursts are
chosen and addressed by ``ij2_pix_issue``.

Lane operation
--------------

A lane takes samples while it is outside a frame and drops them. A sample with ``tuser`` is kept
in a holding register, ``pix_sof_req`` is raised and ``tready`` falls until ``regs_sof_grant``
arrives. The lane then reads width, height, tile size and band mask from the granted bank of
``cfg_frame``. If the band is enabled, the held sample becomes the first sample of the frame.
Otherwise every sample up to the next SOF is taken and dropped, so the sensor never stalls.

Inside a frame each sample has its 12 least significant bits taken as unsigned, 2,048 subtracted
and the result sign-extended to 16 bits. Sample ``x`` of a line goes to bits ``16*(x mod 8)+15 :
16*(x mod 8)`` of beat ``x/8``. The last beat of a line is completed with zeros, and line ``r`` of a
tile row starts at beat ``r * ceil(width/8)`` of its staging buffer, as ``doc/interface.rst``
lays out.

The lane writes the tile rows of a band into its staging buffers in turn (0, 1, 2, 0, ...). A
buffer stays claimed until ``dwt_strel`` names it. The buffer of the next row is claimed, and the
row announced to the write port, as soon as the current row has started, so a row boundary costs
no cycle while a buffer is free. A lane that reaches the end of a row before its next buffer is
free holds ``tready`` low. The first row of a frame is claimed in the two cycles after the grant.

Padding writes whole beats of mid-scale samples (0 after the level shift), eight samples per cycle,
and ``tready`` is low while it runs.

Line and frame checks
~~~~~~~~~~~~~~~~~~~~~

================================ ===========================================================
case                             what the lane does
================================ ===========================================================
``tlast`` before column          the rest of the line is padded, LINE_SHORT with the line
``width - 1``
no ``tlast`` on column           the line ends there, later samples are dropped up to and
``width - 1``                    including the next ``tlast`` or up to a SOF, LINE_LONG with
                                 the line. This also holds for the last line of a frame, and
                                 those samples log no NO_SOF.
SOF inside a frame               the SOF sample is held, the current line and every later line
                                 of the frame are padded, SOF_EARLY with the line reached, and
                                 the held SOF then opens the next frame
samples outside a frame          dropped, NO_SOF (detail 0) once between the end of a frame
                                 (or reset) and the next SOF
``regs_abort`` inside a frame    the frame is finished with padding, BAND_ABORT with the line
                                 the padding starts from
================================ ===========================================================

A sample taken in the cycle of an abort is still written, and an abort that arrives before the
frame's first sample has been written keeps that sample. An abort outside a frame, or while the
frame is already being padded, does nothing. Samples are dropped silently while ``CTRL.ENABLE`` is
0 and no frame is open, and a SOF is then dropped as well. A frame that is already open when
ENABLE is cleared is completed.

Events carry the band, the frame's bank, engine 0xF, and zero tile, resolution, subband and block
fields. Each lane has a one-entry event register. A BAND_ABORT waits in the lane until that
register is free. Any other event that finds it full is counted in the lane's internal loss
counter and dropped, which needs two events less than a line apart, so only lines of a few
samples can lose an event.

Staging writes
--------------

Every lane pushes its beats into a 32-beat queue together with the line group of the beat and a
row-end flag. For each band the write port walks the tile row's addresses from the buffer base
``STAGE_BASE + (3*band + buffer) << STAGE_LOG2``. A burst is as long as the row's remaining beats,
the distance to the next 4 KB boundary and 16 beats allow, and it is only requested when all its
beats are in the queue. The bands are served round robin. The W beats of a burst are presented
after its AW handshake, back to back through a register slice, with all byte strobes set. At most 16 bursts are
outstanding.

Write responses arrive in order. A response with ``mem_b_err`` marks every line group that the
burst touched as bad in that buffer's mask and logs STAGE_WERR, with the frame line of the first
line of the first bad group in the detail field. The response to the last burst of a tile row
sends the ``pix_row`` message with the mask (group ``g`` covers lines ``g*T/32`` to
``(g+1)*T/32 - 1``). The data of a failed burst in memory is undefined. Row messages wait in a
16-entry queue for ``pix_row_ready``.

``tready`` of a band is low while the band's SOF waits for a grant and for the first buffer claim
after it, while it pads, while its next buffer is still claimed, and while its beat queue is full.
The last case only happens when the memory takes beats for longer than the queue can cover.

Protection
----------

Every register that decides where a sample, a line, a row or a burst goes is held in a bitwise
voter (``ij2_vote_bit``). Each copy is reloaded every cycle from the voted value, so a single upset
is gone after one cycle and pulses ``cor[IJ2_COR_VOTE]``, which ij2_regs counts in
``COR_COUNT[5]``. A bitwise voter has a majority in every bit, so it has no uncorrectable case.
Corrections in several voters of the unit in the same cycle count once.

=================================================== ============== ============================
store                                               protection     on error
=================================================== ============== ============================
lane state, held SOF sample, frame geometry,        bitwise vote   corrected and counted
column and line counters, row claim and
announcement (``u_lane_state``)
lane buffer flags (``u_busy``)                      bitwise vote   corrected and counted
write port: active rows, addresses, remaining       bitwise vote   corrected and counted
beats, burst lengths, beat counts, round robin,
AW register (``u_issue``)
outstanding bursts, buffer per band, W beat         bitwise vote   corrected and counted
counter, row details and bad masks per buffer
row queues, W burst queue, burst tracking queue,    voted FIFO     corrected and counted
row message queue
beat queues (4 x 32 beats, each in two halves)      SECDED FIFO    line group or tile row read
                                                                   as zero, PIX_UNC
W register slice (data and last flag)               SECDED         corrected and counted
W register slice valid flags                        bitwise vote   corrected and counted
packer register, event holding registers, the       none           one beat or event changes
band, buffer and group of the last beat taken
=================================================== ============== ============================

The beat queues are SECDED FIFOs (``doc/units/prims.rst``), and their corrections count in
``COR_COUNT[0]``. A beat whose queue word cannot be corrected is written as read, and its buffer's
bad mask is set in the next cycle, well before the response of the row's last burst sends the row
message. A lost lower half marks the beat's line group, whose field lies in the upper half. A lost
upper half marks every group of the tile row, so the whole row reads as zero. The end of a row is
taken from the burst issue (the remaining beats of the row equal the burst length), not from the
beat, so a damaged beat cannot lose or add a row message.

The row, W burst, burst tracking and row message queues hold the buffer, beat count, burst length
and line groups of every burst and row, so a damaged word could send a burst to the wrong buffer
or stop a row. Their 1,576 data bits are therefore kept in voted FIFOs (``ij2_fifo_vote``) and not
under SECDED. Any number of flips in one copy of a word, a pointer or the count is outvoted at the
next edge and counted in ``COR_COUNT[0]``, so these queues have no uncorrectable case short of the
same bit flipped in two copies.

The W register slice carries SECDED check bits that are made before the slice and checked after
it, and its correction counts in ``COR_COUNT[0]``. A beat holds the slice for one or two cycles, so
two flips in one beat are outside the upset model and such a beat is written as read.

PIX_UNC carries the band, the bank of the row and engine 0xF, with zero tile, resolution, subband
and block fields like every pixel-input event. Its detail field is laid out as follows.

======= ===========================================================================
bits    meaning
======= ===========================================================================
14:0    first frame line that reads as zero (first line of the group or of the row)
15      1 when the whole tile row reads as zero
17:16   0, the beat queue
======= ===========================================================================

A queue event waits behind a STAGE_WERR in the write port. A second queue event that arrives while
the first still waits is dropped. A STAGE_WERR that finds the port's event register full is
dropped as well and counted in the port's internal loss counter (``ev_lost_q``).

Ports
-----

The unit's ports are those of the ``u_pix`` instance in ``rtl/ij2_top.v``. The memory port is
one client write port of ``ij2_mem`` (``doc/units/mem.rst``).

================== ====== ========== ==========================================================
port               dir    width      meaning
================== ====== ========== ==========================================================
cfg_frame          in     2 x 945    frame banks
cfg_glb            in     336        ENABLE, STAGE_BASE and STAGE_LOG2 are used
s_pix_tvalid       in     4          one bit per band
s_pix_tready       out    4          low in reset and in the first cycle after it
s_pix_tdata        in     64         band ``b`` in bits ``16*b+15:16*b``
s_pix_tuser        in     4          start of frame
s_pix_tlast        in     4          end of line
pix_sof_req        out    4          SOF waiting for a bank
regs_sof_grant     in     4          grant pulse
regs_sof_bank      in     4          bank of the grant
regs_abort         in     4          abort pulse
pix_row_*          out/in 56         tile row staged, ``IJ2_ROWMSG`` fields
dwt_strel_*        in     1, 4       staging buffer released
mem_aw_*, mem_w_*  out/in            write bursts, client ID 0
mem_b_valid, _err  in     1          write response
ev_*               out/in 64         events of all four lanes and the write port, round robin
cor                out    6          ``cor[IJ2_COR_VOTE]`` pulses when a voter is corrected, and
                                         ``cor[IJ2_COR_DWT]`` for a corrected queue or slice word
================== ====== ========== ==========================================================

Verification
------------

``make test-pix`` runs ``dv/pix/tb_pix.sv`` with seed 1 and with seed 2 from a random start state.
The memory is the shared client memory model with 120 cycles of write latency. A reference
model in the testbench follows every accepted sample, grant and abort and builds the expected
staging rows and events from the rules above. Each ``pix_row`` message is checked against it
(buffer, bank, tile row, line count, last flag, bad mask) and the staging buffer is compared with
the expected samples, except for lines in bad groups. The expected bad masks and STAGE_WERR count
are taken from the failed bursts seen on the memory port. The DWT model releases each buffer after
a random delay, and row and event ready are random. The checker ``dv/pix/ij2_pix_chk.sv`` asserts
that the unit is quiet in reset, holds every request until it is taken, keeps bursts aligned and
inside 4 KB, sends W only for accepted AW and never has more than 16 bursts open, and that the
write port's internal queues never overflow.

=================================================== ==========================================
phase                                               held off (cycles with ``tvalid`` and no
                                                    ``tready``, SOF waits excluded)
=================================================== ==========================================
four streams at one sample per cycle, skewed,       0.001 % per band (limit 1 %)
300 x 600 and 1000 x 300 frames, 80 % memory ready
one bit of one copy of each of the nine voters      0.001 % per band, the nine flips counted
flipped, 500 cycles apart, during a 300 x 600 frame
line errors of each kind, abort, a disabled band    up to 20 %, from padding
staging write errors, bursts over several groups    0.006 % per band
two lower and two upper beat queue halves made      0.016 % per band
uncorrectable in 64 x 300 frames
the same with the event output held: of three       0.016 % per band
STAGE_WERR and two PIX_UNC, two STAGE_WERR and
one PIX_UNC are logged and one STAGE_WERR is
counted as lost
four short lines in band 2 with the event output    0.152 % in band 2, 0.016 % in the others
held: two LINE_SHORT are logged and two are
counted in the lane's loss counter
30 % memory ready, 20 % row ready, slow release,    47 % per band, from memory and buffer waits
widths 520, 17, 9, 3 and 1, every tile size
reset in mid-traffic, SOF in the first cycle after  0 %
=================================================== ==========================================

Both runs pass with no failed check. The testbench also builds and passes in Verilator, with the
same figures. A beat queue upset flips two bits of one half of a chosen beat once it is written,
and the testbench expects the PIX_UNC detail and the row's bad mask from the beat's frame line.
With the event output held, the unit's output register takes the first event, the write port holds
one STAGE_WERR and one PIX_UNC, and the loss counter must count the third STAGE_WERR. In the
phase of short lines, band 2 sends lines of 10, 20, 30 and 1 samples at frame lines 5, 40, 90
and 150 of a 64 x 300 frame while the other bands send clean frames. The testbench's model drops
every line event of a lane after the first two of the hold, and the lane's ``ev_lost_q`` must
count exactly the dropped ones. Line coverage measured in Verilator reaches every line of the unit
and every branch of ``ij2_pix_wr.v`` (``doc/coverage.rst``). The one branch point it misses in
``ij2_pix_lane.v`` is an abort in the cycle of a line's last sample, which gives the abort the
next line.

Synthesis of the unit alone at the slow corner with the block's constraints
(``make synth-unit-pix``) gives 146,995 cells, of which 31,378 are flops, and 19,949 um2, and meets
the 2,222 ps clock with 18 ps to spare by the layout estimate. The latest path runs from a beat
queue pointer into the check bits of the W slice. The voted row, W burst, tracking and row message
queues added 2,810 flops and 2,119 um2 to the 28,568 flops and 17,830 um2
that the unit had with the SECDED slice alone (+5 ps), and the slice added 24 flops and 169 um2 to
the 130,500 cells, 28,544 flops and 17,661 um2 before it (+14 ps). The action on uncorrectable beat
words added 2,400 cells and 197 um2 to the 128,100 cells, 28,612 flops and 17,464 um2 of the
unit with SECDED queues (+3 ps), and removed 68 flops, because the beat no longer carries its row
end. The voters had added 4,100 flops and 4,100 um2 to the 63,800 cells and 9,900 um2 the unit
had without them. The beat queues hold most of the flops.
