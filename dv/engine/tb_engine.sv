// Tier-1 engine testbench

`timescale 1ns / 1ps

module tb_engine;

  `include "ij2_defs.vh"

  localparam int ENGINE = 5;
  localparam int FRAME_W = IJ2_NBANK * IJ2_CFG_W;
  localparam logic [31:0] SLOT_BASE = 32'h1000_0000;
  localparam int SLOT_LOG2 = 23;
  localparam int CW_LOG2 = 14;
  localparam logic [31:0] CW_OFF = 32'h0020_0000;
  localparam logic [31:0] REC_OFF = 32'h0060_0000;
  localparam logic [31:0] ROI_OFF = 32'h0070_0000;
  localparam int BANK0_ROI_SHIFT = 5;
  localparam int TILE_SLOT = 3;
  localparam longint WATCHDOG = 64'd4_000_000;

  // case file, written by gen_cases.py from the reference model
  typedef struct {
    string name;
    int style;
    int orient;
    int mb;
    int zbp;
    int width;
    int height;
    int npass;
    int len;
    logic [31:0] crc;
    int roi_mode;
    int roi_shift;
    int drop;
    logic [15:0] coef[$];
    logic [63:0] map[$];
    logic [7:0] cw[$];
    int pass_len[$];
    int pass_dist[$];
    logic [31:0] pass_crc[$];
  } case_t;

  typedef struct {
    int ci;
    int k;
    int bank;
    int want_status;
    int want_event;
    bit killed;
    bit done;
    longint start_cycle;
    longint last_dec_cycle;
    longint decisions;
  } job_t;

  typedef struct {
    int code;
    int blk;
  } event_t;

  case_t cases[$];
  job_t jobs[int];
  event_t events_seen[$];
  event_t events_want[$];

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle = 0;

  // Drop reset just after time 0, so that the asynchronous reset acts before the first clock
  // edge. A reset that is low from the start has no falling edge, and a random start state then
  // holds until that edge.
  initial #0.2 rst_n = 1'b0;
  int passed = 0;
  int failed = 0;
  int results = 0;
  int vote_cor_seen = 0;
  int blk_cor_seen = 0;
  int state_cor_seen = 0;
  int coding_id = -1;
  int cw_log2 = CW_LOG2;
  bit measuring = 1'b1;
  int dec_fd = 0;
  logic [31:0] slot_base = SLOT_BASE;
  bit ev_hold = 1'b0;
  bit ev_skip = 1'b0;
  int ev_lost_seen = -1;
  int dump_id = -1;
  longint nat_decisions = 0;
  longint nat_cycles = 0;
  longint nat_total_cycles = 0;

  logic [FRAME_W-1:0] cfg_frame = '0;
  logic [IJ2_GLB_W-1:0] cfg_glb = '0;
  logic job_valid = 1'b0;
  logic job_ready;
  logic [IJ2_JOB_W-1:0] job_data = '0;
  logic res_valid;
  logic [IJ2_RES_W-1:0] res_data;
  logic start_valid;
  logic [IJ2_JOBID_W-1:0] start_id;
  logic kill_valid = 1'b0;
  logic [IJ2_JOBID_W-1:0] kill_id = '0;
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
  logic ev_ready = 1'b0;
  logic [63:0] ev_data;
  logic [5:0] cor;

  always #1 clk = ~clk;

  ij2_engine #(
      .ENGINE_ID(ENGINE)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_frame   (cfg_frame),
      .cfg_glb     (cfg_glb),
      .job_valid   (job_valid),
      .job_ready   (job_ready),
      .job_data    (job_data),
      .res_valid   (res_valid),
      .res_data    (res_data),
      .start_valid (start_valid),
      .start_id    (start_id),
      .kill_valid  (kill_valid),
      .kill_id     (kill_id),
      .mem_ar_valid(mem_ar_valid),
      .mem_ar_ready(mem_ar_ready),
      .mem_ar_addr (mem_ar_addr),
      .mem_ar_len  (mem_ar_len),
      .mem_r_valid (mem_r_valid),
      .mem_r_data  (mem_r_data),
      .mem_r_last  (mem_r_last),
      .mem_r_err   (mem_r_err),
      .mem_aw_valid(mem_aw_valid),
      .mem_aw_ready(mem_aw_ready),
      .mem_aw_addr (mem_aw_addr),
      .mem_aw_len  (mem_aw_len),
      .mem_w_valid (mem_w_valid),
      .mem_w_ready (mem_w_ready),
      .mem_w_data  (mem_w_data),
      .mem_w_strb  (mem_w_strb),
      .mem_w_last  (mem_w_last),
      .mem_b_valid (mem_b_valid),
      .mem_b_err   (mem_b_err),
      .ev_valid    (ev_valid),
      .ev_ready    (ev_ready),
      .ev_data     (ev_data),
      .cor         (cor)
  );

  ij2_client_mem #(
      .READ_LATENCY (60),
      .WRITE_LATENCY(30),
      .READY_PCT    (75),
      .GAP_PCT      (10),
      .SEED         (11)
  ) u_mem (
      .clk         (clk),
      .rst_n       (rst_n),
      .mem_ar_valid(mem_ar_valid),
      .mem_ar_ready(mem_ar_ready),
      .mem_ar_addr (mem_ar_addr),
      .mem_ar_len  (mem_ar_len),
      .mem_r_valid (mem_r_valid),
      .mem_r_data  (mem_r_data),
      .mem_r_last  (mem_r_last),
      .mem_r_err   (mem_r_err),
      .mem_aw_valid(mem_aw_valid),
      .mem_aw_ready(mem_aw_ready),
      .mem_aw_addr (mem_aw_addr),
      .mem_aw_len  (mem_aw_len),
      .mem_w_valid (mem_w_valid),
      .mem_w_ready (mem_w_ready),
      .mem_w_data  (mem_w_data),
      .mem_w_strb  (mem_w_strb),
      .mem_w_last  (mem_w_last),
      .mem_b_valid (mem_b_valid),
      .mem_b_err   (mem_b_err)
  );

  // checks and counts
  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_engine: FAIL %s", what);
    end
  endfunction

  function automatic logic [31:0] crc32_bytes(logic [7:0] data[$], int count);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int i = 0; i < count; i++) begin
      crc ^= {24'd0, data[i]};
      for (int b = 0; b < 8; b++) begin
        crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
      end
    end
    return ~crc;
  endfunction

  // read the cases
  task automatic load_cases(string path);
    int fd;
    int count;
    int code;
    string tok;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "tb_engine: cannot open %s", path);
    end
    code = $fscanf(fd, "%s %d", tok, count);
    for (int c = 0; c < count; c++) begin
      case_t cs;
      int index;
      int value;
      code = $fscanf(fd, "%s %d %s %d %d %d %d %d %d %d %d %h %d %d %d", tok, index, cs.name,
                     cs.style, cs.orient, cs.mb, cs.zbp, cs.width, cs.height, cs.npass, cs.len,
                     cs.crc, cs.roi_mode, cs.roi_shift, cs.drop);
      code = $fscanf(fd, "%s", tok);
      for (int i = 0; i < cs.width * cs.height; i++) begin
        code = $fscanf(fd, "%h", value);
        cs.coef.push_back(value[15:0]);
      end
      if (cs.roi_mode == int'(IJ2_ROI_MAP)) begin
        logic [63:0] row;
        code = $fscanf(fd, "%s", tok);
        for (int y = 0; y < cs.height; y++) begin
          code = $fscanf(fd, "%h", row);
          cs.map.push_back(row);
        end
      end
      code = $fscanf(fd, "%s", tok);
      for (int i = 0; i < cs.len; i++) begin
        code = $fscanf(fd, "%h", value);
        cs.cw.push_back(value[7:0]);
      end
      for (int p = 0; p < cs.npass; p++) begin
        int number;
        int plen;
        int pdist;
        logic [31:0] pcrc;
        code = $fscanf(fd, "%s %d %d %d %h", tok, number, plen, pdist, pcrc);
        cs.pass_len.push_back(plen);
        cs.pass_dist.push_back(pdist);
        cs.pass_crc.push_back(pcrc);
      end
      cases.push_back(cs);
    end
    $fclose(fd);
    $display("tb_engine: %0d cases read from %s", cases.size(), path);
  endtask

  // slot areas of block k
  function automatic logic [31:0] tile_base();
    return slot_base + (32'(TILE_SLOT) << SLOT_LOG2);
  endfunction

  function automatic logic [31:0] coef_addr(int k);
    return tile_base() + (32'(k) << 13);
  endfunction

  function automatic logic [31:0] cw_addr(int k);
    return tile_base() + CW_OFF + (32'(k) << cw_log2);
  endfunction

  function automatic logic [31:0] rec_addr(int k);
    return tile_base() + REC_OFF + (32'(k) << 11);
  endfunction

  function automatic logic [31:0] roi_addr(int k);
    return tile_base() + ROI_OFF + (32'(k) << 9);
  endfunction

  // stage coefficients, with garbage outside the block, and mark the output areas
  task automatic stage_block(int ci, int k);
    for (int y = 0; y < 64; y++) begin
      for (int x = 0; x < 64; x++) begin
        logic [15:0] word;
        if (x < cases[ci].width && y < cases[ci].height) begin
          word = cases[ci].coef[y*cases[ci].width+x];
        end else begin
          word = 16'($urandom());
        end
        u_mem.backdoor_write_byte(coef_addr(k) + 32'(128 * y + 2 * x), word[7:0]);
        u_mem.backdoor_write_byte(coef_addr(k) + 32'(128 * y + 2 * x + 1), word[15:8]);
      end
    end
    for (int y = 0; y < 64; y++) begin
      logic [63:0] row;
      row = (cases[ci].roi_mode == int'(IJ2_ROI_MAP) && y < cases[ci].height) ?
          cases[ci].map[y] : {$urandom(), $urandom()};
      for (int b = 0; b < 8; b++) begin
        u_mem.backdoor_write_byte(roi_addr(k) + 32'(8 * y + b), row[8*b+:8]);
      end
    end
    for (int i = 0; i < cases[ci].len + 32; i += 16) begin
      u_mem.backdoor_write_word(cw_addr(k) + 32'(i), {16{8'hA5}});
    end
    for (int i = 0; i < 16 * (cases[ci].npass + 2); i += 16) begin
      u_mem.backdoor_write_word(rec_addr(k) + 32'(i), {16{8'h5A}});
    end
  endtask

  // hand a job to the engine
  task automatic submit(int ci, int k, int id, int bank, int want_status, int want_event);
    logic [IJ2_JOB_W-1:0] job = '0;
    job_t entry;
    stage_block(ci, k);
    job[IJ2_DESC_KIND_LSB] = IJ2_KIND_BLOCK;
    job[IJ2_DESC_BANK_LSB] = 1'(bank);
    job[IJ2_DESC_BAND_LSB+:2] = 2'(k % 4);
    job[IJ2_DESC_TILE_LSB+:IJ2_TILE_W] = 24'(100 + k);
    job[IJ2_DESC_SLOT_LSB+:IJ2_DESC_SLOT_W] = 8'(TILE_SLOT);
    job[IJ2_DESC_RES_LSB+:3] = 3'(k % 6);
    job[IJ2_DESC_SB_LSB+:2] = 2'(cases[ci].orient);
    job[IJ2_DESC_BLK_LSB+:IJ2_DESC_BLK_W] = 11'(k);
    job[IJ2_DESC_WIDTH_LSB+:IJ2_DESC_DIM_W] = 7'(cases[ci].width);
    job[IJ2_DESC_HEIGHT_LSB+:IJ2_DESC_DIM_W] = 7'(cases[ci].height);
    job[IJ2_DESC_MB_LSB+:IJ2_DESC_BP_W] = 5'(cases[ci].mb);
    job[IJ2_DESC_ZBP_LSB+:IJ2_DESC_BP_W] = 5'(cases[ci].zbp);
    job[IJ2_DESC_ROI_LSB+:2] = 2'(cases[ci].roi_mode);
    job[IJ2_JOB_ID_LSB+:IJ2_JOBID_W] = 6'(id);
    job[IJ2_JOB_TRY_LSB+:2] = 2'(id % 3);
    entry = '{ci, k, bank, want_status, want_event, 1'b0, 1'b0, 0, 0, 0};
    jobs[id] = entry;
    if (want_event != 0 && !ev_skip) begin
      events_want.push_back('{want_event, k});
    end
    // Drive and sample between clock edges, so that both simulators see the
    // handshake at the same edge.
    repeat ($urandom_range(0, 3)) @(posedge clk);
    @(negedge clk);
    job_valid = 1'b1;
    job_data  = job;
    while (!job_ready) @(negedge clk);
    @(negedge clk);
    job_valid = 1'b0;
    job_data  = '0;
    $display("tb_engine: cycle %0d job %0d case %0d %s k %0d submitted", cycle, id, ci,
             cases[ci].name, k);
  endtask

  // compare a finished block with the model
  task automatic check_done(int id);
    job_t j = jobs[id];
    case_t cs = cases[j.ci];
    logic [7:0] got[$];
    logic [127:0] word;
    int npass = int'(res_data[IJ2_RES_NPASS_LSB+:IJ2_RES_NPASS_W]);
    int len = int'(res_data[IJ2_RES_LEN_LSB+:IJ2_RES_LEN_W]);
    logic [31:0] crc = res_data[IJ2_RES_CRC_LSB+:32];
    bit same = 1;
    check(npass == cs.npass, $sformatf("job %0d (%s) passes %0d, model %0d", id, cs.name, npass,
                                       cs.npass));
    check(len == cs.len, $sformatf("job %0d (%s) length %0d, model %0d", id, cs.name, len, cs.len));
    check(crc == cs.crc, $sformatf("job %0d (%s) CRC %h, model %h", id, cs.name, crc, cs.crc));
    for (int i = 0; i < cs.len; i++) begin
      got.push_back(u_mem.backdoor_read_byte(cw_addr(j.k) + 32'(i)));
      if (got[i] !== cs.cw[i]) begin
        if (same) begin
          $display("tb_engine: job %0d codeword byte %0d is %h, model %h", id, i, got[i], cs.cw[i]);
        end
        same = 0;
      end
    end
    check(same, $sformatf("job %0d (%s) codeword equals the model's", id, cs.name));
    check(u_mem.backdoor_read_byte(cw_addr(j.k) + 32'(cs.len)) == 8'hA5,
          $sformatf("job %0d no byte written past the codeword", id));
    check(crc32_bytes(got, cs.len) == crc, $sformatf("job %0d result CRC matches the bytes", id));
    word = u_mem.backdoor_read_word(rec_addr(j.k));
    check(word == {32'd0, cs.crc, 32'(cs.len), 32'(cs.npass)},
          $sformatf("job %0d record header %h", id, word));
    same = 1;
    for (int p = 0; p < cs.npass; p++) begin
      word = u_mem.backdoor_read_word(rec_addr(j.k) + 32'(16 + 16 * p));
      if (word !== {32'd0, cs.pass_crc[p], 32'(cs.pass_dist[p]), 32'(cs.pass_len[p])}) begin
        if (same) begin
          $display("tb_engine: job %0d pass %0d record %h, model L %0d D %0d C %h", id, p, word,
                   cs.pass_len[p], cs.pass_dist[p], cs.pass_crc[p]);
        end
        same = 0;
      end
    end
    check(same, $sformatf("job %0d (%s) pass records equal the model's", id, cs.name));
  endtask

  // results
  always @(posedge clk) begin
    if (rst_n && res_valid) begin
      int id;
      int status;
      id = int'(res_data[IJ2_RES_ID_LSB+:IJ2_JOBID_W]);
      status = int'(res_data[IJ2_RES_STATUS_LSB+:2]);
      results++;
      if (!jobs.exists(id)) begin
        check(0, $sformatf("result for unknown job %0d", id));
      end else begin
        check(!jobs[id].killed, $sformatf("no result for killed job %0d", id));
        check(!jobs[id].done, $sformatf("one result for job %0d", id));
        check(res_data[IJ2_RES_TRY_LSB+:2] == 2'(id % 3),
              $sformatf("job %0d result carries attempt %0d, job had %0d", id,
                        res_data[IJ2_RES_TRY_LSB+:2], id % 3));
        check(status == jobs[id].want_status, $sformatf("job %0d status %0d, expected %0d", id,
                                                        status, jobs[id].want_status));
        if (status == IJ2_ST_DONE && jobs[id].want_status == IJ2_ST_DONE) begin
          check_done(id);
        end
        jobs[id].done = 1'b1;
        if (jobs[id].decisions > 0 && status == IJ2_ST_DONE) begin
          $display("tb_engine: cycle %0d job %0d (%s) done: %0d decisions in %0d cycles, %.3f per cycle",
                   cycle, id, cases[jobs[id].ci].name, jobs[id].decisions,
                   jobs[id].last_dec_cycle - jobs[id].start_cycle,
                   real'(jobs[id].decisions) / real'(jobs[id].last_dec_cycle - jobs[id].start_cycle));
          if (cases[jobs[id].ci].name == "natural" && measuring) begin
            nat_decisions += jobs[id].decisions;
            nat_cycles += jobs[id].last_dec_cycle - jobs[id].start_cycle;
            nat_total_cycles += cycle - jobs[id].start_cycle;
          end
        end else begin
          $display("tb_engine: cycle %0d job %0d (%s) finished with status %0d", cycle, id,
                   cases[jobs[id].ci].name, status);
        end
      end
    end
  end

  // coding starts and decision counts
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && start_valid) begin
      coding_id = int'(start_id);
      if (jobs.exists(coding_id)) begin
        jobs[coding_id].start_cycle = cycle;
      end
    end
    if (rst_n && dec_fd != 0 && coding_id == dump_id && dut.dec_valid && dut.dec_ready) begin
      $fdisplay(dec_fd, "%0d %0d %0d", dut.dec_pass_end, dut.dec_cx, dut.dec_bit);
    end
    if (rst_n && coding_id >= 0 && dut.dec_valid && dut.dec_ready && !dut.dec_pass_end) begin
      jobs[coding_id].decisions++;
      jobs[coding_id].last_dec_cycle = cycle + 1;
    end
    if (cor[IJ2_COR_VOTE]) vote_cor_seen++;
    if (cor[IJ2_COR_BLKMEM]) blk_cor_seen++;
    if (cor[IJ2_COR_STATE]) state_cor_seen++;
    if (cycle > WATCHDOG) begin
      $fatal(1, "tb_engine: watchdog expired at cycle %0d", cycle);
    end
  end

  // event log side, with backpressure
  always @(posedge clk) begin
    ev_ready <= !ev_hold && ($urandom_range(0, 99) < 60);
    if (rst_n && ev_valid && ev_ready) begin
      events_seen.push_back('{int'(ev_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W]),
                              int'(ev_data[IJ2_EV_BLK_LSB+:IJ2_DESC_BLK_W])});
      ev_lost_seen = int'(ev_data[IJ2_EV_DETAIL_LSB+16+:7]);
      check(ev_data[IJ2_EV_ENG_LSB+:4] == 4'(ENGINE), "event names the engine");
      $display("tb_engine: cycle %0d event code %h block %0d", cycle,
               ev_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W], ev_data[IJ2_EV_BLK_LSB+:IJ2_DESC_BLK_W]);
    end
  end

  task automatic wait_results(longint cycles = 2_000_000);
    longint limit = cycle + cycles;
    bit busy = 1;
    while (busy && cycle < limit) begin
      busy = 0;
      foreach (jobs[id]) begin
        if (!jobs[id].done && !jobs[id].killed) busy = 1;
      end
      @(posedge clk);
    end
    check(!busy, "every job in flight finished");
    repeat (50) @(posedge clk);
  endtask

  // cases that need settings of their own in frame bank 1
  function automatic bit special(int ci);
    return cases[ci].style != 0 || cases[ci].drop != 0 ||
        (cases[ci].roi_mode != int'(IJ2_ROI_NONE) && cases[ci].roi_shift != BANK0_ROI_SHIFT);
  endfunction

  function automatic void set_style(int bank, int style);
    cfg_frame[bank*IJ2_CFG_W+IJ2_CFG_CBS_LSB+:6] = 6'(style);
  endfunction

  // the block memory word under the fetch address of a coding bank
  task automatic flip_block_memory(int bank, int row, int addr, int bit_index);
    case ({bank[0], row[1:0]})
      3'd0: dut.u_t1cm.g_bank[0].g_row[0].u_blk_ram.u_ram.g_macro.g_row[0].g_col[0].g_kind.u_macro.mem_q[addr][bit_index] ^= 1'b1;
      3'd1: dut.u_t1cm.g_bank[0].g_row[1].u_blk_ram.u_ram.g_macro.g_row[0].g_col[0].g_kind.u_macro.mem_q[addr][bit_index] ^= 1'b1;
      3'd2: dut.u_t1cm.g_bank[0].g_row[2].u_blk_ram.u_ram.g_macro.g_row[0].g_col[0].g_kind.u_macro.mem_q[addr][bit_index] ^= 1'b1;
      3'd3: dut.u_t1cm.g_bank[0].g_row[3].u_blk_ram.u_ram.g_macro.g_row[0].g_col[0].g_kind.u_macro.mem_q[addr][bit_index] ^= 1'b1;
      3'd4: dut.u_t1cm.g_bank[1].g_row[0].u_blk_ram.u_ram.g_macro.g_row[0].g_col[0].g_kind.u_macro.mem_q[addr][bit_index] ^= 1'b1;
      3'd5: dut.u_t1cm.g_bank[1].g_row[1].u_blk_ram.u_ram.g_macro.g_row[0].g_col[0].g_kind.u_macro.mem_q[addr][bit_index] ^= 1'b1;
      3'd6: dut.u_t1cm.g_bank[1].g_row[2].u_blk_ram.u_ram.g_macro.g_row[0].g_col[0].g_kind.u_macro.mem_q[addr][bit_index] ^= 1'b1;
      default: dut.u_t1cm.g_bank[1].g_row[3].u_blk_ram.u_ram.g_macro.g_row[0].g_col[0].g_kind.u_macro.mem_q[addr][bit_index] ^= 1'b1;
    endcase
  endtask

  // a state memory word, both stripe parities
  task automatic flip_record_store(int addr, int bit_index);
    dut.u_mq.u_rec.u_rec_ram.g_macro.g_row[0].g_col[0].g_kind.u_macro.mem_q[addr][bit_index] ^= 1'b1;
  endtask

  task automatic flip_state_memory(int part, int addr, int bit_index);
    if (part == 0) begin
      dut.u_t1cm.g_state[0].u_state_ram.u_ram.g_macro.g_row[0].g_col[0].g_kind.u_macro.mem_q[addr][bit_index] ^= 1'b1;
    end else begin
      dut.u_t1cm.g_state[1].u_state_ram.u_ram.g_macro.g_row[0].g_col[0].g_kind.u_macro.mem_q[addr][bit_index] ^= 1'b1;
    end
  endtask

  // one job whose first coefficient beat is lost, so it ends LOST with an event
  task automatic run_lost_job();
    u_mem.add_read_error(coef_addr(next_k), coef_addr(next_k) + 32'd15);
    run_case(find_case("edge", 3), 0, IJ2_ST_LOST, IJ2_EVC_COEF_RERR);
    wait_results();
  endtask

  // wait until the engine has coded for a while in the given job
  task automatic wait_coding(int id, int cycles);
    @(negedge clk);
    while (!(start_valid && int'(start_id) == id)) @(negedge clk);
    repeat (cycles) @(posedge clk);
  endtask

  int next_id = 0;
  int next_k = 0;

  function automatic int find_case(string name, int nth);
    int seen = 0;
    foreach (cases[i]) begin
      if (cases[i].name == name) begin
        if (seen == nth) return i;
        seen++;
      end
    end
    return 0;
  endfunction

  // flip one bit of one copy of a slot's voted job word
  task automatic flip_job_word(int slot, int copy, int bit_index);
    $display("tb_engine: cycle %0d flip job word copy %0d bit %0d of slot %0d", cycle, copy,
             bit_index, slot);
    if (slot == 0) begin
      case (copy)
        0: dut.g_slot[0].u_job_vote.copy_a_q[bit_index] ^= 1'b1;
        1: dut.g_slot[0].u_job_vote.copy_b_q[bit_index] ^= 1'b1;
        default: dut.g_slot[0].u_job_vote.copy_c_q[bit_index] ^= 1'b1;
      endcase
    end else begin
      case (copy)
        0: dut.g_slot[1].u_job_vote.copy_a_q[bit_index] ^= 1'b1;
        1: dut.g_slot[1].u_job_vote.copy_b_q[bit_index] ^= 1'b1;
        default: dut.g_slot[1].u_job_vote.copy_c_q[bit_index] ^= 1'b1;
      endcase
    end
  endtask

  task automatic run_case(int ci, int bank, int want_status = IJ2_ST_DONE, int want_event = 0);
    submit(ci, next_k, next_id, bank, want_status, want_event);
    next_id = (next_id + 1) % 64;
    next_k++;
  endtask

  initial begin
    string path;
    int ci;
    int id;
    int k;
    int bank;
    if (!$value$plusargs("cases=%s", path)) path = "cases.txt";
    if ($value$plusargs("ready_pct=%d", ci)) u_mem.ready_pct = ci;
    if ($value$plusargs("read_latency=%d", ci)) u_mem.read_latency = ci;
    if ($value$plusargs("write_latency=%d", ci)) u_mem.write_latency = ci;
    $display("tb_engine: memory ready %0d%%, read latency %0d, write latency %0d", u_mem.ready_pct,
             u_mem.read_latency, u_mem.write_latency);
    load_cases(path);
    if ($value$plusargs("dumpdec=%d", dump_id)) dec_fd = $fopen("decisions.txt", "w");

    cfg_glb[IJ2_GLB_SLOT_BASE_LSB+:32] = SLOT_BASE;
    cfg_glb[IJ2_GLB_SLOT_LOG2_LSB+:5] = 5'(SLOT_LOG2);
    cfg_glb[IJ2_GLB_CW_LOG2_LSB+:5] = 5'(CW_LOG2);
    cfg_glb[IJ2_GLB_CW_OFF_LSB+:32] = CW_OFF;
    cfg_glb[IJ2_GLB_REC_OFF_LSB+:32] = REC_OFF;
    cfg_glb[IJ2_GLB_ROI_OFF_LSB+:32] = ROI_OFF;
    cfg_frame[IJ2_CFG_ROISH_LSB+:5] = 5'(BANK0_ROI_SHIFT);

    // reset, with a job offered in the first cycle after it
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // default style, two jobs in flight
    $display("tb_engine: default-style blocks");
    foreach (cases[i]) begin
      if (!special(i)) run_case(i, 0);
    end
    wait_results();

    measuring = 1'b0;

    // code-block styles through frame bank 1
    $display("tb_engine: code-block styles");
    foreach (cases[i]) begin
      if (special(i)) begin
        wait_results();
        set_style(1, cases[i].style);
        cfg_frame[IJ2_CFG_W+IJ2_CFG_ROISH_LSB+:5] = 5'(cases[i].roi_shift);
        cfg_frame[IJ2_CFG_W+IJ2_CFG_DROP_LSB+:4] = 4'(cases[i].drop);
        run_case(i, 1);
      end
    end
    wait_results();
    set_style(1, 0);
    cfg_frame[IJ2_CFG_W+IJ2_CFG_ROISH_LSB+:5] = 5'(0);
    cfg_frame[IJ2_CFG_W+IJ2_CFG_DROP_LSB+:4] = 4'(0);

    // coefficient read error
    $display("tb_engine: coefficient read error");
    ci = find_case("natural", 1);
    u_mem.add_read_error(coef_addr(next_k) + 32'(128 * 21), coef_addr(next_k) + 32'(128 * 21 + 15));
    run_case(ci, 0, IJ2_ST_LOST, IJ2_EVC_COEF_RERR);
    wait_results();
    u_mem.clear_errors();

    // codeword write error
    $display("tb_engine: codeword write error");
    ci = find_case("depth9", 0);
    u_mem.add_write_error(cw_addr(next_k) + 32'h200, cw_addr(next_k) + 32'h20F);
    run_case(ci, 0, IJ2_ST_CWERR, IJ2_EVC_CW_WERR);
    wait_results();
    u_mem.clear_errors();

    // codeword larger than its area
    $display("tb_engine: codeword larger than its area");
    cw_log2 = 9;
    cfg_glb[IJ2_GLB_CW_LOG2_LSB+:5] = 5'(cw_log2);
    k = next_k;
    run_case(find_case("natural", 2), 0, IJ2_ST_CWERR, IJ2_EVC_CW_WERR);
    wait_results();
    check(u_mem.backdoor_read_byte(cw_addr(k) + 32'd512) == 8'hA5,
          "nothing written past the codeword area");
    cw_log2 = CW_LOG2;
    cfg_glb[IJ2_GLB_CW_LOG2_LSB+:5] = 5'(cw_log2);

    // codewords that end in the last beat of their area, and one a byte longer than its area
    $display("tb_engine: codewords at the end of their area");
    foreach (cases[i]) begin
      if (cases[i].name == "areafit" || cases[i].name == "areaover") begin
        bit over;
        over = (cases[i].name == "areaover");
        cw_log2 = $clog2(cases[i].len) - int'(over);
        cfg_glb[IJ2_GLB_CW_LOG2_LSB+:5] = 5'(cw_log2);
        id = next_id;
        k = next_k;
        $display("tb_engine: %0d-byte codeword in a %0d-byte area", cases[i].len, 1 << cw_log2);
        if (over) begin
          run_case(i, 0, IJ2_ST_CWERR, IJ2_EVC_CW_WERR);
        end else begin
          run_case(i, 0);
        end

        // A job still in flight here has hung the engine, and every later job would wait behind it.
        wait_results(200_000);
        if (!jobs[id].done) begin
          $fatal(1, "tb_engine: job %0d with a %0d-byte codeword in a %0d-byte area never ended",
                 id, cases[i].len, 1 << cw_log2);
        end

        // check the cut codeword against the model
        if (over) begin
          bit same = 1;
          for (int b = 0; b < (1 << cw_log2); b++) begin
            if (u_mem.backdoor_read_byte(cw_addr(k) + 32'(b)) !== cases[i].cw[b]) same = 0;
          end
          check(same, $sformatf("job %0d cut codeword equals the model's first %0d bytes", id,
                                1 << cw_log2));
          check(u_mem.backdoor_read_byte(cw_addr(k) + 32'(1 << cw_log2)) == 8'hA5,
                $sformatf("job %0d wrote nothing past its area", id));
        end
      end
    end
    cw_log2 = CW_LOG2;
    cfg_glb[IJ2_GLB_CW_LOG2_LSB+:5] = 5'(cw_log2);

    // kill while coding, with the next job loading behind it
    $display("tb_engine: kill while coding");
    id = next_id;
    run_case(find_case("natural", 2), 0);
    run_case(find_case("natural", 3), 0);
    wait_coding(id, 3000);
    kill_valid <= 1'b1;
    kill_id <= 6'(id);
    jobs[id].killed = 1'b1;
    @(posedge clk);
    kill_valid <= 1'b0;
    wait_results();

    // kill while loading
    $display("tb_engine: kill while loading");
    run_case(find_case("natural", 4), 0);
    id = next_id;
    run_case(find_case("depth15", 0), 0);
    repeat (20) @(posedge clk);
    kill_valid <= 1'b1;
    kill_id <= 6'(id);
    jobs[id].killed = 1'b1;
    @(posedge clk);
    kill_valid <= 1'b0;
    run_case(find_case("edge", 7), 0);
    wait_results();

    // kill of a loaded job waiting behind a coding one
    $display("tb_engine: kill while waiting to be coded");
    id = next_id;
    run_case(find_case("natural", 6), 0);
    k = next_id;
    run_case(find_case("edge", 5), 0);
    wait_coding(id, 1500);
    check(dut.slot_q[0] == 3'd3 || dut.slot_q[1] == 3'd3, "second job loaded and waiting");
    kill_valid <= 1'b1;
    kill_id <= 6'(k);
    jobs[k].killed = 1'b1;
    @(posedge clk);
    kill_valid <= 1'b0;
    run_case(find_case("edge", 4), 0);
    wait_results();

    // upsets in the MQ registers and in a block memory word
    $display("tb_engine: upsets in MQ registers and block memory");
    begin
      int before_vote;
      int before_blk;
      before_vote = vote_cor_seen;
      before_blk = blk_cor_seen;
      id = next_id;
      k = next_k;
      run_case(find_case("natural", 5), 0);
      wait_coding(id, 2000);
      bank = int'(dut.cd_slot_q);
      #0.1 dut.u_mq.u_a_vote.copy_b_q[6] = ~dut.u_mq.u_a_vote.copy_b_q[6];
      repeat (1500) @(posedge clk);
      #0.1 dut.u_mq.u_bout.u_c_vote.copy_a_q[11] = ~dut.u_mq.u_bout.u_c_vote.copy_a_q[11];
      repeat (500) @(posedge clk);
      #0.1 dut.u_mq.u_bout.u_b_vote.copy_c_q[2] = ~dut.u_mq.u_bout.u_b_vote.copy_c_q[2];
      flip_block_memory(bank, 2, 7 * 8 + 3, 40);
      repeat (50) @(posedge clk);
      #0.1 dut.u_t1cm.u_fetch.u_seq.copy_a_q[16] = ~dut.u_t1cm.u_fetch.u_seq.copy_a_q[16];
      repeat (50) @(posedge clk);
      #0.1 dut.u_t1cm.u_win.u_phase.copy_b_q[1] = ~dut.u_t1cm.u_win.u_phase.copy_b_q[1];
      repeat (50) @(posedge clk);
      #0.1 dut.u_mq.u_rec.u_ctl.copy_c_q[27] = ~dut.u_mq.u_rec.u_ctl.copy_c_q[27];
      repeat (50) @(posedge clk);
      #0.1 dut.u_mq.u_wr.u_ctl.copy_a_q[34] = ~dut.u_mq.u_wr.u_ctl.copy_a_q[34];
      wait_results();
      check(vote_cor_seen >= before_vote + 7, $sformatf("voted register corrections seen (%0d)",
                                                          vote_cor_seen - before_vote));
      check(blk_cor_seen > before_blk, "block memory correction counted");
    end

    // state memory upset, corrected, written back and counted
    $display("tb_engine: state memory upset");
    begin
      int before_state;
      before_state = state_cor_seen;
      id = next_id;
      run_case(find_case("natural", 6), 0);
      wait_coding(id, 9000);
      flip_state_memory(1, 5 * 16 + 7, 9);
      wait_results();
      check(state_cor_seen > before_state, "state memory correction counted");
    end

    // uncorrectable block memory word
    $display("tb_engine: uncorrectable block memory error");
    id = next_id;
    run_case(find_case("natural", 0), 0, IJ2_ST_FAULT, IJ2_EVC_BLKMEM_UNC);
    wait_coding(id, 4000);
    bank = int'(dut.cd_slot_q);
    flip_block_memory(bank, 1, 9 * 8 + 2, 17);
    flip_block_memory(bank, 1, 9 * 8 + 2, 90);
    wait_results();

    // uncorrectable state memory word
    $display("tb_engine: uncorrectable state memory error");
    id = next_id;
    run_case(find_case("natural", 1), 0, IJ2_ST_FAULT, IJ2_EVC_STATE_UNC);
    wait_coding(id, 4000);
    flip_state_memory(0, 3 * 16 + 4, 3);
    flip_state_memory(0, 3 * 16 + 4, 40);
    wait_results();

    // record store upset: the first pass record, after its CRC is stored and before its beat
    $display("tb_engine: record store upset");
    begin
      int before_blk;
      before_blk = blk_cor_seen;
      id = next_id;
      run_case(find_case("natural", 3), 0);
      wait_coding(id, 4000);
      repeat (1500) @(posedge clk);
      flip_record_store(0, 5);
      wait_results();
      check(blk_cor_seen == before_blk + 1, $sformatf("record store corrections counted (%0d)",
                                                      blk_cor_seen - before_blk));
    end

    // uncorrectable record store word
    $display("tb_engine: uncorrectable record store error");
    id = next_id;
    run_case(find_case("natural", 4), 0, IJ2_ST_FAULT, IJ2_EVC_REC_UNC);
    wait_coding(id, 4000);
    repeat (1500) @(posedge clk);
    flip_record_store(0, 2);
    flip_record_store(0, 7);
    wait_results();

    // MQ context parity
    $display("tb_engine: MQ context parity error");
    id = next_id;
    run_case(find_case("natural", 2), 0, IJ2_ST_FAULT, IJ2_EVC_MQ_CTX);
    wait_coding(id, 4000);
    dut.u_mq.ctx_par_q[9] = ~dut.u_mq.ctx_par_q[9];
    wait_results();

    // flipped head copies of the edge and MQ item queues, found when the word is taken
    $display("tb_engine: edge queue head copy upset");
    id = next_id;
    run_case(find_case("natural", 5), 0, IJ2_ST_FAULT, IJ2_EVC_QUEUE_UNC);
    wait_coding(id, 2000);
    @(negedge clk);
    while (!dut.u_t1cm.u_fetch.u_edge_fifo.out_valid) @(negedge clk);
    dut.u_t1cm.u_fetch.u_edge_fifo.g_head.g_copy.head_copy_q[2] =
        ~dut.u_t1cm.u_fetch.u_edge_fifo.g_head.g_copy.head_copy_q[2];
    wait_results();

    $display("tb_engine: MQ item queue head copy upset");
    id = next_id;
    run_case(find_case("natural", 6), 0, IJ2_ST_FAULT, IJ2_EVC_QUEUE_UNC);
    wait_coding(id, 2000);
    @(negedge clk);
    while (!dut.u_mq.u_item_fifo.out_valid) @(negedge clk);
    dut.u_mq.u_item_fifo.g_head.g_copy.head_copy_q[10] =
        ~dut.u_mq.u_item_fifo.g_head.g_copy.head_copy_q[10];
    wait_results();

    // one flipped copy of the coding job's word is scrubbed and counted once
    $display("tb_engine: job word copy upset");
    begin
      int before_vote;
      before_vote = vote_cor_seen;
      id = next_id;
      run_case(find_case("natural", 3), 0);
      wait_coding(id, 1500);
      @(negedge clk);
      flip_job_word(int'(dut.cd_slot_q), 1, IJ2_DESC_HEIGHT_LSB + 2);
      wait_results();
      check(vote_cor_seen == before_vote + 1, $sformatf("%0d vote corrections for one job word flip",
                                                        vote_cor_seen - before_vote));
    end

    // one copy each of the read tags, the state write-back and the loader's write, while the next
    // job loads behind the coding one
    $display("tb_engine: tag and write address copy upsets");
    begin
      int before_vote;
      before_vote = vote_cor_seen;
      id = next_id;
      run_case(find_case("natural", 1), 0);
      run_case(find_case("natural", 2), 0);
      wait_coding(id, 200);
      #0.1 dut.u_t1cm.u_fetch.u_tag.copy_b_q[20] ^= 1'b1;
      repeat (40) @(posedge clk);
      #0.1 dut.u_t1cm.u_win.u_wb.copy_c_q[3] ^= 1'b1;
      repeat (40) @(posedge clk);
      #0.1 dut.u_t1cm.u_load.u_rx.copy_a_q[5] ^= 1'b1;
      wait_results();
      check(vote_cor_seen == before_vote + 3, $sformatf("%0d vote corrections for three flips",
                                                        vote_cor_seen - before_vote));
    end

    // three different copies fault the job, which the dispatcher retries
    $display("tb_engine: job word double upset");
    id = next_id;
    run_case(find_case("natural", 4), 0, IJ2_ST_FAULT, IJ2_EVC_QUEUE_UNC);
    wait_coding(id, 1500);
    @(negedge clk);
    flip_job_word(int'(dut.cd_slot_q), 0, IJ2_DESC_ROI_LSB);
    flip_job_word(int'(dut.cd_slot_q), 1, IJ2_DESC_ROI_LSB + 1);
    wait_results();

    // the engine codes correctly after the faults
    run_case(find_case("edge", 6), 0);
    wait_results();

    // reset while coding and loading, then a job in the first cycle after it
    $display("tb_engine: reset under traffic");
    id = next_id;
    run_case(find_case("natural", 3), 0);
    run_case(find_case("depth12", 0), 0);
    wait_coding(id, 1500);
    rst_n <= 1'b0;
    foreach (jobs[j]) begin
      if (!jobs[j].done) jobs[j].killed = 1'b1;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    run_case(find_case("depth7", 0), 0);
    run_case(find_case("natural", 4), 0);
    wait_results();

    // slot ring base only 16-byte aligned, so rows and codeword bursts meet 4 KB and
    // 256-byte boundaries at odd places
    $display("tb_engine: unaligned slot base");
    slot_base = SLOT_BASE + 32'hF90;
    cfg_glb[IJ2_GLB_SLOT_BASE_LSB+:32] = slot_base;
    run_case(find_case("natural", 1), 0);
    run_case(find_case("edge", 7), 0);
    run_case(find_case("roimap", 0), 0);
    run_case(find_case("depth15", 0), 0);
    run_case(find_case("edge", 5), 0);
    wait_results();
    slot_base = SLOT_BASE;
    cfg_glb[IJ2_GLB_SLOT_BASE_LSB+:32] = slot_base;

    // a full event queue: four events wait, two are dropped and counted in the next
    $display("tb_engine: event queue overflow");
    ev_hold = 1'b1;
    for (int j = 0; j < 6; j++) begin
      ev_skip = (j >= 4);
      run_lost_job();
    end
    ev_skip = 1'b0;
    ev_hold = 1'b0;
    repeat (100) @(posedge clk);
    check(ev_lost_seen == 0, "events before the overflow carry no drop count");
    run_lost_job();
    repeat (100) @(posedge clk);
    check(ev_lost_seen == 2, $sformatf("next event counts the two dropped (%0d)", ev_lost_seen));
    u_mem.clear_errors();

    // an uncorrectable entry behind the head is dropped when it reaches the head and counted in
    // the next event
    $display("tb_engine: uncorrectable event queue entry");
    ev_hold = 1'b1;
    for (int j = 0; j < 2; j++) begin
      ev_skip = (j == 1);
      run_lost_job();
    end
    @(negedge clk);
    check(dut.u_ev_fifo.count == 2, $sformatf("two events wait (%0d)", dut.u_ev_fifo.count));
    dut.u_ev_fifo.store_q[dut.u_ev_fifo.rd_ptr_q+2'd1][3] ^= 1'b1;
    dut.u_ev_fifo.store_q[dut.u_ev_fifo.rd_ptr_q+2'd1][4] ^= 1'b1;
    ev_skip = 1'b0;
    ev_hold = 1'b0;
    repeat (100) @(posedge clk);
    check(dut.u_ev_fifo.count == 0, "the damaged entry is not left in the queue");
    check(ev_lost_seen == 0, "the entry ahead of the damaged one carries no drop count");
    run_lost_job();
    repeat (100) @(posedge clk);
    check(ev_lost_seen == 1, $sformatf("next event counts the dropped entry (%0d)", ev_lost_seen));
    u_mem.clear_errors();

    // every expected event, in order
    check(events_seen.size() == events_want.size(), $sformatf(
          "events seen %0d, expected %0d", events_seen.size(), events_want.size()));
    foreach (events_want[i]) begin
      if (i < events_seen.size()) begin
        check(events_seen[i].code == events_want[i].code && events_seen[i].blk == events_want[i].blk,
              $sformatf("event %0d code %h block %0d", i, events_seen[i].code, events_seen[i].blk));
      end
    end

    if (nat_cycles > 0) begin
      $display("tb_engine: natural blocks of the first run: %0d decisions in %0d coding cycles, %.3f decisions per cycle (%.3f start to result)",
               nat_decisions, nat_cycles, real'(nat_decisions) / real'(nat_cycles),
               real'(nat_decisions) / real'(nat_total_cycles));
      check(real'(nat_decisions) / real'(nat_cycles) >= 0.8, "at least 0.8 decisions per cycle");
    end
    $display("tb_engine: %0d results, %0d vote, %0d block memory, %0d state corrections",
             results, vote_cor_seen, blk_cor_seen, state_cor_seen);
    $display("tb_engine: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
