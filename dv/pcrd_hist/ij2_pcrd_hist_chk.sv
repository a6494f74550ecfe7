// Rate allocation histogram checkers

module ij2_pcrd_bin_chk #(
    parameter TAG_W = 1
) (
    input wire clk,
    input wire rst_n,
    input wire advance,
    input wire in_valid,
    input wire out_valid,
    input wire out_first,
    input wire [10:0] out_bin,
    input wire [10:0] out_raw
);

  logic [10:0] last_bin_q;
  logic seen_q;

  // keep the bin of the last segment taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
    end else if (advance && out_valid) begin
      seen_q <= 1'b1;
      last_bin_q <= out_bin;
    end
  end

  // bins are -1 or 0..1023
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> !$isunknown({out_first, out_bin, out_raw}) &&
      (out_raw == 11'h7FF || out_raw < 11'd1024) && (out_bin == 11'h7FF || out_bin < 11'd1024))
  else $error("ij2_pcrd_bin_chk: bin out of range or unknown");

  // the prefix bin never exceeds the own bin
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> $signed(out_bin) <= $signed(out_raw))
  else $error("ij2_pcrd_bin_chk: prefix bin above the own bin");

  // prefix bins never grow along a block
  assert property (@(posedge clk) disable iff (!rst_n)
      advance && out_valid && !out_first && seen_q |-> $signed(out_bin) <= $signed(last_bin_q))
  else $error("ij2_pcrd_bin_chk: prefix bin grew inside a block");

  // a block starts with its own bin
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_first |-> out_bin == out_raw)
  else $error("ij2_pcrd_bin_chk: first prefix bin differs from the own bin");

  // valid never appears without input
  assert property (@(posedge clk) disable iff (!rst_n)
      !advance |=> $stable(out_valid))
  else $error("ij2_pcrd_bin_chk: valid moved without advance");

endmodule
