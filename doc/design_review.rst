Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan.
They worked concrete cases through it and reported the faults they could show. A second review of
the plan added the cases R2-1 to R2-6, a review of the rate control rules of the coding
specification added R3-1 to R3-6, and a review of the rules that allocate all layers of a tile at
once added R4-1 to R4-12. Each row gives the failing case, its severity, the fix now in the
specification, and the test or run that covers it. "Planned" means the covering test does not exist
yet, and every such row is also in the README's known issues.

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
     - ``make test-t2``: faults in mid-header in sizing and emit mode, the recorded closing packet and a replay (seed 7); the rebuild that replays it is not built yet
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
     - ``make test-top``: rebuild_review_case (block 3 inside the sent prefix can no longer be read)
   * - R3-1
     - Eight budgeted layers on a 256 x 256 9/7 tile with SOP (rates 13 to 819): layers 1 to 6 end at 95.0 % to 97.1 % of their budgets, because the estimate charges 3 header bytes per included block and layer and only the last layer is refilled from measured sizes.
     - high
     - Every short layer has its target raised by its measured gain and the search is repeated once from the lowest of them, and the estimate counts header bytes only for blocks that add segments in a layer.
     - ``make test-model``: eight_budgeted_layers; ``make test-pcrd``: eight_layers; ``make test-accept-rate``: lowest use per layer of rate_throughput_256 and rate_throughput_2048
   * - R3-2
     - A layer-0 budget below the empty tile-part (``starved``, rates 1 and 40 with SOP and EPH) logs BUDGET_LOW and sends the tile at once, so layer 1 is never refilled and ends at 1,219 of 1,280 bytes.
     - medium
     - The layers up to a BUDGET_LOW layer count as fitting from then on, so the layers above still get the refill.
     - ``make test-pcrd``: starved
   * - R3-3
     - A low-rate ROI tile (300 x 260, 5/3, shift 15, rate 300) ends at 1,614 of 1,650 bytes (97.8 %) after one refill that fits, with one-byte segments left, because the refill keeps back 1/128 of the budget and 8 bytes and is not repeated.
     - medium
     - The 8-byte margin is dropped, so the gain is the slack less 1/128 of the reachable size. The refill stays once per tile to bound the allocation time.
     - ``make test-model``: roi_at_a_low_rate
   * - R3-4
     - ``near_full`` (256 x 256, SOP, rates 1100 and 1300): layer 0 is one byte over, and three retries that each lower its correction by that byte return the same records. The key step then drops it to 34,010 bytes, the refill's gain measured there is added to a search that starts from the old records and overshoots by 920 bytes, and a second key step leaves layer 0 at 96.6 % of its budget.
     - medium
     - A retry lowers the correction by the overshoot plus the room that the layer's last fill left, so the old records no longer meet the target, and the retry counts start again after the refill.
     - ``make test-pcrd``: near_full; the model gives the same records
   * - R3-5
     - Four 256 x 256 bands at the full input rate with eight budgeted layers (rates 13 to 819, SOP): two tiles need two and three retries after the refill, each a search of up to eight layers and a sizing run, and take 231,255 and 250,293 allocation cycles against the band-tile period of 147,456.
     - high
     - The per-layer search is replaced by the allocation of all layers at once. Every key of a tile comes from one walk of a histogram, the fill writes every layer in a fixed number of passes, and a tile takes at most three sizing runs, after which the latest fitting run is searched again or the fallback is sent. The tiles of the case now take 32,666 to 37,544 cycles, each in two sizing runs.
     - ``make test-accept-rate``: rate_throughput_256
   * - R3-6
     - Four 2048 x 32 bands (one 2,048-sample tile each, 32 rows tall) at the full input rate with eight budgeted layers: 94 blocks and 1,088 segments for 65,536 samples, so the per-block costs of every pass and of every sizing run grow past the period. The tiles take 282,965 to 407,973 allocation cycles against 147,456.
     - medium
     - The per-layer search is replaced by the allocation of all layers at once, whose passes per search do not grow with the layer count. The search now sends a tile's first sizing message 4,110 to 9,696 cycles after its end-of-tile token, but the 2048 x 32 tiles still take 83,303 to 159,901 cycles (two of four over the period), and the 32 tiles of a 16,384 x 32 strip 89,845 to 205,988 (30 over). Tier-2 is shared by the four bands and holds each tile's first sizing message up to 83,077 cycles while it emits the tile before. Without that wait no tile takes more than 127,538 cycles. Not fixed: the sizing and emit time of tier-2 per tile is the limit. A full 2048 x 2048 tile takes 338,511 cycles against 9,437,184 at unit level.
     - ``make test-accept-rate``: rate_throughput_2048 and rate_throughput_strip (listed in ``dv/accept/KNOWN_ISSUES``)
   * - R4-1
     - One layer at rate 405 on a 256 x 256 tile without markers (B = 12,960) with 20 blocks. Each block has a 500-byte segment in bin 600, block 0 a 3,000-byte segment in bin 599 and the others two 100-byte segments in bin 598. The first run leaves 2,880 bytes of room and ends at 10,080 bytes. The correction adds that room to the target again, so the second run drops to key 599, fills from bin 598 and is 2,720 bytes over, and the third run is back at 10,080 bytes (77.8 %).
     - high
     - The new correction is ``X_l - S_l - floor(R_l / 128)``, where ``X_l`` is the estimate of the written records (the estimate at the key plus every cost that the fill spent). Only the error of the estimate moves the target, so a downward correction always changes the records.
     - ``make test-pcrd``: raised_target_overshoot
   * - R4-2
     - The tile of R4-1 with the correction of R4-1. The 3,000-byte segment of bin 599 never fits the 2,880 bytes of room, and the fill never looks at the 38 segments of 100 bytes in bin 598, so every run ends at 10,080 bytes (77.8 %).
     - high
     - The fill first takes the bin just below the key, and a second visit of the blocks then reaches down to prefix bin ``max(0, K_l - 4, K_n)``, one octave of slope below the key, with ``K_n`` the key of the lowest later layer whose key is below ``K_l``. The fill therefore stays inside what that layer takes by key. The tile ends at 12,880 bytes (99.4 %) after one run.
     - ``make test-pcrd``: stranded_room
   * - R4-3
     - Rates 8, 9, 10 and 11 on a 256 x 256 tile with SOP and EPH (B = 256 to 352, R = 190, 244, 298 and 352) with four blocks whose first segments have 27 bytes. When the layer 0 headers take 3 bytes more than the estimate, ``S_0 = 191`` is above ``R_0`` but below ``B_0``, so only layer 3 is over, by one byte. Its key is pinned to that of layer 0, so its corrections change nothing, and after the third run the fallback finds ``j' = 0`` and sends the tile with no coded data.
     - high
     - A layer is over when ``S_l > R_l``, and a layer whose reachable size is below its empty tile-part is starved. Layer 0 is corrected after the first run, and after the third run the fallback keeps layers 0 and 1, so the tile ends at 323 bytes, the most these blocks allow.
     - ``make test-pcrd``: slow_growth_reach
   * - R4-4
     - A flat 256 x 256 tile at rate 400 (B = 12,800) whose only coded block has 120 bytes. Every run takes every segment and is short, so the tile spends three searches and three sizing runs to send the records of the first.
     - medium
     - A layer is short only when ``64 * S_l < 63 * R_l`` and its new correction is above the old one. The flat tile is sent after one run.
     - ``make test-pcrd``: flat_one_run
   * - R4-5
     - Two layers at rates 91 and 97 without markers (B = 2,912 and 3,104) that share key 700. Layer 0 skips the 900-byte bin 699 segment of block 0 and takes the 800 bytes of block 5. Layer 1 takes the 900 bytes of block 0 first and can then charge only 128 bytes of room for the forced 800 bytes of block 5, so its first run is 654 bytes over.
     - medium
     - When ``K_l = K_(l-1)``, layer ``l`` fills only from its room less the room of layer ``l - 1``, and its forced segments are taken without charging the room but counted in ``X_l``. The first run of the case has no layer over.
     - ``make test-pcrd``: equal_keys_forced
   * - R4-6
     - Rate 34 on a 256 x 256 tile (B = 1,088). Block 0 has a 1,000-byte segment in bin 600 and 20 blocks have 50 bytes in bin 599, with first-inclusion headers of 5 bytes. The fitting run takes block 0 and one small block (1,080 bytes). When the hull beat of block 0 is lost during the search of the latest fitting run, all 20 small blocks are taken instead, and the tile is sent at 1,120 bytes without a sizing run.
     - medium
     - When the rewrite of a fitting run meets a hull beat or a histogram word that cannot be read, every budgeted layer is written empty, as in R4-10.
     - ``make test-pcrd``: refit_after_over reaches the rewrite of a fitting run through biased sizing runs; a lost beat in the rewrite is planned, because lost_beat_research does not reach the rewrite with its settings (``dv/pcrd/KNOWN_ISSUES``)
   * - R4-7
     - A 2048 x 2048 tile with 2,048 blocks. At rates 20 and 400 the fill of layer 0 includes 135 blocks that the header term of layer 1 leaves out, and layer 1 is 120 bytes over in its first run. At rates 20 and 40 every block is in layer 0 but only half of them add to layer 1, which is still charged 2 bytes for each and ends at 96.9 %. Each costs a sizing run.
     - medium
     - None. The estimate is approximate by design and the next run corrects its error from the measured sizes. A per-bin count of later inclusions would charge a block once for every bin that it adds, which overestimates layers that span many bins.
     - ``make test-pcrd-rate-long``: header_estimate_2048 (sizing runs per tile)
   * - R4-8
     - The bounds given for a 2048 x 2048 tile with 2,048 blocks leave out ``Q_l``, which reaches 14,336 and does not fit the 12-bit block counts, and the short test ``64 * S_l``, which needs 38 bits because the lengths alone reach 2^31 - 2,048 bytes.
     - low
     - ``R_l``, ``T_l``, ``a_l``, ``E_l``, ``X_l`` and the rooms are signed 36-bit values, ``2 * Q_l`` has 15 bits, and ``64 * S_l`` and ``63 * R_l`` have 38 bits.
     - Not covered by a test, because no tile reaches these sums.
   * - R4-9
     - For a 1-byte segment the thresholds of keys 3 and 4 are ``{1, 0xE000}`` and ``{1, 0x8000}``, because ``F`` clips exponent 0 to 1, so a step of ``{1, 0x9000}`` passes keys 0 and 4 but not 1 to 3.
     - low
     - The bin is the largest passing key, found by searching the exponent separately for each of the four mantissa steps, and the rules take segments only through their prefix bins. A binary search over the key is not allowed.
     - Not covered by a test, because no weighted step reaches the clipped exponent.
   * - R4-10
     - Rate 34 on a 256 x 256 tile (B = 1,088). Block 0 has a 1,011-byte segment in bin 600 whose header takes 2 bytes more than the estimate, and 20 blocks have 50 bytes in bin 599. With the same corrections, a search in which the hull beat of block 0 cannot be read takes the 20 small blocks and measures 1,080 bytes, and a search that reads it takes block 0 and one small block, 1,089 bytes. When the first is the latest fitting run and the beat reads correctly in its rewrite, the tile is sent 1 byte over without a sizing run.
     - medium
     - A rewrite, including that of the last run before the fallback, writes every budgeted layer empty when its fill passes could not read other hull beats than those of the run that it repeats, compared by the CRC of their positions (R4-11).
     - ``make test-pcrd``: fallback_after_over reaches the fallback through biased sizing runs; a damaged run before it is planned, because lost_beat_rewrite does not reach a third run over with its settings (``dv/pcrd/KNOWN_ISSUES``)
   * - R4-11
     - Rates 3, 18, 33 and 46 on a 128 x 128 tile with 5 levels and no markers (B = 24, 144, 264 and 368). The third run is over and the rewrite of the second sends 20, 133, 139 and 145 bytes. When the last segment of one block, which no layer takes, cannot be read in any search, every run is damaged and the tile is sent with every layer empty (20, 26, 32 and 38 bytes), although every search saw the same histogram.
     - low
     - Each search and each rewrite keeps a CRC-32 of the positions of the hull beats that its fill passes could not read, and the empty records are written only when the CRC of the rewrite differs from that of the run that it repeats. An uncorrectable histogram word only moves the keys of its search, which the rewrite keeps, so it no longer bars a run from being written again.
     - ``make test-pcrd``: lost_beat_persistent, with run 2 biased short so that a third run is searched and is over, sends the records of run 2 with the model's records; ``make test-model``: sizing_loop_steps
   * - R4-12
     - Rate 2 on a 256 x 256 tile with 5 levels and no markers (B = 64). Block 1 has a 41-byte first segment in bin 823 whose header takes 4 bytes, and block 0 has 35 bytes in bins 789 and 787. The first run takes block 1 and is 1 byte over. The second run leaves it out and is short at 20 bytes, so its correction returns to 0, the third run repeats the first, and the second is written again after three sizing runs.
     - low
     - A layer keeps the lowest correction at which it was over, and every later correction of the layer stays below it, so the layer is short only when it can still grow. The case is sent after its second run.
     - ``make test-pcrd``: short_after_over, whose sizing runs 1 and 3 see layer 0 three bytes over as the model does, is sent after two runs with the model's records; ``make test-model``: sizing_loop_steps
