// Discrete wavelet transform unit

`include "ij2_widths.vh"

module ij2_dwt (
    input wire clk,
    input wire rst_n,

    // settings
    input wire [`IJ2_NBANK*`IJ2_CFG_W-1:0] cfg_frame,
    input wire [`IJ2_GLB_W-1:0] cfg_glb,

    // staged rows from ij2_pix
    input wire pix_row_valid,
    output wire pix_row_ready,
    input wire [`IJ2_ROWMSG_W-1:0] pix_row_data,
    output wire dwt_strel_valid,
    output wire [`IJ2_STREL_W-1:0] dwt_strel_data,

    // slot ring
    input wire cs_slot_free,

    // coefficients to ij2_cstore
    output wire dwt_cs_valid,
    input wire dwt_cs_ready,
    output wire [`IJ2_DC_W-1:0] dwt_cs_data,

    // staging reads
    output wire mem_ar_valid,
    input wire mem_ar_ready,
    output wire [`IJ2_ADDR_W-1:0] mem_ar_addr,
    output wire [`IJ2_LEN_W-1:0] mem_ar_len,
    input wire mem_r_valid,
    input wire [`IJ2_DATA_W-1:0] mem_r_data,
    input wire mem_r_last,
    input wire mem_r_err,

    // events and corrected errors
    output wire ev_valid,
    input wire ev_ready,
    output wire [`IJ2_EV_W-1:0] ev_data,
    output wire [`IJ2_NCOR-1:0] cor
);

  `include "ij2_defs.vh"

  localparam OUT_DEPTH = 64;
  localparam CREDIT_MARGIN = 6;

  // read the staged tiles
  wire                    tile_valid;
  wire                    tile_ready;
  wire                    tile_bank;
  wire [             1:0] tile_band;
  wire [  IJ2_TILE_W-1:0] tile_field;
  wire [            11:0] tile_w;
  wire [            11:0] tile_h;
  wire                    pair_valid;
  wire                    pair_ready;
  wire [2*IJ2_COEF_W-1:0] pair_data;
  wire                    stage_ev_valid;
  wire                    stage_ev_ready;
  wire [    IJ2_EV_W-1:0] stage_ev_data;

  wire                    stage_vote_err;
  wire                    sched_vote_err;
  wire                    vert_vote_err;
  wire                    horz_vote_err;

  wire stage_queue_cor;
  wire stage_queue_unc;

  ij2_dwt_stage u_stage (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_frame(cfg_frame),
      .cfg_glb(cfg_glb),
      .pix_row_valid(pix_row_valid),
      .pix_row_ready(pix_row_ready),
      .pix_row_data(pix_row_data),
      .dwt_strel_valid(dwt_strel_valid),
      .dwt_strel_data(dwt_strel_data),
      .mem_ar_valid(mem_ar_valid),
      .mem_ar_ready(mem_ar_ready),
      .mem_ar_addr(mem_ar_addr),
      .mem_ar_len(mem_ar_len),
      .mem_r_valid(mem_r_valid),
      .mem_r_data(mem_r_data),
      .mem_r_last(mem_r_last),
      .mem_r_err(mem_r_err),
      .tile_valid(tile_valid),
      .tile_ready(tile_ready),
      .tile_bank(tile_bank),
      .tile_band(tile_band),
      .tile_field(tile_field),
      .tile_w(tile_w),
      .tile_h(tile_h),
      .pair_valid(pair_valid),
      .pair_ready(pair_ready),
      .pair_data(pair_data),
      .ev_valid(stage_ev_valid),
      .ev_ready(stage_ev_ready),
      .ev_data(stage_ev_data),
      .vote_err(stage_vote_err),
      .queue_cor(stage_queue_cor),
      .queue_unc(stage_queue_unc)
  );

  // schedule passes
  wire                  credit_ok_q;
  wire [           4:0] row_done;
  wire                  unc_seen;
  wire                  slot_valid;
  wire [           2:0] slot_level;
  wire [          11:0] slot_pass;
  wire [          11:0] slot_col;
  wire [          11:0] slot_w;
  wire [          11:0] slot_h;
  wire                  slot_deepest;
  wire [IJ2_COEF_W-1:0] slot_x;
  wire                  mark_valid;
  wire [  IJ2_DC_W-1:0] mark_data;
  wire                  cur_bank;
  wire [           1:0] cur_band;
  wire [          11:0] cur_tile_idx;
  wire [           2:0] cur_levels;
  wire                  cur_wave97;

  ij2_dwt_sched u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_frame(cfg_frame),
      .cfg_glb(cfg_glb),
      .tile_valid(tile_valid),
      .tile_ready(tile_ready),
      .tile_bank(tile_bank),
      .tile_band(tile_band),
      .tile_field(tile_field),
      .tile_w(tile_w),
      .tile_h(tile_h),
      .cs_slot_free(cs_slot_free),
      .pair_valid(pair_valid),
      .pair_ready(pair_ready),
      .pair_data(pair_data),
      .credit_ok(credit_ok_q),
      .row_done(row_done),
      .unc_seen(unc_seen),
      .slot_valid(slot_valid),
      .slot_level(slot_level),
      .slot_pass(slot_pass),
      .slot_col(slot_col),
      .slot_w(slot_w),
      .slot_h(slot_h),
      .slot_deepest(slot_deepest),
      .slot_x(slot_x),
      .mark_valid(mark_valid),
      .mark_data(mark_data),
      .cur_bank(cur_bank),
      .cur_band(cur_band),
      .cur_tile_idx(cur_tile_idx),
      .cur_levels(cur_levels),
      .cur_wave97(cur_wave97),
      .vote_err(sched_vote_err)
  );

  // hold low-low rows
  wire rb_rd_en = slot_valid && (slot_level != 3'd1) && (slot_pass < slot_h) && (slot_col < slot_w);
  wire [IJ2_COEF_W-1:0] rb_rd_data;
  wire rb_cor;
  wire rb_unc;
  wire rb_wr_en;
  wire [2:0] rb_wr_level;
  wire [9:0] rb_wr_addr;
  wire [IJ2_COEF_W-1:0] rb_wr_data;

  ij2_dwt_rowbuf u_rowbuf (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(rb_rd_en),
      .rd_level(slot_level),
      .rd_addr(slot_col[9:0]),
      .rd_data(rb_rd_data),
      .rd_cor(rb_cor),
      .rd_unc(rb_unc),
      .wr_en(rb_wr_en),
      .wr_level(rb_wr_level),
      .wr_addr(rb_wr_addr),
      .wr_data(rb_wr_data)
  );

  // lift columns, then rows
  wire                  v_valid;
  wire [           2:0] v_level;
  wire [          11:0] v_pass;
  wire [          11:0] v_col;
  wire [          11:0] v_w;
  wire                  v_deepest;
  wire [IJ2_COEF_W-1:0] v_value;
  wire                  lb_cor;
  wire                  lb_unc;
  wire [           2:0] err_level;
  wire [          11:0] err_pass;

  ij2_dwt_vert u_vert (
      .clk(clk),
      .rst_n(rst_n),
      .wave97(cur_wave97),
      .slot_valid(slot_valid),
      .slot_level(slot_level),
      .slot_pass(slot_pass),
      .slot_col(slot_col),
      .slot_w(slot_w),
      .slot_h(slot_h),
      .slot_deepest(slot_deepest),
      .slot_x(slot_x),
      .rb_data(rb_rd_data),
      .v_valid(v_valid),
      .v_level(v_level),
      .v_pass(v_pass),
      .v_col(v_col),
      .v_w(v_w),
      .v_deepest(v_deepest),
      .v_value(v_value),
      .lb_cor(lb_cor),
      .lb_unc(lb_unc),
      .lb_err_level(err_level),
      .lb_err_pass(err_pass),
      .vote_err(vert_vote_err)
  );

  wire                        slot_exit;
  wire                        coef_valid;
  wire [IJ2_DC_PAYLOAD_W-1:0] coef_payload;

  ij2_dwt_horz u_horz (
      .clk(clk),
      .rst_n(rst_n),
      .wave97(cur_wave97),
      .v_valid(v_valid),
      .v_level(v_level),
      .v_pass(v_pass),
      .v_col(v_col),
      .v_w(v_w),
      .v_deepest(v_deepest),
      .v_value(v_value),
      .slot_exit(slot_exit),
      .coef_valid(coef_valid),
      .coef_payload(coef_payload),
      .rb_wr_en(rb_wr_en),
      .rb_wr_level(rb_wr_level),
      .rb_wr_addr(rb_wr_addr),
      .rb_wr_data(rb_wr_data),
      .row_done(row_done),
      .vote_err(horz_vote_err)
  );

  // queue the output items
  // Every slot in flight holds a place in the queue, so results are never refused.
  wire [$clog2(OUT_DEPTH):0] out_count;
  wire                       out_in_ready;
  wire [                6:0] inflight_q;
  wire                       credit_vote_err;

  // queue error pulses
  wire [0:0] fifo_cor;
  wire [0:0] fifo_unc;

  // The head is kept as a code word in a register, so the port to the coefficient store starts
  // at the head's decoder rather than behind the voted pointers and the read multiplexer.
  ij2_fifo #(
      .WIDTH(IJ2_DC_W),
      .DEPTH(OUT_DEPTH),
      .HEAD_REG(1)
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(coef_valid || mark_valid),
      .in_ready(out_in_ready),
      .in_data(coef_valid ? {IJ2_DC_COEF, coef_payload} : mark_data),
      .out_valid(dwt_cs_valid),
      .out_ready(dwt_cs_ready),
      .out_data(dwt_cs_data),
      .count(out_count),
      .err_cor(fifo_cor[0]),
      .err_unc(fifo_unc[0])
  );

  // the credit keeps room, and the bound checker asserts it
  wire unused_out_in_ready = out_in_ready;

  // Vote the count of slots in flight and the credit, because a flip there lets the queue
  // overflow or stops the issue for good.
  ij2_vote_bit #(
      .WIDTH(8)
  ) u_credit (
      .clk(clk),
      .rst_n(rst_n),
      .d({inflight_q + {6'd0, slot_valid} - {6'd0, slot_exit},
          ({1'b0, out_count} + {1'b0, inflight_q} + CREDIT_MARGIN <= OUT_DEPTH)}),
      .q({inflight_q, credit_ok_q}),
      .err(credit_vote_err)
  );

  // log uncorrectable words
  wire queue_unc = (|fifo_unc) | stage_queue_unc;

  assign unc_seen = lb_unc || rb_unc || queue_unc;

  reg                 unc_ev_valid_q;
  reg  [IJ2_EV_W-1:0] unc_ev_data_q;
  reg  [         6:0] unc_merged_q;
  wire                unc_ev_ready;
  wire [         2:0] unc_res = cur_levels + 3'd1 - err_level;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unc_ev_valid_q <= 1'b0;
      unc_ev_data_q  <= {IJ2_EV_W{1'b0}};
      unc_merged_q   <= 7'd0;
    end else begin
      if (unc_ev_valid_q && unc_ev_ready) begin
        unc_ev_valid_q <= 1'b0;
      end
      if (unc_seen) begin
        if (!unc_ev_valid_q || unc_ev_ready) begin
          unc_ev_valid_q <= 1'b1;
          unc_ev_data_q <= {
            IJ2_EVC_DWT_UNC,
            cur_band,
            cur_tile_idx,
            unc_res,
            2'd0,
            11'd0,
            IJ2_EV_ENG_NONE,
            cur_bank,
            unc_merged_q,
            1'b0,
            err_level,
            err_pass
          };
          unc_merged_q <= 7'd0;
        end else if (unc_merged_q != 7'h7F) begin
          unc_merged_q <= unc_merged_q + 7'd1;
        end
      end
    end
  end

  // share the event port
  reg  ev_lock_q;
  reg  ev_sel_q;
  wire pick_unc = ev_lock_q ? ev_sel_q : !stage_ev_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_lock_q <= 1'b0;
      ev_sel_q  <= 1'b0;
    end else begin
      ev_lock_q <= ev_valid && !ev_ready;
      ev_sel_q  <= pick_unc;
    end
  end

  assign ev_valid = pick_unc ? unc_ev_valid_q : stage_ev_valid;
  assign ev_data = pick_unc ? unc_ev_data_q : stage_ev_data;
  assign stage_ev_ready = !pick_unc && ev_ready;
  assign unc_ev_ready = pick_unc && ev_ready;

  // pulse once per correction
  reg  [1:0] cor_pending_q;
  reg        cor_q;
  wire       queue_cor = (|fifo_cor) | stage_queue_cor;
  wire [2:0] cor_total = {1'b0, cor_pending_q} + {2'b00, lb_cor} + {2'b00, rb_cor} +
      {2'b00, queue_cor};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cor_pending_q <= 2'd0;
      cor_q <= 1'b0;
    end else begin
      cor_q <= (cor_total != 3'd0);
      if (cor_total == 3'd0) begin
        cor_pending_q <= 2'd0;
      end else if (cor_total > 3'd3) begin
        cor_pending_q <= 2'd3;
      end else begin
        cor_pending_q <= cor_total[1:0] - 2'd1;
      end
    end
  end

  assign cor = ({{(IJ2_NCOR - 1) {1'b0}}, cor_q} << IJ2_COR_DWT) |
      ({{(IJ2_NCOR - 1) {1'b0}}, stage_vote_err | sched_vote_err |
      vert_vote_err | horz_vote_err | credit_vote_err} << IJ2_COR_VOTE);

endmodule
