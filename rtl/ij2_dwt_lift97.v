// DWT fixed-point 9/7 lifting pipeline

`include "ij2_widths.vh"

module ij2_dwt_lift97 #(
    parameter META_W  = 8,
    parameter FORWARD = 0
) (
    input wire clk,
    input wire rst_n,

    // position along the signal and its length
    input wire in_valid,
    input wire in_row,
    input wire [`IJ2_TILE_DIM_W-1:0] in_pos,
    input wire [`IJ2_TILE_DIM_W-1:0] in_len,
    input wire [`IJ2_COEF_W-1:0] in_x,

    // signal state before this position
    input wire [`IJ2_COEF_W-1:0] in_even,
    input wire [`IJ2_COEF_W-1:0] in_odd,
    input wire [`IJ2_COEF_W-1:0] in_y1,
    input wire [`IJ2_COEF_W-1:0] in_y2,
    input wire [`IJ2_COEF_W-1:0] in_y3,
    input wire [META_W-1:0] in_meta,

    // state after this position, tenth stage
    output wire st_valid,
    output wire [5*`IJ2_COEF_W-1:0] st_state,
    output wire [META_W-1:0] st_meta,

    // result of position pos - 4, fourteenth stage
    output wire out_valid,
    output wire out_emit,
    output wire [`IJ2_COEF_W-1:0] out_value,
    output wire [META_W-1:0] out_meta,
    output wire vote_err
);

  `include "ij2_defs.vh"

  localparam W = IJ2_COEF_W;
  localparam SUM_W = W + 1;
  localparam COEF_W = 16;
  localparam PROD_W = SUM_W + COEF_W;
  localparam STAGES = 14;

  // Q14 lifting and scaling multipliers
  localparam signed [COEF_W-1:0] ALPHA = -16'sd25987;
  localparam signed [COEF_W-1:0] BETA = -16'sd868;
  localparam signed [COEF_W-1:0] GAMMA = 16'sd14466;
  localparam signed [COEF_W-1:0] DELTA = 16'sd7266;
  localparam signed [COEF_W-1:0] KAPPA = 16'sd20155;
  localparam signed [COEF_W-1:0] KAPPA_INV = 16'sd13318;

  // flag bits carried with a position
  localparam F_EVEN = 0;
  localparam F_TAKE = 1;
  localparam F_MIRROR1 = 2;
  localparam F_LEFT2 = 3;
  localparam F_RIGHT2 = 4;
  localparam F_RIGHT3 = 5;
  localparam F_LEFT4 = 6;
  localparam F_RIGHT4 = 7;
  localparam F_EMIT = 8;
  localparam F_SINGLE = 9;
  localparam FLAGS = 10;

  // extend a value to the sum width
  function [SUM_W-1:0] widen;
    input [W-1:0] value;
    begin
      widen = {value[W-1], value};
    end
  endfunction

  // add a Q14 product to a base, rounding half up
  function [W-1:0] round_add;
    input [W-1:0] base;
    input [W:0] product_bits;
    begin
      round_add = base + product_bits[W:1] + {{(W - 1) {1'b0}}, product_bits[0]};
    end
  endfunction

  // decode the position
  wire [12:0] len_ext = {1'b0, in_len};
  wire [12:0] pos_ext = {1'b0, in_pos};
  wire [FLAGS-1:0] flags_s0;

  assign flags_s0[F_EVEN] = !in_pos[0];
  assign flags_s0[F_TAKE] = (in_pos < in_len);
  assign flags_s0[F_MIRROR1] = (in_pos == in_len);
  assign flags_s0[F_LEFT2] = (in_pos == 12'd2);
  assign flags_s0[F_RIGHT2] = (pos_ext == len_ext + 13'd1);
  assign flags_s0[F_RIGHT3] = (pos_ext == len_ext + 13'd2);
  assign flags_s0[F_LEFT4] = (in_pos == 12'd4);
  assign flags_s0[F_RIGHT4] = (pos_ext == len_ext + 13'd3);
  assign flags_s0[F_EMIT] = in_row && (in_pos >= 12'd4) && (pos_ext <= len_ext + 13'd3);
  assign flags_s0[F_SINGLE] = (in_len == 12'd1);

  // Carry valid along every stage in voted flops, because a lost or extra valid would leave the
  // line counters behind it waiting for ever.
  wire [STAGES:1] valid_q;
  wire valid_err;

  ij2_vote_bit #(
      .WIDTH(STAGES)
  ) u_valid (
      .clk(clk),
      .rst_n(rst_n),
      .d({valid_q[STAGES-1:1], in_valid}),
      .q(valid_q),
      .err(valid_err)
  );

  // Vote the flags and meta too. They place every result and say which step a stage runs, so a
  // flip there moves or changes coefficients without any other trace.
  localparam TAG_W = FLAGS + META_W;

  wire [STAGES*TAG_W-1:0] tag_q;
  wire tag_err;

  ij2_vote_bit #(
      .WIDTH(STAGES * TAG_W)
  ) u_tag (
      .clk(clk),
      .rst_n(rst_n),
      .d({tag_q[(STAGES-1)*TAG_W-1:0], flags_s0, in_meta}),
      .q(tag_q),
      .err(tag_err)
  );

  assign vote_err = valid_err | tag_err;

  // name the flags and meta of every stage
  wire [FLAGS-1:0] flags_q[1:STAGES];
  wire [META_W-1:0] meta_q[1:STAGES];

  genvar stage_t;
  generate
    for (stage_t = 1; stage_t <= STAGES; stage_t = stage_t + 1) begin : g_tag
      assign {flags_q[stage_t], meta_q[stage_t]} = tag_q[(stage_t-1)*TAG_W+:TAG_W];
    end
  endgenerate

  integer stage_b;
  integer stage_c;
  integer stage_d;
  integer stage_f;
  integer stage_g;
  integer stage_h;

  // step 1: odd sample from its even neighbors
  reg [SUM_W-1:0] sum1_s1;
  reg [PROD_W-1:0] prod1_s2;
  reg [W-1:0] y1_s3;
  reg [W-1:0] x_s1;
  reg [W-1:0] even_q[1:10];
  reg [W-1:0] odd_q[1:10];

  always @(posedge clk) begin
    sum1_s1 <= flags_s0[F_MIRROR1] ? {in_even, 1'b0} : widen(in_even) + widen(in_x);
    x_s1 <= in_x;
    even_q[1] <= in_even;
    odd_q[1] <= in_odd;
    for (stage_b = 2; stage_b <= 10; stage_b = stage_b + 1) begin
      even_q[stage_b] <= even_q[stage_b-1];
      odd_q[stage_b]  <= odd_q[stage_b-1];
    end
    prod1_s2 <= $signed(sum1_s1) * ALPHA;
    y1_s3 <= round_add(odd_q[2], prod1_s2[13+:W+1]);
  end

  // keep the sample that enters the state
  reg [W-1:0] x_q[2:10];

  always @(posedge clk) begin
    x_q[2] <= x_s1;
    for (stage_c = 3; stage_c <= 10; stage_c = stage_c + 1) begin
      x_q[stage_c] <= x_q[stage_c-1];
    end
  end

  // carry the state read with the position
  reg [W-1:0] y1_in_q[1:2];
  reg [W-1:0] y2_in_q[1:5];
  reg [W-1:0] y3_in_q[1:8];

  always @(posedge clk) begin
    y1_in_q[1] <= in_y1;
    y1_in_q[2] <= y1_in_q[1];
    y2_in_q[1] <= in_y2;
    y3_in_q[1] <= in_y3;
    for (stage_d = 2; stage_d <= 5; stage_d = stage_d + 1) begin
      y2_in_q[stage_d] <= y2_in_q[stage_d-1];
    end
    for (stage_d = 2; stage_d <= 8; stage_d = stage_d + 1) begin
      y3_in_q[stage_d] <= y3_in_q[stage_d-1];
    end
  end

  // Along a row the previous even position is only two cycles ahead, so
  // its step results are taken from the last value each step produced. An
  // odd position takes its step-3 value a stage later, after the even
  // position just ahead of it has written it.
  reg  [W-1:0] last_y1_q;
  reg  [W-1:0] last_y2_q;
  reg  [W-1:0] last_y3_q;
  wire [W-1:0] y2_s6;
  wire [W-1:0] y3_s9;
  wire [W-1:0] prev_y1_s2 = FORWARD ? last_y1_q : y1_in_q[2];
  wire [W-1:0] prev_y2_s5 = FORWARD ? last_y2_q : y2_in_q[5];
  wire [W-1:0] prev_y3_s8 = FORWARD ? last_y3_q : y3_in_q[8];

  always @(posedge clk) begin
    if (valid_q[3] && flags_q[3][F_EVEN]) begin
      last_y1_q <= y1_s3;
    end
    if (valid_q[6] && flags_q[6][F_EVEN]) begin
      last_y2_q <= y2_s6;
    end
    if (valid_q[9] && flags_q[9][F_EVEN]) begin
      last_y3_q <= y3_s9;
    end
  end

  // step 2: even sample from the step-1 results
  reg [W-1:0] prev_y1_q[3:10];
  reg [SUM_W-1:0] sum2_s4;
  reg [PROD_W-1:0] prod2_s5;
  reg [W-1:0] y2_s6_q;
  reg [W-1:0] y1_q[4:10];

  always @(posedge clk) begin
    prev_y1_q[3] <= prev_y1_s2;
    for (stage_f = 4; stage_f <= 10; stage_f = stage_f + 1) begin
      prev_y1_q[stage_f] <= prev_y1_q[stage_f-1];
    end
    y1_q[4] <= y1_s3;
    for (stage_f = 5; stage_f <= 10; stage_f = stage_f + 1) begin
      y1_q[stage_f] <= y1_q[stage_f-1];
    end
    if (flags_q[3][F_LEFT2]) begin
      sum2_s4 <= {y1_s3, 1'b0};
    end else if (flags_q[3][F_RIGHT2]) begin
      sum2_s4 <= {prev_y1_q[3], 1'b0};
    end else begin
      sum2_s4 <= widen(prev_y1_q[3]) + widen(y1_s3);
    end
    prod2_s5 <= $signed(sum2_s4) * BETA;
    y2_s6_q  <= round_add(even_q[5], prod2_s5[13+:W+1]);
  end

  assign y2_s6 = y2_s6_q;

  // step 3: odd sample from the step-2 results
  reg [W-1:0] prev_y2_q[6:12];
  reg [SUM_W-1:0] sum3_s7;
  reg [PROD_W-1:0] prod3_s8;
  reg [W-1:0] y3_s9_q;
  reg [W-1:0] y2_q[7:10];

  always @(posedge clk) begin
    prev_y2_q[6] <= prev_y2_s5;
    for (stage_g = 7; stage_g <= 12; stage_g = stage_g + 1) begin
      prev_y2_q[stage_g] <= prev_y2_q[stage_g-1];
    end
    y2_q[7] <= y2_s6;
    for (stage_g = 8; stage_g <= 10; stage_g = stage_g + 1) begin
      y2_q[stage_g] <= y2_q[stage_g-1];
    end
    if (flags_q[6][F_RIGHT3]) begin
      sum3_s7 <= {prev_y2_q[6], 1'b0};
    end else begin
      sum3_s7 <= widen(prev_y2_q[6]) + widen(y2_s6);
    end
    prod3_s8 <= $signed(sum3_s7) * GAMMA;
    y3_s9_q  <= round_add(prev_y1_q[8], prod3_s8[13+:W+1]);
  end

  assign y3_s9 = y3_s9_q;

  // step 4: even sample from the step-3 results
  reg [W-1:0] prev_y3_q[9:13];
  reg [SUM_W-1:0] sum4_s10;
  reg [PROD_W-1:0] prod4_s11;
  reg [W-1:0] y4_s12;
  reg [W-1:0] y3_s10;

  always @(posedge clk) begin
    prev_y3_q[9]  <= prev_y3_s8;
    prev_y3_q[10] <= (FORWARD && !flags_q[9][F_EVEN]) ? last_y3_q : prev_y3_q[9];
    for (stage_h = 11; stage_h <= 13; stage_h = stage_h + 1) begin
      prev_y3_q[stage_h] <= prev_y3_q[stage_h-1];
    end
    y3_s10 <= y3_s9;
    if (flags_q[9][F_LEFT4]) begin
      sum4_s10 <= {y3_s9, 1'b0};
    end else if (flags_q[9][F_RIGHT4]) begin
      sum4_s10 <= {prev_y3_q[9], 1'b0};
    end else begin
      sum4_s10 <= widen(prev_y3_q[9]) + widen(y3_s9);
    end
    prod4_s11 <= $signed(sum4_s10) * DELTA;
    y4_s12 <= round_add(prev_y2_q[11], prod4_s11[13+:W+1]);
  end

  // scale: low by 1/K, high by K
  reg [PROD_W-1:0] prod5_s13;
  reg [W-1:0] single_s13;
  reg [W-1:0] value_s14;
  reg [W-1:0] even_s11;
  reg [W-1:0] even_s12;

  always @(posedge clk) begin
    even_s11   <= even_q[10];
    even_s12   <= even_s11;
    single_s13 <= even_s12;
    if (flags_q[12][F_EVEN]) begin
      prod5_s13 <= $signed(widen(y4_s12)) * KAPPA_INV;
    end else begin
      prod5_s13 <= $signed(widen(prev_y3_q[12])) * KAPPA;
    end
    value_s14 <= flags_q[13][F_SINGLE] ? single_s13 : round_add({W{1'b0}}, prod5_s13[13+:W+1]);
  end

  // Product bits above the 20-bit result and below the rounding bit are
  // dropped, because every lifting value fits in 20 bits.
  wire [5*(PROD_W-W-1)-1:0] unused_product_bits = {
    prod1_s2[PROD_W-1:34],
    prod1_s2[12:0],
    prod2_s5[PROD_W-1:34],
    prod2_s5[12:0],
    prod3_s8[PROD_W-1:34],
    prod3_s8[12:0],
    prod4_s11[PROD_W-1:34],
    prod4_s11[12:0],
    prod5_s13[PROD_W-1:34],
    prod5_s13[12:0]
  };

  // state after the position
  wire even_10 = flags_q[10][F_EVEN];
  wire take_10 = flags_q[10][F_TAKE];
  wire [W-1:0] state_even = (even_10 && take_10) ? x_q[10] : even_q[10];
  wire [W-1:0] state_odd = (!even_10 && take_10) ? x_q[10] : odd_q[10];

  assign st_valid = valid_q[10];
  assign st_state = even_10 ? {y3_s10, y2_q[10], y1_q[10], state_odd, state_even} :
      {prev_y3_q[10], prev_y2_q[10], prev_y1_q[10], state_odd, state_even};
  assign st_meta = meta_q[10];

  assign out_valid = valid_q[STAGES];
  assign out_emit = valid_q[STAGES] && flags_q[STAGES][F_EMIT];
  assign out_value = value_s14;
  assign out_meta = meta_q[STAGES];

endmodule
