// Codestream unit testbench

module tb_cs;

  `include "ij2_defs.vh"

  localparam int CLK_HALF = 1;
  localparam longint WATCHDOG_CYCLES = 2000000;
  localparam logic [31:0] SLOT_BASE = 32'h4000_0000;
  localparam int SLOT_LOG2 = 24;
  localparam int CW_LOG2 = 14;
  localparam logic [31:0] CW_OFF = 32'h0010_0000;
  localparam logic [31:0] TP_OFF = 32'h0080_0FE0;
  localparam logic [31:0] REC_OFF = 32'h0040_0000;
  localparam logic [31:0] SPARE_OFF = 32'h00C0_0000;
  localparam logic [31:0] HULL_OFF = 32'h0000_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Assert the reset with an edge before the first clock edge, as the top level does, so that
  // every flop with an asynchronous clear takes it at once.
  initial #(CLK_HALF / 4.0) rst_n = 1'b0;
  logic [IJ2_NBANK*IJ2_CFG_W-1:0] cfg_frame = '0;
  logic [IJ2_GLB_W-1:0] cfg_glb = '0;
  logic t2_tk_valid = 1'b0;
  logic t2_tk_ready;
  logic [IJ2_TK_W-1:0] t2_tk_data = '0;
  logic pcrd_tile_valid = 1'b0;
  logic pcrd_tile_ready;
  logic [IJ2_TMSG_W-1:0] pcrd_tile_data = '0;
  logic t2_tile_valid;
  logic t2_tile_ready = 1'b0;
  logic [IJ2_TMSG_W-1:0] t2_tile_data;
  logic [63:0] m_cs_tdata;
  logic [7:0] m_cs_tkeep;
  logic m_cs_tlast;
  logic [1:0] m_cs_tdest;
  logic m_cs_tvalid;
  logic m_cs_tready = 1'b0;
  logic cs_slot_free;
  logic [7:0] cs_free_slot;
  logic cs_eoc_valid;
  logic [1:0] cs_eoc_band;
  logic cs_eoc_bank;
  logic cs_reenc_valid;
  logic cs_reenc_ready = 1'b0;
  logic [IJ2_DESC_W-1:0] cs_reenc_data;
  logic disp_reenc_done = 1'b0;
  logic cs_zero_valid;
  logic cs_zero_ready = 1'b0;
  logic [IJ2_DESC_W-1:0] cs_zero_data;
  logic pcrd_zero_done = 1'b0;
  logic cs_realloc_valid;
  logic cs_realloc_ready = 1'b0;
  logic [IJ2_DESC_W-1:0] cs_realloc_data;
  logic t2_replay_valid;
  logic [7:0] t2_replay_slot;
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
  logic ev_ready = 1'b1;
  logic [IJ2_EV_W-1:0] ev_data;
  logic [IJ2_NCOR-1:0] cor;

  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  byte received[$];
  int transfers = 0;
  int slots_freed = 0;
  int eocs = 0;
  int events = 0;
  int events_expected = 0;
  typedef struct {
    int band;
    int tile;
    int k;
    int offset;
  } crc_unc_t;
  crc_unc_t crc_unc_reads[$];
  int crc_unc_done = 0;
  int crc_unc_events = 0;
  bit psot_fault = 1'b0;
  bit readback_fault = 1'b0;
  int data_failures = 0;
  bit data_armed = 1'b0;
  bit rebuild_expected = 1'b0;
  logic [IJ2_EV_W-1:0] tile_events[$];
  logic [IJ2_EV_W-1:0] tile_events_expected[$];
  bit readback_armed = 1'b0;
  bit reset_done = 1'b0;
  int line_pos = 0;
  int tile_pos = 0;
  bit psot_armed = 1'b0;
  bit transfer_done = 1'b0;
  bit staged_check = 1'b0;

  // ROI area offset, moved just above TP_OFF to end the tile-part area early
  logic [31:0] roi_off = '0;
  int area_accesses = 0;

  // re-encode model: the flipped byte, its original value and whether it sticks
  logic [31:0] fix_addr;
  byte fix_value;
  bit fix_stuck = 1'b0;
  bit fix_pending = 1'b0;
  bit read_fault = 1'b0;
  int reencodes = 0;
  int transfer_band = -1;
  int packet_res = 0;
  int failed_block = -1;
  int zero_requests = 0;
  int tile_zero_blocks[$];
  bit replay_allowed = 1'b0;
  logic [IJ2_TMSG_W-1:0] tile_message;
  int body_res[int];
  bit desc_lost[int];

  // parked messages: damage per message (bit 0 copy 0, bit 1 copy 1), releases and events expected
  int park_plan[$];
  logic [IJ2_TMSG_W-1:0] park_released[$];
  logic [IJ2_TMSG_W-1:0] park_events[$];
  logic [3:0] park_event_details[$];
  int parked_total = 0;
  bit skip_expected = 1'b0;
  bit list_damage = 1'b0;
  bit realloc_seen = 1'b0;

  always #CLK_HALF clk = ~clk;

  ij2_cs dut (.*);

  ij2_client_mem #(
      .READ_LATENCY(40),
      .WRITE_LATENCY(25),
      .SEED(5)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .mem_ar_valid(mem_ar_valid),
      .mem_ar_ready(mem_ar_ready),
      .mem_ar_addr(mem_ar_addr),
      .mem_ar_len(mem_ar_len),
      .mem_r_valid(mem_r_valid),
      .mem_r_data(mem_r_data),
      .mem_r_last(mem_r_last),
      .mem_r_err(mem_r_err),
      .mem_aw_valid(mem_aw_valid),
      .mem_aw_ready(mem_aw_ready),
      .mem_aw_addr(mem_aw_addr),
      .mem_aw_len(mem_aw_len),
      .mem_w_valid(mem_w_valid),
      .mem_w_ready(mem_w_ready),
      .mem_w_data(mem_w_data),
      .mem_w_strb(mem_w_strb),
      .mem_w_last(mem_w_last),
      .mem_b_valid(mem_b_valid),
      .mem_b_err(mem_b_err)
  );

  // cycle count and watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("tb_cs: watchdog expired at cycle %0d in state %0d with %0d bytes out", cycle,
             dut.state_q, received.size());
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_cs hung");
    end
  end

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_cs: %s", what);
    end
  endfunction

  // sink with 30 percent backpressure
  always @(posedge clk) begin
    if (rst_n) m_cs_tready <= ($urandom_range(0, 99) >= 30);
    if (rst_n && m_cs_tvalid && m_cs_tready) begin
      for (int b = 0; b < 8; b++) if (m_cs_tkeep[b]) received.push_back(m_cs_tdata[8*b+:8]);
      if (transfer_band < 0) transfer_band = m_cs_tdest;
      if (m_cs_tdest != 2'(transfer_band)) check(1'b0, "tdest changed inside a transfer");
      if (m_cs_tlast) begin
        transfer_done = 1'b1;
        transfers++;
      end
    end
    if (rst_n && t2_tk_valid && t2_tk_ready &&
        t2_tk_data[IJ2_TK_PAYLOAD_W+:3] == IJ2_TK_PKT_START)
      packet_res = t2_tk_data[22:20];
    if (rst_n && t2_tk_valid && t2_tk_ready && t2_tk_data[IJ2_TK_PAYLOAD_W+:3] == IJ2_TK_BODY)
      body_res[t2_tk_data[IJ2_TK_BODY_BLK_LSB+:11]] = packet_res;
    if (rst_n && t2_tile_valid && !replay_allowed && park_released.size() == 0)
      check(1'b0, "replay requested, though every fault of this tile clears");
    if (rst_n && cs_slot_free) slots_freed++;
    if (rst_n && cs_eoc_valid) eocs++;
    if (rst_n && ev_valid && ev_ready) begin
      events++;
      tile_events.push_back(ev_data);
      $display("tb_cs: event %h", ev_data);
      check_block_event(ev_data);
      if (ev_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] == IJ2_EVC_REENCODE_FAIL)
        failed_block = ev_data[IJ2_EV_BLK_LSB+:11];
      if (ev_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] == IJ2_EVC_CS_CRC_UNC) crc_unc_events++;
      check_park_event(ev_data);
    end
    if (rst_n && cs_realloc_valid) realloc_seen = 1'b1;
  end

  // Make the prefix CRC read of a listed piece uncorrectable. The decoder output is forced
  // for the one cycle of the read, because the CRC RAM has no upset port in this testbench.
  always @(negedge clk) begin
    if (rst_n && crc_unc_reads.size() != 0 && dut.u_body.crc_ram_valid &&
        dut.tile_q[IJ2_TMSG_BAND_LSB+:2] == 2'(crc_unc_reads[0].band) &&
        dut.tile_q[IJ2_TMSG_TILE_LSB+:12] == 12'(crc_unc_reads[0].tile) &&
        dut.u_body.body_k_q == 11'(crc_unc_reads[0].k) &&
        dut.u_body.body_off_q == 20'(crc_unc_reads[0].offset)) begin
      $display("tb_cs: prefix CRC of block %0d at byte %0d made uncorrectable",
               crc_unc_reads[0].k, crc_unc_reads[0].offset);
      force dut.u_body.crc_ram_unc = 1'b1;
      @(posedge clk);
      #100ps release dut.u_body.crc_ram_unc;
      void'(crc_unc_reads.pop_front());
      crc_unc_done++;
    end
  end

  // the first Psot write of the tile fails once
  always @(posedge clk) begin
    if (psot_fault && !psot_armed && dut.state_q == 6'd13) begin
      u_mem.add_write_error(dut.mem_aw_addr, dut.mem_aw_addr + 15);
      psot_armed = 1'b1;
    end
    if (psot_armed && mem_b_valid && mem_b_err) begin
      u_mem.clear_errors();
      psot_armed = 1'b0;
      psot_fault = 1'b0;
    end
  end

  // the first data burst of the tile-part fails once, or twice with its replay
  always @(posedge clk) begin
    if (data_failures != 0 && !data_armed && dut.state_q == 6'd1) begin
      u_mem.add_write_error(
          SLOT_BASE + (32'(dut.tile_q[IJ2_TMSG_SLOT_LSB+:8]) << SLOT_LOG2) + TP_OFF,
          SLOT_BASE + (32'(dut.tile_q[IJ2_TMSG_SLOT_LSB+:8]) << SLOT_LOG2) + TP_OFF + 32'd15);
      data_armed = 1'b1;
    end
    if (data_armed && mem_b_valid && mem_b_err) begin
      data_failures--;
      if (data_failures == 0) begin
        $display("tb_cs: write errors of the first data burst cleared");
        u_mem.clear_errors();
        data_armed = 1'b0;
      end
    end
  end

  // Every codeword read stays inside the area of the block whose piece is copied.
  always @(posedge clk) begin
    if (rst_n && mem_ar_valid && mem_ar_ready) begin
      automatic logic [31:0] slot_start = mem_ar_addr & ~((32'd1 << SLOT_LOG2) - 32'd1);
      automatic logic [31:0] area_start = slot_start + CW_OFF;
      automatic logic [31:0] area_end = area_start + (32'd64 << CW_LOG2);
      automatic logic [31:0] block_start = area_start + (32'(dut.u_body.body_k_q) << CW_LOG2);
      automatic logic [31:0] burst_end = mem_ar_addr + 32'd16 * (32'(mem_ar_len) + 32'd1);
      if (mem_ar_addr >= area_start && mem_ar_addr < area_end &&
          (mem_ar_addr < block_start || burst_end > block_start + (32'd1 << CW_LOG2))) begin
        check(1'b0, $sformatf("codeword read at %h of %0d beats outside the area of block %0d",
                              mem_ar_addr, mem_ar_len + 1, dut.u_body.body_k_q));
      end
    end
  end

  // End of the slot area at offset start: the lowest area offset above it, or the slot end
  function automatic logic [32:0] area_end_of(logic [31:0] start);
    logic [31:0] offsets[6] = '{CW_OFF, REC_OFF, HULL_OFF, TP_OFF, SPARE_OFF, roi_off};
    logic [32:0] area_end = 33'd1 << SLOT_LOG2;
    foreach (offsets[n]) begin
      if (offsets[n] > start && 33'(offsets[n]) < area_end) area_end = 33'(offsets[n]);
    end
    return area_end;
  endfunction

  function automatic bit inside_area(logic [31:0] slot_start, logic [31:0] start,
                                     logic [31:0] addr, logic [3:0] len);
    logic [32:0] first = 33'(addr) - 33'(slot_start);
    logic [32:0] last = first + 33'd16 * (33'(len) + 33'd1);
    return first >= 33'(start) && last <= area_end_of(start);
  endfunction

  // Every write lies in a staging area of the open tile's slot, and every read in its codeword,
  // block record or staging areas.
  always @(posedge clk) begin
    if (rst_n && ((mem_aw_valid && mem_aw_ready) || (mem_ar_valid && mem_ar_ready))) begin
      automatic logic [31:0] slot_start = SLOT_BASE +
          (32'(dut.tile_q[IJ2_TMSG_SLOT_LSB+:8]) << SLOT_LOG2);
      automatic bit staging_write = inside_area(slot_start, TP_OFF, mem_aw_addr, mem_aw_len) ||
          inside_area(slot_start, SPARE_OFF, mem_aw_addr, mem_aw_len);
      automatic bit any_read = inside_area(slot_start, TP_OFF, mem_ar_addr, mem_ar_len) ||
          inside_area(slot_start, SPARE_OFF, mem_ar_addr, mem_ar_len) ||
          inside_area(slot_start, CW_OFF, mem_ar_addr, mem_ar_len) ||
          inside_area(slot_start, REC_OFF, mem_ar_addr, mem_ar_len);
      area_accesses++;
      if (mem_aw_valid && mem_aw_ready && !staging_write)
        check(1'b0, $sformatf("write at %h of %0d beats outside the staging areas of slot %h",
                              mem_aw_addr, mem_aw_len + 1, slot_start));
      if (mem_ar_valid && mem_ar_ready && !any_read)
        check(1'b0, $sformatf("read at %h of %0d beats outside the areas of slot %h",
                              mem_ar_addr, mem_ar_len + 1, slot_start));
    end
  end

  // check the event codes and details listed for the tile
  function automatic void check_tile_events(int band);
    bit same = tile_events.size() == tile_events_expected.size();
    for (int n = 0; same && n < tile_events.size(); n++) begin
      same = tile_events[n][IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] ==
          tile_events_expected[n][IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] &&
          tile_events[n][IJ2_EV_DETAIL_LSB+:IJ2_EV_DETAIL_W] ==
          tile_events_expected[n][IJ2_EV_DETAIL_LSB+:IJ2_EV_DETAIL_W];
    end
    check(same, $sformatf("band %0d: events of the tile are not the %0d listed", band,
                          tile_events_expected.size()));
  endfunction

  // the second staged beat of the tile-part is lost on its first read-back
  always @(posedge clk) begin
    if (readback_fault && !readback_armed && dut.state_q == 6'd15) begin
      u_mem.add_read_error(dut.tp_base_q + 32'd16, dut.tp_base_q + 32'd31);
      readback_armed = 1'b1;
    end
    if (readback_armed && mem_r_valid && mem_r_err) begin
      u_mem.clear_errors();
      readback_armed = 1'b0;
      readback_fault = 1'b0;
    end
  end

  // descriptor that the record of block k holds, made unique per block
  function automatic logic [IJ2_DESC_W-1:0] block_desc(int slot, int k);
    logic [IJ2_DESC_W-1:0] desc = '0;
    desc[IJ2_DESC_SLOT_LSB+:IJ2_DESC_SLOT_W] = 8'(slot);
    desc[IJ2_DESC_BLK_LSB+:IJ2_DESC_BLK_W] = 11'(k);
    desc[IJ2_DESC_WIDTH_LSB+:IJ2_DESC_DIM_W] = 7'(k * 3 + slot);
    desc[IJ2_DESC_ZBP_LSB+:IJ2_DESC_BP_W] = 5'(k);
    desc[IJ2_DESC_RES_LSB+:3] = 3'(k % 6);
    desc[IJ2_DESC_SB_LSB+:2] = (k % 6 == 0) ? IJ2_SB_LL : 2'(1 + k % 3);
    return desc;
  endfunction

  // A block event names the resolution and subband of the block record, or the packet's
  // resolution and subband 0 when the record cannot be read.
  function automatic void check_block_event(logic [IJ2_EV_W-1:0] event_data);
    logic [5:0] code = event_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W];
    int k = event_data[IJ2_EV_BLK_LSB+:11];
    int slot = dut.tile_q[IJ2_TMSG_SLOT_LSB+:8];
    logic [IJ2_DESC_W-1:0] desc = block_desc(slot, k);
    int res = desc[IJ2_DESC_RES_LSB+:3];
    int sb = desc[IJ2_DESC_SB_LSB+:2];
    if (code != IJ2_EVC_CRC_MISMATCH && code != IJ2_EVC_CW_RERR && code != IJ2_EVC_REENCODE_FAIL)
      return;
    if (desc_lost.exists(slot * 4096 + k)) begin
      res = body_res[k];
      sb  = 0;
    end
    check(event_data[IJ2_EV_RES_LSB+:3] == 3'(res) && event_data[IJ2_EV_SB_LSB+:2] == 2'(sb),
          $sformatf("event %h of block %0d: resolution %0d subband %0d, expected %0d and %0d",
                    event_data, k, event_data[IJ2_EV_RES_LSB+:3], event_data[IJ2_EV_SB_LSB+:2],
                    res, sb));
    check(event_data[IJ2_EV_TILE_LSB+:12] == dut.tile_q[IJ2_TMSG_TILE_LSB+:12] &&
          event_data[IJ2_EV_BAND_LSB+:2] == dut.tile_q[IJ2_TMSG_BAND_LSB+:2],
          $sformatf("event %h names the tile and band", event_data));
  endfunction

  // A parked message's CS_VOTE_UNC names that message's band, tile and bank with block 0, and the
  // voter events and REALLOC_SKIP name the open tile.
  function automatic void check_park_event(logic [IJ2_EV_W-1:0] event_data);
    logic [5:0] code = event_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W];
    logic [3:0] detail = event_data[IJ2_EV_DETAIL_LSB+:4];
    logic [IJ2_TMSG_W-1:0] named = tile_message;
    if (code != IJ2_EVC_CS_VOTE_UNC && code != IJ2_EVC_REALLOC_SKIP) return;
    if (code == IJ2_EVC_CS_VOTE_UNC && detail[2]) begin
      if (park_events.size() == 0) begin
        check(1'b0, $sformatf("event %h for a parked message, none was damaged", event_data));
        return;
      end
      named = park_events.pop_front();
      check(detail == park_event_details.pop_front() && event_data[IJ2_EV_BLK_LSB+:11] == '0,
            $sformatf("event %h: detail and block of a damaged parked message", event_data));
    end
    check(event_data[IJ2_EV_BAND_LSB+:2] == named[IJ2_TMSG_BAND_LSB+:2] &&
          event_data[IJ2_EV_TILE_LSB+:12] == named[IJ2_TMSG_TILE_LSB+:12] &&
          event_data[IJ2_EV_BANK_LSB] == named[IJ2_TMSG_BANK_LSB],
          $sformatf("event %h names band %0d tile %0d bank %0d", event_data,
                    named[IJ2_TMSG_BAND_LSB+:2], named[IJ2_TMSG_TILE_LSB+:12],
                    named[IJ2_TMSG_BANK_LSB]));
  endfunction

  // Flip two bits of a parked copy in its RAM, which the word's SECDED cannot correct
  task automatic damage_parked(int copy, int addr, logic [53:0] mask);
    case ({copy[0], addr[7]})
      2'b00: dut.u_recovery.u_rebuild.u_park.g_copy[0].u_ram.g_macro.g_row[0].g_col[0].g_kind.u_macro.mem_q[addr[6:0]] ^= 64'(mask);
      2'b01: dut.u_recovery.u_rebuild.u_park.g_copy[0].u_ram.g_macro.g_row[1].g_col[0].g_kind.u_macro.mem_q[addr[6:0]] ^= 64'(mask);
      2'b10: dut.u_recovery.u_rebuild.u_park.g_copy[1].u_ram.g_macro.g_row[0].g_col[0].g_kind.u_macro.mem_q[addr[6:0]] ^= 64'(mask);
      default: dut.u_recovery.u_rebuild.u_park.g_copy[1].u_ram.g_macro.g_row[1].g_col[0].g_kind.u_macro.mem_q[addr[6:0]] ^= 64'(mask);
    endcase
  endtask

  // Stand in for rate control sending the EMIT messages of later tiles while this tile is
  // allocated again. Each must be parked, and its planned copies damaged once written.
  task automatic park_messages();
    automatic logic [53:0] mask = (54'd1 << 36) | (54'd1 << 40);
    foreach (park_plan[index]) begin
      automatic logic [IJ2_TMSG_W-1:0] message = {$urandom(), $urandom()};
      automatic int addr;
      bit taken;
      message[IJ2_TMSG_MODE_LSB] = IJ2_TMSG_EMIT;
      message[IJ2_TMSG_SLOT_LSB+:8] = tile_message[IJ2_TMSG_SLOT_LSB+:8] + 8'(1 + index % 3);
      pcrd_tile_data  = message;
      pcrd_tile_valid = 1'b1;
      do begin
        #(CLK_HALF / 2.0);
        taken = pcrd_tile_ready;
        addr  = int'(dut.u_recovery.u_rebuild.u_park.wr_ptr);
        check(!t2_tile_valid, "a parked message reaches tier-2 while the tile is open");
        @(negedge clk);
      end while (!taken);
      pcrd_tile_valid = 1'b0;
      if (park_plan[index][0]) damage_parked(0, addr, mask);
      if (park_plan[index][1]) damage_parked(1, addr, mask);

      // both copies damaged: the first copy is used as read
      park_released.push_back(park_plan[index] == 3 ? message ^ mask[IJ2_TMSG_W-1:0] : message);
      if (park_plan[index] != 0) begin
        park_events.push_back(message);
        park_event_details.push_back(park_plan[index] == 3 ? 4'hC : 4'h4);
      end
      parked_total++;
      if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 4)) @(negedge clk);
    end
    $display("tb_cs: %0d messages of later tiles parked", park_plan.size());
    if (park_plan.size() == 255) begin
      #(CLK_HALF / 2.0);
      check(!dut.u_recovery.u_rebuild.u_park.in_ready, "the park queue takes a 256th message");
    end
    park_plan.delete();
  endtask

  // Take the parked messages once they are released to tier-2, in the order they came.
  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && park_released.size() != 0 && t2_tile_valid && !t2_replay_valid) begin
        check(t2_tile_data == park_released[0], $sformatf(
              "parked message %h released as %h", park_released[0], t2_tile_data));
        check(!pcrd_tile_ready, "rate control is taken while parked messages are released");
        t2_tile_ready = 1'b1;
        @(negedge clk);
        t2_tile_ready = 1'b0;
        void'(park_released.pop_front());
      end
    end
  end

  // Flip two bits of the first zero-pass list entry once it is written
  always @(negedge clk) begin
    if (list_damage && dut.u_recovery.u_rebuild.list_count != 0) begin
      dut.u_recovery.u_rebuild.u_list_fifo.store_q[dut.u_recovery.u_rebuild.u_list_fifo.rd_ptr_q] ^= 2'b11;
      list_damage = 1'b0;
      $display("tb_cs: zero-pass list entry damaged");
    end
  end

  function automatic logic [31:0] record_addr(int slot, int k);
    return SLOT_BASE + (32'(slot) << SLOT_LOG2) + REC_OFF + (32'(k) << 11) + 32'(IJ2_REC_DESC_OFF);
  endfunction

  // Stand in for the dispatcher: accept the request after a few cycles, code the block again
  // (which repairs a flipped byte but not a stuck one) and pulse the retirement.
  initial begin
    forever begin
      @(posedge clk);
      while (!(rst_n && cs_reenc_valid)) @(posedge clk);
      repeat ($urandom_range(0, 6)) @(posedge clk);
      cs_reenc_ready <= 1'b1;
      @(posedge clk);
      cs_reenc_ready <= 1'b0;
      reencodes++;
      $display("tb_cs: re-encode of block %0d in slot %0d", cs_reenc_data[IJ2_DESC_BLK_LSB+:11],
               cs_reenc_data[IJ2_DESC_SLOT_LSB+:8]);
      check(cs_reenc_data == block_desc(
            int'(cs_reenc_data[IJ2_DESC_SLOT_LSB+:8]), int'(cs_reenc_data[IJ2_DESC_BLK_LSB+:11])),
            "re-encode descriptor is the block record's");
      check(cs_reenc_data[IJ2_DESC_SLOT_LSB+:8] == dut.tile_q[IJ2_TMSG_SLOT_LSB+:8],
            "re-encode names the slot of the tile");
      repeat ($urandom_range(20, 300)) @(posedge clk);
      if (fix_pending && !fix_stuck) u_mem.backdoor_write_byte(fix_addr, fix_value);
      if (read_fault) u_mem.clear_errors();
      read_fault  = 1'b0;
      fix_pending = 1'b0;
      disp_reenc_done <= 1'b1;
      @(posedge clk);
      disp_reenc_done <= 1'b0;
    end
  end

  // Drive the token on the falling edge and sample ready in the middle of the cycle. Verilator
  // may resume a process after the rising edge's updates and may reorder two nonblocking writes
  // of one step, which repeated or dropped tokens when they were driven on the rising edge.
  // Stand in for the rate unit: take the zero-pass request of a block that failed after its
  // re-encode and answer once its record would be written.
  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && cs_zero_valid) begin
        // let the REENCODE_FAIL event ahead of the request leave its queue
        repeat ($urandom_range(3, 8)) @(negedge clk);
        zero_requests++;
        tile_zero_blocks.push_back(int'(cs_zero_data[IJ2_DESC_BLK_LSB+:11]));
        check(cs_zero_data[IJ2_DESC_BLK_LSB+:11] == 11'(failed_block) &&
              cs_zero_data[IJ2_DESC_SLOT_LSB+:8] == dut.tile_q[IJ2_TMSG_SLOT_LSB+:8],
              $sformatf("zero passes asked for block %0d in slot %0d, block %0d failed",
                        cs_zero_data[IJ2_DESC_BLK_LSB+:11], cs_zero_data[IJ2_DESC_SLOT_LSB+:8],
                        failed_block));
        cs_zero_ready = 1'b1;
        @(negedge clk);
        cs_zero_ready = 1'b0;
        repeat ($urandom_range(10, 80)) @(negedge clk);
        pcrd_zero_done = 1'b1;
        @(negedge clk);
        pcrd_zero_done = 1'b0;
      end
    end
  end

  // Stand in for the rate unit on a budgeted tile: take one request per zero-pass block, then
  // send the tile's emit message once per request. Only the last may reach tier-2.
  task automatic realloc_tile();
    foreach (tile_zero_blocks[index]) begin
      while (!cs_realloc_valid) @(negedge clk);
      if (index == 0 && park_plan.size() != 0) park_messages();
      check(cs_realloc_data[IJ2_DESC_BLK_LSB+:11] == 11'(tile_zero_blocks[index]) &&
            cs_realloc_data[IJ2_DESC_SLOT_LSB+:8] == tile_message[IJ2_TMSG_SLOT_LSB+:8] &&
            cs_realloc_data[IJ2_DESC_TILE_LSB+:IJ2_TILE_W] ==
            tile_message[IJ2_TMSG_TILE_LSB+:IJ2_TILE_W],
            $sformatf("reallocation asked for block %0d, block %0d got zero passes",
                      cs_realloc_data[IJ2_DESC_BLK_LSB+:11], tile_zero_blocks[index]));
      cs_realloc_ready = 1'b1;
      @(negedge clk);
      cs_realloc_ready = 1'b0;
      $display("tb_cs: tile allocated again without block %0d", tile_zero_blocks[index]);
    end
    repeat ($urandom_range(20, 200)) @(negedge clk);
    check(!cs_realloc_valid, "one reallocation per zero-pass block");
    pcrd_tile_data = tile_message;
    for (int index = 1; index < tile_zero_blocks.size(); index++) begin
      pcrd_tile_valid = 1'b1;
      #(CLK_HALF / 2.0);
      check(pcrd_tile_ready && !t2_tile_valid, "an earlier emit message of the tile is dropped");
      @(negedge clk);
      pcrd_tile_valid = 1'b0;
      repeat ($urandom_range(0, 20)) @(negedge clk);
    end
    pcrd_tile_valid = 1'b1;
  endtask

  task automatic send_token(logic [2:0] kind, logic [IJ2_TK_PAYLOAD_W-1:0] payload);
    bit taken;
    @(negedge clk);
    t2_tk_data  = {kind, payload};
    t2_tk_valid = 1'b1;
    do begin
      #(CLK_HALF / 2.0);
      taken = t2_tk_ready;
      @(posedge clk);
    end while (!taken);
    @(negedge clk);
    t2_tk_valid = 1'b0;
    if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 5)) @(posedge clk);
  endtask

  initial begin
    int fd;
    string line;
    string cases_file;
    automatic int band = 0;
    automatic int slot = 0;
    if (!$value$plusargs("cases=%s", cases_file)) cases_file = "tokens.txt";
    if ($test$plusargs("dump")) $dumpvars(0, tb_cs);
    cfg_glb[IJ2_GLB_SLOT_BASE_LSB+:32] = SLOT_BASE;
    cfg_glb[IJ2_GLB_SLOT_LOG2_LSB+:5] = SLOT_LOG2;
    cfg_glb[IJ2_GLB_CW_LOG2_LSB+:5] = CW_LOG2;
    cfg_glb[IJ2_GLB_CW_OFF_LSB+:32] = CW_OFF;
    cfg_glb[IJ2_GLB_TP_OFF_LSB+:32] = TP_OFF;
    cfg_glb[IJ2_GLB_REC_OFF_LSB+:32] = REC_OFF;
    cfg_glb[IJ2_GLB_SPARE_OFF_LSB+:32] = SPARE_OFF;
    cfg_glb[IJ2_GLB_HULL_OFF_LSB+:32] = HULL_OFF;
    cfg_glb[IJ2_GLB_ROI_OFF_LSB+:32] = roi_off;
    fd = $fopen(cases_file, "r");
    if (fd == 0) begin
      $display("0 passed, 1 failed");
      $fatal(1, "tb_cs: cannot open %s", cases_file);
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    line_pos = $ftell(fd);
    while ($fgets(
        line, fd
    )) begin
      int width, height, tile_code, levels, layers, prog, sop, eph, index, k, offset, length;
      int pad, rate, size, sized, stuck, original;
      int wave, roi, roi_shift, style, piece_band;
      int count;
      logic [31:0] crc, qstep;
      string text;
      if ($sscanf(
              line,
              "config %d %d %d %d %d %d %d %d %d %d %d",
              band,
              width,
              height,
              tile_code,
              levels,
              layers,
              prog,
              sop,
              eph,
              pad,
              rate
          ) == 11) begin
        automatic logic [IJ2_CFG_W-1:0] cfg = '0;
        cfg[IJ2_CFG_PAD_LSB] = pad[0];
        cfg[IJ2_CFG_RATE_LSB+16*(layers-1)+:16] = 16'(rate);
        cfg[IJ2_CFG_WIDTH_LSB+:15] = 15'(width);
        cfg[IJ2_CFG_HEIGHT_LSB+:15] = 15'(height);
        cfg[IJ2_CFG_TILE_LSB+:2] = 2'(tile_code);
        cfg[IJ2_CFG_LEVELS_LSB+:3] = 3'(levels);
        cfg[IJ2_CFG_LAYERS_LSB+:4] = 4'(layers);
        cfg[IJ2_CFG_PROG_LSB] = prog[0];
        cfg[IJ2_CFG_SOP_LSB] = sop[0];
        cfg[IJ2_CFG_EPH_LSB] = eph[0];
        cfg_frame[(band%2)*IJ2_CFG_W+:IJ2_CFG_W] = cfg;
        $display("tb_cs: band %0d, %0dx%0d, %0d levels, %0d layers", band, width, height, levels,
                 layers);
      end else if ($sscanf(line, "coding %d %d %d %d", wave, roi, roi_shift, style) == 4) begin
        cfg_frame[(band%2)*IJ2_CFG_W+IJ2_CFG_WAVE_LSB] = wave[0];
        cfg_frame[(band%2)*IJ2_CFG_W+IJ2_CFG_ROIEN_LSB] = roi[0];
        cfg_frame[(band%2)*IJ2_CFG_W+IJ2_CFG_ROISH_LSB+:5] = 5'(roi_shift);
        cfg_frame[(band%2)*IJ2_CFG_W+IJ2_CFG_CBS_LSB+:6] = 6'(style);
        $display("tb_cs: band %0d, %s, ROI %0d shift %0d, block style %02x", band,
                 wave ? "9/7" : "5/3", roi, roi_shift, style);
      end else if ($sscanf(line, "qstep %d %h", k, qstep) == 2) begin
        cfg_frame[(band%2)*IJ2_CFG_W+IJ2_CFG_QSTEP_LSB+IJ2_CFG_QSTEP_W*k+:IJ2_CFG_QSTEP_W] = qstep;
      end else if ($sscanf(line, "tile %d %d %d %d %d", index, slot, band, size, sized) == 5) begin
        automatic logic [IJ2_TK_PAYLOAD_W-1:0] payload = '0;
        tile_pos = line_pos;
        payload[79:48] = 32'(size);
        payload[80] = sized[0];
        payload[IJ2_TMSG_TILE_LSB+IJ2_TILE_TX_LSB+:6] = 6'(index % ((width + 255) / 256));
        payload[IJ2_TMSG_TILE_LSB+IJ2_TILE_TY_LSB+:6] = 6'(index / ((width + 255) / 256));
        payload[IJ2_TMSG_BANK_LSB] = band % 2;
        payload[IJ2_TMSG_BAND_LSB+:2] = 2'(band);
        payload[IJ2_TMSG_TILE_LSB+:12] = 12'(index);
        payload[IJ2_TMSG_SLOT_LSB+:8] = 8'(slot);
        received.delete();
        transfer_done = 1'b0;
        transfer_band = -1;
        tile_message = payload[IJ2_TMSG_W-1:0];
        send_token(IJ2_TK_TILE_START, payload);
      end else if ($sscanf(line, "pkt %d %d", index, count) == 2) begin
        automatic logic [IJ2_TK_PAYLOAD_W-1:0] payload = '0;
        payload[15:0] = 16'(index);
        payload[22:20] = 3'(index % 6);
        payload[23] = count[0];
        send_token(IJ2_TK_PKT_START, payload);
      end else if ($sscanf(
              line, "corrupt %d %d %d %d %d %d", slot, k, offset, count, stuck, original
          ) == 6) begin
        fix_addr = SLOT_BASE + (32'(slot) << SLOT_LOG2) + CW_OFF + (32'(k) << CW_LOG2) +
            32'(offset);
        fix_value = 8'(original);
        fix_stuck = stuck[0];
        fix_pending = 1'b1;
        u_mem.backdoor_write_byte(fix_addr, 8'(count));
      end else if ($sscanf(line, "crcunc %d %d %d %d", piece_band, index, k, offset) == 4) begin
        crc_unc_reads.push_back('{piece_band, index, k, offset});
      end else if ($sscanf(line, "cwerr %d %d %d", slot, k, offset) == 3) begin
        automatic
        logic [31:0]
        lost = SLOT_BASE + (32'(slot) << SLOT_LOG2) + CW_OFF + (32'(k) << CW_LOG2) + 32'(offset);
        u_mem.add_read_error({lost[31:4], 4'd0}, {lost[31:4], 4'hF});
        read_fault = 1'b1;
      end else if ($sscanf(line, "descerr %d %d", slot, k) == 2) begin
        u_mem.add_read_error(record_addr(slot, k), record_addr(slot, k) + 32'd15);
        desc_lost[slot*4096+k] = 1'b1;
        fix_pending = 1'b0;
      end else if (line.substr(0, 5) == "replay") begin
        // stand in for tier-2: take the replay of the tile, whose tokens follow
        replay_allowed = 1'b1;
        if (!rebuild_expected && !skip_expected &&
            cfg_frame[tile_message[IJ2_TMSG_BANK_LSB]*IJ2_CFG_W+IJ2_CFG_RATE_LSB+:16] != 16'd0)
          realloc_tile();
        while (!t2_tile_valid && !transfer_done) @(negedge clk);
        if (!t2_tile_valid) begin
          check(1'b0, "tile-part sent without the replay of its tile");
          $display("%0d passed, %0d failed", passed, failed);
          $fatal(1, "tb_cs failed");
        end
        check(t2_tile_data == tile_message && t2_replay_valid &&
              t2_replay_slot == tile_message[IJ2_TMSG_SLOT_LSB+:8],
              "replay carries the tile's own emit message");
        t2_tile_ready = 1'b1;
        @(negedge clk);
        t2_tile_ready = 1'b0;
        pcrd_tile_valid = 1'b0;
        replay_allowed = 1'b0;
        tile_zero_blocks.delete();
        if (skip_expected) $display("tb_cs: reallocation skipped, tile emitted again as allocated");
        if (rebuild_expected) $display("tb_cs: tile replayed for its rebuild in the spare area");
        else $display("tb_cs: tile sent again without block %0d", failed_block);
      end else if ($sscanf(line, "vote %d", count) == 1) begin
        // two copies of the voted tile message or block number differ from the third and from
        // each other, so the unit goes on with the first copy
        @(negedge clk);
        if (count == 0) begin
          dut.u_tile.u_tile_vote.copy_b_q ^= 47'h1;
          dut.u_tile.u_tile_vote.copy_c_q ^= 47'h2;
        end else begin
          dut.u_tile.u_block_vote.copy_b_q ^= 11'h1;
          dut.u_tile.u_block_vote.copy_c_q ^= 11'h2;
        end
        $display("tb_cs: %s voter left without a majority", count ? "block number" : "tile message");
      end else if (line.substr(0, 4) == "park ") begin
        // one damage code per message
        automatic int value = 0;
        automatic bit digits = 1'b0;
        for (int c = 5; c < line.len(); c++) begin
          if (line[c] >= "0" && line[c] <= "9") begin
            value  = value * 10 + int'(line[c] - "0");
            digits = 1'b1;
          end else if (digits) begin
            park_plan.push_back(value);
            value  = 0;
            digits = 1'b0;
          end
        end
        if (digits) park_plan.push_back(value);
      end else if (line.substr(0, 6) == "listerr") begin
        list_damage = 1'b1;
      end else if (line.substr(0, 3) == "skip") begin
        skip_expected = 1'b1;
      end else if ($sscanf(line, "wstall %d", count) == 1) begin
        u_mem.hold_writes(count);
        staged_check = 1'b1;
        $display("tb_cs: write channels held for %0d cycles", count);
      end else if (line.substr(0, 6) == "psoterr") begin
        psot_fault = 1'b1;
      end else if (line.substr(0, 4) == "rberr") begin
        readback_fault = 1'b1;
      end else if (line.substr(0, 4) == "tperr") begin
        data_failures = 1;
      end else if (line.substr(0, 5) == "tplost") begin
        data_failures = 2;
        rebuild_expected = 1'b1;
      end else if ($sscanf(line, "areaend %d", count) == 1) begin
        // end the tile-part area count bytes in, and let the unit's scan of the offsets settle
        roi_off = TP_OFF + 32'(count);
        cfg_glb[IJ2_GLB_ROI_OFF_LSB+:32] = roi_off;
        repeat (20) @(posedge clk);
        $display("tb_cs: tile-part area of the next tile ends at byte %0d", count);
      end else if ($sscanf(line, "events %d", count) == 1) begin
        events_expected = count;
      end else if ($sscanf(line, "event %h %h", k, offset) == 2) begin
        automatic logic [IJ2_EV_W-1:0] listed = '0;
        listed[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EV_CODE_W'(k);
        listed[IJ2_EV_DETAIL_LSB+:IJ2_EV_DETAIL_W] = IJ2_EV_DETAIL_W'(offset);
        tile_events_expected.push_back(listed);
      end else if ($sscanf(line, "hdr %s", text) == 1) begin
        automatic logic [IJ2_TK_PAYLOAD_W-1:0] payload = '0;
        for (int b = 0; b < text.len() / 2; b++) begin
          payload[8*b+:8] = 8'(text.substr(2 * b, 2 * b + 1).atohex());
        end
        for (int b = text.len() / 2; b < 8; b++) payload[8*b+:8] = 8'($urandom());
        payload[IJ2_TK_HDR_BYTES_LSB+:4] = 4'(text.len() / 2);
        send_token(IJ2_TK_HDR, payload);
      end else if ($sscanf(line, "cw %d %d %s", slot, k, text) == 3) begin
        automatic
        logic [31:0]
        base = SLOT_BASE + (32'(slot) << SLOT_LOG2) + CW_OFF + (32'(k) << CW_LOG2);
        automatic logic [IJ2_DESC_W-1:0] desc = block_desc(slot, k);
        for (int b = 0; b < 10; b++) begin
          u_mem.backdoor_write_byte(record_addr(slot, k) + 32'(b), desc[8*b+:8]);
        end
        if (text != "-") begin
          for (int b = 0; b < text.len() / 2; b++) begin
            u_mem.backdoor_write_byte(base + 32'(b), 8'(text.substr(2 * b, 2 * b + 1).atohex()));
          end
        end
      end else if ($sscanf(line, "body %d %d %d %h", k, offset, length, crc) == 4) begin
        automatic logic [IJ2_TK_PAYLOAD_W-1:0] payload = '0;
        payload[IJ2_TK_BODY_BLK_LSB+:11] = 11'(k);
        payload[IJ2_TK_BODY_OFF_LSB+:20] = 20'(offset);
        payload[IJ2_TK_BODY_LEN_LSB+:20] = 20'(length);
        payload[IJ2_TK_BODY_CRC_LSB+:32] = crc;
        payload[IJ2_TK_BODY_LAST_LSB] = 1'b1;
        send_token(IJ2_TK_BODY, payload);
      end else if ($sscanf(line, "end") == 0 && line.substr(0, 2) == "end") begin
        // Hold TILE_END until the burst has failed twice, so that the unit takes a token after
        // the loss and must still rebuild the tile-part.
        if (rebuild_expected && data_failures != 0)
          $display("tb_cs: TILE_END held until the data burst has failed twice");
        while (rebuild_expected && data_failures != 0) @(negedge clk);
        send_token(IJ2_TK_TILE_END, '0);
      end else if ($sscanf(
              line, "expect %d %s", count, text
          ) == 2 && band >= 1 && !reset_done && events_expected == 0) begin
        // reset while the tile-part leaves, then send the tile again
        while (received.size() < 8) @(posedge clk);
        $display("tb_cs: reset in state %0d after %0d output bytes", dut.state_q, received.size());
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        check(!t2_tk_ready && !m_cs_tvalid && !mem_ar_valid && !mem_aw_valid,
              "handshake active in reset");
        rst_n <= 1'b1;
        u_mem.clear_errors();
        received.delete();
        transfer_done = 1'b0;
        transfer_band = -1;
        events = 0;
        tile_events.delete();
        reset_done = 1'b1;
        @(posedge clk);
        void'($fseek(fd, tile_pos, 0));
      end else if ($sscanf(line, "expect %d %s", count, text) == 2) begin
        automatic int errors = 0;
        while (!transfer_done) @(posedge clk);

        // the parked messages leave once the slot is free, and a damaged one is logged then
        if (parked_total != 0) begin
          while (park_released.size() != 0) @(posedge clk);
          repeat (20) @(posedge clk);
          check(park_events.size() == 0, $sformatf("%0d damaged parked messages never logged",
                                                   park_events.size()));
          $display("tb_cs: %0d parked messages released in order", parked_total);
          parked_total = 0;
        end
        if (skip_expected) begin
          check(!realloc_seen, "reallocation asked for, though it is skipped");
          check(dut.u_recovery.u_rebuild.list_count == 0, $sformatf(
                "%0d zero-pass list entries left after the skipped reallocation",
                dut.u_recovery.u_rebuild.list_count));
        end
        if (received.size() != count) begin
          errors++;
          $error("tb_cs: band %0d tile-part of %0d bytes, expected %0d", band, received.size(),
                 count);
        end
        for (int b = 0; b < count && b < received.size(); b++) begin
          if (received[b] != 8'(text.substr(2 * b, 2 * b + 1).atohex())) begin
            errors++;
            $error("tb_cs: band %0d byte %0d is %h, expected %s", band, b, received[b],
                   text.substr(2 * b, 2 * b + 1));
            break;
          end
        end
        check(errors == 0, $sformatf("band %0d tile-part bytes", band));

        // compare the staged tile-part area with the expected bytes
        if (staged_check && !rebuild_expected) begin
          automatic
          logic [31:0]
          area = SLOT_BASE + (32'(tile_message[IJ2_TMSG_SLOT_LSB+:8]) << SLOT_LOG2) + TP_OFF;
          automatic int wrong = 0;
          for (int b = 0; b < count; b++) begin
            if (u_mem.backdoor_read_byte(area + 32'(b)) !=
                8'(text.substr(2 * b, 2 * b + 1).atohex())) begin
              if (wrong == 0)
                $error("tb_cs: band %0d staged byte %0d is %h, expected %s", band, b,
                       u_mem.backdoor_read_byte(area + 32'(b)), text.substr(2 * b, 2 * b + 1));
              wrong++;
            end
          end
          check(wrong == 0, $sformatf("band %0d: %0d staged bytes differ", band, wrong));
        end
        check(events == events_expected, $sformatf(
              "band %0d: %0d events, expected %0d", band, events, events_expected));
        if (tile_events_expected.size() != 0) check_tile_events(band);
        events = 0;
        tile_events.delete();
        tile_events_expected.delete();
        rebuild_expected = 1'b0;
        skip_expected = 1'b0;
        realloc_seen = 1'b0;
        desc_lost.delete();
        u_mem.clear_errors();
        psot_fault = 1'b0;
        readback_fault = 1'b0;
        data_failures = 0;
        data_armed = 1'b0;
        check(m_cs_tdest == 2'(band) || transfer_band == band, "tdest is the band");
        staged_check = 1'b0;
        if (roi_off != '0) begin
          while (dut.state_q != 6'd0) @(posedge clk);
          roi_off = '0;
          cfg_glb[IJ2_GLB_ROI_OFF_LSB+:32] = roi_off;
          repeat (20) @(posedge clk);
        end
      end
      line_pos = $ftell(fd);
    end
    $fclose(fd);
    check(reset_done, "no tile-part was reset");
    check(area_accesses > 0, "no memory access was checked against the slot areas");
    repeat (50) @(posedge clk);
    check(slots_freed == transfers, $sformatf(
          "%0d slots freed for %0d tile-parts", slots_freed, transfers));
    check(eocs == 3, $sformatf("%0d EOC pulses, expected 3", eocs));
    check(reencodes > 0, "no block was re-encoded");
    check(crc_unc_reads.size() == 0, $sformatf(
          "%0d listed prefix CRC reads never came", crc_unc_reads.size()));
    check(crc_unc_events == crc_unc_done, $sformatf(
          "%0d CS_CRC_UNC events for %0d uncorrectable prefix CRCs", crc_unc_events, crc_unc_done));
    $display("tb_cs: %0d re-encodes, %0d zero-pass requests", reencodes, zero_requests);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_cs failed");
    $finish;
  end

endmodule
