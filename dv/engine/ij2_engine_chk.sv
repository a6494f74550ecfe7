// Tier-1 engine bound checker

module ij2_engine_chk (
    input logic clk,
    input logic rst_n,

    input logic        job_valid,
    input logic        job_ready,
    input logic [87:0] job_data,
    input logic        res_valid,
    input logic [68:0] res_data,
    input logic        start_valid,
    input logic [ 5:0] start_id,
    input logic        kill_valid,
    input logic [ 5:0] kill_id,

    input logic        mem_ar_valid,
    input logic        mem_ar_ready,
    input logic [31:0] mem_ar_addr,
    input logic [ 3:0] mem_ar_len,
    input logic        mem_aw_valid,
    input logic        mem_aw_ready,
    input logic [31:0] mem_aw_addr,
    input logic [ 3:0] mem_aw_len,
    input logic        mem_w_valid,
    input logic        mem_w_ready,
    input logic        mem_w_last,
    input logic        ev_valid,
    input logic        ev_ready,
    input logic [63:0] ev_data,

    // internal streams
    input logic       mq_init,
    input logic       mq_byte_valid,
    input logic       mq_pass_valid,
    input logic       mq_final_valid,
    input logic       cw_byte_fire,
    input logic [7:0] cw_byte,
    input logic [4:0] wr_fifo_count,
    input logic       dec_valid,
    input logic       dec_ready,
    input logic [4:0] dec_cx
);

  logic [63:0] open_q;
  logic [ 7:0] last_byte_q;
  int          w_credit_q;
  int          w_beat_q;
  logic [ 3:0] w_len_q[$];

  wire  [ 5:0] job_id = job_data[85:80];
  wire  [ 5:0] res_id = res_data[5:0];

  // jobs in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      if (job_valid && job_ready) open_q[job_id] <= 1'b1;
      if (kill_valid) open_q[kill_id] <= 1'b0;
      if (res_valid) open_q[res_id] <= 1'b0;
    end
  end

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !job_ready && !res_valid && !mem_ar_valid && !mem_aw_valid)
  else $error("ij2_engine_chk: engine offers a transfer in reset");

  // The record stage counts pass and codeword ends without a handshake, so
  // the byte-out stage must offer none of them while reset is asserted. The
  // first reset cycle is skipped because a random start state holds until
  // the first edge.
  a_coder_quiet_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !mq_byte_valid && !mq_pass_valid && !mq_final_valid)
  else $error("ij2_engine_chk: MQ byte-out offers a byte or a pass end in reset");

  a_job_new :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && job_ready |-> !open_q[job_id])
  else $error("ij2_engine_chk: job %0d accepted while still in flight", job_id);

  a_job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready |=> job_valid && $stable(job_data))
  else $error("ij2_engine_chk: job offer changed before it was taken");

  a_result_open :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> open_q[res_id])
  else $error("ij2_engine_chk: result for job %0d, which is not in flight", res_id);

  a_start_open :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> open_q[start_id])
  else $error("ij2_engine_chk: start of job %0d, which is not in flight", start_id);

  // memory requests
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_ar_valid && !mem_ar_ready |=> mem_ar_valid && $stable(mem_ar_addr) && $stable(mem_ar_len))
  else $error("ij2_engine_chk: read request changed before it was taken");

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_aw_valid && !mem_aw_ready |=> mem_aw_valid && $stable(mem_aw_addr) && $stable(mem_aw_len))
  else $error("ij2_engine_chk: write request changed before it was taken");

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_ar_valid |-> mem_ar_addr[3:0] == 4'd0 && {1'b0, mem_ar_addr[11:4]} + mem_ar_len <= 9'd255)
  else $error("ij2_engine_chk: read burst %h+%0d crosses 4 KB", mem_ar_addr, mem_ar_len);

  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_aw_valid |-> mem_aw_addr[3:0] == 4'd0 && {1'b0, mem_aw_addr[11:4]} + mem_aw_len <= 9'd255)
  else $error("ij2_engine_chk: write burst %h+%0d crosses 4 KB", mem_aw_addr, mem_aw_len);

  a_aw_buffered :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_aw_valid |-> wr_fifo_count > {1'b0, mem_aw_len})
  else $error("ij2_engine_chk: write burst requested before its beats are buffered");

  // write beats belong to an accepted burst and end it with last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_len_q.delete();
      w_beat_q <= 0;
    end else begin
      if (mem_aw_valid && mem_aw_ready) w_len_q.push_back(mem_aw_len);
      if (mem_w_valid && mem_w_ready) begin
        if (w_len_q.size() == 0) begin
          $error("ij2_engine_chk: write beat without a burst");
        end else if (mem_w_last != (w_beat_q == int'(w_len_q[0]))) begin
          $error("ij2_engine_chk: last flag on beat %0d of a %0d-beat burst", w_beat_q,
                 int'(w_len_q[0]) + 1);
        end
        if (w_len_q.size() != 0 && w_beat_q == int'(w_len_q[0])) begin
          void'(w_len_q.pop_front());
          w_beat_q <= 0;
        end else begin
          w_beat_q <= w_beat_q + 1;
        end
      end
    end
  end

  // codeword bytes: nothing above 0x8F after 0xFF
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_byte_q <= 8'h00;
    end else if (mq_init) begin
      last_byte_q <= 8'h00;
    end else if (cw_byte_fire) begin
      last_byte_q <= cw_byte;
    end
  end

  a_stuffing :
  assert property (@(posedge clk) disable iff (!rst_n)
      cw_byte_fire && !mq_init && last_byte_q == 8'hFF |-> cw_byte <= 8'h8F)
  else $error("ij2_engine_chk: byte %h follows 0xFF", cw_byte);

  a_event_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_valid && !ev_ready |=> ev_valid && $stable(ev_data))
  else $error("ij2_engine_chk: event dropped or changed before it was taken");

  a_decision_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid && !dec_ready |=> dec_valid && $stable(dec_cx))
  else $error("ij2_engine_chk: decision changed before the MQ coder took it");

  a_context_range :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |-> dec_cx <= 5'd18)
  else $error("ij2_engine_chk: context %0d out of range", dec_cx);

endmodule

bind ij2_engine ij2_engine_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_valid     (job_valid),
    .job_ready     (job_ready),
    .job_data      (job_data),
    .res_valid     (res_valid),
    .res_data      (res_data),
    .start_valid   (start_valid),
    .start_id      (start_id),
    .kill_valid    (kill_valid),
    .kill_id       (kill_id),
    .mem_ar_valid  (mem_ar_valid),
    .mem_ar_ready  (mem_ar_ready),
    .mem_ar_addr   (mem_ar_addr),
    .mem_ar_len    (mem_ar_len),
    .mem_aw_valid  (mem_aw_valid),
    .mem_aw_ready  (mem_aw_ready),
    .mem_aw_addr   (mem_aw_addr),
    .mem_aw_len    (mem_aw_len),
    .mem_w_valid   (mem_w_valid),
    .mem_w_ready   (mem_w_ready),
    .mem_w_last    (mem_w_last),
    .ev_valid      (ev_valid),
    .ev_ready      (ev_ready),
    .ev_data       (ev_data),
    .mq_init       (cd_start_q),
    .mq_byte_valid (u_mq.bout_valid),
    .mq_pass_valid (u_mq.pass_valid),
    .mq_final_valid(u_mq.final_valid),
    .cw_byte_fire  (u_mq.bout_valid & u_mq.bout_ready),
    .cw_byte       (u_mq.bout_byte),
    .wr_fifo_count (u_mq.u_wr.fifo_count),
    .dec_valid     (dec_valid),
    .dec_ready     (dec_ready),
    .dec_cx        (dec_cx)
);
