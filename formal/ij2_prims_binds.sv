// Proof properties bound into the primitives

bind ij2_fifo ij2_queue_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH + HEAD_W)
) u_fv_queue (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);

bind ij2_reg_slice ij2_queue_sva #(
    .WIDTH(WIDTH),
    .DEPTH(2)
) u_fv_queue (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);

bind ij2_vote_word ij2_vote_word_sva #(
    .WIDTH(WIDTH)
) u_fv_vote (
    .clk     (clk),
    .rst_n   (rst_n),
    .we      (we),
    .q       (q),
    .err_cor (err_cor),
    .err_unc (err_unc),
    .copy_a_q(copy_a_q),
    .copy_b_q(copy_b_q),
    .copy_c_q(copy_c_q)
);

bind ij2_vote_bit ij2_vote_bit_sva #(
    .WIDTH(WIDTH)
) u_fv_vote (
    .clk     (clk),
    .rst_n   (rst_n),
    .q       (q),
    .copy_a_q(copy_a_q),
    .copy_b_q(copy_b_q),
    .copy_c_q(copy_c_q)
);
