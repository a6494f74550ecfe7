// Tile size and fixed-rate padding

module ij2_cs_pad #(
    parameter DIM_W  = 15,
    parameter TILE_W = 24,
    parameter RATE_W = 16,
    parameter OFF_W  = 32
) (
    input wire clk,

    // sequencer steps
    input wire setup0,
    input wire setup1,
    input wire setup2,
    input wire setup3,
    input wire setup4,
    input wire com_push,
    input wire zero_push,

    // tile and band
    input wire [TILE_W-1:0] tile,
    input wire [DIM_W-1:0] image_w,
    input wire [DIM_W-1:0] image_h,
    input wire [1:0] tile_code,
    input wire pad_on,
    input wire [RATE_W-1:0] last_rate,
    input wire [OFF_W-1:0] tp_size,

    // tile position and COM segments
    output reg first_tile,
    output reg last_tile,
    output wire com_more,
    output wire [OFF_W-1:0] seg_left,
    output wire seg_some,
    output wire seg_eight,
    output wire seg_last,
    output wire [15:0] com_lcom
);

  `include "ij2_defs.vh"

  localparam [OFF_W-1:0] COM_MAX = 65537;

  reg [DIM_W+1:0] rem_w_q;
  reg [DIM_W+1:0] rem_h_q;
  reg [11:0] tile_w_q;
  reg [11:0] tile_h_q;
  reg [11:0] tiles_x_q;
  reg [11:0] tiles_y_q;
  reg [23:0] area_q;
  reg [RATE_W-1:0] last_rate_q;
  reg [28:0] pad_budget_q;
  reg [OFF_W-1:0] com_left_q;
  reg [OFF_W-1:0] seg_left_q;
  reg seg_some_q;
  reg seg_eight_q;
  reg seg_last_q;
  wire [15:0] tile_size;
  wire [15:0] tiles_x;
  wire [15:0] tiles_y;
  wire [39:0] pad_product;
  wire [OFF_W-1:0] seg_full;
  wire [OFF_W-1:0] seg_size;

  // tile grid of the band
  assign tile_size = 16'd256 << tile_code;
  assign tiles_x = ({1'b0, image_w} + tile_size - 16'd1) >> (4'd8 + {2'd0, tile_code});
  assign tiles_y = ({1'b0, image_h} + tile_size - 16'd1) >> (4'd8 + {2'd0, tile_code});

  // Fixed-rate padding fills a sized tile-part up to the last layer's budget with COM segments of
  // at most 65,537 bytes. No segment is left shorter than its 6-byte header.
  assign pad_product = {16'd0, area_q} * {24'd0, last_rate_q};
  assign seg_full = (com_left_q > COM_MAX) ? COM_MAX : com_left_q;
  assign seg_size = (com_left_q - seg_full != 0 && com_left_q - seg_full < 6) ?
      com_left_q - 6 : seg_full;
  assign com_lcom = seg_size[15:0] - 16'd2;
  assign com_more = (com_left_q != 0);
  assign seg_left = seg_left_q;
  assign seg_some = seg_some_q;
  assign seg_eight = seg_eight_q;
  assign seg_last = seg_last_q;

  // size the tile, then its padding, one step a cycle
  always @(posedge clk) begin
    if (setup0) begin
      rem_w_q <= {2'b0, image_w} - ({11'd0, tile[IJ2_TILE_TX_LSB+:6]} << (5'd8 + {3'd0, tile_code}));
      rem_h_q <= {2'b0, image_h} - ({11'd0, tile[IJ2_TILE_TY_LSB+:6]} << (5'd8 + {3'd0, tile_code}));
      tiles_x_q <= tiles_x[11:0];
      tiles_y_q <= tiles_y[11:0];
      first_tile <= (tile[IJ2_TILE_IDX_LSB+:IJ2_TILE_IDX_W] == 12'd0);
      com_left_q <= 0;
    end
    if (setup1) begin
      tile_w_q <= (rem_w_q > {5'd0, tile_size[11:0]}) ? tile_size[11:0] : rem_w_q[11:0];
      tile_h_q <= (rem_h_q > {5'd0, tile_size[11:0]}) ? tile_size[11:0] : rem_h_q[11:0];
      last_tile <= ({2'd0, tile[IJ2_TILE_IDX_LSB+:IJ2_TILE_IDX_W]} + 14'd1 ==
          tiles_x_q[6:0] * tiles_y_q[6:0]);
    end
    if (setup2) begin
      area_q <= tile_w_q * tile_h_q;
    end
    // Register the rate every cycle, so that the product starts from flops and not from the
    // voted tile message and the bank select behind it. The bank holds still during setup.
    last_rate_q <= last_rate;
    if (setup3) begin
      pad_budget_q <= pad_product[39:11];
    end
    if (setup4) begin
      com_left_q <= (pad_on && {3'd0, pad_budget_q} > tp_size + 5) ?
          {3'd0, pad_budget_q} - tp_size : 0;
    end
    // The flags tell whether the new count is above 0, at least 8 and at most 8. They are set
    // with the count from the old values, so that the zero-fill push needs no wide compare.
    if (com_push) begin
      com_left_q  <= com_left_q - seg_size;
      seg_left_q  <= seg_size - 6;
      seg_some_q  <= (seg_size != 6);
      seg_eight_q <= (seg_size >= 14) || (seg_size < 6);
      seg_last_q  <= (seg_size >= 6) && (seg_size <= 14);
    end
    if (zero_push) begin
      seg_left_q  <= (seg_left_q >= 8) ? seg_left_q - 8 : 0;
      seg_some_q  <= (seg_left_q > 8);
      seg_eight_q <= (seg_left_q >= 16);
      seg_last_q  <= (seg_left_q <= 16);
    end
  end

  // Fields this module leaves unused, gathered for the linter.
  wire unused_fields = &{
    1'b0, tiles_x[15:12], tiles_y[15:12], tile_size[15:12], tiles_x_q, tiles_y_q, pad_product
  };

endmodule
