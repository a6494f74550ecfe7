// Memory master proof assertions

module ij2_mem_sva #(
    parameter int NCLIENT         = 14,
    parameter int MAX_OUTSTANDING = 16
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [    NCLIENT-1:0] cl_ar_valid,
    input logic [    NCLIENT-1:0] cl_ar_ready,
    input logic [ NCLIENT*32-1:0] cl_ar_addr,
    input logic [  NCLIENT*4-1:0] cl_ar_len,
    input logic [    NCLIENT-1:0] cl_aw_valid,
    input logic [    NCLIENT-1:0] cl_aw_ready,
    input logic [ NCLIENT*32-1:0] cl_aw_addr,
    input logic [  NCLIENT*4-1:0] cl_aw_len,
    input logic [    NCLIENT-1:0] cl_w_valid,
    input logic [    NCLIENT-1:0] cl_w_ready,
    input logic [NCLIENT*128-1:0] cl_w_data,
    input logic [ NCLIENT*16-1:0] cl_w_strb,
    input logic [            3:0] m_axi_awid,
    input logic [           31:0] m_axi_awaddr,
    input logic [            7:0] m_axi_awlen,
    input logic                   m_axi_awvalid,
    input logic                   m_axi_awready,
    input logic [          127:0] m_axi_wdata,
    input logic [           15:0] m_axi_wstrb,
    input logic                   m_axi_wlast,
    input logic                   m_axi_wvalid,
    input logic                   m_axi_wready,
    input logic                   m_axi_bvalid,
    input logic                   m_axi_bready,
    input logic [            3:0] m_axi_arid,
    input logic [           31:0] m_axi_araddr,
    input logic [            7:0] m_axi_arlen,
    input logic                   m_axi_arvalid,
    input logic                   m_axi_arready,
    input logic                   m_axi_rlast,
    input logic                   m_axi_rvalid,
    input logic                   m_axi_rready,
    input logic [    NCLIENT-1:0] ar_grant,
    input logic [    NCLIENT-1:0] aw_grant
);

  typedef struct packed {
    logic [3:0]  id;
    logic [3:0]  len;
    logic [31:0] addr;
  } request_t;

  typedef struct packed {
    logic         last;
    logic [15:0]  strb;
    logic [127:0] data;
  } beat_t;

  request_t client_ar[NCLIENT][$];
  request_t client_aw[NCLIENT][$];
  request_t ar_queue[$];
  request_t aw_queue[$];
  beat_t    w_queue[$];
  int       order_client[$];
  int       order_len[$];
  int       beat;
  int       granted;
  int       axi_open;
  request_t ar_head;
  request_t aw_head;
  beat_t    w_head;
  int       head_client;

  function automatic int index_of(logic [NCLIENT-1:0] value);
    for (int client = 0; client < NCLIENT; client++) if (value[client]) return client;
    return -1;
  endfunction

  // mirror grants, beats and responses
  always @(posedge clk or negedge rst_n) begin
    int client;
    if (!rst_n) begin
      foreach (client_ar[index]) begin
        client_ar[index].delete();
        client_aw[index].delete();
      end
      ar_queue.delete();
      aw_queue.delete();
      w_queue.delete();
      order_client.delete();
      order_len.delete();
      beat = 0;
      granted = 0;
      axi_open = 0;
    end else begin
      if (m_axi_arvalid && m_axi_arready && ar_queue.size() > 0) void'(ar_queue.pop_front());
      if (m_axi_awvalid && m_axi_awready && aw_queue.size() > 0) void'(aw_queue.pop_front());
      if (m_axi_wvalid && m_axi_wready && w_queue.size() > 0) void'(w_queue.pop_front());

      // requests wait in their client's slice until granted
      client = index_of(ar_grant);
      if (client >= 0 && client_ar[client].size() > 0) ar_queue.push_back(client_ar[client].pop_front());
      for (int index = 0; index < NCLIENT; index++) begin
        if (cl_ar_ready[index] && cl_ar_valid[index]) begin
          client_ar[index].push_back({4'(index), cl_ar_len[index*4+:4], cl_ar_addr[index*32+:32]});
        end
        if (cl_aw_ready[index] && cl_aw_valid[index]) begin
          client_aw[index].push_back({4'(index), cl_aw_len[index*4+:4], cl_aw_addr[index*32+:32]});
        end
      end

      client = index_of(cl_w_ready & cl_w_valid);
      if (client >= 0 && order_len.size() > 0) begin
        w_queue.push_back({beat == order_len[0], cl_w_strb[client*16+:16], cl_w_data[client*128+:128]});
        if (beat == order_len[0]) begin
          beat = 0;
          void'(order_client.pop_front());
          void'(order_len.pop_front());
        end else begin
          beat++;
        end
      end

      client = index_of(aw_grant);
      if (client >= 0 && client_aw[client].size() > 0) begin
        order_client.push_back(client);
        order_len.push_back(int'(client_aw[client][0].len));
        aw_queue.push_back(client_aw[client].pop_front());
      end

      granted += int'(|ar_grant) + int'(|aw_grant)
          - int'(m_axi_rvalid && m_axi_rready && m_axi_rlast) - int'(m_axi_bvalid && m_axi_bready);
      axi_open += int'(m_axi_arvalid && m_axi_arready) + int'(m_axi_awvalid && m_axi_awready)
          - int'(m_axi_rvalid && m_axi_rready && m_axi_rlast) - int'(m_axi_bvalid && m_axi_bready);
    end

    // heads for the next cycle's checks
    ar_head     = (ar_queue.size() > 0) ? ar_queue[0] : '0;
    aw_head     = (aw_queue.size() > 0) ? aw_queue[0] : '0;
    w_head      = (w_queue.size() > 0) ? w_queue[0] : '0;
    head_client = (order_client.size() > 0) ? order_client[0] : -1;
  end


  a_granted_bound :
  assert property (@(posedge clk) disable iff (!rst_n) granted <= MAX_OUTSTANDING)
  else $error("ij2_mem: %0d bursts granted and not answered", granted);

  a_axi_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n) axi_open <= granted)
  else $error("ij2_mem: %0d bursts open on the port against %0d granted", axi_open, granted);

  a_ar_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> ar_queue.size() > 0 && {m_axi_arid, m_axi_arlen} == {ar_head.id, 4'd0, ar_head.len} &&
          m_axi_araddr == ar_head.addr)
  else $error("ij2_mem: AR id %0d addr %h is not the oldest granted read", m_axi_arid, m_axi_araddr);

  a_aw_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> aw_queue.size() > 0 && {m_axi_awid, m_axi_awlen} == {aw_head.id, 4'd0, aw_head.len} &&
          m_axi_awaddr == aw_head.addr)
  else $error("ij2_mem: AW id %0d addr %h is not the oldest granted write", m_axi_awid, m_axi_awaddr);

  a_w_ready_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      cl_w_ready != '0 |-> head_client >= 0 && cl_w_ready == NCLIENT'(1) << head_client)
  else $error("ij2_mem: W ready %b while client %0d owns the oldest burst", cl_w_ready, head_client);

  a_w_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> w_queue.size() > 0 && {m_axi_wlast, m_axi_wstrb, m_axi_wdata} == w_head)
  else $error("ij2_mem: W beat differs from the oldest client beat");

endmodule
