// Staging writes and tile row messages

`include "ij2_widths.vh"

module ij2_pix_wr (
    input wire clk,
    input wire rst_n,
    input wire [`IJ2_ADDR_W-1:0] stage_base,
    input wire [`IJ2_STAGE_LOG2_W-1:0] stage_log2,

    // beats from the lanes
    input wire [`IJ2_NBAND-1:0] beat_valid,
    output wire [`IJ2_NBAND-1:0] beat_room,
    input wire [`IJ2_NBAND*`IJ2_DATA_W-1:0] beat_data,
    input wire [`IJ2_NBAND*`IJ2_GROUP_W-1:0] beat_group,

    // tile rows opened by the lanes
    input wire [`IJ2_NBAND-1:0] row_valid,
    input wire [`IJ2_NBAND*`IJ2_STAGE_BUF_W-1:0] row_buf,
    input wire [`IJ2_NBAND*`IJ2_ROW_BEATS_W-1:0] row_beats,
    input wire [`IJ2_NBAND-1:0] row_bank,
    input wire [`IJ2_NBAND*`IJ2_TILE_TXY_W-1:0] row_ty,
    input wire [`IJ2_NBAND*`IJ2_ROWMSG_LINES_W-1:0] row_lines,
    input wire [`IJ2_NBAND-1:0] row_last,
    input wire [`IJ2_NBAND*`IJ2_TCODE_W-1:0] row_tcode,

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

    // rows staged
    output wire pix_row_valid,
    input wire pix_row_ready,
    output wire [`IJ2_ROWMSG_W-1:0] pix_row_data,

    // write errors
    output wire ev_valid,
    input wire ev_ready,
    output wire [`IJ2_EV_W-1:0] ev_data,
    output wire vote_err,
    output wire queue_cor,
    output wire queue_unc
);

  `include "ij2_defs.vh"

  localparam BEAT_W = IJ2_DATA_W + 5;
  localparam BEAT_DEPTH = 32;
  localparam BEAT_HALF_W = BEAT_W / 2;
  localparam ROWQ_W = 25;
  localparam WQ_W = 10;
  localparam TRACK_W = 15;
  localparam NBUF_POW2 = 16;
  localparam INFO_W = 22;

  wire [IJ2_NBAND-1:0] beat_out_valid;
  wire [IJ2_NBAND-1:0] beat_out_ready;
  wire [IJ2_NBAND*BEAT_W-1:0] beat_out_data;
  wire [IJ2_NBAND-1:0] rowq_out_valid;
  wire [IJ2_NBAND-1:0] rowq_out_ready;
  wire [IJ2_NBAND*ROWQ_W-1:0] rowq_out_data;


  wire [2:0] wq_count;
  wire wq_out_valid;
  wire wq_out_ready;
  wire [WQ_W-1:0] wq_out_data;
  wire track_in_valid;
  wire [TRACK_W-1:0] track_in_data;
  wire track_out_valid;
  wire b_fire;
  wire [TRACK_W-1:0] track_out_data;


  // queue beats and opened rows per band
  genvar band;
  // queue error pulses
  wire [IJ2_NBAND*3+2:0] fifo_cor;
  wire [IJ2_NBAND*2-1:0] fifo_unc;

  generate
    for (band = 0; band < IJ2_NBAND; band = band + 1) begin : g_band
      wire [ROWQ_W-1:0] rowq_in_data;

      wire [BEAT_W-1:0] beat_in;

      // The 32-beat queue is split into two halves that move together,
      // because one array of it would exceed the flop array limit.
      assign beat_in = {beat_group[band*5+:5], beat_data[band*IJ2_DATA_W+:IJ2_DATA_W]};

      ij2_fifo #(
          .WIDTH(BEAT_HALF_W),
          .DEPTH(BEAT_DEPTH)
      ) u_beats_lo (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(beat_valid[band]),
          .in_ready(beat_room[band]),
          .in_data(beat_in[BEAT_HALF_W-1:0]),
          .out_valid(beat_out_valid[band]),
          .out_ready(beat_out_ready[band]),
          .out_data(beat_out_data[band*BEAT_W+:BEAT_HALF_W]),
          .count(),
          .err_cor(fifo_cor[band * 3 + 0]),
          .err_unc(fifo_unc[band * 2 + 0])
      );

      ij2_fifo #(
          .WIDTH(BEAT_W - BEAT_HALF_W),
          .DEPTH(BEAT_DEPTH)
      ) u_beats_hi (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(beat_valid[band]),
          .in_ready(),
          .in_data(beat_in[BEAT_W-1:BEAT_HALF_W]),
          .out_valid(),
          .out_ready(beat_out_ready[band]),
          .out_data(beat_out_data[band*BEAT_W+BEAT_HALF_W+:BEAT_W-BEAT_HALF_W]),
          .count(),
          .err_cor(fifo_cor[band * 3 + 1]),
          .err_unc(fifo_unc[band * 2 + 1])
      );

      assign rowq_in_data = {row_buf[band*2+:2], row_beats[band*23+:23]};

      // The small queues below steer whole bursts and rows, so their words are voted.
      ij2_fifo_vote #(
          .WIDTH(ROWQ_W),
          .DEPTH(4)
      ) u_rows (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(row_valid[band]),
          .in_ready(),
          .in_data(rowq_in_data),
          .out_valid(rowq_out_valid[band]),
          .out_ready(rowq_out_ready[band]),
          .out_data(rowq_out_data[band*ROWQ_W+:ROWQ_W]),
          .count(),
          .err_cor(fifo_cor[band*3+2])
      );

    end
  endgenerate

  // issue bursts in turn
  wire aw_end;
  wire [IJ2_BAND_W-1:0] aw_band;
  wire [IJ2_STAGE_BUF_W-1:0] aw_buf;
  wire issue_vote_err;

  ij2_pix_issue u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .stage_base(stage_base),
      .stage_log2(stage_log2),
      .beat_push(beat_valid & beat_room),
      .rowq_out_valid(rowq_out_valid),
      .rowq_out_ready(rowq_out_ready),
      .rowq_out_data(rowq_out_data),
      .mem_aw_valid(mem_aw_valid),
      .mem_aw_ready(mem_aw_ready),
      .mem_aw_addr(mem_aw_addr),
      .mem_aw_len(mem_aw_len),
      .aw_band(aw_band),
      .aw_buf(aw_buf),
      .aw_end(aw_end),
      .wq_count(wq_count),
      .b_fire(b_fire),
      .vote_err(issue_vote_err)
  );

  ij2_fifo_vote #(
      .WIDTH(WQ_W),
      .DEPTH(4)
  ) u_wq (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(mem_aw_valid & mem_aw_ready),
      .in_ready(),
      .in_data({aw_end, aw_band, aw_buf, {1'b0, mem_aw_len} + 5'd1}),
      .out_valid(wq_out_valid),
      .out_ready(wq_out_ready),
      .out_data(wq_out_data),
      .count(wq_count),
      .err_cor(fifo_cor[IJ2_NBAND*3+0])
  );

  // send the W beats of the oldest burst
  wire [3:0] w_beat_q;
  reg [3:0] w_beat_d;
  wire [4:0] w_first_group_q;
  reg [4:0] w_first_group_d;
  wire [1:0] w_band;
  wire [1:0] w_buf;
  wire [4:0] w_len;
  wire [BEAT_W-1:0] w_beat;
  wire w_valid;
  wire w_slice_ready;
  wire w_fire;
  wire w_last;
  wire w_slice_cor;


  assign w_band  = wq_out_data[8:7];
  assign w_buf   = wq_out_data[6:5];
  assign w_len   = wq_out_data[4:0];
  assign w_beat  = beat_out_data[w_band*BEAT_W+:BEAT_W];
  assign w_valid = wq_out_valid & beat_out_valid[w_band];
  assign w_last  = ({1'b0, w_beat_q} == w_len - 5'd1);
  assign w_fire  = w_valid & w_slice_ready;

  // register the W channel, the band multiplexer leaves no time for the port
  ij2_reg_slice #(
      .WIDTH(IJ2_DATA_W + 1)
  ) u_w_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(w_valid),
      .in_ready(w_slice_ready),
      .in_data({w_last, w_beat[IJ2_DATA_W-1:0]}),
      .out_valid(mem_w_valid),
      .out_ready(mem_w_ready),
      .out_data({mem_w_last, mem_w_data}),
      .err_cor(w_slice_cor),
      .err_unc()
  );
  assign mem_w_strb = {IJ2_STRB_W{1'b1}};
  assign wq_out_ready = w_fire & w_last;
  assign beat_out_ready = {IJ2_NBAND{w_fire}} & (4'b0001 << w_band);

  always @(*) begin
    w_beat_d = w_beat_q;
    w_first_group_d = w_first_group_q;
    if (w_fire) begin
      w_beat_d = w_last ? 4'd0 : w_beat_q + 4'd1;
      if (w_beat_q == 4'd0) begin
        w_first_group_d = w_beat[IJ2_DATA_W+:5];
      end
    end
  end

  localparam W_BEAT_W = 9;
  wire w_beat_err;

  ij2_vote_bit #(
      .WIDTH(W_BEAT_W),
      .RESET_VALUE({4'd0, 5'd0})
  ) u_w_beat (
      .clk(clk),
      .rst_n(rst_n),
      .d({w_beat_d, w_first_group_d}),
      .q({w_beat_q, w_first_group_q}),
      .err(w_beat_err)
  );

  // track bursts until their response, ignoring a response with none open
  assign b_fire = mem_b_valid & track_out_valid;
  assign track_in_valid = w_fire & w_last;
  assign track_in_data = {
    w_band,
    w_buf,
    (w_beat_q == 4'd0) ? w_beat[IJ2_DATA_W+:5] : w_first_group_q,
    w_beat[IJ2_DATA_W+:5],
    wq_out_data[9]
  };

  ij2_fifo_vote #(
      .WIDTH(TRACK_W),
      .DEPTH(16)
  ) u_track (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(track_in_valid),
      .in_ready(),
      .in_data(track_in_data),
      .out_valid(track_out_valid),
      .out_ready(b_fire),
      .out_data(track_out_data),
      .count(),
      .err_cor(fifo_cor[IJ2_NBAND*3+1])
  );

  // keep row details and lost line groups per buffer
  wire [NBUF_POW2*INFO_W-1:0] info_q;
  reg [NBUF_POW2*INFO_W-1:0] info_d;
  wire [NBUF_POW2*32-1:0] bad_q;
  reg [NBUF_POW2*32-1:0] bad_d;
  wire [1:0] b_band;
  wire [1:0] b_buf;
  wire [4:0] b_first;
  wire [4:0] b_last;
  wire b_row_end;
  wire [3:0] b_index;
  wire [31:0] b_groups;
  wire [31:0] b_bad;
  wire [INFO_W-1:0] b_info;

  assign b_band = track_out_data[14:13];
  assign b_buf = track_out_data[12:11];
  assign b_first = track_out_data[10:6];
  assign b_last = track_out_data[5:1];
  assign b_row_end = track_out_data[0];
  assign b_index = {2'd0, b_band} * 4'd3 + {2'd0, b_buf};
  assign b_groups = ({32{1'b1}} << b_first) & ({32{1'b1}} >> (5'd31 - b_last));
  assign b_bad = bad_q[b_index*32+:32] | (mem_b_err ? b_groups : 32'd0);
  assign b_info = info_q[b_index*INFO_W+:INFO_W];

  // Remember where the last beat taken came from, because its queue word reports an
  // uncorrectable error one cycle after it leaves.
  reg [1:0] taken_band_q;
  reg [1:0] taken_buf_q;
  reg [4:0] taken_group_q;
  reg [IJ2_NBAND-1:0] beat_unc_lo;
  reg [IJ2_NBAND-1:0] beat_unc_hi;
  wire beat_unc;
  wire row_lost;
  wire [3:0] spoil_index;
  wire [31:0] spoil_groups;
  wire [INFO_W-1:0] spoil_info;

  always @(posedge clk) begin
    if (w_fire) begin
      taken_band_q  <= w_band;
      taken_buf_q   <= w_buf;
      taken_group_q <= w_beat[IJ2_DATA_W+:5];
    end
  end

  always @* begin : p_unc
    integer b;
    for (b = 0; b < IJ2_NBAND; b = b + 1) begin
      beat_unc_lo[b] = fifo_unc[b*2+0];
      beat_unc_hi[b] = fifo_unc[b*2+1];
    end
  end

  // A lost upper half also loses the beat's line group, so the whole tile row reads as zero.
  assign beat_unc = |{beat_unc_lo, beat_unc_hi};
  assign row_lost = |beat_unc_hi;
  assign spoil_index = {2'd0, taken_band_q} * 4'd3 + {2'd0, taken_buf_q};
  assign spoil_groups = row_lost ? {32{1'b1}} : (32'd1 << taken_group_q);
  assign spoil_info = info_q[spoil_index*INFO_W+:INFO_W];
  wire unused_spoil_info = &{1'b0, spoil_info[12:0]};

  always @(*) begin : p_info
    integer b;
    integer index;
    index  = 0;
    info_d = info_q;
    bad_d  = bad_q;
    if (b_fire) begin
      bad_d[b_index*32+:32] = b_bad;
    end
    if (beat_unc) begin
      bad_d[spoil_index*32+:32] = bad_d[spoil_index*32+:32] | spoil_groups;
    end
    for (b = 0; b < IJ2_NBAND; b = b + 1) begin
      if (row_valid[b]) begin
        index = 3 * b + {30'd0, row_buf[b*2+:2]};
        info_d[index*INFO_W+:INFO_W] = {
          row_tcode[b*2+:2], row_bank[b], row_ty[b*6+:6], row_lines[b*12+:12], row_last[b]
        };
        bad_d[index*32+:32] = 32'd0;
      end
    end
  end

  localparam INFO_VOTE_W = (NBUF_POW2 * INFO_W) + (NBUF_POW2 * 32);
  wire info_err;

  ij2_vote_bit #(
      .WIDTH(INFO_VOTE_W),
      .RESET_VALUE({{NBUF_POW2 * INFO_W{1'b0}}, {NBUF_POW2 * 32{1'b0}}})
  ) u_info (
      .clk(clk),
      .rst_n(rst_n),
      .d({info_d, bad_d}),
      .q({info_q, bad_q}),
      .err(info_err)
  );

  // build the row messages
  wire [IJ2_ROWMSG_W-1:0] row_msg;

  assign row_msg[IJ2_ROWMSG_BANK_LSB] = b_info[19];
  assign row_msg[IJ2_ROWMSG_BAND_LSB+:2] = b_band;
  assign row_msg[IJ2_ROWMSG_BUF_LSB+:2] = b_buf;
  assign row_msg[IJ2_ROWMSG_TY_LSB+:6] = b_info[18:13];
  assign row_msg[IJ2_ROWMSG_LINES_LSB+:IJ2_ROWMSG_LINES_W] = b_info[12:1];
  assign row_msg[IJ2_ROWMSG_BAD_LSB+:IJ2_ROWMSG_BAD_W] = b_bad;
  assign row_msg[IJ2_ROWMSG_LAST_LSB] = b_info[0];

  ij2_fifo_vote #(
      .WIDTH(IJ2_ROWMSG_W),
      .DEPTH(16)
  ) u_msg (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(b_fire & b_row_end),
      .in_ready(),
      .in_data(row_msg),
      .out_valid(pix_row_valid),
      .out_ready(pix_row_ready),
      .out_data(pix_row_data),
      .count(),
      .err_cor(fifo_cor[IJ2_NBAND*3+2])
  );

  // report uncorrectable queue words
  reg unc_ev_valid_q;
  reg [IJ2_EV_W-1:0] unc_ev_data_q;
  wire [14:0] unc_line;
  wire unc_ev_ready;

  assign unc_line = ({9'd0, spoil_info[18:13]} << ({2'd0, spoil_info[21:20]} + 4'd8)) |
      (row_lost ? 15'd0 : ({10'd0, taken_group_q} << ({2'd0, spoil_info[21:20]} + 4'd3)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unc_ev_valid_q <= 1'b0;
      unc_ev_data_q  <= {IJ2_EV_W{1'b0}};
    end else begin
      if (beat_unc && (!unc_ev_valid_q || unc_ev_ready)) begin
        unc_ev_valid_q <= 1'b1;
        unc_ev_data_q <= {
          IJ2_EVC_PIX_UNC,
          taken_band_q,
          12'd0,
          3'd0,
          2'd0,
          11'd0,
          IJ2_EV_ENG_NONE,
          spoil_info[19],
          7'd0,
          row_lost,
          unc_line
        };
      end else if (unc_ev_ready) begin
        unc_ev_valid_q <= 1'b0;
      end
    end
  end

  // report staging write errors
  reg ev_valid_q;
  reg [IJ2_EV_W-1:0] ev_data_q;
  reg [15:0] ev_lost_q;
  wire [1:0] b_tcode;
  wire [14:0] b_line;

  assign b_tcode = b_info[21:20];
  assign b_line  = ({9'd0, b_info[18:13]} << ({2'd0, b_tcode} + 4'd8)) |
      ({10'd0, b_first} << ({2'd0, b_tcode} + 4'd3));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_q <= 1'b0;
      ev_data_q  <= {IJ2_EV_W{1'b0}};
      ev_lost_q  <= 16'd0;
    end else begin
      if (b_fire && mem_b_err && (!ev_valid_q || ev_ready)) begin
        ev_valid_q <= 1'b1;
        ev_data_q <= {
          IJ2_EVC_STAGE_WERR,
          b_band,
          12'd0,
          3'd0,
          2'd0,
          11'd0,
          IJ2_EV_ENG_NONE,
          b_info[19],
          8'd0,
          b_line
        };
      end else if (ev_ready) begin
        ev_valid_q <= 1'b0;
      end
      if (b_fire && mem_b_err && ev_valid_q && !ev_ready && ev_lost_q != 16'hFFFF) begin
        ev_lost_q <= ev_lost_q + 16'd1;
      end
    end
  end

  // Staging write errors go first, and the queue event waits behind them.
  assign unc_ev_ready = ~ev_valid_q & ev_ready;
  assign ev_valid = ev_valid_q | unc_ev_valid_q;
  assign ev_data  = ev_valid_q ? ev_data_q : unc_ev_data_q;

  assign vote_err = issue_vote_err | w_beat_err | info_err;

  // queue errors to the unit
  assign queue_cor = |{fifo_cor, w_slice_cor};
  assign queue_unc = beat_unc;

endmodule
