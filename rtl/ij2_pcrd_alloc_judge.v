// Sizing run judgement

`include "ij2_widths.vh"

module ij2_pcrd_alloc_judge (
    input wire clk,

    // sequencer steps
    input wire measure_step,
    input wire decide_step,
    input wire compare_step,

    // measured tile, estimates of the written records, current corrections
    input wire [`IJ2_MAX_LAYERS-1:0] judged,
    input wire [`IJ2_MAX_LAYERS*32-1:0] sizes,
    input wire [`IJ2_MAX_LAYERS*`IJ2_PCRD_ADJ_W-1:0] reach,
    input wire [`IJ2_MAX_LAYERS*`IJ2_PCRD_TGT_W-1:0] estimates,
    input wire [`IJ2_MAX_LAYERS*`IJ2_PCRD_TGT_W-1:0] spent,
    input wire [`IJ2_MAX_LAYERS*`IJ2_PCRD_TGT_W-1:0] adjusts,
    input wire [`IJ2_MAX_LAYERS*`IJ2_PCRD_TGT_W-1:0] limits,

    // layers over their reachable size or short of it, their proposed corrections
    output reg [`IJ2_MAX_LAYERS-1:0] over,
    output reg [`IJ2_MAX_LAYERS-1:0] short,
    output reg any_over,
    output reg any_short,
    output wire [`IJ2_MAX_LAYERS*`IJ2_PCRD_TGT_W-1:0] proposals,
    output wire [`IJ2_MAX_LAYERS*`IJ2_PCRD_TGT_W-1:0] next_limits,

    // lowest layer of the fallback
    output reg [2:0] fall_layer
);

  `include "ij2_defs.vh"

  localparam LAYERS = IJ2_MAX_LAYERS;
  localparam ADJ_W = IJ2_PCRD_ADJ_W;
  localparam TGT_W = IJ2_PCRD_TGT_W;
  localparam WIDE_W = TGT_W + 6;

  reg [LAYERS-1:0] low_q;
  reg [LAYERS-1:0] within_q;
  reg signed [TGT_W-1:0] written_q[0:LAYERS-1];
  reg signed [TGT_W-1:0] less_q[0:LAYERS-1];
  reg signed [TGT_W-1:0] proposal_q[0:LAYERS-1];
  reg signed [TGT_W-1:0] adjust_q[0:LAYERS-1];
  reg signed [TGT_W-1:0] adjust_less_q[0:LAYERS-1];
  reg signed [TGT_W-1:0] limit_q[0:LAYERS-1];
  reg signed [TGT_W-1:0] bounded_q[0:LAYERS-1];
  reg [2:0] lowest_over;
  integer layer;
  genvar lane;

  generate
    for (lane = 0; lane < LAYERS; lane = lane + 1) begin : g_layer
      wire signed [ADJ_W-1:0] reachable;
      wire signed [TGT_W-1:0] size_wide;
      wire signed [TGT_W-1:0] reach_wide;
      wire signed [WIDE_W-1:0] size_scaled;
      wire signed [WIDE_W-1:0] reach_scaled;
      wire signed [TGT_W-1:0] proposal;

      assign reachable = reach[lane*ADJ_W+:ADJ_W];
      assign size_wide = $signed({{(TGT_W - 32) {1'b0}}, sizes[lane*32+:32]});
      assign reach_wide = {{(TGT_W - ADJ_W) {reachable[ADJ_W-1]}}, reachable};
      assign size_scaled = {size_wide, 6'd0};
      assign reach_scaled = $signed({reach_wide, 6'd0}) -
          $signed({{6{reach_wide[TGT_W-1]}}, reach_wide});

      // compare each layer with its reachable size, sum the estimate of its records
      always @(posedge clk) begin
        if (measure_step) begin
          over[lane] <= judged[lane] && (size_wide > reach_wide);
          low_q[lane] <= judged[lane] && (size_scaled < reach_scaled);
          within_q[lane] <= (size_wide <= reach_wide);
          written_q[lane] <= $signed(estimates[lane*TGT_W+:TGT_W]) +
              $signed(spent[lane*TGT_W+:TGT_W]);
          less_q[lane] <= size_wide + (reach_wide >>> 7);
          adjust_less_q[lane] <= adjusts[lane*TGT_W+:TGT_W] - {{(TGT_W - 1) {1'b0}}, 1'b1};
        end
      end

      // The correction takes out the estimate error of the measured records and the margin.
      assign proposal = written_q[lane] - less_q[lane];

      // A layer over at its correction may later go only below it, so it is short only when
      // it can still grow.
      always @(posedge clk) begin
        if (decide_step) begin
          proposal_q[lane] <= proposal;
          adjust_q[lane] <= $signed(adjusts[lane*TGT_W+:TGT_W]);
          limit_q[lane] <= over[lane] ? adjust_less_q[lane] : $signed(limits[lane*TGT_W+:TGT_W]);
        end
        if (compare_step) begin
          short[lane] <= low_q[lane] && (proposal_q[lane] > adjust_q[lane]) &&
              (limit_q[lane] > adjust_q[lane]);
          bounded_q[lane] <= (proposal_q[lane] > limit_q[lane]) ? limit_q[lane] : proposal_q[lane];
        end
      end

      assign proposals[lane*TGT_W+:TGT_W] = bounded_q[lane];
      assign next_limits[lane*TGT_W+:TGT_W] = limit_q[lane];
    end
  endgenerate

  // lowest layer over its reachable size
  always @(*) begin
    lowest_over = 3'd0;
    for (layer = LAYERS - 1; layer >= 0; layer = layer - 1) begin
      if (over[layer]) begin
        lowest_over = layer[2:0];
      end
    end
  end

  // The fallback starts at the highest layer up to the lowest over one whose layer below
  // measured within its reachable size. Layer 0 always qualifies.
  always @(posedge clk) begin
    if (decide_step) begin
      any_over <= |over;
      fall_layer <= 3'd0;
      for (layer = 1; layer < LAYERS; layer = layer + 1) begin
        if (layer <= lowest_over && within_q[layer-1] && judged[layer-1]) begin
          fall_layer <= layer[2:0];
        end
      end
    end
  end

  always @(*) begin
    any_short = |short;
  end

endmodule
