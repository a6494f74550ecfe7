// MQ coder of one engine

module ij2_mq (
    input wire clk,
    input wire rst_n,

    // job control
    input wire        init,
    input wire        empty,
    input wire        abort,
    input wire [ 5:0] style,
    input wire [31:0] cw_base,
    input wire [ 4:0] cw_log2,
    input wire [31:0] rec_base,

    // decisions and pass ends from the context modeler
    input  wire        dec_valid,
    output wire        dec_ready,
    input  wire        dec_pass_end,
    input  wire        dec_last,
    input  wire [ 4:0] dec_cx,
    input  wire        dec_bit,
    input  wire [31:0] dec_dist,

    // external memory writes
    output wire         mem_aw_valid,
    input  wire         mem_aw_ready,
    output wire [ 31:0] mem_aw_addr,
    output wire [  3:0] mem_aw_len,
    output wire         mem_w_valid,
    input  wire         mem_w_ready,
    output wire [127:0] mem_w_data,
    output wire [ 15:0] mem_w_strb,
    output wire         mem_w_last,
    input  wire         mem_b_valid,
    input  wire         mem_b_err,

    // outcome
    output wire        done,
    output wire        wr_err,
    output wire [ 6:0] npasses,
    output wire [19:0] cw_len,
    output wire [31:0] cw_crc,
    output wire        ctx_err,
    output wire        vote_cor,
    output wire        rec_cor,
    output wire        rec_unc,
    output wire        idle,
    output wire queue_cor,
    output wire queue_unc
);

  `include "ij2_defs.vh"

  localparam NCTX = 19;
  localparam CTX_RUN = 17;
  localparam CTX_UNI = 18;
  localparam ROW_W = 43;
  localparam ITEM_W = 50;

  // name the row fields
  localparam ROW_INDEX_LSB = 37;
  localparam ROW_QE_LSB = 21;
  localparam ROW_QN_LSB = 5;
  localparam ROW_SHIFT_LSB = 1;

  reg                  m0_valid_q;
  reg                  m0_pass_q;
  reg                  m0_last_q;
  reg     [       4:0] m0_cx_q;
  reg                  m0_bit_q;
  reg     [      31:0] m0_dist_q;

  reg                  m1_valid_q;
  reg                  m1_pass_q;
  reg                  m1_last_q;
  reg     [       4:0] m1_cx_q;
  reg                  m1_bit_q;
  reg                  m1_mps_q;
  reg     [ ROW_W-1:0] m1_row_q;
  reg     [      31:0] m1_dist_q;

  reg     [       5:0] ctx_index_q    [0:NCTX-1];
  reg                  ctx_mps_q      [0:NCTX-1];
  reg                  ctx_par_q      [0:NCTX-1];
  reg                  ctx_err_q;

  wire    [      15:0] a_q;
  reg     [      15:0] a_d;
  wire                 a_err;

  wire                 fifo_in_ready;
  wire                 item_ready;
  wire    [       4:0] fifo_count;
  reg     [ITEM_W-1:0] fifo_in_data;

  wire                 m1_free;
  wire                 m1_fire;
  wire                 m0_fire;

  reg     [       5:0] rd_index;
  reg                  rd_mps;
  reg                  rd_par;
  wire                 rd_par_bad;
  wire    [     128:0] rd_rows;
  wire    [     128:0] cur_rows;

  reg     [ ROW_W-1:0] m1_row_d;
  reg                  m1_mps_d;

  wire    [       5:0] cur_index;
  wire    [      15:0] cur_qe;
  wire    [      15:0] cur_qn;
  wire    [       3:0] cur_shift;
  wire                 cur_switch;
  wire    [      16:0] a_sub;
  wire                 a_lt_qe;
  wire    [       1:0] a_lz;
  wire    [      15:0] a_sub_norm;
  wire                 hit;
  reg     [      15:0] a_next;
  reg     [      15:0] c_add;
  reg     [       3:0] c_shift;
  reg     [ ROW_W-1:0] row_next;
  reg                  mps_next;
  reg                  table_par_bad;

  wire                 style_reset;
  wire                 style_termall;

  integer              ctx;

  assign style_reset   = style[IJ2_CBS_RESET];
  assign style_termall = style[IJ2_CBS_TERMALL];

  // hand items down the pipeline
  assign m1_free       = ~m1_valid_q | fifo_in_ready;
  assign m1_fire       = m1_valid_q & fifo_in_ready;
  assign m0_fire       = m0_valid_q & m1_free;
  assign dec_ready     = abort | ~m0_valid_q | m1_free;

  // register the input
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m0_valid_q <= 1'b0;
    end else if (init || abort) begin
      m0_valid_q <= 1'b0;
    end else if (dec_valid && dec_ready) begin
      m0_valid_q <= 1'b1;
    end else if (m0_fire) begin
      m0_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (dec_valid && dec_ready) begin
      m0_pass_q <= dec_pass_end;
      m0_last_q <= dec_last;
      m0_cx_q   <= dec_cx;
      m0_bit_q  <= dec_bit;
      m0_dist_q <= dec_dist;
    end
  end

  // read the context and decode its state
  always @(*) begin
    rd_index = 6'd0;
    rd_mps   = 1'b0;
    rd_par   = 1'b0;
    for (ctx = 0; ctx < NCTX; ctx = ctx + 1) begin
      if (m0_cx_q == ctx[4:0]) begin
        rd_index = ctx_index_q[ctx];
        rd_mps   = ctx_mps_q[ctx];
        rd_par   = ctx_par_q[ctx];
      end
    end
  end

  assign rd_par_bad = ^{rd_index, rd_mps, rd_par};

  ij2_mq_rom u_rom_read (
      .state(rd_index),
      .rows (rd_rows)
  );

  // Forward the update of the decision now in the interval stage when the
  // next decision uses the same context, or the reset state after a pass end.
  always @(*) begin
    m1_row_d = rd_rows[128-:ROW_W];
    m1_mps_d = rd_mps;
    if (m1_valid_q && !m1_pass_q && m1_cx_q == m0_cx_q) begin
      m1_row_d = row_next;
      m1_mps_d = mps_next;
    end else if (m1_valid_q && m1_pass_q && style_reset) begin
      m1_row_d = initial_row(m0_cx_q);
      m1_mps_d = 1'b0;
    end
  end

  // give the initial context states
  function [ROW_W-1:0] initial_row;
    input [4:0] cx;
    begin
      case (cx)
        5'd0: initial_row = {6'd4, 16'h0521, 16'hA420, 4'd5, 1'b0};
        CTX_RUN: initial_row = {6'd3, 16'h0AC1, 16'hAC10, 4'd4, 1'b0};
        CTX_UNI: initial_row = {6'd46, 16'h5601, 16'hAC02, 4'd1, 1'b0};
        default: initial_row = {6'd0, 16'h5601, 16'hAC02, 4'd1, 1'b1};
      endcase
    end
  endfunction

  function [5:0] initial_index;
    input integer cx;
    begin
      if (cx == 0) begin
        initial_index = 6'd4;
      end else if (cx == CTX_RUN) begin
        initial_index = 6'd3;
      end else if (cx == CTX_UNI) begin
        initial_index = 6'd46;
      end else begin
        initial_index = 6'd0;
      end
    end
  endfunction

  // register the interval stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m1_valid_q <= 1'b0;
    end else if (init || abort) begin
      m1_valid_q <= 1'b0;
    end else if (m0_fire) begin
      m1_valid_q <= 1'b1;
    end else if (m1_fire) begin
      m1_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (m0_fire) begin
      m1_pass_q <= m0_pass_q;
      m1_last_q <= m0_last_q;
      m1_cx_q   <= m0_cx_q;
      m1_bit_q  <= m0_bit_q;
      m1_dist_q <= m0_dist_q;
      m1_row_q  <= m1_row_d;
      m1_mps_q  <= m1_mps_d;
    end
  end

  // update the interval
  assign cur_index = m1_row_q[ROW_INDEX_LSB+:6];
  assign cur_qe = m1_row_q[ROW_QE_LSB+:16];
  assign cur_qn = m1_row_q[ROW_QN_LSB+:16];
  assign cur_shift = m1_row_q[ROW_SHIFT_LSB+:4];
  assign cur_switch = m1_row_q[0];

  ij2_mq_rom u_rom_next (
      .state(cur_index),
      .rows (cur_rows)
  );

  // A - Qe < Qe is decided by comparing A with 2 Qe, in parallel with the subtract
  assign a_sub = {1'b0, a_q} - {1'b0, cur_qe};
  assign a_lt_qe = {1'b0, a_q} < {cur_qe, 1'b0};
  assign a_lz = a_sub[15] ? 2'd0 : (a_sub[14] ? 2'd1 : 2'd2);
  assign a_sub_norm = a_sub[15:0] << a_lz;
  assign hit = (m1_bit_q == m1_mps_q);

  always @(*) begin
    a_next   = a_sub[15:0];
    c_add    = cur_qe;
    c_shift  = 4'd0;
    row_next = m1_row_q;
    mps_next = m1_mps_q;
    if (hit) begin
      if (!a_sub[15]) begin
        row_next = cur_rows[85-:ROW_W];
        if (a_lt_qe) begin
          a_next  = cur_qn;
          c_add   = 16'd0;
          c_shift = cur_shift;
        end else begin
          a_next  = a_sub_norm;
          c_shift = {2'b00, a_lz};
        end
      end
    end else begin
      row_next = cur_rows[42-:ROW_W];
      mps_next = m1_mps_q ^ cur_switch;
      if (a_lt_qe) begin
        a_next  = a_sub_norm;
        c_shift = {2'b00, a_lz};
      end else begin
        a_next  = cur_qn;
        c_add   = 16'd0;
        c_shift = cur_shift;
      end
    end
  end

  // vote the interval register
  always @(*) begin
    a_d = a_q;
    if (init) begin
      a_d = 16'h8000;
    end else if (m1_fire && !m1_pass_q) begin
      a_d = a_next;
    end else if (m1_fire && m1_pass_q && style_termall) begin
      a_d = 16'h8000;
    end
  end

  ij2_vote_bit #(
      .WIDTH(16),
      .RESET_VALUE(16'h8000)
  ) u_a_vote (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (a_d),
      .q    (a_q),
      .err  (a_err)
  );

  // update the context table
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (ctx = 0; ctx < NCTX; ctx = ctx + 1) begin
        ctx_index_q[ctx] <= initial_index(ctx);
        ctx_mps_q[ctx]   <= 1'b0;
        ctx_par_q[ctx]   <= ^initial_index(ctx);
      end
    end else if (init || (m1_fire && m1_pass_q && style_reset)) begin
      for (ctx = 0; ctx < NCTX; ctx = ctx + 1) begin
        ctx_index_q[ctx] <= initial_index(ctx);
        ctx_mps_q[ctx]   <= 1'b0;
        ctx_par_q[ctx]   <= ^initial_index(ctx);
      end
    end else if (m1_fire && !m1_pass_q) begin
      ctx_index_q[m1_cx_q] <= row_next[ROW_INDEX_LSB+:6];
      ctx_mps_q[m1_cx_q]   <= mps_next;
      ctx_par_q[m1_cx_q]   <= ^{row_next[ROW_INDEX_LSB+:6], mps_next};
    end
  end

  // check the parity of every entry at block end
  always @(*) begin
    table_par_bad = 1'b0;
    for (ctx = 0; ctx < NCTX; ctx = ctx + 1) begin
      table_par_bad = table_par_bad | (^{ctx_index_q[ctx], ctx_mps_q[ctx], ctx_par_q[ctx]});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_err_q <= 1'b0;
    end else begin
      ctx_err_q <= ~abort & ((m0_fire & ~m0_pass_q & rd_par_bad &
                              ~(m1_valid_q & ~m1_pass_q & (m1_cx_q == m0_cx_q))) |
                             (m1_fire & m1_pass_q & m1_last_q & table_par_bad));
    end
  end

  assign ctx_err = ctx_err_q;

  // queue items for the code register stage
  always @(*) begin
    if (m1_pass_q) begin
      fifo_in_data = {1'b1, m1_last_q, a_q, m1_dist_q};
    end else begin
      fifo_in_data = {1'b0, 1'b0, 28'd0, c_add, c_shift};
    end
  end

  // queue error pulses
  wire [0:0] fifo_cor;
  wire [0:0] fifo_unc;
  wire              item_valid;
  wire [ITEM_W-1:0] item_data;

  // The queue keeps its head as a code word with a corrected copy beside it, and the code register
  // stage reads the copy. An abort drains the queue one word per cycle.
  ij2_fifo #(
      .WIDTH(ITEM_W),
      .DEPTH(16),
      .HEAD_REG(1),
      .HEAD_COPY(1)
  ) u_item_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m1_valid_q & ~abort),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in_data),
      .out_valid(item_valid),
      .out_ready(item_ready | abort),
      .out_data (item_data),
      .count    (fifo_count),
      .err_cor(fifo_cor[0]),
      .err_unc(fifo_unc[0])
  );

  // run the code register, byte-out and flush
  wire        bout_valid;
  wire        bout_ready;
  wire [ 7:0] bout_byte;
  wire        pass_valid;
  wire [19:0] pass_bytes;
  wire [31:0] pass_dist;
  wire        final_valid;
  wire [19:0] final_len;
  wire [31:0] final_dist;
  wire        bout_vote_cor;
  wire        bout_idle;

  ij2_mq_bout u_bout (
      .clk        (clk),
      .rst_n      (rst_n),
      .init       (init),
      .abort      (abort),
      .termall    (style_termall),
      .pterm      (style[IJ2_CBS_PTERM]),
      .item_valid (item_valid),
      .item_ready (item_ready),
      .item_data  (item_data),
      .byte_valid (bout_valid),
      .byte_ready (bout_ready),
      .byte_data  (bout_byte),
      .pass_valid (pass_valid),
      .pass_bytes (pass_bytes),
      .pass_dist  (pass_dist),
      .final_valid(final_valid),
      .final_len  (final_len),
      .final_dist (final_dist),
      .vote_cor   (bout_vote_cor),
      .idle       (bout_idle)
  );

  // take CRCs, pass records and pack beats
  wire         beat_valid;
  wire         beat_ready;
  wire [127:0] beat_data;
  wire [ 15:0] beat_strb;
  wire         cw_closed;
  wire [ 15:0] cw_beats;
  wire         rec_closed;
  wire [  7:0] rec_beats;
  wire         rec_idle;
  wire         rec_vote_err;

  ij2_mq_rec u_rec (
      .clk        (clk),
      .rst_n      (rst_n),
      .init       (init),
      .empty      (empty),
      .abort      (abort),
      .termall    (style_termall),
      .byte_valid (bout_valid),
      .byte_ready (bout_ready),
      .byte_data  (bout_byte),
      .pass_valid (pass_valid),
      .pass_bytes (pass_bytes),
      .pass_dist  (pass_dist),
      .final_valid(final_valid),
      .final_len  (final_len),
      .final_dist (final_dist),
      .beat_valid (beat_valid),
      .beat_ready (beat_ready),
      .beat_data  (beat_data),
      .beat_strb  (beat_strb),
      .cw_closed  (cw_closed),
      .cw_beats   (cw_beats),
      .rec_closed (rec_closed),
      .rec_beats  (rec_beats),
      .npasses    (npasses),
      .cw_len     (cw_len),
      .cw_crc     (cw_crc),
      .idle       (rec_idle),
      .rec_cor    (rec_cor),
      .rec_unc    (rec_unc),
      .vote_err   (rec_vote_err)
  );

  // write the codeword and the record
  wire wr_idle;
  wire wr_vote_err;

  wire wr_queue_cor;
  wire wr_queue_unc;

  ij2_mq_wr u_wr (
      .clk         (clk),
      .rst_n       (rst_n),
      .init        (init),
      .abort       (abort),
      .cw_base     (cw_base),
      .cw_log2     (cw_log2),
      .rec_base    (rec_base),
      .beat_valid  (beat_valid),
      .beat_ready  (beat_ready),
      .beat_data   (beat_data),
      .beat_strb   (beat_strb),
      .cw_closed   (cw_closed),
      .cw_beats    (cw_beats),
      .rec_closed  (rec_closed),
      .rec_beats   (rec_beats),
      .mem_aw_valid(mem_aw_valid),
      .mem_aw_ready(mem_aw_ready),
      .mem_aw_addr (mem_aw_addr),
      .mem_aw_len  (mem_aw_len),
      .mem_w_valid (mem_w_valid),
      .mem_w_ready (mem_w_ready),
      .mem_w_data  (mem_w_data),
      .mem_w_strb  (mem_w_strb),
      .mem_w_last  (mem_w_last),
      .mem_b_valid (mem_b_valid),
      .mem_b_err   (mem_b_err),
      .done        (done),
      .wr_err      (wr_err),
      .idle        (wr_idle),
      .vote_err    (wr_vote_err),
      .queue_cor(wr_queue_cor),
      .queue_unc(wr_queue_unc)
  );

  assign vote_cor = a_err | bout_vote_cor | wr_vote_err | rec_vote_err;
  assign idle = ~m0_valid_q & ~m1_valid_q & ~item_valid & bout_idle & rec_idle &
      wr_idle;

  // Table fields and status this unit leaves unused, gathered for the linter.
  wire unused_inputs = &{1'b0, fifo_count, rd_rows[85:0], cur_rows[128:86], a_sub[16]};

  // queue errors to the unit
  assign queue_cor = |fifo_cor | wr_queue_cor;
  assign queue_unc = |fifo_unc | wr_queue_unc;

endmodule
