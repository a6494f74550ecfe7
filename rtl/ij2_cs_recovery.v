// Codestream fault recovery and event log

`include "ij2_widths.vh"

module ij2_cs_recovery (
    input wire clk,
    input wire rst_n,

    // sequencer and tile state
    input wire [`IJ2_CS_STATE_W-1:0] state_q,
    input wire [`IJ2_GLB_W-1:0] cfg_glb,
    input wire budgeted,
    input wire [`IJ2_TMSG_W-1:0] tile_q,
    input wire [`IJ2_ADDR_W-1:0] slot_addr_q,
    input wire tile_unc,
    input wire block_unc,

    // tokens
    input wire tk_take,
    input wire [`IJ2_TK_TYPE_W-1:0] tk_type,
    input wire [`IJ2_TK_PAYLOAD_W-1:0] tk_payload,

    // body piece and its reads
    input wire [`IJ2_DESC_BLK_W-1:0] body_k_q,
    input wire body_reenc,
    input wire body_err_q,
    input wire body_out_q,
    input wire body_past_q,
    input wire crc_lost_q,
    input wire [`IJ2_CS_OFF_W-1:0] piece_off_q,
    input wire rewind_ready,
    input wire rq_out_valid,
    input wire [`IJ2_DATA_W:0] rq_out_data,
    input wire rd_drained,

    // write, read-back and output status
    input wire mem_b_valid,
    input wire mem_b_err,
    input wire wr_data_retried,
    input wire area_drop,
    input wire replay_unc,
    input wire writer_queue_unc,
    input wire pack_code_unc,
    input wire [`IJ2_CS_OUT_W-1:0] wr_out,
    input wire patch_err,
    input wire patch_retry,
    input wire readback_start,
    input wire readback_bad,
    input wire rb_retried,
    input wire sent_bad,
    input wire [`IJ2_CS_BEAT_W-1:0] out_beat,
    input wire rebuild_log,
    input wire prefix_match,

    // re-encode state
    output wire rewind_piece_q,
    output wire reenc_used_q,
    output wire reenc_done_q,
    output wire retry_q,
    output wire desc_bad_q,
    output wire [`IJ2_DESC_BLK_W-1:0] reenc_k_q,
    output wire cs_reenc_valid,
    input wire cs_reenc_ready,
    output wire [`IJ2_DESC_W-1:0] cs_reenc_data,
    input wire disp_reenc_done,

    // rebuild state
    output wire spare_q,
    output wire tp_lost_q,
    output wire rebuild_go_q,
    output wire [`IJ2_CS_OFF_W-1:0] resume_q,
    output wire realloc_q,
    output wire reemit_q,
    output wire zero_done_q,
    output wire [`IJ2_ADDR_W-1:0] tp_area,

    // zero passes and tile messages
    output wire cs_zero_valid,
    output wire [`IJ2_DESC_W-1:0] cs_zero_data,
    input wire pcrd_zero_done,
    input wire pcrd_tile_valid,
    output wire pcrd_tile_ready,
    input wire [`IJ2_TMSG_W-1:0] pcrd_tile_data,
    output wire t2_tile_valid,
    input wire t2_tile_ready,
    output wire [`IJ2_TMSG_W-1:0] t2_tile_data,
    output wire t2_replay_valid,
    output wire [`IJ2_DESC_SLOT_W-1:0] t2_replay_slot,

    // reallocation
    output wire cs_realloc_valid,
    input wire cs_realloc_ready,
    output wire [`IJ2_DESC_W-1:0] cs_realloc_data,
    output wire realloc_left,
    output wire realloc_none,
    output wire realloc_taken,

    // events and errors
    output wire ev_valid,
    input wire ev_ready,
    output wire [`IJ2_EV_W-1:0] ev_data,
    output wire realloc_cor,
    output wire queue_cor
);

  `include "ij2_defs.vh"

  wire [IJ2_DESC_W-1:0] desc_q;
  wire [2:0] pkt_res_q;
  wire [2:0] fail_res;
  wire [1:0] fail_sb;
  wire [1:0] rebuild_cause_q;
  wire zero_prefix_q;
  wire park_unc;
  wire park_both_unc;
  wire [IJ2_TMSG_W-1:0] park_msg;
  wire skip_log;
  wire [1:0] skip_cause;
  wire rebuild_queue_cor;
  wire event_queue_cor;
  wire event_queue_unc;

  // re-encode of a failed piece
  ij2_cs_reenc u_reenc (
      .clk(clk),
      .rst_n(rst_n),
      .state_q(state_q),
      .tile_q(tile_q),
      .body_k_q(body_k_q),
      .spare_q(spare_q),
      .tk_take(tk_take),
      .tk_type(tk_type),
      .tk_payload(tk_payload),
      .body_reenc(body_reenc),
      .rewind_ready(rewind_ready),
      .rq_out_valid(rq_out_valid),
      .rq_out_data(rq_out_data),
      .rewind_piece_q(rewind_piece_q),
      .reenc_used_q(reenc_used_q),
      .reenc_done_q(reenc_done_q),
      .retry_q(retry_q),
      .desc_bad_q(desc_bad_q),
      .desc_q(desc_q),
      .reenc_k_q(reenc_k_q),
      .pkt_res_q(pkt_res_q),
      .fail_res(fail_res),
      .fail_sb(fail_sb),
      .cs_reenc_valid(cs_reenc_valid),
      .cs_reenc_ready(cs_reenc_ready),
      .cs_reenc_data(cs_reenc_data),
      .disp_reenc_done(disp_reenc_done)
  );

  // spare-area rebuild, zero passes and tile messages
  ij2_cs_rebuild u_rebuild (
      .clk(clk),
      .rst_n(rst_n),
      .state_q(state_q),
      .tk_take(tk_take),
      .cfg_glb(cfg_glb),
      .tile_q(tile_q),
      .slot_addr_q(slot_addr_q),
      .mem_b_valid(mem_b_valid),
      .mem_b_err(mem_b_err),
      .wr_data_retried(wr_data_retried),
      .replay_unc(replay_unc | writer_queue_unc | pack_code_unc),
      .wr_out(wr_out),
      .patch_err(patch_err),
      .patch_retry(patch_retry),
      .readback_start(readback_start),
      .readback_bad(readback_bad),
      .rb_retried(rb_retried),
      .out_beat(out_beat),
      .rd_drained(rd_drained),
      .rq_out_valid(rq_out_valid),
      .body_err_q(body_err_q),
      .piece_off_q(piece_off_q),
      .spare_q(spare_q),
      .tp_lost_q(tp_lost_q),
      .rebuild_go_q(rebuild_go_q),
      .rebuild_cause_q(rebuild_cause_q),
      .resume_q(resume_q),
      .zero_prefix_q(zero_prefix_q),
      .realloc_q(realloc_q),
      .reemit_q(reemit_q),
      .zero_done_q(zero_done_q),
      .tp_area(tp_area),
      .desc_q(desc_q),
      .body_k_q(body_k_q),
      .fail_res(fail_res),
      .fail_sb(fail_sb),
      .cs_zero_valid(cs_zero_valid),
      .cs_zero_data(cs_zero_data),
      .pcrd_zero_done(pcrd_zero_done),
      .pcrd_tile_valid(pcrd_tile_valid),
      .pcrd_tile_ready(pcrd_tile_ready),
      .pcrd_tile_data(pcrd_tile_data),
      .t2_tile_valid(t2_tile_valid),
      .t2_tile_ready(t2_tile_ready),
      .t2_tile_data(t2_tile_data),
      .t2_replay_valid(t2_replay_valid),
      .t2_replay_slot(t2_replay_slot),
      .budget_q(budgeted),
      .cs_realloc_valid(cs_realloc_valid),
      .cs_realloc_ready(cs_realloc_ready),
      .cs_realloc_data(cs_realloc_data),
      .realloc_left(realloc_left),
      .realloc_none(realloc_none),
      .realloc_taken(realloc_taken),
      .park_unc(park_unc),
      .park_both_unc(park_both_unc),
      .park_msg(park_msg),
      .skip_log(skip_log),
      .skip_cause(skip_cause),
      .realloc_cor(realloc_cor),
      .queue_cor(rebuild_queue_cor)
  );

  // event log
  ij2_cs_event u_event (
      .clk(clk),
      .rst_n(rst_n),
      .state_q(state_q),
      .tile_q(tile_q),
      .body_k_q(body_k_q),
      .pkt_res_q(pkt_res_q),
      .fail_res(fail_res),
      .fail_sb(fail_sb),
      .spare_q(spare_q),
      .tile_unc(tile_unc),
      .block_unc(block_unc),
      .park_unc(park_unc),
      .park_both_unc(park_both_unc),
      .park_msg(park_msg),
      .skip_log(skip_log),
      .skip_cause(skip_cause),
      .replay_unc(replay_unc),
      .write_queue_unc(writer_queue_unc),
      .pack_unc(pack_code_unc),
      .crc_lost_q(crc_lost_q),
      .body_err_q(body_err_q),
      .body_out_q(body_out_q),
      .body_past_q(body_past_q),
      .area_drop(area_drop),
      .desc_bad_q(desc_bad_q),
      .rebuild_log(rebuild_log),
      .zero_prefix_q(zero_prefix_q),
      .prefix_match(prefix_match),
      .rebuild_cause_q(rebuild_cause_q),
      .readback_bad(readback_bad),
      .sent_bad(sent_bad),
      .rb_retried(rb_retried),
      .mem_b_valid(mem_b_valid),
      .mem_b_err(mem_b_err),
      .patch_retry(patch_retry),
      .wr_data_retried(wr_data_retried),
      .ev_valid(ev_valid),
      .ev_ready(ev_ready),
      .ev_data(ev_data),
      .queue_cor(event_queue_cor),
      .queue_unc(event_queue_unc)
  );

  assign queue_cor = rebuild_queue_cor | event_queue_cor;

  // An uncorrectable event queue word is logged as read.
  wire unused_queue_unc = &{1'b0, event_queue_unc};

endmodule
