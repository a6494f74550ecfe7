// Dispatcher proof assertions

module ij2_disp_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         allocate,
    input logic [ 79:0] alloc_desc,
    input logic         disp_ret_valid,
    input logic         disp_ret_ready,
    input logic [139:0] disp_ret_data,
    input logic         rob_pop,
    input logic         rob_unc,
    input logic         head_block,
    input logic [  7:0] free_engines,
    input logic         out_valid_q,
    input logic         rob_in_ready,
    input logic [  4:0] inflight_q,
    input logic         dispatch
);

  logic [79:0] order_q[$];
  logic [79:0] oldest;
  int          held;
  logic        ret_unc_q;

  // mirror allocation and retirement
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q.delete();
    end else begin
      if (disp_ret_valid && disp_ret_ready && order_q.size() > 0) void'(order_q.pop_front());
      if (allocate) order_q.push_back(alloc_desc);
    end
    held   = order_q.size();
    oldest = (held > 0) ? order_q[0] : '0;
  end

  // An entry that the reorder buffer could not read retires with a damaged descriptor, so only
  // its place in the order is checked.
  always @(posedge clk) if (rob_pop) ret_unc_q <= rob_unc;

  a_retire_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_ret_valid |-> held > 0 && (ret_unc_q || disp_ret_data[79:0] == oldest))
  else $error("ij2_disp: retired item is not the oldest allocated one");

  a_items_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) held <= 65)
  else $error("ij2_disp: %0d items between allocation and retirement", held);

  a_free_engine_dispatches :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_block && free_engines != '0 && !out_valid_q && rob_in_ready && inflight_q < 16 |-> dispatch)
  else $error("ij2_disp: a block waits with engine mask %b free", free_engines);

endmodule

module ij2_disp_slots_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] slot_busy,
    input logic [ 5:0] slot_id  [0:15]
);

  for (genvar first = 0; first < 16; first++) begin : g_first
    for (genvar second = first + 1; second < 16; second++) begin : g_second
      a_one_slot_per_id :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_busy[first] && slot_busy[second] |->
          slot_id[first] != slot_id[second])
      else $error("ij2_disp: slots %0d and %0d hold one job id", first, second);
    end
  end

endmodule
