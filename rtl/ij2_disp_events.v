// Dispatcher event holding registers

module ij2_disp_events (
    input wire clk,
    input wire rst_n,

    // the outcome being applied
    input  wire        wdog_set,
    input  wire        limit_set,
    input  wire        fence_set,
    input  wire [79:0] job_desc,
    input  wire [ 2:0] job_eng,
    input  wire [ 1:0] job_try,
    input  wire [ 7:0] job_avoid,
    input  wire [ 7:0] fenced,
    output wire        wdog_free,
    output wire        limit_free,
    output wire        fence_free,

    // a block omitted at allocation
    input  wire        omit_set,
    input  wire [79:0] omit_desc,
    output wire        omit_free,

    // an unreadable reorder-buffer entry at retirement
    input  wire        rob_set,
    input  wire [79:0] rob_desc,
    input  wire [ 3:0] rob_detail,
    output wire        rob_free,

    // fence words without majority
    input wire [7:0] vote_unc,

    output wire        ev_valid,
    input  wire        ev_ready,
    output wire [63:0] ev_data
);

  `include "ij2_defs.vh"

  localparam NHOLD = 6;

  reg hold_wdog_q;
  reg hold_limit_q;
  reg hold_fence_q;
  reg hold_omit_q;
  reg hold_rob_q;
  reg hold_vote_q;
  reg [IJ2_NENG-1:0] vote_mask_q;
  reg [IJ2_EV_W-1:0] ev_wdog_q;
  reg [IJ2_EV_W-1:0] ev_limit_q;
  reg [IJ2_EV_W-1:0] ev_fence_q;
  reg [IJ2_EV_W-1:0] ev_omit_q;
  reg [IJ2_EV_W-1:0] ev_rob_q;
  reg ev_valid_q;
  reg [IJ2_EV_W-1:0] ev_data_q;
  wire ev_out_free;
  wire [NHOLD-1:0] ev_grant;

  // build an event word from a descriptor
  function [IJ2_EV_W-1:0] event_word;
    input [5:0] code;
    input [IJ2_DESC_W-1:0] desc;
    input [3:0] engine;
    input [IJ2_EV_DETAIL_W-1:0] detail;
    begin
      event_word = {IJ2_EV_W{1'b0}};
      event_word[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = code;
      event_word[IJ2_EV_BAND_LSB+:2] = desc[IJ2_DESC_BAND_LSB+:2];
      event_word[IJ2_EV_TILE_LSB+:IJ2_TILE_IDX_W] =
          desc[IJ2_DESC_TILE_LSB+IJ2_TILE_IDX_LSB+:IJ2_TILE_IDX_W];
      event_word[IJ2_EV_RES_LSB+:3] = desc[IJ2_DESC_RES_LSB+:3];
      event_word[IJ2_EV_SB_LSB+:2] = desc[IJ2_DESC_SB_LSB+:2];
      event_word[IJ2_EV_BLK_LSB+:IJ2_DESC_BLK_W] = desc[IJ2_DESC_BLK_LSB+:IJ2_DESC_BLK_W];
      event_word[IJ2_EV_ENG_LSB+:4] = engine;
      event_word[IJ2_EV_BANK_LSB] = desc[IJ2_DESC_BANK_LSB];
      event_word[IJ2_EV_DETAIL_LSB+:IJ2_EV_DETAIL_W] = detail;
    end
  endfunction

  assign wdog_free = ~hold_wdog_q | ev_grant[0];
  assign limit_free = ~hold_limit_q | ev_grant[1];
  assign fence_free = ~hold_fence_q | ev_grant[2];
  assign omit_free = ~hold_omit_q | ev_grant[3];
  assign rob_free = ~hold_rob_q | ev_grant[4];

  // grant in fixed order: watchdog, retry limit, fence, omitted, reorder buffer, fence voter
  assign ev_out_free = ~ev_valid_q | ev_ready;
  assign ev_grant[0] = ev_out_free & hold_wdog_q;
  assign ev_grant[1] = ev_out_free & hold_limit_q & ~hold_wdog_q;
  assign ev_grant[2] = ev_out_free & hold_fence_q & ~hold_wdog_q & ~hold_limit_q;
  assign ev_grant[3] = ev_out_free & hold_omit_q & ~hold_wdog_q & ~hold_limit_q & ~hold_fence_q;
  assign ev_grant[4] = ev_out_free & hold_rob_q & ~hold_wdog_q & ~hold_limit_q & ~hold_fence_q &
      ~hold_omit_q;
  assign ev_grant[5] = ev_out_free & hold_vote_q & ~hold_wdog_q & ~hold_limit_q & ~hold_fence_q &
      ~hold_omit_q & ~hold_rob_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_wdog_q  <= 1'b0;
      hold_limit_q <= 1'b0;
      hold_fence_q <= 1'b0;
      hold_omit_q  <= 1'b0;
      hold_rob_q   <= 1'b0;
      hold_vote_q  <= 1'b0;
      vote_mask_q  <= {IJ2_NENG{1'b0}};
      ev_valid_q   <= 1'b0;
    end else begin
      if (wdog_set) begin
        hold_wdog_q <= 1'b1;
      end else if (ev_grant[0]) begin
        hold_wdog_q <= 1'b0;
      end
      if (limit_set) begin
        hold_limit_q <= 1'b1;
      end else if (ev_grant[1]) begin
        hold_limit_q <= 1'b0;
      end
      if (fence_set) begin
        hold_fence_q <= 1'b1;
      end else if (ev_grant[2]) begin
        hold_fence_q <= 1'b0;
      end
      if (omit_set) begin
        hold_omit_q <= 1'b1;
      end else if (ev_grant[3]) begin
        hold_omit_q <= 1'b0;
      end
      if (rob_set) begin
        hold_rob_q <= 1'b1;
      end else if (ev_grant[4]) begin
        hold_rob_q <= 1'b0;
      end

      // merge further words without majority into the waiting event
      if (|vote_unc) begin
        hold_vote_q <= 1'b1;
        vote_mask_q <= (ev_grant[5] ? {IJ2_NENG{1'b0}} : vote_mask_q) | vote_unc;
      end else if (ev_grant[5]) begin
        hold_vote_q <= 1'b0;
        vote_mask_q <= {IJ2_NENG{1'b0}};
      end

      if (|ev_grant) begin
        ev_valid_q <= 1'b1;
      end else if (ev_ready) begin
        ev_valid_q <= 1'b0;
      end
    end
  end

  // fill the holding registers, then the output register
  always @(posedge clk) begin
    if (wdog_set) begin
      ev_wdog_q <= event_word(IJ2_EVC_WATCHDOG, job_desc, {1'b0, job_eng}, {21'd0, job_try});
    end
    if (limit_set) begin
      ev_limit_q <= event_word(IJ2_EVC_RETRY_LIMIT, job_desc, {1'b0, job_eng}, {15'd0, job_avoid});
    end
    if (fence_set) begin
      ev_fence_q <= event_word(IJ2_EVC_FENCE, job_desc, {1'b0, job_eng},
                               {15'd0, fenced | (8'd1 << job_eng)});
    end
    if (omit_set) begin
      ev_omit_q <= event_word(IJ2_EVC_OMITTED, omit_desc, IJ2_EV_ENG_NONE, {IJ2_EV_DETAIL_W{1'b0}});
    end
    if (rob_set) begin
      ev_rob_q <= event_word(IJ2_EVC_ROB_UNC, rob_desc, IJ2_EV_ENG_NONE, {19'd0, rob_detail});
    end
    if (ev_grant[0]) begin
      ev_data_q <= ev_wdog_q;
    end else if (ev_grant[1]) begin
      ev_data_q <= ev_limit_q;
    end else if (ev_grant[2]) begin
      ev_data_q <= ev_fence_q;
    end else if (ev_grant[3]) begin
      ev_data_q <= ev_omit_q;
    end else if (ev_grant[4]) begin
      ev_data_q <= ev_rob_q;
    end else if (ev_grant[5]) begin
      ev_data_q <= event_word(IJ2_EVC_STATE_VOTE, {IJ2_DESC_W{1'b0}}, IJ2_EV_ENG_NONE,
                              {15'd0, vote_mask_q});
    end
  end

  assign ev_valid = ev_valid_q;
  assign ev_data  = ev_data_q;

endmodule
