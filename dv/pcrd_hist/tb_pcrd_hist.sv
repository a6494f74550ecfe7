// Histogram and key walk testbench

`timescale 1ns / 1ps

`include "ij2_widths.vh"

module tb_pcrd_hist;

  `include "ij2_defs.vh"

  localparam BIN_W = 11;
  localparam TGT_W = 36;
  localparam LAYERS = 8;
  localparam HIST_DRAIN = IJ2_PCRD_HIST_DRAIN;
  localparam CLEAR_CYCLES = 512;
  localparam WALK_MIN = 1026;
  localparam WALK_MAX = 1032 + LAYERS - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  wire hist_ready;
  logic add_valid = 1'b0;
  logic [BIN_W-1:0] add_bin = '0;
  logic add_first = 1'b0;
  logic [19:0] add_dlen = '0;
  logic walk_go = 1'b0;
  logic [2:0] walk_last = '0;
  logic [7:0] walk_packets = '0;
  logic [LAYERS*TGT_W-1:0] walk_targets = '0;
  wire walk_done;
  wire [LAYERS*BIN_W-1:0] walk_keys;
  wire [LAYERS*TGT_W-1:0] walk_rooms;
  wire [LAYERS*TGT_W-1:0] walk_estimates;
  wire cor;
  wire unc;
  wire vote_err;

  int passed = 0;
  int failed = 0;
  int cor_count = 0;
  int unc_count = 0;
  int vote_count = 0;
  int cycle = 0;

  always #1 clk = ~clk;

  ij2_pcrd_hist dut (
      .clk(clk),
      .rst_n(rst_n),
      .hist_ready(hist_ready),
      .add_valid(add_valid),
      .add_bin(add_bin),
      .add_first(add_first),
      .add_dlen(add_dlen),
      .walk_go(walk_go),
      .walk_last(walk_last),
      .walk_packets(walk_packets),
      .walk_targets(walk_targets),
      .walk_done(walk_done),
      .walk_keys(walk_keys),
      .walk_rooms(walk_rooms),
      .walk_estimates(walk_estimates),
      .cor(cor),
      .unc(unc),
      .vote_err(vote_err)
  );

  bind ij2_pcrd_hist ij2_pcrd_hist_chk u_chk (.*);

  function automatic int max_int(input int first, input int second);
    return first > second ? first : second;
  endfunction

  // count error pulses
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (cor) cor_count <= cor_count + 1;
      if (unc) unc_count <= unc_count + 1;
      if (vote_err) vote_count <= vote_count + 1;
    end
  end

  // flip bits of one bin's word in one copy of the histogram RAM
  task automatic upset_word(input int copy, input int bin, input int first_bit, input int second_bit);
    int ram = copy * 2 + bin % 2;
    int word = bin / 2;
    int row = word / 128;
    int addr = word % 128;
    logic [63:0] mask = (64'd1 << first_bit) | (second_bit >= 0 ? (64'd1 << second_bit) : 64'd0);
    case (ram * 4 + row)
      0: dut.g_ram[0].u_ram.u_ram.g_macro.g_row[0].g_col[0].g_kind.u_macro.mem_q[addr] ^= mask;
      1: dut.g_ram[0].u_ram.u_ram.g_macro.g_row[1].g_col[0].g_kind.u_macro.mem_q[addr] ^= mask;
      2: dut.g_ram[0].u_ram.u_ram.g_macro.g_row[2].g_col[0].g_kind.u_macro.mem_q[addr] ^= mask;
      3: dut.g_ram[0].u_ram.u_ram.g_macro.g_row[3].g_col[0].g_kind.u_macro.mem_q[addr] ^= mask;
      4: dut.g_ram[1].u_ram.u_ram.g_macro.g_row[0].g_col[0].g_kind.u_macro.mem_q[addr] ^= mask;
      5: dut.g_ram[1].u_ram.u_ram.g_macro.g_row[1].g_col[0].g_kind.u_macro.mem_q[addr] ^= mask;
      6: dut.g_ram[1].u_ram.u_ram.g_macro.g_row[2].g_col[0].g_kind.u_macro.mem_q[addr] ^= mask;
      7: dut.g_ram[1].u_ram.u_ram.g_macro.g_row[3].g_col[0].g_kind.u_macro.mem_q[addr] ^= mask;
      8: dut.g_ram[2].u_ram.u_ram.g_macro.g_row[0].g_col[0].g_kind.u_macro.mem_q[addr] ^= mask;
      9: dut.g_ram[2].u_ram.u_ram.g_macro.g_row[1].g_col[0].g_kind.u_macro.mem_q[addr] ^= mask;
      10: dut.g_ram[2].u_ram.u_ram.g_macro.g_row[2].g_col[0].g_kind.u_macro.mem_q[addr] ^= mask;
      11: dut.g_ram[2].u_ram.u_ram.g_macro.g_row[3].g_col[0].g_kind.u_macro.mem_q[addr] ^= mask;
      12: dut.g_ram[3].u_ram.u_ram.g_macro.g_row[0].g_col[0].g_kind.u_macro.mem_q[addr] ^= mask;
      13: dut.g_ram[3].u_ram.u_ram.g_macro.g_row[1].g_col[0].g_kind.u_macro.mem_q[addr] ^= mask;
      14: dut.g_ram[3].u_ram.u_ram.g_macro.g_row[2].g_col[0].g_kind.u_macro.mem_q[addr] ^= mask;
      default: dut.g_ram[3].u_ram.u_ram.g_macro.g_row[3].g_col[0].g_kind.u_macro.mem_q[addr] ^= mask;
    endcase
  endtask

  // one pass as read from the case file
  int add_count;
  int pass_last;
  int pass_packets;
  string pass_flag;
  int upset_bin;
  logic [BIN_W-1:0] pass_bins[$];
  bit pass_firsts[$];
  logic [19:0] pass_dlens[$];
  logic [TGT_W-1:0] targets[LAYERS];
  logic [BIN_W-1:0] expected_keys[LAYERS];
  logic [TGT_W-1:0] expected_rooms[LAYERS];
  logic [TGT_W-1:0] expected_estimates[LAYERS];
  bit estimate_known[LAYERS];

  task automatic wait_ready(input string label);
    int waited = 0;
    @(negedge clk);
    while (!hist_ready) begin
      @(negedge clk);
      waited++;
      if (waited > 4000) begin
        failed++;
        $error("tb_pcrd_hist: %s, histogram never ready", label);
        break;
      end
    end
  endtask

  // drive the adds, with idle cycles in some passes
  task automatic drive_adds(input int idle_percent);
    for (int index = 0; index < add_count; index++) begin
      while ($urandom_range(99) < idle_percent) begin
        add_valid <= 1'b0;
        add_bin <= $urandom();
        add_dlen <= $urandom();
        add_first <= $urandom();
        @(posedge clk);
      end
      add_valid <= 1'b1;
      add_bin <= pass_bins[index];
      add_first <= pass_firsts[index];
      add_dlen <= pass_dlens[index];
      @(posedge clk);
    end
    add_valid <= 1'b0;
  endtask

  // flip the planned bits once the last add is written back
  task automatic plant_upset(input int pass_index);
    if (pass_flag == "cor") begin
      upset_word(pass_index % 2, upset_bin, $urandom_range(50), -1);
    end else if (pass_flag == "unc") begin
      upset_word(0, upset_bin, 3, 40);
      upset_word(1, upset_bin, 7, 22);
    end else if (pass_flag == "unc_copy0") begin
      upset_word(0, upset_bin, 3, 40);
    end else if (pass_flag == "unc_copy1") begin
      upset_word(1, upset_bin, 7, 22);
    end
  endtask

  // start the walk and count its cycles up to walk_done; a walk cut by reset gives -1
  task automatic run_walk(input int cut_at, input int pass_index, output int cycles);
    walk_go <= 1'b1;
    walk_last <= 3'(pass_last);
    walk_packets <= 8'(pass_packets);
    for (int layer = 0; layer < LAYERS; layer++) begin
      walk_targets[layer*TGT_W+:TGT_W] <= layer <= pass_last ? targets[layer] : {$urandom(), $urandom()};
    end
    @(posedge clk);
    walk_go <= 1'b0;
    walk_targets <= {9{$urandom()}};
    walk_packets <= $urandom();
    walk_last <= $urandom();
    plant_upset(pass_index);
    cycles = 0;
    forever begin
      @(negedge clk);
      if (walk_done) break;
      @(posedge clk);
      cycles++;
      if (cut_at > 0 && cycles == cut_at) begin
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        cycles = -1;
        return;
      end
      if (cycles > 2 * WALK_MAX) begin
        failed++;
        $error("tb_pcrd_hist: walk never done");
        return;
      end
    end
  endtask

  // compare every layer with the reference
  task automatic check_results(input int pass_index);
    int errors = 0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      automatic logic [BIN_W-1:0] key = walk_keys[layer*BIN_W+:BIN_W];
      automatic logic [TGT_W-1:0] room = walk_rooms[layer*TGT_W+:TGT_W];
      automatic logic [TGT_W-1:0] estimate = walk_estimates[layer*TGT_W+:TGT_W];
      if (key !== expected_keys[layer] || room !== expected_rooms[layer] ||
          (estimate_known[layer] && estimate !== expected_estimates[layer])) begin
        errors++;
        $error("tb_pcrd_hist: pass %0d layer %0d: key %0d room %0d estimate %0d, expected %0d %0d %0d",
               pass_index, layer, key, room, estimate, expected_keys[layer],
               expected_rooms[layer], expected_estimates[layer]);
      end
    end
    if (errors == 0) passed++;
    else failed++;
  endtask

  initial begin
    int fd;
    int pass_index = 0;
    string cases_file;
    string line;
    int clear_cycles = 0;
    int resets = 0;
    if (!$value$plusargs("cases=%s", cases_file)) cases_file = "hist.txt";
    fd = $fopen(cases_file, "r");
    if (fd == 0) begin
      $display("tb_pcrd_hist: 0 passed, 1 failed");
      $fatal(1, "tb_pcrd_hist: cannot open %s", cases_file);
    end

    // clear after reset
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    while (!hist_ready) begin
      @(negedge clk);
      clear_cycles++;
      if (clear_cycles > 4 * CLEAR_CYCLES) break;
    end
    if (clear_cycles < CLEAR_CYCLES || clear_cycles > CLEAR_CYCLES + 4) begin
      failed++;
      $error("tb_pcrd_hist: clear after reset took %0d cycles", clear_cycles);
    end else begin
      $display("tb_pcrd_hist: RAM clear %0d cycles after reset", clear_cycles);
    end

    while ($fgets(line, fd)) begin
      int walk_cycles;
      int cor_before, unc_before;
      int idle_percent, drain;
      bit double_flip;
      if ($sscanf(line, "pass %d %d %d %s %d", add_count, pass_last, pass_packets, pass_flag,
                  upset_bin) != 5) begin
        $fatal(1, "tb_pcrd_hist: bad line in %s: %s", cases_file, line);
      end
      pass_bins.delete();
      pass_firsts.delete();
      pass_dlens.delete();
      for (int index = 0; index < add_count; index++) begin
        int first;
        logic [BIN_W-1:0] bin;
        logic [19:0] dlen;
        void'($fscanf(fd, "%h %d %h\n", bin, first, dlen));
        pass_bins.push_back(bin);
        pass_firsts.push_back(first[0]);
        pass_dlens.push_back(dlen);
      end
      void'($fscanf(fd, "targets %h %h %h %h %h %h %h %h\n", targets[0], targets[1], targets[2],
                    targets[3], targets[4], targets[5], targets[6], targets[7]));
      void'($fscanf(fd, "expect %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
                    expected_keys[0], expected_rooms[0], expected_estimates[0],
                    expected_keys[1], expected_rooms[1], expected_estimates[1],
                    expected_keys[2], expected_rooms[2], expected_estimates[2],
                    expected_keys[3], expected_rooms[3], expected_estimates[3],
                    expected_keys[4], expected_rooms[4], expected_estimates[4],
                    expected_keys[5], expected_rooms[5], expected_estimates[5],
                    expected_keys[6], expected_rooms[6], expected_estimates[6],
                    expected_keys[7], expected_rooms[7], expected_estimates[7]));
      for (int layer = 0; layer < LAYERS; layer++) begin
        estimate_known[layer] = (layer <= pass_last);
      end

      double_flip = (pass_flag == "unc" || pass_flag == "unc_add" || pass_flag == "unc_copy0" ||
                    pass_flag == "unc_copy1");

      // The two adds of a pair must take consecutive cycles to land in different copies, so
      // the passes with a one-copy upset run with no idle cycles.
      idle_percent = ($urandom_range(2) == 0) ? 30 : 0;
      if (pass_flag == "unc_copy0" || pass_flag == "unc_copy1") idle_percent = 0;
      drain = (pass_flag == "gap" || $urandom_range(1)) ? HIST_DRAIN : HIST_DRAIN + $urandom_range(20);

      // back-to-back: the adds start as soon as the histogram is ready
      wait_ready($sformatf("pass %0d", pass_index));
      cor_before = cor_count;
      unc_before = unc_count;

      // a lost word read by an add counts as zero, which a clear word is
      if (pass_flag == "unc_add") begin
        upset_word(0, upset_bin, 5, 9);
        upset_word(1, upset_bin, 30, 44);
      end
      drive_adds(idle_percent);
      repeat (drain - 1) @(posedge clk);

      if (pass_flag == "reset") begin
        run_walk(100 + $urandom_range(800), pass_index, walk_cycles);
        resets++;
        clear_cycles = 0;
        while (!hist_ready) begin
          @(negedge clk);
          clear_cycles++;
          if (clear_cycles > 4 * CLEAR_CYCLES) break;
        end
        if (clear_cycles < CLEAR_CYCLES - 4) begin
          failed++;
          $error("tb_pcrd_hist: ready %0d cycles after a reset in a walk", clear_cycles);
        end
        $display("tb_pcrd_hist: pass %0d reset in the walk, ready again after %0d cycles",
                 pass_index, clear_cycles);
        drive_adds(0);
        repeat (HIST_DRAIN - 1) @(posedge clk);
        cor_before = cor_count;
        unc_before = unc_count;
      end

      run_walk(0, pass_index, walk_cycles);
      check_results(pass_index);
      // the walk ends with the sweep, or 1,032 + z - K_z cycles after walk_go
      if (walk_cycles != max_int(WALK_MIN, 1032 + pass_last - int'(expected_keys[pass_last]))) begin
        failed++;
        $error("tb_pcrd_hist: pass %0d walk took %0d cycles", pass_index, walk_cycles);
      end
      if (pass_flag == "cor" && (cor_count - cor_before != 1 || unc_count != unc_before)) begin
        failed++;
        $error("tb_pcrd_hist: pass %0d, %0d corrections and %0d lost words for one flipped bit",
               pass_index, cor_count - cor_before, unc_count - unc_before);
      end else if (double_flip && (unc_count == unc_before || cor_count != cor_before)) begin
        failed++;
        $error("tb_pcrd_hist: pass %0d, two flipped bits gave %0d lost words and %0d corrections",
               pass_index, unc_count - unc_before, cor_count - cor_before);
      end else if (pass_flag != "cor" && !double_flip &&
                   (cor_count != cor_before || unc_count != unc_before)) begin
        failed++;
        $error("tb_pcrd_hist: pass %0d, error pulses with no upset", pass_index);
      end
      $display("tb_pcrd_hist: pass %0d (%0d adds, last layer %0d, %s) walk %0d cycles, keys %0d %0d %0d %0d %0d %0d %0d %0d",
               pass_index, add_count, pass_last, pass_flag, walk_cycles,
               walk_keys[0*BIN_W+:BIN_W], walk_keys[1*BIN_W+:BIN_W], walk_keys[2*BIN_W+:BIN_W],
               walk_keys[3*BIN_W+:BIN_W], walk_keys[4*BIN_W+:BIN_W], walk_keys[5*BIN_W+:BIN_W],
               walk_keys[6*BIN_W+:BIN_W], walk_keys[7*BIN_W+:BIN_W]);
      pass_index++;
    end
    $fclose(fd);

    if (vote_count != 0) begin
      failed++;
      $error("tb_pcrd_hist: %0d vote errors with no upset", vote_count);
    end
    $display("tb_pcrd_hist: %0d passed, %0d failed, %0d resets in a walk", passed, failed, resets);
    if (failed != 0 || pass_index == 0) $fatal(1, "tb_pcrd_hist: FAILED");
    $finish;
  end

endmodule
