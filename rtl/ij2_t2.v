// Tier-2 packet builder

`include "ij2_widths.vh"

module ij2_t2 (
    input wire clk,
    input wire rst_n,

    // configuration
    input wire [`IJ2_NBANK*`IJ2_CFG_W-1:0] cfg_frame,
    input wire [`IJ2_GLB_W-1:0] cfg_glb,

    // allocated tiles, replays and size replies
    input wire pcrd_tile_valid,
    output wire pcrd_tile_ready,
    input wire [`IJ2_TMSG_W-1:0] pcrd_tile_data,
    input wire replay_valid,
    input wire [`IJ2_DESC_SLOT_W-1:0] replay_slot,
    output wire t2_size_valid,
    output wire [`IJ2_SIZE_W-1:0] t2_size_bytes,

    // tokens to the codestream unit
    output wire t2_tk_valid,
    input wire t2_tk_ready,
    output wire [`IJ2_TK_W-1:0] t2_tk_data,

    // memory read port
    output wire mem_ar_valid,
    input wire mem_ar_ready,
    output wire [`IJ2_ADDR_W-1:0] mem_ar_addr,
    output wire [`IJ2_LEN_W-1:0] mem_ar_len,
    input wire mem_r_valid,
    input wire [`IJ2_DATA_W-1:0] mem_r_data,
    input wire mem_r_last,
    input wire mem_r_err,

    // memory write port, closing-packet record only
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

  // sequencer state and position
  wire [IJ2_T2_STATE_W-1:0] state_q;
  wire [IJ2_PKT_W-1:0] pkt_q;
  wire [IJ2_LAYER_W-1:0] layer_q;
  wire [IJ2_LEVEL_W-1:0] res_q;
  wire [IJ2_SB_IDX_W-1:0] sb_q;
  wire [K_W-1:0] k_q;
  wire [3:0] bx_q;
  wire [3:0] by_q;
  wire [K_W-1:0] kbase_q;
  wire [K_W-1:0] kend_q;
  wire [IJ2_PKT_W-1:0] tok_pkt;
  wire [IJ2_LAYER_W-1:0] tok_layer;
  wire [IJ2_LEVEL_W-1:0] tok_res;
  wire closed_q;
  wire vote_logged_q;
  wire size_mode_q;
  wire presize_q;
  wire vote_live;
  wire state_unc;
  wire geom_vote_cor;
  wire geom_vote_unc;
  wire table_unc;
  wire seq_vote_err;
  wire fault_close;
  wire [IJ2_EV_CODE_W-1:0] close_cause;

  // tile settings
  wire [IJ2_TMSG_W-1:0] tile_msg;
  wire vote_cor;
  wire vote_unc;
  wire [IJ2_CFG_W-1:0] cfg_in;
  wire [IJ2_CFG_W-1:0] cfg_tile;
  wire [IJ2_LEVEL_W-1:0] levels_q;
  wire [IJ2_NLAYER_W-1:0] layers_q;
  wire prog_q;
  wire sop_q;
  wire eph_q;
  wire termall_q;
  wire [11:0] tile_w_q;
  wire [11:0] tile_h_q;
  wire [IJ2_ADDR_W-1:0] rec_base_q;
  // closing-packet record
  wire close_mode;
  wire [IJ2_ADDR_W-1:0] close_addr;
  wire close_known;
  wire close_dirty;
  wire [IJ2_PKT_W-1:0] close_at;
  wire close_bad;
  wire close_write_done;
  wire close_vote_cor;
  wire close_vote_unc;

  // packet fetch
  wire any_np_q;
  wire [1:0] fetch_pipe_q;
  wire any_err_q;
  wire empty_q;
  // subband of the current block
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
  // block coding
  wire [NODE_W-1:0] leaf_q;
  wire [ENT_W-1:0] ent_q;
  wire [NODE_W-1:0] node_q;
  wire walk_tree_q;
  wire [2:0] walk_level_q;
  wire [5:0] walk_carry_q;
  wire [PASS_W-1:0] np_q;
  wire [LEN_W-1:0] seg_len_q;
  wire [2:0] lg_q;
  wire [4:0] grow_q;
  wire [4:0] lblock_new_q;
  wire [2:0] raw_index_q;
  // size count
  wire [IJ2_SIZE_W-1:0] tile_size;
  wire pad;
  wire pad_in;
  wire size_last;

  // record reader
  wire rec_start;
  wire rec_packet_mode;
  wire [K_W-1:0] rec_k_first;
  wire [K_W:0] rec_k_count;
  wire rec_done;
  wire rec_valid;
  wire [K_W-1:0] rec_k;
  wire rec_err;
  wire [5:0] rec_zbp;
  wire [3:0] rec_first;
  wire [2:0] rec_last;
  wire [PASS_W-1:0] rec_prev_pass;
  wire [PASS_W-1:0] rec_cur_pass;
  wire [LEN_W-1:0] rec_prev_len;
  wire [LEN_W-1:0] rec_cur_len;
  wire [31:0] rec_crc;
  wire rec_ar_valid;
  wire [IJ2_ADDR_W-1:0] rec_ar_addr;
  wire [IJ2_LEN_W-1:0] rec_ar_len;
  wire rec_vote_err;

  // pass lengths
  wire seg_mode;
  wire seg_read_done;
  wire seg_err;
  wire [LEN_W-1:0] seg_max;
  wire seg_last;
  wire [LEN_W-1:0] seg_item;
  wire seg_rd_valid;
  wire seg_cor;
  wire seg_unc;
  wire seg_ar_valid;
  wire [IJ2_ADDR_W-1:0] seg_ar_addr;
  wire [IJ2_LEN_W-1:0] seg_ar_len;

  // geometry table
  wire geom_start;
  wire geom_busy;
  wire geom_done;
  wire [3:0] geom_sel;
  wire [11:0] geom_w;
  wire [11:0] geom_h;
  wire [5:0] geom_nbx;
  wire [5:0] geom_nby;
  wire [10:0] geom_base;
  wire [2:0] geom_level;
  wire [1:0] geom_orient;
  wire [10:0] geom_nblocks;

  // RAM ports
  wire node_rd_valid;
  wire [NODE_W-1:0] node_rdata;
  wire node_cor;
  wire node_unc;
  wire ent_rd_valid;
  wire [ENT_W-1:0] ent_rdata;
  wire ent_cor;
  wire ent_unc;
  // header writer
  wire item_ready;
  wire raw_ready;
  wire hdr_byte;
  wire hdr_idle;
  wire hdr_vote_err;
  // token queue
  wire fsm_tok_ready;
  wire tok_idle;
  wire tile_accept;
  wire [IJ2_SB_IDX_W-1:0] locate_sel;
  wire found_valid;
  wire found_taken;
  wire [K_W-1:0] found_k;
  wire [IJ2_SB_IDX_W-1:0] found_sb;
  wire [IJ2_LEVEL_W-1:0] found_res;
  wire locate_idle;
  wire locate_pre_done;
  wire ram_unc;
  wire state_checks_ram;
  wire [PASS_W-1:0] ent_np;
  wire incl_before;
  wire body_in;
  wire [5:0] walk_new_low;
  wire [5:0] walk_bits;
  wire [NODE_W-1:0] walk_node;
  wire [3:0] level_w;
  wire [3:0] level_h;
  wire [4:0] len_bits;
  wire [2:0] np_log2;
  wire [4:0] seg_max_bits;
  // The readies below come from this flop, not from the reset net, so that
  // the reset reaches only asynchronous pins.
  wire live_q;

  ij2_live u_live (
      .clk(clk),
      .rst_n(rst_n),
      .live(live_q)
  );

  assign cfg_in = cfg_frame[pcrd_tile_data[IJ2_TMSG_BANK_LSB]*IJ2_CFG_W+:IJ2_CFG_W];
  assign cfg_tile = cfg_frame[tile_msg[IJ2_TMSG_BANK_LSB]*IJ2_CFG_W+:IJ2_CFG_W];
  assign tile_accept = pcrd_tile_valid & pcrd_tile_ready;
  assign pcrd_tile_ready = live_q & (state_q == S_IDLE);

  // the tile message is held voted
  ij2_vote_word #(
      .WIDTH(IJ2_TMSG_W)
  ) u_tile_vote (
      .clk(clk),
      .rst_n(rst_n),
      .we(tile_accept),
      .d(pcrd_tile_data),
      .q(tile_msg),
      .err_cor(vote_cor),
      .err_unc(vote_unc)
  );

  ij2_band_geom u_geom (
      .clk(clk),
      .rst_n(rst_n),
      .start(geom_start),
      .tile_w(tile_w_q),
      .tile_h(tile_h_q),
      .levels(levels_q),
      .busy(geom_busy),
      .done(geom_done),
      .rd_sb(geom_sel),
      .rd_w(geom_w),
      .rd_h(geom_h),
      .rd_nbx(geom_nbx),
      .rd_nby(geom_nby),
      .rd_base(geom_base),
      .rd_level(geom_level),
      .rd_orient(geom_orient),
      .nblocks(geom_nblocks),
      .vote_cor(geom_vote_cor),
      .vote_unc(geom_vote_unc)
  );

  wire rec_queue_cor;
  wire rec_queue_unc;
  wire items_queue_cor;
  wire items_queue_unc;
  wire token_note;
  wire [IJ2_T2_NOTE_W-1:0] token_note_detail;
  wire hdr_queue_cor;
  wire hdr_queue_unc;
  ij2_t2_rec u_rec (
      .clk(clk),
      .rst_n(rst_n),
      .start(rec_start),
      .packet_mode(rec_packet_mode),
      .rec_base(rec_base_q),
      .k_first(rec_k_first),
      .k_count(rec_k_count),
      .layers(layers_q),
      .layer(layer_q),
      .done(rec_done),
      .res_valid(rec_valid),
      .res_k(rec_k),
      .res_err(rec_err),
      .res_zbp(rec_zbp),
      .res_first(rec_first),
      .res_last(rec_last),
      .res_prev_pass(rec_prev_pass),
      .res_cur_pass(rec_cur_pass),
      .res_prev_len(rec_prev_len),
      .res_cur_len(rec_cur_len),
      .res_crc(rec_crc),
      .mem_ar_valid(rec_ar_valid),
      .mem_ar_ready(mem_ar_ready & ~seg_mode & ~close_mode),
      .mem_ar_addr(rec_ar_addr),
      .mem_ar_len(rec_ar_len),
      .mem_r_valid(mem_r_valid & ~seg_mode & ~close_mode),
      .mem_r_data(mem_r_data),
      .mem_r_last(mem_r_last),
      .mem_r_err(mem_r_err),
      .vote_err(rec_vote_err),
      .queue_cor(rec_queue_cor),
      .queue_unc(rec_queue_unc)
  );

  // memory read port: closing record, pass lengths or block records
  assign mem_ar_valid = close_mode ? (state_q == S_C_RD) : (seg_mode ? seg_ar_valid : rec_ar_valid);
  assign mem_ar_addr = close_mode ? close_addr : (seg_mode ? seg_ar_addr : rec_ar_addr);
  assign mem_ar_len = close_mode ? {IJ2_LEN_W{1'b0}} : (seg_mode ? seg_ar_len : rec_ar_len);

  ij2_t2_seg u_seg (
      .clk(clk),
      .rst_n(rst_n),
      .state(state_q),
      .item_ready(item_ready),
      .rec_base(rec_base_q),
      .k(k_q),
      .np(np_q),
      .prev_pass(ent_q[E_PREV_PASS+:PASS_W]),
      .prev_len(ent_q[E_PREV_LEN+:LEN_W]),
      .seg_mode(seg_mode),
      .read_done(seg_read_done),
      .err(seg_err),
      .max_len(seg_max),
      .last(seg_last),
      .item(seg_item),
      .rd_valid(seg_rd_valid),
      .rd_cor(seg_cor),
      .rd_unc(seg_unc),
      .mem_ar_valid(seg_ar_valid),
      .mem_ar_ready(mem_ar_ready),
      .mem_ar_addr(seg_ar_addr),
      .mem_ar_len(seg_ar_len),
      .mem_r_valid(mem_r_valid),
      .mem_r_data(mem_r_data),
      .mem_r_err(mem_r_err)
  );

  ij2_t2_close u_close (
      .clk(clk),
      .rst_n(rst_n),
      .state(state_q),
      .tile_accept(tile_accept),
      .tile_id(pcrd_tile_data[IJ2_TMSG_NBLK_LSB-1:0]),
      .pkt(pkt_q),
      .closed(closed_q),
      .item_ready(item_ready),
      .fault_close(fault_close),
      .close_cause(close_cause),
      .rec_base(rec_base_q),
      .replay_valid(replay_valid),
      .replay_slot(replay_slot),
      .close_mode(close_mode),
      .close_addr(close_addr),
      .close_known(close_known),
      .close_dirty(close_dirty),
      .close_at(close_at),
      .close_bad(close_bad),
      .vote_cor(close_vote_cor),
      .vote_unc(close_vote_unc),
      .mem_r_valid(mem_r_valid),
      .mem_r_data(mem_r_data),
      .mem_r_err(mem_r_err),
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
      .write_done(close_write_done)
  );

  // A geometry entry without majority closes the tile like a lost sequencer state
  assign table_unc = state_unc | (geom_vote_unc & vote_live);

  // A damaged queue word closes the tile like a tier-2 RAM error. The token queue reports it
  // while the token waits in front of the codestream unit, and the rewind of the packet voids it.
  wire queue_fault = (items_queue_unc | rec_queue_unc | hdr_queue_unc) & vote_live;

  // A damaged token or header item spoils a packet that has started, so that packet restarts.
  wire queue_rewind = (items_queue_unc | hdr_queue_unc) & vote_live;

  // faults that close the tile, and the cause of one that starts in this cycle
  assign fault_close = (vote_unc && vote_live) || table_unc || queue_fault ||
      (state_q == S_P_FETCH && rec_done && (any_err_q || (rec_valid && rec_err))) ||
      (state_q == S_K_SEGLB && seg_err) ||
      ((state_q == S_K_WAIT || state_q == S_W_WAIT) && node_rd_valid && ram_unc) ||
      (state_q == S_K_SEGW && seg_rd_valid && seg_unc) ||
      ((state_q == S_B_WAIT || state_q == S_B_RD) && node_rd_valid && node_unc);
  assign close_cause = table_unc ? IJ2_EVC_T2_STATE : ((vote_unc && vote_live) ? IJ2_EVC_T2_VOTE :
      ((!queue_fault && (state_q == S_P_FETCH || state_q == S_K_SEGLB)) ? IJ2_EVC_T2_MERR :
      IJ2_EVC_T2_UNC));

  ij2_t2_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .tile_accept(tile_accept),
      .tile_mode(pcrd_tile_data[IJ2_TMSG_MODE_LSB]),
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
  assign ram_unc = (node_rd_valid & node_unc) | (ent_rd_valid & ent_unc) | (seg_rd_valid & seg_unc);
  assign state_checks_ram = (state_q == S_K_WAIT) || (state_q == S_W_WAIT) || (state_q == S_K_SEGW) ||
      (state_q == S_B_RD) || (state_q == S_B_WAIT) || (state_q == S_D_WAIT);
  assign ent_np = ent_q[E_CUR_PASS+:PASS_W] - ent_q[E_PREV_PASS+:PASS_W];
  assign body_in = (ent_np != {PASS_W{1'b0}}) && ({1'b0, leaf_q[N_IV+:4]} <= {2'b0, layer_q});
  assign incl_before = {1'b0, leaf_q[N_IV+:4]} < {2'b0, layer_q};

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

  wire locate_queue_cor;
  wire locate_queue_unc;

  // Blocks whose record read failed are logged with their own subband, found from the block
  // order once the read is back.
  ij2_t2_locate u_locate (
      .clk(clk),
      .rst_n(rst_n),
      .state(state_q),
      .levels(levels_q),
      .res(res_q),
      .rec_done(rec_done),
      .fail_valid(rec_valid && rec_err && (state_q == S_PRE || !closed_q)),
      .fail_k(rec_k),
      .geom_sel(locate_sel),
      .geom_base(geom_base),
      .geom_nblocks(geom_nblocks),
      .found_valid(found_valid),
      .found_taken(found_taken),
      .found_k(found_k),
      .found_sb(found_sb),
      .found_res(found_res),
      .idle(locate_idle),
      .pre_done(locate_pre_done),
      .queue_cor(locate_queue_cor),
      .queue_unc(locate_queue_unc)
  );

  wire event_queue_cor;
  wire event_queue_unc;

  ij2_t2_event u_event (
      .clk(clk),
      .rst_n(rst_n),
      .tile_msg(tile_msg),
      .res(res_q),
      .sb(sb_q),
      .k(k_q),
      .ram_fault(((ram_unc && state_checks_ram) || queue_fault) && !closed_q),
      .ram_detail(queue_fault ? 2'd3 : ((seg_rd_valid & seg_unc) ? 2'd2 :
          ((ent_rd_valid & ent_unc) ? 2'd1 : 2'd0))),
      .state_fault(table_unc && !closed_q),
      .state_detail(close_vote_unc),
      .vote_fault(vote_unc && vote_live && !vote_logged_q),
      .seg_fault(state_q == S_K_SEGLB && seg_err),
      .close_read_fault(state_q == S_C_WAIT && mem_r_valid && close_bad),
      .close_write_fault(state_q == S_C_RESP && mem_b_valid && mem_b_err),
      .queue_note(token_note || locate_queue_unc),
      .queue_note_detail(token_note ? token_note_detail : 3'd4),
      .rec_fault(found_valid),
      .rec_in_packet(state_q != S_PRE),
      .rec_k(found_k),
      .rec_res(found_res),
      .rec_sb(found_sb),
      .rec_taken(found_taken),
      .ev_valid(ev_valid),
      .ev_ready(ev_ready),
      .ev_data(ev_data),
      .queue_cor(event_queue_cor),
      .queue_unc(event_queue_unc)
  );

  // correctable errors
  wire queue_cor = items_queue_cor | rec_queue_cor | hdr_queue_cor | locate_queue_cor |
      event_queue_cor;

  assign cor = ({{(IJ2_NCOR - 1) {1'b0}}, (node_rd_valid & node_cor) | (ent_rd_valid & ent_cor) |
      (seg_rd_valid & seg_cor) | queue_cor} << IJ2_COR_T2) |
      ({{(IJ2_NCOR - 1) {1'b0}}, vote_cor | seq_vote_err | close_vote_cor | hdr_vote_err |
      rec_vote_err | geom_vote_cor} << IJ2_COR_VOTE);

  // Fields and status this unit leaves unused, gathered for the linter.
  wire unused_inputs = &{
    1'b0,
    cfg_glb,
    cfg_tile,
    geom_w,
    geom_h,
    geom_level,
    geom_orient
  };

  // A damaged word of the event queue only changes an event, which is logged as read.
  wire unused_queue_unc = &{1'b0, event_queue_unc};

endmodule
