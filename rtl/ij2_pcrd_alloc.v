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
    ev_data
);

  `include "ij2_defs.vh"

  localparam TILE_W = IJ2_TMSG_W + 1;
  localparam K_W = IJ2_DESC_BLK_W;
  localparam LEN_W = IJ2_RES_LEN_W;
  localparam PASS_W = IJ2_RES_NPASS_W;
  localparam KEY_W = 19;
  localparam [KEY_W-1:0] KEY_MAX = {KEY_W{1'b1}};
  localparam MAX_RETRY = 3;
  localparam CANDS = 16;
  localparam ADJ_W = 30;
  localparam [22:0] STEP_CAP = {23{1'b1}};
  localparam CAND_LOG2 = 4;

  // block summary: segment count, total passes, length and CRC of the codeword
  localparam B_COUNT = 0;
  localparam B_PASS = 7;
  localparam B_LEN = 14;
  localparam B_CRC = 34;
  localparam BLK_W = 66;

  // marker of a block whose segments are on the way
  localparam M_K = 0;
  localparam M_COUNT = K_W;
  localparam M_W = K_W + PASS_W;

  // stream kinds
  localparam [1:0] RUN_COUNTS = 2'd0;
  localparam [1:0] RUN_SEARCH = 2'd1;
  localparam [1:0] RUN_COMMIT = 2'd2;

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

  reg [4:0] state_q;
  reg [IJ2_TMSG_W-1:0] tile_q;
  reg size_mode_q;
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
  reg [2:0] layer_q;
  reg [2:0] fail_q;
  reg [3:0] size_count_q;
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
  reg low_logged_q;
  reg fallback_q;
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
  reg [K_W:0] iss_k_q;
  reg iss_busy_q;
  reg iss_blk_valid_q;
  reg iss_seg_busy_q;
  reg [IJ2_ADDR_W-1:0] iss_addr_q;
  reg [PASS_W:0] iss_left_q;
  reg iss_floor_q;
  wire [4:0] iss_beats;
  wire [IJ2_ADDR_W-1:0] floor_addr;
  wire floor_lower;
  wire [1:0] floor_beats;
  reg [K_W:0] pend_q;
  reg [7:0] flight_q;
  wire [8:0] iss_to_page;
  wire [4:0] iss_burst;
  wire ar_fire;
  wire iss_lookup;
  wire run_done;

  // block summaries
  reg [K_W-1:0] count_k_q;
  reg blk_en;
  reg blk_we;
  reg [K_W-1:0] blk_addr;
  reg [BLK_W-1:0] blk_wdata;
  wire [BLK_W-1:0] blk_rdata;

  // markers of blocks with segments in flight
  reg mq_in_valid;
  wire mq_in_ready;
  reg [M_W-1:0] mq_in_data;
  wire mq_out_valid;
  wire mq_out_ready;
  wire [M_W-1:0] mq_out_data;
  wire [$clog2(16):0] mq_count;

  // segment pipeline
  reg [PASS_W-1:0] seg_index_q;
  reg r0_valid_q;
  reg r0_last_q;
  reg r0_first_q;
  reg r0_floor_q;
  reg r0_own_q;
  reg r0_err_q;
  reg [K_W-1:0] r0_k_q;
  reg [LEN_W+96-1:0] r0_data_q;
  reg s1_valid_q;
  reg s1_last_q;
  reg s1_first_q;
  reg s1_floor_q;
  reg s1_own_q;
  reg s1_err_q;
  reg [K_W-1:0] s1_k_q;
  reg [35:0] s1_prod_q[0:CANDS-1];
  reg [23:0] s1_fw_q;
  reg [LEN_W-1:0] s1_len_q;
  reg [LEN_W-1:0] s1_dl_q;
  reg [31:0] s1_crc_q;
  reg [PASS_W-1:0] s1_pass_q;
  reg [PASS_W-1:0] floor_lower_q;
  reg [PASS_W-1:0] floor_own_q;
  wire [PASS_W-1:0] floor_lower_now;
  wire forced;
  reg [CANDS-1:0] seg_pass;
  reg [CANDS-1:0] alive_q;
  reg s2_valid_q;
  reg s2_last_q;
  reg s2_first_q;
  reg [K_W-1:0] s2_k_q;
  reg [CANDS-1:0] s2_taken_q;
  reg [LEN_W-1:0] s2_len_q;
  reg [31:0] s2_crc_q;
  reg [PASS_W-1:0] s2_pass_q;
  reg s2_beyond_q;
  reg [31:0] s2_cost_has_q;
  reg [31:0] s2_cost_new_q;
  reg [CANDS-1:0] new_q;
  wire [CANDS-1:0] new_now;
  reg [31:0] next_cost_q;
  reg [15:0] hdr_q[0:IJ2_MAX_LAYERS-1];
  wire [15:0] hdr_base;
  reg filling_q;
  wire filling_now;
  reg untried_q;
  wire untried_now;
  wire [31:0] fill_cost;
  wire fill_take;
  wire [CANDS-1:0] take;
  reg [LEN_W-1:0] pick_len_q[0:CANDS-1];
  reg [31:0] pick_crc_q;
  reg [PASS_W-1:0] pick_pass_q;
  reg fill_en_q;
  reg floor_self_q;
  reg round_took_q;
  reg [31:0] slack_init_q;
  reg refilled_q;
  reg [IJ2_MAX_LAYERS-1:0] low_mask_q;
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
  reg [31:0] room_q;
  reg [31:0] hi_est_q;
  reg hi_est_valid_q;
  reg [2:0] last_lossy;
  reg [31:0] sum_len_q[0:CANDS-1];
  reg [K_W:0] sum_blocks_q[0:CANDS-1];
  reg cons_done_valid;
  reg [K_W-1:0] cons_done_k;
  wire [LEN_W-1:0] cons_done_len;
  wire [31:0] cons_done_crc;
  wire [PASS_W-1:0] cons_done_pass;

  // layer record writes
  reg rq_in_valid;
  reg [IJ2_ADDR_W+96-1:0] rq_in_data;
  wire rq_in_ready;
  wire rq_out_valid;
  wire [IJ2_ADDR_W+96-1:0] rq_out_data;
  wire [$clog2(16):0] rq_count;
  reg wr_aw_done_q;
  reg [5:0] wr_out_q;
  wire rec_done_valid;
  wire direct_record;

  // events
  reg ev_in_valid;
  reg [IJ2_EV_W-1:0] ev_in_data;
  wire ev_in_ready;
  wire [$clog2(4):0] ev_count;
  reg [15:0] ev_lost_q;

  reg [31:0] est_q[0:CANDS-1];
  wire [2:0] scan_layer;
  reg [3:0] scan_q;
  integer layer;
  integer cand;

  assign cfg_tile = cfg_frame[tile_q[IJ2_TMSG_BANK_LSB]*IJ2_CFG_W+:IJ2_CFG_W];
  assign nblocks  = tile_q[IJ2_TMSG_NBLK_LSB+:K_W];

  // The float helper keeps only the top bits of its aligned value.
  /* verilator lint_off UNUSEDSIGNAL */

  // a 36-bit product scaled by 2^(e - 128), as {e, m}
  function [23:0] float36;
    input [35:0] value;
    input [7:0] exponent;
    integer bit_index;
    reg [5:0] lead;
    reg [35:0] aligned;
    reg [9:0] result;
    begin
      lead = 6'd0;
      for (bit_index = 0; bit_index < 36; bit_index = bit_index + 1) begin
        if (value[bit_index]) lead = bit_index[5:0];
      end
      aligned = value << (6'd35 - lead);
      result  = {2'd0, exponent} + {4'd0, lead} - 10'd15;
      if (value == 36'd0) begin
        float36 = 24'd0;
      end else if (result[9] || result == 10'd0) begin
        float36 = {8'd1, aligned[35:20]};
      end else if (result[8]) begin
        float36 = {8'hFF, 16'hFFFF};
      end else begin
        float36 = {result[7:0], aligned[35:20]};
      end
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // the tile is taken when idle; lossless tiles pass straight on
  assign tile_ready = rst_n & (state_q == A_IDLE);
  assign pcrd_tile_valid = (state_q == A_EMIT) || (state_q == A_SIZE);
  assign pcrd_tile_data = {size_mode_q, tile_q[IJ2_TMSG_W-2:0]};

  // sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= A_IDLE;
      size_mode_q <= IJ2_TMSG_EMIT;
      layer_q <= 3'd0;
      size_count_q <= 4'd0;
      low_logged_q <= 1'b0;
      fallback_q <= 1'b0;
      refilled_q <= 1'b0;
      low_mask_q <= {IJ2_MAX_LAYERS{1'b0}};
    end else begin
      case (state_q)
        A_IDLE: begin
          if (tile_valid) begin
            size_mode_q <= IJ2_TMSG_EMIT;
            layer_q <= 3'd0;
            low_logged_q <= 1'b0;
            fallback_q <= 1'b0;
            refilled_q <= 1'b0;
            low_mask_q <= {IJ2_MAX_LAYERS{1'b0}};
            state_q <= tile_data[TILE_W-1] ? A_DIM0 : A_EMIT;
          end
        end
        A_EMIT: begin
          if (pcrd_tile_ready) begin
            state_q <= A_IDLE;
          end
        end
        A_DIM0:  state_q <= A_DIM1;
        A_DIM1:  state_q <= A_BUDGET;
        A_BUDGET: begin
          if (scan_q == 4'd9) begin
            state_q <= A_TARGET;
          end
        end
        A_TARGET: begin
          if (reach_scan_q == 4'd1 && reach_phase_q) begin
            state_q <= A_COUNTS;
          end
        end
        A_COUNTS: begin
          if (run_done) begin
            state_q <= A_LAYER;
          end
        end
        A_LAYER: state_q <= A_LAYER2;
        A_LAYER2: begin
          state_q <= all_q[layer_q] ? A_COMMIT : A_ITER;
        end
        A_ITER:  state_q <= A_SEARCH;
        A_SEARCH: begin
          if (run_done) begin
            state_q <= A_JUDGE;
          end
        end
        A_JUDGE: state_q <= A_PICK;
        A_PICK:  state_q <= A_JUDGE2;
        A_JUDGE2: begin
          state_q <= (lo_q == hi_q) ? A_COMMIT : A_ITER;
        end
        A_COMMIT: begin
          if (run_done) begin
            state_q <= A_NEXT;
          end
        end
        A_NEXT: begin
          if (fill_en_q && round_took_q && next_cost_q <= room_q) begin
            state_q <= A_ROUND;
          end else if (fallback_q || {1'b0, layer_q} + 4'd1 == layers_q) begin
            state_q <= A_DRAIN;
            fallback_q <= 1'b0;
          end else begin
            layer_q <= layer_q + 3'd1;
            state_q <= A_LAYER;
          end
        end
        A_DRAIN: begin
          if (wr_out_q == 6'd0 && !rq_out_valid) begin
            state_q <= A_SIZE;
            size_mode_q <= IJ2_TMSG_SIZE;
            size_count_q <= 4'd0;
          end
        end
        A_SIZE: begin
          if (pcrd_tile_ready) begin
            state_q <= A_SIZEWAIT;
          end
        end
        A_SIZEWAIT: begin
          if (t2_size_valid) begin
            size_count_q <= size_count_q + 4'd1;
            if (size_count_q + 4'd1 == layers_q) begin
              state_q <= A_CHECK0;
            end
          end
        end
        A_CHECK0: state_q <= A_CHECK1;
        A_CHECK1: state_q <= A_CHECK2;
        A_CHECK2: state_q <= A_CHECK3;
        A_CHECK3: state_q <= (fail_found_q || refilled_q) ? A_CHECK : A_GAIN;
        A_GAIN: begin
          if (gain_scan_q == 4'd0) begin
            state_q <= A_CHECK;
          end
        end
        A_CHECK: begin
          if (!fail_found_q && !refilled_q && refill_any_q) begin
            layer_q <= refill_low_q;
            refilled_q <= 1'b1;
            state_q <= A_LAYER;
          end else if (fail_found_q) begin
            if (fall_found_q && retry_q[fall_layer_q] != MAX_RETRY[1:0]) begin
              layer_q <= fall_layer_q;
              state_q <= A_LAYER;
            end else begin
              state_q <= A_FALLBACK;
            end
          end else begin
            size_mode_q <= IJ2_TMSG_EMIT;
            state_q <= A_EMIT;
          end
        end
        A_FALLBACK: begin
          if (fall_found_q) begin
            layer_q <= fall_layer_q;
            fallback_q <= 1'b1;
            state_q <= A_COMMIT;
          end else begin
            state_q <= A_LOW;
          end
        end
        A_ROUND: begin
          state_q <= A_COMMIT;
        end
        A_LOW: begin
          // Layers below the empty tile-part count as fitting from now on, so the layers above
          // them still get their refill.
          low_logged_q <= 1'b1;
          if (low_logged_q || ev_in_ready) begin
            for (layer = 0; layer < IJ2_MAX_LAYERS; layer = layer + 1) begin
              if (layer <= fail_q) begin
                low_mask_q[layer] <= 1'b1;
              end
            end
            state_q <= A_CHECK0;
          end
        end
        default: state_q <= A_IDLE;
      endcase
    end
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
        hdr_q[layer_q] <= hdr_base + {4'd0, sum_blocks_q[0][K_W-1:0], 1'b0} +
            {4'd0, sum_blocks_q[0]};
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
  assign run_busy = iss_busy_q || iss_blk_valid_q || iss_seg_busy_q ||
      (pend_q != {(K_W + 1) {1'b0}}) || (flight_q != 8'd0) || r0_valid_q || s1_valid_q ||
      s2_valid_q ||
      cons_done_valid ||
      rq_out_valid || (wr_out_q != 6'd0);
  assign run_done = entered_q && !run_busy;

  // issue side: one block summary a cycle, then the block's segment reads
  assign iss_to_page = 9'd256 - {1'b0, iss_addr_q[11:4]};
  assign iss_burst = ({1'b0, iss_left_q} < 9'd16 && {1'b0, iss_left_q} <= iss_to_page) ?
      iss_left_q[4:0] : ((iss_to_page < 9'd16) ? iss_to_page[4:0] : 5'd16);
  assign iss_beats = iss_floor_q ? {3'd0, floor_beats} : iss_burst;
  assign mem_ar_valid = (run_kind_q == RUN_COUNTS) ? (iss_busy_q && flight_q < 8'd16) :
      (iss_seg_busy_q && flight_q < 8'd128);
  assign mem_ar_addr = (run_kind_q == RUN_COUNTS) ?
      (hull_base_q + {10'd0, iss_k_q[K_W-1:0], 11'd0}) : (iss_floor_q ? floor_addr : iss_addr_q);
  assign mem_ar_len = (run_kind_q == RUN_COUNTS) ? 4'd0 :
      (iss_floor_q ? {3'd0, floor_beats[1]} : iss_burst[3:0] - 4'd1);

  // A block first reads its record of the layer below, and in a later fill round its own record.
  assign floor_lower = (run_layer_q != 3'd0);
  assign floor_beats = {1'b0, floor_lower} + {1'b0, floor_self_q};
  assign floor_addr = rec_base_q + {10'd0, iss_k_q[K_W-1:0], 11'd0} + IJ2_REC_LAYER_OFF +
      {25'd0, run_layer_q - {2'd0, floor_lower}, 4'd0};
  assign ar_fire = mem_ar_valid & mem_ar_ready;
  assign iss_lookup = iss_busy_q && !iss_blk_valid_q && !iss_seg_busy_q &&
      (run_kind_q != RUN_COUNTS);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_busy_q <= 1'b0;
      iss_blk_valid_q <= 1'b0;
      iss_seg_busy_q <= 1'b0;
      iss_k_q <= {(K_W + 1) {1'b0}};
      pend_q <= {(K_W + 1) {1'b0}};
      flight_q <= 8'd0;
      iss_left_q <= {(PASS_W + 1) {1'b0}};
      iss_floor_q <= 1'b0;
    end else begin
      if (run_go) begin
        iss_busy_q <= (nblocks != {K_W{1'b0}});
        iss_k_q <= {(K_W + 1) {1'b0}};
      end else if (run_kind_q == RUN_COUNTS) begin
        if (ar_fire) begin
          iss_k_q <= iss_k_q + 1'b1;
          if (iss_k_q + 1'b1 == {1'b0, nblocks}) begin
            iss_busy_q <= 1'b0;
          end
        end
      end else begin
        // look the block up, then send its reads or its record
        if (iss_lookup) begin
          iss_blk_valid_q <= 1'b1;
        end else if (iss_blk_valid_q) begin
          if (blk_rdata[B_COUNT+:PASS_W] != {PASS_W{1'b0}} && !run_all_q) begin
            if (mq_in_valid) begin
              iss_blk_valid_q <= 1'b0;
              iss_seg_busy_q <= 1'b1;
              iss_floor_q <= (floor_beats != 2'd0);
              iss_left_q <= {1'b0, blk_rdata[B_COUNT+:PASS_W]};
            end
          end else if (run_kind_q == RUN_SEARCH || direct_record) begin
            iss_blk_valid_q <= 1'b0;
            iss_k_q <= iss_k_q + 1'b1;
            if (iss_k_q + 1'b1 == {1'b0, nblocks}) begin
              iss_busy_q <= 1'b0;
            end
          end
        end else if (iss_seg_busy_q && ar_fire && iss_floor_q) begin
          iss_floor_q <= 1'b0;
        end else if (iss_seg_busy_q && ar_fire) begin
          iss_left_q <= iss_left_q - {{(PASS_W - 4) {1'b0}}, iss_burst};
          if ({1'b0, iss_left_q} == {4'd0, iss_burst}) begin
            iss_seg_busy_q <= 1'b0;
            iss_k_q <= iss_k_q + 1'b1;
            if (iss_k_q + 1'b1 == {1'b0, nblocks}) begin
              iss_busy_q <= 1'b0;
            end
          end
        end
      end

      // blocks whose record is still to come
      if (mq_in_valid && mq_in_ready && !cons_done_valid) begin
        pend_q <= pend_q + 1'b1;
      end else if (!(mq_in_valid && mq_in_ready) && cons_done_valid && run_kind_q != RUN_COUNTS) begin
        pend_q <= pend_q - 1'b1;
      end
      if (run_kind_q == RUN_COUNTS) begin
        pend_q <= {(K_W + 1) {1'b0}};
      end

      // beats requested and not yet returned
      if (ar_fire && !mem_r_valid) begin
        flight_q <= flight_q + ((run_kind_q == RUN_COUNTS) ? 8'd1 : {3'd0, iss_beats});
      end else if (ar_fire) begin
        flight_q <= flight_q + ((run_kind_q == RUN_COUNTS) ? 8'd1 : {3'd0, iss_beats}) - 8'd1;
      end else if (mem_r_valid) begin
        flight_q <= flight_q - 8'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (iss_blk_valid_q) begin
      iss_addr_q <= hull_base_q + {10'd0, iss_k_q[K_W-1:0], 11'd0} + 32'd16;
    end else if (ar_fire && !iss_floor_q) begin
      iss_addr_q <= iss_addr_q + {23'd0, iss_burst, 4'd0};
    end
  end

  // a marker for every block whose segments are requested
  always @(*) begin
    mq_in_valid = iss_blk_valid_q && (blk_rdata[B_COUNT+:PASS_W] != {PASS_W{1'b0}}) &&
        !run_all_q && (run_kind_q != RUN_COUNTS) && mq_in_ready && (run_kind_q == RUN_SEARCH ||
        {7'd0, rq_count} + pend_q < 12'd15);
    mq_in_data = {
      blk_rdata[B_COUNT+:PASS_W] + {{(PASS_W - 2) {1'b0}}, floor_beats}, iss_k_q[K_W-1:0]
    };
  end

  ij2_fifo #(
      .WIDTH(M_W),
      .DEPTH(16)
  ) u_marker_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(mq_in_valid),
      .in_ready(mq_in_ready),
      .in_data(mq_in_data),
      .out_valid(mq_out_valid),
      .out_ready(mq_out_ready),
      .out_data(mq_out_data),
      .count(mq_count)
  );

  // block summaries: written by the count run, read by the issue side
  always @(*) begin
    blk_en = 1'b0;
    blk_we = 1'b0;
    blk_addr = iss_k_q[K_W-1:0];
    blk_wdata = {BLK_W{1'b0}};
    if (run_kind_q == RUN_COUNTS && mem_r_valid) begin
      blk_en   = 1'b1;
      blk_we   = 1'b1;
      blk_addr = count_k_q;
      if (!mem_r_err) begin
        blk_wdata[B_COUNT+:PASS_W] = mem_r_data[6:0];
        blk_wdata[B_PASS+:PASS_W] = mem_r_data[14:8];
        blk_wdata[B_LEN+:LEN_W] = mem_r_data[32+:LEN_W];
        blk_wdata[B_CRC+:32] = mem_r_data[95:64];
      end
    end else if (iss_lookup) begin
      blk_en = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (run_go) begin
      count_k_q <= {K_W{1'b0}};
    end else if (run_kind_q == RUN_COUNTS && mem_r_valid) begin
      count_k_q <= count_k_q + 1'b1;
    end
  end

  ij2_ram_sp #(
      .WIDTH (BLK_W),
      .DEPTH (1 << K_W),
      .ADDR_W(K_W)
  ) u_block_ram (
      .clk(clk),
      .en(blk_en),
      .we(blk_we),
      .addr(blk_addr),
      .wdata(blk_wdata),
      .rdata(blk_rdata)
  );

  // segment test: distortion against threshold times length, one beat a cycle
  assign mq_out_ready = (run_kind_q != RUN_COUNTS) && mem_r_valid &&
      (seg_index_q + 1'b1 == mq_out_data[M_COUNT+:PASS_W]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_index_q <= {PASS_W{1'b0}};
      r0_valid_q  <= 1'b0;
      s1_valid_q  <= 1'b0;
      s2_valid_q  <= 1'b0;
    end else begin
      r0_valid_q <= (run_kind_q != RUN_COUNTS) && mem_r_valid;
      s1_valid_q <= r0_valid_q;
      s2_valid_q <= s1_valid_q && !s1_floor_q;
      if (run_go) begin
        seg_index_q <= {PASS_W{1'b0}};
      end else if ((run_kind_q != RUN_COUNTS) && mem_r_valid) begin
        seg_index_q <= mq_out_ready ? {PASS_W{1'b0}} : seg_index_q + 1'b1;
      end
    end
  end

  // Register each beat before the eight multipliers, because the read data arrives late.
  always @(posedge clk) begin
    r0_last_q <= mq_out_ready;
    r0_floor_q <= (seg_index_q < {{(PASS_W - 2) {1'b0}}, floor_beats});
    r0_own_q <= floor_self_q && (seg_index_q + 1'b1 == {{(PASS_W - 2) {1'b0}}, floor_beats});
    r0_first_q <= (seg_index_q == {{(PASS_W - 2) {1'b0}}, floor_beats});
    r0_k_q <= mq_out_data[M_K+:K_W];
    r0_data_q <= mem_r_data[LEN_W+96-1:0];
    r0_err_q <= mem_r_err;
  end

  // stage 1: products of every candidate key with the length step
  always @(posedge clk) begin
    s1_last_q <= r0_last_q;
    s1_floor_q <= r0_floor_q;
    s1_own_q <= r0_own_q;
    s1_first_q <= r0_first_q;
    s1_k_q <= r0_k_q;
    for (cand = 0; cand < CANDS; cand = cand + 1) begin
      s1_prod_q[cand] <= {1'b1, cand_q[cand][10:0], 4'd0} * r0_data_q[96+:LEN_W];
    end
    s1_fw_q <= r0_data_q[95:72];
    s1_len_q <= r0_data_q[LEN_W-1:0];
    s1_dl_q <= r0_data_q[96+:LEN_W];
    s1_crc_q <= r0_data_q[63:32];
    s1_pass_q <= r0_data_q[70:64];
    s1_err_q <= r0_err_q;
  end

  // A floor beat that fails to read leaves the block without that floor.
  always @(posedge clk) begin
    if (s1_valid_q && s1_floor_q && s1_own_q) begin
      floor_own_q <= s1_err_q ? {PASS_W{1'b0}} : s1_len_q[PASS_W-1:0];
    end else if (s1_valid_q && s1_floor_q) begin
      floor_lower_q <= s1_err_q ? {PASS_W{1'b0}} : s1_len_q[PASS_W-1:0];
    end
  end

  assign floor_lower_now = floor_lower ? floor_lower_q : {PASS_W{1'b0}};
  assign forced = (s1_pass_q <= (floor_self_q ? floor_own_q : floor_lower_now));

  always @(*) begin
    for (cand = 0; cand < CANDS; cand = cand + 1) begin
      seg_pass[cand] = !s1_err_q &&
          (s1_fw_q >= float36(s1_prod_q[cand], cand_q[cand][KEY_W-1:11]));
    end
  end

  // stage 2: segments each candidate takes, the floor first, then the run of passing segments
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= {CANDS{1'b0}};
    end else if (s1_valid_q && !s1_floor_q) begin
      alive_q <= (s1_first_q ? {CANDS{1'b1}} : alive_q) & seg_pass;
    end
  end

  always @(posedge clk) begin
    s2_last_q <= s1_last_q;
    s2_first_q <= s1_first_q;
    s2_k_q <= s1_k_q;
    s2_taken_q <= {CANDS{forced}} | ((s1_first_q ? {CANDS{1'b1}} : alive_q) & seg_pass);
    s2_len_q <= s1_len_q;
    s2_crc_q <= s1_crc_q;
    s2_pass_q <= s1_pass_q;
    s2_beyond_q <= (s1_pass_q > floor_lower_now);
    s2_cost_has_q <= {12'd0, s1_dl_q} + 32'd2;
    s2_cost_new_q <= {12'd0, s1_dl_q} + 32'd5;
  end

  // Stage 3 fills on candidate 0: a block takes the segment after its taken ones when it fits in
  // the room, one segment a round.
  assign new_now = s2_first_q ? {CANDS{1'b0}} : new_q;
  assign filling_now = s2_first_q | filling_q;
  assign untried_now = s2_first_q | untried_q;
  assign fill_cost = new_now[0] ? s2_cost_has_q : s2_cost_new_q;
  assign fill_take = fill_en_q && filling_now && !s2_taken_q[0] && (fill_cost <= room_q);
  assign take = s2_taken_q | {{(CANDS - 1) {1'b0}}, fill_take};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cons_done_valid <= 1'b0;
      new_q <= {CANDS{1'b0}};
      filling_q <= 1'b0;
      untried_q <= 1'b0;
    end else begin
      cons_done_valid <= s2_valid_q && s2_last_q;
      if (s2_valid_q) begin
        new_q <= new_now | (take & {CANDS{s2_beyond_q}});
        filling_q <= filling_now && s2_taken_q[0];
        untried_q <= untried_now && take[0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_took_q <= 1'b0;
    end else if (run_go) begin
      round_took_q <= 1'b0;
    end else if (s2_valid_q && fill_take) begin
      round_took_q <= 1'b1;
    end
  end

  // The cheapest segment that the next round would try, the first one this round left in each
  // block, decides whether that round is needed.
  always @(posedge clk) begin
    if (run_go) begin
      next_cost_q <= 32'hFFFF_FFFF;
    end else if (s2_valid_q && untried_now && !take[0] && fill_cost < next_cost_q) begin
      next_cost_q <= fill_cost;
    end
  end

  always @(posedge clk) begin
    if (run_go) begin
      room_q <= slack_init_q;
    end else if (s2_valid_q && fill_take) begin
      room_q <= room_q - fill_cost;
    end
  end

  always @(posedge clk) begin
    if (s2_valid_q) begin
      for (cand = 0; cand < CANDS; cand = cand + 1) begin
        if (take[cand]) begin
          pick_len_q[cand] <= s2_len_q;
        end else if (s2_first_q) begin
          pick_len_q[cand] <= {LEN_W{1'b0}};
        end
      end
      if (take[0]) begin
        pick_crc_q  <= s2_crc_q;
        pick_pass_q <= s2_pass_q;
      end else if (s2_first_q) begin
        pick_crc_q  <= 32'd0;
        pick_pass_q <= {PASS_W{1'b0}};
      end
      cons_done_k <= s2_k_q;
    end
  end

  assign cons_done_len  = pick_len_q[0];
  assign cons_done_crc  = pick_crc_q;
  assign cons_done_pass = pick_pass_q;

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

  // size estimate of each candidate: bodies, SOT and SOD, packets, the header bytes of the layers
  // below and three bytes a block that adds segments in this layer
  assign hdr_base = (run_layer_q == 3'd0) ? 16'd0 : hdr_q[run_layer_q-3'd1];

  always @(posedge clk) begin
    for (cand = 0; cand < CANDS; cand = cand + 1) begin
      if (run_go) begin
        sum_len_q[cand] <= 32'd0;
        sum_blocks_q[cand] <= {(K_W + 1) {1'b0}};
      end else if (cons_done_valid) begin
        sum_len_q[cand] <= sum_len_q[cand] + {12'd0, pick_len_q[cand]};
        if (new_q[cand]) begin
          sum_blocks_q[cand] <= sum_blocks_q[cand] + 1'b1;
        end
      end
      est_q[cand] <= sum_len_q[cand] + 32'd14 + {16'd0, hdr_base} + packet_bytes(run_layer_q) +
          {19'd0, sum_blocks_q[cand][K_W-1:0], 1'b0} + {20'd0, sum_blocks_q[cand]};
    end
  end

  // empty packets up to a layer
  function [31:0] packet_bytes;
    input [2:0] index;
    begin
      packet_bytes = {24'd0, pk_bytes_q} * {28'd0, {1'b0, index} + 4'd1};
    end
  endfunction

  // layer records: from the segment run, or straight from the summary
  assign rec_done_valid = (run_kind_q == RUN_COMMIT) && cons_done_valid;

  // Records of the segment run are never held back, so a record straight from the summary waits
  // for a cycle without one, and only while the queue keeps room for every pending block.
  assign direct_record = (run_kind_q == RUN_COMMIT) && iss_blk_valid_q &&
      (blk_rdata[B_COUNT+:PASS_W] == {PASS_W{1'b0}} || run_all_q) && !cons_done_valid &&
      ({7'd0, rq_count} + pend_q < 12'd15);

  always @(*) begin
    rq_in_valid = 1'b0;
    rq_in_data  = {(IJ2_ADDR_W + 96) {1'b0}};
    if (rec_done_valid) begin
      rq_in_valid = 1'b1;
      rq_in_data[95:0] = {cons_done_crc, 12'd0, cons_done_len, 25'd0, cons_done_pass};
      rq_in_data[96+:IJ2_ADDR_W] = rec_base_q + {10'd0, cons_done_k, 11'd0} +
          IJ2_REC_LAYER_OFF + {25'd0, run_layer_q, 4'd0};
    end else if (direct_record) begin
      rq_in_valid = 1'b1;
      if (run_all_q) begin
        rq_in_data[95:0] = {
          blk_rdata[B_CRC+:32], 12'd0, blk_rdata[B_LEN+:LEN_W], 25'd0, blk_rdata[B_PASS+:PASS_W]
        };
      end
      rq_in_data[96+:IJ2_ADDR_W] = rec_base_q + {10'd0, iss_k_q[K_W-1:0], 11'd0} +
          IJ2_REC_LAYER_OFF + {25'd0, run_layer_q, 4'd0};
    end
  end

  ij2_fifo #(
      .WIDTH(IJ2_ADDR_W + 96),
      .DEPTH(16)
  ) u_record_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rq_in_valid),
      .in_ready(rq_in_ready),
      .in_data(rq_in_data),
      .out_valid(rq_out_valid),
      .out_ready(mem_w_valid & mem_w_ready),
      .out_data(rq_out_data),
      .count(rq_count)
  );

  // one single-beat burst per record
  assign mem_aw_valid = rq_out_valid && !wr_aw_done_q && (wr_out_q < 6'd16);
  assign mem_aw_addr  = rq_out_data[96+:IJ2_ADDR_W];
  assign mem_aw_len   = 4'd0;
  assign mem_w_valid  = rq_out_valid && wr_aw_done_q;
  assign mem_w_data   = {32'd0, rq_out_data[95:0]};
  assign mem_w_last   = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_aw_done_q <= 1'b0;
      wr_out_q <= 6'd0;
    end else begin
      if (mem_aw_valid && mem_aw_ready) begin
        wr_aw_done_q <= 1'b1;
      end else if (mem_w_valid && mem_w_ready) begin
        wr_aw_done_q <= 1'b0;
      end
      if (mem_aw_valid && mem_aw_ready && !mem_b_valid) begin
        wr_out_q <= wr_out_q + 6'd1;
      end else if (mem_b_valid && !(mem_aw_valid && mem_aw_ready)) begin
        wr_out_q <= wr_out_q - 6'd1;
      end
    end
  end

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
    end else if (run_kind_q == RUN_COUNTS && mem_r_valid && mem_r_err) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_BLK_LSB+:K_W] = count_k_q;
      ev_in_data[IJ2_EV_DETAIL_LSB+:3] = 3'd4;
    end else if (mem_b_valid && mem_b_err) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_DETAIL_LSB+:3] = 3'd5;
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
    mem_r_last,
    mem_r_data,
    mq_count,
    rq_count,
    ev_count,
    mq_out_valid,
    rq_in_ready,
    r0_data_q[31:20],
    r0_data_q[71]
  };

  assign scan_layer = scan_q[2:0] - 3'd1;

endmodule
