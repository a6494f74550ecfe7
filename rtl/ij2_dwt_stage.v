// DWT staging reader

`include "ij2_widths.vh"

module ij2_dwt_stage (
    input wire clk,
    input wire rst_n,

    // settings
    input wire [`IJ2_NBANK*`IJ2_CFG_W-1:0] cfg_frame,
    input wire [`IJ2_GLB_W-1:0] cfg_glb,

    // staged tile rows
    input wire pix_row_valid,
    output wire pix_row_ready,
    input wire [`IJ2_ROWMSG_W-1:0] pix_row_data,
    output wire dwt_strel_valid,
    output wire [`IJ2_STREL_W-1:0] dwt_strel_data,

    // staging reads
    output wire mem_ar_valid,
    input wire mem_ar_ready,
    output wire [`IJ2_ADDR_W-1:0] mem_ar_addr,
    output wire [`IJ2_LEN_W-1:0] mem_ar_len,
    input wire mem_r_valid,
    input wire [`IJ2_DATA_W-1:0] mem_r_data,
    input wire mem_r_last,
    input wire mem_r_err,

    // band-tiles in staging order
    output wire tile_valid,
    input wire tile_ready,
    output wire tile_bank,
    output wire [`IJ2_BAND_W-1:0] tile_band,
    output wire [`IJ2_TILE_W-1:0] tile_field,
    output wire [`IJ2_TILE_DIM_W-1:0] tile_w,
    output wire [`IJ2_TILE_DIM_W-1:0] tile_h,

    // level-1 sample pairs
    output wire pair_valid,
    input wire pair_ready,
    output wire [2*`IJ2_COEF_W-1:0] pair_data,

    // lost staging reads
    output wire ev_valid,
    input wire ev_ready,
    output wire [`IJ2_EV_W-1:0] ev_data,
    output wire vote_err,
    output wire queue_cor,
    output wire queue_unc
);

  `include "ij2_defs.vh"

  localparam BEAT_DEPTH = 32;
  localparam MAX_BURSTS = 16;
  localparam SIDE_W = 27;
  localparam TINFO_W = IJ2_TILE_W + 3 + 24;
  localparam UINFO_W = 24 + 32 + 2;
  localparam SEQ_W = 8;
  localparam STREL_REC_W = 4 + SEQ_W;

  // find the bad-line group
  function [4:0] bad_group;
    input [7:0] line;
    input [1:0] code;
    begin
      case (code)
        2'd0: bad_group = line[4:0];
        2'd1: bad_group = line[5:1];
        2'd2: bad_group = line[6:2];
        default: bad_group = line[7:3];
      endcase
    end
  endfunction

  localparam RD_IDLE = 3'd0;
  localparam RD_ROW = 3'd1;
  localparam RD_TILE = 3'd2;
  localparam RD_PUSH = 3'd3;
  localparam RD_LINE = 3'd4;
  localparam RD_BURST = 3'd5;
  localparam RD_NEXT = 3'd6;

  // queue the staged rows
  wire                    row_valid;
  wire                    row_pop;
  wire [IJ2_ROWMSG_W-1:0] row_data;

  // queue error pulses
  wire [5:0] fifo_cor;
  wire [5:0] fifo_unc;

  ij2_fifo #(
      .WIDTH(IJ2_ROWMSG_W),
      .DEPTH(16)
  ) u_row_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(pix_row_valid),
      .in_ready(pix_row_ready),
      .in_data(pix_row_data),
      .out_valid(row_valid),
      .out_ready(row_pop),
      .out_data(row_data),
      .count(),
      .err_cor(fifo_cor[0]),
      .err_unc(fifo_unc[0])
  );

  // reader state
  wire [2:0] rd_state_q;
  reg [2:0] rd_state_d;
  wire r_bank_q;
  reg r_bank_d;
  wire [1:0] r_band_q;
  reg [1:0] r_band_d;
  wire [1:0] r_buf_q;
  reg [1:0] r_buf_d;
  wire [5:0] r_ty_q;
  reg [5:0] r_ty_d;
  wire [11:0] r_lines_q;
  reg [11:0] r_lines_d;
  wire [31:0] r_bad_q;
  reg [31:0] r_bad_d;
  wire [1:0] r_code_q;
  reg [1:0] r_code_d;
  wire [14:0] r_width_q;
  reg [14:0] r_width_d;
  wire [7:0] r_ntx_q;
  reg [7:0] r_ntx_d;
  wire [16:0] r_stride_q;
  reg [16:0] r_stride_d;
  wire [IJ2_ADDR_W-1:0] r_base_q;
  reg [IJ2_ADDR_W-1:0] r_base_d;
  wire [5:0] r_tx_q;
  reg [5:0] r_tx_d;
  wire [11:0] t_w_q;
  reg [11:0] t_w_d;
  wire [11:0] t_idx_q;
  reg [11:0] t_idx_d;
  wire [IJ2_ADDR_W-1:0] line_addr_q;
  reg [IJ2_ADDR_W-1:0] line_addr_d;
  wire [11:0] line_q;
  reg [11:0] line_d;
  wire [IJ2_ADDR_W-1:0] beat_addr_q;
  reg [IJ2_ADDR_W-1:0] beat_addr_d;
  wire [8:0] beats_left_q;
  reg [8:0] beats_left_d;
  wire ar_valid_q;
  reg ar_valid_d;
  wire [IJ2_ADDR_W-1:0] ar_addr_q;
  reg [IJ2_ADDR_W-1:0] ar_addr_d;
  wire [4:0] ar_beats_q;
  reg [4:0] ar_beats_d;
  wire [6:0] reserved_q;
  reg [6:0] reserved_d;
  wire [4:0] bursts_q;
  reg [4:0] bursts_d;
  wire [SEQ_W-1:0] issued_seq_q;
  reg [SEQ_W-1:0] issued_seq_d;
  wire [SEQ_W-1:0] done_seq_q;
  reg [SEQ_W-1:0] done_seq_d;

  // read the row settings
  wire head_bank = row_data[IJ2_ROWMSG_BANK_LSB];
  wire [14:0] head_width = cfg_frame[head_bank*IJ2_CFG_W+IJ2_CFG_WIDTH_LSB+:IJ2_CFG_DIM_W];
  wire [1:0] head_code = cfg_frame[head_bank*IJ2_CFG_W+IJ2_CFG_TILE_LSB+:2];
  wire [3:0] r_shift = 4'd8 + {2'd0, r_code_q};
  wire [1:0] head_band = row_data[IJ2_ROWMSG_BAND_LSB+:2];
  wire [1:0] head_buf = row_data[IJ2_ROWMSG_BUF_LSB+:2];
  wire [IJ2_ADDR_W-1:0] stage_base = cfg_glb[IJ2_GLB_STAGE_BASE_LSB+:IJ2_ADDR_W];
  wire [4:0] stage_log2 = cfg_glb[IJ2_GLB_STAGE_LOG2_LSB+:5];
  wire [3:0] head_index = {head_band, 1'b0} + {2'b00, head_band} + {2'b00, head_buf};

  // count tiles, stride and beats
  reg [7:0] head_tiles;

  always @(*) begin
    case (head_code)
      2'd0: head_tiles = {1'b0, head_width[14:8]} + {7'd0, |head_width[7:0]};
      2'd1: head_tiles = {2'b0, head_width[14:9]} + {7'd0, |head_width[8:0]};
      2'd2: head_tiles = {3'b0, head_width[14:10]} + {7'd0, |head_width[9:0]};
      default: head_tiles = {4'b0, head_width[14:11]} + {7'd0, |head_width[10:0]};
    endcase
  end
  wire [          12:0] head_words = head_width[14:3] + {12'd0, head_width[2:0] != 3'd0};
  wire [           8:0] line_beats = t_w_q[11:3] + {8'd0, t_w_q[2:0] != 3'd0};

  // size the tile
  wire [          15:0] tile_x0 = {10'd0, r_tx_q} << r_shift;
  wire [          15:0] tile_span = 16'd256 << r_code_q;
  wire [          15:0] tile_rest = {1'b0, r_width_q} - tile_x0;
  wire [          11:0] tile_cols = (tile_rest >= tile_span) ? tile_span[11:0] : tile_rest[11:0];
  wire [          11:0] tile_index = {6'd0, r_ty_q} * {4'd0, r_ntx_q} + {6'd0, r_tx_q};
  wire [IJ2_ADDR_W-1:0] tile_offset = {26'd0, r_tx_q} << (r_shift + 4'd1);

  // cut bursts at 16 beats and pages
  wire [           8:0] to_boundary = 9'd256 - {1'b0, beat_addr_q[11:4]};
  wire [           8:0] burst_cap = (beats_left_q < 9'd16) ? beats_left_q : 9'd16;
  wire [           4:0] burst_beats = (to_boundary < burst_cap) ? to_boundary[4:0] : burst_cap[4:0];
  wire [           4:0] line_group = bad_group(line_q[10:3], r_code_q);
  wire                  line_bad = r_bad_q[line_group];

  wire                  tinfo_ready;
  wire                  uinfo_ready;
  wire                  side_ready;
  wire                  ar_fire = ar_valid_q && mem_ar_ready;
  wire                  beat_pop;
  wire                  strel_rec_ready;
  wire                  row_end = (rd_state_q == RD_NEXT) && ({2'b0, r_tx_q} + 8'd1 >= r_ntx_q);

  assign row_pop = row_end && strel_rec_ready;

  always @(*) begin
    rd_state_d = rd_state_q;
    r_bank_d = r_bank_q;
    r_band_d = r_band_q;
    r_buf_d = r_buf_q;
    r_ty_d = r_ty_q;
    r_lines_d = r_lines_q;
    r_bad_d = r_bad_q;
    r_code_d = r_code_q;
    r_width_d = r_width_q;
    r_ntx_d = r_ntx_q;
    r_stride_d = r_stride_q;
    r_base_d = r_base_q;
    r_tx_d = r_tx_q;
    t_w_d = t_w_q;
    t_idx_d = t_idx_q;
    line_addr_d = line_addr_q;
    line_d = line_q;
    beat_addr_d = beat_addr_q;
    beats_left_d = beats_left_q;
    ar_valid_d = ar_valid_q;
    ar_addr_d = ar_addr_q;
    ar_beats_d = ar_beats_q;
    reserved_d = reserved_q;
    bursts_d = bursts_q;
    issued_seq_d = issued_seq_q;

    // reserve room for every beat
    reserved_d = reserved_q + (ar_fire ? {2'b00, ar_beats_q} : 7'd0) - {6'd0, beat_pop};
    if (ar_fire && !(mem_r_valid && mem_r_last)) begin
      bursts_d = bursts_q + 5'd1;
    end else if (!ar_fire && mem_r_valid && mem_r_last) begin
      bursts_d = bursts_q - 5'd1;
    end
    if (ar_fire) begin
      issued_seq_d = issued_seq_q + 1'b1;
      ar_valid_d   = 1'b0;
    end

    case (rd_state_q)
      RD_IDLE: begin
        if (row_valid) begin
          rd_state_d = RD_ROW;
        end
      end

      RD_ROW: begin
        r_bank_d = head_bank;
        r_band_d = head_band;
        r_buf_d = head_buf;
        r_ty_d = row_data[IJ2_ROWMSG_TY_LSB+:6];
        r_lines_d = row_data[IJ2_ROWMSG_LINES_LSB+:IJ2_ROWMSG_LINES_W];
        r_bad_d = row_data[IJ2_ROWMSG_BAD_LSB+:IJ2_ROWMSG_BAD_W];
        r_code_d = head_code;
        r_width_d = head_width;
        r_ntx_d = head_tiles;
        r_stride_d = {head_words, 4'd0};
        r_base_d = stage_base + ({28'd0, head_index} << stage_log2);
        r_tx_d = 6'd0;
        rd_state_d = RD_TILE;
      end

      RD_TILE: begin
        t_w_d = tile_cols;
        t_idx_d = tile_index;
        line_addr_d = r_base_q + tile_offset;
        line_d = 12'd0;
        rd_state_d = RD_PUSH;
      end

      RD_PUSH: begin
        if (tinfo_ready && uinfo_ready) begin
          rd_state_d = RD_LINE;
        end
      end

      RD_LINE: begin
        if (line_q == r_lines_q) begin
          rd_state_d = RD_NEXT;
        end else if (line_bad) begin
          line_d = line_q + 12'd1;
          line_addr_d = line_addr_q + {15'd0, r_stride_q};
        end else begin
          beat_addr_d  = line_addr_q;
          beats_left_d = line_beats;
          rd_state_d   = RD_BURST;
        end
      end

      RD_BURST: begin
        if (!ar_valid_q) begin
          if (({1'b0, reserved_q} + {3'd0, burst_beats} <= BEAT_DEPTH) &&
              (bursts_q < MAX_BURSTS) && side_ready) begin
            ar_valid_d = 1'b1;
            ar_addr_d  = beat_addr_q;
            ar_beats_d = burst_beats;
          end
        end else if (ar_fire) begin
          beat_addr_d  = beat_addr_q + {23'd0, ar_beats_q, 4'd0};
          beats_left_d = beats_left_q - {4'd0, ar_beats_q};
          if (beats_left_q == {4'd0, ar_beats_q}) begin
            line_d = line_q + 12'd1;
            line_addr_d = line_addr_q + {15'd0, r_stride_q};
            rd_state_d = RD_LINE;
          end
        end
      end

      default: begin
        if (row_end) begin
          if (strel_rec_ready) begin
            rd_state_d = RD_IDLE;
          end
        end else begin
          r_tx_d = r_tx_q + 6'd1;
          rd_state_d = RD_TILE;
        end
      end
    endcase
  end

  localparam READER_W = IJ2_ADDR_W + IJ2_ADDR_W + IJ2_ADDR_W + IJ2_ADDR_W + SEQ_W + 169;
  wire reader_err;

  ij2_vote_bit #(
      .WIDTH(READER_W),
      .RESET_VALUE({
        RD_IDLE,
        1'b0,
        2'd0,
        2'd0,
        6'd0,
        12'd0,
        32'd0,
        2'd0,
        15'd0,
        8'd0,
        17'd0,
        {IJ2_ADDR_W{1'b0}},
        6'd0,
        12'd0,
        12'd0,
        {IJ2_ADDR_W{1'b0}},
        12'd0,
        {IJ2_ADDR_W{1'b0}},
        9'd0,
        1'b0,
        {IJ2_ADDR_W{1'b0}},
        5'd0,
        7'd0,
        5'd0,
        {SEQ_W{1'b0}}
      })
  ) u_reader (
      .clk(clk),
      .rst_n(rst_n),
      .d({
        rd_state_d,
        r_bank_d,
        r_band_d,
        r_buf_d,
        r_ty_d,
        r_lines_d,
        r_bad_d,
        r_code_d,
        r_width_d,
        r_ntx_d,
        r_stride_d,
        r_base_d,
        r_tx_d,
        t_w_d,
        t_idx_d,
        line_addr_d,
        line_d,
        beat_addr_d,
        beats_left_d,
        ar_valid_d,
        ar_addr_d,
        ar_beats_d,
        reserved_d,
        bursts_d,
        issued_seq_d
      }),
      .q({
        rd_state_q,
        r_bank_q,
        r_band_q,
        r_buf_q,
        r_ty_q,
        r_lines_q,
        r_bad_q,
        r_code_q,
        r_width_q,
        r_ntx_q,
        r_stride_q,
        r_base_q,
        r_tx_q,
        t_w_q,
        t_idx_q,
        line_addr_q,
        line_q,
        beat_addr_q,
        beats_left_q,
        ar_valid_q,
        ar_addr_q,
        ar_beats_q,
        reserved_q,
        bursts_q,
        issued_seq_q
      }),
      .err(reader_err)
  );

  assign mem_ar_valid = ar_valid_q;
  assign mem_ar_addr  = ar_addr_q;
  assign mem_ar_len   = ar_beats_q[3:0] - 4'd1;

  // describe tiles downstream
  wire                  tinfo_out_valid;
  wire [   TINFO_W-1:0] tinfo_out;
  wire                  uinfo_valid;
  wire                  uinfo_pop;
  wire [   UINFO_W-1:0] uinfo_data;
  wire [IJ2_TILE_W-1:0] field_now = {r_ty_q, r_tx_q, t_idx_q};
  wire                  push_info = (rd_state_q == RD_PUSH) && tinfo_ready && uinfo_ready;

  ij2_fifo #(
      .WIDTH(TINFO_W),
      .DEPTH(2)
  ) u_tinfo_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push_info),
      .in_ready(tinfo_ready),
      .in_data({r_lines_q, t_w_q, field_now, r_band_q, r_bank_q}),
      .out_valid(tinfo_out_valid),
      .out_ready(tile_ready),
      .out_data(tinfo_out),
      .count(),
      .err_cor(fifo_cor[1]),
      .err_unc(fifo_unc[1])
  );

  assign tile_valid = tinfo_out_valid;
  assign tile_bank = tinfo_out[0];
  assign tile_band = tinfo_out[2:1];
  assign tile_field = tinfo_out[3+:IJ2_TILE_W];
  assign tile_w = tinfo_out[3+IJ2_TILE_W+:12];
  assign tile_h = tinfo_out[15+IJ2_TILE_W+:12];

  ij2_fifo #(
      .WIDTH(UINFO_W),
      .DEPTH(2)
  ) u_uinfo_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push_info),
      .in_ready(uinfo_ready),
      .in_data({r_code_q, r_bad_q, r_lines_q, t_w_q}),
      .out_valid(uinfo_valid),
      .out_ready(uinfo_pop),
      .out_data(uinfo_data),
      .count(),
      .err_cor(fifo_cor[2]),
      .err_unc(fifo_unc[2])
  );

  // remember each burst
  wire [SIDE_W-1:0] side_data;

  ij2_fifo #(
      .WIDTH(SIDE_W),
      .DEPTH(MAX_BURSTS)
  ) u_side_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ar_fire),
      .in_ready(side_ready),
      .in_data({line_q, t_idx_q, r_band_q, r_bank_q}),
      .out_valid(),
      .out_ready(mem_r_valid && mem_r_last),
      .out_data(side_data),
      .count(),
      .err_cor(fifo_cor[3]),
      .err_unc(fifo_unc[3])
  );

  // release finished buffers
  wire                   strel_valid;
  wire [STREL_REC_W-1:0] strel_rec;
  wire [      SEQ_W-1:0] strel_behind = done_seq_q - strel_rec[4+:SEQ_W];
  wire                   strel_fire = strel_valid && !strel_behind[SEQ_W-1];

  ij2_fifo #(
      .WIDTH(STREL_REC_W),
      .DEPTH(4)
  ) u_strel_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(row_pop),
      .in_ready(strel_rec_ready),
      .in_data({issued_seq_q, r_buf_q, r_band_q}),
      .out_valid(strel_valid),
      .out_ready(strel_fire),
      .out_data(strel_rec),
      .count(),
      .err_cor(fifo_cor[4]),
      .err_unc(fifo_unc[4])
  );

  wire strel_valid_q;
  reg strel_valid_d;
  wire [IJ2_STREL_W-1:0] strel_data_q;
  reg [IJ2_STREL_W-1:0] strel_data_d;

  always @(*) begin
    done_seq_d = done_seq_q;
    strel_valid_d = strel_valid_q;
    strel_data_d = strel_data_q;
    if (mem_r_valid && mem_r_last) begin
      done_seq_d = done_seq_q + 1'b1;
    end
    strel_valid_d = strel_fire;
    if (strel_fire) begin
      strel_data_d = strel_rec[3:0];
    end
  end

  localparam RELEASE_W = SEQ_W + IJ2_STREL_W + 1;
  wire release_err;

  ij2_vote_bit #(
      .WIDTH(RELEASE_W),
      .RESET_VALUE({{SEQ_W{1'b0}}, 1'b0, {IJ2_STREL_W{1'b0}}})
  ) u_release (
      .clk(clk),
      .rst_n(rst_n),
      .d({done_seq_d, strel_valid_d, strel_data_d}),
      .q({done_seq_q, strel_valid_q, strel_data_q}),
      .err(release_err)
  );

  assign dwt_strel_valid = strel_valid_q;
  assign dwt_strel_data  = strel_data_q;

  // queue returned beats
  wire                  beat_valid;
  wire [IJ2_DATA_W-1:0] beat_data;
  wire                  beat_in_ready;

  ij2_fifo #(
      .WIDTH(IJ2_DATA_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(mem_r_valid),
      .in_ready(beat_in_ready),
      .in_data(mem_r_err ? {IJ2_DATA_W{1'b0}} : mem_r_data),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data(beat_data),
      .count(),
      .err_cor(fifo_cor[5]),
      .err_unc(fifo_unc[5])
  );

  // reads are requested only with room reserved, which the bound checker asserts
  wire                unused_beat_in_ready = beat_in_ready;

  // hold the lost-read event
  reg                 ev_valid_q;
  reg  [IJ2_EV_W-1:0] ev_data_q;
  reg  [         6:0] ev_merged_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_q  <= 1'b0;
      ev_data_q   <= {IJ2_EV_W{1'b0}};
      ev_merged_q <= 7'd0;
    end else begin
      if (ev_valid_q && ev_ready) begin
        ev_valid_q <= 1'b0;
      end
      if (mem_r_valid && mem_r_err) begin
        if (!ev_valid_q || ev_ready) begin
          ev_valid_q <= 1'b1;
          ev_data_q <= {
            IJ2_EVC_STAGE_RERR,
            side_data[2:1],
            side_data[14:3],
            3'd0,
            2'd0,
            11'd0,
            IJ2_EV_ENG_NONE,
            side_data[0],
            ev_merged_q,
            4'd0,
            side_data[26:15]
          };
          ev_merged_q <= 7'd0;
        end else if (ev_merged_q != 7'h7F) begin
          ev_merged_q <= ev_merged_q + 7'd1;
        end
      end
    end
  end

  assign ev_valid = ev_valid_q;
  assign ev_data  = ev_data_q;

  // unpack sample pairs
  wire [11:0] u_line_q;
  reg  [11:0] u_line_d;
  wire [10:0] u_pair_q;
  reg  [10:0] u_pair_d;
  wire [11:0] u_w = uinfo_data[11:0];
  wire [11:0] u_h = uinfo_data[23:12];
  wire [31:0] u_bad = uinfo_data[55:24];
  wire [ 1:0] u_code = uinfo_data[57:56];
  wire [ 4:0] u_group = bad_group(u_line_q[10:3], u_code);
  wire        u_line_bad = u_bad[u_group];
  wire [10:0] u_pairs = u_w[11:1] + {10'd0, u_w[0]};
  wire        u_last_pair = (u_pair_q + 11'd1 == u_pairs);
  wire        u_last_line = (u_line_q + 12'd1 == u_h);
  wire [31:0] u_lane = beat_data[{u_pair_q[1:0], 5'd0}+:32];
  wire        u_odd_in = ({u_pair_q, 1'b1} < u_w);
  wire        pair_fire = pair_valid && pair_ready;

  assign pair_valid = uinfo_valid && (u_line_bad || beat_valid);
  assign beat_pop = pair_fire && !u_line_bad && (u_last_pair || (u_pair_q[1:0] == 2'd3));
  assign uinfo_pop = pair_fire && u_last_pair && u_last_line;
  assign pair_data = u_line_bad ? {2 * IJ2_COEF_W{1'b0}} : {
    {(IJ2_COEF_W - 16) {u_lane[31] & u_odd_in}},
    u_lane[31:16] & {16{u_odd_in}},
    {(IJ2_COEF_W - 16) {u_lane[15]}},
    u_lane[15:0]
  };

  always @(*) begin
    u_line_d = u_line_q;
    u_pair_d = u_pair_q;
    if (pair_fire) begin
      if (u_last_pair) begin
        u_pair_d = 11'd0;
        u_line_d = u_last_line ? 12'd0 : u_line_q + 12'd1;
      end else begin
        u_pair_d = u_pair_q + 11'd1;
      end
    end
  end

  localparam UNPACK_W = 23;
  wire unpack_err;

  ij2_vote_bit #(
      .WIDTH(UNPACK_W),
      .RESET_VALUE({12'd0, 11'd0})
  ) u_unpack (
      .clk(clk),
      .rst_n(rst_n),
      .d({u_line_d, u_pair_d}),
      .q({u_line_q, u_pair_q}),
      .err(unpack_err)
  );

  assign vote_err = reader_err | release_err | unpack_err;

  // queue errors to the unit
  assign queue_cor = |fifo_cor;
  assign queue_unc = |fifo_unc;

endmodule
