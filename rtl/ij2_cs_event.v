// Codestream event log entries

`include "ij2_widths.vh"

module ij2_cs_event (
    input wire clk,
    input wire rst_n,
    input wire [`IJ2_CS_STATE_W-1:0] state_q,

    // where the unit is
    input wire [`IJ2_TMSG_W-1:0] tile_q,
    input wire [`IJ2_DESC_BLK_W-1:0] body_k_q,
    input wire [2:0] pkt_res_q,
    input wire [2:0] fail_res,
    input wire [1:0] fail_sb,
    input wire spare_q,

    // faults
    input wire tile_unc,
    input wire block_unc,
    input wire park_unc,
    input wire park_both_unc,
    input wire [`IJ2_TMSG_W-1:0] park_msg,
    input wire skip_log,
    input wire [1:0] skip_cause,
    input wire replay_unc,
    input wire write_queue_unc,
    input wire pack_unc,
    input wire crc_lost_q,
    input wire body_err_q,
    input wire body_out_q,
    input wire body_past_q,
    input wire area_drop,
    input wire desc_bad_q,
    input wire rebuild_log,
    input wire zero_prefix_q,
    input wire prefix_match,
    input wire [1:0] rebuild_cause_q,
    input wire readback_bad,
    input wire sent_bad,
    input wire rb_retried,
    input wire mem_b_valid,
    input wire mem_b_err,
    input wire patch_retry,
    input wire wr_data_retried,

    // log queue
    output wire ev_valid,
    input wire ev_ready,
    output wire [`IJ2_EV_W-1:0] ev_data,
    output wire queue_cor,
    output wire queue_unc
);

  `include "ij2_defs.vh"
  `include "ij2_cs_states.vh"

  localparam K_W = IJ2_DESC_BLK_W;
  localparam EV_DEPTH = 4;

  reg vote_unc_q;
  wire vote_unc_log;
  reg ev_in_valid;
  reg [IJ2_EV_W-1:0] ev_in_data;
  reg drop_pending_q;
  reg drop_log;

  // A word without a majority is logged once, and the unit goes on with the first copy.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vote_unc_q <= 1'b0;
    end else begin
      vote_unc_q <= tile_unc || block_unc || park_unc;
    end
  end
  assign vote_unc_log = (tile_unc || block_unc || park_unc) && !vote_unc_q;

  // Hold the note of a dropped beat until the log takes it, because it has the lowest priority.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_pending_q <= 1'b0;
    end else if (area_drop) begin
      drop_pending_q <= 1'b1;
    end else if (drop_log) begin
      drop_pending_q <= 1'b0;
    end
  end

  // log failures and write errors
  always @(*) begin
    ev_in_valid = 1'b0;
    drop_log = 1'b0;
    ev_in_data = {IJ2_EV_W{1'b0}};
    ev_in_data[IJ2_EV_BAND_LSB+:2] = tile_q[IJ2_TMSG_BAND_LSB+:2];
    ev_in_data[IJ2_EV_TILE_LSB+:IJ2_TILE_IDX_W] = tile_q[IJ2_TMSG_TILE_LSB+:IJ2_TILE_IDX_W];
    ev_in_data[IJ2_EV_BANK_LSB] = tile_q[IJ2_TMSG_BANK_LSB];
    ev_in_data[IJ2_EV_ENG_LSB+:4] = IJ2_EV_ENG_NONE;
    ev_in_data[IJ2_EV_BLK_LSB+:K_W] = body_k_q;
    if (state_q == S_FAIL_LOG || state_q == S_REENC_FAIL) begin
      ev_in_data[IJ2_EV_RES_LSB+:3] = fail_res;
      ev_in_data[IJ2_EV_SB_LSB+:2]  = fail_sb;
    end
    if (state_q == S_FAIL_LOG) begin
      ev_in_data[IJ2_EV_DETAIL_LSB] = spare_q;
    end
    if (vote_unc_log) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_CS_VOTE_UNC;
      ev_in_data[IJ2_EV_DETAIL_LSB+:4] = {park_both_unc, park_unc, block_unc, tile_unc};
      if (park_unc) begin
        ev_in_data[IJ2_EV_BLK_LSB+:K_W] = {K_W{1'b0}};
        ev_in_data[IJ2_EV_BAND_LSB+:2] = park_msg[IJ2_TMSG_BAND_LSB+:2];
        ev_in_data[IJ2_EV_TILE_LSB+:IJ2_TILE_IDX_W] = park_msg[IJ2_TMSG_TILE_LSB+:IJ2_TILE_IDX_W];
        ev_in_data[IJ2_EV_BANK_LSB] = park_msg[IJ2_TMSG_BANK_LSB];
      end
    end else if (replay_unc || write_queue_unc || pack_unc) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_BLK_LSB+:K_W] = {K_W{1'b0}};
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_REPLAY_UNC;
      ev_in_data[IJ2_EV_DETAIL_LSB+:2] = {pack_unc, write_queue_unc};
    end else if (skip_log) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_BLK_LSB+:K_W] = {K_W{1'b0}};
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_REALLOC_SKIP;
      ev_in_data[IJ2_EV_DETAIL_LSB+:2] = skip_cause;
    end else if (state_q == S_BODY_CHECK && crc_lost_q) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_RES_LSB+:3] = pkt_res_q;
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_CS_CRC_UNC;
    end else if (state_q == S_FAIL_LOG && body_err_q) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_CW_RERR;
      ev_in_data[IJ2_EV_DETAIL_LSB+1] = body_out_q || (body_past_q && spare_q);
      ev_in_data[IJ2_EV_DETAIL_LSB+2] = body_past_q && !body_out_q && !spare_q;
    end else if (state_q == S_FAIL_LOG) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_CRC_MISMATCH;
    end else if (state_q == S_REENC_FAIL) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_REENCODE_FAIL;
      ev_in_data[IJ2_EV_DETAIL_LSB] = desc_bad_q;
    end else if (rebuild_log) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_BLK_LSB+:K_W] = {K_W{1'b0}};
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_REBUILD;
      ev_in_data[IJ2_EV_DETAIL_LSB+:4] = {zero_prefix_q, prefix_match, rebuild_cause_q};
    end else if (readback_bad || sent_bad) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_BLK_LSB+:K_W] = {K_W{1'b0}};
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_READBACK_ERR;
      ev_in_data[IJ2_EV_DETAIL_LSB] = rb_retried;
    end else if (mem_b_valid && mem_b_err) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_BLK_LSB+:K_W] = {K_W{1'b0}};
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_TP_WERR;
      ev_in_data[IJ2_EV_DETAIL_LSB+:2] = {
        (state_q == S_PATCH || state_q == S_PATCH_WAIT) ? patch_retry : wr_data_retried,
        state_q == S_PATCH || state_q == S_PATCH_WAIT
      };
    end else if (drop_pending_q) begin
      ev_in_valid = 1'b1;
      drop_log = 1'b1;
      ev_in_data[IJ2_EV_BLK_LSB+:K_W] = {K_W{1'b0}};
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_TP_WERR;
      ev_in_data[IJ2_EV_DETAIL_LSB+2] = 1'b1;
    end
  end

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
