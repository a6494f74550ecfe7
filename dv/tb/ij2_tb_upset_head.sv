// Upset injection into coded queue heads

// Register both head copies of the codestream unit's park queue
module ij2_tb_upset_park_head (
    input logic clk,
    input logic rst_n,
    input logic head_valid,
    input logic out_fire,
    input logic err_cor,
    input logic copy_unc
);
  import ij2_tb_pkg::*;

  localparam int CODE_W = $bits(ij2_cs_park.g_copy[0].head_code_q);

  string path[2];
  int index[2] = '{-1, -1};
  int wait_cycles = -1;
  int watch_copy = -1;
  bit watch_double = 0;
  bit taken = 0;

  initial begin
    for (int copy = 0; copy < 2; copy++) begin
      path[copy] = $sformatf("%s.g_copy[%0d].head_code_q", ij2_tb_parent_path($sformatf("%m")), copy);
      upset_register(UPSET_RAM, path[copy]);
    end
    wait (upset_registry_ready);
    for (int copy = 0; copy < 2; copy++) index[copy] = upset_index_of(UPSET_RAM, path[copy]);
  end

  function automatic void flip_head(int copy, int bit_index);
    if (copy == 0) ij2_cs_park.g_copy[0].head_code_q[bit_index] = ~ij2_cs_park.g_copy[0].head_code_q[bit_index];
    else ij2_cs_park.g_copy[1].head_code_q[bit_index] = ~ij2_cs_park.g_copy[1].head_code_q[bit_index];
  endfunction

  // Follow a flipped message until it is taken, and check that the queue reports it then
  always @(posedge clk) begin
    if (taken) begin
      if (watch_double ? !copy_unc : !err_cor)
        fail("upset", $sformatf("%s taken without a %s", path[watch_copy], watch_double ? "copy error" : "correction"));
      taken = 0;
      watch_copy = -1;
    end
    if (watch_copy >= 0 && !rst_n) begin
      upset_ram_overwritten++;
      note("upset", $sformatf("%s cleared by reset", path[watch_copy]));
      watch_copy = -1;
    end
    if (watch_copy >= 0 && out_fire) begin
      upset_ram_read++;
      if (watch_double) upset_double_read++;
      note("upset", $sformatf("%s word taken", path[watch_copy]));
      taken = 1;
    end
  end

  // Flip bits of the message the head holds, waiting up to upset_write_wait cycles for one
  always @(negedge clk) begin
    for (int copy = 0; copy < 2; copy++) begin
      if (upset_go && !upset_done && upset_target_kind == UPSET_RAM && upset_target_index == index[copy]) begin
        int bit_index;
        if (wait_cycles < 0) wait_cycles = 0;
        bit_index = upset_bit_pick % CODE_W;
        if (head_valid) begin
          flip_head(copy, bit_index);
          if (upset_flip_bits > 1) flip_head(copy, (bit_index + 1) % CODE_W);
          upset_report = $sformatf("%s bit %0d%s", path[copy], bit_index,
                                   upset_flip_bits > 1 ? " and the next" : "");
          watch_copy = copy;
          watch_double = upset_flip_bits > 1;
          upset_applied = 1;
          upset_done = 1;
          wait_cycles = -1;
        end else if (wait_cycles++ > upset_write_wait) begin
          upset_report = $sformatf("%s held no message", path[copy]);
          upset_done = 1;
          wait_cycles = -1;
        end
      end
    end
  end
endmodule

bind ij2_cs_park ij2_tb_upset_park_head u_tb_upset_head (
    .clk(clk),
    .rst_n(rst_n),
    .head_valid(head_valid),
    .out_fire(out_fire),
    .err_cor(err_cor),
    .copy_unc(copy_unc)
);
