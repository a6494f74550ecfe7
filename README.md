# Iisalmi-J2K

Iisalmi-J2K is a radiation-tolerant JPEG2000 Part 1 encoder subsystem for a multispectral
Earth-observation imager. It takes four 12-bit bands and writes one codestream per band and
frame, on one clock (450 MHz in the ASAP7 reference flow). The RTL is Verilog-2005 in `rtl/`,
the testbench SystemVerilog in `dv/`, the specification reStructuredText in `doc/`, the timing
constraints and layout settings in `syn/`, and the register header in `sw/`. Everything that
names the tools of the flow is in `tools/`, whose `README.rst` gives their versions.

```
 pix0..3 ──> ij2_pix ──(staging)──> ij2_dwt ──> ij2_cstore ──(coefficients)──┐
              │                                                  descriptors │
 host ──> ij2_regs (banks, log, irq)                                          v
                                    ij2_disp ──> 8 x ij2_engine (t1cm + mq) ──(codewords)
                                        │ retired blocks, in order
                                        v
                                    ij2_pcrd ──> ij2_t2 ──> ij2_cs ──(tile-parts)──> codestream out
 ij2_mem: the one AXI4 master, shared by every unit that touches external memory
```

## Features

The tests show the following working. The known issues below name what is not built or not met.

- Lossless 5/3 path end to end: pixel input, staging, one to five DWT levels, code-block store,
  eight tier-1 engines, dispatcher, rate control, tier-2 packets, tile-parts with patched Psot,
  output. The codestream equals the reference model's byte for byte and ffmpeg decodes it to the
  input.
- Irreversible fixed-point 9/7 with the deadzone quantizer, and rate control to per-layer byte
  budgets: integer convex hulls, a search that tests sixteen candidate thresholds in one pass over a
  tile's segments, a fill of every budgeted layer, and the sizing loop with tier-2, with optional
  fixed-rate padding. The model allocates by the same rules, so budgeted codestreams also equal
  the model's byte for byte.
- Tested at the top level against the model and decoded by ffmpeg: ROI up-shift from four
  rectangles with RGN on 5/3 and 9/7 (shift up to the 30-plane limit), the code-block styles
  RESET, TERMALL, VCAUSAL, PTERM and SEGSYM alone and together, every count of dropped LSB planes,
  omitted level-1 HH, eight budgeted layers in LRCP and RPCL with SOP, EPH and fixed-rate padding,
  tiles of 256 to 2,048 samples and images up to 16,384 samples wide, and settings that change
  every frame on skewed bands. No feature needs the model alone: ffmpeg decodes every one.
- Four independent bands with skew, frame banks with a commit request, per-band frame numbers and
  band abort, so one silent sensor does not stop the others.
- SECDED, corrected and counted, on every RAM that holds a value across cycles: line buffers,
  coefficient segment buffer and block summaries, block and state memories, pass-record store,
  reorder buffer with a separately coded key copy of each entry, outcome store, hull stack and
  block summaries of rate control, tier-2 RAMs, the codestream unit's CRC and replay RAMs, the
  event log, and the words of every FIFO queue, whose pointers and counts are voted.
- Voted state: configuration registers with scrub, the FSM states, counters and queue pointers
  of every unit, bitwise inside single-cycle loops and by word with scrub elsewhere, and the
  address and length words of the memory master's request slices. Synthesis keeps every copy in a
  flop of its own.
- Recovery: engine watchdog with an attempt number on every result, retry on another engine and
  fencing, re-encode of a block whose copied codeword fails its CRC or cannot be read, zero passes
  after a second failure with the tile coded again (a budgeted tile is allocated again by rate
  control and emitted within its budget), the spare-area rebuild of a tile-part after a second
  write, Psot or read-back failure with output resumed at the byte already reached, the closing
  packet of a tier-2 fault recorded in the slot, and an error on every memory client and channel
  tested at the top level. An uncorrectable queue word has an action in the engines, the DWT, the
  coefficient store, the pixel input's beat queues, rate control's pass-record queue, tier-2's
  token, item and tag queues and the codestream unit's write queues. Every event is logged with
  band, tile, resolution, subband and block.

## Running

You need the tools of `tools/README.rst`, Python 3 with NumPy, ffmpeg and rumur. `.ci/run`
installs the Debian packages and runs lint, every test target, elab, coverage, the mutants and
the proofs side by side, sized by the cores and memory of the machine (`doc/ci.rst`), and ends
with a `N passed, N failed` line.

| command | what it does |
| --- | --- |
| `make test` | every unit test, the model self-check, the top-level and acceptance quick sets |
| `make test-top`, `make test-top-long` | top-level tests (`doc/units/tb.rst`), the long set in both simulators |
| `make test-accept`, `make test-accept-long`, `make test-accept-rate` | acceptance measurements (`doc/accept.rst`) |
| `make lint` | Verilator `-Wall` and slang on every shipped file list, waivers in `lint/waivers.vlt` |
| `make elab` | the synthesis reader on the whole design: no latch, loop, undriven or multiply driven net |
| `make mutants`, `make mutants-equiv` | the one-line faults of `dv/mutants/mutants.tsv` against their tests, and the equivalence proofs of listed survivors (outside CI) |
| `make formal`, `make formal-extra` | the proofs of `doc/formal.rst` and their simulation versions |
| `make coverage` | line, branch and cover-point coverage (`doc/coverage.rst`) |
| `make model` | the dispatcher protocol models, outside CI |
| `make synth`, `make pnr` | synthesis and layout (`doc/flow.rst`), outside CI |
| `make netlist-check`, `make netlist-top` | reset from X, and top-level plans, on the synthesized netlist |
| `make netlist-xstart` | an RTL run from X that fails on any unknown correction flag |

## Measured results

Figures measured on the current RTL, except where the row says otherwise.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| pixel input held off, four bands, lossless, 120-cycle memory, 30 % backpressure | under 1 % | 128 x 512 per band: 4 and 3 of about 545,000 cycles in bands 1 and 3, none in bands 0 and 2 (0.0007 % at most); 256 x 512 per band, before the queue-head registers and the voted request slices: 4 of 1,089,510 | `test-accept`, `test-accept-long` |
| pixel input held off, eight budgeted 9/7 layers, four bands at the full rate | under 1 % | 0 cycles in both runs, measured before the queue protection and the module splits | `test-accept-rate` |
| budget use, 9/7, 256 x 256, 3.75:1 and 7.5:1 | 98 % to 100 % | 99.92 % and 99.76 %, codestreams equal to the model | `test-accept` |
| budget use at 3.75:1 and 7.5:1, 9/7, 512 x 512 | 98 % to 100 % | 99.92 % to 99.98 % and 99.86 % to 100.00 %, measured before the rate unit's protection | `test-accept-rate` |
| PSNR against the floating-point model at the same budget | within 0.2 dB | -0.002 dB and -0.003 dB (256 x 256); +0.030 dB and -0.001 dB (512 x 512, before the rate unit's protection) | `test-accept`, `test-accept-rate` |
| allocation cycles per tile, eight budgeted layers, against the band-tile period | within the period | 256 x 256: 104,255 to 250,293 of 147,456, missed; 2,048 x 32 edge tiles: 282,965 to 407,973 of 147,456, missed (both measured before the rate unit's protection); unit case eight_layers 256 x 256: 102,442 | `test-accept-rate`, `test-pcrd` |
| upsets leaving the output bit-identical | at least 99.5 % | 1,191 of 1,191 in six of the ten long-set runs (`upsets_04` to `09`) on the current RTL, and 797 of 797 in the other four on the RTL before the queue-head registers, the voted request slices and the new queue actions; no event, no hang, slowest tile 1.002 x. Quick set: 49 of 49 | `test-accept-long`, `test-accept` |
| flips in unprotected datapath register slices | reported | with the request slices voted, 9 flips of the long set applied: 4 unchanged, 5 changed the output without an event (56 %), no hang, every codestream decodes; 31 of the 40 runs not run | `test-accept-long` |
| top-level plans equal to the model and decoded by ffmpeg | all | quick set: 38 plans in the simulator, all passed (in `.ci/run`), and the same plans in Verilator in the coverage step; long set, last run whole in the simulator on earlier RTL: every plan passed except `short_row_frames` (known issue); the recovery and protection plans added since pass, each run alone | `test-top`, `test-top-long` |
| directed upsets, one per SECDED store, queue and voted FSM state | output equal to the model, correction counted | every plan of `doc/units/tb.rst` passes, each run once in the simulator: the reorder buffer (its key copy included), pass-record, hull stack, block summary, pass-record queue, pixel-input beat queues, tier-2 and codestream queues and the voted request slices on the current RTL; the segment, pass-length, prefix CRC and replay stores and the 23 voted states on earlier RTL | `test-top-long` |
| tier-1 decisions per cycle, natural blocks | at least 0.8 | 0.892 | `test-engine` |
| DWT samples per cycle, 256 x 256, five levels | 0.65 needed | 0.965 (5/3), 0.943 (9/7) | `test-dwt` |
| dispatcher retirements per cycle | 1 | 200 in 199 cycles | `test-disp` |
| whole-block synthesis slack estimate at 450 MHz | no negative slack | -145 ps, missed (best of two attempts; -249 ps after the first fix, -341 ps before): the coefficient store's `f2_sb_q` into the check bits of its job queue. The reset used as data into `u_pcrd` misses by 81 ps, tier-2's segment address behind `mem_ar_ready` by 42 ps, and port paths by 12 to 28 ps | `synth` |
| synthesized netlist leaves reset from X with every control output known | pass | 65 passed, 0 failed (netlist of the -249 ps run) | `netlist-check` |
| RTL from X, every correction flag known | pass | passes | `netlist-xstart` |
| lossless band and single voted-copy flips on the synthesized netlist | output equal to the model, every flip counted | fail: an AXI4 handshake output turns unknown about 7,500 cycles after reset, on the current netlist and on that of the RTL before this change alike (known issue) | `netlist-top` |
| unit layouts: routed, DRC, slack at WC and BC, equivalence | clean, no negative slack | nine units routed with no DRC, no negative setup or hold slack at WC and BC, each routed netlist proved equal to its RTL; least WC setup 14.0 ps (`ij2_pcrd`), least BC hold 11.0 ps (`ij2_pcrd`). `ij2_pix`, `ij2_disp`, `ij2_mem`, `ij2_engine`, `ij2_t2`, `ij2_pcrd` and `ij2_dwt` on their current RTL; `ij2_cstore` and `ij2_cs` on the RTL before their last timing change, `ij2_regs` before the queue protection (`doc/flow.rst`) | `pnr-unit-<unit>` |
| whole-block netlist proved equal to its RTL | proved | no answer: the proof used its 1,800 s budget (peak 10.0 GB) and ended inconclusive | `equiv` |
| line and branch coverage | 90 % in every unit | design 99.1 % of lines and 98.0 % of branches, every unit at 93.6 % of lines and 95.9 % of branches or more, every cover point hit; one file below the goal is listed (`ij2_pix_wr.v`, 86.4 % of lines) | `coverage` |
| proofs | every property proved or bounded with its depth | 8 of 8 proof files; reorder buffer (with its key copy) by induction at 4 and 8 entries; dispatcher ownership and order bounded at 9 and 6 cycles | `formal` |
| mutants killed by their tests | all, at most two waived | of the 40 rows that still apply (45 drawn, five lines gone after RTL changes): 37 killed, M25 and M38 proved equivalent (M38 on the rate-control RTL before its pass-record queue action), M08 waived | `mutants`, `mutants-equiv` |
| `.ci/run` wall time on the 8-core development machine | 30 minutes | 3,781 s (63 minutes), every step passed, with two upset runs sharing the machine; the longest steps were coverage (3,779 s) and the acceptance quick set (2,699 s); missed | `.ci/run` |

## Known issues

- Whole-block synthesis misses 450 MHz in its estimate by 145 ps, the best of two attempts. The
  worst path runs in the coefficient store from `f2_sb_q` into the SECDED check bits of its job
  queue. The synchronized reset still gates the ready outputs of several units (queues, register
  slices, dispatcher queue and reorder buffer, memory master, rate control, pixel lanes, registers)
  and misses by 81 ps into `u_pcrd`. Moving those gates to a flop that the reset clears changes the
  first cycle after reset that the specification, the proofs and three unit checks rely on, so it
  was done only in tier-2 and the codestream unit. Tier-2's segment address behind `mem_ar_ready`
  misses by 42 ps and port paths by 12 to 28 ps. Every unit meets the clock in its own synthesis
  and layout. The whole block was not laid out.
- The whole block's synthesized netlist is not proved equal to its RTL: `make equiv` ended
  inconclusive after its 1,800 s budget on a shared machine. Each unit's netlists are proved in
  its layout target.
- On the synthesized netlist, an AXI4 handshake output turns unknown about 7,500 cycles after
  reset, so `netlist_one_band` and `netlist_voted_copies` fail (`dv/tb/KNOWN_ISSUES`). The RTL from
  X (`make netlist-xstart`) and the reset check (`make netlist-check`) pass. The source of the
  unknown is not traced. The voted-copy plan now forces a copy flop's output rather than its D
  pin, which synthesis shares between the copies of the dispatcher's slot word, and has not run
  to its end since.
- Unit layouts still owed on the current RTL: `ij2_cstore` (laid out before its completion-queue
  head was registered), `ij2_cs` (before its token ready and output valid came from flops) and
  `ij2_regs` (before the queue protection), all listed in `syn/KNOWN_ISSUES`.
- Rate control: with eight budgeted layers at the full input rate, a 256 x 256 tile that needs
  retries after its refill, and a 2,048 x 32 edge tile, take longer to allocate than their
  band-tile period (design review R3-5 and R3-6, `dv/accept/KNOWN_ISSUES`). Budgets of a few dozen
  bytes with SOP and EPH can stay below 98 % by one segment (`tight_markers`, `slow_growth`), and
  so do the layers after the fallback step of `key_steps` (71.6 % to 96.9 %), the same in the model
  (`dv/pcrd/KNOWN_ISSUES`).
- The codestream unit lists at most four zero-pass blocks of a budgeted tile for reallocation; a
  tile with more is coded again from its first allocation, which stays within its budget but is
  not the model's allocation, and no test reaches that case. The queue that holds the emit
  messages of later tiles during a reallocation has 16 entries, enough for up to 17 tile slots,
  while the slot register allows 255.
- `short_row_frames` (64 x 257 frames at 12 % sensor rate on four bands) holds the inputs off 6 %
  to 7 % of cycles: the third frame's SOF waits for bank 0, as the specification requires, so two
  frame banks are not enough for frames that short. The 256-wide version passes.
- An uncorrectable word in these queues is passed on as read with an event or without one (last
  row of the recovery table): the pixel input's row, W burst, burst tracking and row message
  queues, rate control's job, tile, rewrite, tag, record and marker queues, tier-2's locate queue,
  and the codestream unit's read, park and zero-pass queues. A damaged TILE_START or TILE_END token
  in tier-2's token queue is not caught.
- Still unprotected: descriptor copies held in the dispatcher's slots, the registered heads of the
  engine's coefficient and MQ item queues and of the coefficient store's completion queue, and the
  data of the register slices. With the request slices voted, five of nine datapath flips changed
  the output without an event, every one in a write-data slice of the memory master or the pixel
  input, and every codestream decoded.
- Of the 40 datapath flips of the long set, 9 were run with the request slices voted and 15 on
  the RTL before. The upset injector prefers RAMs written in the last 2,000 ns, so the reorder
  buffer, outcome store, rate-control and tier-2 RAMs took few or no upsets in the campaign. Their
  protection is tested by the directed plans.
- The dispatcher's ownership and order proofs stay bounded (9 and 6 cycles), and the reorder
  buffer is proved by induction at 4 and 8 entries, not at its full 64.
- Mutants (`dv/mutants/KNOWN_ISSUES`): M08 is waived because it changes only timing.
- `.ci/run` took 63 minutes against its 30-minute aim (measured results). The coverage step,
  which builds the top-level testbench in Verilator and runs the quick set in it, and the
  acceptance quick set take most of that time.

## Documents

`doc/interface.rst` specifies the ports, registers, memory layout and event log.
`doc/coding.rst` fixes every coding choice, rate control included. `doc/units.rst` and
`doc/units/` describe the units, their protection and the recovery table,
`doc/design_review.rst` the review findings and their tests, `doc/accept.rst` the acceptance
runs, `doc/formal.rst`, `doc/coverage.rst`, `doc/ci.rst` and `doc/flow.rst` the proofs, coverage,
continuous integration and implementation flow.
