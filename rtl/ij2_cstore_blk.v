// Coefficient store block stages

`include "ij2_widths.vh"

module ij2_cstore_blk #(
    parameter ENTRY_W = 7,
    parameter POS_W = 6,
    parameter SIZE_W = 7
) (
    input wire clk,
    input wire rst_n,
    input wire adv,

    // quantized coefficient
    input wire p3_valid,
    input wire [`IJ2_DC_TYPE_W-1:0] p3_kind,
    input wire [`IJ2_SB_IDX_W-1:0] p3_sb,
    input wire [`IJ2_ORIENT_W-1:0] p3_orient,
    input wire [`IJ2_LEVEL_W-1:0] p3_level,
    input wire [`IJ2_DC_XY_W-1:0] p3_x,
    input wire [`IJ2_DC_XY_W-1:0] p3_y,
    input wire [`IJ2_SM_W-1:0] p3_sm,
    input wire [`IJ2_DESC_BP_W-1:0] p3_mb,
    input wire p3_roi,

    // subband and tile
    input wire [`IJ2_TILE_DIM_W-1:0] geom_w,
    input wire [`IJ2_TILE_DIM_W-1:0] geom_h,
    input wire [`IJ2_NBLK_W-1:0] geom_nbx,
    input wire [`IJ2_DESC_BLK_W-1:0] geom_base,
    input wire [`IJ2_LEVEL_W-1:0] tile_levels,
    input wire tile_omit,

    // first stage: block summary read
    output wire f1_valid_q,
    output wire sum_need,
    output reg [ENTRY_W-1:0] f1_entry,

    // second stage: the coefficient in its block
    output wire f2_valid_q,
    output wire [`IJ2_DC_TYPE_W-1:0] f2_kind_q,
    output reg [`IJ2_SB_IDX_W-1:0] f2_sb_q,
    output reg [`IJ2_ORIENT_W-1:0] f2_orient_q,
    output reg [`IJ2_LEVEL_W-1:0] f2_res_q,
    output reg [POS_W-1:0] f2_x_q,
    output reg [POS_W-1:0] f2_y_q,
    output reg [`IJ2_SM_W-1:0] f2_sm_q,
    output reg [`IJ2_DESC_BLK_W-1:0] f2_k_q,
    output reg [SIZE_W-1:0] f2_bw_q,
    output reg [SIZE_W-1:0] f2_bh_q,
    output reg f2_seg_end_q,
    output reg f2_final_row_q,
    output reg [ENTRY_W-1:0] f2_entry_q,
    output reg f2_omit_q,
    output reg f2_roi_q,
    output reg [`IJ2_DESC_BP_W-1:0] f2_mb_q,
    output wire vote_err
);

  `include "ij2_defs.vh"

  // first stage registers
  reg f1_valid_d;
  wire [1:0] f1_kind_q;
  reg [1:0] f1_kind_d;
  reg [3:0] f1_sb_q;
  reg [1:0] f1_orient_q;
  reg [2:0] f1_level_q;
  reg [10:0] f1_x_q;
  reg [10:0] f1_y_q;
  reg [IJ2_SM_W-1:0] f1_sm_q;
  reg [11:0] f1_w_q;
  reg [11:0] f1_h_q;
  reg [5:0] f1_nbx_q;
  reg [10:0] f1_base_q;
  reg f1_roi_q;
  reg [4:0] f1_mb_q;

  reg f2_valid_d;
  reg [1:0] f2_kind_d;

  // take the quantized value and the subband geometry
  always @(*) begin
    f1_valid_d = f1_valid_q;
    f1_kind_d  = f1_kind_q;
    if (adv) begin
      f1_valid_d = p3_valid;
      f1_kind_d  = p3_kind;
    end
  end

  localparam F1_VALID_W = 3;
  wire f1_valid_err;

  ij2_vote_bit #(
      .WIDTH(F1_VALID_W),
      .RESET_VALUE({1'b0, IJ2_DC_COEF})
  ) u_f1_valid (
      .clk(clk),
      .rst_n(rst_n),
      .d({f1_valid_d, f1_kind_d}),
      .q({f1_valid_q, f1_kind_q}),
      .err(f1_valid_err)
  );

  always @(posedge clk) begin
    if (adv) begin
      f1_sb_q <= p3_sb;
      f1_orient_q <= p3_orient;
      f1_level_q <= p3_level;
      f1_x_q <= p3_x;
      f1_y_q <= p3_y;
      f1_sm_q <= p3_sm;
      f1_w_q <= geom_w;
      f1_h_q <= geom_h;
      f1_nbx_q <= geom_nbx;
      f1_base_q <= geom_base;
      f1_roi_q <= p3_roi;
      f1_mb_q <= p3_mb;
    end
  end

  // locate the block
  wire [4:0] f1_bx = f1_x_q[10:6];
  wire [4:0] f1_by = f1_y_q[10:6];
  wire [10:0] f1_k = f1_base_q + f1_by * f1_nbx_q + {6'd0, f1_bx};
  wire [11:0] f1_w_rest = f1_w_q - {1'b0, f1_bx, 6'd0};
  wire [11:0] f1_h_rest = f1_h_q - {1'b0, f1_by, 6'd0};
  wire f1_last_col = ({1'b0, f1_x_q} + 12'd1 == f1_w_q);
  wire f1_last_row = ({1'b0, f1_y_q} + 12'd1 == f1_h_q);
  wire f1_seg_end = (f1_x_q[5:0] == 6'd63) || f1_last_col;
  wire f1_blk_first = (f1_y_q[5:0] == 6'd0);
  wire f1_omit = tile_omit && (f1_level_q == 3'd1) && (f1_orient_q == IJ2_SB_HH);

  always @(*) begin
    case (f1_level_q)
      3'd1: f1_entry = {1'b0, f1_orient_q - 2'd1, 4'd0};
      3'd2: f1_entry = 7'd48 + {2'd0, f1_orient_q - 2'd1, 3'd0};
      3'd3: f1_entry = 7'd72 + {3'd0, f1_orient_q - 2'd1, 2'd0};
      3'd4: f1_entry = 7'd84 + {4'd0, f1_orient_q - 2'd1, 1'b0};
      default: f1_entry = 7'd90 + {5'd0, f1_orient_q - 2'd1};
    endcase
    if (f1_orient_q == IJ2_SB_LL) begin
      f1_entry = 7'd93;
    end
    f1_entry = f1_entry + {2'd0, f1_bx};
  end

  assign sum_need = f1_valid_q && (f1_kind_q == IJ2_DC_COEF) && f1_seg_end && !f1_blk_first &&
      !f1_omit;

  // move the coefficient into its block
  always @(*) begin
    f2_valid_d = f2_valid_q;
    f2_kind_d  = f2_kind_q;
    if (adv) begin
      f2_valid_d = f1_valid_q;
      f2_kind_d  = f1_kind_q;
    end
  end

  localparam F2_VALID_W = 3;
  wire f2_valid_err;

  ij2_vote_bit #(
      .WIDTH(F2_VALID_W),
      .RESET_VALUE({1'b0, IJ2_DC_COEF})
  ) u_f2_valid (
      .clk(clk),
      .rst_n(rst_n),
      .d({f2_valid_d, f2_kind_d}),
      .q({f2_valid_q, f2_kind_q}),
      .err(f2_valid_err)
  );

  always @(posedge clk) begin
    if (adv) begin
      f2_sb_q <= f1_sb_q;
      f2_orient_q <= f1_orient_q;
      f2_res_q <= (f1_orient_q == IJ2_SB_LL) ? 3'd0 : tile_levels + 3'd1 - f1_level_q;
      f2_x_q <= f1_x_q[5:0];
      f2_y_q <= f1_y_q[5:0];
      f2_sm_q <= f1_sm_q;
      f2_k_q <= f1_k;
      f2_bw_q <= (f1_w_rest > 12'd64) ? 7'd64 : f1_w_rest[6:0];
      f2_bh_q <= (f1_h_rest > 12'd64) ? 7'd64 : f1_h_rest[6:0];
      f2_seg_end_q <= f1_seg_end;
      f2_final_row_q <= (f1_y_q[5:0] == 6'd63) || f1_last_row;
      f2_entry_q <= f1_entry;
      f2_omit_q <= f1_omit;
      f2_roi_q <= f1_roi_q;
      f2_mb_q <= f1_mb_q;
    end
  end

  assign vote_err = f1_valid_err | f2_valid_err;

endmodule
