// Tier-2 packet coding

`include "ij2_widths.vh"

module ij2_t2_packet (
    input wire clk,
    input wire rst_n,

    // tile message and settings
    input wire tile_accept,
    input wire tile_mode,
    input wire [`IJ2_TMSG_W-1:0] tile_msg,
    input wire [`IJ2_CFG_W-1:0] cfg_in,
    input wire [`IJ2_CFG_W-1:0] cfg_tile,
    input wire [`IJ2_GLB_W-1:0] cfg_glb,
    input wire vote_unc,

    // subband geometry and failed block lookup
    output wire geom_start,
    input wire geom_busy,
    input wire geom_done,
    output wire [`IJ2_SB_IDX_W-1:0] geom_sel,
    input wire [5:0] geom_nbx,
    input wire [5:0] geom_nby,
    input wire [`IJ2_DESC_BLK_W-1:0] geom_base,
    input wire [`IJ2_SB_IDX_W-1:0] locate_sel,
    input wire locate_idle,
    input wire locate_pre_done,

    // record reader jobs and results
    output wire rec_start,
    output wire rec_packet_mode,
    output wire [`IJ2_ADDR_W-1:0] rec_base_q,
    output wire [`IJ2_DESC_BLK_W-1:0] rec_k_first,
    output wire [`IJ2_DESC_BLK_W:0] rec_k_count,
    input wire rec_done,
    input wire rec_valid,
    input wire [`IJ2_DESC_BLK_W-1:0] rec_k,
    input wire rec_err,
    input wire [`IJ2_ZBP_W-1:0] rec_zbp,
    input wire [3:0] rec_first,
    input wire [2:0] rec_last,
    input wire [`IJ2_RES_NPASS_W-1:0] rec_prev_pass,
    input wire [`IJ2_RES_NPASS_W-1:0] rec_cur_pass,
    input wire [`IJ2_RES_LEN_W-1:0] rec_prev_len,
    input wire [`IJ2_RES_LEN_W-1:0] rec_cur_len,
    input wire [`IJ2_CRC_W-1:0] rec_crc,
    output wire any_err_q,

    // pass lengths
    input wire seg_read_done,
    input wire seg_err,
    input wire [`IJ2_RES_LEN_W-1:0] seg_max,
    input wire seg_last,
    input wire [`IJ2_RES_LEN_W-1:0] seg_item,
    input wire seg_rd_valid,
    input wire seg_unc,

    // closing record and faults
    input wire close_known,
    input wire close_dirty,
    input wire [`IJ2_PKT_W-1:0] close_at,
    input wire close_write_done,
    input wire close_vote_unc,
    input wire fault_close,
    input wire queue_rewind,
    input wire ram_unc,

    // memory handshakes
    input wire mem_ar_ready,
    input wire mem_r_valid,
    input wire mem_b_valid,

    // tokens and size replies
    output wire t2_tk_valid,
    input wire t2_tk_ready,
    output wire [`IJ2_TK_W-1:0] t2_tk_data,
    output wire t2_size_valid,
    output wire [`IJ2_SIZE_W-1:0] t2_size_bytes,

    // sequencer state and current block
    output wire [`IJ2_T2_STATE_W-1:0] state_q,
    output wire [`IJ2_PKT_W-1:0] pkt_q,
    output wire [`IJ2_LAYER_W-1:0] layer_q,
    output wire [`IJ2_LEVEL_W-1:0] res_q,
    output wire [`IJ2_SB_IDX_W-1:0] sb_q,
    output wire [`IJ2_DESC_BLK_W-1:0] k_q,
    output wire closed_q,
    output wire vote_logged_q,
    output wire vote_live,
    output wire state_unc,
    output wire [`IJ2_LEVEL_W-1:0] levels_q,
    output wire [`IJ2_NLAYER_W-1:0] layers_q,
    output wire [11:0] tile_w_q,
    output wire [11:0] tile_h_q,
    output wire [`IJ2_RES_NPASS_W-1:0] prev_pass,
    output wire [`IJ2_RES_LEN_W-1:0] prev_len,
    output wire [`IJ2_RES_NPASS_W-1:0] np_q,
    output wire item_ready,

    // RAM, queue and voter errors
    output wire node_rd_valid,
    output wire node_unc,
    output wire node_cor,
    output wire ent_rd_valid,
    output wire ent_unc,
    output wire ent_cor,
    output wire items_queue_unc,
    output wire items_queue_cor,
    output wire hdr_queue_unc,
    output wire hdr_queue_cor,
    output wire token_note,
    output wire [`IJ2_T2_NOTE_W-1:0] token_note_detail,
    output wire seq_vote_err,
    output wire hdr_vote_err
);

  `include "ij2_defs.vh"
  `include "ij2_t2_states.vh"

  localparam K_W = IJ2_DESC_BLK_W;
  localparam PASS_W = IJ2_RES_NPASS_W;
  localparam LEN_W = IJ2_RES_LEN_W;

  // tag-tree node word, leaves also hold the block state
  localparam N_IV = 0;
  localparam NODE_W = IJ2_T2_NODE_W;

  // packet buffer entry: one block of the current packet
  localparam E_CUR_LEN = 32;
  localparam E_PREV_LEN = E_CUR_LEN + LEN_W;
  localparam E_CUR_PASS = E_PREV_LEN + LEN_W;
  localparam E_PREV_PASS = E_CUR_PASS + PASS_W;
  localparam ENT_W = E_PREV_PASS + PASS_W;

  // packet position and flags
  wire [3:0] bx_q;
  wire [3:0] by_q;
  wire [K_W-1:0] kbase_q;
  wire [K_W-1:0] kend_q;
  wire [IJ2_PKT_W-1:0] tok_pkt;
  wire [IJ2_LAYER_W-1:0] tok_layer;
  wire [IJ2_LEVEL_W-1:0] tok_res;
  wire size_mode_q;
  wire presize_q;

  // tile settings
  wire prog_q;
  wire sop_q;
  wire eph_q;
  wire termall_q;

  // packet fetch and subband
  wire any_np_q;
  wire [1:0] fetch_pipe_q;
  wire empty_q;
  wire [IJ2_SB_IDX_W-1:0] sb_last_q;
  wire [4:0] nbx_q;
  wire [4:0] nby_q;
  wire [K_W-1:0] sb_base_q;
  wire [2:0] root_q;
  wire [2:0] geom_root;

  // tag-tree build
  wire [2:0] bl_level_q;
  wire [3:0] bl_px_q;
  wire [3:0] bl_py_q;
  wire [2:0] bl_child_q;
  wire [2:0] bl_pend_q;
  wire [3:0] level_w;
  wire [3:0] level_h;

  // block coding
  wire [ENT_W-1:0] ent_q;
  wire [NODE_W-1:0] leaf_q;
  wire [NODE_W-1:0] node_q;
  wire walk_tree_q;
  wire [2:0] walk_level_q;
  wire [5:0] walk_carry_q;
  wire [LEN_W-1:0] seg_len_q;
  wire [2:0] lg_q;
  wire [4:0] grow_q;
  wire [4:0] lblock_new_q;
  wire [2:0] raw_index_q;
  wire [PASS_W-1:0] ent_np;
  wire incl_before;
  wire body_in;
  wire [5:0] walk_new_low;
  wire [5:0] walk_bits;
  wire [NODE_W-1:0] walk_node;
  wire [4:0] len_bits;
  wire [2:0] np_log2;
  wire [4:0] seg_max_bits;

  // RAM read data
  wire [NODE_W-1:0] node_rdata;
  wire [ENT_W-1:0] ent_rdata;

  // header writer and tokens
  wire raw_ready;
  wire hdr_byte;
  wire hdr_idle;
  wire fsm_tok_ready;
  wire tok_idle;

  // size count
  wire [IJ2_SIZE_W-1:0] tile_size;
  wire pad;
  wire pad_in;
  wire size_last;

  ij2_t2_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .tile_accept(tile_accept),
      .tile_mode(tile_mode),
      .pad_in(pad_in),
      .tile_blocks(tile_msg[IJ2_TMSG_NBLK_LSB+:K_W]),
      .levels(levels_q),
      .layers(layers_q),
      .prog(prog_q),
      .sop(sop_q),
      .eph(eph_q),
      .termall(termall_q),
      .vote_unc(vote_unc),
      .geom_done(geom_done),
      .geom_busy(geom_busy),
      .geom_nbx(geom_nbx),
      .geom_nby(geom_nby),
      .geom_base(geom_base),
      .geom_root(geom_root),
      .rec_done(rec_done),
      .pre_done(locate_pre_done),
      .locate_idle(locate_idle),
      .fetch_pipe(fetch_pipe_q),
      .bl_child(bl_child_q),
      .bl_pend(bl_pend_q),
      .bl_px(bl_px_q),
      .bl_py(bl_py_q),
      .bl_level(bl_level_q),
      .level_w(level_w),
      .level_h(level_h),
      .root(root_q),
      .node_rd_valid(node_rd_valid),
      .node_unc(node_unc),
      .ent_unc(ent_unc),
      .any_np(any_np_q),
      .sb_last(sb_last_q),
      .nbx(nbx_q),
      .nby(nby_q),
      .incl_before(incl_before),
      .has_passes(ent_np != {PASS_W{1'b0}}),
      .body_in(body_in),
      .empty(empty_q),
      .walk_idle(walk_bits == 6'd0),
      .walk_level(walk_level_q),
      .walk_tree(walk_tree_q),
      .leaf_incl(leaf_q[N_IV+:4]),
      .seg_read_done(seg_read_done),
      .seg_err(seg_err),
      .seg_last(seg_last),
      .seg_rd_valid(seg_rd_valid),
      .seg_unc(seg_unc),
      .item_ready(item_ready),
      .hdr_idle(hdr_idle),
      .raw_ready(raw_ready),
      .raw_index(raw_index_q),
      .fsm_tok_ready(fsm_tok_ready),
      .tok_idle(tok_idle),
      .size_last(size_last),
      .close_known(close_known),
      .close_dirty(close_dirty),
      .close_at(close_at),
      .close_write_done(close_write_done),
      .close_vote_unc(close_vote_unc),
      .fault_close(fault_close),
      .queue_rewind(queue_rewind),
      .mem_ar_ready(mem_ar_ready),
      .mem_r_valid(mem_r_valid),
      .mem_b_valid(mem_b_valid),
      .state_q(state_q),
      .pkt_q(pkt_q),
      .layer_q(layer_q),
      .res_q(res_q),
      .sb_q(sb_q),
      .k_q(k_q),
      .bx_q(bx_q),
      .by_q(by_q),
      .kbase_q(kbase_q),
      .kend_q(kend_q),
      .tok_pkt(tok_pkt),
      .tok_layer(tok_layer),
      .tok_res(tok_res),
      .closed_q(closed_q),
      .vote_logged_q(vote_logged_q),
      .size_mode_q(size_mode_q),
      .presize_q(presize_q),
      .vote_live(vote_live),
      .state_unc(state_unc),
      .vote_err(seq_vote_err)
  );

  // packet bytes and size replies
  ij2_t2_size u_size (
      .clk(clk),
      .rst_n(rst_n),
      .state(state_q),
      .cfg_in(cfg_in),
      .layer(layer_q),
      .layers(layers_q),
      .presize(presize_q),
      .close_dirty(close_dirty),
      .fsm_tok_ready(fsm_tok_ready),
      .hdr_byte(hdr_byte),
      .body_valid(state_q == S_D_EMIT && body_in && fsm_tok_ready),
      .body_len(ent_q[E_CUR_LEN+:LEN_W] - ent_q[E_PREV_LEN+:LEN_W]),
      .pad_in(pad_in),
      .pad(pad),
      .tile_size(tile_size),
      .size_last(size_last),
      .t2_size_valid(t2_size_valid),
      .t2_size_bytes(t2_size_bytes)
  );

  // block state of the current entry
  assign ent_np = ent_q[E_CUR_PASS+:PASS_W] - ent_q[E_PREV_PASS+:PASS_W];
  assign body_in = (ent_np != {PASS_W{1'b0}}) && ({1'b0, leaf_q[N_IV+:4]} <= {2'b0, layer_q});
  assign incl_before = {1'b0, leaf_q[N_IV+:4]} < {2'b0, layer_q};
  assign prev_pass = ent_q[E_PREV_PASS+:PASS_W];
  assign prev_len = ent_q[E_PREV_LEN+:LEN_W];

  // tile settings and block coding registers
  ij2_t2_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_in(cfg_in),
      .cfg_tile(cfg_tile),
      .closed_q(closed_q),
      .ent_np(ent_np),
      .ent_rdata(ent_rdata),
      .geom_base(geom_base),
      .geom_busy(geom_busy),
      .geom_done(geom_done),
      .geom_nbx(geom_nbx),
      .geom_nby(geom_nby),
      .geom_root(geom_root),
      .item_ready(item_ready),
      .kbase_q(kbase_q),
      .kend_q(kend_q),
      .layer_q(layer_q),
      .len_bits(len_bits),
      .locate_sel(locate_sel),
      .node_rdata(node_rdata),
      .np_log2(np_log2),
      .raw_ready(raw_ready),
      .rec_cur_pass(rec_cur_pass),
      .rec_err(rec_err),
      .rec_prev_pass(rec_prev_pass),
      .rec_valid(rec_valid),
      .res_q(res_q),
      .sb_q(sb_q),
      .seg_max_bits(seg_max_bits),
      .state_q(state_q),
      .tile_msg(tile_msg),
      .walk_bits(walk_bits),
      .walk_new_low(walk_new_low),
      .walk_node(walk_node),
      .cfg_glb(cfg_glb),
      .any_err_q(any_err_q),
      .any_np_q(any_np_q),
      .empty_q(empty_q),
      .ent_q(ent_q),
      .eph_q(eph_q),
      .fetch_pipe_q(fetch_pipe_q),
      .geom_sel(geom_sel),
      .geom_start(geom_start),
      .grow_q(grow_q),
      .layers_q(layers_q),
      .lblock_new_q(lblock_new_q),
      .leaf_q(leaf_q),
      .levels_q(levels_q),
      .lg_q(lg_q),
      .nbx_q(nbx_q),
      .nby_q(nby_q),
      .node_q(node_q),
      .np_q(np_q),
      .prog_q(prog_q),
      .raw_index_q(raw_index_q),
      .rec_base_q(rec_base_q),
      .rec_k_count(rec_k_count),
      .rec_k_first(rec_k_first),
      .rec_packet_mode(rec_packet_mode),
      .rec_start(rec_start),
      .root_q(root_q),
      .sb_base_q(sb_base_q),
      .sb_last_q(sb_last_q),
      .seg_len_q(seg_len_q),
      .sop_q(sop_q),
      .termall_q(termall_q),
      .tile_h_q(tile_h_q),
      .tile_w_q(tile_w_q),
      .walk_carry_q(walk_carry_q),
      .walk_level_q(walk_level_q),
      .walk_tree_q(walk_tree_q)
  );

  // tag-tree build, node RAM and packet buffer
  ij2_t2_store u_store (
      .clk(clk),
      .rst_n(rst_n),
      .bx_q(bx_q),
      .by_q(by_q),
      .empty_q(empty_q),
      .geom_nbx(geom_nbx),
      .geom_nby(geom_nby),
      .item_ready(item_ready),
      .k_q(k_q),
      .kbase_q(kbase_q),
      .kend_q(kend_q),
      .layers_q(layers_q),
      .leaf_q(leaf_q),
      .nbx_q(nbx_q),
      .nby_q(nby_q),
      .rec_crc(rec_crc),
      .rec_cur_len(rec_cur_len),
      .rec_cur_pass(rec_cur_pass),
      .rec_err(rec_err),
      .rec_first(rec_first),
      .rec_k(rec_k),
      .rec_last(rec_last),
      .rec_prev_len(rec_prev_len),
      .rec_prev_pass(rec_prev_pass),
      .rec_valid(rec_valid),
      .rec_zbp(rec_zbp),
      .sb_base_q(sb_base_q),
      .sb_q(sb_q),
      .state_q(state_q),
      .walk_bits(walk_bits),
      .walk_level_q(walk_level_q),
      .walk_node(walk_node),
      .bl_child_q(bl_child_q),
      .bl_level_q(bl_level_q),
      .bl_pend_q(bl_pend_q),
      .bl_px_q(bl_px_q),
      .bl_py_q(bl_py_q),
      .ent_cor(ent_cor),
      .ent_rd_valid(ent_rd_valid),
      .ent_rdata(ent_rdata),
      .ent_unc(ent_unc),
      .geom_root(geom_root),
      .level_h(level_h),
      .level_w(level_w),
      .node_cor(node_cor),
      .node_rd_valid(node_rd_valid),
      .node_rdata(node_rdata),
      .node_unc(node_unc)
  );

  // header coding, bit writer and token queue
  ij2_t2_header u_header (
      .clk(clk),
      .rst_n(rst_n),
      .any_np_q(any_np_q),
      .body_in(body_in),
      .close_dirty(close_dirty),
      .closed_q(closed_q),
      .ent_np(ent_np),
      .ent_q(ent_q),
      .grow_q(grow_q),
      .incl_before(incl_before),
      .k_q(k_q),
      .layer_q(layer_q),
      .lblock_new_q(lblock_new_q),
      .leaf_q(leaf_q),
      .lg_q(lg_q),
      .node_q(node_q),
      .node_rd_valid(node_rd_valid),
      .np_q(np_q),
      .pad(pad),
      .pkt_q(pkt_q),
      .presize_q(presize_q),
      .ram_unc(ram_unc),
      .raw_index_q(raw_index_q),
      .seg_err(seg_err),
      .seg_item(seg_item),
      .seg_len_q(seg_len_q),
      .seg_max(seg_max),
      .seg_rd_valid(seg_rd_valid),
      .seg_unc(seg_unc),
      .size_mode_q(size_mode_q),
      .state_q(state_q),
      .t2_tk_ready(t2_tk_ready),
      .tile_msg(tile_msg),
      .tile_size(tile_size),
      .tok_pkt(tok_pkt),
      .tok_layer(tok_layer),
      .tok_res(tok_res),
      .walk_carry_q(walk_carry_q),
      .walk_tree_q(walk_tree_q),
      .fsm_tok_ready(fsm_tok_ready),
      .tok_idle(tok_idle),
      .hdr_byte(hdr_byte),
      .hdr_idle(hdr_idle),
      .hdr_queue_cor(hdr_queue_cor),
      .hdr_queue_unc(hdr_queue_unc),
      .hdr_vote_err(hdr_vote_err),
      .item_ready(item_ready),
      .items_queue_cor(items_queue_cor),
      .items_queue_unc(items_queue_unc),
      .len_bits(len_bits),
      .np_log2(np_log2),
      .raw_ready(raw_ready),
      .seg_max_bits(seg_max_bits),
      .t2_tk_data(t2_tk_data),
      .t2_tk_valid(t2_tk_valid),
      .token_note(token_note),
      .token_note_detail(token_note_detail),
      .walk_bits(walk_bits),
      .walk_new_low(walk_new_low),
      .walk_node(walk_node)
  );

endmodule
