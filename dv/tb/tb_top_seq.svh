// Test sequence read from a command file

string command_file;
string out_dir;
int unsigned seed = 1;
int line_number = 0;
int upsets_running = 0;

// Run the sensors and the sink from one seed
function void reseed_models(int unsigned value);
  u_sensor0.reseed(value);
  u_sensor1.reseed(value);
  u_sensor2.reseed(value);
  u_sensor3.reseed(value);
  u_sink.reseed(value);
  u_upset.reseed(value);
endfunction

// Wait while answering interrupts
task automatic settle(longint cycles);
  for (longint count = 0; count < cycles; count++) begin
    @(posedge clk);
    if ((count & 63) == 0 && rst_n) u_host.service();
  end
endtask

// Track the memory map for the codeword checker
function void snoop_write(logic [11:0] addr, logic [31:0] data);
  case (addr)
    IJ2_REG_SLOT_BASE: map_slot_base = data & ~32'hF;
    IJ2_REG_SLOT_CFG: begin
      map_slot_count = data[7:0];
      map_slot_log2 = data[12:8];
      map_cw_log2 = data[20:16];
    end
    IJ2_REG_CW_OFF: map_cw_off = data;
    IJ2_REG_STAGE_BASE: map_stage_base = data & ~32'hF;
    IJ2_REG_STAGE_LOG2: map_stage_log2 = data[4:0];
    IJ2_REG_REC_OFF: map_rec_off = data;
    IJ2_REG_HULL_OFF: map_hull_off = data;
    IJ2_REG_TP_OFF: map_tp_off = data;
    IJ2_REG_SPARE_OFF: map_spare_off = data;
    IJ2_REG_ROI_OFF: map_roi_off = data;
    default:
      if (addr >= IJ2_REG_LAYER_RATE0 && addr < IJ2_REG_LAYER_RATE0 + 32)
        map_layer_rate[(addr-IJ2_REG_LAYER_RATE0)/4] = data[15:0];
  endcase
endfunction

function void reset_map();
  map_layer_rate = '{default: 0};
  foreach (frame_rates[band]) frame_rates[band].delete();
  map_slot_base = 0;
  map_slot_log2 = 0;
  map_cw_off = 0;
  map_cw_log2 = 14;
  map_stage_base = 0;
  map_stage_log2 = 0;
  map_slot_count = 4;
  map_rec_off = 0;
  map_hull_off = 0;
  map_tp_off = 0;
  map_spare_off = 0;
  map_roi_off = 0;
endfunction

function sensor_busy();
  return u_sensor0.busy || u_sensor1.busy || u_sensor2.busy || u_sensor3.busy ||
      u_sensor0.frames.size() != 0 || u_sensor1.frames.size() != 0 ||
      u_sensor2.frames.size() != 0 || u_sensor3.frames.size() != 0;
endfunction

// Record the first edge after the release at which the memory readies, a memory request, a write
// beat and an output beat are seen
task automatic watch_release(int limit, output int ready_edge, output int request_edge,
                             output int beat_edge, output int output_edge);
  ready_edge = 0;
  request_edge = 0;
  beat_edge = 0;
  output_edge = 0;
  #0.1;
  for (int edge_count = 1; edge_count <= limit; edge_count++) begin
    if (ready_edge == 0 && m_axi_rready && m_axi_bready) ready_edge = edge_count;
    if (request_edge == 0 && (m_axi_awvalid || m_axi_arvalid)) request_edge = edge_count;
    if (beat_edge == 0 && m_axi_wvalid) beat_edge = edge_count;
    if (output_edge == 0 && m_cs_tvalid) output_edge = edge_count;
    @(posedge clk);
    @(negedge clk);
  end
endtask

// Compare the first edge of a port with the reset table; a port that may move later passes with
// no transfer in the window
function automatic void expect_edge(string port, int seen, int expected, bit exact);
  if (exact ? seen != expected : (seen != 0 && seen < expected))
    fail("reset", $sformatf("%s first moved at edge %0d after reset, the specification gives %s%0d",
                            port, seen, exact ? "" : "no earlier than ", expected));
endfunction

// Pulse reset in the middle of traffic; optionally offer a transfer on every input port from release
task automatic do_reset(int cycles, bit first_cycle);
  @(negedge clk);
  rst_n = 1'b0;
  reset_map();
  note("tb", $sformatf("reset asserted for %0d cycles", cycles));
  repeat (cycles) @(negedge clk);
  if (first_cycle) begin
    localparam logic [31:0] FIRST_WRITE = (32'd1 << IJ2_NIRQ) - 1;
    int pixel_edges[4];
    int aw_edge;
    int w_edge;
    int ar_edge;
    int b_edge;
    int r_edge;
    int ready_edge;
    int request_edge;
    int beat_edge;
    int output_edge;
    rst_n = 1'b1;
    fork
      u_host.offer_first(12, IJ2_REG_IRQ_ENABLE, FIRST_WRITE, aw_edge, w_edge, ar_edge, b_edge, r_edge);
      u_sensor0.offer_stray(12, pixel_edges[0]);
      u_sensor1.offer_stray(12, pixel_edges[1]);
      u_sensor2.offer_stray(12, pixel_edges[2]);
      u_sensor3.offer_stray(12, pixel_edges[3]);
      watch_release(12, ready_edge, request_edge, beat_edge, output_edge);
    join
    note("tb", $sformatf({"first transfers after reset at edges aw %0d w %0d ar %0d b %0d r %0d ",
                          "pix %0d %0d %0d %0d, memory readies %0d, requests %0d, write beats %0d, ",
                          "output %0d"},
                         aw_edge, w_edge, ar_edge, b_edge, r_edge, pixel_edges[0], pixel_edges[1],
                         pixel_edges[2], pixel_edges[3], ready_edge, request_edge, beat_edge,
                         output_edge));

    // compare every port with the reset table
    expect_edge("AXI4-Lite AW", aw_edge, reset_edge("AXIL"), 1);
    expect_edge("AXI4-Lite W", w_edge, reset_edge("AXIL"), 1);
    expect_edge("AXI4-Lite AR", ar_edge, reset_edge("AXIL"), 1);
    expect_edge("AXI4-Lite B", b_edge, reset_edge("AXIL_RESP"), 1);
    expect_edge("AXI4-Lite R", r_edge, reset_edge("AXIL_RESP"), 1);
    foreach (pixel_edges[band])
      expect_edge($sformatf("pixel input %0d", band), pixel_edges[band], reset_edge("PIX"), 1);
    expect_edge("AXI4 master rready and bready", ready_edge, reset_edge("MEM_RESP"), 1);
    expect_edge("AXI4 master request", request_edge, reset_edge("MEM_REQ"), 0);
    expect_edge("AXI4 master write beat", beat_edge, reset_edge("MEM_W"), 0);
    expect_edge("codestream output", output_edge, reset_edge("CS"), 0);

    // read the first write back, then return the register to its reset value
    u_host.expect_reg(IJ2_REG_IRQ_ENABLE, FIRST_WRITE, 32'hFFFF_FFFF);
    u_host.write(IJ2_REG_IRQ_ENABLE, 32'd0);
  end else begin
    rst_n = 1'b1;
  end
endtask

// Inject upsets at seeded times across a window, in the background
task automatic upset_campaign(int count, longint window);
  ij2_tb_rng timing;
  timing = new(seed + 991);
  upsets_running++;
  u_host.vote_unc_logged_ok = 1;
  for (int index = 0; index < count; index++) begin
    bit applied;
    longint gap;
    gap = timing.below(window / (count > 0 ? count : 1)) + 1;
    repeat (gap) @(posedge clk);
    if (rst_n) u_upset.inject_one(applied);
  end
  upsets_running--;
endtask

// Read every correctable-error counter
task automatic read_corrections(output longint ram_total, output longint vote_total);
  logic [31:0] value;
  ram_total = 0;
  vote_total = 0;
  for (int source = 0; source < IJ2_NCOR; source++) begin
    u_host.read(IJ2_REG_COR_COUNT0 + 12'(4 * source), value);
    note("tb", $sformatf("COR_COUNT[%0d] = %0d", source, value));
    if (source == IJ2_COR_VOTE) vote_total += value;
    else ram_total += value;
  end
endtask

// Report the held-off cycles of one input between its first SOF and its last sample
function automatic void report_span(int band, longint stalls, longint first, longint last);
  if (first >= 0 && last >= first)
    note("tb", $sformatf("pixel band %0d held off %0d of %0d cycles", band, stalls, last - first + 1));
endfunction

// End the run with a summary the test script reads
task automatic finish_run();
  u_sink.final_check();
`ifdef IJ2_TB_LOOPBACK
`elsif IJ2_TB_NETLIST
`else
  u_dut.u_disp.u_tb_retire.final_check();
  note("codeword", $sformatf("%0d codewords of %0d bytes checked", u_dut.u_tb_codeword.codewords,
                             u_dut.u_tb_codeword.codeword_bytes));
`endif
  note("budget", $sformatf("%0d tile-parts checked against their last layer's budget", u_sink.budgets_checked));
  note("tb", $sformatf("cycles %0d, codestreams %0d (%0d %0d %0d %0d), partial dropped %0d",
                       cycle, u_sink.streams_total, u_sink.streams_done[0], u_sink.streams_done[1],
                       u_sink.streams_done[2], u_sink.streams_done[3], u_sink.partial_dropped));
  note("tb", $sformatf("pixel stalls %0d %0d %0d %0d of %0d cycles", u_sensor0.stall_cycles,
                       u_sensor1.stall_cycles, u_sensor2.stall_cycles, u_sensor3.stall_cycles, cycle));
  report_span(0, u_sensor0.stall_cycles, u_sensor0.first_sof_cycle, u_sensor0.last_taken_cycle);
  report_span(1, u_sensor1.stall_cycles, u_sensor1.first_sof_cycle, u_sensor1.last_taken_cycle);
  report_span(2, u_sensor2.stall_cycles, u_sensor2.first_sof_cycle, u_sensor2.last_taken_cycle);
  report_span(3, u_sensor3.stall_cycles, u_sensor3.first_sof_cycle, u_sensor3.last_taken_cycle);
`ifndef IJ2_TB_NO_MEM
  u_chk_areas.report();
  if (u_mem.scribble) note("mem", $sformatf("%0d beats of failed writes scribbled", u_mem.scribbled_beats));
  if (u_mem.stale_ranges.size() != 0)
    note("mem", $sformatf("%0d beats of failed writes left stale", u_mem.stale_beats));
`endif
  u_upset.report_landed();
  note("tb", $sformatf("upsets: %0d RAM, %0d voted word, %0d voted bit, %0d skipped",
                       u_upset.injected[UPSET_RAM], u_upset.injected[UPSET_VOTE_WORD],
                       u_upset.injected[UPSET_VOTE_BIT], u_upset.skipped));
  if (errors == 0) $display("TB RESULT: PASS");
  else $display("TB RESULT: FAIL (%0d errors)", errors);
  $finish;
endtask

// Execute one command line
task automatic execute(string line);
  string word;
  string text;
  int count;
  int band;
  int value;
  int width;
  int height;
  int gap;
  logic [31:0] addr;
  logic [31:0] data;
  logic [31:0] mask;
  bit taken;

  if ($sscanf(line, "%s", word) != 1) return;
  if (word.len() == 0 || word[0] == "#") return;
  note("cmd", line);

  case (word)
    "seed": begin
      void'($sscanf(line, "%s %d", word, seed));
      reseed_models(seed);
    end
    "max_cycles": void'($sscanf(line, "%s %d", word, max_cycles));
    "write": begin
      void'($sscanf(line, "%s %h %h", word, addr, data));
      u_host.write(addr[11:0], data);
      snoop_write(addr[11:0], data);
    end
    "write_strb": begin
      logic [1:0] resp;
      void'($sscanf(line, "%s %h %h %h", word, addr, data, mask));
      u_host.write_strb(addr[11:0], data, mask[3:0], resp);
      if (resp != 2'b00) fail("host", $sformatf("partial write to %03x answered %0d", addr[11:0], resp));
    end
    "write_refused": begin
      void'($sscanf(line, "%s %h %h", word, addr, data));
      u_host.write_refused(addr[11:0], data);
    end
    "read": begin
      mask = 32'hFFFF_FFFF;
      count = $sscanf(line, "%s %h %h %h", word, addr, data, mask);
      u_host.expect_reg(addr[11:0], data, mask);
    end
    "write_any": begin
      // write_any A D: register write whose response is printed for the plan to judge
      logic [1:0] resp;
      void'($sscanf(line, "%s %h %h", word, addr, data));
      u_host.write_strb(addr[11:0], data, 4'hF, resp);
      note("host", $sformatf("write %03x = %08x answered %0d", addr[11:0], data, resp));
    end
    "show": begin
      void'($sscanf(line, "%s %h", word, addr));
      u_host.read(addr[11:0], data);
      note("host", $sformatf("register %03x reads %08x", addr[11:0], data));
    end
    "commit": u_host.commit();
    "wait_commit": begin
      int polls;
      polls = 20000;
      count = $sscanf(line, "%s %d", word, polls);
      u_host.wait_commit(polls, taken);
    end
    "frame": begin
      gap = 0;
      count = $sscanf(line, "%s %d %s %d %d %d", word, band, text, width, height, gap);
      case (band)
        0: u_sensor0.add_frame(text, width, height, gap);
        1: u_sensor1.add_frame(text, width, height, gap);
        2: u_sensor2.add_frame(text, width, height, gap);
        3: u_sensor3.add_frame(text, width, height, gap);
        default: fail("cmd", "band out of range");
      endcase
      if (band >= 0 && band < 4) frame_rates[band].push_back('{rate: map_layer_rate});
    end
    "fault": begin
      count = $sscanf(line, "%s %d %s %d %d", word, band, text, width, height);
      case (band)
        0: u_sensor0.add_fault(text, width, height);
        1: u_sensor1.add_fault(text, width, height);
        2: u_sensor2.add_fault(text, width, height);
        3: u_sensor3.add_fault(text, width, height);
        default: fail("cmd", "band out of range");
      endcase
    end
    "rate": begin
      void'($sscanf(line, "%s %d %d", word, band, value));
      case (band)
        0: u_sensor0.rate_pct = value;
        1: u_sensor1.rate_pct = value;
        2: u_sensor2.rate_pct = value;
        3: u_sensor3.rate_pct = value;
        default: fail("cmd", "band out of range");
      endcase
    end
    "line_gap": begin
      void'($sscanf(line, "%s %d %d", word, band, value));
      case (band)
        0: u_sensor0.line_gap = value;
        1: u_sensor1.line_gap = value;
        2: u_sensor2.line_gap = value;
        3: u_sensor3.line_gap = value;
        default: fail("cmd", "band out of range");
      endcase
    end
    "sink": void'($sscanf(line, "%s %d", word, u_sink.busy_pct));
    "wait": begin
      void'($sscanf(line, "%s %d", word, value));
      settle(value);
    end
    "wait_streams": begin
      longint limit;
      longint start;
      void'($sscanf(line, "%s %d %d", word, value, limit));
      start = cycle;
      while (u_sink.streams_total < value && cycle - start < limit) settle(64);
      if (u_sink.streams_total < value)
        fail("tb", $sformatf("%0d of %0d codestreams after %0d cycles", u_sink.streams_total, value, limit));
    end
    "wait_output": begin
      // Wait until some output has left, so a reset lands in mid-traffic
      longint limit;
      longint start;
      void'($sscanf(line, "%s %d %d", word, value, limit));
      start = cycle;
      while (u_sink.beats < value && cycle - start < limit) settle(1);
      if (u_sink.beats < value) fail("tb", $sformatf("only %0d output beats", u_sink.beats));
    end
    "wait_sensors": begin
      longint limit;
      longint start;
      void'($sscanf(line, "%s %d", word, limit));
      start = cycle;
      while (sensor_busy() && cycle - start < limit) settle(64);
      if (sensor_busy()) fail("tb", "sensors still busy");
    end
    "reset": begin
      text = "";
      count = $sscanf(line, "%s %d %s", word, value, text);
      do_reset(value, text == "first");
    end
    "upset": begin
      longint window;
      void'($sscanf(line, "%s %d %d", word, value, window));
      fork
        upset_campaign(value, window);
      join_none
      #0;
    end
    "wait_upsets": while (upsets_running != 0) settle(64);
    "expect_cor": begin
      // A RAM flip read before it was overwritten must be corrected and counted, and so must every
      // flip of a bit-voted copy, because its disagreement is seen at the next edge.
      longint ram_total;
      longint vote_total;
      void'($sscanf(line, "%s %d", word, value));
      read_corrections(ram_total, vote_total);
      note("tb", $sformatf("RAM flips: %0d read back, %0d overwritten; voted flips: %0d bit, %0d word",
                           upset_ram_read, upset_ram_overwritten, u_upset.injected[UPSET_VOTE_BIT],
                           u_upset.injected[UPSET_VOTE_WORD]));
      if (ram_total + vote_total < value)
        fail("tb", $sformatf("%0d corrections counted, at least %0d expected", ram_total + vote_total, value));
      // A FIFO counts the flips of its voted pointers with its words, in its unit's memory source.
      // A voted FIFO counts its corrections there too.
      if (ram_total < upset_ram_read + u_upset.queue_pointer_flips + u_upset.voted_queue_flips)
        fail("tb", $sformatf("%0d RAM corrections counted for %0d flipped words read back and %0d queue pointer flips",
                             ram_total, upset_ram_read, u_upset.queue_pointer_flips));
      // The memory master's W slice counts its corrections with the voted registers
      if (vote_total < u_upset.injected[UPSET_VOTE_BIT] - u_upset.queue_pointer_flips - u_upset.voted_queue_flips -
                       upset_vote_uncounted + upset_vote_slice_read)
        fail("tb", $sformatf("%0d voted corrections counted for %0d bit-voted flips and %0d W slice words read back",
                             vote_total, u_upset.injected[UPSET_VOTE_BIT] - u_upset.queue_pointer_flips -
                             u_upset.voted_queue_flips - upset_vote_uncounted, upset_vote_slice_read));
    end
    "expect_cor_at": begin
      // A RAM flip that was overwritten before any read proves nothing, so it fails here
      logic [31:0] corrections;
      longint ram_total;
      longint vote_total;
      void'($sscanf(line, "%s %d %d", word, band, value));
      read_corrections(ram_total, vote_total);
      u_host.read(IJ2_REG_COR_COUNT0 + 12'(4 * band), corrections);
      note("tb", $sformatf("COR_COUNT[%0d] = %0d; RAM flips: %0d read back, %0d overwritten", band, corrections,
                           upset_ram_read, upset_ram_overwritten));
      if (corrections < value)
        fail("tb", $sformatf("COR_COUNT[%0d] is %0d, at least %0d expected", band, corrections, value));
      if (u_upset.injected[UPSET_RAM] != 0 && upset_ram_read + upset_vote_slice_read == 0)
        fail("tb", "no flipped RAM word was read back");
    end
`ifdef IJ2_TB_NETLIST
    "netlist_flip": begin
      void'($sscanf(line, "%s %d", word, value));
      netlist_flip(value);
    end
`endif
    "drain_log": u_host.drain_log();
    "expect_event": begin
      // expect_event CODE COUNT [BLOCK]: count entries of that code, of that block when given
      int block;
      int seen;
      block = -1;
      count = $sscanf(line, "%s %h %d %d", word, addr, value, block);
      u_host.drain_log();
      seen = 0;
      foreach (u_host.log_entries[i])
        if (u_host.log_entries[i][63:58] == addr[5:0] &&
            (block < 0 || u_host.log_entries[i][38:28] == block))
          seen++;
      if (seen != value) fail("tb", $sformatf("event %02x logged %0d times, expected %0d", addr, seen, value));
    end
    "expect_log": begin
      // expect_log CODE MIN MAX BAND TILE RES SB BLOCK, -1 for a field left open. Every entry of
      // the code must carry the fields, and their number must lie within MIN and MAX.
      int fields[5];
      int low;
      int high;
      int seen;
      void'($sscanf(line, "%s %h %d %d %d %d %d %d %d", word, addr, low, high, fields[0], fields[1], fields[2],
                    fields[3], fields[4]));
      u_host.drain_log();
      seen = 0;
      foreach (u_host.log_entries[i]) begin
        logic [63:0] entry;
        int actual[5];
        bit match;
        entry = u_host.log_entries[i];
        if (entry[63:58] != addr[5:0]) continue;
        actual = '{int'(entry[57:56]), int'(entry[55:44]), int'(entry[43:41]), int'(entry[40:39]),
                   int'(entry[38:28])};
        match = 1;
        foreach (fields[f]) if (fields[f] >= 0 && fields[f] != actual[f]) match = 0;
        if (match) seen++;
        else
          fail("tb", $sformatf(
               "event %02x logged band %0d tile %0d res %0d sb %0d block %0d, expected %0d %0d %0d %0d %0d",
               addr[5:0], actual[0], actual[1], actual[2], actual[3], actual[4], fields[0], fields[1], fields[2],
               fields[3], fields[4]));
      end
      if (seen < low || seen > high)
        fail("tb", $sformatf("event %02x logged %0d times, expected %0d to %0d", addr[5:0], seen, low, high));
    end
    "wait_event": begin
      // wait_event CODE N LIMIT: wait until N entries of that code have been logged
      longint limit;
      longint start;
      void'($sscanf(line, "%s %h %d %d", word, addr, value, limit));
      start = cycle;
      while (u_host.count_events(addr[5:0]) < value && cycle - start < limit) begin
        settle(64);
        u_host.drain_log();
      end
      if (u_host.count_events(addr[5:0]) < value)
        fail("tb", $sformatf("event %02x logged %0d times after %0d cycles, %0d awaited", addr[5:0],
                             u_host.count_events(addr[5:0]), limit, value));
    end
    "expect_codes": begin
      // expect_codes C1 [C2 ... C8]: no log entry with any other code
      int codes[8];
      bit allowed[64];
      foreach (codes[i]) codes[i] = -1;
      count = $sscanf(line, "%s %h %h %h %h %h %h %h %h", word, codes[0], codes[1], codes[2], codes[3], codes[4],
                      codes[5], codes[6], codes[7]);
      foreach (codes[i]) if (codes[i] >= 0) allowed[codes[i][5:0]] = 1;
      u_host.drain_log();
      foreach (u_host.log_entries[i])
        if (!allowed[u_host.log_entries[i][63:58]])
          fail("tb", $sformatf("unexpected event %02x", u_host.log_entries[i][63:58]));
    end
    "expect_stalls": begin
      // expect_stalls BAND MAX: the band's input was held off for at most MAX cycles
      longint stalls;
      void'($sscanf(line, "%s %d %d", word, band, value));
      case (band)
        0: stalls = u_sensor0.stall_cycles;
        1: stalls = u_sensor1.stall_cycles;
        2: stalls = u_sensor2.stall_cycles;
        default: stalls = u_sensor3.stall_cycles;
      endcase
      note("tb", $sformatf("band %0d held off for %0d cycles", band, stalls));
      if (stalls > value)
        fail("tb", $sformatf("band %0d held off for %0d cycles, at most %0d allowed", band, stalls, value));
    end
    "expect_no_irq": begin
      void'($sscanf(line, "%s %d", word, band));
      settle(256);
      if (u_host.irq_seen[band] != 0)
        fail("tb", $sformatf("IRQ_STATUS bit %0d seen %0d times", band, u_host.irq_seen[band]));
    end
    "list_targets": u_upset.list_targets();
    "upset_at": begin
      // upset_at NAME [BITS [WAIT]]: flip BITS bits (2 makes a RAM word uncorrectable) of the first
      // target whose path contains NAME, in a RAM the next word written within WAIT cycles
      bit applied;
      value = 1;
      width = 2000;
      void'($sscanf(line, "%s %s %d %d", word, text, value, width));
      upset_write_wait = width;
      u_upset.inject_at(text, value, applied);
      upset_write_wait = 2000;
      if (!applied) fail("upset", {"no flip landed in ", text});
    end
    "upset_copies": begin
      // upset_copies NAME: flip two copies of the first voted word whose path contains NAME, which
      // leaves it without a majority, so VOTE_UNC is accepted from then on
      bit applied;
      void'($sscanf(line, "%s %s", word, text));
      u_host.vote_unc_logged_ok = 1;
      upset_two_copies = 1;
      u_upset.inject_at(text, 1, applied);
      upset_two_copies = 0;
      if (!applied || upset_target_kind != UPSET_VOTE_WORD) fail("upset", {"no two copies flipped in ", text});
    end
    "upset_port": begin
      // upset_port NAME ready|valid [WAIT]: flip one copy of a port flag of the slice whose path
      // contains NAME, ready while the slice is full with a word waiting, valid while it is empty
      // and the sink is ready, waiting up to WAIT cycles for that state
      string flag;
      width = 400000;
      void'($sscanf(line, "%s %s %s %d", word, text, flag, width));
      aim_slice = text;
      aim_ready = flag == "ready";
      aim_wait = width;
      aim_done = 1;
      aim_applied = 0;
      foreach (port_slice_paths[i]) if (path_contains(port_slice_paths[i], text)) aim_done = 0;
      aim_go = 1;
      wait (aim_done);
      aim_go = 0;
      note("upset", aim_report);
      if (!aim_applied) fail("upset", {"no port flag flipped in ", text});
    end
    "upset_each": begin
      // upset_each ram|vote NAME BITS GAP [WAIT]: flip every target of the kind whose path contains
      // NAME, a RAM target waiting up to WAIT cycles for a write
      string kind;
      width = 2000;
      void'($sscanf(line, "%s %s %s %d %d %d", word, kind, text, value, gap, width));
      upset_write_wait = width;
      u_upset.inject_each(kind, text, value, gap);
      upset_write_wait = 2000;
    end
    "expect_faults": begin
      // expect_faults C1 [C2 ...]: a double-flipped RAM word was read back and an entry of one of
      // the codes was logged. One access can read several flipped words and raise one fault, and
      // a word read and then rewritten raises none, so the counts are not compared.
      int codes[8];
      int seen;
      foreach (codes[i]) codes[i] = -1;
      count = $sscanf(line, "%s %h %h %h %h %h %h %h %h", word, codes[0], codes[1], codes[2], codes[3], codes[4],
                      codes[5], codes[6], codes[7]);
      u_host.drain_log();
      seen = 0;
      foreach (codes[i]) if (codes[i] >= 0) seen += u_host.count_events(codes[i]);
      note("tb", $sformatf("%0d double-flipped words read back, %0d fault entries", upset_double_read, seen));
      if (upset_double_read == 0) fail("tb", "no double-flipped word was read back");
      if (seen == 0) fail("tb", "no fault logged for the double-flipped words read back");
    end
    "expect_no_events": begin
      u_host.drain_log();
      if (u_host.log_entries.size() != 0)
        fail("tb", $sformatf("%0d events logged in a clean run", u_host.log_entries.size()));
    end
    "clear_events": u_host.log_entries.delete();
    "expect_irq": begin
      // expect_irq BIT MIN: the interrupt service saw IRQ_STATUS bit BIT at least MIN times
      void'($sscanf(line, "%s %d %d", word, band, value));
      settle(256);
      if (u_host.irq_seen[band] < value)
        fail("tb", $sformatf("IRQ_STATUS bit %0d seen %0d times, at least %0d expected", band,
                             u_host.irq_seen[band], value));
    end
`ifndef IJ2_TB_NO_MEM
    "mem_latency": begin
      void'($sscanf(line, "%s %d %d", word, width, height));
      u_mem.read_latency = width;
      u_mem.write_latency = height;
    end
    "mem_error": begin
      // mem_error read|write LO HI slverr|decerr|poison [ID [SKIP [COUNT]]], addresses in hexadecimal
      string direction;
      string kind;
      int id;
      int skip;
      int times;
      id = -1;
      skip = 0;
      times = 0;
      void'($sscanf(line, "%s %s %h %h %s %d %d %d", word, direction, addr, data, kind, id, skip, times));
      case ({direction, " ", kind})
        "read slverr": u_mem.add_error(addr, data, u_mem.ERR_SLVERR, 1'b0, id, skip, times);
        "read decerr": u_mem.add_error(addr, data, u_mem.ERR_DECERR, 1'b0, id, skip, times);
        "read poison": u_mem.add_error(addr, data, u_mem.ERR_POISON, 1'b0, id, skip, times);
        "write slverr": u_mem.add_error(addr, data, u_mem.ERR_SLVERR, 1'b1, id, skip, times);
        "write decerr": u_mem.add_error(addr, data, u_mem.ERR_DECERR, 1'b1, id, skip, times);
        default: fail("cmd", {"unknown memory error ", direction, " ", kind});
      endcase
    end
    "expect_mem_errors": begin
      // The error ranges must have hit, or the plan tests nothing
      void'($sscanf(line, "%s %d", word, value));
      note("tb", $sformatf("memory errors returned: %0d read beats, %0d write bursts", u_mem.r_err_beats,
                           u_mem.b_err_count));
      if (u_mem.r_err_beats + u_mem.b_err_count < value)
        fail("tb", $sformatf("%0d memory errors returned, at least %0d expected",
                             u_mem.r_err_beats + u_mem.b_err_count, value));
    end
    "mem_clear": u_mem.clear_errors();
    "mem_scribble": begin
      // mem_scribble SEED: a write answered with an error leaves seeded random bytes in its lanes
      void'($sscanf(line, "%s %d", word, value));
      u_mem.set_scribble(1'b1, value);
    end
    "mem_bound": begin
      // mem_bound [FIRST LAST]: check every burst against the areas, slots FIRST to LAST only
      int first;
      int last;
      first = 0;
      last = 255;
      void'($sscanf(line, "%s %d %d", word, first, last));
      u_chk_areas.enable(first, last);
    end
    "expect_mem": begin
      // expect_mem ADDR DATA [MASK]: the little-endian word the memory holds at ADDR
      logic [31:0] stored;
      mask = 32'hFFFF_FFFF;
      count = $sscanf(line, "%s %h %h %h", word, addr, data, mask);
      for (int index = 0; index < 4; index++) stored[8*index+:8] = u_mem.backdoor_read_byte(addr + 32'(index));
      note("mem", $sformatf("word %08x holds %08x", addr, stored));
      if ((stored & mask) !== (data & mask))
        fail("mem", $sformatf("word %08x holds %08x, expected %08x under mask %08x", addr, stored, data, mask));
    end
    "mem_stale": begin
      // mem_stale LO HI W0 W1 W2 W3: a failed write of a beat in LO to HI leaves the words W0 (lowest)
      // to W3 in its strobed lanes
      logic [31:0] words[4];
      void'($sscanf(line, "%s %h %h %h %h %h %h", word, addr, data, words[0], words[1], words[2], words[3]));
      u_mem.add_stale(addr, data, {words[3], words[2], words[1], words[0]});
    end
    "flip_mem": begin
      // flip_mem ADDR BIT: change one bit of a stored byte, as an upset between write and read would
      logic [7:0] stored;
      void'($sscanf(line, "%s %h %d", word, addr, value));
      stored = u_mem.backdoor_read_byte(addr);
      u_mem.backdoor_write_byte(addr, stored ^ 8'(1 << (value % 8)));
      note("tb", $sformatf("memory byte %08x flipped from %02x to %02x", addr, stored,
                           u_mem.backdoor_read_byte(addr)));
    end
`endif
`ifndef IJ2_TB_LOOPBACK
`ifndef IJ2_TB_NETLIST
    "wait_codewords": begin
      // wait_codewords N LIMIT: wait until the codeword checker has seen N results of DONE
      longint limit;
      longint start;
      void'($sscanf(line, "%s %d %d", word, value, limit));
      start = cycle;
      while (u_dut.u_tb_codeword.codewords < value && cycle - start < limit) settle(1);
      if (u_dut.u_tb_codeword.codewords < value)
        fail("tb", $sformatf("%0d of %0d codewords after %0d cycles", u_dut.u_tb_codeword.codewords, value, limit));
    end
`endif
`endif
    "end": finish_run();
    default: fail("cmd", {"unknown command ", word});
  endcase
endtask

// Read the command file and run it line by line
initial begin
  int fd;
  string line;
  if (!$value$plusargs("COMMANDS=%s", command_file)) command_file = "commands.txt";
  if (!$value$plusargs("OUT=%s", out_dir)) out_dir = ".";
  void'($value$plusargs("SEED=%d", seed));
  u_sink.out_dir = out_dir;
  reseed_models(seed);

  // Give reset a falling edge before the first clock edge
  #0.5 rst_n = 1'b0;
  repeat (10) @(negedge clk);
  rst_n = 1'b1;
  repeat (4) @(posedge clk);
  fd = $fopen(command_file, "r");
  if (fd == 0) begin
    fail("tb", {"cannot open ", command_file});
    finish_run();
  end
  while (!$feof(fd)) begin
    line = "";
    if ($fgets(line, fd) == 0) break;
    line_number++;
    // Compare with the carriage return by value, because "\r" is not an escape that every
    // simulator knows, and one reads it as a plain r and strips a command's trailing letters
    while (line.len() > 0 && (line[line.len()-1] == 8'd10 || line[line.len()-1] == 8'd13))
      line = line.substr(0, line.len() - 2);
    execute(line);
  end
  $fclose(fd);
  finish_run();
end
