// Dispatcher assertions

module ij2_disp_chk (
    input logic clk,
    input logic rst_n,
    input logic cst_desc_valid,
    input logic cst_desc_ready,
    input logic [79:0] cst_desc_data,
    input logic [7:0] disp_job_valid,
    input logic [7:0] eng_job_ready,
    input logic [703:0] disp_job_data,
    input logic [7:0] disp_kill_valid,
    input logic disp_ret_valid,
    input logic disp_ret_ready,
    input logic [139:0] disp_ret_data,
    input logic cs_reenc_valid,
    input logic cs_reenc_ready,
    input logic [79:0] cs_reenc_data,
    input logic [7:0] disp_fenced,
    input logic ev_valid,
    input logic ev_ready,
    input logic [63:0] ev_data,
    input logic allocate,
    input logic rob_in_ready,
    input logic [80:0] rob_head_entry,
    input logic rob_pop,
    input logic head_unc,
    input logic retry_push,
    input logic retry_in_ready,
    input logic [4:0] inflight_q,
    input logic dispatch,
    input logic [2:0] disp_eng,
    input logic [15:0] slot_busy,
    input logic [79:0] alloc_desc,
    input logic take_reenc
);

  // hold every handshake until taken
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|(disp_job_valid & ~eng_job_ready)) |=>
      (disp_job_valid == $past(disp_job_valid)) && (disp_job_data == $past(disp_job_data)))
  else $error("job withdrawn before the engine took it");

  a_job_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(disp_job_valid))
  else $error("job presented to two engines");

  a_ret_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    disp_ret_valid && !disp_ret_ready |=> disp_ret_valid && $stable(disp_ret_data))
  else $error("retirement withdrawn before it was taken");

  a_ev_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ev_valid && !ev_ready |=> ev_valid && $stable(ev_data))
  else $error("event withdrawn before it was taken");

  // refuse transfers in reset
  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !cst_desc_ready && !cs_reenc_ready)
  else $error("input ready during reset");

  // keep one engine unfenced
  a_last_engine :
  assert property (@(posedge clk) disable iff (!rst_n) disp_fenced != 8'hFF)
  else $error("every engine fenced");

  // never overflow the reorder buffer or the retry queue
  a_rob_room :
  assert property (@(posedge clk) disable iff (!rst_n) allocate |-> rob_in_ready)
  else $error("reorder buffer overflow");

  a_retry_room :
  assert property (@(posedge clk) disable iff (!rst_n) retry_push |-> retry_in_ready)
  else $error("retry queue overflow");

  a_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_q <= 5'd16)
  else $error("more jobs in flight than engine slots");

  // dispatch only into a free slot of an unfenced engine
  a_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    dispatch |-> !(slot_busy[2*disp_eng] && slot_busy[2*disp_eng+1]) && !disp_fenced[disp_eng])
  else $error("dispatch to a full or fenced engine");

  // shadow the reorder buffer: every allocation retires once, in order
  logic [80:0] shadow[$];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow.delete();
    end else begin
      if (rob_pop) begin
        if (shadow.size() == 0) begin
          $error("retirement without an allocation");
        end else begin
          // an unreadable entry retires as read, with zero passes
          if (shadow[0] != rob_head_entry && !head_unc) begin
            $error("retired entry %h, expected %h", rob_head_entry, shadow[0]);
          end
          void'(shadow.pop_front());
        end
      end
      if (allocate) begin
        shadow.push_back({take_reenc, alloc_desc});
      end
    end
  end

endmodule

module ij2_disp_slots_chk (
    input logic clk,
    input logic rst_n,
    input logic [15:0] slot_busy,
    input logic wr_valid,
    input logic [3:0] wr_slot,
    input logic [87:0] wr_job,
    input logic [7:0] disp_kill_valid,
    input logic [47:0] disp_kill_id,
    input logic [7:0] eng_res_valid,
    input logic [551:0] eng_res_data
);

  // observe the job ids held by the slots at the write port
  logic [5:0] held_id[16];
  always_ff @(posedge clk) begin
    if (wr_valid) held_id[wr_slot] <= wr_job[85:80];
  end

  // allow one owner per job id
  for (genvar first = 0; first < 16; first++) begin : g_first
    for (genvar second = first + 1; second < 16; second++) begin : g_second
      a_owner :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(slot_busy[first] && slot_busy[second] && held_id[first] == held_id[second]))
      else $error("job id %0d held by slots %0d and %0d", held_id[first], first, second);
    end
  end

  // match every result to a busy slot of its engine, or to a job id it was told to kill
  for (genvar engine = 0; engine < 8; engine++) begin : g_result
    logic [5:0] res_id;
    logic [63:0] killed_ids;
    assign res_id = eng_res_data[engine*69+:6];
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) killed_ids <= '0;
      else if (disp_kill_valid[engine]) killed_ids[disp_kill_id[engine*6+:6]] <= 1'b1;
    end
    a_result_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      eng_res_valid[engine] |->
        (slot_busy[2*engine] && held_id[2*engine] == res_id) ||
        (slot_busy[2*engine+1] && held_id[2*engine+1] == res_id) ||
        (disp_kill_valid[engine] && disp_kill_id[engine*6+:6] == res_id) ||
        killed_ids[res_id])
    else $error("engine %0d result for job %0d it was not given", engine, res_id);
  end

  // never put a job on an engine holding the same id
  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid |-> !slot_busy[wr_slot] &&
      !(slot_busy[wr_slot ^ 4'd1] && held_id[wr_slot ^ 4'd1] == wr_job[85:80]))
  else $error("job written over a busy slot or beside its own id");

endmodule

bind ij2_disp ij2_disp_chk u_chk (.*);
bind ij2_disp_slots ij2_disp_slots_chk u_slots_chk (.*);
