// Codeword re-encode bookkeeping

`include "ij2_widths.vh"

module ij2_cs_reenc (
    input wire clk,
    input wire rst_n,
    input wire [`IJ2_CS_STATE_W-1:0] state_q,
    input wire [`IJ2_TMSG_W-1:0] tile_q,
    input wire [`IJ2_DESC_BLK_W-1:0] body_k_q,
    input wire spare_q,

    // packet starts from tier-2
    input wire tk_take,
    input wire [`IJ2_TK_TYPE_W-1:0] tk_type,
    input wire [`IJ2_TK_PAYLOAD_W-1:0] tk_payload,

    // piece check and descriptor read
    input wire body_reenc,
    input wire rewind_ready,
    input wire rq_out_valid,
    input wire [`IJ2_DATA_W:0] rq_out_data,

    // retry state
    output reg rewind_piece_q,
    output reg reenc_used_q,
    output reg reenc_done_q,
    output reg retry_q,
    output reg desc_bad_q,
    output reg [`IJ2_DESC_W-1:0] desc_q,
    output reg [`IJ2_DESC_BLK_W-1:0] reenc_k_q,
    output reg [2:0] pkt_res_q,
    output wire [2:0] fail_res,
    output wire [1:0] fail_sb,

    // re-encode request to the dispatcher
    output wire cs_reenc_valid,
    input wire cs_reenc_ready,
    output wire [`IJ2_DESC_W-1:0] cs_reenc_data,
    input wire disp_reenc_done
);

  `include "ij2_defs.vh"
  `include "ij2_cs_states.vh"

  localparam K_W = IJ2_DESC_BLK_W;

  wire desc_bad;

  // The failing block's resolution and subband come from its record. A descriptor that cannot
  // be read, or names another block, leaves the packet's resolution and subband 0.
  assign desc_bad = rq_out_data[IJ2_DATA_W] ||
      (rq_out_data[IJ2_DESC_SLOT_LSB+:IJ2_DESC_SLOT_W] != tile_q[IJ2_TMSG_SLOT_LSB+:8]) ||
      (rq_out_data[IJ2_DESC_BLK_LSB+:K_W] != body_k_q);
  assign fail_res = desc_bad_q ? pkt_res_q : desc_q[IJ2_DESC_RES_LSB+:3];
  assign fail_sb = desc_bad_q ? IJ2_SB_LL : desc_q[IJ2_DESC_SB_LSB+:2];

  // re-encode request with the descriptor read from the block record
  assign cs_reenc_valid = (state_q == S_REENC_REQ);
  assign cs_reenc_data = desc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rewind_piece_q <= 1'b0;
      reenc_used_q <= 1'b0;
      reenc_done_q <= 1'b0;
      desc_bad_q <= 1'b0;
      retry_q <= 1'b0;
    end else begin
      if (state_q == S_IDLE) begin
        reenc_used_q <= 1'b0;
      end
      if (rewind_ready) begin
        rewind_piece_q <= 1'b0;
      end
      if (state_q == S_BODY_CHECK) begin
        retry_q <= body_reenc && !spare_q;
      end
      if (state_q == S_DESC0 && retry_q) begin
        reenc_used_q <= 1'b1;
      end
      if (state_q == S_BODY_CHECK) begin
        desc_bad_q <= 1'b0;
      end
      if (state_q == S_DESC_WAIT && rq_out_valid) begin
        desc_bad_q <= desc_bad;
      end
      if (disp_reenc_done) begin
        reenc_done_q <= 1'b1;
      end
      if (cs_reenc_valid && cs_reenc_ready) begin
        rewind_piece_q <= 1'b1;
        reenc_done_q   <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (state_q == S_DESC_WAIT && rq_out_valid) begin
      desc_q <= rq_out_data[IJ2_DESC_W-1:0];
    end
    if (state_q == S_DESC0 && retry_q) begin
      reenc_k_q <= body_k_q;
    end
    if (state_q == S_TOK && tk_take && tk_type == IJ2_TK_PKT_START) begin
      pkt_res_q <= tk_payload[PK_RES_LSB+:3];
    end
  end

  // Fields this block leaves unused, gathered for the linter.
  wire unused_fields = &{1'b0, tile_q, tk_payload};

endmodule
