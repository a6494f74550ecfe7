// Block summary RAM of the allocation passes

`include "ij2_widths.vh"

module ij2_pcrd_pass_sum (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // port
    input wire en,
    input wire we,
    input wire [`IJ2_DESC_BLK_W-1:0] addr,
    input wire [`IJ2_PCRD_SUM_W-1:0] wdata,
    output wire [`IJ2_PCRD_SUM_W-1:0] rdata,

    // corrected read, first lost summary since the last clear
    output wire cor,
    output wire lost_valid,
    output reg [`IJ2_DESC_BLK_W-1:0] lost_block
);

  `include "ij2_defs.vh"

  localparam CODE_W = IJ2_PCRD_SUM_W + $clog2(IJ2_PCRD_SUM_W + $clog2(IJ2_PCRD_SUM_W) + 1) + 1;

  wire [CODE_W-1:0] wcode;
  wire [CODE_W-1:0] rcode;
  wire [IJ2_PCRD_SUM_W-1:0] dec_data;
  wire dec_cor;
  wire dec_unc;
  reg rd_q;
  reg lost_seen_q;

  ij2_secded_enc #(
      .DATA_W(IJ2_PCRD_SUM_W)
  ) u_block_enc (
      .data(wdata),
      .code(wcode)
  );

  ij2_ram_sp #(
      .WIDTH (CODE_W),
      .DEPTH (1 << IJ2_DESC_BLK_W),
      .ADDR_W(IJ2_DESC_BLK_W)
  ) u_block_ram (
      .clk(clk),
      .en(en),
      .we(we),
      .addr(addr),
      .wdata(wcode),
      .rdata(rcode)
  );

  ij2_secded_dec #(
      .DATA_W(IJ2_PCRD_SUM_W)
  ) u_block_dec (
      .code   (rcode),
      .data   (dec_data),
      .err_cor(dec_cor),
      .err_unc(dec_unc)
  );

  // A summary that cannot be corrected reads as zero, so the block has no segments and no passes.
  assign rdata = dec_unc ? {IJ2_PCRD_SUM_W{1'b0}} : dec_data;

  // track reads, log the first lost summary of a tile
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q <= 1'b0;
      lost_seen_q <= 1'b0;
    end else begin
      rd_q <= en & ~we;
      if (clear) begin
        lost_seen_q <= 1'b0;
      end else if (rd_q && dec_unc) begin
        lost_seen_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (en && !we) begin
      lost_block <= addr;
    end
  end

  assign cor = rd_q & dec_cor;
  assign lost_valid = rd_q & dec_unc & ~lost_seen_q;

endmodule
