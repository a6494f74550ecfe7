// Tile-part sequencer

`include "ij2_widths.vh"

module ij2_cs_seq (
    input wire clk,
    input wire rst_n,
    output wire [`IJ2_CS_STATE_W-1:0] state_q,
    output reg [`IJ2_CS_STATE_W-1:0] state_d,
    output wire state_cor,

    // tokens and headers
    input wire tk_take,
    input wire [`IJ2_TK_TYPE_W-1:0] tk_type,
    input wire [`IJ2_TK_PAYLOAD_W-1:0] tk_payload,
    input wire first_tile_q,
    input wire last_tile_q,
    input wire [`IJ2_CS_INDEX_W-1:0] index_q,
    input wire [`IJ2_CS_INDEX_W-1:0] main_len,
    input wire com_more,
    input wire seg_some,
    input wire seg_last,

    // packer and writer
    input wire pack_push,
    input wire pack_ready,
    input wire [4:0] pack_fill_q,
    input wire wq_in_valid,
    input wire wq_in_ready,
    input wire [$clog2(`IJ2_CS_QUEUE_DEPTH):0] wq_count,
    input wire wr_in_burst,
    input wire wr_aw_pending,
    input wire [`IJ2_CS_OUT_W-1:0] wr_out,
    input wire wr_replay_idle,
    input wire patch_done,
    input wire patch_err,
    input wire patch_retry,
    input wire rewind_ready,
    input wire rewind_piece_q,

    // body copy and re-encode
    input wire [19:0] body_left_q,
    input wire piece_valid_q,
    input wire body_fail,
    input wire retry_q,
    input wire desc_bad_q,
    input wire cs_reenc_ready,
    input wire reenc_done_q,
    input wire cs_zero_ready,
    input wire zero_done_q,

    // reader and output
    input wire rd_idle,
    input wire rd_drained,
    input wire rq_out_valid,
    input wire readback_bad,
    input wire out_step,
    input wire out_last,

    // rebuild
    input wire spare_q,
    input wire tp_lost_q,
    input wire realloc_q,
    input wire reemit_q,
    input wire budget_q,
    input wire realloc_left,
    input wire realloc_none,
    input wire realloc_taken,
    input wire rebuild_go_q,
    input wire t2_tile_ready
);

  `include "ij2_defs.vh"
  `include "ij2_cs_states.vh"

  // The sequencer state is voted bit by bit, because it feeds back on itself every cycle.
  ij2_vote_bit #(
      .WIDTH(IJ2_CS_STATE_W),
      .RESET_VALUE(S_IDLE)
  ) u_state_vote (
      .clk(clk),
      .rst_n(rst_n),
      .d(state_d),
      .q(state_q),
      .err(state_cor)
  );

  // next sequencer state
  always @(*) begin
    state_d = state_q;
    case (state_q)
      S_IDLE: begin
        if (tk_take) begin
          state_d = S_SETUP0;
        end
      end
      S_SETUP0: state_d = S_SETUP1;
      S_SETUP1: state_d = S_SETUP2;
      S_SETUP2: state_d = S_SETUP3;
      S_SETUP3: state_d = S_SETUP4;
      S_SETUP4: begin
        state_d = first_tile_q ? S_MAIN : S_SOT;
      end
      S_MAIN: begin
        if (pack_push && index_q + 7'd1 == main_len) begin
          state_d = S_SOT;
        end
      end
      S_SOT: begin
        if (pack_push && index_q == 7'd11) begin
          state_d = (com_more) ? S_COM : S_SOD;
        end
      end
      S_COM: begin
        if (pack_push) begin
          state_d = S_COM_ZERO;
        end
      end
      S_COM_ZERO: begin
        if (pack_push && seg_last) begin
          state_d = (com_more) ? S_COM : S_SOD;
        end else if (!seg_some) begin
          state_d = (com_more) ? S_COM : S_SOD;
        end
      end
      S_SOD: begin
        if (pack_push && index_q == 7'd13) begin
          state_d = S_TOK;
        end
      end
      S_TOK: begin
        if (tk_take && tk_type == IJ2_TK_PKT_START && tk_payload[PK_REWIND]) begin
          state_d = S_REWIND;
        end else if (tk_take && tk_type == IJ2_TK_BODY) begin
          state_d = S_BODY_SETUP;
        end else if (tk_take && tk_type == IJ2_TK_TILE_END) begin
          state_d = last_tile_q ? S_EOC : S_FLUSH;
        end
      end
      S_BODY_SETUP: begin
        if (pack_ready) begin
          state_d = S_BODY_ADDR;
        end
      end
      S_BODY_ADDR: begin
        state_d = S_BODY;
      end
      S_BODY: begin
        if (body_left_q == 20'd0 && !piece_valid_q && rd_idle) begin
          state_d = S_BODY_CHECK;
        end
      end
      S_BODY_CHECK: begin
        state_d = body_fail ? S_DESC0 : S_TOK;
      end
      S_DESC0: state_d = S_DESC1;
      S_DESC1: state_d = S_DESC_WAIT;
      S_DESC_WAIT: begin
        if (rq_out_valid) begin
          state_d = S_FAIL_LOG;
        end
      end
      S_FAIL_LOG: begin
        if (retry_q && !desc_bad_q) begin
          state_d = S_REENC_REQ;
        end else begin
          state_d = spare_q ? S_TOK : S_REENC_FAIL;
        end
      end
      S_REENC_REQ: begin
        if (cs_reenc_ready) begin
          state_d = S_REWIND;
        end
      end
      S_REENC_WAIT: begin
        if (reenc_done_q) begin
          state_d = S_BODY_SETUP;
        end
      end
      S_REENC_FAIL: state_d = reemit_q ? S_TOK : S_ZERO_REQ;
      S_ZERO_REQ: begin
        if (cs_zero_ready) begin
          state_d = S_ZERO_WAIT;
        end
      end
      S_ZERO_WAIT: begin
        if (zero_done_q) begin
          state_d = S_TOK;
        end
      end
      S_EOC: begin
        if (pack_push && index_q[0]) begin
          state_d = S_FLUSH;
        end
      end
      S_FLUSH: begin
        if (pack_fill_q == 5'd0 || (wq_in_valid && wq_in_ready && pack_fill_q < 5'd16)) begin
          state_d = S_DRAIN;
        end
      end
      S_REWIND: begin
        if (rewind_ready) begin
          state_d = rewind_piece_q ? S_REENC_WAIT : S_TOK;
        end
      end
      S_DRAIN: begin
        if (wq_count == 0 && !wr_in_burst && !wr_aw_pending && wr_out == 6'd0 &&
            wr_replay_idle) begin
          if (realloc_q && budget_q) begin
            state_d = S_REALLOC_REQ;
          end else if ((tp_lost_q && !spare_q) || realloc_q) begin
            state_d = S_REPLAY;
          end else begin
            state_d = S_PATCH;
          end
        end
      end

      // Without a request sent, after a list overflow, the tile is replayed from its first
      // allocation, which only shrinks and so stays within its budgets.
      S_REALLOC_REQ: begin
        if (!realloc_left) begin
          state_d = realloc_none ? S_REPLAY : S_REALLOC_WAIT;
        end
      end
      S_REALLOC_WAIT: begin
        if (realloc_taken) begin
          state_d = S_IDLE;
        end
      end
      S_PATCH: begin
        if (patch_done) begin
          state_d = S_PATCH_WAIT;
        end
      end
      S_PATCH_WAIT: begin
        if (wr_out == 6'd0 && patch_err && !patch_retry) begin
          state_d = S_PATCH;
        end else if (wr_out == 6'd0 && patch_err && !spare_q) begin
          state_d = S_REPLAY;
        end else if (wr_out == 6'd0) begin
          state_d = S_OUT;
        end
      end
      S_OUT: begin
        if (readback_bad) begin
          state_d = S_RB_DRAIN;
        end else if (out_step && out_last) begin
          state_d = S_DONE;
        end
      end
      S_RB_DRAIN: begin
        if (rd_drained && !rq_out_valid) begin
          state_d = rebuild_go_q ? S_REPLAY : S_RB_AGAIN;
        end
      end
      S_REPLAY: begin
        if (t2_tile_ready) begin
          state_d = S_IDLE;
        end
      end
      S_RB_AGAIN: state_d = S_OUT;
      S_DONE: begin
        if (rd_drained && !rq_out_valid) begin
          state_d = S_IDLE;
        end
      end
      default: state_d = S_IDLE;
    endcase
  end


  // Fields this block leaves unused, gathered for the linter.
  wire unused_fields = &{1'b0, tk_payload};

endmodule
