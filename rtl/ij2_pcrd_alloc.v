// Rate allocation threshold search and sizing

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
  localparam KEY_W = IJ2_PCRD_KEY_W;
  localparam [KEY_W-1:0] KEY_MAX = {KEY_W{1'b1}};
  localparam MAX_RETRY = 3;
  localparam CANDS = IJ2_PCRD_CANDS;
  localparam ADJ_W = IJ2_PCRD_ADJ_W;
  localparam [22:0] STEP_CAP = {23{1'b1}};
  localparam CAND_LOG2 = 4;

  // sequencer states
  localparam [4:0] A_IDLE = 5'd0;
  localparam [4:0] A_EMIT = 5'd1;
  localparam [4:0] A_DIM0 = 5'd2;
  localparam [4:0] A_DIM1 = 5'd3;
  localparam [4:0] A_BUDGET = 5'd4;
  localparam [4:0] A_COUNTS = 5'd5;
  localparam [4:0] A_LAYER = 5'd6;
  localparam [4:0] A_ITER = 5'd7;
  localparam [4:0] A_SEARCH = 5'd8;
  localparam [4:0] A_JUDGE = 5'd9;
  localparam [4:0] A_COMMIT = 5'd10;
  localparam [4:0] A_NEXT = 5'd11;
  localparam [4:0] A_DRAIN = 5'd12;
  localparam [4:0] A_SIZE = 5'd13;
  localparam [4:0] A_SIZEWAIT = 5'd14;
  localparam [4:0] A_CHECK = 5'd15;
  localparam [4:0] A_FALLBACK = 5'd16;
  localparam [4:0] A_LOW = 5'd17;
  localparam [4:0] A_LAYER2 = 5'd18;
  localparam [4:0] A_JUDGE2 = 5'd19;
  localparam [4:0] A_GAIN = 5'd20;
  localparam [4:0] A_TARGET = 5'd22;
  localparam [4:0] A_PICK = 5'd23;
  localparam [4:0] A_CHECK0 = 5'd24;
  localparam [4:0] A_ROUND = 5'd25;
  localparam [4:0] A_CHECK1 = 5'd26;
  localparam [4:0] A_CHECK2 = 5'd27;
  localparam [4:0] A_CHECK3 = 5'd28;

  wire [4:0] state_q;
  reg [4:0] state_d;
  reg [IJ2_TMSG_W-1:0] tile_q;
  wire size_mode_q;
  reg size_mode_d;
  wire [IJ2_CFG_W-1:0] cfg_tile;
  wire [K_W-1:0] nblocks;

  // tile settings
  wire [IJ2_TILE_DIM_W-1:0] tile_w_q;
  wire [IJ2_TILE_DIM_W-1:0] tile_h_q;
  wire [IJ2_ADDR_W-1:0] hull_base_q;
  wire [IJ2_ADDR_W-1:0] rec_base_q;
  wire [3:0] layers_q;
  wire [7:0] pk_bytes_q;
  wire [IJ2_MAX_LAYERS*32-1:0] budgets;
  wire [IJ2_MAX_LAYERS*ADJ_W-1:0] reach_tab;
  wire budget_first;
  wire budget_done;
  wire init_valid;
  wire [2:0] init_layer;
  wire target_done;

  // per layer: budget, search target, key, every-pass flag, reruns
  reg signed [ADJ_W-1:0] adjust_q[0:IJ2_MAX_LAYERS-1];
  reg [KEY_W-1:0] key_q[0:IJ2_MAX_LAYERS-1];
  wire [IJ2_MAX_LAYERS-1:0] unlimited_q;
  wire [IJ2_MAX_LAYERS-1:0] all_q;
  reg [1:0] retry_q[0:IJ2_MAX_LAYERS-1];
  reg [31:0] size_q[0:IJ2_MAX_LAYERS-1];
  wire [2:0] layer_q;
  reg [2:0] layer_d;
  reg [2:0] fail_q;
  wire [3:0] size_count_q;
  reg [3:0] size_count_d;
  reg [KEY_W-1:0] lo_q;
  reg [KEY_W-1:0] hi_q;
  reg signed [33:0] eff_q;
  reg signed [ADJ_W-1:0] eff_reach_q;
  reg signed [ADJ_W-1:0] eff_adjust_q;
  reg [CANDS-1:0] fits_q;
  reg fail_found_q;
  reg [22:0] overshoot_q;
  reg [22:0] decrement_q;
  reg [22:0] room_left_q[0:IJ2_MAX_LAYERS-1];
  wire [23:0] decrement_sum;
  reg signed [ADJ_W-1:0] lowered_q[0:IJ2_MAX_LAYERS-1];
  wire pick_found;
  wire [CAND_LOG2-1:0] pick_index;
  wire [CAND_LOG2-1:0] pick_below;
  wire low_logged_q;
  reg low_logged_d;
  wire fallback_q;
  reg fallback_d;
  wire fail_found;
  wire [2:0] fail_layer;
  wire fall_found;
  wire [2:0] fall_layer;
  wire [KEY_W-1:0] fall_key;
  reg fall_found_q;
  reg [2:0] fall_layer_q;
  reg [KEY_W-1:0] fall_key_q;
  reg [KEY_W-1:0] fall_step_q;
  wire [31:0] overshoot;
  wire [IJ2_MAX_LAYERS*32-1:0] sizes;
  wire [IJ2_MAX_LAYERS*KEY_W-1:0] keys;
  wire run_done;

  // pass results
  wire [CANDS*KEY_W-1:0] cand_keys;
  wire [CANDS*32-1:0] estimates;
  wire [31:0] room_q;
  wire [31:0] next_cost_q;
  wire round_took_q;
  wire writes_idle;
  wire hdr_err_valid;
  wire [K_W-1:0] hdr_err_block;
  wire sum_unc_valid;
  wire state_vote_err;
  wire control_vote_err;
  wire pass_vote_err;
  wire ev_vote_err;
  wire locate_busy;
  wire [K_W-1:0] locate_total;
  wire [K_W-1:0] sum_unc_block;
  wire rec_err_valid;
  genvar lane;

  wire fill_en_q;
  wire refilled_q;
  reg refilled_d;
  wire [IJ2_MAX_LAYERS-1:0] low_mask_q;
  reg [IJ2_MAX_LAYERS-1:0] low_mask_d;
  wire refill_any_q;
  wire [2:0] refill_low_q;
  wire gain_done;
  wire gain_add_valid;
  wire [2:0] gain_layer;
  wire signed [ADJ_W-1:0] gain_amount;
  reg [31:0] hi_est_q;
  reg hi_est_valid_q;
  wire [2:0] last_lossy;

  wire ev_in_ready;
  integer layer;
  integer cand;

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

  // tile size, budgets and search targets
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
      .reach(reach_tab)
  );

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

  // vote the layer, sizing and fallback control
  ij2_vote_bit #(
      .WIDTH(IJ2_MAX_LAYERS + 11)
  ) u_control_vote (
      .clk(clk),
      .rst_n(rst_n),
      .d({size_mode_d, layer_d, size_count_d, low_logged_d, fallback_d, refilled_d, low_mask_d}),
      .q({size_mode_q, layer_q, size_count_q, low_logged_q, fallback_q, refilled_q, low_mask_q}),
      .err(control_vote_err)
  );

  // choose the next state, step the layer, sizing and fallback control
  always @(*) begin
    state_d = state_q;
    size_mode_d = size_mode_q;
    layer_d = layer_q;
    size_count_d = size_count_q;
    low_logged_d = low_logged_q;
    fallback_d = fallback_q;
    refilled_d = refilled_q;
    low_mask_d = low_mask_q;
    case (state_q)
      A_IDLE: begin
        if (tile_valid) begin
          state_d = tile_data[TILE_W-1] ? A_DIM0 : A_EMIT;
          size_mode_d = IJ2_TMSG_EMIT;
          layer_d = 3'd0;
          low_logged_d = 1'b0;
          fallback_d = 1'b0;
          refilled_d = 1'b0;
          low_mask_d = {IJ2_MAX_LAYERS{1'b0}};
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
          state_d = A_COUNTS;
        end
      end
      A_COUNTS: begin
        if (run_done) begin
          state_d = A_LAYER;
        end
      end
      A_LAYER: state_d = A_LAYER2;
      A_LAYER2: begin
        state_d = all_q[layer_q] ? A_COMMIT : A_ITER;
      end
      A_ITER: state_d = A_SEARCH;
      A_SEARCH: begin
        if (run_done) begin
          state_d = A_JUDGE;
        end
      end
      A_JUDGE: state_d = A_PICK;
      A_PICK: state_d = A_JUDGE2;
      A_JUDGE2: begin
        state_d = (lo_q == hi_q) ? A_COMMIT : A_ITER;
      end
      A_COMMIT: begin
        if (run_done) begin
          state_d = A_NEXT;
        end
      end
      A_NEXT: begin
        if (fill_en_q && round_took_q && next_cost_q <= room_q) begin
          state_d = A_ROUND;
        end else if (fallback_q || {1'b0, layer_q} + 4'd1 == layers_q) begin
          state_d = A_DRAIN;
          fallback_d = 1'b0;
        end else begin
          state_d = A_LAYER;
          layer_d = layer_q + 3'd1;
        end
      end
      A_DRAIN: begin
        if (writes_idle) begin
          state_d = A_SIZE;
          size_mode_d = IJ2_TMSG_SIZE;
          size_count_d = 4'd0;
        end
      end
      A_SIZE: begin
        if (pcrd_tile_ready) begin
          state_d = A_SIZEWAIT;
        end
      end
      A_SIZEWAIT: begin
        if (t2_size_valid) begin
          size_count_d = size_count_q + 4'd1;
          if (size_count_q + 4'd1 == layers_q) begin
            state_d = A_CHECK0;
          end
        end
      end
      A_CHECK0: state_d = A_CHECK1;
      A_CHECK1: state_d = A_CHECK2;
      A_CHECK2: state_d = A_CHECK3;
      A_CHECK3: state_d = (fail_found_q || refilled_q) ? A_CHECK : A_GAIN;
      A_GAIN: begin
        if (gain_done) begin
          state_d = A_CHECK;
        end
      end
      A_CHECK: begin
        if (!fail_found_q && !refilled_q && refill_any_q) begin
          state_d = A_LAYER;
          layer_d = refill_low_q;
          refilled_d = 1'b1;
        end else if (fail_found_q) begin
          if (fall_found_q && retry_q[fall_layer_q] != MAX_RETRY[1:0]) begin
            state_d = A_LAYER;
            layer_d = fall_layer_q;
          end else begin
            state_d = A_FALLBACK;
          end
        end else begin
          state_d = A_EMIT;
          size_mode_d = IJ2_TMSG_EMIT;
        end
      end
      A_FALLBACK: begin
        if (fall_found_q) begin
          state_d = A_COMMIT;
          layer_d = fall_layer_q;
          fallback_d = 1'b1;
        end else begin
          state_d = A_LOW;
        end
      end
      A_ROUND: begin
        state_d = A_COMMIT;
      end
      A_LOW: begin
        // Layers below the empty tile-part count as fitting from now on, so the layers above
        // them still get their refill.
        low_logged_d = 1'b1;
        if (low_logged_q || ev_in_ready) begin
          state_d = A_CHECK0;
          for (layer = 0; layer < IJ2_MAX_LAYERS; layer = layer + 1) begin
            if (layer <= fail_q) begin
              low_mask_d[layer] = 1'b1;
            end
          end
        end
      end
      default: state_d = A_IDLE;
    endcase
  end

  // refill gains of the layers that measured short
  ij2_pcrd_alloc_gain u_gain (
      .clk(clk),
      .start(state_q == A_CHECK0),
      .step(state_q == A_GAIN),
      .done(gain_done),
      .last_lossy(last_lossy),
      .reach(reach_tab),
      .sizes(sizes),
      .add_valid(gain_add_valid),
      .add_layer(gain_layer),
      .add_amount(gain_amount),
      .refill_any(refill_any_q),
      .refill_low(refill_low_q)
  );

  // measured sizes against the budgets, fallback step, search pick
  generate
    for (lane = 0; lane < IJ2_MAX_LAYERS; lane = lane + 1) begin : g_measure
      assign sizes[lane*32+:32] = size_q[lane];
      assign keys[lane*KEY_W+:KEY_W] = key_q[lane];
    end
  endgenerate

  ij2_pcrd_alloc_pick u_pick (
      .layers(layers_q),
      .unlimited(unlimited_q),
      .low_mask(low_mask_q),
      .all_layers(all_q),
      .sizes(sizes),
      .budgets(budgets),
      .keys(keys),
      .fail_last(fail_q),
      .fall_step(fall_step_q),
      .fail_found(fail_found),
      .fail_layer(fail_layer),
      .overshoot(overshoot),
      .fall_found(fall_found),
      .fall_layer(fall_layer),
      .fall_key(fall_key),
      .fits(fits_q),
      .pick_found(pick_found),
      .pick_index(pick_index)
  );

  // The candidate below the pick is read only when the pick is not the first. Its index keeps
  // the width of the pick, so the read stays inside the candidate keys when it wraps.
  assign pick_below = pick_index - 1'b1;

  // datapath of the sequencer
  always @(posedge clk) begin
    case (state_q)
      A_IDLE: begin
        tile_q <= tile_data[IJ2_TMSG_W-1:0];
        fall_step_q <= {{(KEY_W - 10) {1'b0}}, 10'd512};
      end
      A_TARGET: begin
        // A tile allocated again comes without its block count, so the subband walk gives it.
        if (nblocks == {K_W{1'b0}} && !locate_busy) begin
          tile_q[IJ2_TMSG_NBLK_LSB+:K_W] <= locate_total;
        end
      end
      A_BUDGET: begin
        if (init_valid) begin
          adjust_q[init_layer] <= {ADJ_W{1'b0}};
          retry_q[init_layer] <= 2'd0;
          key_q[init_layer] <= KEY_MAX;
        end
      end
      A_LAYER: begin
        hi_est_valid_q <= 1'b0;
        lo_q <= {KEY_W{1'b0}};
        hi_q <= all_q[layer_q] ? {KEY_W{1'b0}} :
            ((layer_q == 3'd0) ? KEY_MAX : key_q[layer_q-3'd1]);
        eff_reach_q <= reach_tab[layer_q*ADJ_W+:ADJ_W];
        eff_adjust_q <= adjust_q[layer_q];
      end
      A_LAYER2: begin
        eff_q <= {{(34 - ADJ_W) {eff_reach_q[ADJ_W-1]}}, eff_reach_q} +
            {{(34 - ADJ_W) {eff_adjust_q[ADJ_W-1]}}, eff_adjust_q};
      end
      A_JUDGE: begin
        for (cand = 0; cand < CANDS; cand = cand + 1) begin
          fits_q[cand] <= ($signed({2'b00, estimates[cand*32+:32]}) <= eff_q);
        end
      end
      A_PICK: begin
        // Every key below lo fails, and hi fits unless it is the upper limit.
        if (pick_found) begin
          hi_q <= cand_keys[pick_index*KEY_W+:KEY_W];
          hi_est_q <= estimates[pick_index*32+:32];
          hi_est_valid_q <= 1'b1;
          lo_q <= (pick_index == {CAND_LOG2{1'b0}}) ? lo_q :
              cand_keys[pick_below*KEY_W+:KEY_W] + 1'b1;
        end else begin
          lo_q <= hi_q;
        end
      end
      A_CHECK0: begin
        fail_found_q <= fail_found;
        fail_q <= fail_layer;
        overshoot_q <= (overshoot[31:23] != 9'd0) ? STEP_CAP : overshoot[22:0];
      end
      A_CHECK1: begin
        fall_found_q <= fall_found;
        fall_layer_q <= fall_layer;
        fall_key_q <= fall_key;
      end
      A_CHECK2: begin
        // A retry takes off the overshoot and the room that the fill left, so that the records
        // change even when the estimate was far below the measured size.
        decrement_q <= decrement_sum[23] ? STEP_CAP : decrement_sum[22:0];
      end
      A_CHECK3: begin
        for (layer = 0; layer < IJ2_MAX_LAYERS; layer = layer + 1) begin
          lowered_q[layer] <= adjust_q[layer] - $signed({{(ADJ_W - 23) {1'b0}}, decrement_q});
        end
      end
      A_GAIN: begin
        // raise the target of a layer that measured short
        if (gain_add_valid) begin
          adjust_q[gain_layer] <= adjust_q[gain_layer] + gain_amount;
        end
      end
      A_NEXT: begin
        key_q[layer_q] <= hi_q;
        room_left_q[layer_q] <= (!fill_en_q || room_q[31:23] != 9'd0) ?
            (fill_en_q ? STEP_CAP : 23'd0) : room_q[22:0];
      end
      A_SIZEWAIT: begin
        if (t2_size_valid) begin
          size_q[size_count_q[2:0]] <= t2_size_bytes;
        end
      end
      A_CHECK: begin
        // retries start again after the refill
        if (!fail_found_q && !refilled_q && refill_any_q) begin
          for (layer = 0; layer < IJ2_MAX_LAYERS; layer = layer + 1) begin
            retry_q[layer] <= 2'd0;
          end
        end

        // the decrement comes off every target from the retried layer to the failing one
        if (fail_found_q && fall_found_q && retry_q[fall_layer_q] != MAX_RETRY[1:0]) begin
          retry_q[fall_layer_q] <= retry_q[fall_layer_q] + 2'd1;
          for (layer = 0; layer < IJ2_MAX_LAYERS; layer = layer + 1) begin
            if (layer >= fall_layer_q && layer <= fail_q) begin
              adjust_q[layer] <= lowered_q[layer];
            end
          end
        end
      end
      A_FALLBACK: begin
        if (fall_found_q) begin
          hi_q <= fall_key_q;
          fall_step_q <= (fall_step_q[KEY_W-1]) ? fall_step_q : {fall_step_q[KEY_W-2:0], 1'b0};
        end
      end
      default: begin
      end
    endcase
  end

  assign decrement_sum = {1'b0, overshoot_q} + {1'b0, room_left_q[fall_layer_q]};

  wire run_queue_cor;

  // passes over the tile's hull segments
  ij2_pcrd_alloc_run u_run (
      .clk(clk),
      .rst_n(rst_n),
      .counts_setup(state_q == A_DIM1),
      .search_setup(state_q == A_ITER),
      .commit_setup(state_q == A_LAYER2 || state_q == A_JUDGE2),
      .round_setup(state_q == A_ROUND),
      .fallback_setup(state_q == A_FALLBACK),
      .floor_clear(state_q == A_IDLE || state_q == A_LAYER || state_q == A_FALLBACK),
      .run_state(state_q == A_COUNTS || state_q == A_SEARCH || state_q == A_COMMIT),
      .layer_done(state_q == A_NEXT),
      .run_done(run_done),
      .lo(lo_q),
      .hi(hi_q),
      .layer(layer_q),
      .layer_all(all_q[layer_q]),
      .hi_est_valid(hi_est_valid_q),
      .hi_est(hi_est_q),
      .eff(eff_q),
      .fall_key(fall_key_q),
      .fall_layer(fall_layer_q),
      .nblocks(nblocks),
      .hull_base(hull_base_q),
      .rec_base(rec_base_q),
      .pk_bytes(pk_bytes_q),
      .cand_keys(cand_keys),
      .estimates(estimates),
      .room(room_q),
      .next_cost(next_cost_q),
      .round_took(round_took_q),
      .fill_en(fill_en_q),
      .writes_idle(writes_idle),
      .hdr_err_valid(hdr_err_valid),
      .hdr_err_block(hdr_err_block),
      .rec_err_valid(rec_err_valid),
      .sum_unc_valid(sum_unc_valid),
      .sum_unc_block(sum_unc_block),
      .cor(cor),
      .vote_err(pass_vote_err),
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

  assign vote_err = state_vote_err | control_vote_err | pass_vote_err | ev_vote_err;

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
      .low_valid(state_q == A_LOW && !low_logged_q),
      .low_layer(fail_q),
      .ready(ev_in_ready),
      .hdr_err_valid(hdr_err_valid),
      .hdr_err_block(hdr_err_block),
      .rec_err_valid(rec_err_valid),
      .sum_unc_valid(sum_unc_valid),
      .sum_unc_block(sum_unc_block),
      .ev_valid(ev_valid),
      .ev_ready(ev_ready),
      .ev_data(ev_data),
      .vote_err(ev_vote_err),
      .queue_cor(ev_queue_cor),
      .queue_unc(ev_queue_unc)
  );

  // Fields and status this module leaves unused, gathered for the linter.
  wire unused_inputs = &{1'b0, cfg_glb};

  // queue errors to the unit
  assign queue_cor = ev_queue_cor | run_queue_cor;
  assign queue_unc = ev_queue_unc;

endmodule
