// Codestream assembly and output

`include "ij2_widths.vh"

module ij2_cs (
    input wire clk,
    input wire rst_n,

    // configuration
    input wire [`IJ2_NBANK*`IJ2_CFG_W-1:0] cfg_frame,
    input wire [`IJ2_GLB_W-1:0] cfg_glb,

    // tokens from tier-2
    input wire t2_tk_valid,
    output wire t2_tk_ready,
    input wire [`IJ2_TK_W-1:0] t2_tk_data,

    // tile messages to tier-2, with the replay of a rebuilt tile
    input wire pcrd_tile_valid,
    output wire pcrd_tile_ready,
    input wire [`IJ2_TMSG_W-1:0] pcrd_tile_data,
    output wire t2_tile_valid,
    input wire t2_tile_ready,
    output wire [`IJ2_TMSG_W-1:0] t2_tile_data,

    // codestream output
    output wire [`IJ2_CS_DATA_W-1:0] m_cs_tdata,
    output wire [`IJ2_CS_KEEP_W-1:0] m_cs_tkeep,
    output wire m_cs_tlast,
    output wire [`IJ2_BAND_W-1:0] m_cs_tdest,
    output wire m_cs_tvalid,
    input wire m_cs_tready,

    // slots, frames and re-encoding
    output wire cs_slot_free,
    output wire [`IJ2_DESC_SLOT_W-1:0] cs_free_slot,
    output wire cs_eoc_valid,
    output wire [`IJ2_BAND_W-1:0] cs_eoc_band,
    output wire cs_eoc_bank,
    output wire cs_reenc_valid,
    input wire cs_reenc_ready,
    output wire [`IJ2_DESC_W-1:0] cs_reenc_data,
    input wire disp_reenc_done,

    // zero passes for a block that failed after its re-encode, and the replay mark for tier-2
    output wire cs_zero_valid,
    input wire cs_zero_ready,
    output wire [`IJ2_DESC_W-1:0] cs_zero_data,
    input wire pcrd_zero_done,
    output wire t2_replay_valid,
    output wire [`IJ2_DESC_SLOT_W-1:0] t2_replay_slot,

    // budgeted tiles to allocate again after a block got zero passes
    output wire cs_realloc_valid,
    input wire cs_realloc_ready,
    output wire [`IJ2_DESC_W-1:0] cs_realloc_data,

    // memory read port
    output wire mem_ar_valid,
    input wire mem_ar_ready,
    output wire [`IJ2_ADDR_W-1:0] mem_ar_addr,
    output wire [`IJ2_LEN_W-1:0] mem_ar_len,
    input wire mem_r_valid,
    input wire [`IJ2_DATA_W-1:0] mem_r_data,
    input wire mem_r_last,
    input wire mem_r_err,

    // memory write port
    output wire mem_aw_valid,
    input wire mem_aw_ready,
    output wire [`IJ2_ADDR_W-1:0] mem_aw_addr,
    output wire [`IJ2_LEN_W-1:0] mem_aw_len,
    output wire mem_w_valid,
    input wire mem_w_ready,
    output wire [`IJ2_DATA_W-1:0] mem_w_data,
    output wire [`IJ2_STRB_W-1:0] mem_w_strb,
    output wire mem_w_last,
    input wire mem_b_valid,
    input wire mem_b_err,

    // events
    output wire ev_valid,
    input wire ev_ready,
    output wire [`IJ2_EV_W-1:0] ev_data,
    output wire [`IJ2_NCOR-1:0] cor
);

  `include "ij2_defs.vh"
  `include "ij2_cs_states.vh"

  localparam K_W = IJ2_DESC_BLK_W;

  wire [IJ2_CS_STATE_W-1:0] state_q;
  wire [IJ2_CS_STATE_W-1:0] state_d;
  wire state_cor;
  wire tile_cor;
  wire tile_unc;
  wire block_cor;
  wire block_unc;
  wire wr_state_cor;
  wire replay_cor;
  wire replay_unc;

  // tile
  wire [IJ2_TMSG_W-1:0] tile_q;
  wire [IJ2_CFG_W-1:0] cfg_tile;
  wire [IJ2_ADDR_W-1:0] slot_addr_q;
  wire [IJ2_ADDR_W-1:0] tp_base_q;
  wire [IJ2_ADDR_W-1:0] cw_base_q;
  wire first_tile_q;
  wire last_tile_q;
  wire [IJ2_CS_INDEX_W-1:0] index_q;
  wire [IJ2_CS_OFF_W-1:0] staged_q;
  wire [IJ2_CS_OFF_W-1:0] area_size_q;
  wire [IJ2_ADDR_W:0] area_end_q;
  wire readback_start;
  wire readback_bad;
  wire com_more;
  wire [IJ2_CS_OFF_W-1:0] seg_left;
  wire seg_some;
  wire seg_eight;
  wire seg_last;
  wire [IJ2_CS_LCOM_W-1:0] com_lcom;

  // spare-area rebuild
  wire spare_q;
  wire tp_lost_q;
  wire rebuild_go_q;
  wire [31:0] resume_q;
  wire out_step;
  wire out_pop;
  wire out_last;
  wire sent_bad;
  wire rb_retried;
  wire [IJ2_CS_BEAT_W-1:0] out_beat;
  wire prefix_match;
  wire rebuild_log;
  wire realloc_q;
  wire reemit_q;
  wire budgeted;
  wire realloc_left;
  wire realloc_none;
  wire realloc_taken;
  wire realloc_cor;
  wire recovery_queue_cor;
  wire zero_done_q;
  wire [IJ2_ADDR_W-1:0] tp_area;

  // body piece
  wire [K_W-1:0] body_k_q;
  wire [IJ2_ADDR_W-1:0] body_src_q;
  wire [19:0] body_left_q;
  wire body_err_q;
  wire body_out_q;
  wire body_past_q;
  wire body_fail;
  wire body_reenc;
  wire body_pop;
  wire piece_load;
  wire piece_valid_q;
  wire [63:0] piece_data_q;
  wire [3:0] piece_count_q;
  wire [31:0] piece_off_q;
  wire crc_lost_q;
  wire crc_ram_cor;

  // re-encoding
  wire desc_bad_q;
  wire retry_q;
  wire rewind_piece_q;
  wire reenc_used_q;
  wire [K_W-1:0] reenc_k_q;
  wire reenc_done_q;
  wire [31:0] rewind_off;
  wire rewind_ready;

  // byte packer
  wire [IJ2_CS_PACK_COUNT_W-1:0] pack_fill_q;
  wire pack_push;
  wire [IJ2_CS_PACK_W-1:0] pack_data;
  wire [IJ2_CS_PACK_COUNT_W-1:0] pack_count;
  wire pack_ready;
  wire pack_flush;
  wire wq_in_valid;
  wire wq_in_ready;
  wire [IJ2_DATA_W+IJ2_STRB_W-1:0] wq_in_data;
  wire [$clog2(IJ2_CS_QUEUE_DEPTH):0] wq_count;
  wire pack_code_cor;
  wire pack_code_unc;
  wire pack_vote_cor;

  // write side
  wire wr_flush_q;
  wire wr_in_burst;
  wire wr_aw_pending;
  wire [IJ2_CS_OUT_W-1:0] wr_out;
  wire wr_replay_idle;
  wire wr_data_retried;
  wire wr_area_drop;
  wire patch_done;
  wire patch_err;
  wire patch_retry;

  // Psot patch
  wire [IJ2_ADDR_W-1:0] patch_addr;
  wire [IJ2_CS_PATCH_W-1:0] patch_data;
  wire [IJ2_CS_PATCH_STRB_W-1:0] patch_strb;

  // reads
  wire [IJ2_CS_BEAT_W-1:0] rd_body_beats;
  wire reader_queue_cor;
  wire rd_idle;
  wire rd_drained;
  wire rq_out_valid;
  wire rq_out_ready;
  wire [IJ2_DATA_W:0] rq_out_data;

  // headers and tokens
  wire [IJ2_CS_INDEX_W-1:0] main_len;
  wire [IJ2_TK_TYPE_W-1:0] tk_type;
  wire [IJ2_TK_PAYLOAD_W-1:0] tk_payload;
  wire tk_take;

  assign cfg_tile = cfg_frame[tile_q[IJ2_TMSG_BANK_LSB]*IJ2_CFG_W+:IJ2_CFG_W];
  assign cs_free_slot = tile_q[IJ2_TMSG_SLOT_LSB+:IJ2_DESC_SLOT_W];
  assign budgeted = (cfg_tile[IJ2_CFG_RATE_LSB+:IJ2_CFG_RATE_W] != {IJ2_CFG_RATE_W{1'b0}});
  assign tk_type = t2_tk_data[IJ2_TK_PAYLOAD_W+:IJ2_TK_TYPE_W];
  assign tk_payload = t2_tk_data[IJ2_TK_PAYLOAD_W-1:0];
  assign t2_tk_ready = tk_take;

  // header, marker, padding, token and body bytes into the packer
  ij2_cs_feed u_feed (
      .state_q(state_q),
      .cfg_tile(cfg_tile),
      .tile_q(tile_q),
      .index_q(index_q),
      .main_len(main_len),
      .t2_tk_valid(t2_tk_valid),
      .tk_type(tk_type),
      .tk_payload(tk_payload),
      .com_lcom(com_lcom),
      .seg_some(seg_some),
      .seg_eight(seg_eight),
      .seg_left(seg_left),
      .piece_valid_q(piece_valid_q),
      .piece_data_q(piece_data_q),
      .piece_count_q(piece_count_q),
      .piece_load(piece_load),
      .body_pop(body_pop),
      .pack_ready(pack_ready),
      .pack_push(pack_push),
      .pack_data(pack_data),
      .pack_count(pack_count),
      .pack_flush(pack_flush),
      .out_pop(out_pop),
      .rq_out_valid(rq_out_valid),
      .rq_out_ready(rq_out_ready)
  );

  // tile registers, padding, Psot bytes, slot free and EOC
  ij2_cs_tile u_tile (
      .clk(clk),
      .rst_n(rst_n),
      .state_q(state_q),
      .state_d(state_d),
      .cfg_glb(cfg_glb),
      .cfg_tile(cfg_tile),
      .t2_tk_valid(t2_tk_valid),
      .tk_type(tk_type),
      .tk_payload(tk_payload),
      .pack_ready(pack_ready),
      .tk_take(tk_take),
      .tile_q(tile_q),
      .body_k_q(body_k_q),
      .tile_cor(tile_cor),
      .tile_unc(tile_unc),
      .block_cor(block_cor),
      .block_unc(block_unc),
      .main_len(main_len),
      .pack_push(pack_push),
      .pack_count(pack_count),
      .pack_fill_q(pack_fill_q),
      .wq_in_valid(wq_in_valid),
      .wq_in_ready(wq_in_ready),
      .rewind_ready(rewind_ready),
      .rewind_off(rewind_off),
      .cs_reenc_ready(cs_reenc_ready),
      .rd_drained(rd_drained),
      .rq_out_valid(rq_out_valid),
      .tp_area(tp_area),
      .spare_q(spare_q),
      .index_q(index_q),
      .staged_q(staged_q),
      .wr_flush_q(wr_flush_q),
      .slot_addr_q(slot_addr_q),
      .tp_base_q(tp_base_q),
      .cw_base_q(cw_base_q),
      .patch_addr(patch_addr),
      .patch_data(patch_data),
      .patch_strb(patch_strb),
      .area_size_q(area_size_q),
      .area_end_q(area_end_q),
      .first_tile_q(first_tile_q),
      .last_tile_q(last_tile_q),
      .com_more(com_more),
      .seg_left(seg_left),
      .seg_some(seg_some),
      .seg_eight(seg_eight),
      .seg_last(seg_last),
      .com_lcom(com_lcom),
      .cs_slot_free(cs_slot_free),
      .cs_eoc_valid(cs_eoc_valid),
      .cs_eoc_band(cs_eoc_band),
      .cs_eoc_bank(cs_eoc_bank)
  );

  wire writer_queue_cor;
  wire writer_queue_unc;

  ij2_cs_wr #(
      .ADDR_W  (IJ2_ADDR_W),
      .DATA_W  (IJ2_DATA_W),
      .STRB_W  (IJ2_STRB_W),
      .LEN_W   (IJ2_LEN_W),
      .OUT_W   (IJ2_CS_OUT_W),
      .WQ_DEPTH(IJ2_CS_QUEUE_DEPTH)
  ) u_writer (
      .clk(clk),
      .rst_n(rst_n),
      .beat_valid(wq_in_valid),
      .beat_ready(wq_in_ready),
      .beat_data(wq_in_data),
      .beat_count(wq_count),
      .flush(wr_flush_q),
      .start(state_q == S_SETUP1),
      .start_addr(tp_area),
      .rewind(rewind_ready),
      .rewind_addr(tp_base_q + {rewind_off[31:4], 4'd0}),
      .area_end(area_end_q),
      .patch(state_q == S_PATCH),
      .patch_wait(state_q == S_PATCH_WAIT),
      .patch_clear(state_q == S_DRAIN),
      .patch_addr(patch_addr),
      .patch_data(patch_data),
      .patch_strb(patch_strb),
      .patch_done(patch_done),
      .patch_err(patch_err),
      .patch_retry(patch_retry),
      .wr_in_burst(wr_in_burst),
      .wr_aw_pending(wr_aw_pending),
      .wr_out(wr_out),
      .replay_idle(wr_replay_idle),
      .data_retried(wr_data_retried),
      .area_drop(wr_area_drop),
      .replay_cor(replay_cor),
      .replay_unc(replay_unc),
      .state_cor(wr_state_cor),
      .mem_aw_valid(mem_aw_valid),
      .mem_aw_ready(mem_aw_ready),
      .mem_aw_addr(mem_aw_addr),
      .mem_aw_len(mem_aw_len),
      .mem_w_valid(mem_w_valid),
      .mem_w_ready(mem_w_ready),
      .mem_w_data(mem_w_data),
      .mem_w_strb(mem_w_strb),
      .mem_w_last(mem_w_last),
      .mem_b_valid(mem_b_valid),
      .mem_b_err(mem_b_err),
      .queue_cor(writer_queue_cor),
      .queue_unc(writer_queue_unc)
  );

  // codeword, descriptor and read-back reads, and the output
  ij2_cs_back u_back (
      .clk(clk),
      .rst_n(rst_n),
      .state_q(state_q),
      .state_d(state_d),
      .cfg_glb(cfg_glb),
      .tile_q(tile_q),
      .slot_addr_q(slot_addr_q),
      .tp_base_q(tp_base_q),
      .staged_q(staged_q),
      .body_src_q(body_src_q),
      .rd_body_beats(rd_body_beats),
      .body_k_q(body_k_q),
      .spare_q(spare_q),
      .resume_q(resume_q),
      .area_size_q(area_size_q),
      .wr_out(wr_out),
      .patch_err(patch_err),
      .patch_retry(patch_retry),
      .rd_idle(rd_idle),
      .rd_drained(rd_drained),
      .rq_out_valid(rq_out_valid),
      .rq_out_ready(rq_out_ready),
      .rq_out_data(rq_out_data),
      .readback_start(readback_start),
      .out_pop(out_pop),
      .out_step(out_step),
      .out_last(out_last),
      .readback_bad(readback_bad),
      .sent_bad(sent_bad),
      .rb_retried(rb_retried),
      .out_beat(out_beat),
      .rebuild_log(rebuild_log),
      .prefix_match(prefix_match),
      .mem_ar_valid(mem_ar_valid),
      .mem_ar_ready(mem_ar_ready),
      .mem_ar_addr(mem_ar_addr),
      .mem_ar_len(mem_ar_len),
      .mem_r_valid(mem_r_valid),
      .mem_r_data(mem_r_data),
      .mem_r_last(mem_r_last),
      .mem_r_err(mem_r_err),
      .m_cs_tdata(m_cs_tdata),
      .m_cs_tkeep(m_cs_tkeep),
      .m_cs_tlast(m_cs_tlast),
      .m_cs_tdest(m_cs_tdest),
      .m_cs_tvalid(m_cs_tvalid),
      .m_cs_tready(m_cs_tready),
      .queue_cor(reader_queue_cor)
  );

  // tile-part sequencer
  ij2_cs_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .state_q(state_q),
      .state_d(state_d),
      .state_cor(state_cor),
      .tk_take(tk_take),
      .tk_type(tk_type),
      .tk_payload(tk_payload),
      .first_tile_q(first_tile_q),
      .last_tile_q(last_tile_q),
      .index_q(index_q),
      .main_len(main_len),
      .com_more(com_more),
      .seg_some(seg_some),
      .seg_last(seg_last),
      .pack_push(pack_push),
      .pack_ready(pack_ready),
      .pack_fill_q(pack_fill_q),
      .wq_in_valid(wq_in_valid),
      .wq_in_ready(wq_in_ready),
      .wq_count(wq_count),
      .wr_in_burst(wr_in_burst),
      .wr_aw_pending(wr_aw_pending),
      .wr_out(wr_out),
      .wr_replay_idle(wr_replay_idle),
      .patch_done(patch_done),
      .patch_err(patch_err),
      .patch_retry(patch_retry),
      .rewind_ready(rewind_ready),
      .rewind_piece_q(rewind_piece_q),
      .body_left_q(body_left_q),
      .piece_valid_q(piece_valid_q),
      .body_fail(body_fail),
      .retry_q(retry_q),
      .desc_bad_q(desc_bad_q),
      .cs_reenc_ready(cs_reenc_ready),
      .reenc_done_q(reenc_done_q),
      .cs_zero_ready(cs_zero_ready),
      .zero_done_q(zero_done_q),
      .rd_idle(rd_idle),
      .rd_drained(rd_drained),
      .rq_out_valid(rq_out_valid),
      .readback_bad(readback_bad),
      .out_step(out_step),
      .out_last(out_last),
      .spare_q(spare_q),
      .tp_lost_q(tp_lost_q),
      .realloc_q(realloc_q),
      .reemit_q(reemit_q),
      .budget_q(budgeted),
      .realloc_left(realloc_left),
      .realloc_none(realloc_none),
      .realloc_taken(realloc_taken),
      .rebuild_go_q(rebuild_go_q),
      .t2_tile_ready(t2_tile_ready)
  );

  // body copy and its CRC check
  ij2_cs_body u_body (
      .clk(clk),
      .rst_n(rst_n),
      .state_q(state_q),
      .cfg_glb(cfg_glb),
      .cw_base_q(cw_base_q),
      .body_k_q(body_k_q),
      .spare_q(spare_q),
      .staged_q(staged_q),
      .area_size_q(area_size_q),
      .tk_take(tk_take),
      .tk_type(tk_type),
      .tk_payload(tk_payload),
      .rq_out_valid(rq_out_valid),
      .rq_out_data(rq_out_data),
      .body_pop(body_pop),
      .body_src_q(body_src_q),
      .rd_body_beats(rd_body_beats),
      .pack_ready(pack_ready),
      .pack_push(pack_push),
      .piece_load(piece_load),
      .piece_valid_q(piece_valid_q),
      .piece_data_q(piece_data_q),
      .piece_count_q(piece_count_q),
      .body_left_q(body_left_q),
      .reenc_used_q(reenc_used_q),
      .reenc_k_q(reenc_k_q),
      .body_err_q(body_err_q),
      .body_out_q(body_out_q),
      .body_past_q(body_past_q),
      .crc_lost_q(crc_lost_q),
      .body_fail(body_fail),
      .body_reenc(body_reenc),
      .crc_ram_cor(crc_ram_cor)
  );

  // byte packer
  ij2_cs_pack u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .state_q(state_q),
      .pack_push(pack_push),
      .pack_data(pack_data),
      .pack_count(pack_count),
      .pack_flush(pack_flush),
      .pack_ready(pack_ready),
      .pack_fill_q(pack_fill_q),
      .wq_in_valid(wq_in_valid),
      .wq_in_ready(wq_in_ready),
      .wq_in_data(wq_in_data),
      .wq_count(wq_count),
      .wr_in_burst(wr_in_burst),
      .wr_aw_pending(wr_aw_pending),
      .tk_take(tk_take),
      .tk_type(tk_type),
      .tk_payload(tk_payload),
      .staged_q(staged_q),
      .rewind_piece_q(rewind_piece_q),
      .rewind_ready(rewind_ready),
      .rewind_off(rewind_off),
      .piece_off_q(piece_off_q),
      .code_cor(pack_code_cor),
      .code_unc(pack_code_unc),
      .vote_cor(pack_vote_cor)
  );

  // re-encode, spare-area rebuild and event log
  ij2_cs_recovery u_recovery (
      .clk(clk),
      .rst_n(rst_n),
      .state_q(state_q),
      .cfg_glb(cfg_glb),
      .budgeted(budgeted),
      .tile_q(tile_q),
      .slot_addr_q(slot_addr_q),
      .tile_unc(tile_unc),
      .block_unc(block_unc),
      .tk_take(tk_take),
      .tk_type(tk_type),
      .tk_payload(tk_payload),
      .body_k_q(body_k_q),
      .body_reenc(body_reenc),
      .body_err_q(body_err_q),
      .body_out_q(body_out_q),
      .body_past_q(body_past_q),
      .crc_lost_q(crc_lost_q),
      .piece_off_q(piece_off_q),
      .rewind_ready(rewind_ready),
      .rq_out_valid(rq_out_valid),
      .rq_out_data(rq_out_data),
      .rd_drained(rd_drained),
      .mem_b_valid(mem_b_valid),
      .mem_b_err(mem_b_err),
      .wr_data_retried(wr_data_retried),
      .area_drop(wr_area_drop),
      .replay_unc(replay_unc),
      .writer_queue_unc(writer_queue_unc),
      .pack_code_unc(pack_code_unc),
      .wr_out(wr_out),
      .patch_err(patch_err),
      .patch_retry(patch_retry),
      .readback_start(readback_start),
      .readback_bad(readback_bad),
      .rb_retried(rb_retried),
      .sent_bad(sent_bad),
      .out_beat(out_beat),
      .rebuild_log(rebuild_log),
      .prefix_match(prefix_match),
      .rewind_piece_q(rewind_piece_q),
      .reenc_used_q(reenc_used_q),
      .reenc_done_q(reenc_done_q),
      .retry_q(retry_q),
      .desc_bad_q(desc_bad_q),
      .reenc_k_q(reenc_k_q),
      .cs_reenc_valid(cs_reenc_valid),
      .cs_reenc_ready(cs_reenc_ready),
      .cs_reenc_data(cs_reenc_data),
      .disp_reenc_done(disp_reenc_done),
      .spare_q(spare_q),
      .tp_lost_q(tp_lost_q),
      .rebuild_go_q(rebuild_go_q),
      .resume_q(resume_q),
      .realloc_q(realloc_q),
      .reemit_q(reemit_q),
      .zero_done_q(zero_done_q),
      .tp_area(tp_area),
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
      .cs_realloc_valid(cs_realloc_valid),
      .cs_realloc_ready(cs_realloc_ready),
      .cs_realloc_data(cs_realloc_data),
      .realloc_left(realloc_left),
      .realloc_none(realloc_none),
      .realloc_taken(realloc_taken),
      .ev_valid(ev_valid),
      .ev_ready(ev_ready),
      .ev_data(ev_data),
      .realloc_cor(realloc_cor),
      .queue_cor(recovery_queue_cor)
  );

  // gather queue errors
  wire queue_cor = recovery_queue_cor | writer_queue_cor | reader_queue_cor;

  assign cor = {{(IJ2_NCOR - IJ2_COR_VOTE - 1) {1'b0}},
      state_cor | wr_state_cor | tile_cor | block_cor | realloc_cor | pack_vote_cor,
      {(IJ2_COR_VOTE - IJ2_COR_T2 - 1) {1'b0}}, crc_ram_cor | replay_cor | queue_cor | pack_code_cor,
      {IJ2_COR_T2{1'b0}}};

  // Fields and status this unit leaves unused, gathered for the linter.
  wire unused_inputs = &{1'b0, body_src_q[3:0]};

endmodule
