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

  // The input queue's head keeps a corrected copy beside its code word, so the quantizer's
  // first stage starts at a flop instead of behind the read multiplexer and the decoder.
  ij2_fifo #(
      .WIDTH(IJ2_DC_W),
      .DEPTH(4),
      .HEAD_REG(1),
      .HEAD_COPY(1)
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

  // locate the block of each coefficient
  wire [ENTRY_W-1:0] f1_entry;
  wire sum_need;
  wire [1:0] f2_kind_q;
  wire [3:0] f2_sb_q;
  wire [1:0] f2_orient_q;
  wire [2:0] f2_res_q;
  wire [5:0] f2_x_q;
  wire [5:0] f2_y_q;
  wire [IJ2_SM_W-1:0] f2_sm_q;
  wire [10:0] f2_k_q;
  wire [6:0] f2_bw_q;
  wire [6:0] f2_bh_q;
  wire f2_seg_end_q;
  wire f2_final_row_q;
  wire [ENTRY_W-1:0] f2_entry_q;
  wire f2_omit_q;
  wire f2_roi_q;
  wire [4:0] f2_mb_q;
  wire blk_vote_err;

  wire [IJ2_SUM_W-1:0] f2_sum;
  wire f2_sum_unc;

  ij2_cstore_blk #(
      .ENTRY_W(ENTRY_W)
  ) u_blk (
      .clk(clk),
      .rst_n(rst_n),
      .adv(adv),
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
      .geom_w(geom_w),
      .geom_h(geom_h),
      .geom_nbx(geom_nbx),
      .geom_base(geom_base),
      .tile_levels(tile_levels),
      .tile_omit(tile_omit),
      .f1_valid_q(f1_valid_q),
      .sum_need(sum_need),
      .f1_entry(f1_entry),
      .f2_valid_q(f2_valid_q),
      .f2_kind_q(f2_kind_q),
      .f2_sb_q(f2_sb_q),
      .f2_orient_q(f2_orient_q),
      .f2_res_q(f2_res_q),
      .f2_x_q(f2_x_q),
      .f2_y_q(f2_y_q),
      .f2_sm_q(f2_sm_q),
      .f2_k_q(f2_k_q),
      .f2_bw_q(f2_bw_q),
      .f2_bh_q(f2_bh_q),
      .f2_seg_end_q(f2_seg_end_q),
      .f2_final_row_q(f2_final_row_q),
      .f2_entry_q(f2_entry_q),
      .f2_omit_q(f2_omit_q),
      .f2_roi_q(f2_roi_q),
      .f2_mb_q(f2_mb_q),
      .vote_err(blk_vote_err)
  );

  // keep segment state
  wire f2_coef = f2_valid_q && (f2_kind_q == IJ2_DC_COEF);
  wire f2_half;
  wire f2_half_busy;
  wire [IJ2_DATA_W-1:0] f2_beat;
  wire f2_beat_full;
  wire [IJ2_MAG_W-1:0] f2_blk_max;
  wire [IJ2_MAG_W-1:0] f2_blk_in_max;
  wire f2_blk_any;
  wire f2_blk_all;
  wire [IJ2_BLK_SIZE-1:0] f2_seg_map;
  wire job_ready;
  wire job_push_seg = f2_coef && !f2_omit_q && f2_seg_end_q;
  wire seg_rd_done;
  wire [3:0] seg_rd_sb;
  wire seg_rd_half;
  wire halves_err;

  assign f2_end = f2_valid_q && (f2_kind_q == IJ2_DC_TILE_END);

  ij2_cstore_seg #(
      .NSB  (NSB),
      .MAG_W(IJ2_MAG_W),
      .MAP_W(IJ2_BLK_SIZE)
  ) u_seg (
      .clk(clk),
      .rst_n(rst_n),
      .take(adv && f2_coef && !f2_omit_q),
      .f2_sb_q(f2_sb_q),
      .f2_x_q(f2_x_q),
      .f2_y_q(f2_y_q),
      .f2_sm_q(f2_sm_q),
      .f2_roi_q(f2_roi_q),
      .f2_seg_end_q(f2_seg_end_q),
      .f2_sum(f2_sum),
      .f2_beat(f2_beat),
      .f2_beat_full(f2_beat_full),
      .f2_blk_max(f2_blk_max),
      .f2_blk_in_max(f2_blk_in_max),
      .f2_blk_any(f2_blk_any),
      .f2_blk_all(f2_blk_all),
      .f2_seg_map(f2_seg_map),
      .push(adv && job_push_seg),
      .rd_done(seg_rd_done),
      .rd_sb(seg_rd_sb),
      .rd_half(seg_rd_half),
      .f2_half(f2_half),
      .f2_half_busy(f2_half_busy),
      .vote_err(halves_err)
  );

  wire job_push_omit = f2_coef && f2_omit_q && f2_seg_end_q && f2_final_row_q;
  wire job_push = job_push_seg || job_push_omit || f2_end;

  assign stall = (f2_coef && !f2_omit_q && f2_half_busy) || (job_push && !job_ready);

  // Write a full beat when the commit stage moves. The stall terms are spelled out instead of
  // taken from adv, so the writer's read request, which yields to this write, does not wait for
  // the stall's fan-out tree.
  wire seg_wr = f2_coef && !f2_omit_q && f2_beat_full && !f2_half_busy &&
      (!f2_seg_end_q || job_ready);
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
      .rd_need(sum_need),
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

  wire vote_cor = quant_vote_err | blk_vote_err | halves_err | tile_vote_cor | geom_cor |
      wr_vote_cor;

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
