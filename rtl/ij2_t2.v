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
    input wire [`IJ2_VOID_W-1:0] pcrd_void_list,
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

  // sequencer state and position
  wire [IJ2_T2_STATE_W-1:0] state_q;
  wire [IJ2_PKT_W-1:0] pkt_q;
  wire [IJ2_LAYER_W-1:0] layer_q;
  wire [IJ2_LEVEL_W-1:0] res_q;
  wire [IJ2_SB_IDX_W-1:0] sb_q;
  wire [K_W-1:0] k_q;
  wire closed_q;
  wire vote_logged_q;
  wire vote_live;
  wire state_unc;
  wire seq_vote_err;
  wire item_ready;
  wire [PASS_W-1:0] np_q;
  wire [PASS_W-1:0] prev_pass;
  wire [LEN_W-1:0] prev_len;

  // tile settings
  wire tile_accept;
  wire [IJ2_TMSG_W-1:0] tile_msg;
  wire vote_cor;
  wire vote_unc;
  wire [IJ2_CFG_W-1:0] cfg_in;
  wire [IJ2_CFG_W-1:0] cfg_tile;
  wire [IJ2_LEVEL_W-1:0] levels_q;
  wire [IJ2_NLAYER_W-1:0] layers_q;
  wire [11:0] tile_w_q;
  wire [11:0] tile_h_q;
  wire [IJ2_ADDR_W-1:0] rec_base_q;

  // faults that close the tile
  wire geom_vote_cor;
  wire geom_vote_unc;
  wire table_unc;
  wire fault_close;
  wire [IJ2_EV_CODE_W-1:0] close_cause;
  wire ram_unc;
  wire state_checks_ram;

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
  wire any_err_q;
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

  // RAM and queue errors
  wire node_rd_valid;
  wire node_cor;
  wire node_unc;
  wire ent_rd_valid;
  wire ent_cor;
  wire ent_unc;
  wire hdr_vote_err;

  // failed block lookup
  wire [IJ2_SB_IDX_W-1:0] locate_sel;
  wire found_valid;
  wire found_taken;
  wire [K_W-1:0] found_k;
  wire [IJ2_SB_IDX_W-1:0] found_sb;
  wire [IJ2_LEVEL_W-1:0] found_res;
  wire locate_idle;
  wire locate_pre_done;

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
      .tile_slot(tile_msg[IJ2_TMSG_SLOT_LSB+:IJ2_DESC_SLOT_W]),
      .void_list(pcrd_void_list),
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
      .prev_pass(prev_pass),
      .prev_len(prev_len),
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

  // packet coding: sequencer, block registers, tag trees, header writer and sizes
  ij2_t2_packet u_packet (
      .clk(clk),
      .rst_n(rst_n),
      .tile_accept(tile_accept),
      .tile_mode(pcrd_tile_data[IJ2_TMSG_MODE_LSB]),
      .tile_msg(tile_msg),
      .cfg_in(cfg_in),
      .cfg_tile(cfg_tile),
      .cfg_glb(cfg_glb),
      .vote_unc(vote_unc),
      .geom_start(geom_start),
      .geom_busy(geom_busy),
      .geom_done(geom_done),
      .geom_sel(geom_sel),
      .geom_nbx(geom_nbx),
      .geom_nby(geom_nby),
      .geom_base(geom_base),
      .locate_sel(locate_sel),
      .locate_idle(locate_idle),
      .locate_pre_done(locate_pre_done),
      .rec_start(rec_start),
      .rec_packet_mode(rec_packet_mode),
      .rec_base_q(rec_base_q),
      .rec_k_first(rec_k_first),
      .rec_k_count(rec_k_count),
      .rec_done(rec_done),
      .rec_valid(rec_valid),
      .rec_k(rec_k),
      .rec_err(rec_err),
      .rec_zbp(rec_zbp),
      .rec_first(rec_first),
      .rec_last(rec_last),
      .rec_prev_pass(rec_prev_pass),
      .rec_cur_pass(rec_cur_pass),
      .rec_prev_len(rec_prev_len),
      .rec_cur_len(rec_cur_len),
      .rec_crc(rec_crc),
      .any_err_q(any_err_q),
      .seg_read_done(seg_read_done),
      .seg_err(seg_err),
      .seg_max(seg_max),
      .seg_last(seg_last),
      .seg_item(seg_item),
      .seg_rd_valid(seg_rd_valid),
      .seg_unc(seg_unc),
      .close_known(close_known),
      .close_dirty(close_dirty),
      .close_at(close_at),
      .close_write_done(close_write_done),
      .close_vote_unc(close_vote_unc),
      .fault_close(fault_close),
      .queue_rewind(queue_rewind),
      .ram_unc(ram_unc),
      .mem_ar_ready(mem_ar_ready),
      .mem_r_valid(mem_r_valid),
      .mem_b_valid(mem_b_valid),
      .t2_tk_valid(t2_tk_valid),
      .t2_tk_ready(t2_tk_ready),
      .t2_tk_data(t2_tk_data),
      .t2_size_valid(t2_size_valid),
      .t2_size_bytes(t2_size_bytes),
      .state_q(state_q),
      .pkt_q(pkt_q),
      .layer_q(layer_q),
      .res_q(res_q),
      .sb_q(sb_q),
      .k_q(k_q),
      .closed_q(closed_q),
      .vote_logged_q(vote_logged_q),
      .vote_live(vote_live),
      .state_unc(state_unc),
      .levels_q(levels_q),
      .layers_q(layers_q),
      .tile_w_q(tile_w_q),
      .tile_h_q(tile_h_q),
      .prev_pass(prev_pass),
      .prev_len(prev_len),
      .np_q(np_q),
      .item_ready(item_ready),
      .node_rd_valid(node_rd_valid),
      .node_unc(node_unc),
      .node_cor(node_cor),
      .ent_rd_valid(ent_rd_valid),
      .ent_unc(ent_unc),
      .ent_cor(ent_cor),
      .items_queue_unc(items_queue_unc),
      .items_queue_cor(items_queue_cor),
      .hdr_queue_unc(hdr_queue_unc),
      .hdr_queue_cor(hdr_queue_cor),
      .token_note(token_note),
      .token_note_detail(token_note_detail),
      .seq_vote_err(seq_vote_err),
      .hdr_vote_err(hdr_vote_err)
  );

  // RAM faults of the current entry
  assign ram_unc = (node_rd_valid & node_unc) | (ent_rd_valid & ent_unc) | (seg_rd_valid & seg_unc);
  assign state_checks_ram = (state_q == S_K_WAIT) || (state_q == S_W_WAIT) || (state_q == S_K_SEGW) ||
      (state_q == S_B_RD) || (state_q == S_B_WAIT) || (state_q == S_D_WAIT);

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
