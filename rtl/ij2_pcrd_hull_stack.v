// Hull vertex stack RAM

`include "ij2_widths.vh"

module ij2_pcrd_hull_stack (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // port
    input wire en,
    input wire we,
    input wire [`IJ2_RES_NPASS_W-1:0] addr,
    input wire [`IJ2_PCRD_VERTEX_W-1:0] wdata,
    output wire [`IJ2_PCRD_VERTEX_W-1:0] rdata,

    // corrected read, and a word lost since the last clear
    output wire cor,
    output reg unc
);

  `include "ij2_defs.vh"

  localparam CODE_W = IJ2_PCRD_VERTEX_W +
      $clog2(IJ2_PCRD_VERTEX_W + $clog2(IJ2_PCRD_VERTEX_W) + 1) + 1;

  wire [CODE_W-1:0] wcode;
  wire [CODE_W-1:0] rcode;
  wire dec_cor;
  wire dec_unc;
  reg rd_q;

  ij2_secded_enc #(
      .DATA_W(IJ2_PCRD_VERTEX_W)
  ) u_stack_enc (
      .data(wdata),
      .code(wcode)
  );

  ij2_ram_sp #(
      .WIDTH (CODE_W),
      .DEPTH (1 << IJ2_RES_NPASS_W),
      .ADDR_W(IJ2_RES_NPASS_W)
  ) u_stack (
      .clk(clk),
      .en(en),
      .we(we),
      .addr(addr),
      .wdata(wcode),
      .rdata(rcode)
  );

  ij2_secded_dec #(
      .DATA_W(IJ2_PCRD_VERTEX_W)
  ) u_stack_dec (
      .code   (rcode),
      .data   (rdata),
      .err_cor(dec_cor),
      .err_unc(dec_unc)
  );

  // Mark a block whose stack word cannot be corrected. Every word is read once before the header
  // is written, so such a block gets an empty hull rather than a header with a damaged segment.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q <= 1'b0;
      unc  <= 1'b0;
    end else begin
      rd_q <= en & ~we;
      if (clear) begin
        unc <= 1'b0;
      end else if (rd_q && dec_unc) begin
        unc <= 1'b1;
      end
    end
  end

  assign cor = rd_q & dec_cor;

endmodule
