// Reorder buffer proof assertions

module ij2_disp_rob_sva #(
    parameter DEPTH  = 64,
    parameter ADDR_W = 5
) (
    input logic              clk,
    input logic              rst_n,
    input logic              in_valid,
    input logic              in_ready,
    input logic [      80:0] in_data,
    input logic [     148:0] in_code,
    input logic              out_valid,
    input logic              out_ready,
    input logic [      80:0] out_data,
    input logic              out_unc,
    input logic              err_cor,
    input logic [     148:0] head_code,
    input logic [  ADDR_W:0] tail_q,
    input logic [  ADDR_W:0] head_q
);

  localparam CODE_W = 89;

  logic [ 80:0] order_q    [$];
  logic [ 80:0] oldest;
  int           held;
  int           wait_cycles;
  logic [148:0] allocated_q[0:DEPTH-1];
  logic [ 80:0] round_trip;
  logic         round_cor;
  logic         round_unc;
  logic [ 52:0] key_trip;
  logic         key_trip_cor;
  logic         key_trip_unc;
  logic         head_clean;
  logic         head_one_flip;

  // decode every entry as it is allocated
  ij2_secded_dec #(
      .DATA_W(81)
  ) u_dec (
      .code   (in_code[CODE_W-1:0]),
      .data   (round_trip),
      .err_cor(round_cor),
      .err_unc(round_unc)
  );

  ij2_secded_dec #(
      .DATA_W(53)
  ) u_key_dec (
      .code   (in_code[148:CODE_W]),
      .data   (key_trip),
      .err_cor(key_trip_cor),
      .err_unc(key_trip_unc)
  );

  logic         out_of_reset_q;

  // mirror allocation and retirement
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q.delete();
      wait_cycles = 0;
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
      wait_cycles = (order_q.size() > 0 && !out_valid) ? wait_cycles + 1 : 0;
      if (out_valid && out_ready && order_q.size() > 0) void'(order_q.pop_front());
      if (in_valid && in_ready) order_q.push_back(in_data);
    end
    held   = order_q.size();
    oldest = (held > 0) ? order_q[0] : '0;
  end

  // Keep the code word of every entry as it was allocated, so that a head entry that reaches the
  // decoders unchanged can be told from one upset on its way.
  always @(posedge clk) begin
    if (in_valid && in_ready) allocated_q[tail_q] <= in_code;
  end

  assign head_clean = (head_code == allocated_q[head_q]);
  assign head_one_flip = ($countones(head_code ^ allocated_q[head_q]) == 1);

  a_rob_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> held > 0 && (out_unc || out_data == oldest))
  else $error("ij2_disp_rob: head entry is not the oldest one");

  a_rob_code_round_trip :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_ready |-> round_trip == in_data && !round_cor && !round_unc &&
      key_trip == {in_data[80], in_data[51:0]} && !key_trip_cor && !key_trip_unc)
  else $error("ij2_disp_rob: an allocated entry does not decode to itself");

  a_rob_ready_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_ready == (out_of_reset_q && held < DEPTH))
  else $error("ij2_disp_rob: ready %0d with %0d entries", in_ready, held);

  a_rob_head_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wait_cycles <= 2)
  else $error("ij2_disp_rob: no head entry for %0d cycles", $sampled(wait_cycles));

  a_rob_clean_entry :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_ready && head_clean |=> !err_cor)
  else $error("ij2_disp_rob: correction reported for an entry retired as allocated");

  a_rob_flip_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_ready && head_one_flip |=> err_cor)
  else $error("ij2_disp_rob: an entry retired with one flipped bit, and no correction was counted");

  a_rob_unc_damaged :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_unc |-> !head_clean)
  else $error("ij2_disp_rob: uncorrectable head entry that was retired as allocated");

endmodule
