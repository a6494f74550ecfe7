// External memory write path

module ij2_mem_wr #(
    parameter NCLIENT = 14,
    parameter ID_W    = 4,
    parameter ADDR_W  = 32,
    parameter DATA_W  = 128,
    parameter LEN_W   = 4,
    parameter ORDER_DEPTH = 16
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        wr_credit_ok,
    output wire                        wr_issue,
    output wire                        wr_done,
    input  wire [         NCLIENT-1:0] cl_aw_valid,
    output wire [         NCLIENT-1:0] cl_aw_ready,
    input  wire [  NCLIENT*ADDR_W-1:0] cl_aw_addr,
    input  wire [   NCLIENT*LEN_W-1:0] cl_aw_len,
    input  wire [         NCLIENT-1:0] cl_w_valid,
    output wire [         NCLIENT-1:0] cl_w_ready,
    input  wire [  NCLIENT*DATA_W-1:0] cl_w_data,
    input  wire [NCLIENT*DATA_W/8-1:0] cl_w_strb,
    output wire [         NCLIENT-1:0] cl_b_valid,
    output wire                        mem_b_err,
    output wire [            ID_W-1:0] m_axi_awid,
    output wire [          ADDR_W-1:0] m_axi_awaddr,
    output wire [                 7:0] m_axi_awlen,
    output wire                        m_axi_awvalid,
    input  wire                        m_axi_awready,
    output wire [          DATA_W-1:0] m_axi_wdata,
    output wire [        DATA_W/8-1:0] m_axi_wstrb,
    output wire                        m_axi_wlast,
    output wire                        m_axi_wvalid,
    input  wire                        m_axi_wready,
    input  wire [            ID_W-1:0] m_axi_bid,
    input  wire [                 1:0] m_axi_bresp,
    input  wire                        m_axi_bvalid,
    output wire                        m_axi_bready,
    output wire                        vote_err
);

  localparam STRB_W = DATA_W / 8;
  localparam REQ_W = LEN_W + ADDR_W;
  localparam SLICE_W = ID_W + REQ_W;
  localparam ORDER_W = ID_W + LEN_W;
  localparam BEAT_W = 1 + STRB_W + DATA_W;
  localparam [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam [1:0] AXI_RESP_DECERR = 2'b11;

  wire                            wr_slice_ready;
  wire                            wr_order_ready;
  wire                            wr_req_err;
  wire    [             ID_W-1:0] wr_sel_id;
  wire    [           ADDR_W-1:0] wr_sel_addr;
  wire    [            LEN_W-1:0] wr_sel_len;
  wire    [          SLICE_W-1:0] wr_slice_out;

  wire                            wr_order_valid;
  wire    [          ORDER_W-1:0] wr_order_head;
  wire    [             ID_W-1:0] wr_cur_id;
  wire    [            LEN_W-1:0] wr_cur_len;
  wire    [            LEN_W-1:0] wr_beat_q;
  wire                            wr_beat_ready;
  reg                             wr_beat_valid;
  reg     [           DATA_W-1:0] wr_beat_data;
  reg     [           STRB_W-1:0] wr_beat_strb;
  wire                            wr_beat_last;
  wire                            wr_beat_fire;
  wire    [           BEAT_W-1:0] wr_w_slice_out;
  reg     [          NCLIENT-1:0] wr_w_ready;

  wire                            wr_live_q;
  wire                            wr_fire;
  reg     [          NCLIENT-1:0] wr_route_d;
  wire                            wr_err_d;
  wire    [          NCLIENT-1:0] wr_b_valid_q;
  wire                            wr_b_err_q;
  wire                            wr_route_err;

  localparam PTR_W = $clog2(ORDER_DEPTH);
  localparam CTL_W = ORDER_DEPTH * ORDER_W + 3 * PTR_W + 1 + LEN_W;

  wire    [ORDER_DEPTH*ORDER_W-1:0] order_store_q;
  reg     [ORDER_DEPTH*ORDER_W-1:0] order_store_d;
  wire    [            PTR_W-1:0] order_wr_q;
  reg     [            PTR_W-1:0] order_wr_d;
  wire    [            PTR_W-1:0] order_rd_q;
  reg     [            PTR_W-1:0] order_rd_d;
  wire    [              PTR_W:0] order_count_q;
  reg     [              PTR_W:0] order_count_d;
  wire                            order_pop;
  reg     [            LEN_W-1:0] wr_beat_d;
  wire                            order_vote_err;
  wire                            w_slice_cor;
  wire                            w_slice_ready;
  wire                            w_stage_valid_q;
  wire    [           BEAT_W-1:0] w_stage_beat_q;
  wire                            w_stage_err;

  integer                         client;

  // take client requests and pick one
  ij2_mem_req #(
      .NCLIENT(NCLIENT),
      .ID_W   (ID_W),
      .ADDR_W (ADDR_W),
      .LEN_W  (LEN_W)
  ) u_req (
      .clk     (clk),
      .rst_n   (rst_n),
      .cl_valid(cl_aw_valid),
      .cl_ready(cl_aw_ready),
      .cl_addr (cl_aw_addr),
      .cl_len  (cl_aw_len),
      .enable  (wr_slice_ready & wr_order_ready & wr_credit_ok),
      .issue   (wr_issue),
      .sel_id  (wr_sel_id),
      .sel_addr(wr_sel_addr),
      .sel_len (wr_sel_len),
      .err     (wr_req_err)
  );

  // register the AW channel
  wire aw_slice_err;

  ij2_mem_slice #(
      .WIDTH(SLICE_W)
  ) u_aw_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_issue),
      .in_ready (wr_slice_ready),
      .in_data  ({wr_sel_id, wr_sel_len, wr_sel_addr}),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data (wr_slice_out),
      .err      (aw_slice_err)
  );

  assign m_axi_awid   = wr_slice_out[SLICE_W-1-:ID_W];
  assign m_axi_awlen  = {{(8 - LEN_W) {1'b0}}, wr_slice_out[ADDR_W+:LEN_W]};
  assign m_axi_awaddr = wr_slice_out[ADDR_W-1:0];

  // hold the order queue and the responses off until the first edge after reset
  ij2_live u_live (
      .clk  (clk),
      .rst_n(rst_n),
      .live (wr_live_q)
  );

  // keep the AW order for the W channel
  assign wr_order_ready = wr_live_q & (order_count_q != ORDER_DEPTH[PTR_W:0]);
  assign wr_order_valid = (order_count_q != {(PTR_W + 1) {1'b0}});

  // Select entries with a loop and not an indexed part-select, which would read undefined bits
  // for a pointer past the last entry and leave them in the proofs' model.
  integer entry;
  integer write_entry;
  reg [ORDER_W-1:0] order_head;
  always @* begin
    order_head = {ORDER_W{1'b0}};
    for (entry = 0; entry < ORDER_DEPTH; entry = entry + 1) begin
      if (order_rd_q == entry[PTR_W-1:0]) begin
        order_head = order_store_q[entry*ORDER_W+:ORDER_W];
      end
    end
  end

  assign wr_order_head = order_head;
  assign order_pop = wr_beat_fire & wr_beat_last;

  always @* begin
    order_store_d = order_store_q;
    order_wr_d = order_wr_q;
    order_rd_d = order_rd_q;
    order_count_d = order_count_q;
    for (write_entry = 0; write_entry < ORDER_DEPTH; write_entry = write_entry + 1) begin
      if (wr_issue && order_wr_q == write_entry[PTR_W-1:0]) begin
        order_store_d[write_entry*ORDER_W+:ORDER_W] = {wr_sel_id, wr_sel_len};
      end
    end
    if (wr_issue) begin
      order_wr_d = order_wr_q + 1'b1;
    end
    if (order_pop) begin
      order_rd_d = order_rd_q + 1'b1;
    end
    if (wr_issue && !order_pop) begin
      order_count_d = order_count_q + 1'b1;
    end else if (order_pop && !wr_issue) begin
      order_count_d = order_count_q - 1'b1;
    end
  end

  assign wr_cur_id  = wr_order_head[ORDER_W-1-:ID_W];
  assign wr_cur_len = wr_order_head[LEN_W-1:0];

  // stream the oldest burst's beats
  always @(*) begin
    wr_beat_valid = 1'b0;
    wr_beat_data  = {DATA_W{1'b0}};
    wr_beat_strb  = {STRB_W{1'b0}};
    for (client = 0; client < NCLIENT; client = client + 1) begin
      wr_w_ready[client] = wr_order_valid && (wr_cur_id == client[ID_W-1:0]) && wr_beat_ready;
      if (wr_order_valid && (wr_cur_id == client[ID_W-1:0])) begin
        wr_beat_valid = cl_w_valid[client];
        wr_beat_data  = cl_w_data[client*DATA_W+:DATA_W];
        wr_beat_strb  = cl_w_strb[client*STRB_W+:STRB_W];
      end
    end
  end

  assign cl_w_ready   = wr_w_ready;
  assign wr_beat_last = (wr_beat_q == wr_cur_len);
  assign wr_beat_fire = wr_beat_valid & wr_beat_ready;

  always @* begin
    wr_beat_d = wr_beat_q;
    if (wr_beat_fire) begin
      wr_beat_d = wr_beat_last ? {LEN_W{1'b0}} : wr_beat_q + 1'b1;
    end
  end

  // Vote the order queue and the beat count bitwise. Each entry holds itself through its own
  // feedback, so a flipped copy is outvoted in the next cycle, and a flip in the order once sent
  // the beats of one client's burst under another client's ID.
  ij2_vote_bit #(
      .WIDTH(CTL_W)
  ) u_ctl (
      .clk(clk),
      .rst_n(rst_n),
      .d({order_store_d, order_wr_d, order_rd_d, order_count_d, wr_beat_d}),
      .q({order_store_q, order_wr_q, order_rd_q, order_count_q, wr_beat_q}),
      .err(order_vote_err)
  );

  assign vote_err = order_vote_err | aw_slice_err | w_slice_cor | w_stage_err | wr_route_err |
      wr_req_err;

  // The beat is taken into a stage ahead of the slice, so the long wires from the clients end in
  // flops and the slice's encoder starts from a register. The stage has no check bits, so it is
  // voted, and it holds its beat until the slice takes it. It loads whenever it has room, valid
  // beat or not, so that the late client valid steers only the stage's valid flag.
  assign wr_beat_ready = wr_live_q & (~w_stage_valid_q | w_slice_ready);

  ij2_vote_bit #(
      .WIDTH(1 + BEAT_W)
  ) u_w_stage (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({wr_beat_fire | (w_stage_valid_q & ~w_slice_ready),
              wr_beat_ready ? {wr_beat_last, wr_beat_strb, wr_beat_data} : w_stage_beat_q}),
      .q    ({w_stage_valid_q, w_stage_beat_q}),
      .err  (w_stage_err)
  );

  // Register the W channel. The slice corrects a flipped data, strobe or last bit, and a word
  // with two flips goes out as read.
  ij2_reg_slice #(
      .WIDTH(BEAT_W)
  ) u_w_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_stage_valid_q),
      .in_ready (w_slice_ready),
      .in_data  (w_stage_beat_q),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data (wr_w_slice_out),
      .err_cor  (w_slice_cor),
      .err_unc  ()
  );

  assign m_axi_wlast = wr_w_slice_out[BEAT_W-1];
  assign m_axi_wstrb = wr_w_slice_out[DATA_W+:STRB_W];
  assign m_axi_wdata = wr_w_slice_out[DATA_W-1:0];

  // route write responses by ID
  assign m_axi_bready = wr_live_q;
  assign wr_fire = m_axi_bvalid & wr_live_q;

  always @(*) begin
    for (client = 0; client < NCLIENT; client = client + 1) begin
      wr_route_d[client] = wr_fire && (m_axi_bid == client[ID_W-1:0]);
    end
  end

  assign wr_err_d = wr_fire & ((m_axi_bresp == AXI_RESP_SLVERR) | (m_axi_bresp == AXI_RESP_DECERR));

  // vote the response routing
  ij2_vote_bit #(
      .WIDTH(NCLIENT + 1)
  ) u_route (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({wr_route_d, wr_err_d}),
      .q    ({wr_b_valid_q, wr_b_err_q}),
      .err  (wr_route_err)
  );

  assign wr_done = wr_fire;
  assign cl_b_valid = wr_b_valid_q;
  assign mem_b_err = wr_b_err_q;

endmodule
