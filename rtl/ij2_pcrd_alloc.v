// Rate allocation search and sizing

`include "ij2_widths.vh"

module ij2_pcrd_alloc (
    input wire clk,
    input wire rst_n,
    input wire [`IJ2_NBANK*`IJ2_CFG_W-1:0] cfg_frame,
    input wire [`IJ2_GLB_W-1:0] cfg_glb,

    // finished tiles from the hull builder
    input wire tile_valid,
    output wire tile_ready,
    input wire [`IJ2_TMSG_W:0] tile_data,

    // tier-2
    output wire pcrd_tile_valid,
    input wire pcrd_tile_ready,
    output wire [`IJ2_TMSG_W-1:0] pcrd_tile_data,
    input wire t2_size_valid,
    input wire [31:0] t2_size_bytes,

    // void record list: listed blocks and voided slots, and the blocks whose layer records failed
    input wire [`IJ2_VOID_W-1:0] void_list,
    output wire void_add,
    output wire [`IJ2_DESC_SLOT_W-1:0] void_slot,
    output wire [`IJ2_DESC_BLK_W-1:0] void_k,
    input wire void_lost,

    // hull reads
    output wire mem_ar_valid,
    input wire mem_ar_ready,
    output wire [`IJ2_ADDR_W-1:0] mem_ar_addr,
    output wire [`IJ2_LEN_W-1:0] mem_ar_len,
    input wire mem_r_valid,
    input wire [`IJ2_DATA_W-1:0] mem_r_data,
    input wire mem_r_last,
    input wire mem_r_err,

    // layer record writes
    output wire mem_aw_valid,
    input wire mem_aw_ready,
    output wire [`IJ2_ADDR_W-1:0] mem_aw_addr,
    output wire [`IJ2_LEN_W-1:0] mem_aw_len,
    output wire mem_w_valid,
    input wire mem_w_ready,
    output wire [`IJ2_DATA_W-1:0] mem_w_data,
    output wire mem_w_last,
    input wire mem_b_valid,
    input wire mem_b_err,

    // events
    output wire ev_valid,
    input wire ev_ready,
    output wire [`IJ2_EV_W-1:0] ev_data,
    output wire cor,
    output wire vote_err,
    output wire queue_cor,
    output wire queue_unc
);

  `include "ij2_defs.vh"

  localparam TILE_W = IJ2_TMSG_W + 1;
  localparam K_W = IJ2_DESC_BLK_W;
  localparam LAYERS = IJ2_MAX_LAYERS;
  localparam ADJ_W = IJ2_PCRD_ADJ_W;
  localparam TGT_W = IJ2_PCRD_TGT_W;
  localparam CORR_W = IJ2_PCRD_TGT_W;
  localparam SUM_LOW_W = IJ2_PCRD_TGT_W / 2;
  localparam [1:0] MAX_RUNS = 2'd3;

  // sequencer states
  localparam [4:0] A_IDLE = 5'd0;
  localparam [4:0] A_EMIT = 5'd1;
  localparam [4:0] A_DIM0 = 5'd2;
  localparam [4:0] A_DIM1 = 5'd3;
  localparam [4:0] A_BUDGET = 5'd4;
  localparam [4:0] A_TARGET = 5'd5;
  localparam [4:0] A_LOW = 5'd6;
  localparam [4:0] A_COUNTS = 5'd7;
  localparam [4:0] A_SET = 5'd8;
  localparam [4:0] A_HIST = 5'd9;
  localparam [4:0] A_DRAIN = 5'd10;
  localparam [4:0] A_WALK = 5'd11;
  localparam [4:0] A_FILL = 5'd12;
  localparam [4:0] A_SIZE = 5'd13;
  localparam [4:0] A_SIZEWAIT = 5'd14;
  localparam [4:0] A_MEASURE = 5'd15;
  localparam [4:0] A_DECIDE = 5'd16;
  localparam [4:0] A_JUDGE = 5'd17;
  localparam [4:0] A_AGAIN = 5'd18;
  localparam [4:0] A_COMPARE = 5'd19;
  localparam [4:0] A_DRY = 5'd20;
  localparam [4:0] A_SECOND = 5'd21;

  wire [4:0] state_q;
  reg [4:0] state_d;
  reg [IJ2_TMSG_W-1:0] tile_q;
  wire [IJ2_CFG_W-1:0] cfg_tile;
  wire [K_W-1:0] nblocks;

  // sizing and fallback control
  wire size_mode_q;
  reg size_mode_d;
  wire [3:0] size_count_q;
  reg [3:0] size_count_d;
  wire [1:0] runs_q;
  reg [1:0] runs_d;
  wire final_q;
  reg final_d;
  wire fit_seen_q;
  reg fit_seen_d;
  wire refit_q;
  reg refit_d;
  wire [LAYERS-1:0] empty_q;
  reg [LAYERS-1:0] empty_d;

  // tile settings
  wire [IJ2_TILE_DIM_W-1:0] tile_w_q;
  wire [IJ2_TILE_DIM_W-1:0] tile_h_q;
  wire [IJ2_ADDR_W-1:0] hull_base_q;
  wire [IJ2_ADDR_W-1:0] rec_base_q;
  wire [3:0] layers_q;
  wire [7:0] pk_bytes_q;
  wire [LAYERS*32-1:0] budgets;
  wire [LAYERS*ADJ_W-1:0] reach_tab;
  wire [LAYERS-1:0] below_empty;
  reg [LAYERS-1:0] starved;
  wire budget_first;
  wire budget_done;
  wire init_valid;
  wire [2:0] init_layer;
  wire target_done;
  wire [LAYERS-1:0] unlimited_q;
  wire [LAYERS-1:0] all_q;
  wire [2:0] last_lossy;
  reg [LAYERS-1:0] budgeted;
  reg [LAYERS-1:0] judged;
  reg [2:0] low_layer;

  // per layer: correction, target, measured size
  reg signed [CORR_W-1:0] adjust_q[0:LAYERS-1];
  reg signed [CORR_W-1:0] limit_q[0:LAYERS-1];
  reg [TGT_W-1:0] target_q[0:LAYERS-1];
  reg [TGT_W-1:0] target_sum_q[0:LAYERS-1];
  reg [SUM_LOW_W:0] sum_low_q[0:LAYERS-1];
  reg [TGT_W-SUM_LOW_W-1:0] reach_high_q[0:LAYERS-1];
  reg [TGT_W-SUM_LOW_W-1:0] adjust_high_q[0:LAYERS-1];
  wire [TGT_W-1:0] reach_wide[0:LAYERS-1];
  wire [TGT_W-1:0] adjust_wide[0:LAYERS-1];
  reg [31:0] size_q[0:LAYERS-1];
  wire [LAYERS*TGT_W-1:0] targets;
  wire [LAYERS*TGT_W-1:0] adjusts;
  wire [LAYERS*TGT_W-1:0] limits;
  wire [LAYERS*TGT_W-1:0] next_limits;
  wire [LAYERS*32-1:0] sizes;
  wire [LAYERS*TGT_W-1:0] estimates;
  wire [LAYERS*TGT_W-1:0] spent;
  wire beat_err;
  wire [23:0] beat_pos;
  wire [31:0] sig_next;
  reg [31:0] sig_d;
  reg [31:0] kept_sig_d;
  wire [31:0] sig_q;
  wire [31:0] kept_sig_q;
  wire sig_vote_err;
  reg sig_match_q;


  // judgement of a sizing run
  wire [LAYERS-1:0] over;
  wire [LAYERS-1:0] short;
  wire any_over;
  wire any_short;
  wire [LAYERS*TGT_W-1:0] proposals;
  wire [2:0] fall_layer;

  // search results and errors
  wire run_done;
  wire drain_done;
  wire walk_done;
  wire hist_ready;
  wire writes_idle;
  wire hdr_err_valid;
  wire [K_W-1:0] hdr_err_block;
  wire rec_err_valid;
  wire [K_W-1:0] rec_err_block;
  reg [IJ2_VOID_N-1:0] void_here_q;
  reg slot_void_q;
  wire [IJ2_VOID_N*K_W-1:0] void_entry_k;
  wire sum_unc_valid;
  wire [K_W-1:0] sum_unc_block;
  wire hist_unc;
  reg hist_unc_seen_q;
  wire state_vote_err;
  wire control_vote_err;
  wire run_vote_err;
  wire ev_vote_err;
  wire locate_busy;
  wire [K_W-1:0] locate_total;
  integer layer;
  integer entry;
  genvar lane;

  assign cfg_tile = cfg_frame[tile_q[IJ2_TMSG_BANK_LSB]*IJ2_CFG_W+:IJ2_CFG_W];
  assign nblocks  = tile_q[IJ2_TMSG_NBLK_LSB+:K_W];

  // hold the tile input low in reset
  wire live_q;

  ij2_live u_live (
      .clk(clk),
      .rst_n(rst_n),
      .live(live_q)
  );

  // the tile is taken when idle; lossless tiles pass straight on
  assign tile_ready = live_q & (state_q == A_IDLE);
  assign pcrd_tile_valid = (state_q == A_EMIT) || (state_q == A_SIZE);
  assign pcrd_tile_data = {size_mode_q, tile_q[IJ2_TMSG_W-2:0]};

  // tile size, budgets and reachable sizes
  ij2_pcrd_alloc_tile u_tile (
      .clk(clk),
      .cfg_tile(cfg_tile),
      .cfg_glb(cfg_glb),
      .tile_msg(tile_q),
      .idle(state_q == A_IDLE),
      .dim0(state_q == A_DIM0),
      .dim1(state_q == A_DIM1),
      .budget_step(state_q == A_BUDGET),
      .target_step(state_q == A_TARGET),
      .budget_first(budget_first),
      .budget_done(budget_done),
      .init_valid(init_valid),
      .init_layer(init_layer),
      .target_done(target_done),
      .tile_w(tile_w_q),
      .tile_h(tile_h_q),
      .hull_base(hull_base_q),
      .rec_base(rec_base_q),
      .layers(layers_q),
      .pk_bytes(pk_bytes_q),
      .all_layers(all_q),
      .unlimited(unlimited_q),
      .last_lossy(last_lossy),
      .budgets(budgets),
      .reach(reach_tab),
      .below_empty(below_empty)
  );

  // Budgeted layers whose reachable size is below their empty tile-part are starved. The event
  // names the highest layer whose budget is below it.
  always @(*) begin
    low_layer = 3'd0;
    for (layer = 0; layer < LAYERS; layer = layer + 1) begin
      budgeted[layer] = (layer < layers_q) && !all_q[layer];
      starved[layer] = budgeted[layer] &&
          ($signed(reach_tab[layer*ADJ_W+:ADJ_W]) < $signed({1'b0, empty_part(pk_bytes_q, layer[2:0])}));
      judged[layer] = budgeted[layer] && !starved[layer];
      if (budgeted[layer] && below_empty[layer]) begin
        low_layer = layer[2:0];
      end
    end
  end

  // tile-part length up to a layer when every packet is empty
  function [ADJ_W-2:0] empty_part;
    input [7:0] packet_bytes;
    input [2:0] index;
    begin
      empty_part = 29'd14 + {21'd0, packet_bytes} * {25'd0, {1'b0, index} + 4'd1};
    end
  endfunction

  // vote the sequencer state
  ij2_vote_bit #(
      .WIDTH(5),
      .RESET_VALUE(A_IDLE)
  ) u_state_vote (
      .clk(clk),
      .rst_n(rst_n),
      .d(state_d),
      .q(state_q),
      .err(state_vote_err)
  );

  // vote the sizing and fallback control
  ij2_vote_bit #(
      .WIDTH(LAYERS + 10)
  ) u_control_vote (
      .clk(clk),
      .rst_n(rst_n),
      .d({size_mode_d, size_count_d, runs_d, final_d, fit_seen_d, refit_d, empty_d}),
      .q({size_mode_q, size_count_q, runs_q, final_q, fit_seen_q, refit_q, empty_q}),
      .err(control_vote_err)
  );

  // choose the next state, step the sizing and fallback control
  always @(*) begin
    state_d = state_q;
    size_mode_d = size_mode_q;
    size_count_d = size_count_q;
    runs_d = runs_q;
    final_d = final_q;
    fit_seen_d = fit_seen_q;
    refit_d = refit_q;
    empty_d = empty_q;
    case (state_q)
      A_IDLE: begin
        if (tile_valid) begin
          state_d = tile_data[TILE_W-1] ? A_DIM0 : A_EMIT;
          size_mode_d = IJ2_TMSG_EMIT;
          runs_d = 2'd0;
          final_d = 1'b0;
          fit_seen_d = 1'b0;
          refit_d = 1'b0;
          empty_d = {LAYERS{1'b0}};
        end
      end
      A_EMIT: begin
        if (pcrd_tile_ready) begin
          state_d = A_IDLE;
        end
      end
      A_DIM0: state_d = A_DIM1;
      A_DIM1: state_d = A_BUDGET;
      A_BUDGET: begin
        if (budget_done) begin
          state_d = A_TARGET;
        end
      end
      A_TARGET: begin
        if (target_done && !locate_busy) begin
          state_d = A_LOW;
        end
      end

      // A full event queue drops BUDGET_LOW and counts it, so the tile never waits here.
      A_LOW: state_d = A_COUNTS;
      A_COUNTS: begin
        if (run_done) begin
          state_d = A_SET;
        end
      end
      A_SET: begin
        if (hist_ready) begin
          state_d = A_HIST;
        end
      end
      A_HIST: begin
        if (run_done) begin
          state_d = A_DRAIN;
        end
      end
      A_DRAIN: begin
        if (drain_done) begin
          state_d = A_WALK;
        end
      end
      A_WALK: begin
        if (walk_done) begin
          state_d = A_DRY;
        end
      end
      A_DRY: begin
        if (run_done) begin
          state_d = A_SECOND;
        end
      end
      A_SECOND: state_d = A_FILL;
      A_FILL: begin
        if (run_done && final_q && !sig_match_q && !(&empty_q)) begin
          // Records sent unmeasured must be those of the run they repeat, so a rewrite that
          // lost other beats than that run writes every budgeted layer again empty.
          state_d = A_AGAIN;
          refit_d = 1'b0;
          empty_d = {LAYERS{1'b1}};
        end else if (run_done) begin
          state_d = final_q ? A_EMIT : A_SIZE;
          size_mode_d = final_q ? IJ2_TMSG_EMIT : IJ2_TMSG_SIZE;
          size_count_d = 4'd0;
        end
      end
      A_AGAIN: state_d = A_DRY;
      A_SIZE: begin
        if (pcrd_tile_ready) begin
          state_d = A_SIZEWAIT;
        end
      end
      A_SIZEWAIT: begin
        if (t2_size_valid) begin
          size_count_d = size_count_q + 4'd1;
          if (size_count_q + 4'd1 == layers_q) begin
            state_d = A_MEASURE;
            runs_d = runs_q + 2'd1;
          end
        end
      end
      A_MEASURE: state_d = A_DECIDE;
      A_DECIDE: state_d = A_COMPARE;
      A_COMPARE: state_d = A_JUDGE;
      A_JUDGE: begin
        if (!any_over && (!any_short || runs_q == MAX_RUNS)) begin
          state_d = A_EMIT;
          size_mode_d = IJ2_TMSG_EMIT;
        end else if (runs_q != MAX_RUNS) begin
          state_d = A_SET;
          fit_seen_d = fit_seen_q | !any_over;
        end else begin
          // The third run is over: write the records of the latest fitting run again, or empty
          // the layers from the fallback layer up, and send them unmeasured.
          state_d = A_AGAIN;
          final_d = 1'b1;
          refit_d = fit_seen_q;
          if (!fit_seen_q) begin
            for (layer = 0; layer < LAYERS; layer = layer + 1) begin
              empty_d[layer] = (layer >= fall_layer);
            end
          end
        end
      end
      default: state_d = A_IDLE;
    endcase
  end

  // Sign the positions of the beats that the fill passes could not read, for the run that a
  // rewrite repeats and for the rewrite itself. A histogram word only moves keys, which the
  // rewrite keeps, so it is not signed.
  ij2_crc32 #(
      .BYTES(3)
  ) u_sig_crc (
      .crc_in(sig_q),
      .data(beat_pos),
      .count(2'd3),
      .crc_out(sig_next)
  );

  always @(*) begin
    sig_d = sig_q;
    kept_sig_d = kept_sig_q;
    if (state_q == A_SET || state_q == A_AGAIN) begin
      sig_d = 32'hFFFF_FFFF;
    end else if (beat_err && (state_q == A_DRY || state_q == A_FILL)) begin
      sig_d = sig_next;
    end
    if (state_q == A_JUDGE && ((runs_q != MAX_RUNS && !any_over) ||
                               (runs_q == MAX_RUNS && any_over && !fit_seen_q))) begin
      kept_sig_d = sig_q;
    end
  end

  // Vote both signatures, because a flipped bit would empty every budgeted layer of the tile.
  ij2_vote_bit #(
      .WIDTH(64)
  ) u_sig_vote (
      .clk(clk),
      .rst_n(rst_n),
      .d({sig_d, kept_sig_d}),
      .q({sig_q, kept_sig_q}),
      .err(sig_vote_err)
  );

  always @(posedge clk) begin
    sig_match_q <= (sig_q == kept_sig_q);
  end

  // judge the sizing run
  generate
    for (lane = 0; lane < LAYERS; lane = lane + 1) begin : g_layer
      assign sizes[lane*32+:32] = size_q[lane];
      assign targets[lane*TGT_W+:TGT_W] = target_q[lane];
      assign adjusts[lane*TGT_W+:TGT_W] = adjust_q[lane];
      assign limits[lane*TGT_W+:TGT_W] = limit_q[lane];
      assign reach_wide[lane] = {
        {(TGT_W - ADJ_W) {reach_tab[lane*ADJ_W+ADJ_W-1]}}, reach_tab[lane*ADJ_W+:ADJ_W]
      };
      assign adjust_wide[lane] = adjust_q[lane];
    end
  endgenerate

  ij2_pcrd_alloc_judge u_judge (
      .clk(clk),
      .measure_step(state_q == A_MEASURE),
      .decide_step(state_q == A_DECIDE),
      .compare_step(state_q == A_COMPARE),
      .judged(judged),
      .sizes(sizes),
      .reach(reach_tab),
      .estimates(estimates),
      .spent(spent),
      .adjusts(adjusts),
      .limits(limits),
      .over(over),
      .short(short),
      .any_over(any_over),
      .any_short(any_short),
      .proposals(proposals),
      .next_limits(next_limits),
      .fall_layer(fall_layer)
  );

  // datapath of the sequencer
  always @(posedge clk) begin
    case (state_q)
      A_IDLE: begin
        tile_q <= tile_data[IJ2_TMSG_W-1:0];
      end
      A_TARGET: begin
        // A tile allocated again comes without its block count, so the subband walk gives it.
        if (nblocks == {K_W{1'b0}} && !locate_busy) begin
          tile_q[IJ2_TMSG_NBLK_LSB+:K_W] <= locate_total;
        end
      end
      A_BUDGET: begin
        if (init_valid) begin
          adjust_q[init_layer] <= {CORR_W{1'b0}};
          limit_q[init_layer] <= {1'b0, {(CORR_W - 1) {1'b1}}};
        end
      end
      A_HIST, A_DRAIN: begin
        // The walk starts after this pass and its drain, so the targets are loaded throughout.
        for (layer = 0; layer < LAYERS; layer = layer + 1) begin
          target_q[layer] <= target_sum_q[layer];
        end
      end
      A_SIZEWAIT: begin
        if (t2_size_valid) begin
          size_q[size_count_q[2:0]] <= t2_size_bytes;
        end
      end
      A_JUDGE: begin
        // the layers over or short take their proposed corrections, the over ones a new limit
        for (layer = 0; layer < LAYERS; layer = layer + 1) begin
          if (runs_q != MAX_RUNS && (over[layer] || short[layer])) begin
            adjust_q[layer] <= proposals[layer*TGT_W+:TGT_W];
          end
          if (runs_q != MAX_RUNS && over[layer]) begin
            limit_q[layer] <= next_limits[layer*TGT_W+:TGT_W];
          end
        end
      end
      default: begin
      end
    endcase
  end

  // Sum the reachable sizes and the corrections in two halves over two cycles. The sum is
  // needed only when the walk starts, many cycles after a correction changes.
  always @(posedge clk) begin
    for (layer = 0; layer < LAYERS; layer = layer + 1) begin
      sum_low_q[layer] <= {1'b0, reach_wide[layer][SUM_LOW_W-1:0]} +
          {1'b0, adjust_wide[layer][SUM_LOW_W-1:0]};
      reach_high_q[layer] <= reach_wide[layer][TGT_W-1:SUM_LOW_W];
      adjust_high_q[layer] <= adjust_wide[layer][TGT_W-1:SUM_LOW_W];
      target_sum_q[layer][SUM_LOW_W-1:0] <= sum_low_q[layer][SUM_LOW_W-1:0];
      target_sum_q[layer][TGT_W-1:SUM_LOW_W] <= reach_high_q[layer] + adjust_high_q[layer] +
          {{(TGT_W - SUM_LOW_W - 1) {1'b0}}, sum_low_q[layer][SUM_LOW_W]};
    end
  end

  // log one uncorrectable histogram word a search
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_unc_seen_q <= 1'b0;
    end else if (state_q == A_SET) begin
      hist_unc_seen_q <= 1'b0;
    end else if (hist_unc) begin
      hist_unc_seen_q <= 1'b1;
    end
  end

  // Compare the list with the tile's slot a cycle ahead, because the 256:1 flag select and the
  // slot compares would otherwise sit in front of the summary write and the block lookup.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      void_here_q <= {IJ2_VOID_N{1'b0}};
      slot_void_q <= 1'b0;
    end else begin
      for (entry = 0; entry < IJ2_VOID_N; entry = entry + 1) begin
        void_here_q[entry] <= void_list[entry*IJ2_VOID_ENTRY_W+IJ2_VOID_VALID] &&
            void_list[entry*IJ2_VOID_ENTRY_W+IJ2_VOID_SLOT_LSB+:IJ2_DESC_SLOT_W] ==
            tile_q[IJ2_TMSG_SLOT_LSB+:IJ2_DESC_SLOT_W];
      end
      slot_void_q <= void_list[IJ2_VOID_TILE_LSB+tile_q[IJ2_TMSG_SLOT_LSB+:IJ2_DESC_SLOT_W]];
    end
  end

  generate
    for (lane = 0; lane < IJ2_VOID_N; lane = lane + 1) begin : g_void_k
      assign void_entry_k[lane*K_W+:K_W] = void_list[lane*IJ2_VOID_ENTRY_W+IJ2_VOID_K_LSB+:K_W];
    end
  endgenerate

  // list a block whose layer record write failed
  assign void_add  = rec_err_valid;
  assign void_slot = tile_q[IJ2_TMSG_SLOT_LSB+:IJ2_DESC_SLOT_W];
  assign void_k    = rec_err_block;

  wire run_queue_cor;

  // histogram and fill passes, the walk
  ij2_pcrd_alloc_run u_run (
      .clk(clk),
      .rst_n(rst_n),
      .counts_setup(state_q == A_DIM1),
      .hist_setup(state_q == A_SET),
      .dry_setup(state_q == A_WALK || state_q == A_AGAIN),
      .fill_setup(state_q == A_SECOND),
      .run_state(state_q == A_COUNTS || state_q == A_HIST || state_q == A_DRY ||
                 state_q == A_FILL),
      .run_done(run_done),
      .drain_state(state_q == A_DRAIN),
      .drain_done(drain_done),
      .walk_state(state_q == A_WALK),
      .walk_done(walk_done),
      .hist_ready(hist_ready),
      .setup_walk(state_q == A_WALK && walk_done),
      .setup_keep(state_q == A_JUDGE && runs_q != MAX_RUNS && !any_over),
      .setup_fit(state_q == A_AGAIN && refit_q),
      .setup_empty(state_q == A_AGAIN && !refit_q),
      .empty_mask(empty_q),
      .targets(targets),
      .last_budget(last_lossy),
      .layers(layers_q),
      .pk_bytes(pk_bytes_q),
      .nblocks(nblocks),
      .hull_base(hull_base_q),
      .rec_base(rec_base_q),
      .void_k(void_entry_k),
      .void_here(void_here_q),
      .slot_void(slot_void_q),
      .estimates(estimates),
      .spent(spent),
      .beat_err(beat_err),
      .beat_pos(beat_pos),
      .writes_idle(writes_idle),
      .hdr_err_valid(hdr_err_valid),
      .hdr_err_block(hdr_err_block),
      .rec_err_valid(rec_err_valid),
      .rec_err_block(rec_err_block),
      .sum_unc_valid(sum_unc_valid),
      .sum_unc_block(sum_unc_block),
      .hist_unc(hist_unc),
      .cor(cor),
      .vote_err(run_vote_err),
      .mem_ar_valid(mem_ar_valid),
      .mem_ar_ready(mem_ar_ready),
      .mem_ar_addr(mem_ar_addr),
      .mem_ar_len(mem_ar_len),
      .mem_r_valid(mem_r_valid),
      .mem_r_data(mem_r_data),
      .mem_r_last(mem_r_last),
      .mem_r_err(mem_r_err),
      .mem_aw_valid(mem_aw_valid),
      .mem_aw_ready(mem_aw_ready),
      .mem_aw_addr(mem_aw_addr),
      .mem_aw_len(mem_aw_len),
      .mem_w_valid(mem_w_valid),
      .mem_w_ready(mem_w_ready),
      .mem_w_data(mem_w_data),
      .mem_w_last(mem_w_last),
      .mem_b_valid(mem_b_valid),
      .mem_b_err(mem_b_err),
      .queue_cor(run_queue_cor)
  );

  assign vote_err = state_vote_err | control_vote_err | run_vote_err | ev_vote_err | sig_vote_err;

  wire ev_queue_cor;
  wire ev_queue_unc;

  // events: lost hull reads, failed record writes, budget below the empty tile-part
  ij2_pcrd_alloc_ev u_ev (
      .clk(clk),
      .rst_n(rst_n),
      .tile_msg(tile_q),
      .locate_start(state_q == A_BUDGET && budget_first),
      .tile_w(tile_w_q),
      .tile_h(tile_h_q),
      .levels(cfg_tile[IJ2_CFG_LEVELS_LSB+:3]),
      .locate_busy(locate_busy),
      .locate_total(locate_total),
      .low_valid(state_q == A_LOW && (|starved)),
      .low_layer(low_layer),
      .hdr_err_valid(hdr_err_valid),
      .hdr_err_block(hdr_err_block),
      .rec_err_valid(rec_err_valid),
      .rec_err_block(rec_err_block),
      .rec_err_lost(void_lost),
      .sum_unc_valid(sum_unc_valid),
      .sum_unc_block(sum_unc_block),
      .hist_unc_valid(hist_unc && !hist_unc_seen_q),
      .ev_valid(ev_valid),
      .ev_ready(ev_ready),
      .ev_data(ev_data),
      .vote_err(ev_vote_err),
      .queue_cor(ev_queue_cor),
      .queue_unc(ev_queue_unc)
  );

  // Fields and status this module leaves unused, gathered for the linter.
  wire unused_inputs = &{1'b0, cfg_glb, unlimited_q, writes_idle, budgets};

  // queue errors to the unit
  assign queue_cor = ev_queue_cor | run_queue_cor;
  assign queue_unc = ev_queue_unc;

endmodule
