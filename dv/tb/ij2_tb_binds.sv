// Testbench binds into the design

// register upset targets
bind ij2_ram_sp ij2_tb_upset_ram #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .ADDR_W(ADDR_W)
) u_tb_upset (
    .clk(clk),
    .en(en),
    .we(we),
    .addr(addr)
);

bind fakeram7_2048x39 ij2_tb_upset_macro #(
    .WIDTH(39),
    .DEPTH(2048),
    .ADDR_W(11)
) u_tb_upset (
    .clk(clk),
    .en(ce_in),
    .we(we_in),
    .addr(addr_in)
);

bind fakeram7_256x256 ij2_tb_upset_macro #(
    .WIDTH(256),
    .DEPTH(256),
    .ADDR_W(8)
) u_tb_upset (
    .clk(clk),
    .en(ce_in),
    .we(we_in),
    .addr(addr_in)
);

bind fakeram7_256x34 ij2_tb_upset_macro #(
    .WIDTH(34),
    .DEPTH(256),
    .ADDR_W(8)
) u_tb_upset (
    .clk(clk),
    .en(ce_in),
    .we(we_in),
    .addr(addr_in)
);

bind fakeram7_256x32 ij2_tb_upset_macro #(
    .WIDTH(32),
    .DEPTH(256),
    .ADDR_W(8)
) u_tb_upset (
    .clk(clk),
    .en(ce_in),
    .we(we_in),
    .addr(addr_in)
);

bind fakeram7_128x64 ij2_tb_upset_macro #(
    .WIDTH(64),
    .DEPTH(128),
    .ADDR_W(7)
) u_tb_upset (
    .clk(clk),
    .en(ce_in),
    .we(we_in),
    .addr(addr_in)
);

bind fakeram7_64x28 ij2_tb_upset_macro #(
    .WIDTH(28),
    .DEPTH(64),
    .ADDR_W(6)
) u_tb_upset (
    .clk(clk),
    .en(ce_in),
    .we(we_in),
    .addr(addr_in)
);

bind fakeram7_64x25 ij2_tb_upset_macro #(
    .WIDTH(25),
    .DEPTH(64),
    .ADDR_W(6)
) u_tb_upset (
    .clk(clk),
    .en(ce_in),
    .we(we_in),
    .addr(addr_in)
);

bind fakeram7_64x21 ij2_tb_upset_macro #(
    .WIDTH(21),
    .DEPTH(64),
    .ADDR_W(6)
) u_tb_upset (
    .clk(clk),
    .en(ce_in),
    .we(we_in),
    .addr(addr_in)
);

bind ij2_ram_secded ij2_tb_upset_secded u_tb_upset (.clk(clk));

bind ij2_secded_dec ij2_tb_upset_decoder u_tb_upset (.clk(1'b0));

bind ij2_vote_word ij2_tb_upset_vote_word #(.WIDTH(WIDTH)) u_tb_upset (.clk(clk));

bind ij2_regs_vote ij2_tb_upset_regs_vote #(.WIDTH(WIDTH)) u_tb_upset (.clk(clk));

bind ij2_fifo ij2_tb_upset_queue #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_tb_upset (
    .clk(clk),
    .rst_n(rst_n),
    .in_fire(store_push),
    .out_fire(store_pop),
    .held(count_q),
    .wr_ptr(wr_ptr_q),
    .rd_ptr(rd_ptr_q)
);

bind ij2_vote_bit ij2_tb_upset_vote_bit #(.WIDTH(WIDTH)) u_tb_upset (.clk(clk));

bind ij2_fifo_vote ij2_tb_upset_voted_queue u_tb_voted_queue ();

bind ij2_rst_sync ij2_tb_upset_rst_sync u_tb_upset (.clk(clk));

bind ij2_port_slice ij2_tb_upset_port u_tb_upset (
    .clk(clk),
    .main_valid(main_valid_q),
    .skid_valid(skid_valid_q),
    .in_valid(in_valid),
    .out_ready(out_ready)
);

bind ij2_reg_slice ij2_tb_upset_slice u_tb_upset (
    .clk(clk),
    .main_valid(main_valid_q),
    .in_fire(in_fire),
    .out_fire(out_fire)
);

bind ij2_disp_slots ij2_tb_upset_slot_words u_tb_upset (
    .clk(clk),
    .slot_busy(slot_busy),
    .wr_valid(wr_valid)
);

// check dispatch and retirement on the dispatcher ports
bind ij2_disp ij2_tb_chk_retire u_tb_retire (.*);

// check codewords on the memory port against engine results
bind ij2_top ij2_tb_chk_codeword u_tb_codeword (.*);
