// Hull area write bursts

`include "ij2_widths.vh"

module ij2_pcrd_hull_wr (
    input wire clk,
    input wire rst_n,

    // block
    input wire start,
    input wire [`IJ2_ADDR_W-1:0] start_addr,
    input wire [`IJ2_PCRD_HTAG_W-1:0] block_tag,
    input wire fix,
    input wire flush,
    output wire idle,
    output wire responses_idle,
    output wire older_idle,

    // hull area beats
    input wire beat_valid,
    output wire beat_ready,
    input wire [`IJ2_DATA_W-1:0] beat_data,

    // failed burst and its block
    output wire fail_valid,
    output wire [`IJ2_PCRD_HTAG_W-1:0] fail_tag,
    output wire fail_fix,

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

    output wire vote_err,
    output wire queue_cor,
    output wire queue_unc
);

  `include "ij2_defs.vh"

  localparam WQ_DEPTH = 16;

  wire wq_out_valid;
  wire [$clog2(WQ_DEPTH):0] wq_count;
  reg [IJ2_ADDR_W-1:0] wr_addr_q;
  wire wr_aw_pending_q;
  reg wr_aw_pending_d;
  wire wr_in_burst_q;
  reg wr_in_burst_d;
  wire [4:0] wr_burst_q;
  reg [4:0] wr_burst_d;
  wire [4:0] wr_beat_q;
  reg [4:0] wr_beat_d;
  wire [5:0] wr_out_q;
  reg [5:0] wr_out_d;
  wire [5:0] wr_own_q;
  reg [5:0] wr_own_d;
  wire burst_tag_ready;
  wire burst_tag_valid;
  wire [$clog2(16):0] burst_tag_count;
  wire [8:0] wr_to_page;
  wire [4:0] wr_burst_max;
  wire [4:0] wr_burst_len;
  wire wr_can_issue;

  // queue error pulses
  wire [1:0] fifo_cor;
  wire data_fifo_unc;

  // bursts of up to 16 beats
  ij2_fifo #(
      .WIDTH(IJ2_DATA_W),
      .DEPTH(WQ_DEPTH)
  ) u_hull_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(beat_valid & beat_ready),
      .in_ready(beat_ready),
      .in_data(beat_data),
      .out_valid(wq_out_valid),
      .out_ready(mem_w_valid & mem_w_ready),
      .out_data(mem_w_data),
      .count(wq_count),
      .err_cor(fifo_cor[0]),
      .err_unc(data_fifo_unc)
  );

  assign wr_to_page = 9'd256 - {1'b0, wr_addr_q[11:4]};
  assign wr_burst_max = (wr_to_page < 9'd16) ? wr_to_page[4:0] : 5'd16;
  assign wr_burst_len = (wq_count < wr_burst_max) ? wq_count : wr_burst_max;
  assign wr_can_issue = !wr_in_burst_q && !wr_aw_pending_q && (wr_out_q < 6'd16) &&
      ((wq_count >= wr_burst_max) || (flush && wq_count != 0));

  assign mem_aw_valid = wr_aw_pending_q;
  assign mem_aw_addr = wr_addr_q;
  assign mem_aw_len = wr_burst_q[3:0] - 4'd1;
  assign mem_w_valid = wr_in_burst_q & wq_out_valid;
  assign mem_w_last = (wr_beat_q + 5'd1 == wr_burst_q);
  assign idle = (wq_count == 0) && !wr_in_burst_q && !wr_aw_pending_q;
  assign responses_idle = (wr_out_q == 6'd0);

  // Responses come back in order, so every burst of an earlier block is answered once no more
  // are outstanding than the block has issued.
  assign older_idle = (wr_out_q <= wr_own_q);

  // vote the write burst control
  ij2_vote_bit #(
      .WIDTH(24)
  ) u_write_vote (
      .clk(clk),
      .rst_n(rst_n),
      .d({wr_aw_pending_d, wr_in_burst_d, wr_burst_d, wr_beat_d, wr_out_d, wr_own_d}),
      .q({wr_aw_pending_q, wr_in_burst_q, wr_burst_q, wr_beat_q, wr_out_q, wr_own_q}),
      .err(vote_err)
  );

  // step the write burst control
  always @(*) begin
    wr_aw_pending_d = wr_aw_pending_q;
    wr_in_burst_d = wr_in_burst_q;
    wr_burst_d = wr_burst_q;
    wr_beat_d = wr_beat_q;
    wr_out_d = wr_out_q;
    wr_own_d = wr_own_q;
    if (wr_can_issue) begin
      wr_aw_pending_d = 1'b1;
      wr_burst_d = wr_burst_len;
    end
    if (wr_aw_pending_q && mem_aw_ready) begin
      wr_aw_pending_d = 1'b0;
      wr_in_burst_d = 1'b1;
      wr_beat_d = 5'd0;
    end
    if (mem_w_valid && mem_w_ready) begin
      wr_beat_d = wr_beat_q + 5'd1;
      if (wr_beat_q + 5'd1 == wr_burst_q) begin
        wr_in_burst_d = 1'b0;
      end
    end
    if (mem_aw_valid && mem_aw_ready && !mem_b_valid) begin
      wr_out_d = wr_out_q + 6'd1;
    end else if (mem_b_valid && !(mem_aw_valid && mem_aw_ready)) begin
      wr_out_d = wr_out_q - 6'd1;
    end

    // bursts of the block since its start
    if (start) begin
      wr_own_d = 6'd0;
    end else if (mem_aw_valid && mem_aw_ready && wr_own_q != 6'd63) begin
      wr_own_d = wr_own_q + 6'd1;
    end
  end

  // A write response can come back after the next block has started, so each burst keeps the
  // block it belongs to until its response.
  ij2_fifo_vote #(
      .WIDTH(IJ2_PCRD_HTAG_W + 1),
      .DEPTH(16)
  ) u_burst_tag_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(mem_aw_valid & mem_aw_ready),
      .in_ready(burst_tag_ready),
      .in_data({fix, block_tag}),
      .out_valid(burst_tag_valid),
      .out_ready(mem_b_valid),
      .out_data({fail_fix, fail_tag}),
      .count(burst_tag_count),
      .err_cor(fifo_cor[1])
  );

  assign fail_valid = mem_b_valid & mem_b_err;

  // reset the address, because it feeds the burst-size logic behind mem_aw_valid
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_addr_q <= {IJ2_ADDR_W{1'b0}};
    end else if (start) begin
      wr_addr_q <= start_addr;
    end else if (wr_aw_pending_q && mem_aw_ready) begin
      wr_addr_q <= wr_addr_q + {23'd0, wr_burst_q, 4'd0};
    end
  end

  // Fields and status this module leaves unused, gathered for the linter.
  wire unused_status = &{1'b0, burst_tag_ready, burst_tag_valid, burst_tag_count};

  // queue errors to the unit
  assign queue_cor = |fifo_cor;
  assign queue_unc = data_fifo_unc;

endmodule
