// Tile budgets and reachable sizes

`include "ij2_widths.vh"

module ij2_pcrd_alloc_tile (
    input wire clk,
    input wire [`IJ2_CFG_W-1:0] cfg_tile,
    input wire [`IJ2_GLB_W-1:0] cfg_glb,
    input wire [`IJ2_TMSG_W-1:0] tile_msg,

    // sequencer steps
    input wire idle,
    input wire dim0,
    input wire dim1,
    input wire budget_step,
    input wire target_step,
    output wire budget_first,
    output wire budget_done,
    output wire init_valid,
    output wire [2:0] init_layer,
    output wire target_done,

    // tile
    output reg [`IJ2_TILE_DIM_W-1:0] tile_w,
    output reg [`IJ2_TILE_DIM_W-1:0] tile_h,
    output reg [`IJ2_ADDR_W-1:0] hull_base,
    output reg [`IJ2_ADDR_W-1:0] rec_base,
    output reg [3:0] layers,
    output reg [7:0] pk_bytes,
    output reg [`IJ2_MAX_LAYERS-1:0] all_layers,
    output reg [`IJ2_MAX_LAYERS-1:0] unlimited,
    output reg [2:0] last_lossy,

    // per layer: budget in bytes, reachable size, budget below the empty tile-part
    output wire [`IJ2_MAX_LAYERS*32-1:0] budgets,
    output wire [`IJ2_MAX_LAYERS*`IJ2_PCRD_ADJ_W-1:0] reach,
    output reg [`IJ2_MAX_LAYERS-1:0] below_empty
);

  `include "ij2_defs.vh"

  localparam ADJ_W = IJ2_PCRD_ADJ_W;

  reg [16:0] rem_w_q;
  reg [16:0] rem_h_q;
  reg [23:0] area_q;
  reg [IJ2_ADDR_W-1:0] slot_addr_q;
  reg [IJ2_ADDR_W-1:0] hull_off_q;
  reg [IJ2_ADDR_W-1:0] rec_off_q;
  reg [3:0] packets_q;
  reg [3:0] marker_bytes_q;
  reg [IJ2_MAX_LAYERS*IJ2_CFG_RATE_W-1:0] rates_q;
  reg [IJ2_CFG_RATE_W-1:0] rate_q;
  reg [31:0] budget_q[0:IJ2_MAX_LAYERS-1];
  reg signed [ADJ_W-1:0] reach_tab_q[0:IJ2_MAX_LAYERS-1];
  reg [3:0] scan_q;
  reg [3:0] reach_scan_q;
  reg reach_phase_q;
  reg signed [ADJ_W-1:0] reach_q;
  reg signed [ADJ_W-1:0] reach_less_q;
  reg signed [ADJ_W-1:0] reach_budget_q;
  wire [2:0] reach_layer;
  integer layer;
  genvar lane;

  assign budget_first = (scan_q == 4'd0);
  assign budget_done = (scan_q == 4'd9);
  assign init_valid = budget_step && !budget_first && !budget_done;
  assign init_layer = scan_q[2:0] - 3'd1;
  assign target_done = (reach_scan_q == 4'd1) && reach_phase_q;
  assign reach_layer = reach_scan_q[2:0] - 3'd1;

  generate
    for (lane = 0; lane < IJ2_MAX_LAYERS; lane = lane + 1) begin : g_layer
      assign budgets[lane*32+:32] = budget_q[lane];
      assign reach[lane*ADJ_W+:ADJ_W] = reach_tab_q[lane];
    end
  endgenerate

  always @(posedge clk) begin
    if (idle) begin
      scan_q <= 4'd0;
    end

    // tile position, slot and settings
    if (dim0) begin
      rem_w_q <= {2'b0, cfg_tile[IJ2_CFG_WIDTH_LSB+:15]} -
          ({11'd0, tile_msg[IJ2_TMSG_TILE_LSB+IJ2_TILE_TX_LSB+:6]} <<
          (5'd8 + {3'd0, cfg_tile[IJ2_CFG_TILE_LSB+:2]}));
      rem_h_q <= {2'b0, cfg_tile[IJ2_CFG_HEIGHT_LSB+:15]} -
          ({11'd0, tile_msg[IJ2_TMSG_TILE_LSB+IJ2_TILE_TY_LSB+:6]} <<
          (5'd8 + {3'd0, cfg_tile[IJ2_CFG_TILE_LSB+:2]}));
      slot_addr_q <= cfg_glb[IJ2_GLB_SLOT_BASE_LSB+:32] +
          ({24'd0, tile_msg[IJ2_TMSG_SLOT_LSB+:8]} << cfg_glb[IJ2_GLB_SLOT_LOG2_LSB+:5]);
      layers <= cfg_tile[IJ2_CFG_LAYERS_LSB+:4];
      hull_off_q <= cfg_glb[IJ2_GLB_HULL_OFF_LSB+:32];
      rec_off_q <= cfg_glb[IJ2_GLB_REC_OFF_LSB+:32];
      packets_q <= {1'b0, cfg_tile[IJ2_CFG_LEVELS_LSB+:3]} + 4'd1;
      marker_bytes_q <= 4'd1 + (cfg_tile[IJ2_CFG_SOP_LSB] ? 4'd6 : 4'd0) +
          (cfg_tile[IJ2_CFG_EPH_LSB] ? 4'd2 : 4'd0);
      all_layers <= rate_zero_prefix(cfg_tile[IJ2_CFG_RATE_LSB+:IJ2_MAX_LAYERS*IJ2_CFG_RATE_W]);

      // Keep the layer rates of the tile's bank, so the budget products start from flops and
      // not from the configuration port.
      rates_q <= cfg_tile[IJ2_CFG_RATE_LSB+:IJ2_MAX_LAYERS*IJ2_CFG_RATE_W];
    end

    // clip the tile at the image edge
    if (dim1) begin
      tile_w <= (rem_w_q > ({5'd0, 12'd256} << cfg_tile[IJ2_CFG_TILE_LSB+:2])) ?
          (12'd256 << cfg_tile[IJ2_CFG_TILE_LSB+:2]) : rem_w_q[11:0];
      tile_h <= (rem_h_q > ({5'd0, 12'd256} << cfg_tile[IJ2_CFG_TILE_LSB+:2])) ?
          (12'd256 << cfg_tile[IJ2_CFG_TILE_LSB+:2]) : rem_h_q[11:0];
      hull_base <= slot_addr_q + hull_off_q;
      rec_base <= slot_addr_q + rec_off_q;
      pk_bytes <= packets_q * marker_bytes_q;
    end

    // The area, then one layer budget a cycle. The next layer's rate is selected a step ahead, so
    // that the budget product starts from a flop.
    if (budget_step) begin
      scan_q <= scan_q + 4'd1;
      reach_scan_q <= {1'b0, last_lossy} + 4'd1;
      reach_phase_q <= 1'b0;
      rate_q <= rate_of(rates_q, scan_q[2:0]);
      if (budget_first) begin
        area_q <= tile_w * tile_h;
      end else if (!budget_done) begin
        budget_q[init_layer] <= budget_of(area_q, rate_q);
        unlimited[init_layer] <= (rate_q == 16'd0);
        below_empty[init_layer] <= (budget_of(area_q, rate_q) < empty_part(pk_bytes, init_layer));
      end
    end

    // From the top budgeted layer down, keep room for the empty packets of the layers above.
    if (target_step) begin
      reach_phase_q <= !reach_phase_q;
      if (!reach_phase_q) begin
        reach_less_q <= reach_q - $signed({{(ADJ_W - 8) {1'b0}}, pk_bytes});
        reach_budget_q <= $signed({{(ADJ_W - 28) {1'b0}}, budget_q[reach_layer][27:0]});
      end else begin
        reach_scan_q <= reach_scan_q - 4'd1;
        if (reach_layer == last_lossy || reach_budget_q < reach_less_q) begin
          reach_q <= reach_budget_q;
          reach_tab_q[reach_layer] <= reach_budget_q;
        end else begin
          reach_q <= reach_less_q;
          reach_tab_q[reach_layer] <= reach_less_q;
        end
      end
    end
  end

  // highest layer with a budget
  always @(*) begin
    last_lossy = 3'd0;
    for (layer = 0; layer < IJ2_MAX_LAYERS; layer = layer + 1) begin
      if (layer < layers && !all_layers[layer]) begin
        last_lossy = layer[2:0];
      end
    end
  end

  // The budget keeps the product above its 11 fraction bits.
  /* verilator lint_off UNUSEDSIGNAL */

  // budget of a layer in bytes: area times rate over 2048
  function [31:0] budget_of;
    input [23:0] area;
    input [15:0] rate;
    reg [39:0] product;
    begin
      product   = area * rate;
      budget_of = {3'd0, product[39:11]};
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // tile-part length up to a layer when every packet is empty
  function [31:0] empty_part;
    input [7:0] packet_bytes;
    input [2:0] index;
    begin
      empty_part = 32'd14 + {24'd0, packet_bytes} * {28'd0, {1'b0, index} + 4'd1};
    end
  endfunction

  function [15:0] rate_of;
    input [IJ2_MAX_LAYERS*IJ2_CFG_RATE_W-1:0] rates;
    input [2:0] index;
    begin
      rate_of = rates[IJ2_CFG_RATE_W*index+:IJ2_CFG_RATE_W];
    end
  endfunction

  // layers that take every remaining pass
  function [IJ2_MAX_LAYERS-1:0] rate_zero_prefix;
    input [IJ2_MAX_LAYERS*IJ2_CFG_RATE_W-1:0] rates;
    integer index;
    reg seen;
    begin
      seen = 1'b0;
      for (index = 0; index < IJ2_MAX_LAYERS; index = index + 1) begin
        seen = seen | (rates[index*IJ2_CFG_RATE_W+:IJ2_CFG_RATE_W] == {IJ2_CFG_RATE_W{1'b0}});
        rate_zero_prefix[index] = seen;
      end
    end
  endfunction

  // Fields and status this module leaves unused, gathered for the linter.
  wire unused_inputs = &{1'b0, cfg_glb, tile_msg};

endmodule
