// Host model on the register port

module ij2_tb_host (
    input  logic        clk,
    input  logic        rst_n,
    output logic [11:0] awaddr,
    output logic [ 2:0] awprot,
    output logic        awvalid,
    input  logic        awready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    output logic        wvalid,
    input  logic        wready,
    input  logic [ 1:0] bresp,
    input  logic        bvalid,
    output logic        bready,
    output logic [11:0] araddr,
    output logic [ 2:0] arprot,
    output logic        arvalid,
    input  logic        arready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp,
    input  logic        rvalid,
    output logic        rready,
    input  logic        irq
);
  import ij2_tb_pkg::*;

  localparam int TIMEOUT = 10000;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // last value written per offset, read by the checkers
  logic [31:0] written[logic [11:0]];

  // event log entries read so far
  logic [63:0] log_entries[$];
  int log_lost = 0;
  int accesses = 0;
  int irq_seen[IJ2_NIRQ];

  // Random upsets can put two flips into one voted word within a scrub round, which the design
  // logs as VOTE_UNC; a campaign accepts that, other runs do not.
  bit vote_unc_logged_ok = 0;

  // Take every response at once, as the register port allows
  assign bready = rst_n;
  assign rready = rst_n;

  initial begin
    awaddr  = '0;
    awprot  = '0;
    awvalid = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    wvalid  = 1'b0;
    araddr  = '0;
    arprot  = '0;
    arvalid = 1'b0;
  end

  // Write one register; address and data go out together
  task automatic write_strb(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                            output logic [1:0] resp);
    int wait_cycles;
    bit aw_done;
    bit w_done;
    awaddr  <= addr;
    awvalid <= 1'b1;
    wdata   <= data;
    wstrb   <= strb;
    wvalid  <= 1'b1;
    aw_done = 0;
    w_done = 0;
    wait_cycles = 0;
    while (!(aw_done && w_done)) begin
      bit aw_now;
      bit w_now;
      @(negedge clk);
      aw_now = awvalid && awready;
      w_now  = wvalid && wready;
      @(posedge clk);
      if (aw_now) begin
        aw_done = 1;
        awvalid <= 1'b0;
      end
      if (w_now) begin
        w_done = 1;
        wvalid <= 1'b0;
      end
      if (++wait_cycles > TIMEOUT) begin
        fail("host", $sformatf("write to %03x not accepted", addr));
        resp = 2'b11;
        return;
      end
    end
    forever begin
      @(negedge clk);
      if (bvalid) break;
      @(posedge clk);
      if (++wait_cycles > TIMEOUT) begin
        fail("host", $sformatf("no response to the write of %03x", addr));
        resp = 2'b11;
        return;
      end
    end
    resp = bresp;
    @(posedge clk);
    if (resp == RESP_OKAY) begin
      logic [31:0] merged;
      merged = written.exists(addr) ? written[addr] : 32'd0;
      for (int lane = 0; lane < 4; lane++) if (strb[lane]) merged[8*lane+:8] = data[8*lane+:8];
      written[addr] = merged;
    end
    accesses++;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    write_strb(addr, data, 4'hF, resp);
    if (resp != RESP_OKAY) fail("host", $sformatf("write %03x = %08x answered %0d", addr, data, resp));
  endtask

  // Write that the specification refuses with SLVERR
  task automatic write_refused(input logic [11:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    write_strb(addr, data, 4'hF, resp);
    if (resp != RESP_SLVERR) fail("host", $sformatf("write %03x = %08x answered %0d, not SLVERR", addr, data, resp));
  endtask

  task automatic read_resp(input logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
    int wait_cycles;
    araddr  <= addr;
    arvalid <= 1'b1;
    wait_cycles = 0;
    forever begin
      @(negedge clk);
      if (arready) break;
      @(posedge clk);
      if (++wait_cycles > TIMEOUT) begin
        fail("host", $sformatf("read of %03x not accepted", addr));
        data = 'x;
        resp = 2'b11;
        return;
      end
    end
    @(posedge clk);
    arvalid <= 1'b0;
    forever begin
      @(negedge clk);
      if (rvalid) break;
      @(posedge clk);
      if (++wait_cycles > TIMEOUT) begin
        fail("host", $sformatf("no data for the read of %03x", addr));
        data = 'x;
        resp = 2'b11;
        return;
      end
    end
    data = rdata;
    resp = rresp;
    @(posedge clk);
    accesses++;
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    read_resp(addr, data, resp);
    if (resp != RESP_OKAY) fail("host", $sformatf("read %03x answered %0d", addr, resp));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value, input logic [31:0] mask);
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== (value & mask))
      fail("host", $sformatf("register %03x reads %08x, expected %08x under mask %08x", addr, data, value,
                             mask));
  endtask

  // Request a commit of the shadow set and keep the block enabled
  task automatic commit();
    write(IJ2_REG_CTRL, (32'd1 << IJ2_CTRL_ENABLE) | (32'd1 << IJ2_CTRL_COMMIT));
  endtask

  // Wait until a SOF has taken the pending commit
  task automatic wait_commit(input int limit, output bit taken);
    logic [31:0] status;
    taken = 0;
    for (int poll = 0; poll < limit; poll++) begin
      read(IJ2_REG_STATUS, status);
      if (!status[2]) begin
        taken = 1;
        return;
      end
      service();
      repeat (50) @(posedge clk);
    end
    fail("host", "commit request still pending");
  endtask

  // Tell the codes that a job on a tier-1 engine raises, whose engine field names that engine
  function automatic bit raised_on_engine(logic [5:0] code);
    case (code)
      IJ2_EVC_BLKMEM_UNC, IJ2_EVC_STATE_UNC, IJ2_EVC_WATCHDOG, IJ2_EVC_COEF_RERR, IJ2_EVC_CW_WERR,
      IJ2_EVC_MQ_CTX, IJ2_EVC_RETRY_LIMIT, IJ2_EVC_FENCE, IJ2_EVC_REC_UNC, IJ2_EVC_QUEUE_UNC:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Check an entry's engine field, which is 0xF for a code that no engine raises
  task automatic check_engine_field(input logic [63:0] entry);
    logic [5:0] code;
    logic [3:0] engine;
    code   = entry[63:58];
    engine = entry[27:24];
    if (raised_on_engine(code)) begin
      if (engine >= IJ2_NENG)
        fail("host", $sformatf("event %02x carries engine %0d, an engine number expected", code, engine));
    end else if (engine != 4'hF) begin
      fail("host", $sformatf("event %02x carries engine %0d, 15 expected for an event from no engine", code,
                             engine));
    end
  endtask

  // Read the event log until it is empty
  task automatic drain_log();
    logic [31:0] status;
    logic [31:0] low;
    logic [31:0] high;
    read(IJ2_REG_LOG_STATUS, status);
    if (status[31:16] != 0 && status[31:16] != log_lost) begin
      log_lost = status[31:16];
      note("host", $sformatf("%0d log entries lost to overflow", log_lost));
    end
    for (int entry = 0; entry < status[5:0]; entry++) begin
      read(IJ2_REG_LOG_DATA_LO, low);
      read(IJ2_REG_LOG_DATA_HI, high);
      write(IJ2_REG_LOG_POP, 32'd1);
      log_entries.push_back({high, low});
      check_engine_field({high, low});
      note("host", $sformatf(
           "event %02x band %0d tile %0d res %0d sb %0d block %0d engine %0d bank %0d detail %0d",
           high[31:26], high[25:24], high[23:12], high[11:9], high[8:7], {high[6:0], low[31:28]},
           low[27:24], low[23], low[22:0]));
    end
  endtask

  // Answer the interrupt: drain the log, then clear the bits seen
  task automatic service();
    logic [31:0] pending;
    if (irq !== 1'b1) return;
    read(IJ2_REG_IRQ_STATUS, pending);
    for (int bit_index = 0; bit_index < IJ2_NIRQ; bit_index++) if (pending[bit_index]) irq_seen[bit_index]++;
    if (pending[IJ2_IRQ_EVENT] || pending[IJ2_IRQ_LOG_OVF]) drain_log();
    if (pending[IJ2_IRQ_VOTE_UNC]) begin
      if (!vote_unc_logged_ok) fail("host", "voted register without majority");
      else if (count_events(IJ2_EVC_VOTE_UNC) == 0 && !pending[IJ2_IRQ_LOG_OVF])
        fail("host", "VOTE_UNC raised without a logged VOTE_UNC event");
      else note("host", "voted register without majority, logged");
    end
    write(IJ2_REG_IRQ_STATUS, pending);
  endtask

  function int count_events(int code);
    int count;
    count = 0;
    foreach (log_entries[i]) if (log_entries[i][63:58] == code) count++;
    return count;
  endfunction

  // Drop everything a reset clears
  always @(negedge rst_n) begin
    written.delete();
    foreach (irq_seen[i]) irq_seen[i] = 0;
  end

  // Present a write and a read from the release of reset, counting edges to each handshake
  // Offer a write and a read of ID from the release of reset, and give the edge at which each
  // channel moved first (0 if it did not within the limit) with the response of each
  task automatic offer_first(input int limit, input logic [11:0] addr, input logic [31:0] data,
                             output int aw_edge, output int w_edge, output int ar_edge,
                             output int b_edge, output int r_edge);
    awaddr  <= addr;
    awvalid <= 1'b1;
    wdata   <= data;
    wstrb   <= 4'hF;
    wvalid  <= 1'b1;
    araddr  <= IJ2_REG_ID;
    arvalid <= 1'b1;
    aw_edge = 0;
    w_edge  = 0;
    ar_edge = 0;
    b_edge  = 0;
    r_edge  = 0;
    #0.1;
    for (int edge_count = 1; edge_count <= limit; edge_count++) begin
      bit aw_now;
      bit w_now;
      bit ar_now;
      bit b_now;
      bit r_now;
      aw_now = awvalid && awready;
      w_now  = wvalid && wready;
      ar_now = arvalid && arready;
      b_now  = bvalid && bready;
      r_now  = rvalid && rready;

      // check the responses as they are taken
      if (b_now && b_edge == 0 && bresp != RESP_OKAY)
        fail("host", $sformatf("first write after reset answered %0d", bresp));
      if (r_now && r_edge == 0 && (rdata !== IJ2_ID_VALUE || rresp != RESP_OKAY))
        fail("host", $sformatf("first read after reset gave ID %08x, response %0d", rdata, rresp));
      @(posedge clk);

      // drop each request once it is taken
      if (aw_now && aw_edge == 0) begin
        aw_edge = edge_count;
        awvalid <= 1'b0;
      end
      if (w_now && w_edge == 0) begin
        w_edge = edge_count;
        wvalid <= 1'b0;
      end
      if (ar_now && ar_edge == 0) begin
        ar_edge = edge_count;
        arvalid <= 1'b0;
      end
      if (b_now && b_edge == 0) b_edge = edge_count;
      if (r_now && r_edge == 0) r_edge = edge_count;
      if (b_edge != 0 && r_edge != 0) break;
      @(negedge clk);
    end
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    if (b_edge != 0) begin
      written[addr] = data;
      accesses++;
    end
    repeat (20) @(posedge clk);
  endtask
endmodule
