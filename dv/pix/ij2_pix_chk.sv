// Pixel input unit checkers

module ij2_pix_chk (
    input logic clk,
    input logic rst_n,
    input logic [3:0] s_pix_tready,
    input logic [3:0] pix_sof_req,
    input logic [3:0] regs_sof_grant,
    input logic pix_row_valid,
    input logic pix_row_ready,
    input logic [55:0] pix_row_data,
    input logic mem_aw_valid,
    input logic mem_aw_ready,
    input logic [31:0] mem_aw_addr,
    input logic [3:0] mem_aw_len,
    input logic mem_w_valid,
    input logic mem_w_ready,
    input logic mem_w_last,
    input logic [15:0] mem_w_strb,
    input logic mem_b_valid,
    input logic ev_valid,
    input logic ev_ready,
    input logic [63:0] ev_data
);

  // quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> s_pix_tready == 0 && !mem_aw_valid &&
                   !mem_w_valid && !pix_row_valid && !ev_valid && pix_sof_req == 0);

  // held until taken
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) mem_aw_valid && !mem_aw_ready |=>
                   mem_aw_valid && $stable(mem_aw_addr) && $stable(mem_aw_len));
  a_row_hold :
  assert property (@(posedge clk) disable iff (!rst_n) pix_row_valid && !pix_row_ready |=>
                   pix_row_valid && $stable(pix_row_data));
  a_ev_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ev_valid && !ev_ready |=>
                   ev_valid && $stable(ev_data));
  a_sof_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ($past(pix_sof_req) & ~pix_sof_req & ~$past(regs_sof_grant)) == 0);

  // burst shape
  a_aw_align :
  assert property (@(posedge clk) disable iff (!rst_n) mem_aw_valid |-> mem_aw_addr[3:0] == 0);
  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mem_aw_valid |-> {1'b0, mem_aw_addr[11:4]} + {5'd0, mem_aw_len} < 9'd256);
  a_w_strb :
  assert property (@(posedge clk) disable iff (!rst_n) mem_w_valid |-> mem_w_strb == 16'hFFFF);

  // W only for accepted AW, responses only for finished bursts
  int aw_done;
  int w_done;
  int b_done;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_done <= 0;
      w_done <= 0;
      b_done <= 0;
    end else begin
      aw_done <= aw_done + (mem_aw_valid && mem_aw_ready);
      w_done <= w_done + (mem_w_valid && mem_w_ready && mem_w_last);
      b_done <= b_done + mem_b_valid;
    end
  end
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) mem_w_valid |-> w_done < aw_done);
  a_b_after_w :
  assert property (@(posedge clk) disable iff (!rst_n) mem_b_valid |-> b_done < w_done);
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) aw_done - b_done <= 16);

endmodule

module ij2_pix_wr_chk (
    input logic clk,
    input logic rst_n,
    input logic track_out_valid,
    input logic mem_b_valid,
    input logic [3:0] beat_valid,
    input logic [3:0] beat_room
);

  // queues never overflow or underflow
  a_track_head :
  assert property (@(posedge clk) disable iff (!rst_n) mem_b_valid |-> track_out_valid);
  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) (beat_valid & ~beat_room) == 0);

endmodule

module ij2_pix_issue_chk (
    input logic clk,
    input logic rst_n,
    input logic [23:0] avail_q,
    input logic [4:0] outstanding_q
);

  // bursts and buffered beats stay within their bounds
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q <= 16);
  a_avail_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   avail_q[5:0] <= 32 && avail_q[11:6] <= 32 && avail_q[17:12] <= 32 &&
                   avail_q[23:18] <= 32);

endmodule

bind ij2_pix ij2_pix_chk u_chk (.*);
bind ij2_pix_wr ij2_pix_wr_chk u_chk (.*);
bind ij2_pix_issue ij2_pix_issue_chk u_chk (.*);
