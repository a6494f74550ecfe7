// Iisalmi-J2K top-level testbench

`ifdef IJ2_TB_LOOPBACK
`define IJ2_TB_DUT ij2_tb_loopback
`else
`define IJ2_TB_DUT ij2_top
`endif

module tb_top;
  import ij2_tb_pkg::*;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle = 0;
  longint max_cycles = 20_000_000;

  always #1.111 clk = ~clk;
  always @(posedge clk) cycle++;
  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  // host port
  logic [11:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [11:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic irq;

  // pixel inputs
  logic [3:0] s_pix_tvalid;
  logic [3:0] s_pix_tready;
  logic [63:0] s_pix_tdata;
  logic [3:0] s_pix_tuser;
  logic [3:0] s_pix_tlast;

  // memory port
  logic [3:0] m_axi_awid;
  logic [31:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_arid;
  logic [31:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [3:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic [0:0] m_axi_ruser;
  logic m_axi_rvalid;
  logic m_axi_rready;

  // codestream output
  logic [63:0] m_cs_tdata;
  logic [7:0] m_cs_tkeep;
  logic m_cs_tlast;
  logic [1:0] m_cs_tdest;
  logic m_cs_tvalid;
  logic m_cs_tready;

  `IJ2_TB_DUT u_dut (.*);

  ij2_tb_host u_host (
      .clk(clk),
      .rst_n(rst_n),
      .awaddr(s_axil_awaddr),
      .awprot(s_axil_awprot),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wdata(s_axil_wdata),
      .wstrb(s_axil_wstrb),
      .wvalid(s_axil_wvalid),
      .wready(s_axil_wready),
      .bresp(s_axil_bresp),
      .bvalid(s_axil_bvalid),
      .bready(s_axil_bready),
      .araddr(s_axil_araddr),
      .arprot(s_axil_arprot),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rdata(s_axil_rdata),
      .rresp(s_axil_rresp),
      .rvalid(s_axil_rvalid),
      .rready(s_axil_rready),
      .irq(irq)
  );

  ij2_tb_sensor #(.BAND(0)) u_sensor0 (
      .clk(clk),
      .rst_n(rst_n),
      .tvalid(s_pix_tvalid[0]),
      .tready(s_pix_tready[0]),
      .tdata(s_pix_tdata[15:0]),
      .tuser(s_pix_tuser[0]),
      .tlast(s_pix_tlast[0])
  );

  ij2_tb_sensor #(.BAND(1)) u_sensor1 (
      .clk(clk),
      .rst_n(rst_n),
      .tvalid(s_pix_tvalid[1]),
      .tready(s_pix_tready[1]),
      .tdata(s_pix_tdata[31:16]),
      .tuser(s_pix_tuser[1]),
      .tlast(s_pix_tlast[1])
  );

  ij2_tb_sensor #(.BAND(2)) u_sensor2 (
      .clk(clk),
      .rst_n(rst_n),
      .tvalid(s_pix_tvalid[2]),
      .tready(s_pix_tready[2]),
      .tdata(s_pix_tdata[47:32]),
      .tuser(s_pix_tuser[2]),
      .tlast(s_pix_tlast[2])
  );

  ij2_tb_sensor #(.BAND(3)) u_sensor3 (
      .clk(clk),
      .rst_n(rst_n),
      .tvalid(s_pix_tvalid[3]),
      .tready(s_pix_tready[3]),
      .tdata(s_pix_tdata[63:48]),
      .tuser(s_pix_tuser[3]),
      .tlast(s_pix_tlast[3])
  );

  ij2_tb_sink u_sink (
      .clk(clk),
      .rst_n(rst_n),
      .tdata(m_cs_tdata),
      .tkeep(m_cs_tkeep),
      .tlast(m_cs_tlast),
      .tdest(m_cs_tdest),
      .tvalid(m_cs_tvalid),
      .tready(m_cs_tready)
  );

`ifdef IJ2_TB_NO_MEM
  // Answer nothing; the loopback stand-in never uses memory
  assign m_axi_awready = 1'b0;
  assign m_axi_wready = 1'b0;
  assign m_axi_bid = '0;
  assign m_axi_bresp = '0;
  assign m_axi_bvalid = 1'b0;
  assign m_axi_arready = 1'b0;
  assign m_axi_rid = '0;
  assign m_axi_rdata = '0;
  assign m_axi_rresp = '0;
  assign m_axi_rlast = 1'b0;
  assign m_axi_ruser = '0;
  assign m_axi_rvalid = 1'b0;
`else
  ij2_axi_mem u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awid(m_axi_awid),
      .s_axi_awaddr(m_axi_awaddr),
      .s_axi_awlen(m_axi_awlen),
      .s_axi_awsize(m_axi_awsize),
      .s_axi_awburst(m_axi_awburst),
      .s_axi_awvalid(m_axi_awvalid),
      .s_axi_awready(m_axi_awready),
      .s_axi_wdata(m_axi_wdata),
      .s_axi_wstrb(m_axi_wstrb),
      .s_axi_wlast(m_axi_wlast),
      .s_axi_wvalid(m_axi_wvalid),
      .s_axi_wready(m_axi_wready),
      .s_axi_bid(m_axi_bid),
      .s_axi_bresp(m_axi_bresp),
      .s_axi_bvalid(m_axi_bvalid),
      .s_axi_bready(m_axi_bready),
      .s_axi_arid(m_axi_arid),
      .s_axi_araddr(m_axi_araddr),
      .s_axi_arlen(m_axi_arlen),
      .s_axi_arsize(m_axi_arsize),
      .s_axi_arburst(m_axi_arburst),
      .s_axi_arvalid(m_axi_arvalid),
      .s_axi_arready(m_axi_arready),
      .s_axi_rid(m_axi_rid),
      .s_axi_rdata(m_axi_rdata),
      .s_axi_rresp(m_axi_rresp),
      .s_axi_rlast(m_axi_rlast),
      .s_axi_ruser(m_axi_ruser),
      .s_axi_rvalid(m_axi_rvalid),
      .s_axi_rready(m_axi_rready)
  );

  ij2_tb_chk_areas u_chk_areas (
      .clk(clk),
      .rst_n(rst_n),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready)
  );

  ij2_axi_chk #(.NAME("m_axi")) u_chk_axi (
      .clk(clk),
      .rst_n(rst_n),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready)
  );
`endif

  // handshake checkers on every top-level port
  ij2_tb_chk_axil u_chk_axil (
      .clk(clk),
      .rst_n(rst_n),
      .awaddr(s_axil_awaddr),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wdata(s_axil_wdata),
      .wstrb(s_axil_wstrb),
      .wvalid(s_axil_wvalid),
      .wready(s_axil_wready),
      .bresp(s_axil_bresp),
      .bvalid(s_axil_bvalid),
      .bready(s_axil_bready),
      .araddr(s_axil_araddr),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rdata(s_axil_rdata),
      .rresp(s_axil_rresp),
      .rvalid(s_axil_rvalid),
      .rready(s_axil_rready)
  );

  for (genvar band = 0; band < 4; band++) begin : g_pix_chk
    ij2_tb_chk_stream #(
        .DATA_W(16),
        .SIDE_W(2),
        .PACKETS(0),
        .NAME("pix")
    ) u_chk (
        .clk(clk),
        .rst_n(rst_n),
        .tvalid(s_pix_tvalid[band]),
        .tready(s_pix_tready[band]),
        .tdata(s_pix_tdata[16*band+:16]),
        .tside({s_pix_tuser[band], s_pix_tlast[band]}),
        .tdest(2'(band))
    );
  end

  ij2_tb_chk_stream #(
      .DATA_W(72),
      .SIDE_W(1),
      .PACKETS(1),
      .NAME("cs")
  ) u_chk_cs (
      .clk(clk),
      .rst_n(rst_n),
      .tvalid(m_cs_tvalid),
      .tready(m_cs_tready),
      .tdata({m_cs_tkeep, m_cs_tdata}),
      .tside(m_cs_tlast),
      .tdest(m_cs_tdest)
  );

  ij2_tb_chk_reset u_chk_reset (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awready(s_axil_awready),
      .s_axil_wready(s_axil_wready),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rvalid(s_axil_rvalid),
      .s_pix_tready(s_pix_tready),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_bready(m_axi_bready),
      .m_cs_tvalid(m_cs_tvalid)
  );

  ij2_tb_upset_injector u_upset (.clk(clk));

  // Stop a hung run
  always @(posedge clk) begin
    if (cycle == max_cycles) begin
      fail("watchdog", $sformatf("no end after %0d cycles", max_cycles));
      finish_run();
    end
    if (cycle % 200_000 == 0 && cycle != 0)
      note("tb", $sformatf("cycle %0d, %0d codestreams, samples %0d %0d %0d %0d", cycle, u_sink.streams_total,
                           u_sensor0.samples_sent, u_sensor1.samples_sent, u_sensor2.samples_sent,
                           u_sensor3.samples_sent));
  end

`ifdef IJ2_TB_NETLIST
  `include "netlist_flips.svh"
`elsif IJ2_TB_LOOPBACK
`else
  // Hold the block's reset net high until just before reset is asserted. A random start can
  // leave the synchronizer low, and the simulator clears an asynchronous-reset flop only on a
  // falling edge, where the silicon clears it at the level.
  initial begin
    force u_dut.rst_sync_n = 1'b1;
    #0.4 release u_dut.rst_sync_n;
  end
`endif
  `include "tb_top_seq.svh"
endmodule
