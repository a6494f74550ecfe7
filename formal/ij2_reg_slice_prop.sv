// Register slice proof harness

module ij2_reg_slice_prop #(
    parameter WIDTH = 4
) (
    input wire             clk,
    input wire             rst_n,
    input wire             in_valid,
    input wire [WIDTH-1:0] in_data,
    input wire             out_ready,
    input wire             pick
);

  wire             in_ready;
  wire             out_valid;
  wire [WIDTH-1:0] out_data;
  wire [      1:0] held;
  reg              started_q = 1'b0;
  reg              live_q;
  reg              drained_q;

  ij2_reg_slice #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .err_cor  (),
      .err_unc  ()
  );

  ij2_fv_queue #(
      .WIDTH(WIDTH),
      .DEPTH(2)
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

  // Ready drops only with both registers full. The slice cannot be full
  // after a cycle with out_ready high, so a stream that is never held
  // back moves one word per cycle.
  always @(posedge clk) drained_q <= out_ready;

  always @(*) begin
    if (!rst_n) begin
      assert (!in_ready);
    end else begin
      assert (in_ready == (live_q && held < 2'd2));
      if (started_q && drained_q) begin
        assert (held < 2'd2);
      end
    end
  end

endmodule
