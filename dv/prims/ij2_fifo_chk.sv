// FIFO checker

module ij2_fifo_chk #(
    parameter int WIDTH    = 8,
    parameter int DEPTH    = 4,
    parameter bit HEAD_REG = 1'b0
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   in_ready,
    input logic [      WIDTH-1:0] in_data,
    input logic                   out_valid,
    input logic                   out_ready,
    input logic [      WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH):0] count
);

  // A head register holds one word more than the array.
  localparam int CAPACITY = DEPTH + int'(HEAD_REG);

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready)
  else $error("ij2_fifo: in_ready high in reset");

  a_no_ready_first_cycle :
  assert property (@(posedge clk) $rose(rst_n) |-> !in_ready)
  else $error("ij2_fifo: in_ready high before the first edge after reset");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CAPACITY)
  else $error("ij2_fifo: count %0d above depth", count);

  a_ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> in_ready == (count < CAPACITY))
  else $error("ij2_fifo: in_ready does not follow the count");

  a_valid_when_data :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != 0))
  else $error("ij2_fifo: out_valid does not follow the count");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> count == $past(count) + ($past(in_valid && in_ready) ? 1 : 0)
                                     - ($past(out_valid && out_ready) ? 1 : 0))
  else $error("ij2_fifo: count stepped wrongly");

  ij2_vr_chk #(
      .WIDTH(WIDTH),
      .NAME ("ij2_fifo output")
  ) u_out_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_valid),
      .ready(out_ready),
      .data (out_data)
  );

endmodule
