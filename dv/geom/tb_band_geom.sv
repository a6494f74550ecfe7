// Band geometry testbench

module tb_band_geom;
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic start = 1'b0;
  logic [11:0] tile_w;
  logic [11:0] tile_h;
  logic [2:0] levels;
  logic busy;
  logic done;
  logic [3:0] rd_sb;
  logic [11:0] rd_w;
  logic [11:0] rd_h;
  logic [5:0] rd_nbx;
  logic [5:0] rd_nby;
  logic [10:0] rd_base;
  logic [2:0] rd_level;
  logic [1:0] rd_orient;
  logic [10:0] nblocks;
  logic vote_cor;
  logic vote_unc;
  int cor_count = 0;
  int passed = 0;
  int failed = 0;

  always #1 clk = ~clk;

  ij2_band_geom dut (.*);

  always @(posedge clk) if (rst_n && vote_cor) cor_count++;

  // reference sizes by repeated halving
  task automatic check_tile(input int w, input int h, input int nlev);
    int low_w[0:5];
    int low_h[0:5];
    int exp_w, exp_h, exp_base, sb, res, orient, lev, nbx, nby, errors;
    low_w[0] = w;
    low_h[0] = h;
    for (int d = 1; d <= 5; d++) begin
      low_w[d] = (low_w[d-1] + 1) / 2;
      low_h[d] = (low_h[d-1] + 1) / 2;
    end
    @(negedge clk);
    tile_w = w[11:0];
    tile_h = h[11:0];
    levels = nlev[2:0];
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    wait (done);
    @(negedge clk);
    exp_base = 0;
    errors = 0;
    for (sb = 0; sb < 16; sb++) begin
      if (sb == 0) begin
        lev = nlev; orient = 0; exp_w = low_w[nlev]; exp_h = low_h[nlev];
      end else begin
        res = (sb - 1) / 3 + 1;
        orient = (sb - 1) % 3 + 1;
        lev = nlev + 1 - res;
        if (res > nlev) begin
          exp_w = 0; exp_h = 0;
        end else begin
          exp_w = (orient == 2) ? low_w[lev] : low_w[lev-1] - low_w[lev];
          exp_h = (orient == 1) ? low_h[lev] : low_h[lev-1] - low_h[lev];
        end
      end
      nbx = (exp_w + 63) / 64;
      nby = (exp_h + 63) / 64;
      rd_sb = sb[3:0];
      #0.1;
      if (rd_w != exp_w || rd_h != exp_h || rd_nbx != nbx || rd_nby != nby || rd_base != exp_base ||
          (exp_w != 0 && rd_level != lev) || rd_orient != orient) begin
        $display("  tile %0dx%0d L%0d sb %0d: got %0dx%0d base %0d, expected %0dx%0d base %0d",
                 w, h, nlev, sb, rd_w, rd_h, rd_base, exp_w, exp_h, exp_base);
        errors++;
      end
      exp_base += nbx * nby;
    end
    if (nblocks != exp_base) errors++;
    if (vote_unc) errors++;
    if (errors == 0) passed++; else failed++;
  endtask

  // Flip one copy of a table entry and of the sequencer: the tile must come out unchanged and
  // each flip must be counted once.
  task automatic check_single_upsets();
    int cor_before;
    cor_before = cor_count;
    fork
      begin
        @(posedge clk iff dut.geom_busy_q && dut.geom_idx_q == 4'd6);
        @(negedge clk);
        dut.u_seq.copy_b_q[3] ^= 1'b1;
        $display("  upset: sequencer base bit 3 of copy B");
      end
      check_tile(300, 200, 5);
    join
    @(negedge clk);
    dut.g_tab[4].u_entry.copy_c_q[20] ^= 1'b1;
    $display("  upset: table entry 4 bit 20 of copy C");
    repeat (3) @(negedge clk);
    check_tile(300, 200, 5);
    if (cor_count - cor_before == 2 && !vote_unc) passed++;
    else begin
      failed++;
      $display("  %0d corrections counted for two single upsets", cor_count - cor_before);
    end
  endtask

  // Flip different bits of two copies of one entry: no two copies agree any longer.
  task automatic check_double_upset();
    dut.g_tab[7].u_entry.copy_b_q[9] ^= 1'b1;
    dut.g_tab[7].u_entry.copy_c_q[30] ^= 1'b1;
    $display("  upset: table entry 7, bit 9 of copy B and bit 30 of copy C");
    repeat (2) @(negedge clk);
    if (vote_unc) passed++;
    else begin
      failed++;
      $display("  no uncorrectable error after a double upset");
    end
    check_tile(300, 200, 5);
    if (!vote_unc) passed++;
    else begin
      failed++;
      $display("  uncorrectable error held after the entry was rewritten");
    end
  endtask

  // Watch the outputs for longer than a whole walk: with no start the walker must stay idle.
  task automatic check_idle(input string when);
    int busy_cycles = 0;
    int done_cycles = 0;
    repeat (40) begin
      @(negedge clk);
      if (busy) busy_cycles++;
      if (done) done_cycles++;
    end
    if (busy_cycles == 0 && done_cycles == 0) passed++;
    else begin
      failed++;
      $display("  %s: busy for %0d and done for %0d of 40 cycles without a start", when,
               busy_cycles, done_cycles);
    end
  endtask

  // Reset in the middle of a walk, then describe a tile from scratch.
  task automatic check_reset_in_walk();
    @(negedge clk);
    tile_w = 12'd640;
    tile_h = 12'd480;
    levels = 3'd4;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    repeat (11) @(negedge clk);
    rst_n = 1'b0;
    $display("  reset at subband %0d of the walk", dut.geom_idx_q);
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    check_idle("after a reset inside a walk");
    check_tile(640, 480, 4);
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("band geometry: idle after reset");
    check_idle("after reset");
    $display("band geometry: fixed cases");
    check_tile(256, 256, 5);
    check_tile(2048, 2048, 5);
    check_tile(1, 1, 5);
    check_tile(44, 4, 5);
    check_tile(2047, 3, 1);
    $display("band geometry: random cases");
    for (int n = 0; n < 200; n++) begin
      check_tile($urandom_range(1, 2048), $urandom_range(1, 2048), $urandom_range(1, 5));
    end
    $display("band geometry: reset inside a walk");
    check_reset_in_walk();
    $display("band geometry: upsets");
    check_single_upsets();
    check_double_upset();
    $display("band geometry: %0d corrections counted", cor_count);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("band geometry mismatches");
    $finish;
  end

  initial begin
    #200000;
    $error("watchdog expired");
    $finish;
  end
endmodule
