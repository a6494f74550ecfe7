// Coefficient store open segments

`include "ij2_widths.vh"

module ij2_cstore_seg #(
    parameter NSB = 16,
    parameter POS_W = 6,
    parameter MAG_W = 15,
    parameter MAP_W = 64
) (
    input wire clk,
    input wire rst_n,

    // coefficient taken into its segment
    input wire take,
    input wire [`IJ2_SB_IDX_W-1:0] f2_sb_q,
    input wire [POS_W-1:0] f2_x_q,
    input wire [POS_W-1:0] f2_y_q,
    input wire [`IJ2_SM_W-1:0] f2_sm_q,
    input wire f2_roi_q,
    input wire f2_seg_end_q,
    input wire [`IJ2_SUM_W-1:0] f2_sum,

    // segment beat and block summary
    output wire [`IJ2_DATA_W-1:0] f2_beat,
    output wire f2_beat_full,
    output wire [MAG_W-1:0] f2_blk_max,
    output wire [MAG_W-1:0] f2_blk_in_max,
    output wire f2_blk_any,
    output wire f2_blk_all,
    output wire [MAP_W-1:0] f2_seg_map,

    // halves in the buffer
    input wire push,
    input wire rd_done,
    input wire [`IJ2_SB_IDX_W-1:0] rd_sb,
    input wire rd_half,
    output wire f2_half,
    output wire f2_half_busy,
    output wire vote_err
);

  `include "ij2_defs.vh"

  reg [IJ2_DATA_W-1:0] beat_q[0:NSB-1];
  reg [IJ2_MAG_W-1:0] seg_max_q[0:NSB-1];
  reg [IJ2_MAG_W-1:0] seg_in_max_q[0:NSB-1];
  reg [NSB-1:0] seg_any_q;
  reg [NSB-1:0] seg_all_q;
  reg [IJ2_BLK_SIZE-1:0] seg_map_q[0:NSB-1];
  wire [NSB-1:0] half_q;
  reg [NSB-1:0] half_d;
  wire [NSB-1:0] busy0_q;
  reg [NSB-1:0] busy0_d;
  wire [NSB-1:0] busy1_q;
  reg [NSB-1:0] busy1_d;

  assign f2_half = half_q[f2_sb_q];
  assign f2_half_busy = f2_half ? busy1_q[f2_sb_q] : busy0_q[f2_sb_q];

  // fill one half of a segment while the writer empties the other
  always @(*) begin
    half_d  = half_q;
    busy0_d = busy0_q;
    busy1_d = busy1_q;
    if (rd_done) begin
      if (rd_half) begin
        busy1_d[rd_sb] = 1'b0;
      end else begin
        busy0_d[rd_sb] = 1'b0;
      end
    end
    if (push) begin
      half_d[f2_sb_q] = ~f2_half;
      if (f2_half) begin
        busy1_d[f2_sb_q] = 1'b1;
      end else begin
        busy0_d[f2_sb_q] = 1'b1;
      end
    end
  end

  localparam HALVES_W = NSB + NSB + NSB;

  ij2_vote_bit #(
      .WIDTH(HALVES_W),
      .RESET_VALUE({{NSB{1'b0}}, {NSB{1'b0}}, {NSB{1'b0}}})
  ) u_halves (
      .clk(clk),
      .rst_n(rst_n),
      .d({half_d, busy0_d, busy1_d}),
      .q({half_q, busy0_q, busy1_q}),
      .err(vote_err)
  );

  // add the coefficient to its segment and block
  wire [2:0] f2_lane = f2_x_q[2:0];
  wire [IJ2_MAG_W-1:0] f2_mag = f2_roi_q ? {IJ2_MAG_W{1'b0}} : f2_sm_q[IJ2_MAG_W-1:0];
  wire [IJ2_MAG_W-1:0] f2_mag_in = f2_roi_q ? f2_sm_q[IJ2_MAG_W-1:0] : {IJ2_MAG_W{1'b0}};
  wire f2_seg_first = (f2_x_q[5:0] == 6'd0);
  wire f2_blk_first = (f2_y_q[5:0] == 6'd0);
  wire [IJ2_MAG_W-1:0] f2_seg_prev = f2_seg_first ? {IJ2_MAG_W{1'b0}} : seg_max_q[f2_sb_q];
  wire [IJ2_MAG_W-1:0] f2_seg_max = (f2_mag > f2_seg_prev) ? f2_mag : f2_seg_prev;
  wire [IJ2_MAG_W-1:0] f2_blk_prev = f2_blk_first ? {IJ2_MAG_W{1'b0}} : f2_sum[IJ2_MAG_W-1:0];

  assign f2_blk_max = (f2_seg_max > f2_blk_prev) ? f2_seg_max : f2_blk_prev;

  // follow the region part of the block apart
  wire [IJ2_MAG_W-1:0] f2_seg_in_prev = f2_seg_first ? {IJ2_MAG_W{1'b0}} : seg_in_max_q[f2_sb_q];
  wire [IJ2_MAG_W-1:0] f2_seg_in_max = (f2_mag_in > f2_seg_in_prev) ? f2_mag_in : f2_seg_in_prev;
  wire [IJ2_MAG_W-1:0] f2_blk_in_prev = f2_blk_first ? {IJ2_MAG_W{1'b0}} :
      f2_sum[IJ2_MAG_W+:IJ2_MAG_W];
  wire f2_seg_any = f2_roi_q || (!f2_seg_first && seg_any_q[f2_sb_q]);
  wire f2_seg_all = f2_roi_q && (f2_seg_first || seg_all_q[f2_sb_q]);

  assign f2_blk_in_max = (f2_seg_in_max > f2_blk_in_prev) ? f2_seg_in_max : f2_blk_in_prev;
  assign f2_blk_any = f2_seg_any || (!f2_blk_first && f2_sum[2*IJ2_MAG_W]);
  assign f2_blk_all = f2_seg_all && (f2_blk_first || f2_sum[2*IJ2_MAG_W+1]);
  assign f2_seg_map = (f2_seg_first ? {IJ2_BLK_SIZE{1'b0}} : seg_map_q[f2_sb_q]) |
      ({{(IJ2_BLK_SIZE - 1) {1'b0}}, f2_roi_q} << f2_x_q[5:0]);
  assign f2_beat = beat_q[f2_sb_q] | ({{(IJ2_DATA_W - IJ2_SM_W) {1'b0}}, f2_sm_q} <<
      {f2_lane, 4'd0});
  assign f2_beat_full = (f2_lane == 3'd7) || f2_seg_end_q;

  // keep the beat and maximum of each open segment
  integer index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < NSB; index = index + 1) begin
        beat_q[index] <= {IJ2_DATA_W{1'b0}};
        seg_max_q[index] <= {IJ2_MAG_W{1'b0}};
      end
    end else if (take) begin
      beat_q[f2_sb_q] <= f2_beat_full ? {IJ2_DATA_W{1'b0}} : f2_beat;
      seg_max_q[f2_sb_q] <= f2_seg_max;
    end
  end

  // keep the region summary of each open segment and block
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_any_q <= {NSB{1'b0}};
      seg_all_q <= {NSB{1'b0}};
    end else if (take) begin
      seg_any_q[f2_sb_q] <= f2_seg_any;
      seg_all_q[f2_sb_q] <= f2_seg_all;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      seg_in_max_q[f2_sb_q] <= f2_seg_in_max;
      seg_map_q[f2_sb_q] <= f2_seg_map;
    end
  end

endmodule
