// Allocation search and fallback choices

`include "ij2_widths.vh"

module ij2_pcrd_alloc_pick (
    // measured tile
    input wire [3:0] layers,
    input wire [`IJ2_MAX_LAYERS-1:0] unlimited,
    input wire [`IJ2_MAX_LAYERS-1:0] low_mask,
    input wire [`IJ2_MAX_LAYERS-1:0] all_layers,
    input wire [`IJ2_MAX_LAYERS*32-1:0] sizes,
    input wire [`IJ2_MAX_LAYERS*32-1:0] budgets,
    input wire [`IJ2_MAX_LAYERS*`IJ2_PCRD_KEY_W-1:0] keys,
    input wire [2:0] fail_last,
    input wire [`IJ2_PCRD_KEY_W-1:0] fall_step,
    output reg fail_found,
    output reg [2:0] fail_layer,
    output reg [31:0] overshoot,
    output reg fall_found,
    output reg [2:0] fall_layer,
    output reg [`IJ2_PCRD_KEY_W-1:0] fall_key,

    // search candidates that meet the target
    input wire [`IJ2_PCRD_CANDS-1:0] fits,
    output reg pick_found,
    output reg [$clog2(`IJ2_PCRD_CANDS)-1:0] pick_index
);

  `include "ij2_defs.vh"

  localparam KEY_W = IJ2_PCRD_KEY_W;
  localparam [KEY_W-1:0] KEY_MAX = {KEY_W{1'b1}};
  localparam CAND_LOG2 = $clog2(IJ2_PCRD_CANDS);

  wire [31:0] size_q[0:IJ2_MAX_LAYERS-1];
  wire [31:0] budget_q[0:IJ2_MAX_LAYERS-1];
  wire [KEY_W-1:0] key_q[0:IJ2_MAX_LAYERS-1];
  reg [KEY_W-1:0] fall_upper;
  integer layer;
  integer cand;
  genvar lane;

  generate
    for (lane = 0; lane < IJ2_MAX_LAYERS; lane = lane + 1) begin : g_layer
      assign size_q[lane] = sizes[lane*32+:32];
      assign budget_q[lane] = budgets[lane*32+:32];
      assign key_q[lane] = keys[lane*KEY_W+:KEY_W];
    end
  endgenerate

  // first layer over its budget, and the highest layer at or below it that still adds passes
  always @(*) begin
    fail_found = 1'b0;
    fail_layer = 3'd0;
    for (layer = IJ2_MAX_LAYERS - 1; layer >= 0; layer = layer - 1) begin
      if (layer < layers && !unlimited[layer] && !low_mask[layer] &&
          size_q[layer] > budget_q[layer]) begin
        fail_found = 1'b1;
        fail_layer = layer[2:0];
      end
    end
    overshoot  = size_q[fail_layer] - budget_q[fail_layer];

    // The fallback raises a layer's threshold by a step that doubles each time, a quarter of the
    // threshold at first, so the tile shrinks gently and still reaches an empty layer within
    // about ten steps.
    fall_found = 1'b0;
    fall_layer = 3'd0;
    fall_key   = KEY_MAX;
    fall_upper = KEY_MAX;
    for (layer = 0; layer < IJ2_MAX_LAYERS; layer = layer + 1) begin
      fall_upper = (layer == 0) ? KEY_MAX : key_q[layer-1];
      if (layer <= fail_last && !all_layers[layer] && key_q[layer] != fall_upper) begin
        fall_found = 1'b1;
        fall_layer = layer[2:0];
        fall_key = (fall_upper - key_q[layer] <= fall_step) ? fall_upper :
            key_q[layer] + fall_step;
      end
    end
  end

  // lowest candidate key whose estimate meets the effective target
  always @(*) begin
    pick_found = 1'b0;
    pick_index = {CAND_LOG2{1'b0}};
    for (cand = IJ2_PCRD_CANDS - 1; cand >= 0; cand = cand - 1) begin
      if (fits[cand]) begin
        pick_found = 1'b1;
        pick_index = cand[CAND_LOG2-1:0];
      end
    end
  end

endmodule
