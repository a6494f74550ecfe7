// Rate allocation testbench with tier-2 sizing

module tb_pcrd_rate;

  `include "ij2_defs.vh"

  localparam int CLK_HALF = 1;
  localparam longint WATCHDOG_CYCLES = 20000000;
  localparam longint HOLD_STALL_CYCLES = 200000;
  localparam logic [31:0] SLOT_BASE = 32'h2000_0000;
  localparam int SLOT_LOG2 = 24;
  localparam logic [31:0] REC_OFF = 32'h0040_0000;
  localparam logic [31:0] HULL_OFF = 32'h0080_0000;
  localparam int SLOTS = 8;
  localparam int VOTERS = 11;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // The reset falls before the first clock edge, because a reset that is low from time 0 gives
  // the asynchronous clears no edge and leaves the flops unknown until the first clock.
  initial #(CLK_HALF / 4.0) rst_n = 1'b0;

  logic [IJ2_NBANK*IJ2_CFG_W-1:0] cfg_frame = '0;
  logic [IJ2_GLB_W-1:0] cfg_glb = '0;
  logic disp_ret_valid = 1'b0;
  logic disp_ret_ready;
  logic [IJ2_RET_W-1:0] disp_ret_data = '0;
  logic pcrd_tile_valid;
  logic pcrd_tile_ready;
  logic [IJ2_TMSG_W-1:0] pcrd_tile_data;
  logic t2_size_valid;
  logic [31:0] t2_size_bytes;
  logic [31:0] t2_size_seen;

  // bytes added to the measured size of a layer in one sizing run of tile 0, to steer the
  // sizing loop into its later steps
  int size_bias[int];
  int size_layer = 0;
  logic t2_tk_valid;
  logic t2_tk_ready = 1'b1;
  logic [IJ2_TK_W-1:0] t2_tk_data;

  // one memory port per unit
  logic [1:0] ar_valid, ar_ready, r_valid, r_last, r_err;
  logic [1:0] aw_valid, aw_ready, w_valid, w_ready, w_last, b_valid, b_err;
  logic [31:0] ar_addr[2], aw_addr[2];
  logic [3:0] ar_len[2], aw_len[2];
  logic [127:0] r_data[2], w_data[2];
  logic [15:0] w_strb[2];
  logic [1:0] ev_valid;
  logic [1:0] ev_ready = 2'b11;
  logic [63:0] ev_data[2];
  logic [IJ2_NCOR-1:0] cor[2];

  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  int layers = 1;
  int tiles_emitted = 0;
  int sizings = 0;
  int events = 0;
  int events_expected = 0;
  int low_events = 0;
  bit drop_held = 0;
  int tiles_total = 0;
  longint progress_cycle = 0;
  int alloc_fd;
  int sized_tile = 0;
  longint size_start = 0;
  int nblocks_of[int];
  longint eot_cycle[int];
  bit hull_lost[int];
  int hull_events_lost = 0;
  bit hull_dump = 0;
  int header_lost = -1;
  int header_write_lost = -1;
  int header_res = 0;
  int header_orient = 0;
  int header_events = 0;
  int beat_lost = -1;
  int beat_res = 0;
  int beat_orient = 0;
  int beat_events = 0;
  int queue_lost = -1;
  int queue_res = 0;
  int queue_orient = 0;
  int queue_events = 0;
  int collide_failing, collide_logged;
  int hull_bursts = 0;
  int hull_fail_events = 0;

  // upsets and what they must cause
  int upset_bits = 0;
  int upset_stack_k = -1;
  int upset_stack_res = 0;
  int upset_stack_sb = 0;
  int upset_summary_k = -1;
  int tile0_res[int];
  int tile0_orient[int];
  int tile0_npass[int];
  int tile0_len[int];
  logic [31:0] tile0_crc[int];
  int stack_cor_count = 0;
  int summary_cor_count = 0;
  int vote_cor_count = 0;
  int vote_err_count[VOTERS] = '{VOTERS{0}};
  int stack_unc_events = 0;
  int summary_unc_events = 0;
  int stack_unc_count = 0;
  int summary_unc_count = 0;
  int hist_cor_count = 0;
  int hist_unc_count = 0;
  int realloc_k = -1;
  int record_lost = -1;
  int final_lost = -1;
  int run_lost_k = -1;
  int always_lost_k, always_lost_seg;
  int run_lost_n = 0;
  int bias_run, bias_layer, bias_bytes;
  int record_events = 0;
  int bin_events = 0;
  bit bin_lost = 0;
  logic cs_zero_valid = 1'b0;
  logic cs_zero_ready;
  logic [IJ2_DESC_W-1:0] cs_zero_data = '0;
  logic pcrd_zero_done;
  logic [IJ2_VOID_W-1:0] pcrd_void_list;
  logic cs_realloc_valid = 1'b0;
  logic cs_realloc_ready;
  logic [IJ2_DESC_W-1:0] cs_realloc_data = '0;

  always #CLK_HALF clk = ~clk;

  ij2_pcrd u_pcrd (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_frame(cfg_frame),
      .cfg_glb(cfg_glb),
      .disp_ret_valid(disp_ret_valid),
      .disp_ret_ready(disp_ret_ready),
      .disp_ret_data(disp_ret_data),
      .cs_reenc_valid(1'b0),
      .cs_reenc_ready(1'b0),
      .cs_reenc_data('0),
      .cs_zero_valid(cs_zero_valid),
      .cs_zero_ready(cs_zero_ready),
      .cs_zero_data(cs_zero_data),
      .pcrd_zero_done(pcrd_zero_done),
      .cs_free_valid(1'b0),
      .cs_free_slot(8'd0),
      .pcrd_void_list(pcrd_void_list),
      .cs_realloc_valid(cs_realloc_valid),
      .cs_realloc_ready(cs_realloc_ready),
      .cs_realloc_data(cs_realloc_data),
      .pcrd_tile_valid(pcrd_tile_valid),
      .pcrd_tile_ready(pcrd_tile_ready),
      .pcrd_tile_data(pcrd_tile_data),
      .t2_size_valid(t2_size_valid),
      .t2_size_bytes(t2_size_seen),
      .mem_ar_valid(ar_valid[0]),
      .mem_ar_ready(ar_ready[0]),
      .mem_ar_addr(ar_addr[0]),
      .mem_ar_len(ar_len[0]),
      .mem_r_valid(r_valid[0]),
      .mem_r_data(r_data[0]),
      .mem_r_last(r_last[0]),
      .mem_r_err(r_err[0]),
      .mem_aw_valid(aw_valid[0]),
      .mem_aw_ready(aw_ready[0]),
      .mem_aw_addr(aw_addr[0]),
      .mem_aw_len(aw_len[0]),
      .mem_w_valid(w_valid[0]),
      .mem_w_ready(w_ready[0]),
      .mem_w_data(w_data[0]),
      .mem_w_strb(w_strb[0]),
      .mem_w_last(w_last[0]),
      .mem_b_valid(b_valid[0]),
      .mem_b_err(b_err[0]),
      .ev_valid(ev_valid[0]),
      .ev_ready(ev_ready[0]),
      .ev_data(ev_data[0]),
      .cor(cor[0])
  );

  ij2_t2 u_t2 (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_frame(cfg_frame),
      .cfg_glb(cfg_glb),
      .pcrd_tile_valid(pcrd_tile_valid),
      .pcrd_tile_ready(pcrd_tile_ready),
      .pcrd_tile_data(pcrd_tile_data),
      .replay_valid(1'b0),
      .replay_slot(8'd0),
      .pcrd_void_list(pcrd_void_list),
      .t2_size_valid(t2_size_valid),
      .t2_size_bytes(t2_size_bytes),
      .t2_tk_valid(t2_tk_valid),
      .t2_tk_ready(t2_tk_ready),
      .t2_tk_data(t2_tk_data),
      .mem_ar_valid(ar_valid[1]),
      .mem_ar_ready(ar_ready[1]),
      .mem_ar_addr(ar_addr[1]),
      .mem_ar_len(ar_len[1]),
      .mem_r_valid(r_valid[1]),
      .mem_r_data(r_data[1]),
      .mem_r_last(r_last[1]),
      .mem_r_err(r_err[1]),
      .mem_aw_valid(aw_valid[1]),
      .mem_aw_ready(aw_ready[1]),
      .mem_aw_addr(aw_addr[1]),
      .mem_aw_len(aw_len[1]),
      .mem_w_valid(w_valid[1]),
      .mem_w_ready(w_ready[1]),
      .mem_w_data(w_data[1]),
      .mem_w_strb(w_strb[1]),
      .mem_w_last(w_last[1]),
      .mem_b_valid(b_valid[1]),
      .mem_b_err(b_err[1]),
      .ev_valid(ev_valid[1]),
      .ev_ready(ev_ready[1]),
      .ev_data(ev_data[1]),
      .cor(cor[1])
  );

  genvar port;
  generate
    for (port = 0; port < 2; port++) begin : g_mem
      ij2_client_mem #(
          .READ_LATENCY(120),
          .WRITE_LATENCY(40),
          .SEED(9 + port)
      ) u_mem (
          .clk(clk),
          .rst_n(rst_n),
          .mem_ar_valid(ar_valid[port]),
          .mem_ar_ready(ar_ready[port]),
          .mem_ar_addr(ar_addr[port]),
          .mem_ar_len(ar_len[port]),
          .mem_r_valid(r_valid[port]),
          .mem_r_data(r_data[port]),
          .mem_r_last(r_last[port]),
          .mem_r_err(r_err[port]),
          .mem_aw_valid(aw_valid[port]),
          .mem_aw_ready(aw_ready[port]),
          .mem_aw_addr(aw_addr[port]),
          .mem_aw_len(aw_len[port]),
          .mem_w_valid(w_valid[port]),
          .mem_w_ready(w_ready[port]),
          .mem_w_data(w_data[port]),
          .mem_w_strb(w_strb[port]),
          .mem_w_last(w_last[port]),
          .mem_b_valid(b_valid[port]),
          .mem_b_err(b_err[port])
      );
    end
  endgenerate

  // cycle count and watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("tb_pcrd_rate: watchdog expired at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_pcrd_rate hung");
    end
  end

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_pcrd_rate: %s", what);
    end
  endfunction

  function automatic logic [31:0] record_addr(int slot, int k, int beat);
    return SLOT_BASE + (32'(slot) << SLOT_LOG2) + REC_OFF + (32'(k) << 11) + 32'd1536 +
        32'(16 * beat);
  endfunction

  assign t2_size_seen = t2_size_bytes + 32'(size_bias.exists(sizings * 8 + size_layer) &&
                                            tiles_emitted == 0 ? size_bias[sizings * 8 + size_layer] : 0);

  always @(posedge clk) begin
    if (rst_n && pcrd_tile_valid && pcrd_tile_ready) begin
      size_layer <= 0;
    end else if (rst_n && t2_size_valid) begin
      size_layer <= size_layer + 1;
    end
  end

  // report when each lossy tile reaches the allocator
  always @(posedge clk) begin
    if (rst_n && u_pcrd.u_alloc.tile_valid && u_pcrd.u_alloc.tile_ready &&
        u_pcrd.u_alloc.tile_data[IJ2_TMSG_W]) begin
      automatic int tile = u_pcrd.u_alloc.tile_data[IJ2_TMSG_TILE_LSB+:12];
      if (eot_cycle.exists(tile)) begin
        $display("tb_pcrd_rate: tile %0d reaches the allocator %0d cycles after its end", tile,
                 cycle - eot_cycle[tile]);
      end
    end
  end

  // report the cycles of the histogram pass, the walk and the two fill passes of every search
  longint hist_start = 0, walk_start = 0, dry_start = 0, fill_start = 0;

  function automatic bit entering(logic [4:0] state);
    return u_pcrd.u_alloc.state_d == state && u_pcrd.u_alloc.state_q != state;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (entering(u_pcrd.u_alloc.A_HIST)) hist_start = cycle;
      if (entering(u_pcrd.u_alloc.A_WALK)) walk_start = cycle;
      if (entering(u_pcrd.u_alloc.A_DRY)) dry_start = cycle;
      if (entering(u_pcrd.u_alloc.A_FILL)) fill_start = cycle;
      if (u_pcrd.u_alloc.state_q == u_pcrd.u_alloc.A_FILL &&
          u_pcrd.u_alloc.state_d != u_pcrd.u_alloc.A_FILL) begin
        $display("tb_pcrd_rate: search cycles: histogram pass %0d, walk %0d, fill passes %0d and %0d",
                 walk_start - hist_start, dry_start - walk_start, fill_start - dry_start,
                 cycle - fill_start);
      end
    end
  end

  // Dump every sizing run as it is judged: measured size, key, target, estimate of the written
  // records, room left after the fill and window bound, per budgeted layer.
  always @(posedge clk) begin
    if (rst_n && u_pcrd.u_alloc.state_q == u_pcrd.u_alloc.A_MEASURE) begin
      $display("tb_pcrd_rate: tile %0d sizing run %0d measured in %0d cycles", sized_tile, sizings,
               cycle - size_start);
      for (int layer = 0; layer <= int'(u_pcrd.u_alloc.last_lossy); layer++) begin
        $fwrite(alloc_fd, "run %0d %0d %0d %0d %0d %0d %0d %0d\n", sized_tile, layer,
                u_pcrd.u_alloc.size_q[layer], u_pcrd.u_alloc.u_run.key_q[layer],
                $signed(u_pcrd.u_alloc.target_q[layer]),
                $signed(u_pcrd.u_alloc.estimates[layer*IJ2_PCRD_TGT_W+:IJ2_PCRD_TGT_W]) +
                $signed(u_pcrd.u_alloc.spent[layer*IJ2_PCRD_TGT_W+:IJ2_PCRD_TGT_W]),
                u_pcrd.u_alloc.u_run.u_pass.u_fill.room_q[layer+8],
                u_pcrd.u_alloc.u_run.bound_q[layer]);
      end
    end
  end

  // Dump the header and segments of every hull area of a tile, as the hull builder wrote them.
  function automatic void dump_hulls(int slot, int nblocks);
    for (int k = 0; k < nblocks; k++) begin
      automatic logic [31:0] base = SLOT_BASE + (32'(slot) << SLOT_LOG2) + HULL_OFF + (32'(k) << 11);
      automatic logic [127:0] word = g_mem[0].u_mem.backdoor_read_word(base);
      automatic int count = int'(word[6:0]);
      $fwrite(alloc_fd, "hull %0d %x %x %x %x\n", k, word[6:0], word[15:8], word[51:32],
              word[95:64]);
      for (int i = 0; i < count; i++) begin
        word = g_mem[0].u_mem.backdoor_read_word(base + 32'(16 + 16 * i));
        $fwrite(alloc_fd, "seg %0d %x %x %x %x %x\n", k, word[19:0], word[63:32], word[70:64],
                word[95:72], word[115:96]);
      end
    end
  endfunction

  // Records reach the tier-2 memory with each tile message; the final ones are dumped.
  always @(posedge clk) begin
    if (rst_n && pcrd_tile_valid && pcrd_tile_ready) begin
      automatic int slot = pcrd_tile_data[IJ2_TMSG_SLOT_LSB+:8];
      automatic int nblocks = pcrd_tile_data[IJ2_TMSG_NBLK_LSB+:11];
      automatic int tile = pcrd_tile_data[IJ2_TMSG_TILE_LSB+:12];
      for (int k = 0; k < nblocks; k++) begin
        for (int beat = 0; beat <= layers; beat++) begin
          g_mem[1].u_mem.backdoor_write_word(record_addr(slot, k, beat),
                                             g_mem[0].u_mem.backdoor_read_word(
                                             record_addr(slot, k, beat)));
        end
      end
      if (pcrd_tile_data[IJ2_TMSG_MODE_LSB] == IJ2_TMSG_SIZE) begin
        sizings++;
        sized_tile = tile;
        size_start = cycle;
      end else begin
        if (hull_dump && tile == 0) dump_hulls(slot, nblocks);
        $fwrite(alloc_fd, "tile %0d\n", tile);
        for (int k = 0; k < nblocks; k++) begin
          for (int layer = 0; layer < layers; layer++) begin
            automatic
            logic [127:0]
            word = g_mem[0].u_mem.backdoor_read_word(
                record_addr(slot, k, layer + 1)
            );
            $fwrite(alloc_fd, "rec %0d %0d %0d %0d %08x\n", k, layer, word[31:0], word[63:32],
                    word[95:64]);
          end
        end
        tiles_emitted++;
        progress_cycle = cycle;
        $display("tb_pcrd_rate: tile %0d allocated after %0d sizing runs, cycle %0d", tile,
                 sizings, cycle);
        if (eot_cycle.exists(tile)) begin
          $display("tb_pcrd_rate: tile %0d allocation cycles %0d", tile, cycle - eot_cycle[tile]);
        end
        sizings = 0;
      end
    end
    for (int unit = 0; unit < 2; unit++) begin
      if (rst_n && ev_valid[unit] && ev_ready[unit]) begin
        events++;
        $display("tb_pcrd_rate: event %h from unit %0d", ev_data[unit], unit);

        // Check rate control's events, whose failures are all planted in bank 0, band 0, tile 0
        if (unit == 0) begin
          check(ev_data[unit][27:24] == 4'hF && ev_data[unit][63:58] inside {6'h1C, 6'h1D},
                $sformatf("rate control event %h, engine %0d and code %h, expected 15 and 1c or 1d",
                          ev_data[unit], ev_data[unit][27:24], ev_data[unit][63:58]));
          check(ev_data[unit][23] == 1'b0 && ev_data[unit][57:56] == 2'd0 &&
                (ev_data[unit][63:58] != 6'h1C || ev_data[unit][55:44] == 12'd0), $sformatf(
                "rate control event %h names bank %0d band %0d tile %0d, expected bank 0 band 0%s",
                ev_data[unit], ev_data[unit][23], ev_data[unit][57:56], ev_data[unit][55:44],
                ev_data[unit][63:58] == 6'h1C ? " tile 0" : ""));
        end
        if (ev_data[unit][IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] == IJ2_EVC_BUDGET_LOW) begin
          if (drop_held && low_events == 1) low_events++;
          check(int'(ev_data[unit][IJ2_EV_TILE_LSB+:12]) == low_events, $sformatf(
                "BUDGET_LOW event %h out of tile order, expected tile %0d", ev_data[unit],
                low_events));
          low_events++;
        end
        if (ev_data[unit][IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] == IJ2_EVC_PCRD_MERR &&
            ev_data[unit][IJ2_EV_DETAIL_LSB+:3] == 3'd6) begin
          stack_unc_events++;
          check(ev_data[unit][IJ2_EV_BLK_LSB+:IJ2_DESC_BLK_W] == 11'(upset_stack_k) &&
                ev_data[unit][IJ2_EV_RES_LSB+:3] == 3'(upset_stack_res) &&
                ev_data[unit][IJ2_EV_SB_LSB+:2] == 2'(upset_stack_sb) &&
                ev_data[unit][IJ2_EV_TILE_LSB+:12] == 12'd0 &&
                ev_data[unit][IJ2_EV_BAND_LSB+:2] == 2'd0, $sformatf(
                "hull stack event %h, expected block %0d res %0d sb %0d of tile 0", ev_data[unit],
                upset_stack_k, upset_stack_res, upset_stack_sb));
        end
        if (ev_data[unit][IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] == IJ2_EVC_PCRD_MERR &&
            ev_data[unit][IJ2_EV_DETAIL_LSB+:3] == 3'd7) begin
          summary_unc_events++;
          check(ev_data[unit][IJ2_EV_BLK_LSB+:IJ2_DESC_BLK_W] == 11'(upset_summary_k) &&
                ev_data[unit][IJ2_EV_RES_LSB+:3] == 3'(tile0_res[upset_summary_k]) &&
                ev_data[unit][IJ2_EV_SB_LSB+:2] == 2'(tile0_orient[upset_summary_k]) &&
                ev_data[unit][IJ2_EV_TILE_LSB+:12] == 12'd0 &&
                ev_data[unit][IJ2_EV_BAND_LSB+:2] == 2'd0, $sformatf(
                "block summary event %h, expected block %0d res %0d sb %0d of tile 0",
                ev_data[unit], upset_summary_k, tile0_res[upset_summary_k],
                tile0_orient[upset_summary_k]));
        end
        if (ev_data[unit][IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] == IJ2_EVC_PCRD_MERR &&
            ev_data[unit][IJ2_EV_DETAIL_LSB+:3] == 3'd4) begin
          header_events++;
          check(int'(ev_data[unit][IJ2_EV_BLK_LSB+:IJ2_DESC_BLK_W]) == header_lost &&
                ev_data[unit][IJ2_EV_RES_LSB+:3] == 3'(header_res) &&
                ev_data[unit][IJ2_EV_SB_LSB+:2] == 2'(header_orient) &&
                ev_data[unit][IJ2_EV_TILE_LSB+:12] == 12'd0, $sformatf(
                "hull header event %h, expected block %0d res %0d sb %0d of tile 0",
                ev_data[unit], header_lost, header_res, header_orient));
        end
        if (ev_data[unit][IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] == IJ2_EVC_PCRD_MERR &&
            ev_data[unit][IJ2_EV_DETAIL_LSB+:4] == 4'd9) begin
          beat_events++;
          check(unit == 0 && int'(ev_data[unit][IJ2_EV_BLK_LSB+:IJ2_DESC_BLK_W]) == beat_lost &&
                ev_data[unit][IJ2_EV_RES_LSB+:3] == 3'(beat_res) &&
                ev_data[unit][IJ2_EV_SB_LSB+:2] == 2'(beat_orient) &&
                ev_data[unit][IJ2_EV_TILE_LSB+:12] == 12'd0 &&
                ev_data[unit][IJ2_EV_BAND_LSB+:2] == 2'd0, $sformatf(
                "hull beat event %h, expected block %0d res %0d sb %0d of tile 0", ev_data[unit],
                beat_lost, beat_res, beat_orient));
        end
        if (ev_data[unit][IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] == IJ2_EVC_PCRD_MERR &&
            ev_data[unit][IJ2_EV_DETAIL_LSB+:4] == 4'd8) begin
          queue_events++;
          check(unit == 0 && int'(ev_data[unit][IJ2_EV_BLK_LSB+:IJ2_DESC_BLK_W]) == queue_lost &&
                ev_data[unit][IJ2_EV_RES_LSB+:3] == 3'(queue_res) &&
                ev_data[unit][IJ2_EV_SB_LSB+:2] == 2'(queue_orient) &&
                ev_data[unit][IJ2_EV_TILE_LSB+:12] == 12'd0 &&
                ev_data[unit][IJ2_EV_BAND_LSB+:2] == 2'd0, $sformatf(
                "pass-record queue event %h, expected block %0d res %0d sb %0d of tile 0",
                ev_data[unit], queue_lost, queue_res, queue_orient));
        end
        if (ev_data[unit][IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] == IJ2_EVC_PCRD_MERR &&
            ev_data[unit][IJ2_EV_DETAIL_LSB+:4] == 4'd10) begin
          bin_events++;
          check(unit == 0 && ev_data[unit][IJ2_EV_TILE_LSB+:12] == 12'd0, $sformatf(
                "histogram word event %h from unit %0d, expected tile 0", ev_data[unit], unit));
        end
        if (ev_data[unit][IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] == IJ2_EVC_PCRD_MERR &&
            ev_data[unit][IJ2_EV_DETAIL_LSB+:3] == 3'd5) begin
          record_events++;
          check(unit == 0 && ev_data[unit][IJ2_EV_TILE_LSB+:12] == 12'd0, $sformatf(
                "layer record event %h from unit %0d, expected tile 0", ev_data[unit], unit));
        end
        if (ev_data[unit][IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] == IJ2_EVC_PCRD_MERR &&
            (ev_data[unit][IJ2_EV_DETAIL_LSB+:4] == 4'd3 ||
             ev_data[unit][IJ2_EV_DETAIL_LSB+:4] == 4'd11 &&
             hull_lost.exists(int'(ev_data[unit][IJ2_EV_BLK_LSB+:IJ2_DESC_BLK_W])))) begin
          hull_fail_events++;
          check(hull_lost.exists(int'(ev_data[unit][IJ2_EV_BLK_LSB+:IJ2_DESC_BLK_W])), $sformatf(
                "hull write event names block %0d, expected one of %p",
                ev_data[unit][IJ2_EV_BLK_LSB+:IJ2_DESC_BLK_W], hull_lost));
        end
      end
    end
  end

  // count corrections by source
  always @(posedge clk) begin
    if (rst_n) begin
      stack_cor_count += int'(u_pcrd.stack_cor);
      summary_cor_count += int'(u_pcrd.summary_cor);
      stack_unc_count += int'(u_pcrd.u_hull.u_stack.rd_q && u_pcrd.u_hull.u_stack.dec_unc);
      summary_unc_count += int'(u_pcrd.u_alloc.u_run.u_pass.u_sum.rd_q &&
                                u_pcrd.u_alloc.u_run.u_pass.u_sum.dec_unc);
      hist_cor_count += int'(|u_pcrd.u_alloc.u_run.u_hist.ram_cor);
      hist_unc_count += int'(|u_pcrd.u_alloc.u_run.u_hist.ram_unc);
      vote_cor_count += int'(cor[0][IJ2_COR_VOTE]);
      vote_err_count[0] += int'(u_pcrd.u_ret.u_state_vote.err);
      vote_err_count[1] += int'(u_pcrd.u_ret.u_count_vote.err);
      vote_err_count[2] += int'(u_pcrd.u_hull.u_state_vote.err);
      vote_err_count[3] += int'(u_pcrd.u_hull.u_depth_vote.err);
      vote_err_count[4] += int'(u_pcrd.u_hull.u_rd.u_read_vote.err);
      vote_err_count[5] += int'(u_pcrd.u_hull.u_wr.u_write_vote.err);
      vote_err_count[6] += int'(u_pcrd.u_alloc.u_state_vote.err);
      vote_err_count[7] += int'(u_pcrd.u_alloc.u_control_vote.err);
      vote_err_count[8] += int'(u_pcrd.u_alloc.u_run.u_pass.u_issue_vote.err);
      vote_err_count[9] += int'(u_pcrd.u_alloc.u_run.u_pass.u_rec.u_write_vote.err);
      vote_err_count[10] += int'(u_pcrd.u_alloc.u_run.u_hist.u_control_vote.err);
    end
  end

  // Fill every word of the hull stack, block summary and histogram RAMs with a word that fails
  // its check, one flipped bit at even addresses and two at odd ones, as a power-up could leave
  // them. The paths follow the macro tiling of each RAM: the stack over three 128 x 64 macros,
  // the summaries over two 2,048 x 39 macros and each histogram RAM over four rows of 128 x 64.
  // The histogram is cleared after reset, so none of its words may be read as poisoned either.
  task automatic poison_rams();
    for (int word = 0; word < 128; word++) begin
      u_pcrd.u_hull.u_stack.u_stack.g_macro.g_row[0].g_col[0].g_kind.u_macro.mem_q[word] =
          word[0] ? 64'h3 : 64'h1;
      u_pcrd.u_hull.u_stack.u_stack.g_macro.g_row[0].g_col[1].g_kind.u_macro.mem_q[word] = '0;
      u_pcrd.u_hull.u_stack.u_stack.g_macro.g_row[0].g_col[2].g_kind.u_macro.mem_q[word] = '0;
    end
    for (int word = 0; word < 2048; word++) begin
      u_pcrd.u_alloc.u_run.u_pass.u_sum.u_block_ram.g_macro.g_row[0].g_col[0].g_kind.u_macro.mem_q[word] =
          word[0] ? 39'h3 : 39'h1;
      u_pcrd.u_alloc.u_run.u_pass.u_sum.u_block_ram.g_macro.g_row[0].g_col[1].g_kind.u_macro.mem_q[word] =
          '0;
    end
    $display("tb_pcrd_rate: every hull stack, summary and histogram word poisoned");
  endtask

  for (genvar ram = 0; ram < 4; ram++) begin : g_poison_ram
    for (genvar row = 0; row < 4; row++) begin : g_poison_row
      initial begin
        if ($test$plusargs("poison")) begin
          for (int word = 0; word < 128; word++) begin
            u_pcrd.u_alloc.u_run.u_hist.g_ram[ram].u_ram.u_ram.g_macro.g_row[row].g_col[0].g_kind.u_macro.mem_q[word] =
                word[0] ? 64'h3 : 64'h1;
          end
        end
      end
    end
  end

  // Flip bits of hull stack word 1 once the last pass of the block is pushed, so the word is
  // read before its header is written. The stack array is split over three macros of 64 bits,
  // and bits 64 up hold the vertex length, so a flip that is not corrected changes the records.
  task automatic upset_stack(int k, int bits);
    wait (u_pcrd.u_hull.state_q == u_pcrd.u_hull.S_P_NEXT &&
          u_pcrd.u_hull.job_q[u_pcrd.u_hull.JOB_K+:11] == 11'(k) &&
          u_pcrd.u_hull.pass_q + 7'd1 == u_pcrd.u_hull.npass);
    @(negedge clk);
    for (int b = 0; b < bits; b++) begin
      u_pcrd.u_hull.u_stack.u_stack.g_macro.g_row[0].g_col[1].g_kind.u_macro.mem_q[1][b] ^= 1'b1;
    end
    $display("tb_pcrd_rate: %0d bits of hull stack word 1 of block %0d flipped, cycle %0d", bits,
             k, cycle);
  endtask

  // flip segment count bits of a block summary before the first layer is searched
  task automatic upset_summary(int k, int bits);
    wait (u_pcrd.u_alloc.state_q == u_pcrd.u_alloc.A_HIST);
    @(negedge clk);
    for (int b = 0; b < bits; b++) begin
      u_pcrd.u_alloc.u_run.u_pass.u_sum.u_block_ram.g_macro.g_row[0].g_col[0].g_kind.u_macro.mem_q[k][b] ^=
          1'b1;
    end
    $display("tb_pcrd_rate: %0d bits of the summary of block %0d flipped, cycle %0d", bits, k,
             cycle);
  endtask

  // flip one copy of every voter while it is in use, one voter a cycle
  task automatic upset_votes();
    wait (u_pcrd.u_ret.wr_state_q == u_pcrd.u_ret.ST_W);
    @(negedge clk);
    u_pcrd.u_ret.u_state_vote.copy_a_q[0] ^= 1'b1;
    @(negedge clk);
    u_pcrd.u_ret.u_count_vote.copy_b_q[0] ^= 1'b1;
    wait (u_pcrd.u_hull.state_q == u_pcrd.u_hull.S_P_SHIFT);
    @(negedge clk);
    u_pcrd.u_hull.u_state_vote.copy_b_q[1] ^= 1'b1;
    @(negedge clk);
    u_pcrd.u_hull.u_depth_vote.copy_c_q[3] ^= 1'b1;
    @(negedge clk);
    u_pcrd.u_hull.u_rd.u_read_vote.copy_a_q[2] ^= 1'b1;
    @(negedge clk);
    u_pcrd.u_hull.u_wr.u_write_vote.copy_b_q[4] ^= 1'b1;
    wait (u_pcrd.u_alloc.state_q == u_pcrd.u_alloc.A_HIST);
    @(negedge clk);
    u_pcrd.u_alloc.u_state_vote.copy_c_q[2] ^= 1'b1;
    @(negedge clk);
    u_pcrd.u_alloc.u_control_vote.copy_a_q[9] ^= 1'b1;
    repeat (20) @(negedge clk);
    u_pcrd.u_alloc.u_run.u_pass.u_issue_vote.copy_a_q[14] ^= 1'b1;
    wait (u_pcrd.u_alloc.state_q == u_pcrd.u_alloc.A_WALK);
    repeat (20) @(negedge clk);
    u_pcrd.u_alloc.u_run.u_hist.u_control_vote.copy_b_q[0] ^= 1'b1;
    wait (u_pcrd.u_alloc.state_q == u_pcrd.u_alloc.A_FILL &&
          u_pcrd.u_alloc.u_run.u_pass.u_rec.wr_aw_done_q);
    @(negedge clk);
    u_pcrd.u_alloc.u_run.u_pass.u_rec.u_write_vote.copy_c_q[0] ^= 1'b1;
    $display("tb_pcrd_rate: one copy of every voter flipped, cycle %0d", cycle);
  endtask

  // Flip two bits of the first segment beat of block k as it enters the hull write queue, after
  // its header, which promises that segment, has gone in ahead of it.
  task automatic upset_beat(int k);
    automatic int slot;
    @(negedge clk);
    while (!(u_pcrd.u_hull.state_q == u_pcrd.u_hull.S_O_PUSH &&
             u_pcrd.u_hull.job_q[u_pcrd.u_hull.JOB_K+:11] == 11'(k) &&
             u_pcrd.u_hull.out_index_q == 8'd1 && u_pcrd.u_hull.wq_in_ready)) begin
      @(negedge clk);
    end
    slot = int'(u_pcrd.u_hull.u_wr.u_hull_fifo.wr_ptr_q);
    @(negedge clk);
    u_pcrd.u_hull.u_wr.u_hull_fifo.store_q[slot][0] ^= 1'b1;
    u_pcrd.u_hull.u_wr.u_hull_fifo.store_q[slot][1] ^= 1'b1;
    $display("tb_pcrd_rate: two bits of the first hull segment beat of block %0d flipped, cycle %0d",
             k, cycle);
  endtask

  // Flip two bits of the first pass record of block k once it is in the pass-record queue, so
  // the word cannot be corrected when the builder takes it.
  task automatic upset_queue(int k);
    automatic int slot;
    @(negedge clk);
    while (!(u_pcrd.u_hull.u_rd.u_pass_fifo.in_valid && u_pcrd.u_hull.u_rd.u_pass_fifo.in_ready &&
             u_pcrd.u_hull.state_q != u_pcrd.u_hull.S_IDLE &&
             u_pcrd.u_hull.job_q[u_pcrd.u_hull.JOB_K+:11] == 11'(k))) begin
      @(negedge clk);
    end
    slot = int'(u_pcrd.u_hull.u_rd.u_pass_fifo.wr_ptr_q);
    @(negedge clk);
    u_pcrd.u_hull.u_rd.u_pass_fifo.store_q[slot][1:0] ^= 2'b11;
    $display("tb_pcrd_rate: two bits of the first pass record of block %0d flipped in its queue, cycle %0d",
             k, cycle);
  endtask

  // Hold every write response from the start of block failing, and release them as the header
  // of block logged, whose pass records are lost, enters the write queue. The first failed
  // response then arrives in the cycle of that header's event.
  task automatic collide_events(int failing, int logged);
    wait (u_pcrd.u_hull.state_q == u_pcrd.u_hull.S_SETUP1 &&
          u_pcrd.u_hull.job_q[u_pcrd.u_hull.JOB_K+:11] == 11'(failing));
    g_mem[0].u_mem.write_latency = 1000000;
    g_mem[0].u_mem.gap_pct = 0;
    $display("tb_pcrd_rate: write responses held from block %0d, cycle %0d", failing, cycle);

    // let the responses ahead of the first failed one go once block logged starts
    wait (u_pcrd.u_hull.state_q == u_pcrd.u_hull.S_SETUP1 &&
          u_pcrd.u_hull.job_q[u_pcrd.u_hull.JOB_K+:11] == 11'(logged));
    @(negedge clk);
    foreach (g_mem[0].u_mem.bresp_q[i]) begin
      if (g_mem[0].u_mem.bresp_q[i].err) break;
      g_mem[0].u_mem.bresp_q[i].due = 0;
    end
    @(negedge clk);
    while (!(u_pcrd.u_hull.state_d == u_pcrd.u_hull.S_O_HDR &&
             u_pcrd.u_hull.state_q != u_pcrd.u_hull.S_O_HDR &&
             u_pcrd.u_hull.job_q[u_pcrd.u_hull.JOB_K+:11] == 11'(logged))) begin
      @(negedge clk);
    end
    foreach (g_mem[0].u_mem.bresp_q[i]) g_mem[0].u_mem.bresp_q[i].due = 0;
    g_mem[0].u_mem.write_latency = 40;
    $display("tb_pcrd_rate: %0d write responses released with the header of block %0d, cycle %0d",
             g_mem[0].u_mem.bresp_q.size(), logged, cycle);
  endtask

  // Fail the first write of the layer 0 record of block k once the first layer is committed.
  task automatic fail_record_once(int k);
    automatic logic [31:0] addr = record_addr(0, k, 1);
    wait (u_pcrd.u_alloc.state_q == u_pcrd.u_alloc.A_FILL);
    g_mem[0].u_mem.add_write_error(addr, addr + 32'd15);
    $display("tb_pcrd_rate: the layer 0 record write of block %0d fails once, cycle %0d", k, cycle);
    @(posedge clk);
    while (!(b_valid[0] && b_err[0])) @(posedge clk);
    g_mem[0].u_mem.clear_errors();

    // leave the failed beat holding every pass of the block
    g_mem[0].u_mem.backdoor_write_word(addr, {32'd0, tile0_crc[k], 32'(tile0_len[k]),
                                              32'(tile0_npass[k])});
    $display("tb_pcrd_rate: the failed record of block %0d left claiming %0d passes, cycle %0d", k,
             tile0_npass[k], cycle);
  endtask

  // Once tile 0 has left the hull builder, leave the unwritten hull header of block k claiming
  // one segment that holds every pass of the block, as an undefined location may.
  task automatic plant_header(int k);
    automatic logic [31:0] addr = SLOT_BASE + HULL_OFF + (32'(k) << 11);
    wait (u_pcrd.u_hull.tq_in_valid && u_pcrd.u_hull.tq_in_ready);
    @(negedge clk);
    g_mem[0].u_mem.backdoor_write_word(addr, {32'd0, tile0_crc[k], 12'd0, 20'(tile0_len[k]),
                                              16'd0, 8'(tile0_npass[k]), 8'd1});
    g_mem[0].u_mem.backdoor_write_word(addr + 32'd16, {12'd0, 20'(tile0_len[k]), 8'd200,
                                                       16'hFFFF, 1'b0, 7'(tile0_npass[k]),
                                                       tile0_crc[k], 12'd0,
                                                       20'(tile0_len[k])});
    $display("tb_pcrd_rate: unwritten hull header of block %0d left claiming %0d passes, cycle %0d",
             k, tile0_npass[k], cycle);
  endtask

  // Flip two bits of one histogram word after the first histogram pass, so the walk reads it
  // uncorrectable.
  task automatic upset_bin();
    wait (u_pcrd.u_alloc.state_q == u_pcrd.u_alloc.A_DRAIN);
    @(negedge clk);
    u_pcrd.u_alloc.u_run.u_hist.g_ram[0].u_ram.u_ram.g_macro.g_row[0].g_col[0].g_kind.u_macro.mem_q[0] ^=
        64'h3;
    $display("tb_pcrd_rate: two bits of histogram word 0 flipped, cycle %0d", cycle);
  endtask

  // Make the first hull segment beat of block k of tile 0 unreadable in the search of one sizing
  // run only.
  task automatic lose_run_beat(int k, int run);
    automatic logic [31:0] addr = SLOT_BASE + HULL_OFF + (32'(k) << 11) + 32'd16;
    repeat (run - 1) begin
      while (u_pcrd.u_alloc.state_q != u_pcrd.u_alloc.A_MEASURE) @(posedge clk);
      @(posedge clk);
    end
    while (u_pcrd.u_alloc.state_q != u_pcrd.u_alloc.A_HIST) @(posedge clk);
    g_mem[0].u_mem.add_read_error(addr, addr + 32'd15);
    $fwrite(alloc_fd, "lostrun %0d %0d\n", k, run);
    $display("tb_pcrd_rate: hull beat of block %0d unreadable in sizing run %0d, cycle %0d", k, run,
             cycle);
    while (u_pcrd.u_alloc.state_q != u_pcrd.u_alloc.A_MEASURE) @(posedge clk);
    g_mem[0].u_mem.clear_errors();
  endtask

  // Make the first hull segment beat of block k of tile 0 unreadable during a fill pass whose
  // records are sent unmeasured, if tile 0 reaches one.
  task automatic lose_final_beat(int k);
    automatic logic [31:0] addr = SLOT_BASE + HULL_OFF + (32'(k) << 11) + 32'd16;
    while (tiles_emitted == 0 && u_pcrd.u_alloc.state_q != u_pcrd.u_alloc.A_AGAIN) @(posedge clk);
    if (tiles_emitted != 0) begin
      $display("tb_pcrd_rate: tile 0 sent without a fill of unmeasured records, cycle %0d", cycle);
    end else begin
      g_mem[0].u_mem.add_read_error(addr, addr + 32'd15);
      $fwrite(alloc_fd, "lostfinal %0d\n", k);
      $display("tb_pcrd_rate: hull beat of block %0d unreadable from cycle %0d", k, cycle);
      while (u_pcrd.u_alloc.state_q != u_pcrd.u_alloc.A_FILL) @(posedge clk);
      while (u_pcrd.u_alloc.state_q == u_pcrd.u_alloc.A_FILL) @(posedge clk);
      g_mem[0].u_mem.clear_errors();
    end
  endtask

  // Make hull segment beat seg of block k of tile 0 unreadable in every pass until tile 0 is out.
  task automatic lose_beat_always(int k, int seg);
    automatic logic [31:0] addr = SLOT_BASE + HULL_OFF + (32'(k) << 11) + 32'(16 + 16 * seg);
    g_mem[0].u_mem.add_read_error(addr, addr + 32'd15);
    $display("tb_pcrd_rate: hull segment %0d of block %0d unreadable until tile 0 is out", seg, k);
    while (tiles_emitted == 0) @(posedge clk);
    g_mem[0].u_mem.clear_errors();
  endtask

  // Hold the unit's events until every tile is out, so that the later BUDGET_LOW events find the
  // event queues full. The hold also ends once no retirement or tile has moved for
  // HOLD_STALL_CYCLES, several times the allocation of a starved tile, because an allocator
  // that waits for room would otherwise only end at the watchdog.
  task automatic hold_events();
    ev_ready[0] = 1'b0;
    $display("tb_pcrd_rate: rate control events held, cycle %0d", cycle);
    @(posedge clk);
    while (!(tiles_total > 0 && tiles_emitted == tiles_total) &&
           cycle - progress_cycle < HOLD_STALL_CYCLES) begin
      @(posedge clk);
    end
    check(tiles_total > 0 && tiles_emitted == tiles_total, $sformatf(
          "%0d tiles out while the events were held, expected every tile", tiles_emitted));
    check(events == 0, $sformatf("%0d events passed while held", events));

    // Damage the second entry of the unit's queue, so that it is dropped and counted.
    @(negedge clk);
    if (drop_held) begin
      u_pcrd.u_ev_fifo.store_q[u_pcrd.u_ev_fifo.rd_ptr_q+1'b1][1:0] ^= 2'b11;
      $display("tb_pcrd_rate: two bits of the second held event flipped, cycle %0d", cycle);
    end
    ev_ready[0] = 1'b1;
    $display("tb_pcrd_rate: events released after %0d tiles, cycle %0d", tiles_emitted, cycle);
  endtask

  task automatic send_ret(logic [IJ2_RET_W-1:0] item);
    disp_ret_data  <= item;
    disp_ret_valid <= 1'b1;

    @(negedge clk);
    while (!disp_ret_ready) @(negedge clk);
    @(posedge clk);
    disp_ret_valid <= 1'b0;
    progress_cycle = cycle;

    // Return at the falling edge. When the next retirement set the valid again in the same time
    // step, the second simulator kept the earlier assignment and dropped that retirement.
    @(negedge clk);
  endtask

  // send an end-of-tile token and note when it was taken
  task automatic send_eot(logic [IJ2_RET_W-1:0] item);
    send_ret(item);
    eot_cycle[int'(item[IJ2_DESC_TILE_LSB+:12])] = cycle;
  endtask

  initial begin
    int fd;
    string line;
    string name;
    string text;
    int width, height, levels, prog, sop, eph, tiles_sent, tiling, voters_once;
    int rate[8];
    int index, tx, ty, nblocks, k, res, orient, mb, zbp, npass, length, distortion, pass_index;
    logic [31:0] crc;
    logic [IJ2_RET_W-1:0] tile_item;
    logic [31:0] pass_base;
    if (!$value$plusargs("case=%s", name)) name = "three_layers";
    fd = $fopen({name, ".txt"}, "r");
    alloc_fd = $fopen({name, ".alloc"}, "w");
    if (fd == 0 || alloc_fd == 0) begin
      $display("0 passed, 1 failed");
      $fatal(1, "tb_pcrd_rate: cannot open the files of %s", name);
    end
    cfg_glb[IJ2_GLB_SLOT_BASE_LSB+:32] = SLOT_BASE;
    cfg_glb[IJ2_GLB_SLOT_LOG2_LSB+:5]  = SLOT_LOG2;
    cfg_glb[IJ2_GLB_REC_OFF_LSB+:32]   = REC_OFF;
    cfg_glb[IJ2_GLB_HULL_OFF_LSB+:32]  = HULL_OFF;
    if ($test$plusargs("poison")) poison_rams();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    tile_item  = '0;
    tiles_sent = 0;
    while ($fgets(
        line, fd
    )) begin
      rate = '{0, 0, 0, 0, 0, 0, 0, 0};
      if ($sscanf(
              line,
              "config %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
              width,
              height,
              levels,
              layers,
              prog,
              sop,
              eph,
              rate[0],
              rate[1],
              rate[2],
              rate[3],
              rate[4],
              rate[5],
              rate[6],
              rate[7]
          ) == 15) begin
        automatic logic [IJ2_CFG_W-1:0] cfg = '0;
        cfg[IJ2_CFG_WIDTH_LSB+:15] = 15'(width);
        cfg[IJ2_CFG_HEIGHT_LSB+:15] = 15'(height);
        cfg[IJ2_CFG_LEVELS_LSB+:3] = 3'(levels);
        cfg[IJ2_CFG_LAYERS_LSB+:4] = 4'(layers);
        cfg[IJ2_CFG_PROG_LSB] = prog[0];
        cfg[IJ2_CFG_SOP_LSB] = sop[0];
        cfg[IJ2_CFG_EPH_LSB] = eph[0];
        for (int l = 0; l < 8; l++) cfg[IJ2_CFG_RATE_LSB+16*l+:16] = 16'(rate[l]);
        cfg_frame[0+:IJ2_CFG_W] = cfg;
        $display("tb_pcrd_rate: %s, %0dx%0d, %0d levels, %0d layers, rates %p", name, width,
                 height, levels, layers, rate);
      end else if ($sscanf(line, "tiling %d", tiling) == 1) begin
        cfg_frame[IJ2_CFG_TILE_LSB+:2] = 2'(tiling);
        $display("tb_pcrd_rate: tiles of %0d samples", 256 << tiling);
      end else if ($sscanf(line, "herr %d", k) == 1) begin
        pass_base = SLOT_BASE + (32'(index % SLOTS) << SLOT_LOG2) + HULL_OFF + (32'(k) << 11);
        g_mem[0].u_mem.add_write_error(pass_base, pass_base + 32'd2047);
        hull_lost[k] = 1;
        $display("tb_pcrd_rate: hull writes of block %0d fail", k);
      end else if ($sscanf(line, "hdrwerr %d", header_write_lost) == 1) begin
        pass_base = SLOT_BASE + (32'(index % SLOTS) << SLOT_LOG2) + HULL_OFF +
            (32'(header_write_lost) << 11);
        g_mem[0].u_mem.add_write_error(pass_base, pass_base + 32'd15);
        hull_lost[header_write_lost] = 1;
        fork
          plant_header(header_write_lost);
        join_none
        $display("tb_pcrd_rate: hull header of block %0d cannot be written", header_write_lost);
      end else if ($sscanf(line, "hdrerr %d %d %d", k, res, orient) == 3) begin
        pass_base = SLOT_BASE + (32'(index % SLOTS) << SLOT_LOG2) + HULL_OFF + (32'(k) << 11);
        g_mem[0].u_mem.add_read_error(pass_base, pass_base + 32'd15);
        header_lost = k;
        header_res = res;
        header_orient = orient;
        $display("tb_pcrd_rate: hull header of block %0d cannot be read", k);
      end else if ($sscanf(line, "beaterr %d %d %d", beat_lost, beat_res, beat_orient) == 3) begin
        fork
          upset_beat(beat_lost);
        join_none
      end else if ($sscanf(line, "queueerr %d %d %d", queue_lost, queue_res, queue_orient) == 3) begin
        fork
          upset_queue(queue_lost);
        join_none
      end else if ($sscanf(line, "hull_bursts %d", hull_bursts) == 1) begin
        $display("tb_pcrd_rate: %0d failed hull bursts expected", hull_bursts);
      end else if ($sscanf(line, "hull_events_lost %d", hull_events_lost) == 1) begin
        $display("tb_pcrd_rate: %0d hull events expected to be lost while held", hull_events_lost);
      end else if ($sscanf(line, "collide %d %d", collide_failing, collide_logged) == 2) begin
        fork
          collide_events(collide_failing, collide_logged);
        join_none
      end else if (line == "hulldump\n") begin
        hull_dump = 1;
      end else if ($sscanf(line, "rerr %d %d", k, npass) == 2) begin
        pass_base = SLOT_BASE + (32'(index % SLOTS) << SLOT_LOG2) + REC_OFF + (32'(k) << 11) + 16;
        g_mem[0].u_mem.add_read_error(pass_base, pass_base + 32'(16 * npass) - 1);
        $display("tb_pcrd_rate: pass records of block %0d are lost", k);
      end else if ($sscanf(line, "upset %d %d %d %d %d", upset_bits, upset_stack_k,
                           upset_stack_res, upset_stack_sb, upset_summary_k) == 5) begin
        fork
          upset_stack(upset_stack_k, upset_bits);
          upset_summary(upset_summary_k, upset_bits);
          if (upset_bits == 1) upset_votes();
        join_none
      end else if ($sscanf(line, "recerr %d", record_lost) == 1) begin
        fork
          fail_record_once(record_lost);
        join_none
      end else if (line == "binerr\n") begin
        bin_lost = 1;
        fork
          upset_bin();
        join_none
      end else if ($sscanf(line, "bias %d %d %d", bias_run, bias_layer, bias_bytes) == 3) begin
        size_bias[bias_run * 8 + bias_layer] = bias_bytes;
        $display("tb_pcrd_rate: sizing run %0d of tile 0 sees layer %0d %0d bytes off", bias_run,
                 bias_layer, bias_bytes);
      end else if ($sscanf(line, "runerr %d %d", run_lost_k, run_lost_n) == 2) begin
        fork
          lose_run_beat(run_lost_k, run_lost_n);
        join_none
      end else if ($sscanf(line, "alwayserr %d %d", always_lost_k, always_lost_seg) == 2) begin
        fork
          lose_beat_always(always_lost_k, always_lost_seg);
        join_none
      end else if ($sscanf(line, "finalerr %d", final_lost) == 1) begin
        fork
          lose_final_beat(final_lost);
        join_none
      end else if ($sscanf(line, "realloc %d", realloc_k) == 1) begin
        $display("tb_pcrd_rate: block %0d of tile 0 gets zero passes after the tile", realloc_k);
      end else if (line == "drop_held\n") begin
        drop_held = 1;
      end else if (line == "hold_events\n") begin
        fork
          hold_events();
        join_none
      end else if ($sscanf(line, "events %d", events_expected) == 1) begin
        $display("tb_pcrd_rate: %0d budget events expected", events_expected);
      end else if ($sscanf(line, "tile %d %d %d %d", index, tx, ty, nblocks) == 4) begin
        if (index > 0) send_eot(tile_item);
        tile_item = '0;
        tile_item[IJ2_DESC_KIND_LSB] = IJ2_KIND_EOT;
        tile_item[IJ2_DESC_TILE_LSB+:IJ2_TILE_W] = {6'(ty), 6'(tx), 12'(index)};
        tile_item[IJ2_DESC_SLOT_LSB+:8] = 8'(index % SLOTS);
        tile_item[IJ2_DESC_BLK_LSB+:11] = 11'(nblocks);
        tiles_sent++;
      end else if ($sscanf(
              line, "blk %d %d %d %d %d %d %d %h", k, res, orient, mb, zbp, npass, length, crc
          ) == 8) begin
        pass_index = 0;
        pass_base  = SLOT_BASE + (32'(index % SLOTS) << SLOT_LOG2) + REC_OFF + (32'(k) << 11) + 16;
        if (index == 0) begin
          tile0_res[k] = res;
          tile0_orient[k] = orient;
          tile0_npass[k] = npass;
          tile0_len[k] = length;
          tile0_crc[k] = crc;
        end
        begin
          automatic logic [IJ2_RET_W-1:0] item = tile_item;
          item[IJ2_DESC_KIND_LSB] = IJ2_KIND_BLOCK;
          item[IJ2_DESC_RES_LSB+:3] = 3'(res);
          item[IJ2_DESC_SB_LSB+:2] = 2'(orient);
          item[IJ2_DESC_BLK_LSB+:11] = 11'(k);
          item[IJ2_DESC_MB_LSB+:5] = 5'(mb);
          item[IJ2_DESC_ZBP_LSB+:5] = 5'(zbp);
          item[IJ2_RET_NPASS_LSB+:7] = 7'(npass);
          item[IJ2_RET_LEN_LSB+:20] = 20'(length);
          item[IJ2_RET_CRC_LSB+:32] = crc;
          // pass records go to memory before the block retires
          for (int p = 0; p < npass; p++) begin
            void'($fgets(line, fd));
            void'($sscanf(line, "pass %d %d %h", length, distortion, crc));
            g_mem[0].u_mem.backdoor_write_word(pass_base + 32'(16 * p), {
                                               32'd0, crc, 32'(distortion), 32'(length)});
          end
          send_ret(item);
        end
      end
    end
    send_eot(tile_item);
    tiles_total = tiles_sent;
    $fclose(fd);

    // Zero a block of tile 0 once the tile is out, then have the tile allocated again.
    if (realloc_k >= 0) begin
      automatic logic [IJ2_DESC_W-1:0] desc = '0;
      while (tiles_emitted < 1) @(negedge clk);
      desc[IJ2_DESC_KIND_LSB] = IJ2_KIND_BLOCK;
      desc[IJ2_DESC_RES_LSB+:3] = 3'(tile0_res[realloc_k]);
      desc[IJ2_DESC_SB_LSB+:2] = 2'(tile0_orient[realloc_k]);
      desc[IJ2_DESC_BLK_LSB+:11] = 11'(realloc_k);
      cs_zero_data  <= desc;
      cs_zero_valid <= 1'b1;
      @(negedge clk);
      while (!cs_zero_ready) @(negedge clk);
      @(posedge clk);
      cs_zero_valid <= 1'b0;
      while (!pcrd_zero_done) @(negedge clk);
      $display("tb_pcrd_rate: block %0d rewritten with zero passes, cycle %0d", realloc_k, cycle);
      cs_realloc_data  <= desc;
      cs_realloc_valid <= 1'b1;
      @(negedge clk);
      while (!cs_realloc_ready) @(negedge clk);
      @(posedge clk);
      cs_realloc_valid <= 1'b0;
      eot_cycle[0] = cycle;
      tiles_sent++;
    end

    while (tiles_emitted < tiles_sent) @(posedge clk);
    repeat (200) @(posedge clk);

    // the void record list as tier-2 last saw it
    for (int entry = 0; entry < IJ2_VOID_N; entry++) begin
      automatic logic [IJ2_VOID_ENTRY_W-1:0] word = pcrd_void_list[entry*IJ2_VOID_ENTRY_W+:
          IJ2_VOID_ENTRY_W];
      if (word[IJ2_VOID_VALID]) begin
        $fwrite(alloc_fd, "void %0d %0d %0d %0d\n", word[IJ2_VOID_SLOT_LSB+:8],
                word[IJ2_VOID_K_LSB+:11], word[IJ2_VOID_ALLOC], word[IJ2_VOID_ZBP_LSB+:5]);
      end
    end
    for (int slot = 0; slot < IJ2_VOID_SLOTS; slot++) begin
      if (pcrd_void_list[IJ2_VOID_TILE_LSB+slot]) $fwrite(alloc_fd, "voided %0d\n", slot);
    end
    $fclose(alloc_fd);
    check(events == events_expected, $sformatf("%0d events, expected %0d", events, events_expected
          ));

    // corrections and losses of the upsets
    $display("tb_pcrd_rate: corrected words: hull stack %0d, summary %0d, voters %0d (%p)",
             stack_cor_count, summary_cor_count, vote_cor_count, vote_err_count);
    check((stack_cor_count > 0) == (upset_bits == 1) &&
          (summary_cor_count > 0) == (upset_bits == 1), $sformatf(
          "corrected memory words %0d and %0d after %0d-bit upsets", stack_cor_count,
          summary_cor_count, upset_bits));
    voters_once = 0;
    foreach (vote_err_count[voter]) voters_once += int'(vote_err_count[voter] == 1);
    check(vote_err_count.sum() == voters_once && voters_once == (upset_bits == 1 ? VOTERS : 0) &&
          vote_cor_count == voters_once, $sformatf(
          "voter corrections %p, %0d counted", vote_err_count, vote_cor_count));
    $display("tb_pcrd_rate: uncorrectable words read: hull stack %0d, summary %0d, histogram %0d",
             stack_unc_count, summary_unc_count, hist_unc_count);
    check(hist_cor_count == 0, $sformatf("%0d corrected histogram words", hist_cor_count));
    if (upset_bits == 0 && !bin_lost) begin
      check(stack_unc_count == 0 && summary_unc_count == 0 && hist_unc_count == 0, $sformatf(
            "uncorrectable words read without an upset: hull stack %0d, summary %0d, histogram %0d",
            stack_unc_count, summary_unc_count, hist_unc_count));
    end
    check(stack_unc_events == (upset_bits == 2 ? 1 : 0) &&
          summary_unc_events == (upset_bits == 2 ? 1 : 0), $sformatf(
          "%0d hull stack and %0d summary losses logged after %0d-bit upsets", stack_unc_events,
          summary_unc_events, upset_bits));
    check(int'(u_pcrd.ev_dropped_q) == (drop_held ? 1 : 0), $sformatf(
          "%0d damaged events dropped by the unit's queue", u_pcrd.ev_dropped_q));
    check(bin_events == (bin_lost ? 1 : 0), $sformatf(
          "%0d uncorrectable histogram words logged", bin_events));
    check(record_events == (record_lost >= 0 ? 1 : 0), $sformatf(
          "%0d layer record write errors logged, block %0d", record_events, record_lost));
    if (realloc_k >= 0) begin
      automatic logic [127:0] word = g_mem[0].u_mem.backdoor_read_word(record_addr(0, realloc_k, 0));
      check(word[15:8] == 8'd0 && word[16], $sformatf(
            "allocation word %h of the zeroed block %0d", word[31:0], realloc_k));
    end
    check(header_events == (header_lost >= 0 ? 1 : 0), $sformatf(
          "%0d hull header losses logged, block %0d", header_events, header_lost));
    check(beat_events == (beat_lost >= 0 ? 1 : 0), $sformatf(
          "%0d damaged hull beats logged, block %0d", beat_events, beat_lost));
    check(queue_events == (queue_lost >= 0 ? 1 : 0), $sformatf(
          "%0d damaged pass-record queue words logged, block %0d", queue_events, queue_lost));
    check(hull_fail_events + hull_events_lost == hull_bursts, $sformatf(
          "%0d failed hull bursts logged and %0d counted as lost, expected %0d in all",
          hull_fail_events, hull_events_lost, hull_bursts));
    check(int'(u_pcrd.u_hull.u_out.ev_lost_q) == hull_events_lost, $sformatf(
          "%0d hull events counted as lost, expected %0d", u_pcrd.u_hull.u_out.ev_lost_q,
          hull_events_lost));
    $display("tb_pcrd_rate: %s done in %0d cycles", name, cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_pcrd_rate failed");
    $finish;
  end

endmodule
