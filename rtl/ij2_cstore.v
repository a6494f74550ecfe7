// Coefficient store

`include "ij2_widths.vh"

module ij2_cstore (
    input wire clk,
    input wire rst_n,

    // settings
    input wire [`IJ2_NBANK*`IJ2_CFG_W-1:0] cfg_frame,
    input wire [`IJ2_GLB_W-1:0] cfg_glb,

    // coefficients from the DWT
    input wire dwt_cs_valid,
    output wire dwt_cs_ready,
    input wire [`IJ2_DC_W-1:0] dwt_cs_data,

    // block descriptors to the dispatcher
    output wire cst_desc_valid,
    input wire cst_desc_ready,
    output wire [`IJ2_DESC_W-1:0] cst_desc_data,

    // coefficient writes
    output wire mem_aw_valid,
    input wire mem_aw_ready,
    output wire [`IJ2_ADDR_W-1:0] mem_aw_addr,
    output wire [`IJ2_LEN_W-1:0] mem_aw_len,
    output wire mem_w_valid,
    input wire mem_w_ready,
    output wire [`IJ2_DATA_W-1:0] mem_w_data,
    output wire [`IJ2_STRB_W-1:0] mem_w_strb,
    output wire mem_w_last,
    input wire mem_b_valid,
    input wire mem_b_err,

    // events and corrected errors
    output wire ev_valid,
    input wire ev_ready,
    output wire [`IJ2_EV_W-1:0] ev_data,
    output wire [`IJ2_NCOR-1:0] cor
);

  `include "ij2_defs.vh"

  localparam NSB = 16;
  localparam NENTRY = 128;
  localparam ENTRY_W = 7;
  localparam SEG_ADDR_W = IJ2_SEG_ADDR_W;
  localparam CTX_W = 2;
  localparam NCTX = 4;
  localparam JOB_W = 2 + 4 + 1 + 4 + IJ2_ADDR_W + 1 + CTX_W + 3 + 2 + 11 + 7 + 7 + 5 + IJ2_MAG_W +
      ENTRY_W + IJ2_MAG_W + 2 + 5 + 1;
  localparam ROI_JOB_W = 1 + IJ2_ADDR_W + 1 + IJ2_BLK_SIZE;
  localparam JOB_SEGMENT = 2'd0;
  localparam JOB_OMIT = 2'd1;
  localparam JOB_EOT = 2'd2;

  // queue the input
  wire in_valid;
  wire in_pop;
  wire [IJ2_DC_W-1:0] in_data;

  // queue error pulses
  wire [0:0] fifo_cor;
  wire [0:0] fifo_unc;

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
      .count(),
      .err_cor(fifo_cor[0]),
      .err_unc(fifo_unc[0])
  );

  wire [IJ2_DC_TYPE_W-1:0] in_kind = in_data[IJ2_DC_PAYLOAD_W+:IJ2_DC_TYPE_W];
  wire [IJ2_DC_PAYLOAD_W-1:0] in_payload = in_data[IJ2_DC_PAYLOAD_W-1:0];
  wire [IJ2_CFG_W-1:0] ts_cfg = cfg_frame[in_payload[IJ2_DC_TS_BANK_LSB]*IJ2_CFG_W+:IJ2_CFG_W];
  wire [IJ2_LEVEL_W-1:0] ts_cfg_levels = ts_cfg[IJ2_CFG_LEVELS_LSB+:IJ2_LEVEL_W];
  wire [IJ2_LEVEL_W-1:0] ts_levels = (ts_cfg_levels == 3'd0) ? 3'd1 :
      (ts_cfg_levels > 3'd5) ? 3'd5 : ts_cfg_levels;
  wire [IJ2_TILE_DIM_W-1:0] ts_w = in_payload[IJ2_DC_TS_WIDTH_LSB+:IJ2_TILE_DIM_W];
  wire [IJ2_TILE_DIM_W-1:0] ts_h = in_payload[IJ2_DC_TS_HEIGHT_LSB+:IJ2_TILE_DIM_W];

  wire stall;
  wire adv = !stall;
  wire in_start = in_valid && (in_kind == IJ2_DC_TILE_START);
  wire geom_start;
  wire geom_busy;
  wire roi_busy;
  wire f1_valid_q;
  wire f2_valid_q;
  wire f2_end;

  // keep tile contexts
  wire [IJ2_LEVEL_W-1:0] tile_levels;
  wire tile_bank;
  wire tile_wave97;
  wire tile_roi_en;
  wire [IJ2_ROI_SHIFT_W-1:0] tile_roi_shift;
  wire [IJ2_ADDR_W-1:0] tile_roi_base;
  wire tile_omit;
  wire [IJ2_ADDR_W-1:0] tile_slot_addr;
  wire [CTX_W-1:0] ctx_cur;
  wire ctx_next_free;
  wire geom_wait;
  wire geom_unc;
  wire geom_in_use;
  reg  queue_bad_q;
  wire [IJ2_DESC_BLK_W-1:0] geom_nblocks;
  wire [CTX_W-1:0] wr_ctx;
  wire [IJ2_DESC_W-1:0] wr_ctx_desc;
  wire wr_ctx_bad;
  wire ctx_free_valid;
  wire [CTX_W-1:0] ctx_free_id;
  wire tile_vote_cor;
  wire wr_vote_cor;

  ij2_cstore_tile #(
      .NCTX (NCTX),
      .CTX_W(CTX_W)
  ) u_tile (
      .clk(clk),
      .rst_n(rst_n),
      .start(geom_start),
      .ts_payload(in_payload),
      .ts_cfg(ts_cfg),
      .ts_levels(ts_levels),
      .cfg_glb(cfg_glb),
      .levels(tile_levels),
      .bank(tile_bank),
      .wave97(tile_wave97),
      .roi_en(tile_roi_en),
      .roi_shift(tile_roi_shift),
      .roi_base(tile_roi_base),
      .omit(tile_omit),
      .slot_addr(tile_slot_addr),
      .ctx_cur(ctx_cur),
      .ctx_next_free(ctx_next_free),
      .start_wait(geom_wait),
      .tile_end(adv && f2_end),
      .nblocks(geom_nblocks),
      .geom_unc(geom_unc | queue_bad_q),
      .geom_in_use(geom_in_use),
      .rd_ctx(wr_ctx),
      .rd_desc(wr_ctx_desc),
      .rd_bad(wr_ctx_bad),
      .free_valid(ctx_free_valid),
      .free_id(ctx_free_id),
      .vote_cor(tile_vote_cor)
  );

  // describe the subbands
  wire [IJ2_SB_IDX_W-1:0] geom_sb;
  wire [IJ2_TILE_DIM_W-1:0] geom_w;
  wire [IJ2_TILE_DIM_W-1:0] geom_h;
  wire [IJ2_NBLK_W-1:0] geom_nbx;
  wire [IJ2_DESC_BLK_W-1:0] geom_base;
  wire geom_cor;

  ij2_band_geom u_geom (
      .clk(clk),
      .rst_n(rst_n),
      .start(geom_start),
      .tile_w(ts_w),
      .tile_h(ts_h),
      .levels(ts_levels),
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
      .nblocks(geom_nblocks),
      .vote_cor(geom_cor),
      .vote_unc(geom_unc)
  );

  // pick the ROI ranges of the coefficient's level and orientation
  wire [IJ2_LEVEL_W-1:0] in_level = in_payload[IJ2_DC_LEVEL_LSB+:IJ2_LEVEL_W];
  wire [IJ2_ORIENT_W-1:0] in_orient = in_payload[IJ2_DC_SB_LSB+:IJ2_ORIENT_W];
  wire roi_rows_high = (in_orient == IJ2_SB_LH) || (in_orient == IJ2_SB_HH);
  wire roi_cols_high = (in_orient == IJ2_SB_HL) || (in_orient == IJ2_SB_HH);
  wire [IJ2_NROI*IJ2_ROI_RANGE_W-1:0] roi_pick;
  wire [IJ2_NROI-1:0] roi_pick_live;

  ij2_cstore_roi u_roi (
      .clk(clk),
      .rst_n(rst_n),
      .start(geom_start),
      .cfg(ts_cfg),
      .tile_tx(in_payload[IJ2_DC_TS_TILE_LSB+IJ2_TILE_TX_LSB+:IJ2_TILE_TXY_W]),
      .tile_ty(in_payload[IJ2_DC_TS_TILE_LSB+IJ2_TILE_TY_LSB+:IJ2_TILE_TXY_W]),
      .tile_w(ts_w),
      .tile_h(ts_h),
      .busy(roi_busy),
      .sel_level(in_level),
      .sel_rows_high(roi_rows_high),
      .sel_cols_high(roi_cols_high),
      .sel_ranges(roi_pick),
      .sel_live(roi_pick_live)
  );

  // quantize and test against the region
  wire p1_valid;
  wire p2_valid;
  wire p3_valid;
  wire [IJ2_DC_TYPE_W-1:0] p3_kind;
  wire [IJ2_SB_IDX_W-1:0] p3_sb;
  wire [IJ2_ORIENT_W-1:0] p3_orient;
  wire [IJ2_LEVEL_W-1:0] p3_level;
  wire [IJ2_DC_XY_W-1:0] p3_x;
  wire [IJ2_DC_XY_W-1:0] p3_y;
  wire [IJ2_SM_W-1:0] p3_sm;
  wire [IJ2_DESC_BP_W-1:0] p3_mb;
  wire p3_roi;
  wire quant_vote_err;

  ij2_cstore_quant u_quant (
      .clk(clk),
      .rst_n(rst_n),
      .adv(adv),
      .in_take(in_pop && !in_start),
      .in_kind(in_kind),
      .in_payload(in_payload),
      .tile_cfg(cfg_frame[tile_bank*IJ2_CFG_W+:IJ2_CFG_W]),
      .tile_levels(tile_levels),
      .tile_wave97(tile_wave97),
      .tile_roi_en(tile_roi_en),
      .roi_ranges(roi_pick),
      .roi_live(roi_pick_live),
      .p1_valid(p1_valid),
      .p2_valid(p2_valid),
      .p3_valid(p3_valid),
      .p3_kind(p3_kind),
      .p3_sb(p3_sb),
      .p3_orient(p3_orient),
      .p3_level(p3_level),
      .p3_x(p3_x),
      .p3_y(p3_y),
      .p3_sm(p3_sm),
      .p3_mb(p3_mb),
      .p3_roi(p3_roi),
      .vote_err(quant_vote_err)
  );

  // take a tile start only with the pipeline empty and a context free
  wire f1_empty = !p1_valid && !p2_valid && !p3_valid && !f1_valid_q && !f2_valid_q;

  assign geom_start = in_start && f1_empty && !geom_wait && !geom_busy && !roi_busy &&
      ctx_next_free;
  assign in_pop = in_valid && adv && !geom_wait && !geom_busy && !roi_busy &&
      (!in_start || geom_start);
  assign geom_sb = p3_sb;
  assign geom_in_use = p3_valid && (p3_kind == IJ2_DC_COEF);

  // block stage registers
  reg f1_valid_d;
  wire [1:0] f1_kind_q;
  reg [1:0] f1_kind_d;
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

  reg f2_valid_d;
  wire [1:0] f2_kind_q;
  reg [1:0] f2_kind_d;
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

  wire [IJ2_SUM_W-1:0] f2_sum;
  wire f2_sum_unc;

  // take the quantized value and the subband geometry
  reg f1_roi_q;
  reg [4:0] f1_mb_q;

  always @(*) begin
    f1_valid_d = f1_valid_q;
    f1_kind_d  = f1_kind_q;
    if (adv) begin
      f1_valid_d = p3_valid;
      f1_kind_d  = p3_kind;
    end
  end

  localparam F1_VALID_W = 3;
  wire f1_valid_err;

  ij2_vote_bit #(
      .WIDTH(F1_VALID_W),
      .RESET_VALUE({1'b0, IJ2_DC_COEF})
  ) u_f1_valid (
      .clk(clk),
      .rst_n(rst_n),
      .d({f1_valid_d, f1_kind_d}),
      .q({f1_valid_q, f1_kind_q}),
      .err(f1_valid_err)
  );

  always @(posedge clk) begin
    if (adv) begin
      f1_sb_q <= p3_sb;
      f1_orient_q <= p3_orient;
      f1_level_q <= p3_level;
      f1_x_q <= p3_x;
      f1_y_q <= p3_y;
      f1_sm_q <= p3_sm;
      f1_w_q <= geom_w;
      f1_h_q <= geom_h;
      f1_nbx_q <= geom_nbx;
      f1_base_q <= geom_base;
      f1_roi_q <= p3_roi;
      f1_mb_q <= p3_mb;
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
  wire f1_seg_end = (f1_x_q[5:0] == 6'd63) || f1_last_col;
  wire f1_blk_first = (f1_y_q[5:0] == 6'd0);
  wire f1_omit = tile_omit && (f1_level_q == 3'd1) && (f1_orient_q == IJ2_SB_HH);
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

  always @(*) begin
    f2_valid_d = f2_valid_q;
    f2_kind_d  = f2_kind_q;
    if (adv) begin
      f2_valid_d = f1_valid_q;
      f2_kind_d  = f1_kind_q;
    end
  end

  localparam F2_VALID_W = 3;
  wire f2_valid_err;

  ij2_vote_bit #(
      .WIDTH(F2_VALID_W),
      .RESET_VALUE({1'b0, IJ2_DC_COEF})
  ) u_f2_valid (
      .clk(clk),
      .rst_n(rst_n),
      .d({f2_valid_d, f2_kind_d}),
      .q({f2_valid_q, f2_kind_q}),
      .err(f2_valid_err)
  );

  always @(posedge clk) begin
    if (adv) begin
      f2_sb_q <= f1_sb_q;
      f2_orient_q <= f1_orient_q;
      f2_res_q <= (f1_orient_q == IJ2_SB_LL) ? 3'd0 : tile_levels + 3'd1 - f1_level_q;
      f2_x_q <= f1_x_q[5:0];
      f2_y_q <= f1_y_q[5:0];
      f2_sm_q <= f1_sm_q;
      f2_k_q <= f1_k;
      f2_bw_q <= (f1_w_rest > 12'd64) ? 7'd64 : f1_w_rest[6:0];
      f2_bh_q <= (f1_h_rest > 12'd64) ? 7'd64 : f1_h_rest[6:0];
      f2_seg_end_q <= f1_seg_end;
      f2_final_row_q <= (f1_y_q[5:0] == 6'd63) || f1_last_row;
      f2_entry_q <= f1_entry;
      f2_omit_q <= f1_omit;
      f2_roi_q <= f1_roi_q;
      f2_mb_q <= f1_mb_q;
    end
  end

  // keep segment state
  reg [IJ2_DATA_W-1:0] beat_q[0:NSB-1];
  reg [IJ2_MAG_W-1:0] seg_max_q[0:NSB-1];
  wire [NSB-1:0] half_q;
  reg [NSB-1:0] half_d;
  wire [NSB-1:0] busy0_q;
  reg [NSB-1:0] busy0_d;
  wire [NSB-1:0] busy1_q;
  reg [NSB-1:0] busy1_d;
  reg [IJ2_MAG_W-1:0] seg_in_max_q[0:NSB-1];
  reg [NSB-1:0] seg_any_q;
  reg [NSB-1:0] seg_all_q;
  reg [IJ2_BLK_SIZE-1:0] seg_map_q[0:NSB-1];

  // commit the coefficient
  wire f2_coef = f2_valid_q && (f2_kind_q == IJ2_DC_COEF);
  assign f2_end = f2_valid_q && (f2_kind_q == IJ2_DC_TILE_END);
  wire f2_half = half_q[f2_sb_q];
  wire f2_half_busy = f2_half ? busy1_q[f2_sb_q] : busy0_q[f2_sb_q];
  wire [2:0] f2_lane = f2_x_q[2:0];
  wire [IJ2_MAG_W-1:0] f2_mag = f2_roi_q ? {IJ2_MAG_W{1'b0}} : f2_sm_q[IJ2_MAG_W-1:0];
  wire [IJ2_MAG_W-1:0] f2_mag_in = f2_roi_q ? f2_sm_q[IJ2_MAG_W-1:0] : {IJ2_MAG_W{1'b0}};
  wire f2_seg_first = (f2_x_q[5:0] == 6'd0);
  wire f2_blk_first = (f2_y_q[5:0] == 6'd0);
  wire [IJ2_MAG_W-1:0] f2_seg_prev = f2_seg_first ? {IJ2_MAG_W{1'b0}} : seg_max_q[f2_sb_q];
  wire [IJ2_MAG_W-1:0] f2_seg_max = (f2_mag > f2_seg_prev) ? f2_mag : f2_seg_prev;
  wire [IJ2_MAG_W-1:0] f2_blk_prev = f2_blk_first ? {IJ2_MAG_W{1'b0}} : f2_sum[IJ2_MAG_W-1:0];
  wire [IJ2_MAG_W-1:0] f2_blk_max = (f2_seg_max > f2_blk_prev) ? f2_seg_max : f2_blk_prev;

  // follow the region part of the block apart
  wire [IJ2_MAG_W-1:0] f2_seg_in_prev = f2_seg_first ? {IJ2_MAG_W{1'b0}} : seg_in_max_q[f2_sb_q];
  wire [IJ2_MAG_W-1:0] f2_seg_in_max = (f2_mag_in > f2_seg_in_prev) ? f2_mag_in : f2_seg_in_prev;
  wire [IJ2_MAG_W-1:0] f2_blk_in_prev = f2_blk_first ? {IJ2_MAG_W{1'b0}} :
      f2_sum[IJ2_MAG_W+:IJ2_MAG_W];
  wire [IJ2_MAG_W-1:0] f2_blk_in_max = (f2_seg_in_max > f2_blk_in_prev) ? f2_seg_in_max :
      f2_blk_in_prev;
  wire f2_seg_any = f2_roi_q || (!f2_seg_first && seg_any_q[f2_sb_q]);
  wire f2_seg_all = f2_roi_q && (f2_seg_first || seg_all_q[f2_sb_q]);
  wire f2_blk_any = f2_seg_any || (!f2_blk_first && f2_sum[2*IJ2_MAG_W]);
  wire f2_blk_all = f2_seg_all && (f2_blk_first || f2_sum[2*IJ2_MAG_W+1]);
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
  wire [IJ2_ADDR_W-1:0] job_addr = tile_slot_addr + {8'd0, f2_k_q, 13'd0} + {19'd0, f2_y_q, 7'd0};
  wire [1:0] job_kind = f2_end ? JOB_EOT : f2_omit_q ? JOB_OMIT : JOB_SEGMENT;
  wire [JOB_W-1:0] job_data = {
    f2_sum_unc,
    tile_roi_shift,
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
    ctx_cur,
    f2_final_row_q,
    job_addr,
    {1'b0, f2_x_q[5:3]} + 4'd1,
    f2_half,
    f2_sb_q,
    job_kind
  };

  // The bitmap row of a segment goes with its job. Row y of the block is one
  // half of the beat at (y / 2) * 16, so the writer sends that half alone.
  wire [IJ2_ADDR_W-1:0] roi_addr = tile_roi_base + {12'd0, f2_k_q, 9'd0} +
      {22'd0, f2_y_q[5:1], 4'd0};
  wire [ROI_JOB_W-1:0] job_roi = {
    f2_seg_map, f2_y_q[0], roi_addr, tile_roi_en && (job_kind == JOB_SEGMENT)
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

  always @(*) begin
    half_d  = half_q;
    busy0_d = busy0_q;
    busy1_d = busy1_q;
    if (seg_rd_done) begin
      if (seg_rd_half) begin
        busy1_d[seg_rd_sb] = 1'b0;
      end else begin
        busy0_d[seg_rd_sb] = 1'b0;
      end
    end
    if (adv && job_push_seg) begin
      half_d[f2_sb_q] = ~f2_half;
      if (f2_half) begin
        busy1_d[f2_sb_q] = 1'b1;
      end else begin
        busy0_d[f2_sb_q] = 1'b1;
      end
    end
  end

  localparam HALVES_W = NSB + NSB + NSB;
  wire halves_err;

  ij2_vote_bit #(
      .WIDTH(HALVES_W),
      .RESET_VALUE({{NSB{1'b0}}, {NSB{1'b0}}, {NSB{1'b0}}})
  ) u_halves (
      .clk(clk),
      .rst_n(rst_n),
      .d({half_d, busy0_d, busy1_d}),
      .q({half_q, busy0_q, busy1_q}),
      .err(halves_err)
  );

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
      seg_any_q <= {NSB{1'b0}};
      seg_all_q <= {NSB{1'b0}};
    end else if (adv && f2_coef && !f2_omit_q) begin
      seg_any_q[f2_sb_q] <= f2_seg_any;
      seg_all_q[f2_sb_q] <= f2_seg_all;
    end
  end

  always @(posedge clk) begin
    if (adv && f2_coef && !f2_omit_q) begin
      seg_in_max_q[f2_sb_q] <= f2_seg_in_max;
      seg_map_q[f2_sb_q] <= f2_seg_map;
    end
  end

  // keep the block summaries with check bits
  wire col_wr = adv && f2_coef && !f2_omit_q && f2_seg_end_q;
  wire sum_cor;

  ij2_cstore_sum #(
      .NENTRY (NENTRY),
      .ENTRY_W(ENTRY_W)
  ) u_sum (
      .clk(clk),
      .rst_n(rst_n),
      .adv(adv),
      .wr(col_wr),
      .wr_entry(f2_entry_q),
      .wr_data({f2_blk_all, f2_blk_any, f2_blk_in_max, f2_blk_max}),
      .rd_need(f1_valid_q && (f1_kind_q == IJ2_DC_COEF) && f1_seg_end && !f1_blk_first && !f1_omit),
      .rd_entry(f1_entry),
      .rd_data(f2_sum),
      .rd_unc(f2_sum_unc),
      .rd_cor(sum_cor)
  );

  wire wr_queue_cor;
  wire wr_queue_unc;

  // write and release blocks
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
      .ctx_bad(wr_ctx_bad),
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
      .ev_data(ev_data),
      .vote_cor(wr_vote_cor),
      .queue_cor(wr_queue_cor),
      .queue_unc(wr_queue_unc)
  );

  wire queue_cor = (|fifo_cor) | wr_queue_cor;

  wire vote_cor = quant_vote_err | f1_valid_err | f2_valid_err | halves_err | tile_vote_cor |
      geom_cor | wr_vote_cor;

  assign cor = ({{(IJ2_NCOR - 1) {1'b0}}, seg_rd_cor | sum_cor | queue_cor} << IJ2_COR_DWT) |
      ({{(IJ2_NCOR - 1) {1'b0}}, vote_cor} << IJ2_COR_VOTE);

  // An uncorrectable queue word spoils the tile like a context without majority. It is held
  // until a coefficient is in the stage that names the tile, because only then is the tile known.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_bad_q <= 1'b0;
    end else begin
      queue_bad_q <= (queue_bad_q & ~geom_in_use) | (|fifo_unc) | wr_queue_unc;
    end
  end

endmodule
