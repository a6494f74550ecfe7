// Watchdog counter against a plain counter

module tb_disp_timer;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic load = 1'b0;
  logic [31:0] load_value = '0;
  logic tick = 1'b0;
  logic zero;
  logic err;
  longint unsigned reference;
  int errors = 0;
  int checks = 0;
  int zeros = 0;
  logic [31:0] edge_values[10] = '{0, 1, 255, 256, 257, 511, 65535, 65536, 65791, 32'h0001_0100};

  always #1 clk = ~clk;

  ij2_disp_timer u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .load(load),
      .load_value(load_value),
      .tick(tick),
      .zero(zero),
      .err(err)
  );

  // compare the zero flag with a plain count every cycle
  always @(posedge clk) begin
    if (rst_n) begin
      checks++;
      if (zero !== (reference == 0)) begin
        errors++;
        if (errors < 10) $display("tb_disp_timer: ERROR at %0t, zero %b, count %0d", $time, zero, reference);
      end
      if (zero) zeros++;
      if (load) reference = load_value;
      else if (tick && reference != 0) reference = reference - 1;
    end
  end

  // load a value, then tick at random until it reaches zero
  task automatic run_count(input logic [31:0] value, input int tick_pct);
    @(negedge clk);
    load = 1'b1;
    load_value = value;
    @(negedge clk);
    load = 1'b0;
    while (reference != 0) begin
      tick = ($urandom_range(99) < tick_pct);
      @(negedge clk);
    end
    tick = 1'b1;
    repeat (3) @(negedge clk);
    tick = 1'b0;
  endtask

  initial begin
    reference = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    $display("tb_disp_timer: segment edges");
    foreach (edge_values[i]) run_count(edge_values[i], 100);

    $display("tb_disp_timer: random values and gaps");
    repeat (200) run_count($urandom_range(3000), $urandom_range(30, 100));

    $display("tb_disp_timer: loads in mid-count");
    repeat (300) begin
      @(negedge clk);
      load = ($urandom_range(99) < 2);
      load_value = $urandom_range(70000);
      tick = ($urandom_range(99) < 90);
    end
    load = 1'b0;
    tick = 1'b0;

    $display("tb_disp_timer: %0d cycles checked, %0d with zero", checks, zeros);
    if (errors == 0 && zeros > 0) $display("tb_disp_timer: 1 passed, 0 failed");
    else $display("tb_disp_timer: 0 passed, 1 failed");
    $finish;
  end

endmodule
