// Allocation pass streams

`include "ij2_widths.vh"

module ij2_pcrd_alloc_run (
    input wire clk,
    input wire rst_n,

    // sequencer steps
    input wire counts_setup,
    input wire hist_setup,
    input wire dry_setup,
    input wire fill_setup,
    input wire run_state,
    output wire run_done,
    input wire drain_state,
    output wire drain_done,
    input wire walk_state,
    output wire walk_done,
    output wire hist_ready,

    // fill settings: from the walk, kept for a fitting run, or with layers emptied
    input wire setup_walk,
    input wire setup_keep,
    input wire setup_fit,
    input wire setup_empty,
    input wire [`IJ2_MAX_LAYERS-1:0] empty_mask,

    // targets of the walk, tile
    input wire [`IJ2_MAX_LAYERS*`IJ2_PCRD_TGT_W-1:0] targets,
    input wire [2:0] last_budget,
    input wire [3:0] layers,
    input wire [7:0] pk_bytes,
    input wire [`IJ2_DESC_BLK_W-1:0] nblocks,
    input wire [`IJ2_ADDR_W-1:0] hull_base,
    input wire [`IJ2_ADDR_W-1:0] rec_base,
    input wire [`IJ2_VOID_N*`IJ2_DESC_BLK_W-1:0] void_k,
    input wire [`IJ2_VOID_N-1:0] void_here,
    input wire slot_void,

    // results
    output wire [`IJ2_MAX_LAYERS*`IJ2_PCRD_TGT_W-1:0] estimates,
    output wire [`IJ2_MAX_LAYERS*`IJ2_PCRD_TGT_W-1:0] spent,
    output wire beat_err,
    output wire [23:0] beat_pos,
    output wire writes_idle,
    output wire hdr_err_valid,
    output wire [`IJ2_DESC_BLK_W-1:0] hdr_err_block,
    output wire rec_err_valid,
    output wire [`IJ2_DESC_BLK_W-1:0] rec_err_block,
    output wire sum_unc_valid,
    output wire [`IJ2_DESC_BLK_W-1:0] sum_unc_block,
    output wire hist_unc,
    output wire cor,
    output wire vote_err,

    // hull reads
    output wire mem_ar_valid,
    input wire mem_ar_ready,
    output wire [`IJ2_ADDR_W-1:0] mem_ar_addr,
    output wire [`IJ2_LEN_W-1:0] mem_ar_len,
    input wire mem_r_valid,
    input wire [`IJ2_DATA_W-1:0] mem_r_data,
    input wire mem_r_last,
    input wire mem_r_err,

    // layer record writes
    output wire mem_aw_valid,
    input wire mem_aw_ready,
    output wire [`IJ2_ADDR_W-1:0] mem_aw_addr,
    output wire [`IJ2_LEN_W-1:0] mem_aw_len,
    output wire mem_w_valid,
    input wire mem_w_ready,
    output wire [`IJ2_DATA_W-1:0] mem_w_data,
    output wire mem_w_last,
    input wire mem_b_valid,
    input wire mem_b_err,
    output wire queue_cor
);

  `include "ij2_defs.vh"

  localparam LAYERS = IJ2_MAX_LAYERS;
  localparam BIN_W = IJ2_PCRD_BIN_W;
  localparam TGT_W = IJ2_PCRD_TGT_W;
  localparam [BIN_W-1:0] KEY_NONE = IJ2_PCRD_BINS;
  localparam [1:0] RUN_COUNTS = IJ2_PCRD_RUN_COUNTS;
  localparam [1:0] RUN_HIST = IJ2_PCRD_RUN_SEARCH;
  localparam [1:0] RUN_FILL = IJ2_PCRD_RUN_COMMIT;
  localparam [1:0] RUN_DRY = 2'd3;
  localparam [7:0] DRAIN = IJ2_PCRD_HIST_DRAIN;

  reg [1:0] run_kind_q;
  reg entered_q;
  reg walk_entered_q;
  reg [7:0] drain_q;
  wire run_go;
  wire run_busy;
  wire walk_go;
  wire add_valid;
  wire [BIN_W-1:0] add_bin;
  wire add_first;
  wire [19:0] add_dlen;
  wire [IJ2_MAX_LAYERS*BIN_W-1:0] walk_keys;
  wire [IJ2_MAX_LAYERS*TGT_W-1:0] walk_rooms;
  wire [IJ2_MAX_LAYERS*TGT_W-1:0] walk_estimates;
  reg [BIN_W-1:0] key_q[0:LAYERS-1];
  reg [BIN_W-1:0] bound_q[0:LAYERS-1];
  reg [TGT_W-1:0] room_q[0:LAYERS-1];
  reg [BIN_W-1:0] fit_key_q[0:LAYERS-1];
  reg [BIN_W-1:0] fit_bound_q[0:LAYERS-1];
  reg [TGT_W-1:0] fit_room_q[0:LAYERS-1];
  reg [BIN_W-1:0] walk_key[0:LAYERS-1];
  reg [TGT_W-1:0] walk_room[0:LAYERS-1];
  reg [BIN_W-1:0] walk_bound[0:LAYERS-1];
  reg [TGT_W-1:0] walk_share[0:LAYERS-1];
  reg [BIN_W-1:0] empty_key;
  wire [LAYERS*BIN_W-1:0] fill_keys;
  wire [LAYERS*BIN_W-1:0] fill_bounds;
  wire [LAYERS*TGT_W-1:0] fill_rooms;
  integer layer;
  integer upper;
  genvar lane;
  wire pass_cor;
  wire hist_cor;
  wire pass_vote_err;
  wire hist_vote_err;

  // the kind of stream each run state starts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_kind_q <= RUN_COUNTS;
    end else if (counts_setup) begin
      run_kind_q <= RUN_COUNTS;
    end else if (hist_setup) begin
      run_kind_q <= RUN_HIST;
    end else if (dry_setup) begin
      run_kind_q <= RUN_DRY;
    end else if (fill_setup) begin
      run_kind_q <= RUN_FILL;
    end
  end

  // Each run state starts its stream on entry, and the walk starts on entry to its state.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entered_q <= 1'b0;
      walk_entered_q <= 1'b0;
    end else begin
      entered_q <= run_state;
      walk_entered_q <= walk_state;
    end
  end

  assign run_go = run_state && !entered_q;
  assign run_done = entered_q && !run_busy;
  assign walk_go = walk_state && !walk_entered_q;

  // wait for the last histogram add to settle before the walk
  always @(posedge clk) begin
    if (!drain_state) begin
      drain_q <= 8'd0;
    end else if (!drain_done) begin
      drain_q <= drain_q + 8'd1;
    end
  end

  assign drain_done = drain_state && (drain_q >= DRAIN);

  // Window of each layer: one octave below its key, but never below the next smaller key of a
  // layer above, so no segment is forced into that layer. Equal keys keep the room of the layer
  // below back for the segments it may force up.
  always @(*) begin
    for (layer = 0; layer < LAYERS; layer = layer + 1) begin
      walk_key[layer] = walk_keys[layer*BIN_W+:BIN_W];
      walk_room[layer] = walk_rooms[layer*TGT_W+:TGT_W];
    end
    for (layer = 0; layer < LAYERS; layer = layer + 1) begin
      walk_bound[layer] = (walk_key[layer] > 11'd4) ? walk_key[layer] - 11'd4 : {BIN_W{1'b0}};
      for (upper = LAYERS - 1; upper > layer; upper = upper - 1) begin
        if (walk_key[upper] < walk_key[layer] && walk_key[upper] > walk_bound[layer]) begin
          walk_bound[layer] = walk_key[upper];
        end
      end
      walk_share[layer] = walk_room[layer];
      if (layer > 0 && walk_key[layer] == walk_key[layer-1]) begin
        walk_share[layer] = ($signed(walk_room[layer]) > $signed(walk_room[layer-1])) ?
            walk_room[layer] - walk_room[layer-1] : {TGT_W{1'b0}};
      end
    end
  end

  // The fallback gives the emptied layers the key of the highest kept layer and no room, so
  // they take exactly its counts.
  always @(*) begin
    empty_key = KEY_NONE;
    for (layer = 0; layer < LAYERS; layer = layer + 1) begin
      if (!empty_mask[layer]) begin
        empty_key = key_q[layer];
      end
    end
  end

  always @(posedge clk) begin
    for (layer = 0; layer < LAYERS; layer = layer + 1) begin
      if (setup_walk) begin
        key_q[layer] <= walk_key[layer];
        bound_q[layer] <= walk_bound[layer];
        room_q[layer] <= walk_share[layer];
      end else if (setup_fit) begin
        key_q[layer] <= fit_key_q[layer];
        bound_q[layer] <= fit_bound_q[layer];
        room_q[layer] <= fit_room_q[layer];
      end else if (setup_empty && empty_mask[layer]) begin
        key_q[layer] <= empty_key;
        room_q[layer] <= {TGT_W{1'b0}};
      end
      if (setup_keep) begin
        fit_key_q[layer] <= key_q[layer];
        fit_bound_q[layer] <= bound_q[layer];
        fit_room_q[layer] <= room_q[layer];
      end
    end
  end

  generate
    for (lane = 0; lane < LAYERS; lane = lane + 1) begin : g_layer
      assign fill_keys[lane*BIN_W+:BIN_W] = key_q[lane];
      assign fill_bounds[lane*BIN_W+:BIN_W] = bound_q[lane];
      assign fill_rooms[lane*TGT_W+:TGT_W] = room_q[lane];
    end
  endgenerate

  assign estimates = walk_estimates;

  wire pass_queue_cor;

  // passes over the tile's hull segments
  ij2_pcrd_pass u_pass (
      .clk(clk),
      .rst_n(rst_n),
      .run_go(run_go),
      .run_kind(run_kind_q),
      .nblocks(nblocks),
      .hull_base(hull_base),
      .rec_base(rec_base),
      .last_budget(last_budget),
      .layers(layers),
      .keys(fill_keys),
      .bounds(fill_bounds),
      .rooms(fill_rooms),
      .void_k(void_k),
      .void_here(void_here),
      .slot_void(slot_void),
      .run_busy(run_busy),
      .spent(spent),
      .beat_err(beat_err),
      .beat_pos(beat_pos),
      .writes_idle(writes_idle),
      .hdr_err_valid(hdr_err_valid),
      .hdr_err_block(hdr_err_block),
      .rec_err_valid(rec_err_valid),
      .rec_err_block(rec_err_block),
      .sum_unc_valid(sum_unc_valid),
      .sum_unc_block(sum_unc_block),
      .cor(pass_cor),
      .vote_err(pass_vote_err),
      .add_valid(add_valid),
      .add_bin(add_bin),
      .add_first(add_first),
      .add_dlen(add_dlen),
      .mem_ar_valid(mem_ar_valid),
      .mem_ar_ready(mem_ar_ready),
      .mem_ar_addr(mem_ar_addr),
      .mem_ar_len(mem_ar_len),
      .mem_r_valid(mem_r_valid),
      .mem_r_data(mem_r_data),
      .mem_r_last(mem_r_last),
      .mem_r_err(mem_r_err),
      .mem_aw_valid(mem_aw_valid),
      .mem_aw_ready(mem_aw_ready),
      .mem_aw_addr(mem_aw_addr),
      .mem_aw_len(mem_aw_len),
      .mem_w_valid(mem_w_valid),
      .mem_w_ready(mem_w_ready),
      .mem_w_data(mem_w_data),
      .mem_w_last(mem_w_last),
      .mem_b_valid(mem_b_valid),
      .mem_b_err(mem_b_err),
      .queue_cor(pass_queue_cor)
  );

  // histogram of the prefix bins and the walk that chooses every key
  ij2_pcrd_hist u_hist (
      .clk(clk),
      .rst_n(rst_n),
      .hist_ready(hist_ready),
      .add_valid(add_valid),
      .add_bin(add_bin),
      .add_first(add_first),
      .add_dlen(add_dlen),
      .walk_go(walk_go),
      .walk_last(last_budget),
      .walk_packets(pk_bytes),
      .walk_targets(targets),
      .walk_done(walk_done),
      .walk_keys(walk_keys),
      .walk_rooms(walk_rooms),
      .walk_estimates(walk_estimates),
      .cor(hist_cor),
      .unc(hist_unc),
      .vote_err(hist_vote_err)
  );

  assign cor = pass_cor | hist_cor;
  assign vote_err = pass_vote_err | hist_vote_err;

  // queue errors to the unit
  assign queue_cor = pass_queue_cor;

endmodule
