// DWT 5/3 lifting step pipeline

`include "ij2_widths.vh"

module ij2_dwt_lift #(
    parameter META_W = 8
) (
    input wire clk,
    input wire rst_n,

    // step inputs, first stage
    input wire in_valid,
    input wire [`IJ2_LEVEL_W-1:0] in_kind,
    input wire in_first,
    input wire [`IJ2_COEF_W-1:0] in_x,
    input wire [`IJ2_COEF_W-1:0] in_even,
    input wire [`IJ2_COEF_W-1:0] in_odd,
    input wire [META_W-1:0] in_meta,

    // previous high-pass value, third stage
    input wire [`IJ2_COEF_W-1:0] prev_high_s3,

    // high-pass value of the third stage, for the caller's own forwarding
    output wire high_valid_s3,
    output wire [`IJ2_COEF_W-1:0] high_s3,

    // step results
    output wire out_valid,
    output wire out_emit,
    output wire [`IJ2_COEF_W-1:0] out_value,
    output wire [`IJ2_COEF_W-1:0] out_high,
    output wire [`IJ2_COEF_W-1:0] out_prev_high,
    output wire [`IJ2_COEF_W-1:0] out_x,
    output wire [`IJ2_COEF_W-1:0] out_even,
    output wire [`IJ2_COEF_W-1:0] out_odd,
    output wire [META_W-1:0] out_meta,

    // a voted copy disagreed
    output wire vote_err
);

  `include "ij2_defs.vh"

  // name the step kinds
  localparam LIFT_NONE = 3'd0;
  localparam LIFT_EMIT_PREV = 3'd1;
  localparam LIFT_LOW = 3'd2;
  localparam LIFT_LOW_MIRROR_X = 3'd3;
  localparam LIFT_LOW_MIRROR_H = 3'd4;
  localparam LIFT_PASS = 3'd5;

  localparam W = IJ2_COEF_W;

  // average with the right neighbor
  wire valid_s1;
  wire [2:0] kind_s1;
  wire first_s1;
  reg [W-1:0] sum_s1;
  reg [W-1:0] x_s1;
  reg [W-1:0] even_s1;
  reg [W-1:0] odd_s1;
  wire [META_W-1:0] meta_s1;

  // predict the high-pass value
  wire valid_s2;
  wire [2:0] kind_s2;
  wire first_s2;
  reg [W-1:0] high_s2;
  reg [W-1:0] x_s2;
  reg [W-1:0] even_s2;
  reg [W-1:0] odd_s2;
  wire [META_W-1:0] meta_s2;

  // sum the update
  wire valid_s3;
  wire [2:0] kind_s3;
  reg [W+1:0] upd_s3;
  reg [W-1:0] high_s3_q;
  reg [W-1:0] prev_s3;
  reg [W-1:0] x_s3;
  reg [W-1:0] even_s3;
  reg [W-1:0] odd_s3;
  wire [META_W-1:0] meta_s3;

  // pick the result
  wire valid_s4;
  wire emit_s4;
  reg [W-1:0] value_s4;
  reg [W-1:0] high_s4;
  reg [W-1:0] prev_s4;
  reg [W-1:0] x_s4;
  reg [W-1:0] even_s4;
  reg [W-1:0] odd_s4;
  wire [META_W-1:0] meta_s4;

  wire [W-1:0] right_s0 = (in_kind == LIFT_LOW_MIRROR_X) ? in_even : in_x;
  wire [W-1:0] pred_s2 = odd_s1 - sum_s1;
  wire [W-1:0] high_sel_s2 = (kind_s2 == LIFT_LOW_MIRROR_H) ? prev_high_s3 : high_s2;
  wire [W-1:0] left_sel_s2 = first_s2 ? high_sel_s2 : prev_high_s3;
  wire [ W+1:0] upd_s2 = {{2{left_sel_s2[W-1]}}, left_sel_s2} +
      {{2{high_sel_s2[W-1]}}, high_sel_s2} + 2;
  wire [W-1:0] low_s3 = even_s3 + upd_s3[W+1:2];
  wire [1:0] unused_upd_fraction = upd_s3[1:0];

  // Vote valid, kind, first, emit and meta of every stage, because they pick each result and
  // place it, so a flip there changes coefficients without any other trace.
  localparam TAG_W = 4 + 1 + 3 * 3 + 2 + 4 * META_W;

  wire [2:0] kind_s0 = in_valid ? in_kind : LIFT_NONE;
  wire emit_s3 = valid_s3 && (kind_s3 != LIFT_NONE);

  ij2_vote_bit #(
      .WIDTH(TAG_W)
  ) u_tag (
      .clk(clk),
      .rst_n(rst_n),
      .d({valid_s3, valid_s2, valid_s1, in_valid, emit_s3, kind_s2, kind_s1, kind_s0, first_s1,
          in_first, meta_s3, meta_s2, meta_s1, in_meta}),
      .q({valid_s4, valid_s3, valid_s2, valid_s1, emit_s4, kind_s3, kind_s2, kind_s1, first_s2,
          first_s1, meta_s4, meta_s3, meta_s2, meta_s1}),
      .err(vote_err)
  );

  // compute the steps
  always @(posedge clk) begin
    sum_s1 <= {in_even[W-1], in_even[W-1:1]} + {right_s0[W-1], right_s0[W-1:1]} +
        {{(W - 1) {1'b0}}, in_even[0] & right_s0[0]};
    x_s1 <= in_x;
    even_s1 <= in_even;
    odd_s1 <= in_odd;

    high_s2 <= pred_s2[W-1:0];
    x_s2 <= x_s1;
    even_s2 <= even_s1;
    odd_s2 <= odd_s1;

    upd_s3 <= upd_s2;
    high_s3_q <= high_sel_s2;
    prev_s3 <= prev_high_s3;
    x_s3 <= x_s2;
    even_s3 <= even_s2;
    odd_s3 <= odd_s2;

    case (kind_s3)
      LIFT_EMIT_PREV: value_s4 <= prev_s3;
      LIFT_PASS: value_s4 <= even_s3;
      default: value_s4 <= low_s3;
    endcase
    high_s4 <= high_s3_q;
    prev_s4 <= prev_s3;
    x_s4 <= x_s3;
    even_s4 <= even_s3;
    odd_s4 <= odd_s3;
  end

  assign high_valid_s3 = valid_s3 && ((kind_s3 == LIFT_LOW) || (kind_s3 == LIFT_LOW_MIRROR_X));
  assign high_s3 = high_s3_q;
  assign out_valid = valid_s4;
  assign out_emit = emit_s4;
  assign out_value = value_s4;
  assign out_high = high_s4;
  assign out_prev_high = prev_s4;
  assign out_x = x_s4;
  assign out_even = even_s4;
  assign out_odd = odd_s4;
  assign out_meta = meta_s4;

endmodule
