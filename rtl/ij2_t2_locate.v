// Tier-2 subband of a failed record

`include "ij2_widths.vh"

module ij2_t2_locate (
    input wire clk,
    input wire rst_n,

    // sequencer
    input wire [`IJ2_T2_STATE_W-1:0] state,
    input wire [`IJ2_LEVEL_W-1:0] levels,
    input wire [`IJ2_LEVEL_W-1:0] res,
    input wire rec_done,

    // blocks whose record read failed, in block order
    input wire fail_valid,
    input wire [`IJ2_DESC_BLK_W-1:0] fail_k,

    // geometry table
    output wire [`IJ2_SB_IDX_W-1:0] geom_sel,
    input wire [`IJ2_DESC_BLK_W-1:0] geom_base,
    input wire [`IJ2_DESC_BLK_W-1:0] geom_nblocks,

    // located block, held until the event takes it
    output wire found_valid,
    input wire found_taken,
    output wire [`IJ2_DESC_BLK_W-1:0] found_k,
    output wire [`IJ2_SB_IDX_W-1:0] found_sb,
    output reg [`IJ2_LEVEL_W-1:0] found_res,
    output wire idle,
    output wire pre_done,
    output wire queue_cor,
    output wire queue_unc
);

  `include "ij2_defs.vh"
  `include "ij2_t2_states.vh"

  localparam DEPTH = 4;

  reg [IJ2_SB_IDX_W-1:0] sb_q;
  reg finished_q;
  wire [IJ2_SB_IDX_W-1:0] last_sb;
  wire [IJ2_DESC_BLK_W-1:0] next_base;
  wire head_valid;
  wire in_ready;
  wire [$clog2(DEPTH):0] count;
  wire advance;

  // queue error pulses
  wire [0:0] fifo_cor;
  wire [0:0] fifo_unc;

  // failed blocks waiting for their subband
  ij2_fifo #(
      .WIDTH(IJ2_DESC_BLK_W),
      .DEPTH(DEPTH)
  ) u_fail_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fail_valid),
      .in_ready(in_ready),
      .in_data(fail_k),
      .out_valid(head_valid),
      .out_ready(found_taken),
      .out_data(found_k),
      .count(count),
      .err_cor(fifo_cor[0]),
      .err_unc(fifo_unc[0])
  );

  // Walk the subbands forward until the next one starts after the head block. Blocks arrive in
  // block order, so the walk never goes back within a phase.
  assign last_sb = {levels, 1'b0} + {1'b0, levels};
  assign geom_sel = sb_q + 1'b1;
  assign next_base = (sb_q == last_sb) ? geom_nblocks : geom_base;
  assign advance = head_valid && (sb_q != last_sb) && (next_base <= found_k);
  assign found_valid = head_valid && !advance;
  assign found_sb = sb_q;
  assign idle = !head_valid;
  assign pre_done = (rec_done || finished_q) && !head_valid && !fail_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_q <= {IJ2_SB_IDX_W{1'b0}};
      finished_q <= 1'b0;
    end else begin
      if (state == S_GEOM_WAIT) begin
        sb_q <= {IJ2_SB_IDX_W{1'b0}};
        finished_q <= 1'b0;
      end else if (state == S_P_INIT3) begin
        sb_q <= (res == 3'd0) ? 4'd0 : {res, 1'b0} + {1'b0, res} - 4'd2;
      end else if (advance) begin
        sb_q <= sb_q + 1'b1;
      end
      if (state == S_PRE && rec_done) begin
        finished_q <= 1'b1;
      end
    end
  end

  // resolution of the located subband
  always @(*) begin
    case (sb_q)
      4'd0: found_res = 3'd0;
      4'd1, 4'd2, 4'd3: found_res = 3'd1;
      4'd4, 4'd5, 4'd6: found_res = 3'd2;
      4'd7, 4'd8, 4'd9: found_res = 3'd3;
      4'd10, 4'd11, 4'd12: found_res = 3'd4;
      default: found_res = 3'd5;
    endcase
  end

  // Status this block leaves unused, gathered for the linter.
  wire unused_status = &{1'b0, in_ready, count};

  // queue errors to the unit
  assign queue_cor = |fifo_cor;
  assign queue_unc = |fifo_unc;

endmodule
