// Dispatcher unit testbench

`timescale 1ns / 1ps

module tb_disp;

  localparam int NENG = 8;
  localparam int MAX_CYCLES = 400000;
  localparam int RES_W = 69;

  // outcomes an engine can give an attempt
  typedef enum int {
    OUT_DONE,
    OUT_FAULT,
    OUT_LOST,
    OUT_CWERR,
    OUT_HANG,
    OUT_STUCK
  } outcome_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  // Give reset a falling edge before the first clock edge, because the flops that hold the
  // readies low in reset are cleared by that edge.
  initial #0.5 rst_n = 1'b0;

  // set the watchdog and fencing window
  logic [31:0] wdog_base = 32'd60;
  logic [15:0] wdog_bp = 16'd4;
  logic [7:0] fence_win = 8'd64;
  logic [335:0] cfg_glb;
  logic [1889:0] cfg_frame = '0;

  always_comb begin
    cfg_glb = '0;
    cfg_glb[280+:32] = wdog_base;
    cfg_glb[312+:16] = wdog_bp;
    cfg_glb[328+:8] = fence_win;
  end

  // connect the unit
  logic cst_desc_valid = 1'b0;
  logic cst_desc_ready;
  logic [79:0] cst_desc_data = '0;
  logic [7:0] disp_job_valid;
  logic [7:0] eng_job_ready;
  logic [703:0] disp_job_data;
  logic [7:0] eng_res_valid;
  logic [NENG*RES_W-1:0] eng_res_data;
  logic [7:0] eng_start_valid;
  logic [47:0] eng_start_id;
  logic [7:0] disp_kill_valid;
  logic [47:0] disp_kill_id;
  logic disp_ret_valid;
  logic disp_ret_ready;
  logic [139:0] disp_ret_data;
  logic cs_reenc_valid = 1'b0;
  logic cs_reenc_ready;
  logic [79:0] cs_reenc_data = '0;
  logic disp_reenc_done;
  logic regs_fence_clear = 1'b0;
  logic [7:0] disp_fenced;
  logic ev_valid;
  logic ev_ready;
  logic [63:0] ev_data;
  logic [5:0] cor;
  logic mem_vote_err = 1'b0;

  ij2_disp #(
      .LOG_OMITTED(1)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_frame(cfg_frame),
      .cfg_glb(cfg_glb),
      .cst_desc_valid(cst_desc_valid),
      .cst_desc_ready(cst_desc_ready),
      .cst_desc_data(cst_desc_data),
      .disp_job_valid(disp_job_valid),
      .eng_job_ready(eng_job_ready),
      .disp_job_data(disp_job_data),
      .eng_res_valid(eng_res_valid),
      .eng_res_data(eng_res_data),
      .eng_start_valid(eng_start_valid),
      .eng_start_id(eng_start_id),
      .disp_kill_valid(disp_kill_valid),
      .disp_kill_id(disp_kill_id),
      .disp_ret_valid(disp_ret_valid),
      .disp_ret_ready(disp_ret_ready),
      .disp_ret_data(disp_ret_data),
      .cs_reenc_valid(cs_reenc_valid),
      .cs_reenc_ready(cs_reenc_ready),
      .cs_reenc_data(cs_reenc_data),
      .disp_reenc_done(disp_reenc_done),
      .regs_fence_clear(regs_fence_clear),
      .disp_fenced(disp_fenced),
      .ev_valid(ev_valid),
      .ev_ready(ev_ready),
      .ev_data(ev_data),
      .cor(cor),
      .mem_vote_err(mem_vote_err)
  );

  // tune each test
  int pct_fault = 0;
  int pct_lost = 0;
  int pct_cwerr = 0;
  int pct_hang = 0;
  int pct_slow = 0;
  int pct_late = 0;
  int pct_ready_stall = 0;
  int pct_ret_stall = 0;
  int pct_ev_stall = 0;
  int max_code = 20;
  int errors = 0;
  int cycle = 0;
  int crossings = 0;
  int late_results = 0;
  int ret_cycles[$];
  string test_name = "";

  // force outcomes and hold engines in directed tests
  outcome_t forced[NENG][$];
  logic [7:0] hold_engines = 8'h00;

  task automatic fail(input string msg);
    errors++;
    $display("[%0d] %s: ERROR %s", cycle, test_name, msg);
  endtask

  // keep the scoreboard state

  typedef struct {
    int engine;
    int try_index;
    int start_cycle;
    int dispatch_cycle;
    bit started;
    bit finished;
    bit killed;
    bit counted;
    outcome_t outcome;
    logic [58:0] payload;
  } attempt_t;

  typedef struct {
    logic [79:0] desc;
    bit reenc;
    int accept_cycle;
    int accept_seq;
    int first_dispatch;
    bit retired;
    attempt_t attempts[$];
  } job_t;

  job_t jobs[int];
  int cst_order[$];
  int reenc_pending[$];
  int serial_next = 1;
  int accept_seq = 0;
  int expect_kills = 0;
  int expect_limits = 0;
  int expect_fences = 0;
  int expect_omitted = 0;
  int seen_watchdog = 0;
  int seen_limit = 0;
  int seen_fence = 0;
  int seen_omitted = 0;
  int seen_rob_unc = 0;
  int mem_cor_seen = 0;
  logic [79:0] rob_unc_mask[int];
  logic [2:0] rob_unc_detail[int];
  int reenc_done_expect = 0;
  int reenc_done_seen = 0;
  int retired_count = 0;
  int dispatched_to[NENG];
  int counted_since_clear[NENG];
  int dispatch_at_fault[NENG][$];
  int fault_cycle[NENG][$];
  logic [7:0] fenced_prev = 8'h00;

  function automatic int serial_of(input logic [79:0] desc);
    return {desc[4+:12], desc[41+:11]};
  endfunction

  function automatic int nbp_of(input logic [79:0] desc);
    int mb = desc[66+:5];
    int zbp = desc[71+:5];
    return (mb > zbp) ? mb - zbp : 0;
  endfunction

  function automatic logic [58:0] payload_of(input int serial, input int try_index);
    logic [31:0] crc = 32'h9E37_79B9 * serial + 32'h85EB_CA6B * (try_index + 1);
    return {crc, 20'(serial * 3 + try_index), 7'(1 + (serial + try_index) % 90)};
  endfunction

  // make a random descriptor with a unique serial in the tile and block fields
  function automatic logic [79:0] make_desc(input bit eot, input bit wr_err, input bit omit);
    logic [79:0] desc = '0;
    int serial = serial_next++;
    int mb = $urandom_range(max_code, 1);
    int zbp = $urandom_range(mb, 0);
    desc[0] = eot;
    desc[1] = $urandom_range(1, 0);
    desc[2+:2] = $urandom_range(3, 0);
    desc[4+:12] = serial[22:11];
    desc[16+:12] = $urandom_range(4095, 0);
    desc[28+:8] = $urandom_range(255, 0);
    desc[36+:3] = $urandom_range(5, 0);
    desc[39+:2] = $urandom_range(3, 0);
    desc[41+:11] = serial[10:0];
    desc[52+:7] = 7'd64;
    desc[59+:7] = 7'd64;
    desc[66+:5] = mb;
    desc[71+:5] = zbp;
    desc[76+:2] = 2'd0;
    desc[78] = wr_err;
    desc[79] = omit;
    return desc;
  endfunction

  task automatic new_job(input logic [79:0] desc, input bit reenc);
    job_t job;
    job.desc = desc;
    job.reenc = reenc;
    job.accept_cycle = cycle;
    job.accept_seq = accept_seq++;
    job.retired = 0;
    job.first_dispatch = -1;
    jobs[serial_of(desc)] = job;
    if (reenc) begin
      reenc_pending.push_back(serial_of(desc));
    end else begin
      cst_order.push_back(serial_of(desc));
    end
    if (!desc[0] && desc[79] && !desc[78]) expect_omitted++;
  endtask

  // model the engines

  typedef enum int {
    SL_FREE,
    SL_LOAD,
    SL_READY,
    SL_CODE
  } eslot_phase_t;

  eslot_phase_t eph[NENG][2];
  logic [87:0] ejob[NENG][2];
  int etimer[NENG][2];
  outcome_t eout[NENG][2];
  int eattempt[NENG][2];
  bit ready_q[NENG];
  logic [RES_W-1:0] res_q[NENG];
  bit res_valid_q[NENG];
  bit start_valid_q[NENG];
  logic [5:0] start_id_q[NENG];
  bit late_valid_q[NENG];
  logic [RES_W-1:0] late_q[NENG];
  logic [RES_W-1:0] stale_word[NENG][$];
  int stale_due[NENG][$];
  int stale_delay_min = 0;
  int stale_delay_max = 0;
  int stale_sent = 0;
  int stale_beside_retry = 0;
  int last_serial[NENG];
  int last_attempt[NENG];
  logic [5:0] last_id[NENG];
  bit last_valid[NENG];

  always_comb begin
    for (int e = 0; e < NENG; e++) begin
      eng_job_ready[e] = ready_q[e];
      eng_res_valid[e] = res_valid_q[e];
      eng_res_data[e*RES_W+:RES_W] = res_q[e];
      eng_start_valid[e] = start_valid_q[e];
      eng_start_id[e*6+:6] = start_id_q[e];
    end
  end

  function automatic outcome_t pick_outcome(input int e);
    int roll;
    if (forced[e].size() > 0) return forced[e].pop_front();
    roll = $urandom_range(99, 0);
    if (roll < pct_fault) return OUT_FAULT;
    roll -= pct_fault;
    if (roll < pct_lost) return OUT_LOST;
    roll -= pct_lost;
    if (roll < pct_cwerr) return OUT_CWERR;
    roll -= pct_cwerr;
    if (roll < pct_hang) return OUT_HANG;
    return OUT_DONE;
  endfunction

  function automatic int watchdog_limit(input logic [79:0] desc);
    return wdog_base + wdog_bp * nbp_of(desc);
  endfunction

  task automatic engines_reset();
    for (int e = 0; e < NENG; e++) begin
      for (int s = 0; s < 2; s++) eph[e][s] = SL_FREE;
      ready_q[e] <= 0;
      res_valid_q[e] = 0;
      res_q[e] = '0;
      start_valid_q[e] = 0;
      start_id_q[e] = '0;
      late_valid_q[e] = 0;
      stale_word[e].delete();
      stale_due[e].delete();
      last_valid[e] = 0;
    end
  endtask

  // report one attempt's result to the scoreboard
  task automatic note_result(input int serial, input int try_index, input outcome_t out,
                             input bit late);
    if (!jobs.exists(serial)) return;
    if (try_index >= jobs[serial].attempts.size()) begin
      fail($sformatf("result for serial %0d attempt %0d never dispatched", serial, try_index));
      return;
    end
    if ($test$plusargs("trace"))
      $display("[%0d] result serial %0d try %0d outcome %0d", cycle, serial, try_index, out);
    if (jobs[serial].attempts[try_index].killed) return;
    if (late) return;
    jobs[serial].attempts[try_index].finished = 1;
    jobs[serial].attempts[try_index].outcome = out;
    if (out == OUT_FAULT) begin
      jobs[serial].attempts[try_index].counted = 1;
      counted_since_clear[jobs[serial].attempts[try_index].engine]++;
      dispatch_at_fault[jobs[serial].attempts[try_index].engine].push_back(
          dispatched_to[jobs[serial].attempts[try_index].engine]);
      fault_cycle[jobs[serial].attempts[try_index].engine].push_back(cycle);
    end
  endtask

  // scoreboard hooks called by the engines
  task automatic note_dispatch(input int e, input logic [87:0] job, input logic [7:0] fence_seen);
    int serial = serial_of(job[79:0]);
    int try_index = job[87:86];
    attempt_t attempt;
    bit [7:0] avoid = 0;
    bit [7:0] other;
    if (!jobs.exists(serial)) begin
      fail($sformatf("engine %0d got unknown job serial %0d", e, serial));
      return;
    end
    if (jobs[serial].desc[0] || jobs[serial].desc[78] || jobs[serial].desc[79])
      fail($sformatf("token or flagged descriptor %0d sent to an engine", serial));
    if (try_index != jobs[serial].attempts.size())
      fail($sformatf("job %0d dispatched as attempt %0d after %0d attempts", serial, try_index,
                     jobs[serial].attempts.size()));
    foreach (jobs[serial].attempts[k]) begin
      if (!jobs[serial].attempts[k].finished)
        fail($sformatf("job %0d dispatched while attempt %0d still runs", serial, k));
      if (jobs[serial].attempts[k].counted) avoid[jobs[serial].attempts[k].engine] = 1;
    end
    other = ~fence_seen & ~avoid;
    if (other != 8'h00 && avoid[e])
      fail($sformatf("retry of job %0d on engine %0d it faulted on (avoid %h, fenced %h)", serial, e,
                     avoid, fence_seen));
    if ($test$plusargs("trace"))
      $display("[%0d] dispatch e%0d serial %0d try %0d", cycle, e, serial, try_index);
    attempt.engine = e;
    attempt.try_index = try_index;
    attempt.started = 0;
    attempt.start_cycle = 0;
    attempt.dispatch_cycle = cycle;
    attempt.finished = 0;
    attempt.killed = 0;
    attempt.counted = 0;
    attempt.outcome = OUT_DONE;
    attempt.payload = '0;
    if (jobs[serial].attempts.size() == 0) jobs[serial].first_dispatch = cycle;
    jobs[serial].attempts.push_back(attempt);
    dispatched_to[e]++;
  endtask

  task automatic note_kill(input int e, input int serial, input int try_index);
    if (!jobs.exists(serial) || try_index >= jobs[serial].attempts.size()) begin
      fail($sformatf("kill on engine %0d for an unknown attempt", e));
      return;
    end
    if ($test$plusargs("trace")) $display("[%0d] kill e%0d serial %0d try %0d started %0d at %0d", cycle, e, serial, try_index, jobs[serial].attempts[try_index].started, jobs[serial].attempts[try_index].start_cycle);
    if (jobs[serial].attempts[try_index].killed) fail("job killed twice");
    if (jobs[serial].attempts[try_index].started &&
        cycle - jobs[serial].attempts[try_index].start_cycle < watchdog_limit(jobs[serial].desc))
      fail($sformatf("job %0d killed %0d cycles after start, limit %0d", serial,
                     cycle - jobs[serial].attempts[try_index].start_cycle,
                     watchdog_limit(jobs[serial].desc)));
    if (jobs[serial].attempts[try_index].started &&
        cycle - jobs[serial].attempts[try_index].start_cycle > watchdog_limit(jobs[serial].desc) + 4)
      fail($sformatf("job %0d killed late, %0d cycles after start, limit %0d", serial,
                     cycle - jobs[serial].attempts[try_index].start_cycle,
                     watchdog_limit(jobs[serial].desc)));
    if ($test$plusargs("trace_kill") && jobs[serial].attempts[try_index].started)
      $display("[%0d] kill after %0d cycles, limit %0d", cycle,
               cycle - jobs[serial].attempts[try_index].start_cycle, watchdog_limit(jobs[serial].desc));
    if (!jobs[serial].attempts[try_index].started &&
        cycle - jobs[serial].attempts[try_index].dispatch_cycle < wdog_base)
      fail($sformatf("unstarted job %0d killed %0d cycles after dispatch", serial,
                     cycle - jobs[serial].attempts[try_index].dispatch_cycle));
    if (!jobs[serial].attempts[try_index].counted) begin
      counted_since_clear[e]++;
      dispatch_at_fault[e].push_back(dispatched_to[e]);
      fault_cycle[e].push_back(cycle);
    end
    jobs[serial].attempts[try_index].killed = 1;
    jobs[serial].attempts[try_index].finished = 1;
    jobs[serial].attempts[try_index].counted = 1;
    expect_kills++;
  endtask

  logic [7:0] job_valid_prev;
  logic [7:0] job_taken_prev;
  logic [7:0] decision_fence[NENG];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engines_reset();
      job_valid_prev <= 8'h00;
      job_taken_prev <= 8'h00;
      fenced_prev <= 8'h00;
    end else begin
      cycle <= cycle + 1;
      if ($test$plusargs("trace_job"))
        $display("[%0d] t=%0t job_valid %h ready %h out_valid %b eng %0d dispatch %b", cycle, $time,
                 disp_job_valid, eng_job_ready, dut.out_valid_q, dut.out_eng_q, dut.dispatch);

      // check that a fresh presentation never targets an engine fenced when it was chosen
      for (int e = 0; e < NENG; e++) begin
        if (disp_job_valid[e] && !(job_valid_prev[e] && !job_taken_prev[e])) begin
          decision_fence[e] = fenced_prev;
          if (fenced_prev[e]) fail($sformatf("job presented to fenced engine %0d", e));
        end
      end
      job_valid_prev <= disp_job_valid;
      job_taken_prev <= disp_job_valid & eng_job_ready;

      // check that fences follow two counted faults close together
      for (int e = 0; e < NENG; e++) begin
        if (disp_fenced[e] && !fenced_prev[e]) begin
          automatic int n = dispatch_at_fault[e].size();
          expect_fences++;
          if (n < 2) begin
            fail($sformatf("engine %0d fenced after %0d faults", e, n));
          end else if (dispatch_at_fault[e][n-1] - dispatch_at_fault[e][n-2] > fence_win + 2) begin
            fail($sformatf("engine %0d fenced with faults %0d jobs apart", e,
                           dispatch_at_fault[e][n-1] - dispatch_at_fault[e][n-2]));
          end
        end
      end
      fenced_prev <= disp_fenced;

      if (disp_ret_valid && disp_ret_ready) check_retire(disp_ret_data);
      if (disp_reenc_done) reenc_done_seen++;
      if (cor[1]) mem_cor_seen++;
      if (ev_valid && ev_ready) check_event(ev_data);

      for (int e = 0; e < NENG; e++) begin
        automatic bit emitted = 0;
        automatic logic [RES_W-1:0] res_word;
        automatic int coding = -1;

        res_valid_q[e] <= 0;
        start_valid_q[e] <= 0;

        // drop a killed job, and maybe answer one cycle late
        if (disp_kill_valid[e]) begin
          automatic logic [5:0] id = disp_kill_id[e*6+:6];
          automatic bit found = 0;
          for (int s = 0; s < 2; s++) begin
            if (eph[e][s] != SL_FREE && ejob[e][s][85:80] == id) begin
              found = 1;
              note_kill(e, serial_of(ejob[e][s][79:0]), eattempt[e][s]);
              if (stale_delay_max > 0) begin
                stale_word[e].push_back({2'(eattempt[e][s]),
                                         payload_of(serial_of(ejob[e][s][79:0]), eattempt[e][s]),
                                         2'd0, id});
                stale_due[e].push_back(cycle + $urandom_range(stale_delay_max, stale_delay_min));
              end else if ($urandom_range(99, 0) < pct_late) begin
                late_valid_q[e] = 1;
                late_q[e] = {2'(eattempt[e][s]),
                             payload_of(serial_of(ejob[e][s][79:0]), eattempt[e][s]), 2'd0, id};
              end
              eph[e][s] = SL_FREE;
            end
          end
          if (!found) begin
            if (last_valid[e] && last_id[e] == id) begin
              note_kill(e, last_serial[e], last_attempt[e]);
              crossings++;
            end
            else fail($sformatf("kill of job %0d that engine %0d does not hold", id, e));
          end
        end

        // send the late answer to a kill
        if (late_valid_q[e]) begin
          res_valid_q[e] <= 1;
          res_q[e] <= late_q[e];
          late_valid_q[e] = 0;
          late_results++;
          emitted = 1;
          last_id[e] = 6'h3F;
        end

        // send a killed attempt's result long after its kill
        if (!emitted && stale_due[e].size() > 0 && stale_due[e][0] <= cycle) begin
          automatic logic [RES_W-1:0] word = stale_word[e].pop_front();
          void'(stale_due[e].pop_front());
          for (int s = 0; s < 2; s++)
            if (eph[e][s] != SL_FREE && ejob[e][s][85:80] == word[5:0]) stale_beside_retry++;
          if ($test$plusargs("trace"))
            $display("[%0d] stale result e%0d id %0d try %0d", cycle, e, word[5:0], word[68:67]);
          res_valid_q[e] <= 1;
          res_q[e] <= word;
          stale_sent++;
          emitted = 1;
          last_id[e] = 6'h3F;
        end

        // take a job
        if (disp_job_valid[e] && eng_job_ready[e]) begin
          automatic int s = (eph[e][0] == SL_FREE) ? 0 : 1;
          eph[e][s] = SL_LOAD;
          ejob[e][s] = disp_job_data[e*88+:88];
          eattempt[e][s] = disp_job_data[e*88+86+:2];
          eout[e][s] = pick_outcome(e);
          etimer[e][s] = $urandom_range(6, 1);
          note_dispatch(e, ejob[e][s], decision_fence[e]);
        end

        // load, and report read errors found while loading
        for (int s = 0; s < 2; s++) begin
          if (eph[e][s] == SL_LOAD) begin
            if (etimer[e][s] > 0) etimer[e][s]--;
            else if (eout[e][s] == OUT_LOST && !emitted) begin
              res_word = {2'(eattempt[e][s]), 59'd0, 2'd2, ejob[e][s][85:80]};
              res_valid_q[e] <= 1;
              res_q[e] <= res_word;
              note_result(serial_of(ejob[e][s][79:0]), eattempt[e][s], OUT_LOST, 0);
              last_id[e] = ejob[e][s][85:80];
              last_serial[e] = serial_of(ejob[e][s][79:0]);
              last_attempt[e] = eattempt[e][s];
              eph[e][s] = SL_FREE;
              emitted = 1;
            end else if (eout[e][s] != OUT_LOST && eout[e][s] != OUT_STUCK) eph[e][s] = SL_READY;
          end
          if (eph[e][s] == SL_CODE) coding = s;
        end

        // code one job at a time
        if (coding < 0) begin
          for (int s = 0; s < 2; s++) begin
            if (coding < 0 && eph[e][s] == SL_READY) begin
              automatic int serial = serial_of(ejob[e][s][79:0]);
              automatic int limit = watchdog_limit(ejob[e][s][79:0]);
              coding = s;
              eph[e][s] = SL_CODE;
              start_valid_q[e] <= 1;
              start_id_q[e] <= ejob[e][s][85:80];
              if (jobs.exists(serial) && eattempt[e][s] < jobs[serial].attempts.size()) begin
                jobs[serial].attempts[eattempt[e][s]].started = 1;
                jobs[serial].attempts[eattempt[e][s]].start_cycle = cycle + 1;
              end
              if ($urandom_range(99, 0) < pct_slow) etimer[e][s] = limit + $urandom_range(4, 0) - 2;
              else etimer[e][s] = $urandom_range(24, 1);
            end
          end
        end else if (eout[e][coding] != OUT_HANG) begin
          if (etimer[e][coding] > 0) etimer[e][coding]--;
          else if (!emitted) begin
            automatic int serial = serial_of(ejob[e][coding][79:0]);
            automatic logic [1:0] status;
            case (eout[e][coding])
              OUT_FAULT: status = 2'd1;
              OUT_CWERR: status = 2'd3;
              default:   status = 2'd0;
            endcase
            res_word = {
              2'(eattempt[e][coding]),
              (status == 2'd0) ? payload_of(serial, eattempt[e][coding]) : 59'd0,
              status,
              ejob[e][coding][85:80]
            };
            res_valid_q[e] <= 1;
            res_q[e] <= res_word;
            note_result(serial, eattempt[e][coding], eout[e][coding], 0);
            last_id[e] = ejob[e][coding][85:80];
            last_serial[e] = serial;
            last_attempt[e] = eattempt[e][coding];
            eph[e][coding] = SL_FREE;
            emitted = 1;
          end
        end
        last_valid[e] = emitted;
        ready_q[e] <= ($urandom_range(99, 0) >= pct_ready_stall) && !hold_engines[e] &&
            (eph[e][0] == SL_FREE || eph[e][1] == SL_FREE);
      end
    end
  end

  // check a retirement against the job's attempts
  task automatic check_retire(input logic [139:0] ret);
    int serial = serial_of(ret[79:0]);
    bit zero_exp = 0;
    logic [58:0] payload_exp = '0;
    int failures = 0;
    bit final_seen = 0;
    retired_count++;
    ret_cycles.push_back(cycle);
    if (!jobs.exists(serial)) begin
      fail($sformatf("retired unknown serial %0d", serial));
      return;
    end
    if (jobs[serial].retired) fail($sformatf("serial %0d retired twice", serial));
    jobs[serial].retired = 1;
    if (((ret[79:0] ^ jobs[serial].desc) & ~(rob_unc_mask.exists(serial) ? rob_unc_mask[serial] : '0))
        != '0)
      fail($sformatf("serial %0d descriptor changed", serial));

    // check the order: descriptors in arrival order, re-encodes ahead of later arrivals
    if (jobs[serial].reenc) begin
      int index = -1;
      foreach (reenc_pending[k]) if (reenc_pending[k] == serial) index = k;
      if (index < 0) fail($sformatf("re-encode %0d retired unexpectedly", serial));
      else reenc_pending.delete(index);
      foreach (cst_order[k]) begin
        if (jobs[cst_order[k]].retired)
          fail($sformatf("re-encode %0d retired after a later descriptor", serial));
      end
      reenc_done_expect++;
    end else begin
      if (cst_order.size() == 0 || cst_order[0] != serial) begin
        fail($sformatf("serial %0d retired out of order (expected %0d)", serial,
                       cst_order.size() ? cst_order[0] : -1));
        foreach (cst_order[k]) if (cst_order[k] == serial) cst_order.delete(k);
      end else begin
        void'(cst_order.pop_front());
      end
      foreach (reenc_pending[k]) begin
        if (jobs[reenc_pending[k]].accept_seq < jobs[serial].accept_seq &&
            jobs[reenc_pending[k]].accept_cycle + 8 < jobs[serial].accept_cycle)
          fail($sformatf("serial %0d retired before earlier re-encode %0d", serial,
                         reenc_pending[k]));
      end
    end

    // check the outcome
    if (jobs[serial].desc[0]) begin
      if (jobs[serial].attempts.size() != 0) fail("end-of-tile token reached an engine");
      if (ret[80] || ret[139:81] != 0) fail("end-of-tile token retired with an outcome");
      return;
    end
    if (jobs[serial].desc[78] || jobs[serial].desc[79]) begin
      if (jobs[serial].attempts.size() != 0) fail("flagged block reached an engine");
      zero_exp = 1;
    end else begin
      foreach (jobs[serial].attempts[k]) begin
        attempt_t attempt = jobs[serial].attempts[k];
        if (final_seen) fail($sformatf("serial %0d ran again after its final attempt", serial));
        if (!attempt.finished) fail($sformatf("serial %0d retired with attempt %0d open", serial, k));
        if (attempt.killed || attempt.outcome == OUT_FAULT || attempt.outcome == OUT_CWERR) begin
          failures++;
          if (failures == 3) begin
            zero_exp = 1;
            final_seen = 1;
            expect_limits++;
          end
        end else if (attempt.outcome == OUT_LOST) begin
          zero_exp = 1;
          final_seen = 1;
        end else begin
          payload_exp = payload_of(serial, k);
          final_seen = 1;
        end
      end
      if (!final_seen) fail($sformatf("serial %0d retired without a final attempt", serial));
    end
    if (rob_unc_mask.exists(serial)) begin
      zero_exp = 1;
      payload_exp = '0;
    end
    if (ret[80] != zero_exp || ret[139:81] != payload_exp)
      fail($sformatf("serial %0d retired zero %0d payload %h, expected zero %0d payload %h", serial,
                     ret[80], ret[139:81], zero_exp, payload_exp));
  endtask

  task automatic check_event(input logic [63:0] ev);
    int code = ev[58+:6];
    int serial = {ev[44+:12], ev[28+:11]};
    case (code)
      'h12: seen_watchdog++;
      'h16: seen_limit++;
      'h17: seen_fence++;
      'h18: seen_omitted++;
      'h1A: begin
        seen_rob_unc++;
        if (!rob_unc_mask.exists(serial)) fail($sformatf("reorder-buffer event for serial %0d", serial));
        else if (ev[0+:3] != rob_unc_detail[serial])
          fail($sformatf("reorder-buffer event detail %0d, expected %0d", ev[0+:2],
                         rob_unc_detail[serial]));
      end
      default: fail($sformatf("unexpected event code %h", code));
    endcase
    if (!jobs.exists(serial)) begin
      fail($sformatf("event %h for unknown serial %0d", code, serial));
      return;
    end
    if (ev[56+:2] != jobs[serial].desc[2+:2] || ev[41+:3] != jobs[serial].desc[36+:3] ||
        ev[39+:2] != jobs[serial].desc[39+:2] || ev[23] != jobs[serial].desc[1])
      fail($sformatf("event %h fields do not match serial %0d", code, serial));
    if ((code == 'h18 || code == 'h1A) && ev[24+:4] != 4'hF) fail("event names an engine");
    if (code != 'h18 && code != 'h1A && ev[24+:4] > 7) fail("event without its engine");
  endtask

  // drive the stimulus

  always @(posedge clk) begin
    disp_ret_ready <= ($urandom_range(99, 0) >= pct_ret_stall);
    ev_ready <= ($urandom_range(99, 0) >= pct_ev_stall);
  end

  // change stimulus on the falling edge, and see transfers on the rising edge
  logic desc_fire = 1'b0;
  logic reenc_fire = 1'b0;
  always @(posedge clk) begin
    desc_fire  <= cst_desc_valid && cst_desc_ready;
    reenc_fire <= cs_reenc_valid && cs_reenc_ready;
  end

  task automatic send_desc(input logic [79:0] desc);
    cst_desc_data  = desc;
    cst_desc_valid = 1;
    do @(negedge clk); while (!desc_fire);
    new_job(desc, 0);
    cst_desc_valid = 0;
  endtask

  task automatic send_reenc(input logic [79:0] desc);
    cs_reenc_data  = desc;
    cs_reenc_valid = 1;
    do @(negedge clk); while (!reenc_fire);
    new_job(desc, 1);
    cs_reenc_valid = 0;
  endtask

  task automatic send_random(input int count, input int pct_reenc);
    for (int n = 0; n < count; n++) begin
      int roll = $urandom_range(99, 0);
      if (roll < pct_reenc) send_reenc(make_desc(0, 0, 0));
      else if (roll < pct_reenc + 4) send_desc(make_desc(1, 0, 0));
      else if (roll < pct_reenc + 7) send_desc(make_desc(0, 1, 0));
      else if (roll < pct_reenc + 10) send_desc(make_desc(0, 0, 1));
      else send_desc(make_desc(0, 0, 0));
      if ($urandom_range(3, 0) == 0) repeat ($urandom_range(3, 1)) @(negedge clk);
    end
  endtask

  task automatic clear_fences();
    regs_fence_clear = 1;
    @(negedge clk);
    regs_fence_clear = 0;
    @(negedge clk);
    @(negedge clk);
    if (disp_fenced != 0) fail("fences still set after a clear");

    // keep faults reported just before the clear, which can still count after it
    for (int e = 0; e < NENG; e++) begin
      while (fault_cycle[e].size() > 0 && fault_cycle[e][0] < cycle - 8) begin
        void'(fault_cycle[e].pop_front());
        void'(dispatch_at_fault[e].pop_front());
      end
      counted_since_clear[e] = fault_cycle[e].size();
    end
  endtask

  // wait until every accepted item retired and every event left
  task automatic drain(input int limit);
    int waited = 0;
    while ((cst_order.size() > 0 || reenc_pending.size() > 0 || ev_valid) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    repeat (4) @(negedge clk);
    if (cst_order.size() > 0 || reenc_pending.size() > 0)
      fail($sformatf("%0d items did not retire within %0d cycles", cst_order.size() +
                     reenc_pending.size(), limit));
  endtask

  task automatic start_test(input string name);
    test_name = name;
    $display("[%0d] %s: start", cycle, name);
    @(negedge clk);
    rst_n = 0;
    cst_desc_valid = 0;
    cs_reenc_valid = 0;
    regs_fence_clear = 0;
    repeat (3) @(negedge clk);
    for (int e = 0; e < NENG; e++) forced[e].delete();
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
    seen_rob_unc = 0;
    mem_cor_seen = 0;
    rob_unc_mask.delete();
    rob_unc_detail.delete();
    reenc_done_expect = 0;
    reenc_done_seen = 0;
    for (int e = 0; e < NENG; e++) begin
      dispatched_to[e] = 0;
      counted_since_clear[e] = 0;
      dispatch_at_fault[e].delete();
      fault_cycle[e].delete();
    end
    pct_fault = 0;
    pct_lost = 0;
    pct_cwerr = 0;
    pct_hang = 0;
    pct_slow = 0;
    pct_late = 0;
    pct_ready_stall = 0;
    pct_ret_stall = 0;
    pct_ev_stall = 0;
    stale_delay_min = 0;
    stale_delay_max = 0;
    stale_sent = 0;
    stale_beside_retry = 0;
    fence_win = 8'd64;
    rst_n = 1;
  endtask

  int passed = 0;
  int failed = 0;

  task automatic end_test();
    drain(20000);
    for (int e = 0; e < NENG; e++) begin
      automatic int waited = 0;
      while (stale_due[e].size() > 0 && waited < 1000) begin
        @(negedge clk);
        waited++;
      end
    end
    repeat (4) @(negedge clk);
    if (seen_watchdog != expect_kills)
      fail($sformatf("%0d watchdog events for %0d kills", seen_watchdog, expect_kills));
    if (seen_limit != expect_limits)
      fail($sformatf("%0d retry-limit events, expected %0d", seen_limit, expect_limits));
    if (seen_fence != expect_fences)
      fail($sformatf("%0d fence events for %0d fences", seen_fence, expect_fences));
    if (seen_rob_unc != rob_unc_mask.size())
      fail($sformatf("%0d reorder-buffer events, expected %0d", seen_rob_unc, rob_unc_mask.size()));
    if (seen_omitted != expect_omitted)
      fail($sformatf("%0d omitted events, expected %0d", seen_omitted, expect_omitted));
    if (reenc_done_seen != reenc_done_expect)
      fail($sformatf("%0d re-encode done pulses for %0d re-encodes", reenc_done_seen,
                     reenc_done_expect));
  endtask

  task automatic report_test();
    if (errors == 0) begin
      passed++;
      $display("[%0d] %s: passed (%0d retired, %0d kills, %0d retry limits, %0d fences)", cycle,
               test_name, retired_count, expect_kills, expect_limits, expect_fences);
    end else begin
      failed++;
      $display("[%0d] %s: FAILED with %0d errors", cycle, test_name, errors);
    end
    errors = 0;
    retired_count = 0;
  endtask

  // fence engines by two faults each, one engine at a time
  task automatic fence_engines(input logic [7:0] mask);
    for (int e = 0; e < NENG; e++) begin
      if (mask[e]) begin
        int guard = 0;
        // send jobs until this engine took two faults
        hold_engines = ~(8'd1 << e);
        forced[e].push_back(OUT_FAULT);
        forced[e].push_back(OUT_FAULT);
        while (!disp_fenced[e] && guard < 8) begin
          send_desc(make_desc(0, 0, 0));
          repeat (20) @(negedge clk);
          guard++;
        end
        forced[e].delete();
        hold_engines = 8'h00;
        if (!disp_fenced[e]) fail($sformatf("engine %0d not fenced after two faults", e));
        drain(5000);
      end
    end
  endtask

  `include "tb_disp_tests.svh"

  // end a hung run
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $display("[%0d] testbench watchdog: run hung in %s", cycle, test_name);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "hung");
  end

  initial begin
    engines_reset();
    run_tests();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "dispatcher tests failed");
    $finish;
  end

endmodule
