// Rate allocation unit testbench

module tb_pcrd;

  `include "ij2_defs.vh"

  localparam int CLK_HALF = 1;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam logic [31:0] SLOT_BASE = 32'h1000_0000;
  localparam int SLOT_LOG2 = 22;
  localparam logic [31:0] REC_OFF = 32'h0010_0000;
  localparam int BACKLOG_TILES = 40;
  localparam int BACKLOG_SLOT = 20;
  localparam int LOSSY_TILES = 24;
  localparam int LOSSY_BLOCKS = 4;
  localparam int LOSSY_SLOT = 100;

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
  logic cs_reenc_valid = 1'b0;
  logic cs_reenc_ready = 1'b0;
  logic [IJ2_DESC_W-1:0] cs_reenc_data = '0;
  logic cs_zero_valid = 1'b0;
  logic cs_zero_ready;
  logic [IJ2_DESC_W-1:0] cs_zero_data = '0;
  logic pcrd_zero_done;

  // void record list: four entries of {alloc, valid, slot, block, zbp}, then one flag per slot,
  // cleared by a freed slot
  localparam int VOID_ENTRIES = 4;
  localparam int VOID_ENTRY_W = 26;
  localparam int VOID_FLAG_LSB = VOID_ENTRIES * VOID_ENTRY_W;
  logic cs_free_valid = 1'b0;
  logic [7:0] cs_free_slot = '0;
  logic [IJ2_VOID_W-1:0] pcrd_void_list;
  logic cs_realloc_valid = 1'b0;
  logic cs_realloc_ready;
  logic [IJ2_DESC_W-1:0] cs_realloc_data = '0;
  logic pcrd_tile_valid;
  logic pcrd_tile_ready = 1'b0;
  logic [IJ2_TMSG_W-1:0] pcrd_tile_data;
  logic t2_size_valid = 1'b0;
  logic [31:0] t2_size_bytes = '0;
  logic mem_ar_valid;
  logic mem_ar_ready;
  logic [31:0] mem_ar_addr;
  logic [3:0] mem_ar_len;
  logic mem_r_valid;
  logic [127:0] mem_r_data;
  logic mem_r_last;
  logic mem_r_err;
  logic mem_aw_valid;
  logic mem_aw_ready;
  logic [31:0] mem_aw_addr;
  logic [3:0] mem_aw_len;
  logic mem_w_valid;
  logic mem_w_ready;
  logic [127:0] mem_w_data;
  logic [15:0] mem_w_strb;
  logic mem_w_last;
  logic mem_b_valid;
  logic mem_b_err;
  logic ev_valid;
  logic ev_ready = 1'b1;
  logic [IJ2_EV_W-1:0] ev_data;
  logic [IJ2_NCOR-1:0] cor;

  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  typedef struct {
    bit bank;
    int band;
    int tile;
    int slot;
    int k;
    int res;
    int sb;
    int zbp;
    int mb;
    bit zero;
    int npass;
    int len;
    logic [31:0] crc;
    bit hit_error;
    bit listed;
  } block_t;

  block_t blocks[$];
  logic [IJ2_TMSG_W-1:0] tiles_expected[$];
  int tiles_seen = 0;
  int events_seen = 0;
  int events_expected = 0;
  bit transient_error = 1'b0;
  int failures_left = 0;
  int merr_details[$];
  int transient_k = -1;
  bit hold_tiles = 1'b0;
  bit lossy_phase = 1'b0;
  int budget_low_seen = 0;

  // bank, band and tile of each PCRD_MERR still to come, in order, and the lossy tiles
  logic [14:0] merr_sources[$];
  int lossy_first = 0;
  int last_low_tile = -1;

  always #CLK_HALF clk = ~clk;

  ij2_pcrd dut (.*);

  ij2_client_mem #(
      .READ_LATENCY(20),
      .WRITE_LATENCY(30),
      .SEED(7)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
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
      .mem_w_strb(mem_w_strb),
      .mem_w_last(mem_w_last),
      .mem_b_valid(mem_b_valid),
      .mem_b_err(mem_b_err)
  );

  // cycle count and watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("tb_pcrd: watchdog expired at cycle %0d", cycle);
      failed++;
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end
  end

  // corrections reported by the unit
  int memory_cor_count = 0;
  int vote_cor_count = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      memory_cor_count += int'(cor[IJ2_COR_T2]);
      vote_cor_count += int'(cor[IJ2_COR_VOTE]);
    end
  end

  // flip one copy of each record writer voter while a record is written
  task automatic upset_writer_votes();
    wait (dut.u_ret.wr_state_q == dut.u_ret.ST_W);
    @(negedge clk);
    dut.u_ret.u_state_vote.copy_b_q[1] ^= 1'b1;
    @(negedge clk);
    @(negedge clk);
    dut.u_ret.u_count_vote.copy_c_q[0] ^= 1'b1;
  endtask

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_pcrd: %s", what);
    end
  endfunction

  // expect events of one block, each naming the block's bank, band and tile
  function automatic void expect_events(int count, bit bank, int band, int tile);
    events_expected += count;
    for (int i = 0; i < count; i++) merr_sources.push_back({bank, 2'(band), 12'(tile)});
  endfunction

  // settings of one bank
  function automatic void set_bank(int bank, int layers, int rates[8]);
    logic [IJ2_CFG_W-1:0] cfg = '0;
    cfg[IJ2_CFG_LAYERS_LSB+:4] = 4'(layers);
    for (int l = 0; l < 8; l++) cfg[IJ2_CFG_RATE_LSB+16*l+:16] = 16'(rates[l]);
    cfg_frame[bank*IJ2_CFG_W+:IJ2_CFG_W] = cfg;
  endfunction

  function automatic logic [31:0] record_addr(int slot, int k);
    return SLOT_BASE + (32'(slot) << SLOT_LOG2) + cfg_glb[IJ2_GLB_REC_OFF_LSB+:32] + (32'(k) << 11) +
        32'd1536;
  endfunction

  // send one retirement
  task automatic send_ret(logic [IJ2_RET_W-1:0] item);
    disp_ret_data  <= item;
    disp_ret_valid <= 1'b1;

    @(negedge clk);
    while (!disp_ret_ready) @(negedge clk);
    @(posedge clk);
    disp_ret_valid <= 1'b0;

    // Return at the falling edge. When the next retirement set the valid again in the same time
    // step, the second simulator kept the earlier assignment and dropped that retirement.
    @(negedge clk);
    repeat ($urandom_range(0, 3)) @(posedge clk);
  endtask

  function automatic logic [IJ2_RET_W-1:0] block_item(block_t b);
    logic [IJ2_RET_W-1:0] item = '0;
    item[IJ2_DESC_KIND_LSB] = IJ2_KIND_BLOCK;
    item[IJ2_DESC_BANK_LSB] = b.bank;
    item[IJ2_DESC_BAND_LSB+:2] = 2'(b.band);
    item[IJ2_DESC_TILE_LSB+:IJ2_TILE_W] = IJ2_TILE_W'(b.tile);
    item[IJ2_DESC_SLOT_LSB+:8] = 8'(b.slot);
    item[IJ2_DESC_RES_LSB+:3] = 3'(b.res);
    item[IJ2_DESC_SB_LSB+:2] = 2'(b.sb);
    item[IJ2_DESC_BLK_LSB+:11] = 11'(b.k);
    item[IJ2_DESC_ZBP_LSB+:5] = 5'(b.zbp);
    item[IJ2_DESC_MB_LSB+:5] = 5'(b.mb);
    item[IJ2_RET_ZERO_LSB] = b.zero;
    item[IJ2_RET_NPASS_LSB+:7] = 7'(b.npass);
    item[IJ2_RET_LEN_LSB+:20] = 20'(b.len);
    item[IJ2_RET_CRC_LSB+:32] = b.crc;
    return item;
  endfunction

  // one tile of random blocks
  task automatic run_tile(bit bank, int band, int tile, int slot, int nblocks, int inject,
                          int min_zbp = 0);
    logic [IJ2_RET_W-1:0] eot = '0;
    logic [IJ2_TMSG_W-1:0] msg = '0;
    int error_k = inject ? $urandom_range(0, nblocks - 1) : -1;
    for (int k = 0; k < nblocks; k++) begin
      block_t b;
      b.bank = bank;
      b.band = band;
      b.tile = tile;
      b.slot = slot;
      b.k = k;
      b.res = $urandom_range(0, 5);
      b.sb = $urandom_range(0, 3);
      b.zbp = $urandom_range(min_zbp, (min_zbp != 0) ? 30 : 15);
      b.mb = $urandom_range(b.zbp + 1, 31);
      b.zero = ($urandom_range(0, 9) == 0);
      b.npass = $urandom_range(0, 88);
      b.len = b.npass ? $urandom_range(1, 16000) : 0;
      b.crc = $urandom();
      b.hit_error = (k == error_k);
      b.listed = b.hit_error && (inject == 2);
      if (b.hit_error) begin
        u_mem.add_write_error(record_addr(slot, k), record_addr(slot, k) + 15);
        transient_error = 1'b1;
        failures_left = inject;
        expect_events(inject, bank, band, tile);
      end
      blocks.push_back(b);
      send_ret(block_item(b));
    end
    eot[IJ2_DESC_KIND_LSB] = IJ2_KIND_EOT;
    eot[IJ2_DESC_BANK_LSB] = bank;
    eot[IJ2_DESC_BAND_LSB+:2] = 2'(band);
    eot[IJ2_DESC_TILE_LSB+:IJ2_TILE_W] = IJ2_TILE_W'(tile);
    eot[IJ2_DESC_SLOT_LSB+:8] = 8'(slot);
    eot[IJ2_DESC_BLK_LSB+:11] = 11'(nblocks);
    msg[IJ2_TMSG_BANK_LSB] = bank;
    msg[IJ2_TMSG_BAND_LSB+:2] = 2'(band);
    msg[IJ2_TMSG_TILE_LSB+:IJ2_TILE_W] = IJ2_TILE_W'(tile);
    msg[IJ2_TMSG_SLOT_LSB+:8] = 8'(slot);
    msg[IJ2_TMSG_NBLK_LSB+:11] = 11'(nblocks);
    msg[IJ2_TMSG_MODE_LSB] = IJ2_TMSG_EMIT;
    tiles_expected.push_back(msg);
    send_ret(eot);
  endtask

  // an injected error lasts for one write, or for the write and its rewrite
  always @(posedge clk) begin
    if (rst_n && mem_b_valid && mem_b_err && transient_error) begin
      failures_left--;
      if (failures_left <= 0) begin
        u_mem.clear_errors();
        transient_error = 1'b0;
      end
    end
  end

  // is the block in the void record list, with its allocation word lost or not
  function automatic bit void_entry(int slot, int k, bit alloc, int zbp);
    for (int i = 0; i < VOID_ENTRIES; i++) begin
      if (pcrd_void_list[i*VOID_ENTRY_W+:VOID_ENTRY_W] ===
          {alloc, 1'b1, 8'(slot), 11'(k), 5'(zbp)})
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit void_listed(int slot, int k, int zbp);
    return void_entry(slot, k, 1'b1, zbp);
  endfunction

  function automatic bit slot_voided(int slot);
    return pcrd_void_list[VOID_FLAG_LSB+slot] === 1'b1;
  endfunction

  function automatic int slots_voided();
    int count = 0;
    for (int slot = 0; slot < 256; slot++) count += int'(slot_voided(slot));
    return count;
  endfunction

  function automatic int void_entries();
    int count = 0;
    for (int i = 0; i < VOID_ENTRIES; i++) begin
      if (pcrd_void_list[i*VOID_ENTRY_W+24] === 1'b1) count++;
    end
    return count;
  endfunction

  // free a slot as the codestream unit does once its tile-part has left
  task automatic free_slot(int slot);
    @(negedge clk);
    cs_free_valid = 1'b1;
    cs_free_slot  = 8'(slot);
    @(negedge clk);
    cs_free_valid = 1'b0;
    repeat (2) @(posedge clk);
  endtask

  // expected record of a block, checked once its tile has left
  task automatic check_block(block_t b);
    int layers;
    bit full;
    logic [127:0] word;
    logic [IJ2_CFG_W-1:0] cfg = cfg_frame[b.bank*IJ2_CFG_W+:IJ2_CFG_W];
    bit zero = b.zero | b.hit_error;
    int npass = zero ? 0 : b.npass;
    layers = cfg[IJ2_CFG_LAYERS_LSB+:4];

    // The record of a block whose rewrite failed is undefined, so the tile message must find the
    // block in the void record list.
    if (b.listed) begin
      check(void_listed(b.slot, b.k, b.zbp), $sformatf(
            "tile %0d block %0d not in the void record list %h with its tile message", b.tile,
            b.k, pcrd_void_list));
      return;
    end
    word   = u_mem.backdoor_read_word(record_addr(b.slot, b.k));
    check(word[7:0] == 8'(b.zbp) && word[15:8] == 8'(npass) && word[16] == zero, $sformatf(
          "tile %0d block %0d allocation word %h (zbp %0d passes %0d zero %0d)",
          b.tile,
          b.k,
          word[31:0],
          b.zbp,
          npass,
          zero
          ));
    // Layers past LAYERS must stay zero, because nothing writes them after retirement.
    full = 1'b0;
    for (int l = 0; l < IJ2_MAX_LAYERS; l++) begin
      logic [127:0] expect_word = '0;
      full |= (cfg[IJ2_CFG_RATE_LSB+16*l+:16] == 16'd0);
      if (l < layers && full && !zero) begin
        expect_word[31:0]  = 32'(npass);
        expect_word[63:32] = 32'(b.len);
        expect_word[95:64] = b.crc;
      end
      word = u_mem.backdoor_read_word(record_addr(b.slot, b.k) + 32'(16 * (l + 1)));
      check(word == expect_word, $sformatf(
            "tile %0d block %0d layer %0d record %h, expected %h", b.tile, b.k, l, word, expect_word
            ));
    end
    if (!b.hit_error) begin
      logic [IJ2_RET_W-1:0] item = block_item(b);
      word = u_mem.backdoor_read_word(record_addr(b.slot, b.k) + 32'd144);
      check(word == {48'd0, item[IJ2_DESC_W-1:0]}, $sformatf(
            "tile %0d block %0d descriptor %h, expected %h",
            b.tile,
            b.k,
            word[79:0],
            item[IJ2_DESC_W-1:0]
            ));
    end
  endtask

  // wait until retirement has stalled for 1,000 cycles behind the held tile messages
  task automatic wait_for_stall(ref bit backlog_sent);
    int stalled = 0;
    int waited;
    for (waited = 0; waited < 40000 && stalled < 1000; waited++) begin
      @(posedge clk);
      stalled = (disp_ret_valid && !disp_ret_ready) ? stalled + 1 : 0;
    end
    check(stalled >= 1000 && !backlog_sent, $sformatf(
          "retirement did not stall behind the held tile messages (%0d cycles)", waited));
  endtask

  // send a zero-pass request and wait up to 5,000 cycles for its answer
  task automatic request_zero(block_t zeroed, output bit answered);
    logic [IJ2_RET_W-1:0] item = block_item(zeroed);
    answered = 1'b0;
    cs_zero_data  <= item[IJ2_DESC_W-1:0];
    cs_zero_valid <= 1'b1;
    do @(posedge clk); while (!cs_zero_ready);
    cs_zero_valid <= 1'b0;
    for (int waited = 0; waited < 5000 && !answered; waited++) begin
      @(posedge clk);
      answered = pcrd_zero_done;
    end
  endtask

  // request a zero-pass rewrite, which must be answered with the tile messages still held
  task automatic zero_rewrite(block_t zeroed);
    logic [IJ2_RET_W-1:0] item = block_item(zeroed);
    logic [127:0] word;
    bit answered;
    request_zero(zeroed, answered);
    check(answered, $sformatf(
          "zero-pass rewrite of tile %0d block %0d not answered in 5000 cycles", zeroed.tile,
          zeroed.k));
    if (answered) begin
      logic [31:0] expect_alloc = '0;

      // zbp of the descriptor sent, no passes, zero passes forced
      expect_alloc[7:0] = 8'(item[IJ2_DESC_ZBP_LSB+:IJ2_DESC_BP_W]);
      expect_alloc[16]  = 1'b1;
      word = u_mem.backdoor_read_word(record_addr(zeroed.slot, zeroed.k));
      check(word[31:0] == expect_alloc, $sformatf(
            "tile %0d block %0d allocation word %h after its zero-pass rewrite, expected %h",
            zeroed.tile, zeroed.k, word[31:0], expect_alloc));
      for (int l = 0; l < IJ2_MAX_LAYERS; l++) begin
        word = u_mem.backdoor_read_word(record_addr(zeroed.slot, zeroed.k) + 32'(16 * (l + 1)));
        check(word == '0, $sformatf("tile %0d block %0d layer %0d record %h after its rewrite",
                                     zeroed.tile, zeroed.k, l, word));
      end
    end
  endtask

  // tile messages in order, with every record in place
  always @(posedge clk) begin
    if (rst_n) pcrd_tile_ready <= !hold_tiles && ($urandom_range(0, 99) < 60);
    if (rst_n && pcrd_tile_valid && pcrd_tile_ready) begin
      logic [IJ2_TMSG_W-1:0] expect_msg;
      int tile;
      if (tiles_expected.size() == 0) begin
        check(1'b0, "tile message with no tile sent");
      end else begin
        expect_msg = tiles_expected.pop_front();
        check(pcrd_tile_data == expect_msg, $sformatf(
              "tile message %h, expected %h", pcrd_tile_data, expect_msg));
        tile = expect_msg[IJ2_TMSG_TILE_LSB+:IJ2_TILE_W];
        while (blocks.size() > 0 && blocks[0].tile == tile) begin
          check_block(blocks.pop_front());
        end
      end
      tiles_seen++;
    end

    // Check the engine field, 0xF for every rate control event
    if (rst_n && ev_valid && ev_ready) begin
      check(ev_data[27:24] == 4'hF, $sformatf("event %h carries engine %0d, expected 15", ev_data,
                                              ev_data[27:24]));
    end

    // match BUDGET_LOW to the lossy tiles, each tile once and in order
    if (rst_n && ev_valid && ev_ready && lossy_phase &&
        ev_data[IJ2_EV_CODE_LSB+:6] == IJ2_EVC_BUDGET_LOW) begin
      budget_low_seen++;
      check(ev_data[23] == 1'b0 && ev_data[57:56] == 2'd0 && int'(ev_data[55:44]) > last_low_tile &&
            int'(ev_data[55:44]) >= lossy_first && int'(ev_data[55:44]) < lossy_first + LOSSY_TILES,
            $sformatf("BUDGET_LOW event %h, expected bank 0, band 0 and a lossy tile after %0d",
                      ev_data, last_low_tile));
      last_low_tile = int'(ev_data[55:44]);
    end else if (rst_n && ev_valid && ev_ready) begin
      check(ev_data[IJ2_EV_CODE_LSB+:6] == IJ2_EVC_PCRD_MERR, $sformatf(
            "event code %h", ev_data[63:58]));
      merr_details.push_back(int'(ev_data[IJ2_EV_DETAIL_LSB+:IJ2_EV_DETAIL_W]));
      events_seen++;

      // match PCRD_MERR to the block whose write failed
      if (merr_sources.size() == 0) begin
        check(1'b0, $sformatf("event %h with no failure planted", ev_data));
      end else begin
        logic [14:0] source;
        source = merr_sources.pop_front();
        check({ev_data[23], ev_data[57:56], ev_data[55:44]} == source, $sformatf(
              "event %h names bank %0d band %0d tile %0d, expected bank %0d band %0d tile %0d",
              ev_data, ev_data[23], ev_data[57:56], ev_data[55:44], source[14], source[13:12],
              source[11:0]));
      end
    end
  end

  initial begin
    int rates[8];
    automatic int tile = 0;
    if ($test$plusargs("dump")) $dumpvars(0, tb_pcrd);
    cfg_glb[IJ2_GLB_SLOT_BASE_LSB+:32] = SLOT_BASE;
    cfg_glb[IJ2_GLB_SLOT_LOG2_LSB+:5] = SLOT_LOG2;
    cfg_glb[IJ2_GLB_REC_OFF_LSB+:32] = REC_OFF;
    rates = '{0, 0, 0, 0, 0, 0, 0, 0};
    set_bank(0, 1, rates);
    rates = '{0, 1024, 300, 2048, 0, 0, 0, 0};
    set_bank(1, 5, rates);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // lossless tiles, one layer
    $display("tb_pcrd: one layer of rate 0");
    for (int t = 0; t < 4; t++) begin
      run_tile(1'b0, t % 4, tile, t % 5, $urandom_range(1, 40), 1'b0);
      tile++;
    end

    // several layers, some with a rate
    $display("tb_pcrd: five layers, mixed rates");
    for (int t = 0; t < 4; t++) begin
      run_tile(1'b1, 1, tile, 5 + t, $urandom_range(1, 30), 1'b0);
      tile++;
    end

    // one wrong copy in each record writer voter, repaired and counted
    $display("tb_pcrd: voter upsets during record writes");
    while (tiles_expected.size() > 0) @(posedge clk);
    repeat (5) @(posedge clk);
    check(vote_cor_count == 0, $sformatf("%0d voter corrections before any upset", vote_cor_count));
    fork
      upset_writer_votes();
    join_none
    run_tile(1'b1, 2, tile, 11, 12, 1'b0);
    tile++;
    while (tiles_expected.size() > 0) @(posedge clk);
    repeat (5) @(posedge clk);
    check(vote_cor_count == 2, $sformatf("%0d voter corrections after two upsets", vote_cor_count));

    // A re-encoded block retires again after its tile has gone; its record must not change and
    // the next tile must not count it.
    $display("tb_pcrd: re-encoded block retires again");
    begin
      block_t kept[$];
      block_t again;
      int pick;
      run_tile(1'b1, 1, tile, 12, 8, 1'b0);
      tile++;
      kept = blocks;
      while (tiles_expected.size() > 0) @(posedge clk);
      pick  = $urandom_range(0, kept.size() - 1);
      again = kept[pick];
      cs_reenc_data  <= block_item(again);
      cs_reenc_valid <= 1'b1;
      cs_reenc_ready <= 1'b1;
      @(posedge clk);

      // Keep ready up with valid low and another block on the data lines. Only the handshake
      // may name the re-encoded block.
      cs_reenc_valid <= 1'b0;
      cs_reenc_data  <= block_item(kept[(pick+1)%kept.size()]);
      repeat ($urandom_range(3, 10)) @(posedge clk);
      cs_reenc_ready <= 1'b0;
      repeat ($urandom_range(5, 50)) @(posedge clk);
      begin
        // Copy in a statement, because an initializer in this static block runs at time zero.
        block_t changed;
        changed = again;
        changed.npass = again.npass + 1;
        changed.len = again.len + 7;
        changed.crc = ~again.crc;
        send_ret(block_item(changed));
      end
      run_tile(1'b0, 1, tile, 13, 5, 1'b0);
      tile++;
      while (tiles_expected.size() > 0) @(posedge clk);
      repeat (100) @(posedge clk);
      check_block(again);

      // reuse the slot, every block of it written again
      run_tile(1'b0, 1, tile, 12, 8, 1'b0);
      tile++;
      while (tiles_expected.size() > 0) @(posedge clk);
    end

    // record write errors
    $display("tb_pcrd: record write errors");
    for (int t = 0; t < 6; t++) begin
      run_tile(t % 2, 2, tile, t, $urandom_range(2, 20), 1'b1);
      tile++;
      while (transient_error) @(posedge clk);
    end

    // A record whose write and rewrite fail is listed until its slot is freed. The fifth listed
    // block finds the list full, so its slot is voided and its event has detail 11.
    $display("tb_pcrd: failed rewrites listed as void records");
    while (tiles_expected.size() > 0) @(posedge clk);
    repeat (20) @(posedge clk);
    merr_details.delete();
    check(void_entries() == 0, "void record list not empty before any failed rewrite");
    for (int t = 0; t < 5; t++) begin
      run_tile(1'b0, 1, tile, 20 + t, $urandom_range(2, 12), (t < 4) ? 2 : 0);
      tile++;
      while (transient_error) @(posedge clk);
      while (tiles_expected.size() > 0) @(posedge clk);
    end
    begin
      block_t extra;
      extra.bank = 1'b0;
      extra.band = 1;
      extra.tile = tile;
      extra.slot = 24;
      extra.k = 0;
      extra.res = 0;
      extra.sb = 0;
      extra.zbp = 9;
      extra.zero = 1'b0;
      extra.npass = 3;
      extra.len = 40;
      extra.crc = 32'h1234_5678;
      extra.hit_error = 1'b0;
      extra.listed = 1'b0;
      u_mem.add_write_error(record_addr(24, 0), record_addr(24, 0) + 15);
      transient_error = 1'b1;
      failures_left = 2;
      expect_events(2, extra.bank, extra.band, extra.tile);
      send_ret(block_item(extra));
      while (transient_error) @(posedge clk);
      repeat (20) @(posedge clk);
      check(!void_listed(24, 0, 9) && void_entries() == 4,
            $sformatf("fifth failed rewrite listed: %h", pcrd_void_list));
      check(slot_voided(24) && slots_voided() == 1,
            $sformatf("slot 24 of the fifth failed rewrite not the one voided: %h",
                      pcrd_void_list[VOID_FLAG_LSB+:256]));
    end
    repeat (10) @(posedge clk);
    check(merr_details.size() == 10, $sformatf("%0d record events, expected 10",
                                               merr_details.size()));
    if (merr_details.size() == 10) begin
      automatic bit details_ok = 1'b1;
      for (int i = 0; i < 8; i++) details_ok &= (merr_details[i] == i % 2);
      details_ok &= (merr_details[8] == 0 && merr_details[9] == 11);
      check(details_ok, $sformatf("record event details %p", merr_details));
    end
    for (int t = 0; t < 4; t++) begin
      free_slot(20 + t);
      check(void_entries() == 3 - t, $sformatf("%0d void entries after slot %0d was freed",
                                               void_entries(), 20 + t));
    end
    check(slot_voided(24), "slot 24 no longer voided after other slots were freed");
    free_slot(24);
    check(slots_voided() == 0, $sformatf("%0d slots voided after slot 24 was freed",
                                         slots_voided()));
    begin
      logic [IJ2_RET_W-1:0] eot = '0;
      logic [IJ2_TMSG_W-1:0] msg = '0;
      eot[IJ2_DESC_KIND_LSB] = IJ2_KIND_EOT;
      eot[IJ2_DESC_BAND_LSB+:2] = 2'd1;
      eot[IJ2_DESC_TILE_LSB+:IJ2_TILE_W] = IJ2_TILE_W'(tile);
      eot[IJ2_DESC_SLOT_LSB+:8] = 8'd24;
      eot[IJ2_DESC_BLK_LSB+:11] = 11'd1;
      msg[IJ2_TMSG_BAND_LSB+:2] = 2'd1;
      msg[IJ2_TMSG_TILE_LSB+:IJ2_TILE_W] = IJ2_TILE_W'(tile);
      msg[IJ2_TMSG_SLOT_LSB+:8] = 8'd24;
      msg[IJ2_TMSG_NBLK_LSB+:11] = 11'd1;
      msg[IJ2_TMSG_MODE_LSB] = IJ2_TMSG_EMIT;
      tiles_expected.push_back(msg);
      send_ret(eot);
      tile++;
      while (tiles_expected.size() > 0) @(posedge clk);
    end

    // records crossing a 4 KB page
    $display("tb_pcrd: records across a page");
    while (tiles_expected.size() > 0) @(posedge clk);
    cfg_glb[IJ2_GLB_REC_OFF_LSB+:32] = REC_OFF + 32'h0000_09E0;
    run_tile(1'b1, 3, tile, 9, 6, 1'b0);
    tile++;
    while (tiles_expected.size() > 0) @(posedge clk);

    // A requested zero-pass rewrite keeps the zbp of the descriptor in the allocation word.
    $display("tb_pcrd: zero-pass rewrite of a block with nonzero zbp and Mb");
    begin
      block_t zeroed;
      hold_tiles = 1'b1;
      run_tile(1'b0, 1, tile, 14, 4, 1'b0, 16);
      tile++;
      zeroed = blocks[$urandom_range(0, 3)];
      hold_tiles = 1'b0;
      while (tiles_expected.size() > 0) @(posedge clk);
      $display("tb_pcrd: block %0d of tile %0d rewritten with zbp %0d and Mb %0d", zeroed.k,
               zeroed.tile, zeroed.zbp, zeroed.mb);
      zero_rewrite(zeroed);
    end

    // A requested zero-pass rewrite must be answered while the tile messages are held, because
    // ij2_cs takes them only after the rewrite. Forty one-block lossless tiles fill the tile and
    // job queues first.
    $display("tb_pcrd: zero-pass rewrite behind a deep backlog");
    begin
      int waited;
      bit backlog_sent;
      hold_tiles = 1'b1;
      backlog_sent = 1'b0;
      fork
        begin
          for (int t = 0; t < BACKLOG_TILES; t++) begin
            run_tile(1'b0, t % 4, tile + t, BACKLOG_SLOT + t, 1, 1'b0);
          end
          backlog_sent = 1'b1;
        end
      join_none

      wait_for_stall(backlog_sent);
      zero_rewrite(blocks[0]);
      blocks.delete(0);
      hold_tiles = 1'b0;
      for (waited = 0; waited < 100000 && !(backlog_sent && tiles_expected.size() == 0);
           waited++) begin
        @(posedge clk);
      end
      check(backlog_sent && tiles_expected.size() == 0, $sformatf(
            "%0d backlog tile messages missing", tiles_expected.size()));
      tile += BACKLOG_TILES;
    end

    // reset in the middle of a tile, then a whole tile
    $display("tb_pcrd: reset under traffic");
    fork
      run_tile(1'b0, 1, tile, 10, 30, 1'b0);
    join_none
    repeat ($urandom_range(30, 200)) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    disable fork;
    disp_ret_valid <= 1'b0;
    check(!disp_ret_ready && !pcrd_tile_valid && !mem_aw_valid, "handshake active in reset");
    rst_n <= 1'b1;
    blocks.delete();
    tiles_expected.delete();
    // The ready comes from a flop that sets on the first edge after reset, so it is low in the
    // first cycle and high in the second.
    @(posedge clk);
    #0;
    check(!disp_ret_ready, "retirement accepted in the first cycle after reset");
    @(posedge clk);
    #0;
    check(disp_ret_ready, "retirement not accepted in the second cycle after reset");
    tiles_seen = tile + 1;
    tile++;
    run_tile(1'b0, 1, tile, 11, 12, 1'b0);
    tile++;

    // drain
    for (int wait_cycles = 0; wait_cycles < 20000 && tiles_expected.size() > 0; wait_cycles++) begin
      @(posedge clk);
    end
    repeat (200) @(posedge clk);
    check(tiles_expected.size() == 0, $sformatf("%0d tile messages missing", tiles_expected.size()
          ));
    check(tiles_seen == tile, $sformatf("%0d tile messages, expected %0d", tiles_seen, tile));
    check(events_seen == events_expected, $sformatf(
          "%0d events, expected %0d", events_seen, events_expected));
    check(memory_cor_count == 0 && vote_cor_count == 2, $sformatf(
          "%0d memory and %0d voter corrections, expected 0 and 2", memory_cor_count,
          vote_cor_count));

    // Lossy tiles of zero-pass blocks wait behind their held sizing messages, so their hull jobs
    // fill the job queue. The rewrite must not queue behind a lossy block that waits for room.
    // This case comes last, because the held tiles are never sized. Their settings leave the
    // budgeted layer starved, so BUDGET_LOW is logged for them.
    $display("tb_pcrd: zero-pass rewrite behind the jobs of lossy tiles");
    lossy_phase = 1'b1;
    lossy_first = tile;
    rates = '{1024, 0, 0, 0, 0, 0, 0, 0};
    set_bank(0, 2, rates);
    hold_tiles = 1'b1;
    begin
      bit lossy_sent;
      block_t first;
      automatic logic [31:0] header = SLOT_BASE + (32'(LOSSY_SLOT) << SLOT_LOG2) + (32'd1 << 11);

      // The hull header of block 1 of the first lossy tile cannot be written, so its rewrite as
      // an empty hull fails too and the block is listed with its allocation word kept.
      u_mem.add_write_error(header, header + 32'd15);
      merr_details.delete();
      expect_events(2, 1'b0, 0, tile);
      lossy_sent = 1'b0;
      fork
        begin
          for (int t = 0; t < LOSSY_TILES; t++) begin
            logic [IJ2_RET_W-1:0] eot = '0;
            for (int k = 0; k < LOSSY_BLOCKS; k++) begin
              block_t b;
              b.bank = 1'b0;
              b.band = 0;
              b.tile = tile + t;
              b.slot = LOSSY_SLOT + t;
              b.k = k;
              b.res = 0;
              b.sb = 0;
              b.zbp = k;
              b.mb = k + 2;
              b.zero = 1'b1;
              b.npass = 0;
              b.len = 0;
              b.crc = '0;
              b.hit_error = 1'b0;
              if (t == 0 && k == 1) first = b;
              send_ret(block_item(b));
            end
            eot[IJ2_DESC_KIND_LSB] = IJ2_KIND_EOT;
            eot[IJ2_DESC_TILE_LSB+:IJ2_TILE_W] = IJ2_TILE_W'(tile + t);
            eot[IJ2_DESC_SLOT_LSB+:8] = 8'(LOSSY_SLOT + t);
            eot[IJ2_DESC_BLK_LSB+:11] = 11'(LOSSY_BLOCKS);
            send_ret(eot);
          end
          lossy_sent = 1'b1;
        end
      join_none
      wait_for_stall(lossy_sent);
      check(void_entry(LOSSY_SLOT, 1, 1'b0, 0) && void_entries() == 1, $sformatf(
            "block 1 of slot %0d not listed with its allocation word kept: %h", LOSSY_SLOT,
            pcrd_void_list[0+:VOID_FLAG_LSB]));
      zero_rewrite(first);

      // A failed zero-pass rewrite of the listed block marks its allocation word lost too.
      $display("tb_pcrd: failed zero-pass rewrite of a block listed for its hull header");
      u_mem.add_write_error(record_addr(first.slot, first.k), record_addr(first.slot, first.k) +
                            32'd159);
      expect_events(1, first.bank, first.band, first.tile);
      begin
        bit answered;
        request_zero(first, answered);
        check(answered, "failed zero-pass rewrite not answered in 5000 cycles");
      end
      repeat (10) @(posedge clk);
      u_mem.clear_errors();
      check(void_entry(LOSSY_SLOT, 1, 1'b1, first.zbp) && void_entries() == 1 &&
            slots_voided() == 0, $sformatf(
            "block 1 of slot %0d not upgraded to a lost allocation word with zbp %0d: %h",
            LOSSY_SLOT, first.zbp, pcrd_void_list[0+:VOID_FLAG_LSB]));
      check(merr_details.size() == 3 && merr_details[0] == 3 && merr_details[1] == 3 &&
            merr_details[2] == 1, $sformatf(
            "hull header and rewrite event details %p, expected 3, 3, 1", merr_details));
    end
    check(budget_low_seen > 0 && events_seen == events_expected, $sformatf(
          "%0d BUDGET_LOW and %0d other events in the lossy case", budget_low_seen,
          events_seen - events_expected));

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_pcrd failed");
    $finish;
  end

endmodule
