// DWT staging read returns

`include "ij2_widths.vh"

module ij2_dwt_stage_return #(
    parameter MAX_BURSTS = 16,
    parameter SEQ_W = 8,
    parameter SIDE_W = 27
) (
    input wire clk,
    input wire rst_n,

    // bursts in flight
    input wire ar_fire,
    output wire side_ready,
    input wire [SIDE_W-1:0] side_in,
    input wire mem_r_valid,
    input wire mem_r_last,
    input wire mem_r_err,

    // staging buffers of finished rows
    input wire row_pop,
    output wire row_ready,
    input wire [SEQ_W+`IJ2_STREL_W-1:0] row_in,
    output wire dwt_strel_valid,
    output wire [`IJ2_STREL_W-1:0] dwt_strel_data,

    // lost staging reads
    output wire ev_valid,
    input wire ev_ready,
    output wire [`IJ2_EV_W-1:0] ev_data,
    output wire vote_err,
    output wire queue_cor,
    output wire queue_unc
);

  `include "ij2_defs.vh"

  localparam STREL_REC_W = IJ2_STREL_W + SEQ_W;

  wire [1:0] fifo_cor;
  wire [1:0] fifo_unc;
  wire [SEQ_W-1:0] done_seq_q;
  reg [SEQ_W-1:0] done_seq_d;

  // remember each burst
  wire [SIDE_W-1:0] side_data;

  ij2_fifo #(
      .WIDTH(SIDE_W),
      .DEPTH(MAX_BURSTS)
  ) u_side_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ar_fire),
      .in_ready(side_ready),
      .in_data(side_in),
      .out_valid(),
      .out_ready(mem_r_valid && mem_r_last),
      .out_data(side_data),
      .count(),
      .err_cor(fifo_cor[0]),
      .err_unc(fifo_unc[0])
  );

  // release finished buffers
  wire                   strel_valid;
  wire [STREL_REC_W-1:0] strel_rec;
  wire [      SEQ_W-1:0] strel_behind = done_seq_q - strel_rec[4+:SEQ_W];
  wire                   strel_fire = strel_valid && !strel_behind[SEQ_W-1];

  ij2_fifo #(
      .WIDTH(STREL_REC_W),
      .DEPTH(4)
  ) u_strel_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(row_pop),
      .in_ready(row_ready),
      .in_data(row_in),
      .out_valid(strel_valid),
      .out_ready(strel_fire),
      .out_data(strel_rec),
      .count(),
      .err_cor(fifo_cor[1]),
      .err_unc(fifo_unc[1])
  );

  wire strel_valid_q;
  reg strel_valid_d;
  wire [IJ2_STREL_W-1:0] strel_data_q;
  reg [IJ2_STREL_W-1:0] strel_data_d;

  always @(*) begin
    done_seq_d = done_seq_q;
    strel_valid_d = strel_valid_q;
    strel_data_d = strel_data_q;
    if (mem_r_valid && mem_r_last) begin
      done_seq_d = done_seq_q + 1'b1;
    end
    strel_valid_d = strel_fire;
    if (strel_fire) begin
      strel_data_d = strel_rec[3:0];
    end
  end

  localparam RELEASE_W = SEQ_W + IJ2_STREL_W + 1;

  ij2_vote_bit #(
      .WIDTH(RELEASE_W),
      .RESET_VALUE({{SEQ_W{1'b0}}, 1'b0, {IJ2_STREL_W{1'b0}}})
  ) u_release (
      .clk(clk),
      .rst_n(rst_n),
      .d({done_seq_d, strel_valid_d, strel_data_d}),
      .q({done_seq_q, strel_valid_q, strel_data_q}),
      .err(vote_err)
  );

  assign dwt_strel_valid = strel_valid_q;
  assign dwt_strel_data  = strel_data_q;

  // hold the lost-read event
  reg                 ev_valid_q;
  reg  [IJ2_EV_W-1:0] ev_data_q;
  reg  [         6:0] ev_merged_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_q  <= 1'b0;
      ev_data_q   <= {IJ2_EV_W{1'b0}};
      ev_merged_q <= 7'd0;
    end else begin
      if (ev_valid_q && ev_ready) begin
        ev_valid_q <= 1'b0;
      end
      if (mem_r_valid && mem_r_err) begin
        if (!ev_valid_q || ev_ready) begin
          ev_valid_q <= 1'b1;
          ev_data_q <= {
            IJ2_EVC_STAGE_RERR,
            side_data[2:1],
            side_data[14:3],
            3'd0,
            2'd0,
            11'd0,
            IJ2_EV_ENG_NONE,
            side_data[0],
            ev_merged_q,
            4'd0,
            side_data[26:15]
          };
          ev_merged_q <= 7'd0;
        end else if (ev_merged_q != 7'h7F) begin
          ev_merged_q <= ev_merged_q + 7'd1;
        end
      end
    end
  end

  assign ev_valid = ev_valid_q;
  assign ev_data  = ev_data_q;

  assign queue_cor = |fifo_cor;
  assign queue_unc = |fifo_unc;

endmodule
