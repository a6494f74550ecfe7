// Tier-2 unit testbench

module tb_t2;

  `include "ij2_defs.vh"

  localparam int CLK_HALF = 1;
  localparam longint WATCHDOG_CYCLES = 3000000;
  localparam logic [31:0] SLOT_BASE = 32'h2000_0000;
  localparam int SLOT_LOG2 = 23;
  localparam logic [31:0] REC_OFF = 32'h0040_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [IJ2_NBANK*IJ2_CFG_W-1:0] cfg_frame = '0;
  logic [IJ2_GLB_W-1:0] cfg_glb = '0;
  logic pcrd_tile_valid = 1'b0;
  logic pcrd_tile_ready;
  logic [IJ2_TMSG_W-1:0] pcrd_tile_data = '0;
  logic replay_valid = 1'b0;
  logic [7:0] replay_slot = '0;

  // void record list from rate control: four entries of {alloc, valid, slot, block, zbp}, then
  // one flag per slot
  logic [IJ2_VOID_W-1:0] pcrd_void_list = '0;
  int void_count = 0;
  logic [31:0] void_err_lo[$];
  logic [31:0] void_err_hi[$];
  logic t2_size_valid;
  logic [31:0] t2_size_bytes;
  logic t2_tk_valid;
  logic t2_tk_ready = 1'b0;
  logic [IJ2_TK_W-1:0] t2_tk_data;
  logic mem_ar_valid;
  logic mem_ar_ready;
  logic [31:0] mem_ar_addr;
  logic [3:0] mem_ar_len;
  logic mem_r_valid;
  logic [127:0] mem_r_data;
  logic mem_r_last;
  logic mem_r_err;
  logic ev_valid;
  logic ev_ready = 1'b1;
  logic [IJ2_EV_W-1:0] ev_data;
  logic [IJ2_NCOR-1:0] cor;

  // write side, closing-packet record only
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

  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  int ready_pct = 70;

  // expected stream of one tile
  typedef struct {
    int index;
    int layer;
    int res;
    byte head[$];
    int piece_k[$];
    int piece_off[$];
    int piece_len[$];
    logic [31:0] piece_crc[$];
    bit piece_last[$];
  } packet_t;

  packet_t packets[$];
  logic [IJ2_TK_W-1:0] tokens[$];
  int size_replies[$];
  int events = 0;
  int rewinds = 0;
  int unc_packet = -1;
  bit unc_pending = 1'b0;
  int vote_packet = -1;
  bit vote_pending = 1'b0;
  int events_expected = 0;
  logic [31:0] fault_addr = '0;
  string fault_mode = "";
  bit fault_pending = 1'b0;
  int mid_packet = -1;
  int mid_bytes = 0;
  string mid_run = "";
  bit mid_pending = 1'b0;
  bit mid_fired = 1'b0;
  int full_sizes[$];
  int truncated = 0;
  int padded_size = 0;
  int seg_packet = -1;
  bit seg_pending = 1'b0;
  int bounds_packet = -1;
  bit bounds_pending = 1'b0;
  int flip_packet = -1;
  int tok_type = -1;
  int tok_slot = -1;
  bit tok_pending = 1'b0;
  int tok_packet = -1;
  int tok_nth = 0;
  int tok_seen = 0;
  int flip_target = 0;
  bit flip_pending = 1'b0;
  int vote_fixes = 0;
  logic [IJ2_EV_W-1:0] event_log[$];
  int fault_k = 0;
  bit pad_case = 1'b0;
  string record_fault = "";
  int serr_packet = -1;
  logic [31:0] serr_addr = '0;
  int evfull_k[6];
  bit evfull_case = 1'b0;
  int fault_res = 0;
  int fault_orient = 0;
  logic [8:0] code_expected = '0;

  always #CLK_HALF clk = ~clk;

  ij2_t2 dut (.*);

  ij2_client_mem #(
      .READ_LATENCY(60),
      .SEED(11)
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
      $error("tb_t2: watchdog expired at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_t2 hung");
    end
  end

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_t2: %s", what);
    end
  endfunction

  // Two flipped bits in every tag-tree word make the next read uncorrectable.
  task automatic break_node_ram();
    for (int i = 0; i < 2048; i++) begin
      dut.u_packet.u_store.u_node_ram.u_ram.g_macro.g_row[0].g_col[0].g_kind.u_macro.mem_q[i] ^= 39'b11;
      dut.u_packet.u_store.u_node_ram.u_ram.g_macro.g_row[1].g_col[0].g_kind.u_macro.mem_q[i] ^= 39'b11;
    end
  endtask

  // break the tag trees as the header of the chosen packet starts, or once part of it is out
  always @(posedge clk) begin
    if (unc_pending && dut.pkt_q == 16'(unc_packet) && dut.state_q == 6'd17) begin
      break_node_ram();
      unc_pending = 1'b0;
    end
    if (mid_pending && dut.pkt_q == 16'(mid_packet) && dut.state_q == 6'd20 &&
        dut.u_packet.u_size.bytes_q >= 32'(mid_bytes)) begin
      break_node_ram();
      mid_pending = 1'b0;
      mid_fired   = 1'b1;
    end
    if (vote_pending && dut.pkt_q == 16'(vote_packet) && dut.state_q == 6'd11) begin
      dut.u_tile_vote.copy_a_q = dut.u_tile_vote.copy_a_q ^ 47'h1;
      dut.u_tile_vote.copy_b_q = dut.u_tile_vote.copy_b_q ^ 47'h2;
      vote_pending = 1'b0;
    end
  end

  // Faults on the protected stores go in between clock edges, because the bit-voted copies are
  // reloaded on every edge.
  always @(negedge clk) begin
    if (seg_pending && dut.pkt_q == 16'(seg_packet) && dut.state_q == 6'd47) begin
      for (int i = 0; i < 128; i++) dut.u_seg.u_seg_ram.u_ram.g_array.mem_q[i] ^= 26'b11;
      seg_pending = 1'b0;
    end
    if (bounds_pending && dut.pkt_q == 16'(bounds_packet) && dut.state_q == 6'd13) begin
      dut.u_packet.u_seq.u_bounds_vote.copy_a_q ^= 22'h1;
      dut.u_packet.u_seq.u_bounds_vote.copy_b_q ^= 22'h2;
      bounds_pending = 1'b0;
    end
    if (flip_pending && dut.pkt_q == 16'(flip_packet) && dut.state_q == 6'd13) begin
      case (flip_target)
        0: dut.u_packet.u_seq.u_state_vote.copy_b_q ^= 6'h1;
        1: dut.u_packet.u_seq.u_position_vote.copy_c_q ^= 45'h1;
        2: dut.u_packet.u_seq.u_flag_vote.copy_a_q ^= 4'h2;
        3: dut.u_packet.u_header.u_hdr.u_control_vote.copy_b_q ^= 5'h1;
        4: dut.u_rec.u_count_vote.copy_a_q ^= 1 << 30;
        5: dut.u_close.u_close_vote.copy_b_q ^= 1;
        default: dut.u_packet.u_seq.u_bounds_vote.copy_c_q ^= 22'h1;
      endcase
      flip_pending = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && cor[IJ2_COR_VOTE]) vote_fixes++;
    if (rst_n && ev_valid && ev_ready) event_log.push_back(ev_data);
  end

  // A lost record word, for the pre-pass or from the first packet on. A later run of the tile
  // closes at the recorded packet before it reaches a broken word, so only the first run logs it.
  task automatic arm_fault(bit first_run);
    foreach (void_err_lo[i]) u_mem.add_read_error(void_err_lo[i], void_err_hi[i]);
    if (fault_mode == "pre") begin
      u_mem.add_read_error(fault_addr, fault_addr + 15);
      events_expected++;
    end else if (fault_mode == "packet") begin
      fault_pending = 1'b1;
      if (first_run) events_expected++;
    end
    if (unc_packet >= 0) begin
      unc_pending = 1'b1;
      if (first_run) events_expected++;
    end
    if (vote_packet >= 0) begin
      vote_pending = 1'b1;
      events_expected++;
    end
    if (seg_packet >= 0) begin
      seg_pending = 1'b1;
      code_expected = {IJ2_EVC_T2_UNC, 3'd2};
      if (first_run) events_expected++;
    end
    if (bounds_packet >= 0) begin
      bounds_pending = 1'b1;
      code_expected = {IJ2_EVC_T2_STATE, 3'd0};
      if (first_run) events_expected++;
    end
    if (flip_packet >= 0) begin
      flip_pending = 1'b1;
      vote_fixes = 0;
    end
    if (tok_type >= 0 && first_run) begin
      tok_pending = 1'b1;
      tok_seen = 0;
      code_expected = {IJ2_EVC_T2_UNC, (tok_type == 0) ? 3'd5 : ((tok_type == 4) ? 3'd6 : 3'd3)};
      events_expected++;
    end
  endtask

  // Break two bits of the token queue word of the armed type once it is written: tile message
  // bits of a TILE_START, type bits of a TILE_END, the rewind flag and packet number of a
  // PKT_START, payload bits of an HDR or BODY. A packet's token is the nth of its type there.
  always @(negedge clk) begin
    if (tok_slot >= 0) begin
      automatic logic [IJ2_TK_W-1:0] flip = IJ2_TK_W'(3);
      if (tok_type == 3) flip = (IJ2_TK_W'(1) << 23) | IJ2_TK_W'(1);
      if (tok_type == 4) flip = IJ2_TK_W'(3) << IJ2_TK_PAYLOAD_W;
      dut.u_packet.u_header.u_items.u_tok_fifo.store_q[tok_slot] ^= flip;
      tok_slot = -1;
    end else if (tok_pending && dut.u_packet.u_header.u_items.u_tok_fifo.in_valid &&
                 dut.u_packet.u_header.u_items.u_tok_fifo.in_ready &&
                 dut.u_packet.u_header.u_items.u_tok_fifo.in_data[IJ2_TK_PAYLOAD_W+:IJ2_TK_TYPE_W] ==
                 IJ2_TK_TYPE_W'(tok_type) && (tok_packet < 0 || dut.pkt_q == 16'(tok_packet))) begin
      if (tok_seen == tok_nth) begin
        tok_slot = int'(dut.u_packet.u_header.u_items.u_tok_fifo.wr_ptr_q);
        tok_pending = 1'b0;
      end
      tok_seen++;
    end
  end

  // Take out what the codestream unit voids: a PKT_START with the rewind flag drops every token
  // since the last PKT_START without it.
  task automatic apply_rewinds();
    logic [IJ2_TK_W-1:0] kept[$];
    int start = -1;
    foreach (tokens[i]) begin
      if (tk_type(tokens[i]) == IJ2_TK_PKT_START && tokens[i][23]) begin
        while (start >= 0 && kept.size() > start + 1) void'(kept.pop_back());
        rewinds++;
      end else begin
        if (tk_type(tokens[i]) == IJ2_TK_PKT_START) start = kept.size();
        kept.push_back(tokens[i]);
      end
    end
    tokens = kept;
  endtask

  // Faults of the corner set: the closing record fails on its read in the second run or on its
  // write in the first, a pass length is lost, or six allocation words are lost while the event
  // queue is held.
  task automatic arm_corner(int case_index, bit first_run);
    automatic logic [31:0] record = SLOT_BASE + (32'(case_index % 4) << SLOT_LOG2) + REC_OFF +
        32'd1696;
    if (record_fault == "crerr" && !first_run) begin
      u_mem.add_read_error(record, record + 15);
      code_expected = {IJ2_EVC_T2_MERR, 3'd4};
      events_expected++;
    end
    if (record_fault == "cwerr") begin
      if (first_run) u_mem.add_write_error(record, record + 15);
      code_expected = {IJ2_EVC_T2_MERR, 3'd4};
      events_expected++;
    end
    if (serr_packet >= 0 && first_run) begin
      u_mem.add_read_error(serr_addr, serr_addr + 15);
      code_expected = {IJ2_EVC_T2_MERR, 3'd2};
      events_expected++;
    end
    if (evfull_case) begin
      foreach (evfull_k[i]) begin
        automatic logic [31:0] word = SLOT_BASE + (32'(case_index % 4) << SLOT_LOG2) + REC_OFF +
            (32'(evfull_k[i]) << 11) + 32'd1536;
        u_mem.add_read_error(word, word + 15);
      end
      events_expected += first_run ? 4 : 6;
      if (first_run) ev_ready <= 1'b0;
    end
  endtask

  // a single wrong copy is repaired and counted, and changes nothing else
  task automatic check_flip(int case_index);
    if (flip_packet >= 0) begin
      check(!flip_pending && vote_fixes > 0, $sformatf(
            "case %0d: copy %0d flipped, %0d vote repairs counted", case_index, flip_target,
            vote_fixes));
    end
  endtask

  always @(posedge clk) begin
    if (fault_pending && dut.state_q == 6'd11) begin
      u_mem.add_read_error(fault_addr, fault_addr + 15);
      fault_pending = 1'b0;
    end
  end

  // collect tokens, size replies and events
  always @(posedge clk) begin
    if (rst_n) t2_tk_ready <= ($urandom_range(0, 99) < ready_pct);
    if (rst_n && t2_tk_valid && t2_tk_ready) tokens.push_back(t2_tk_data);
    if (rst_n && t2_size_valid) size_replies.push_back(int'(t2_size_bytes));
    if (rst_n && ev_valid && ev_ready) events++;
  end

  function automatic logic [2:0] tk_type(logic [IJ2_TK_W-1:0] token);
    return token[IJ2_TK_PAYLOAD_W+:IJ2_TK_TYPE_W];
  endfunction

  // compare the tokens of one tile with the model's packets
  task automatic check_tile(int case_index, logic [IJ2_TMSG_W-1:0] msg);
    logic [IJ2_TK_W-1:0] token;
    int errors = 0;
    token = tokens.pop_front();
    if (tk_type(token) != IJ2_TK_TILE_START || token[IJ2_TMSG_W-1:0] != msg) begin
      errors++;
      $error("tb_t2: case %0d first token %h is not TILE_START", case_index, token);
    end
    if (token[80] != pad_case || (pad_case && token[79:48] != 32'(padded_size))) begin
      errors++;
      $error("tb_t2: case %0d TILE_START gives size %0d, flag %0d, expected %0d", case_index,
             token[79:48], token[80], pad_case ? padded_size : 0);
    end
    foreach (packets[p]) begin
      byte head[$];
      token = tokens.pop_front();
      if (tk_type(
              token
          ) != IJ2_TK_PKT_START || token[15:0] != 16'(packets[p].index) ||
              token[19:16] != 4'(packets[p].layer) || token[22:20] != 3'(packets[p].res)) begin
        errors++;
        $error("tb_t2: case %0d packet %0d start token %h", case_index, p, token);
      end
      forever begin
        while (tokens.size() > 0 && tk_type(
            tokens[0]
        ) == IJ2_TK_HDR) begin
          token = tokens.pop_front();
          for (int b = 0; b < token[IJ2_TK_HDR_BYTES_LSB+:4]; b++) head.push_back(token[8*b+:8]);
        end

        // a restarted packet voids the bytes sent since its first start
        if (tokens.size() > 0 && tk_type(
                tokens[0]
            ) == IJ2_TK_PKT_START && tokens[0][23] &&
                tokens[0][15:0] == 16'(packets[p].index)) begin
          void'(tokens.pop_front());
          truncated = head.size();
          head.delete();
          rewinds++;
        end else begin
          break;
        end
      end
      if (head != packets[p].head) begin
        errors++;
        $error("tb_t2: case %0d packet %0d header differs: %0d bytes, model %0d", case_index, p,
               head.size(), packets[p].head.size());
        foreach (head[i]) begin
          if (i < packets[p].head.size() && head[i] != packets[p].head[i]) begin
            $display("tb_t2:   first difference at byte %0d: %h, model %h", i, head[i],
                     packets[p].head[i]);
            break;
          end
        end
      end
      foreach (packets[p].piece_k[i]) begin
        token = tokens.pop_front();
        if (tk_type(
                token
            ) != IJ2_TK_BODY || token[IJ2_TK_BODY_BLK_LSB+:11] != 11'(packets[p].piece_k[i]) ||
                token[IJ2_TK_BODY_OFF_LSB+:20] != 20'(packets[p].piece_off[i]) ||
                token[IJ2_TK_BODY_LEN_LSB+:20] != 20'(packets[p].piece_len[i]) ||
                token[IJ2_TK_BODY_CRC_LSB+:32] != packets[p].piece_crc[i] ||
                token[IJ2_TK_BODY_LAST_LSB] != packets[p].piece_last[i]) begin
          errors++;
          $error("tb_t2: case %0d packet %0d body %0d token %h, model block %0d off %0d len %0d",
                 case_index, p, i, token, packets[p].piece_k[i], packets[p].piece_off[i],
                 packets[p].piece_len[i]);
        end
      end
    end
    token = tokens.pop_front();
    if (tk_type(token) != IJ2_TK_TILE_END || token[15:0] != 16'(packets.size())) begin
      errors++;
      $error("tb_t2: case %0d last token %h is not TILE_END of %0d packets", case_index, token,
             packets.size());
    end
    check(errors == 0, $sformatf("case %0d token stream", case_index));
  endtask

  task automatic send_tile(logic [IJ2_TMSG_W-1:0] msg);
    pcrd_tile_data  <= msg;
    pcrd_tile_valid <= 1'b1;
    @(posedge clk);
    while (!pcrd_tile_ready) @(posedge clk);
    pcrd_tile_valid <= 1'b0;
  endtask

  // one run in emit mode, compared token by token
  task automatic run_emit(int case_index, logic [IJ2_TMSG_W-1:0] msg, int restarts);
    automatic longint start_cycle = cycle;
    msg[IJ2_TMSG_MODE_LSB] = IJ2_TMSG_EMIT;
    truncated = 0;
    send_tile(msg);
    while (tokens.size() == 0 || tk_type(tokens[$]) != IJ2_TK_TILE_END) @(posedge clk);
    if (tok_packet >= 0) apply_rewinds();
    check_tile(case_index, msg);
    check(tokens.size() == 0, $sformatf("case %0d: %0d extra tokens", case_index, tokens.size()));
    tokens.delete();
    check(rewinds == restarts, $sformatf(
          "case %0d: %0d restarted packets, expected %0d", case_index, rewinds, restarts));
    rewinds = 0;
    $display("tb_t2: case %0d emitted in %0d cycles", case_index, cycle - start_cycle);
  endtask

  // one run in sizing mode, compared layer by layer
  task automatic run_size(int case_index, logic [IJ2_TMSG_W-1:0] msg, int sizes[$]);
    msg[IJ2_TMSG_MODE_LSB] = IJ2_TMSG_SIZE;
    send_tile(msg);
    while (size_replies.size() < sizes.size()) @(posedge clk);
    repeat (2) @(posedge clk);
    check(size_replies.size() == sizes.size(), $sformatf(
          "case %0d: %0d size replies for %0d layers", case_index, size_replies.size(),
          sizes.size()));
    foreach (sizes[l]) begin
      check(size_replies[l] == sizes[l], $sformatf(
            "case %0d size up to layer %0d is %0d, model %0d", case_index, l, size_replies[l],
            sizes[l]));
    end
    size_replies.delete();
    check(tokens.size() == 0, $sformatf("case %0d: tokens in sizing mode", case_index));
  endtask

  task automatic check_events(int case_index);
    repeat (10) @(posedge clk);
    if (tok_type >= 0) begin
      check(!tok_pending && tok_slot < 0, $sformatf("case %0d: the token word was broken",
                                                    case_index));
      tok_pending = 1'b0;
    end
    check(events == events_expected, $sformatf(
          "case %0d: %0d events, expected %0d", case_index, events, events_expected));
    if (code_expected != '0) begin
      automatic bit seen = 1'b0;
      foreach (event_log[i]) begin
        if ({event_log[i][IJ2_EV_CODE_LSB+:6], event_log[i][2:0]} == code_expected) seen = 1'b1;
      end
      check(seen, $sformatf("case %0d: no event %h with detail %0d", case_index,
                            code_expected[8:3], code_expected[2:0]));
    end

    // a lost record names its own block, resolution and subband
    if (fault_mode != "" && events_expected > 0) begin
      automatic bit seen = 1'b0;
      foreach (event_log[i]) begin
        if (event_log[i][IJ2_EV_CODE_LSB+:6] == IJ2_EVC_T2_MERR &&
            event_log[i][IJ2_EV_BLK_LSB+:11] == 11'(fault_k) &&
            event_log[i][IJ2_EV_RES_LSB+:3] == 3'(fault_res) &&
            event_log[i][IJ2_EV_SB_LSB+:2] == 2'(fault_orient))
          seen = 1'b1;
      end
      check(seen, $sformatf("case %0d: no T2_MERR for block %0d, res %0d, subband %0d",
                            case_index, fault_k, fault_res, fault_orient));
    end
    event_log.delete();
    u_mem.clear_errors();
    events = 0;
    events_expected = 0;
  endtask

  task automatic reset_unit(int case_index);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    check(!pcrd_tile_ready && !t2_tk_valid && !mem_ar_valid && !mem_aw_valid && !mem_w_valid,
          $sformatf("case %0d: handshake active in reset", case_index));
    rst_n <= 1'b1;

    // The tile ready comes from a flop that the reset clears, so it rises one cycle later.
    repeat (2) @(posedge clk);
    tokens.delete();
    size_replies.delete();
    events = 0;
    #0;
    check(pcrd_tile_ready, $sformatf("case %0d: tile not accepted after reset", case_index));
  endtask

  // The closing packet is recorded in block 0's record: packet, closed flag, event code and the
  // tile message fields that name the band-tile.
  task automatic check_record(int case_index, logic [IJ2_TMSG_W-1:0] msg, int packet);
    logic [127:0] word;
    word = u_mem.backdoor_read_word(SLOT_BASE + (32'(case_index % 4) << SLOT_LOG2) + REC_OFF +
                                    32'd1696);
    check(word[15:0] == 16'(packet) && word[16] && word[22:17] == IJ2_EVC_T2_UNC &&
          word[58:24] == msg[34:0] && word[127:59] == '0, $sformatf(
          "case %0d: closing record %h, expected packet %0d", case_index, word, packet));
  endtask

  // A fault in the middle of a header closes the tile at the same packet in sizing mode, in
  // emit mode and in a replay for a rebuild, whichever run it strikes.
  task automatic run_record_case(int case_index, logic [IJ2_TMSG_W-1:0] msg, int sizes[$]);
    mid_fired = 1'b0;
    if (mid_run == "size") begin
      mid_pending = 1'b1;
      events_expected = 1;
      run_size(case_index, msg, sizes);
      check(mid_fired, $sformatf("case %0d: fault not injected", case_index));
      check_events(case_index);
      check_record(case_index, msg, mid_packet);
      run_emit(case_index, msg, 0);
    end else begin
      run_size(case_index, msg, full_sizes);
      check_events(case_index);
      mid_pending = 1'b1;
      events_expected = 1;
      run_emit(case_index, msg, 1);
      check(mid_fired, $sformatf("case %0d: fault not injected", case_index));
      check(truncated > 0, $sformatf("case %0d: no header bytes before the restart", case_index));
      $display("tb_t2: case %0d restarted packet %0d after %0d header bytes", case_index,
               mid_packet, truncated);
      check_record(case_index, msg, mid_packet);
    end
    check_events(case_index);

    // replay after a reset, marked, so it is not taken for a first run
    reset_unit(case_index);
    replay_valid <= 1'b1;
    replay_slot  <= msg[IJ2_TMSG_SLOT_LSB+:8];
    run_emit(case_index, msg, 0);
    replay_valid <= 1'b0;
    check_events(case_index);
    check_record(case_index, msg, mid_packet);
  endtask

  // run every case of the table
  initial begin
    int fd;
    int case_index, tile_code, width, height, levels, layers, prog, sop, eph, nblocks;
    int expected_size;
    int style;
    int layer_bytes[8];
    string line;
    string cases_file;
    if (!$value$plusargs("cases=%s", cases_file)) cases_file = "cases.txt";
    if ($test$plusargs("dump")) $dumpvars(0, tb_t2);
    cfg_glb[IJ2_GLB_SLOT_BASE_LSB+:32] = SLOT_BASE;
    cfg_glb[IJ2_GLB_SLOT_LOG2_LSB+:5] = SLOT_LOG2;
    cfg_glb[IJ2_GLB_REC_OFF_LSB+:32] = REC_OFF;
    fd = $fopen(cases_file, "r");
    if (fd == 0) begin
      $display("0 passed, 1 failed");
      $fatal(1, "tb_t2: cannot open %s", cases_file);
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    while ($fgets(
        line, fd
    )) begin
      int k, offset, index, layer, res, count, length, last, alloc;
      logic [31:0] record_base;
      logic [127:0] word;
      logic [31:0] crc;
      string text;
      if ($sscanf(
              line,
              "case %d %d %d %d %d %d %d %d %d %d %d",
              case_index,
              tile_code,
              width,
              height,
              levels,
              layers,
              prog,
              sop,
              eph,
              nblocks,
              style
          ) == 11) begin
        automatic logic [IJ2_CFG_W-1:0] cfg = '0;
        packets.delete();
        expected_size = 14;
        layer_bytes = '{0, 0, 0, 0, 0, 0, 0, 0};
        cfg[IJ2_CFG_WIDTH_LSB+:15] = 15'(width);
        cfg[IJ2_CFG_HEIGHT_LSB+:15] = 15'(height);
        cfg[IJ2_CFG_TILE_LSB+:2] = 2'(tile_code);
        cfg[IJ2_CFG_LEVELS_LSB+:3] = 3'(levels);
        cfg[IJ2_CFG_LAYERS_LSB+:4] = 4'(layers);
        cfg[IJ2_CFG_PROG_LSB] = prog[0];
        cfg[IJ2_CFG_SOP_LSB] = sop[0];
        cfg[IJ2_CFG_EPH_LSB] = eph[0];
        cfg[IJ2_CFG_CBS_LSB+:6] = 6'(style);
        cfg_frame[(case_index%2)*IJ2_CFG_W+:IJ2_CFG_W] = cfg;
        pcrd_void_list = '0;
        void_count = 0;
      end else if (line == "voidslot\n") begin
        pcrd_void_list[IJ2_VOID_TILE_LSB+case_index%4] = 1'b1;
        $display("tb_t2: case %0d voids its slot", case_index);
      end else if (line == "slotother\n") begin
        pcrd_void_list[IJ2_VOID_TILE_LSB+(case_index+1)%4] = 1'b1;
        $display("tb_t2: case %0d voids another slot", case_index);
      end else if ($sscanf(line, "voiderr %d %d %d", k, offset, length) == 3) begin
        record_base = SLOT_BASE + (32'(case_index % 4) << SLOT_LOG2) + REC_OFF + (32'(k) << 11);
        void_err_lo.push_back(record_base + 32'(offset));
        void_err_hi.push_back(record_base + 32'(length) - 32'd1);
        $display("tb_t2: case %0d fails the reads of block %0d at offsets %0d to %0d",
                 case_index, k, offset, length - 1);
      end else if ($sscanf(line, "voidother %d %d", k, offset) == 2) begin
        pcrd_void_list[void_count*IJ2_VOID_ENTRY_W+:IJ2_VOID_ENTRY_W] = {
          2'b11, 8'((case_index + 1) % 4), 11'(k), 5'(offset)
        };
        void_count++;
        $display("tb_t2: case %0d lists block %0d of another slot as void", case_index, k);
      end else if ($sscanf(line, "void %d %d %d", k, offset, alloc) == 3) begin
        pcrd_void_list[void_count*IJ2_VOID_ENTRY_W+:IJ2_VOID_ENTRY_W] = {
          alloc[0], 1'b1, 8'(case_index % 4), 11'(k), 5'(offset)
        };
        void_count++;
        $display("tb_t2: case %0d lists block %0d as void, zbp %0d, alloc %0d", case_index, k,
                 offset, alloc);
      end else if ($sscanf(line, "rec %d %d %h", k, offset, word) == 3) begin
        u_mem.backdoor_write_word(
            SLOT_BASE + (32'(case_index % 4) << SLOT_LOG2) + REC_OFF + (32'(k) << 11) + 32'(offset),
            word);
      end else if ($sscanf(
              line, "packet %d %d %d %d %s", index, layer, res, count, text
          ) == 5) begin
        packet_t packet;
        packet.head.delete();
        packet.piece_k.delete();
        packet.piece_off.delete();
        packet.piece_len.delete();
        packet.piece_crc.delete();
        packet.piece_last.delete();
        packet.index = index;
        packet.layer = layer;
        packet.res   = res;
        for (int b = 0; b < count; b++) begin
          packet.head.push_back(byte'(text.substr(2 * b, 2 * b + 1).atohex()));
        end
        expected_size += count;
        layer_bytes[layer] += count;
        packets.push_back(packet);
      end else if ($sscanf(line, "piece %d %d %d %h %d", k, offset, length, crc, last) == 5) begin
        packets[$].piece_k.push_back(k);
        packets[$].piece_off.push_back(offset);
        packets[$].piece_len.push_back(length);
        packets[$].piece_crc.push_back(crc);
        packets[$].piece_last.push_back(last[0]);
        expected_size += length;
        layer_bytes[packets[$].layer] += length;
      end else if ($sscanf(line, "vote %d", vote_packet) == 1) begin
        $display("tb_t2: case %0d breaks the tile message vote as packet %0d starts", case_index,
                 vote_packet);
      end else if ($sscanf(line, "unc %d", unc_packet) == 1) begin
        $display("tb_t2: case %0d corrupts the tag trees as packet %0d starts", case_index,
                 unc_packet);
      end else if ($sscanf(
              line, "rerr %d %d %s %d %d", k, offset, text, fault_res, fault_orient
          ) == 5) begin
        fault_k = k;
        fault_addr = SLOT_BASE + (32'(case_index % 4) << SLOT_LOG2) + REC_OFF + (32'(k) << 11) +
            32'(offset);
        fault_mode = text;
        $display("tb_t2: case %0d loses the record word of block %0d at offset %0d (%s)",
                 case_index, k, offset, text);
      end else if ($sscanf(line, "mid %d %d %s", mid_packet, mid_bytes, text) == 3) begin
        mid_run = text;
        $display("tb_t2: case %0d corrupts the tag trees after %0d bytes of packet %0d (%s mode)",
                 case_index, mid_bytes, mid_packet, text);
      end else if (line == "pad\n") begin
        pad_case = 1'b1;
        cfg_frame[(case_index%2)*IJ2_CFG_W+IJ2_CFG_PAD_LSB] = 1'b1;
        cfg_frame[(case_index%2)*IJ2_CFG_W+IJ2_CFG_RATE_LSB+IJ2_CFG_RATE_W*(layers-1)+:16] = 16'd1000;
        $display("tb_t2: case %0d is padded, so it is sized before it is emitted", case_index);
      end else if (line == "crerr\n" || line == "cwerr\n") begin
        record_fault = line.substr(0, 4);
        $display("tb_t2: case %0d fails the closing record (%s)", case_index, record_fault);
      end else if ($sscanf(line, "serr %d %d %d", k, offset, serr_packet) == 3) begin
        serr_addr = SLOT_BASE + (32'(case_index % 4) << SLOT_LOG2) + REC_OFF + (32'(k) << 11) +
            32'(offset);
        $display("tb_t2: case %0d loses pass %0d of block %0d, read in packet %0d", case_index,
                 (offset - 16) / 16, k, serr_packet);
      end else if ($sscanf(
              line,
              "evfull %d %d %d %d %d %d",
              evfull_k[0],
              evfull_k[1],
              evfull_k[2],
              evfull_k[3],
              evfull_k[4],
              evfull_k[5]
          ) == 6) begin
        evfull_case = 1'b1;
        $display("tb_t2: case %0d loses six allocation words with the event queue held", case_index);
      end else if ($sscanf(line, "seg %d", seg_packet) == 1) begin
        $display("tb_t2: case %0d corrupts the pass lengths in packet %0d", case_index, seg_packet);
      end else if ($sscanf(line, "bounds %d", bounds_packet) == 1) begin
        $display("tb_t2: case %0d breaks two copies of the block bounds of packet %0d", case_index,
                 bounds_packet);
      end else if ($sscanf(line, "flip %d %d", flip_packet, flip_target) == 2) begin
        $display("tb_t2: case %0d flips one copy of voted register %0d in packet %0d", case_index,
                 flip_target, flip_packet);
      end else if ($sscanf(line, "tok %d %d %d", tok_type, tok_packet, tok_nth) == 3) begin
        $display("tb_t2: case %0d breaks the token queue word of token %0d of type %0d in packet %0d",
                 case_index, tok_nth, tok_type, tok_packet);
      end else if ($sscanf(line, "tok %d", tok_type) == 1) begin
        $display("tb_t2: case %0d breaks the token queue word of its %s", case_index,
                 (tok_type == 0) ? "TILE_START" : "TILE_END");
      end else if ($sscanf(line, "size %d %d", layer, length) == 2) begin
        full_sizes.push_back(length);
      end else if ($sscanf(line, "end %d", count) == 1) begin
        automatic logic [IJ2_TMSG_W-1:0] msg = '0;
        automatic int sizes[$];
        msg[IJ2_TMSG_BANK_LSB] = case_index % 2;
        msg[IJ2_TMSG_BAND_LSB+:2] = 2'(case_index % 4);
        msg[IJ2_TMSG_TILE_LSB+:IJ2_TILE_W] = '0;
        msg[IJ2_TMSG_SLOT_LSB+:8] = 8'(case_index % 4);
        msg[IJ2_TMSG_NBLK_LSB+:11] = 11'(nblocks);
        ready_pct = 30 + 20 * (case_index % 4);
        $display("tb_t2: case %0d, %0dx%0d, %0d levels, %0d layers, %s%s, %0d blocks, %0d packets",
                 case_index, width, height, levels, layers, prog ? "RPCL" : "LRCP",
                 style ? ", one segment per pass" : "", nblocks, count);
        begin
          automatic int cumulative = 14;
          for (int l = 0; l < layers; l++) begin
            cumulative += layer_bytes[l];
            sizes.push_back(cumulative);
          end
          check(cumulative == expected_size, "layer sizes add up to the tile-part");
        end

        padded_size = expected_size;
        if (mid_run == "") begin
          automatic int lost_before = int'(dut.u_event.u_queue.ev_lost_q);
          // emit mode, then sizing mode
          arm_fault(1'b1);
          arm_corner(case_index, 1'b1);
          run_emit(case_index, msg, (unc_packet >= 0 || seg_packet >= 0 || serr_packet >= 0 ||
                                     tok_packet >= 0) ? 1 : 0);
          check_flip(case_index);
          if (evfull_case) begin
            check(int'(dut.u_event.u_queue.ev_lost_q) - lost_before == 2, $sformatf(
                  "case %0d: %0d events lost to the full queue, expected 2", case_index,
                  int'(dut.u_event.u_queue.ev_lost_q) - lost_before));
            ev_ready <= 1'b1;
          end
          u_mem.clear_errors();
          arm_fault(1'b0);
          arm_corner(case_index, 1'b0);
          if (full_sizes.size() > 0) run_size(case_index, msg, full_sizes);
          else run_size(case_index, msg, sizes);
          check_flip(case_index);
          check_events(case_index);
        end else begin
          run_record_case(case_index, msg, sizes);
        end

        // reset in the middle of the tile, then the whole tile again
        if (case_index % 3 == 1 && fault_mode == "" && unc_packet < 0 && vote_packet < 0 &&
            mid_run == "" && seg_packet < 0 && bounds_packet < 0 && flip_packet < 0 &&
            record_fault == "" && serr_packet < 0 && !evfull_case && tok_packet < 0) begin
          msg[IJ2_TMSG_MODE_LSB] = IJ2_TMSG_EMIT;
          send_tile(msg);
          repeat ($urandom_range(10, 800)) @(posedge clk);
          $display("tb_t2: case %0d reset in state %0d", case_index, dut.state_q);
          reset_unit(case_index);
          send_tile(msg);
          while (tokens.size() == 0 || tk_type(tokens[$]) != IJ2_TK_TILE_END) @(posedge clk);
          check_tile(case_index, msg);
          tokens.delete();
          check(events == 0, $sformatf("case %0d: %0d events after reset", case_index, events));
        end
        fault_mode  = "";
        void_err_lo.delete();
        void_err_hi.delete();
        unc_packet  = -1;
        vote_packet = -1;
        mid_packet  = -1;
        mid_run     = "";
        seg_packet  = -1;
        serr_packet = -1;
        record_fault = "";
        pad_case = 1'b0;
        evfull_case = 1'b0;
        bounds_packet = -1;
        flip_packet = -1;
        tok_type = -1;
        tok_packet = -1;
        tok_nth = 0;
        code_expected = '0;
        full_sizes.delete();
      end
    end
    $fclose(fd);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_t2 failed");
    $finish;
  end

endmodule
