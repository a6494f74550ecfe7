// Layer fill stages of the allocation

`include "ij2_widths.vh"

module ij2_pcrd_fill #(
    parameter REC_W = 59,
    parameter TAG_W = 8
) (
    input wire clk,
    input wire rst_n,

    // keys, window bounds and rooms of every layer, the rooms loaded at the start of the pass,
    // and the top-up of the last budgeted layer from the room that the previous pass left it
    input wire start,
    input wire topup,
    input wire [2:0] last_budget,
    input wire [`IJ2_MAX_LAYERS*`IJ2_PCRD_BIN_W-1:0] keys,
    input wire [`IJ2_MAX_LAYERS*`IJ2_PCRD_BIN_W-1:0] bounds,
    input wire [`IJ2_MAX_LAYERS*`IJ2_PCRD_TGT_W-1:0] rooms,
    output wire [`IJ2_MAX_LAYERS*`IJ2_PCRD_TGT_W-1:0] spent,

    // segments in block order, with their prefix bins
    input wire in_valid,
    input wire in_first,
    input wire in_last,
    input wire [`IJ2_PCRD_BIN_W-1:0] in_bin,
    input wire [19:0] in_dlen,
    input wire [REC_W-1:0] in_rec,
    input wire [TAG_W-1:0] in_tag,

    // every layer's record of a finished block
    output reg out_valid,
    output reg [`IJ2_MAX_LAYERS*REC_W-1:0] out_records,
    output reg [TAG_W-1:0] out_tag,
    output wire busy
);

  `include "ij2_defs.vh"

  localparam LAYERS = IJ2_MAX_LAYERS;
  localparam BIN_W = IJ2_PCRD_BIN_W;
  localparam TGT_W = IJ2_PCRD_TGT_W;
  localparam COST_W = 21;

  // stage registers, stage l holding the segment after layer l
  reg [LAYERS-1:0] st_valid_q;
  reg [LAYERS-1:0] st_first_q;
  reg [LAYERS-1:0] st_last_q;
  reg [BIN_W-1:0] st_bin_q[0:LAYERS-1];
  reg [COST_W-1:0] st_cost_q[0:LAYERS-1];
  reg [LAYERS-1:0] st_taken_q[0:LAYERS-1];
  reg [REC_W-1:0] st_rec_q[0:LAYERS-1];
  reg [TAG_W-1:0] st_tag_q[0:LAYERS-1];
  reg [TGT_W-2:0] room_q[0:LAYERS-1];
  reg [TGT_W-2:0] spent_q[0:LAYERS-1];
  reg [LAYERS-1:0] open_q;
  reg [REC_W-1:0] pick_q[0:LAYERS-1];
  reg [LAYERS*REC_W-1:0] final_rec;
  reg [TGT_W-2:0] spent_sum_q[0:LAYERS-1];

  // top-up stage of the last budgeted layer
  wire [BIN_W-1:0] top_key;
  wire [BIN_W-1:0] top_bound;
  wire [TGT_W-2:0] top_cost;
  wire top_base;
  wire top_open_now;
  wire top_fill;
  wire top_take;
  reg [TGT_W-2:0] top_room_q;
  reg [TGT_W-2:0] top_spent_q;
  reg top_open_q;
  reg tp_valid_q;
  reg tp_first_q;
  reg tp_last_q;
  reg [LAYERS-1:0] tp_taken_q;
  reg [REC_W-1:0] tp_rec_q;
  reg [TAG_W-1:0] tp_tag_q;
  wire [LAYERS-1:0] final_taken;
  integer layer;
  genvar stage;

  // stage inputs: the fill input for layer 0, the stage below for the others
  wire [LAYERS-1:0] sin_valid;
  wire [LAYERS-1:0] sin_first;
  wire [LAYERS-1:0] sin_last;
  wire [BIN_W-1:0] sin_bin[0:LAYERS-1];
  wire [COST_W-1:0] sin_cost[0:LAYERS-1];
  wire [LAYERS-1:0] sin_taken[0:LAYERS-1];
  wire [REC_W-1:0] sin_rec[0:LAYERS-1];
  wire [TAG_W-1:0] sin_tag[0:LAYERS-1];

  // The first segment of a block also pays the three header bytes of its first inclusion.
  assign sin_valid[0] = in_valid;
  assign sin_first[0] = in_first;
  assign sin_last[0] = in_last;
  assign sin_bin[0] = in_bin;
  assign sin_cost[0] = {1'b0, in_dlen} + (in_first ? 21'd3 : 21'd0);
  assign sin_taken[0] = {LAYERS{1'b0}};
  assign sin_rec[0] = in_rec;
  assign sin_tag[0] = in_tag;

  generate
    for (stage = 1; stage < LAYERS; stage = stage + 1) begin : g_link
      assign sin_valid[stage] = st_valid_q[stage-1];
      assign sin_first[stage] = st_first_q[stage-1];
      assign sin_last[stage] = st_last_q[stage-1];
      assign sin_bin[stage] = st_bin_q[stage-1];
      assign sin_cost[stage] = st_cost_q[stage-1];
      assign sin_taken[stage] = st_taken_q[stage-1];
      assign sin_rec[stage] = st_rec_q[stage-1];
      assign sin_tag[stage] = st_tag_q[stage-1];
    end

    for (stage = 0; stage < LAYERS; stage = stage + 1) begin : g_stage
      wire [BIN_W-1:0] key;
      wire [BIN_W-1:0] bound;
      wire [TGT_W-2:0] cost_wide;
      wire forced;
      wire free;
      wire window;
      wire open_now;
      wire fits;
      wire fill;
      wire take;

      assign key = keys[stage*BIN_W+:BIN_W];
      assign bound = bounds[stage*BIN_W+:BIN_W];
      assign cost_wide = {{(TGT_W - 1 - COST_W) {1'b0}}, sin_cost[stage]};

      // Segments of the layer below are forced in, segments at or above the key are free, and
      // a segment inside the window is taken while it fits the room. Forced and filled segments
      // count as spent, and only filled ones come off the room.
      if (stage == 0) begin : g_floor0
        assign forced = 1'b0;
      end else begin : g_floor
        assign forced = sin_taken[stage][stage-1];
      end
      assign free = !sin_bin[stage][BIN_W-1] && (sin_bin[stage] >= key);
      assign window = !sin_bin[stage][BIN_W-1] && (sin_bin[stage] >= bound);
      assign open_now = sin_first[stage] | open_q[stage];
      assign fits = (cost_wide <= room_q[stage]);
      assign fill = !forced && !free && open_now && window && fits;
      assign take = forced | free | fill;

      // step the layer's room and its open flag
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          open_q[stage] <= 1'b0;
        end else if (sin_valid[stage]) begin
          open_q[stage] <= open_now & take;
        end
      end

      always @(posedge clk) begin
        if (start) begin
          room_q[stage] <= rooms[stage*TGT_W+:TGT_W-1];
        end else if (sin_valid[stage] && fill) begin
          room_q[stage] <= room_q[stage] - cost_wide;
        end
      end

      always @(posedge clk) begin
        if (start) begin
          spent_q[stage] <= {(TGT_W - 1) {1'b0}};
        end else if (sin_valid[stage] && take && !free) begin
          spent_q[stage] <= spent_q[stage] + cost_wide;
        end
      end

      // add the top-up to the spent bytes of the last budgeted layer
      always @(posedge clk) begin
        spent_sum_q[stage] <= spent_q[stage] +
            ((stage == last_budget) ? top_spent_q : {(TGT_W - 1) {1'b0}});
      end

      assign spent[stage*TGT_W+:TGT_W] = {1'b0, spent_sum_q[stage]};

      // pass the segment on with its taken flag
      always @(posedge clk) begin
        st_first_q[stage] <= sin_first[stage];
        st_last_q[stage] <= sin_last[stage];
        st_bin_q[stage] <= sin_bin[stage];
        st_cost_q[stage] <= sin_cost[stage];
        st_taken_q[stage] <= sin_taken[stage] | ({{(LAYERS - 1) {1'b0}}, take} << stage);
        st_rec_q[stage] <= sin_rec[stage];
        st_tag_q[stage] <= sin_tag[stage];
      end
    end
  endgenerate

  // The last budgeted layer goes on, after its fill, with segments up to two octaves below its
  // key while they fit the room it left in the previous pass.
  assign top_key = keys[last_budget*BIN_W+:BIN_W];
  assign top_bound = (top_key > 11'd8) ? top_key - 11'd8 : {BIN_W{1'b0}};
  assign top_cost = {{(TGT_W - 1 - COST_W) {1'b0}}, st_cost_q[LAYERS-1]};
  assign top_base = st_taken_q[LAYERS-1][last_budget];
  assign top_open_now = st_first_q[LAYERS-1] | top_open_q;
  assign top_fill = !top_base && top_open_now && !st_bin_q[LAYERS-1][BIN_W-1] &&
      (st_bin_q[LAYERS-1] >= top_bound) && (top_cost <= top_room_q);
  assign top_take = top_base | top_fill;

  always @(posedge clk) begin
    if (start) begin
      top_room_q  <= topup ? room_q[last_budget] : {(TGT_W - 1) {1'b0}};
      top_spent_q <= {(TGT_W - 1) {1'b0}};
    end else if (st_valid_q[LAYERS-1] && top_fill) begin
      top_room_q  <= top_room_q - top_cost;
      top_spent_q <= top_spent_q + top_cost;
    end
  end

  always @(posedge clk) begin
    tp_first_q <= st_first_q[LAYERS-1];
    tp_last_q <= st_last_q[LAYERS-1];
    tp_taken_q <= st_taken_q[LAYERS-1];
    tp_taken_q[last_budget] <= top_take;
    tp_rec_q <= st_rec_q[LAYERS-1];
    tp_tag_q <= st_tag_q[LAYERS-1];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_valid_q <= {LAYERS{1'b0}};
      top_open_q <= 1'b0;
      tp_valid_q <= 1'b0;
      out_valid  <= 1'b0;
    end else begin
      st_valid_q <= sin_valid;
      tp_valid_q <= st_valid_q[LAYERS-1];
      out_valid  <= tp_valid_q && tp_last_q;
      if (st_valid_q[LAYERS-1]) begin
        top_open_q <= top_open_now && top_take;
      end
    end
  end

  // Gather each layer's last taken segment once the segment has left every stage.
  assign final_taken = tp_taken_q;

  always @(*) begin
    for (layer = 0; layer < LAYERS; layer = layer + 1) begin
      if (final_taken[layer]) begin
        final_rec[layer*REC_W+:REC_W] = tp_rec_q;
      end else if (tp_first_q) begin
        final_rec[layer*REC_W+:REC_W] = {REC_W{1'b0}};
      end else begin
        final_rec[layer*REC_W+:REC_W] = pick_q[layer];
      end
    end
  end

  always @(posedge clk) begin
    if (tp_valid_q) begin
      for (layer = 0; layer < LAYERS; layer = layer + 1) begin
        pick_q[layer] <= final_rec[layer*REC_W+:REC_W];
      end
    end
    out_records <= final_rec;
    out_tag <= tp_tag_q;
  end

  assign busy = (|st_valid_q) | tp_valid_q | out_valid;

  // Fields and status this module leaves unused, gathered for the linter.
  wire unused_rooms = &{1'b0, rooms};

endmodule
