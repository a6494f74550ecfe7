// Netlist dump window

module ij2_x_dump;

  longint from_cycle;
  longint to_cycle;
  string file_name;

  // open the dump and hold it off until the window
  initial begin
    if (!$value$plusargs("XDUMP_FROM=%d", from_cycle)) from_cycle = 0;
    if (!$value$plusargs("XDUMP_TO=%d", to_cycle)) to_cycle = from_cycle + 400;
    if (!$value$plusargs("XDUMP_FILE=%s", file_name)) file_name = "x_dump.vcd";
    $dumpfile(file_name);
    $dumpvars(1, tb_top.u_dut);
    $dumpoff;
  end

  // dump the top level of the flat netlist inside the window
  always @(posedge tb_top.clk) begin
    if (tb_top.cycle == from_cycle) begin
      $display("x dump: on at cycle %0d", tb_top.cycle);
      $dumpon;
    end
    if (tb_top.cycle == to_cycle) begin
      $display("x dump: off at cycle %0d", tb_top.cycle);
      $dumpoff;
      $dumpflush;
    end
  end

endmodule

bind tb_top ij2_x_dump u_x_dump ();
