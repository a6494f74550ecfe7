// Tier-2 packet builder

module ij2_t2 (
    clk,
    rst_n,
    cfg_frame,
    cfg_glb,
    pcrd_tile_valid,
    pcrd_tile_ready,
    pcrd_tile_data,
    t2_size_valid,
    t2_size_bytes,
    t2_tk_valid,
    t2_tk_ready,
    t2_tk_data,
    mem_ar_valid,
    mem_ar_ready,
    mem_ar_addr,
    mem_ar_len,
    mem_r_valid,
    mem_r_data,
    mem_r_last,
    mem_r_err,
    ev_valid,
    ev_ready,
    ev_data,
    cor
);

  `include "ij2_defs.vh"

  input wire clk;
  input wire rst_n;

  // configuration
  input wire [IJ2_NBANK*IJ2_CFG_W-1:0] cfg_frame;
  input wire [IJ2_GLB_W-1:0] cfg_glb;

  // allocated tiles and size replies
  input wire pcrd_tile_valid;
  output wire pcrd_tile_ready;
  input wire [IJ2_TMSG_W-1:0] pcrd_tile_data;
  output reg t2_size_valid;
  output reg [31:0] t2_size_bytes;

  // tokens to the codestream unit
  output wire t2_tk_valid;
  input wire t2_tk_ready;
  output wire [IJ2_TK_W-1:0] t2_tk_data;

  // memory read port
  output wire mem_ar_valid;
  input wire mem_ar_ready;
  output wire [IJ2_ADDR_W-1:0] mem_ar_addr;
  output wire [IJ2_LEN_W-1:0] mem_ar_len;
  input wire mem_r_valid;
  input wire [IJ2_DATA_W-1:0] mem_r_data;
  input wire mem_r_last;
  input wire mem_r_err;

  // events
  output wire ev_valid;
  input wire ev_ready;
  output wire [IJ2_EV_W-1:0] ev_data;
  output wire [IJ2_NCOR-1:0] cor;

  localparam K_W = IJ2_DESC_BLK_W;
  localparam PASS_W = IJ2_RES_NPASS_W;
  localparam LEN_W = IJ2_RES_LEN_W;

  // tag-tree node word, leaves also hold the block state
  localparam N_IV = 0;
  localparam N_ZV = 9;
  localparam N_LB = 22;
  localparam N_LAST = 27;
  localparam NODE_W = 30;
  localparam NODE_AW = 12;
  localparam [NODE_AW-1:0] NODE_INNER_BASE = 12'd2048;
  localparam [2:0] LBLOCK_INIT = 3'd3;

  // packet buffer entry: one block of the current packet
  localparam E_CRC = 0;
  localparam E_CUR_LEN = 32;
  localparam E_PREV_LEN = E_CUR_LEN + LEN_W;
  localparam E_CUR_PASS = E_PREV_LEN + LEN_W;
  localparam E_PREV_PASS = E_CUR_PASS + PASS_W;
  localparam ENT_W = E_PREV_PASS + PASS_W;
  localparam ENT_AW = 10;

  // token payload fields of this unit
  localparam PK_NUM_LSB = 0;
  localparam PK_LAYER_LSB = 16;
  localparam PK_RES_LSB = 20;
  localparam PK_REWIND = 23;
  localparam TE_CLOSED = 16;
  localparam TS_SIZE_LSB = 48;
  localparam TS_SIZED = 80;

  localparam EV_DEPTH = 4;

  // sequencer states
  localparam [5:0] S_IDLE = 6'd0;
  localparam [5:0] S_DIM0 = 6'd1;
  localparam [5:0] S_DIM1 = 6'd2;
  localparam [5:0] S_GEOM = 6'd3;
  localparam [5:0] S_GEOM_WAIT = 6'd4;
  localparam [5:0] S_PRE = 6'd5;
  localparam [5:0] S_B_SB = 6'd6;
  localparam [5:0] S_B_SB2 = 6'd7;
  localparam [5:0] S_B_RD = 6'd8;
  localparam [5:0] S_B_WAIT = 6'd9;
  localparam [5:0] S_B_WR = 6'd10;
  localparam [5:0] S_P_INIT = 6'd11;
  localparam [5:0] S_P_INIT2 = 6'd12;
  localparam [5:0] S_P_INIT3 = 6'd13;
  localparam [5:0] S_P_FETCH = 6'd14;
  localparam [5:0] S_P_START = 6'd15;
  localparam [5:0] S_P_SOP = 6'd16;
  localparam [5:0] S_P_BIT1 = 6'd17;
  localparam [5:0] S_K_SB = 6'd18;
  localparam [5:0] S_K_SB2 = 6'd19;
  localparam [5:0] S_K_RD = 6'd20;
  localparam [5:0] S_K_WAIT = 6'd21;
  localparam [5:0] S_K_DEC = 6'd22;
  localparam [5:0] S_W_RD = 6'd23;
  localparam [5:0] S_W_WAIT = 6'd24;
  localparam [5:0] S_W_UPD = 6'd25;
  localparam [5:0] S_K_CODE = 6'd26;
  localparam [5:0] S_K_PASS = 6'd27;
  localparam [5:0] S_K_LBLK = 6'd28;
  localparam [5:0] S_K_LEN = 6'd29;
  localparam [5:0] S_K_WR = 6'd30;
  localparam [5:0] S_K_NEXT = 6'd31;
  localparam [5:0] S_P_FLUSH = 6'd32;
  localparam [5:0] S_P_FLWAIT = 6'd33;
  localparam [5:0] S_P_EPH = 6'd34;
  localparam [5:0] S_P_EPHWAIT = 6'd35;
  localparam [5:0] S_D_RD = 6'd36;
  localparam [5:0] S_D_WAIT = 6'd37;
  localparam [5:0] S_D_EMIT = 6'd38;
  localparam [5:0] S_P_NEXT = 6'd39;
  localparam [5:0] S_T_END = 6'd40;
  localparam [5:0] S_REWIND = 6'd41;
  localparam [5:0] S_T_START = 6'd42;
  localparam [5:0] S_P_FWAIT = 6'd43;
  localparam [5:0] S_SIZE_OUT = 6'd44;
  localparam [5:0] S_K_SEGADR = 6'd45;
  localparam [5:0] S_K_SEGRD = 6'd46;
  localparam [5:0] S_K_SEGLB = 6'd47;
  localparam [5:0] S_K_SEGR = 6'd48;
  localparam [5:0] S_K_SEGW = 6'd49;
  localparam [5:0] S_K_SEGP = 6'd50;

  reg [5:0] state_q;

  // tile settings
  wire [IJ2_TMSG_W-1:0] tile_msg;
  wire vote_cor;
  wire vote_unc;
  wire [IJ2_CFG_W-1:0] cfg_in;
  wire [IJ2_CFG_W-1:0] cfg_tile;
  reg size_mode_q;
  reg [2:0] levels_q;
  reg [3:0] layers_q;
  reg prog_q;
  reg sop_q;
  reg eph_q;
  reg [16:0] rem_w_q;
  reg [16:0] rem_h_q;
  reg [11:0] tile_w_q;
  reg [11:0] tile_h_q;
  reg [IJ2_ADDR_W-1:0] slot_addr_q;
  reg [IJ2_ADDR_W-1:0] rec_base_q;
  reg [IJ2_ADDR_W-1:0] rec_off_q;
  reg closed_q;
  reg vote_logged_q;

  // packet position
  reg [15:0] pkt_q;
  reg [2:0] layer_q;
  reg [2:0] res_q;
  reg [K_W-1:0] kbase_q;
  reg [K_W-1:0] kend_q;
  reg any_np_q;
  reg [1:0] fetch_pipe_q;
  reg [1:0] fetch_np_q;
  reg any_err_q;
  reg empty_q;

  // subband and block position
  reg [3:0] sb_q;
  reg [3:0] sb_last_q;
  reg [4:0] nbx_q;
  reg [4:0] nby_q;
  reg [K_W-1:0] sb_base_q;
  reg [2:0] root_q;
  reg [3:0] bx_q;
  reg [3:0] by_q;
  reg [K_W-1:0] k_q;

  // tag-tree build
  reg [2:0] bl_level_q;
  reg [3:0] bl_px_q;
  reg [3:0] bl_py_q;
  reg [2:0] bl_child_q;
  reg [2:0] bl_pend_q;
  reg [3:0] bl_min_iv_q;
  reg [5:0] bl_min_zv_q;

  // block coding
  reg [NODE_W-1:0] leaf_q;
  reg [ENT_W-1:0] ent_q;
  reg [NODE_W-1:0] node_q;
  reg walk_tree_q;
  reg [2:0] walk_level_q;
  reg [5:0] walk_carry_q;
  reg [PASS_W-1:0] np_q;
  reg [LEN_W-1:0] seg_len_q;
  reg [2:0] lg_q;
  reg [4:0] grow_q;
  reg [4:0] lblock_new_q;
  reg [2:0] raw_index_q;

  // size count
  reg [31:0] bytes_q;
  reg [31:0] total_bytes_q;
  reg [31:0] tile_size_q;
  reg presize_q;
  reg pad_q;
  wire pad_in;
  wire [3:0] in_last_layer;
  reg [31:0] layer_bytes_q[0:IJ2_MAX_LAYERS-1];
  reg [31:0] size_sum_q;
  reg [2:0] size_index_q;

  // record reader
  reg rec_start;
  reg rec_packet_mode;
  reg [K_W-1:0] rec_k_first;
  reg [K_W:0] rec_k_count;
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

  // geometry table
  reg geom_start;
  wire geom_busy;
  wire geom_done;
  reg [3:0] geom_sel;
  wire [11:0] geom_w;
  wire [11:0] geom_h;
  wire [5:0] geom_nbx;
  wire [5:0] geom_nby;
  wire [10:0] geom_base;
  wire [2:0] geom_level;
  wire [1:0] geom_orient;
  wire [10:0] geom_nblocks;

  // RAM ports
  reg node_en;
  reg node_we;
  reg [NODE_AW-1:0] node_addr;
  reg [NODE_W-1:0] node_wdata;
  wire node_rd_valid;
  wire [NODE_W-1:0] node_rdata;
  wire node_cor;
  wire node_unc;
  reg ent_en;
  reg ent_we;
  reg [ENT_AW-1:0] ent_addr;
  reg [ENT_W-1:0] ent_wdata;
  wire ent_rd_valid;
  wire [ENT_W-1:0] ent_rdata;
  wire ent_cor;
  wire ent_unc;

  // header writer
  reg item_valid;
  wire item_ready;
  reg [31:0] item_value;
  reg [5:0] item_bits;
  reg item_flush;
  reg raw_valid;
  wire raw_ready;
  reg [7:0] raw_byte;
  reg pack_flush;
  reg hdr_clear;
  wire hdr_byte;
  wire hdr_idle;
  wire hdr_tok_valid;
  wire hdr_tok_ready;
  wire [63:0] hdr_tok_bytes;
  wire [3:0] hdr_tok_count;

  // token queue
  reg fsm_tok_valid;
  reg [IJ2_TK_TYPE_W-1:0] fsm_tok_type;
  reg [IJ2_TK_PAYLOAD_W-1:0] fsm_tok_payload;
  wire tk_in_valid;
  wire tk_in_ready;
  wire [IJ2_TK_W-1:0] tk_in_data;
  wire [$clog2(4):0] tk_count;
  wire fsm_tok_ready;

  // events
  reg ev_in_valid;
  reg [IJ2_EV_W-1:0] ev_in_data;
  wire ev_in_ready;
  wire [$clog2(EV_DEPTH):0] ev_count;
  reg [15:0] ev_lost_q;

  wire tile_accept;
  wire ram_unc;
  wire vote_live;
  reg termall_q;
  wire seg_mode;
  wire [8:0] seg_to_page;
  wire [4:0] seg_burst;
  wire seg_ar_fire;
  wire [LEN_W-1:0] seg_length;
  wire [LEN_W-1:0] seg_rdata;
  wire [4:0] seg_max_bits;
  reg [IJ2_ADDR_W-1:0] seg_addr_q;
  reg [7:0] seg_left_q;
  reg [PASS_W-1:0] seg_count_q;
  reg [PASS_W-1:0] seg_index_q;
  reg [LEN_W-1:0] seg_last_len_q;
  reg [LEN_W-1:0] seg_max_q;
  reg [LEN_W-1:0] seg_item_q;
  reg seg_err_q;
  wire rec_ar_valid;
  wire [IJ2_ADDR_W-1:0] rec_ar_addr;
  wire [IJ2_LEN_W-1:0] rec_ar_len;
  wire state_checks_ram;
  wire [PASS_W-1:0] ent_np;
  wire incl_before;
  wire body_in;
  wire [5:0] walk_new_low;
  wire [5:0] walk_bits;
  wire walk_one;
  wire [NODE_W-1:0] walk_node;
  wire [3:0] level_w;
  wire [3:0] level_h;
  wire [4:0] child_w;
  wire [4:0] child_h;
  wire [5:0] level_span_w;
  wire [5:0] level_span_h;
  wire [5:0] child_span_w;
  wire [5:0] child_span_h;
  wire [4:0] child_x;
  wire [4:0] child_y;
  wire child_ok;
  wire [K_W-1:0] leaf_index;
  wire [4:0] len_bits;
  wire [2:0] np_log2;
  wire [31:0] pass_value;
  wire [5:0] pass_bits;
  integer bit_index;

  assign cfg_in = cfg_frame[pcrd_tile_data[IJ2_TMSG_BANK_LSB]*IJ2_CFG_W+:IJ2_CFG_W];
  assign cfg_tile = cfg_frame[tile_msg[IJ2_TMSG_BANK_LSB]*IJ2_CFG_W+:IJ2_CFG_W];
  assign tile_accept = pcrd_tile_valid & pcrd_tile_ready;
  assign pcrd_tile_ready = rst_n & (state_q == S_IDLE);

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
      .vote_cor(),
      .vote_unc()
  );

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
      .mem_ar_ready(mem_ar_ready & ~seg_mode),
      .mem_ar_addr(rec_ar_addr),
      .mem_ar_len(rec_ar_len),
      .mem_r_valid(mem_r_valid & ~seg_mode),
      .mem_r_data(mem_r_data),
      .mem_r_last(mem_r_last),
      .mem_r_err(mem_r_err)
  );

  ij2_ram_secded #(
      .DATA_W(NODE_W),
      .DEPTH (1 << NODE_AW),
      .ADDR_W(NODE_AW)
  ) u_node_ram (
      .clk(clk),
      .rst_n(rst_n),
      .en(node_en),
      .we(node_we),
      .addr(node_addr),
      .wdata(node_wdata),
      .rd_valid(node_rd_valid),
      .rdata(node_rdata),
      .err_cor(node_cor),
      .err_unc(node_unc)
  );

  ij2_ram_secded #(
      .DATA_W(ENT_W),
      .DEPTH (1 << ENT_AW),
      .ADDR_W(ENT_AW)
  ) u_entry_ram (
      .clk(clk),
      .rst_n(rst_n),
      .en(ent_en),
      .we(ent_we),
      .addr(ent_addr),
      .wdata(ent_wdata),
      .rd_valid(ent_rd_valid),
      .rdata(ent_rdata),
      .err_cor(ent_cor),
      .err_unc(ent_unc)
  );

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
      .tok_count(hdr_tok_count)
  );

  // tokens from the header writer or the sequencer
  assign tk_in_valid = hdr_tok_valid | fsm_tok_valid;
  assign hdr_tok_ready = tk_in_ready;
  assign fsm_tok_ready = (tk_in_ready & ~hdr_tok_valid) | size_mode_q;
  assign tk_in_data = hdr_tok_valid ?
      {IJ2_TK_HDR, 28'd0, hdr_tok_count, hdr_tok_bytes} : {fsm_tok_type, fsm_tok_payload};

  ij2_fifo #(
      .WIDTH(IJ2_TK_W),
      .DEPTH(4)
  ) u_tok_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(tk_in_valid & ~size_mode_q),
      .in_ready(tk_in_ready),
      .in_data(tk_in_data),
      .out_valid(t2_tk_valid),
      .out_ready(t2_tk_ready),
      .out_data(t2_tk_data),
      .count(tk_count)
  );

  // pass lengths of a block in the current packet, for termination on each pass
  assign seg_mode = (state_q == S_K_SEGRD);
  assign seg_to_page = 9'd256 - {1'b0, seg_addr_q[11:4]};
  assign seg_burst = ({1'b0, seg_left_q} < 9'd16 && {1'b0, seg_left_q} <= seg_to_page) ?
      seg_left_q[4:0] : ((seg_to_page < 9'd16) ? seg_to_page[4:0] : 5'd16);
  assign seg_ar_fire = seg_mode && (seg_left_q != 8'd0) && mem_ar_ready;
  assign mem_ar_valid = seg_mode ? (seg_left_q != 8'd0) : rec_ar_valid;
  assign mem_ar_addr = seg_mode ? seg_addr_q : rec_ar_addr;
  assign mem_ar_len = seg_mode ? seg_burst[3:0] - 4'd1 : rec_ar_len;
  assign seg_length = mem_r_data[LEN_W-1:0] - seg_last_len_q;

  ij2_ram_sp #(
      .WIDTH (LEN_W),
      .DEPTH (1 << PASS_W),
      .ADDR_W(PASS_W)
  ) u_seg_ram (
      .clk(clk),
      .en((seg_mode && mem_r_valid) || state_q == S_K_SEGR),
      .we(seg_mode),
      .addr(seg_mode ? seg_count_q : seg_index_q),
      .wdata(seg_length),
      .rdata(seg_rdata)
  );

  // The voter reports a cycle late, so the cycle after a new tile is written still shows the
  // previous tile's copies and is ignored.
  assign vote_live = (state_q != S_IDLE) && (state_q != S_DIM0);

  // block state of the current entry
  assign ram_unc = (node_rd_valid & node_unc) | (ent_rd_valid & ent_unc);
  assign state_checks_ram = (state_q == S_K_WAIT) || (state_q == S_W_WAIT) ||
      (state_q == S_B_RD) || (state_q == S_B_WAIT) || (state_q == S_D_WAIT);
  assign ent_np = ent_q[E_CUR_PASS+:PASS_W] - ent_q[E_PREV_PASS+:PASS_W];
  assign body_in = (ent_np != {PASS_W{1'b0}}) && ({1'b0, leaf_q[N_IV+:4]} <= {2'b0, layer_q});
  assign incl_before = {1'b0, leaf_q[N_IV+:4]} < {2'b0, layer_q};

  // tag-tree step and code words of the current block
  ij2_t2_code u_code (
      .tree(walk_tree_q),
      .node(node_q),
      .carry(walk_carry_q),
      .layer(layer_q),
      .np(np_q),
      .seg_len(seg_len_q),
      .seg_max(seg_max_q),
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

  // node address of the tree level and position
  function [NODE_AW-1:0] inner_addr;
    input [3:0] sb;
    input [2:0] level;
    input [3:0] x;
    input [3:0] y;
    reg [NODE_AW-1:0] level_off;
    reg [NODE_AW-1:0] row;
    begin
      case (level)
        3'd1: level_off = 12'd0;
        3'd2: level_off = 12'd64;
        3'd3: level_off = 12'd80;
        default: level_off = 12'd84;
      endcase
      row = {8'd0, y} << (3'd4 - level);
      inner_addr = NODE_INNER_BASE + {1'b0, sb, 7'd0} + level_off + row + {8'd0, x};
    end
  endfunction

  // tag-tree build: parent level size and child position
  assign level_span_w = ({1'b0, nbx_q} + ((6'd1 << bl_level_q) - 6'd1)) >> bl_level_q;
  assign level_span_h = ({1'b0, nby_q} + ((6'd1 << bl_level_q) - 6'd1)) >> bl_level_q;
  assign child_span_w = ({1'b0, nbx_q} + ((6'd1 << (bl_level_q - 3'd1)) - 6'd1)) >>
      (bl_level_q - 3'd1);
  assign child_span_h = ({1'b0, nby_q} + ((6'd1 << (bl_level_q - 3'd1)) - 6'd1)) >>
      (bl_level_q - 3'd1);
  assign level_w = level_span_w[3:0];
  assign level_h = level_span_h[3:0];
  assign child_w = child_span_w[4:0];
  assign child_h = child_span_h[4:0];
  assign child_x = {bl_px_q, bl_child_q[0]};
  assign child_y = {bl_py_q, bl_child_q[1]};
  assign child_ok = (child_x < child_w) && (child_y < child_h) && (bl_child_q < 3'd4);
  assign leaf_index = sb_base_q + child_y[3:0] * nbx_q + {7'd0, child_x[3:0]};

  // sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
      closed_q <= 1'b0;
      vote_logged_q <= 1'b0;
      size_mode_q <= 1'b0;
      t2_size_valid <= 1'b0;
      pkt_q <= 16'd0;
      layer_q <= 3'd0;
      res_q <= 3'd0;
      bytes_q <= 32'd0;
      size_index_q <= 3'd0;
      presize_q <= 1'b0;
    end else begin
      t2_size_valid <= 1'b0;
      if (state_q == S_P_INIT || state_q == S_REWIND) begin
        bytes_q <= 32'd0;
      end else if (hdr_byte) begin
        bytes_q <= bytes_q + 32'd1;
      end else if (state_q == S_D_EMIT && body_in && fsm_tok_ready) begin
        bytes_q <= bytes_q + {{(32 - LEN_W) {1'b0}}, ent_q[E_CUR_LEN+:LEN_W] -
            ent_q[E_PREV_LEN+:LEN_W]};
      end
      if (vote_unc && vote_live && !vote_logged_q) begin
        vote_logged_q <= 1'b1;
      end
      case (state_q)
        S_IDLE: begin
          if (tile_accept) begin
            state_q <= S_DIM0;
            size_mode_q <= pcrd_tile_data[IJ2_TMSG_MODE_LSB] | pad_in;
            presize_q <= (pcrd_tile_data[IJ2_TMSG_MODE_LSB] == IJ2_TMSG_EMIT) && pad_in;
            closed_q <= 1'b0;
            vote_logged_q <= 1'b0;
            pkt_q <= 16'd0;
            layer_q <= 3'd0;
            res_q <= 3'd0;
          end
        end
        S_DIM0: state_q <= S_DIM1;
        S_DIM1: state_q <= S_T_START;
        S_T_START: begin
          if (fsm_tok_ready) begin
            state_q <= S_GEOM;
          end
        end
        S_GEOM: state_q <= S_GEOM_WAIT;
        S_GEOM_WAIT: begin
          if (geom_done && !geom_busy) begin
            state_q <= S_PRE;
          end
        end
        S_PRE: begin
          if (rec_done) begin
            state_q <= S_B_SB;
            sb_q <= 4'd0;
          end
        end

        // tag-tree build, subband by subband
        S_B_SB: state_q <= S_B_SB2;
        S_B_SB2: begin
          if (root_of(
                  geom_nbx[4:0], geom_nby[4:0]
              ) == 3'd0 || geom_nbx == 6'd0 || geom_nby == 6'd0) begin
            if (sb_q == {levels_q, 1'b0} + {1'b0, levels_q}) begin
              state_q <= S_P_INIT;
            end else begin
              sb_q <= sb_q + 1'b1;
              state_q <= S_B_SB;
            end
          end else begin
            state_q <= S_B_RD;
          end
        end
        S_B_RD: begin
          if (bl_child_q == 3'd3) begin
            state_q <= S_B_WAIT;
          end
        end
        S_B_WAIT: begin
          if (bl_pend_q == 3'd0 || (bl_pend_q == 3'd1 && node_rd_valid)) begin
            state_q <= S_B_WR;
          end
        end
        S_B_WR: begin
          if ({1'b0, bl_px_q} + 5'd1 < {1'b0, level_w}) begin
            state_q <= S_B_RD;
          end else if ({1'b0, bl_py_q} + 5'd1 < {1'b0, level_h}) begin
            state_q <= S_B_RD;
          end else if (bl_level_q < root_q) begin
            state_q <= S_B_RD;
          end else if (sb_q == {levels_q, 1'b0} + {1'b0, levels_q}) begin
            state_q <= S_P_INIT;
          end else begin
            sb_q <= sb_q + 1'b1;
            state_q <= S_B_SB;
          end
        end

        // packet setup and record fetch
        S_P_INIT:  state_q <= S_P_INIT2;
        S_P_INIT2: state_q <= S_P_INIT3;
        S_P_INIT3: state_q <= closed_q ? S_P_START : S_P_FETCH;
        S_P_FWAIT: begin
          if (fetch_pipe_q == 2'b00) begin
            state_q <= S_P_START;
          end
        end
        S_P_FETCH: begin
          if (rec_done) begin
            state_q <= S_P_FWAIT;
            if (any_err_q || (rec_valid && rec_err)) begin
              closed_q <= 1'b1;
            end
          end
        end
        S_P_START: begin
          if (hdr_idle && fsm_tok_ready) begin
            state_q <= sop_q ? S_P_SOP : S_P_BIT1;
          end
        end
        S_REWIND: begin
          if (hdr_idle && fsm_tok_ready) begin
            state_q <= sop_q ? S_P_SOP : S_P_BIT1;
          end
        end
        S_P_SOP: begin
          if (raw_ready && raw_index_q == 3'd5) begin
            state_q <= S_P_BIT1;
          end
        end
        S_P_BIT1: begin
          if (item_ready) begin
            if (closed_q || !any_np_q) begin
              state_q <= S_P_FLUSH;
            end else begin
              state_q <= S_K_SB;
              sb_q <= (res_q == 3'd0) ? 4'd0 : {res_q, 1'b0} + {1'b0, res_q} - 4'd2;
            end
          end
        end

        // blocks of the packet
        S_K_SB:   state_q <= S_K_SB2;
        S_K_SB2: begin
          if (geom_nbx == 6'd0 || geom_nby == 6'd0) begin
            if (sb_q == sb_last_q) begin
              state_q <= S_P_FLUSH;
            end else begin
              sb_q <= sb_q + 1'b1;
              state_q <= S_K_SB;
            end
          end else begin
            state_q <= S_K_RD;
          end
        end
        S_K_RD:   state_q <= S_K_WAIT;
        S_K_WAIT: begin
          if (node_rd_valid) begin
            state_q <= (node_unc || ent_unc) ? S_REWIND : S_K_DEC;
          end
        end
        S_K_DEC: begin
          if (incl_before) begin
            if (item_ready) begin
              state_q <= (ent_np != {PASS_W{1'b0}}) ? S_K_CODE : S_K_NEXT;
            end
          end else begin
            state_q <= S_W_RD;
          end
        end
        S_W_RD:   state_q <= S_W_WAIT;
        S_W_WAIT: begin
          if (node_rd_valid) begin
            state_q <= node_unc ? S_REWIND : S_W_UPD;
          end
        end
        S_W_UPD: begin
          if (walk_bits == 6'd0 || item_ready) begin
            if (walk_level_q != 3'd0) begin
              state_q <= S_W_RD;
            end else if (!walk_tree_q && leaf_q[N_IV+:4] == {1'b0, layer_q}) begin
              state_q <= S_W_RD;
            end else if (!walk_tree_q) begin
              state_q <= S_K_NEXT;
            end else begin
              state_q <= S_K_CODE;
            end
          end
        end
        S_K_CODE: state_q <= S_K_PASS;
        S_K_PASS: begin
          if (item_ready) begin
            state_q <= termall_q ? S_K_SEGADR : S_K_LBLK;
          end
        end
        S_K_LBLK: begin
          if (item_ready) begin
            state_q <= termall_q ? S_K_SEGR : S_K_LEN;
          end
        end

        // one length per pass when every pass is terminated
        S_K_SEGADR: state_q <= S_K_SEGRD;
        S_K_SEGRD: begin
          if (seg_count_q == np_q && seg_left_q == 8'd0) begin
            state_q <= S_K_SEGLB;
          end
        end
        S_K_SEGLB: begin
          state_q <= seg_err_q ? S_REWIND : S_K_LBLK;
          if (seg_err_q) begin
            closed_q <= 1'b1;
          end
        end
        S_K_SEGR: state_q <= S_K_SEGW;
        S_K_SEGW: state_q <= S_K_SEGP;
        S_K_SEGP: begin
          if (item_ready) begin
            state_q <= (seg_index_q + 1'b1 == np_q) ? S_K_WR : S_K_SEGR;
          end
        end
        S_K_LEN: begin
          if (item_ready) begin
            state_q <= S_K_WR;
          end
        end
        S_K_WR: state_q <= S_K_NEXT;
        S_K_NEXT: begin
          if ({1'b0, bx_q} + 5'd1 < nbx_q || {1'b0, by_q} + 5'd1 < nby_q) begin
            state_q <= S_K_RD;
          end else if (sb_q == sb_last_q) begin
            state_q <= S_P_FLUSH;
          end else begin
            sb_q <= sb_q + 1'b1;
            state_q <= S_K_SB;
          end
        end

        // end of the header, markers and bodies
        S_P_FLUSH: begin
          if (item_ready) begin
            state_q <= S_P_FLWAIT;
          end
        end
        S_P_FLWAIT: begin
          if (hdr_idle) begin
            state_q <= eph_q ? S_P_EPH : S_D_RD;
          end
        end
        S_P_EPH: begin
          if (raw_ready && raw_index_q == 3'd1) begin
            state_q <= S_P_EPHWAIT;
          end
        end
        S_P_EPHWAIT: begin
          if (hdr_idle) begin
            state_q <= S_D_RD;
          end
        end
        S_D_RD: begin
          if (empty_q || k_q == kend_q) begin
            state_q <= S_P_NEXT;
          end else begin
            state_q <= S_D_WAIT;
          end
        end
        S_D_WAIT: begin
          if (node_rd_valid) begin
            state_q <= S_D_EMIT;
          end
        end
        S_D_EMIT: begin
          if (fsm_tok_ready || !body_in) begin
            state_q <= S_D_RD;
          end
        end
        S_P_NEXT: begin
          pkt_q   <= pkt_q + 1'b1;
          state_q <= S_P_INIT;
          if (prog_q == IJ2_PROG_LRCP) begin
            if (res_q == levels_q) begin
              res_q   <= 3'd0;
              layer_q <= layer_q + 1'b1;
              if ({1'b0, layer_q} + 4'd1 == layers_q) begin
                state_q <= S_T_END;
              end
            end else begin
              res_q <= res_q + 1'b1;
            end
          end else begin
            if ({1'b0, layer_q} + 4'd1 == layers_q) begin
              layer_q <= 3'd0;
              res_q   <= res_q + 1'b1;
              if (res_q == levels_q) begin
                state_q <= S_T_END;
              end
            end else begin
              layer_q <= layer_q + 1'b1;
            end
          end
        end
        S_T_END: begin
          if (presize_q) begin
            // the padded tile is sized first, then coded again with its size in TILE_START
            state_q <= S_T_START;
            presize_q <= 1'b0;
            size_mode_q <= IJ2_TMSG_EMIT;
            closed_q <= 1'b0;
            pkt_q <= 16'd0;
            layer_q <= 3'd0;
            res_q <= 3'd0;
          end else if (fsm_tok_ready) begin
            state_q <= size_mode_q ? S_SIZE_OUT : S_IDLE;
            size_index_q <= 3'd0;
          end
        end
        S_SIZE_OUT: begin
          t2_size_valid <= 1'b1;
          size_index_q  <= size_index_q + 3'd1;
          if ({1'b0, size_index_q} + 4'd1 == layers_q) begin
            state_q <= S_IDLE;
          end
        end
        default: state_q <= S_IDLE;
      endcase

      // close the tile on an uncorrectable state error
      if ((state_q == S_K_WAIT || state_q == S_W_WAIT) && node_rd_valid && ram_unc) begin
        closed_q <= 1'b1;
      end
      if ((state_q == S_B_WAIT || state_q == S_B_RD) && node_rd_valid && node_unc) begin
        closed_q <= 1'b1;
      end
      if (vote_unc && vote_live) begin
        closed_q <= 1'b1;
      end
    end
  end

  // root level of a subband tree
  function [2:0] root_of;
    input [4:0] nbx;
    input [4:0] nby;
    reg [4:0] span;
    begin
      span = (nbx > nby) ? nbx : nby;
      if (span > 5'd8) root_of = 3'd4;
      else if (span > 5'd4) root_of = 3'd3;
      else if (span > 5'd2) root_of = 3'd2;
      else if (span > 5'd1) root_of = 3'd1;
      else root_of = 3'd0;
    end
  endfunction

  // datapath registers of the sequencer
  always @(posedge clk) begin
    case (state_q)
      S_IDLE: begin
        levels_q <= cfg_in[IJ2_CFG_LEVELS_LSB+:3];
        layers_q <= cfg_in[IJ2_CFG_LAYERS_LSB+:4];
        prog_q <= cfg_in[IJ2_CFG_PROG_LSB];
        sop_q <= cfg_in[IJ2_CFG_SOP_LSB];
        termall_q <= cfg_in[IJ2_CFG_CBS_LSB+IJ2_CBS_TERMALL];
        eph_q <= cfg_in[IJ2_CFG_EPH_LSB];
      end
      S_DIM0: begin
        rem_w_q <= {2'b0, cfg_tile[IJ2_CFG_WIDTH_LSB+:15]} -
            ({11'd0, tile_msg[IJ2_TMSG_TILE_LSB+IJ2_TILE_TX_LSB+:6]} << (5'd8 +
            {3'd0, cfg_tile[IJ2_CFG_TILE_LSB+:2]}));
        rem_h_q <= {2'b0, cfg_tile[IJ2_CFG_HEIGHT_LSB+:15]} -
            ({11'd0, tile_msg[IJ2_TMSG_TILE_LSB+IJ2_TILE_TY_LSB+:6]} << (5'd8 +
            {3'd0, cfg_tile[IJ2_CFG_TILE_LSB+:2]}));
        rec_off_q <= cfg_glb[IJ2_GLB_REC_OFF_LSB+:32];
        slot_addr_q <= cfg_glb[IJ2_GLB_SLOT_BASE_LSB+:32] +
            ({24'd0, tile_msg[IJ2_TMSG_SLOT_LSB+:8]} << cfg_glb[IJ2_GLB_SLOT_LOG2_LSB+:5]);
      end
      S_DIM1: begin
        tile_w_q <= (rem_w_q > ({5'd0, 12'd256} << cfg_tile[IJ2_CFG_TILE_LSB+:2])) ?
            (12'd256 << cfg_tile[IJ2_CFG_TILE_LSB+:2]) : rem_w_q[11:0];
        tile_h_q <= (rem_h_q > ({5'd0, 12'd256} << cfg_tile[IJ2_CFG_TILE_LSB+:2])) ?
            (12'd256 << cfg_tile[IJ2_CFG_TILE_LSB+:2]) : rem_h_q[11:0];
        rec_base_q <= slot_addr_q + rec_off_q;
      end
      S_B_SB2: begin
        nbx_q <= geom_nbx[4:0];
        nby_q <= geom_nby[4:0];
        sb_base_q <= geom_base;
        root_q <= root_of(geom_nbx[4:0], geom_nby[4:0]);
        bl_level_q <= 3'd1;
        bl_px_q <= 4'd0;
        bl_py_q <= 4'd0;
        bl_child_q <= 3'd0;
        bl_pend_q <= 3'd0;
        bl_min_iv_q <= 4'hF;
        bl_min_zv_q <= 6'h3F;
      end
      S_B_RD: begin
        bl_child_q <= bl_child_q + 1'b1;
      end
      S_B_WR: begin
        bl_child_q  <= 3'd0;
        bl_min_iv_q <= 4'hF;
        bl_min_zv_q <= 6'h3F;
        if ({1'b0, bl_px_q} + 5'd1 < {1'b0, level_w}) begin
          bl_px_q <= bl_px_q + 1'b1;
        end else if ({1'b0, bl_py_q} + 5'd1 < {1'b0, level_h}) begin
          bl_px_q <= 4'd0;
          bl_py_q <= bl_py_q + 1'b1;
        end else begin
          bl_px_q <= 4'd0;
          bl_py_q <= 4'd0;
          bl_level_q <= bl_level_q + 1'b1;
        end
      end
      S_P_INIT: begin
        any_err_q <= 1'b0;
        kbase_q   <= geom_base;
        sb_last_q <= (res_q == 3'd0) ? 4'd0 : {res_q, 1'b0} + {1'b0, res_q};
      end
      S_P_INIT2: begin
        kend_q <= (res_q == levels_q) ? tile_msg[IJ2_TMSG_NBLK_LSB+:K_W] : geom_base;
      end
      S_P_INIT3: begin
        k_q <= kbase_q;
      end
      S_P_BIT1: begin
        empty_q <= closed_q | ~any_np_q;
      end
      S_P_FETCH: begin
        if (rec_valid) begin
          any_err_q <= any_err_q | rec_err;
        end
        k_q <= kbase_q;
      end
      S_P_START, S_REWIND: begin
        raw_index_q <= 3'd0;
      end
      S_P_SOP: begin
        if (raw_ready) begin
          raw_index_q <= raw_index_q + 1'b1;
        end
      end
      S_K_SB2: begin
        nbx_q <= geom_nbx[4:0];
        nby_q <= geom_nby[4:0];
        root_q <= root_of(geom_nbx[4:0], geom_nby[4:0]);
        bx_q <= 4'd0;
        by_q <= 4'd0;
        k_q <= geom_base;
      end
      S_K_WAIT: begin
        leaf_q <= node_rdata;
        ent_q  <= ent_rdata;
      end
      S_K_DEC: begin
        walk_tree_q <= 1'b0;
        walk_level_q <= root_q;
        walk_carry_q <= 6'd0;
        np_q <= ent_np;
        seg_len_q <= ent_q[E_CUR_LEN+:LEN_W] - ent_q[E_PREV_LEN+:LEN_W];
      end
      S_W_WAIT: begin
        node_q <= node_rdata;
      end
      S_W_UPD: begin
        if (walk_bits == 6'd0 || item_ready) begin
          walk_carry_q <= walk_new_low;
          if (walk_level_q == 3'd0) begin
            leaf_q <= walk_node;
            walk_tree_q <= 1'b1;
            walk_level_q <= root_q;
            walk_carry_q <= 6'd0;
          end else begin
            walk_level_q <= walk_level_q - 1'b1;
          end
        end
      end
      S_K_CODE: begin
        seg_addr_q <= rec_base_q + {10'd0, k_q, IJ2_REC_PASS_OFF[10:0]};
        lg_q <= np_log2;
        if ({1'b0, len_bits} > {3'd0, np_log2} + {1'b0, leaf_q[N_LB+:5]}) begin
          grow_q <= len_bits - {2'd0, np_log2} - leaf_q[N_LB+:5];
          lblock_new_q <= len_bits - {2'd0, np_log2};
        end else begin
          grow_q <= 5'd0;
          lblock_new_q <= leaf_q[N_LB+:5];
        end
      end
      S_K_LEN: begin
        leaf_q[N_LB+:5] <= lblock_new_q;
      end
      S_K_SEGADR: begin
        seg_addr_q <= seg_addr_q + {21'd0, ent_q[E_PREV_PASS+:PASS_W], 4'd0};
        seg_left_q <= {1'b0, np_q};
        seg_count_q <= {PASS_W{1'b0}};
        seg_last_len_q <= ent_q[E_PREV_LEN+:LEN_W];
        seg_max_q <= {LEN_W{1'b0}};
        seg_err_q <= 1'b0;
      end
      S_K_SEGRD: begin
        if (seg_ar_fire) begin
          seg_addr_q <= seg_addr_q + {23'd0, seg_burst, 4'd0};
          seg_left_q <= seg_left_q - {3'd0, seg_burst};
        end
        if (mem_r_valid) begin
          seg_count_q <= seg_count_q + 1'b1;
          seg_last_len_q <= mem_r_data[LEN_W-1:0];
          seg_err_q <= seg_err_q | mem_r_err;
          if (seg_length > seg_max_q) begin
            seg_max_q <= seg_length;
          end
        end
      end
      S_K_SEGLB: begin
        lg_q <= 3'd0;
        if ({1'b0, seg_max_bits} > {1'b0, leaf_q[N_LB+:5]}) begin
          grow_q <= seg_max_bits - leaf_q[N_LB+:5];
          lblock_new_q <= seg_max_bits;
        end else begin
          grow_q <= 5'd0;
          lblock_new_q <= leaf_q[N_LB+:5];
        end
        seg_index_q <= {PASS_W{1'b0}};
      end
      S_K_SEGW: begin
        seg_item_q <= seg_rdata;
      end
      S_K_SEGP: begin
        if (item_ready) begin
          seg_index_q <= seg_index_q + 1'b1;
          leaf_q[N_LB+:5] <= lblock_new_q;
        end
      end
      S_K_NEXT: begin
        k_q <= k_q + 1'b1;
        if ({1'b0, bx_q} + 5'd1 < nbx_q) begin
          bx_q <= bx_q + 1'b1;
        end else begin
          bx_q <= 4'd0;
          by_q <= by_q + 1'b1;
        end
      end
      S_P_FLWAIT: begin
        raw_index_q <= 3'd0;
        k_q <= kbase_q;
      end
      S_P_EPH: begin
        if (raw_ready) begin
          raw_index_q <= raw_index_q + 1'b1;
        end
      end
      S_D_WAIT: begin
        leaf_q <= node_rdata;
        ent_q  <= ent_rdata;
      end
      S_D_EMIT: begin
        if (fsm_tok_ready || !body_in) begin
          k_q <= k_q + 1'b1;
        end
      end
      default: begin
      end
    endcase
    if (state_q == S_B_SB2) begin
      bl_pend_q <= 3'd0;
    end else if ((state_q == S_B_RD && child_ok) && !node_rd_valid) begin
      bl_pend_q <= bl_pend_q + 1'b1;
    end else if (!(state_q == S_B_RD && child_ok) && node_rd_valid && bl_pend_q != 3'd0) begin
      bl_pend_q <= bl_pend_q - 1'b1;
    end
    if ((state_q == S_B_RD || state_q == S_B_WAIT) && node_rd_valid) begin
      if (node_rdata[N_IV+:4] < bl_min_iv_q) bl_min_iv_q <= node_rdata[N_IV+:4];
      if (node_rdata[N_ZV+:6] < bl_min_zv_q) bl_min_zv_q <= node_rdata[N_ZV+:6];
    end
  end

  // a block adds to the packet only when its leaf lets it in by this layer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_pipe_q <= 2'b00;
      fetch_np_q   <= 2'b00;
    end else begin
      fetch_pipe_q <= {fetch_pipe_q[0], (state_q == S_P_FETCH) & rec_valid};
      fetch_np_q   <= {fetch_np_q[0], rec_cur_pass != rec_prev_pass};
    end
  end

  always @(posedge clk) begin
    if (state_q == S_P_INIT) begin
      any_np_q <= 1'b0;
    end else if (fetch_pipe_q[1] && fetch_np_q[1] &&
                 {1'b0, node_rdata[N_IV+:4]} <= {2'b0, layer_q}) begin
      any_np_q <= 1'b1;
    end
  end

  // geometry table select
  always @(*) begin
    geom_start = (state_q == S_GEOM);
    case (state_q)
      S_P_INIT:  geom_sel = (res_q == 3'd0) ? 4'd0 : {res_q, 1'b0} + {1'b0, res_q} - 4'd2;
      S_P_INIT2: geom_sel = {res_q, 1'b0} + {1'b0, res_q} + 4'd1;
      default:   geom_sel = sb_q;
    endcase
  end

  // record reader jobs
  always @(*) begin
    rec_start = 1'b0;
    rec_packet_mode = 1'b0;
    rec_k_first = {K_W{1'b0}};
    rec_k_count = {1'b0, tile_msg[IJ2_TMSG_NBLK_LSB+:K_W]};
    if (state_q == S_GEOM_WAIT && geom_done && !geom_busy) begin
      rec_start = 1'b1;
    end
    if (state_q == S_P_INIT3 && !closed_q) begin
      rec_start = 1'b1;
      rec_packet_mode = 1'b1;
      rec_k_first = kbase_q;
      rec_k_count = {1'b0, kend_q} - {1'b0, kbase_q};
    end
  end

  // RAM port use by state
  always @(*) begin
    node_en = 1'b0;
    node_we = 1'b0;
    node_addr = {NODE_AW{1'b0}};
    node_wdata = {NODE_W{1'b0}};
    ent_en = 1'b0;
    ent_we = 1'b0;
    ent_addr = {ENT_AW{1'b0}};
    ent_wdata = {ENT_W{1'b0}};
    case (state_q)
      S_PRE: begin
        node_en = rec_valid;
        node_we = 1'b1;
        node_addr = {1'b0, rec_k};
        node_wdata[N_IV+:4] = rec_err ? layers_q : rec_first;
        node_wdata[N_ZV+:6] = rec_err ? 6'd31 : rec_zbp;
        node_wdata[N_LB+:5] = {2'b0, LBLOCK_INIT};
        node_wdata[N_LAST+:3] = rec_last;
      end
      S_B_RD: begin
        node_en = child_ok;
        node_addr = (bl_level_q == 3'd1) ? {1'b0, leaf_index} :
            inner_addr(sb_q, bl_level_q - 3'd1, child_x[3:0], child_y[3:0]);
      end
      S_B_WR: begin
        node_en = 1'b1;
        node_we = 1'b1;
        node_addr = inner_addr(sb_q, bl_level_q, bl_px_q, bl_py_q);
        node_wdata[N_IV+:4] = bl_min_iv_q;
        node_wdata[N_ZV+:6] = bl_min_zv_q;
      end
      S_P_FETCH: begin
        node_en = rec_valid;
        node_addr = {1'b0, rec_k};
        ent_en = rec_valid;
        ent_we = 1'b1;
        ent_addr = rec_k[ENT_AW-1:0] - kbase_q[ENT_AW-1:0];
        ent_wdata[E_CRC+:32] = rec_crc;
        ent_wdata[E_CUR_LEN+:LEN_W] = rec_cur_len;
        ent_wdata[E_PREV_LEN+:LEN_W] = rec_prev_len;
        ent_wdata[E_CUR_PASS+:PASS_W] = rec_cur_pass;
        ent_wdata[E_PREV_PASS+:PASS_W] = rec_prev_pass;
      end
      S_K_RD, S_D_RD: begin
        node_en = (state_q == S_K_RD) || !(empty_q || k_q == kend_q);
        node_addr = {1'b0, k_q};
        ent_en = node_en;
        ent_addr = k_q[ENT_AW-1:0] - kbase_q[ENT_AW-1:0];
      end
      S_W_RD: begin
        node_en = 1'b1;
        node_addr = (walk_level_q == 3'd0) ? {1'b0, k_q} :
            inner_addr(sb_q, walk_level_q, bx_q >> walk_level_q, by_q >> walk_level_q);
      end
      S_W_UPD: begin
        node_en = (walk_bits == 6'd0) || item_ready;
        node_we = 1'b1;
        node_addr = (walk_level_q == 3'd0) ? {1'b0, k_q} :
            inner_addr(sb_q, walk_level_q, bx_q >> walk_level_q, by_q >> walk_level_q);
        node_wdata = walk_node;
      end
      S_K_WR: begin
        node_en = 1'b1;
        node_we = 1'b1;
        node_addr = {1'b0, k_q};
        node_wdata = leaf_q;
      end
      default: begin
      end
    endcase
  end

  // header items, marker bytes and tokens by state
  always @(*) begin
    item_valid = 1'b0;
    item_value = 32'd0;
    item_bits = 6'd0;
    item_flush = 1'b0;
    raw_valid = 1'b0;
    raw_byte = 8'd0;
    pack_flush = 1'b0;
    hdr_clear = 1'b0;
    fsm_tok_valid = 1'b0;
    fsm_tok_type = IJ2_TK_PKT_START;
    fsm_tok_payload = {IJ2_TK_PAYLOAD_W{1'b0}};
    case (state_q)
      S_T_START: begin
        fsm_tok_valid = 1'b1;
        fsm_tok_type = IJ2_TK_TILE_START;
        fsm_tok_payload[IJ2_TMSG_W-1:0] = tile_msg;
        fsm_tok_payload[TS_SIZE_LSB+:32] = tile_size_q;
        fsm_tok_payload[TS_SIZED] = pad_q;
      end
      S_P_START, S_REWIND: begin
        fsm_tok_valid = hdr_idle;
        fsm_tok_type = IJ2_TK_PKT_START;
        fsm_tok_payload[PK_NUM_LSB+:16] = pkt_q;
        fsm_tok_payload[PK_LAYER_LSB+:4] = {1'b0, layer_q};
        fsm_tok_payload[PK_RES_LSB+:3] = res_q;
        fsm_tok_payload[PK_REWIND] = (state_q == S_REWIND);
      end
      S_P_SOP: begin
        raw_valid = 1'b1;
        case (raw_index_q)
          3'd0: raw_byte = 8'hFF;
          3'd1: raw_byte = 8'h91;
          3'd2: raw_byte = 8'h00;
          3'd3: raw_byte = 8'h04;
          3'd4: raw_byte = pkt_q[15:8];
          default: raw_byte = pkt_q[7:0];
        endcase
      end
      S_P_BIT1: begin
        item_valid = 1'b1;
        item_bits  = 6'd1;
        item_value = {31'd0, ~closed_q & any_np_q};
      end
      S_K_DEC: begin
        item_valid = incl_before;
        item_bits  = 6'd1;
        item_value = {31'd0, ent_np != {PASS_W{1'b0}}};
      end
      S_W_UPD: begin
        item_valid = (walk_bits != 6'd0);
        item_bits  = walk_bits;
        item_value = {31'd0, walk_one};
      end
      S_K_PASS: begin
        item_valid = 1'b1;
        item_bits  = pass_bits;
        item_value = pass_value;
      end
      S_K_LBLK: begin
        item_valid = 1'b1;
        item_bits  = {1'b0, grow_q} + 6'd1;
        item_value = ((32'd1 << grow_q) - 32'd1) << 1;
      end
      S_K_LEN: begin
        item_valid = 1'b1;
        item_bits  = {1'b0, lblock_new_q} + {3'd0, lg_q};
        item_value = {{(32 - LEN_W) {1'b0}}, seg_len_q};
      end
      S_K_SEGP: begin
        item_valid = 1'b1;
        item_bits  = {1'b0, lblock_new_q};
        item_value = {{(32 - LEN_W) {1'b0}}, seg_item_q};
      end
      S_P_FLUSH: begin
        item_valid = 1'b1;
        item_flush = 1'b1;
      end
      S_P_EPH: begin
        raw_valid  = 1'b1;
        raw_byte   = (raw_index_q == 3'd0) ? 8'hFF : 8'h92;
        pack_flush = raw_ready && (raw_index_q == 3'd1);
      end
      S_D_EMIT: begin
        fsm_tok_valid = body_in;
        fsm_tok_type = IJ2_TK_BODY;
        fsm_tok_payload[IJ2_TK_BODY_BLK_LSB+:K_W] = k_q;
        fsm_tok_payload[IJ2_TK_BODY_OFF_LSB+:IJ2_TK_OFF_W] = ent_q[E_PREV_LEN+:LEN_W];
        fsm_tok_payload[IJ2_TK_BODY_LEN_LSB+:IJ2_TK_OFF_W] =
            ent_q[E_CUR_LEN+:LEN_W] - ent_q[E_PREV_LEN+:LEN_W];
        fsm_tok_payload[IJ2_TK_BODY_CRC_LSB+:32] = ent_q[E_CRC+:32];
        fsm_tok_payload[IJ2_TK_BODY_LAST_LSB] = (leaf_q[N_LAST+:3] == layer_q);
      end
      S_T_END: begin
        fsm_tok_valid = !presize_q;
        fsm_tok_type = IJ2_TK_TILE_END;
        fsm_tok_payload[15:0] = pkt_q;
        fsm_tok_payload[TE_CLOSED] = closed_q;
      end
      default: begin
      end
    endcase
    if ((state_q == S_K_WAIT || state_q == S_W_WAIT) && node_rd_valid && ram_unc) begin
      hdr_clear = 1'b1;
    end
    if (state_q == S_K_SEGLB && seg_err_q) begin
      hdr_clear = 1'b1;
    end
  end

  // tile-part length of a padded tile, from its sizing pass
  always @(posedge clk) begin
    if (state_q == S_IDLE) begin
      total_bytes_q <= 32'd14;
      pad_q <= pad_in;
    end else if (state_q == S_P_NEXT) begin
      total_bytes_q <= total_bytes_q + bytes_q;
    end else if (state_q == S_T_END && presize_q) begin
      tile_size_q <= total_bytes_q;
    end
  end

  // Padding needs the size first: it is on in the bank and the last layer has a budget.
  assign in_last_layer = cfg_in[IJ2_CFG_LAYERS_LSB+:4] - 4'd1;
  assign pad_in = cfg_in[IJ2_CFG_PAD_LSB] && (cfg_in[IJ2_CFG_RATE_LSB+IJ2_CFG_RATE_W*
      in_last_layer[2:0]+:IJ2_CFG_RATE_W] != {IJ2_CFG_RATE_W{1'b0}});

  // Bytes are counted per layer, and the size reply gives, layer by layer, the tile-part length
  // up to and including that layer.
  always @(posedge clk) begin
    if (state_q == S_IDLE) begin
      for (bit_index = 0; bit_index < IJ2_MAX_LAYERS; bit_index = bit_index + 1) begin
        layer_bytes_q[bit_index] <= 32'd0;
      end
      size_sum_q <= 32'd14;
    end else if (state_q == S_P_NEXT) begin
      layer_bytes_q[layer_q] <= layer_bytes_q[layer_q] + bytes_q;
    end else if (state_q == S_SIZE_OUT) begin
      size_sum_q <= size_sum_q + layer_bytes_q[size_index_q];
      t2_size_bytes <= size_sum_q + layer_bytes_q[size_index_q];
    end
  end

  // events: lost records, state errors, voter without majority
  always @(*) begin
    ev_in_valid = 1'b0;
    ev_in_data = {IJ2_EV_W{1'b0}};
    ev_in_data[IJ2_EV_BAND_LSB+:2] = tile_msg[IJ2_TMSG_BAND_LSB+:2];
    ev_in_data[IJ2_EV_TILE_LSB+:IJ2_TILE_IDX_W] = tile_msg[IJ2_TMSG_TILE_LSB+:IJ2_TILE_IDX_W];
    ev_in_data[IJ2_EV_BANK_LSB] = tile_msg[IJ2_TMSG_BANK_LSB];
    ev_in_data[IJ2_EV_ENG_LSB+:4] = IJ2_EV_ENG_NONE;
    ev_in_data[IJ2_EV_RES_LSB+:3] = res_q;
    ev_in_data[IJ2_EV_SB_LSB+:2] = (sb_q == 4'd0) ? IJ2_SB_LL : sb_orient(sb_q);
    ev_in_data[IJ2_EV_BLK_LSB+:K_W] = k_q;
    if (ram_unc && state_checks_ram && !closed_q) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_T2_UNC;
    end else if (vote_unc && vote_live && !vote_logged_q) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_T2_VOTE;
    end else if (state_q == S_K_SEGLB && seg_err_q) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_T2_MERR;
      ev_in_data[IJ2_EV_DETAIL_LSB+:2] = 2'd2;
    end else if (rec_valid && rec_err && (state_q == S_PRE || !closed_q)) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_T2_MERR;
      ev_in_data[IJ2_EV_BLK_LSB+:K_W] = rec_k;
      ev_in_data[IJ2_EV_DETAIL_LSB] = (state_q != S_PRE);
    end
  end

  function [1:0] sb_orient;
    input [3:0] sb;
    begin
      case (sb)
        4'd1, 4'd4, 4'd7, 4'd10, 4'd13: sb_orient = IJ2_SB_HL;
        4'd2, 4'd5, 4'd8, 4'd11, 4'd14: sb_orient = IJ2_SB_LH;
        default: sb_orient = IJ2_SB_HH;
      endcase
    end
  endfunction

  ij2_fifo #(
      .WIDTH(IJ2_EV_W),
      .DEPTH(EV_DEPTH)
  ) u_ev_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ev_in_valid),
      .in_ready(ev_in_ready),
      .in_data(ev_in_data),
      .out_valid(ev_valid),
      .out_ready(ev_ready),
      .out_data(ev_data),
      .count(ev_count)
  );

  // count events lost to a full queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_lost_q <= 16'd0;
    end else if (ev_in_valid && !ev_in_ready && ev_lost_q != 16'hFFFF) begin
      ev_lost_q <= ev_lost_q + 1'b1;
    end
  end

  // correctable errors
  assign cor = ({{(IJ2_NCOR - 1) {1'b0}}, (node_rd_valid & node_cor) | (ent_rd_valid & ent_cor)}
      << IJ2_COR_T2) | ({{(IJ2_NCOR - 1) {1'b0}}, vote_cor} << IJ2_COR_VOTE);

  // Fields and status this unit leaves unused, gathered for the linter.
  wire unused_inputs = &{
    1'b0,
    cfg_glb,
    cfg_tile,
    geom_w,
    geom_h,
    geom_level,
    geom_orient,
    geom_nblocks,
    tk_count,
    ev_count,
    level_span_w,
    level_span_h,
    child_span_w,
    child_span_h,
    in_last_layer
  };

endmodule
