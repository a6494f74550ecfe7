// Layer record writes of the allocation passes

`include "ij2_widths.vh"

module ij2_pcrd_pass_rec (
    input wire clk,
    input wire rst_n,

    // records: address above the record word
    input wire rec_valid,
    input wire [`IJ2_ADDR_W+96-1:0] rec_data,
    output wire [$clog2(16):0] count,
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
    output wire queue_cor
);

  `include "ij2_defs.vh"

  wire rq_in_ready;
  wire rq_out_valid;
  wire [IJ2_ADDR_W+96-1:0] rq_out_data;
  reg wr_aw_done_q;
  reg [5:0] wr_out_q;

  // queue error pulses
  wire [0:0] fifo_cor;

  ij2_fifo_vote #(
      .WIDTH(IJ2_ADDR_W + 96),
      .DEPTH(16)
  ) u_record_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rec_valid),
      .in_ready(rq_in_ready),
      .in_data(rec_data),
      .out_valid(rq_out_valid),
      .out_ready(mem_w_valid & mem_w_ready),
      .out_data(rq_out_data),
      .count(count),
      .err_cor(fifo_cor[0])
  );

  // one single-beat burst per record
  assign mem_aw_valid = rq_out_valid && !wr_aw_done_q && (wr_out_q < 6'd16);
  assign mem_aw_addr  = rq_out_data[96+:IJ2_ADDR_W];
  assign mem_aw_len   = 4'd0;
  assign mem_w_valid  = rq_out_valid && wr_aw_done_q;
  assign mem_w_data   = {32'd0, rq_out_data[95:0]};
  assign mem_w_last   = 1'b1;
  assign idle = (wr_out_q == 6'd0) && !rq_out_valid;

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

  // Fields and status this module leaves unused, gathered for the linter.
  wire unused_status = &{1'b0, rq_in_ready};

  // queue errors to the unit
  assign queue_cor = |fifo_cor;

endmodule
