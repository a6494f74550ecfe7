// Rate allocation threshold search and sizing

module ij2_pcrd_alloc (
    clk,
    rst_n,
    cfg_frame,
    cfg_glb,
    tile_valid,
    tile_ready,
    tile_data,
    pcrd_tile_valid,
    pcrd_tile_ready,
    pcrd_tile_data,
    t2_size_valid,
    t2_size_bytes,
    mem_ar_valid,
    mem_ar_ready,
    mem_ar_addr,
    mem_ar_len,
    mem_r_valid,
    mem_r_data,
    mem_r_last,
    mem_r_err,
    mem_aw_valid,
    mem_aw_ready,
    mem_aw_addr,
    mem_aw_len,
    mem_w_valid,
    mem_w_ready,
    mem_w_data,
    mem_w_last,
    mem_b_valid,
    mem_b_err,
    ev_valid,
    ev_ready,
    ev_data,
    cor,
    vote_err
);

  `include "ij2_defs.vh"

  localparam TILE_W = IJ2_TMSG_W + 1;
  localparam K_W = IJ2_DESC_BLK_W;
  localparam KEY_W = IJ2_PCRD_KEY_W;
  localparam [KEY_W-1:0] KEY_MAX = {KEY_W{1'b1}};
  localparam MAX_RETRY = 3;
  localparam CANDS = IJ2_PCRD_CANDS;
  localparam ADJ_W = 30;
  localparam [22:0] STEP_CAP = {23{1'b1}};
  localparam CAND_LOG2 = 4;

  // pass kinds
  localparam [1:0] RUN_COUNTS = IJ2_PCRD_RUN_COUNTS;
  localparam [1:0] RUN_SEARCH = IJ2_PCRD_RUN_SEARCH;
  localparam [1:0] RUN_COMMIT = IJ2_PCRD_RUN_COMMIT;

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


  input wire clk;
  input wire rst_n;
  input wire [IJ2_NBANK*IJ2_CFG_W-1:0] cfg_frame;
  input wire [IJ2_GLB_W-1:0] cfg_glb;

  // finished tiles from the hull builder
  input wire tile_valid;
  output wire tile_ready;
  input wire [TILE_W-1:0] tile_data;

  // tier-2
  output wire pcrd_tile_valid;
  input wire pcrd_tile_ready;
  output wire [IJ2_TMSG_W-1:0] pcrd_tile_data;
  input wire t2_size_valid;
  input wire [31:0] t2_size_bytes;

  // hull reads
  output wire mem_ar_valid;
  input wire mem_ar_ready;
  output wire [IJ2_ADDR_W-1:0] mem_ar_addr;
  output wire [IJ2_LEN_W-1:0] mem_ar_len;
  input wire mem_r_valid;
  input wire [IJ2_DATA_W-1:0] mem_r_data;
  input wire mem_r_last;
  input wire mem_r_err;

  // layer record writes
  output wire mem_aw_valid;
  input wire mem_aw_ready;
  output wire [IJ2_ADDR_W-1:0] mem_aw_addr;
  output wire [IJ2_LEN_W-1:0] mem_aw_len;
  output wire mem_w_valid;
  input wire mem_w_ready;
  output wire [IJ2_DATA_W-1:0] mem_w_data;
  output wire mem_w_last;
  input wire mem_b_valid;
  input wire mem_b_err;

  // events
  output wire ev_valid;
  input wire ev_ready;
  output wire [IJ2_EV_W-1:0] ev_data;
  output wire cor;
  output wire vote_err;

  wire [4:0] state_q;
  reg [4:0] state_d;
  reg [IJ2_TMSG_W-1:0] tile_q;
  wire size_mode_q;
  reg size_mode_d;
  wire [IJ2_CFG_W-1:0] cfg_tile;
  wire [K_W-1:0] nblocks;

  // tile settings
  reg [16:0] rem_w_q;
  reg [16:0] rem_h_q;
  reg [11:0] tile_w_q;
  reg [11:0] tile_h_q;
  reg [23:0] area_q;
  reg [IJ2_ADDR_W-1:0] slot_addr_q;
  reg [IJ2_ADDR_W-1:0] hull_base_q;
  reg [IJ2_ADDR_W-1:0] rec_base_q;
  reg [IJ2_ADDR_W-1:0] hull_off_q;
  reg [IJ2_ADDR_W-1:0] rec_off_q;
  reg [3:0] layers_q;
  reg [3:0] packets_q;
  reg [3:0] marker_bytes_q;

  // per layer: budget, search target, key, every-pass flag, reruns
  reg [31:0] budget_q[0:IJ2_MAX_LAYERS-1];
  reg signed [ADJ_W-1:0] reach_tab_q[0:IJ2_MAX_LAYERS-1];
  reg signed [ADJ_W-1:0] adjust_q[0:IJ2_MAX_LAYERS-1];
  reg [KEY_W-1:0] key_q[0:IJ2_MAX_LAYERS-1];
  reg [IJ2_MAX_LAYERS-1:0] unlimited_q;
  reg [IJ2_MAX_LAYERS-1:0] all_q;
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
  reg [3:0] reach_scan_q;
  reg [CANDS-1:0] fits_q;
  reg fail_found_q;
  reg [22:0] overshoot_q;
  reg [22:0] decrement_q;
  reg [22:0] room_left_q[0:IJ2_MAX_LAYERS-1];
  wire [23:0] decrement_sum;
  reg signed [ADJ_W-1:0] lowered_q[0:IJ2_MAX_LAYERS-1];
  reg pick_found;
  reg [CAND_LOG2-1:0] pick_index;
  wire low_logged_q;
  reg low_logged_d;
  wire fallback_q;
  reg fallback_d;
  reg [7:0] pk_bytes_q;
  reg fail_found;
  reg [2:0] fail_layer;
  reg fall_found;
  reg [2:0] fall_layer;
  reg [KEY_W-1:0] fall_key;
  reg fall_found_q;
  reg [2:0] fall_layer_q;
  reg [KEY_W-1:0] fall_key_q;
  reg [KEY_W-1:0] fall_upper;
  reg [KEY_W-1:0] fall_step_q;
  reg [31:0] overshoot;
  reg entered_q;
  wire run_state;
  wire run_go;
  wire run_busy;

  // stream control
  reg [1:0] run_kind_q;
  reg run_all_q;
  reg [KEY_W-1:0] cand_q[0:CANDS-1];
  reg [2:0] run_layer_q;
  wire run_done;

  // pass results
  wire [CANDS*KEY_W-1:0] cand_keys;
  wire [CANDS*32-1:0] estimates;
  wire [31:0] est_q[0:CANDS-1];
  wire [31:0] room_q;
  wire [31:0] next_cost_q;
  wire round_took_q;
  wire [K_W:0] added_blocks;
  wire writes_idle;
  wire hdr_err_valid;
  wire [K_W-1:0] hdr_err_block;
  wire sum_unc_valid;
  wire state_vote_err;
  wire control_vote_err;
  wire pass_vote_err;
  wire locate_vote_err;
  wire locate_busy;
  wire [K_W-1:0] ev_block;
  wire [2:0] ev_res;
  wire [1:0] ev_sb;
  wire [K_W-1:0] sum_unc_block;
  wire rec_err_valid;
  reg [15:0] hdr_q[0:IJ2_MAX_LAYERS-1];
  wire [15:0] hdr_base;
  genvar lane;

  reg fill_en_q;
  reg floor_self_q;
  reg [31:0] slack_init_q;
  wire refilled_q;
  reg refilled_d;
  wire [IJ2_MAX_LAYERS-1:0] low_mask_q;
  reg [IJ2_MAX_LAYERS-1:0] low_mask_d;
  reg refill_any_q;
  reg [2:0] refill_low_q;
  reg [3:0] gain_scan_q;
  reg [1:0] gain_phase_q;
  reg signed [ADJ_W-1:0] slack_q;
  reg signed [ADJ_W-1:0] gain_reach_q;
  reg signed [ADJ_W-1:0] gain_q;
  reg short_q;
  reg reach_phase_q;
  reg signed [ADJ_W-1:0] reach_q;
  reg signed [ADJ_W-1:0] reach_less_q;
  reg signed [ADJ_W-1:0] reach_budget_q;
  wire [2:0] reach_layer;
  wire [2:0] gain_layer;
  reg [31:0] hi_est_q;
  reg hi_est_valid_q;
  reg [2:0] last_lossy;

  // events
  reg ev_in_valid;
  reg [IJ2_EV_W-1:0] ev_in_data;
  wire ev_in_ready;
  wire [$clog2(4):0] ev_count;
  reg [15:0] ev_lost_q;

  wire [2:0] scan_layer;
  reg [3:0] scan_q;
  integer layer;
  integer cand;

  assign cfg_tile = cfg_frame[tile_q[IJ2_TMSG_BANK_LSB]*IJ2_CFG_W+:IJ2_CFG_W];
  assign nblocks  = tile_q[IJ2_TMSG_NBLK_LSB+:K_W];

  // the tile is taken when idle; lossless tiles pass straight on
  assign tile_ready = rst_n & (state_q == A_IDLE);
  assign pcrd_tile_valid = (state_q == A_EMIT) || (state_q == A_SIZE);
  assign pcrd_tile_data = {size_mode_q, tile_q[IJ2_TMSG_W-2:0]};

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

  // choose the next state
  always @(*) begin
    state_d = state_q;
    case (state_q)
      A_IDLE: begin
        if (tile_valid) begin
          state_d = tile_data[TILE_W-1] ? A_DIM0 : A_EMIT;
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
        if (scan_q == 4'd9) begin
          state_d = A_TARGET;
        end
      end
      A_TARGET: begin
        if (reach_scan_q == 4'd1 && reach_phase_q && !locate_busy) begin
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
        end else begin
          state_d = A_LAYER;
        end
      end
      A_DRAIN: begin
        if (writes_idle) begin
          state_d = A_SIZE;
        end
      end
      A_SIZE: begin
        if (pcrd_tile_ready) begin
          state_d = A_SIZEWAIT;
        end
      end
      A_SIZEWAIT: begin
        if (t2_size_valid) begin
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
        if (gain_scan_q == 4'd0) begin
          state_d = A_CHECK;
        end
      end
      A_CHECK: begin
        if (!fail_found_q && !refilled_q && refill_any_q) begin
          state_d = A_LAYER;
        end else if (fail_found_q) begin
          if (fall_found_q && retry_q[fall_layer_q] != MAX_RETRY[1:0]) begin
            state_d = A_LAYER;
          end else begin
            state_d = A_FALLBACK;
          end
        end else begin
          state_d = A_EMIT;
        end
      end
      A_FALLBACK: begin
        if (fall_found_q) begin
          state_d = A_COMMIT;
        end else begin
          state_d = A_LOW;
        end
      end
      A_ROUND: begin
        state_d = A_COMMIT;
      end
      A_LOW: begin
        if (low_logged_q || ev_in_ready) begin
          state_d = A_CHECK0;
        end
      end
      default: state_d = A_IDLE;
    endcase
  end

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

  // step the layer, sizing and fallback control
  always @(*) begin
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
          size_mode_d = IJ2_TMSG_EMIT;
          layer_d = 3'd0;
          low_logged_d = 1'b0;
          fallback_d = 1'b0;
          refilled_d = 1'b0;
          low_mask_d = {IJ2_MAX_LAYERS{1'b0}};
        end
      end
      A_NEXT: begin
        if (!(fill_en_q && round_took_q && next_cost_q <= room_q)) begin
          if (fallback_q || {1'b0, layer_q} + 4'd1 == layers_q) begin
            fallback_d = 1'b0;
          end else begin
            layer_d = layer_q + 3'd1;
          end
        end
      end
      A_DRAIN: begin
        if (writes_idle) begin
          size_mode_d = IJ2_TMSG_SIZE;
          size_count_d = 4'd0;
        end
      end
      A_SIZEWAIT: begin
        if (t2_size_valid) begin
          size_count_d = size_count_q + 4'd1;
        end
      end
      A_CHECK: begin
        if (!fail_found_q && !refilled_q && refill_any_q) begin
          layer_d = refill_low_q;
          refilled_d = 1'b1;
        end else if (fail_found_q) begin
          if (fall_found_q && retry_q[fall_layer_q] != MAX_RETRY[1:0]) begin
            layer_d = fall_layer_q;
          end
        end else begin
          size_mode_d = IJ2_TMSG_EMIT;
        end
      end
      A_FALLBACK: begin
        if (fall_found_q) begin
          layer_d = fall_layer_q;
          fallback_d = 1'b1;
        end
      end
      A_LOW: begin
        // Layers below the empty tile-part count as fitting from now on, so the layers above
        // them still get their refill.
        low_logged_d = 1'b1;
        if (low_logged_q || ev_in_ready) begin
          for (layer = 0; layer < IJ2_MAX_LAYERS; layer = layer + 1) begin
            if (layer <= fail_q) begin
              low_mask_d[layer] = 1'b1;
            end
          end
        end
      end
      default: begin
      end
    endcase
  end

  // first layer over its budget, and the highest layer at or below it that still adds passes
  always @(*) begin
    fail_found = 1'b0;
    fail_layer = 3'd0;
    for (layer = IJ2_MAX_LAYERS - 1; layer >= 0; layer = layer - 1) begin
      if (layer < layers_q && !unlimited_q[layer] && !low_mask_q[layer] &&
          size_q[layer] > budget_q[layer]) begin
        fail_found = 1'b1;
        fail_layer = layer[2:0];
      end
    end
    overshoot  = size_q[fail_layer] - budget_q[fail_layer];

    // The fallback raises a layer's threshold by a step that doubles each time, a quarter of the
    // threshold at first, so the tile shrinks gently and still reaches an empty layer within
    // about ten steps.
    fall_found = 1'b0;
    fall_layer = 3'd0;
    fall_key   = KEY_MAX;
    for (layer = 0; layer < IJ2_MAX_LAYERS; layer = layer + 1) begin
      fall_upper = (layer == 0) ? KEY_MAX : key_q[layer-1];
      if (layer <= fail_q && !all_q[layer] && key_q[layer] != fall_upper) begin
        fall_found = 1'b1;
        fall_layer = layer[2:0];
        fall_key = (fall_upper - key_q[layer] <= fall_step_q) ? fall_upper :
            key_q[layer] + fall_step_q;
      end
    end
  end

  // lowest candidate key whose estimate meets the effective target
  always @(*) begin
    pick_found = 1'b0;
    pick_index = {CAND_LOG2{1'b0}};
    for (cand = CANDS - 1; cand >= 0; cand = cand - 1) begin
      if (fits_q[cand]) begin
        pick_found = 1'b1;
        pick_index = cand[CAND_LOG2-1:0];
      end
    end
  end

  // datapath of the sequencer
  always @(posedge clk) begin
    case (state_q)
      A_IDLE: begin
        tile_q <= tile_data[IJ2_TMSG_W-1:0];
        scan_q <= 4'd0;
        fall_step_q <= {{(KEY_W - 10) {1'b0}}, 10'd512};
      end
      A_DIM0: begin
        rem_w_q <= {2'b0, cfg_tile[IJ2_CFG_WIDTH_LSB+:15]} -
            ({11'd0, tile_q[IJ2_TMSG_TILE_LSB+IJ2_TILE_TX_LSB+:6]} <<
            (5'd8 + {3'd0, cfg_tile[IJ2_CFG_TILE_LSB+:2]}));
        rem_h_q <= {2'b0, cfg_tile[IJ2_CFG_HEIGHT_LSB+:15]} -
            ({11'd0, tile_q[IJ2_TMSG_TILE_LSB+IJ2_TILE_TY_LSB+:6]} <<
            (5'd8 + {3'd0, cfg_tile[IJ2_CFG_TILE_LSB+:2]}));
        slot_addr_q <= cfg_glb[IJ2_GLB_SLOT_BASE_LSB+:32] +
            ({24'd0, tile_q[IJ2_TMSG_SLOT_LSB+:8]} << cfg_glb[IJ2_GLB_SLOT_LOG2_LSB+:5]);
        layers_q <= cfg_tile[IJ2_CFG_LAYERS_LSB+:4];
        hull_off_q <= cfg_glb[IJ2_GLB_HULL_OFF_LSB+:32];
        rec_off_q <= cfg_glb[IJ2_GLB_REC_OFF_LSB+:32];
        packets_q <= {1'b0, cfg_tile[IJ2_CFG_LEVELS_LSB+:3]} + 4'd1;
        marker_bytes_q <= 4'd1 + (cfg_tile[IJ2_CFG_SOP_LSB] ? 4'd6 : 4'd0) +
            (cfg_tile[IJ2_CFG_EPH_LSB] ? 4'd2 : 4'd0);
        all_q <= rate_zero_prefix(cfg_tile[IJ2_CFG_RATE_LSB+:IJ2_MAX_LAYERS*IJ2_CFG_RATE_W]);
      end
      A_DIM1: begin
        tile_w_q <= (rem_w_q > ({5'd0, 12'd256} << cfg_tile[IJ2_CFG_TILE_LSB+:2])) ?
            (12'd256 << cfg_tile[IJ2_CFG_TILE_LSB+:2]) : rem_w_q[11:0];
        tile_h_q <= (rem_h_q > ({5'd0, 12'd256} << cfg_tile[IJ2_CFG_TILE_LSB+:2])) ?
            (12'd256 << cfg_tile[IJ2_CFG_TILE_LSB+:2]) : rem_h_q[11:0];
        hull_base_q <= slot_addr_q + hull_off_q;
        rec_base_q <= slot_addr_q + rec_off_q;
        pk_bytes_q <= packets_q * marker_bytes_q;
      end
      A_BUDGET: begin
        // the area, then one layer budget a cycle
        scan_q <= scan_q + 4'd1;
        reach_scan_q <= {1'b0, last_lossy} + 4'd1;
        reach_phase_q <= 1'b0;
        if (scan_q == 4'd0) begin
          area_q <= tile_w_q * tile_h_q;
        end else if (scan_q != 4'd9) begin
          budget_q[scan_layer] <= budget_of(area_q, rate_of(scan_layer));
          adjust_q[scan_layer] <= {ADJ_W{1'b0}};
          retry_q[scan_layer] <= 2'd0;
          key_q[scan_layer] <= KEY_MAX;
          unlimited_q[scan_layer] <= (rate_of(scan_layer) == 16'd0);
        end
      end
      A_LAYER: begin
        hi_est_valid_q <= 1'b0;
        lo_q <= {KEY_W{1'b0}};
        hi_q <= all_q[layer_q] ? {KEY_W{1'b0}} :
            ((layer_q == 3'd0) ? KEY_MAX : key_q[layer_q-3'd1]);
        eff_reach_q <= reach_tab_q[layer_q];
        eff_adjust_q <= adjust_q[layer_q];
      end
      A_LAYER2: begin
        eff_q <= {{(34 - ADJ_W) {eff_reach_q[ADJ_W-1]}}, eff_reach_q} +
            {{(34 - ADJ_W) {eff_adjust_q[ADJ_W-1]}}, eff_adjust_q};
      end
      A_TARGET: begin
        // From the top budgeted layer down, keep room for the empty packets of the layers above.
        reach_phase_q <= !reach_phase_q;
        if (!reach_phase_q) begin
          reach_less_q <= reach_q - $signed({{(ADJ_W - 8) {1'b0}}, pk_bytes_q});
          reach_budget_q <= $signed({{(ADJ_W - 28) {1'b0}}, budget_q[reach_layer][27:0]});
        end else begin
          reach_scan_q <= reach_scan_q - 4'd1;
          if (reach_layer == last_lossy || reach_budget_q < reach_less_q) begin
            reach_q <= reach_budget_q;
            reach_tab_q[reach_layer] <= reach_budget_q;
          end else begin
            reach_q <= reach_less_q;
            reach_tab_q[reach_layer] <= reach_less_q;
          end
        end
      end
      A_JUDGE: begin
        for (cand = 0; cand < CANDS; cand = cand + 1) begin
          fits_q[cand] <= ($signed({2'b00, est_q[cand]}) <= eff_q);
        end
      end
      A_PICK: begin
        // Every key below lo fails, and hi fits unless it is the upper limit.
        if (pick_found) begin
          hi_q <= cand_q[pick_index];
          hi_est_q <= est_q[pick_index];
          hi_est_valid_q <= 1'b1;
          lo_q <= (pick_index == {CAND_LOG2{1'b0}}) ? lo_q : cand_q[pick_index-1'b1] + 1'b1;
        end else begin
          lo_q <= hi_q;
        end
      end
      A_CHECK0: begin
        fail_found_q <= fail_found;
        fail_q <= fail_layer;
        overshoot_q <= (overshoot[31:23] != 9'd0) ? STEP_CAP : overshoot[22:0];
        refill_any_q <= 1'b0;
        gain_scan_q <= {1'b0, last_lossy} + 4'd1;
        gain_phase_q <= 2'd0;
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
        // From the top budgeted layer down, raise the target of each layer that measured short,
        // over four cycles a layer.
        gain_phase_q <= gain_phase_q + 2'd1;
        case (gain_phase_q)
          2'd0: begin
            gain_reach_q <= reach_tab_q[gain_layer];
            slack_q <= reach_tab_q[gain_layer] -
                $signed({{(ADJ_W - 28) {1'b0}}, size_q[gain_layer][27:0]});
          end
          2'd1: begin
            short_q <= !gain_reach_q[ADJ_W-1] && (slack_q > (gain_reach_q >>> 6));
          end
          2'd2: begin
            gain_q <= slack_q - (gain_reach_q >>> 7);
          end
          default: begin
            gain_scan_q <= gain_scan_q - 4'd1;
            if (short_q && gain_q > $signed({ADJ_W{1'b0}})) begin
              adjust_q[gain_layer] <= adjust_q[gain_layer] +
                  ((gain_q > $signed({{(ADJ_W - 23) {1'b0}}, STEP_CAP})) ?
                  $signed({{(ADJ_W - 23) {1'b0}}, STEP_CAP}) : gain_q);
              refill_any_q <= 1'b1;
              refill_low_q <= gain_layer;
            end
          end
        endcase
      end
      A_NEXT: begin
        key_q[layer_q] <= hi_q;
        room_left_q[layer_q] <= (!fill_en_q || room_q[31:23] != 9'd0) ?
            (fill_en_q ? STEP_CAP : 23'd0) : room_q[22:0];
        hdr_q[layer_q] <= hdr_base + {4'd0, added_blocks[K_W-1:0], 1'b0} + {4'd0, added_blocks};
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

  // the stream each run state starts: kind, candidate keys, layer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_kind_q <= RUN_COUNTS;
      run_all_q <= 1'b0;
      run_layer_q <= 3'd0;
      fill_en_q <= 1'b0;
      floor_self_q <= 1'b0;
      for (cand = 0; cand < CANDS; cand = cand + 1) begin
        cand_q[cand] <= {KEY_W{1'b0}};
      end
    end else begin
      if (state_q == A_IDLE || state_q == A_LAYER || state_q == A_FALLBACK) begin
        floor_self_q <= 1'b0;
      end else if (state_q == A_ROUND) begin
        floor_self_q <= 1'b1;
      end
      case (state_q)
        A_DIM1: begin
          run_kind_q <= RUN_COUNTS;
        end
        A_ITER: begin
          // Split lo to hi into sixteen parts, the last candidate being hi itself.
          run_kind_q <= RUN_SEARCH;
          run_all_q <= 1'b0;
          for (cand = 0; cand < CANDS; cand = cand + 1) begin
            cand_q[cand] <= lo_q + candidate_step(hi_q - lo_q, cand[CAND_LOG2-1:0]);
          end
          run_layer_q <= layer_q;
          fill_en_q <= 1'b0;
        end
        A_LAYER2, A_JUDGE2: begin
          run_kind_q <= RUN_COMMIT;
          run_all_q <= all_q[layer_q];
          for (cand = 0; cand < CANDS; cand = cand + 1) begin
            cand_q[cand] <= hi_q;
          end
          run_layer_q <= layer_q;
          fill_en_q <= !all_q[layer_q];
          slack_init_q <= (hi_est_valid_q && eff_q > $signed({2'b00, hi_est_q})) ?
              eff_q[31:0] - hi_est_q : 32'd0;
        end
        A_ROUND: begin
          slack_init_q <= room_q;
        end
        A_FALLBACK: begin
          fill_en_q <= 1'b0;
          run_kind_q <= RUN_COMMIT;
          run_all_q  <= 1'b0;
          for (cand = 0; cand < CANDS; cand = cand + 1) begin
            cand_q[cand] <= fall_key_q;
          end
          run_layer_q <= fall_layer_q;
        end
        default: begin
        end
      endcase
    end
  end

  // The candidate offset drops the bits below a sixteenth of the range.
  /* verilator lint_off UNUSEDSIGNAL */

  // offset of candidate i: (i + 1) sixteenths of the range, rounded down
  function [KEY_W-1:0] candidate_step;
    input [KEY_W-1:0] range;
    input [CAND_LOG2-1:0] index;
    reg [KEY_W+CAND_LOG2-1:0] scaled;
    begin
      scaled = {{CAND_LOG2{1'b0}}, range} * {{(KEY_W - 1) {1'b0}}, {1'b0, index} + 4'd1};
      candidate_step = scaled[KEY_W+CAND_LOG2-1:CAND_LOG2];
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Each run state starts its stream on entry.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entered_q <= 1'b0;
    end else begin
      entered_q <= run_state;
    end
  end

  assign run_state = (state_q == A_COUNTS) || (state_q == A_SEARCH) || (state_q == A_COMMIT);
  assign run_go = run_state && !entered_q;
  assign run_done = entered_q && !run_busy;

  assign decrement_sum = {1'b0, overshoot_q} + {1'b0, room_left_q[fall_layer_q]};
  assign reach_layer = reach_scan_q[2:0] - 3'd1;
  assign gain_layer = gain_scan_q[2:0] - 3'd1;

  // highest layer with a budget
  always @(*) begin
    last_lossy = 3'd0;
    for (layer = 0; layer < IJ2_MAX_LAYERS; layer = layer + 1) begin
      if (layer < layers_q && !all_q[layer]) begin
        last_lossy = layer[2:0];
      end
    end
  end

  // header bytes of the layers below the pass's layer
  assign hdr_base = (run_layer_q == 3'd0) ? 16'd0 : hdr_q[run_layer_q-3'd1];

  // passes over the tile's hull segments
  generate
    for (lane = 0; lane < CANDS; lane = lane + 1) begin : g_lane
      assign cand_keys[lane*KEY_W+:KEY_W] = cand_q[lane];
      assign est_q[lane] = estimates[lane*32+:32];
    end
  endgenerate

  ij2_pcrd_pass u_pass (
      .clk(clk),
      .rst_n(rst_n),
      .run_go(run_go),
      .run_kind(run_kind_q),
      .run_all(run_all_q),
      .run_layer(run_layer_q),
      .cand_keys(cand_keys),
      .fill_en(fill_en_q),
      .floor_self(floor_self_q),
      .slack_init(slack_init_q),
      .hdr_base(hdr_base),
      .nblocks(nblocks),
      .hull_base(hull_base_q),
      .rec_base(rec_base_q),
      .pk_bytes(pk_bytes_q),
      .run_busy(run_busy),
      .estimates(estimates),
      .room(room_q),
      .next_cost(next_cost_q),
      .round_took(round_took_q),
      .added_blocks(added_blocks),
      .writes_idle(writes_idle),
      .hdr_err_valid(hdr_err_valid),
      .hdr_err_block(hdr_err_block),
      .sum_unc_valid(sum_unc_valid),
      .sum_unc_block(sum_unc_block),
      .cor(cor),
      .vote_err(pass_vote_err),
      .rec_err_valid(rec_err_valid),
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
      .mem_b_err(mem_b_err)
  );

  assign vote_err = state_vote_err | control_vote_err | pass_vote_err | locate_vote_err;

  // resolution and subband of a logged block
  ij2_pcrd_locate u_locate (
      .clk(clk),
      .rst_n(rst_n),
      .start(state_q == A_BUDGET && scan_q == 4'd0),
      .tile_w(tile_w_q),
      .tile_h(tile_h_q),
      .levels(cfg_tile[IJ2_CFG_LEVELS_LSB+:3]),
      .busy(locate_busy),
      .block(ev_block),
      .res(ev_res),
      .orient(ev_sb),
      .vote_err(locate_vote_err)
  );

  assign ev_block = hdr_err_valid ? hdr_err_block : sum_unc_block;

  // events: lost hull reads, failed record writes, budget below the empty tile-part
  always @(*) begin
    ev_in_valid = 1'b0;
    ev_in_data = {IJ2_EV_W{1'b0}};
    ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_PCRD_MERR;
    ev_in_data[IJ2_EV_BAND_LSB+:2] = tile_q[IJ2_TMSG_BAND_LSB+:2];
    ev_in_data[IJ2_EV_TILE_LSB+:IJ2_TILE_IDX_W] = tile_q[IJ2_TMSG_TILE_LSB+:IJ2_TILE_IDX_W];
    ev_in_data[IJ2_EV_ENG_LSB+:4] = IJ2_EV_ENG_NONE;
    ev_in_data[IJ2_EV_BANK_LSB] = tile_q[IJ2_TMSG_BANK_LSB];
    if (state_q == A_LOW && !low_logged_q) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_BUDGET_LOW;
      ev_in_data[IJ2_EV_DETAIL_LSB+:3] = fail_q;
    end else if (hdr_err_valid) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_BLK_LSB+:K_W] = hdr_err_block;
      ev_in_data[IJ2_EV_RES_LSB+:3] = ev_res;
      ev_in_data[IJ2_EV_SB_LSB+:2] = ev_sb;
      ev_in_data[IJ2_EV_DETAIL_LSB+:3] = 3'd4;
    end else if (rec_err_valid) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_DETAIL_LSB+:3] = 3'd5;
    end else if (sum_unc_valid) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_BLK_LSB+:K_W] = sum_unc_block;
      ev_in_data[IJ2_EV_RES_LSB+:3] = ev_res;
      ev_in_data[IJ2_EV_SB_LSB+:2] = ev_sb;
      ev_in_data[IJ2_EV_DETAIL_LSB+:3] = 3'd7;
    end
  end

  ij2_fifo #(
      .WIDTH(IJ2_EV_W),
      .DEPTH(4)
  ) u_ev_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ev_in_valid),
      .in_ready(ev_in_ready),
      .in_data(ev_in_data),
      .out_valid(ev_valid),
      .out_ready(ev_ready),
      .out_data(ev_data),
      .count(ev_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_lost_q <= 16'd0;
    end else if (ev_in_valid && !ev_in_ready && ev_lost_q != 16'hFFFF) begin
      ev_lost_q <= ev_lost_q + 1'b1;
    end
  end

  // The budget keeps the product above its 11 fraction bits.
  /* verilator lint_off UNUSEDSIGNAL */

  // budget of a layer in bytes: area times rate over 2048
  function [31:0] budget_of;
    input [23:0] area;
    input [15:0] rate;
    reg [39:0] product;
    begin
      product   = area * rate;
      budget_of = {3'd0, product[39:11]};
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function [15:0] rate_of;
    input [2:0] index;
    begin
      rate_of = cfg_tile[IJ2_CFG_RATE_LSB+IJ2_CFG_RATE_W*index+:IJ2_CFG_RATE_W];
    end
  endfunction

  // layers that take every remaining pass
  function [IJ2_MAX_LAYERS-1:0] rate_zero_prefix;
    input [IJ2_MAX_LAYERS*IJ2_CFG_RATE_W-1:0] rates;
    integer index;
    reg seen;
    begin
      seen = 1'b0;
      for (index = 0; index < IJ2_MAX_LAYERS; index = index + 1) begin
        seen = seen | (rates[index*IJ2_CFG_RATE_W+:IJ2_CFG_RATE_W] == {IJ2_CFG_RATE_W{1'b0}});
        rate_zero_prefix[index] = seen;
      end
    end
  endfunction

  // Fields and status this module leaves unused, gathered for the linter.
  wire unused_inputs = &{
    1'b0,
    cfg_glb,
    ev_count
  };

  assign scan_layer = scan_q[2:0] - 3'd1;

endmodule
