// Tier-2 unit checker

module ij2_t2_chk (
    input logic clk,
    input logic rst_n,
    input logic pcrd_tile_valid,
    input logic pcrd_tile_ready,
    input logic t2_tk_valid,
    input logic t2_tk_ready,
    input logic [98:0] t2_tk_data,
    input logic t2_size_valid,
    input logic ev_valid,
    input logic ev_ready,
    input logic [63:0] ev_data,
    input logic size_mode_q,
    input logic [5:0] state_q
);

  logic in_tile_q;

  // tokens held until taken
  a_tk_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      t2_tk_valid && !t2_tk_ready |=> t2_tk_valid && $stable(
      t2_tk_data
  ))
  else $error("ij2_t2_chk: token dropped or changed before it was taken");

  a_ev_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_valid && !ev_ready |=> ev_valid && $stable(
      ev_data
  ))
  else $error("ij2_t2_chk: event dropped or changed before it was taken");

  // header groups carry one to eight bytes
  a_hdr_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      t2_tk_valid && t2_tk_data[98:96] == 3'd1 |-> t2_tk_data[67:64] inside {[4'd1 : 4'd8]})
  else $error("ij2_t2_chk: header token with %0d bytes", t2_tk_data[67:64]);

  // a size reply only for a tile in sizing mode
  a_size_mode :
  assert property (@(posedge clk) disable iff (!rst_n) t2_size_valid |-> size_mode_q)
  else $error("ij2_t2_chk: size reply for a tile in emit mode");

  // a new tile only when idle
  a_tile_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      pcrd_tile_valid && pcrd_tile_ready |-> state_q == 6'd0)
  else $error("ij2_t2_chk: tile accepted while busy");

  // tiles open and close in turn on the token stream
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_tile_q <= 1'b0;
    end else if (t2_tk_valid && t2_tk_ready) begin
      if (t2_tk_data[98:96] == 3'd0) in_tile_q <= 1'b1;
      if (t2_tk_data[98:96] == 3'd4) in_tile_q <= 1'b0;
    end
  end

  a_tile_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      t2_tk_valid && t2_tk_ready |-> (t2_tk_data[98:96] == 3'd0) == !in_tile_q)
  else
    $error("ij2_t2_chk: token %0d outside the TILE_START to TILE_END bracket", t2_tk_data[98:96]);

endmodule

bind ij2_t2 ij2_t2_chk u_chk (
    .*,
    .size_mode_q(u_packet.size_mode_q)
);
