// Scrubbed triple-voted register word

module ij2_regs_vote #(
    parameter WIDTH = 32,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input wire clk,
    input wire rst_n,
    input wire we,
    input wire [WIDTH-1:0] d,
    input wire scrub,
    output wire [WIDTH-1:0] q,
    output wire err_cor,
    output wire err_unc
);

  (* keep = "true" *) reg [WIDTH-1:0] copy_a_q;
  (* keep = "true" *) reg [WIDTH-1:0] copy_b_q;
  (* keep = "true" *) reg [WIDTH-1:0] copy_c_q;

  wire match_ab;
  wire match_bc;
  wire match_ac;
  wire vote_single;
  wire vote_none;
  wire [WIDTH-1:0] vote_bits;

  // compare the copies
  assign match_ab = (copy_a_q == copy_b_q);
  assign match_bc = (copy_b_q == copy_c_q);
  assign match_ac = (copy_a_q == copy_c_q);
  assign vote_single = (match_ab | match_bc | match_ac) & ~(match_ab & match_bc);
  assign vote_none = ~(match_ab | match_bc | match_ac);

  // take the bitwise majority
  assign vote_bits = (copy_a_q & copy_b_q) | (copy_b_q & copy_c_q) | (copy_a_q & copy_c_q);

  // A write wins over a scrub step of the same word. A word with no two
  // copies equal is rewritten from the bitwise majority as well, so the
  // same fault is reported once and not at every scrub round.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_a_q <= RESET_VALUE;
      copy_b_q <= RESET_VALUE;
      copy_c_q <= RESET_VALUE;
    end else if (we) begin
      copy_a_q <= d;
      copy_b_q <= d;
      copy_c_q <= d;
    end else if (scrub && (vote_single || vote_none)) begin
      copy_a_q <= vote_bits;
      copy_b_q <= vote_bits;
      copy_c_q <= vote_bits;
    end
  end

  assign q = vote_bits;
  assign err_cor = scrub & ~we & vote_single;
  assign err_unc = scrub & ~we & vote_none;

endmodule
