// Netlist run stop

module ij2_netlist_stop;

  localparam int ERROR_LIMIT = 100;

  // End the run once the memory port has gone unknown. The checker reports an unknown handshake
  // in every cycle, and without this stop the run goes on to the wall-time limit of an hour.
  always @(posedge tb_top.clk) begin
    if (tb_top.u_chk_axi.protocol_errors >= ERROR_LIMIT) begin
      $fatal(1, "netlist stop: %0d protocol errors on m_axi at cycle %0d", ERROR_LIMIT, tb_top.cycle);
    end
  end

endmodule

bind tb_top ij2_netlist_stop u_netlist_stop ();
