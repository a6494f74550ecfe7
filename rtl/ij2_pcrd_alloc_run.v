// Allocation pass streams

`include "ij2_widths.vh"

module ij2_pcrd_alloc_run (
    input wire clk,
    input wire rst_n,

    // sequencer steps
    input wire counts_setup,
    input wire search_setup,
    input wire commit_setup,
    input wire round_setup,
    input wire fallback_setup,
    input wire floor_clear,
    input wire run_state,
    input wire layer_done,
    output wire run_done,

    // search range, layer and fill
    input wire [`IJ2_PCRD_KEY_W-1:0] lo,
    input wire [`IJ2_PCRD_KEY_W-1:0] hi,
    input wire [2:0] layer,
    input wire layer_all,
    input wire hi_est_valid,
    input wire [31:0] hi_est,
    input wire signed [33:0] eff,
    input wire [`IJ2_PCRD_KEY_W-1:0] fall_key,
    input wire [2:0] fall_layer,

    // tile
    input wire [`IJ2_DESC_BLK_W-1:0] nblocks,
    input wire [`IJ2_ADDR_W-1:0] hull_base,
    input wire [`IJ2_ADDR_W-1:0] rec_base,
    input wire [7:0] pk_bytes,

    // results
    output wire [`IJ2_PCRD_CANDS*`IJ2_PCRD_KEY_W-1:0] cand_keys,
    output wire [`IJ2_PCRD_CANDS*32-1:0] estimates,
    output wire [31:0] room,
    output wire [31:0] next_cost,
    output wire round_took,
    output reg fill_en,
    output wire writes_idle,
    output wire hdr_err_valid,
    output wire [`IJ2_DESC_BLK_W-1:0] hdr_err_block,
    output wire rec_err_valid,
    output wire sum_unc_valid,
    output wire [`IJ2_DESC_BLK_W-1:0] sum_unc_block,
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

  localparam K_W = IJ2_DESC_BLK_W;
  localparam KEY_W = IJ2_PCRD_KEY_W;
  localparam CANDS = IJ2_PCRD_CANDS;
  localparam CAND_LOG2 = 4;
  localparam [1:0] RUN_COUNTS = IJ2_PCRD_RUN_COUNTS;
  localparam [1:0] RUN_SEARCH = IJ2_PCRD_RUN_SEARCH;
  localparam [1:0] RUN_COMMIT = IJ2_PCRD_RUN_COMMIT;

  reg [1:0] run_kind_q;
  reg run_all_q;
  reg [KEY_W-1:0] cand_q[0:CANDS-1];
  reg [2:0] run_layer_q;
  reg floor_self_q;
  reg [31:0] slack_init_q;
  reg entered_q;
  wire run_go;
  wire run_busy;
  wire [K_W:0] added_blocks;
  reg [15:0] hdr_q[0:IJ2_MAX_LAYERS-1];
  wire [15:0] hdr_base;
  integer cand;
  genvar lane;

  // the stream each run state starts: kind, candidate keys, layer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_kind_q <= RUN_COUNTS;
      run_all_q <= 1'b0;
      run_layer_q <= 3'd0;
      fill_en <= 1'b0;
      floor_self_q <= 1'b0;
      for (cand = 0; cand < CANDS; cand = cand + 1) begin
        cand_q[cand] <= {KEY_W{1'b0}};
      end
    end else begin
      if (floor_clear) begin
        floor_self_q <= 1'b0;
      end else if (round_setup) begin
        floor_self_q <= 1'b1;
      end

      if (counts_setup) begin
        run_kind_q <= RUN_COUNTS;
      end

      // Split lo to hi into sixteen parts, the last candidate being hi itself.
      if (search_setup) begin
        run_kind_q <= RUN_SEARCH;
        run_all_q <= 1'b0;
        for (cand = 0; cand < CANDS; cand = cand + 1) begin
          cand_q[cand] <= lo + candidate_step(hi - lo, cand[CAND_LOG2-1:0]);
        end
        run_layer_q <= layer;
        fill_en <= 1'b0;
      end

      if (commit_setup) begin
        run_kind_q <= RUN_COMMIT;
        run_all_q <= layer_all;
        for (cand = 0; cand < CANDS; cand = cand + 1) begin
          cand_q[cand] <= hi;
        end
        run_layer_q <= layer;
        fill_en <= !layer_all;
        slack_init_q <= (hi_est_valid && eff > $signed({2'b00, hi_est})) ? eff[31:0] - hi_est :
            32'd0;
      end

      if (round_setup) begin
        slack_init_q <= room;
      end

      if (fallback_setup) begin
        fill_en <= 1'b0;
        run_kind_q <= RUN_COMMIT;
        run_all_q <= 1'b0;
        for (cand = 0; cand < CANDS; cand = cand + 1) begin
          cand_q[cand] <= fall_key;
        end
        run_layer_q <= fall_layer;
      end
    end
  end

  // The candidate offset drops the bits below a sixteenth of the range.
  /* verilator lint_off UNUSEDSIGNAL */

  // offset of candidate i: (i + 1) sixteenths of the range, rounded down
  function [KEY_W-1:0] candidate_step;
    input [KEY_W-1:0] range;
    input [CAND_LOG2-1:0] index;
    reg [KEY_W+CAND_LOG2-1:0] scaled;
    begin
      scaled = {{CAND_LOG2{1'b0}}, range} * {{(KEY_W - 1) {1'b0}}, {1'b0, index} + 4'd1};
      candidate_step = scaled[KEY_W+CAND_LOG2-1:CAND_LOG2];
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Each run state starts its stream on entry.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entered_q <= 1'b0;
    end else begin
      entered_q <= run_state;
    end
  end

  assign run_go = run_state && !entered_q;
  assign run_done = entered_q && !run_busy;

  // header bytes of the layers below the pass's layer
  always @(posedge clk) begin
    if (layer_done) begin
      hdr_q[layer] <= hdr_base + {4'd0, added_blocks[K_W-1:0], 1'b0} + {4'd0, added_blocks};
    end
  end

  assign hdr_base = (run_layer_q == 3'd0) ? 16'd0 : hdr_q[run_layer_q-3'd1];

  generate
    for (lane = 0; lane < CANDS; lane = lane + 1) begin : g_lane
      assign cand_keys[lane*KEY_W+:KEY_W] = cand_q[lane];
    end
  endgenerate

  wire pass_queue_cor;

  // passes over the tile's hull segments
  ij2_pcrd_pass u_pass (
      .clk(clk),
      .rst_n(rst_n),
      .run_go(run_go),
      .run_kind(run_kind_q),
      .run_all(run_all_q),
      .run_layer(run_layer_q),
      .cand_keys(cand_keys),
      .fill_en(fill_en),
      .floor_self(floor_self_q),
      .slack_init(slack_init_q),
      .hdr_base(hdr_base),
      .nblocks(nblocks),
      .hull_base(hull_base),
      .rec_base(rec_base),
      .pk_bytes(pk_bytes),
      .run_busy(run_busy),
      .estimates(estimates),
      .room(room),
      .next_cost(next_cost),
      .round_took(round_took),
      .added_blocks(added_blocks),
      .writes_idle(writes_idle),
      .hdr_err_valid(hdr_err_valid),
      .hdr_err_block(hdr_err_block),
      .sum_unc_valid(sum_unc_valid),
      .sum_unc_block(sum_unc_block),
      .cor(cor),
      .vote_err(vote_err),
      .rec_err_valid(rec_err_valid),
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

  // queue errors to the unit
  assign queue_cor = pass_queue_cor;

endmodule
