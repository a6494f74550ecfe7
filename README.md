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
| pixel input held off, four bands, lossless, 120-cycle memory, 30 % backpressure | under 1 % | 4 and 3 of about 1,090,000 cycles in bands 1 and 3, none in bands 0 and 2 (0.0004 % at most) | `test-accept` |
| pixel input held off, eight budgeted 9/7 layers, four bands at the full rate | under 1 % | 0 cycles in both runs, measured before the queue protection and the module splits | `test-accept-rate` |
| budget use, 9/7, 256 x 256, 3.75:1 and 7.5:1 | 98 % to 100 % | 99.92 % and 99.76 %, codestreams equal to the model | `test-accept` |
| budget use at 3.75:1 and 7.5:1, 9/7, 512 x 512 | 98 % to 100 % | 99.92 % to 99.98 % and 99.86 % to 100.00 %, measured before the rate unit's protection | `test-accept-rate` |
| PSNR against the floating-point model at the same budget | within 0.2 dB | -0.002 dB and -0.003 dB (256 x 256); +0.030 dB and -0.001 dB (512 x 512, before the rate unit's protection) | `test-accept`, `test-accept-rate` |
| allocation cycles per tile, eight budgeted layers, against the band-tile period | within the period | 256 x 256: 104,255 to 250,293 of 147,456, missed; 2,048 x 32 edge tiles: 282,965 to 407,973 of 147,456, missed (both measured before the rate unit's protection); unit case eight_layers 256 x 256: 102,442 | `test-accept-rate`, `test-pcrd` |
| upsets leaving the output bit-identical | at least 99.5 % | 49 of 49 in the two quick runs, which landed in queue words, queue pointers, voted words and voted bits, with no event; the 2,000-upset campaign was last run before the protection of the queues: 2,000 of 2,000, slowest tile 1.001 x | `test-accept`, `test-accept-long` |
| flips in unprotected datapath register slices | reported | 3 flips applied, all 3 changed the output without an event, and one (`datapath_003`, bit 38 of the memory master's write-address slice) left a codestream that does not decode (known issue) | `test-accept` |
| top-level plans equal to the model and decoded by ffmpeg | all | quick set: 37 plans in the simulator, all passed; the same plans in Verilator in the coverage step; long set, run in the simulator before the merge of the queue protection: every plan passed except `short_row_frames` (known issue) | `test-top`, `test-top-long` |
| directed upsets, one per SECDED store and per voted FSM state | output equal to the model, correction counted | protect_unc_rob fails (known issue); the other 34 pass: the single and double flips of the reorder buffer, pass-record, hull stack and block summary stores on the merged RTL, the segment, pass-length, prefix CRC and replay stores and the 23 voted states on the RTL before the queue protection was merged | `test-top-long` |
| tier-1 decisions per cycle, natural blocks | at least 0.8 | 0.891 | `test-engine` |
| DWT samples per cycle, 256 x 256, five levels | 0.65 needed | 0.965 (5/3), 0.943 (9/7) | `test-dwt` |
| dispatcher retirements per cycle | 1 | 200 in 199 cycles | `test-disp` |
| whole-block synthesis slack estimate at 450 MHz | no negative slack | -341 ps on the current RTL, missed: the head of the coefficient queue of each engine's context modeler (a 355-bit SECDED word decoded in the read path) into the window logic. Before the queue protection the best of two attempts was -44 ps (first -183 ps) | `synth` |
| synthesized netlist leaves reset from X with every control output known | pass | 65 passed, 0 failed | `netlist-check` |
| RTL from X, every correction flag known | pass | passes | `netlist-xstart` |
| lossless band and single voted-copy flips on the synthesized netlist | output equal to the model, every flip counted | one band: passes, 2,031 bytes equal to the model's; voted copies: output equal, but 4 corrections counted for 5 flips (known issue) | `netlist-top` |
| unit layouts: routed, DRC, slack at WC and BC, equivalence | clean, no negative slack | all ten units routed with no DRC, no negative setup or hold slack at WC and BC, and each routed netlist proved equal to its RTL, on the RTL before the queue protection and the module splits (least WC setup 42 ps in `ij2_cs`, least hold 4 ps at BC in `ij2_dwt`); `ij2_pcrd` laid out again on the current RTL: clean, WC setup 24.7 ps, BC hold 13.3 ps, proved equal; the other nine not run again | `pnr-unit-<unit>` |
| whole-block netlist proved equal to its RTL | proved | not run (known issue) | `equiv` |
| line and branch coverage | 90 % in every unit | design 99.4 % of lines and 98.1 % of branches, every unit at 97 % or more of both, every cover point hit; measured in the first CI run of the merged tree, where the FIFO testbench did not build under Verilator and three budget checks failed under Verilator, both fixed since and not yet measured again | `coverage` |
| proofs | every property proved or bounded with its depth | 8 of 8 proof files; reorder buffer by induction at 4 and 8 entries; dispatcher ownership and order bounded at 9 and 6 cycles | `formal` |
| mutants killed by their tests | all, at most two waived | 36 killed of the 40 rows that still apply (45 drawn, five lines gone after the RTL changes); M25 and M38 proved equivalent, M08 waived, M09 owes a unit case | `mutants`, `mutants-equiv` |
| `.ci/run` wall time on the 8-core development machine | 30 minutes | 3,900 s (65 minutes) for the first parallel run, on a machine shared with a whole-block synthesis and a layout; missed | `.ci/run` |

## Known issues

- Whole-block synthesis misses 450 MHz in its estimate: 341 ps short on the current RTL, on the head
  of the coefficient queue of each engine's context modeler, whose 355-bit word is now
  SECDED-decoded in the read path before the window logic. Before the queues were protected the
  block missed by 44 ps, the best of two attempts, on the quantizer of the coefficient store, and
  that run also lists the synchronized reset used as data in `ij2_t2` (92 ps) and port paths of
  under 30 ps. Every unit meets the clock in its own synthesis, several with under 10 ps to spare.
  The whole block was not laid out.
- The whole block's synthesized netlist was not proved equal to its RTL (`make equiv`): its
  synthesis for the proof was stopped after an hour on a shared machine.
- The unit layouts were last run on the RTL before the queue protection and the module splits,
  except where the measured results say otherwise.
- On the synthesized netlist, the flip of one copy of a dispatcher slot control word adds no
  correction to `COR_COUNT[5]` while the MQ, tier-2 and configuration flips add one each
  (`netlist_voted_copies` in `dv/tb/KNOWN_ISSUES`). The output is unchanged. The cause is not
  found.
- Rate control: with eight budgeted layers at the full input rate, a 256 x 256 tile that needs
  retries after its refill, and a 2,048 x 32 edge tile, take longer to allocate than their
  band-tile period (design review R3-5 and R3-6, `dv/accept/KNOWN_ISSUES`). A bounded-retry rule
  was tried in the model and not adopted, because it left a layer at 95.7 % and still took about
  215,000 cycles. Budgets of a few dozen bytes with SOP and EPH can stay below 98 % by one
  segment (`tight_markers`, `slow_growth`), and so do the layers after the fallback step of
  `key_steps` (71.6 % to 96.9 %), the same in the model (`dv/pcrd/KNOWN_ISSUES`).
- Rate control can allocate a budgeted tile again after one of its blocks gets zero passes (unit
  case `realloc`), but the codestream unit does not yet request it, so at the top level such a
  tile is coded again within its budget with its first allocation.
- `short_row_frames` (64 x 257 frames at 12 % sensor rate on four bands) holds the inputs off 6 %
  to 7 % of cycles: the third frame's SOF waits for bank 0, as the specification requires, so two
  frame banks are not enough for frames that short. The 256-wide version passes.
- A double flip inside the descriptor bits of a reorder-buffer entry retires and logs the block
  that the damaged bits name, as the specification allows, so the event names the wrong tile
  (`protect_unc_rob` in `dv/tb/KNOWN_ISSUES`). The codestream equals the model's with that block
  at zero passes and decodes.
- An uncorrectable FIFO word has a recovery action in the engines (the job is retried), the DWT
  and the coefficient store. In the pixel input, rate control, tier-2 and the codestream unit the
  word is passed on as read, without an event (last row of the recovery table).
- Still unprotected: descriptor copies held in the dispatcher's slots and datapath registers,
  including the register slices. In the acceptance run all three slice flips changed the output
  without an event, and one of them left a codestream that does not decode (`datapath_003`,
  `dv/accept/KNOWN_ISSUES`).
- The 2,000-upset campaign (`make test-accept-long`) was not run after the queues were protected
  and added to the injector's targets. Its runs now accept a logged VOTE_UNC, which two double
  flips into one configuration word raised in the last campaign.
- The dispatcher's ownership and order proofs stay bounded (9 and 6 cycles), and the reorder
  buffer is proved by induction at 4 and 8 entries, not at its full 64.
- Mutants (`dv/mutants/KNOWN_ISSUES`): M08 is waived because it changes only timing, and M09 owes
  a unit case that fills the allocator's event queue. M25 and M38 were proved equivalent with the
  equivalence tool before the rate-control split and are not proved again since.
- `.ci/run` takes longer than its 30-minute aim (measured results).
- In the last `.ci/run` of this tree the coverage step failed: the kernel ended one compile of the
  top-level coverage testbench for lack of memory, because Verilator compiled it eight files at a
  time beside the other steps, so no top-level plan ran under Verilator there. That compile is now
  held to two jobs, and the coverage step has not been run again since. The formal step of that
  run failed in the simulation of the FIFO testbench with the proof properties bound, whose upset
  phases break the fault-free contract the properties assume; that run now leaves the upsets out
  (`make formal-sim` passes, 4 of 4). Every other step passed: lint, elab, every unit test, the
  top-level quick set (37 of 37), the acceptance quick set and the mutants.

## Documents

`doc/interface.rst` specifies the ports, registers, memory layout and event log.
`doc/coding.rst` fixes every coding choice, rate control included. `doc/units.rst` and
`doc/units/` describe the units, their protection and the recovery table,
`doc/design_review.rst` the review findings and their tests, `doc/accept.rst` the acceptance
runs, `doc/formal.rst`, `doc/coverage.rst`, `doc/ci.rst` and `doc/flow.rst` the proofs, coverage,
continuous integration and implementation flow.
