// Watchdog down-counter

module ij2_disp_timer #(
    parameter WIDTH = 32,
    parameter SEG_W = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             load,
    input  wire [WIDTH-1:0] load_value,
    input  wire             tick,
    output wire             zero,
    output wire             err
);

  localparam NSEG = WIDTH / SEG_W;
  localparam STATE_W = WIDTH + NSEG - 1;

  // The count is kept in segments, and a segment that wraps passes its borrow to the next one a
  // cycle later. A tick therefore never ripples further than one segment, and the count stays
  // exact because a borrow reaches the top segment long before the bottom one wraps again.
  wire [STATE_W-1:0] state_q;
  reg  [STATE_W-1:0] state_d;
  wire [  WIDTH-1:0] count;
  wire [ NSEG-2:0] borrow;
  wire upper_zero;

  assign count  = state_q[WIDTH-1:0];
  assign borrow = state_q[WIDTH+:NSEG-1];
  assign upper_zero = (count[WIDTH-1:SEG_W] == {(WIDTH - SEG_W) {1'b0}}) &
      (borrow == {(NSEG - 1) {1'b0}});
  assign zero = upper_zero & (count[SEG_W-1:0] == {SEG_W{1'b0}});

  // step the segments
  integer seg;
  always @* begin
    state_d = state_q;
    if (load) begin
      state_d = {{(NSEG - 1) {1'b0}}, load_value};
    end else begin
      if (tick && !zero) begin
        state_d[SEG_W-1:0] = count[SEG_W-1:0] - 1'b1;
        state_d[WIDTH] = (count[SEG_W-1:0] == {SEG_W{1'b0}});
      end else begin
        state_d[WIDTH] = 1'b0;
      end
      for (seg = 1; seg < NSEG; seg = seg + 1) begin
        if (borrow[seg-1]) begin
          state_d[seg*SEG_W+:SEG_W] = count[seg*SEG_W+:SEG_W] - 1'b1;
        end
        if (seg < NSEG - 1) begin
          state_d[WIDTH+seg] = borrow[seg-1] & (count[seg*SEG_W+:SEG_W] == {SEG_W{1'b0}});
        end
      end
    end
  end

  ij2_vote_bit #(
      .WIDTH(STATE_W)
  ) u_state (
      .clk(clk),
      .rst_n(rst_n),
      .d(state_d),
      .q(state_q),
      .err(err)
  );

endmodule
