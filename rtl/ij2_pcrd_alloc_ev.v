// Allocation events

`include "ij2_widths.vh"

module ij2_pcrd_alloc_ev (
    input wire clk,
    input wire rst_n,
    input wire [`IJ2_TMSG_W-1:0] tile_msg,

    // block lookup, started once a tile
    input wire locate_start,
    input wire [`IJ2_TILE_DIM_W-1:0] tile_w,
    input wire [`IJ2_TILE_DIM_W-1:0] tile_h,
    input wire [`IJ2_LEVEL_W-1:0] levels,
    output wire locate_busy,
    output wire [`IJ2_DESC_BLK_W-1:0] locate_total,

    // budget below the empty tile-part
    input wire low_valid,
    input wire [2:0] low_layer,

    // lost hull headers, failed record writes, lost block summaries
    input wire hdr_err_valid,
    input wire [`IJ2_DESC_BLK_W-1:0] hdr_err_block,
    input wire rec_err_valid,
    input wire [`IJ2_DESC_BLK_W-1:0] rec_err_block,
    input wire rec_err_lost,
    input wire sum_unc_valid,
    input wire [`IJ2_DESC_BLK_W-1:0] sum_unc_block,
    input wire hist_unc_valid,

    output wire ev_valid,
    input wire ev_ready,
    output wire [`IJ2_EV_W-1:0] ev_data,
    output wire vote_err,
    output wire queue_cor,
    output wire queue_unc
);

  `include "ij2_defs.vh"

  localparam K_W = IJ2_DESC_BLK_W;

  reg ev_in_valid;
  reg [IJ2_EV_W-1:0] ev_in_data;
  wire [K_W-1:0] ev_block;
  wire [2:0] ev_res;
  wire [1:0] ev_sb;

  // resolution and subband of a logged block
  ij2_pcrd_locate u_locate (
      .clk(clk),
      .rst_n(rst_n),
      .start(locate_start),
      .tile_w(tile_w),
      .tile_h(tile_h),
      .levels(levels),
      .busy(locate_busy),
      .total(locate_total),
      .block(ev_block),
      .res(ev_res),
      .orient(ev_sb),
      .vote_err(vote_err)
  );

  assign ev_block = hdr_err_valid ? hdr_err_block : (rec_err_valid ? rec_err_block : sum_unc_block);

  // build the event
  always @(*) begin
    ev_in_valid = 1'b0;
    ev_in_data = {IJ2_EV_W{1'b0}};
    ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_PCRD_MERR;
    ev_in_data[IJ2_EV_BAND_LSB+:2] = tile_msg[IJ2_TMSG_BAND_LSB+:2];
    ev_in_data[IJ2_EV_TILE_LSB+:IJ2_TILE_IDX_W] = tile_msg[IJ2_TMSG_TILE_LSB+:IJ2_TILE_IDX_W];
    ev_in_data[IJ2_EV_ENG_LSB+:4] = IJ2_EV_ENG_NONE;
    ev_in_data[IJ2_EV_BANK_LSB] = tile_msg[IJ2_TMSG_BANK_LSB];
    if (low_valid) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_BUDGET_LOW;
      ev_in_data[IJ2_EV_DETAIL_LSB+:3] = low_layer;
    end else if (hdr_err_valid) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_BLK_LSB+:K_W] = hdr_err_block;
      ev_in_data[IJ2_EV_RES_LSB+:3] = ev_res;
      ev_in_data[IJ2_EV_SB_LSB+:2] = ev_sb;
      ev_in_data[IJ2_EV_DETAIL_LSB+:3] = 3'd4;
    end else if (rec_err_valid) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_BLK_LSB+:K_W] = rec_err_block;
      ev_in_data[IJ2_EV_RES_LSB+:3] = ev_res;
      ev_in_data[IJ2_EV_SB_LSB+:2] = ev_sb;
      ev_in_data[IJ2_EV_DETAIL_LSB+:4] = rec_err_lost ? 4'd11 : 4'd5;
    end else if (sum_unc_valid) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_BLK_LSB+:K_W] = sum_unc_block;
      ev_in_data[IJ2_EV_RES_LSB+:3] = ev_res;
      ev_in_data[IJ2_EV_SB_LSB+:2] = ev_sb;
      ev_in_data[IJ2_EV_DETAIL_LSB+:3] = 3'd7;
    end else if (hist_unc_valid) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_DETAIL_LSB+:4] = 4'd10;
    end
  end

  // An entry that meets a full queue or cannot be corrected is dropped and counted.
  ij2_event_queue #(
      .WIDTH(IJ2_EV_W),
      .DEPTH(4)
  ) u_ev_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ev_in_valid),
      .in_data(ev_in_data),
      .ev_valid(ev_valid),
      .ev_ready(ev_ready),
      .ev_data(ev_data),
      .queue_cor(queue_cor),
      .queue_unc(queue_unc)
  );

endmodule
