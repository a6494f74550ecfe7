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
  `include "ij2_dwt_stage.vh"

  localparam BEAT_DEPTH = 32;
  localparam MAX_BURSTS = 16;
  localparam TINFO_W = IJ2_TILE_W + 3 + 24;
  localparam UINFO_W = 24 + 32 + 2;
  localparam SEQ_W = 8;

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
  wire [4:0] fifo_cor;
  wire [4:0] fifo_unc;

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
  wire [3:0] row_index_q;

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
        r_base_d = stage_base + ({28'd0, row_index_q} << stage_log2);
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

  // The head's buffer index is registered in every cycle that the queue holds a head. RD_ROW always
  // follows a cycle with the same queue head, so it reads the registered index, and the staging
  // base sum starts from flops and not from the queue's read and correction. An empty queue's
  // head is not loaded, because an unknown word would leave the voter's flags unknown.
  localparam READER_W = IJ2_ADDR_W + IJ2_ADDR_W + IJ2_ADDR_W + IJ2_ADDR_W + SEQ_W + 173;
  wire reader_err;

  ij2_vote_bit #(
      .WIDTH(READER_W),
      .RESET_VALUE({
        4'd0,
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
        row_valid ? head_index : row_index_q,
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
        row_index_q,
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

  // follow the bursts and release the buffers of finished rows
  wire return_vote_err;

  ij2_dwt_stage_return #(
      .MAX_BURSTS(MAX_BURSTS),
      .SEQ_W(SEQ_W)
  ) u_return (
      .clk(clk),
      .rst_n(rst_n),
      .ar_fire(ar_fire),
      .side_ready(side_ready),
      .side_in({line_q, t_idx_q, r_band_q, r_bank_q}),
      .mem_r_valid(mem_r_valid),
      .mem_r_last(mem_r_last),
      .mem_r_err(mem_r_err),
      .row_pop(row_pop),
      .row_ready(strel_rec_ready),
      .row_in({issued_seq_q, r_buf_q, r_band_q}),
      .dwt_strel_valid(dwt_strel_valid),
      .dwt_strel_data(dwt_strel_data),
      .ev_valid(ev_valid),
      .ev_ready(ev_ready),
      .ev_data(ev_data),
      .vote_err(return_vote_err),
      .queue_cor(fifo_cor[2]),
      .queue_unc(fifo_unc[2])
  );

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
      .err_cor(fifo_cor[3]),
      .err_unc(fifo_unc[3])
  );

  // reads are requested only with room reserved, which the bound checker asserts
  wire                unused_beat_in_ready = beat_in_ready;

  // unpack sample pairs
  wire unpack_vote_err;

  ij2_dwt_stage_unpack #(
      .UINFO_W(UINFO_W)
  ) u_samples (
      .clk(clk),
      .rst_n(rst_n),
      .info_valid(push_info),
      .info_ready(uinfo_ready),
      .info_data({r_code_q, r_bad_q, r_lines_q, t_w_q}),
      .beat_valid(beat_valid),
      .beat_data(beat_data),
      .beat_pop(beat_pop),
      .pair_valid(pair_valid),
      .pair_ready(pair_ready),
      .pair_data(pair_data),
      .vote_err(unpack_vote_err),
      .queue_cor(fifo_cor[4]),
      .queue_unc(fifo_unc[4])
  );

  assign vote_err = reader_err | return_vote_err | unpack_vote_err;

  // queue errors to the unit
  assign queue_cor = |fifo_cor;
  assign queue_unc = |fifo_unc;

endmodule
