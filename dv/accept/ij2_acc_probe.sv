// Acceptance probes

// Count coding cycles of every engine from the dispatcher's start and result pulses
module ij2_acc_engines (
    input logic       clk,
    input logic       rst_n,
    input logic [7:0] eng_start_valid,
    input logic [7:0] eng_res_valid
);
  longint busy_cycles[8];
  int started[8];
  int finished[8];
  longint window_start = -1;
  longint window_end = -1;
  longint cycle = 0;

  initial
    foreach (busy_cycles[e]) begin
      busy_cycles[e] = 0;
      started[e] = 0;
      finished[e] = 0;
    end

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      for (int e = 0; e < 8; e++) begin
        if (started[e] > finished[e]) busy_cycles[e]++;
        if (eng_start_valid[e]) begin
          started[e]++;
          if (window_start < 0) window_start = cycle;
        end
        if (eng_res_valid[e]) begin
          finished[e]++;
          window_end = cycle;
        end
      end
    end
  end
endmodule

// Flip two bits of the next word written into one chosen macro, which SECDED cannot correct
module ij2_acc_double_flip #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 2,
    parameter int ADDR_W = 1
) (
    input logic              clk,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr
);
  string path;
  bit chosen = 0;
  int done = 0;
  int written_word = -1;
  int engine = -1;
  bit armed_flip = 0;

  function automatic bit has(string text, string part);
    for (int i = 0; i + part.len() <= text.len(); i++) if (text.substr(i, i + part.len() - 1) == part) return 1;
    return 0;
  endfunction

  // Choose the named macro of every engine in the mask
  initial begin
    string wanted;
    int mask;
    path = $sformatf("%m");
    if ($value$plusargs("acc_double_path=%s", wanted) && $value$plusargs("acc_double_engines=%h", mask))
      for (int e = 0; e < 8; e++)
        if (mask[e] && has(path, $sformatf("g_eng[%0d].u_engine.%s", e, wanted))) begin
          engine = e;
          chosen = 1;
        end
  end

  // Arm one flip per job of the engine: the next one only after that engine has sent a result
  initial begin
    int count;
    wait (chosen);
    if (!$value$plusargs("acc_double_count=%d", count)) count = 2;
    for (int flip = 0; flip < count; flip++) begin
      int results;
      armed_flip = 1;
      wait (done > flip);
      results = tb_top.u_dut.u_disp.u_acc_engines.finished[engine];
      wait (tb_top.u_dut.u_disp.u_acc_engines.finished[engine] > results);
    end
  end

  always @(posedge clk)
    if (armed_flip && en && we) begin
      written_word = addr;
      armed_flip = 0;
    end

  always @(negedge clk) begin
    if (written_word >= 0) begin
      u_macro.mem_q[written_word][3] = ~u_macro.mem_q[written_word][3];
      u_macro.mem_q[written_word][17] = ~u_macro.mem_q[written_word][17];
      $display("[%0t] ACC double flip %s word %0d bits 3 and 17", $time, path, written_word);
      written_word = -1;
      done++;
    end
  end
endmodule

// Port measurements and directed upsets, bound into the testbench top
module ij2_acc_probe
  import ij2_tb_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] s_pix_tvalid,
    input logic [ 3:0] s_pix_tready,
    input logic [ 3:0] s_pix_tuser,
    input logic        m_cs_tvalid,
    input logic        m_cs_tready,
    input logic        m_cs_tlast,
    input logic [ 1:0] m_cs_tdest
);
  longint cycle = 0;
  longint first_sof[4];
  longint last_sample[4];
  longint stalls[4];
  longint samples[4];
  int tileparts[4];

  initial
    for (int b = 0; b < 4; b++) begin
      first_sof[b] = -1;
      last_sample[b] = -1;
      stalls[b] = 0;
      samples[b] = 0;
      tileparts[b] = 0;
    end

  // Measure each pixel input from its first SOF to its last sample
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      for (int b = 0; b < 4; b++) begin
        if (s_pix_tvalid[b] && s_pix_tready[b] && s_pix_tuser[b] && first_sof[b] < 0) first_sof[b] = cycle;
        if (first_sof[b] >= 0 && s_pix_tvalid[b] && !s_pix_tready[b]) stalls[b]++;
        if (s_pix_tvalid[b] && s_pix_tready[b] && (first_sof[b] >= 0)) begin
          samples[b]++;
          last_sample[b] = cycle;
        end
      end
      if (m_cs_tvalid && m_cs_tready && m_cs_tlast) begin
        $display("ACC tilepart band %0d index %0d cycle %0d", m_cs_tdest, tileparts[m_cs_tdest], cycle);
        tileparts[m_cs_tdest]++;
      end
    end
  end

  // List the upset targets by kind so that directed flips can name them
  initial begin
    wait (upset_registry_ready);
    if ($test$plusargs("acc_list_targets")) begin
      foreach (ram_paths[i]) $display("ACC target ram %0d %0d %s", i, ram_is_protected(ram_paths[i]), ram_paths[i]);
      foreach (vote_word_paths[i]) $display("ACC target vote_word %0d %s", i, vote_word_paths[i]);
      foreach (vote_bit_paths[i]) $display("ACC target vote_bit %0d %s", i, vote_bit_paths[i]);
    end
  end

  // Flip one copy of a bit-voted register of an engine some cycles after that engine starts a job
  task automatic flip_voted(string name, int engine, int delay);
    int target;
    int jobs_seen;
    string wanted;
    target = -1;
    wanted = $sformatf("g_eng[%0d].u_engine.%s", engine, name);
    foreach (vote_bit_paths[i])
      for (int c = 0; c + wanted.len() <= vote_bit_paths[i].len(); c++)
        if (vote_bit_paths[i].substr(c, c + wanted.len() - 1) == wanted) target = i;
    if (target < 0) begin
      fail("acc", {"no voted register ", wanted});
      return;
    end
    jobs_seen = tb_top.u_dut.u_disp.u_acc_engines.started[engine];
    wait (tb_top.u_dut.u_disp.u_acc_engines.started[engine] > jobs_seen);
    repeat (delay) @(posedge clk);
    if (tb_top.u_dut.u_disp.u_acc_engines.started[engine] <= tb_top.u_dut.u_disp.u_acc_engines.finished[engine])
      fail("acc", "the engine finished its job before the flip");
    @(negedge clk);
    upset_target_kind = UPSET_VOTE_BIT;
    upset_target_index = target;
    upset_bit_pick = 15;
    upset_copy_pick = 1;
    upset_done = 0;
    upset_applied = 0;
    upset_go = 1;
    wait (upset_done);
    upset_go = 0;
    tb_top.u_upset.injected[UPSET_VOTE_BIT]++;
    $display("[%0t] ACC flip %s while engine %0d codes job %0d", $time, upset_report, engine,
             tb_top.u_dut.u_disp.u_acc_engines.started[engine]);
  endtask

  // Arm the directed upsets and memory errors named on the command line
  initial begin
    int engine;
    int delay;
    longint unsigned low;
    longint unsigned high;
    wait (upset_registry_ready);
    #2;
    if ($value$plusargs("acc_rerr_lo=%h", low) && $value$plusargs("acc_rerr_hi=%h", high)) begin
      tb_top.u_mem.add_read_error(32'(low), 32'(high), tb_top.u_mem.ERR_SLVERR);
      $display("ACC read error armed on %08x to %08x", low, high);
    end
    if ($value$plusargs("acc_mq_engine=%d", engine)) begin
      if (!$value$plusargs("acc_mq_delay=%d", delay)) delay = 300;
      flip_voted("u_mq.u_a_vote", engine, delay);
    end
  end

  // Flip one bit of a listed register at the chosen cycle. A candidate whose stored value does not
  // change (a word outside the array's range) is passed over for the next one.
  initial begin
    longint at;
    string rest;
    if ($value$plusargs("acc_dp_cycle=%d", at) && $value$plusargs("acc_dp_targets=%s", rest)) begin
      bit changed;
      changed = 0;
      wait (cycle >= at);
      @(negedge clk);
      while (!changed && rest.len() != 0) begin
        int index;
        int word;
        int bit_index;
        string tail;
        tail = "";
        if ($sscanf(rest, "%d,%d,%d;%s", index, word, bit_index, tail) < 3) break;
        rest = tail;
        tb_top.u_acc_dp_table.flip(index, word, bit_index, changed);
        $display("[%0t] ACC datapath %s %s word %0d bit %0d at cycle %0d", $time, changed ? "flip" : "unchanged",
                 tb_top.u_acc_dp_table.name_of(index), word, bit_index, cycle);
      end
      if (!changed) $display("[%0t] ACC datapath flip skipped, no candidate changed", $time);
    end
  end

  // Print the port figures when the run ends
  final begin
    for (int b = 0; b < 4; b++)
      $display("ACC pixel band %0d first_sof %0d last_sample %0d samples %0d stalls %0d", b, first_sof[b],
               last_sample[b], samples[b], stalls[b]);
    for (int e = 0; e < 8; e++)
      $display("ACC engine %0d busy %0d jobs %0d", e, tb_top.u_dut.u_disp.u_acc_engines.busy_cycles[e],
               tb_top.u_dut.u_disp.u_acc_engines.finished[e]);
    $display("ACC engine window %0d %0d", tb_top.u_dut.u_disp.u_acc_engines.window_start,
             tb_top.u_dut.u_disp.u_acc_engines.window_end);
    $display("ACC end cycle %0d", cycle);
  end
endmodule

bind tb_top ij2_acc_probe u_acc (.*);

bind ij2_disp ij2_acc_engines u_acc_engines (
    .clk(clk),
    .rst_n(rst_n),
    .eng_start_valid(eng_start_valid),
    .eng_res_valid(eng_res_valid)
);

bind fakeram7_128x64 ij2_acc_double_flip #(
    .WIDTH(64),
    .DEPTH(128),
    .ADDR_W(7)
) u_acc_double (
    .clk(clk),
    .en(ce_in),
    .we(we_in),
    .addr(addr_in)
);
