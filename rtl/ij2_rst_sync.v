// Reset synchronizer

module ij2_rst_sync (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out
);

  // Three chains of two flops, bit 0 the first stage. Synthesis would merge them, so they carry
  // keep and are also held by the constraints.
  (* keep = "true" *) reg [1:0] copy_a_q;
  (* keep = "true" *) reg [1:0] copy_b_q;
  (* keep = "true" *) reg [1:0] copy_c_q;

  // assert at once, release after two edges
  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      copy_a_q <= 2'b00;
      copy_b_q <= 2'b00;
      copy_c_q <= 2'b00;
    end else begin
      copy_a_q <= {copy_a_q[0], 1'b1};
      copy_b_q <= {copy_b_q[0], 1'b1};
      copy_c_q <= {copy_c_q[0], 1'b1};
    end
  end

  // The chains can release one edge apart, because each first stage resolves the release on its
  // own, so a disagreement is not counted as an upset. The majority still releases cleanly.
  assign rst_n_out = (copy_a_q[1] & copy_b_q[1]) | (copy_b_q[1] & copy_c_q[1]) |
                     (copy_a_q[1] & copy_c_q[1]);

endmodule
