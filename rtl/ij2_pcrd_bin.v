// Rate allocation prefix bins

`include "ij2_widths.vh"

module ij2_pcrd_bin #(
    parameter TAG_W = 1
) (
    input wire clk,
    input wire rst_n,
    input wire advance,

    // segments
    input wire in_valid,
    input wire in_first,
    input wire in_bad,
    input wire [23:0] in_weighted,
    input wire [19:0] in_dlen,
    input wire [TAG_W-1:0] in_tag,

    // prefix bins, LATENCY advancing cycles later
    output wire out_valid,
    output wire out_first,
    output wire [`IJ2_PCRD_BIN_W-1:0] out_bin,
    output wire [`IJ2_PCRD_BIN_W-1:0] out_raw,
    output wire [TAG_W-1:0] out_tag
);

  `include "ij2_defs.vh"

  localparam LATENCY = 7;
  localparam STAGES = LATENCY - 1;
  localparam BIN_W = IJ2_PCRD_BIN_W;
  localparam LEN_W = 20;
  localparam PROD_W = LEN_W + 3;
  localparam LEAD_W = 5;
  localparam EXP_W = 10;
  localparam [BIN_W-1:0] BIN_NONE = {BIN_W{1'b1}};
  localparam [BIN_W-1:0] BIN_TOP = IJ2_PCRD_BINS - 1;
  localparam [23:0] LARGEST = 24'hFF_FFFF;

  // Each residue f of the key has its own multiple (4 + f) * dL. The multiples are normalized
  // from dL, 5 dL, 3 dL and 7 dL, with the factors 4 and 2 of the even ones added to the lead.
  localparam [4*LEAD_W-1:0] LEAD_EXTRA = {5'd0, 5'd1, 5'd0, 5'd2};

  // valid shift and per-stage side fields
  reg [STAGES-1:0] valid_q;
  reg [STAGES-1:0] first_q;
  reg [TAG_W-1:0] tag_q[0:STAGES-1];
  reg out_valid_q;
  reg out_first_q;
  reg [TAG_W-1:0] out_tag_q;

  // input stage
  reg bad_s1_q;
  reg [23:0] weighted_s1_q;
  reg [LEN_W-1:0] dlen_s1_q;

  // multiples
  reg bad_s2_q;
  reg [23:0] weighted_s2_q;
  reg [4*PROD_W-1:0] multiple_s2_q;

  // normalized multiples
  reg special_s3_q;
  reg [BIN_W-1:0] special_bin_s3_q;
  reg [23:0] weighted_s3_q;
  reg [4*LEAD_W-1:0] lead_s3_q;
  reg [4*16-1:0] mantissa_s3_q;

  // mantissa compares and exponent bases
  reg special_s4_q;
  reg [BIN_W-1:0] special_bin_s4_q;
  reg [7:0] w_exp_s4_q;
  reg [3:0] borrow_s4_q;
  reg [4*EXP_W-1:0] base_s4_q;

  // largest passing key of each residue
  reg special_s5_q;
  reg [BIN_W-1:0] special_bin_s5_q;
  reg [3:0] pass_s5_q;
  reg [4*BIN_W-1:0] key_s5_q;

  // own bin
  reg [BIN_W-1:0] raw_s6_q;

  // prefix bin
  reg [BIN_W-1:0] bin_q;
  reg [BIN_W-1:0] raw_q;

  reg [4*PROD_W-1:0] multiple_d;
  reg [4*LEAD_W-1:0] lead_d;
  reg [4*16-1:0] mantissa_d;
  reg [3:0] borrow_d;
  reg [4*EXP_W-1:0] base_d;
  reg [3:0] pass_d;
  reg [4*BIN_W-1:0] key_d;
  reg [BIN_W-1:0] raw_d;
  reg [BIN_W-1:0] bin_d;
  reg [PROD_W-1:0] norm_value;
  reg [LEAD_W-1:0] norm_lead;
  reg [PROD_W-17:0] unused_low;
  reg [EXP_W-1:0] exponent;
  reg [BIN_W-1:0] best_low;
  reg [BIN_W-1:0] best_high;
  integer residue;
  integer bit_index;
  integer stage;

  // step the valid bits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {STAGES{1'b0}};
      out_valid_q <= 1'b0;
    end else if (advance) begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
      out_valid_q <= valid_q[STAGES-1];
    end
  end

  // carry first and tag alongside
  always @(posedge clk) begin
    if (advance) begin
      first_q <= {first_q[STAGES-2:0], in_first};
      tag_q[0] <= in_tag;
      for (stage = 1; stage < STAGES; stage = stage + 1) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  // form the four multiples of dL
  always @(*) begin
    multiple_d[0*PROD_W+:PROD_W] = {3'd0, dlen_s1_q};
    multiple_d[1*PROD_W+:PROD_W] = {3'd0, dlen_s1_q} + {1'd0, dlen_s1_q, 2'd0};
    multiple_d[2*PROD_W+:PROD_W] = {3'd0, dlen_s1_q} + {2'd0, dlen_s1_q, 1'd0};
    multiple_d[3*PROD_W+:PROD_W] = {dlen_s1_q, 3'd0} - {3'd0, dlen_s1_q};
  end

  // normalize each multiple to a leading one at bit 15
  always @(*) begin
    for (residue = 0; residue < 4; residue = residue + 1) begin
      norm_value = multiple_s2_q[residue*PROD_W+:PROD_W];
      norm_lead  = {LEAD_W{1'b0}};
      for (bit_index = 0; bit_index < PROD_W; bit_index = bit_index + 1) begin
        if (norm_value[bit_index]) norm_lead = bit_index[LEAD_W-1:0];
      end
      {mantissa_d[residue*16+:16], unused_low} = norm_value << (PROD_W - 1 - norm_lead);
      lead_d[residue*LEAD_W+:LEAD_W] = norm_lead + LEAD_EXTRA[residue*LEAD_W+:LEAD_W];
    end
  end

  // compare mantissas, take the exponent base e_W + 2 - lead
  always @(*) begin
    for (residue = 0; residue < 4; residue = residue + 1) begin
      borrow_d[residue] = weighted_s3_q[15:0] < mantissa_s3_q[residue*16+:16];
      base_d[residue*EXP_W+:EXP_W] = {2'd0, weighted_s3_q[23:16]} + 10'd2 -
          {{(EXP_W - LEAD_W) {1'b0}}, lead_s3_q[residue*LEAD_W+:LEAD_W]};
    end
  end

  // A threshold exponent of 0 or less clips to 1, so W needs e_W - borrow >= 1 at any key. The
  // clip at the top is passed by LARGEST only, which already took bin 1023.
  always @(*) begin
    for (residue = 0; residue < 4; residue = residue + 1) begin
      exponent = base_s4_q[residue*EXP_W+:EXP_W] - {9'd0, borrow_s4_q[residue]};
      pass_d[residue] = !exponent[EXP_W-1] &&
          (w_exp_s4_q > 8'd1 || (w_exp_s4_q == 8'd1 && !borrow_s4_q[residue]));
      key_d[residue*BIN_W+:BIN_W] = {1'b0, exponent[7:0], residue[1:0]};
    end
  end

  // keep the largest passing key
  always @(*) begin
    best_low = pass_s5_q[0] ? key_s5_q[0*BIN_W+:BIN_W] : BIN_NONE;
    if (pass_s5_q[1] && (!pass_s5_q[0] || key_s5_q[1*BIN_W+:BIN_W] > best_low)) begin
      best_low = key_s5_q[1*BIN_W+:BIN_W];
    end
    best_high = pass_s5_q[2] ? key_s5_q[2*BIN_W+:BIN_W] : BIN_NONE;
    if (pass_s5_q[3] && (!pass_s5_q[2] || key_s5_q[3*BIN_W+:BIN_W] > best_high)) begin
      best_high = key_s5_q[3*BIN_W+:BIN_W];
    end
    if (special_s5_q) begin
      raw_d = special_bin_s5_q;
    end else if (!(|pass_s5_q[1:0])) begin
      raw_d = best_high;
    end else if (!(|pass_s5_q[3:2])) begin
      raw_d = best_low;
    end else begin
      raw_d = (best_high > best_low) ? best_high : best_low;
    end
  end

  // restart the prefix minimum at a block's first segment
  always @(*) begin
    if (first_q[STAGES-1] || $signed(raw_s6_q) < $signed(bin_q)) begin
      bin_d = raw_s6_q;
    end else begin
      bin_d = bin_q;
    end
  end

  // datapath stages
  always @(posedge clk) begin
    if (advance) begin
      bad_s1_q <= in_bad;
      weighted_s1_q <= in_weighted;
      dlen_s1_q <= in_dlen;

      bad_s2_q <= bad_s1_q;
      weighted_s2_q <= weighted_s1_q;
      multiple_s2_q <= multiple_d;

      special_s3_q <= bad_s2_q || multiple_s2_q[0+:PROD_W] == {PROD_W{1'b0}} ||
          weighted_s2_q == LARGEST;
      special_bin_s3_q <= bad_s2_q ? BIN_NONE : BIN_TOP;
      weighted_s3_q <= weighted_s2_q;
      lead_s3_q <= lead_d;
      mantissa_s3_q <= mantissa_d;

      special_s4_q <= special_s3_q;
      special_bin_s4_q <= special_bin_s3_q;
      w_exp_s4_q <= weighted_s3_q[23:16];
      borrow_s4_q <= borrow_d;
      base_s4_q <= base_d;

      special_s5_q <= special_s4_q;
      special_bin_s5_q <= special_bin_s4_q;
      pass_s5_q <= pass_d;
      key_s5_q <= key_d;

      raw_s6_q <= raw_d;

      out_first_q <= first_q[STAGES-1];
      out_tag_q <= tag_q[STAGES-1];
    end
  end

  // The prefix register loads on valid segments only, so bubbles leave the block's minimum.
  always @(posedge clk) begin
    if (advance && valid_q[STAGES-1]) begin
      bin_q <= bin_d;
      raw_q <= raw_s6_q;
    end
  end

  assign out_valid = out_valid_q;
  assign out_first = out_first_q;
  assign out_bin = bin_q;
  assign out_raw = raw_q;
  assign out_tag = out_tag_q;

endmodule
