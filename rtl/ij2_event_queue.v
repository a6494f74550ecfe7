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
  reg taken_q;
  wire full_lost;
  wire unc_lost;
  wire [LOST_W:0] lost_sum;

  // An uncorrectable entry is dropped inside the queue before it is offered, so it is lost like
  // an entry that meets a full queue.
  ij2_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .DROP_UNC(1)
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

  // Tell a dropped entry from one taken as read, which raises the same flag a cycle later.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= 1'b0;
    end else begin
      taken_q <= ev_valid & ev_ready;
    end
  end

  // count entries that meet a full queue or are dropped
  assign full_lost = in_valid & ~in_ready;
  assign unc_lost  = queue_unc & ~taken_q;
  assign lost_sum  = {1'b0, ev_lost_q} + {{LOST_W{1'b0}}, full_lost} + {{LOST_W{1'b0}}, unc_lost};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_lost_q <= {LOST_W{1'b0}};
    end else if (lost_sum[LOST_W]) begin
      ev_lost_q <= {LOST_W{1'b1}};
    end else begin
      ev_lost_q <= lost_sum[LOST_W-1:0];
    end
  end

  // Status this block leaves unused, gathered for the linter.
  wire unused_count = &{1'b0, count};

endmodule
