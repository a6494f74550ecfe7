// Client request slices and arbiter

module ij2_mem_req #(
    parameter NCLIENT = 14,
    parameter ID_W    = 4,
    parameter ADDR_W  = 32,
    parameter LEN_W   = 4
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [       NCLIENT-1:0] cl_valid,
    output wire [       NCLIENT-1:0] cl_ready,
    input  wire [NCLIENT*ADDR_W-1:0] cl_addr,
    input  wire [ NCLIENT*LEN_W-1:0] cl_len,
    input  wire                      enable,
    output wire                      issue,
    output reg  [          ID_W-1:0] sel_id,
    output reg  [        ADDR_W-1:0] sel_addr,
    output reg  [         LEN_W-1:0] sel_len,
    output wire                      err
);

  localparam REQ_W = LEN_W + ADDR_W;

  wire [      NCLIENT-1:0] req_valid;
  wire [NCLIENT*REQ_W-1:0] req_data;
  wire [      NCLIENT-1:0] req_err;
  wire [      NCLIENT-1:0] grant;

  integer                  client;
  genvar                   index;

  // Register every client's request ahead of the arbiter, so that arbitration starts from
  // flops. The slices are voted because a flipped address or length would misdirect a burst.
  generate
    for (index = 0; index < NCLIENT; index = index + 1) begin : g_request
      ij2_mem_slice #(
          .WIDTH(REQ_W)
      ) u_request (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (cl_valid[index]),
          .in_ready (cl_ready[index]),
          .in_data  ({cl_len[index*LEN_W+:LEN_W], cl_addr[index*ADDR_W+:ADDR_W]}),
          .out_valid(req_valid[index]),
          .out_ready(grant[index]),
          .out_data (req_data[index*REQ_W+:REQ_W]),
          .err      (req_err[index])
      );
    end
  endgenerate

  // pick a client
  ij2_mem_arb #(
      .N(NCLIENT)
  ) u_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (req_valid),
      .enable(enable),
      .grant (grant)
  );

  assign issue = |grant;
  assign err = |req_err;

  // select the granted request
  always @(*) begin
    sel_id   = {ID_W{1'b0}};
    sel_addr = {ADDR_W{1'b0}};
    sel_len  = {LEN_W{1'b0}};
    for (client = 0; client < NCLIENT; client = client + 1) begin
      if (grant[client]) begin
        sel_id   = sel_id | client[ID_W-1:0];
        sel_addr = sel_addr | req_data[client*REQ_W+:ADDR_W];
        sel_len  = sel_len | req_data[client*REQ_W+ADDR_W+:LEN_W];
      end
    end
  end

endmodule
