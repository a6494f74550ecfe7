// Coefficient store block summaries

`include "ij2_widths.vh"

module ij2_cstore_sum #(
    parameter NENTRY  = 128,
    parameter ENTRY_W = 7
) (
    input wire clk,
    input wire rst_n,
    input wire adv,

    // summary written at a segment end
    input wire wr,
    input wire [ENTRY_W-1:0] wr_entry,
    input wire [`IJ2_SUM_W-1:0] wr_data,

    // summary the next segment end needs
    input wire rd_need,
    input wire [ENTRY_W-1:0] rd_entry,
    output reg [`IJ2_SUM_W-1:0] rd_data,
    output reg rd_unc,
    output reg rd_cor
);

  `include "ij2_defs.vh"

  localparam BG_W = IJ2_MAG_W;
  localparam ROI_W = IJ2_SUM_W - IJ2_MAG_W;
  localparam BG_CODE_W = BG_W + 6;
  localparam ROI_CODE_W = ROI_W + 6;

  // The background maximum and the region part are two words, each under the
  // size the synthesis reader allows for a flop array.
  reg [BG_CODE_W-1:0] bg_code_q[0:NENTRY-1];
  reg [ROI_CODE_W-1:0] roi_code_q[0:NENTRY-1];
  wire [BG_CODE_W-1:0] bg_wr_code;
  wire [ROI_CODE_W-1:0] roi_wr_code;

  // store with check bits
  ij2_secded_enc #(
      .DATA_W(BG_W)
  ) u_bg_enc (
      .data(wr_data[BG_W-1:0]),
      .code(bg_wr_code)
  );

  ij2_secded_enc #(
      .DATA_W(ROI_W)
  ) u_roi_enc (
      .data(wr_data[IJ2_SUM_W-1:BG_W]),
      .code(roi_wr_code)
  );

  always @(posedge clk) begin
    if (wr) begin
      bg_code_q[wr_entry]  <= bg_wr_code;
      roi_code_q[wr_entry] <= roi_wr_code;
    end
  end

  // The entry is read and decoded one stage before its commit. A write to the
  // same entry in that cycle is passed on instead, because the array still
  // holds the value before it.
  wire [IJ2_SUM_W-1:0] dec_data;
  wire [1:0] dec_cor;
  wire [1:0] dec_unc;
  wire forward = wr && (wr_entry == rd_entry);
  wire checked = rd_need && !forward;

  ij2_secded_dec #(
      .DATA_W(BG_W)
  ) u_bg_dec (
      .code(bg_code_q[rd_entry]),
      .data(dec_data[BG_W-1:0]),
      .err_cor(dec_cor[0]),
      .err_unc(dec_unc[0])
  );

  ij2_secded_dec #(
      .DATA_W(ROI_W)
  ) u_roi_dec (
      .code(roi_code_q[rd_entry]),
      .data(dec_data[IJ2_SUM_W-1:BG_W]),
      .err_cor(dec_cor[1]),
      .err_unc(dec_unc[1])
  );

  always @(posedge clk) begin
    if (adv) begin
      rd_data <= forward ? wr_data : dec_data;
    end
  end

  // count only reads that the commit uses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_unc <= 1'b0;
      rd_cor <= 1'b0;
    end else begin
      rd_cor <= adv && checked && (|dec_cor);
      if (adv) begin
        rd_unc <= checked && (|dec_unc);
      end
    end
  end

endmodule
