// ij2_mem checker

module ij2_mem_chk #(
    parameter int NCLIENT         = 14,
    parameter int MAX_OUTSTANDING = 16
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [    NCLIENT-1:0] cl_ar_valid,
    input logic [    NCLIENT-1:0] cl_ar_ready,
    input logic [ NCLIENT*32-1:0] cl_ar_addr,
    input logic [  NCLIENT*4-1:0] cl_ar_len,
    input logic [    NCLIENT-1:0] cl_r_valid,
    input logic [          127:0] mem_r_data,
    input logic                   mem_r_last,
    input logic                   mem_r_err,
    input logic [    NCLIENT-1:0] cl_aw_valid,
    input logic [    NCLIENT-1:0] cl_aw_ready,
    input logic [ NCLIENT*32-1:0] cl_aw_addr,
    input logic [  NCLIENT*4-1:0] cl_aw_len,
    input logic [    NCLIENT-1:0] cl_w_valid,
    input logic [    NCLIENT-1:0] cl_w_ready,
    input logic [NCLIENT*128-1:0] cl_w_data,
    input logic [ NCLIENT*16-1:0] cl_w_strb,
    input logic [    NCLIENT-1:0] cl_w_last,
    input logic [    NCLIENT-1:0] cl_b_valid,
    input logic                   mem_b_err,
    input logic [            3:0] m_axi_awid,
    input logic [           31:0] m_axi_awaddr,
    input logic [            7:0] m_axi_awlen,
    input logic [            2:0] m_axi_awsize,
    input logic [            1:0] m_axi_awburst,
    input logic                   m_axi_awvalid,
    input logic                   m_axi_awready,
    input logic [          127:0] m_axi_wdata,
    input logic [           15:0] m_axi_wstrb,
    input logic                   m_axi_wlast,
    input logic                   m_axi_wvalid,
    input logic                   m_axi_wready,
    input logic [            3:0] m_axi_bid,
    input logic [            1:0] m_axi_bresp,
    input logic                   m_axi_bvalid,
    input logic                   m_axi_bready,
    input logic [            3:0] m_axi_arid,
    input logic [           31:0] m_axi_araddr,
    input logic [            7:0] m_axi_arlen,
    input logic [            2:0] m_axi_arsize,
    input logic [            1:0] m_axi_arburst,
    input logic                   m_axi_arvalid,
    input logic                   m_axi_arready,
    input logic [            3:0] m_axi_rid,
    input logic [          127:0] m_axi_rdata,
    input logic [            1:0] m_axi_rresp,
    input logic                   m_axi_rlast,
    input logic [            0:0] m_axi_ruser,
    input logic                   m_axi_rvalid,
    input logic                   m_axi_rready,

    // arbiter requests and grants behind the client request slices
    input logic [    NCLIENT-1:0] ar_request,
    input logic [    NCLIENT-1:0] ar_grant,
    input logic [    NCLIENT-1:0] aw_request,
    input logic [    NCLIENT-1:0] aw_grant
);

  // requests a client slice may hold
  localparam int SLICE_DEPTH = 2;

  typedef struct {
    logic [3:0]  id;
    logic [31:0] addr;
    logic [3:0]  len;
  } req_t;

  typedef struct {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } beat_t;

  req_t client_ar_q[NCLIENT][$];
  req_t client_aw_q[NCLIENT][$];
  req_t ar_expect_q[$];
  req_t aw_expect_q[$];
  int aw_order_q[$];
  int client_aw_len_q[NCLIENT][$];
  int client_w_beat[NCLIENT];
  beat_t w_expect_q[$];
  int outstanding = 0;
  int max_outstanding_seen = 0;
  int ar_wait[NCLIENT];
  int aw_wait[NCLIENT];
  int checker_errors = 0;

  bit live_q;

  task automatic report(string what);
    checker_errors++;
    $error("ij2_mem_chk: %s", what);
  endtask

  function automatic int onehot_index(logic [NCLIENT-1:0] value);
    for (int client = 0; client < NCLIENT; client++) if (value[client]) return client;
    return -1;
  endfunction

  // transaction order from the client ports to the AXI port
  always @(posedge clk or negedge rst_n) begin
    int client;
    if (!rst_n) begin
      ar_expect_q.delete();
      aw_expect_q.delete();
      aw_order_q.delete();
      w_expect_q.delete();
      for (int index = 0; index < NCLIENT; index++) begin
        client_ar_q[index].delete();
        client_aw_q[index].delete();
        client_aw_len_q[index].delete();
        client_w_beat[index] = 0;
        ar_wait[index] = 0;
        aw_wait[index] = 0;
      end
      outstanding = 0;
    end else begin
      // Requests taken at the client ports wait in their slices. A grant takes the oldest one of
      // its client, and the AXI port must then carry the grants in their order.
      for (client = 0; client < NCLIENT; client++) begin
        if (ar_request[client] != (client_ar_q[client].size() > 0) ||
            aw_request[client] != (client_aw_q[client].size() > 0)) begin
          report($sformatf("client %0d request flag differs from the requests taken", client));
        end
        if (ar_grant[client]) begin
          if (!ar_request[client]) report($sformatf("read granted to idle client %0d", client));
          if (client_ar_q[client].size() == 0) report($sformatf("read grant with no request of client %0d", client));
          else ar_expect_q.push_back(client_ar_q[client].pop_front());
        end
        if (aw_grant[client]) begin
          if (!aw_request[client]) report($sformatf("write granted to idle client %0d", client));
          if (client_aw_q[client].size() == 0) report($sformatf("write grant with no request of client %0d", client));
          else begin
            aw_expect_q.push_back(client_aw_q[client][0]);
            aw_order_q.push_back(client);
            client_aw_len_q[client].push_back(int'(client_aw_q[client].pop_front().len));
          end
        end
        if (cl_ar_valid[client] && cl_ar_ready[client]) begin
          client_ar_q[client].push_back('{4'(client), cl_ar_addr[32*client+:32], cl_ar_len[4*client+:4]});
        end
        if (cl_aw_valid[client] && cl_aw_ready[client]) begin
          client_aw_q[client].push_back('{4'(client), cl_aw_addr[32*client+:32], cl_aw_len[4*client+:4]});
        end
        if (client_ar_q[client].size() > SLICE_DEPTH || client_aw_q[client].size() > SLICE_DEPTH) begin
          report($sformatf("client %0d has more requests waiting than its slice holds", client));
        end
      end

      // client write beats in AW order
      client = onehot_index(cl_w_valid & cl_w_ready);
      if (client >= 0) begin
        if (aw_order_q.size() == 0 || aw_order_q[0] != client) begin
          report($sformatf("W beat taken from client %0d out of AW order", client));
        end else if (cl_w_last[client] != (client_w_beat[client] == client_aw_len_q[client][0])) begin
          report($sformatf("client %0d cl_w_last wrong on beat %0d", client, client_w_beat[client]));
        end
        w_expect_q.push_back('{cl_w_data[128*client+:128], cl_w_strb[16*client+:16],
                               client_w_beat[client] == client_aw_len_q[client][0]});
        if (client_w_beat[client] == client_aw_len_q[client][0]) begin
          void'(client_aw_len_q[client].pop_front());
          void'(aw_order_q.pop_front());
          client_w_beat[client] = 0;
        end else begin
          client_w_beat[client]++;
        end
      end

      // AXI side must carry exactly what the clients asked for
      if (m_axi_arvalid && m_axi_arready) begin
        if (ar_expect_q.size() == 0) report("AR issued with no client request");
        else begin
          if (m_axi_arid != ar_expect_q[0].id || m_axi_araddr != ar_expect_q[0].addr ||
              m_axi_arlen != {4'd0, ar_expect_q[0].len}) begin
            report($sformatf("AR id %0d addr %h len %0d, expected id %0d addr %h len %0d",
                             m_axi_arid, m_axi_araddr, m_axi_arlen, ar_expect_q[0].id,
                             ar_expect_q[0].addr, ar_expect_q[0].len));
          end
          void'(ar_expect_q.pop_front());
        end
      end
      if (m_axi_awvalid && m_axi_awready) begin
        if (aw_expect_q.size() == 0) report("AW issued with no client request");
        else begin
          if (m_axi_awid != aw_expect_q[0].id || m_axi_awaddr != aw_expect_q[0].addr ||
              m_axi_awlen != {4'd0, aw_expect_q[0].len}) begin
            report("AW differs from the granted client request");
          end
          void'(aw_expect_q.pop_front());
        end
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (w_expect_q.size() == 0) report("W beat with no client beat");
        else begin
          if (m_axi_wdata != w_expect_q[0].data || m_axi_wstrb != w_expect_q[0].strb ||
              m_axi_wlast != w_expect_q[0].last) begin
            report("W beat differs from the client beat");
          end
          void'(w_expect_q.pop_front());
        end
      end

      // bursts in flight on the AXI port
      outstanding += int'(m_axi_arvalid && m_axi_arready) + int'(m_axi_awvalid && m_axi_awready)
          - int'(m_axi_rvalid && m_axi_rready && m_axi_rlast) - int'(m_axi_bvalid && m_axi_bready);
      if (outstanding > max_outstanding_seen) max_outstanding_seen = outstanding;
      if (outstanding > MAX_OUTSTANDING) begin
        report($sformatf("%0d bursts outstanding", outstanding));
      end

      // round-robin bound: a waiting request is granted within one round
      for (int index = 0; index < NCLIENT; index++) begin
        if (ar_request[index] && !ar_grant[index]) begin
          if (|ar_grant) ar_wait[index]++;
        end else ar_wait[index] = 0;
        if (aw_request[index] && !aw_grant[index]) begin
          if (|aw_grant) aw_wait[index]++;
        end else aw_wait[index] = 0;
        if (ar_wait[index] >= NCLIENT) report($sformatf("client %0d read starved", index));
        if (aw_wait[index] >= NCLIENT) report($sformatf("client %0d write starved", index));
      end
    end
  end

  // ports open from the first edge after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // nothing accepted in reset, responses always taken outside it
  a_reset_not_ready :
  assert property (@(posedge clk)
      !rst_n |-> cl_ar_ready == '0 && cl_aw_ready == '0 && cl_w_ready == '0 &&
                 !m_axi_rready && !m_axi_bready)
  else report("ready in reset");
  a_first_cycle_not_ready :
  assert property (@(posedge clk)
      rst_n && !live_q |-> cl_ar_ready == '0 && cl_aw_ready == '0 && !m_axi_rready && !m_axi_bready)
  else report("ready in the first cycle after reset");
  a_resp_ready :
  assert property (@(posedge clk) rst_n && live_q |-> m_axi_rready && m_axi_bready)
  else report("response ready low outside reset");

  // one grant per direction per cycle
  a_ar_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ar_grant))
  else report("two read grants in one cycle");
  a_aw_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(aw_grant))
  else report("two write grants in one cycle");
  a_w_ready_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cl_w_ready))
  else report("W ready to two clients");

  // burst shape on the AXI port
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen < 16 && m_axi_arsize == 3'd4 && m_axi_arburst == 2'b01 &&
                        m_axi_araddr[3:0] == 4'd0 && m_axi_arid < NCLIENT &&
                        {1'b0, m_axi_araddr[11:4]} + m_axi_arlen < 256)
  else report("bad AR burst");
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen < 16 && m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01 &&
                        m_axi_awaddr[3:0] == 4'd0 && m_axi_awid < NCLIENT &&
                        {1'b0, m_axi_awaddr[11:4]} + m_axi_awlen < 256)
  else report("bad AW burst");

  // client request rules
  for (genvar client = 0; client < NCLIENT; client++) begin : g_client
    a_ar_rules :
    assert property (@(posedge clk) disable iff (!rst_n)
        cl_ar_valid[client] |-> cl_ar_addr[32*client+:4] == 4'd0 &&
            {1'b0, cl_ar_addr[32*client+4+:8]} + cl_ar_len[4*client+:4] < 256)
    else report($sformatf("client %0d read misaligned or across 4 KB", client));
    a_aw_rules :
    assert property (@(posedge clk) disable iff (!rst_n)
        cl_aw_valid[client] |-> cl_aw_addr[32*client+:4] == 4'd0 &&
            {1'b0, cl_aw_addr[32*client+4+:8]} + cl_aw_len[4*client+:4] < 256)
    else report($sformatf("client %0d write misaligned or across 4 KB", client));
    a_ar_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        cl_ar_valid[client] && !cl_ar_ready[client] |=> cl_ar_valid[client] &&
            $stable({cl_ar_addr[32*client+:32], cl_ar_len[4*client+:4]}))
    else report($sformatf("client %0d AR changed while waiting", client));
    a_aw_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        cl_aw_valid[client] && !cl_aw_ready[client] |=> cl_aw_valid[client] &&
            $stable({cl_aw_addr[32*client+:32], cl_aw_len[4*client+:4]}))
    else report($sformatf("client %0d AW changed while waiting", client));

    // routing of responses, one cycle after the AXI beat
    a_r_route :
    assert property (@(posedge clk) disable iff (!rst_n)
        1'b1 |=> cl_r_valid[client] == $past(m_axi_rvalid && m_axi_rready && m_axi_rid == client))
    else report($sformatf("read beat not routed to client %0d", client));
    a_b_route :
    assert property (@(posedge clk) disable iff (!rst_n)
        1'b1 |=> cl_b_valid[client] == $past(m_axi_bvalid && m_axi_bready && m_axi_bid == client))
    else report($sformatf("write response not routed to client %0d", client));
  end

  a_r_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready |=> mem_r_data == $past(m_axi_rdata) && mem_r_last == $past(m_axi_rlast) &&
          mem_r_err == $past(m_axi_rresp[1] || m_axi_ruser[0]))
  else report("read beat payload or error flag wrong");
  a_b_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && m_axi_bready |=> mem_b_err == $past(m_axi_bresp[1]))
  else report("write error flag wrong");

endmodule
