// DWT unit testbench

module tb_dwt;
  `include "ij2_defs.vh"

  localparam int SLOT_COUNT = 4;
  localparam logic [31:0] STAGE_BASE = 32'h1000_0000;
  localparam int STAGE_LOG2 = 23;
  localparam longint WATCHDOG_CYCLES = 4_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [IJ2_NBANK*IJ2_CFG_W-1:0] cfg_frame = '0;
  logic [IJ2_GLB_W-1:0] cfg_glb = '0;
  logic pix_row_valid = 1'b0;
  logic pix_row_ready;
  logic [IJ2_ROWMSG_W-1:0] pix_row_data = '0;
  logic dwt_strel_valid;
  logic [IJ2_STREL_W-1:0] dwt_strel_data;
  logic cs_slot_free = 1'b0;
  logic dwt_cs_valid;
  logic dwt_cs_ready = 1'b0;
  logic [IJ2_DC_W-1:0] dwt_cs_data;
  logic mem_ar_valid;
  logic mem_ar_ready;
  logic [31:0] mem_ar_addr;
  logic [3:0] mem_ar_len;
  logic mem_r_valid;
  logic [127:0] mem_r_data;
  logic mem_r_last;
  logic mem_r_err;
  logic ev_valid;
  logic ev_ready = 1'b0;
  logic [IJ2_EV_W-1:0] ev_data;
  logic [IJ2_NCOR-1:0] cor;

  always #1 clk = ~clk;

  ij2_dwt dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_frame(cfg_frame),
      .cfg_glb(cfg_glb),
      .pix_row_valid(pix_row_valid),
      .pix_row_ready(pix_row_ready),
      .pix_row_data(pix_row_data),
      .dwt_strel_valid(dwt_strel_valid),
      .dwt_strel_data(dwt_strel_data),
      .cs_slot_free(cs_slot_free),
      .dwt_cs_valid(dwt_cs_valid),
      .dwt_cs_ready(dwt_cs_ready),
      .dwt_cs_data(dwt_cs_data),
      .mem_ar_valid(mem_ar_valid),
      .mem_ar_ready(mem_ar_ready),
      .mem_ar_addr(mem_ar_addr),
      .mem_ar_len(mem_ar_len),
      .mem_r_valid(mem_r_valid),
      .mem_r_data(mem_r_data),
      .mem_r_last(mem_r_last),
      .mem_r_err(mem_r_err),
      .ev_valid(ev_valid),
      .ev_ready(ev_ready),
      .ev_data(ev_data),
      .cor(cor)
  );

  ij2_client_mem #(
      .READ_LATENCY(120),
      .SEED(3)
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
      .mem_aw_valid(1'b0),
      .mem_aw_ready(),
      .mem_aw_addr(32'd0),
      .mem_aw_len(4'd0),
      .mem_w_valid(1'b0),
      .mem_w_ready(),
      .mem_w_data(128'd0),
      .mem_w_strb(16'd0),
      .mem_w_last(1'b0),
      .mem_b_valid(),
      .mem_b_err()
  );

  // one staged tile row and what it must produce
  typedef struct {
    int tx;
    int w;
    int h;
    int count;
    int expected[int];
  } tile_t;

  typedef struct {
    string name;
    int width;
    int lines;
    int code;
    int levels;
    bit wave97;
    logic [31:0] bad;
    int err_line[$];
    int err_col[$];
    int samples[];
    tile_t tiles[$];
  } case_t;

  case_t cases[$];
  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  int ready_pct = 100;
  int ev_ready_pct = 100;
  int upset_bits = 0;
  int reset_case = -1;
  int cor_count = 0;
  int vote_flips = 0;
  int vote_cor_count = 0;
  bit corrupt_expected = 1'b0;
  int aborted[int];
  string case_file;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int coef_key(int level, int sb, int x, int y);
    return (level << 26) | (sb << 24) | (x << 12) | y;
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  // case file: whitespace-separated records
  task automatic read_cases(string path);
    int fd;
    int code;
    string word;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(fd, "%s", word) == 1) begin
      case_t item;
      int nerr;
      int ntiles;
      int wave;
      if (word != "case") $fatal(1, "unexpected record %s in %s", word, path);
      code = $fscanf(fd, "%s %d %d %d %d %h %d %d", item.name, item.width, item.lines, item.code,
                     item.levels, item.bad, nerr, wave);
      item.wave97 = (wave != 0);
      for (int index = 0; index < nerr; index++) begin
        int line, col;
        code = $fscanf(fd, "%s %d %d", word, line, col);
        item.err_line.push_back(line);
        item.err_col.push_back(col);
      end
      item.samples = new[item.width * item.lines];
      for (int index = 0; index < item.width * item.lines; index++) begin
        code = $fscanf(fd, "%h", item.samples[index]);
      end
      code = $fscanf(fd, "%s %d", word, ntiles);
      for (int index = 0; index < ntiles; index++) begin
        tile_t tile;
        code = $fscanf(fd, "%s %d %d %d %d", word, tile.tx, tile.w, tile.h, tile.count);
        for (int coef = 0; coef < tile.count; coef++) begin
          int level, sb, x, y, value;
          code = $fscanf(fd, "%s %d %d %d %d %d", word, level, sb, x, y, value);
          tile.expected[coef_key(level, sb, x, y)] = value;
        end
        item.tiles.push_back(tile);
      end
      cases.push_back(item);
    end
    $fclose(fd);
  endtask

  // staging layout of doc/interface.rst
  function automatic logic [31:0] stage_addr(int band, int buffer, int width, int line, int col);
    int stride = 16 * ((width + 7) / 8);
    return STAGE_BASE + ((3 * band + buffer) << STAGE_LOG2) + line * stride + 2 * col;
  endfunction

  // tiles expected on the output, in start order
  typedef struct {
    int case_index;
    int tile_index;
    int band;
    int bank;
    int field_idx;
  } pending_t;

  pending_t pending[$];
  int cur_case = -1;
  int cur_tile = -1;
  int seen[int];
  int tiles_done[int];
  int slot_expected = 0;
  int slots_held = 0;
  longint tile_start_cycle;
  real speed_min = 1.0e9;
  int rows_out[$];
  int reset_generation = 0;
  int strel_seen = 0;
  bit buffer_busy[12];
  int events_rerr = 0;
  int events_unc = 0;
  int rerr_lines[$];
  int rerr_merged[$];
  string ev_hold_case = "";
  bit ev_hold = 1'b0;

  // engine samples of a tile over all levels
  function automatic longint engine_samples(int w, int h, int levels);
    longint total = 0;
    int lw = w;
    int lh = h;
    for (int level = 1; level <= levels; level++) begin
      total += longint'(lw) * lh;
      lw = (lw + 1) / 2;
      lh = (lh + 1) / 2;
    end
    return total;
  endfunction

  // scoreboard
  always @(posedge clk) begin
    if (rst_n && dwt_cs_valid && dwt_cs_ready) begin
      logic [1:0] kind;
      logic [63:0] payload;
      kind = dwt_cs_data[IJ2_DC_PAYLOAD_W+:IJ2_DC_TYPE_W];
      payload = dwt_cs_data[IJ2_DC_PAYLOAD_W-1:0];
      if (kind == IJ2_DC_TILE_START) begin
        pending_t next;
        if (pending.size() == 0) begin
          check(0, "TILE_START with no tile expected");
        end else begin
          next = pending.pop_front();
          cur_case = next.case_index;
          cur_tile = next.tile_index;
          seen.delete();
          tile_start_cycle = cycle;
          check(payload[IJ2_DC_TS_BAND_LSB+:2] == next.band &&
                payload[IJ2_DC_TS_BANK_LSB] == next.bank &&
                payload[IJ2_DC_TS_TILE_LSB+:IJ2_TILE_IDX_W] == next.field_idx &&
                payload[IJ2_DC_TS_TILE_LSB+IJ2_TILE_TX_LSB+:6] ==
                cases[cur_case].tiles[cur_tile].tx &&
                payload[IJ2_DC_TS_WIDTH_LSB+:12] == cases[cur_case].tiles[cur_tile].w &&
                payload[IJ2_DC_TS_HEIGHT_LSB+:12] == cases[cur_case].tiles[cur_tile].h &&
                payload[IJ2_DC_TS_SLOT_LSB+:8] == slot_expected,
                $sformatf("%s tile %0d: TILE_START fields %h", cases[cur_case].name, cur_tile,
                          payload));
          slot_expected = (slot_expected + 1) % SLOT_COUNT;
        end
      end else if (kind == IJ2_DC_COEF) begin
        int level, sb, x, y, key, value;
        level = payload[IJ2_DC_LEVEL_LSB+:3];
        sb = payload[IJ2_DC_SB_LSB+:2];
        x = payload[IJ2_DC_X_LSB+:IJ2_DC_XY_W];
        y = payload[IJ2_DC_Y_LSB+:IJ2_DC_XY_W];
        value = $signed(payload[IJ2_DC_COEF_LSB+:IJ2_COEF_W]);
        key = coef_key(level, sb, x, y);
        if (cur_case < 0) begin
          check(0, "coefficient outside a tile");
        end else if (!cases[cur_case].tiles[cur_tile].expected.exists(key)) begin
          check(0, $sformatf("%s tile %0d: unexpected coefficient level %0d sb %0d (%0d,%0d)",
                             cases[cur_case].name, cur_tile, level, sb, x, y));
        end else if (seen.exists(key)) begin
          check(0, $sformatf("%s tile %0d: coefficient level %0d sb %0d (%0d,%0d) twice",
                             cases[cur_case].name, cur_tile, level, sb, x, y));
        end else begin
          seen[key] = 1;
          if (!corrupt_expected && cases[cur_case].tiles[cur_tile].expected[key] != value) begin
            check(0, $sformatf("%s tile %0d: level %0d sb %0d (%0d,%0d) is %0d, expected %0d",
                               cases[cur_case].name, cur_tile, level, sb, x, y, value,
                               cases[cur_case].tiles[cur_tile].expected[key]));
          end
        end
      end else if (kind == IJ2_DC_TILE_END) begin
        if (cur_case >= 0) begin
          tile_t tile;
          real speed;
          tile = cases[cur_case].tiles[cur_tile];
          speed = real'(engine_samples(tile.w, tile.h, cases[cur_case].levels)) /
              real'(cycle - tile_start_cycle);
          check(seen.size() == tile.count && payload[IJ2_DC_TE_CORRUPT_LSB] == corrupt_expected,
                $sformatf("%s tile %0d: %0d of %0d coefficients, corrupt %0d",
                          cases[cur_case].name, cur_tile, seen.size(), tile.count,
                          payload[IJ2_DC_TE_CORRUPT_LSB]));
          $display("[%0d] %s tile %0d (%0dx%0d, %0d levels) done, %0.3f engine samples per cycle",
                   cycle, cases[cur_case].name, cur_tile, tile.w, tile.h,
                   cases[cur_case].levels, speed);
          if (tile.w * tile.h >= 4096 && speed < speed_min) speed_min = speed;
          tiles_done[cur_case] = tiles_done.exists(cur_case) ? tiles_done[cur_case] + 1 : 1;
          cur_case = -1;
          corrupt_expected = 1'b0;
        end else begin
          check(0, "TILE_END outside a tile");
        end
      end else begin
        check(0, $sformatf("unknown item type %0d", kind));
      end
    end
  end

  // staging buffers come back in row order
  always @(posedge clk) begin
    if (rst_n && dwt_strel_valid) begin
      if (rows_out.size() == 0) begin
        check(0, "staging release with no row out");
      end else begin
        int row;
        row = rows_out.pop_front();
        check(dwt_strel_data == {row[3:2], row[1:0]},
              $sformatf("staging release %h, expected band %0d buffer %0d", dwt_strel_data,
                        row[1:0], row[3:2]));
        buffer_busy[3*row[1:0]+row[3:2]] = 1'b0;
        strel_seen++;
      end
    end
  end

  // slots come back some time after each tile ends
  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && dwt_cs_valid && dwt_cs_ready &&
          dwt_cs_data[IJ2_DC_PAYLOAD_W+:IJ2_DC_TYPE_W] == IJ2_DC_TILE_END) begin
        fork
          begin
            int generation;
            generation = reset_generation;
            repeat ($urandom_range(1, 300)) @(posedge clk);
            @(negedge clk);
            if (generation == reset_generation) begin
              cs_slot_free = 1'b1;
              @(negedge clk);
              cs_slot_free = 1'b0;
            end
          end
        join_none
      end
    end
  end

  // An upset in the level-5 row buffer lands after its row is written and
  // before the row is read, so the read always meets it.
  initial begin
    void'($value$plusargs("upset=%d", upset_bits));
    if (upset_bits > 0) begin
      wait (rst_n);
      @(posedge clk iff dut.row_done[4]);
      @(negedge clk);
      for (int bit_index = 0; bit_index < upset_bits; bit_index++) begin
        dut.u_rowbuf.g_level[3].u_ram.u_ram.g_array.mem_q[0][3+5*bit_index] ^= 1'b1;
      end
      corrupt_expected = (upset_bits > 1);
      $display("[%0d] upset: %0d bits flipped in the level-5 row buffer", cycle, upset_bits);
    end
  end

  // A line-buffer upset flips bits of one word on its way out of the RAM,
  // as a cell upset would, so the decoder sees it once.
  initial begin
    int lb_bits;
    logic [$bits(dut.u_vert.u_lb.ram_rcode)-1:0] word;
    lb_bits = 0;
    void'($value$plusargs("lb_upset=%d", lb_bits));
    if (lb_bits > 0) begin
      wait (rst_n);
      repeat (3000) @(posedge clk);
      @(negedge clk iff dut.u_vert.u_lb.rd_pend_q);
      word = dut.u_vert.u_lb.ram_rcode;
      for (int bit_index = 0; bit_index < lb_bits; bit_index++) word[7+11*bit_index] ^= 1'b1;
      force dut.u_vert.u_lb.ram_rcode = word;
      @(posedge clk);
      #0.1 release dut.u_vert.u_lb.ram_rcode;
      upset_bits = lb_bits;
      corrupt_expected = (lb_bits > 1);
      $display("[%0d] upset: %0d bits flipped in a line-buffer read", cycle, lb_bits);
    end
  end

  always @(posedge clk) begin
    if (rst_n && cor[IJ2_COR_DWT]) cor_count++;
    if (rst_n && cor[IJ2_COR_VOTE]) vote_cor_count++;
  end

  // One bit of one copy of every voted register, a few hundred cycles apart:
  // the output must not change and every flip must be counted once.
  task automatic flip_note(input string name);
    vote_flips++;
    $display("[%0d] upset: one copy of %s", cycle, name);
    repeat (300) @(negedge clk);
  endtask

  initial begin
    if ($test$plusargs("vote_upset")) begin
      wait (rst_n);
      repeat (2000) @(negedge clk);
      dut.u_sched.u_sched_state.copy_a_q[5] ^= 1'b1;
      flip_note("the scheduler state");
      dut.u_sched.u_sched_state.copy_b_q[200] ^= 1'b1;
      flip_note("the scheduler tile fields");
      dut.u_stage.u_reader.copy_c_q[12] ^= 1'b1;
      flip_note("the staging reader");
      dut.u_stage.u_return.u_release.copy_a_q[1] ^= 1'b1;
      flip_note("the buffer release state");
      dut.u_stage.u_samples.u_unpack.copy_b_q[3] ^= 1'b1;
      flip_note("the pair unpacker");
      dut.u_vert.u_align.copy_b_q[7] ^= 1'b1;
      flip_note("the vertical slot alignment");
      dut.u_vert.u_lift.u_tag.copy_a_q[30] ^= 1'b1;
      flip_note("the vertical 5/3 stage tags");
      dut.u_vert.u_lift97.u_tag.copy_c_q[100] ^= 1'b1;
      flip_note("the vertical 9/7 stage tags");
      dut.u_horz.u_lift.u_tag.copy_b_q[20] ^= 1'b1;
      flip_note("the horizontal 5/3 stage tags");
      dut.u_horz.u_lift97.u_tag.copy_a_q[300] ^= 1'b1;
      flip_note("the horizontal 9/7 stage tags");
      dut.u_horz.u_out_vote.copy_c_q[10] ^= 1'b1;
      flip_note("the result placing");
      dut.u_credit.copy_a_q[3] ^= 1'b1;
      flip_note("the slots in flight");
    end
  end

  // output and event backpressure
  always @(negedge clk) begin
    dwt_cs_ready <= ($urandom_range(0, 99) < ready_pct);
    ev_ready <= !ev_hold && ($urandom_range(0, 99) < ev_ready_pct);
  end

  // hold the event output until the named case has sent every tile
  initial begin
    if ($value$plusargs("ev_hold=%s", ev_hold_case)) begin
      ev_hold = 1'b1;
      wait (cases.size() != 0);
      foreach (cases[index]) begin
        if (cases[index].name == ev_hold_case) begin
          wait (tiles_done.exists(index) && tiles_done[index] == cases[index].tiles.size());
          $display("[%0d] event output released after %s", cycle, ev_hold_case);
        end
      end
      ev_hold = 1'b0;
    end
  end

  // event log
  always @(posedge clk) begin
    if (rst_n && ev_valid && ev_ready) begin
      case (ev_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W])
        IJ2_EVC_STAGE_RERR: begin
          events_rerr += 1 + ev_data[16+:7];
          rerr_lines.push_back(ev_data[11:0]);
          rerr_merged.push_back(ev_data[16+:7]);
        end
        IJ2_EVC_DWT_UNC: events_unc++;
        default: check(0, $sformatf("unexpected event %h", ev_data));
      endcase
    end
  end

  // launch one row; a bank is rewritten only when its previous case has finished
  task automatic launch(int index);
    int band = index % 4;
    int buffer = (index / 4) % 3;
    int bank = index % 2;
    int tile_size;
    int columns;
    logic [IJ2_CFG_W-1:0] bank_cfg;
    logic [IJ2_ROWMSG_W-1:0] message;
    case_t item;
    item = cases[index];
    tile_size = 256 << item.code;
    columns = (item.width + tile_size - 1) / tile_size;

    bank_cfg = cfg_frame[bank*IJ2_CFG_W+:IJ2_CFG_W];
    bank_cfg[IJ2_CFG_WIDTH_LSB+:IJ2_CFG_DIM_W] = item.width;
    bank_cfg[IJ2_CFG_TILE_LSB+:2] = item.code;
    bank_cfg[IJ2_CFG_LEVELS_LSB+:3] = item.levels;
    bank_cfg[IJ2_CFG_WAVE_LSB] = item.wave97 ? IJ2_WAVE_97 : IJ2_WAVE_53;
    if (index >= 2 && !aborted.exists(index - 2) &&
        bank_cfg != cfg_frame[bank*IJ2_CFG_W+:IJ2_CFG_W]) begin
      wait (tiles_done.exists(index - 2) && tiles_done[index-2] == cases[index-2].tiles.size());
    end
    wait (!buffer_busy[3*band+buffer]);
    cfg_frame[bank*IJ2_CFG_W+:IJ2_CFG_W] = bank_cfg;

    for (int line = 0; line < item.lines; line++) begin
      for (int col = 0; col < item.width; col++) begin
        logic [31:0] addr;
        logic [15:0] value;
        addr = stage_addr(band, buffer, item.width, line, col);
        value = item.samples[line*item.width+col];
        u_mem.backdoor_write_byte(addr, value[7:0]);
        u_mem.backdoor_write_byte(addr + 1, value[15:8]);
      end
    end
    for (int index_err = 0; index_err < item.err_line.size(); index_err++) begin
      logic [31:0] addr;
      addr = stage_addr(band, buffer, item.width, item.err_line[index_err],
                        item.err_col[index_err]);
      u_mem.add_read_error(addr, addr + 15);
    end

    for (int tile = 0; tile < item.tiles.size(); tile++) begin
      pending_t next;
      next.case_index = index;
      next.tile_index = tile;
      next.band = band;
      next.bank = bank;
      next.field_idx = item.tiles[tile].tx;
      pending.push_back(next);
    end
    buffer_busy[3*band+buffer] = 1'b1;
    rows_out.push_back({buffer[1:0], band[1:0]});

    message = '0;
    message[IJ2_ROWMSG_BANK_LSB] = bank[0];
    message[IJ2_ROWMSG_BAND_LSB+:2] = band[1:0];
    message[IJ2_ROWMSG_BUF_LSB+:2] = buffer[1:0];
    message[IJ2_ROWMSG_TY_LSB+:6] = 6'd0;
    message[IJ2_ROWMSG_LINES_LSB+:IJ2_ROWMSG_LINES_W] = item.lines;
    message[IJ2_ROWMSG_BAD_LSB+:IJ2_ROWMSG_BAD_W] = item.bad;
    message[IJ2_ROWMSG_LAST_LSB] = 1'b1;
    @(negedge clk);
    pix_row_valid = 1'b1;
    pix_row_data = message;
    do @(posedge clk); while (!pix_row_ready);
    @(negedge clk);
    pix_row_valid = 1'b0;
    $display("[%0d] %s: %0dx%0d, tile %0d, %0d levels, %s, band %0d buffer %0d, %0d tiles", cycle,
             item.name, item.width, item.lines, tile_size, item.levels,
             item.wave97 ? "9/7" : "5/3", band, buffer, columns);
  endtask

  // cycle watchdog
  initial begin
    wait (cycle == WATCHDOG_CYCLES);
    $error("watchdog: run did not finish after %0d cycles", cycle);
    $display("tb_dwt: %0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

  initial begin
    int total_errors;
    real speed_limit;
    if (!$value$plusargs("cases=%s", case_file)) $fatal(1, "no +cases= file");
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("ev_ready_pct=%d", ev_ready_pct));
    speed_limit = 0.0;
    if ($test$plusargs("speed")) speed_limit = 0.90;
    read_cases(case_file);
    $display("tb_dwt: %0d cases from %s, output ready %0d%%", cases.size(), case_file,
             ready_pct);

    cfg_glb[IJ2_GLB_STAGE_BASE_LSB+:32] = STAGE_BASE;
    cfg_glb[IJ2_GLB_STAGE_LOG2_LSB+:5] = STAGE_LOG2;
    cfg_glb[IJ2_GLB_SLOT_COUNT_LSB+:8] = SLOT_COUNT;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // cases overlap by up to two rows
    void'($value$plusargs("reset_case=%d", reset_case));
    for (int index = 0; index < cases.size(); index++) begin
      launch(index);
      if (index == reset_case) begin
        // reset in mid-tile, then a row message in the first cycle after it
        repeat (3000) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
        $display("[%0d] reset during %s", cycle, cases[index].name);
        for (int old = 0; old <= index; old++) begin
          if (!tiles_done.exists(old) || tiles_done[old] != cases[old].tiles.size()) begin
            aborted[old] = 1;
          end
        end
        pending.delete();
        rows_out.delete();
        foreach (buffer_busy[buffer]) buffer_busy[buffer] = 1'b0;
        cur_case = -1;
        slot_expected = 0;
        strel_seen = index + 1;
        u_mem.clear_errors();
        reset_generation++;
        cs_slot_free = 1'b0;
        repeat (3) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    wait (aborted.exists(cases.size() - 1) || (tiles_done.exists(cases.size() - 1) &&
          tiles_done[cases.size()-1] == cases[cases.size()-1].tiles.size()));
    wait (strel_seen == cases.size());
    repeat (400) @(posedge clk);

    // Every lost beat is logged once. While the output is held, the first loss waits, the next
    // 127 are merged into the following event and any later ones are dropped.
    total_errors = 0;
    foreach (cases[index]) total_errors += cases[index].err_line.size();
    foreach (cases[index]) begin
      if (cases[index].name == ev_hold_case) begin
        automatic int held = cases[index].err_line.size();
        automatic int merged = (held - 1 > 127) ? 127 : held - 1;
        total_errors -= held - 1 - merged;
        check(rerr_merged.size() >= 2 && rerr_merged[0] == 0 && rerr_merged[1] == merged &&
              rerr_lines[0] == cases[index].err_line[0],
              $sformatf("%s: %0d beats lost while held, events merged %p, expected 0 and %0d",
                        ev_hold_case, held, rerr_merged, merged));
      end
    end
    check(events_rerr == total_errors,
          $sformatf("%0d STAGE_RERR events, %0d lost beats", events_rerr, total_errors));
    check(events_unc == (upset_bits > 1 ? 1 : 0), $sformatf("%0d DWT_UNC events", events_unc));
    check(cor_count == (upset_bits == 1 ? 1 : 0), $sformatf("%0d corrections counted", cor_count));
    $display("tb_dwt: %0d voted copies flipped, %0d vote corrections counted", vote_flips,
             vote_cor_count);
    check(vote_cor_count == vote_flips, $sformatf("%0d vote corrections for %0d flips",
                                                  vote_cor_count, vote_flips));
    check(pending.size() == 0, $sformatf("%0d tiles never started", pending.size()));
    if (speed_limit > 0.0) begin
      $display("tb_dwt: lowest throughput %0.3f engine samples per cycle", speed_min);
      check(speed_min >= speed_limit,
            $sformatf("throughput %0.3f below %0.2f", speed_min, speed_limit));
    end
    $display("tb_dwt: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
