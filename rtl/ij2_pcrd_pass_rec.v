// Layer record bursts of the fill pass

`include "ij2_widths.vh"

module ij2_pcrd_pass_rec #(
    parameter REC_W = 59
) (
    input wire clk,
    input wire rst_n,
    input wire [`IJ2_ADDR_W-1:0] rec_base,
    input wire [2:0] last_budget,
    input wire [3:0] layers,

    // blocks in issue order: direct blocks have no segments in the fill
    input wire blk_valid,
    output wire blk_ready,
    input wire blk_direct,
    input wire [`IJ2_DESC_BLK_W-1:0] blk_k,
    input wire [REC_W-1:0] blk_total,

    // every layer's record of each block with segments, in the same order
    input wire fill_valid,
    input wire [`IJ2_MAX_LAYERS*REC_W-1:0] fill_records,
    output wire idle,

    // memory writes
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

    // failed burst and its block
    output wire fail_valid,
    output wire [`IJ2_DESC_BLK_W-1:0] fail_k,
    output wire vote_err,
    output wire queue_cor
);

  `include "ij2_defs.vh"

  localparam K_W = IJ2_DESC_BLK_W;
  localparam LAYERS = IJ2_MAX_LAYERS;
  localparam BQ_W = 1 + K_W + REC_W;
  localparam DEPTH = 8;

  wire bq_out_valid;
  wire [BQ_W-1:0] bq_out_data;
  wire bq_direct;
  wire [K_W-1:0] bq_k;
  wire [REC_W-1:0] bq_total;
  wire fq_in_ready;
  wire fq_out_valid;
  wire [LAYERS*REC_W-1:0] fq_out_data;
  wire [$clog2(DEPTH):0] bq_count;
  wire [$clog2(DEPTH):0] fq_count;
  wire head_ok;
  wire block_done;
  wire [IJ2_ADDR_W-1:0] beat_addr;
  wire [8:0] to_page;
  wire [3:0] burst_beats;
  wire aw_fire;
  wire w_fire;
  reg [REC_W-1:0] beat_rec;

  // burst control
  wire [3:0] wr_beat_q;
  wire [3:0] wr_end_q;
  wire wr_aw_done_q;
  wire [5:0] wr_out_q;
  reg [3:0] wr_beat_d;
  reg [3:0] wr_end_d;
  reg wr_aw_done_d;
  reg [5:0] wr_out_d;

  // queue error pulses
  wire [2:0] fifo_cor;
  wire [$clog2(16):0] tag_count;

  // Every block in flight holds a place here from its issue to its burst, so the records of
  // the fill always find room and the stream never waits.
  ij2_fifo_vote #(
      .WIDTH(BQ_W),
      .DEPTH(DEPTH)
  ) u_record_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(blk_valid),
      .in_ready(blk_ready),
      .in_data({blk_direct, blk_k, blk_total}),
      .out_valid(bq_out_valid),
      .out_ready(block_done),
      .out_data(bq_out_data),
      .count(bq_count),
      .err_cor(fifo_cor[0])
  );

  assign {bq_direct, bq_k, bq_total} = bq_out_data;

  ij2_fifo_vote #(
      .WIDTH(LAYERS * REC_W),
      .DEPTH(DEPTH)
  ) u_fill_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fill_valid),
      .in_ready(fq_in_ready),
      .in_data(fill_records),
      .out_valid(fq_out_valid),
      .out_ready(block_done && !bq_direct),
      .out_data(fq_out_data),
      .count(fq_count),
      .err_cor(fifo_cor[1])
  );

  // one burst per block from offset 1552, split at a 4 KB page
  assign head_ok = bq_out_valid && (bq_direct || fq_out_valid);
  assign beat_addr = rec_base + {10'd0, bq_k, 11'd0} + IJ2_REC_LAYER_OFF + {24'd0, wr_beat_q, 4'd0};
  assign to_page = 9'd256 - {1'b0, beat_addr[11:4]};
  assign burst_beats = (to_page < {5'd0, 4'd8 - wr_beat_q}) ? to_page[3:0] : 4'd8 - wr_beat_q;
  assign mem_aw_valid = head_ok && !wr_aw_done_q && (wr_out_q < 6'd16);
  assign mem_aw_addr = beat_addr;
  assign mem_aw_len = burst_beats - 4'd1;
  assign mem_w_valid = head_ok && wr_aw_done_q;
  assign mem_w_last = (wr_beat_q + 4'd1 == wr_end_q);
  assign aw_fire = mem_aw_valid && mem_aw_ready;
  assign w_fire = mem_w_valid && mem_w_ready;
  assign block_done = w_fire && (wr_beat_q == 4'd7);
  assign idle = (wr_out_q == 6'd0) && !bq_out_valid;

  // Budgeted layers come from the fill, later layers take every pass, and beats past the
  // layer count are zero.
  always @(*) begin
    beat_rec = {REC_W{1'b0}};
    if (wr_beat_q[2:0] <= last_budget) begin
      if (!bq_direct) begin
        beat_rec = fq_out_data[wr_beat_q[2:0]*REC_W+:REC_W];
      end
    end else if (wr_beat_q < layers) begin
      beat_rec = bq_total;
    end
  end

  assign mem_w_data = {32'd0, beat_rec[58:27], 12'd0, beat_rec[26:7], 25'd0, beat_rec[6:0]};

  // vote the burst control
  ij2_vote_bit #(
      .WIDTH(15)
  ) u_write_vote (
      .clk(clk),
      .rst_n(rst_n),
      .d({wr_beat_d, wr_end_d, wr_aw_done_d, wr_out_d}),
      .q({wr_beat_q, wr_end_q, wr_aw_done_q, wr_out_q}),
      .err(vote_err)
  );

  // step the burst control
  always @(*) begin
    wr_beat_d = wr_beat_q;
    wr_end_d = wr_end_q;
    wr_aw_done_d = wr_aw_done_q;
    wr_out_d = wr_out_q;
    if (aw_fire) begin
      wr_aw_done_d = 1'b1;
      wr_end_d = wr_beat_q + burst_beats;
    end
    if (w_fire) begin
      wr_beat_d = block_done ? 4'd0 : wr_beat_q + 4'd1;
      if (mem_w_last) begin
        wr_aw_done_d = 1'b0;
      end
    end
    if (aw_fire && !mem_b_valid) begin
      wr_out_d = wr_out_q + 6'd1;
    end else if (mem_b_valid && !aw_fire) begin
      wr_out_d = wr_out_q - 6'd1;
    end
  end

  // keep the block of every burst until its response
  ij2_fifo_vote #(
      .WIDTH(K_W),
      .DEPTH(16)
  ) u_tag_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_fire),
      .in_ready(),
      .in_data(bq_k),
      .out_valid(),
      .out_ready(mem_b_valid),
      .out_data(fail_k),
      .count(tag_count),
      .err_cor(fifo_cor[2])
  );

  assign fail_valid = mem_b_valid && mem_b_err;

  // Fields and status this module leaves unused, gathered for the linter.
  wire unused_status = &{1'b0, fq_in_ready, bq_count, fq_count, tag_count};

  // queue errors to the unit
  assign queue_cor = |fifo_cor;

endmodule
