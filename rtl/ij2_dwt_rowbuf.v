// DWT low-band row buffers

`include "ij2_widths.vh"

module ij2_dwt_rowbuf (
    input wire clk,
    input wire rst_n,

    // reads for input rows of levels 2 and deeper
    input wire rd_en,
    input wire [`IJ2_LEVEL_W-1:0] rd_level,
    input wire [`IJ2_RB_ADDR_W-1:0] rd_addr,
    output wire [`IJ2_COEF_W-1:0] rd_data,
    output wire rd_cor,
    output wire rd_unc,

    // low-low results of the level above
    input wire wr_en,
    input wire [`IJ2_LEVEL_W-1:0] wr_level,
    input wire [`IJ2_RB_ADDR_W-1:0] wr_addr,
    input wire [`IJ2_COEF_W-1:0] wr_data
);

  `include "ij2_defs.vh"

  wire [           3:0] ram_valid;
  wire [           3:0] ram_cor;
  wire [           3:0] ram_unc;
  wire [IJ2_COEF_W-1:0] ram_data  [0:3];

  // give each level a RAM
  genvar lev;
  generate
    for (lev = 0; lev < 4; lev = lev + 1) begin : g_level
      localparam ADDR_W = 10 - lev;
      wire rd_here = rd_en && (rd_level == lev + 2);
      wire wr_here = wr_en && (wr_level == lev + 2);

      ij2_ram_secded #(
          .DATA_W(IJ2_COEF_W),
          .DEPTH (1024 >> lev),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk(clk),
          .rst_n(rst_n),
          .en(rd_here || wr_here),
          .we(wr_here),
          .addr(wr_here ? wr_addr[ADDR_W-1:0] : rd_addr[ADDR_W-1:0]),
          .wdata(wr_data),
          .rd_valid(ram_valid[lev]),
          .rdata(ram_data[lev]),
          .err_cor(ram_cor[lev]),
          .err_unc(ram_unc[lev])
      );
    end
  endgenerate

  // select the level read
  reg [IJ2_COEF_W-1:0] data_sel;

  always @(*) begin
    case (ram_valid)
      4'b0010: data_sel = ram_data[1];
      4'b0100: data_sel = ram_data[2];
      4'b1000: data_sel = ram_data[3];
      default: data_sel = ram_data[0];
    endcase
  end

  assign rd_data = data_sel;
  assign rd_cor  = |ram_cor;
  assign rd_unc  = |ram_unc;

endmodule
