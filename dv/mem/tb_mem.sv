// ij2_mem testbench

module tb_mem_client #(
    parameter int INDEX = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    output logic         ar_valid,
    input  logic         ar_ready,
    output logic [ 31:0] ar_addr,
    output logic [  3:0] ar_len,
    input  logic         r_valid,
    input  logic [127:0] r_data,
    input  logic         r_last,
    input  logic         r_err,
    output logic         aw_valid,
    input  logic         aw_ready,
    output logic [ 31:0] aw_addr,
    output logic [  3:0] aw_len,
    output logic         w_valid,
    input  logic         w_ready,
    output logic [127:0] w_data,
    output logic [ 15:0] w_strb,
    output logic         w_last,
    input  logic         b_valid,
    input  logic         b_err
);

  localparam logic [31:0] REGION = 32'h1000_0000 + (INDEX << 20);
  localparam int REGION_WORDS = 4096;
  localparam int RANDOM_PAGES = 4;

  localparam int MODE_IDLE = 0;
  localparam int MODE_RANDOM = 1;
  localparam int MODE_STREAM_READ = 2;
  localparam int MODE_STREAM_WRITE = 3;
  localparam int MODE_STREAM_BOTH = 4;

  typedef struct {
    logic [31:0]  addr;
    int           len;
    logic [127:0] data[16];
    logic [15:0]  strb[16];
    bit           known[16];
    bit           err[16];
  } burst_t;

  int mode;
  int request_pct = 20;
  int max_reads = 6;
  int max_writes = 6;
  assign mode = tb_mem.client_mode[INDEX];

  // reference contents of the region
  logic [127:0] ref_mem[int];
  bit unknown[int];
  int pending_read[int];
  int pending_write[int];

  burst_t ar_next;
  burst_t aw_next;
  burst_t read_q[$];
  burst_t wstream_q[$];
  burst_t bwait_q[$];
  int read_beat = 0;
  int write_beat = 0;
  int stream_read_word = 0;
  int stream_write_word = 0;
  bit armed_read = 1'b0;
  bit armed_write = 1'b0;

  task automatic mismatch(string what);
    tb_mem.mismatches[INDEX]++;
    if (tb_mem.mismatches[INDEX] < 10) $error("client %0d: %s", INDEX, what);
  endtask

  function automatic int word_of(logic [31:0] addr);
    return int'((addr - REGION) >> 4);
  endfunction

  function automatic bit range_busy(int first, int len, bit for_write);
    for (int word = first; word <= first + len; word++) begin
      if (pending_write.exists(word) && pending_write[word] > 0) return 1'b1;
      if (for_write && pending_read.exists(word) && pending_read[word] > 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // a burst inside the region that stays within one 4 KB page
  function automatic void pick_burst(output int first, output int len, input bit stream,
                                     input bit for_write);
    if (stream) begin
      len = 15;
      first = (for_write ? stream_write_word : stream_read_word) & ~15;
    end else begin
      len = $urandom_range(15);
      first = $urandom_range(RANDOM_PAGES - 1) * 256 + $urandom_range(255 - len);
    end
  endfunction

  function automatic int outstanding_reads();
    return read_q.size() + int'(ar_valid);
  endfunction

  function automatic int outstanding_writes();
    return bwait_q.size() + int'(aw_valid);
  endfunction

  function automatic bit idle();
    return !ar_valid && !aw_valid && read_q.size() == 0 && bwait_q.size() == 0 &&
        wstream_q.size() == 0;
  endfunction

  // prepare a read whose data is known now
  function automatic void make_read(int first, int len);
    ar_next.addr = REGION + 32'(first * 16);
    ar_next.len = len;
    for (int beat = 0; beat <= len; beat++) begin
      int word = first + beat;
      ar_next.data[beat] = ref_mem.exists(word) ? ref_mem[word] : '0;
      ar_next.known[beat] = !unknown.exists(word);
      ar_next.err[beat] = tb_mem.read_error_expected(ar_next.addr + 32'(16 * beat));
      pending_read[word] = pending_read.exists(word) ? pending_read[word] + 1 : 1;
    end
  endfunction

  // prepare a write with its beats buffered
  function automatic void make_write(int first, int len);
    aw_next.addr = REGION + 32'(first * 16);
    aw_next.len = len;
    aw_next.err[0] = tb_mem.write_error_expected(aw_next.addr, len);
    for (int beat = 0; beat <= len; beat++) begin
      int word = first + beat;
      aw_next.data[beat] = {$urandom, $urandom, $urandom, $urandom};
      aw_next.strb[beat] = ($urandom_range(3) == 0) ? 16'($urandom) : 16'hFFFF;
      pending_write[word] = pending_write.exists(word) ? pending_write[word] + 1 : 1;
    end
  endfunction

  // present a read in the first cycle after reset
  function automatic void arm_read(int first, int len);
    make_read(first, len);
    armed_read = 1'b1;
    ar_valid = 1'b1;
    ar_addr = ar_next.addr;
    ar_len = 4'(len);
  endfunction

  function automatic void arm_write(int first, int len);
    make_write(first, len);
    armed_write = 1'b1;
    aw_valid = 1'b1;
    aw_addr = aw_next.addr;
    aw_len = 4'(len);
  endfunction

  // Reset drops the state and marks words with writes in flight as unknown,
  // because such a write may or may not have reached the memory.
  task automatic drop_state();
    foreach (pending_write[word]) if (pending_write[word] > 0) unknown[word] = 1'b1;
    pending_read.delete();
    pending_write.delete();
    read_q.delete();
    wstream_q.delete();
    bwait_q.delete();
    read_beat = 0;
    write_beat = 0;
  endtask

  always @(posedge clk or negedge rst_n) begin
    int first;
    int len;
    int word;
    logic [127:0] merged;
    if (!rst_n) begin
      drop_state();
      if (!armed_read) ar_valid <= 1'b0;
      if (!armed_write) aw_valid <= 1'b0;
      w_valid <= 1'b0;
      w_last <= 1'b0;
    end else begin
      armed_read = 1'b0;
      armed_write = 1'b0;
      tb_mem.client_idle[INDEX] = idle();

      // read data, checked against the reference
      if (r_valid) begin
        if (read_q.size() == 0) mismatch("read beat with no read outstanding");
        else begin
          if (r_err != read_q[0].err[read_beat]) begin
            mismatch($sformatf("r_err %b at %h", r_err, read_q[0].addr + 16 * read_beat));
          end
          if (r_err) tb_mem.read_errs_seen[INDEX]++;
          if (!r_err && read_q[0].known[read_beat] && r_data != read_q[0].data[read_beat]) begin
            mismatch($sformatf("read %h: got %h, expected %h", read_q[0].addr + 16 * read_beat,
                               r_data, read_q[0].data[read_beat]));
          end
          if (r_last != (read_beat == read_q[0].len)) mismatch("r_last on the wrong beat");
          tb_mem.beats_checked[INDEX]++;
          word = word_of(read_q[0].addr) + read_beat;
          pending_read[word]--;
          if (read_beat == read_q[0].len) begin
            void'(read_q.pop_front());
            read_beat = 0;
            tb_mem.bursts_read[INDEX]++;
          end else begin
            read_beat++;
          end
        end
      end

      // write responses, applied to the reference when good
      if (b_valid) begin
        if (bwait_q.size() == 0) mismatch("write response with no write outstanding");
        else begin
          if (b_err != bwait_q[0].err[0]) mismatch($sformatf("b_err %b at %h", b_err, bwait_q[0].addr));
          if (b_err) tb_mem.write_errs_seen[INDEX]++;
          for (int beat = 0; beat <= bwait_q[0].len; beat++) begin
            word = word_of(bwait_q[0].addr) + beat;
            if (!b_err) begin
              merged = ref_mem.exists(word) ? ref_mem[word] : '0;
              for (int lane = 0; lane < 16; lane++) begin
                if (bwait_q[0].strb[beat][lane]) merged[8*lane+:8] = bwait_q[0].data[beat][8*lane+:8];
              end
              ref_mem[word] = merged;
            end
            pending_write[word]--;
          end
          void'(bwait_q.pop_front());
          tb_mem.bursts_written[INDEX]++;
        end
      end

      // requests taken
      if (ar_valid && ar_ready) begin
        read_q.push_back(ar_next);
        ar_valid <= 1'b0;
      end
      if (aw_valid && aw_ready) begin
        wstream_q.push_back(aw_next);
        bwait_q.push_back(aw_next);
        aw_valid <= 1'b0;
      end

      // write beats, valid through every burst
      if (w_valid && w_ready) begin
        if (write_beat == wstream_q[0].len) begin
          void'(wstream_q.pop_front());
          write_beat = 0;
        end else begin
          write_beat++;
        end
      end
      if (wstream_q.size() > 0) begin
        w_valid <= 1'b1;
        w_data <= wstream_q[0].data[write_beat];
        w_strb <= wstream_q[0].strb[write_beat];
        w_last <= (write_beat == wstream_q[0].len);
      end else begin
        w_valid <= 1'b0;
        w_last <= 1'b0;
      end

      // new requests
      if ((!ar_valid || ar_ready) && mode != MODE_IDLE && mode != MODE_STREAM_WRITE) begin
        if (mode == MODE_RANDOM ? ($urandom_range(99) < request_pct &&
                                   outstanding_reads() < max_reads) : 1'b1) begin
          pick_burst(first, len, mode != MODE_RANDOM, 1'b0);
          if (!range_busy(first, len, 1'b0)) begin
            make_read(first, len);
            ar_valid <= 1'b1;
            ar_addr <= ar_next.addr;
            ar_len <= 4'(len);
            stream_read_word = (first + 16) % REGION_WORDS;
          end
        end
      end
      if ((!aw_valid || aw_ready) && mode != MODE_IDLE && mode != MODE_STREAM_READ) begin
        if (mode == MODE_RANDOM ? ($urandom_range(99) < request_pct &&
                                   outstanding_writes() < max_writes) : 1'b1) begin
          pick_burst(first, len, mode != MODE_RANDOM, 1'b1);
          if (!range_busy(first, len, 1'b1)) begin
            make_write(first, len);
            aw_valid <= 1'b1;
            aw_addr <= aw_next.addr;
            aw_len <= 4'(len);
            stream_write_word = (first + 16) % REGION_WORDS;
          end
        end
      end
    end
  end

endmodule

module tb_mem;

  localparam int NCLIENT = 14;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  // a falling edge at the start, so the asynchronous reset acts at once
  initial #0.2 rst_n = 1'b0;

  // client side
  logic [NCLIENT-1:0] cl_ar_valid;
  logic [NCLIENT-1:0] cl_ar_ready;
  logic [NCLIENT*32-1:0] cl_ar_addr;
  logic [NCLIENT*4-1:0] cl_ar_len;
  logic [NCLIENT-1:0] cl_r_valid;
  logic [127:0] mem_r_data;
  logic mem_r_last;
  logic mem_r_err;
  logic [NCLIENT-1:0] cl_aw_valid;
  logic [NCLIENT-1:0] cl_aw_ready;
  logic [NCLIENT*32-1:0] cl_aw_addr;
  logic [NCLIENT*4-1:0] cl_aw_len;
  logic [NCLIENT-1:0] cl_w_valid;
  logic [NCLIENT-1:0] cl_w_ready;
  logic [NCLIENT*128-1:0] cl_w_data;
  logic [NCLIENT*16-1:0] cl_w_strb;
  logic [NCLIENT-1:0] cl_w_last;
  logic [NCLIENT-1:0] cl_b_valid;
  logic mem_b_err;
  logic vote_err;
  int vote_errs = 0;

  always @(posedge clk) if (vote_err) vote_errs++;

  // AXI side
  logic [3:0] m_axi_awid;
  logic [31:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_arid;
  logic [31:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [3:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic [0:0] m_axi_ruser;
  logic m_axi_rvalid;
  logic m_axi_rready;

  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  int client_mode[NCLIENT];
  bit [NCLIENT-1:0] client_idle;
  int mismatches[NCLIENT];
  int beats_checked[NCLIENT];
  int bursts_read[NCLIENT];
  int bursts_written[NCLIENT];
  int read_errs_seen[NCLIENT];
  int write_errs_seen[NCLIENT];
  longint axi_r_beats = 0;
  longint axi_w_beats = 0;

  // error ranges known to the clients
  typedef struct {
    logic [31:0] lo;
    logic [31:0] hi;
  } span_t;
  span_t read_err_spans[$];
  span_t write_err_spans[$];

  function automatic bit read_error_expected(logic [31:0] addr);
    foreach (read_err_spans[index]) begin
      if (addr <= read_err_spans[index].hi && addr + 15 >= read_err_spans[index].lo) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit write_error_expected(logic [31:0] addr, int len);
    foreach (write_err_spans[index]) begin
      if (addr <= write_err_spans[index].hi && addr + 32'(16 * len + 15) >= write_err_spans[index].lo) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  ij2_mem u_dut (.*);

  bind ij2_mem ij2_mem_chk u_chk (
      .*,
      .ar_request(u_rd.u_req.req_valid),
      .ar_grant  (u_rd.u_req.grant),
      .aw_request(u_wr.u_req.req_valid),
      .aw_grant  (u_wr.u_req.grant)
  );

  ij2_axi_mem u_axi_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (m_axi_awid),
      .s_axi_awaddr (m_axi_awaddr),
      .s_axi_awlen  (m_axi_awlen),
      .s_axi_awsize (m_axi_awsize),
      .s_axi_awburst(m_axi_awburst),
      .s_axi_awvalid(m_axi_awvalid),
      .s_axi_awready(m_axi_awready),
      .s_axi_wdata  (m_axi_wdata),
      .s_axi_wstrb  (m_axi_wstrb),
      .s_axi_wlast  (m_axi_wlast),
      .s_axi_wvalid (m_axi_wvalid),
      .s_axi_wready (m_axi_wready),
      .s_axi_bid    (m_axi_bid),
      .s_axi_bresp  (m_axi_bresp),
      .s_axi_bvalid (m_axi_bvalid),
      .s_axi_bready (m_axi_bready),
      .s_axi_arid   (m_axi_arid),
      .s_axi_araddr (m_axi_araddr),
      .s_axi_arlen  (m_axi_arlen),
      .s_axi_arsize (m_axi_arsize),
      .s_axi_arburst(m_axi_arburst),
      .s_axi_arvalid(m_axi_arvalid),
      .s_axi_arready(m_axi_arready),
      .s_axi_rid    (m_axi_rid),
      .s_axi_rdata  (m_axi_rdata),
      .s_axi_rresp  (m_axi_rresp),
      .s_axi_rlast  (m_axi_rlast),
      .s_axi_ruser  (m_axi_ruser),
      .s_axi_rvalid (m_axi_rvalid),
      .s_axi_rready (m_axi_rready)
  );

  ij2_axi_chk #(
      .NAME("tb_mem AXI")
  ) u_axi_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  // one driver per client port
  for (genvar client = 0; client < NCLIENT; client++) begin : g_client
    tb_mem_client #(
        .INDEX(client)
    ) u_client (
        .clk     (clk),
        .rst_n   (rst_n),
        .ar_valid(cl_ar_valid[client]),
        .ar_ready(cl_ar_ready[client]),
        .ar_addr (cl_ar_addr[32*client+:32]),
        .ar_len  (cl_ar_len[4*client+:4]),
        .r_valid (cl_r_valid[client]),
        .r_data  (mem_r_data),
        .r_last  (mem_r_last),
        .r_err   (mem_r_err),
        .aw_valid(cl_aw_valid[client]),
        .aw_ready(cl_aw_ready[client]),
        .aw_addr (cl_aw_addr[32*client+:32]),
        .aw_len  (cl_aw_len[4*client+:4]),
        .w_valid (cl_w_valid[client]),
        .w_ready (cl_w_ready[client]),
        .w_data  (cl_w_data[128*client+:128]),
        .w_strb  (cl_w_strb[16*client+:16]),
        .w_last  (cl_w_last[client]),
        .b_valid (cl_b_valid[client]),
        .b_err   (mem_b_err)
    );
  end

  always @(posedge clk) begin
    cycle++;
    if (m_axi_rvalid && m_axi_rready) axi_r_beats++;
    if (m_axi_wvalid && m_axi_wready) axi_w_beats++;
  end

  task automatic expect_true(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("tb_mem: FAILED %s", what);
    end
  endtask

  // run for a number of cycles
  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic set_all(int mode);
    foreach (client_mode[index]) client_mode[index] = mode;
  endtask

  // stop new requests and wait for every response
  task automatic drain(string phase);
    longint start = cycle;
    set_all(0);
    do @(posedge clk); while (!(&client_idle) && cycle - start < 20000);
    repeat (4) @(posedge clk);
    expect_true(&client_idle && u_axi_mem.idle(), {phase, ": every request completed"});
  endtask

  task automatic configure_memory(int ready, int gap, int jitter, bit interleave);
    u_axi_mem.ready_pct = ready;
    u_axi_mem.gap_pct = gap;
    u_axi_mem.jitter = jitter;
    u_axi_mem.interleave = interleave;
  endtask

  // Reset with a read and a write waiting. The ports stay closed in the first cycle after reset
  // and take both requests in the second.
  task automatic reset_and_first_access(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    g_client[3].u_client.arm_read(100, 3);
    g_client[4].u_client.arm_write(200, 2);
    @(negedge clk);
    rst_n = 1'b1;
    #0.1;
    expect_true(!cl_ar_ready[3] && !cl_aw_ready[4] && !m_axi_rready && !m_axi_bready,
                "nothing accepted in the first cycle after reset");
    @(negedge clk);
    expect_true(cl_ar_ready[3] && cl_aw_ready[4] && m_axi_rready && m_axi_bready,
                "transfer accepted in the second cycle after reset");
  endtask

  // measured beats per cycle over a window
  task automatic measure(string name, int window, real read_min, real write_min);
    longint r_start;
    longint w_start;
    real read_rate;
    real write_rate;
    run(400);
    r_start = axi_r_beats;
    w_start = axi_w_beats;
    run(window);
    read_rate = real'(axi_r_beats - r_start) / window;
    write_rate = real'(axi_w_beats - w_start) / window;
    $display("tb_mem: throughput %s: %.3f read and %.3f write beats per cycle", name, read_rate,
             write_rate);
    expect_true(read_rate >= read_min && write_rate >= write_min, {"throughput ", name});
  endtask

  function automatic int total(ref int values[NCLIENT]);
    int sum = 0;
    foreach (values[index]) sum += values[index];
    return sum;
  endfunction

  initial begin
    int seen_before;
    set_all(0);
    configure_memory(70, 10, 32, 1'b1);

    // error ranges: reads of client 5 to 7, writes of client 8 and 9
    u_axi_mem.add_read_error(32'h1050_0400, 32'h1050_07FF, u_axi_mem.ERR_SLVERR);
    u_axi_mem.add_read_error(32'h1060_0800, 32'h1060_080F, u_axi_mem.ERR_DECERR);
    u_axi_mem.add_read_error(32'h1060_0000, 32'h1060_01FF, u_axi_mem.ERR_DECERR);
    u_axi_mem.add_read_error(32'h1070_0000, 32'h1070_03FF, u_axi_mem.ERR_POISON);
    u_axi_mem.add_write_error(32'h1080_0200, 32'h1080_05FF, u_axi_mem.ERR_SLVERR);
    u_axi_mem.add_write_error(32'h1090_0000, 32'h1090_01FF, u_axi_mem.ERR_DECERR);
    read_err_spans.push_back('{32'h1050_0400, 32'h1050_07FF});
    read_err_spans.push_back('{32'h1060_0800, 32'h1060_080F});
    read_err_spans.push_back('{32'h1060_0000, 32'h1060_01FF});
    read_err_spans.push_back('{32'h1070_0000, 32'h1070_03FF});
    write_err_spans.push_back('{32'h1080_0200, 32'h1080_05FF});
    write_err_spans.push_back('{32'h1090_0000, 32'h1090_01FF});

    $display("tb_mem: reset and first access");
    reset_and_first_access(3);

    $display("tb_mem: random traffic on all 14 clients with errors and backpressure");
    set_all(1);
    run(30000);
    drain("random traffic");

    $display("tb_mem: reset in mid-traffic");
    set_all(1);
    run(3000);
    reset_and_first_access(2);
    set_all(1);
    run(8000);
    drain("traffic after reset");

    $display("tb_mem: same IDs in order without interleaving");
    configure_memory(50, 30, 64, 1'b0);
    set_all(1);
    run(8000);
    drain("no interleaving");

    $display("tb_mem: upsets in the write order queue, the credit count, the request slices and the routing");
    begin
      int errs_before;
      int entry;
      int route_client;
      set_all(1);
      run(2000);
      errs_before = vote_errs;
      @(negedge clk);
      entry = int'(u_dut.u_wr.order_rd_q);
      u_dut.u_wr.u_ctl.copy_b_q[17 + 8 * entry + 5] = ~u_dut.u_wr.u_ctl.copy_b_q[17 + 8 * entry + 5];
      repeat (7) @(negedge clk);
      u_dut.u_credit.copy_a_q[2] = ~u_dut.u_credit.copy_a_q[2];

      // flip an ID bit of the held AW word and an address bit of the held AR word
      repeat (7) @(negedge clk);
      u_dut.u_wr.u_aw_slice.u_state.copy_c_q[78] = ~u_dut.u_wr.u_aw_slice.u_state.copy_c_q[78];
      repeat (7) @(negedge clk);
      u_dut.u_rd.u_ar_slice.u_state.copy_a_q[45] = ~u_dut.u_rd.u_ar_slice.u_state.copy_a_q[45];

      // flip an address bit of a request held in a client slice, one copy each way
      repeat (7) @(negedge clk);
      while (!u_dut.u_rd.u_req.g_request[2].u_request.main_valid_q) @(negedge clk);
      u_dut.u_rd.u_req.g_request[2].u_request.u_state.copy_b_q[46] =
          ~u_dut.u_rd.u_req.g_request[2].u_request.u_state.copy_b_q[46];
      repeat (7) @(negedge clk);
      while (!u_dut.u_wr.u_req.g_request[9].u_request.main_valid_q) @(negedge clk);
      u_dut.u_wr.u_req.g_request[9].u_request.u_state.copy_c_q[40] =
          ~u_dut.u_wr.u_req.g_request[9].u_request.u_state.copy_c_q[40];

      // clear the routing flag of a read beat and of a write response on their way
      repeat (7) @(negedge clk);
      while (cl_r_valid == '0) @(negedge clk);
      route_client = $clog2(cl_r_valid);
      u_dut.u_rd.u_route.copy_a_q[route_client + 2] = 1'b0;
      repeat (7) @(negedge clk);
      while (cl_b_valid == '0) @(negedge clk);
      route_client = $clog2(cl_b_valid);
      u_dut.u_wr.u_route.copy_b_q[route_client + 1] = 1'b0;
      run(3000);
      drain("order queue, credit, request slice and routing upsets");
      expect_true(vote_errs == errs_before + 8, $sformatf("eight voted copies corrected and reported (%0d)",
                                                      vote_errs - errs_before));
    end

    $display("tb_mem: throughput");
    configure_memory(100, 0, 0, 1'b1);
    client_mode[1] = 2;
    measure("one client reading", 2000, 0.95, 0.0);
    drain("one client reading");
    client_mode[2] = 3;
    measure("one client writing", 2000, 0.0, 0.95);
    drain("one client writing");
    set_all(4);
    measure("all clients both ways", 3000, 0.70, 0.70);
    drain("all clients both ways");

    // errors reached exactly the clients that own the ranges
    foreach (mismatches[index]) begin
      expect_true(mismatches[index] == 0, $sformatf("client %0d data and error routing", index));
    end
    expect_true(read_errs_seen[5] > 0 && read_errs_seen[6] > 0 && read_errs_seen[7] > 0,
                $sformatf("read errors seen by clients 5, 6 and 7 (%0d, %0d, %0d)", read_errs_seen[5],
                          read_errs_seen[6], read_errs_seen[7]));
    expect_true(write_errs_seen[8] > 0 && write_errs_seen[9] > 0, "write errors seen by clients 8 and 9");
    seen_before = total(read_errs_seen) - read_errs_seen[5] - read_errs_seen[6] - read_errs_seen[7];
    expect_true(seen_before == 0, "no read error elsewhere");
    expect_true(total(write_errs_seen) == write_errs_seen[8] + write_errs_seen[9], "no write error elsewhere");
    expect_true(u_dut.u_chk.checker_errors == 0 && u_axi_chk.protocol_errors == 0, "checkers clean");
    expect_true(u_dut.u_chk.max_outstanding_seen == 16, "outstanding limit reached and held");
    $display("tb_mem: %0d beats checked, %0d bursts read, %0d bursts written, most outstanding %0d",
             total(beats_checked), total(bursts_read), total(bursts_written),
             u_dut.u_chk.max_outstanding_seen);
    $display("tb_mem: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_mem failed");
    $finish;
  end

  initial begin
    #400000;
    $fatal(1, "tb_mem: watchdog expired");
  end

endmodule
