Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan.
They worked concrete cases through it and reported the faults they could show. A second review
of the plan added the cases R2-1 to R2-6. Each row gives the failing case, its severity, the fix
now in the specification, and the test or run that covers it. "Planned" means the covering test
does not exist yet, and every such row is also in the README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-01
     - A frame commits new settings while the previous frame's blocks are still in tier-1, so old blocks are coded with the new settings.
     - high
     - Every work item carries its frame-bank tag and units read settings through it. A bank is freed when every band that joined the frame has sent its EOC.
     - ``make test-top``: four_bands_settings (settings changed every frame, skewed bands) and frame_settings_97
   * - DR-02
     - A 4-sample-wide edge tile needs a line-buffer word two cycles after reading it, before the write-back lands.
     - high
     - Forwarding or a scheduler stall for rows shorter than the read-modify-write latency.
     - ``make test-dwt``: edge tiles 1 to 8 samples wide and tall with five levels, 5/3 and 9/7
   * - DR-03
     - After three search reruns a header-heavy tile is still a few bytes over, and the last fill added nothing to remove.
     - medium
     - Remove the lowest-slope included segment, last layer first, and re-size until every cumulative budget holds.
     - ``make test-pcrd``: rate cases with tiny and header-heavy budgets, SOP and EPH on
   * - DR-04
     - A flat tile needs a few hundred bytes of a 26 kB budget, so 98 % use is impossible.
     - medium
     - Optional fixed-rate padding with COM segments in the tile-part header, counted in sizing and Psot.
     - ``make test-cs``: chain case with fixed-rate padding, decoded by ffmpeg
   * - DR-05
     - A 16-entry reorder buffer stalls dispatch behind one long level-2 block while seven engines idle.
     - medium
     - 64-entry reorder buffer of job identity and status, idle engines served first.
     - ``make test-disp``: throughput case (one retirement per cycle, full 64-entry reorder buffer drained)
   * - DR-06
     - A job excluded from the last unfenced engine blocks the queue forever, and transient upsets fence engines.
     - high
     - SECDED state RAM, corrected errors never count, fencing needs two faults in a window, a retry reuses an engine when no other is left, zero passes after the third fault.
     - ``make test-disp``: faults with one and two engines unfenced; ``make model``: message and pipeline models
   * - DR-07
     - Write errors on several memory clients were ignored, so stale slot data could be coded with a matching CRC.
     - high
     - Every client and channel has a recovery action in the specification's recovery table.
     - unit tests of each client's errors (``test-pix``, ``test-dwt``, ``test-cstore``, ``test-engine``, ``test-pcrd``, ``test-t2``, ``test-cs``), and at the top level the ``axi_<channel>`` plans, SLVERR, DECERR and a poisoned read on every client and channel (``make test-top``, ``make test-top-long``)
   * - DR-08
     - A SOF lands in the middle of a configuration sequence and commits half of it.
     - medium
     - Commit request bit, copied at the first SOF after it, shadow writes refused while it is pending.
     - ``make test-regs``: SOF during a configuration sequence
   * - DR-09
     - A tier-2 fault in mid-header leaves a truncated packet, or strikes only in sizing mode.
     - medium
     - Rewind to the packet start and send it and the rest empty, recording the closing packet for sizing, emit and rebuild.
     - ``make test-t2``: faults in mid-header in sizing and emit mode; recording the closing packet in the slot is not built yet
   * - DR-10
     - A codeword failure during a read-back rebuild changes the tile-part after part of it has left.
     - medium
     - The rebuild replays the recorded allocation, zero-pass decisions and closing packet.
     - ``make test-top``: rebuild_review_case, and ``make test-top-long``: rebuild_tilepart_write, rebuild_psot_write and rebuild_readback, listed as known issues until the rebuild is built
   * - DR-11
     - The MQ interval loop with a table read and a leading-zero count needs 3.0 ns against 2.22 ns.
     - high
     - Pre-normalized Qe with its shift count stored per state, at most two shifts on the MPS path.
     - synthesis and layout of the engine at the slow corner meet 2,222 ps (``make synth-unit-engine``, ``make pnr-unit-engine``, see ``doc/flow.rst``)
   * - DR-12
     - A word vote on the MQ C register adds 0.65 ns to its single-cycle update.
     - high
     - Bitwise vote inside single-cycle loops, every copy reloaded from the voted next value.
     - ``make test-engine``: upsets in the MQ registers mid-pass; synthesis timing as DR-11
   * - DR-13
     - Parity on the context-modeler state turns each upset into an engine fault, fencing engines.
     - high
     - SECDED with write-back of the corrected word.
     - ``make test-engine``: state-memory upset corrected and written back; fenced engines in the upset campaign (``make test-accept``)
   * - DR-14
     - A linear bisection over a 256 x 256 9/7 tile overruns the band-tile period.
     - medium
     - Threshold as exponent and 12-bit mantissa, reruns from the previous bracket, segments prefetched on chip.
     - ``make test-pcrd``: allocation cycles per tile reported by the rate cases
   * - R2-1
     - A band whose sensor stops mid-frame never sends its EOC, so its bank is never freed and the other bands stall.
     - high
     - ``CTRL.ABORT`` ends the band's open frame with mid-scale lines and removes the band from the release of any frame it has not opened.
     - ``make test-regs``: a band goes silent and is aborted while the others go on
   * - R2-2
     - Synthesis merges the three copies of a voted register, because they share D, clock and reset.
     - high i
     - Keep attributes on the copies and don't-touch constraints n synthesis and layout.
     - synthesis fails when a voted copy loses its own flop (``make synth``, and the layout counts match); a netlist test with upsets into single copies is planned
   * - R2-3
     - An upset in an MQ context entry silently corrupts the rest of a block, and the CRC still matches.
     - high
     - Parity on every context entry, checked when read and at block end, reported as an engine fault.
     - ``make test-engine``: MQ context parity error reported as a fault
   * - R2-4
     - A commit between two bands' SOFs of one frame splits that frame across two settings.
     - medium
     - Per-band frame numbers. The SOF that opens a frame number takes the bank and the commit, later SOFs join it.
     - ``make test-regs``: skewed SOFs with a commit between them join one bank
   * - R2-5
     - A one-line last tile row forces the next frame's first row to wait for the buffer still being read.
     - medium
     - Three staging buffers per band.
     - ``make test-pix``: four skewed full-rate bands with three staging buffers; a short-last-row case is planned
   * - R2-6
     - A rebuilt tile-part with a zero-filled block in the part already sent can never match the sent CRC, so output hangs.
     - high
     - Resume at the same byte offset without the CRC match when the zero-filled block lies in the sent prefix (lengths are unchanged), and log the event.
     - ``make test-top``: rebuild_review_case (block 3 inside the sent prefix can no longer be read), a known issue until the rebuild is built
