// Port slice test

module tb_port_slice;

  localparam int WIDTH = 8;
  localparam int RANDOM_WORDS = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic err_cor;

  int passed = 0;
  int failed = 0;
  int cor_pulses = 0;

  // words handed over and taken, in order
  logic [WIDTH-1:0] sent[$];
  logic [WIDTH-1:0] taken[$];
  logic [WIDTH-1:0] offer[$];

  ij2_port_slice #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .err_cor(err_cor)
  );

  task automatic expect_true(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("tb_port_slice: FAILED %s", what);
    end
  endtask

  // Record both handshakes as the neighbours see them, and let the source move on
  always @(posedge clk) begin
    if (err_cor) cor_pulses++;
    if (rst_n && in_valid && in_ready) begin
      sent.push_back(in_data);
      void'(offer.pop_front());
    end
    if (rst_n && out_valid && out_ready) taken.push_back(out_data);
  end

  // offer the head word, held until taken
  always @(negedge clk) begin
    in_valid = offer.size() != 0;
    in_data  = offer.size() != 0 ? offer[0] : '0;
  end

  // flip one copy of a port flag between edges, so it lasts one cycle
  task automatic flip_port(bit ready_flag, int copy);
    int position;
    position = ready_flag ? 1 : 0;
    case (copy)
      0: u_dut.u_port.copy_a_q[position] = ~u_dut.u_port.copy_a_q[position];
      1: u_dut.u_port.copy_b_q[position] = ~u_dut.u_port.copy_b_q[position];
      default: u_dut.u_port.copy_c_q[position] = ~u_dut.u_port.copy_c_q[position];
    endcase
  endtask

  // Every word offered must come out once, in order, and match what the source handed over
  task automatic check_stream(logic [WIDTH-1:0] expected[$], string what);
    int first;
    first = -1;
    for (int i = 0; first < 0 && i < expected.size(); i++)
      if (i >= taken.size() || i >= sent.size() || taken[i] != expected[i] || sent[i] != expected[i]) first = i;
    if (first < 0 && (taken.size() != expected.size() || sent.size() != expected.size())) first = expected.size();
    if (first >= 0) begin
      $display("tb_port_slice: %s: %0d words offered, %0d handed over, %0d taken", what, expected.size(),
               sent.size(), taken.size());
      if (first < expected.size() && first < taken.size())
        $display("tb_port_slice: %s: word %0d offered %02x, taken %02x", what, first, expected[first],
                 taken[first]);
    end
    expect_true(first < 0, {what, ": every word once and in order"});
  endtask

  task automatic clear();
    sent.delete();
    taken.delete();
    offer.delete();
  endtask

  // Words 1 and 2 fill the slice while the sink waits, and word 3 waits at the input. A flipped
  // ready copy must not let word 3 in over word 2.
  task automatic test_full(int copy);
    int pulses;
    $display("tb_port_slice: full slice, ready copy %0d flipped", copy);
    clear();
    out_ready = 1'b0;
    offer = '{8'h01, 8'h02, 8'h03};
    repeat (4) @(negedge clk);
    expect_true(!in_ready && sent.size() == 2 && offer.size() == 1, "slice full, word 3 waiting");
    pulses = cor_pulses;
    flip_port(1'b1, copy);
    #0.1;
    expect_true(!in_ready, "ready stays low after the flip");
    repeat (2) @(negedge clk);
    expect_true(cor_pulses == pulses + 1, "the flip is counted once");
    out_ready = 1'b1;
    repeat (6) @(negedge clk);
    check_stream('{8'h01, 8'h02, 8'h03}, "full slice");
  endtask

  // An empty slice with the sink ready. A flipped valid copy must not show the old main word.
  task automatic test_empty(int copy);
    int pulses;
    $display("tb_port_slice: empty slice, valid copy %0d flipped", copy);
    clear();
    out_ready = 1'b1;
    offer = '{8'h11};
    repeat (4) @(negedge clk);
    expect_true(!out_valid && taken.size() == 1, "slice empty after one word");
    pulses = cor_pulses;
    flip_port(1'b0, copy);
    #0.1;
    expect_true(!out_valid, "valid stays low after the flip");
    repeat (2) @(negedge clk);
    expect_true(cor_pulses == pulses + 1, "the flip is counted once");
    offer = '{8'h12};
    repeat (4) @(negedge clk);
    check_stream('{8'h11, 8'h12}, "empty slice");
  endtask

  // Random traffic on both sides, with a flip of a random port copy every few cycles
  task automatic test_random();
    int flips;
    int pulses;
    logic [WIDTH-1:0] expected[$];
    $display("tb_port_slice: %0d words of random traffic with port flag flips", RANDOM_WORDS);
    clear();
    for (int i = 0; i < RANDOM_WORDS; i++) begin
      offer.push_back(WIDTH'($urandom));
      expected.push_back(offer[i]);
    end
    flips = 0;
    pulses = cor_pulses;
    while (offer.size() != 0 || out_valid) begin
      @(negedge clk);
      out_ready = ($urandom % 100) < 60;
      if ($urandom % 7 == 0) begin
        flip_port(1'($urandom), $urandom % 3);
        flips++;
      end
    end
    repeat (2) @(negedge clk);
    check_stream(expected, "random traffic");
    expect_true(cor_pulses - pulses == flips, $sformatf("%0d flips counted as %0d", flips, cor_pulses - pulses));
  endtask

  initial begin
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    repeat (2) @(negedge clk);
    expect_true(!in_ready && !out_valid && !err_cor, "reset state");
    rst_n = 1'b1;
    @(negedge clk);
    for (int copy = 0; copy < 3; copy++) begin
      test_full(copy);
      test_empty(copy);
    end
    test_random();
    $display("tb_port_slice: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_port_slice failed");
    $finish;
  end

  initial begin
    #200000;
    $fatal(1, "tb_port_slice: watchdog expired");
  end

endmodule
