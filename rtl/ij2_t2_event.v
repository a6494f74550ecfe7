// Tier-2 event log entries

`include "ij2_widths.vh"

module ij2_t2_event (
    input wire clk,
    input wire rst_n,

    // where the unit is
    input wire [`IJ2_TMSG_W-1:0] tile_msg,
    input wire [`IJ2_LEVEL_W-1:0] res,
    input wire [`IJ2_SB_IDX_W-1:0] sb,
    input wire [`IJ2_DESC_BLK_W-1:0] k,

    // faults, highest priority first
    input wire ram_fault,
    input wire [1:0] ram_detail,
    input wire state_fault,
    input wire state_detail,
    input wire vote_fault,
    input wire seg_fault,
    input wire close_read_fault,
    input wire close_write_fault,
    input wire queue_note,
    input wire [`IJ2_T2_NOTE_W-1:0] queue_note_detail,
    input wire rec_fault,
    input wire rec_in_packet,
    input wire [`IJ2_DESC_BLK_W-1:0] rec_k,
    input wire [`IJ2_LEVEL_W-1:0] rec_res,
    input wire [`IJ2_SB_IDX_W-1:0] rec_sb,
    output wire rec_taken,

    // log queue
    output wire ev_valid,
    input wire ev_ready,
    output wire [`IJ2_EV_W-1:0] ev_data,
    output wire queue_cor,
    output wire queue_unc
);

  `include "ij2_defs.vh"

  localparam EV_DEPTH = 4;

  reg ev_in_valid;
  reg [IJ2_EV_W-1:0] ev_in_data;

  function [1:0] sb_orient;
    input [IJ2_SB_IDX_W-1:0] index;
    begin
      case (index)
        4'd1, 4'd4, 4'd7, 4'd10, 4'd13: sb_orient = IJ2_SB_HL;
        4'd2, 4'd5, 4'd8, 4'd11, 4'd14: sb_orient = IJ2_SB_LH;
        default: sb_orient = IJ2_SB_HH;
      endcase
    end
  endfunction

  // build the entry of the highest fault
  always @(*) begin
    ev_in_valid = 1'b0;
    ev_in_data = {IJ2_EV_W{1'b0}};
    ev_in_data[IJ2_EV_BAND_LSB+:2] = tile_msg[IJ2_TMSG_BAND_LSB+:2];
    ev_in_data[IJ2_EV_TILE_LSB+:IJ2_TILE_IDX_W] = tile_msg[IJ2_TMSG_TILE_LSB+:IJ2_TILE_IDX_W];
    ev_in_data[IJ2_EV_BANK_LSB] = tile_msg[IJ2_TMSG_BANK_LSB];
    ev_in_data[IJ2_EV_ENG_LSB+:4] = IJ2_EV_ENG_NONE;
    ev_in_data[IJ2_EV_RES_LSB+:IJ2_LEVEL_W] = res;
    ev_in_data[IJ2_EV_SB_LSB+:2] = (sb == 4'd0) ? IJ2_SB_LL : sb_orient(sb);
    ev_in_data[IJ2_EV_BLK_LSB+:IJ2_DESC_BLK_W] = k;
    if (ram_fault) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_T2_UNC;
      ev_in_data[IJ2_EV_DETAIL_LSB+:2] = ram_detail;
    end else if (state_fault) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_T2_STATE;
      ev_in_data[IJ2_EV_DETAIL_LSB] = state_detail;
    end else if (vote_fault) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_T2_VOTE;
    end else if (seg_fault) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_T2_MERR;
      ev_in_data[IJ2_EV_DETAIL_LSB+:2] = 2'd2;
    end else if (close_read_fault) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_T2_MERR;
      ev_in_data[IJ2_EV_DETAIL_LSB+:3] = 3'd4;
    end else if (close_write_fault) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_T2_MERR;
      ev_in_data[IJ2_EV_DETAIL_LSB+:3] = 3'd3;
    end else if (queue_note) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_T2_UNC;
      ev_in_data[IJ2_EV_RES_LSB+:IJ2_LEVEL_W] = {IJ2_LEVEL_W{1'b0}};
      ev_in_data[IJ2_EV_SB_LSB+:2] = 2'd0;
      ev_in_data[IJ2_EV_BLK_LSB+:IJ2_DESC_BLK_W] = {IJ2_DESC_BLK_W{1'b0}};
      ev_in_data[IJ2_EV_DETAIL_LSB+:3] = queue_note_detail;
    end else if (rec_fault) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_T2_MERR;
      ev_in_data[IJ2_EV_BLK_LSB+:IJ2_DESC_BLK_W] = rec_k;
      ev_in_data[IJ2_EV_RES_LSB+:IJ2_LEVEL_W] = rec_res;
      ev_in_data[IJ2_EV_SB_LSB+:2] = (rec_sb == 4'd0) ? IJ2_SB_LL : sb_orient(rec_sb);
      ev_in_data[IJ2_EV_DETAIL_LSB] = rec_in_packet;
    end
  end

  assign rec_taken = rec_fault && !(ram_fault || state_fault || vote_fault || seg_fault ||
      close_read_fault || close_write_fault || queue_note);

  // queue of entries, and the count of those lost to a full queue
  ij2_event_queue #(
      .WIDTH(IJ2_EV_W),
      .DEPTH(EV_DEPTH)
  ) u_queue (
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
