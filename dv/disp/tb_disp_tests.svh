// Dispatcher tests, directed and random

task automatic test_basic();
  start_test("basic");
  pct_ready_stall = 20;
  pct_ret_stall = 30;
  send_random(300, 3);
  end_test();
  report_test();
endtask

task automatic test_random_faults(input int count, input int window);
  start_test($sformatf("random faults, window %0d", window));
  fence_win = window;
  pct_fault = 6;
  pct_lost = 4;
  pct_cwerr = 4;
  pct_hang = 3;
  pct_slow = 5;
  pct_late = 50;
  pct_ready_stall = 15;
  pct_ret_stall = 30;
  pct_ev_stall = 50;
  for (int round = 0; round < 4; round++) begin
    send_random(count / 4, 4);
    clear_fences();
  end
  end_test();
  report_test();
endtask

// a retry never starts while the killed attempt may still run
task automatic test_kill_then_retry();
  start_test("kill then retry");
  forced[0].push_back(OUT_HANG);
  send_desc(make_desc(0, 0, 0));
  send_desc(make_desc(0, 0, 0));
  send_desc(make_desc(1, 0, 0));
  end_test();
  if (expect_kills != 1) fail($sformatf("%0d kills, expected 1", expect_kills));
  report_test();
endtask

// a job that never starts is killed after the base allowance
task automatic test_never_started();
  start_test("job that never starts");
  forced[0].push_back(OUT_STUCK);
  send_desc(make_desc(0, 0, 0));
  end_test();
  if (expect_kills != 1) fail($sformatf("%0d kills, expected 1", expect_kills));
  report_test();
endtask

// an upset in one copy of a fence table word is corrected and counted
task automatic test_vote_upset();
  int pulses = 0;
  start_test("fence table upset");
  fence_engines(8'h20);
  dut.u_fence.g_fence[5].u_fence.copy_b_q[9] = 1'b0;
  dut.u_fence.g_fence[2].u_fence.copy_c_q[8] = 1'b1;
  repeat (6) begin
    @(negedge clk);
    if (cor[5]) pulses++;
  end
  if (pulses != 2) fail($sformatf("%0d vote correction pulses, expected 2", pulses));
  if (disp_fenced != 8'h20) fail($sformatf("fence mask %h after an upset, expected 20", disp_fenced));
  if (cor[4:0] != 0) fail("correction pulse on another counter");
  send_random(40, 0);
  end_test();
  report_test();
endtask

// one copy flipped in each kind of voted register under traffic
task automatic test_voted_upsets();
  int pulses = 0;
  start_test("voted register upsets");
  pct_ready_stall = 20;
  pct_ret_stall = 30;
  fork
    send_random(120, 3);
    begin
      repeat (60) @(negedge clk);
      dut.u_slots.g_slot[3].u_ctl.copy_a_q[0] ^= 1'b1;
      repeat (10) @(negedge clk);
      dut.u_slots.g_slot[5].u_timer.u_state.copy_b_q[2] ^= 1'b1;
      repeat (10) @(negedge clk);
      dut.u_ctl.copy_c_q[20] ^= 1'b1;
      repeat (10) @(negedge clk);
      dut.u_rob.u_ctl.copy_a_q[7] ^= 1'b1;
      repeat (10) @(negedge clk);
      dut.u_retry_q.g_vote.u_entry.copy_b_q[5] ^= 1'b1;
      repeat (10) @(negedge clk);
      mem_vote_err = 1'b1;
      @(negedge clk);
      mem_vote_err = 1'b0;
    end
    begin
      repeat (150) begin
        @(negedge clk);
        if (cor[5]) pulses++;
      end
    end
  join
  end_test();
  if (pulses != 6) fail($sformatf("%0d vote correction pulses, expected 6", pulses));
  report_test();
endtask

// upsets in the reorder buffer RAM and the outcome store, one and two bits per entry
task automatic test_rob_upsets();
  int serials[24];
  start_test("reorder buffer and outcome store upsets");
  pct_ret_stall = 100;
  for (int n = 0; n < 24; n++) begin
    logic [79:0] desc = make_desc(0, 0, 0);
    serials[n] = serial_of(desc);
    send_desc(desc);
  end
  repeat (400) @(negedge clk);
  if (dut.complete_q[23:0] != 24'hFFFFFF) fail("entries not complete before the upsets");

  // entry 6 (word 3) and the outcome of entry 14 are corrected
  dut.u_rob.u_ram.g_macro.g_row[0].g_col[0].g_kind.u_macro.mem_q[3][25] ^= 1'b1;
  dut.u_outcome.data_q[14][3] ^= 1'b1;

  // the key copies of entries 14 and 16 take one and two flips, both corrected from the entry
  dut.u_rob.u_key_ram.g_array.mem_q[7][3] ^= 1'b1;
  dut.u_rob.u_key_ram.g_array.mem_q[8][5] ^= 1'b1;
  dut.u_rob.u_key_ram.g_array.mem_q[8][6] ^= 1'b1;

  // entry 10 (word 5) loses two tile-column bits, which its key copy restores, entry 12 two
  // height bits in the third 28-bit macro column, which stay as read, and the outcome of entry
  // 18 two payload bits
  dut.u_rob.u_ram.g_macro.g_row[0].g_col[0].g_kind.u_macro.mem_q[5][20] ^= 1'b1;
  dut.u_rob.u_ram.g_macro.g_row[0].g_col[0].g_kind.u_macro.mem_q[5][21] ^= 1'b1;
  rob_unc_mask[serials[10]] = '0;
  rob_unc_detail[serials[10]] = 3'b001;
  dut.u_rob.u_ram.g_macro.g_row[0].g_col[2].g_kind.u_macro.mem_q[6][4] ^= 1'b1;
  dut.u_rob.u_ram.g_macro.g_row[0].g_col[2].g_kind.u_macro.mem_q[6][5] ^= 1'b1;
  rob_unc_mask[serials[12]] = 80'h3 << 60;
  rob_unc_detail[serials[12]] = 3'b001;
  dut.u_outcome.data_q[18][2] ^= 1'b1;
  dut.u_outcome.data_q[18][5] ^= 1'b1;
  rob_unc_mask[serials[18]] = '0;
  rob_unc_detail[serials[18]] = 3'b010;

  pct_ret_stall = 20;
  pct_ev_stall = 50;
  end_test();
  if (mem_cor_seen != 4) fail($sformatf("%0d memory correction pulses, expected 4", mem_cor_seen));
  send_random(60, 3);
  end_test();
  report_test();
endtask

// upsets in the registers that hold reorder-buffer entries outside the RAMs
task automatic test_rob_register_upsets();
  localparam int CODE_W = 89;
  localparam int SLOT_W = 149;
  int serials[22];
  int waited = 0;
  start_test("reorder buffer register upsets");
  pct_ret_stall = 100;
  for (int n = 0; n < 21; n++) begin
    logic [79:0] desc = make_desc(0, 0, 0);
    serials[n] = serial_of(desc);
    send_desc(desc);
  end
  repeat (400) @(negedge clk);
  if (dut.complete_q[20:1] != 20'hFFFFF) fail("entries not complete before the upsets");
  if (dut.u_rob.held_valid_q != 2'b11) fail("read-ahead words not held before the upsets");
  if (!dut.u_rob.tail_q[0]) fail("no even entry waits for its partner");

  // Entry 0 has gone to the retirement register. The held word of entry 1 takes one data flip,
  // entry 2 loses two tile-column bits, which its key copy restores, and the key copy of
  // entry 3 takes two flips.
  dut.u_rob.held_data_q[0][SLOT_W + 30] ^= 1'b1;
  dut.u_rob.held_data_q[1][20] ^= 1'b1;
  dut.u_rob.held_data_q[1][21] ^= 1'b1;
  rob_unc_mask[serials[2]] = '0;
  rob_unc_detail[serials[2]] = 3'b001;
  dut.u_rob.held_data_q[1][SLOT_W + CODE_W + 3] ^= 1'b1;
  dut.u_rob.held_data_q[1][SLOT_W + CODE_W + 4] ^= 1'b1;

  // entry 20 waits in the even register with one flipped block bit
  dut.u_rob.even_q[45] ^= 1'b1;

  // entry 21 completes the word and loses two height bits while it waits for the RAM port
  begin
    logic [79:0] desc = make_desc(0, 0, 0);
    serials[21] = serial_of(desc);
    send_desc(desc);
  end
  while (!dut.u_rob.pend_valid_q && waited < 100) begin
    @(negedge clk);
    waited++;
  end
  if (!dut.u_rob.pend_valid_q) fail("the completed word never waited for the RAM port");
  dut.u_rob.pend_data_q[SLOT_W + 60] ^= 1'b1;
  dut.u_rob.pend_data_q[SLOT_W + 61] ^= 1'b1;
  rob_unc_mask[serials[21]] = 80'h3 << 60;
  rob_unc_detail[serials[21]] = 3'b001;

  // let the entries wait, so that a correction counted per cycle would show
  repeat (200) @(negedge clk);
  pct_ret_stall = 20;
  pct_ev_stall = 50;
  end_test();
  if (mem_cor_seen != 3) fail($sformatf("%0d memory correction pulses, expected 3", mem_cor_seen));
  send_random(60, 3);
  end_test();
  report_test();
endtask

// a job that faulted on every unfenced engine reuses one
task automatic test_two_unfenced();
  start_test("faults with two engines unfenced");
  fence_engines(8'hFC);
  forced[0].push_back(OUT_FAULT);
  forced[1].push_back(OUT_FAULT);
  forced[0].push_back(OUT_FAULT);
  forced[1].push_back(OUT_FAULT);
  send_desc(make_desc(0, 0, 0));
  repeat (200) @(negedge clk);
  if ($countones(disp_fenced) != 7) fail("expected exactly one engine left unfenced");
  send_random(20, 0);
  end_test();
  if (expect_limits != 1) fail($sformatf("%0d retry limits, expected 1", expect_limits));
  report_test();
endtask

// the last unfenced engine is never fenced
task automatic test_one_unfenced();
  start_test("faults with one engine unfenced");
  fence_engines(8'hFE);
  for (int job = 0; job < 2; job++) begin
    for (int n = 0; n < 3; n++) forced[0].push_back(OUT_FAULT);
    send_desc(make_desc(0, 0, 0));
    drain(2000);
  end
  if (disp_fenced != 8'hFE) fail($sformatf("fence mask %h, expected fe", disp_fenced));
  send_random(20, 0);
  end_test();
  if (expect_limits != 2) fail($sformatf("%0d retry limits, expected 2", expect_limits));
  report_test();
endtask

// a lost read on a tile's last block while two engines are fenced
task automatic test_last_read_two_fenced();
  start_test("lost read on a tile's last block, two engines fenced");
  fence_engines(8'hC0);
  for (int n = 0; n < 9; n++) send_desc(make_desc(0, 0, 0));
  drain(5000);
  for (int e = 0; e < 6; e++) forced[e].push_back(OUT_LOST);
  send_desc(make_desc(0, 0, 0));
  send_desc(make_desc(1, 0, 0));
  drain(5000);
  for (int e = 0; e < 6; e++) forced[e].delete();
  if (disp_fenced != 8'hC0) fail($sformatf("fence mask %h after a lost read, expected c0",
                                           disp_fenced));
  end_test();
  report_test();
endtask

// results crossing a kill, in the kill cycle and one cycle after
task automatic test_crossing_results();
  start_test("results crossing a kill");
  pct_slow = 60;
  pct_hang = 10;
  pct_late = 60;
  crossings = 0;
  late_results = 0;
  send_random(150, 0);
  end_test();
  $display("[%0d] %s: %0d results in the kill cycle, %0d one cycle after", cycle, test_name,
           crossings, late_results);
  if (crossings == 0 || late_results == 0) fail("no result crossed a kill");
  report_test();
endtask

// results of killed attempts that arrive long after the kill, beside the retry
task automatic test_stale_results();
  start_test("stale results long after a kill");
  fence_engines(8'hFE);
  stale_delay_min = 6;
  stale_delay_max = 40;
  for (int job = 0; job < 20; job++) begin
    forced[0].push_back(OUT_HANG);
    forced[0].push_back(OUT_DONE);
    send_desc(make_desc(0, 0, 0));
    drain(2000);
  end
  $display("[%0d] %s: %0d stale results, %0d while the retry held the job id", cycle, test_name,
           stale_sent, stale_beside_retry);
  if (stale_beside_retry == 0) fail("no stale result arrived while the retry ran");
  clear_fences();
  pct_hang = 10;
  pct_slow = 10;
  pct_fault = 3;
  send_random(200, 3);
  end_test();
  $display("[%0d] %s: %0d stale results in all", cycle, test_name, stale_sent);
  if (expect_kills < 20) fail($sformatf("%0d kills, expected at least 20", expect_kills));
  report_test();
endtask

// a re-encode goes ahead of every queued descriptor
task automatic test_reenc_ahead();
  int reenc_serial;
  int queued[$];
  start_test("re-encode ahead of queued jobs");
  pct_ready_stall = 100;
  repeat (2) @(negedge clk);
  for (int n = 0; n < 4; n++) begin
    logic [79:0] desc = make_desc(0, 0, 0);
    queued.push_back(serial_of(desc));
    send_desc(desc);
  end
  begin
    logic [79:0] desc = make_desc(0, 0, 0);
    reenc_serial = serial_of(desc);
    send_reenc(desc);
  end
  repeat (3) @(negedge clk);
  pct_ready_stall = 0;
  end_test();
  foreach (queued[k]) begin
    if (jobs[queued[k]].first_dispatch < jobs[reenc_serial].first_dispatch)
      fail($sformatf("queued job %0d dispatched before the re-encode", queued[k]));
  end
  report_test();
endtask

// software clears a fence and the engine is used again
task automatic test_fence_clear();
  start_test("fence clear");
  fence_engines(8'h08);
  clear_fences();
  forced[3].delete();
  send_random(60, 0);
  end_test();
  if (dispatched_to[3] < 3) fail("engine 3 unused after its fence was cleared");
  report_test();
endtask

// reset in mid-traffic, then a transfer offered from the first cycle after it
task automatic test_reset_under_traffic();
  start_test("reset under traffic");
  pct_fault = 5;
  pct_hang = 3;
  pct_ret_stall = 20;
  fork
    send_random(400, 3);
    begin
      repeat (300) @(negedge clk);
      rst_n = 0;
    end
  join_any
  disable fork;
  cst_desc_valid = 0;
  cs_reenc_valid = 0;
  repeat (2) @(negedge clk);
  jobs.delete();
  cst_order.delete();
  reenc_pending.delete();
  expect_kills = 0;
  expect_limits = 0;
  expect_fences = 0;
  expect_omitted = 0;
  seen_watchdog = 0;
  seen_limit = 0;
  seen_fence = 0;
  seen_omitted = 0;
  reenc_done_expect = 0;
  reenc_done_seen = 0;
  for (int e = 0; e < NENG; e++) begin
    counted_since_clear[e] = 0;
    dispatch_at_fault[e].delete();
    fault_cycle[e].delete();
  end
  begin
    logic [79:0] desc = make_desc(0, 0, 0);
    rst_n = 1;
    cst_desc_data = desc;
    cst_desc_valid = 1;
    @(negedge clk);
    if (desc_fire) fail("descriptor taken at the first edge after reset");
    @(negedge clk);
    if (!desc_fire) fail("descriptor refused at the second edge after reset");
    new_job(desc, 0);
    cst_desc_valid = 0;
  end
  send_random(100, 3);
  end_test();
  report_test();
endtask

// one allocation and one retirement per cycle, and a full reorder buffer drained at one per cycle
task automatic test_throughput();
  int first_job;
  int last_job;
  int serials[$];
  start_test("throughput");
  pct_ret_stall = 0;
  repeat (2) @(negedge clk);

  // flagged blocks stream through at one per cycle
  ret_cycles.delete();
  for (int n = 0; n < 200; n++) send_desc(make_desc(0, 1, 0));
  drain(2000);
  if (ret_cycles.size() != 200 || ret_cycles[199] - ret_cycles[0] > 205)
    fail($sformatf("200 streamed items retired over %0d cycles", ret_cycles[$] - ret_cycles[0]));
  $display("[%0d] %s: 200 streamed items retired over %0d cycles", cycle, test_name,
           ret_cycles[$] - ret_cycles[0]);

  // a full reorder buffer drains at one per cycle
  pct_ret_stall = 100;
  repeat (2) @(negedge clk);
  for (int n = 0; n < 64; n++) send_desc(make_desc(n % 5 == 4, n % 5 != 4, 0));
  repeat (20) @(negedge clk);
  ret_cycles.delete();
  pct_ret_stall = 0;
  drain(2000);
  if (ret_cycles.size() != 64 || ret_cycles[63] - ret_cycles[0] > 66)
    fail($sformatf("64 held items retired over %0d cycles", ret_cycles[$] - ret_cycles[0]));
  $display("[%0d] %s: 64 held items retired over %0d cycles", cycle, test_name,
           ret_cycles[$] - ret_cycles[0]);

  // sixteen blocks go to sixteen slots at one per cycle
  for (int n = 0; n < 16; n++) begin
    logic [79:0] desc = make_desc(0, 0, 0);
    serials.push_back(serial_of(desc));
    send_desc(desc);
  end
  drain(4000);
  first_job = jobs[serials[0]].first_dispatch;
  last_job = jobs[serials[15]].first_dispatch;
  if (last_job - first_job > 18)
    fail($sformatf("16 blocks dispatched over %0d cycles", last_job - first_job));
  $display("[%0d] %s: 16 blocks dispatched over %0d cycles", cycle, test_name, last_job - first_job);
  end_test();
  report_test();
endtask

task automatic run_tests();
  test_basic();
  test_throughput();
  test_kill_then_retry();
  test_never_started();
  test_vote_upset();
  test_rob_upsets();
  test_rob_register_upsets();
  test_voted_upsets();
  test_two_unfenced();
  test_one_unfenced();
  test_last_read_two_fenced();
  test_crossing_results();
  test_stale_results();
  test_reenc_ahead();
  test_fence_clear();
  test_random_faults(600, 64);
  test_random_faults(600, 6);
  test_reset_under_traffic();
endtask
