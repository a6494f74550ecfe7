// Behavioral memory on the client port

module ij2_client_mem #(
    parameter int READ_LATENCY  = 120,
    parameter int WRITE_LATENCY = 40,
    parameter int MAX_READS     = 16,
    parameter int MAX_WRITES    = 16,
    parameter int READY_PCT     = 80,
    parameter int GAP_PCT       = 10,
    parameter int SEED          = 1
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         mem_ar_valid,
    output logic         mem_ar_ready,
    input  logic [ 31:0] mem_ar_addr,
    input  logic [  3:0] mem_ar_len,
    output logic         mem_r_valid,
    output logic [127:0] mem_r_data,
    output logic         mem_r_last,
    output logic         mem_r_err,
    input  logic         mem_aw_valid,
    output logic         mem_aw_ready,
    input  logic [ 31:0] mem_aw_addr,
    input  logic [  3:0] mem_aw_len,
    input  logic         mem_w_valid,
    output logic         mem_w_ready,
    input  logic [127:0] mem_w_data,
    input  logic [ 15:0] mem_w_strb,
    input  logic         mem_w_last,
    output logic         mem_b_valid,
    output logic         mem_b_err
);

  typedef struct {
    logic [31:0] addr;
    int          len;
    longint      due;
  } burst_t;

  typedef struct {
    logic   err;
    longint due;
  } bresp_t;

  typedef struct {
    logic [31:0] lo;
    logic [31:0] hi;
  } range_t;

  // sparse storage, one entry per 16-byte word
  logic [127:0] store[logic [27:0]];

  // run-time settings
  int read_latency = READ_LATENCY;
  int write_latency = WRITE_LATENCY;
  int ready_pct = READY_PCT;
  int gap_pct = GAP_PCT;
  int read_err_ppm = 0;
  int write_err_ppm = 0;
  int write_hold = 0;
  range_t read_err_ranges[$];
  range_t write_err_ranges[$];

  // statistics for the testbench
  int reads_accepted = 0;
  int read_beats = 0;
  int read_err_beats = 0;
  int writes_accepted = 0;
  int write_beats = 0;
  int write_errs = 0;

  longint cycle = 0;
  burst_t read_q[$];
  burst_t write_q[$];
  bresp_t bresp_q[$];
  int read_beat = 0;
  int write_beat = 0;
  int write_len_cur = -1;
  logic write_burst_err = 1'b0;
  int unsigned rng_state;

  initial begin
    rng_state = SEED;
    void'($value$plusargs("ij2_mem_rerr_ppm=%d", read_err_ppm));
    void'($value$plusargs("ij2_mem_werr_ppm=%d", write_err_ppm));
    void'($value$plusargs("ij2_mem_ready_pct=%d", ready_pct));
    void'($value$plusargs("ij2_mem_gap_pct=%d", gap_pct));
  end

  // private generator, so the model does not disturb the caller's stream
  function automatic int unsigned next_random();
    rng_state = rng_state * 1103515245 + 12345;
    return rng_state >> 8;
  endfunction

  function automatic bit chance_pct(int pct);
    return (next_random() % 100) < pct;
  endfunction

  function automatic bit chance_ppm(int ppm);
    return (next_random() % 1000000) < ppm;
  endfunction

  function automatic bit in_ranges(ref range_t ranges[$], input logic [31:0] lo,
                                   input logic [31:0] hi);
    foreach (ranges[index]) begin
      if (lo <= ranges[index].hi && hi >= ranges[index].lo) return 1'b1;
    end
    return 1'b0;
  endfunction

  // backdoor access
  function automatic logic [127:0] backdoor_read_word(logic [31:0] addr);
    if (store.exists(addr[31:4])) return store[addr[31:4]];
    return '0;
  endfunction

  function automatic void backdoor_write_word(logic [31:0] addr, logic [127:0] data);
    store[addr[31:4]] = data;
  endfunction

  function automatic logic [7:0] backdoor_read_byte(logic [31:0] addr);
    logic [127:0] word = backdoor_read_word(addr);
    return word[8*addr[3:0]+:8];
  endfunction

  function automatic void backdoor_write_byte(logic [31:0] addr, logic [7:0] data);
    logic [127:0] word = backdoor_read_word(addr);
    word[8*addr[3:0]+:8] = data;
    store[addr[31:4]] = word;
  endfunction

  // error injection
  function automatic void add_read_error(logic [31:0] lo, logic [31:0] hi);
    read_err_ranges.push_back('{lo, hi});
  endfunction

  function automatic void add_write_error(logic [31:0] lo, logic [31:0] hi);
    write_err_ranges.push_back('{lo, hi});
  endfunction

  function automatic void clear_errors();
    read_err_ranges.delete();
    write_err_ranges.delete();
    read_err_ppm = 0;
    write_err_ppm = 0;
  endfunction

  function automatic void set_error_rate(int read_ppm, int write_ppm);
    read_err_ppm = read_ppm;
    write_err_ppm = write_ppm;
  endfunction

  // Hold the write address and data channels low for a number of cycles.
  function automatic void hold_writes(int cycles);
    write_hold = cycles;
  endfunction

  function automatic bit idle();
    return read_q.size() == 0 && write_q.size() == 0 && bresp_q.size() == 0;
  endfunction

  // model state, one step per clock
  always @(posedge clk or negedge rst_n) begin
    logic [31:0] beat_addr;
    logic [127:0] word;
    if (!rst_n) begin
      read_q.delete();
      write_q.delete();
      bresp_q.delete();
      read_beat = 0;
      write_beat = 0;
      write_burst_err = 1'b0;
      write_len_cur = -1;
      mem_ar_ready <= 1'b0;
      mem_aw_ready <= 1'b0;
      mem_w_ready <= 1'b0;
      mem_r_valid <= 1'b0;
      mem_r_last <= 1'b0;
      mem_r_err <= 1'b0;
      mem_b_valid <= 1'b0;
      mem_b_err <= 1'b0;
    end else begin
      cycle++;

      // accept read requests
      if (mem_ar_valid && mem_ar_ready) begin
        read_q.push_back('{mem_ar_addr, int'(mem_ar_len), cycle + longint'(read_latency)});
        reads_accepted++;
      end

      // return read beats in order
      mem_r_valid <= 1'b0;
      mem_r_last <= 1'b0;
      mem_r_err <= 1'b0;
      if (read_q.size() > 0 && read_q[0].due <= cycle && !chance_pct(gap_pct)) begin
        beat_addr = read_q[0].addr + 32'(16 * read_beat);
        mem_r_valid <= 1'b1;
        mem_r_last <= (read_beat == read_q[0].len);
        if (in_ranges(read_err_ranges, beat_addr, beat_addr + 15) || chance_ppm(read_err_ppm)) begin
          mem_r_err <= 1'b1;
          mem_r_data <= {next_random(), next_random(), next_random(), next_random()};
          read_err_beats++;
        end else begin
          mem_r_data <= backdoor_read_word(beat_addr);
        end
        read_beats++;
        if (read_beat == read_q[0].len) begin
          void'(read_q.pop_front());
          read_beat = 0;
        end else begin
          read_beat++;
        end
      end

      // accept write requests
      if (mem_aw_valid && mem_aw_ready) begin
        write_q.push_back('{mem_aw_addr, int'(mem_aw_len), 0});
        writes_accepted++;
      end

      // Take write beats of the oldest request. A burst that fails is not
      // written, as a memory that refuses it would leave it out.
      if (mem_w_valid && mem_w_ready) begin
        if (write_beat == 0) begin
          write_burst_err = in_ranges(write_err_ranges, write_q[0].addr,
                                      write_q[0].addr + 32'(16 * write_q[0].len + 15))
              || chance_ppm(write_err_ppm);
        end
        beat_addr = write_q[0].addr + 32'(16 * write_beat);
        word = backdoor_read_word(beat_addr);
        for (int lane = 0; lane < 16; lane++) begin
          if (mem_w_strb[lane]) word[8*lane+:8] = mem_w_data[8*lane+:8];
        end
        if (!write_burst_err) store[beat_addr[31:4]] = word;
        write_beats++;
        if (write_beat == write_q[0].len) begin
          bresp_q.push_back('{write_burst_err, cycle + longint'(write_latency)});
          void'(write_q.pop_front());
          write_beat = 0;
        end else begin
          write_beat++;
        end
      end
      write_len_cur = (write_q.size() > 0) ? write_q[0].len : -1;

      // write responses in order
      mem_b_valid <= 1'b0;
      mem_b_err <= 1'b0;
      if (bresp_q.size() > 0 && bresp_q[0].due <= cycle && !chance_pct(gap_pct)) begin
        mem_b_valid <= 1'b1;
        mem_b_err <= bresp_q[0].err;
        if (bresp_q[0].err) write_errs++;
        void'(bresp_q.pop_front());
      end

      // random readiness within the outstanding limits
      mem_ar_ready <= (read_q.size() < MAX_READS) && chance_pct(ready_pct);
      mem_aw_ready <= (write_q.size() + bresp_q.size() < MAX_WRITES) && chance_pct(ready_pct) &&
          write_hold == 0;
      mem_w_ready <= (write_q.size() > 0) && chance_pct(ready_pct) && write_hold == 0;
      if (write_hold != 0) write_hold--;
    end
  end

  // client rules
  property p_valid_held(logic valid, logic ready);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid;
  endproperty

  property p_stable(logic valid, logic ready, logic [63:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(payload);
  endproperty

  a_ar_held :
  assert property (p_valid_held(mem_ar_valid, mem_ar_ready))
  else $error("ij2_client_mem: mem_ar_valid dropped before mem_ar_ready");
  a_ar_stable :
  assert property (p_stable(mem_ar_valid, mem_ar_ready, {28'd0, mem_ar_len, mem_ar_addr}))
  else $error("ij2_client_mem: AR payload changed while waiting");
  a_aw_held :
  assert property (p_valid_held(mem_aw_valid, mem_aw_ready))
  else $error("ij2_client_mem: mem_aw_valid dropped before mem_aw_ready");
  a_aw_stable :
  assert property (p_stable(mem_aw_valid, mem_aw_ready, {28'd0, mem_aw_len, mem_aw_addr}))
  else $error("ij2_client_mem: AW payload changed while waiting");
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_w_valid && !mem_w_ready |=> $stable({mem_w_data, mem_w_strb, mem_w_last}))
  else $error("ij2_client_mem: W payload changed while waiting");

  a_ar_align :
  assert property (@(posedge clk) disable iff (!rst_n) mem_ar_valid |-> mem_ar_addr[3:0] == 4'd0)
  else $error("ij2_client_mem: read address %h not 16-byte aligned", mem_ar_addr);
  a_aw_align :
  assert property (@(posedge clk) disable iff (!rst_n) mem_aw_valid |-> mem_aw_addr[3:0] == 4'd0)
  else $error("ij2_client_mem: write address %h not 16-byte aligned", mem_aw_addr);
  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_ar_valid |-> {1'b0, mem_ar_addr[11:4]} + {5'd0, mem_ar_len} < 9'd256)
  else $error("ij2_client_mem: read burst at %h len %0d crosses 4 KB", mem_ar_addr, mem_ar_len);
  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_aw_valid |-> {1'b0, mem_aw_addr[11:4]} + {5'd0, mem_aw_len} < 9'd256)
  else $error("ij2_client_mem: write burst at %h len %0d crosses 4 KB", mem_aw_addr, mem_aw_len);

  // W beats in order, held through the burst
  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_w_valid && mem_w_ready |-> mem_w_last == (write_beat == write_len_cur))
  else $error("ij2_client_mem: mem_w_last wrong on beat %0d", write_beat);
  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_w_valid && !(mem_w_ready && mem_w_last) |=> mem_w_valid)
  else $error("ij2_client_mem: mem_w_valid dropped inside a burst");

endmodule
