// Coefficient store

module ij2_cstore (
    clk,
    rst_n,
    cfg_frame,
    cfg_glb,
    dwt_cs_valid,
    dwt_cs_ready,
    dwt_cs_data,
    cst_desc_valid,
    cst_desc_ready,
    cst_desc_data,
    mem_aw_valid,
    mem_aw_ready,
    mem_aw_addr,
    mem_aw_len,
    mem_w_valid,
    mem_w_ready,
    mem_w_data,
    mem_w_strb,
    mem_w_last,
    mem_b_valid,
    mem_b_err,
    ev_valid,
    ev_ready,
    ev_data,
    cor
);

  `include "ij2_defs.vh"

  input wire clk;
  input wire rst_n;

  // settings
  input wire [IJ2_NBANK*IJ2_CFG_W-1:0] cfg_frame;
  input wire [IJ2_GLB_W-1:0] cfg_glb;

  // coefficients from the DWT
  input wire dwt_cs_valid;
  output wire dwt_cs_ready;
  input wire [IJ2_DC_W-1:0] dwt_cs_data;

  // block descriptors to the dispatcher
  output wire cst_desc_valid;
  input wire cst_desc_ready;
  output wire [IJ2_DESC_W-1:0] cst_desc_data;

  // coefficient writes
  output wire mem_aw_valid;
  input wire mem_aw_ready;
  output wire [IJ2_ADDR_W-1:0] mem_aw_addr;
  output wire [IJ2_LEN_W-1:0] mem_aw_len;
  output wire mem_w_valid;
  input wire mem_w_ready;
  output wire [IJ2_DATA_W-1:0] mem_w_data;
  output wire [IJ2_STRB_W-1:0] mem_w_strb;
  output wire mem_w_last;
  input wire mem_b_valid;
  input wire mem_b_err;

  // events and corrected errors
  output wire ev_valid;
  input wire ev_ready;
  output wire [IJ2_EV_W-1:0] ev_data;
  output wire [IJ2_NCOR-1:0] cor;

  localparam NSB = 16;
  localparam NENTRY = 128;
  localparam ENTRY_W = 7;
  localparam SEG_ADDR_W = 8;
  localparam CTX_W = 2;
  localparam NCTX = 4;
  localparam JOB_W = 2 + 4 + 1 + 4 + IJ2_ADDR_W + 1 + CTX_W + 3 + 2 + 11 + 7 + 7 + 5 + IJ2_MAG_W +
      ENTRY_W + IJ2_MAG_W + 2 + 5;
  localparam ROI_JOB_W = 1 + IJ2_ADDR_W + 1 + IJ2_BLK_SIZE;
  localparam NRECT = 4;
  localparam PROD_W = IJ2_COEF_W + 16;
  localparam JOB_SEGMENT = 2'd0;
  localparam JOB_OMIT = 2'd1;
  localparam JOB_EOT = 2'd2;

  // queue the input
  wire in_valid;
  wire in_pop;
  wire [IJ2_DC_W-1:0] in_data;

  ij2_fifo #(
      .WIDTH(IJ2_DC_W),
      .DEPTH(4)
  ) u_in_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dwt_cs_valid),
      .in_ready(dwt_cs_ready),
      .in_data(dwt_cs_data),
      .out_valid(in_valid),
      .out_ready(in_pop),
      .out_data(in_data),
      .count()
  );

  wire [1:0] in_kind = in_data[IJ2_DC_PAYLOAD_W+:IJ2_DC_TYPE_W];
  wire [IJ2_DC_PAYLOAD_W-1:0] in_payload = in_data[IJ2_DC_PAYLOAD_W-1:0];

  // keep tile contexts
  reg [2:0] tile_levels_q;
  reg tile_bank_q;
  reg tile_wave97_q;
  reg tile_roi_en_q;
  reg [4:0] tile_roi_shift_q;
  reg [IJ2_ADDR_W-1:0] tile_roi_base_q;
  reg tile_omit_q;
  reg [IJ2_ADDR_W-1:0] tile_slot_addr_q;
  reg [CTX_W-1:0] ctx_cur_q;
  reg [NCTX-1:0] ctx_used_q;
  reg [IJ2_DESC_W-1:0] ctx_desc_q[0:NCTX-1];
  reg geom_wait_q;
  wire ctx_free_valid;
  wire [CTX_W-1:0] ctx_free_id;

  wire [IJ2_CFG_W-1:0] ts_cfg = cfg_frame[in_payload[IJ2_DC_TS_BANK_LSB]*IJ2_CFG_W+:IJ2_CFG_W];
  wire [2:0] ts_levels = ts_cfg[IJ2_CFG_LEVELS_LSB+:3];
  wire [IJ2_ADDR_W-1:0] slot_base = cfg_glb[IJ2_GLB_SLOT_BASE_LSB+:IJ2_ADDR_W];
  wire [4:0] slot_log2 = cfg_glb[IJ2_GLB_SLOT_LOG2_LSB+:5];
  wire [IJ2_ADDR_W-1:0] roi_off = cfg_glb[IJ2_GLB_ROI_OFF_LSB+:IJ2_ADDR_W];
  wire [CTX_W-1:0] ctx_next = ctx_cur_q + 1'b1;

  // describe the subbands
  wire geom_start;
  wire geom_busy;
  wire [3:0] geom_sb;
  wire [11:0] geom_w;
  wire [11:0] geom_h;
  wire [5:0] geom_nbx;
  wire [10:0] geom_base;
  wire [10:0] geom_nblocks;

  ij2_band_geom u_geom (
      .clk(clk),
      .rst_n(rst_n),
      .start(geom_start),
      .tile_w(in_payload[IJ2_DC_TS_WIDTH_LSB+:12]),
      .tile_h(in_payload[IJ2_DC_TS_HEIGHT_LSB+:12]),
      .levels((ts_levels == 3'd0) ? 3'd1 : (ts_levels > 3'd5) ? 3'd5 : ts_levels),
      .busy(geom_busy),
      .done(),
      .rd_sb(geom_sb),
      .rd_w(geom_w),
      .rd_h(geom_h),
      .rd_nbx(geom_nbx),
      .rd_nby(),
      .rd_base(geom_base),
      .rd_level(),
      .rd_orient(),
      .nblocks(geom_nblocks)
  );

  // stage the coefficient
  reg p1_valid_q;
  reg p2_valid_q;
  reg p3_valid_q;
  reg f1_valid_q;
  reg [1:0] f1_kind_q;
  reg [3:0] f1_sb_q;
  reg [1:0] f1_orient_q;
  reg [2:0] f1_level_q;
  reg [10:0] f1_x_q;
  reg [10:0] f1_y_q;
  reg [IJ2_SM_W-1:0] f1_sm_q;
  reg [11:0] f1_w_q;
  reg [11:0] f1_h_q;
  reg [5:0] f1_nbx_q;
  reg [10:0] f1_base_q;

  reg f2_valid_q;
  reg [1:0] f2_kind_q;
  reg [3:0] f2_sb_q;
  reg [1:0] f2_orient_q;
  reg [2:0] f2_res_q;
  reg [5:0] f2_x_q;
  reg [5:0] f2_y_q;
  reg [IJ2_SM_W-1:0] f2_sm_q;
  reg [10:0] f2_k_q;
  reg [6:0] f2_bw_q;
  reg [6:0] f2_bh_q;
  reg f2_seg_end_q;
  reg f2_final_row_q;
  reg [ENTRY_W-1:0] f2_entry_q;
  reg f2_omit_q;
  reg f2_roi_q;
  reg [4:0] f2_mb_q;

  wire stall;
  wire adv = !stall;
  wire roi_busy;
  wire f1_empty = !p1_valid_q && !p2_valid_q && !p3_valid_q && !f1_valid_q && !f2_valid_q;
  wire in_start = in_valid && (in_kind == IJ2_DC_TILE_START);

  assign geom_start = in_start && f1_empty && !geom_wait_q && !geom_busy && !roi_busy &&
      !ctx_used_q[ctx_next];
  assign in_pop = in_valid && adv && !geom_wait_q && !geom_busy && !roi_busy &&
      (!in_start || geom_start);

  // number the subband
  wire [2:0] in_level = in_payload[IJ2_DC_LEVEL_LSB+:3];
  wire [1:0] in_orient = in_payload[IJ2_DC_SB_LSB+:2];
  wire [2:0] in_res = tile_levels_q + 3'd1 - in_level;
  wire [3:0] in_sb_index = {in_res, 1'b0} + {1'b0, in_res} - 4'd3 + {2'd0, in_orient};
  wire [3:0] in_sb = (in_orient == IJ2_SB_LL) ? 4'd0 : in_sb_index;
  wire [IJ2_COEF_W-1:0] in_coef = in_payload[IJ2_DC_COEF_LSB+:IJ2_COEF_W];
  wire [IJ2_COEF_W-1:0] in_mag = in_coef[IJ2_COEF_W-1] ? (~in_coef + 1'b1) : in_coef;

  // read the subband's step
  wire [IJ2_CFG_W-1:0] tile_cfg = cfg_frame[tile_bank_q*IJ2_CFG_W+:IJ2_CFG_W];
  wire [IJ2_CFG_QSTEP_W-1:0] in_qstep = tile_cfg[IJ2_CFG_QSTEP_LSB+in_sb*IJ2_CFG_QSTEP_W+:
      IJ2_CFG_QSTEP_W];
  wire [4:0] in_eps = in_qstep[15:11];
  wire [10:0] unused_mantissa = in_qstep[10:0];
  wire [1:0] in_gain = (in_orient == IJ2_SB_LL) ? 2'd0 : (in_orient == IJ2_SB_HH) ? 2'd2 : 2'd1;
  wire [4:0] in_mb_53 = 5'd13 + {3'd0, in_gain};

  // The quantizer shift is 19 + R - eps with R = 12 + gain. A 5-bit exponent
  // keeps it at zero or above, so no left shift is ever needed.
  wire [5:0] in_shift = 6'd31 + {4'd0, in_gain} - {1'b0, in_eps};

  // saturate to min(Mb, 15) bits, with Mb = eps + 1
  wire [3:0] in_sat_bits = (in_eps >= 5'd14) ? 4'd15 : in_eps[3:0] + 4'd1;
  wire [IJ2_MAG_W-1:0] in_limit = ~({IJ2_MAG_W{1'b1}} << in_sat_bits);

  // pick the ROI ranges of the coefficient's level and orientation
  wire roi_rows_high = (in_orient == IJ2_SB_LH) || (in_orient == IJ2_SB_HH);
  wire roi_cols_high = (in_orient == IJ2_SB_HL) || (in_orient == IJ2_SB_HH);
  wire [NRECT*48-1:0] roi_pick;
  wire [NRECT-1:0] roi_pick_live;

  ij2_cstore_roi u_roi (
      .clk(clk),
      .rst_n(rst_n),
      .start(geom_start),
      .cfg(ts_cfg),
      .tile_tx(in_payload[IJ2_DC_TS_TILE_LSB+IJ2_TILE_TX_LSB+:IJ2_TILE_TXY_W]),
      .tile_ty(in_payload[IJ2_DC_TS_TILE_LSB+IJ2_TILE_TY_LSB+:IJ2_TILE_TXY_W]),
      .tile_w(in_payload[IJ2_DC_TS_WIDTH_LSB+:12]),
      .tile_h(in_payload[IJ2_DC_TS_HEIGHT_LSB+:12]),
      .busy(roi_busy),
      .sel_level(in_level),
      .sel_rows_high(roi_rows_high),
      .sel_cols_high(roi_cols_high),
      .sel_ranges(roi_pick),
      .sel_live(roi_pick_live)
  );

  // quantizer and ROI, first stage: operands and ranges
  reg [1:0] p1_kind_q;
  reg [3:0] p1_sb_q;
  reg [1:0] p1_orient_q;
  reg [2:0] p1_level_q;
  reg [10:0] p1_x_q;
  reg [10:0] p1_y_q;
  reg [IJ2_COEF_W-1:0] p1_mag_q;
  reg p1_neg_q;
  reg [15:0] p1_recip_q;
  reg [5:0] p1_shift_q;
  reg [IJ2_MAG_W-1:0] p1_limit_q;
  reg [4:0] p1_mb_q;
  reg [NRECT*48-1:0] p1_ranges_q;
  reg [NRECT-1:0] p1_live_q;

  // second stage: product and region test
  reg [1:0] p2_kind_q;
  reg [3:0] p2_sb_q;
  reg [1:0] p2_orient_q;
  reg [2:0] p2_level_q;
  reg [10:0] p2_x_q;
  reg [10:0] p2_y_q;
  reg [IJ2_COEF_W-1:0] p2_mag_q;
  reg [PROD_W-1:0] p2_prod_q;
  reg p2_neg_q;
  reg [5:0] p2_shift_q;
  reg [IJ2_MAG_W-1:0] p2_limit_q;
  reg [4:0] p2_mb_q;
  reg p2_roi_q;

  // third stage: shift and saturation
  reg [1:0] p3_kind_q;
  reg [3:0] p3_sb_q;
  reg [1:0] p3_orient_q;
  reg [2:0] p3_level_q;
  reg [10:0] p3_x_q;
  reg [10:0] p3_y_q;
  reg [IJ2_SM_W-1:0] p3_sm_q;
  reg [4:0] p3_mb_q;
  reg p3_roi_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
    end else if (adv) begin
      p1_valid_q <= in_pop && !in_start;
      p2_valid_q <= p1_valid_q;
      p3_valid_q <= p2_valid_q;
    end
  end

  // test the coefficient against every rectangle
  reg [NRECT-1:0] p1_inside;
  integer rect;

  always @(*) begin
    for (rect = 0; rect < NRECT; rect = rect + 1) begin
      p1_inside[rect] = p1_live_q[rect] &&
          ({1'b0, p1_y_q} >= p1_ranges_q[rect*48+:12]) &&
          ({1'b0, p1_y_q} <= p1_ranges_q[rect*48+12+:12]) &&
          ({1'b0, p1_x_q} >= p1_ranges_q[rect*48+24+:12]) &&
          ({1'b0, p1_x_q} <= p1_ranges_q[rect*48+36+:12]);
    end
  end

  // shift the product down and saturate it
  wire [PROD_W-1:0] p2_scaled = p2_prod_q >> p2_shift_q;
  wire p2_saturate = (|p2_scaled[PROD_W-1:IJ2_MAG_W]) ||
      (|(p2_scaled[IJ2_MAG_W-1:0] & ~p2_limit_q));
  wire [IJ2_MAG_W-1:0] p2_q97 = p2_saturate ? p2_limit_q : p2_scaled[IJ2_MAG_W-1:0];
  wire [IJ2_MAG_W-1:0] p2_q = tile_wave97_q ? p2_q97 : p2_mag_q[IJ2_MAG_W-1:0];
  wire [IJ2_COEF_W-IJ2_MAG_W-1:0] unused_mag_top = p2_mag_q[IJ2_COEF_W-1:IJ2_MAG_W];

  always @(posedge clk) begin
    if (adv) begin
      p1_kind_q <= in_kind;
      p1_sb_q <= in_sb;
      p1_orient_q <= in_orient;
      p1_level_q <= in_level;
      p1_x_q <= in_payload[IJ2_DC_X_LSB+:IJ2_DC_XY_W];
      p1_y_q <= in_payload[IJ2_DC_Y_LSB+:IJ2_DC_XY_W];
      p1_mag_q <= in_mag;
      p1_neg_q <= in_coef[IJ2_COEF_W-1];
      p1_recip_q <= in_qstep[31:16];
      p1_shift_q <= in_shift;
      p1_limit_q <= in_limit;
      p1_mb_q <= tile_wave97_q ? in_eps + 5'd1 : in_mb_53;
      p1_ranges_q <= roi_pick;
      p1_live_q <= tile_roi_en_q ? roi_pick_live : {NRECT{1'b0}};

      p2_kind_q <= p1_kind_q;
      p2_sb_q <= p1_sb_q;
      p2_orient_q <= p1_orient_q;
      p2_level_q <= p1_level_q;
      p2_x_q <= p1_x_q;
      p2_y_q <= p1_y_q;
      p2_mag_q <= p1_mag_q;
      p2_prod_q <= p1_mag_q * p1_recip_q;
      p2_neg_q <= p1_neg_q;
      p2_shift_q <= p1_shift_q;
      p2_limit_q <= p1_limit_q;
      p2_mb_q <= p1_mb_q;
      p2_roi_q <= |p1_inside;

      p3_kind_q <= p2_kind_q;
      p3_sb_q <= p2_sb_q;
      p3_orient_q <= p2_orient_q;
      p3_level_q <= p2_level_q;
      p3_x_q <= p2_x_q;
      p3_y_q <= p2_y_q;
      p3_sm_q <= {p2_neg_q && (p2_q != {IJ2_MAG_W{1'b0}}), p2_q};
      p3_mb_q <= p2_mb_q;
      p3_roi_q <= p2_roi_q;
    end
  end

  assign geom_sb = p3_sb_q;

  // take the quantized value and the subband geometry
  reg f1_roi_q;
  reg [4:0] f1_mb_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_valid_q <= 1'b0;
      f1_kind_q  <= IJ2_DC_COEF;
    end else if (adv) begin
      f1_valid_q <= p3_valid_q;
      f1_kind_q  <= p3_kind_q;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      f1_sb_q <= p3_sb_q;
      f1_orient_q <= p3_orient_q;
      f1_level_q <= p3_level_q;
      f1_x_q <= p3_x_q;
      f1_y_q <= p3_y_q;
      f1_sm_q <= p3_sm_q;
      f1_w_q <= geom_w;
      f1_h_q <= geom_h;
      f1_nbx_q <= geom_nbx;
      f1_base_q <= geom_base;
      f1_roi_q <= p3_roi_q;
      f1_mb_q <= p3_mb_q;
    end
  end

  // locate the block
  wire [4:0] f1_bx = f1_x_q[10:6];
  wire [4:0] f1_by = f1_y_q[10:6];
  wire [10:0] f1_k = f1_base_q + f1_by * f1_nbx_q + {6'd0, f1_bx};
  wire [11:0] f1_w_rest = f1_w_q - {1'b0, f1_bx, 6'd0};
  wire [11:0] f1_h_rest = f1_h_q - {1'b0, f1_by, 6'd0};
  wire f1_last_col = ({1'b0, f1_x_q} + 12'd1 == f1_w_q);
  wire f1_last_row = ({1'b0, f1_y_q} + 12'd1 == f1_h_q);
  reg [ENTRY_W-1:0] f1_entry;

  always @(*) begin
    case (f1_level_q)
      3'd1: f1_entry = {1'b0, f1_orient_q - 2'd1, 4'd0};
      3'd2: f1_entry = 7'd48 + {2'd0, f1_orient_q - 2'd1, 3'd0};
      3'd3: f1_entry = 7'd72 + {3'd0, f1_orient_q - 2'd1, 2'd0};
      3'd4: f1_entry = 7'd84 + {4'd0, f1_orient_q - 2'd1, 1'b0};
      default: f1_entry = 7'd90 + {5'd0, f1_orient_q - 2'd1};
    endcase
    if (f1_orient_q == IJ2_SB_LL) begin
      f1_entry = 7'd93;
    end
    f1_entry = f1_entry + {2'd0, f1_bx};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f2_valid_q <= 1'b0;
      f2_kind_q  <= IJ2_DC_COEF;
    end else if (adv) begin
      f2_valid_q <= f1_valid_q;
      f2_kind_q  <= f1_kind_q;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      f2_sb_q <= f1_sb_q;
      f2_orient_q <= f1_orient_q;
      f2_res_q <= (f1_orient_q == IJ2_SB_LL) ? 3'd0 : tile_levels_q + 3'd1 - f1_level_q;
      f2_x_q <= f1_x_q[5:0];
      f2_y_q <= f1_y_q[5:0];
      f2_sm_q <= f1_sm_q;
      f2_k_q <= f1_k;
      f2_bw_q <= (f1_w_rest > 12'd64) ? 7'd64 : f1_w_rest[6:0];
      f2_bh_q <= (f1_h_rest > 12'd64) ? 7'd64 : f1_h_rest[6:0];
      f2_seg_end_q <= (f1_x_q[5:0] == 6'd63) || f1_last_col;
      f2_final_row_q <= (f1_y_q[5:0] == 6'd63) || f1_last_row;
      f2_entry_q <= f1_entry;
      f2_omit_q <= tile_omit_q && (f1_level_q == 3'd1) && (f1_orient_q == IJ2_SB_HH);
      f2_roi_q <= f1_roi_q;
      f2_mb_q <= f1_mb_q;
    end
  end

  // keep segment state
  reg [IJ2_DATA_W-1:0] beat_q[0:NSB-1];
  reg [IJ2_MAG_W-1:0] seg_max_q[0:NSB-1];
  reg [NSB-1:0] half_q;
  reg [NSB-1:0] busy0_q;
  reg [NSB-1:0] busy1_q;
  reg [IJ2_MAG_W-1:0] block_max_q[0:NENTRY-1];
  reg [IJ2_MAG_W-1:0] seg_in_max_q[0:NSB-1];
  reg [NSB-1:0] seg_any_q;
  reg [NSB-1:0] seg_all_q;
  reg [IJ2_BLK_SIZE-1:0] seg_map_q[0:NSB-1];
  reg [IJ2_MAG_W-1:0] block_in_max_q[0:NENTRY-1];
  reg [NENTRY-1:0] block_any_q;
  reg [NENTRY-1:0] block_all_q;

  // commit the coefficient
  wire f2_coef = f2_valid_q && (f2_kind_q == IJ2_DC_COEF);
  wire f2_end = f2_valid_q && (f2_kind_q == IJ2_DC_TILE_END);
  wire f2_half = half_q[f2_sb_q];
  wire f2_half_busy = f2_half ? busy1_q[f2_sb_q] : busy0_q[f2_sb_q];
  wire [2:0] f2_lane = f2_x_q[2:0];
  wire [IJ2_MAG_W-1:0] f2_mag = f2_roi_q ? {IJ2_MAG_W{1'b0}} : f2_sm_q[IJ2_MAG_W-1:0];
  wire [IJ2_MAG_W-1:0] f2_mag_in = f2_roi_q ? f2_sm_q[IJ2_MAG_W-1:0] : {IJ2_MAG_W{1'b0}};
  wire f2_seg_first = (f2_x_q[5:0] == 6'd0);
  wire f2_blk_first = (f2_y_q[5:0] == 6'd0);
  wire [IJ2_MAG_W-1:0] f2_seg_prev = f2_seg_first ? {IJ2_MAG_W{1'b0}} : seg_max_q[f2_sb_q];
  wire [IJ2_MAG_W-1:0] f2_seg_max = (f2_mag > f2_seg_prev) ? f2_mag : f2_seg_prev;
  wire [IJ2_MAG_W-1:0] f2_blk_prev = f2_blk_first ? {IJ2_MAG_W{1'b0}} : block_max_q[f2_entry_q];
  wire [IJ2_MAG_W-1:0] f2_blk_max = (f2_seg_max > f2_blk_prev) ? f2_seg_max : f2_blk_prev;

  // follow the region part of the block apart
  wire [IJ2_MAG_W-1:0] f2_seg_in_prev = f2_seg_first ? {IJ2_MAG_W{1'b0}} : seg_in_max_q[f2_sb_q];
  wire [IJ2_MAG_W-1:0] f2_seg_in_max = (f2_mag_in > f2_seg_in_prev) ? f2_mag_in : f2_seg_in_prev;
  wire [IJ2_MAG_W-1:0] f2_blk_in_prev = f2_blk_first ? {IJ2_MAG_W{1'b0}} :
      block_in_max_q[f2_entry_q];
  wire [IJ2_MAG_W-1:0] f2_blk_in_max = (f2_seg_in_max > f2_blk_in_prev) ? f2_seg_in_max :
      f2_blk_in_prev;
  wire f2_seg_any = f2_roi_q || (!f2_seg_first && seg_any_q[f2_sb_q]);
  wire f2_seg_all = f2_roi_q && (f2_seg_first || seg_all_q[f2_sb_q]);
  wire f2_blk_any = f2_seg_any || (!f2_blk_first && block_any_q[f2_entry_q]);
  wire f2_blk_all = f2_seg_all && (f2_blk_first || block_all_q[f2_entry_q]);
  wire [IJ2_BLK_SIZE-1:0] f2_seg_map = (f2_seg_first ? {IJ2_BLK_SIZE{1'b0}} : seg_map_q[f2_sb_q]) |
      ({{(IJ2_BLK_SIZE - 1) {1'b0}}, f2_roi_q} << f2_x_q[5:0]);
  wire [IJ2_DATA_W-1:0] f2_beat = beat_q[f2_sb_q] | ({{(IJ2_DATA_W - IJ2_SM_W) {1'b0}}, f2_sm_q} <<
      {f2_lane, 4'd0});
  wire f2_beat_full = (f2_lane == 3'd7) || f2_seg_end_q;

  wire job_ready;
  wire job_push_seg = f2_coef && !f2_omit_q && f2_seg_end_q;
  wire job_push_omit = f2_coef && f2_omit_q && f2_seg_end_q && f2_final_row_q;
  wire job_push = job_push_seg || job_push_omit || f2_end;

  assign stall = (f2_coef && !f2_omit_q && f2_half_busy) || (job_push && !job_ready);

  wire seg_wr = adv && f2_coef && !f2_omit_q && f2_beat_full;
  wire [SEG_ADDR_W-1:0] seg_wr_addr = {f2_sb_q, f2_half, f2_x_q[5:3]};

  // build the write job
  wire [IJ2_ADDR_W-1:0] job_addr = tile_slot_addr_q + {8'd0, f2_k_q, 13'd0} + {19'd0, f2_y_q, 7'd0};
  wire [1:0] job_kind = f2_end ? JOB_EOT : f2_omit_q ? JOB_OMIT : JOB_SEGMENT;
  wire [JOB_W-1:0] job_data = {
    tile_roi_shift_q,
    f2_blk_all,
    f2_blk_any,
    f2_blk_in_max,
    f2_entry_q,
    f2_blk_max,
    f2_mb_q,
    f2_bh_q,
    f2_bw_q,
    f2_k_q,
    f2_orient_q,
    f2_res_q,
    ctx_cur_q,
    f2_final_row_q,
    job_addr,
    {1'b0, f2_x_q[5:3]} + 4'd1,
    f2_half,
    f2_sb_q,
    job_kind
  };

  // The bitmap row of a segment goes with its job. Row y of the block is one
  // half of the beat at (y / 2) * 16, so the writer sends that half alone.
  wire [IJ2_ADDR_W-1:0] roi_addr = tile_roi_base_q + {12'd0, f2_k_q, 9'd0} +
      {22'd0, f2_y_q[5:1], 4'd0};
  wire [ROI_JOB_W-1:0] job_roi = {
    f2_seg_map, f2_y_q[0], roi_addr, tile_roi_en_q && (job_kind == JOB_SEGMENT)
  };

  // buffer the segments
  wire seg_rd_en;
  wire [SEG_ADDR_W-1:0] seg_rd_addr;
  wire [IJ2_DATA_W-1:0] seg_rd_data;
  wire seg_rd_cor;
  wire seg_rd_unc;
  wire seg_rd_done;
  wire [3:0] seg_rd_sb;
  wire seg_rd_half;

  ij2_ram_secded #(
      .DATA_W(IJ2_DATA_W),
      .DEPTH (1 << SEG_ADDR_W),
      .ADDR_W(SEG_ADDR_W)
  ) u_seg_ram (
      .clk(clk),
      .rst_n(rst_n),
      .en(seg_wr || seg_rd_en),
      .we(seg_wr),
      .addr(seg_wr ? seg_wr_addr : seg_rd_addr),
      .wdata(f2_beat),
      .rd_valid(),
      .rdata(seg_rd_data),
      .err_cor(seg_rd_cor),
      .err_unc(seg_rd_unc)
  );

  // update the segments
  integer index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_q  <= {NSB{1'b0}};
      busy0_q <= {NSB{1'b0}};
      busy1_q <= {NSB{1'b0}};
    end else begin
      if (seg_rd_done) begin
        if (seg_rd_half) begin
          busy1_q[seg_rd_sb] <= 1'b0;
        end else begin
          busy0_q[seg_rd_sb] <= 1'b0;
        end
      end
      if (adv && job_push_seg) begin
        half_q[f2_sb_q] <= ~f2_half;
        if (f2_half) begin
          busy1_q[f2_sb_q] <= 1'b1;
        end else begin
          busy0_q[f2_sb_q] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < NSB; index = index + 1) begin
        beat_q[index] <= {IJ2_DATA_W{1'b0}};
        seg_max_q[index] <= {IJ2_MAG_W{1'b0}};
      end
    end else if (adv && f2_coef && !f2_omit_q) begin
      beat_q[f2_sb_q] <= f2_beat_full ? {IJ2_DATA_W{1'b0}} : f2_beat;
      seg_max_q[f2_sb_q] <= f2_seg_max;
    end
  end

  // keep the region summary of each open segment and block
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_any_q   <= {NSB{1'b0}};
      seg_all_q   <= {NSB{1'b0}};
      block_any_q <= {NENTRY{1'b0}};
      block_all_q <= {NENTRY{1'b0}};
    end else if (adv && f2_coef && !f2_omit_q) begin
      seg_any_q[f2_sb_q] <= f2_seg_any;
      seg_all_q[f2_sb_q] <= f2_seg_all;
      if (f2_seg_end_q) begin
        block_any_q[f2_entry_q] <= f2_blk_any;
        block_all_q[f2_entry_q] <= f2_blk_all;
      end
    end
  end

  always @(posedge clk) begin
    if (adv && f2_coef && !f2_omit_q) begin
      seg_in_max_q[f2_sb_q] <= f2_seg_in_max;
      seg_map_q[f2_sb_q] <= f2_seg_map;
      if (f2_seg_end_q) begin
        block_in_max_q[f2_entry_q] <= f2_blk_in_max;
      end
    end
  end

  always @(posedge clk) begin
    if (adv && f2_coef && !f2_omit_q && f2_seg_end_q) begin
      block_max_q[f2_entry_q] <= f2_blk_max;
    end
  end

  // start a tile
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_levels_q <= 3'd1;
      tile_bank_q <= 1'b0;
      tile_wave97_q <= 1'b0;
      tile_roi_en_q <= 1'b0;
      tile_roi_shift_q <= 5'd0;
      tile_roi_base_q <= {IJ2_ADDR_W{1'b0}};
      tile_omit_q <= 1'b0;
      tile_slot_addr_q <= {IJ2_ADDR_W{1'b0}};
      ctx_cur_q <= {CTX_W{1'b0}};
      ctx_used_q <= {NCTX{1'b0}};
      geom_wait_q <= 1'b0;
    end else begin
      geom_wait_q <= geom_start;
      if (ctx_free_valid) begin
        ctx_used_q[ctx_free_id] <= 1'b0;
      end
      if (geom_start) begin
        tile_levels_q <= (ts_levels == 3'd0) ? 3'd1 : (ts_levels > 3'd5) ? 3'd5 : ts_levels;
        tile_omit_q <= ts_cfg[IJ2_CFG_OMITHH_LSB];
        tile_bank_q <= in_payload[IJ2_DC_TS_BANK_LSB];
        tile_wave97_q <= (ts_cfg[IJ2_CFG_WAVE_LSB] == IJ2_WAVE_97);
        tile_roi_en_q <= ts_cfg[IJ2_CFG_ROIEN_LSB];
        tile_roi_shift_q <= ts_cfg[IJ2_CFG_ROIEN_LSB] ? ts_cfg[IJ2_CFG_ROISH_LSB+:5] : 5'd0;
        tile_roi_base_q <= slot_base + ({24'd0, in_payload[IJ2_DC_TS_SLOT_LSB+:8]} << slot_log2) +
            roi_off;
        tile_slot_addr_q <= slot_base + ({24'd0, in_payload[IJ2_DC_TS_SLOT_LSB+:8]} << slot_log2);
        ctx_cur_q <= ctx_next;
        ctx_used_q[ctx_next] <= 1'b1;
      end
    end
  end

  // record the tile fields
  always @(posedge clk) begin
    if (geom_start) begin
      ctx_desc_q[ctx_next] <= {
        {(IJ2_DESC_W - IJ2_DESC_RES_LSB) {1'b0}},
        in_payload[IJ2_DC_TS_SLOT_LSB+:8],
        in_payload[IJ2_DC_TS_TILE_LSB+:IJ2_TILE_W],
        in_payload[IJ2_DC_TS_BAND_LSB+:2],
        in_payload[IJ2_DC_TS_BANK_LSB],
        IJ2_KIND_BLOCK
      };
    end
    if (adv && f2_end) begin
      ctx_desc_q[ctx_cur_q][IJ2_DESC_BLK_LSB+:IJ2_DESC_BLK_W] <= geom_nblocks;
    end
  end

  // write and release blocks
  wire [CTX_W-1:0] wr_ctx;
  wire [IJ2_DESC_W-1:0] wr_ctx_desc = ctx_desc_q[wr_ctx];

  ij2_cstore_wr #(
      .JOB_W  (JOB_W),
      .ROI_W  (ROI_JOB_W),
      .CTX_W  (CTX_W),
      .ENTRY_W(ENTRY_W),
      .NENTRY (NENTRY)
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(adv && job_push),
      .job_ready(job_ready),
      .job_data(job_data),
      .job_roi(job_roi),
      .seg_busy(seg_wr),
      .seg_rd_en(seg_rd_en),
      .seg_rd_addr(seg_rd_addr),
      .seg_rd_data(seg_rd_data),
      .seg_rd_unc(seg_rd_unc),
      .seg_rd_done(seg_rd_done),
      .seg_rd_sb(seg_rd_sb),
      .seg_rd_half(seg_rd_half),
      .ctx_id(wr_ctx),
      .ctx_desc(wr_ctx_desc),
      .ctx_free_valid(ctx_free_valid),
      .ctx_free_id(ctx_free_id),
      .cst_desc_valid(cst_desc_valid),
      .cst_desc_ready(cst_desc_ready),
      .cst_desc_data(cst_desc_data),
      .mem_aw_valid(mem_aw_valid),
      .mem_aw_ready(mem_aw_ready),
      .mem_aw_addr(mem_aw_addr),
      .mem_aw_len(mem_aw_len),
      .mem_w_valid(mem_w_valid),
      .mem_w_ready(mem_w_ready),
      .mem_w_data(mem_w_data),
      .mem_w_strb(mem_w_strb),
      .mem_w_last(mem_w_last),
      .mem_b_valid(mem_b_valid),
      .mem_b_err(mem_b_err),
      .ev_valid(ev_valid),
      .ev_ready(ev_ready),
      .ev_data(ev_data)
  );

  assign cor = {{(IJ2_NCOR - 1) {1'b0}}, seg_rd_cor} << IJ2_COR_CSTORE;

endmodule
