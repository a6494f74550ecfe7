// Refill gains of short layers

`include "ij2_widths.vh"

module ij2_pcrd_alloc_gain (
    input wire clk,

    // sequencer steps
    input wire start,
    input wire step,
    output wire done,

    // measured tile
    input wire [2:0] last_lossy,
    input wire [`IJ2_MAX_LAYERS*`IJ2_PCRD_ADJ_W-1:0] reach,
    input wire [`IJ2_MAX_LAYERS*32-1:0] sizes,

    // target raise of one layer
    output wire add_valid,
    output wire [2:0] add_layer,
    output wire signed [`IJ2_PCRD_ADJ_W-1:0] add_amount,
    output reg refill_any,
    output reg [2:0] refill_low
);

  `include "ij2_defs.vh"

  localparam ADJ_W = IJ2_PCRD_ADJ_W;
  localparam [22:0] STEP_CAP = {23{1'b1}};

  reg [3:0] gain_scan_q;
  reg [1:0] gain_phase_q;
  reg signed [ADJ_W-1:0] slack_q;
  reg signed [ADJ_W-1:0] gain_reach_q;
  reg [27:0] gain_size_q;
  reg signed [ADJ_W-1:0] gain_q;
  reg short_q;
  wire signed [ADJ_W-1:0] layer_reach;
  wire [31:0] layer_size;

  assign done = (gain_scan_q == 4'd0);
  assign add_layer = gain_scan_q[2:0] - 3'd1;
  assign layer_reach = reach[add_layer*ADJ_W+:ADJ_W];
  assign layer_size = sizes[add_layer*32+:32];
  assign add_valid = step && (gain_phase_q == 2'd3) && short_q && (gain_q > $signed({ADJ_W{1'b0}}));
  assign add_amount = (gain_q > $signed({{(ADJ_W - 23) {1'b0}}, STEP_CAP})) ?
      $signed({{(ADJ_W - 23) {1'b0}}, STEP_CAP}) : gain_q;

  // From the top budgeted layer down, find each layer that measured short, over four cycles a
  // layer.
  always @(posedge clk) begin
    if (start) begin
      refill_any <= 1'b0;
      gain_scan_q <= {1'b0, last_lossy} + 4'd1;
      gain_phase_q <= 2'd0;
    end
    if (step) begin
      gain_phase_q <= gain_phase_q + 2'd1;
      case (gain_phase_q)
        // Pick the layer's values a phase before the subtraction, to keep the layer mux and the
        // subtractor on separate cycles.
        2'd0: begin
          gain_reach_q <= layer_reach;
          gain_size_q <= layer_size[27:0];
        end
        2'd1: begin
          slack_q <= gain_reach_q - $signed({{(ADJ_W - 28) {1'b0}}, gain_size_q});
        end
        2'd2: begin
          short_q <= !gain_reach_q[ADJ_W-1] && (slack_q > (gain_reach_q >>> 6));
          gain_q <= slack_q - (gain_reach_q >>> 7);
        end
        default: begin
          gain_scan_q <= gain_scan_q - 4'd1;
          if (add_valid) begin
            refill_any <= 1'b1;
            refill_low <= add_layer;
          end
        end
      endcase
    end
  end

  // Fields and status this module leaves unused, gathered for the linter.
  wire unused_sizes = &{1'b0, layer_size[31:28]};

endmodule
