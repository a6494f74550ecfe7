// Flop that rises after reset

module ij2_live (
    input  wire clk,
    input  wire rst_n,
    output reg  live
);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
    end else begin
      live <= 1'b1;
    end
  end

endmodule
