// External memory read path

module ij2_mem_rd #(
    parameter NCLIENT = 14,
    parameter ID_W    = 4,
    parameter ADDR_W  = 32,
    parameter DATA_W  = 128,
    parameter LEN_W   = 4
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      rd_credit_ok,
    output wire                      rd_issue,
    output wire                      rd_done,
    input  wire [       NCLIENT-1:0] cl_ar_valid,
    output wire [       NCLIENT-1:0] cl_ar_ready,
    input  wire [NCLIENT*ADDR_W-1:0] cl_ar_addr,
    input  wire [ NCLIENT*LEN_W-1:0] cl_ar_len,
    output wire [       NCLIENT-1:0] cl_r_valid,
    output wire [        DATA_W-1:0] mem_r_data,
    output wire                      mem_r_last,
    output wire                      mem_r_err,
    output wire [          ID_W-1:0] m_axi_arid,
    output wire [        ADDR_W-1:0] m_axi_araddr,
    output wire [               7:0] m_axi_arlen,
    output wire                      m_axi_arvalid,
    input  wire                      m_axi_arready,
    input  wire [          ID_W-1:0] m_axi_rid,
    input  wire [        DATA_W-1:0] m_axi_rdata,
    input  wire [               1:0] m_axi_rresp,
    input  wire                      m_axi_rlast,
    input  wire                      m_axi_ruser,
    input  wire                      m_axi_rvalid,
    output wire                      vote_err
);

  localparam REQ_W = ID_W + LEN_W + ADDR_W;
  localparam [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam [1:0] AXI_RESP_DECERR = 2'b11;

  wire    [NCLIENT-1:0] rd_grant;
  wire                  rd_slice_ready;
  reg     [   ID_W-1:0] rd_sel_id;
  reg     [ ADDR_W-1:0] rd_sel_addr;
  reg     [  LEN_W-1:0] rd_sel_len;
  wire    [  REQ_W-1:0] rd_slice_out;

  reg     [NCLIENT-1:0] rd_r_valid_q;
  reg     [ DATA_W-1:0] rd_r_data_q;
  reg                   rd_r_last_q;
  reg                   rd_r_err_q;

  integer               client;

  // pick a reader
  ij2_mem_arb #(
      .N(NCLIENT)
  ) u_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (cl_ar_valid),
      .enable(rd_slice_ready & rd_credit_ok),
      .grant (rd_grant)
  );

  assign cl_ar_ready = rd_grant;
  assign rd_issue = |rd_grant;

  // select the granted request
  always @(*) begin
    rd_sel_id   = {ID_W{1'b0}};
    rd_sel_addr = {ADDR_W{1'b0}};
    rd_sel_len  = {LEN_W{1'b0}};
    for (client = 0; client < NCLIENT; client = client + 1) begin
      if (rd_grant[client]) begin
        rd_sel_id   = rd_sel_id | client[ID_W-1:0];
        rd_sel_addr = rd_sel_addr | cl_ar_addr[client*ADDR_W+:ADDR_W];
        rd_sel_len  = rd_sel_len | cl_ar_len[client*LEN_W+:LEN_W];
      end
    end
  end

  // register the AR channel
  ij2_mem_slice #(
      .WIDTH(REQ_W)
  ) u_ar_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_issue),
      .in_ready (rd_slice_ready),
      .in_data  ({rd_sel_id, rd_sel_len, rd_sel_addr}),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data (rd_slice_out),
      .err      (vote_err)
  );

  assign m_axi_arid   = rd_slice_out[REQ_W-1-:ID_W];
  assign m_axi_arlen  = {{(8 - LEN_W) {1'b0}}, rd_slice_out[ADDR_W+:LEN_W]};
  assign m_axi_araddr = rd_slice_out[ADDR_W-1:0];

  // route read beats by ID
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_r_valid_q <= {NCLIENT{1'b0}};
      rd_r_last_q  <= 1'b0;
      rd_r_err_q   <= 1'b0;
    end else begin
      for (client = 0; client < NCLIENT; client = client + 1) begin
        rd_r_valid_q[client] <= m_axi_rvalid && (m_axi_rid == client[ID_W-1:0]);
      end
      rd_r_last_q <= m_axi_rvalid & m_axi_rlast;
      rd_r_err_q  <= m_axi_rvalid & ((m_axi_rresp == AXI_RESP_SLVERR) |
            (m_axi_rresp == AXI_RESP_DECERR) | m_axi_ruser);
    end
  end

  always @(posedge clk) begin
    if (m_axi_rvalid) begin
      rd_r_data_q <= m_axi_rdata;
    end
  end

  assign rd_done = m_axi_rvalid & m_axi_rlast;
  assign cl_r_valid = rd_r_valid_q;
  assign mem_r_data = rd_r_data_q;
  assign mem_r_last = rd_r_last_q;
  assign mem_r_err = rd_r_err_q;

endmodule
