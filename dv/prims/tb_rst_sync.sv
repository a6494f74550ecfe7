// Reset synchronizer test

module tb_rst_sync;

  localparam int RUN_FLIPS = 100;

  logic clk = 1'b0;
  logic rst_n_in = 1'b0;
  logic rst_n_out;
  always #5 clk = ~clk;

  int passed = 0;
  int failed = 0;
  int low_samples = 0;

  ij2_rst_sync u_dut (
      .clk(clk),
      .rst_n_in(rst_n_in),
      .rst_n_out(rst_n_out)
  );

  task automatic expect_true(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("tb_rst_sync: FAILED %s", what);
    end
  endtask

  // flip one stage of one chain between edges
  task automatic flip_stage(int copy, int stage);
    case (copy)
      0: u_dut.copy_a_q[stage] = ~u_dut.copy_a_q[stage];
      1: u_dut.copy_b_q[stage] = ~u_dut.copy_b_q[stage];
      default: u_dut.copy_c_q[stage] = ~u_dut.copy_c_q[stage];
    endcase
  endtask

  // The output is sampled just after every edge and between edges, so a pulse of any length shows
  always @(clk) begin
    #1;
    if (rst_n_in && !rst_n_out) low_samples++;
  end

  // Reset asserts at once and releases on the second edge after rst_n
  task automatic test_release();
    $display("tb_rst_sync: assertion and release");
    @(negedge clk);
    #2;
    rst_n_in = 1'b0;
    #1;
    expect_true(!rst_n_out, "asserted without a clock edge");
    @(negedge clk);
    rst_n_in = 1'b1;
    @(posedge clk);
    #1;
    expect_true(!rst_n_out, "held low after the first edge");
    @(posedge clk);
    #1;
    expect_true(rst_n_out, "released on the second edge");
    @(negedge clk);
    low_samples = 0;
  endtask

  // One flip of any stage of any chain must leave the output high
  task automatic test_flips();
    $display("tb_rst_sync: one flip of every stage of every chain");
    for (int copy = 0; copy < 3; copy++) begin
      for (int stage = 0; stage < 2; stage++) begin
        repeat (3) @(negedge clk);
        flip_stage(copy, stage);
        repeat (4) @(negedge clk);
        expect_true(low_samples == 0, $sformatf("chain %0d stage %0d flipped, output low in %0d samples", copy,
                                               stage, low_samples));
        low_samples = 0;
      end
    end
  endtask

  // Random flips of single stages. A first-stage flip passes to the second stage, so the next
  // flip comes three cycles later or more.
  task automatic test_random();
    $display("tb_rst_sync: %0d random single flips", RUN_FLIPS);
    for (int i = 0; i < RUN_FLIPS; i++) begin
      repeat (3 + $urandom % 4) @(negedge clk);
      flip_stage($urandom % 3, $urandom % 2);
    end
    repeat (3) @(negedge clk);
    expect_true(low_samples == 0, $sformatf("output low in %0d samples", low_samples));
  endtask

  initial begin
    repeat (2) @(negedge clk);
    expect_true(!rst_n_out, "low in reset");
    rst_n_in = 1'b1;
    repeat (3) @(negedge clk);
    expect_true(rst_n_out, "released");
    test_release();
    test_flips();
    test_random();
    $display("tb_rst_sync: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_rst_sync failed");
    $finish;
  end

  initial begin
    #100000;
    $fatal(1, "tb_rst_sync: watchdog expired");
  end

endmodule
