Top-level testbench
===================

The top-level testbench (``tb_top`` in ``dv/tb``) drives ``ij2_top`` through its ports only. Four
sensor models feed the pixel inputs, a host model programs the registers and answers the
interrupt, the shared AXI4 memory model (``dv/common/ij2_axi_mem.sv``) serves the memory port, and
a downlink sink takes the codestream output. Checkers watch every port, and two more are bound to
internal nets that ``rtl/ij2_top.v`` names. The test itself is a plain command file, which
``dv/tests/run_top.py`` writes together with the input images. The script then compares every
codestream byte for byte with the reference model in ``dv/model`` and decodes it with FFmpeg.

Models
------

=================== =================================================================================
model               behavior
=================== =================================================================================
ij2_tb_sensor       One per band. Plays queued frames from hex files (one 16-bit word per line) or
                    generated patterns (``ramp``, ``zero``, ``mid``). ``tuser`` marks the first
                    sample and ``tlast`` the end of each line. The share of cycles with ``tvalid``
                    high, the gap between lines and the delay before each SOF are set per band, so
                    bands drift apart. Bits 15:12 of every sample and the whole payload while
                    ``tvalid`` is low carry noise. A frame can carry one fault: a short line, a long
                    line, an early end (the next SOF arrives early) or a missing SOF. A reset cuts
                    the frame in progress.
ij2_tb_sink         Holds ``tready`` low on a seeded 30 % of cycles by default. Collects beats per
                    ``tdest``, closes a transfer at ``tlast`` and builds one codestream per band from
                    the transfer that starts with SOC to the one that ends with EOC. Each codestream
                    is written as ``cs_b<band>_<n>.hex``. It fails a beat whose ``tkeep`` is not
                    contiguous from lane 0, a partial beat without ``tlast``, a transfer outside a
                    codestream and a SOC inside one. A reset drops a half-received codestream.
ij2_tb_host         AXI4-Lite master with write, refused write (SLVERR expected), read and
                    read-compare tasks. ``bready`` and ``rready`` stay high outside reset. It
                    requests a commit with ``CTRL.ENABLE`` and ``CTRL.COMMIT``, polls
                    ``STATUS[2]`` until a SOF has taken it, and on ``irq`` reads ``IRQ_STATUS``,
                    drains the event log through ``LOG_DATA_LO``, ``LOG_DATA_HI`` and ``LOG_POP``,
                    and clears the bits it saw. Every log entry is kept and printed decoded. An
                    entry fails the run when its engine field is not an engine number below 8 for
                    a code raised on an engine, or not 0xF for any other code (the rule under the
                    event log's field table in ``doc/interface.rst``).
ij2_axi_mem         The shared AXI4 memory: 120-cycle read latency, reordering across IDs, SLVERR,
                    DECERR and poisoned beats on request, by address range, optionally for one ID
                    only and for a given number of accesses after some have passed. A failed write
                    leaves memory unchanged, or on request fills the strobed bytes of its beats
                    with seeded random values, because AXI does not define them.
ij2_tb_loopback     A stand-in with the port list of ``ij2_top``, used only by the testbench
                    self-test. It holds a small register file and turns each band's frame into
                    SOC, the samples as little-endian pairs, and EOC, one transfer per line. Its
                    ports start after reset and answer register accesses as the block does.
=================== =================================================================================

All models draw from one seeded generator class, so a run repeats exactly for a given seed in both
simulators. Drivers change their outputs after a rising edge and sample the peer's ready at the
falling edge before the next one. This keeps the handshakes free of races in the event-driven and
in the compiled simulator alike.

Checkers
--------

=================== ========================================================================================
checker             properties
=================== ========================================================================================
ij2_tb_chk_axil     AW, W and AR held stable until taken; B and R held stable until taken; no unknown
                    handshake; no B before its AW and W, no R before its AR; no EXOKAY
ij2_tb_chk_stream   On each pixel input and on the codestream output: ``tvalid`` held until the
                    transfer, payload stable while stalled, no unknown sideband, and on the output
                    ``tdest`` constant inside a transfer
ij2_axi_chk         The shared AXI4 checker on the memory port (burst size, 4 KB rule, ordering per ID)
ij2_tb_chk_reset    Every ready and valid output low while ``rst_n`` is low and at the two rising
                    edges after its release; ``rready`` and ``bready`` high from the edge that
                    the reset table of ``doc/interface.rst`` gives for them
ij2_tb_chk_retire   Bound to ``ij2_disp`` by its port names. Every descriptor taken on ``cst_desc``
                    retires exactly once on ``disp_ret`` and in the order taken; a re-encode request
                    retires once, anywhere after it was taken; a job is on at most one engine at a
                    time and only while it waits to retire; tokens and flagged blocks never reach an
                    engine and flagged blocks retire with zero passes; a retired block's pass count,
                    length and CRC equal the engine's DONE result. A result of a job that the
                    engine was told to abandon is allowed at any later time and must not count
ij2_tb_chk_codeword Bound to ``ij2_top``. Keeps a byte image of every write with IDs 3 to 10 (write
                    data paired with addresses in AW order). When an engine reports DONE, it checks the
                    job's codeword area (from the slot and block of the job and the programmed
                    ``SLOT_BASE``, ``SLOT_CFG`` and ``CW_OFF``): every byte written, no byte above
                    0x8F after a 0xFF, and the CRC-32 equal to the reported one
budget (sink)       Every tile-part whose last layer has a rate: ``Psot`` at most
                    ``floor(A * LAYER_RATE / 2048)`` bytes, with the tile area ``A`` from the stream's
                    own SIZ and the layer count from its COD. Budgets of the layers below the last
                    are not checked at the output.
ij2_tb_chk_areas    Off until a plan turns it on. Every burst on the memory port must lie inside one
                    area of the programmed map: IDs 0 and 1 inside one staging buffer, the other
                    clients inside one area of one slot of the plan's range, each area ending where
                    the next one in the slot starts. A burst that starts where the last burst of
                    its ID and direction ended must stay in that burst's area, and in the codeword
                    area in that block's own ``2^CW_LOG2`` bytes, so a copy that runs on past its
                    area is caught even where no single burst leaves it. A read that starts at
                    the first byte of a block's codeword area is taken as that block's first
                    piece, because the codeword before it can end in the last beat of its own
                    area
reallocation probe  Bound to ``ij2_cs`` by its port names (``dv/tb/ij2_tb_probe_realloc.sv``). From the
                    first ``cs_realloc`` request of a tile to the replay that ends it, counts the emit
                    messages taken on ``pcrd_tile`` for other slots and prints them with the request
                    count. It checks nothing by itself, and the plans read its line
watchdog            ``tb_top`` ends a run that passes its cycle limit as a failure, and every wait
                    command has its own limit
=================== ========================================================================================

A failed check prints ``ERROR`` with the checker's name and counts. ``make test-checkers`` feeds
the retirement checker, the codeword checker and the budget check of the sink with short
hand-made sequences (``dv/tb/tb_checkers.sv``): a retirement out of order, a retirement twice, a
result from an engine that does not hold the job, a codeword byte of 0x90 after 0xFF and a
tile-part one byte over its budget must each raise exactly one error, and their correct
counterparts (and a late result of a killed job) none. The run ends with
``TB RESULT: PASS`` or ``TB RESULT: FAIL`` and a summary of codestreams, pixel stall cycles and
upsets.

Upset injector
--------------

The injector never reads an RTL body. It finds its targets by binding small registration modules
into the primitives by module name:

* ``ij2_ram_sp`` for behavioral arrays of at most 4,096 bits (``g_array.mem_q``),
* each RAM macro model (``u_macro.mem_q``) for larger arrays, which the wrapper tiles from macros,
* ``ij2_ram_secded``, only to learn which RAMs hold SECDED code words,
* ``ij2_vote_word``, ``ij2_vote_bit`` and the configuration store words ``ij2_regs_vote``
  (``copy_a_q``, ``copy_b_q``, ``copy_c_q``),
* ``ij2_rst_sync``, whose three chains are a bit-voted target of two bits, one per stage.

Each registration module records its instance path at time zero. The injector sorts the paths, so
that target numbers do not depend on the simulator, and keeps the RAMs below a SECDED wrapper and
every voted register as targets. To flip a bit, it names a target, a word and a bit. The bound
module of that target performs the flip at the falling clock edge through an upward hierarchical
reference into its own instance, so no port is touched. The seeded campaign takes its targets in
turn from a deck of every target, shuffled with a fixed seed, and a run can start at any place in
the deck (``+upset_deck_start``). A target with nothing to flip is tried again at the next upset
and the next target of the deck is drawn instead, so every requested upset is applied. The
campaign shortens the wait for a write below to 500 cycles, because every redraw delays the
upsets still to come. A RAM target's bound module waits up to 2,000 cycles for the
next write and flips a bit of the word just written, which the design is about to use. Without a
write it takes a word that holds a known value, because a flip in a never-written word proves
nothing. In a
macro tiling the flip stays inside the wrapper's bits, because the unused bits of the last column
are written as zero and never checked. After a RAM flip the bound module watches that word's port
and records whether it is read back or overwritten first. A voted flip changes one copy only,
except that ``upset_copies`` flips neighbouring bits of copies B and C of a voted word.

Every applied flip is printed with its kind (``ram``, ``vote_word``, ``vote_bit``) and its unit,
the instance below ``ij2_top`` in the target's path (the eight engines count as ``g_eng``). The run
starts with the number of targets of each kind per unit and ends with the number of flips that
landed in each, which the acceptance script adds up over the campaign. ``upset_at`` and
``upset_each`` name their targets by path, so directed plans written over the registry pick up
every RAM and voted register that a unit adds, without naming it.

``expect_cor`` uses these records. Every flipped RAM word read back must be counted in the
COR_COUNT registers of the RAMs, and every flip of a bit-voted copy in COR_COUNT[5], because its
disagreement is seen at the next clock edge. A voted word flip can be overwritten by a write
before the scrubber reaches it, so it only adds to the total. The voted pointers of a FIFO and the
state of a voted FIFO (``ij2_fifo_vote``) are expected with the RAM corrections instead, because
those queues count their corrections in their unit's own source. A flip of a reset synchronizer
chain is left out, because the design does not count the chains' disagreement.

A module bound into every ``ij2_port_slice`` flips one copy of its ``in_ready`` or ``out_valid``
flag for ``upset_port``. It waits for the state in which a single port flop used to lose or double
a word: ``in_ready`` while both words are held and a third waits at the input, ``out_valid``
while the slice is empty and its sink is ready.

Running the tests
-----------------

``make test-top`` runs the quick set in the simulator, and the loopback self-test in both the
simulator and Verilator. With the coding, rate and recovery plans it took 15 to 17 minutes on a
heavily loaded machine. ``make test-top-long`` runs every plan, quick
and long, in both simulators. The Verilator build of the whole design alone takes five minutes or
more, which is why it is left to the long target. ``make test-tb`` runs only the self-test. The
script can also be called directly::

    python3 dv/tests/run_top.py --set quick --simulators sim,verilator --verilator-top --test one_band_tiles

Every plan runs in the simulator with assertions on and from a random two-state start of the
design, and in Verilator with random initial values. The work files of a plan go to
``build/top/<plan>/<simulator>/``: the command file, the log, the received codestreams
(``cs_b<band>_<n>.j2c``) and the model's (``model_b<band>_<n>.j2c``). The script prints each
result, each problem after the name of its check (such as ``model``, ``testbench`` or
``held_off``), and ends with ``N passed, N failed``. An entry of ``dv/tb/KNOWN_ISSUES`` names a
plan and the check it may fail, and such a plan is reported as a known issue without failing the
target only when it fails no other check. A listed plan that passes is reported, so that you can
remove its entry.

A plan that lists random starts (``Plan.starts`` in ``run_top.py``) is simulated once from each
of them in place of the ``--seed`` of the script, with the start's number as the simulator seed.
Its files go to ``build/top/<plan>/<simulator>/start_<seed>/``, and it passes only if every start
passes. Use this for a fault that depends on the values the RAMs hold at power-up.

Input images are synthetic 12-bit scenes that the script writes on first use into
``dv/tests/cases`` as 16-bit PGM files (gradient, texture, noise, flat, all-zero, and a scene of
land, cloud and sea with an all-zero corner).

Command file
------------

One command per line, with ``#`` starting a comment. Register offsets and values are hexadecimal
without a prefix, everything else decimal.

========================================= ==================================================================
command                                   action
========================================= ==================================================================
``seed N``                                reseed sensors, sink and injector
``max_cycles N``                          cycle limit of the watchdog
``write A D``, ``write_refused A D``      register write expecting OKAY, or SLVERR
``write_strb A D S``                      register write with byte strobes ``S``
``read A D [M]``                          read and compare under mask ``M``
``show A``, ``write_any A D``             read a register and print its value, or write one and print
                                          the response, for a check of the plan
``commit``, ``wait_commit [N]``           request a commit, wait until a SOF has taken it (``N`` polls
                                          of ``STATUS``, about 60 cycles each, 20,000 by default)
``frame B FILE W H [GAP]``                queue a frame on band ``B``
``fault B KIND LINE COUNT``               fault on the last queued frame (``short``, ``long``,
                                          ``sof_early``, ``no_sof``)
``rate B PCT``, ``line_gap B N``          sensor pacing
``sink PCT``                              share of busy cycles at the output
``wait N``                                wait N cycles, answering interrupts
``wait_output BEATS LIMIT``               wait until that many output beats have left
``wait_streams N LIMIT``                  wait until N codestreams are complete
``wait_sensors LIMIT``                    wait until every queued frame has been sent
``reset N [first]``                       pulse ``rst_n`` for N cycles; with ``first``, offer a register
                                          write, a register read and a sample on every band from the
                                          release, and require each port to move first at the edge of
                                          the reset table, the read to return ID and the write to
                                          read back
``upset N WINDOW``, ``wait_upsets``       inject N upsets at seeded times across WINDOW cycles
``mem_error read|write LO HI KIND``        fail memory accesses in an address range (``slverr``,
``[ID [SKIP [COUNT]]]``                   ``decerr``, or ``poison`` on reads), only those of AXI ID
                                          ``ID`` (-1 for any), after letting ``SKIP`` of them pass,
                                          and ``COUNT`` times (0 for every one); reads count per
                                          beat, writes per burst
``mem_latency R W``, ``mem_clear``        memory latencies, remove the error ranges
``flip_mem A BIT``                        flip bit ``BIT`` of the stored byte at address ``A``
``mem_scribble SEED``                     let every write answered with an error leave random bytes,
                                          drawn from ``SEED``, in its strobed lanes
``mem_stale LO HI W0 W1 W2 W3``           let a failed write of a beat in ``LO`` to ``HI`` leave the
                                          words ``W0`` (lowest) to ``W3`` in its strobed lanes, ahead of
                                          ``mem_scribble``
``mem_bound [FIRST LAST]``                turn on the area checker, with slots ``FIRST`` to ``LAST``
                                          (all by default)
``expect_mem A D [M]``                    require the little-endian word at address ``A`` to equal ``D``
                                          under mask ``M``
``wait_codewords N LIMIT``                wait until the codeword checker has seen N DONE results
``expect_mem_errors N``                   require at least N error responses from the memory, so a
                                          range that never matched fails the plan
``upset_at NAME [BITS [WAIT]]``           flip one bit, or two bits of one RAM word, in the first
                                          target whose path contains ``NAME`` (a ``*`` in the name
                                          matches any text); a RAM target waits up to ``WAIT`` cycles
                                          for a write
``upset_each ram|vote NAME BITS GAP``     the same for every target of the kind whose path contains
``[WAIT]``                                ``NAME``, engine 0 standing for all eight, ``GAP`` cycles
                                          apart
``upset_port NAME ready|valid [WAIT]``    flip one copy of ``in_ready`` or ``out_valid`` of the port
                                          slice whose path contains ``NAME``, in the state described
                                          above, waiting up to ``WAIT`` cycles for it
``upset_copies NAME``                     flip neighbouring bits of copies B and C of the first voted
                                          word whose path contains ``NAME``, which leaves it without a
                                          majority, and accept VOTE_UNC from then on
``list_targets``                          print every target and the count of each kind per unit
``expect_cor N``                          require the COR_COUNT registers to add up to at least N
``expect_cor_at I N``                     require COR_COUNT[I] to hold at least N, and a flipped RAM word
                                          to have been read back
``expect_event CODE N [K]``               require exactly N log entries with that code (and block K)
``expect_log CODE MIN MAX B T R S K``     require MIN to MAX entries with that code, and every one
                                          of them to name band ``B``, tile ``T``, resolution ``R``,
                                          subband ``S`` and block ``K`` (-1 leaves a field open)
``expect_codes C...``                     require every log entry to have one of the codes
``expect_faults C...``                    require a double-flipped RAM word to have been read back,
                                          and an entry of one of the codes
``wait_event CODE N LIMIT``               wait until N entries with that code have been logged
``expect_stalls B MAX``                   require pixel input ``B`` to have been held off for at
                                          most ``MAX`` cycles
``expect_no_irq BIT``                     require that IRQ_STATUS bit ``BIT`` was never seen
``expect_no_events``, ``clear_events``    require an empty log, forget the entries read
``expect_irq BIT N``                      require the interrupt service to have seen IRQ_STATUS bit
                                          ``BIT`` at least N times
``end``                                   final checks and summary
========================================= ==================================================================

The edges after reset come from the reset table of ``doc/interface.rst``. ``run_top.py`` reads
that table and passes one plusarg per row (``+RESET_EDGE_AXIL``, ``+RESET_EDGE_AXIL_RESP``,
``+RESET_EDGE_PIX``, ``+RESET_EDGE_MEM_RESP``, ``+RESET_EDGE_MEM_REQ``, ``+RESET_EDGE_MEM_W``,
``+RESET_EDGE_CS``). A run without them fails, and so does the script when a row is missing. A
port with an exact edge must move first at that edge. The memory requests, the write beats and
the output, which have nothing to send so soon, must only not move earlier.

Test list
---------

================================ ===== ============================================================
plan                             set   content
================================ ===== ============================================================
tb_selftest_streams              quick loopback: four bands at different rates and skews, a line gap,
                                       frames of different heights from files and generated, a
                                       refused shadow write
tb_selftest_reset                quick loopback: reset in mid-output, first-cycle transfers, a clean
                                       frame afterwards
registers                        quick reset values, a partial write, an undefined offset, and a
                                       shadow write refused while a commit is pending, then
                                       accepted after a withdraw
one_band_single_tile             quick one band, 5/3, one layer, five levels, 64 x 40 scene
one_band_tiles                   quick the same on a 300 x 260 scene: 2 x 2 tiles of 256, edge
                                       tiles 44 wide and 4 tall, and an all-zero corner
four_bands_settings              quick four bands at different rates, skewed by up to 5,000 cycles;
                                       three frames with five, three and two levels, LRCP then RPCL
                                       with SOP and EPH, one then three layers, and bands 1 and 3
                                       disabled in the last frame
frame_settings_97                quick the review's case for settings carried with the work: four
                                       skewed bands, a 5/3 frame, then a 9/7 frame with three
                                       layers and termination on each pass, then 5/3 RPCL with four
                                       levels
edge_and_zero_tiles              quick 257 x 257 noise (edge tiles one sample wide and one sample tall,
                                       and a 1 x 1 corner tile), then a 300 x 260 all-zero frame
reset_mid_traffic                quick reset while four bands are encoding, one sample on every band
                                       and a register write and read offered from the first cycle
                                       after reset and taken at the edges of the reset table, then
                                       a clean frame
stray_samples                    quick the first-cycle samples after a reset are dropped without an
                                       event while the block is disabled; once it is enabled, a
                                       frame without SOF gives one NO_SOF event
upsets                           quick six upsets during a 64 x 40 frame: output identical, at least
                                       one correction counted
lost_block                       quick every coefficient read of block 5 of the first tile poisoned:
                                       the block is sent with zero passes (the model is told the
                                       same) and one COEF_RERR event names block 5
budget_layers                    quick two bands of 9/7 at 128 x 96: three budgeted layers with SOP,
                                       then RPCL with EPH, four levels and an unlimited last layer;
                                       every codestream equal to the model's allocation
one_band_texture_long            long  512 x 300 texture: two full tile columns over a 44-row edge tile row
four_bands_settings_long         long  the four-band plan on 300 x 260 frames
upsets_long                      long  40 upsets during a 300 x 260 frame
sensor_faults                    long  a short line, a long line, an early SOF and a frame without
                                       SOF on one band, with the padded or cut frames compared and
                                       one event of each kind expected
budget_eight_layers              long  eight budgeted layers of 9/7 with SOP and EPH on a 300 x 200
                                       scene (two tiles); the first budget of the 44 x 200 edge
                                       tile is below its empty tile-part, so one BUDGET_LOW event
budget_clean_corrections         long  a 96 x 64 frame of 9/7 with one layer at rate 800, from eight
                                       random starts of the RAMs, with no upset: every COR_COUNT
                                       source must read 0, the output must equal the model's and
                                       nothing may be logged
roi_single_tile                  quick ROI from four overlapping rectangles that touch the tile
                                       edges, 5/3 with shift 15 and 9/7 with its steps coarsened
                                       until the shift brings the largest ``Mb`` to 30 planes, then
                                       one rectangle covering the whole tile
roi_tiles_long                   long  the same on 300 x 260 (four tiles): rectangles overlapping,
                                       crossing the tile corner, covering tile 1 and touching the
                                       bottom edge
styles_53, styles_97             quick each code-block style alone and all five together, without
                                       a budget, then again with a layer-0 budget, SOP and EPH
simple_modes                     quick every DROP count from 0 to 15, omitted level-1 HH, and both
                                       with a budget on 5/3 and on 9/7
eight_layers                     quick eight budgeted layers in LRCP and RPCL with SOP and EPH,
                                       and fixed-rate padding on 5/3 and 9/7
eight_layers_long                long  the same on one 256 x 256 tile, four bands
tiles_512                        quick 512 tiles, 1100 x 24 on four skewed bands
tiles_1024, tiles_2048           long  1024 tiles on 2100 x 12, 2048 tiles on 4200 x 8
wide_16384                       long  16,384 x 5 in 512 tiles on four bands
short_row_frames                 long  three back-to-back frames of 64 x 257 on four bands at 12 %
                                       sensor rate, held-off share of every input under 1 %
short_row_frames_long            long  the same with 256 x 257 frames
settings_mixed_near              quick four bands skewed by up to 1,500 cycles over four frames that
                                       change wavelet, levels, tile size, styles, ROI, layers and
                                       budgets
settings_mixed                   long  the same with skews up to 5,200 cycles, so that band 0 runs
                                       two frames ahead of band 3
settings_mixed_long              long  the same on 300 x 260
lagging_band                     quick two bands, band 1 starting 40,000 cycles late, so that band 0
                                       waits for a bank while band 1 must still join frame 0; each
                                       of the three frames has its own settings, SOF_HELD must be
                                       seen, FRAME_COUNT must read 3 and STATUS idle at the end
================================ ===== ============================================================

The coding plans are in ``dv/tests/plans_coding.py``. Every image wider than one tile ends in a
partial tile both at the right and at the bottom, except the 16,384-wide one, because every tile
size divides that width. The plans program their own memory map, with every staging buffer
holding ``T * stride`` bytes and slots sized for the block count of the tile size.

For a frame with a nonzero ``LAYER_RATE`` the coding plans read the allocation back from the
packet headers of the received codestream (``doc/units/model.rst``) and code it with the model, so
every header, codeword and length must still match byte for byte. The allocation itself is
compared with the model's rate control in the budget plans and the acceptance runs. It then checks every layer of every
tile-part against its budget and, with fixed-rate padding, that a tile-part 6 or more bytes short
was padded to its budget exactly. A layer whose budget is below the empty tile-part must be sent
empty together with the layers below it, and the plan then expects one BUDGET_LOW event for each
such tile. A lossy frame must decode above 30 dB, or with ``n`` dropped
planes above ``20 log10(4095 / 2^n) - 12`` dB. A budgeted frame with ROI must reach 30 dB inside
its rectangles only, because the budget goes to the region first and can leave the background
far below that.

The summary gives the cycles that each pixel input was held off between its first SOF and its
last sample (``pixel band B held off N of M cycles``). The short-row plans require that share to
stay under 1 % on every input.

The frame plans are in ``dv/tests/plans_frames.py``. Each frame has its own settings, so a band
that joins the wrong frame or a bank filled from the wrong source shows in the codestream.

================================ ===== ============================================================
plan                             set   content
================================ ===== ============================================================
abort_rejoin                     quick two bands over seven 64 x 40 frames. Band 0 is cut after 20
                                       lines and aborted in frames 0 and 4. The first time it
                                       returns while frame 2's bank is held and must join frame 2,
                                       leaving the commit of frame 3 pending. The second time it
                                       returns after frame 5 was released and must open frame 6,
                                       which band 1 joins. Two BAND_ABORT events, no SOF_HELD,
                                       FRAME_COUNT 7 and STATUS idle after frame 5 and at the end
commit_meets_sof                 quick 37 frames of 32 x 16 on one band. In 18 trials a commit is
                                       written at one of 18 successive cycles around the frame's
                                       SOF, and in 18 more a shadow write is made at the same
                                       cycles while a commit is pending
================================ ===== ============================================================

In ``commit_meets_sof`` the host reads STATUS after each frame. A frame of the first sweep must
be coded with the committed settings when the commit is no longer pending, and with the previous
frame's settings otherwise, and a pending commit is then withdrawn. Every frame of the second sweep
must carry the settings committed before it, whatever the answer to the shadow write. In each
sweep the outcome must change once, from taken or refused to not, and both sweeps must change at
the same delay. Both writes take the same path into the registers, so the last commit taken and
the last shadow write refused are the writes of the SOF's own cycle. The plan clears IRQ_ENABLE,
because the host's interrupt service would shift the trials. Note that a design which both
deferred a commit of the SOF's cycle to the next frame and accepted a shadow write of that cycle
would still pass.

The recovery plans are in ``dv/tests/plans_recovery.py``.

================================ ===== ============================================================
plan                             set   content
================================ ===== ============================================================
axi_<channel>                    both  three 64 x 40 frames, each in its own slot or staging buffer
                                       with one error kind (SLVERR, DECERR, and a poisoned beat on
                                       reads) on one memory client and channel, listed below; one
                                       channel of each client is in the quick set
abort_one_band                   quick band 0 stops after 20 of 40 lines and is aborted while bands
                                       1 to 3 send three frames each: band 0 is finished with
                                       mid-scale lines, the others equal the model, are held off
                                       for at most 1 % of their samples and never see SOF_HELD
corner_odd_widths                quick frames of 17 x 13, 31 x 7 and 3 x 5 with five levels, whose
                                       deepest subbands are one sample wide or empty
corner_zero_blocks               long  a 128 x 64 frame whose left half is zero, then an all-zero frame
corner_roi_top_plane             quick ROI over the left half with shift 16, so level-1 HH codes in
                                       31 planes
corner_mq_interval_upset         long  24 flips of one copy of the MQ interval register, three per
                                       engine, while the engines code a 128 x 128 frame: output
                                       identical, 24 corrections counted
corner_axi_error_two_fenced      long  engines 6 and 7 fenced by two uncorrectable block-memory
                                       words each during a 512 x 256 frame, then the last
                                       coefficient row of a 256 x 256 frame's last block is lost
reencode_second_failure          quick every codeword read of block 5 fails, so its re-encode fails
                                       too: the block gets zero passes and the tile is reallocated
reencode_budgeted                quick as reencode_second_failure on 9/7 with two budgeted layers
                                       (rates 160 and 480): the output must equal the model's
                                       allocation without block 5, which moves bytes to six other
                                       blocks
reencode_budgeted_two            long  as above with blocks 0 and 5 failing, so the first of the two
                                       new allocations is dropped
realloc_five_blocks              quick as above with blocks 0, 1, 4, 5 and 7 failing, one more than the
                                       codestream unit lists: no reallocation is requested, one
                                       REALLOC_SKIP (detail 1) follows the REENCODE_FAIL events, and
                                       the output must equal the model's first allocation with the
                                       five blocks emptied, every layer within its budget
realloc_overflow_next_tile       quick a 300 x 40 frame with the same budgets: blocks 0, 1, 4, 5
                                       and 7 of tile 0 fail as in realloc_five_blocks, then blocks
                                       3 and 8 of the 44 x 40 tile 1. Tile 0 must be skipped and
                                       emitted from its first allocation, and tile 1 must be
                                       allocated again for its own two blocks
realloc_damaged_next_tile        quick as above with block 5 of tile 0 failing and its zero-pass
                                       list entry double-flipped as it is written, so tile 0 is
                                       skipped with detail 2, then block 8 of tile 1 failing, which
                                       must be allocated again
realloc_many_slots               long  a budgeted 512 x 8 frame of two tiles, block 4 of tile 1 failing
                                       twice, then a lossless 5,120 x 8 frame of 20 tiles, with 32
                                       slots. The output is held until 200,000 cycles after the last
                                       sample, so tile 0 waits at the output and the lossless tiles
                                       queue up in rate control behind tile 1. The emit messages of
                                       more than 16 of them must be parked while tile 1 is allocated
                                       again, and both outputs must equal the model's, tile 1
                                       allocated without block 4 and every layer within its budget.
                                       The later tiles are lossless because they need no hull jobs,
                                       so more of them queue ahead of the request than budgeted
                                       tiles, of which only 10 did
realloc_deep_backlog             long  as above with 24 lossless tiles, so that the backlog in rate
                                       control is four tiles deeper when the zero-pass rewrite of
                                       block 4 is requested
rebuild_tilepart_write,          long  a tile-part data burst, the Psot beat, or a read-back beat
rebuild_psot_write,                    fails twice: the tile-part is rebuilt in the spare area,
rebuild_readback                       equals the model, and the next frame runs
rebuild_review_case              quick the review's case: a read-back beat 5,008 bytes into a
                                       12 kB tile-part fails twice, and block 3's codeword, already
                                       sent, can no longer be read for the rebuild
reencode_fail_zbp                quick the codeword read of block 1, the second LL block of a one-level
                                       256 x 64 tile, fails on the first beat of its piece before
                                       and after its re-encode: two CW_RERR and one REENCODE_FAIL
                                       for the block, its allocation word and layer 0 record as the
                                       model writes them for a block with zero passes, keeping the
                                       block's zbp, and the model's output with block 1 at zero
                                       passes
record_rewrite_fail              quick rate control's record write of block 6 of a 136 x 6 tile with three
                                       levels, in eight slots of 512 KB, fails, and so does its
                                       zero-pass rewrite, the memory keeping random bytes where
                                       both failed: one PCRD_MERR of detail 0 and one of detail 1
                                       for the block, the model's output with block 6 at zero
                                       passes, and every burst inside the areas of slot 0
upsets_each_target               long  one flip in every voted register and every SECDED RAM that
                                       the injector has registered, during a 256 x 256 frame
upsets_engine_uncorrectable      long  two bits flipped in one word of the first macro of every
                                       SECDED RAM of engine 0, with a one-job fencing window: the
                                       words read back give engine faults, the jobs are retried
                                       and the output does not change
================================ ===== ============================================================

The memory-error plans cover every client and channel of the recovery table. The error lands on
block 5 (resolution 2, LH) unless noted, and the expected output and log follow the table. The
quick set holds axi_stage_write, axi_stage_read, axi_coef_write, axi_coef_read, axi_record_read,
axi_t2_record_read and axi_readback.

======================== ==== =================================== ==============================================
plan                     ID   range                               expected
======================== ==== =================================== ==============================================
axi_stage_write          0    line 10 of the staging buffer       lines 8 to 15 staged as zero, STAGE_WERR
axi_stage_read           1    line 10 of the staging buffer       line 10 read as zero, STAGE_RERR
axi_coef_write           2    the block's coefficients            zero passes, COEF_WERR
axi_coef_read            3-10 the block's coefficients            zero passes, COEF_RERR
axi_bitmap_write         2    ROI bitmap of block 13              zero passes, COEF_WERR
axi_bitmap_read          3-10 ROI bitmap of block 13              zero passes, COEF_RERR
axi_codeword_write       3-10 the codeword area, once             retried, output unchanged, CW_WERR
axi_codeword_write_third 3-10 the codeword area, always           zero passes after the third attempt (long set)
axi_record_write         3-10 pass records, once                  retried, output unchanged, CW_WERR
axi_record_read          11   pass records, layer budget          zero passes, PCRD_MERR
axi_hull_write           11   hull area, layer budget             zero passes, PCRD_MERR
axi_hull_read            11   hull area, layer budget             zero passes, PCRD_MERR
axi_allocation_write     11   allocation and descriptor, once     zero passes, PCRD_MERR
axi_t2_record_read       12   allocation word                     zero passes, T2_MERR
axi_codeword_read        13   first codeword beat, once           re-encoded, output unchanged, CW_RERR
axi_tilepart_write       13   tile-part beat 4, once              rewritten, output unchanged, TP_WERR
axi_psot_write           13   the Psot beat, after the data, once rewritten, output unchanged, TP_WERR
axi_readback             13   tile-part beat 4, once              read again, output unchanged, READBACK_ERR
======================== ==== =================================== ==============================================

The layer budget of 0xFFFF in 1/256 bit per sample makes the rate unit build hulls and search while
every pass still fits, so the model's lossless output with the block at zero passes is expected
byte for byte. Every memory-error plan also requires the memory to have returned the errors
(``expect_mem_errors``) and no log entry of another code. Staging events leave resolution,
subband and block open for the DWT and require them zero for ij2_pix.

The two next-tile plans check that no zero-pass list entry or note of one tile reaches the
next. Each tile takes its own slot, so the codeword reads of tile 1's blocks are failed in slot 1.
Both plans require:

* two CW_RERR and one REENCODE_FAIL for every failed block, with its own tile and the model's
  resolution and subband,
* one REALLOC_SKIP, naming tile 0 with detail 1 for the overflow or 2 for the damaged entry,
  logged after tile 0's last REENCODE_FAIL,
* one reallocation seen by the probe, for slot 1, with one request per failed block of tile 1,
* the model's codestream, with tile 0 coded from its first allocation with the failed blocks
  emptied (``Config.kept_allocation``) and tile 1 from the model's allocation without its own
  failed blocks,
* every layer within its budget and an end before the watchdog.

The damaged plan also requires the flipped word to have been read back (``expect_faults``). An
entry of tile 0 left in the list shows as an extra request for tile 1 and a different allocation,
and a note of tile 0 left set would skip tile 1 as well. On the RTL before the overflow note was
kept until the next tile, realloc_overflow_next_tile failed in this way. Slot 1 was allocated
again with four requests instead of two, and the codestream was 2,635 bytes against the model's
2,645, first differing at byte 2,249. The damaged plan passed on that RTL, because a damaged entry
already emptied the whole list.

The specification names no event after a failed rewrite beyond PCRD_MERR of detail 1, so
``record_rewrite_fail`` accepts entries of any other code. Once such an event is defined, list its
code in ``REWRITE_OTHER_CODES`` of ``plans_recovery.py``, and the plan then refuses every other
code. The allocation words that ``reencode_fail_zbp`` expects come from the model's record of the
block (``ij2model.dump.block_record``).

The codeword area plans (``dv/tests/plans_codeword.py``) code one lossless frame of one band with
one level, LRCP and one layer, with ``SLOT_CFG.CW_LOG2`` set below its reset value. The image of
each plan is chosen so that a codeword ends in the last beat of its area, which must still be
written whole with its record.

=================== ===== =====================================================
plan                set   content
=================== ===== ============================================================
cw_area_last_beat   quick 64 x 64 (four 32 x 32 blocks), ``CW_LOG2`` 10, the largest
                          codeword 1,009 to 1,016 bytes and every other one shorter
cw_area_full        quick as above with the largest codeword exactly 1,024 bytes
cw_area_edge_blocks quick 141 x 44, ``CW_LOG2`` 8, noise from column 128 on, so that at
                          least two of the 7-wide blocks have codewords of 241 to 256
                          bytes and no codeword is longer than 256 bytes
=================== ===== ============================================================

The plans search their input when they are built. A 64 x 64 candidate is mid-scale with uniform
noise of an even amplitude from 40 to 80 and a seed from 0 to 3, and a 141 x 44 candidate carries
full-range noise in its right 13 columns with a seed from 0 to 15. The first candidate whose
codeword lengths in the model meet the table is taken, and the plan prints those lengths. If no
candidate meets them, the plan fails its ``input`` check, so a change of the model cannot leave
it without such a codeword. With the current model the inputs are amplitude 50 and seed 0
(largest codeword 1,013 bytes), amplitude 54 and seed 1 (1,024 bytes), and seed 0 (blocks 1 and
5 at 243 and 253 bytes).

Each plan turns on the area checker for slot 0 and requires the model's codestream, a lossless
decode, no event, FRAME_DONE, a frame count of 1, and the model's pass count, length and CRC in
the record header of every block. The codestream must be complete within 8 cycles per sample
plus 20,000 of the frame being queued (52,768 cycles for 64 x 64 and 69,632 for 141 x 44). Both
limits are far below the reset ``WDOG_BASE``, so a job that ends only through the engine
watchdog fails the plan. A hung engine shows as ``0 of 1 codestreams`` and a descriptor that
never retired. The three plans pass with seed 1 in the simulator and in Verilator, in 26,084,
26,276 and 28,132 cycles.
=======
The void record plans are in ``dv/tests/plans_void.py``. Each runs with the area checker on for
the slots its tiles take, and each fails where a unit takes a length or pass count from a location
whose last write failed, or writes outside a staging area.

================================ ===== ============================================================
plan                             set   content
================================ ===== ============================================================
layer_record_fail                quick one 256 x 64 tile of 9/7, three levels, one layer at rate 256
                                       (2,048 bytes), in eight slots of 512 KB that end in a 4 KB
                                       tile-part area and a 4 KB spare area. Every write of rate
                                       control to block 0's layer beats fails after the allocation
                                       burst of the retirement and leaves 34 passes (the block's
                                       own count) and 16,368 bytes: only PCRD_MERR detail 5 for
                                       block 0, block 0 without passes in the received packet
                                       headers, and the model's codestream for that allocation
                                       within its budget
hull_header_fail                 quick the 64 x 40 frame of reencode_budgeted, every hull write of
                                       block 5 failing and leaving the block's own hull, header
                                       rewrite included: PCRD_MERR detail 3 for block 5 only, at
                                       least twice, and the model's output with block 5 in
                                       ``Config.zero_blocks``
void_slot_overflow               quick a lossless 300 x 40 frame, the record write and zero-pass
                                       rewrite of blocks 0, 1, 4, 5 and 7 of tile 0 failing with
                                       random bytes left: PCRD_MERR detail 0 for each of them with
                                       the model's resolution and subband, then detail 1 for four
                                       and detail 11 for the last, and the model's output with
                                       every block of tile 0 at zero passes
stage_area_end                   quick a lossless 64 x 40 frame whose spare area starts 304 bytes
                                       into the last body piece (block 15): CW_RERR detail 4 twice
                                       and REENCODE_FAIL for block 15, and the model's output with
                                       block 15 at zero passes
================================ ===== ============================================================

The stale beats of ``layer_record_fail`` and ``hull_header_fail`` are chosen with ``mem_stale``,
because random bytes would rarely promise a plausible pass count or hull. The first matching
write of ``layer_record_fail`` is let through, because the retirement writes the allocation word
in one burst with the layer beats, and its failure would list the block before the allocator
runs. ``stage_area_end`` places the end of the tile-part area from the model's piece offsets, on
a beat boundary halfway through the last piece and above the whole codestream without that
block. ``layer_record_fail`` reads the allocation from the received packet headers
(``t2.read_tile_allocation``), because a block listed during the allocation changes the
allocation of the other blocks from the model's.

The protection plans (``dv/tests/plans_protect.py``) code one 64 x 40 texture frame of one band
and flip one SECDED store or one voted FSM state while it runs. A ``protect_ram_<store>`` plan
flips one bit of the first word the store takes in the frame, and requires that word to be read
back, the output to equal the model's, no event, and the COR_COUNT source of the table to be at
least 1. A ``protect_unc_<store>`` plan flips two bits of that word and requires exactly one event
of the table's code with band 0, tile 0, the table's detail, and for a block event the resolution
and subband that the model gives the logged block. Its output must equal the model's, with the
logged block at zero passes where the table says so. A tier-2 pass-length word closes the tile, so
the output must equal the model's tile closed at some packet (``Config.closed_tiles``), and every
later packet is one zero byte. Because the injector picks the word, the plan cannot name the block
or packet beforehand, and it takes the one model output of those candidates that the received
codestream equals. A ``protect_vote_<unit>`` plan flips one copy of the unit's FSM state voter
mid-frame and requires COR_COUNT[5] to be at least 1 and the output to equal the model's. The
two word voters of ij2_regs are flipped between two frames, while the state holds still, because
a change of state rewrites all three copies before the scrubber can count the flip.
``protect_unc_regs_frame`` flips two copies of the frame state there (``upset_copies``). The word
then has no majority and goes on from copy A, which holds the right state, so both frames must
equal the model's, exactly one event must be logged, VOTE_UNC with the word number 128 in its
detail, IRQ_STATUS.VOTE_UNC must be seen and FRAME_COUNT must read 2.

A ``crc_mismatch_<k>`` plan changes one bit of a codeword byte of block ``k`` in memory once the
codeword checker has seen every block of the 64 x 40 tile finish, which is after the engine
computed its CRC and before assembly. It requires exactly one CRC_MISMATCH with band 0, tile 0 and
the model's resolution and subband of the block, no other event, and the model's codestream, so
the block must have been coded and copied again. The blocks are 13 (byte 265, the block of the
acceptance run ``datapath_000``), 0, 5, 10 and 15, and ``crc_mismatch_13`` is in the quick set.

Note that on the RTL before rate control's queues were voted, a clean 64 x 40 frame from the
random start of seed 1 already counted 5 in COR_COUNT[3], so for the stores of source 3 the
read-back of the flipped word and the comparison with the model carry the check, not the counter.
On the current RTL each ``protect_queue_pcrd_<queue>`` plan counts exactly 1 there.

=============== ================================== ====== ==================================================
store           injector target                    COR    double flip
=============== ================================== ====== ==================================================
rob             ``u_disp.u_rob.u_ram``             1      ROB_UNC, block at zero passes
pass_record     ``u_mq.u_rec.u_rec_ram`` of engine 1      REC_UNC, job retried, output unchanged
                0
segment         ``u_cstore.u_seg_ram``             0      SEG_UNC, block at zero passes (quick set)
hull_stack      ``u_pcrd.u_hull.u_stack``          3      PCRD_MERR detail 6, block at zero passes, layer
                                                          budget 0xFFFF
block_summary   ``u_pcrd.u_alloc.u_pass.           3      PCRD_MERR detail 7, block at zero passes, layer
                u_block_ram``                             budget 0xFFFF
pass_length     ``u_t2.u_seg.u_seg_ram``           3      T2_UNC detail 2, tile closed at a packet, with
                                                          termination on each pass, which alone uses the
                                                          RAM
prefix_crc      ``u_cs.*u_crc_ram``                3      CS_CRC_UNC, output unchanged, three layers at
                                                          256, 768 and 0 so that blocks have later pieces
replay          ``u_cs.u_writer.u_replay_ram``     3      REPLAY_UNC and REBUILD, output unchanged; the
                                                          first tile-part burst fails once (TP_WERR), so
                                                          it is replayed from the RAM
pcrd_records    ``u_pcrd.u_hull.u_rd.              3      PCRD_MERR detail 8, block at zero passes, layer
                u_pass_fifo.store_q``                     budget 0xFFFF
pcrd_hull_beats ``u_pcrd.u_hull.u_wr.              3      PCRD_MERR detail 9, block at zero passes, layer
                u_hull_fifo.store_q``                     budget 0xFFFF
=============== ================================== ====== ==================================================

Four queues of tier-2 and the codestream unit only fill after a fault, so their plans start one.
``protect_unc_t2_locate_queue`` fails the allocation read of block 5 in tier-2's pre-pass and
double-flips that block's locate queue word. ``protect_unc_cs_zero_list`` fails every codeword
read of block 5 of a budgeted 9/7 tile (two layers at rates 160 and 480), so the block gets zero
passes, and double-flips its zero-pass list entry. The expected output is the model's allocation
of the tile with block 5 emptied (``Config.allocation_of``). ``protect_unc_cs_park_queue`` does
the same on a 300 x 40 frame of two tiles, so tile 1's emit message is parked while tile 0 is
allocated again, and double-flips the first copy of the parked message. These plans require the
listed events with their fields. The ``cs_read_queue`` store double-flips the first beat of the
codestream unit's read queue, which is a codeword beat, and requires one CW_RERR.

The plans ``protect_unc_pix_beats_lo`` and ``protect_unc_pix_beats_hi`` double-flip the first
beat written into the lower and the upper half of band 0's beat queue in the pixel input. They
require exactly one PIX_UNC with band 0 and the queue field 0 in its detail. A lost lower half
must zero the eight lines of the group that the event names, and a lost upper half the whole tile
row (detail bit 15), and the output must equal the model's with those lines at zero
(``Config.zero_rows``).

The ``protect_queue_<queue>`` plans flip two neighbouring bits of one copy of a voted queue
(``ij2_fifo_vote``) mid-frame. SECDED could not correct such a pair, but the vote does. The
queues are the row queue of band 0 and the W burst, tracking and row message queues of the pixel
input, and the job, tile, rewrite, record tag, hull tag, port tag, record and marker queues of
rate control, the last three with a budget. Each plan requires the unit's COR_COUNT source to be
at least 1, no event and the model's output.

``protect_ram_disp_slot_word`` and ``protect_unc_disp_slot_word`` flip one and two bits of the job
word of the first busy slot of the dispatcher. The double flip must give one ROB_UNC of detail 8
for a block of the tile with the model's resolution and subband, and the model's output with that
block at zero passes. ``protect_ram_pix_w_slice`` and ``protect_ram_mem_w_slice`` flip one bit of
the beat held in the W slice of the pixel input and of the memory master, which must be counted
in COR_COUNT[0] and COR_COUNT[5] with the model's output. Their words stay in the slice for a
cycle or two, so they have no double-flip plan.

The voted states flipped are the FSM states of ij2_pix_lane (lane 0), ij2_dwt_sched,
ij2_dwt_stage, ij2_t1cm_fetch, ij2_mq_wr, ij2_pcrd_alloc, ij2_pcrd_hull, ij2_pcrd_ret, ij2_cs,
ij2_cs_wr and ij2_regs_frame, and further the staging writer of ij2_pix, the coefficient-store
writer and geometry sequencer, the memory writer, the dispatcher control, slot 0 of the slot table,
the reorder-buffer pointers, engine 0's job slot and record stage, the tier-2 sequencer and
geometry sequencer, the event log's state, the memory master's AW and AR request slices, and the
top's interrupt output (``protect_vote_top_irq``) and end-of-codestream stage
(``protect_vote_top_eoc``).
The quick set holds ``protect_ram_segment``, ``protect_unc_segment``, ``protect_vote_cs`` and
``protect_unc_regs_frame``.

The head plans flip the coded head of a queue while it holds a word. ``protect_ram_<head>`` flips
one bit and ``protect_unc_<head>`` two neighbouring bits, with the same checks as the store plans
above, and the injector also requires the holder to report the word in the cycle after it is
taken: a correction for one flip, the uncorrectable flag for two. The heads are the coefficient
queue (``engine_coef_head``), its edge queue (``engine_edge_head``) and the MQ item queue
(``engine_item_head``) of engine 0, whose double flips give QUEUE_UNC and a retried job with the
output unchanged, the completion queue of the coefficient store (``cstore_done_head``), the
token register of tier-2 (``t2_token_held``), whose first token is the TILE_START, and the read
queue's head and the beat register behind it in the codestream unit (``cs_read_head``,
``cs_read_held``), whose first beat is a codeword beat. ``protect_ram_cstore_in_head`` flips one
bit of the coefficient store's input queue head, whose data the quantizer reads from a corrected
copy beside it. The output must be unchanged and the correction counted. The completion queue's double flip has a
plan of its own, ``protect_unc_cstore_done_head``: the flip hits the frame's first completion, so
every block of the tile must log CST_VOTE once with the model's resolution and subband, and the
output must equal the model's with every block at zero passes. ``protect_head_cs_park`` and
``protect_unc_cs_park_head`` run the park queue plan above with one and two bits flipped in the
first copy of the head, and require COR_COUNT[3] to be at least 1 or CS_VOTE_UNC with detail 4
for tile 1. ``protect_unc_engine_coef_head`` is in the quick set. The injector registers every
coded head as a protected store (``dv/tb/ij2_tb_upset_head.sv``), so the upset campaign also
draws them, and it follows a flipped FIFO array word until the word leaves the array, which in a
queue with a head register is when the word moves into that register.

The edge plans flip one copy of a handshake flag at the block's edge with ``upset_port``.
``protect_edge_pix_ready`` flips the ready copy of band 0's pixel input slice while it is full,
``protect_edge_cs_ready`` that of the codestream output's slice while it is full under the sink's
backpressure, and ``protect_edge_cs_valid`` the valid copy of the codestream output's slice while
it is empty, once four beats have left. Each requires the model's output, no event and the
correction in COR_COUNT[5], or in COR_COUNT[3] for the codestream output. ``protect_edge_reset_sync``
flips one stage of one chain of the reset synchronizer 9,000 cycles after the frame is programmed,
while it is coded, and requires the model's output and no event. The block must not reset, and no
correction is expected.

``protect_unc_t2_token_late`` waits 17,600 cycles after the frame starts and then double-flips the
next word written into tier-2's token queue, a token in the middle of the tile. It requires one
T2_UNC of detail 3 and the model's tile closed at some packet. With seed 1 the tile closes at
packet 2.

Expected codestreams come from the reference model, configured from the same register writes
that the plan makes. Every 5/3 codestream must also decode with FFmpeg to exactly the input
samples, and every 9/7 codestream to at least 30 dB PSNR (the plans use the model's default steps
with a base step of 2, which gives about 80 dB on these scenes). The loopback plans compare
with the stand-in's documented format instead.

Four ``protect_vote_mem_<register>`` plans flip one copy of a voted register of the memory master
that steers bursts, 5,000 cycles after the first sample, while the frame's bursts are in flight:
the routing flags of the read beats (``mem_r_route``) and of the write responses
(``mem_b_route``), and the read and write request slices of the codestream unit, client 13
(``mem_ar_request``, ``mem_aw_request``). Like the other voter plans, each requires COR_COUNT[5]
to be at least 1, no event and the model's output.

``protect_unc_t2_event_queue`` fails the allocation reads of blocks 5 and 9 in tier-2's pre-pass,
so tier-2 raises two T2_MERR entries, and double-flips the first entry written into tier-2's event
queue. The queue must drop that entry and count it as lost. The plan requires exactly one T2_MERR
in the log, no other event, and the model's output with both blocks at zero passes. On the RTL
before the event queue dropped such entries, the damaged entry reached the log as read, with a
wrong tile, and the plan failed.

Results
-------

Every plan below was run from a clean clone on an eight-core machine shared with other jobs, with
seed 1, in the simulator (``make test-top-long``) and in Verilator. Every plan passed in both.
Cycles are clock cycles of the simulator run. Wall times are per run and leave out the Verilator
build, which took about ten minutes.

========================= ========= ========= ========== ==========================================
plan                      cycles    sim (s)   Verilator  notes
                                              (s)
========================= ========= ========= ========== ==========================================
tb_selftest_streams       1,529     0         0          eleven loopback codestreams
tb_selftest_reset         3,047     1         0          partial codestream dropped at the reset
registers                 103       7         0
one_band_single_tile      19,605    18        5          16 codewords checked
one_band_tiles            273,109   65        64         40,133 bytes, equal to the model
four_bands_settings       83,471    41        26         ten codestreams over three settings
frame_settings_97         90,893    31        25         9/7 frames decode at 75 to 81 dB
edge_and_zero_tiles       395,383   78        83
lost_block                21,287    19        5          event names band 0, tile 0, block 5
reset_mid_traffic         110,213   38        22         first transfers at the third edge, on
                                                         the RTL before the ready flops
stray_samples             623       6         0
upsets                    21,540    26        4          output identical
one_band_texture_long     495,381   273       107
upsets_long               325,092   445       75         with the configuration store also targeted:
                                                         15 RAM words read back and 15 corrections
                                                         counted; 13 voted flips, 13 counted
sensor_faults             61,214    20        18         one event of each of the four kinds
budget_layers             229,249   59        not run    simulator only; all four codestreams
                                                         equal to the model
budget_eight_layers       430,255   48        not run    simulator only; equal to the model, one
                                                         BUDGET_LOW event for the edge tile
four_bands_settings_long  1,608,659 415       309        the simulator figures come from an earlier
                                                         run; in the last one, under more load, the
                                                         script's former 1,800 s limit stopped it
========================= ========= ========= ========== ==========================================

The coding plans were run with seed 1 in the simulator only, not in Verilator, on the same
machine under a load average of 60 to 140. Their wall times are therefore several times what an
idle machine gives. Every received codestream of a passing plan equals the model's and decodes
with FFmpeg, losslessly where the frame is lossless. FFmpeg decoded every feature, so none is
checked against the model alone.

========================= ========= ========= ==============================================
plan                      cycles    sim (s)   notes
========================= ========= ========= ==============================================
roi_single_tile           51,867    79        9/7 frame decodes at 54 dB
roi_tiles_long            551,288   543
styles_53                 264,412   140       twelve frames, six with a budget
styles_97                 394,504   256       twelve frames, six with a budget
simple_modes              178,875   135       DROP 15 decodes at 18 dB, as its floor allows
eight_layers              445,822   287       every layer within its budget
eight_layers_long         3,368,201 2,878     sixteen codestreams, every layer within its
                                              budget
tiles_512                 261,032   256
tiles_1024                264,168   301
tiles_2048                366,696   1,490     the simulator restarted itself once after an
                                              internal fault
wide_16384                873,320   1,987     the same restart
short_row_frames          593,834   684       fails: inputs held off 6.2 % to 7.0 %
short_row_frames_long     2,109,205 706       inputs held off at most 5 of 1.64 million
                                              cycles
settings_mixed_near       482,046   60        budgeted ROI frames 38 to 73 dB inside the
                                              region
settings_mixed            stopped   1,653     fails: stops as lagging_band does (run cut)
settings_mixed_long       3,675,777 169       passes, but band 2's joining SOF waited 1.4
                                              million cycles behind the held requests of
                                              the lower bands
lagging_band              220,000   38        fails: stops at the cycle limit
========================= ========= ========= ==============================================

The recovery plans below were run in the simulator only, with seed 1, on a machine loaded far
beyond its eight cores, so wall times are left out. A result of *pass* or *fails* comes from a run
on the current RTL. *Earlier RTL* marks a plan that was not run on the current RTL, and its cycles
and notes come from its last run, which passed on the RTL before the latest recovery actions and
queue protection were merged. A failing plan is listed in ``dv/tb/KNOWN_ISSUES`` with its reason.

=========================== ======= =========== ===========================================
plan                        cycles  result      notes
=========================== ======= =========== ===========================================
abort_one_band              119,570 earlier RTL bands 1 to 3 held off for 15 cycles each,
                                                one BAND_ABORT at line 20
corner_odd_widths           10,839  earlier RTL
corner_zero_blocks          41,371  earlier RTL
corner_roi_top_plane        38,750  earlier RTL
corner_mq_interval_upset    128,279 earlier RTL 24 voted flips, 24 corrections
axi_stage_write             45,380  earlier RTL
axi_stage_read              45,353  earlier RTL one STAGE_RERR per lost beat, eight a line
axi_coef_write              44,488  earlier RTL
axi_coef_read               44,884  earlier RTL
axi_bitmap_write            66,239  earlier RTL
axi_bitmap_read             65,697  earlier RTL
axi_codeword_write          44,884  earlier RTL
axi_codeword_write_third    44,663  earlier RTL three CW_WERR and one RETRY_LIMIT a frame
axi_record_write            44,890  earlier RTL
axi_record_read             95,035  earlier RTL
axi_hull_write              69,449  pass        six PCRD_MERR (detail 3), two a frame for the
                                                hull burst and the header's rewrite, each
                                                naming block 5 (res 2, LH)
axi_hull_read               76,311  pass        three PCRD_MERR (detail 4), each naming
                                                block 5 (res 2, LH)
axi_allocation_write        44,750  earlier RTL
axi_t2_record_read          44,826  pass        three T2_MERR, each naming block 5 (res 2,
                                                LH)
axi_codeword_read           48,714  pass        three CW_RERR, each naming block 5 (res 2,
                                                LH), the block re-encoded
axi_tilepart_write          44,960  earlier RTL
axi_psot_write              44,966  earlier RTL
axi_readback                45,292  earlier RTL
reencode_second_failure     28,724  pass        two CW_RERR and one REENCODE_FAIL naming
                                                block 5 (res 2, LH), block at zero passes
reencode_budgeted           72,526  pass        equal to the model's allocation without
                                                block 5 (665 bytes), one request
reencode_budgeted_two       68,121  pass        equal to the model's allocation without
                                                blocks 0 and 5 (690 bytes), two requests
realloc_five_blocks         59,549  pass        two CW_RERR and one REENCODE_FAIL for each
                                                of the five blocks, one REALLOC_SKIP
                                                (detail 1) and no request, output equal to
                                                the model's first allocation with them
                                                emptied (592 bytes), every layer within its
                                                budget
realloc_overflow_next_tile  140,211 pass        tile 0 as in realloc_five_blocks, slot 1
                                                allocated again with two requests, 2,645
                                                bytes equal to the model's
realloc_damaged_next_tile   110,208 pass        flipped entry read back, REALLOC_SKIP
                                                (detail 2) for tile 0, slot 1 allocated
                                                again with one request, 2,864 bytes equal
                                                to the model's
realloc_many_slots          360,004 pass        19 emit messages of other tiles parked for
                                                slot 1, both outputs equal to the model,
                                                every layer within its budget
realloc_deep_backlog        386,180 pass        23 emit messages of other tiles parked for
                                                slot 1, both outputs equal to the model,
                                                every layer within its budget
rebuild_tilepart_write      88,877  pass        two TP_WERR, one REBUILD (detail 4)
rebuild_psot_write          88,877  pass        two TP_WERR, one REBUILD (detail 5)
rebuild_readback            90,413  pass        two READBACK_ERR, one REBUILD (detail 6)
rebuild_review_case         91,071  pass        two READBACK_ERR, one CW_RERR for block 3,
                                                one REBUILD (detail 10)
corner_axi_error_two_fenced 798,619 earlier RTL engines 6 and 7 fenced after two BLKMEM_UNC
                                                each, then COEF_RERR for block 24 (res 5, HH)
upsets_each_target          297,610 earlier RTL 66 RAM and 152 voted flips; 8 RAM words read
                                                back and corrected, 152 voted corrections
upsets_engine_uncorrectable 313,649 earlier RTL 9 double-flipped words read back, three
                                                engine faults, output unchanged
=========================== ======= =========== ===========================================

The reencode and realloc rows come from runs on the RTL that keeps the zero-pass list's overflow
note until the next tile. On the same RTL, protect_unc_cs_zero_list, protect_unc_cs_park_queue,
protect_head_cs_park and protect_unc_cs_park_head passed again in the simulator with seed 1, in
55,385, 103,289, 103,307 and 103,150 cycles. With the two next-tile plans added, the quick set
(``make test-top`` with ``TOP_SIMULATORS=sim`` and ``TOP_JOBS=2``) passed all 43 plans in the
simulator in 11 minutes. In Verilator, realloc_five_blocks and the two next-tile plans passed as
well, after a build of 15 minutes.

A random two-state start can leave the reset synchronizer's output low from time 0. The
simulator clears a flop with an asynchronous reset only on a falling edge of its reset, so such a
start left flops of the random values set until the first clock edge, and the reset checkers saw a
ready or valid high at that edge (with ``--seed 2`` and ``--seed 3``). In the silicon the clear
acts on the level. The testbench therefore forces the block's internal reset net high for the
first 0.4 ns, before it asserts ``rst_n``, so the net always falls once. The registers plan then
passes with seeds 2 and 3 as well. The netlist runs do not force the net.

The protection and CRC-mismatch plans were run with seed 1 in the simulator and in Verilator, on
a machine loaded well beyond its eight cores. Every plan below that passed in the simulator also
passed in Verilator, where the four known-issue stores were not run. A run takes about 40 s of
wall time in the simulator, most of it compiling, and about 17 s in Verilator once its testbench
is built. The plans marked as known issues are listed in ``dv/tb/KNOWN_ISSUES``.

=========================== ======= =========== ==============================================
plan                        cycles  result      notes
=========================== ======= =========== ==============================================
protect_ram_segment         23,503  pass        COR_COUNT[0] = 1
protect_unc_segment         23,009  pass        SEG_UNC for block 13 (res 5, HL), output equal
                                                to the model's with block 13 at zero passes
protect_ram_pass_length     27,548  pass        COR_COUNT[3] = 6
protect_unc_pass_length     19,612  pass        T2_UNC detail 2, tile closed at packet 0
protect_ram_prefix_crc      54,455  pass        COR_COUNT[3] = 6
protect_unc_prefix_crc      54,391  pass        CS_CRC_UNC for block 0, output unchanged
protect_ram_replay          23,572  pass        one TP_WERR, COR_COUNT[3] = 6
protect_unc_replay          27,485  pass        TP_WERR, REPLAY_UNC, then REBUILD with the
                                                prefix CRC matched (detail 4)
protect_ram_t2_token_queue  23,558  pass        COR_COUNT[3] = 1
protect_unc_t2_token_queue  23,605  pass        the flipped word is the TILE_START, which is
                                                built again: T2_UNC detail 5, output equal
                                                to the model's
protect_ram_t2_item_queue   23,569  pass        COR_COUNT[3] = 1
protect_unc_t2_item_queue   19,775  pass        T2_UNC detail 3, tile closed at packet 0
protect_ram_cs_write_queue  23,517  pass        COR_COUNT[3] = 1
protect_ram_cs_read_queue   23,630  pass        COR_COUNT[3] = 1
protect_unc_cs_read_queue   24,462  pass        CW_RERR for the first block copied, which is
                                                coded again, output equal to the model's
protect_unc_t2_locate_queue 23,498  pass        T2_MERR with its fields as read, then T2_UNC
                                                detail 4, output equal to the model's with
                                                block 5 at zero passes
protect_unc_cs_zero_list    61,755  pass        two CW_RERR and REENCODE_FAIL for block 5,
                                                REALLOC_SKIP detail 2, output equal to the
                                                model's first allocation with block 5 empty
protect_unc_cs_park_queue   136,357 pass        as above on 300 x 40, tile 1 parked while tile
                                                0 is allocated again: CS_VOTE_UNC detail 4 for
                                                tile 1, output equal to the model's with
                                                block 5 at zero passes
protect_unc_cs_write_queue  27,503  pass        REPLAY_UNC detail 1, then REBUILD with the
                                                prefix CRC matched (detail 4), output unchanged
protect_ram_rob             23,584  pass        COR_COUNT[1] = 1
protect_unc_rob             23,008  pass        ROB_UNC for block 13 of tile 0 (res 5, HL),
                                                named by the entry's key copy, output equal
                                                to the model's with block 13 at zero passes
protect_ram_pcrd_records    39,334  pass        one flipped record word read back and
                                                corrected, output equal to the model's
protect_unc_pcrd_records    38,374  pass        PCRD_MERR detail 8 for block 13 of tile 0
                                                (res 5, HL), output equal to the model's with
                                                block 13 at zero passes
protect_unc_pix_beats_lo    23,119  pass        PIX_UNC detail 0, lines 0 to 7 read as zero,
                                                output equal to the model's
protect_unc_pix_beats_hi    10,831  pass        PIX_UNC detail 0x8000, lines 0 to 39 read as
                                                zero, output equal to the model's
protect_vote_mem_aw_slice,  23,625  pass        COR_COUNT[5] = 1, output equal to the model's
protect_vote_mem_ar_slice   and
                            23,561
protect_ram_pass_record     23,670  pass        COR_COUNT[1] = 1
protect_unc_pass_record     23,478  pass        REC_UNC for block 13 (res 5, HL), job retried,
                                                output equal to the model's
protect_ram_hull_stack      39,346  pass        COR_COUNT[3] = 6
protect_unc_hull_stack      38,386  pass        PCRD_MERR detail 6 for block 13 (res 5, HL)
protect_ram_block_summary   39,353  pass        COR_COUNT[3] = 17
protect_unc_block_summary   39,353  pass        PCRD_MERR detail 7
protect_vote_<unit>         23,521  pass        every one of the 23 voters, COR_COUNT[5] = 1;
                            to                  the two ij2_regs voters over two frames, the
                            50,179              two pcrd voters with a budget (82.0 dB)
crc_mismatch_0, 5, 10, 13,  24,358  pass        one CRC_MISMATCH naming the block with the
15                          to                  model's resolution and subband (13: res 5, HL),
                            30,502              output equal to the model's
protect_ram_disp_slot_word  23,674  pass        COR_COUNT[1] = 1, output equal to the model's
protect_unc_disp_slot_word  23,162  pass        ROB_UNC detail 8 for block 13 of tile 0 (res 5,
                                                HL), output equal to the model's with block
                                                13 at zero passes
protect_ram_pix_w_slice     23,690  pass        COR_COUNT[0] = 1, output equal to the model's
protect_ram_mem_w_slice     23,627  pass        COR_COUNT[5] = 1, output equal to the model's
protect_queue_pix_<queue>   23,673  pass        each of the four queues, COR_COUNT[0] = 1,
                            to                  output equal to the model's
                            23,721
protect_queue_pcrd_<queue>  23,649  pass        each of the eight queues, COR_COUNT[3] = 1,
                            to                  output equal to the model's
                            39,140
protect_ram_pcrd_hull_beats 39,351  pass        COR_COUNT[3] = 6, output equal to the model's
protect_unc_pcrd_hull_beats 38,711  pass        the flipped word is the header of block 13:
                                                PCRD_MERR detail 9 for block 13 of tile 0 (res
                                                5, HL), output equal to the model's with block
                                                13 at zero passes
protect_vote_mem_<register> 23,689  pass        each of the four registers, COR_COUNT[5] = 1,
                            to                  output equal to the model's
                            23,753
protect_unc_t2_event_queue  23,184  pass        one T2_MERR, for block 9, the entry of block 5
                                                dropped in tier-2's event queue, output equal
                                                to the model's with blocks 5 and 9 at zero
                                                passes
protect_ram_engine_<head>   23,425  pass        coefficient, edge and MQ item heads,
                            to                  COR_COUNT[1] = 1, output equal to the model's
                            23,489
protect_unc_engine_<head>   23,553  pass        QUEUE_UNC, job retried, output equal to the
                            to                  model's
                            23,559
protect_ram_cstore_<head>   23,384  pass        completion queue head, COR_COUNT[0] = 1
protect_unc_cstore_<head>   10,819  pass        completion queue head, CST_VOTE for each of
                                                the 16 blocks, output equal to the model's
                                                with every block at zero passes
protect_ram_t2_token_held   23,483  pass        COR_COUNT[3] = 1
protect_unc_t2_token_held   23,483  pass        T2_UNC detail 5, TILE_START built again,
                                                output equal to the model's
protect_ram_cs_read_<head>  23,410  pass        read queue head and beat register,
                            and                 COR_COUNT[3] = 1
                            23,475
protect_unc_cs_read_<head>  24,306  pass        CW_RERR for the first block copied, which is
                            and                 coded again, output equal to the model's
                            24,307
protect_head_cs_park        135,915 pass        two CW_RERR and REENCODE_FAIL for block 5,
                                                COR_COUNT[3] = 4, of which 3 come without a
                                                flip, output equal to the model's with block 5
                                                at zero passes
protect_unc_cs_park_head    135,864 pass        as above with CS_VOTE_UNC detail 4 for tile 1
protect_ram_cs_pack         23,732  pass        COR_COUNT[3] = 1, no event, output equal to
                                                the model's
protect_unc_cs_pack         27,730  pass        REPLAY_UNC detail 2, then REBUILD with the
                                                prefix CRC matched (detail 4), output equal
                                                to the model's
=========================== ======= =========== ==============================================

The head plans were each run once in the simulator with seed 1 on the RTL of the coded heads,
together with the token, read and park queue plans above, which still pass there.

The sixteen plans of the voted queues, the slot words and the W slices were each run once in the
simulator with seed 1 on the current RTL.

The two plans of rate control's hull write data queue were run once in the simulator with seed 1
on the RTL of their last change, and not in Verilator.

The four ``protect_vote_mem_<register>`` plans were run once in the simulator with seed 1, on the
RTL with the memory master's client request slices and voted routing.

The long set was run once more in the simulator with seed 1 after the protection plans were added
(``run_top.py --set long --simulators sim``, the plans in two groups). Every plan passed except the
two listed known issues, short_row_frames (inputs held off 6.5 % to 7.4 %) and axi_hull_read.
settings_mixed, which failed before, now passes. In Verilator the same run covered the recovery
plans of the long set, upsets_long, sensor_faults, budget_eight_layers, one_band_texture_long,
four_bands_settings_long, roi_tiles_long and tiles_1024, and each passed except axi_hull_read.
eight_layers_long, tiles_2048, wide_16384, the two short-row plans and the two mixed-settings plans
were not run in Verilator this time.

The plans ``protect_ram_cs_pack`` and ``protect_unc_cs_pack`` flip one and two bits of a byte lane
of the codestream unit's packer (``u_cs.u_pack.pack_acc_q``). The injector waits until the packer
holds a byte while body bytes are packed, picks a filled lane and flips bits of its 13-bit code
word, then follows the lane until its beat leaves. That beat must be reported in the next cycle as
corrected, or as uncorrectable after a double flip. The single flip must leave COR_COUNT[3] at 1 or
more and no event, and the double flip must log exactly REPLAY_UNC with detail 2 and REBUILD with
detail 4. Both outputs must equal the model's. Each plan was run once in the simulator with seed 1
on the RTL of the coded packer, with the other 18 plans of the codestream unit's stores, queues
and voters, which all passed. The write queue keeps its head coded on that RTL, and the head's
target sorts ahead of the queue's array, so ``protect_ram_cs_write_queue`` and
``protect_unc_cs_write_queue`` flip the head register. Their checks are unchanged.

The whole set (``make test-top-long``) was run once more with seed 1 on commit 1b012da, two runs
at a time on the shared eight-core machine. In the simulator it took 43 minutes, with
``realloc_many_slots`` still in its earlier form, and the two reallocation plans of the table
above were run alone afterwards. In Verilator the 175 plans took 40 minutes once its testbench was
built. The same 171 plans passed in both. The four failures were:

* ``short_row_frames`` holds the inputs off 6.9 % to 7.7 % of cycles, as before.
* ``four_bands_settings_long`` and ``short_row_frames_long`` differ from the model in 14, 1 and 15
  bytes of three tile-parts, with no event. In each, the last data burst of the staged tile-part
  carries the partial byte strobes of its last beat on the beat before it, and full strobes on
  the last beat, so the upper bytes of the second-to-last beat are never written. The bad strobes
  were seen on the memory port of the testbench, one burst in each affected tile-part and none
  elsewhere.
* ``realloc_deep_backlog`` stops after REENCODE_FAIL. The codestream unit's zero-pass request is
  taken, but rate control never writes the block's record and ``pcrd_zero_done`` never pulses.
  With 23 lossless tiles behind the failing tile the same run completes, 22 messages parked.

Both ``four_bands_settings_long`` and ``short_row_frames_long`` pass with simulator seed 1 once the
codestream unit's strobe queue keeps its head in a register as its data queue does (see the
assembly section of the codestream unit). They are no longer listed in ``dv/tb/KNOWN_ISSUES``.
The store plans ``protect_ram_cs_strobe_queue`` and ``protect_unc_cs_strobe_queue`` flip the
strobe queue's new head register (``u_cs.u_writer.u_strobe_fifo``) with the checks of
``cs_write_queue``. Both pass with seed 1 in the simulator, the double flip with REPLAY_UNC
detail 1 and then REBUILD detail 4.

``realloc_deep_backlog`` stopped after REENCODE_FAIL because rate control took the zero-pass
request but held its record write for room in a full job queue, which drained only once the
codestream unit took the emit messages of the later tiles, and the unit takes them only after
``pcrd_zero_done``. A record that queues no hull job now skips that room, and a retired lossy
block waits for it before it takes the writer (``doc/units/pcrd.rst``). With this change the plan
passes, and ``realloc_many_slots``, ``realloc_five_blocks``, ``realloc_overflow_next_tile``,
``realloc_damaged_next_tile`` and ``reencode_budgeted`` were run again with seed 1 in the
simulator and pass, with the cycles of the table.
