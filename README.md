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
  reorder buffer and outcome store, hull stack and block summaries of rate control, tier-2 RAMs,
  the codestream unit's CRC and replay RAMs, the event log, and the words of every FIFO queue,
  whose pointers and counts are voted.
- Voted state: configuration registers with scrub, and the FSM states, counters and queue
  pointers of every unit, bitwise inside single-cycle loops and by word with scrub elsewhere.
  Synthesis keeps every copy in a flop of its own, and a netlist test flips single copies.
- Recovery: engine watchdog with an attempt number on every result, retry on another engine and
  fencing, re-encode of a block whose copied codeword fails its CRC or cannot be read, zero passes
  after a second failure with the tile coded again, the spare-area rebuild of a tile-part after a
  second write, Psot or read-back failure with output resumed at the byte already reached, the
  closing packet of a tier-2 fault recorded in the slot, and an error on every memory client and
  channel tested at the top level. Every event is logged with band, tile, resolution, subband and
  block.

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
| pixel input held off, four bands, lossless, 120-cycle memory, 30 % backpressure | under 1 % | 4 of 1,089,510 cycles (0.0004 %) | `test-accept` |
| pixel input held off, eight budgeted 9/7 layers, four bands at the full rate | under 1 % | 0 cycles in both runs | `test-accept-rate` |
| budget use at 3.75:1 and 7.5:1, 9/7, 512 x 512 | 98 % to 100 % | 99.92 % to 99.98 % and 99.86 % to 100.00 %, codestreams equal to the model; run before the rate unit's protection was merged | `test-accept-rate` |
| PSNR against the floating-point model at the same budget | within 0.2 dB | +0.030 dB and -0.001 dB | `test-accept-rate` |
| allocation cycles per tile, eight budgeted layers, against the band-tile period | within the period | 256 x 256: 104,255 to 250,293 of 147,456, missed; 2,048 x 32 edge tiles: 282,965 to 407,973 of 147,456, missed (both run before the rate unit's protection, which adds up to about 290 cycles); 2,048 x 2,048 in the unit testbench: 1,076,417 of 9,437,184 | `test-accept-rate`, `test-pcrd-rate-long` |
| upsets leaving the output bit-identical | at least 99.5 % | 50 of 50 on the merged RTL, slowest tile 1.0 x; the 2,000-upset campaign, run before the last protection changes were merged: 2,000 of 2,000, slowest tile 1.001 x, no hang, two runs raised VOTE_UNC (known issue) | `test-accept`, `test-accept-long` |
| flips in unprotected FIFO and slice output registers | reported | 14 of 40 changed the output silently, 5 logged, 21 masked, 1 output no longer decodes. Run before the protection changes | `test-accept-long` |
| top-level plans equal to the model and decoded by ffmpeg | all | quick set: 33 plans and the loopback self-test in both simulators, 35 of 35 passed; long set: 33 plans, run on the branches that wrote them, `short_row_frames` and `axi_hull_read` failing (known issues) | `test-top`, `test-top-long` |
| tier-1 decisions per cycle, natural blocks | at least 0.8 | 0.891 | `test-engine` |
| DWT samples per cycle, 256 x 256, five levels | 0.65 needed | 0.965 (5/3), 0.943 (9/7) | `test-dwt` |
| dispatcher retirements per cycle | 1 | 200 in 199 cycles | `test-disp` |
| whole-block synthesis slack estimate at 450 MHz | no negative slack | -72 ps, the best of three attempts; missed | `synth` |
| synthesized netlist leaves reset from X with every control output known | pass | 65 passed, 0 failed | `netlist-check` |
| lossless band and single voted-copy flips on the synthesized netlist | output equal to the model, every flip counted | fails: the codestream equals the model's, but `COR_COUNT[3]`, `COR_COUNT[5]` and the interrupt become unknown (known issue) | `netlist-top` |
| unit layouts: routed, DRC, slack at WC and BC, equivalence | clean, no negative slack | all ten units clean and proved, before the protection changes; not run since | `pnr-unit-<unit>` |
| line and branch coverage | 90 % in every unit | 95.4 % and 92.9 % overall; `cs` and `pcrd` below, because their unit runs failed in that run (since fixed, not rerun) | `coverage` |
| proofs | every property proved or bounded with its depth | 8 of 8 proof files; reorder buffer by induction at 4 and 8 entries; dispatcher ownership and order bounded at 9 and 6 cycles | `formal` |
| mutants killed by their tests | all, at most two waived | 34 of the 39 rows that still apply (45 drawn: five lines are gone after the RTL changes and one fault does not build); the five survivors are listed | `mutants` |
| `.ci/run` wall time on the 8-core development machine | 30 minutes | 41 minutes, missed (the mutants and the top-level quick set take most of it) | `.ci/run` |

## Known issues

- Whole-block synthesis misses 450 MHz in its estimate: 72 ps short on the voted lane state of
  `ij2_pix`, the best figure of three attempts (235 ps, then 135 ps, then 72 ps). The same run
  also lists the synchronized reset into `ij2_t2`, timed before the layout buffers it, which the
  constraints do not yet leave out, and a few port paths between units. Every unit meets the
  clock in its own synthesis, several with under 10 ps to spare. The whole block was not laid
  out, and its netlist was not proved equal to the RTL.
- On the synthesized netlist started from X (`make netlist-top`), the codestream equals the
  model's, but `COR_COUNT[3]`, `COR_COUNT[5]` and with them the interrupt become unknown during
  the frame, so the frame-done interrupt is not seen and the voted-copy flips cannot be counted.
  An unknown value reaches the correction pulses of the tier-2, rate-control and codestream
  memories and of voted registers. The cause is not found. The RTL, started from random two-state
  values, does not show it, and the same plan passed on the netlist before the protection was
  added.
- The unit layouts (`make pnr`) were not run after the protection changes, so their figures above
  belong to the earlier RTL.
- Rate control: with eight budgeted layers at the full input rate, a 256 x 256 tile that needs
  retries after its refill, and a 2,048 x 32 edge tile, take longer to allocate than their
  band-tile period (design review R3-5 and R3-6, `dv/accept/KNOWN_ISSUES`). Budgets of a few
  dozen bytes with SOP and EPH can stay below 98 % by one segment (`tight_markers`,
  `slow_growth` in `dv/pcrd/KNOWN_ISSUES`, the same in the model). A budgeted tile whose block
  gets zero passes after a second failure is coded again within its budget, but its layers are
  not allocated again.
- A hull header read error (PCRD_MERR detail 4) and a lost block summary (detail 7) log the
  block with resolution 0 and subband 0 (`axi_hull_read` in `dv/tb/KNOWN_ISSUES`). The
  codestream is right.
- `short_row_frames` (64 x 257 frames at 12 % sensor rate on four bands) holds the inputs off 6 %
  to 7 % of cycles: the third frame's SOF waits for bank 0, as the specification requires, so two
  frame banks are not enough for frames that short. The 256-wide version passes.
- Upset campaign: two runs of the 2,000-upset campaign put two flips into different copies of one
  configuration word within one scrub round, which raises VOTE_UNC with the output unchanged, and
  the host model fails any run with VOTE_UNC (`dv/accept/KNOWN_ISSUES`). The campaign was run before
  the last protection changes were merged, and the directed uncorrectable case of each newly
  protected RAM is not written at the top level.
- Still unprotected: the FIFO queues (`ij2_fifo`) and their pointers in every unit, the pixel and
  DWT staging queues and the MQ item queue, descriptor copies held in the dispatcher's slots, and
  datapath registers. Their flips changed the output without an event in 35 % of the cases of the
  earlier datapath campaign, and one such flip left a codestream that does not decode.
- Coverage is not in CI. In its last run, before the designers' testbench fixes were merged,
  `cs` and `pcrd` were below 90 % because their unit testbenches failed under Verilator, the cover
  point `c_roi_top_plane` was never hit, and the run took 42 minutes on a loaded machine
  (`dv/coverage/KNOWN_ISSUES`).
- The dispatcher's ownership and order proofs stay bounded (9 and 6 cycles), and the reorder
  buffer is proved by induction at 4 and 8 entries, not at its full 64.
- Five mutants survive their tests (`dv/mutants/KNOWN_ISSUES`): M02 and M11 still owe a test, M08
  changes only timing, and M25 and M38 are argued equivalent but not proved with an equivalence
  tool.
- Port lists: the units with ANSI port lists read the shared definitions at file scope
  (`ij2_defs_unit.vh`), a SystemVerilog compilation-unit feature that every tool of the flow
  accepts. `ij2_cs` and the rate-control modules keep non-ANSI port lists, and the dispatcher,
  engine and memory master keep literal port widths. `ij2_cs.v`, `ij2_t2.v` and the rate-control allocator, pass and hull modules are
  still past the 600-line guide.
- `.ci/run` took 41 minutes in a fresh clone on the 8-core development machine, past its
  30-minute aim.
- Selective arithmetic-coding bypass is not supported, and COD never signals it.
- The top-level long set was not run as a whole on the merged design; its plans were run on the
  branches that wrote them, and the recovery plans again on the merged design.

## Documents

`doc/interface.rst` specifies the ports, registers, memory layout and event log.
`doc/coding.rst` fixes every coding choice, rate control included. `doc/units.rst` and
`doc/units/` describe the units, their protection and the recovery table,
`doc/design_review.rst` the review findings and their tests, `doc/accept.rst` the acceptance
runs, `doc/formal.rst`, `doc/coverage.rst` and `doc/flow.rst` the proofs, coverage and
implementation flow.
