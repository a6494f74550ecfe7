// Queue order assertions

module ij2_queue_sva #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  logic [WIDTH-1:0] shadow_q[$];
  logic [WIDTH-1:0] head;
  int               held;

  // mirror every transfer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.delete();
    end else begin
      if (out_valid && out_ready && shadow_q.size() > 0) begin
        void'(shadow_q.pop_front());
      end
      if (in_valid && in_ready) begin
        shadow_q.push_back(in_data);
      end
    end
    held = shadow_q.size();
    head = (held > 0) ? shadow_q[0] : '0;
  end

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready)
  else $error("queue: in_ready high in reset");

  a_held_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) held <= DEPTH)
  else $error("queue: %0d words held, above %0d", held, DEPTH);

  a_no_write_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) held == DEPTH |-> !in_ready)
  else $error("queue: took a word while full");

  a_valid_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (held != 0))
  else $error("queue: out_valid is %0b with %0d words held", out_valid, held);

  a_head_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == head)
  else $error("queue: out_data %h, oldest word %h", out_data, head);

  a_ready_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && held < DEPTH |-> in_ready)
  else $error("queue: not ready with %0d of %0d words held", held, DEPTH);

endmodule
