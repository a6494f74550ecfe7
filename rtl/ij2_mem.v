// External memory AXI4 master

`include "ij2_widths.vh"

module ij2_mem #(
    parameter NCLIENT         = 14,
    parameter MAX_OUTSTANDING = 16
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [    NCLIENT-1:0] cl_ar_valid,
    output wire [    NCLIENT-1:0] cl_ar_ready,
    input  wire [NCLIENT*`IJ2_ADDR_W-1:0] cl_ar_addr,
    input  wire [NCLIENT*`IJ2_LEN_W-1:0] cl_ar_len,
    output wire [    NCLIENT-1:0] cl_r_valid,
    output wire [`IJ2_DATA_W-1:0] mem_r_data,
    output wire                   mem_r_last,
    output wire                   mem_r_err,
    input  wire [    NCLIENT-1:0] cl_aw_valid,
    output wire [    NCLIENT-1:0] cl_aw_ready,
    input  wire [NCLIENT*`IJ2_ADDR_W-1:0] cl_aw_addr,
    input  wire [NCLIENT*`IJ2_LEN_W-1:0] cl_aw_len,
    input  wire [    NCLIENT-1:0] cl_w_valid,
    output wire [    NCLIENT-1:0] cl_w_ready,
    input  wire [NCLIENT*`IJ2_DATA_W-1:0] cl_w_data,
    input  wire [NCLIENT*`IJ2_STRB_W-1:0] cl_w_strb,
    // The burst length taken with AW places wlast, so that a faulty client
    // cannot break an AXI burst. The bound checker compares cl_w_last.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    NCLIENT-1:0] cl_w_last,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [    NCLIENT-1:0] cl_b_valid,
    output wire                   mem_b_err,
    output wire [`IJ2_AXI_ID_W-1:0] m_axi_awid,
    output wire [`IJ2_ADDR_W-1:0] m_axi_awaddr,
    output wire [`IJ2_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [`IJ2_AXI_SIZE_W-1:0] m_axi_awsize,
    output wire [`IJ2_AXI_BURST_W-1:0] m_axi_awburst,
    output wire [`IJ2_AXI_CACHE_W-1:0] m_axi_awcache,
    output wire [`IJ2_AXI_PROT_W-1:0] m_axi_awprot,
    output wire                   m_axi_awvalid,
    input  wire                   m_axi_awready,
    output wire [`IJ2_DATA_W-1:0] m_axi_wdata,
    output wire [`IJ2_STRB_W-1:0] m_axi_wstrb,
    output wire                   m_axi_wlast,
    output wire                   m_axi_wvalid,
    input  wire                   m_axi_wready,
    input  wire [`IJ2_AXI_ID_W-1:0] m_axi_bid,
    input  wire [`IJ2_AXI_RESP_W-1:0] m_axi_bresp,
    input  wire                   m_axi_bvalid,
    output wire                   m_axi_bready,
    output wire [`IJ2_AXI_ID_W-1:0] m_axi_arid,
    output wire [`IJ2_ADDR_W-1:0] m_axi_araddr,
    output wire [`IJ2_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [`IJ2_AXI_SIZE_W-1:0] m_axi_arsize,
    output wire [`IJ2_AXI_BURST_W-1:0] m_axi_arburst,
    output wire [`IJ2_AXI_CACHE_W-1:0] m_axi_arcache,
    output wire [`IJ2_AXI_PROT_W-1:0] m_axi_arprot,
    output wire                   m_axi_arvalid,
    input  wire                   m_axi_arready,
    input  wire [`IJ2_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`IJ2_DATA_W-1:0] m_axi_rdata,
    input  wire [`IJ2_AXI_RESP_W-1:0] m_axi_rresp,
    input  wire                   m_axi_rlast,
    input  wire [`IJ2_AXI_USER_W-1:0] m_axi_ruser,
    input  wire                   m_axi_rvalid,
    output wire                   m_axi_rready,

    // corrected voted copies
    output wire                   vote_err
);

  localparam ID_W = 4;
  localparam ADDR_W = 32;
  localparam DATA_W = 128;
  localparam LEN_W = 4;
  localparam CNT_W = $clog2(MAX_OUTSTANDING + 1);
  localparam [CNT_W-1:0] CNT_MAX = MAX_OUTSTANDING[CNT_W-1:0];
  localparam [CNT_W-1:0] CNT_LAST = CNT_MAX - 1'b1;

  // fixed burst attributes: 16-byte beats, INCR, normal non-cacheable bufferable
  localparam [2:0] AXI_SIZE_16B = 3'd4;
  localparam [1:0] AXI_BURST_INCR = 2'b01;
  localparam [3:0] AXI_CACHE = 4'b0011;
  localparam [2:0] AXI_PROT = 3'b000;

  wire [CNT_W-1:0] mem_outstanding_q;
  wire             mem_last_to_write_q;
  reg  [CNT_W-1:0] mem_outstanding_d;
  reg              mem_last_to_write_d;
  wire             credit_vote_err;
  wire             wr_vote_err;
  wire             rd_vote_err;
  wire             mem_rd_credit_ok;
  wire             mem_wr_credit_ok;
  wire             mem_rd_issue;
  wire             mem_rd_done;
  wire             mem_wr_issue;
  wire             mem_wr_done;
  wire             mem_last_credit;

  // Both directions share one credit pool. The last credit alternates
  // between them so that neither ready depends on the other side's valid.
  assign mem_last_credit = (mem_outstanding_q == CNT_LAST);
  assign mem_rd_credit_ok = (mem_outstanding_q < CNT_LAST) |
      (mem_last_credit & ~mem_last_to_write_q);
  assign mem_wr_credit_ok = (mem_outstanding_q < CNT_LAST) |
      (mem_last_credit & mem_last_to_write_q);

  // count bursts from grant to last response
  always @* begin
    mem_outstanding_d = mem_outstanding_q
        + {{(CNT_W - 1) {1'b0}}, mem_rd_issue}
        + {{(CNT_W - 1) {1'b0}}, mem_wr_issue}
        - {{(CNT_W - 1) {1'b0}}, mem_rd_done}
        - {{(CNT_W - 1) {1'b0}}, mem_wr_done};
    mem_last_to_write_d = mem_last_to_write_q;
    if (mem_last_credit && mem_rd_issue) begin
      mem_last_to_write_d = 1'b1;
    end else if (mem_last_credit && mem_wr_issue) begin
      mem_last_to_write_d = 1'b0;
    end
  end

  ij2_vote_bit #(
      .WIDTH(CNT_W + 1)
  ) u_credit (
      .clk(clk),
      .rst_n(rst_n),
      .d({mem_outstanding_d, mem_last_to_write_d}),
      .q({mem_outstanding_q, mem_last_to_write_q}),
      .err(credit_vote_err)
  );

  // report corrected copies to the dispatcher, which counts them
  reg vote_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vote_err_q <= 1'b0;
    end else begin
      vote_err_q <= credit_vote_err | wr_vote_err | rd_vote_err;
    end
  end

  assign vote_err = vote_err_q;

  ij2_mem_rd #(
      .NCLIENT(NCLIENT),
      .ID_W   (ID_W),
      .ADDR_W (ADDR_W),
      .DATA_W (DATA_W),
      .LEN_W  (LEN_W)
  ) u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_credit_ok (mem_rd_credit_ok),
      .rd_issue     (mem_rd_issue),
      .rd_done      (mem_rd_done),
      .cl_ar_valid  (cl_ar_valid),
      .cl_ar_ready  (cl_ar_ready),
      .cl_ar_addr   (cl_ar_addr),
      .cl_ar_len    (cl_ar_len),
      .cl_r_valid   (cl_r_valid),
      .mem_r_data   (mem_r_data),
      .mem_r_last   (mem_r_last),
      .mem_r_err    (mem_r_err),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_ruser  (m_axi_ruser[0]),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .vote_err     (rd_vote_err)
  );

  ij2_mem_wr #(
      .NCLIENT    (NCLIENT),
      .ID_W       (ID_W),
      .ADDR_W     (ADDR_W),
      .DATA_W     (DATA_W),
      .LEN_W      (LEN_W),
      .ORDER_DEPTH(MAX_OUTSTANDING)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_credit_ok (mem_wr_credit_ok),
      .wr_issue     (mem_wr_issue),
      .wr_done      (mem_wr_done),
      .cl_aw_valid  (cl_aw_valid),
      .cl_aw_ready  (cl_aw_ready),
      .cl_aw_addr   (cl_aw_addr),
      .cl_aw_len    (cl_aw_len),
      .cl_w_valid   (cl_w_valid),
      .cl_w_ready   (cl_w_ready),
      .cl_w_data    (cl_w_data),
      .cl_w_strb    (cl_w_strb),
      .cl_b_valid   (cl_b_valid),
      .mem_b_err    (mem_b_err),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .vote_err     (wr_vote_err)
  );

  // constant attributes
  assign m_axi_arsize  = AXI_SIZE_16B;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arcache = AXI_CACHE;
  assign m_axi_arprot  = AXI_PROT;
  assign m_axi_awsize  = AXI_SIZE_16B;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = AXI_CACHE;
  assign m_axi_awprot  = AXI_PROT;

endmodule
