// Dispatcher cover points

module ij2_cov_disp (
    input logic         clk,
    input logic         rst_n,
    input logic         cst_desc_valid,
    input logic         cst_desc_ready,
    input logic [ 79:0] cst_desc_data,
    input logic [  7:0] disp_job_valid,
    input logic [  7:0] eng_job_ready,
    input logic [703:0] disp_job_data,
    input logic [  7:0] eng_res_valid,
    input logic [551:0] eng_res_data,
    input logic [  7:0] disp_kill_valid,
    input logic         disp_ret_valid,
    input logic         disp_ret_ready,
    input logic         cs_reenc_valid,
    input logic         cs_reenc_ready,
    input logic         disp_reenc_done,
    input logic         regs_fence_clear,
    input logic [  7:0] disp_fenced,
    input logic         ev_valid,
    input logic         ev_ready,
    input logic [ 63:0] ev_data
);

  `include "ij2_defs.vh"

  logic       desc_take;
  logic       block;
  logic [4:0] mb;
  logic [4:0] zbp;
  logic [6:0] width;
  logic [1:0] roi;
  logic [5:0] event_code;
  logic       retry_out;
  logic       lost_result;

  assign desc_take  = cst_desc_valid && cst_desc_ready;
  assign block      = cst_desc_data[IJ2_DESC_KIND_LSB] == 1'b0;
  assign mb         = cst_desc_data[IJ2_DESC_MB_LSB+:IJ2_DESC_BP_W];
  assign zbp        = cst_desc_data[IJ2_DESC_ZBP_LSB+:IJ2_DESC_BP_W];
  assign width      = cst_desc_data[IJ2_DESC_WIDTH_LSB+:IJ2_DESC_DIM_W];
  assign roi        = cst_desc_data[IJ2_DESC_ROI_LSB+:2];
  assign event_code = ev_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W];
  assign retry_out  = |disp_job_valid && disp_job_data[IJ2_JOB_TRY_LSB+:2] != 2'd0;

  // a lost read reported by any engine
  always_comb begin
    lost_result = 1'b0;
    for (int engine = 0; engine < 8; engine++) begin
      if (eng_res_valid[engine] &&
          eng_res_data[engine*IJ2_RES_W+IJ2_RES_STATUS_LSB+:2] == IJ2_ST_LOST) begin
        lost_result = 1'b1;
      end
    end
  end

  // block shapes from the test plan
  c_one_column_block :
  cover property (@(posedge clk) disable iff (!rst_n) desc_take && block && width == 7'd1);
  c_all_zero_block :
  cover property (@(posedge clk) disable iff (!rst_n) desc_take && block && mb != 5'd0 && zbp == mb);
  // An ROI block reaches the top plane when its Mb, shift included, is at the 30-plane limit.
  // Its zero bit-plane count cannot reach 0 there, because the two guard bits stay empty.
  c_roi_top_plane :
  cover property (@(posedge clk) disable iff (!rst_n)
      desc_take && block && roi != IJ2_ROI_NONE && mb == 5'd30);

  // retry, fencing and recovery
  c_retry_dispatched :
  cover property (@(posedge clk) disable iff (!rst_n) retry_out && |(disp_job_valid & eng_job_ready));
  c_kill :
  cover property (@(posedge clk) disable iff (!rst_n) |disp_kill_valid);
  c_fenced :
  cover property (@(posedge clk) disable iff (!rst_n) disp_fenced != 8'd0);
  c_lost_with_two_fenced :
  cover property (@(posedge clk) disable iff (!rst_n) lost_result && $countones(disp_fenced) >= 2);
  c_retry_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      ev_valid && ev_ready && event_code == IJ2_EVC_RETRY_LIMIT);
  c_fence_clear :
  cover property (@(posedge clk) disable iff (!rst_n) regs_fence_clear && disp_fenced != 8'd0);
  c_reencode :
  cover property (@(posedge clk) disable iff (!rst_n) disp_reenc_done);
  c_retire_held :
  cover property (@(posedge clk) disable iff (!rst_n) disp_ret_valid && !disp_ret_ready);

endmodule

bind ij2_disp ij2_cov_disp u_cov_disp (.*);
