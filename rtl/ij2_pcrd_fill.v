// Layer fill stages of the allocation

`include "ij2_widths.vh"

module ij2_pcrd_fill #(
    parameter REC_W = 59,
    parameter TAG_W = 8
) (
    input wire clk,
    input wire rst_n,

    // keys, window bounds and rooms of every layer, loaded at the start of a pass; the second
    // pass starts its second chain from the rooms that the first chain left in the first pass
    input wire start,
    input wire second_pass,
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
  localparam STAGES = 2 * LAYERS;
  localparam BIN_W = IJ2_PCRD_BIN_W;
  localparam TGT_W = IJ2_PCRD_TGT_W;
  localparam COST_W = 21;

  // stage registers: stages 0 to 7 take the next bin of each layer, stages 8 to 15 the rest of
  // each layer's window
  reg [STAGES-1:0] st_valid_q;
  reg [STAGES-1:0] st_first_q;
  reg [STAGES-1:0] st_last_q;
  reg [BIN_W-1:0] st_bin_q[0:STAGES-1];
  reg [COST_W-1:0] st_cost_q[0:STAGES-1];
  reg [LAYERS-1:0] st_near_q[0:STAGES-1];
  reg [LAYERS-1:0] st_taken_q[0:STAGES-1];
  reg [REC_W-1:0] st_rec_q[0:STAGES-1];
  reg [TAG_W-1:0] st_tag_q[0:STAGES-1];
  reg [TGT_W-2:0] room_q[0:STAGES-1];
  reg [TGT_W-2:0] spent_q[0:STAGES-1];
  reg [TGT_W-2:0] spent_sum_q[0:LAYERS-1];
  reg [STAGES-1:0] open_q;
  reg [REC_W-1:0] pick_q[0:LAYERS-1];
  reg [LAYERS*REC_W-1:0] final_rec;
  integer layer;
  genvar stage;

  // stage inputs: the fill input for stage 0, the stage before for the others
  wire [STAGES-1:0] sin_valid;
  wire [STAGES-1:0] sin_first;
  wire [STAGES-1:0] sin_last;
  wire [BIN_W-1:0] sin_bin[0:STAGES-1];
  wire [COST_W-1:0] sin_cost[0:STAGES-1];
  wire [LAYERS-1:0] sin_near[0:STAGES-1];
  wire [LAYERS-1:0] sin_taken[0:STAGES-1];
  wire [REC_W-1:0] sin_rec[0:STAGES-1];
  wire [TAG_W-1:0] sin_tag[0:STAGES-1];

  // The first segment of a block also pays the three header bytes of its first inclusion.
  assign sin_valid[0] = in_valid;
  assign sin_first[0] = in_first;
  assign sin_last[0] = in_last;
  assign sin_bin[0] = in_bin;
  assign sin_cost[0] = {1'b0, in_dlen} + (in_first ? 21'd3 : 21'd0);
  assign sin_near[0] = {LAYERS{1'b0}};
  assign sin_taken[0] = {LAYERS{1'b0}};
  assign sin_rec[0] = in_rec;
  assign sin_tag[0] = in_tag;

  generate
    for (stage = 1; stage < STAGES; stage = stage + 1) begin : g_link
      assign sin_valid[stage] = st_valid_q[stage-1];
      assign sin_first[stage] = st_first_q[stage-1];
      assign sin_last[stage] = st_last_q[stage-1];
      assign sin_bin[stage] = st_bin_q[stage-1];
      assign sin_cost[stage] = st_cost_q[stage-1];
      assign sin_near[stage] = st_near_q[stage-1];
      assign sin_taken[stage] = st_taken_q[stage-1];
      assign sin_rec[stage] = st_rec_q[stage-1];
      assign sin_tag[stage] = st_tag_q[stage-1];
    end

    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam LAYER = stage % LAYERS;
      localparam SECOND = (stage >= LAYERS);
      wire [BIN_W-1:0] bound;
      wire [TGT_W-2:0] cost_wide;
      wire held;
      wire forced;
      wire free;
      wire window;
      wire open_now;
      wire fits;
      wire fill;
      wire take;

      assign cost_wide = {{(TGT_W - 1 - COST_W) {1'b0}}, sin_cost[stage]};

      // The first chain keeps to the bin below the key. The second chain starts from what the
      // first took and fills the rest of the window.
      if (SECOND) begin : g_wide
        assign bound = bounds[LAYER*BIN_W+:BIN_W];
        assign held = sin_near[stage][LAYER];
        assign free = 1'b0;
      end else begin : g_near
        wire [BIN_W-1:0] key;

        assign key = keys[LAYER*BIN_W+:BIN_W];
        assign bound = (key > bounds[LAYER*BIN_W+:BIN_W]) ? key - 11'd1 :
            bounds[LAYER*BIN_W+:BIN_W];
        assign held = 1'b0;
        assign free = !sin_bin[stage][BIN_W-1] && (sin_bin[stage] >= key);
      end

      // Segments of the layer below are forced in. Forced and filled segments count as spent,
      // and only filled ones come off the room.
      if (LAYER == 0) begin : g_floor0
        assign forced = 1'b0;
      end else if (SECOND) begin : g_floor2
        assign forced = sin_taken[stage][LAYER-1];
      end else begin : g_floor1
        assign forced = sin_near[stage][LAYER-1];
      end
      assign window = !sin_bin[stage][BIN_W-1] && (sin_bin[stage] >= bound);
      assign open_now = sin_first[stage] | open_q[stage];
      assign fits = (cost_wide <= room_q[stage]);
      assign fill = !held && !forced && !free && open_now && window && fits;
      assign take = held | forced | free | fill;

      // step the room, the spent bytes and the open flag
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          open_q[stage] <= 1'b0;
        end else if (sin_valid[stage]) begin
          open_q[stage] <= open_now & take;
        end
      end

      if (SECOND) begin : g_room2
        always @(posedge clk) begin
          if (start) begin
            room_q[stage] <= second_pass ? room_q[LAYER] : {(TGT_W - 1) {1'b0}};
          end else if (sin_valid[stage] && fill) begin
            room_q[stage] <= room_q[stage] - cost_wide;
          end
        end
      end else begin : g_room1
        always @(posedge clk) begin
          if (start) begin
            room_q[stage] <= rooms[LAYER*TGT_W+:TGT_W-1];
          end else if (sin_valid[stage] && fill) begin
            room_q[stage] <= room_q[stage] - cost_wide;
          end
        end
      end

      always @(posedge clk) begin
        if (start) begin
          spent_q[stage] <= {(TGT_W - 1) {1'b0}};
        end else if (sin_valid[stage] && take && !free && !held) begin
          spent_q[stage] <= spent_q[stage] + cost_wide;
        end
      end

      // pass the segment on with its taken flag
      always @(posedge clk) begin
        st_first_q[stage] <= sin_first[stage];
        st_last_q[stage] <= sin_last[stage];
        st_bin_q[stage] <= sin_bin[stage];
        st_cost_q[stage] <= sin_cost[stage];
        st_near_q[stage] <= sin_near[stage];
        st_taken_q[stage] <= sin_taken[stage];
        if (SECOND) begin
          st_taken_q[stage][LAYER] <= take;
        end else begin
          st_near_q[stage][LAYER] <= take;
        end
        st_rec_q[stage] <= sin_rec[stage];
        st_tag_q[stage] <= sin_tag[stage];
      end
    end

    // add the spent bytes of both chains
    for (stage = 0; stage < LAYERS; stage = stage + 1) begin : g_spent
      always @(posedge clk) begin
        spent_sum_q[stage] <= spent_q[stage] + spent_q[stage+LAYERS];
      end

      assign spent[stage*TGT_W+:TGT_W] = {1'b0, spent_sum_q[stage]};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_valid_q <= {STAGES{1'b0}};
      out_valid  <= 1'b0;
    end else begin
      st_valid_q <= sin_valid;
      out_valid  <= st_valid_q[STAGES-1] && st_last_q[STAGES-1];
    end
  end

  // Gather each layer's last taken segment once the segment has left every stage.
  always @(*) begin
    for (layer = 0; layer < LAYERS; layer = layer + 1) begin
      if (st_taken_q[STAGES-1][layer]) begin
        final_rec[layer*REC_W+:REC_W] = st_rec_q[STAGES-1];
      end else if (st_first_q[STAGES-1]) begin
        final_rec[layer*REC_W+:REC_W] = {REC_W{1'b0}};
      end else begin
        final_rec[layer*REC_W+:REC_W] = pick_q[layer];
      end
    end
  end

  always @(posedge clk) begin
    if (st_valid_q[STAGES-1]) begin
      for (layer = 0; layer < LAYERS; layer = layer + 1) begin
        pick_q[layer] <= final_rec[layer*REC_W+:REC_W];
      end
    end
    out_records <= final_rec;
    out_tag <= st_tag_q[STAGES-1];
  end

  assign busy = (|st_valid_q) | out_valid;

  // Fields and status this module leaves unused, gathered for the linter.
  wire unused_rooms = &{1'b0, rooms};

endmodule
