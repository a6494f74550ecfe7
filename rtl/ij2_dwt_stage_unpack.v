// DWT staging sample pairs

`include "ij2_widths.vh"

module ij2_dwt_stage_unpack #(
    parameter UINFO_W = 58
) (
    input wire clk,
    input wire rst_n,

    // tile described by the reader
    input wire info_valid,
    output wire info_ready,
    input wire [UINFO_W-1:0] info_data,

    // returned beats
    input wire beat_valid,
    input wire [`IJ2_DATA_W-1:0] beat_data,
    output wire beat_pop,

    // level-1 sample pairs
    output wire pair_valid,
    input wire pair_ready,
    output wire [2*`IJ2_COEF_W-1:0] pair_data,
    output wire vote_err,
    output wire queue_cor,
    output wire queue_unc
);

  `include "ij2_defs.vh"
  `include "ij2_dwt_stage.vh"

  wire uinfo_valid;
  wire uinfo_pop;
  wire [UINFO_W-1:0] uinfo_data;

  ij2_fifo #(
      .WIDTH(UINFO_W),
      .DEPTH(2)
  ) u_uinfo_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(info_valid),
      .in_ready(info_ready),
      .in_data(info_data),
      .out_valid(uinfo_valid),
      .out_ready(uinfo_pop),
      .out_data(uinfo_data),
      .count(),
      .err_cor(queue_cor),
      .err_unc(queue_unc)
  );

  // unpack sample pairs
  wire [11:0] u_line_q;
  reg  [11:0] u_line_d;
  wire [10:0] u_pair_q;
  reg  [10:0] u_pair_d;
  wire [11:0] u_w = uinfo_data[11:0];
  wire [11:0] u_h = uinfo_data[23:12];
  wire [31:0] u_bad = uinfo_data[55:24];
  wire [ 1:0] u_code = uinfo_data[57:56];
  wire [ 4:0] u_group = bad_group(u_line_q[10:3], u_code);
  wire        u_line_bad = u_bad[u_group];
  wire [10:0] u_pairs = u_w[11:1] + {10'd0, u_w[0]};
  wire        u_last_pair = (u_pair_q + 11'd1 == u_pairs);
  wire        u_last_line = (u_line_q + 12'd1 == u_h);
  wire [31:0] u_lane = beat_data[{u_pair_q[1:0], 5'd0}+:32];
  wire        u_odd_in = ({u_pair_q, 1'b1} < u_w);
  wire        pair_fire = pair_valid && pair_ready;

  assign pair_valid = uinfo_valid && (u_line_bad || beat_valid);
  assign beat_pop = pair_fire && !u_line_bad && (u_last_pair || (u_pair_q[1:0] == 2'd3));
  assign uinfo_pop = pair_fire && u_last_pair && u_last_line;
  assign pair_data = u_line_bad ? {2 * IJ2_COEF_W{1'b0}} : {
    {(IJ2_COEF_W - 16) {u_lane[31] & u_odd_in}},
    u_lane[31:16] & {16{u_odd_in}},
    {(IJ2_COEF_W - 16) {u_lane[15]}},
    u_lane[15:0]
  };

  always @(*) begin
    u_line_d = u_line_q;
    u_pair_d = u_pair_q;
    if (pair_fire) begin
      if (u_last_pair) begin
        u_pair_d = 11'd0;
        u_line_d = u_last_line ? 12'd0 : u_line_q + 12'd1;
      end else begin
        u_pair_d = u_pair_q + 11'd1;
      end
    end
  end

  localparam UNPACK_W = 23;

  ij2_vote_bit #(
      .WIDTH(UNPACK_W),
      .RESET_VALUE({12'd0, 11'd0})
  ) u_unpack (
      .clk(clk),
      .rst_n(rst_n),
      .d({u_line_d, u_pair_d}),
      .q({u_line_q, u_pair_q}),
      .err(vote_err)
  );

endmodule
