// Memory master proof harness

module ij2_mem_prop #(
    parameter NCLIENT         = 3,
    parameter MAX_OUTSTANDING = 4
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [    NCLIENT-1:0] cl_ar_valid,
    input wire [ NCLIENT*32-1:0] cl_ar_addr,
    input wire [  NCLIENT*4-1:0] cl_ar_len,
    input wire [    NCLIENT-1:0] cl_aw_valid,
    input wire [ NCLIENT*32-1:0] cl_aw_addr,
    input wire [  NCLIENT*4-1:0] cl_aw_len,
    input wire [    NCLIENT-1:0] cl_w_valid,
    input wire [NCLIENT*128-1:0] cl_w_data,
    input wire [ NCLIENT*16-1:0] cl_w_strb,
    input wire [    NCLIENT-1:0] cl_w_last,
    input wire                   m_axi_awready,
    input wire                   m_axi_wready,
    input wire [            3:0] m_axi_bid,
    input wire [            1:0] m_axi_bresp,
    input wire                   m_axi_bvalid,
    input wire                   m_axi_arready,
    input wire [            3:0] m_axi_rid,
    input wire [          127:0] m_axi_rdata,
    input wire [            1:0] m_axi_rresp,
    input wire                   m_axi_rlast,
    input wire [            0:0] m_axi_ruser,
    input wire                   m_axi_rvalid,
    input wire                   pick_ar,
    input wire                   pick_aw,
    input wire                   pick_w,
    input wire [    NCLIENT-1:0] pick_ar_client,
    input wire [    NCLIENT-1:0] pick_aw_client
);

  localparam CNT_W = $clog2(MAX_OUTSTANDING + 1) + 1;
  localparam CLIENT_W = $clog2(NCLIENT);
  localparam ORDER_W = $clog2(MAX_OUTSTANDING);
  localparam REQ_W = 4 + 4 + 32;
  localparam CLIENT_REQ_W = 4 + 32;
  localparam BEAT_W = 1 + 16 + 128;

  // Tie all but two data and two strobe bits of each client low in the beats task. The routing and
  // the slice treat every data bit alike, and the SECDED coder and the coded slice have proofs of
  // their own, so the order and last checks lose nothing while the check-bit logic shrinks.
`ifdef CHECK_BEATS
  wire [NCLIENT*128-1:0] w_data = cl_w_data & {NCLIENT{128'h3}};
  wire [ NCLIENT*16-1:0] w_strb = cl_w_strb & {NCLIENT{16'h3}};
`else
  wire [NCLIENT*128-1:0] w_data = cl_w_data;
  wire [ NCLIENT*16-1:0] w_strb = cl_w_strb;
`endif

  wire [    NCLIENT-1:0] cl_ar_ready;
  wire [    NCLIENT-1:0] cl_r_valid;
  wire [          127:0] mem_r_data;
  wire                   mem_r_last;
  wire                   mem_r_err;
  wire [    NCLIENT-1:0] cl_aw_ready;
  wire [    NCLIENT-1:0] cl_w_ready;
  wire [    NCLIENT-1:0] cl_b_valid;
  wire                   mem_b_err;
  wire [            3:0] m_axi_awid;
  wire [           31:0] m_axi_awaddr;
  wire [            7:0] m_axi_awlen;
  wire [            2:0] m_axi_awsize;
  wire [            1:0] m_axi_awburst;
  wire [            3:0] m_axi_awcache;
  wire [            2:0] m_axi_awprot;
  wire                   m_axi_awvalid;
  wire [          127:0] m_axi_wdata;
  wire [           15:0] m_axi_wstrb;
  wire                   m_axi_wlast;
  wire                   m_axi_wvalid;
  wire                   m_axi_bready;
  wire [            3:0] m_axi_arid;
  wire [           31:0] m_axi_araddr;
  wire [            7:0] m_axi_arlen;
  wire [            2:0] m_axi_arsize;
  wire [            1:0] m_axi_arburst;
  wire [            3:0] m_axi_arcache;
  wire [            2:0] m_axi_arprot;
  wire                   m_axi_arvalid;
  wire                   m_axi_rready;

  ij2_mem #(
      .NCLIENT        (NCLIENT),
      .MAX_OUTSTANDING(MAX_OUTSTANDING)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cl_ar_valid  (cl_ar_valid),
      .cl_ar_ready  (cl_ar_ready),
      .cl_ar_addr   (cl_ar_addr),
      .cl_ar_len    (cl_ar_len),
      .cl_r_valid   (cl_r_valid),
      .mem_r_data   (mem_r_data),
      .mem_r_last   (mem_r_last),
      .mem_r_err    (mem_r_err),
      .cl_aw_valid  (cl_aw_valid),
      .cl_aw_ready  (cl_aw_ready),
      .cl_aw_addr   (cl_aw_addr),
      .cl_aw_len    (cl_aw_len),
      .cl_w_valid   (cl_w_valid),
      .cl_w_ready   (cl_w_ready),
      .cl_w_data    (w_data),
      .cl_w_strb    (w_strb),
      .cl_w_last    (cl_w_last),
      .cl_b_valid   (cl_b_valid),
      .mem_b_err    (mem_b_err),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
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
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_ruser  (m_axi_ruser),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .vote_err     ()
  );

  reg                    started_q = 1'b0;
  reg                    live_q;
  wire [    NCLIENT-1:0] ar_grant;
  wire [    NCLIENT-1:0] aw_grant;
  reg  [      CNT_W-1:0] granted_q;
  reg  [      CNT_W-1:0] rd_open_q      [0:NCLIENT-1];
  reg  [      CNT_W-1:0] wr_open_q      [0:NCLIENT-1];
  reg  [      CNT_W-1:0] wr_unanswered_q;
  reg  [      CNT_W-1:0] axi_open_q;
  reg                    r_seen_q;
  reg  [            3:0] r_id_q;
  reg  [          127:0] r_data_q;
  reg                    r_last_q;
  reg                    r_err_q;
  reg                    b_seen_q;
  reg  [            3:0] b_id_q;
  reg                    b_err_q;
  reg  [   CLIENT_W-1:0] order_client_q [0:MAX_OUTSTANDING-1];
  reg  [            3:0] order_len_q    [0:MAX_OUTSTANDING-1];
  reg  [    ORDER_W-1:0] order_head_q;
  reg  [    ORDER_W-1:0] order_tail_q;
  reg  [      CNT_W-1:0] order_count_q;
  reg  [            3:0] beat_q;
  reg  [   CLIENT_W-1:0] ar_client;
  reg  [   CLIENT_W-1:0] aw_client;
  reg  [      REQ_W-1:0] ar_granted;
  reg  [      REQ_W-1:0] aw_granted;
  reg  [     BEAT_W-1:0] w_taken;
  reg                    w_fire;
  wire                   ar_fire;
  wire                   aw_fire;
  wire                   r_fire;
  wire                   b_fire;
  wire                   r_done;
  wire                   w_done;
  wire                   r_error;
  wire                   b_error;
  wire [   CLIENT_W-1:0] head_client;
  wire [            3:0] head_len;
  wire [            1:0] ar_held;
  wire [            1:0] aw_held;
  wire [            1:0] w_held;
  integer                client;

  // Grants are taken behind the client request slices. The requests task proves those slices
  // on their own, so the other tasks may start from the grants.
  assign ar_grant = u_dut.u_rd.u_req.grant;
  assign aw_grant = u_dut.u_wr.u_req.grant;
  assign ar_fire = |ar_grant;
  assign aw_fire = |aw_grant;
  assign r_fire  = m_axi_rvalid & m_axi_rready;
  assign b_fire  = m_axi_bvalid & m_axi_bready;
  assign r_done  = r_fire & m_axi_rlast;
  assign r_error = (m_axi_rresp == 2'b10) | (m_axi_rresp == 2'b11) | m_axi_ruser[0];
  assign b_error = (m_axi_bresp == 2'b10) | (m_axi_bresp == 2'b11);

  // start in reset
  always @(posedge clk) started_q <= 1'b1;

  // ports open from the first edge after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // granted requests, as the AXI port must carry them
  always @(*) begin
    ar_client  = {CLIENT_W{1'b0}};
    aw_client  = {CLIENT_W{1'b0}};
    ar_granted = {REQ_W{1'b0}};
    aw_granted = {REQ_W{1'b0}};
    for (client = 0; client < NCLIENT; client = client + 1) begin
      if (ar_grant[client]) begin
        ar_client  = client[CLIENT_W-1:0];
        ar_granted = {client[3:0], u_dut.u_rd.u_req.req_data[client*CLIENT_REQ_W+:CLIENT_REQ_W]};
      end
      if (aw_grant[client]) begin
        aw_client  = client[CLIENT_W-1:0];
        aw_granted = {client[3:0], u_dut.u_wr.u_req.req_data[client*CLIENT_REQ_W+:CLIENT_REQ_W]};
      end
    end
  end

  // AXI slave: responses only for bursts it holds, and B only after W
  always @(*) begin
    if (rst_n && m_axi_rvalid) begin
      assume (m_axi_rid < NCLIENT);
      assume (rd_open_q[m_axi_rid[CLIENT_W-1:0]] != {CNT_W{1'b0}});
    end
    if (rst_n && m_axi_bvalid) begin
      assume (m_axi_bid < NCLIENT);
      assume (wr_open_q[m_axi_bid[CLIENT_W-1:0]] != {CNT_W{1'b0}});
      assume (wr_unanswered_q != {CNT_W{1'b0}});
    end
  end

  // count bursts from grant to response, and per ID on the AXI port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q       <= {CNT_W{1'b0}};
      axi_open_q      <= {CNT_W{1'b0}};
      wr_unanswered_q <= {CNT_W{1'b0}};
      for (client = 0; client < NCLIENT; client = client + 1) begin
        rd_open_q[client] <= {CNT_W{1'b0}};
        wr_open_q[client] <= {CNT_W{1'b0}};
      end
    end else begin
      granted_q <= granted_q + ar_fire + aw_fire - r_done - b_fire;
      axi_open_q <= axi_open_q + (m_axi_arvalid & m_axi_arready) + (m_axi_awvalid & m_axi_awready)
          - r_done - b_fire;
      wr_unanswered_q <= wr_unanswered_q + (m_axi_wvalid & m_axi_wready & m_axi_wlast) - b_fire;
      for (client = 0; client < NCLIENT; client = client + 1) begin
        rd_open_q[client] <= rd_open_q[client]
            + (m_axi_arvalid && m_axi_arready && m_axi_arid == client)
            - (r_done && m_axi_rid == client);
        wr_open_q[client] <= wr_open_q[client]
            + (m_axi_awvalid && m_axi_awready && m_axi_awid == client)
            - (b_fire && m_axi_bid == client);
      end
    end
  end

`ifdef CHECK_CREDITS
  // Requests granted but not yet on the AXI port wait in the two request
  // slices. The proof needs these counts to find its invariant.
  wire [CNT_W-1:0] slices_held;
  reg  [CNT_W-1:0] open_sum;

  always @(*) begin
    open_sum = {CNT_W{1'b0}};
    for (client = 0; client < NCLIENT; client = client + 1) begin
      open_sum = open_sum + rd_open_q[client] + wr_open_q[client];
    end
  end

  assign slices_held = u_dut.u_rd.u_ar_slice.main_valid_q + u_dut.u_rd.u_ar_slice.skid_valid_q +
      u_dut.u_wr.u_aw_slice.main_valid_q + u_dut.u_wr.u_aw_slice.skid_valid_q;

  // never more than MAX_OUTSTANDING bursts
  always @(*) begin
    if (rst_n) begin
      assert (granted_q <= MAX_OUTSTANDING);
      assert (axi_open_q <= granted_q);
      assert (u_dut.mem_outstanding_q == granted_q);
      assert (axi_open_q == open_sum);
      assert (granted_q == axi_open_q + slices_held);
    end
  end

  // one grant per direction, only to a held request, nothing in reset or the cycle after
  always @(*) begin
    if (!rst_n || !live_q) begin
      assert (cl_ar_ready == {NCLIENT{1'b0}});
      assert (cl_aw_ready == {NCLIENT{1'b0}});
      assert (cl_w_ready == {NCLIENT{1'b0}});
      assert (!m_axi_rready && !m_axi_bready);
    end else begin
      assert ((ar_grant & (ar_grant - 1'b1)) == {NCLIENT{1'b0}});
      assert ((aw_grant & (aw_grant - 1'b1)) == {NCLIENT{1'b0}});
      assert ((ar_grant & ~u_dut.u_rd.u_req.req_valid) == {NCLIENT{1'b0}});
      assert ((aw_grant & ~u_dut.u_wr.u_req.req_valid) == {NCLIENT{1'b0}});
      assert (m_axi_rready && m_axi_bready);
    end
  end

`endif

  // responses go to the client whose ID they carry, one cycle later
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_seen_q <= 1'b0;
      b_seen_q <= 1'b0;
    end else begin
      r_seen_q <= r_fire;
      b_seen_q <= b_fire;
    end
  end

  always @(posedge clk) begin
    r_id_q   <= m_axi_rid;
    r_data_q <= m_axi_rdata;
    r_last_q <= m_axi_rlast;
    r_err_q  <= r_error;
    b_id_q   <= m_axi_bid;
    b_err_q  <= b_error;
  end

`ifdef CHECK_ROUTING
  always @(*) begin
    if (rst_n && started_q) begin
      assert (cl_r_valid == (r_seen_q ? ({{(NCLIENT - 1) {1'b0}}, 1'b1} << r_id_q) : {NCLIENT{1'b0}}));
      assert (cl_b_valid == (b_seen_q ? ({{(NCLIENT - 1) {1'b0}}, 1'b1} << b_id_q) : {NCLIENT{1'b0}}));
      if (r_seen_q) begin
        assert (mem_r_data == r_data_q);
        assert (mem_r_last == r_last_q);
        assert (mem_r_err == r_err_q);
      end
      if (b_seen_q) begin
        assert (mem_b_err == b_err_q);
      end
    end
  end

`endif

`ifdef CHECK_REQUESTS
  // every client's slice passes its requests to the arbiter in order
  genvar slice;
  generate
    for (slice = 0; slice < NCLIENT; slice = slice + 1) begin : g_slice
      wire [1:0] ar_slice_held;
      wire [1:0] aw_slice_held;

      ij2_fv_queue #(
          .WIDTH(CLIENT_REQ_W),
          .DEPTH(2)
      ) u_ar_client (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_fire  (cl_ar_valid[slice] & cl_ar_ready[slice]),
          .in_data  ({cl_ar_len[slice*4+:4], cl_ar_addr[slice*32+:32]}),
          .out_valid(u_dut.u_rd.u_req.req_valid[slice]),
          .out_fire (ar_grant[slice]),
          .out_data (u_dut.u_rd.u_req.req_data[slice*CLIENT_REQ_W+:CLIENT_REQ_W]),
          .pick     (pick_ar_client[slice]),
          .held_q   (ar_slice_held)
      );

      ij2_fv_queue #(
          .WIDTH(CLIENT_REQ_W),
          .DEPTH(2)
      ) u_aw_client (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_fire  (cl_aw_valid[slice] & cl_aw_ready[slice]),
          .in_data  ({cl_aw_len[slice*4+:4], cl_aw_addr[slice*32+:32]}),
          .out_valid(u_dut.u_wr.u_req.req_valid[slice]),
          .out_fire (aw_grant[slice]),
          .out_data (u_dut.u_wr.u_req.req_data[slice*CLIENT_REQ_W+:CLIENT_REQ_W]),
          .pick     (pick_aw_client[slice]),
          .held_q   (aw_slice_held)
      );
    end
  endgenerate

  // AR and AW carry the granted requests in grant order
  ij2_fv_queue #(
      .WIDTH(REQ_W),
      .DEPTH(2)
  ) u_ar_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_fire  (ar_fire),
      .in_data  (ar_granted),
      .out_valid(m_axi_arvalid),
      .out_fire (m_axi_arvalid & m_axi_arready),
      .out_data ({m_axi_arid, m_axi_arlen[3:0], m_axi_araddr}),
      .pick     (pick_ar),
      .held_q   (ar_held)
  );

  ij2_fv_queue #(
      .WIDTH(REQ_W),
      .DEPTH(2)
  ) u_aw_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_fire  (aw_fire),
      .in_data  (aw_granted),
      .out_valid(m_axi_awvalid),
      .out_fire (m_axi_awvalid & m_axi_awready),
      .out_data ({m_axi_awid, m_axi_awlen[3:0], m_axi_awaddr}),
      .pick     (pick_aw),
      .held_q   (aw_held)
  );

  always @(*) begin
    if (rst_n) begin
      assert (m_axi_arlen[7:4] == 4'd0);
      assert (m_axi_awlen[7:4] == 4'd0);
    end
  end

`endif

  // AW order, kept for the W channel
  assign head_client = order_client_q[order_head_q];
  assign head_len    = order_len_q[order_head_q];
  assign w_done      = w_fire & (beat_q == head_len);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_head_q  <= {ORDER_W{1'b0}};
      order_tail_q  <= {ORDER_W{1'b0}};
      order_count_q <= {CNT_W{1'b0}};
      beat_q        <= 4'd0;
    end else begin
      if (aw_fire) begin
        order_tail_q <= order_tail_q + 1'b1;
      end
      if (w_done) begin
        order_head_q <= order_head_q + 1'b1;
      end
      order_count_q <= order_count_q + aw_fire - w_done;
      if (w_fire) begin
        beat_q <= w_done ? 4'd0 : beat_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_fire) begin
      order_client_q[order_tail_q] <= aw_client;
      order_len_q[order_tail_q]    <= aw_granted[35:32];
    end
  end

  // W beats only from the oldest burst's client, in order, last on its length
  always @(*) begin
    w_fire  = 1'b0;
    w_taken = {BEAT_W{1'b0}};
    for (client = 0; client < NCLIENT; client = client + 1) begin
      if (cl_w_valid[client] && cl_w_ready[client]) begin
        w_fire  = 1'b1;
        w_taken = {beat_q == head_len, w_strb[client*16+:16], w_data[client*128+:128]};
      end
    end
  end

`ifdef CHECK_BEATS
  // The W slice holds coded words, so its lemmas state that every held word is a codeword.
  wire skid_cor;
  wire skid_unc;
  wire [BEAT_W-1:0] skid_word;

  ij2_secded_dec #(
      .DATA_W(BEAT_W)
  ) u_skid_dec (
      .code(u_dut.u_wr.u_w_slice.skid_code_q),
      .data(skid_word),
      .err_cor(skid_cor),
      .err_unc(skid_unc)
  );

  always @(*) begin
    if (rst_n) begin
      assert (u_dut.u_wr.u_w_slice.u_flags.copy_a_q == u_dut.u_wr.u_w_slice.u_flags.copy_b_q);
      assert (u_dut.u_wr.u_w_slice.u_flags.copy_a_q == u_dut.u_wr.u_w_slice.u_flags.copy_c_q);
      if (u_dut.u_wr.u_w_slice.main_valid_q) begin
        assert (!u_dut.u_wr.u_w_slice.word_cor && !u_dut.u_wr.u_w_slice.word_unc);
        assert ({m_axi_wlast, m_axi_wstrb, m_axi_wdata} ==
                u_dut.u_wr.u_w_slice.main_code_q[BEAT_W-1:0]);
      end
      if (u_dut.u_wr.u_w_slice.skid_valid_q) begin
        assert (!skid_cor && !skid_unc);
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      // lemmas: voted copies agree, beat counts match
      assert (u_dut.u_wr.u_ctl.copy_a_q == u_dut.u_wr.u_ctl.copy_b_q);
      assert (u_dut.u_wr.u_ctl.copy_a_q == u_dut.u_wr.u_ctl.copy_c_q);
      assert (u_dut.u_credit.copy_a_q == u_dut.u_credit.copy_b_q);
      assert (u_dut.u_credit.copy_a_q == u_dut.u_credit.copy_c_q);
      assert (u_dut.u_wr.wr_beat_q == beat_q);
      assert (u_dut.u_wr.u_w_stage.copy_a_q == u_dut.u_wr.u_w_stage.copy_b_q);
      assert (u_dut.u_wr.u_w_stage.copy_a_q == u_dut.u_wr.u_w_stage.copy_c_q);
      assert ({1'b0, w_held} == {2'b00, u_dut.u_wr.w_stage_valid_q} +
              {2'b00, u_dut.u_wr.u_w_slice.main_valid_q} +
              {2'b00, u_dut.u_wr.u_w_slice.skid_valid_q});
      assert (order_count_q <= MAX_OUTSTANDING);
      if (order_count_q == {CNT_W{1'b0}}) begin
        assert (cl_w_ready == {NCLIENT{1'b0}});
      end else begin
        assert ((cl_w_ready & ~({{(NCLIENT - 1) {1'b0}}, 1'b1} << head_client)) == {NCLIENT{1'b0}});
      end
    end
  end

  // A beat waits in the W stage before the slice, so three can be held and the slice may still
  // be empty while one is.
  ij2_fv_queue #(
      .WIDTH(BEAT_W),
      .DEPTH(3),
      .EAGER(0)
  ) u_w_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_fire  (w_fire),
      .in_data  (w_taken),
      .out_valid(m_axi_wvalid),
      .out_fire (m_axi_wvalid & m_axi_wready),
      .out_data ({m_axi_wlast, m_axi_wstrb, m_axi_wdata}),
      .pick     (pick_w),
      .held_q   (w_held)
  );

`endif

endmodule
