// Coefficient store ROI ranges

`include "ij2_widths.vh"

module ij2_cstore_roi (
    input wire clk,
    input wire rst_n,

    // tile start, with the frame bank of the tile
    input wire start,
    input wire [`IJ2_CFG_W-1:0] cfg,
    input wire [`IJ2_TILE_TXY_W-1:0] tile_tx,
    input wire [`IJ2_TILE_TXY_W-1:0] tile_ty,
    input wire [`IJ2_TILE_DIM_W-1:0] tile_w,
    input wire [`IJ2_TILE_DIM_W-1:0] tile_h,
    output wire busy,

    // ranges of one subband, per rectangle: rows first and last, columns first and last
    input wire [`IJ2_LEVEL_W-1:0] sel_level,
    input wire sel_rows_high,
    input wire sel_cols_high,
    output reg [`IJ2_NROI*`IJ2_ROI_RANGE_W-1:0] sel_ranges,
    output reg [`IJ2_NROI-1:0] sel_live
);

  `include "ij2_defs.vh"

  localparam NRECT = 4;
  localparam NLEV = IJ2_MAX_LEVELS;
  localparam POS_W = 12;
  localparam VAL_W = 17;
  localparam ENTRY_W = 2 * POS_W + 1;

  // axis 0 holds columns, axis 1 rows
  reg [3:0] step_q;
  reg wave97_q;
  reg [VAL_W-1:0] origin_q[0:1];
  reg [11:0] size_q[0:1];
  reg [VAL_W-1:0] rect_first_q[0:NRECT-1][0:1];
  reg [VAL_W-1:0] rect_end_q[0:NRECT-1][0:1];

  // running range of every rectangle and axis, and the length of the level
  reg signed [VAL_W-1:0] first_q[0:NRECT-1][0:1];
  reg signed [VAL_W-1:0] last_q[0:NRECT-1][0:1];
  reg live_q[0:NRECT-1][0:1];
  reg [11:0] len_q[0:1];

  // per level: low and high range of every rectangle and axis
  reg [ENTRY_W-1:0] low_q[0:NRECT-1][1:NLEV][0:1];
  reg [ENTRY_W-1:0] high_q[0:NRECT-1][1:NLEV][0:1];

  integer rect;
  integer axis;
  integer pick_rect;
  integer level;

  assign busy = (step_q != 4'd0);

  // take the rectangles and the tile position
  wire [4:0] tile_shift = 5'd8 + {3'd0, cfg[IJ2_CFG_TILE_LSB+:2]};

  always @(posedge clk) begin
    if (start) begin
      wave97_q <= (cfg[IJ2_CFG_WAVE_LSB] == IJ2_WAVE_97);
      origin_q[0] <= {{(VAL_W - IJ2_TILE_TXY_W) {1'b0}}, tile_tx} << tile_shift;
      origin_q[1] <= {{(VAL_W - IJ2_TILE_TXY_W) {1'b0}}, tile_ty} << tile_shift;
      size_q[0] <= tile_w;
      size_q[1] <= tile_h;
      for (rect = 0; rect < NRECT; rect = rect + 1) begin
        rect_first_q[rect][0] <= {2'd0, cfg[IJ2_CFG_ROI_LSB+rect*IJ2_CFG_ROI_RECT_W+:15]};
        rect_first_q[rect][1] <= {2'd0, cfg[IJ2_CFG_ROI_LSB+rect*IJ2_CFG_ROI_RECT_W+15+:15]};
        rect_end_q[rect][0]   <= {2'd0, cfg[IJ2_CFG_ROI_LSB+rect*IJ2_CFG_ROI_RECT_W+30+:15]};
        rect_end_q[rect][1]   <= {2'd0, cfg[IJ2_CFG_ROI_LSB+rect*IJ2_CFG_ROI_RECT_W+45+:15]};
      end
    end
  end

  // step through the tile clip and then one level per cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= 4'd0;
    end else if (start) begin
      step_q <= 4'd1;
    end else if (step_q == NLEV + 1) begin
      step_q <= 4'd0;
    end else if (step_q != 4'd0) begin
      step_q <= step_q + 4'd1;
    end
  end

  // The synthesis reach of the filters sets the offsets: a low coefficient
  // reaches 2n-1 to 2n+1 with 5/3 and 2n-3 to 2n+3 with 9/7, a high one
  // 2n-1 to 2n+3 and 2n-3 to 2n+5.
  wire signed [VAL_W-1:0] low_first_off = wave97_q ? -17'sd2 : 17'sd0;
  wire signed [VAL_W-1:0] high_first_off = wave97_q ? -17'sd4 : -17'sd2;
  wire signed [VAL_W-1:0] last_off = wave97_q ? 17'sd3 : 17'sd1;

  // halve the level lengths
  always @(posedge clk) begin
    for (axis = 0; axis < 2; axis = axis + 1) begin
      if (step_q == 4'd1) begin
        len_q[axis] <= size_q[axis];
      end else if (step_q != 4'd0) begin
        len_q[axis] <= (len_q[axis] + 12'd1) >> 1;
      end
    end
  end

  genvar rect_g;
  genvar axis_g;
  generate
    for (rect_g = 0; rect_g < NRECT; rect_g = rect_g + 1) begin : g_rect
      for (axis_g = 0; axis_g < 2; axis_g = axis_g + 1) begin : g_axis
        // clip the rectangle to the tile
        wire signed [VAL_W-1:0] size = $signed({5'd0, size_q[axis_g]});
        wire signed [VAL_W-1:0] rel_first = $signed(
            rect_first_q[rect_g][axis_g] - origin_q[axis_g]
        );
        wire signed [VAL_W-1:0] rel_end = $signed(rect_end_q[rect_g][axis_g] - origin_q[axis_g]);
        wire signed [VAL_W-1:0] clip_first = (rel_first < 0) ? {VAL_W{1'b0}} : rel_first;
        wire signed [VAL_W-1:0] clip_last = ((rel_end > size) ? size : rel_end) - 17'sd1;
        wire clip_live = (rel_first < size) && (rel_end > 0) && (rel_first < rel_end);

        // split the range into low and high coefficients
        wire signed [VAL_W-1:0] num_low = $signed({5'd0, (len_q[axis_g] + 12'd1) >> 1});
        wire signed [VAL_W-1:0] num_high = $signed({5'd0, len_q[axis_g] >> 1});
        wire signed [VAL_W-1:0] low_first_raw = (first_q[rect_g][axis_g] + low_first_off) >>> 1;
        wire signed [VAL_W-1:0] low_last_raw = (last_q[rect_g][axis_g] + last_off) >>> 1;
        wire signed [VAL_W-1:0] high_first_raw = (first_q[rect_g][axis_g] + high_first_off) >>> 1;
        wire signed [VAL_W-1:0] high_last_raw = low_last_raw;
        wire signed [VAL_W-1:0] low_first = (low_first_raw < 0) ? {VAL_W{1'b0}} : low_first_raw;
        wire signed [VAL_W-1:0] high_first = (high_first_raw < 0) ? {VAL_W{1'b0}} : high_first_raw;
        wire signed [VAL_W-1:0] low_last = (low_last_raw > num_low - 17'sd1) ? num_low - 17'sd1 :
            low_last_raw;
        wire signed [VAL_W-1:0] high_last = (high_last_raw > num_high - 17'sd1) ?
            num_high - 17'sd1 : high_last_raw;
        wire low_live = live_q[rect_g][axis_g] && (low_first <= low_last);
        wire high_live = live_q[rect_g][axis_g] && (high_first <= high_last);

        integer lev;

        always @(posedge clk) begin
          if (step_q == 4'd1) begin
            first_q[rect_g][axis_g] <= clip_first;
            last_q[rect_g][axis_g]  <= clip_last;
            live_q[rect_g][axis_g]  <= clip_live;
          end else if (step_q != 4'd0) begin
            first_q[rect_g][axis_g] <= low_first;
            last_q[rect_g][axis_g]  <= low_last;
            live_q[rect_g][axis_g]  <= low_live;
            for (lev = 1; lev <= NLEV; lev = lev + 1) begin
              if (step_q == lev[3:0] + 4'd1) begin
                low_q[rect_g][lev][axis_g] <= {low_live, low_last[POS_W-1:0], low_first[POS_W-1:0]};
                high_q[rect_g][lev][axis_g] <= {
                  high_live, high_last[POS_W-1:0], high_first[POS_W-1:0]
                };
              end
            end
          end
        end
      end
    end
  endgenerate

  // pick the subband's ranges
  reg [ENTRY_W-1:0] row_entry;
  reg [ENTRY_W-1:0] col_entry;

  always @(*) begin
    sel_ranges = {NRECT * 4 * POS_W{1'b0}};
    sel_live   = {NRECT{1'b0}};
    for (pick_rect = 0; pick_rect < NRECT; pick_rect = pick_rect + 1) begin
      row_entry = {ENTRY_W{1'b0}};
      col_entry = {ENTRY_W{1'b0}};
      for (level = 1; level <= NLEV; level = level + 1) begin
        if (sel_level == level[2:0]) begin
          row_entry = sel_rows_high ? high_q[pick_rect][level][1] : low_q[pick_rect][level][1];
          col_entry = sel_cols_high ? high_q[pick_rect][level][0] : low_q[pick_rect][level][0];
        end
      end
      sel_ranges[pick_rect*4*POS_W+:4*POS_W] = {col_entry[2*POS_W-1:0], row_entry[2*POS_W-1:0]};
      sel_live[pick_rect] = row_entry[2*POS_W] && col_entry[2*POS_W];
    end
  end

endmodule
