// Reorder buffer proof assertions

module ij2_disp_rob_sva #(
    parameter DEPTH  = 64,
    parameter ADDR_W = 5
) (
    input logic              clk,
    input logic              rst_n,
    input logic              in_valid,
    input logic              in_ready,
    input logic [      80:0] in_data,
    input logic              out_valid,
    input logic              out_ready,
    input logic [      80:0] out_data,
    input logic              out_unc,
    input logic              err_cor,
    input logic              ram_en,
    input logic              ram_we,
    input logic [ADDR_W-1:0] ram_addr,
    input logic [     161:0] ram_wdata,
    input logic [     177:0] ram_wcode,
    input logic [     177:0] ram_rcode,
    input logic [     119:0] key_wcode,
    input logic [     119:0] key_rcode,
    input logic              read_valid_q,
    input logic [ADDR_W-1:0] read_word_q,
    input logic [  ADDR_W:0] head_q
);

  localparam CODE_W = 89;

  logic [80:0]  order_q    [$];
  logic [80:0]  oldest;
  int           held;
  int           wait_cycles;
  logic [177:0] written    [int];
  logic [119:0] key_written[int];
  logic [  1:0] damaged_q  [0:1];
  logic         read_clean;
  logic [161:0] round_trip;
  logic [  1:0] round_cor;
  logic [  1:0] round_unc;

  // decode every word as it is written
  for (genvar half = 0; half < 2; half++) begin : g_round
    ij2_secded_dec #(
        .DATA_W(81)
    ) u_dec (
        .code   (ram_wcode[half*CODE_W+:CODE_W]),
        .data   (round_trip[half*81+:81]),
        .err_cor(round_cor[half]),
        .err_unc(round_unc[half])
    );
  end

  logic         out_of_reset_q;

  // mirror allocation and retirement
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q.delete();
      wait_cycles = 0;
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
      wait_cycles = (order_q.size() > 0 && !out_valid) ? wait_cycles + 1 : 0;
      if (out_valid && out_ready && order_q.size() > 0) void'(order_q.pop_front());
      if (in_valid && in_ready) order_q.push_back(in_data);
    end
    held   = order_q.size();
    oldest = (held > 0) ? order_q[0] : '0;
  end

  // Record every word written through the port, so that a word read back unchanged can be told
  // from one upset while stored.
  always @(posedge clk) begin
    if (ram_en && ram_we) written[ram_addr] <= ram_wcode;
    if (ram_en && ram_we) key_written[ram_addr] <= key_wcode;
    if (read_valid_q) begin
      for (int half = 0; half < 2; half++) begin
        damaged_q[read_word_q[0]][half] <= !written.exists(read_word_q) ||
            ram_rcode[half*CODE_W+:CODE_W] != written[read_word_q][half*CODE_W+:CODE_W];
      end
    end
  end

  // A word is clean when its entries and their key copies read back as written.
  assign read_clean = read_valid_q && written.exists(read_word_q) && ram_rcode == written[read_word_q] &&
      key_written.exists(read_word_q) && key_rcode == key_written[read_word_q];

  a_rob_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> held > 0 && (out_unc || out_data == oldest))
  else $error("ij2_disp_rob: head entry is not the oldest one");

  a_rob_code_round_trip :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_en && ram_we |-> round_trip == ram_wdata && round_cor == 2'b00 && round_unc == 2'b00)
  else $error("ij2_disp_rob: a written word does not decode to itself");

  a_rob_ready_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_ready == (out_of_reset_q && held < DEPTH))
  else $error("ij2_disp_rob: ready %0d with %0d entries", in_ready, held);

  a_rob_head_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wait_cycles <= 2)
  else $error("ij2_disp_rob: no head entry for %0d cycles", $sampled(wait_cycles));

  a_rob_clean_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_clean |=> !err_cor)
  else $error("ij2_disp_rob: correction reported for a word read as written");

  a_rob_unc_damaged :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_unc |-> damaged_q[head_q[1]][head_q[0]])
  else $error("ij2_disp_rob: uncorrectable head entry from a word read as written");

endmodule
