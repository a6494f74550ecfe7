// Reorder buffer proof harness

module ij2_disp_rob_prop (
    input wire        clk,
    input wire        rst_n,
    input wire        in_valid,
    input wire [80:0] in_data,
    input wire        out_ready,
    input wire        pick
);

  `include "ij2_defs.vh"

  localparam ENTRY_W = 81;
  localparam CODE_W = ENTRY_W + 8;
  localparam DEPTH = IJ2_ROB_DEPTH;
  localparam NWORD = DEPTH / 2;
  localparam PTR_W = IJ2_JOBID_W;
  localparam HELD_W = $clog2(DEPTH + 1);
  localparam WAIT_MAX = 2;
  localparam KEY_DESC_W = IJ2_DESC_BLK_LSB + IJ2_DESC_BLK_W;
  localparam KEY_W = KEY_DESC_W + 1;
  localparam KEY_CODE_W = KEY_W + $clog2(KEY_W + $clog2(KEY_W) + 1) + 1;
  localparam SLOT_W = CODE_W + KEY_CODE_W;

  wire               in_ready;
  wire               out_valid;
  wire [ENTRY_W-1:0] out_data;
  wire               out_unc;
  wire               out_key_lost;
  wire               err_cor;
  wire               vote_err;
  wire [ HELD_W-1:0] held;
  reg                started_q = 1'b0;

  ij2_disp_rob u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .out_unc  (out_unc),
      .out_key_lost(out_key_lost),
      .err_cor  (err_cor),
      .vote_err (vote_err)
  );

  ij2_fv_queue #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH),
      .EAGER(0)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_fire  (in_valid & in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_fire (out_valid & out_ready),
      .out_data (out_data),
      .pick     (pick),
      .held_q   (held)
  );

  // start in reset
  always @(posedge clk) started_q <= 1'b1;

  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // The buffer takes no entry in the first cycle after reset.
  wire out_of_reset_q;

  ij2_live u_out_of_reset (
      .clk(clk),
      .rst_n(rst_n),
      .live(out_of_reset_q)
  );

  // count cycles without an entry at the head
  reg [1:0] wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= 2'd0;
    end else if (held != 0 && !out_valid) begin
      wait_q <= wait_q + 2'd1;
    end else begin
      wait_q <= 2'd0;
    end
  end

  // ready with room, no upset flags, bounded wait
  always @(*) begin
    if (!rst_n) begin
      assert (!in_ready);
    end else begin
      assert (in_ready == (out_of_reset_q && held < DEPTH));
      assert (!out_valid || !out_unc);
      assert (!out_valid || !out_key_lost);
      assert (!err_cor);
      assert (!vote_err);
      assert (wait_q <= WAIT_MAX);
    end
  end

  // shadow copies of every entry and every written word
  reg  [  ENTRY_W-1:0] shadow_q     [0:DEPTH-1];
  reg  [ 2*SLOT_W-1:0] ram_shadow_q [0:NWORD-1];
  reg  [    NWORD-1:0] written_q;
  wire [   SLOT_W-1:0] entry_code   [0:DEPTH-1];
  genvar entry;

  always @(posedge clk) begin
    if (in_valid && in_ready) begin
      shadow_q[u_dut.tail_q] <= in_data;
    end
    if (u_dut.pend_valid_q) begin
      ram_shadow_q[u_dut.pend_word_q] <= u_dut.pend_data_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= {NWORD{1'b0}};
    end else if (u_dut.pend_valid_q) begin
      written_q[u_dut.pend_word_q] <= 1'b1;
    end
  end

  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_code
      // code word of each entry, as the registers hold it
      ij2_secded_enc #(
          .DATA_W(ENTRY_W)
      ) u_entry_enc (
          .data(shadow_q[entry]),
          .code(entry_code[entry][CODE_W-1:0])
      );

      ij2_secded_enc #(
          .DATA_W(KEY_W)
      ) u_entry_key_enc (
          .data({shadow_q[entry][ENTRY_W-1], shadow_q[entry][KEY_DESC_W-1:0]}),
          .code(entry_code[entry][SLOT_W-1:CODE_W])
      );
    end
  endgenerate

`ifdef COVER
  // reach the longest wait, a full buffer and both read-ahead words
  always @(*) begin
    if (rst_n) begin
      cover (wait_q == WAIT_MAX);
      cover (held == DEPTH && out_valid && out_ready);
      cover (u_dut.held_valid_q == 2'b11);
    end
  end

`endif
  // Auxiliary invariants. Each one holds in every reachable state, and together they make the
  // properties above inductive, so the proof needs no bound.
  reg [PTR_W-1:0] index;
  reg [PTR_W-1:0] offset;
  reg             present;
  reg             complete;
  reg [PTR_W-2:0] word;
  integer         slot;

  always @(*) begin
    if (rst_n) begin
      // check the pointers and voted copies
      assert (u_dut.live_q == out_of_reset_q);
      assert (u_dut.u_ctl.copy_a_q == u_dut.u_ctl.copy_b_q);
      assert (u_dut.u_ctl.copy_a_q == u_dut.u_ctl.copy_c_q);
      assert (u_dut.count_q == held);
      assert (u_dut.tail_q == u_dut.head_q + u_dut.count_q[PTR_W-1:0]);
      if (u_dut.pend_valid_q) begin
        assert (!u_dut.tail_q[0]);
        assert (u_dut.pend_word_q == u_dut.tail_q[PTR_W-1:1] - 1'b1);
        assert (u_dut.count_q != 0);
      end
      if (u_dut.read_valid_q) begin
        assert (written_q[u_dut.read_word_q]);
        assert (!(u_dut.pend_valid_q && u_dut.pend_word_q == u_dut.read_word_q));
        assert (u_dut.u_ram.g_array.rdata_q == u_dut.u_ram.g_array.mem_q[u_dut.read_word_q]);
        assert (u_dut.u_key_ram.g_array.rdata_q ==
                u_dut.u_key_ram.g_array.mem_q[u_dut.read_word_q]);
      end

      // check the wait against the read of the head word
      if (held != 0 && !out_valid) begin
        if (u_dut.read_valid_q && u_dut.read_word_q == u_dut.head_word) begin
          assert (wait_q <= 2'd1);
        end else begin
          assert (u_dut.head_stored && !u_dut.head_held && !u_dut.pend_valid_q);
          assert (wait_q == 2'd0);
        end
      end

      // check the tagged word against its shadow entry
      if (u_queue.tracking_q) begin
        assert (shadow_q[u_dut.head_q + u_queue.ahead_q[PTR_W-1:0]] == u_queue.tag_data_q);
      end

      // check every written word and every held read-ahead word
      for (slot = 0; slot < NWORD; slot = slot + 1) begin
        if (written_q[slot]) begin
          assert (u_dut.u_ram.g_array.mem_q[slot] ==
                  {ram_shadow_q[slot][SLOT_W+:CODE_W], ram_shadow_q[slot][0+:CODE_W]});
          assert (u_dut.u_key_ram.g_array.mem_q[slot] ==
                  {ram_shadow_q[slot][SLOT_W+CODE_W+:KEY_CODE_W], ram_shadow_q[slot][CODE_W+:KEY_CODE_W]});
        end
      end
      for (slot = 0; slot < 2; slot = slot + 1) begin
        if (u_dut.held_valid_q[slot]) begin
          word = u_dut.held_word_q[slot];
          offset = {word, 1'b1} - u_dut.head_q;
          assert (word[0] == slot[0]);
          assert ({1'b0, offset} < u_dut.count_q);
          assert (written_q[word]);
          assert (!(u_dut.pend_valid_q && u_dut.pend_word_q == word));
          assert (u_dut.held_data_q[slot] == ram_shadow_q[word]);
        end
      end

      // check every entry present against its shadow copy
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        index = slot[PTR_W-1:0];
        word = index[PTR_W-1:1];
        offset = index - u_dut.head_q;
        present = {1'b0, offset} < u_dut.count_q;
        complete = !(u_dut.tail_q[0] && index == u_dut.tail_q - 1'b1);
        if (present && !complete) begin
          assert (u_dut.even_q == entry_code[slot]);
        end
        if (present && u_dut.pend_valid_q && u_dut.pend_word_q == word) begin
          assert (u_dut.pend_data_q[index[0]*SLOT_W+:SLOT_W] == entry_code[slot]);
        end
        if (present && complete && !(u_dut.pend_valid_q && u_dut.pend_word_q == word)) begin
          assert (written_q[word]);
          assert (ram_shadow_q[word][index[0]*SLOT_W+:SLOT_W] == entry_code[slot]);
        end
      end
    end
  end

endmodule
