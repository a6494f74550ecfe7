// Behavioral AXI4 slave memory

module ij2_axi_mem #(
    parameter int READ_LATENCY  = 120,
    parameter int WRITE_LATENCY = 40,
    parameter int JITTER        = 32,
    parameter int READY_PCT     = 80,
    parameter int GAP_PCT       = 10,
    parameter bit INTERLEAVE    = 1'b1,
    parameter int SEED          = 1
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  3:0] s_axi_awid,
    input  logic [ 31:0] s_axi_awaddr,
    input  logic [  7:0] s_axi_awlen,
    input  logic [  2:0] s_axi_awsize,
    input  logic [  1:0] s_axi_awburst,
    input  logic         s_axi_awvalid,
    output logic         s_axi_awready,
    input  logic [127:0] s_axi_wdata,
    input  logic [ 15:0] s_axi_wstrb,
    input  logic         s_axi_wlast,
    input  logic         s_axi_wvalid,
    output logic         s_axi_wready,
    output logic [  3:0] s_axi_bid,
    output logic [  1:0] s_axi_bresp,
    output logic         s_axi_bvalid,
    input  logic         s_axi_bready,
    input  logic [  3:0] s_axi_arid,
    input  logic [ 31:0] s_axi_araddr,
    input  logic [  7:0] s_axi_arlen,
    input  logic [  2:0] s_axi_arsize,
    input  logic [  1:0] s_axi_arburst,
    input  logic         s_axi_arvalid,
    output logic         s_axi_arready,
    output logic [  3:0] s_axi_rid,
    output logic [127:0] s_axi_rdata,
    output logic [  1:0] s_axi_rresp,
    output logic         s_axi_rlast,
    output logic [  0:0] s_axi_ruser,
    output logic         s_axi_rvalid,
    input  logic         s_axi_rready
);

  localparam int NID = 16;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // error kinds of a range
  typedef enum int {
    ERR_SLVERR,
    ERR_DECERR,
    ERR_POISON
  } err_kind_t;

  typedef struct {
    logic [31:0] addr;
    int          len;
    int          id;
    longint      due;
  } burst_t;

  typedef struct {
    logic [1:0] resp;
    longint     due;
  } bresp_t;

  typedef struct {
    logic [31:0] lo;
    logic [31:0] hi;
    err_kind_t   kind;
    bit          on_write;
    int          id;
    int          skip;
    int          count;
  } range_t;

  typedef struct {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } wbeat_t;

  typedef struct {
    logic [31:0]  lo;
    logic [31:0]  hi;
    logic [127:0] data;
  } stale_t;

  logic [127:0] store[logic [27:0]];

  // run-time settings
  int read_latency = READ_LATENCY;
  int write_latency = WRITE_LATENCY;
  int jitter = JITTER;
  int ready_pct = READY_PCT;
  int gap_pct = GAP_PCT;
  bit interleave = INTERLEAVE;
  int read_err_ppm = 0;
  int write_err_ppm = 0;
  range_t err_ranges[$];
  bit scribble = 1'b0;
  int unsigned scribble_state = 1;
  stale_t stale_ranges[$];

  // statistics
  int ar_count = 0;
  int aw_count = 0;
  int r_beats = 0;
  int w_beats = 0;
  int r_err_beats = 0;
  int b_err_count = 0;
  int reorders = 0;
  int scribbled_beats = 0;
  int stale_beats = 0;

  longint cycle = 0;
  burst_t read_q[NID][$];
  longint read_last_due[NID];
  int read_beat[NID];
  burst_t write_q[$];
  wbeat_t wbeat_q[$];
  int write_beat = 0;
  logic [1:0] write_resp = RESP_OKAY;
  bresp_t bresp_q[NID][$];
  longint bresp_last_due[NID];
  int last_rid = -1;
  int last_bid = -1;
  int r_current = -1;
  int unsigned rng_state;

  initial begin
    rng_state = SEED;
    void'($value$plusargs("ij2_axi_rerr_ppm=%d", read_err_ppm));
    void'($value$plusargs("ij2_axi_werr_ppm=%d", write_err_ppm));
  end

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
  function automatic void add_read_error(logic [31:0] lo, logic [31:0] hi, err_kind_t kind);
    err_ranges.push_back('{lo, hi, kind, 1'b0, -1, 0, -1});
  endfunction

  function automatic void add_write_error(logic [31:0] lo, logic [31:0] hi, err_kind_t kind);
    err_ranges.push_back('{lo, hi, kind, 1'b1, -1, 0, -1});
  endfunction

  // Fail only accesses of one ID (-1 for any), after passing the first SKIP matches, and COUNT
  // times (0 for no limit). Reads match per beat and writes per burst.
  function automatic void add_error(logic [31:0] lo, logic [31:0] hi, err_kind_t kind, bit on_write, int id,
                                    int skip, int count);
    err_ranges.push_back('{lo, hi, kind, on_write, id, skip, count > 0 ? count : -1});
  endfunction

  // A failed write leaves the strobed bytes of its beats undefined, as AXI allows. Draw them from a
  // generator of their own, so the timing of the other responses does not change.
  function automatic void set_scribble(bit enable, int unsigned seed);
    scribble = enable;
    scribble_state = seed | 1;
  endfunction

  function automatic logic [7:0] scribble_byte();
    scribble_state ^= scribble_state << 13;
    scribble_state ^= scribble_state >> 17;
    scribble_state ^= scribble_state << 5;
    return scribble_state[7:0];
  endfunction

  // A failed write leaves the given beat in a range instead, so a test can choose the undefined
  // bytes that do the most harm
  function automatic void add_stale(logic [31:0] lo, logic [31:0] hi, logic [127:0] data);
    stale_ranges.push_back('{lo, hi, data});
  endfunction

  function automatic int stale_range(logic [31:0] addr);
    foreach (stale_ranges[index]) begin
      if (addr >= stale_ranges[index].lo && addr <= stale_ranges[index].hi) return index;
    end
    return -1;
  endfunction

  function automatic void clear_errors();
    err_ranges.delete();
    stale_ranges.delete();
    read_err_ppm = 0;
    write_err_ppm = 0;
  endfunction

  function automatic void set_error_rate(int read_ppm, int write_ppm, int unsigned seed);
    read_err_ppm = read_ppm;
    write_err_ppm = write_ppm;
    rng_state = seed;
  endfunction

  // error of a beat or burst from the ranges, -1 for none
  function automatic int range_error(logic [31:0] lo, logic [31:0] hi, bit on_write, int id = -1);
    foreach (err_ranges[index]) begin
      if (err_ranges[index].on_write == on_write && lo <= err_ranges[index].hi &&
          hi >= err_ranges[index].lo && (err_ranges[index].id < 0 || err_ranges[index].id == id) &&
          err_ranges[index].count != 0) begin
        if (err_ranges[index].skip > 0) begin
          err_ranges[index].skip--;
        end else begin
          if (err_ranges[index].count > 0) err_ranges[index].count--;
          return int'(err_ranges[index].kind);
        end
      end
    end
    return -1;
  endfunction

  function automatic int outstanding();
    int total = write_q.size();
    for (int id = 0; id < NID; id++) total += read_q[id].size() + bresp_q[id].size();
    return total;
  endfunction

  function automatic bit idle();
    return outstanding() == 0 && wbeat_q.size() == 0;
  endfunction

  // later of the due time and the previous burst of the same ID
  function automatic longint due_after(longint base, longint last_due);
    longint due = base + longint'(next_random() % (jitter + 1));
    return (due < last_due) ? last_due : due;
  endfunction

  // pick an ID whose head is due, starting from a random one
  function automatic int pick_read();
    int start = int'(next_random() % NID);
    int id;
    if (!interleave && r_current >= 0) return r_current;
    for (int step = 0; step < NID; step++) begin
      id = (start + step) % NID;
      if (read_q[id].size() > 0 && read_q[id][0].due <= cycle) return id;
    end
    return -1;
  endfunction

  function automatic int pick_bresp();
    int start = int'(next_random() % NID);
    int id;
    for (int step = 0; step < NID; step++) begin
      id = (start + step) % NID;
      if (bresp_q[id].size() > 0 && bresp_q[id][0].due <= cycle) return id;
    end
    return -1;
  endfunction

  // apply buffered W beats to their bursts in AW order
  function automatic void drain_writes();
    logic [31:0] beat_addr;
    logic [127:0] word;
    int kind;
    int stale;
    while (write_q.size() > 0 && wbeat_q.size() > 0) begin
      if (write_beat == 0) begin
        kind = range_error(write_q[0].addr, write_q[0].addr + 32'(16 * write_q[0].len + 15), 1'b1,
                           write_q[0].id);
        if (kind < 0 && chance_ppm(write_err_ppm)) kind = int'(next_random() % 2);
        write_resp = (kind < 0) ? RESP_OKAY : (kind == ERR_DECERR) ? RESP_DECERR : RESP_SLVERR;
      end
      beat_addr = write_q[0].addr + 32'(16 * write_beat);
      word = backdoor_read_word(beat_addr);
      for (int lane = 0; lane < 16; lane++) begin
        if (wbeat_q[0].strb[lane]) word[8*lane+:8] = wbeat_q[0].data[8*lane+:8];
      end
      stale = stale_range(beat_addr);
      if (write_resp == RESP_OKAY) begin
        store[beat_addr[31:4]] = word;
      end else if (stale >= 0) begin
        word = backdoor_read_word(beat_addr);
        for (int lane = 0; lane < 16; lane++) begin
          if (wbeat_q[0].strb[lane]) word[8*lane+:8] = stale_ranges[stale].data[8*lane+:8];
        end
        store[beat_addr[31:4]] = word;
        stale_beats++;
      end else if (scribble) begin
        word = backdoor_read_word(beat_addr);
        for (int lane = 0; lane < 16; lane++) begin
          if (wbeat_q[0].strb[lane]) word[8*lane+:8] = scribble_byte();
        end
        store[beat_addr[31:4]] = word;
        scribbled_beats++;
      end
      if (wbeat_q[0].last != (write_beat == write_q[0].len)) begin
        $error("ij2_axi_mem: wlast on beat %0d of a %0d-beat burst", write_beat, write_q[0].len + 1);
      end
      void'(wbeat_q.pop_front());
      if (write_beat == write_q[0].len) begin
        bresp_last_due[write_q[0].id] = due_after(cycle + longint'(write_latency),
                                                  bresp_last_due[write_q[0].id]);
        bresp_q[write_q[0].id].push_back('{write_resp, bresp_last_due[write_q[0].id]});
        void'(write_q.pop_front());
        write_beat = 0;
      end else begin
        write_beat++;
      end
    end
  endfunction

  // one model step per clock
  always @(posedge clk or negedge rst_n) begin
    int id;
    int kind;
    logic [31:0] beat_addr;
    if (!rst_n) begin
      for (int index = 0; index < NID; index++) begin
        read_q[index].delete();
        bresp_q[index].delete();
        read_last_due[index] = 0;
        bresp_last_due[index] = 0;
        read_beat[index] = 0;
      end
      write_q.delete();
      wbeat_q.delete();
      write_beat = 0;
      r_current = -1;
      s_axi_awready <= 1'b0;
      s_axi_wready <= 1'b0;
      s_axi_arready <= 1'b0;
      s_axi_rvalid <= 1'b0;
      s_axi_bvalid <= 1'b0;
    end else begin
      cycle++;

      // requests
      if (s_axi_arvalid && s_axi_arready) begin
        read_last_due[s_axi_arid] = due_after(cycle + longint'(read_latency),
                                              read_last_due[s_axi_arid]);
        read_q[s_axi_arid].push_back('{s_axi_araddr, int'(s_axi_arlen), int'(s_axi_arid),
                                       read_last_due[s_axi_arid]});
        ar_count++;
      end
      if (s_axi_awvalid && s_axi_awready) begin
        write_q.push_back('{s_axi_awaddr, int'(s_axi_awlen), int'(s_axi_awid), 0});
        aw_count++;
      end
      if (s_axi_wvalid && s_axi_wready) begin
        wbeat_q.push_back('{s_axi_wdata, s_axi_wstrb, s_axi_wlast});
        w_beats++;
      end
      drain_writes();

      // read data, held until taken
      if (!s_axi_rvalid || s_axi_rready) begin
        s_axi_rvalid <= 1'b0;
        id = chance_pct(gap_pct) ? -1 : pick_read();
        if (id >= 0 && read_q[id].size() > 0 && read_q[id][0].due <= cycle) begin
          beat_addr = read_q[id][0].addr + 32'(16 * read_beat[id]);
          kind = range_error(beat_addr, beat_addr + 15, 1'b0, id);
          if (kind < 0 && chance_ppm(read_err_ppm)) kind = int'(next_random() % 3);
          s_axi_rvalid <= 1'b1;
          s_axi_rid <= 4'(id);
          s_axi_rlast <= (read_beat[id] == read_q[id][0].len);
          s_axi_rresp <= (kind == ERR_SLVERR) ? RESP_SLVERR :
              (kind == ERR_DECERR) ? RESP_DECERR : RESP_OKAY;
          s_axi_ruser <= (kind == ERR_POISON);
          if (kind >= 0) begin
            s_axi_rdata <= {next_random(), next_random(), next_random(), next_random()};
            r_err_beats++;
          end else begin
            s_axi_rdata <= backdoor_read_word(beat_addr);
          end
          if (last_rid >= 0 && last_rid != id) reorders++;
          last_rid = id;
          r_beats++;
          if (read_beat[id] == read_q[id][0].len) begin
            void'(read_q[id].pop_front());
            read_beat[id] = 0;
            r_current = -1;
          end else begin
            read_beat[id]++;
            r_current = id;
          end
        end
      end

      // write responses, held until taken
      if (!s_axi_bvalid || s_axi_bready) begin
        s_axi_bvalid <= 1'b0;
        id = chance_pct(gap_pct) ? -1 : pick_bresp();
        if (id >= 0) begin
          s_axi_bvalid <= 1'b1;
          s_axi_bid <= 4'(id);
          s_axi_bresp <= bresp_q[id][0].resp;
          if (bresp_q[id][0].resp != RESP_OKAY) b_err_count++;
          last_bid = id;
          void'(bresp_q[id].pop_front());
        end
      end

      // random readiness
      s_axi_arready <= chance_pct(ready_pct);
      s_axi_awready <= chance_pct(ready_pct);
      s_axi_wready <= chance_pct(ready_pct);
    end
  end

  // only what the model supports
  a_burst_incr :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axi_arvalid |-> s_axi_arburst == 2'b01 && s_axi_arsize == 3'd4) and
      (s_axi_awvalid |-> s_axi_awburst == 2'b01 && s_axi_awsize == 3'd4))
  else $error("ij2_axi_mem: only INCR bursts of 16-byte beats are modelled");

endmodule
