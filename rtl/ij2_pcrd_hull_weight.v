// Hull builder weighting and hull beats

`include "ij2_widths.vh"

module ij2_pcrd_hull_weight (
    input wire clk,
    input wire [`IJ2_PCRD_HULL_STATE_W-1:0] state_q,
    input wire [`IJ2_PCRD_JOB_W-1:0] job_q,
    input wire [`IJ2_CFG_W-1:0] cfg_job,

    // hull vertices
    input wire [`IJ2_RES_NPASS_W:0] depth_q,
    input wire [`IJ2_RES_NPASS_W:0] out_index_q,
    input wire [`IJ2_PCRD_VERTEX_W-1:0] top_q,
    input wire [`IJ2_PCRD_VERTEX_W-1:0] second_q,
    input wire [`IJ2_PCRD_VERTEX_W-1:0] stack_rdata,
    input wire hull_lost,

    // hull area beats
    output reg wq_in_valid,
    output reg [`IJ2_DATA_W-1:0] wq_in_data
);

  `include "ij2_defs.vh"
  `include "ij2_pcrd_job.vh"
  `include "ij2_pcrd_hull.vh"

  localparam LEN_W = IJ2_RES_LEN_W;
  localparam PASS_W = IJ2_RES_NPASS_W;

  // subband weight
  reg [23:0] norm_q;
  reg [23:0] step_q;
  reg [31:0] weight_prod_q;
  reg [23:0] weight_q;
  reg [15:0] qstep_q;
  reg wave_q;

  // vertex in output
  reg [V_W-1:0] out_vertex_q;
  reg [31:0] out_prod_q;
  reg [23:0] out_fw_q;

  wire [2:0] job_level;
  wire [3:0] job_sb_index;
  wire [15:0] job_qstep;
  wire [11:0] step_frac;
  wire [23:0] step_square;
  wire [5:0] step_range;
  wire [PASS_W-1:0] npass;

  assign npass = job_q[JOB_NPASS+:PASS_W];

  `include "ij2_pcrd_float.vh"

  // subband of the block: level, QCD index, step
  assign job_level = (job_q[JOB_RES+:3] == 3'd0) ? cfg_job[IJ2_CFG_LEVELS_LSB+:3] :
      cfg_job[IJ2_CFG_LEVELS_LSB+:3] + 3'd1 - job_q[JOB_RES+:3];
  assign job_sb_index = (job_q[JOB_RES+:3] == 3'd0) ? 4'd0 :
      {job_q[JOB_RES+:3], 1'b0} + {1'b0, job_q[JOB_RES+:3]} - 4'd3 + {2'd0, job_q[JOB_SB+:2]};
  assign job_qstep = cfg_job[IJ2_CFG_QSTEP_LSB+IJ2_CFG_QSTEP_W*job_sb_index+:16];
  assign step_frac = 12'd2048 + {1'b0, qstep_q[10:0]};
  assign step_square = step_frac * step_frac;
  assign step_range = 6'd12 + ((job_q[JOB_SB+:2] == IJ2_SB_LL) ? 6'd0 :
      ((job_q[JOB_SB+:2] == IJ2_SB_HH) ? 6'd2 : 6'd1));

  always @(posedge clk) begin
    case (state_q)
      S_SETUP0: begin
        norm_q <= norm_square(cfg_job[IJ2_CFG_WAVE_LSB], job_level, job_q[JOB_SB+:2]);
        qstep_q <= job_qstep;
        wave_q <= cfg_job[IJ2_CFG_WAVE_LSB];
      end
      S_SETUP1: begin
        step_q <= {
          8'd128 + {1'b0, step_range, 1'b0} - {2'd0, qstep_q[15:11], 1'b0} -
              (step_square[23] ? 8'd14 : 8'd15),
          step_square[23] ? step_square[23:8] : step_square[22:7]
        };
      end
      S_O_HDR: begin
        weight_prod_q <= norm_q[15:0] * step_q[15:0];
      end
      S_O_RD: begin
        weight_q <= wave_q ? fproduct(weight_prod_q, norm_q[23:16], step_q[23:16]) : norm_q;
      end
      S_O_SEL: begin
        out_vertex_q <= (out_index_q + 1'b1 == depth_q) ? top_q :
            ((out_index_q + {{(PASS_W - 1) {1'b0}}, 2'd2} == depth_q) ? second_q : stack_rdata);
      end
      S_O_MUL: begin
        out_prod_q <= out_vertex_q[V_FD+:16] * weight_q[15:0];
      end
      S_O_NORM: begin
        out_fw_q <= fproduct(out_prod_q, out_vertex_q[V_FD+16+:8], weight_q[23:16]);
      end
      default: begin
      end
    endcase
  end

  // hull area beats: the header, then one segment per hull vertex
  always @(*) begin
    wq_in_valid = 1'b0;
    wq_in_data  = {IJ2_DATA_W{1'b0}};
    if (state_q == S_O_HDR) begin
      wq_in_valid = 1'b1;
      if (!hull_lost) begin
        wq_in_data[6:0] = depth_q[PASS_W-1:0] - 1'b1;
        wq_in_data[15:8] = {1'b0, npass};
        wq_in_data[32+:LEN_W] = job_q[JOB_LEN+:LEN_W];
        wq_in_data[95:64] = job_q[JOB_CRC+:32];
      end
    end else if (state_q == S_FIX_HDR) begin
      wq_in_valid = 1'b1;
    end else if (state_q == S_O_PUSH) begin
      wq_in_valid = 1'b1;
      wq_in_data[LEN_W-1:0] = out_vertex_q[V_L+:LEN_W];
      wq_in_data[63:32] = out_vertex_q[V_C+:32];
      wq_in_data[70:64] = out_vertex_q[V_P+:PASS_W];
      wq_in_data[95:72] = out_fw_q;
      wq_in_data[96+:LEN_W] = out_vertex_q[V_DL+:LEN_W];
    end
  end

  // Fields this module leaves unused, gathered for the linter.
  wire unused_inputs = &{1'b0, job_q, cfg_job, out_vertex_q, step_square};

endmodule
