// Coefficient store quantizer

`include "ij2_widths.vh"

module ij2_cstore_quant (
    input wire clk,
    input wire rst_n,
    input wire adv,

    // coefficient taken from the input queue
    input wire in_take,
    input wire [`IJ2_DC_TYPE_W-1:0] in_kind,
    input wire [`IJ2_DC_PAYLOAD_W-1:0] in_payload,

    // tile settings
    input wire [`IJ2_CFG_W-1:0] tile_cfg,
    input wire [`IJ2_LEVEL_W-1:0] tile_levels,
    input wire tile_wave97,
    input wire tile_roi_en,
    input wire [`IJ2_NROI*`IJ2_ROI_RANGE_W-1:0] roi_ranges,
    input wire [`IJ2_NROI-1:0] roi_live,

    // stages in flight
    output wire p1_valid,
    output wire p2_valid,

    // quantized coefficient
    output wire p3_valid,
    output wire [`IJ2_DC_TYPE_W-1:0] p3_kind,
    output reg [`IJ2_SB_IDX_W-1:0] p3_sb,
    output reg [`IJ2_ORIENT_W-1:0] p3_orient,
    output reg [`IJ2_LEVEL_W-1:0] p3_level,
    output reg [`IJ2_DC_XY_W-1:0] p3_x,
    output reg [`IJ2_DC_XY_W-1:0] p3_y,
    output reg [`IJ2_SM_W-1:0] p3_sm,
    output reg [`IJ2_DESC_BP_W-1:0] p3_mb,
    output reg p3_roi,
    output wire vote_err
);

  `include "ij2_defs.vh"

  localparam PROD_W = IJ2_COEF_W + 16;
  localparam HALF_W = IJ2_COEF_W + 8;
  localparam RANGE_W = IJ2_ROI_RANGE_W / 4;

  // number the subband
  wire [IJ2_LEVEL_W-1:0] in_level = in_payload[IJ2_DC_LEVEL_LSB+:IJ2_LEVEL_W];
  wire [IJ2_ORIENT_W-1:0] in_orient = in_payload[IJ2_DC_SB_LSB+:IJ2_ORIENT_W];
  wire [IJ2_LEVEL_W-1:0] in_res = tile_levels + 3'd1 - in_level;
  wire [IJ2_SB_IDX_W-1:0] in_sb_index = {in_res, 1'b0} + {1'b0, in_res} - 4'd3 + {2'd0, in_orient};
  wire [IJ2_SB_IDX_W-1:0] in_sb = (in_orient == IJ2_SB_LL) ? 4'd0 : in_sb_index;
  wire [IJ2_COEF_W-1:0] in_coef = in_payload[IJ2_DC_COEF_LSB+:IJ2_COEF_W];
  wire [IJ2_COEF_W-1:0] in_mag = in_coef[IJ2_COEF_W-1] ? (~in_coef + 1'b1) : in_coef;
  wire unused_payload_top = |in_payload[IJ2_DC_PAYLOAD_W-1:IJ2_DC_COEF_LSB+IJ2_COEF_W];

  // read the subband's step
  wire [IJ2_CFG_QSTEP_W-1:0] in_qstep = tile_cfg[IJ2_CFG_QSTEP_LSB+in_sb*IJ2_CFG_QSTEP_W+:
      IJ2_CFG_QSTEP_W];
  wire [4:0] in_eps = in_qstep[15:11];
  wire [10:0] unused_mantissa = in_qstep[10:0];
  wire [1:0] in_gain = (in_orient == IJ2_SB_LL) ? 2'd0 : (in_orient == IJ2_SB_HH) ? 2'd2 : 2'd1;
  wire [IJ2_DESC_BP_W-1:0] in_mb_53 = 5'd13 + {3'd0, in_gain};

  // The quantizer shift is 19 + R - eps with R = 12 + gain. A 5-bit exponent
  // keeps it at zero or above, so no left shift is ever needed.
  wire [5:0] in_shift = 6'd31 + {4'd0, in_gain} - {1'b0, in_eps};

  // saturate to min(Mb, 15) bits, with Mb = eps + 1
  wire [3:0] in_sat_bits = (in_eps >= 5'd14) ? 4'd15 : in_eps[3:0] + 4'd1;
  wire [IJ2_MAG_W-1:0] in_limit = ~({IJ2_MAG_W{1'b1}} << in_sat_bits);

  // first stage: operands and ranges
  wire p1_valid_q;
  reg p1_valid_d;
  wire [IJ2_DC_TYPE_W-1:0] p1_kind_q;
  reg [IJ2_DC_TYPE_W-1:0] p1_kind_d;
  reg [IJ2_SB_IDX_W-1:0] p1_sb_q;
  reg [IJ2_ORIENT_W-1:0] p1_orient_q;
  reg [IJ2_LEVEL_W-1:0] p1_level_q;
  reg [IJ2_DC_XY_W-1:0] p1_x_q;
  reg [IJ2_DC_XY_W-1:0] p1_y_q;
  reg [IJ2_COEF_W-1:0] p1_mag_q;
  reg p1_neg_q;
  reg [15:0] p1_recip_q;
  reg [5:0] p1_shift_q;
  reg [IJ2_MAG_W-1:0] p1_limit_q;
  reg [IJ2_DESC_BP_W-1:0] p1_mb_q;
  reg [IJ2_NROI*IJ2_ROI_RANGE_W-1:0] p1_ranges_q;
  reg [IJ2_NROI-1:0] p1_live_q;

  // second stage: product and region test
  wire p2_valid_q;
  reg p2_valid_d;
  wire [IJ2_DC_TYPE_W-1:0] p2_kind_q;
  reg [IJ2_DC_TYPE_W-1:0] p2_kind_d;
  reg [IJ2_SB_IDX_W-1:0] p2_sb_q;
  reg [IJ2_ORIENT_W-1:0] p2_orient_q;
  reg [IJ2_LEVEL_W-1:0] p2_level_q;
  reg [IJ2_DC_XY_W-1:0] p2_x_q;
  reg [IJ2_DC_XY_W-1:0] p2_y_q;
  reg [IJ2_COEF_W-1:0] p2_mag_q;
  reg [HALF_W-1:0] p2_prod_high_q;
  reg [HALF_W-1:0] p2_prod_low_q;
  reg p2_neg_q;
  reg [5:0] p2_shift_q;
  reg [IJ2_MAG_W-1:0] p2_limit_q;
  reg [IJ2_DESC_BP_W-1:0] p2_mb_q;
  reg p2_roi_q;

  // third stage: shift and saturation
  wire p3_valid_q;
  reg p3_valid_d;
  wire [IJ2_DC_TYPE_W-1:0] p3_kind_q;
  reg [IJ2_DC_TYPE_W-1:0] p3_kind_d;

  // vote the valid and kind bits
  always @(*) begin
    p1_valid_d = p1_valid_q;
    p2_valid_d = p2_valid_q;
    p3_valid_d = p3_valid_q;
    p1_kind_d  = p1_kind_q;
    p2_kind_d  = p2_kind_q;
    p3_kind_d  = p3_kind_q;
    // An empty queue offers an unknown kind, which would reach the voter's compare and make its
    // correction pulse unknown, so a stage that takes no coefficient holds a constant kind.
    if (adv) begin
      p1_valid_d = in_take;
      p2_valid_d = p1_valid_q;
      p3_valid_d = p2_valid_q;
      p1_kind_d  = in_take ? in_kind : IJ2_DC_COEF;
      p2_kind_d  = p1_kind_q;
      p3_kind_d  = p2_kind_q;
    end
  end

  ij2_vote_bit #(
      .WIDTH(3 + 3 * IJ2_DC_TYPE_W),
      .RESET_VALUE({1'b0, 1'b0, 1'b0, IJ2_DC_COEF, IJ2_DC_COEF, IJ2_DC_COEF})
  ) u_p_valid (
      .clk(clk),
      .rst_n(rst_n),
      .d({p1_valid_d, p2_valid_d, p3_valid_d, p1_kind_d, p2_kind_d, p3_kind_d}),
      .q({p1_valid_q, p2_valid_q, p3_valid_q, p1_kind_q, p2_kind_q, p3_kind_q}),
      .err(vote_err)
  );

  // test the coefficient against every rectangle
  reg [IJ2_NROI-1:0] p1_inside;
  integer rect;

  always @(*) begin
    for (rect = 0; rect < IJ2_NROI; rect = rect + 1) begin
      p1_inside[rect] = p1_live_q[rect] &&
          ({1'b0, p1_y_q} >= p1_ranges_q[rect*IJ2_ROI_RANGE_W+:RANGE_W]) &&
          ({1'b0, p1_y_q} <= p1_ranges_q[rect*IJ2_ROI_RANGE_W+RANGE_W+:RANGE_W]) &&
          ({1'b0, p1_x_q} >= p1_ranges_q[rect*IJ2_ROI_RANGE_W+2*RANGE_W+:RANGE_W]) &&
          ({1'b0, p1_x_q} <= p1_ranges_q[rect*IJ2_ROI_RANGE_W+3*RANGE_W+:RANGE_W]);
    end
  end

  // Sum the two half products here, because the whole product and the
  // shift do not fit in one cycle each after the wires of the full die.
  wire [PROD_W-1:0] p2_prod = {p2_prod_high_q, 8'd0} + {8'd0, p2_prod_low_q};

  // shift the product down and saturate it
  wire [PROD_W-1:0] p2_scaled = p2_prod >> p2_shift_q;
  wire p2_saturate = (|p2_scaled[PROD_W-1:IJ2_MAG_W]) ||
      (|(p2_scaled[IJ2_MAG_W-1:0] & ~p2_limit_q));
  wire [IJ2_MAG_W-1:0] p2_q97 = p2_saturate ? p2_limit_q : p2_scaled[IJ2_MAG_W-1:0];
  wire [IJ2_MAG_W-1:0] p2_q = tile_wave97 ? p2_q97 : p2_mag_q[IJ2_MAG_W-1:0];
  wire [IJ2_COEF_W-IJ2_MAG_W-1:0] unused_mag_top = p2_mag_q[IJ2_COEF_W-1:IJ2_MAG_W];

  // advance the stages
  always @(posedge clk) begin
    if (adv) begin
      p1_sb_q <= in_sb;
      p1_orient_q <= in_orient;
      p1_level_q <= in_level;
      p1_x_q <= in_payload[IJ2_DC_X_LSB+:IJ2_DC_XY_W];
      p1_y_q <= in_payload[IJ2_DC_Y_LSB+:IJ2_DC_XY_W];
      p1_mag_q <= in_mag;
      p1_neg_q <= in_coef[IJ2_COEF_W-1];
      p1_recip_q <= in_qstep[31:16];
      p1_shift_q <= in_shift;
      p1_limit_q <= in_limit;
      p1_mb_q <= tile_wave97 ? in_eps + 5'd1 : in_mb_53;
      p1_ranges_q <= roi_ranges;
      p1_live_q <= tile_roi_en ? roi_live : {IJ2_NROI{1'b0}};

      p2_sb_q <= p1_sb_q;
      p2_orient_q <= p1_orient_q;
      p2_level_q <= p1_level_q;
      p2_x_q <= p1_x_q;
      p2_y_q <= p1_y_q;
      p2_mag_q <= p1_mag_q;
      p2_prod_high_q <= p1_mag_q * p1_recip_q[15:8];
      p2_prod_low_q <= p1_mag_q * p1_recip_q[7:0];
      p2_neg_q <= p1_neg_q;
      p2_shift_q <= p1_shift_q;
      p2_limit_q <= p1_limit_q;
      p2_mb_q <= p1_mb_q;
      p2_roi_q <= |p1_inside;

      p3_sb <= p2_sb_q;
      p3_orient <= p2_orient_q;
      p3_level <= p2_level_q;
      p3_x <= p2_x_q;
      p3_y <= p2_y_q;
      p3_sm <= {p2_neg_q && (p2_q != {IJ2_MAG_W{1'b0}}), p2_q};
      p3_mb <= p2_mb_q;
      p3_roi <= p2_roi_q;
    end
  end

  assign p1_valid = p1_valid_q;
  assign p2_valid = p2_valid_q;
  assign p3_valid = p3_valid_q;
  assign p3_kind  = p3_kind_q;

endmodule
