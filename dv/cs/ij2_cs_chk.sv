// Codestream unit checker

module ij2_cs_chk (
    input logic clk,
    input logic rst_n,
    input logic [63:0] m_cs_tdata,
    input logic [7:0] m_cs_tkeep,
    input logic m_cs_tlast,
    input logic [1:0] m_cs_tdest,
    input logic m_cs_tvalid,
    input logic m_cs_tready,
    input logic t2_tk_ready,
    input logic ev_valid,
    input logic ev_ready,
    input logic [63:0] ev_data,
    input logic [5:0] state_q,
    input logic [5:0] wr_out,
    input logic mem_ar_valid
);

  // output held until taken
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cs_tvalid && !m_cs_tready |=> m_cs_tvalid &&
      $stable(
      {m_cs_tdata, m_cs_tkeep, m_cs_tlast, m_cs_tdest}
  ))
  else $error("ij2_cs_chk: output beat dropped or changed before it was taken");

  // tkeep contiguous from lane 0, partial only with tlast
  a_keep_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cs_tvalid |-> m_cs_tkeep inside {8'h01, 8'h03, 8'h07, 8'h0F, 8'h1F, 8'h3F, 8'h7F, 8'hFF})
  else $error("ij2_cs_chk: tkeep %h not contiguous", m_cs_tkeep);

  a_partial_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cs_tvalid && m_cs_tkeep != 8'hFF |-> m_cs_tlast)
  else $error("ij2_cs_chk: partial beat before the end of a tile-part");

  // tlast only at the end of the staged tile-part, checked where the output slice takes the
  // beat, because the port hands it over a cycle or more later
  a_last_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_back.u_out.beat_out_valid && u_back.u_out.beat_out_ready && u_back.u_out.out_tlast_q
      |=> state_q == 6'd16)
  else $error("ij2_cs_chk: tlast before the end of the tile-part");

  // read-back only after every staging write was answered
  a_read_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == 6'd15) && mem_ar_valid |-> wr_out == 6'd0)
  else $error("ij2_cs_chk: read-back with %0d writes unanswered", wr_out);

  a_ev_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_valid && !ev_ready |=> ev_valid && $stable(
      ev_data
  ))
  else $error("ij2_cs_chk: event dropped or changed before it was taken");

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !t2_tk_ready && !m_cs_tvalid)
  else $error("ij2_cs_chk: handshake active in reset");

endmodule

bind ij2_cs ij2_cs_chk u_chk (.*);
