// Unknown correction flags

module ij2_xcheck_flag #(
    parameter string KIND = "voter"
) (
    input wire clk,
    input wire rst_n,
    input wire flag
);

  int reported = 0;

  // report an unknown flag once the reset is released
  always @(posedge clk) begin
    if (rst_n === 1'b1 && $isunknown(flag) && reported < 2) begin
      reported++;
      $error("xcheck: %s %m has an unknown correction flag", KIND);
    end
  end

endmodule

bind ij2_vote_bit ij2_xcheck_flag #(.KIND("bit voter")) u_xcheck (.clk(clk), .rst_n(rst_n), .flag(err));
bind ij2_vote_word ij2_xcheck_flag #(.KIND("word voter")) u_xcheck (.clk(clk), .rst_n(rst_n), .flag(err_cor));
bind ij2_ram_secded ij2_xcheck_flag #(.KIND("SECDED memory")) u_xcheck (.clk(clk), .rst_n(rst_n), .flag(err_cor));
bind ij2_fifo ij2_xcheck_flag #(.KIND("queue")) u_xcheck_cor (.clk(clk), .rst_n(rst_n), .flag(err_cor));
bind ij2_fifo ij2_xcheck_flag #(.KIND("queue")) u_xcheck_unc (.clk(clk), .rst_n(rst_n), .flag(err_unc));
