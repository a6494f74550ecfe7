// Tier-2 header coding, bit writer and token queue

`include "ij2_widths.vh"

module ij2_t2_header (
    input wire clk,
    input wire rst_n,
    input wire any_np_q,
    input wire body_in,
    input wire close_dirty,
    input wire closed_q,
    input wire [`IJ2_RES_NPASS_W-1:0] ent_np,
    input wire [`IJ2_T2_ENT_W-1:0] ent_q,
    input wire [`IJ2_T2_LBLOCK_W-1:0] grow_q,
    input wire incl_before,
    input wire [`IJ2_DESC_BLK_W-1:0] k_q,
    input wire [`IJ2_LAYER_W-1:0] layer_q,
    input wire [`IJ2_T2_LBLOCK_W-1:0] lblock_new_q,
    input wire [`IJ2_T2_NODE_W-1:0] leaf_q,
    input wire [`IJ2_T2_LOG2_W-1:0] lg_q,
    input wire [`IJ2_T2_NODE_W-1:0] node_q,
    input wire node_rd_valid,
    input wire [`IJ2_RES_NPASS_W-1:0] np_q,
    input wire pad,
    input wire [`IJ2_PKT_W-1:0] pkt_q,
    input wire presize_q,
    input wire ram_unc,
    input wire [`IJ2_LEVEL_W-1:0] raw_index_q,
    input wire [`IJ2_PKT_W-1:0] tok_pkt,
    input wire [`IJ2_LAYER_W-1:0] tok_layer,
    input wire [`IJ2_LEVEL_W-1:0] tok_res,
    input wire seg_err,
    input wire [`IJ2_RES_LEN_W-1:0] seg_item,
    input wire [`IJ2_RES_LEN_W-1:0] seg_len_q,
    input wire [`IJ2_RES_LEN_W-1:0] seg_max,
    input wire seg_rd_valid,
    input wire seg_unc,
    input wire size_mode_q,
    input wire [`IJ2_T2_STATE_W-1:0] state_q,
    input wire t2_tk_ready,
    input wire [`IJ2_TMSG_W-1:0] tile_msg,
    input wire [`IJ2_SIZE_W-1:0] tile_size,
    input wire [`IJ2_T2_TREE_W-1:0] walk_carry_q,
    input wire walk_tree_q,
    output wire fsm_tok_ready,
    output wire tok_idle,
    output wire hdr_byte,
    output wire hdr_idle,
    output wire hdr_queue_cor,
    output wire hdr_queue_unc,
    output wire hdr_vote_err,
    output wire item_ready,
    output wire items_queue_cor,
    output wire items_queue_unc,
    output wire [`IJ2_T2_LBLOCK_W-1:0] len_bits,
    output wire [`IJ2_T2_LOG2_W-1:0] np_log2,
    output wire raw_ready,
    output wire [`IJ2_T2_LBLOCK_W-1:0] seg_max_bits,
    output wire [`IJ2_TK_W-1:0] t2_tk_data,
    output wire t2_tk_valid,
    output wire token_note,
    output wire [`IJ2_T2_NOTE_W-1:0] token_note_detail,
    output wire [`IJ2_T2_ITEM_BITS_W-1:0] walk_bits,
    output wire [`IJ2_T2_TREE_W-1:0] walk_new_low,
    output wire [`IJ2_T2_NODE_W-1:0] walk_node
);

  `include "ij2_defs.vh"
  `include "ij2_t2_states.vh"

  localparam PASS_W = IJ2_RES_NPASS_W;
  localparam LEN_W = IJ2_RES_LEN_W;
  localparam E_CUR_LEN = 32;
  localparam E_PREV_LEN = E_CUR_LEN + LEN_W;
  localparam E_CUR_PASS = E_PREV_LEN + LEN_W;
  localparam E_PREV_PASS = E_CUR_PASS + PASS_W;
  localparam ENT_W = E_PREV_PASS + PASS_W;

  wire hdr_clear;
  wire [IJ2_TK_HDR_W-1:0] hdr_tok_bytes;
  wire [IJ2_TK_HDR_COUNT_W-1:0] hdr_tok_count;
  wire hdr_tok_ready;
  wire hdr_tok_valid;
  wire [IJ2_T2_ITEM_BITS_W-1:0] item_bits;
  wire item_flush;
  wire item_valid;
  wire [IJ2_T2_ITEM_W-1:0] item_value;
  wire pack_flush;
  wire [5:0] pass_bits;
  wire [31:0] pass_value;
  wire [IJ2_BYTE_W-1:0] raw_byte;
  wire raw_valid;
  wire walk_one;

  // tag-tree step and code words of the current block
  ij2_t2_code u_code (
      .tree(walk_tree_q),
      .node(node_q),
      .carry(walk_carry_q),
      .layer(layer_q),
      .np(np_q),
      .seg_len(seg_len_q),
      .seg_max(seg_max),
      .walk_node(walk_node),
      .walk_bits(walk_bits),
      .walk_one(walk_one),
      .walk_new_low(walk_new_low),
      .pass_value(pass_value),
      .pass_bits(pass_bits),
      .np_log2(np_log2),
      .len_bits(len_bits),
      .seg_max_bits(seg_max_bits)
  );

  // header bit writer
  ij2_t2_hdr u_hdr (
      .clk(clk),
      .rst_n(rst_n),
      .clear(hdr_clear),
      .emit(~size_mode_q),
      .item_valid(item_valid),
      .item_ready(item_ready),
      .item_value(item_value),
      .item_bits(item_bits),
      .item_flush(item_flush),
      .raw_valid(raw_valid),
      .raw_ready(raw_ready),
      .raw_byte(raw_byte),
      .pack_flush(pack_flush),
      .byte_valid(hdr_byte),
      .idle(hdr_idle),
      .tok_valid(hdr_tok_valid),
      .tok_ready(hdr_tok_ready),
      .tok_bytes(hdr_tok_bytes),
      .tok_count(hdr_tok_count),
      .vote_err(hdr_vote_err),
      .queue_cor(hdr_queue_cor),
      .queue_unc(hdr_queue_unc)
  );

  // header items, marker bytes and tokens
  ij2_t2_items #(
      .ENT_W(ENT_W)
  ) u_items (
      .clk(clk),
      .rst_n(rst_n),
      .state_q(state_q),
      .size_mode_q(size_mode_q),
      .presize_q(presize_q),
      .closed_q(closed_q),
      .close_dirty(close_dirty),
      .tile_msg(tile_msg),
      .tile_size(tile_size),
      .pad(pad),
      .pkt_q(pkt_q),
      .tok_pkt(tok_pkt),
      .tok_layer(tok_layer),
      .tok_res(tok_res),
      .layer_q(layer_q),
      .k_q(k_q),
      .raw_index_q(raw_index_q),
      .any_np_q(any_np_q),
      .leaf_q(leaf_q),
      .ent_q(ent_q),
      .ent_np(ent_np),
      .incl_before(incl_before),
      .body_in(body_in),
      .walk_bits(walk_bits),
      .walk_one(walk_one),
      .pass_bits(pass_bits),
      .pass_value(pass_value),
      .grow_q(grow_q),
      .lblock_new_q(lblock_new_q),
      .lg_q(lg_q),
      .seg_len_q(seg_len_q),
      .seg_item(seg_item),
      .node_rd_valid(node_rd_valid),
      .ram_unc(ram_unc),
      .seg_rd_valid(seg_rd_valid),
      .seg_unc(seg_unc),
      .seg_err(seg_err),
      .item_valid(item_valid),
      .item_value(item_value),
      .item_bits(item_bits),
      .item_flush(item_flush),
      .raw_valid(raw_valid),
      .raw_ready(raw_ready),
      .raw_byte(raw_byte),
      .pack_flush(pack_flush),
      .hdr_clear(hdr_clear),
      .hdr_idle(hdr_idle),
      .hdr_tok_valid(hdr_tok_valid),
      .hdr_tok_ready(hdr_tok_ready),
      .hdr_tok_bytes(hdr_tok_bytes),
      .hdr_tok_count(hdr_tok_count),
      .fsm_tok_ready(fsm_tok_ready),
      .tok_idle(tok_idle),
      .t2_tk_valid(t2_tk_valid),
      .t2_tk_ready(t2_tk_ready),
      .t2_tk_data(t2_tk_data),
      .queue_cor(items_queue_cor),
      .queue_unc(items_queue_unc),
      .token_note(token_note),
      .token_note_detail(token_note_detail)
  );

endmodule
