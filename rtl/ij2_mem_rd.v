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
    output wire                      m_axi_rready,
    output wire                      vote_err
);

  localparam REQ_W = LEN_W + ADDR_W;
  localparam SLICE_W = ID_W + REQ_W;
  localparam [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam [1:0] AXI_RESP_DECERR = 2'b11;

  wire                        rd_slice_ready;
  wire                        rd_slice_err;
  wire                        rd_req_err;
  wire    [         ID_W-1:0] rd_sel_id;
  wire    [       ADDR_W-1:0] rd_sel_addr;
  wire    [        LEN_W-1:0] rd_sel_len;
  wire    [      SLICE_W-1:0] rd_slice_out;

  wire                        rd_live_q;
  wire                        rd_fire;
  reg     [      NCLIENT-1:0] rd_route_d;
  wire                        rd_last_d;
  wire                        rd_err_d;
  wire    [      NCLIENT-1:0] rd_r_valid_q;
  wire                        rd_r_last_q;
  wire                        rd_r_err_q;
  wire                        rd_route_err;
  reg     [       DATA_W-1:0] rd_r_data_q;

  integer                     client;

  // take client requests and pick one
  ij2_mem_req #(
      .NCLIENT(NCLIENT),
      .ID_W   (ID_W),
      .ADDR_W (ADDR_W),
      .LEN_W  (LEN_W)
  ) u_req (
      .clk     (clk),
      .rst_n   (rst_n),
      .cl_valid(cl_ar_valid),
      .cl_ready(cl_ar_ready),
      .cl_addr (cl_ar_addr),
      .cl_len  (cl_ar_len),
      .enable  (rd_slice_ready & rd_credit_ok),
      .issue   (rd_issue),
      .sel_id  (rd_sel_id),
      .sel_addr(rd_sel_addr),
      .sel_len (rd_sel_len),
      .err     (rd_req_err)
  );

  // register the AR channel
  ij2_mem_slice #(
      .WIDTH(SLICE_W)
  ) u_ar_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_issue),
      .in_ready (rd_slice_ready),
      .in_data  ({rd_sel_id, rd_sel_len, rd_sel_addr}),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data (rd_slice_out),
      .err      (rd_slice_err)
  );

  assign m_axi_arid   = rd_slice_out[SLICE_W-1-:ID_W];
  assign m_axi_arlen  = {{(8 - LEN_W) {1'b0}}, rd_slice_out[ADDR_W+:LEN_W]};
  assign m_axi_araddr = rd_slice_out[ADDR_W-1:0];

  // Take read beats from the first edge after reset. Every client reserved room for its
  // beats before it asked, so a beat is never refused after that.
  ij2_live u_live (
      .clk  (clk),
      .rst_n(rst_n),
      .live (rd_live_q)
  );

  assign m_axi_rready = rd_live_q;
  assign rd_fire = m_axi_rvalid & rd_live_q;

  // route read beats by ID
  always @(*) begin
    for (client = 0; client < NCLIENT; client = client + 1) begin
      rd_route_d[client] = rd_fire && (m_axi_rid == client[ID_W-1:0]);
    end
  end

  assign rd_last_d = rd_fire & m_axi_rlast;
  assign rd_err_d  = rd_fire & ((m_axi_rresp == AXI_RESP_SLVERR) |
      (m_axi_rresp == AXI_RESP_DECERR) | m_axi_ruser);

  // Vote the routing flags, because one flipped bit hands a beat to the wrong client. The data
  // stays single, since every client checks what it reads.
  ij2_vote_bit #(
      .WIDTH(NCLIENT + 2)
  ) u_route (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({rd_route_d, rd_last_d, rd_err_d}),
      .q    ({rd_r_valid_q, rd_r_last_q, rd_r_err_q}),
      .err  (rd_route_err)
  );

  always @(posedge clk) begin
    if (rd_fire) begin
      rd_r_data_q <= m_axi_rdata;
    end
  end

  assign rd_done = rd_fire & m_axi_rlast;
  assign cl_r_valid = rd_r_valid_q;
  assign mem_r_data = rd_r_data_q;
  assign mem_r_last = rd_r_last_q;
  assign mem_r_err = rd_r_err_q;
  assign vote_err = rd_slice_err | rd_route_err | rd_req_err;

endmodule
