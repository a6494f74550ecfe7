// Back-end chain testbench: retired blocks to codestream bytes

module tb_chain;

  `include "ij2_defs.vh"

  localparam int CLK_HALF = 1;
  localparam longint WATCHDOG_CYCLES = 4000000;
  localparam logic [31:0] SLOT_BASE = 32'h1000_0000;
  localparam int SLOT_LOG2 = 24;
  localparam int CW_LOG2 = 14;
  localparam logic [31:0] CW_OFF = 32'h0000_0000;
  localparam logic [31:0] REC_OFF = 32'h0080_0000;
  localparam logic [31:0] TP_OFF = 32'h00C0_0000;
  localparam logic [31:0] HULL_OFF = 32'h00A0_0000;
  localparam logic [31:0] SPARE_OFF = 32'h00E0_0000;
  localparam int SLOTS = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Assert the reset with an edge before the first clock edge, as the top level does, so that
  // every flop with an asynchronous clear takes it at once.
  initial #(CLK_HALF / 4.0) rst_n = 1'b0;
  logic [IJ2_NBANK*IJ2_CFG_W-1:0] cfg_frame = '0;
  logic [IJ2_GLB_W-1:0] cfg_glb = '0;

  logic disp_ret_valid = 1'b0;
  logic disp_ret_ready;
  logic [IJ2_RET_W-1:0] disp_ret_data = '0;
  logic pcrd_tile_valid;
  logic pcrd_tile_ready;
  logic [IJ2_TMSG_W-1:0] pcrd_tile_data;
  logic t2_tile_valid;
  logic t2_tile_ready;
  logic [IJ2_TMSG_W-1:0] t2_tile_data;
  logic t2_size_valid;
  logic [31:0] t2_size_bytes;
  logic t2_tk_valid;
  logic t2_tk_ready;
  logic [IJ2_TK_W-1:0] t2_tk_data;
  logic [63:0] m_cs_tdata;
  logic [7:0] m_cs_tkeep;
  logic m_cs_tlast;
  logic [1:0] m_cs_tdest;
  logic m_cs_tvalid;
  logic m_cs_tready = 1'b0;
  logic cs_slot_free;
  logic [7:0] cs_free_slot;
  logic [IJ2_VOID_W-1:0] pcrd_void_list;
  logic cs_eoc_valid;
  logic [1:0] cs_eoc_band;
  logic cs_eoc_bank;
  logic cs_reenc_valid;
  logic [IJ2_DESC_W-1:0] cs_reenc_data;
  logic cs_zero_valid;
  logic cs_zero_ready;
  logic [IJ2_DESC_W-1:0] cs_zero_data;
  logic cs_realloc_valid;
  logic cs_realloc_ready;
  logic [IJ2_DESC_W-1:0] cs_realloc_data;
  logic pcrd_zero_done;
  logic t2_replay_valid;
  logic [7:0] t2_replay_slot;

  // one memory port per unit
  logic [2:0] ar_valid, ar_ready, r_valid, r_last, r_err;
  logic [2:0] aw_valid, aw_ready, w_valid, w_ready, w_last, b_valid, b_err;
  logic [31:0] ar_addr[3], aw_addr[3];
  logic [3:0] ar_len[3], aw_len[3];
  logic [127:0] r_data[3], w_data[3];
  logic [15:0] w_strb[3];
  logic [2:0] ev_valid;
  logic [63:0] ev_data[3];
  logic [IJ2_NCOR-1:0] cor[3];

  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  int out_fd;
  int out_bytes = 0;
  int events = 0;
  int eocs = 0;
  int layers = 1;

  // flipped codeword bit and the stand-in for the dispatcher's re-encode
  logic disp_reenc_done = 1'b0;
  logic [IJ2_RET_W-1:0] last_item = '0;
  logic [IJ2_RET_W-1:0] flip_item = '0;
  logic [31:0] flip_addr;
  byte flip_value;
  int flip_tile = -1;
  bit flip_stuck = 1'b0;
  int events_expected = 0;
  bit wfail_next = 1'b0;
  int wfail_left = 0;
  int wfail_k = -1;
  logic [31:0] wfail_addr = '0;
  int wfail_details[$];
  int reencodes = 0;
  bit ret_busy = 1'b0;
  int retirements = 0;

  // staged faults: the read-back of a tile-part after some bytes have left, or its Psot write
  int fault_tile = -1;
  int fault_after = 0;
  int fault_from = 0;
  int fault_block = -1;
  bit fault_psot = 1'b0;
  bit fault_armed = 1'b0;
  int tile_bytes = 0;
  int tiles_out = 0;
  logic [63:0] events_wanted[$];

  always #CLK_HALF clk = ~clk;

  ij2_pcrd u_pcrd (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_frame(cfg_frame),
      .cfg_glb(cfg_glb),
      .disp_ret_valid(disp_ret_valid),
      .disp_ret_ready(disp_ret_ready),
      .disp_ret_data(disp_ret_data),
      .cs_reenc_valid(cs_reenc_valid),
      .cs_reenc_ready(1'b1),
      .cs_reenc_data(cs_reenc_data),
      .cs_zero_valid(cs_zero_valid),
      .cs_zero_ready(cs_zero_ready),
      .cs_zero_data(cs_zero_data),
      .pcrd_zero_done(pcrd_zero_done),
      .cs_free_valid(cs_slot_free),
      .cs_free_slot(cs_free_slot),
      .pcrd_void_list(pcrd_void_list),
      .cs_realloc_valid(cs_realloc_valid),
      .cs_realloc_ready(cs_realloc_ready),
      .cs_realloc_data(cs_realloc_data),
      .pcrd_tile_valid(pcrd_tile_valid),
      .pcrd_tile_ready(pcrd_tile_ready),
      .pcrd_tile_data(pcrd_tile_data),
      .t2_size_valid(t2_size_valid),
      .t2_size_bytes(t2_size_bytes),
      .mem_ar_valid(ar_valid[0]),
      .mem_ar_ready(ar_ready[0]),
      .mem_ar_addr(ar_addr[0]),
      .mem_ar_len(ar_len[0]),
      .mem_r_valid(r_valid[0]),
      .mem_r_data(r_data[0]),
      .mem_r_last(r_last[0]),
      .mem_r_err(r_err[0]),
      .mem_aw_valid(aw_valid[0]),
      .mem_aw_ready(aw_ready[0]),
      .mem_aw_addr(aw_addr[0]),
      .mem_aw_len(aw_len[0]),
      .mem_w_valid(w_valid[0]),
      .mem_w_ready(w_ready[0]),
      .mem_w_data(w_data[0]),
      .mem_w_strb(w_strb[0]),
      .mem_w_last(w_last[0]),
      .mem_b_valid(b_valid[0]),
      .mem_b_err(b_err[0]),
      .ev_valid(ev_valid[0]),
      .ev_ready(1'b1),
      .ev_data(ev_data[0]),
      .cor(cor[0])
  );

  ij2_t2 u_t2 (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_frame(cfg_frame),
      .cfg_glb(cfg_glb),
      .pcrd_tile_valid(t2_tile_valid),
      .pcrd_tile_ready(t2_tile_ready),
      .pcrd_tile_data(t2_tile_data),
      .replay_valid(t2_replay_valid),
      .replay_slot(t2_replay_slot),
      .pcrd_void_list(pcrd_void_list),
      .t2_size_valid(t2_size_valid),
      .t2_size_bytes(t2_size_bytes),
      .t2_tk_valid(t2_tk_valid),
      .t2_tk_ready(t2_tk_ready),
      .t2_tk_data(t2_tk_data),
      .mem_ar_valid(ar_valid[1]),
      .mem_ar_ready(ar_ready[1]),
      .mem_ar_addr(ar_addr[1]),
      .mem_ar_len(ar_len[1]),
      .mem_r_valid(r_valid[1]),
      .mem_r_data(r_data[1]),
      .mem_r_last(r_last[1]),
      .mem_r_err(r_err[1]),
      .mem_aw_valid(aw_valid[1]),
      .mem_aw_ready(aw_ready[1]),
      .mem_aw_addr(aw_addr[1]),
      .mem_aw_len(aw_len[1]),
      .mem_w_valid(w_valid[1]),
      .mem_w_ready(w_ready[1]),
      .mem_w_data(w_data[1]),
      .mem_w_strb(w_strb[1]),
      .mem_w_last(w_last[1]),
      .mem_b_valid(b_valid[1]),
      .mem_b_err(b_err[1]),
      .ev_valid(ev_valid[1]),
      .ev_ready(1'b1),
      .ev_data(ev_data[1]),
      .cor(cor[1])
  );

  ij2_cs u_cs (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_frame(cfg_frame),
      .cfg_glb(cfg_glb),
      .t2_tk_valid(t2_tk_valid),
      .t2_tk_ready(t2_tk_ready),
      .t2_tk_data(t2_tk_data),
      .pcrd_tile_valid(pcrd_tile_valid),
      .pcrd_tile_ready(pcrd_tile_ready),
      .pcrd_tile_data(pcrd_tile_data),
      .t2_tile_valid(t2_tile_valid),
      .t2_tile_ready(t2_tile_ready),
      .t2_tile_data(t2_tile_data),
      .m_cs_tdata(m_cs_tdata),
      .m_cs_tkeep(m_cs_tkeep),
      .m_cs_tlast(m_cs_tlast),
      .m_cs_tdest(m_cs_tdest),
      .m_cs_tvalid(m_cs_tvalid),
      .m_cs_tready(m_cs_tready),
      .cs_slot_free(cs_slot_free),
      .cs_free_slot(cs_free_slot),
      .cs_eoc_valid(cs_eoc_valid),
      .cs_eoc_band(cs_eoc_band),
      .cs_eoc_bank(cs_eoc_bank),
      .cs_reenc_valid(cs_reenc_valid),
      .cs_reenc_ready(1'b1),
      .cs_reenc_data(cs_reenc_data),
      .disp_reenc_done(disp_reenc_done),
      .cs_zero_valid(cs_zero_valid),
      .cs_zero_ready(cs_zero_ready),
      .cs_zero_data(cs_zero_data),
      .pcrd_zero_done(pcrd_zero_done),
      .t2_replay_valid(t2_replay_valid),
      .t2_replay_slot(t2_replay_slot),
      .cs_realloc_valid(cs_realloc_valid),
      .cs_realloc_ready(cs_realloc_ready),
      .cs_realloc_data(cs_realloc_data),
      .mem_ar_valid(ar_valid[2]),
      .mem_ar_ready(ar_ready[2]),
      .mem_ar_addr(ar_addr[2]),
      .mem_ar_len(ar_len[2]),
      .mem_r_valid(r_valid[2]),
      .mem_r_data(r_data[2]),
      .mem_r_last(r_last[2]),
      .mem_r_err(r_err[2]),
      .mem_aw_valid(aw_valid[2]),
      .mem_aw_ready(aw_ready[2]),
      .mem_aw_addr(aw_addr[2]),
      .mem_aw_len(aw_len[2]),
      .mem_w_valid(w_valid[2]),
      .mem_w_ready(w_ready[2]),
      .mem_w_data(w_data[2]),
      .mem_w_strb(w_strb[2]),
      .mem_w_last(w_last[2]),
      .mem_b_valid(b_valid[2]),
      .mem_b_err(b_err[2]),
      .ev_valid(ev_valid[2]),
      .ev_ready(1'b1),
      .ev_data(ev_data[2]),
      .cor(cor[2])
  );

  genvar port;
  generate
    for (port = 0; port < 3; port++) begin : g_mem
      ij2_client_mem #(
          .READ_LATENCY(120),
          .WRITE_LATENCY(60),
          .SEED(3 + port)
      ) u_mem (
          .clk(clk),
          .rst_n(rst_n),
          .mem_ar_valid(ar_valid[port]),
          .mem_ar_ready(ar_ready[port]),
          .mem_ar_addr(ar_addr[port]),
          .mem_ar_len(ar_len[port]),
          .mem_r_valid(r_valid[port]),
          .mem_r_data(r_data[port]),
          .mem_r_last(r_last[port]),
          .mem_r_err(r_err[port]),
          .mem_aw_valid(aw_valid[port]),
          .mem_aw_ready(aw_ready[port]),
          .mem_aw_addr(aw_addr[port]),
          .mem_aw_len(aw_len[port]),
          .mem_w_valid(w_valid[port]),
          .mem_w_ready(w_ready[port]),
          .mem_w_data(w_data[port]),
          .mem_w_strb(w_strb[port]),
          .mem_w_last(w_last[port]),
          .mem_b_valid(b_valid[port]),
          .mem_b_err(b_err[port])
      );
    end
  endgenerate

  // cycle count and watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("tb_chain: watchdog expired at cycle %0d: %0d retirements taken, %0d bytes out, tier-2 state %0d, codestream state %0d",
             cycle, retirements, out_bytes, u_t2.state_q, u_cs.state_q);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_chain hung");
    end
  end

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_chain: %s", what);
    end
  endfunction

  // the records of a finished tile reach the tier-2 memory as the tile message leaves
  always @(posedge clk) begin
    if (rst_n && pcrd_tile_valid && pcrd_tile_ready) begin
      automatic int slot = pcrd_tile_data[IJ2_TMSG_SLOT_LSB+:8];
      automatic int nblocks = pcrd_tile_data[IJ2_TMSG_NBLK_LSB+:11];
      for (int k = 0; k < nblocks; k++) begin
        for (int beat = 0; beat <= layers; beat++) begin
          automatic
          logic [31:0]
          addr = SLOT_BASE + (32'(slot) << SLOT_LOG2) + REC_OFF + (32'(k) << 11) +
              32'd1536 + 32'(16 * beat);
          g_mem[1].u_mem.backdoor_write_word(addr, g_mem[0].u_mem.backdoor_read_word(addr));
        end
        begin
          automatic
          logic [31:0]
          desc_addr = SLOT_BASE + (32'(slot) << SLOT_LOG2) + REC_OFF + (32'(k) << 11) +
              32'(IJ2_REC_DESC_OFF);
          g_mem[2].u_mem.backdoor_write_word(desc_addr,
                                             g_mem[0].u_mem.backdoor_read_word(desc_addr));
        end
      end
    end
  end

  // report the emit messages of later tiles that wait for a tile allocated again
  always @(posedge clk) begin
    if (rst_n && u_cs.u_recovery.u_rebuild.park_in_valid && u_cs.u_recovery.u_rebuild.park_in_ready)
      $display("tb_chain: emit message of slot %0d parked",
               pcrd_tile_data[IJ2_TMSG_SLOT_LSB+:8]);
    if (rst_n && cs_realloc_valid && cs_realloc_ready)
      $display("tb_chain: tile in slot %0d allocated again without block %0d",
               cs_realloc_data[IJ2_DESC_SLOT_LSB+:8], cs_realloc_data[IJ2_DESC_BLK_LSB+:11]);
  end

  // sink with 30 percent backpressure, writing the codestream
  always @(posedge clk) begin
    if (rst_n) m_cs_tready <= ($urandom_range(0, 99) >= 30);
    if (rst_n && m_cs_tvalid && m_cs_tready) begin
      for (int b = 0; b < 8; b++) begin
        if (m_cs_tkeep[b]) begin
          $fwrite(out_fd, "%c", m_cs_tdata[8*b+:8]);
          out_bytes++;
          tile_bytes++;
        end
      end
      if (m_cs_tlast) begin
        tile_bytes = 0;
        tiles_out++;
      end
    end
    // a record rewritten with zero passes reaches the tier-2 memory too
    if (rst_n && pcrd_zero_done) begin
      for (int beat = 0; beat <= layers; beat++) begin
        automatic
        logic [31:0]
        addr = SLOT_BASE + (32'(cs_zero_data[IJ2_DESC_SLOT_LSB+:8]) << SLOT_LOG2) + REC_OFF +
            (32'(cs_zero_data[IJ2_DESC_BLK_LSB+:11]) << 11) + 32'd1536 + 32'(16 * beat);
        g_mem[1].u_mem.backdoor_write_word(addr, g_mem[0].u_mem.backdoor_read_word(addr));
      end
      $display("tb_chain: block %0d rewritten with zero passes", cs_zero_data[IJ2_DESC_BLK_LSB+:11]);
    end
    if (rst_n && cs_slot_free && fault_armed) begin
      g_mem[2].u_mem.clear_errors();
      fault_armed = 1'b0;
      fault_tile  = -1;
    end
    if (rst_n && cs_eoc_valid) eocs++;
    for (int unit = 0; unit < 3; unit++) begin
      if (rst_n && ev_valid[unit]) begin
        events++;
        $display("tb_chain: event %h from unit %0d", ev_data[unit], unit);
        if (flip_tile >= 0 && !flip_stuck) check_flip_event(unit, ev_data[unit]);
        if (events_wanted.size() != 0) check_wanted_event(unit, ev_data[unit]);
        if (wfail_k >= 0) begin
          check(unit == 0 && ev_data[unit][IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] == IJ2_EVC_PCRD_MERR &&
                ev_data[unit][IJ2_EV_BLK_LSB+:11] == 11'(wfail_k), $sformatf(
                "event %h from unit %0d is a record write error of block %0d", ev_data[unit],
                unit, wfail_k));
          wfail_details.push_back(int'(ev_data[unit][IJ2_EV_DETAIL_LSB+:IJ2_EV_DETAIL_W]));
        end
      end
    end
  end

  // A failed record write leaves undefined bytes, so every failed response scribbles over the whole
  // record, descriptor included. The write and its rewrite fail.
  always @(posedge clk) begin
    if (rst_n && wfail_left > 0 && b_valid[0] && b_err[0]) begin
      for (int beat = 0; beat < 10; beat++) begin
        g_mem[0].u_mem.backdoor_write_word(wfail_addr + 32'(16 * beat),
                                           {$urandom(), $urandom(), $urandom(), $urandom()});
      end
      wfail_left--;
      if (wfail_left == 0) g_mem[0].u_mem.clear_errors();
    end
  end

  // The flipped block is logged once by the codestream unit, with the fields of its retirement.
  function automatic void check_flip_event(int unit, logic [63:0] event_data);
    check(unit == 2 && event_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] == IJ2_EVC_CRC_MISMATCH,
          $sformatf("event %h from unit %0d is the CRC mismatch of the flipped block", event_data,
                    unit));
    check(event_data[IJ2_EV_TILE_LSB+:12] == 12'(flip_tile) &&
          event_data[IJ2_EV_BLK_LSB+:11] == flip_item[IJ2_DESC_BLK_LSB+:11] &&
          event_data[IJ2_EV_RES_LSB+:3] == flip_item[IJ2_DESC_RES_LSB+:3] &&
          event_data[IJ2_EV_SB_LSB+:2] == flip_item[IJ2_DESC_SB_LSB+:2],
          $sformatf("event %h names tile %0d block %0d resolution %0d subband %0d", event_data,
                    flip_tile, flip_item[IJ2_DESC_BLK_LSB+:11], flip_item[IJ2_DESC_RES_LSB+:3],
                    flip_item[IJ2_DESC_SB_LSB+:2]));
  endfunction

  // Events of a staged fault come from the codestream unit in the order listed: code, detail,
  // tile and block.
  function automatic void check_wanted_event(int unit, logic [63:0] event_data);
    logic [63:0] want = events_wanted.pop_front();
    check(unit == 2 && event_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] == want[5:0] &&
          event_data[IJ2_EV_DETAIL_LSB+:IJ2_EV_DETAIL_W] == want[8+:IJ2_EV_DETAIL_W] &&
          event_data[IJ2_EV_TILE_LSB+:12] == want[32+:12] &&
          event_data[IJ2_EV_BLK_LSB+:11] == want[48+:11],
          $sformatf("event %h from unit %0d, expected code %h detail %0d tile %0d block %0d",
                    event_data, unit, want[5:0], want[8+:IJ2_EV_DETAIL_W], want[32+:12],
                    want[48+:11]));
  endfunction

  // Arm the staged fault: the read-back of the tile-part from a given byte on, and the codeword of
  // one block already sent, once enough bytes have left; or the tile's Psot line once its
  // staging is written.
  always @(posedge clk) begin
    automatic logic [31:0] tp_area = SLOT_BASE + (32'(fault_tile % SLOTS) << SLOT_LOG2) + TP_OFF;
    if (fault_tile >= 0 && !fault_armed && !fault_psot && tiles_out == fault_tile &&
        tile_bytes >= fault_after) begin
      g_mem[2].u_mem.add_read_error(tp_area + 32'(fault_from), tp_area + 32'(fault_from) + 32'd255);
      if (fault_block >= 0) begin
        g_mem[2].u_mem.add_read_error(
            SLOT_BASE + (32'(fault_tile % SLOTS) << SLOT_LOG2) + CW_OFF +
                (32'(fault_block) << CW_LOG2),
            SLOT_BASE + (32'(fault_tile % SLOTS) << SLOT_LOG2) + CW_OFF +
                (32'(fault_block + 1) << CW_LOG2) - 1);
      end
      fault_armed = 1'b1;
      $display("tb_chain: %0d bytes of tile %0d sent, read-back from byte %0d and block %0d lost",
               tile_bytes, fault_tile, fault_from, fault_block);
    end
    if (fault_tile >= 0 && !fault_armed && fault_psot && tiles_out == fault_tile &&
        u_cs.state_q == 6'd13) begin
      g_mem[2].u_mem.add_write_error(tp_area, tp_area + 32'd15);
      fault_armed = 1'b1;
      $display("tb_chain: Psot write of tile %0d fails from now on", fault_tile);
    end
  end

  // Drive the retirement on the falling edge and sample ready in the middle of the cycle, as
  // tb_cs does with its tokens, so that Verilator neither repeats nor drops one.
  task automatic send_ret(logic [IJ2_RET_W-1:0] item);
    bit taken;
    while (ret_busy) @(posedge clk);
    ret_busy = 1'b1;
    @(negedge clk);
    disp_ret_data  = item;
    disp_ret_valid = 1'b1;
    do begin
      #(CLK_HALF / 2.0);
      taken = disp_ret_ready;
      @(posedge clk);
    end while (!taken);
    retirements++;
    @(negedge clk);
    disp_ret_valid = 1'b0;
    ret_busy = 1'b0;
  endtask

  // Stand in for the dispatcher: code the block again, which writes the codeword as the engine
  // first reported it, retire it once more into the rate unit and pulse the re-encode's end.
  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && cs_reenc_valid) begin
        @(posedge clk);
        reencodes++;
        $display("tb_chain: re-encode of block %0d in slot %0d",
                 cs_reenc_data[IJ2_DESC_BLK_LSB+:11], cs_reenc_data[IJ2_DESC_SLOT_LSB+:8]);
        check(flip_tile >= 0 && cs_reenc_data == flip_item[IJ2_DESC_W-1:0],
              "re-encode request carries the descriptor of the flipped block");
        repeat ($urandom_range(50, 300)) @(posedge clk);
        if (!flip_stuck) g_mem[2].u_mem.backdoor_write_byte(flip_addr, flip_value);
        send_ret(flip_item);
        disp_reenc_done <= 1'b1;
        @(posedge clk);
        disp_reenc_done <= 1'b0;
      end
    end
  end

  initial begin
    int fd;
    string line;
    string scene;
    string text;
    int width, height, tile_code, levels, prog, sop, eph, expect_bytes;
    int index, tx, ty, nblocks, k, res, orient, zbp, zero, npass, length, mb, coded;
    int rate[4];
    int pad;
    logic [31:0] crc;
    logic [IJ2_RET_W-1:0] tile_item;
    logic [31:0] cw_base;
    if (!$value$plusargs("scene=%s", scene)) scene = "two_tiles";
    fd = $fopen({scene, ".txt"}, "r");
    out_fd = $fopen({scene, ".j2k"}, "wb");
    if (fd == 0 || out_fd == 0) begin
      $display("0 passed, 1 failed");
      $fatal(1, "tb_chain: cannot open the files of %s", scene);
    end
    cfg_glb[IJ2_GLB_SLOT_BASE_LSB+:32] = SLOT_BASE;
    cfg_glb[IJ2_GLB_SLOT_LOG2_LSB+:5] = SLOT_LOG2;
    cfg_glb[IJ2_GLB_CW_LOG2_LSB+:5] = CW_LOG2;
    cfg_glb[IJ2_GLB_CW_OFF_LSB+:32] = CW_OFF;
    cfg_glb[IJ2_GLB_REC_OFF_LSB+:32] = REC_OFF;
    cfg_glb[IJ2_GLB_TP_OFF_LSB+:32] = TP_OFF;
    cfg_glb[IJ2_GLB_HULL_OFF_LSB+:32] = HULL_OFF;
    cfg_glb[IJ2_GLB_SPARE_OFF_LSB+:32] = SPARE_OFF;
    rate = '{0, 0, 0, 0};
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    tile_item = '0;
    while ($fgets(
        line, fd
    )) begin
      if ($sscanf(
              line,
              "config %d %d %d %d %d %d %d %d %d %d %d %d %d",
              width,
              height,
              tile_code,
              levels,
              layers,
              prog,
              sop,
              eph,
              pad,
              rate[0],
              rate[1],
              rate[2],
              rate[3]
          ) == 13) begin
        automatic logic [IJ2_CFG_W-1:0] cfg = '0;
        cfg[IJ2_CFG_WIDTH_LSB+:15] = 15'(width);
        cfg[IJ2_CFG_HEIGHT_LSB+:15] = 15'(height);
        cfg[IJ2_CFG_TILE_LSB+:2] = 2'(tile_code);
        cfg[IJ2_CFG_LEVELS_LSB+:3] = 3'(levels);
        cfg[IJ2_CFG_LAYERS_LSB+:4] = 4'(layers);
        cfg[IJ2_CFG_PROG_LSB] = prog[0];
        cfg[IJ2_CFG_SOP_LSB] = sop[0];
        cfg[IJ2_CFG_EPH_LSB] = eph[0];
        cfg[IJ2_CFG_PAD_LSB] = pad[0];
        for (int l = 0; l < layers && l < 4; l++) cfg[IJ2_CFG_RATE_LSB+16*l+:16] = 16'(rate[l]);
        cfg_frame[0+:IJ2_CFG_W] = cfg;
        $display("tb_chain: %s, %0dx%0d, %0d levels", scene, width, height, levels);
      end else if ($sscanf(line, "tile %d %d %d %d", index, tx, ty, nblocks) == 4) begin
        if (index > 0) send_ret(tile_item);
        tile_item = '0;
        tile_item[IJ2_DESC_KIND_LSB] = IJ2_KIND_EOT;
        tile_item[IJ2_DESC_TILE_LSB+:IJ2_TILE_W] = {6'(ty), 6'(tx), 12'(index)};
        tile_item[IJ2_DESC_SLOT_LSB+:8] = 8'(index % SLOTS);
        tile_item[IJ2_DESC_BLK_LSB+:11] = 11'(nblocks);
        cw_base = SLOT_BASE + (32'(index % SLOTS) << SLOT_LOG2) + CW_OFF;
        $display("tb_chain: tile %0d, %0d blocks", index, nblocks);
      end else if ($sscanf(
              line,
              "blk %d %d %d %d %d %d %d %h %d %d",
              k,
              res,
              orient,
              zbp,
              zero,
              npass,
              length,
              crc,
              mb,
              coded
          ) == 10) begin
        automatic logic [IJ2_RET_W-1:0] item = tile_item;
        automatic
        logic [31:0]
        pass_base = SLOT_BASE + (32'(index % SLOTS) << SLOT_LOG2) + REC_OFF +
            (32'(k) << 11) + 32'd16;

        // pass records reach memory before the block retires
        for (int p = 0; p < coded; p++) begin
          automatic int pass_length, distortion;
          automatic logic [31:0] pass_crc;
          void'($fgets(line, fd));
          void'($sscanf(line, "pass %d %d %h", pass_length, distortion, pass_crc));
          g_mem[0].u_mem.backdoor_write_word(pass_base + 32'(16 * p), {
                                             32'd0, pass_crc, 32'(distortion), 32'(pass_length)});
        end
        item[IJ2_DESC_MB_LSB+:5] = 5'(mb);
        item[IJ2_DESC_KIND_LSB] = IJ2_KIND_BLOCK;
        item[IJ2_DESC_RES_LSB+:3] = 3'(res);
        item[IJ2_DESC_SB_LSB+:2] = 2'(orient);
        item[IJ2_DESC_BLK_LSB+:11] = 11'(k);
        item[IJ2_DESC_ZBP_LSB+:5] = 5'(zbp);
        item[IJ2_RET_ZERO_LSB] = zero[0];
        item[IJ2_RET_NPASS_LSB+:7] = 7'(npass);
        item[IJ2_RET_LEN_LSB+:20] = 20'(length);
        item[IJ2_RET_CRC_LSB+:32] = crc;
        last_item = item;
        if (wfail_next) begin
          wfail_addr = SLOT_BASE + (32'(index % SLOTS) << SLOT_LOG2) + REC_OFF + (32'(k) << 11) +
              32'd1536;
          g_mem[0].u_mem.add_write_error(wfail_addr, wfail_addr + 32'd15);
          wfail_left = 2;
          wfail_k = k;
          wfail_next = 1'b0;
          events_expected += 2;
          $display("tb_chain: tile %0d block %0d, record write and rewrite fail", index, k);
        end
        send_ret(item);
      end else if ($sscanf(line, "cw %s", text) == 1) begin
        if (text != "-") begin
          for (int b = 0; b < text.len() / 2; b++) begin
            g_mem[2].u_mem.backdoor_write_byte(cw_base + (32'(k) << CW_LOG2) + 32'(b),
                                               8'(text.substr(2 * b, 2 * b + 1).atohex()));
          end
        end
      end else if ($sscanf(line, "readback_fault %d %d %d %d", tx, length, zero, npass) == 4) begin
        fault_tile = tx;
        fault_after = length;
        fault_from = zero;
        fault_block = npass;
      end else if ($sscanf(line, "psot_fault %d", tx) == 1) begin
        fault_tile = tx;
        fault_psot = 1'b1;
      end else if ($sscanf(line, "event %h %d %d %d", crc, length, tx, npass) == 4) begin
        events_wanted.push_back({5'd0, 11'(npass), 4'd0, 12'(tx), 1'b0, 23'(length), 2'd0, 6'(crc)});
        events_expected++;
      end else if ($sscanf(line, "flip %d %d %d", length, zero, coded) == 3) begin
        flip_item = last_item;
        flip_tile = index;
        flip_stuck = coded[0];
        flip_addr = cw_base + (32'(k) << CW_LOG2) + 32'(length);
        flip_value = 8'(g_mem[2].u_mem.backdoor_read_byte(flip_addr));
        g_mem[2].u_mem.backdoor_write_byte(flip_addr, flip_value ^ 8'(1 << zero));
        if (!flip_stuck) events_expected = 1;
        $display("tb_chain: tile %0d block %0d, bit %0d of codeword byte %0d flipped", index, k,
                 zero, length);
      end else if (line == "wfail\n") begin
        wfail_next = 1'b1;
      end else if ($sscanf(line, "expect %d", expect_bytes) == 1) begin
        send_ret(tile_item);
      end
    end
    $fclose(fd);

    // wait for the band's EOC
    while (eocs == 0) @(posedge clk);
    repeat (20) @(posedge clk);
    $fclose(out_fd);
    if (rate[0] == 0) begin
      check(out_bytes == expect_bytes, $sformatf(
            "%0d codestream bytes, model %0d", out_bytes, expect_bytes));
    end
    check(events == events_expected, $sformatf("%0d events, expected %0d", events,
                                               events_expected));
    if (wfail_k >= 0) begin
      check(wfail_details.size() == 2 && wfail_details[0] == 0 && wfail_details[1] == 1,
            $sformatf("record write events with details %p, expected 0 and 1", wfail_details));
    end
    check(reencodes == (flip_tile >= 0 ? 1 : 0), $sformatf("%0d re-encodes", reencodes));
    $display("tb_chain: %s done in %0d cycles", scene, cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_chain failed");
    $finish;
  end

endmodule
