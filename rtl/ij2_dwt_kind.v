// DWT lifting step kind of a position

`include "ij2_widths.vh"

module ij2_dwt_kind (
    input wire [`IJ2_TILE_DIM_W-1:0] pos,
    input wire [`IJ2_TILE_DIM_W-1:0] len,
    output reg [`IJ2_STEP_KIND_W-1:0] kind,
    output reg first
);

  localparam LIFT_NONE = 3'd0;
  localparam LIFT_EMIT_PREV = 3'd1;
  localparam LIFT_LOW = 3'd2;
  localparam LIFT_LOW_MIRROR_X = 3'd3;
  localparam LIFT_LOW_MIRROR_H = 3'd4;
  localparam LIFT_PASS = 3'd5;

  wire [12:0] len_plus_one = {1'b0, len} + 13'd1;

  // Position pos emits the output of index pos-2. The two positions past the
  // end finish the signal with its mirrored neighbors.
  always @(*) begin
    kind  = LIFT_NONE;
    first = 1'b0;
    if (pos < len) begin
      if (pos >= 12'd2) begin
        kind  = pos[0] ? LIFT_EMIT_PREV : LIFT_LOW;
        first = (pos == 12'd2);
      end
    end else if (pos == len) begin
      if (!len[0]) begin
        kind  = LIFT_LOW_MIRROR_X;
        first = (len == 12'd2);
      end else if (len != 12'd1) begin
        kind = LIFT_EMIT_PREV;
      end
    end else if ({1'b0, pos} == len_plus_one) begin
      if (!len[0]) begin
        kind = LIFT_EMIT_PREV;
      end else if (len != 12'd1) begin
        kind = LIFT_LOW_MIRROR_H;
      end else begin
        kind = LIFT_PASS;
      end
    end
  end

endmodule
