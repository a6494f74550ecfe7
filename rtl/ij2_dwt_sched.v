// DWT band-tile and row scheduler

`include "ij2_widths.vh"

module ij2_dwt_sched (
    input wire clk,
    input wire rst_n,

    // settings
    input wire [`IJ2_NBANK*`IJ2_CFG_W-1:0] cfg_frame,
    input wire [`IJ2_GLB_W-1:0] cfg_glb,

    // band-tiles ready in staging
    input wire tile_valid,
    output wire tile_ready,
    input wire tile_bank,
    input wire [`IJ2_BAND_W-1:0] tile_band,
    input wire [`IJ2_TILE_W-1:0] tile_field,
    input wire [`IJ2_TILE_DIM_W-1:0] tile_w,
    input wire [`IJ2_TILE_DIM_W-1:0] tile_h,

    // slot ring
    input wire cs_slot_free,

    // level-1 sample pairs
    input wire pair_valid,
    output wire pair_ready,
    input wire [2*`IJ2_COEF_W-1:0] pair_data,

    // room in the output queue, rows finished in the row buffers
    input wire credit_ok,
    input wire [`IJ2_MAX_LEVELS-1:0] row_done,
    input wire unc_seen,

    // issued slots
    output wire slot_valid,
    output wire [`IJ2_LEVEL_W-1:0] slot_level,
    output wire [`IJ2_TILE_DIM_W-1:0] slot_pass,
    output wire [`IJ2_TILE_DIM_W-1:0] slot_col,
    output wire [`IJ2_TILE_DIM_W-1:0] slot_w,
    output wire [`IJ2_TILE_DIM_W-1:0] slot_h,
    output wire slot_deepest,
    output wire [`IJ2_COEF_W-1:0] slot_x,

    // tile start and end items
    output wire mark_valid,
    output wire [`IJ2_DC_W-1:0] mark_data,

    // tile in work
    output wire cur_bank,
    output wire [`IJ2_BAND_W-1:0] cur_band,
    output wire [`IJ2_TILE_DIM_W-1:0] cur_tile_idx,
    output wire [`IJ2_LEVEL_W-1:0] cur_levels,
    output wire cur_wave97,
    output wire vote_err
);

  `include "ij2_defs.vh"

  localparam NLEV = IJ2_MAX_LEVELS;
  localparam GAP_53 = 8;
  localparam GAP_97 = 14;
  localparam DRAIN_CYCLES = 6'd40;
  localparam MARK_FIELD_W = 59;

  localparam ST_IDLE = 3'd0;
  localparam ST_LOAD = 3'd1;
  localparam ST_PICK = 3'd2;
  localparam ST_RUN = 3'd3;
  localparam ST_DRAIN = 3'd4;
  localparam ST_END = 3'd5;

  wire [2:0] state_q;

  reg [2:0] state_d;
  wire phase_q;
  reg phase_d;

  // tile in work
  wire t_bank_q;
  reg t_bank_d;
  wire [1:0] t_band_q;
  reg [1:0] t_band_d;
  wire [IJ2_TILE_IDX_W-1:0] t_idx_q;
  reg [IJ2_TILE_IDX_W-1:0] t_idx_d;
  wire [11:0] t_w_q;
  reg [11:0] t_w_d;
  wire [11:0] t_h_q;
  reg [11:0] t_h_d;
  wire [2:0] t_levels_q;
  reg [2:0] t_levels_d;
  wire t_wave97_q;
  reg t_wave97_d;
  wire t_corrupt_q;
  reg t_corrupt_d;

  // slot ring
  wire [7:0] ring_next_q;
  reg [7:0] ring_next_d;
  wire [8:0] ring_used_q;
  reg [8:0] ring_used_d;

  // per-level progress
  wire [11:0] lev_w_q[1:NLEV];
  reg [11:0] lev_w_d[1:NLEV];
  wire [11:0] lev_h_q[1:NLEV];
  reg [11:0] lev_h_d[1:NLEV];
  wire [11:0] lev_pass_q[1:NLEV];
  reg [11:0] lev_pass_d[1:NLEV];
  wire [11:0] lev_avail_q[1:NLEV];
  reg [11:0] lev_avail_d[1:NLEV];
  wire [3:0] lev_wait_q[1:NLEV];
  reg [3:0] lev_wait_d[1:NLEV];
  reg [NLEV:1] lev_elig_q;
  reg [NLEV:1] lev_done_q;

  // pass in work
  wire [2:0] run_level_q;
  reg [2:0] run_level_d;
  wire [11:0] run_pass_q;
  reg [11:0] run_pass_d;
  wire [11:0] run_col_q;
  reg [11:0] run_col_d;
  wire [11:0] run_w_q;
  reg [11:0] run_w_d;
  wire [11:0] run_h_q;
  reg [11:0] run_h_d;

  // slot outputs
  wire slot_valid_q;
  reg slot_valid_d;
  wire [2:0] slot_level_q;
  reg [2:0] slot_level_d;
  wire [11:0] slot_pass_q;
  reg [11:0] slot_pass_d;
  wire [11:0] slot_col_q;
  reg [11:0] slot_col_d;
  wire [11:0] slot_w_q;
  reg [11:0] slot_w_d;
  wire [11:0] slot_h_q;
  reg [11:0] slot_h_d;
  wire slot_deepest_q;
  reg slot_deepest_d;
  wire [IJ2_COEF_W-1:0] slot_x_q;
  reg [IJ2_COEF_W-1:0] slot_x_d;
  wire second_q;
  reg second_d;
  wire [IJ2_COEF_W-1:0] second_x_q;
  reg [IJ2_COEF_W-1:0] second_x_d;

  wire mark_valid_q;

  reg mark_valid_d;
  wire [IJ2_DC_TYPE_W-1:0] mark_kind_q;
  reg [IJ2_DC_TYPE_W-1:0] mark_kind_d;
  wire [MARK_FIELD_W-1:0] mark_fields_q;
  reg [MARK_FIELD_W-1:0] mark_fields_d;
  wire [5:0] drain_q;
  reg [5:0] drain_d;

  wire [2:0] cfg_levels = cfg_frame[tile_bank*IJ2_CFG_W+IJ2_CFG_LEVELS_LSB+:3];
  wire cfg_wave97 = (cfg_frame[tile_bank*IJ2_CFG_W+IJ2_CFG_WAVE_LSB] == IJ2_WAVE_97);
  wire [7:0] ring_count = cfg_glb[IJ2_GLB_SLOT_COUNT_LSB+:8];
  wire ring_free = (ring_used_q < {1'b0, ring_count});

  wire start_tile = (state_q == ST_IDLE) && tile_valid && ring_free && credit_ok && !mark_valid_q;

  // halve a size, rounding up
  function [11:0] level_size;
    input [11:0] size;
    input integer halvings;
    begin
      level_size = (size + ((12'd1 << halvings) - 12'd1)) >> halvings;
    end
  endfunction

  // find the deepest ready level
  reg [2:0] pick_level;
  reg pick_any;
  integer dp;
  integer de;
  integer d;

  always @(*) begin
    pick_level = 3'd1;
    pick_any   = 1'b0;
    for (dp = 1; dp <= NLEV; dp = dp + 1) begin
      if (lev_elig_q[dp]) begin
        pick_level = dp[2:0];
        pick_any   = 1'b1;
      end
    end
  end

  // issue column pairs
  wire run_data = (run_col_q < run_w_q);
  wire run_input = (run_pass_q < run_h_q);
  wire need_pair = (run_level_q == 3'd1) && run_input && run_data;
  wire issue_pair = (state_q == ST_RUN) && !phase_q && credit_ok && (!need_pair || pair_valid);
  wire [12:0] run_tail = {1'b0, run_w_q} + (t_wave97_q ? 13'd2 : 13'd0);
  wire run_last_pair = ({1'b0, run_col_q} >= run_tail);
  wire [10:0] run_word = run_col_q[11:1];

  // The 9/7 pipeline writes a line-buffer word back later, so more of the
  // first words of a pass hold back the next pass of the level.
  wire [3:0] gap_last = t_wave97_q ? GAP_97[3:0] - 4'd1 : GAP_53[3:0] - 4'd1;
  wire [10:0] gap_words = t_wave97_q ? 11'd7 : 11'd4;
  wire [3:0] gap_wait = gap_last - {run_word[2:0], 1'b0};
  wire [11:0] pass_extra = t_wave97_q ? 12'd4 : 12'd2;

  assign pair_ready = issue_pair && need_pair;
  assign tile_ready = start_tile;

  // judge each level
  reg [NLEV:1] elig_next;
  reg [NLEV:1] done_next;
  reg lev_active;
  reg lev_row_ok;
  reg lev_ll_ok;
  wire in_levels_state = (state_q == ST_PICK) || (state_q == ST_RUN);

  always @(*) begin
    elig_next = {NLEV{1'b0}};
    done_next = {NLEV{1'b0}};
    for (de = 1; de <= NLEV; de = de + 1) begin
      lev_active = (de <= t_levels_q) && (lev_pass_q[de] < lev_h_q[de] + pass_extra);
      lev_row_ok = (de == 1) || (lev_pass_q[de] >= lev_h_q[de]) ||
          (lev_avail_q[de] > lev_pass_q[de]);

      // A pass that writes low-low row y waits until the level below has
      // taken every earlier row, because its row buffer holds one row.
      lev_ll_ok = 1'b1;
      if ((de < NLEV) && (de < t_levels_q) && !lev_pass_q[de][0] &&
          (lev_pass_q[de] >= pass_extra)) begin
        lev_ll_ok = (lev_pass_q[de+1] >= {1'b0, lev_pass_q[de][11:1]} - {1'b0, pass_extra[11:1]});
      end
      elig_next[de] = in_levels_state && lev_active && lev_row_ok && lev_ll_ok &&
          (lev_wait_q[de] == 4'd0);
      done_next[de] = in_levels_state && !lev_active;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lev_elig_q <= {NLEV{1'b0}};
      lev_done_q <= {NLEV{1'b0}};
    end else begin
      lev_elig_q <= elig_next;
      lev_done_q <= done_next;
    end
  end

  // run tiles and passes
  always @(*) begin
    state_d = state_q;
    phase_d = phase_q;
    t_bank_d = t_bank_q;
    t_band_d = t_band_q;
    t_idx_d = t_idx_q;
    t_w_d = t_w_q;
    t_h_d = t_h_q;
    t_levels_d = t_levels_q;
    t_wave97_d = t_wave97_q;
    t_corrupt_d = t_corrupt_q;
    ring_next_d = ring_next_q;
    ring_used_d = ring_used_q;
    run_level_d = run_level_q;
    run_pass_d = run_pass_q;
    run_col_d = run_col_q;
    run_w_d = run_w_q;
    run_h_d = run_h_q;
    slot_valid_d = slot_valid_q;
    slot_level_d = slot_level_q;
    slot_pass_d = slot_pass_q;
    slot_col_d = slot_col_q;
    slot_w_d = slot_w_q;
    slot_h_d = slot_h_q;
    slot_deepest_d = slot_deepest_q;
    slot_x_d = slot_x_q;
    second_d = second_q;
    second_x_d = second_x_q;
    mark_valid_d = mark_valid_q;
    mark_kind_d = mark_kind_q;
    mark_fields_d = mark_fields_q;
    drain_d = drain_q;
    for (d = 1; d <= NLEV; d = d + 1) begin
      lev_w_d[d] = lev_w_q[d];
      lev_h_d[d] = lev_h_q[d];
      lev_pass_d[d] = lev_pass_q[d];
      lev_avail_d[d] = lev_avail_q[d];
      lev_wait_d[d] = lev_wait_q[d];
    end

    phase_d = ~phase_q;
    mark_valid_d = 1'b0;

    // take and free slots
    if (start_tile && !cs_slot_free) begin
      ring_used_d = ring_used_q + 9'd1;
    end else if (!start_tile && cs_slot_free && ring_used_q != 9'd0) begin
      ring_used_d = ring_used_q - 9'd1;
    end

    // count down the narrow-row waits
    for (d = 1; d <= NLEV; d = d + 1) begin
      if (lev_wait_q[d] != 4'd0) begin
        lev_wait_d[d] = lev_wait_q[d] - 4'd1;
      end
    end

    // count finished row-buffer rows
    for (d = 2; d <= NLEV; d = d + 1) begin
      if (row_done[d-1]) begin
        lev_avail_d[d] = lev_avail_q[d] + 12'd1;
      end
    end

    if (unc_seen) begin
      t_corrupt_d = 1'b1;
    end

    // send the second slot
    slot_valid_d = second_q;
    second_d = 1'b0;
    if (second_q) begin
      slot_col_d = slot_col_q + 12'd1;
      slot_x_d   = second_x_q;
    end

    case (state_q)
      ST_IDLE: begin
        if (start_tile) begin
          t_bank_d = tile_bank;
          t_band_d = tile_band;
          t_idx_d = tile_field[IJ2_TILE_IDX_LSB+:IJ2_TILE_IDX_W];
          t_w_d = tile_w;
          t_h_d = tile_h;
          t_levels_d = (cfg_levels == 3'd0) ? 3'd1 : (cfg_levels > 3'd5) ? 3'd5 : cfg_levels;
          t_wave97_d = cfg_wave97;
          t_corrupt_d = 1'b0;
          ring_next_d = (ring_next_q + 8'd1 >= ring_count) ? 8'd0 : ring_next_q + 8'd1;
          mark_valid_d = 1'b1;
          mark_kind_d = IJ2_DC_TILE_START;
          mark_fields_d = {tile_h, tile_w, ring_next_q, tile_field, tile_band, tile_bank};
          state_d = ST_LOAD;
        end
      end

      ST_LOAD: begin
        for (d = 1; d <= NLEV; d = d + 1) begin
          lev_w_d[d] = level_size(t_w_q, d - 1);
          lev_h_d[d] = level_size(t_h_q, d - 1);
          lev_pass_d[d] = 12'd0;
          lev_avail_d[d] = 12'd0;
          lev_wait_d[d] = 4'd0;
        end
        state_d = ST_PICK;
      end

      ST_PICK: begin
        if (!phase_q) begin
          if (lev_done_q == {NLEV{1'b1}}) begin
            drain_d = DRAIN_CYCLES;
            state_d = ST_DRAIN;
          end else if (pick_any) begin
            run_level_d = pick_level;
            run_col_d   = 12'd0;
            for (d = 1; d <= NLEV; d = d + 1) begin
              if (pick_level == d[2:0]) begin
                run_pass_d = lev_pass_q[d];
                run_w_d = lev_w_q[d];
                run_h_d = lev_h_q[d];
                lev_pass_d[d] = lev_pass_q[d] + 12'd1;
              end
            end
            state_d = ST_RUN;
          end
        end
      end

      ST_RUN: begin
        if (issue_pair) begin
          slot_valid_d = 1'b1;
          slot_level_d = run_level_q;
          slot_pass_d = run_pass_q;
          slot_col_d = run_col_q;
          slot_w_d = run_w_q;
          slot_h_d = run_h_q;
          slot_deepest_d = (run_level_q == t_levels_q);
          slot_x_d = need_pair ? pair_data[IJ2_COEF_W-1:0] : {IJ2_COEF_W{1'b0}};
          second_d = 1'b1;
          second_x_d = need_pair ? pair_data[2*IJ2_COEF_W-1:IJ2_COEF_W] : {IJ2_COEF_W{1'b0}};
          run_col_d = run_col_q + 12'd2;

          // Hold back the next pass of this level until the words just
          // read have been written back, which matters only on narrow rows.
          for (d = 1; d <= NLEV; d = d + 1) begin
            if ((run_level_q == d[2:0]) && run_data && (run_word < gap_words) &&
                (lev_wait_q[d] < gap_wait)) begin
              lev_wait_d[d] = gap_wait;
            end
          end
          if (run_last_pair) begin
            state_d = ST_PICK;
          end
        end
      end

      ST_DRAIN: begin
        if (drain_q != 6'd0) begin
          drain_d = drain_q - 6'd1;
        end else if (credit_ok && !unc_seen) begin
          state_d = ST_END;
        end
      end

      default: begin
        mark_valid_d = 1'b1;
        mark_kind_d = IJ2_DC_TILE_END;
        mark_fields_d = {{(MARK_FIELD_W - 1) {1'b0}}, t_corrupt_q};
        state_d = ST_IDLE;
      end
    endcase
  end

  // pack the voted state
  localparam LEV_W = 52;
  localparam SCHED_W = IJ2_TILE_IDX_W + 2 * IJ2_COEF_W + IJ2_DC_TYPE_W + MARK_FIELD_W + 165 +
      NLEV * LEV_W;
  wire [NLEV*LEV_W-1:0] lev_d;
  wire [NLEV*LEV_W-1:0] lev_q;
  wire sched_err;

  genvar level;
  generate
    for (level = 1; level <= NLEV; level = level + 1) begin : g_lev
      assign lev_d[(level-1)*LEV_W+:LEV_W] = {
        lev_w_d[level], lev_h_d[level], lev_pass_d[level], lev_avail_d[level], lev_wait_d[level]
      };
      assign {lev_w_q[level], lev_h_q[level], lev_pass_q[level], lev_avail_q[level],
              lev_wait_q[level]} = lev_q[(level-1)*LEV_W+:LEV_W];
    end
  endgenerate

  ij2_vote_bit #(
      .WIDTH(SCHED_W),
      .RESET_VALUE({
        ST_IDLE,
        1'b0,
        1'b0,
        2'd0,
        {IJ2_TILE_IDX_W{1'b0}},
        12'd1,
        12'd1,
        3'd1,
        1'b0,
        1'b0,
        8'd0,
        9'd0,
        3'd1,
        12'd0,
        12'd0,
        12'd1,
        12'd1,
        1'b0,
        3'd0,
        12'd0,
        12'd0,
        12'd0,
        12'd0,
        1'b0,
        {IJ2_COEF_W{1'b0}},
        1'b0,
        {IJ2_COEF_W{1'b0}},
        1'b0,
        IJ2_DC_COEF,
        {MARK_FIELD_W{1'b0}},
        6'd0,
        {NLEV{12'd1, 12'd1, 12'd0, 12'd0, 4'd0}}
      })
  ) u_sched_state (
      .clk(clk),
      .rst_n(rst_n),
      .d({
        state_d,
        phase_d,
        t_bank_d,
        t_band_d,
        t_idx_d,
        t_w_d,
        t_h_d,
        t_levels_d,
        t_wave97_d,
        t_corrupt_d,
        ring_next_d,
        ring_used_d,
        run_level_d,
        run_pass_d,
        run_col_d,
        run_w_d,
        run_h_d,
        slot_valid_d,
        slot_level_d,
        slot_pass_d,
        slot_col_d,
        slot_w_d,
        slot_h_d,
        slot_deepest_d,
        slot_x_d,
        second_d,
        second_x_d,
        mark_valid_d,
        mark_kind_d,
        mark_fields_d,
        drain_d,
        lev_d
      }),
      .q({
        state_q,
        phase_q,
        t_bank_q,
        t_band_q,
        t_idx_q,
        t_w_q,
        t_h_q,
        t_levels_q,
        t_wave97_q,
        t_corrupt_q,
        ring_next_q,
        ring_used_q,
        run_level_q,
        run_pass_q,
        run_col_q,
        run_w_q,
        run_h_q,
        slot_valid_q,
        slot_level_q,
        slot_pass_q,
        slot_col_q,
        slot_w_q,
        slot_h_q,
        slot_deepest_q,
        slot_x_q,
        second_q,
        second_x_q,
        mark_valid_q,
        mark_kind_q,
        mark_fields_q,
        drain_q,
        lev_q
      }),
      .err(sched_err)
  );

  assign slot_valid = slot_valid_q;
  assign slot_level = slot_level_q;
  assign slot_pass = slot_pass_q;
  assign slot_col = slot_col_q;
  assign slot_w = slot_w_q;
  assign slot_h = slot_h_q;
  assign slot_deepest = slot_deepest_q;
  assign slot_x = slot_x_q;
  assign mark_valid = mark_valid_q;
  assign mark_data = {mark_kind_q, {(IJ2_DC_PAYLOAD_W - MARK_FIELD_W) {1'b0}}, mark_fields_q};
  assign cur_bank = t_bank_q;
  assign cur_band = t_band_q;
  assign cur_tile_idx = t_idx_q;
  assign cur_levels = t_levels_q;
  assign cur_wave97 = t_wave97_q;

  assign vote_err = sched_err;

endmodule
