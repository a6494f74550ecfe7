// Proof properties bound into the dispatcher

module ij2_disp_sva_free (
    input  logic [ 7:0] eng_job_ready,
    input  logic [ 7:0] disp_fenced,
    input  logic [15:0] slot_busy,
    output logic [ 7:0] free_engines
);

  for (genvar engine = 0; engine < 8; engine++) begin : g_free
    assign free_engines[engine] = eng_job_ready[engine] && !disp_fenced[engine] &&
        !(slot_busy[2*engine] && slot_busy[2*engine+1]);
  end

endmodule

bind ij2_disp ij2_disp_sva_free u_fv_free (
    .eng_job_ready(eng_job_ready),
    .disp_fenced  (disp_fenced),
    .slot_busy    (slot_busy),
    .free_engines ()
);

bind ij2_disp ij2_disp_sva u_fv_disp (
    .clk           (clk),
    .rst_n         (rst_n),
    .allocate      (allocate),
    .alloc_desc    (alloc_desc),
    .disp_ret_valid(disp_ret_valid),
    .disp_ret_ready(disp_ret_ready),
    .disp_ret_data (disp_ret_data),
    .rob_pop       (rob_pop),
    .rob_unc       (rob_head_unc),
    .head_block    (new_valid && !new_desc[0] && !new_desc[78] && !new_desc[79]),
    .free_engines  (u_fv_free.free_engines),
    .out_valid_q   (out_valid_q),
    .rob_in_ready  (rob_in_ready),
    .inflight_q    (inflight_q),
    .dispatch      (dispatch)
);

bind ij2_disp_slots ij2_disp_slots_sva u_fv_slots (
    .clk      (clk),
    .rst_n    (rst_n),
    .slot_busy(slot_busy),
    .slot_id  (slot_id)
);

bind ij2_disp_rob ij2_disp_rob_sva #(
    .DEPTH (IJ2_ROB_DEPTH),
    .ADDR_W(ADDR_W)
) u_fv_rob (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .in_code  (in_code),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .out_unc  (out_unc),
    .err_cor  (err_cor),
    .head_code(head_code),
    .tail_q   (tail_q),
    .head_q   (head_q)
);
