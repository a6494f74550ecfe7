// Event queue with a lost count

module ij2_event_queue #(
    parameter WIDTH = 64,
    parameter DEPTH = 4,
    parameter LOST_W = 16
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire [WIDTH-1:0] in_data,
    output wire             ev_valid,
    input  wire             ev_ready,
    output wire [WIDTH-1:0] ev_data,
    output wire             queue_cor,
    output wire             queue_unc
);

  wire in_ready;
  wire [$clog2(DEPTH):0] count;
  reg [LOST_W-1:0] ev_lost_q;

  ij2_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ev_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_data),
      .out_valid(ev_valid),
      .out_ready(ev_ready),
      .out_data(ev_data),
      .count(count),
      .err_cor(queue_cor),
      .err_unc(queue_unc)
  );

  // Count events that meet a full queue, which are dropped.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_lost_q <= {LOST_W{1'b0}};
    end else if (in_valid && !in_ready && ev_lost_q != {LOST_W{1'b1}}) begin
      ev_lost_q <= ev_lost_q + 1'b1;
    end
  end

  // Status this block leaves unused, gathered for the linter.
  wire unused_count = &{1'b0, count};

endmodule
