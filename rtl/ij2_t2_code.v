// Tier-2 tag-tree step and code words

`include "ij2_widths.vh"

module ij2_t2_code (
    // node of the walk and its tree: inclusion or zero bit-planes
    input wire tree,
    input wire [`IJ2_T2_NODE_W-1:0] node,
    input wire [`IJ2_T2_TREE_W-1:0] carry,
    input wire [`IJ2_LAYER_W-1:0] layer,

    // passes and lengths of the block in the packet
    input wire [`IJ2_RES_NPASS_W-1:0] np,
    input wire [  `IJ2_RES_LEN_W-1:0] seg_len,
    input wire [  `IJ2_RES_LEN_W-1:0] seg_max,

    // tree step and code words
    output reg [`IJ2_T2_NODE_W-1:0] walk_node,
    output reg [`IJ2_T2_TREE_W-1:0] walk_bits,
    output reg walk_one,
    output reg [`IJ2_T2_TREE_W-1:0] walk_new_low,
    output reg [`IJ2_T2_ITEM_W-1:0] pass_value,
    output reg [`IJ2_T2_ITEM_BITS_W-1:0] pass_bits,
    output reg [`IJ2_T2_LOG2_W-1:0] np_log2,
    output reg [`IJ2_T2_LBLOCK_W-1:0] len_bits,
    output reg [`IJ2_T2_LBLOCK_W-1:0] seg_max_bits
);

  `include "ij2_defs.vh"

  localparam LEN_W = IJ2_RES_LEN_W;
  localparam PASS_W = IJ2_RES_NPASS_W;

  // tag-tree node word, as in ij2_t2
  localparam N_IV = 0;
  localparam N_IL = 4;
  localparam N_IK = 8;
  localparam N_ZV = 9;
  localparam N_ZL = 15;
  localparam N_ZK = 21;
  localparam [5:0] ZBP_THRESHOLD = 6'd32;

  wire [5:0] walk_val;
  wire [5:0] walk_low;
  wire walk_known;
  wire [5:0] walk_threshold;
  wire [5:0] walk_low0;
  integer bit_index;

  // The node is known up to the larger of its own bound and its parent's; it sends zeros up to
  // its value and a one the first time, or zeros up to the threshold.
  assign walk_val = tree ? node[N_ZV+:6] : {2'b0, node[N_IV+:4]};
  assign walk_low = tree ? node[N_ZL+:6] : {2'b0, node[N_IL+:4]};
  assign walk_known = tree ? node[N_ZK] : node[N_IK];
  assign walk_threshold = tree ? ZBP_THRESHOLD : {2'b0, {1'b0, layer} + 4'd1};
  assign walk_low0 = (carry > walk_low) ? carry : walk_low;

  always @(*) begin
    walk_bits = 6'd0;
    walk_one = 1'b0;
    walk_new_low = walk_low0;
    walk_node = node;
    if (walk_low0 >= walk_threshold) begin
      walk_new_low = walk_low0;
    end else if (walk_val < walk_threshold) begin
      walk_one = ~walk_known;
      walk_bits = ((walk_val > walk_low0) ? (walk_val - walk_low0) : 6'd0) + {5'd0, ~walk_known};
      walk_new_low = (walk_val > walk_low0) ? walk_val : walk_low0;
    end else begin
      walk_bits = walk_threshold - walk_low0;
      walk_new_low = walk_threshold;
    end
    if (tree) begin
      walk_node[N_ZL+:6] = walk_new_low;
      walk_node[N_ZK] = walk_known | (walk_low0 < walk_threshold && walk_val < walk_threshold);
    end else begin
      walk_node[N_IL+:4] = walk_new_low[3:0];
      walk_node[N_IK] = walk_known | (walk_low0 < walk_threshold && walk_val < walk_threshold);
    end
  end

  // length widths and the pass count code
  always @(*) begin
    len_bits = 5'd0;
    seg_max_bits = 5'd0;
    for (bit_index = 0; bit_index < LEN_W; bit_index = bit_index + 1) begin
      if (seg_len[bit_index]) begin
        len_bits = bit_index[4:0] + 5'd1;
      end
      if (seg_max[bit_index]) begin
        seg_max_bits = bit_index[4:0] + 5'd1;
      end
    end
    np_log2 = 3'd0;
    for (bit_index = 0; bit_index < PASS_W; bit_index = bit_index + 1) begin
      if (np[bit_index]) begin
        np_log2 = bit_index[2:0];
      end
    end
    if (np == 7'd1) begin
      pass_value = 32'd0;
      pass_bits  = 6'd1;
    end else if (np == 7'd2) begin
      pass_value = 32'b10;
      pass_bits  = 6'd2;
    end else if (np <= 7'd5) begin
      pass_value = {28'd0, 2'b11, np[1:0] - 2'd3};
      pass_bits  = 6'd4;
    end else if (np <= 7'd36) begin
      pass_value = {23'd0, 4'b1111, np[4:0] - 5'd6};
      pass_bits  = 6'd9;
    end else begin
      pass_value = {16'd0, 9'h1FF, np - 7'd37};
      pass_bits  = 6'd16;
    end
  end

endmodule
