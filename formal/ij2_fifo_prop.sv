// FIFO proof harness

module ij2_fifo_prop #(
    parameter WIDTH = 4,
    parameter DEPTH = 4,
    parameter HEAD_REG = 0
) (
    input wire             clk,
    input wire             rst_n,
    input wire             in_valid,
    input wire [WIDTH-1:0] in_data,
    input wire             out_ready,
    input wire             pick
);

  localparam CAPACITY = DEPTH + ((HEAD_REG != 0) ? 1 : 0);
  localparam HELD_W = $clog2(CAPACITY + 1);

  wire                   in_ready;
  wire                   out_valid;
  wire [      WIDTH-1:0] out_data;
  wire [$clog2(DEPTH):0] count;
  wire [     HELD_W-1:0] held;
  wire                   err_cor;
  wire                   err_unc;
  reg                    started_q = 1'b0;
  reg                    live_q;

  ij2_fifo #(
      .WIDTH   (WIDTH),
      .DEPTH   (DEPTH),
      .HEAD_REG(HEAD_REG)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count),
      .err_cor  (err_cor),
      .err_unc  (err_unc)
  );

  ij2_fv_queue #(
      .WIDTH(WIDTH),
      .DEPTH(CAPACITY)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_fire  (in_valid & in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_fire (out_valid & out_ready),
      .out_data (out_data),
      .pick     (pick),
      .held_q   (held)
  );

  // ready may rise from the first edge after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // start in reset
  always @(posedge clk) started_q <= 1'b1;

  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ready only with room, count exact, full rate, no error without an upset
  always @(*) begin
    if (!rst_n) begin
      assert (!in_ready);
    end else begin
      assert (count == held);
      assert (in_ready == (live_q && held < CAPACITY));
      assert (!err_cor && !err_unc);
    end
  end

endmodule
