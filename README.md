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

This is release 1.0, and the VERSION register reads `0x00010000`. The tests show the following
working. The known issues below name what is not built or not met, among them the whole-block
timing estimate and the allocation time of tiles only 32 rows tall.

- Lossless 5/3 path end to end: pixel input, staging, one to five DWT levels, code-block store,
  eight tier-1 engines, dispatcher, rate control, tier-2 packets, tile-parts with patched Psot,
  output. The codestream equals the reference model's byte for byte and ffmpeg decodes it to the
  input.
- Irreversible fixed-point 9/7 with the deadzone quantizer, and rate control to per-layer byte
  budgets: integer convex hulls, one histogram of the tile's hull segments over 1,024 slope bins
  from which one walk chooses the key of every layer at once, two fill passes that fill every
  budgeted layer, and at most three sizing runs with tier-2 per tile, with optional fixed-rate
  padding. A search takes the same number of passes for one layer as for eight. The model
  allocates by the same rules, so budgeted codestreams also equal the model's byte for byte.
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
  block summaries of rate control, tier-2 RAMs, the codestream unit's CRC, replay and park RAMs
  (the park queue in two copies), the event log, and the words of the FIFO queues. The heads of
  the coded queues stay coded up to their consumers (the engine's coefficient, MQ item and
  codeword beat queues, the coefficient store's completion queue, tier-2's token register, the
  codestream unit's read, write and park queues), and the reorder buffer keeps every entry as a
  code word from allocation to retirement. The engine's edge and MQ item queues also keep a
  corrected copy of their head, which is checked against the code word when the word is taken.
  The codestream packer's accumulator and saved partial beats carry one code per byte lane, and
  rate control's histogram sits in SECDED RAMs. The job words of the dispatcher's slots and the write-data slices
  of the pixel input and the memory master are coded too.
- Voted state: configuration registers with scrub, the FSM states, counters and queue pointers
  of every unit, bitwise inside single-cycle loops and by word with scrub elsewhere, the address
  and length words of the memory master's request slices, the two-entry request slice of every
  client ahead of the arbiters, its write beat stage and the routing flags of read beats and write
  responses, whole words, pointers and counts of the small queues that steer bursts, rows, jobs
  and records in the pixel input and rate control, the stage valid bits, step kinds and position
  tags of the DWT's lifting pipelines with its result routing and output credit, the engine's job
  words (by word with scrub), its slot, coder, setting and base registers and the context
  modeller's read tags, the band geometry's step decode, the coefficient store writer's job head,
  the rate allocator's beat-loss signatures, the handshake flags of the port slices at the
  block's edge, and the top's interrupt and end-of-codestream stages. Other registers that steer
  control stay plain, and `doc/accept.rst` lists them by unit. Synthesis keeps every copy in a
  flop of its own, also in the synthesized netlist, where a flip of one copy is corrected and
  counted (`netlist-top`).
- Recovery: engine watchdog with an attempt number on every result, retry on another engine and
  fencing, re-encode of a block whose copied codeword fails its CRC or cannot be read, zero passes
  after a second failure with the tile coded again (a budgeted tile is allocated again by rate
  control and emitted within its budget, or, with more than four such blocks or a damaged list
  entry, emitted from its first allocation with those blocks empty and REALLOC_SKIP logged), the
  spare-area rebuild of a tile-part after a second
  write, Psot or read-back failure with output resumed at the byte already reached, the closing
  packet of a tier-2 fault recorded in the slot, zero passes from an on-chip list for every block
  whose allocation record, layer records or hull header may hold undefined bytes after a failed
  write (and for every block of its tile when the four-entry list is full), no body read past a
  block's codeword area, no write or read past the end of the staging area in use, and an
  error on every memory client and channel tested at the top level. An uncorrectable queue word has an action in the engines, the DWT, the
  coefficient store, the pixel input's beat queues, rate control's pass-record and hull write data
  queues, tier-2's token (a damaged TILE_START is built again, and a damaged PKT_START, HDR or
  BODY token closes the tile at its own packet), item, tag, locate and event queues, and the
  codestream unit's write, read, park, zero-pass and event queues. The event queues of the
  engines, rate control, tier-2 and the codestream unit drop an uncorrectable entry and count it. Every event is
  logged with band, tile, resolution, subband and block.
- Reset: no logic uses the reset net as data. Every ready is held low by a flop of its unit that
  the reset clears, and `doc/interface.rst` gives the edge at which each port first takes a
  transfer after reset, which the reset plans check. Every output port of the block is driven
  from the flops of a port slice, its handshake flags and `irq` through the majority of three
  copies, which is the one gate after the flops. The reset synchronizer has three chains whose
  majority drives the reset tree, so a flip of one of its flops resets nothing.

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
| `make synth`, `make pnr` | synthesis, then the netlist tests of the synthesized top and the layout, sign-off and proofs of every unit (`doc/flow.rst`), outside CI |
| `make netlist-check`, `make netlist-top` | reset from X, and top-level plans, on the netlist of `make synth` |
| `make netlist-xstart` | an RTL run from X that fails on any unknown correction flag |

## Measured results

Figures measured on the current RTL, except where the row says otherwise. "The release RTL" is
the RTL of release 1.0 (commit bc44d91). The current RTL adds to it the repairs of rate control's
unwritten hull reads and zero-pass rewrites, the on-chip list of blocks whose records or hull
header could not be written with its voided slots, rate control's layer rates held in flops, the
body bound and staging area end of the codestream unit, the engine's codeword writer that keeps
the record of a codeword ending at its area end, the voted handshake flags of the port slices,
the voted interrupt and end-of-codestream stages, the triplicated reset synchronizer, the DWT's
registered output queue head and tier-2's two-cycle tile size sum, and a row that gives a figure
on the release RTL was not measured again on them.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| pixel input held off, four bands, lossless, 120-cycle memory, 30 % backpressure | under 1 % | 64 x 512 per band on the release RTL: 0 cycles in every band (66.7 % engine use, 452,165 cycles for the frame, in `.ci/run`); 128 x 512 per band, on earlier RTL: 4 and 3 of about 545,000; 256 x 512 per band, on earlier RTL: 4 of 1,089,510 | `test-accept`, `test-accept-long` |
| pixel input held off, eight budgeted 9/7 layers, four bands at the full rate | under 1 % | 0 cycles in every band of all three runs on the release RTL (256 x 256 tiles, 2,048 x 32 tiles, 16,384 x 32 strip of 2,048-wide tiles) | `test-accept-rate` |
| budget use, 9/7, 256 x 256, 3.75:1 and 7.5:1 | 98 % to 100 % | 99.20 % and 99.60 %, codestreams equal to the model | `test-accept` |
| budget use at 3.75:1 and 7.5:1, 9/7, 512 x 512 | 98 % to 100 % | 98.94 % to 99.95 % and 99.12 % to 99.96 % of the four tiles on the release RTL, codestreams equal to the model | `test-accept-rate` |
| PSNR against the floating-point model at the same budget | within 0.2 dB | -0.148 dB and +0.001 dB (256 x 256); -0.073 dB and -0.015 dB (512 x 512). The model alone, on 20 further scenes of 512 x 512: at worst -0.151 dB and -0.067 dB, lowest budget use 98.82 % and 98.14 % | `test-accept`, `test-accept-rate`, `rate-study` |
| allocation cycles per tile, eight budgeted layers, against the band-tile period | within the period | on the release RTL: 256 x 256: 33,777 to 37,949 of 147,456, met (two sizing runs each). 2,048 x 32 tiles: 83,194 to 155,570 of 147,456, two of four missed; 16,384 x 32 strip: 91,899 to 206,742, 30 of 32 tiles missed, because tier-2 holds each tile's first sizing message up to 83,791 cycles while it emits the tile before (on earlier RTL, without that wait at most 127,538). Unit testbench: eight_layers 37,192, edge_2048x32 73,978, a 2,048 x 2,048 tile 338,511 of 9,437,184 (earlier per-layer search: 102,431 and 1,076,371) | `test-accept-rate`, `test-pcrd`, `test-pcrd-rate-long` |
| upsets leaving the output bit-identical | at least 99.5 % | long set on the release RTL: 2,000 of 2,000 in ten runs (100 %), no event, no hang, slowest tile 1.006 x, targets drawn again when they held nothing; 603 stores and voted registers hit, 25 event and staging queues held no word when drawn. Quick set in `.ci/run`: 50 of 50 | `test-accept-long`, `test-accept` |
| flips in unprotected datapath register slices | reported | 400 flips on the release RTL over the registers that are neither voted nor coded, listed from the RTL by `dv/accept/dp_targets.py` (3,030 registers and stores): 394 unchanged, 6 silent (1.5 %: three 9/7 sample values of the DWT's vertical lifting, a segment beat of the coefficient store, a stage valid bit of an engine's MQ coder, tier-2's header stuffing count), none undecodable, none hung. On commit 04777bd, before the engine's and the DWT's control registers were voted, 397 unchanged and 3 silent; the flips fall on other registers in each list. Quick set: 24 flips | `test-accept-long` |
| top-level plans equal to the model and decoded by ffmpeg | all | quick set: 52 plans in the simulator, all passed in `.ci/run` on commit fe85131, with the host's engine field check, and the same plans in Verilator in the coverage step, among them the codeword area plans (`cw_area_last_beat`, `cw_area_full`, `cw_area_edge_blocks`) and the void record plans (`layer_record_fail`, `hull_header_fail`, `void_slot_overflow`, `stage_area_end`), each of which failed on the RTL before the repairs it tests; the long set's newer plans (the zero-pass and rewrite cases, the edge upsets, eight random starts of `budget_clean_corrections`) each passed alone in the simulator on the RTL before the void record repairs; the 144 plans of the long set, run whole in the simulator on the current RTL with the host's engine field check: 142 passed, and of the two that failed, `axi_hull_write` expected one PCRD_MERR a frame where the header's rewrite after the failed hull burst adds a second, as the rate control page gives it, and passes with that expectation, and `short_row_frames` is the known issue below; long set, run whole on commit 1b012da in both simulators: 171 of 175 passed in each. Of the four that failed, `four_bands_settings_long` and `short_row_frames_long` (strobes of the codestream unit's writer one beat early) and `realloc_deep_backlog` (a circular wait between rate control's record writer and the codestream unit) were fixed and pass when run alone on the fixed RTL; `short_row_frames` stays a known issue | `test-top`, `test-top-long` |
| directed upsets, one per SECDED store, queue and voted FSM state | output equal to the model, correction counted | every plan of `doc/units/tb.rst` passes, each run once in the simulator on the RTL of its last change, the newest being one copy of a port slice's ready or valid flag at the block's edge and one reset synchronizer flop in mid-frame, which failed on the RTL before those were triplicated | `test-top-long` |
| tier-1 decisions per cycle, natural blocks | at least 0.8 | 0.896 | `test-engine` |
| DWT samples per cycle, 256 x 256, five levels | 0.65 needed | 0.965 (5/3), 0.943 (9/7) | `test-dwt` |
| dispatcher retirements per cycle | 1 | 200 in 199 cycles | `test-disp` |
| whole-block synthesis slack estimate at 450 MHz | no negative slack | -40 ps on commit 53d33b9 (1,766,636 cells, 293,090 registers, 352,116 um2), missed, from the register unit's frame state into its frame counter; -16 ps at best, on commit bb04f66; -222 ps on commit 39f3ce3 before five paths were re-timed (`doc/flow.rst`). Every unit meets the clock in its own synthesis under the unit port budgets, by 1 to 36 ps | `synth`, `synth-unit-<unit>` |
| synthesized netlist leaves reset from X with every control output known | pass | 65 passed, 0 failed on the netlist of commit 53d33b9 | `netlist-check` |
| RTL from X, every correction flag known, queue flags included | pass | passes on commit 53d33b9, 2,031 bytes equal to the model | `netlist-xstart` |
| lossless band and single voted-copy flips on the synthesized netlist | output equal to the model, every flip counted | both plans pass on the netlist of commit 53d33b9: 2,031 bytes equal to the model; 2,859 bytes equal with 5 copy flips; 7 minutes, 4.0 GB | `netlist-top` |
| unit layouts: routed, DRC, slack at WC and BC, equivalence | clean, no negative slack | every unit laid out under the port clock per corner and the unit port budgets that add up to the period at all 212 borders (`make budgets`), the register unit and the DWT on commit 53d33b9, the engine, rate control and codestream unit on bb04f66, the other five on 8a10f7e with the current sign-off run again, each on the current RTL of that unit (`doc/flow.rst`): every unit routes every net with no DRC violation and has both netlists proved, and nine of ten meet setup and hold at WC and BC (least WC setup 75.1 ps, `ij2_cs`; least hold 9.2 ps, `ij2_dwt` at BC). The DWT misses WC hold by 3.7 ps, missed | `pnr-unit-<unit>`, `budgets` |
| whole-block netlist proved equal to its RTL | proved | not proved: no answer within 1,800 s (peak 10.0 GB) on an earlier netlist, stopped after 794 s on a later one, not run on the current netlist; recorded as a failure (known issue) | `equiv` |
| line and branch coverage | 90 % in every unit | design 99.6 % of lines (7,505 of 7,537) and 98.5 % of branches (2,819 of 2,862), every cover point hit, in `.ci/run` on commit fe85131 (earlier, every unit at 98.1 % of lines and 97.5 % of branches or more on commit 8f5b566); two files below the goal are listed (`ij2_dwt.v` 88.9 % of branches, `ij2_pcrd_alloc_ev.v` 87.5 % of branches) | `coverage` |
| proofs | every property proved or bounded with its depth | 9 of 9 proof files pass, the port slice added; reorder buffer (with its key copy, now held as code words) by induction at 4 and 8 entries; dispatcher ownership and order bounded at 9 and 6 cycles; the memory master's W beat order with two data and two strobe bits free and three beats in flight | `formal` |
| mutants killed by their tests | all, at most two waived | of the 60 rows that still apply (68 drawn, M69 written for the engine field of the allocator's events, nine rows whose lines are gone after RTL changes): 57 killed, M25 and M38 proved equivalent (78 s and 377 s), M08 waived. `make mutants` in `.ci/run` on commit fe85131: 57 killed (M69 by `test-pcrd` in 29 s), three survivors as listed, nine rows gone, 57 passed, 0 failed | `mutants`, `mutants-equiv` |
| `.ci/run` wall time on the 8-core development machine | 30 minutes | 1,323 s (22 minutes) on commit fe85131, every one of the 24 steps passed, 9,273 s of CPU in the steps, on a machine quiet apart from the run, met; the longest steps were the top-level quick set (1,132 s), the acceptance quick set (1,124 s) and the top-level coverage build and runs (1,040 s). On commit 5f0c066, with the same RTL, it took 2,252 s and 16,796 s of CPU, missed, and the longest steps were the acceptance quick set (2,110 s), the top-level quick set (2,080 s) and the top-level coverage build and runs (1,728 s). Each simulation of a plan uses more than one core and the steps run side by side, so plans wait on each other: `tiles_512` took 475 s in that run and 47 s alone, both on the current RTL and on commit 8ad7012, so the RTL changes did not slow the simulation. Earlier: 1,591 s on commit 2c46dc9 with three unit layouts beside it; 792 s on commit 8f5b566, the release RTL | `.ci/run` |

## Known issues

- Whole-block synthesis misses 450 MHz in its estimate by 16 ps on commit bb04f66, on the DWT's
  horizontal 9/7 lifting product, whose RTL did not change. Five paths were re-timed in the RTL
  (the register unit's frame state, the codestream unit's padding budget, the engine's block size,
  the DWT's staging reader and rate control's layer rate), which took the miss from 222 ps to
  36 ps. The worst path moves from unit to unit by a few tens of ps with any change elsewhere, so
  `make synth` still fails. Every unit meets the clock in its own synthesis under the unit port
  budgets, and the timing of the whole die adds the wire across it (`doc/flow.rst`). The whole
  block was not laid out, because it is far past 40,000 cells; each unit is laid out and proved
  alone.
- The tile message runs from rate control through the codestream unit to tier-2 in one cycle,
  because the codestream unit passes its valid, ready and data through. The port budgets split
  that cycle three ways, and each of the three units meets its share by no more than a few tens
  of ps (`syn/ij2_top.sdc`). A stage in the codestream unit would give each border a cycle.
- The logic of `ij2_top` outside the units (the port slices at the block's edge, the reset
  synchronizer, and the `u_pix_ev`, `u_eoc` and `irq` stages) has no file list of its own, so no
  unit layout covers it. It is timed only in the whole-block synthesis estimate.
- Input-to-output paths of a unit are cut from hold in the unit layouts, because the port clock is
  timed at the earliest tree arrival at their start and the latest at their end (`doc/flow.rst`).
- A block listed during an allocation, after a failed layer record write, is empty from the next
  pass on, so the tile's allocation differs from the model's allocation with that block left out.
  `layer_record_fail` therefore checks the allocation that the packet headers carry (block 0
  without passes, every layer within budget), not a model allocation byte for byte.
- In a second emission of a tile, a piece that would pass the end of the staging area is sent as
  read, so its bytes past the end are dropped and that tile-part does not decode. Only a staging
  area smaller than the tile's budget, which the layout rules forbid, can give that.
- The top-level area checker takes a codeword read that starts exactly at a block's codeword area
  as that block's own, because the codestream unit reads one block's codeword up to its area end
  and the next block's from its start. A read running past an area onto the next area's first
  byte is therefore caught only by the comparison with the model.
- The DWT's layout on the current RTL misses slow-corner hold by 3.7 ps, so `make pnr` fails. Its
  layout before the last two DWT changes met it with 4.5 ps. Every other unit passes
  (`syn/KNOWN_ISSUES`).
- The whole block's synthesized netlist is not proved equal to its RTL: `make equiv` gave no
  answer within 1,800 s on an earlier netlist, was stopped after 794 s on a later one, and was not
  run on the current netlist. It stays outside CI with that result recorded as a failure
  (`syn/KNOWN_ISSUES`). Each unit's netlists are proved in its layout target.
- Rate control at the full input rate with eight budgeted layers: tiles of 2,048 x 32 still take
  longer than their band-tile period of 147,456 cycles (two of four in `rate_throughput_2048`, 30
  of 32 in the 16,384 x 32 strip, up to 206,742 cycles), because tier-2, shared by the four bands,
  takes a tile's first sizing message only after it has emitted the tile before (design review
  R3-6, `dv/accept/KNOWN_ISSUES`). The allocation itself sends that message 4,110 to 9,696 cycles
  after the end-of-tile token. No input was held off, but in the strip the last tile-part leaves
  5.4 million cycles after the inputs end.
- Budget use of layers below the last: the rules leave some layers of multi-layer tiles below
  98 % of their reachable size when no segment in the fill window fits the room left, down to
  48.8 % in `key_steps` and 88.6 % in `eight_layers`; the model gives the same records
  (`dv/pcrd/KNOWN_ISSUES`, `dv/model/KNOWN_ISSUES`). The requirement's single-layer budgets at
  3.75:1 and 7.5:1 are met.
- Rate control's review findings R4-11 and R4-12 are fixed and tested (`lost_beat_persistent`,
  `short_after_over`), but both cases reach their condition only through sizing runs biased by the
  testbench, because no natural tile was found that does. A hull beat lost only in the rewrite of
  a fitting run or before the fallback is handled by the rules, but no test reaches it
  (`lost_beat_research` and `lost_beat_rewrite` do not reach their condition,
  `dv/pcrd/KNOWN_ISSUES`). Two sets of lost beat positions with the same CRC-32 are taken as equal,
  and a block summary word that becomes uncorrectable in the middle of a search is not signed, so
  a rewrite after it can differ from its run (`doc/units/pcrd.rst`).
- Rate control takes retired blocks through one input register. While the codestream unit holds
  the tile messages, a lossy block of a later tile can wait there for hull job room, and the
  retirement of a re-encoded block cannot enter, so that re-encode would never end. No test
  reproduces it (`dv/pcrd/KNOWN_ISSUES`).
- `short_row_frames` (64 x 257 frames at 12 % sensor rate on four bands) holds the inputs off 6 %
  to 7 % of cycles: the third frame's SOF waits for bank 0, as the specification requires, so two
  frame banks are not enough for frames that short. The 256-wide version passes.
- A voted queue word with the same bit flipped in two copies, and a write-data slice beat with two
  flips, go on as read. A flip in the corrected head copy of the engine's edge and MQ item queues
  and of the coefficient store's input queue is detected, not corrected: the engine ends
  the job with QUEUE_UNC and retries it, and the coefficient store takes its queue action. A
  parked tile message whose two copies are both damaged is used as read. The data flops of the
  port slices at the block's edge hold plain words. Datapath flops and the control registers
  that `doc/accept.rst` lists are not protected, and single flips among them can change the output
  without an event (see the datapath row above).
- The top-level host checks the engine field of every log entry, but no top-level plan logs
  VOTE_UNC, DWT_UNC, STATE_VOTE or WATCHDOG, and the top's dispatcher is built without OMITTED
  events, so a wrong engine field in those entries is not seen at the top. A wrong engine field in
  PIX_UNC, ROB_UNC, RETRY_LIMIT or FENCE entries is seen by plans of the long set only.
- Proofs: the dispatcher's ownership and order proofs stay bounded (9 and 6 cycles), the reorder
  buffer is proved by induction at 4 and 8 entries, not at its full 64, and the memory master's W
  beat order is proved with two data and two strobe bits of each client free (`doc/formal.rst`).
- Mutants (`dv/mutants/KNOWN_ISSUES`): M08 is waived because it changes only timing. M04, M09,
  M18, M19, M24, M29, M30, M34 and M36 leave the count because their lines are gone after RTL
  changes (the rate unit's allocator was rewritten, the packer's fill count and the engine's and
  the DWT's control registers are now voted).
- Voting costs area: the queues of rate control added 14,395 registers to the unit, and the
  memory master's voted client slices and write beat stage make it 3.7 times its earlier area
  (5,558 um2 against 1,496 um2, `make synth-unit-mem`).

## Documents

`doc/interface.rst` specifies the ports, registers, memory layout and event log.
`doc/coding.rst` fixes every coding choice, rate control included. `doc/units.rst` and
`doc/units/` describe the units, their protection and the recovery table,
`doc/design_review.rst` the review findings and their tests, `doc/accept.rst` the acceptance
runs, `doc/formal.rst`, `doc/coverage.rst`, `doc/ci.rst` and `doc/flow.rst` the proofs, coverage,
continuous integration and implementation flow.
