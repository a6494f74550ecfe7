// Codestream assembly and output

module ij2_cs (
    clk,
    rst_n,
    cfg_frame,
    cfg_glb,
    t2_tk_valid,
    t2_tk_ready,
    t2_tk_data,
    pcrd_tile_valid,
    pcrd_tile_ready,
    pcrd_tile_data,
    t2_tile_valid,
    t2_tile_ready,
    t2_tile_data,
    m_cs_tdata,
    m_cs_tkeep,
    m_cs_tlast,
    m_cs_tdest,
    m_cs_tvalid,
    m_cs_tready,
    cs_slot_free,
    cs_eoc_valid,
    cs_eoc_band,
    cs_eoc_bank,
    cs_reenc_valid,
    cs_reenc_ready,
    cs_reenc_data,
    disp_reenc_done,
    cs_zero_valid,
    cs_zero_ready,
    cs_zero_data,
    pcrd_zero_done,
    t2_replay_valid,
    t2_replay_slot,
    mem_ar_valid,
    mem_ar_ready,
    mem_ar_addr,
    mem_ar_len,
    mem_r_valid,
    mem_r_data,
    mem_r_last,
    mem_r_err,
    mem_aw_valid,
    mem_aw_ready,
    mem_aw_addr,
    mem_aw_len,
    mem_w_valid,
    mem_w_ready,
    mem_w_data,
    mem_w_strb,
    mem_w_last,
    mem_b_valid,
    mem_b_err,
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

  // tokens from tier-2
  input wire t2_tk_valid;
  output wire t2_tk_ready;
  input wire [IJ2_TK_W-1:0] t2_tk_data;

  // tile messages to tier-2, with the replay of a rebuilt tile
  input wire pcrd_tile_valid;
  output wire pcrd_tile_ready;
  input wire [IJ2_TMSG_W-1:0] pcrd_tile_data;
  output wire t2_tile_valid;
  input wire t2_tile_ready;
  output wire [IJ2_TMSG_W-1:0] t2_tile_data;

  // codestream output
  output wire [IJ2_CS_DATA_W-1:0] m_cs_tdata;
  output wire [IJ2_CS_KEEP_W-1:0] m_cs_tkeep;
  output wire m_cs_tlast;
  output wire [1:0] m_cs_tdest;
  output wire m_cs_tvalid;
  input wire m_cs_tready;

  // slots, frames and re-encoding
  output reg cs_slot_free;
  output reg cs_eoc_valid;
  output reg [1:0] cs_eoc_band;
  output reg cs_eoc_bank;
  output wire cs_reenc_valid;
  input wire cs_reenc_ready;
  output wire [IJ2_DESC_W-1:0] cs_reenc_data;
  input wire disp_reenc_done;

  // zero passes for a block that failed after its re-encode, and the replay mark for tier-2
  output wire cs_zero_valid;
  input wire cs_zero_ready;
  output wire [IJ2_DESC_W-1:0] cs_zero_data;
  input wire pcrd_zero_done;
  output wire t2_replay_valid;
  output wire [7:0] t2_replay_slot;

  // memory read port
  output wire mem_ar_valid;
  input wire mem_ar_ready;
  output wire [IJ2_ADDR_W-1:0] mem_ar_addr;
  output wire [IJ2_LEN_W-1:0] mem_ar_len;
  input wire mem_r_valid;
  input wire [IJ2_DATA_W-1:0] mem_r_data;
  input wire mem_r_last;
  input wire mem_r_err;

  // memory write port
  output wire mem_aw_valid;
  input wire mem_aw_ready;
  output wire [IJ2_ADDR_W-1:0] mem_aw_addr;
  output wire [IJ2_LEN_W-1:0] mem_aw_len;
  output wire mem_w_valid;
  input wire mem_w_ready;
  output wire [IJ2_DATA_W-1:0] mem_w_data;
  output wire [IJ2_STRB_W-1:0] mem_w_strb;
  output wire mem_w_last;
  input wire mem_b_valid;
  input wire mem_b_err;

  // events
  output wire ev_valid;
  input wire ev_ready;
  output wire [IJ2_EV_W-1:0] ev_data;
  output wire [IJ2_NCOR-1:0] cor;

  localparam K_W = IJ2_DESC_BLK_W;
  localparam EV_DEPTH = 4;

  // sequencer states
  localparam [5:0] S_IDLE = 6'd0;
  localparam [5:0] S_SETUP0 = 6'd1;
  localparam [5:0] S_SETUP1 = 6'd2;
  localparam [5:0] S_MAIN = 6'd3;
  localparam [5:0] S_SOT = 6'd4;
  localparam [5:0] S_TOK = 6'd5;
  localparam [5:0] S_BODY_SETUP = 6'd6;
  localparam [5:0] S_BODY_ADDR = 6'd7;
  localparam [5:0] S_BODY = 6'd8;
  localparam [5:0] S_BODY_CHECK = 6'd9;
  localparam [5:0] S_EOC = 6'd10;
  localparam [5:0] S_FLUSH = 6'd11;
  localparam [5:0] S_DRAIN = 6'd12;
  localparam [5:0] S_PATCH = 6'd13;
  localparam [5:0] S_PATCH_WAIT = 6'd14;
  localparam [5:0] S_OUT = 6'd15;
  localparam [5:0] S_DONE = 6'd16;
  localparam [5:0] S_REWIND = 6'd17;
  localparam [5:0] S_RB_DRAIN = 6'd18;
  localparam [5:0] S_RB_AGAIN = 6'd19;
  localparam [5:0] S_SETUP2 = 6'd20;
  localparam [5:0] S_SETUP3 = 6'd21;
  localparam [5:0] S_COM = 6'd22;
  localparam [5:0] S_COM_ZERO = 6'd23;
  localparam [5:0] S_SOD = 6'd24;
  localparam [5:0] S_SETUP4 = 6'd25;
  localparam [5:0] S_DESC0 = 6'd26;
  localparam [5:0] S_DESC1 = 6'd27;
  localparam [5:0] S_DESC_WAIT = 6'd28;
  localparam [5:0] S_REENC_REQ = 6'd29;
  localparam [5:0] S_REENC_WAIT = 6'd30;
  localparam [5:0] S_REENC_FAIL = 6'd31;
  localparam [5:0] S_FAIL_LOG = 6'd32;
  localparam [5:0] S_REPLAY = 6'd33;
  localparam [5:0] S_ZERO_REQ = 6'd34;
  localparam [5:0] S_ZERO_WAIT = 6'd35;

  // tile-part size that tier-2 found for a padded tile
  localparam TS_SIZE_LSB = 48;
  localparam TS_SIZED = 80;
  localparam PK_REWIND = 23;
  localparam PK_RES_LSB = 20;


  wire [5:0] state_q;
  reg [5:0] state_d;
  wire state_cor;
  wire tile_cor;
  wire tile_unc;
  wire block_cor;
  wire block_unc;
  wire wr_state_cor;
  wire replay_cor;
  wire replay_unc;
  reg vote_unc_q;
  wire vote_unc_log;

  // tile
  wire [IJ2_TMSG_W-1:0] tile_q;
  wire [IJ2_CFG_W-1:0] cfg_tile;
  reg [IJ2_ADDR_W-1:0] slot_addr_q;
  reg [IJ2_ADDR_W-1:0] tp_base_q;
  reg [IJ2_ADDR_W-1:0] cw_base_q;
  wire first_tile_q;
  wire last_tile_q;
  reg [6:0] index_q;
  reg [31:0] staged_q;
  reg [31:0] sot_off_q;
  reg [31:0] psot_q;
  reg [31:0] pkt_off_q;
  reg [127:0] pkt_acc_q;
  wire readback_start;
  wire readback_bad;
  reg tp_sized_q;
  reg [31:0] tp_size_q;
  wire com_more;
  wire [31:0] seg_left;
  wire [3:0] pad_last;
  wire [15:0] com_lcom;

  // spare-area rebuild
  reg spare_q;
  reg tp_lost_q;
  reg rebuild_go_q;
  reg [1:0] rebuild_cause_q;
  reg [31:0] resume_q;
  reg zero_prefix_q;
  wire out_step;
  wire out_pop;
  wire out_last;
  wire sent_bad;
  wire rb_retried;
  wire [IJ2_CS_BEAT_W-1:0] out_beat;
  wire prefix_match;
  wire replay_emit;
  wire rebuild_log;
  wire tile_open;
  reg realloc_q;
  reg reemit_go_q;
  reg reemit_q;
  reg zero_done_q;
  reg [IJ2_DESC_W-1:0] zero_desc;
  wire [IJ2_ADDR_W-1:0] tp_area;
  // body piece
  wire [K_W-1:0] body_k_q;
  reg [19:0] body_off_q;
  reg [19:0] body_len_q;
  reg [31:0] body_crc_exp_q;
  reg [IJ2_ADDR_W-1:0] body_src_q;
  reg [19:0] body_left_q;
  reg [3:0] body_pos_q;
  reg [31:0] crc_q;
  reg body_err_q;
  wire body_fail;
  wire body_reenc;
  reg [31:0] piece_off_q;
  reg [127:0] piece_acc_q;

  // re-encoding
  reg [IJ2_DESC_W-1:0] desc_q;
  reg desc_bad_q;
  reg retry_q;
  reg [2:0] pkt_res_q;
  wire desc_bad;
  wire [2:0] fail_res;
  wire [1:0] fail_sb;
  reg rewind_piece_q;
  reg reenc_used_q;
  reg [K_W-1:0] reenc_k_q;
  reg reenc_done_q;
  wire [31:0] rewind_off;
  wire [127:0] rewind_acc;
  wire rewind_ready;

  // byte packer
  reg [255:0] pack_acc_q;
  reg [4:0] pack_fill_q;
  reg pack_push;
  reg [127:0] pack_data;
  reg [4:0] pack_count;
  wire pack_ready;
  reg [127:0] pack_mask;
  integer lane;
  wire pack_pop;
  reg pack_flush;
  wire wq_in_valid;
  wire wq_in_ready;
  wire [IJ2_DATA_W+IJ2_STRB_W-1:0] wq_in_data;
  wire [5:0] wq_count;

  // write side
  reg wr_flush_q;
  wire wr_in_burst;
  wire wr_aw_pending;
  wire [5:0] wr_out;
  wire wr_replay_idle;
  wire wr_data_retried;
  wire patch_done;
  wire patch_err;
  wire patch_retry;


  // Psot patch
  wire [IJ2_ADDR_W-1:0] patch_pos;
  wire [255:0] patch_data;
  wire [31:0] patch_strb;

  // reads
  wire rd_start;
  reg [IJ2_ADDR_W-1:0] rd_start_addr;
  reg [27:0] rd_start_beats;
  wire [27:0] rd_body_beats;
  wire [27:0] rd_staged_beats;
  reg [IJ2_ADDR_W-1:0] desc_base_q;
  wire rd_idle;
  wire rd_drained;
  wire rq_out_valid;
  reg rq_out_ready;
  wire [IJ2_DATA_W:0] rq_out_data;

  // output

  // checks
  wire [IJ2_ADDR_W-1:0] slot_addr;
  wire [6:0] main_len;
  wire [7:0] main_byte;
  reg [7:0] sot_byte;
  wire [4:0] body_room;
  wire [3:0] body_take;
  wire body_pop;
  wire piece_load;
  reg piece_valid_q;
  reg [63:0] piece_data_q;
  reg [3:0] piece_count_q;
  wire [127:0] body_shift;
  wire [31:0] crc_next;
  wire crc_ram_en;
  wire crc_ram_we;
  wire [31:0] crc_ram_rdata;
  wire crc_ram_valid;
  wire crc_ram_cor;
  wire crc_ram_unc;
  reg crc_lost_q;
  reg ev_in_valid;
  reg [IJ2_EV_W-1:0] ev_in_data;
  wire ev_in_ready;
  wire [$clog2(EV_DEPTH):0] ev_count;
  reg [15:0] ev_lost_q;
  wire [IJ2_TK_TYPE_W-1:0] tk_type;
  wire [IJ2_TK_PAYLOAD_W-1:0] tk_payload;
  wire tk_take;

  assign cfg_tile = cfg_frame[tile_q[IJ2_TMSG_BANK_LSB]*IJ2_CFG_W+:IJ2_CFG_W];
  assign tk_type = t2_tk_data[IJ2_TK_PAYLOAD_W+:IJ2_TK_TYPE_W];
  assign tk_payload = t2_tk_data[IJ2_TK_PAYLOAD_W-1:0];

  ij2_cs_hdr #(
      .CFG_W  (IJ2_CFG_W),
      .INDEX_W(IJ2_CS_INDEX_W)
  ) u_main_hdr (
      .cfg(cfg_tile),
      .index(index_q),
      .length(main_len),
      .data(main_byte)
  );

  // SOT and SOD
  always @(*) begin
    case (index_q[3:0])
      4'd0: sot_byte = 8'hFF;
      4'd1: sot_byte = 8'h90;
      4'd3: sot_byte = 8'h0A;
      4'd4: sot_byte = {4'd0, tile_q[IJ2_TMSG_TILE_LSB+8+:4]};
      4'd5: sot_byte = tile_q[IJ2_TMSG_TILE_LSB+:8];
      4'd11: sot_byte = 8'h01;
      4'd12: sot_byte = 8'hFF;
      4'd13: sot_byte = 8'h93;
      default: sot_byte = 8'h00;
    endcase
  end

  // tokens are taken only in the token state
  assign tk_take = (state_q == S_IDLE && t2_tk_valid && tk_type == IJ2_TK_TILE_START) ||
      (state_q == S_TOK && t2_tk_valid && (tk_type == IJ2_TK_TILE_END ||
      tk_type == IJ2_TK_BODY || ((tk_type == IJ2_TK_HDR || tk_type == IJ2_TK_PKT_START) &&
      pack_ready)));
  assign t2_tk_ready = rst_n & tk_take;

  // Bodies move at most one half beat a cycle, so the CRC step spans eight bytes and fits the
  // clock period.
  assign body_room = body_pos_q[3] ? 5'd16 - {1'b0, body_pos_q} : 5'd8 - {1'b0, body_pos_q};
  assign body_take = ({15'd0, body_room} > body_left_q) ? body_left_q[3:0] : body_room[3:0];
  assign body_shift = rq_out_data[IJ2_DATA_W-1:0] >> {body_pos_q, 3'd0};
  assign body_pop = ({1'b0, body_pos_q} + {1'b0, body_take} == 5'd16) ||
      ({16'd0, body_take} == body_left_q);

  // The shifted half beat is registered before the CRC step and the packer, which keeps the
  // read queue, the byte shift and the CRC out of one cycle.
  assign piece_load = (state_q == S_BODY) && rq_out_valid && (body_left_q != 20'd0) &&
      (!piece_valid_q || pack_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piece_valid_q <= 1'b0;
    end else if (piece_load) begin
      piece_valid_q <= 1'b1;
    end else if (pack_push && state_q == S_BODY) begin
      piece_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (piece_load) begin
      piece_data_q  <= (spare_q && rq_out_data[IJ2_DATA_W]) ? 64'd0 : body_shift[63:0];
      piece_count_q <= body_take;
    end
  end

  ij2_crc32 #(
      .BYTES(8)
  ) u_crc (
      .crc_in(crc_q),
      .data(piece_data_q),
      .count(piece_count_q),
      .crc_out(crc_next)
  );

  // A failed piece is re-encoded once, so its prefix CRC is kept only when no retry follows.
  assign body_fail  = body_err_q || (~crc_q != body_crc_exp_q && !crc_lost_q);
  assign body_reenc = body_fail && !(reenc_used_q && reenc_k_q == body_k_q);

  // prefix CRC of each block between its pieces
  assign crc_ram_en = (state_q == S_BODY_SETUP) || crc_ram_we;
  assign crc_ram_we = (state_q == S_BODY_CHECK) && !body_reenc;

  ij2_ram_secded #(
      .DATA_W(32),
      .DEPTH (2048),
      .ADDR_W(K_W)
  ) u_crc_ram (
      .clk(clk),
      .rst_n(rst_n),
      .en(crc_ram_en),
      .we(crc_ram_we),
      .addr(body_k_q),
      .wdata(crc_q),
      .rd_valid(crc_ram_valid),
      .rdata(crc_ram_rdata),
      .err_cor(crc_ram_cor),
      .err_unc(crc_ram_unc)
  );

  // A prefix CRC lost to an uncorrectable error cannot check the piece, so its bytes are sent as
  // read and the computed CRC is stored for the next piece.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_lost_q <= 1'b0;
    end else if (state_q == S_BODY_ADDR) begin
      crc_lost_q <= 1'b0;
    end else if (state_q == S_BODY && crc_ram_valid && crc_ram_unc && body_off_q != 20'd0) begin
      crc_lost_q <= 1'b1;
    end
  end

  // packer input by state
  always @(*) begin
    pack_push = 1'b0;
    pack_data = 128'd0;
    pack_count = 5'd0;
    pack_flush = 1'b0;
    rq_out_ready = 1'b0;
    case (state_q)
      S_MAIN: begin
        pack_push = pack_ready;
        pack_data[7:0] = main_byte;
        pack_count = 5'd1;
      end
      S_SOT, S_SOD: begin
        pack_push = pack_ready;
        pack_data[7:0] = sot_byte;
        pack_count = 5'd1;
      end
      S_COM: begin
        pack_push = pack_ready;
        pack_data[47:0] = {16'd0, com_lcom[7:0], com_lcom[15:8], 8'h64, 8'hFF};
        pack_count = 5'd6;
      end
      S_COM_ZERO: begin
        pack_push  = pack_ready && (seg_left != 32'd0);
        pack_count = (seg_left >= 32'd8) ? 5'd8 : {1'b0, seg_left[3:0]};
      end
      S_TOK: begin
        pack_push = t2_tk_valid && tk_type == IJ2_TK_HDR && pack_ready;
        pack_data[63:0] = tk_payload[63:0];
        pack_count = {1'b0, tk_payload[IJ2_TK_HDR_BYTES_LSB+:4]};
      end
      S_BODY: begin
        pack_push = piece_valid_q && pack_ready;
        pack_data = {64'd0, piece_data_q};
        pack_count = {1'b0, piece_count_q};
        rq_out_ready = piece_load && body_pop;
      end
      S_EOC: begin
        pack_push = pack_ready;
        pack_data[7:0] = index_q[0] ? 8'hD9 : 8'hFF;
        pack_count = 5'd1;
      end
      S_FLUSH: begin
        pack_flush = 1'b1;
      end
      S_OUT: begin
        rq_out_ready = out_pop;
      end
      S_RB_DRAIN, S_DESC_WAIT: begin
        rq_out_ready = rq_out_valid;
      end
      default: begin
      end
    endcase
  end

  // keep only the counted bytes
  always @(*) begin
    for (lane = 0; lane < 16; lane = lane + 1) begin
      pack_mask[8*lane+:8] = (lane < pack_count) ? 8'hFF : 8'h00;
    end
  end

  // pack bytes into 16-byte beats
  assign pack_ready = (pack_fill_q < 5'd16);
  assign pack_pop = (pack_fill_q >= 5'd16) && wq_in_ready;
  assign wq_in_valid = pack_pop ||
      (pack_flush && pack_fill_q != 5'd0 && pack_fill_q < 5'd16 && state_q != S_REWIND);
  assign wq_in_data = {
    (pack_fill_q >= 5'd16) ? 16'hFFFF : ((16'd1 << pack_fill_q[3:0]) - 16'd1), pack_acc_q[127:0]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_fill_q <= 5'd0;
      pack_acc_q  <= 256'd0;
    end else if (rewind_ready) begin
      pack_acc_q  <= {128'd0, rewind_acc};
      pack_fill_q <= {1'b0, rewind_off[3:0]};
    end else if (wq_in_valid && wq_in_ready) begin
      pack_acc_q  <= {128'd0, pack_acc_q[255:128]};
      pack_fill_q <= (pack_fill_q >= 5'd16) ? pack_fill_q - 5'd16 : 5'd0;
    end else if (pack_push) begin
      pack_acc_q  <= pack_acc_q | ({128'd0, pack_data & pack_mask} << {pack_fill_q, 3'd0});
      pack_fill_q <= pack_fill_q + pack_count;
    end
  end

  // Psot bytes at SOT + 6, big-endian
  assign patch_pos = sot_off_q + 32'd6;
  assign patch_data = {224'd0, psot_q[7:0], psot_q[15:8], psot_q[23:16], psot_q[31:24]} <<
      {patch_pos[3:0], 3'd0};
  assign patch_strb = 32'h0000_000F << patch_pos[3:0];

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
      .patch(state_q == S_PATCH),
      .patch_wait(state_q == S_PATCH_WAIT),
      .patch_clear(state_q == S_DRAIN),
      .patch_addr(tp_base_q + {patch_pos[31:4], 4'd0}),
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

  // reads: codeword pieces, the descriptor, then the staged tile-part
  assign readback_start = (state_q == S_PATCH_WAIT) && (wr_out == 6'd0) &&
      !(patch_err && !(patch_retry && spare_q));
  assign rd_body_beats = (body_len_q == 20'd0) ? 28'd0 :
      ({24'd0, body_src_q[3:0]} + {8'd0, body_len_q} + 28'd15) >> 4;
  assign rd_staged_beats = staged_q[31:4] + {27'd0, staged_q[3:0] != 4'd0};
  assign rd_start = (state_q == S_BODY_ADDR) || (state_q == S_RB_AGAIN) || readback_start ||
      (state_q == S_DESC1);

  always @(*) begin
    if (state_q == S_BODY_ADDR) begin
      rd_start_addr  = {body_src_q[31:4], 4'd0};
      rd_start_beats = rd_body_beats;
    end else if (state_q == S_RB_AGAIN) begin
      rd_start_addr  = tp_base_q + {out_beat, 4'd0};
      rd_start_beats = rd_staged_beats - out_beat;
    end else if (state_q == S_DESC1) begin
      rd_start_addr = desc_base_q + {{(IJ2_ADDR_W - K_W - IJ2_REC_BYTES_LOG2) {1'b0}}, body_k_q,
          IJ2_REC_DESC_OFF[IJ2_REC_BYTES_LOG2-1:0]};
      rd_start_beats = 28'd1;
    end else begin
      rd_start_addr  = tp_base_q;
      rd_start_beats = rd_staged_beats;
    end
  end

  always @(posedge clk) begin
    if (state_q == S_DESC0) begin
      desc_base_q <= slot_addr_q + cfg_glb[IJ2_GLB_REC_OFF_LSB+:32];
    end
  end

  wire reader_queue_cor;
  wire reader_queue_unc;

  ij2_cs_rd #(
      .ADDR_W(IJ2_ADDR_W),
      .DATA_W(IJ2_DATA_W),
      .LEN_W (IJ2_LEN_W),
      .BEAT_W(IJ2_CS_BEAT_W)
  ) u_reader (
      .clk(clk),
      .rst_n(rst_n),
      .start(rd_start),
      .start_addr(rd_start_addr),
      .start_beats(rd_start_beats),
      .stop(state_q == S_RB_DRAIN),
      .finish(state_q == S_BODY_CHECK || state_q == S_DONE ||
              (state_q == S_DESC_WAIT && rq_out_valid)),
      .idle(rd_idle),
      .drained(rd_drained),
      .beat_valid(rq_out_valid),
      .beat_ready(rq_out_ready),
      .beat_data(rq_out_data[IJ2_DATA_W-1:0]),
      .beat_err(rq_out_data[IJ2_DATA_W]),
      .mem_ar_valid(mem_ar_valid),
      .mem_ar_ready(mem_ar_ready),
      .mem_ar_addr(mem_ar_addr),
      .mem_ar_len(mem_ar_len),
      .mem_r_valid(mem_r_valid),
      .mem_r_data(mem_r_data),
      .mem_r_last(mem_r_last),
      .mem_r_err(mem_r_err),
      .queue_cor(reader_queue_cor),
      .queue_unc(reader_queue_unc)
  );

  ij2_cs_out #(
      .DATA_W(IJ2_DATA_W),
      .OFF_W (IJ2_CS_OFF_W),
      .BEAT_W(IJ2_CS_BEAT_W)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .fresh(state_q == S_SETUP0 && !spare_q),
      .start(readback_start),
      .load(state_q == S_PATCH_WAIT && state_d == S_OUT),
      .active(state_q == S_OUT),
      .again(state_q == S_RB_AGAIN),
      .staged(staged_q),
      .spare(spare_q),
      .resume(resume_q),
      .band(tile_q[IJ2_TMSG_BAND_LSB+:2]),
      .beat_valid(rq_out_valid),
      .beat_data(rq_out_data[IJ2_DATA_W-1:0]),
      .beat_err(rq_out_data[IJ2_DATA_W]),
      .beat_pop(out_pop),
      .m_cs_tdata(m_cs_tdata),
      .m_cs_tkeep(m_cs_tkeep),
      .m_cs_tlast(m_cs_tlast),
      .m_cs_tdest(m_cs_tdest),
      .m_cs_tvalid(m_cs_tvalid),
      .m_cs_tready(m_cs_tready),
      .out_step(out_step),
      .out_last(out_last),
      .readback_bad(readback_bad),
      .sent_bad(sent_bad),
      .rb_retried(rb_retried),
      .sent_beats(out_beat),
      .rebuild_log(rebuild_log),
      .prefix_match(prefix_match)
  );

  ij2_cs_pad #(
      .DIM_W (IJ2_CFG_DIM_W),
      .TILE_W(IJ2_TILE_W),
      .RATE_W(IJ2_CFG_RATE_W),
      .OFF_W (IJ2_CS_OFF_W)
  ) u_pad (
      .clk(clk),
      .setup0(state_q == S_SETUP0),
      .setup1(state_q == S_SETUP1),
      .setup2(state_q == S_SETUP2),
      .setup3(state_q == S_SETUP3),
      .setup4(state_q == S_SETUP4),
      .com_push(state_q == S_COM && pack_push),
      .zero_push(state_q == S_COM_ZERO && pack_push),
      .tile(tile_q[IJ2_TMSG_TILE_LSB+:IJ2_TILE_W]),
      .image_w(cfg_tile[IJ2_CFG_WIDTH_LSB+:IJ2_CFG_DIM_W]),
      .image_h(cfg_tile[IJ2_CFG_HEIGHT_LSB+:IJ2_CFG_DIM_W]),
      .tile_code(cfg_tile[IJ2_CFG_TILE_LSB+:2]),
      .pad_on(cfg_tile[IJ2_CFG_PAD_LSB] && tp_sized_q),
      .last_rate(cfg_tile[IJ2_CFG_RATE_LSB+IJ2_CFG_RATE_W*pad_last[2:0]+:IJ2_CFG_RATE_W]),
      .tp_size(tp_size_q),
      .first_tile(first_tile_q),
      .last_tile(last_tile_q),
      .com_more(com_more),
      .seg_left(seg_left),
      .com_lcom(com_lcom)
  );
  assign pad_last = cfg_tile[IJ2_CFG_LAYERS_LSB+:4] - 4'd1;

  // sequencer
  assign slot_addr = cfg_glb[IJ2_GLB_SLOT_BASE_LSB+:32] +
      ({24'd0, tile_q[IJ2_TMSG_SLOT_LSB+:8]} << cfg_glb[IJ2_GLB_SLOT_LOG2_LSB+:5]);

  // voted tile message and block number
  ij2_vote_word #(
      .WIDTH(IJ2_TMSG_W)
  ) u_tile_vote (
      .clk(clk),
      .rst_n(rst_n),
      .we(state_q == S_IDLE && tk_take),
      .d(tk_payload[IJ2_TMSG_W-1:0]),
      .q(tile_q),
      .err_cor(tile_cor),
      .err_unc(tile_unc)
  );

  ij2_vote_word #(
      .WIDTH(K_W)
  ) u_block_vote (
      .clk(clk),
      .rst_n(rst_n),
      .we(state_q == S_TOK && tk_take && tk_type == IJ2_TK_BODY),
      .d(tk_payload[IJ2_TK_BODY_BLK_LSB+:K_W]),
      .q(body_k_q),
      .err_cor(block_cor),
      .err_unc(block_unc)
  );

  // A word without a majority is logged once, and the unit goes on with the first copy.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vote_unc_q <= 1'b0;
    end else begin
      vote_unc_q <= tile_unc || block_unc;
    end
  end
  assign vote_unc_log = (tile_unc || block_unc) && !vote_unc_q;

  // The sequencer state is voted bit by bit, because it feeds back on itself every cycle.
  ij2_vote_bit #(
      .WIDTH(6),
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
        if (pack_push && seg_left <= 32'd8) begin
          state_d = (com_more) ? S_COM : S_SOD;
        end else if (seg_left == 32'd0) begin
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
          state_d = ((tp_lost_q && !spare_q) || realloc_q) ? S_REPLAY : S_PATCH;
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_flush_q <= 1'b0;
      cs_slot_free <= 1'b0;
      cs_eoc_valid <= 1'b0;
      cs_eoc_band <= 2'd0;
      cs_eoc_bank <= 1'b0;
      index_q <= 7'd0;
      staged_q <= 32'd0;
      body_err_q <= 1'b0;
    end else begin
      cs_slot_free <= 1'b0;
      cs_eoc_valid <= 1'b0;
      if (pack_push) begin
        staged_q <= staged_q + {27'd0, pack_count};
      end
      case (state_q)
        S_IDLE: begin
          if (tk_take) begin
            staged_q <= 32'd0;
            wr_flush_q <= 1'b0;
          end
        end
        S_SETUP4: index_q <= 7'd0;
        S_MAIN: begin
          if (pack_push) begin
            index_q <= (index_q + 7'd1 == main_len) ? 7'd0 : index_q + 7'd1;
          end
        end
        S_SOT, S_SOD, S_EOC: begin
          if (pack_push) begin
            index_q <= index_q + 7'd1;
          end
        end
        S_TOK: begin
          if (tk_take && tk_type == IJ2_TK_PKT_START && tk_payload[PK_REWIND]) begin
            wr_flush_q <= 1'b1;
          end else if (tk_take && tk_type == IJ2_TK_TILE_END) begin
            index_q <= 7'd0;
          end
        end
        S_BODY_ADDR: body_err_q <= 1'b0;
        S_BODY: begin
          if (piece_load && rq_out_data[IJ2_DATA_W]) begin
            body_err_q <= 1'b1;
          end
        end
        S_REENC_REQ: begin
          if (cs_reenc_ready) begin
            wr_flush_q <= 1'b1;
          end
        end
        S_FLUSH: begin
          if (pack_fill_q == 5'd0 || (wq_in_valid && wq_in_ready && pack_fill_q < 5'd16)) begin
            wr_flush_q <= 1'b1;
          end
        end
        S_REWIND: begin
          if (rewind_ready) begin
            wr_flush_q <= 1'b0;
            staged_q <= rewind_off;
          end
        end
        S_DRAIN: begin
          if (state_d != S_DRAIN) begin
            wr_flush_q <= 1'b0;
          end
        end
        S_DONE: begin
          if (rd_drained && !rq_out_valid) begin
            cs_slot_free <= 1'b1;
            cs_eoc_valid <= last_tile_q;
            cs_eoc_band <= tile_q[IJ2_TMSG_BAND_LSB+:2];
            cs_eoc_bank <= tile_q[IJ2_TMSG_BANK_LSB];
          end
        end
        default: begin
        end
      endcase
    end
  end

  // tile and piece registers
  always @(posedge clk) begin
    case (state_q)
      S_IDLE: begin
        tp_sized_q <= tk_payload[TS_SIZED];
        tp_size_q <= tk_payload[TS_SIZE_LSB+:32];
      end
      S_SETUP0: begin
        slot_addr_q <= slot_addr;
      end
      S_SETUP1: begin
        tp_base_q <= tp_area;
        cw_base_q <= slot_addr_q + cfg_glb[IJ2_GLB_CW_OFF_LSB+:32];
        sot_off_q <= first_tile_q ? {25'd0, main_len} : 32'd0;
      end
      S_TOK: begin
        if (tk_take && tk_type == IJ2_TK_BODY) begin
          body_off_q <= tk_payload[IJ2_TK_BODY_OFF_LSB+:20];
          body_len_q <= tk_payload[IJ2_TK_BODY_LEN_LSB+:20];
          body_crc_exp_q <= tk_payload[IJ2_TK_BODY_CRC_LSB+:32];
        end
        if (tk_take && tk_type == IJ2_TK_TILE_END) begin
          psot_q <= staged_q - sot_off_q;
        end
        if (tk_take && tk_type == IJ2_TK_PKT_START && !tk_payload[PK_REWIND]) begin
          pkt_off_q <= staged_q;
          pkt_acc_q <= pack_acc_q[127:0];
        end
      end
      S_BODY_SETUP: begin
        body_src_q <= cw_base_q + ({21'd0, body_k_q} << cfg_glb[IJ2_GLB_CW_LOG2_LSB+:5]) +
            {12'd0, body_off_q};
        body_left_q <= body_len_q;
      end
      S_BODY_ADDR: begin
        crc_q <= 32'hFFFF_FFFF;
        body_pos_q <= body_src_q[3:0];
      end
      S_BODY: begin
        if (piece_load) begin
          body_left_q <= body_left_q - {16'd0, body_take};
          body_pos_q  <= body_pos_q + body_take;
        end
        if (pack_push) begin
          crc_q <= crc_next;
        end else if (crc_ram_valid && body_off_q != 20'd0) begin
          crc_q <= crc_ram_rdata;
        end
      end
      default: begin
      end
    endcase
  end

  // The failing block's resolution and subband come from its record. A descriptor that cannot
  // be read, or names another block, leaves the packet's resolution and subband 0.
  assign desc_bad = rq_out_data[IJ2_DATA_W] ||
      (rq_out_data[IJ2_DESC_SLOT_LSB+:IJ2_DESC_SLOT_W] != tile_q[IJ2_TMSG_SLOT_LSB+:8]) ||
      (rq_out_data[IJ2_DESC_BLK_LSB+:K_W] != body_k_q);
  assign fail_res = desc_bad_q ? pkt_res_q : desc_q[IJ2_DESC_RES_LSB+:3];
  assign fail_sb = desc_bad_q ? IJ2_SB_LL : desc_q[IJ2_DESC_SB_LSB+:2];

  // log failures and write errors
  always @(*) begin
    ev_in_valid = 1'b0;
    ev_in_data = {IJ2_EV_W{1'b0}};
    ev_in_data[IJ2_EV_BAND_LSB+:2] = tile_q[IJ2_TMSG_BAND_LSB+:2];
    ev_in_data[IJ2_EV_TILE_LSB+:IJ2_TILE_IDX_W] = tile_q[IJ2_TMSG_TILE_LSB+:IJ2_TILE_IDX_W];
    ev_in_data[IJ2_EV_BANK_LSB] = tile_q[IJ2_TMSG_BANK_LSB];
    ev_in_data[IJ2_EV_ENG_LSB+:4] = IJ2_EV_ENG_NONE;
    ev_in_data[IJ2_EV_BLK_LSB+:K_W] = body_k_q;
    if (state_q == S_FAIL_LOG || state_q == S_REENC_FAIL) begin
      ev_in_data[IJ2_EV_RES_LSB+:3] = fail_res;
      ev_in_data[IJ2_EV_SB_LSB+:2]  = fail_sb;
    end
    if (state_q == S_FAIL_LOG) begin
      ev_in_data[IJ2_EV_DETAIL_LSB] = spare_q;
    end
    if (vote_unc_log) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_CS_VOTE_UNC;
      ev_in_data[IJ2_EV_DETAIL_LSB+:2] = {block_unc, tile_unc};
    end else if (replay_unc) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_BLK_LSB+:K_W] = {K_W{1'b0}};
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_REPLAY_UNC;
    end else if (state_q == S_BODY_CHECK && crc_lost_q) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_RES_LSB+:3] = pkt_res_q;
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_CS_CRC_UNC;
    end else if (state_q == S_FAIL_LOG && body_err_q) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_CW_RERR;
    end else if (state_q == S_FAIL_LOG) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_CRC_MISMATCH;
    end else if (state_q == S_REENC_FAIL) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_REENCODE_FAIL;
      ev_in_data[IJ2_EV_DETAIL_LSB] = desc_bad_q;
    end else if (rebuild_log) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_BLK_LSB+:K_W] = {K_W{1'b0}};
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_REBUILD;
      ev_in_data[IJ2_EV_DETAIL_LSB+:4] = {zero_prefix_q, prefix_match, rebuild_cause_q};
    end else if (readback_bad || sent_bad) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_BLK_LSB+:K_W] = {K_W{1'b0}};
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_READBACK_ERR;
      ev_in_data[IJ2_EV_DETAIL_LSB] = rb_retried;
    end else if (mem_b_valid && mem_b_err) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_BLK_LSB+:K_W] = {K_W{1'b0}};
      ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_TP_WERR;
      ev_in_data[IJ2_EV_DETAIL_LSB+:2] = {
        (state_q == S_PATCH || state_q == S_PATCH_WAIT) ? patch_retry : wr_data_retried,
        state_q == S_PATCH || state_q == S_PATCH_WAIT
      };
    end
  end

  // queue error pulses
  wire [0:0] fifo_cor;
  wire [0:0] fifo_unc;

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
      .count(ev_count),
      .err_cor(fifo_cor[0]),
      .err_unc(fifo_unc[0])
  );

  // count events lost to a full queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_lost_q <= 16'd0;
    end else if (ev_in_valid && !ev_in_ready && ev_lost_q != 16'hFFFF) begin
      ev_lost_q <= ev_lost_q + 1'b1;
    end
  end

  // gather queue errors
  wire queue_cor = (|fifo_cor) | writer_queue_cor | reader_queue_cor;

  // re-encode request with the descriptor read from the block record
  assign cs_reenc_valid = (state_q == S_REENC_REQ);
  assign cs_reenc_data = desc_q;
  assign cor = {{(IJ2_NCOR - IJ2_COR_VOTE - 1) {1'b0}},
      state_cor | wr_state_cor | tile_cor | block_cor,
      {(IJ2_COR_VOTE - IJ2_COR_T2 - 1) {1'b0}}, crc_ram_cor | replay_cor | queue_cor, {IJ2_COR_T2{1'b0}}};

  // A piece restart rewinds like a packet, to the staged offset where the piece began.
  assign rewind_ready = (state_q == S_REWIND) && (pack_fill_q < 5'd16) && (wq_count == 0) &&
      !wr_in_burst && !wr_aw_pending;
  assign rewind_off = rewind_piece_q ? piece_off_q : pkt_off_q;
  assign rewind_acc = rewind_piece_q ? piece_acc_q : pkt_acc_q;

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
    if (state_q == S_BODY_SETUP && pack_ready) begin
      piece_off_q <= staged_q;
      piece_acc_q <= pack_acc_q[127:0];
    end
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

  // Rebuild in the spare area: a tile-part whose data burst or Psot write failed twice, or whose
  // read-back failed twice, is staged again from a replay of the tile by tier-2.
  assign tp_area = slot_addr_q + (spare_q ? cfg_glb[IJ2_GLB_SPARE_OFF_LSB+:32] :
      cfg_glb[IJ2_GLB_TP_OFF_LSB+:32]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_q <= 1'b0;
      tp_lost_q <= 1'b0;
      rebuild_go_q <= 1'b0;
      rebuild_cause_q <= 2'd0;
      resume_q <= 32'd0;
      zero_prefix_q <= 1'b0;
      realloc_q <= 1'b0;
      reemit_go_q <= 1'b0;
      reemit_q <= 1'b0;
      zero_done_q <= 1'b0;
    end else begin
      // note a data burst lost twice
      if (state_q == S_IDLE && tk_take) begin
        tp_lost_q <= 1'b0;
      end else if ((mem_b_valid && mem_b_err && wr_data_retried && state_q != S_PATCH &&
                    state_q != S_PATCH_WAIT) || replay_unc) begin
        tp_lost_q <= 1'b1;
      end

      // choose the cause and the resume offset
      if (state_q == S_DRAIN && !spare_q) begin
        rebuild_cause_q <= 2'd0;
        resume_q <= 32'd0;
      end
      if (state_q == S_PATCH_WAIT && wr_out == 6'd0 && patch_err && patch_retry && !spare_q) begin
        rebuild_cause_q <= 2'd1;
      end
      if (readback_start) begin
        rebuild_go_q <= 1'b0;
      end else if (state_q == S_OUT && readback_bad) begin
        rebuild_go_q <= rb_retried;
        if (rb_retried) begin
          rebuild_cause_q <= 2'd2;
          resume_q <= {out_beat, 4'd0};
        end
      end

      // enter and leave the spare area, or emit a reallocated tile again in place
      if (state_q == S_DRAIN) begin
        reemit_go_q <= realloc_q && !(tp_lost_q && !spare_q);
      end
      if (state_q == S_REPLAY) begin
        spare_q <= spare_q || !reemit_go_q;
        reemit_q <= reemit_q || reemit_go_q;
        zero_prefix_q <= 1'b0;
      end else if (state_q == S_DONE && rd_drained && !rq_out_valid) begin
        spare_q <= 1'b0;
        reemit_q <= 1'b0;
      end

      // note a block given zero passes
      if (state_q == S_REPLAY) begin
        realloc_q <= 1'b0;
      end else if (state_q == S_ZERO_WAIT && zero_done_q) begin
        realloc_q <= 1'b1;
      end
      if (state_q == S_ZERO_REQ) begin
        zero_done_q <= 1'b0;
      end else if (pcrd_zero_done) begin
        zero_done_q <= 1'b1;
      end

      // note a zero-filled block inside the prefix already sent
      if (state_q == S_BODY_CHECK && spare_q && body_err_q && piece_off_q < resume_q) begin
        zero_prefix_q <= 1'b1;
      end
    end
  end

  // Emit messages wait while a tile is open, so that tier-2 is free for its replay.
  assign replay_emit = (state_q == S_REPLAY);
  assign t2_replay_valid = replay_emit;
  assign t2_replay_slot = tile_q[IJ2_TMSG_SLOT_LSB+:8];

  // zero-pass request, named by the tile and block in case the record was unreadable
  assign cs_zero_valid = (state_q == S_ZERO_REQ);
  always @(*) begin
    zero_desc = desc_q;
    zero_desc[IJ2_DESC_BANK_LSB] = tile_q[IJ2_TMSG_BANK_LSB];
    zero_desc[IJ2_DESC_BAND_LSB+:2] = tile_q[IJ2_TMSG_BAND_LSB+:2];
    zero_desc[IJ2_DESC_TILE_LSB+:IJ2_TILE_W] = tile_q[IJ2_TMSG_TILE_LSB+:IJ2_TILE_W];
    zero_desc[IJ2_DESC_SLOT_LSB+:IJ2_DESC_SLOT_W] = tile_q[IJ2_TMSG_SLOT_LSB+:8];
    zero_desc[IJ2_DESC_BLK_LSB+:K_W] = body_k_q;
    zero_desc[IJ2_DESC_RES_LSB+:3] = fail_res;
    zero_desc[IJ2_DESC_SB_LSB+:2] = fail_sb;
  end
  assign cs_zero_data = zero_desc;
  assign tile_open = (state_q != S_IDLE) || spare_q || reemit_q;
  assign t2_tile_valid = replay_emit ||
      (pcrd_tile_valid && !(tile_open && pcrd_tile_data[IJ2_TMSG_MODE_LSB] == IJ2_TMSG_EMIT));
  assign t2_tile_data = replay_emit ?
      {IJ2_TMSG_EMIT, tile_q[IJ2_TMSG_MODE_LSB-1:0]} : pcrd_tile_data;
  assign pcrd_tile_ready = t2_tile_ready && !replay_emit &&
      !(tile_open && pcrd_tile_data[IJ2_TMSG_MODE_LSB] == IJ2_TMSG_EMIT);

  // Fields and status this unit leaves unused, gathered for the linter.
  wire unused_inputs = &{
    1'b0,
    cfg_glb,
    pad_last,
    body_shift,
    ev_count
  };

  // The unit has no action yet for an uncorrectable queue word, which is passed on as read.
  wire unused_queue_unc = &{1'b0, (|fifo_unc), writer_queue_unc, reader_queue_unc};

endmodule
