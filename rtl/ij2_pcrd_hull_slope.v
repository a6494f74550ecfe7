// Hull builder pass sums and slope test

`include "ij2_widths.vh"

module ij2_pcrd_hull_slope (
    input wire clk,
    input wire [`IJ2_PCRD_HULL_STATE_W-1:0] state_q,
    input wire [`IJ2_PCRD_JOB_W-1:0] job_q,
    input wire [`IJ2_RES_NPASS_W-1:0] pass_q,

    // pass record and stack
    input wire [`IJ2_PCRD_PREC_W-1:0] rec_data,
    input wire [`IJ2_PCRD_VERTEX_W-1:0] stack_rdata,
    output reg [`IJ2_PCRD_VERTEX_W-1:0] top_q,
    output reg [`IJ2_PCRD_VERTEX_W-1:0] second_q,

    // tests for the sequencer
    output wire no_gain,
    output wire no_length,
    output wire pop_now
);

  `include "ij2_defs.vh"
  `include "ij2_pcrd_job.vh"
  `include "ij2_pcrd_hull.vh"

  localparam LEN_W = IJ2_RES_LEN_W;
  localparam PASS_W = IJ2_RES_NPASS_W;

  // slope products in two halves of the length step
  localparam LOW_W = LEN_W / 2;
  localparam HIGH_W = LEN_W - LOW_W;

  reg [4:0] plane_q;
  reg [1:0] third_q;

  // current pass and running sums
  reg [LEN_W-1:0] p_len_q;
  reg [31:0] p_dist_q;
  reg [31:0] p_crc_q;
  reg [63:0] contrib_q;
  reg [63:0] acc_q;
  reg acc_carry_q;
  reg [63:0] diff_q;
  reg diff_borrow_q;
  reg [23:0] fbc_q;
  reg [LEN_W-1:0] dlbc_q;
  reg [16+LOW_W-1:0] prod_top_low_q;
  reg [16+HIGH_W-1:0] prod_top_high_q;
  reg [16+LOW_W-1:0] prod_new_low_q;
  reg [16+HIGH_W-1:0] prod_new_high_q;
  reg [35:0] prod_top_q;
  reg [35:0] prod_new_q;

  wire [5:0] shift;
  wire [23:0] cmp_top;
  wire [23:0] cmp_new;

  `include "ij2_pcrd_float.vh"

  // distortion of a pass scales with its bit-plane, clamped at 15 for ROI-shifted planes
  assign shift = {((plane_q > 5'd15) ? 5'd15 : plane_q), 1'b0};

  // slope test against the current top: pop when the top does not bend down
  assign cmp_top = float36(prod_top_q, top_q[V_FD+16+:8]);
  assign cmp_new = float36(prod_new_q, fbc_q[23:16]);
  assign pop_now = (cmp_top <= cmp_new);

  assign no_gain = diff_borrow_q || diff_q == 64'd0;
  assign no_length = dlbc_q == {LEN_W{1'b0}};

  always @(posedge clk) begin
    case (state_q)
      S_SETUP0: begin
        plane_q <= job_q[JOB_MB+:5] - job_q[JOB_ZBP+:5] - 5'd1;
        third_q <= 2'd0;
        acc_q <= 64'd0;
      end
      S_SETUP1: begin
        top_q <= {V_W{1'b0}};
        second_q <= {V_W{1'b0}};
      end
      S_P_WAIT: begin
        p_len_q  <= rec_data[LEN_W-1:0];
        p_dist_q <= rec_data[51:20];
        p_crc_q  <= rec_data[83:52];
      end
      S_P_SHIFT: begin
        contrib_q <= {{32{p_dist_q[31]}}, p_dist_q} << shift;
      end
      S_P_ADDLO: begin
        {acc_carry_q, acc_q[31:0]} <= {1'b0, acc_q[31:0]} + {1'b0, contrib_q[31:0]};
      end
      S_P_ADDHI: begin
        acc_q[63:32] <= acc_q[63:32] + contrib_q[63:32] + {31'd0, acc_carry_q};
        if (pass_q == {PASS_W{1'b0}} || third_q == 2'd2) begin
          plane_q <= plane_q - 5'd1;
          third_q <= 2'd0;
        end else begin
          third_q <= third_q + 2'd1;
        end
      end
      S_P_DIFFLO: begin
        {diff_borrow_q, diff_q[31:0]} <= {1'b0, acc_q[31:0]} - {1'b0, top_q[V_D+:32]};
        dlbc_q <= p_len_q - top_q[V_L+:LEN_W];
      end
      S_P_DIFFHI: begin
        {diff_borrow_q, diff_q[63:32]} <= {1'b0, acc_q[63:32]} - {1'b0, top_q[V_D+32+:32]} -
            {32'd0, diff_borrow_q};
      end
      S_P_CONV: begin
        fbc_q <= float64(diff_q);
      end

      // Multiply each half of the length steps ahead of S_P_MUL, which sums the halves. The
      // operands are final here, and a pass that skips S_P_MUL leaves the halves unread.
      S_P_TEST: begin
        prod_top_low_q <= top_q[V_FD+:16] * dlbc_q[LOW_W-1:0];
        prod_top_high_q <= top_q[V_FD+:16] * dlbc_q[LEN_W-1:LOW_W];
        prod_new_low_q <= fbc_q[15:0] * top_q[V_DL+:LOW_W];
        prod_new_high_q <= fbc_q[15:0] * top_q[V_DL+LOW_W+:HIGH_W];
      end
      S_P_MUL: begin
        prod_top_q <= {prod_top_high_q, {LOW_W{1'b0}}} + {{HIGH_W{1'b0}}, prod_top_low_q};
        prod_new_q <= {prod_new_high_q, {LOW_W{1'b0}}} + {{HIGH_W{1'b0}}, prod_new_low_q};
      end
      S_POP: begin
        top_q <= second_q;
      end
      S_POP_WAIT: begin
        second_q <= stack_rdata;
      end
      S_PUSH: begin
        second_q <= top_q;
        top_q[V_D+:64] <= acc_q;
        top_q[V_L+:LEN_W] <= p_len_q;
        top_q[V_C+:32] <= p_crc_q;
        top_q[V_P+:PASS_W] <= pass_q + 1'b1;
        top_q[V_FD+:24] <= fbc_q;
        top_q[V_DL+:LEN_W] <= dlbc_q;
      end
      default: begin
      end
    endcase
  end

  // Fields this module leaves unused, gathered for the linter.
  wire unused_inputs = &{1'b0, job_q, rec_data};

endmodule
