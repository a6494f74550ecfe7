// Rate allocation hull builder: finished tiles and events

`include "ij2_widths.vh"

module ij2_pcrd_hull_out (
    input wire clk,
    input wire rst_n,

    // the current job and its header step
    input wire [`IJ2_PCRD_JOB_W-1:0] job_q,
    input wire hdr_ready,
    input wire rd_err_q,
    input wire stack_unc_q,
    input wire rec_unc_q,
    input wire beat_lost,

    // failed hull write bursts
    input wire wr_fail_valid,
    input wire wr_fail_lost,
    input wire [`IJ2_PCRD_HTAG_W-1:0] burst_tag,

    // finished tiles
    input wire tq_in_valid,
    output wire tq_in_ready,
    input wire [`IJ2_TMSG_W:0] tq_in_data,
    output wire tile_valid,
    input wire tile_ready,
    output wire [`IJ2_TMSG_W:0] tile_data,

    // events
    output wire ev_valid,
    input wire ev_ready,
    output wire [`IJ2_EV_W-1:0] ev_data,
    output wire queue_cor,
    output wire queue_unc
);

  `include "ij2_defs.vh"
  `include "ij2_pcrd_job.vh"

  localparam TILE_W = IJ2_TMSG_W + 1;
  localparam EV_DEPTH = 4;

  // block of an outstanding hull write burst
  localparam TAG_BAND = 0;
  localparam TAG_TILE = 2;
  localparam TAG_RES = TAG_TILE + IJ2_TILE_IDX_W;
  localparam TAG_SB = TAG_RES + 3;
  localparam TAG_K = TAG_SB + 2;
  localparam TAG_BANK = TAG_K + IJ2_DESC_BLK_W;

  wire [$clog2(8):0] tq_count;
  reg ev_in_valid;
  reg [IJ2_EV_W-1:0] ev_in_data;
  wire ev_in_ready;
  wire [$clog2(EV_DEPTH):0] ev_count;
  reg [15:0] ev_lost_q;
  wire [2:0] fifo_cor;
  wire ev_fifo_unc;
  wire hdr_event;
  wire upper_event;
  wire fail_valid;
  wire fail_void_lost;
  wire [IJ2_PCRD_HTAG_W-1:0] fail_tag;
  wire fail_pushed;
  wire upper_lost;
  wire fail_lost;
  reg held_d;
  reg held_lost_d;
  reg [IJ2_PCRD_HTAG_W-1:0] held_tag_d;
  wire held_q;
  wire held_lost_q;
  wire [IJ2_PCRD_HTAG_W-1:0] held_tag_q;

  // Finished tiles wait here for the allocator. A tile to allocate again follows the empty hull
  // of its zeroed block, with a block count of 0 that the allocator fills in.
  ij2_fifo_vote #(
      .WIDTH(TILE_W),
      .DEPTH(8)
  ) u_tile_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(tq_in_valid),
      .in_ready(tq_in_ready),
      .in_data(tq_in_data),
      .out_valid(tile_valid),
      .out_ready(tile_ready),
      .out_data(tile_data),
      .count(tq_count),
      .err_cor(fifo_cor[0])
  );

  // A failed hull write answers at any time, so one that meets a header or beat event is held
  // for the next free cycle instead of being dropped.
  assign hdr_event = hdr_ready && (rd_err_q || stack_unc_q || rec_unc_q);
  assign upper_event = hdr_event || beat_lost;
  assign fail_valid = held_q || wr_fail_valid;
  assign fail_tag = held_q ? held_tag_q : burst_tag;
  assign fail_void_lost = held_q ? held_lost_q : wr_fail_lost;
  assign fail_pushed = !upper_event && fail_valid && ev_in_ready;

  // hold a failed write, count what cannot be kept
  always @(*) begin
    held_d = held_q;
    held_lost_d = held_lost_q;
    held_tag_d = held_tag_q;
    if (held_q && fail_pushed) begin
      held_d = wr_fail_valid;
      held_lost_d = wr_fail_lost;
      held_tag_d = burst_tag;
    end else if (!held_q && wr_fail_valid && upper_event) begin
      held_d = 1'b1;
      held_lost_d = wr_fail_lost;
      held_tag_d = burst_tag;
    end
  end

  assign upper_lost = upper_event && !ev_in_ready;
  assign fail_lost = wr_fail_valid && (held_q ? !fail_pushed : (!upper_event && !ev_in_ready));

  ij2_vote_bit #(
      .WIDTH(IJ2_PCRD_HTAG_W + 2)
  ) u_held_vote (
      .clk(clk),
      .rst_n(rst_n),
      .d({held_d, held_lost_d, held_tag_d}),
      .q({held_q, held_lost_q, held_tag_q}),
      .err(fifo_cor[2])
  );

  // lost pass records, damaged hull beats and failed hull writes
  always @(*) begin
    ev_in_valid = 1'b0;
    ev_in_data = {IJ2_EV_W{1'b0}};
    ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_PCRD_MERR;
    ev_in_data[IJ2_EV_BAND_LSB+:2] = job_q[JOB_BAND+:2];
    ev_in_data[IJ2_EV_TILE_LSB+:IJ2_TILE_IDX_W] = job_q[JOB_TILE+:IJ2_TILE_IDX_W];
    ev_in_data[IJ2_EV_RES_LSB+:3] = job_q[JOB_RES+:3];
    ev_in_data[IJ2_EV_SB_LSB+:2] = job_q[JOB_SB+:2];
    ev_in_data[IJ2_EV_BLK_LSB+:IJ2_DESC_BLK_W] = job_q[JOB_K+:IJ2_DESC_BLK_W];
    ev_in_data[IJ2_EV_ENG_LSB+:4] = IJ2_EV_ENG_NONE;
    ev_in_data[IJ2_EV_BANK_LSB] = job_q[JOB_BANK];
    if (hdr_ready && rd_err_q) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_DETAIL_LSB+:2] = 2'd2;
    end else if (hdr_ready && stack_unc_q) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_DETAIL_LSB+:3] = 3'd6;
    end else if (hdr_ready && rec_unc_q) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_DETAIL_LSB+:4] = 4'd8;
    end else if (beat_lost) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_DETAIL_LSB+:4] = 4'd9;
    end else if (fail_valid) begin
      ev_in_valid = 1'b1;
      ev_in_data[IJ2_EV_DETAIL_LSB+:4] = fail_void_lost ? 4'd11 : 4'd3;
      ev_in_data[IJ2_EV_BAND_LSB+:2] = fail_tag[TAG_BAND+:2];
      ev_in_data[IJ2_EV_TILE_LSB+:IJ2_TILE_IDX_W] = fail_tag[TAG_TILE+:IJ2_TILE_IDX_W];
      ev_in_data[IJ2_EV_RES_LSB+:3] = fail_tag[TAG_RES+:3];
      ev_in_data[IJ2_EV_SB_LSB+:2] = fail_tag[TAG_SB+:2];
      ev_in_data[IJ2_EV_BLK_LSB+:IJ2_DESC_BLK_W] = fail_tag[TAG_K+:IJ2_DESC_BLK_W];
      ev_in_data[IJ2_EV_BANK_LSB] = fail_tag[TAG_BANK];
    end
  end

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
      .err_cor(fifo_cor[1]),
      .err_unc(ev_fifo_unc)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_lost_q <= 16'd0;
    end else if ((upper_lost || fail_lost) && ev_lost_q < 16'hFFFE) begin
      ev_lost_q <= ev_lost_q + {15'd0, upper_lost} + {15'd0, fail_lost};
    end else if (upper_lost || fail_lost) begin
      ev_lost_q <= 16'hFFFF;
    end
  end

  // Fields this module leaves unused, gathered for the linter.
  wire unused_inputs = &{1'b0, tq_count, ev_count};

  assign queue_cor = |fifo_cor;
  assign queue_unc = ev_fifo_unc;

endmodule
