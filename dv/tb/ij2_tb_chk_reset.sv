// Port state around reset

module ij2_tb_chk_reset (
    input logic       clk,
    input logic       rst_n,
    input logic       s_axil_awready,
    input logic       s_axil_wready,
    input logic       s_axil_bvalid,
    input logic       s_axil_arready,
    input logic       s_axil_rvalid,
    input logic [3:0] s_pix_tready,
    input logic       m_axi_awvalid,
    input logic       m_axi_wvalid,
    input logic       m_axi_arvalid,
    input logic       m_axi_rready,
    input logic       m_axi_bready,
    input logic       m_cs_tvalid
);
  import ij2_tb_pkg::*;

  localparam int SYNC_EDGES = 2;

  // rising edges since rst_n was last seen high, 0 while in reset
  int edges = 0;
  logic [14:0] outputs;

  assign outputs = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    s_pix_tready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_arvalid,
    m_axi_rready,
    m_axi_bready,
    m_cs_tvalid
  };

  // Check that nothing moves during reset and the synchronizer's edges
  always @(posedge clk) begin
    if (!rst_n) edges = 0;
    else if (edges < 1000) edges++;
    if (armed && edges <= SYNC_EDGES && outputs !== '0)
      fail("reset", $sformatf("port outputs %b not low at edge %0d of reset release", outputs, edges));
    // The port slices' readies rise on the first edge after the synchronizer lets go.
    if (edges > SYNC_EDGES + 1 && {m_axi_rready, m_axi_bready} !== 2'b11)
      fail("reset", $sformatf("rready or bready low at edge %0d after reset", edges));
  end
endmodule
