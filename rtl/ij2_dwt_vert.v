// DWT vertical lifting with line buffers

`include "ij2_widths.vh"

module ij2_dwt_vert (
    input wire clk,
    input wire rst_n,

    // tile uses the 9/7 path
    input wire wave97,

    // issued slots
    input wire slot_valid,
    input wire [`IJ2_LEVEL_W-1:0] slot_level,
    input wire [`IJ2_TILE_DIM_W-1:0] slot_pass,
    input wire [`IJ2_TILE_DIM_W-1:0] slot_col,
    input wire [`IJ2_TILE_DIM_W-1:0] slot_w,
    input wire [`IJ2_TILE_DIM_W-1:0] slot_h,
    input wire slot_deepest,
    input wire [`IJ2_COEF_W-1:0] slot_x,

    // row-buffer samples, two cycles after the slot
    input wire [`IJ2_COEF_W-1:0] rb_data,

    // vertical results, six cycles after the slot
    output wire v_valid,
    output wire [`IJ2_LEVEL_W-1:0] v_level,
    output wire [`IJ2_TILE_DIM_W-1:0] v_pass,
    output wire [`IJ2_TILE_DIM_W-1:0] v_col,
    output wire [`IJ2_TILE_DIM_W-1:0] v_w,
    output wire v_deepest,
    output wire [`IJ2_COEF_W-1:0] v_value,

    // line-buffer errors
    output wire lb_cor,
    output wire lb_unc,
    output wire [`IJ2_LEVEL_W-1:0] lb_err_level,
    output wire [`IJ2_TILE_DIM_W-1:0] lb_err_pass,

    // a voted copy disagreed
    output wire vote_err
);

  `include "ij2_defs.vh"

  localparam W = IJ2_COEF_W;

  // Each word holds two columns of six fields. The 5/3 steps use the first
  // three (even sample, odd sample, last high-pass); the 9/7 state takes all.
  localparam FIELDS = 6;
  localparam COL_W = FIELDS * W;
  localparam LB_W = 2 * COL_W;
  localparam LB_DEPTH = 2048;
  localparam LB_ADDR_W = 11;
  localparam META_W = 3 + 12 + 12 + 12 + 12 + 1;

  // place the levels
  function [LB_ADDR_W-1:0] lb_base;
    input [2:0] level;
    begin
      case (level)
        3'd1: lb_base = 11'd0;
        3'd2: lb_base = 11'd1024;
        3'd3: lb_base = 11'd1536;
        3'd4: lb_base = 11'd1792;
        default: lb_base = 11'd1920;
      endcase
    end
  endfunction

  // read on the even column
  wire lb_read = slot_valid && !slot_col[0] && (slot_col < slot_w) && (slot_pass != 12'd0);
  wire [LB_ADDR_W-1:0] lb_rd_addr = lb_base(slot_level) + slot_col[11:1];

  // decode the step
  wire [2:0] kind_s0;
  wire first_s0;

  ij2_dwt_kind u_kind (
      .pos  (slot_pass),
      .len  (slot_h),
      .kind (kind_s0),
      .first(first_s0)
  );

  // Align the slot with its word. The slot's valid, step kind and position are voted, because a
  // flip there moves coefficients or loses a slot without any other trace.
  localparam ALIGN_W = META_W + 5;

  wire [META_W-1:0] meta_a_q;
  wire [META_W-1:0] meta_b_q;
  wire valid_a_q;
  wire valid_b_q;
  wire [2:0] kind_a_q;
  wire [2:0] kind_b_q;
  wire first_a_q;
  wire first_b_q;
  wire align_err;
  wire lift_err;
  wire lift97_err;
  reg [W-1:0] x_a_q;
  reg [W-1:0] x_b_q;

  wire [META_W-1:0] meta_s0 = {slot_deepest, slot_h, slot_w, slot_col, slot_pass, slot_level};
  wire in_column = (slot_col < slot_w);
  wire [2:0] kind_in = (slot_valid && in_column) ? kind_s0 : 3'd0;

  ij2_vote_bit #(
      .WIDTH(2 * ALIGN_W)
  ) u_align (
      .clk(clk),
      .rst_n(rst_n),
      .d({valid_a_q, kind_a_q, first_a_q, meta_a_q, slot_valid, kind_in, first_s0, meta_s0}),
      .q({valid_b_q, kind_b_q, first_b_q, meta_b_q, valid_a_q, kind_a_q, first_a_q, meta_a_q}),
      .err(align_err)
  );

  always @(posedge clk) begin
    x_a_q <= slot_x;
    x_b_q <= x_a_q;
  end

  wire [2:0] level_b = meta_b_q[2:0];
  wire [11:0] pass_b = meta_b_q[14:3];
  wire col_odd_b = meta_b_q[15];

  // declare the write port
  reg lb_we;
  reg [LB_ADDR_W-1:0] lb_wr_addr;
  reg [LB_W-1:0] lb_wdata;
  wire lb_rd_valid;
  wire [LB_W-1:0] lb_rdata;
  wire lb_err_cor;
  wire lb_err_unc;

  ij2_ram_secded #(
      .DATA_W(LB_W),
      .DEPTH (LB_DEPTH),
      .ADDR_W(LB_ADDR_W)
  ) u_lb (
      .clk(clk),
      .rst_n(rst_n),
      .en(lb_read || lb_we),
      .we(lb_we),
      .addr(lb_we ? lb_wr_addr : lb_rd_addr),
      .wdata(lb_wdata),
      .rd_valid(lb_rd_valid),
      .rdata(lb_rdata),
      .err_cor(lb_err_cor),
      .err_unc(lb_err_unc)
  );

  // pick the column state
  reg [COL_W-1:0] lb_odd_q;
  wire [COL_W-1:0] col_state_b = (pass_b == 12'd0) ? {COL_W{1'b0}} :
      col_odd_b ? lb_odd_q : lb_rdata[COL_W-1:0];

  always @(posedge clk) begin
    if (lb_rd_valid) begin
      lb_odd_q <= lb_rdata[LB_W-1:COL_W];
    end
  end

  wire [W-1:0] even_b = col_state_b[0+:W];
  wire [W-1:0] odd_b = col_state_b[W+:W];
  wire [W-1:0] prev_b = col_state_b[2*W+:W];
  wire [ 11:0] h_b = meta_b_q[50:39];
  wire [W-1:0] x_stage_b = wave97 ? {x_b_q[W-5:0], 4'd0} : x_b_q;
  wire [W-1:0] x_in_b = (pass_b >= h_b) ? {W{1'b0}} : (level_b == 3'd1) ? x_stage_b : rb_data;

  // delay the last high-pass value
  reg  [W-1:0] prev_c_q;
  reg  [W-1:0] prev_d_q;

  always @(posedge clk) begin
    prev_c_q <= prev_b;
    prev_d_q <= prev_c_q;
  end

  wire lift_valid;
  wire [W-1:0] lift_value;
  wire [W-1:0] lift_high;
  wire [W-1:0] lift_prev;
  wire [W-1:0] lift_x;
  wire [W-1:0] lift_even;
  wire [W-1:0] lift_odd;
  wire [META_W-1:0] lift_meta;

  ij2_dwt_lift #(
      .META_W(META_W)
  ) u_lift (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid_b_q && !wave97),
      .in_kind(kind_b_q),
      .in_first(first_b_q),
      .in_x(x_in_b),
      .in_even(even_b),
      .in_odd(odd_b),
      .in_meta(meta_b_q),
      .prev_high_s3(prev_d_q),
      .high_valid_s3(),
      .high_s3(),
      .out_valid(lift_valid),
      .out_emit(),
      .out_value(lift_value),
      .out_high(lift_high),
      .out_prev_high(lift_prev),
      .out_x(lift_x),
      .out_even(lift_even),
      .out_odd(lift_odd),
      .out_meta(lift_meta),
      .vote_err(lift_err)
  );

  // run the 9/7 steps beside the 5/3 ones
  wire st97_valid;
  wire [5*W-1:0] st97_state;
  wire [META_W-1:0] st97_meta;
  wire out97_valid;
  wire [W-1:0] out97_value;
  wire [META_W-1:0] out97_meta;

  ij2_dwt_lift97 #(
      .META_W (META_W),
      .FORWARD(0)
  ) u_lift97 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid_b_q && wave97),
      .in_row(1'b1),
      .in_pos(pass_b),
      .in_len(h_b),
      .in_x(x_in_b),
      .in_even(col_state_b[0+:W]),
      .in_odd(col_state_b[W+:W]),
      .in_y1(col_state_b[2*W+:W]),
      .in_y2(col_state_b[3*W+:W]),
      .in_y3(col_state_b[4*W+:W]),
      .in_meta(meta_b_q),
      .st_valid(st97_valid),
      .st_state(st97_state),
      .st_meta(st97_meta),
      .out_valid(out97_valid),
      .out_emit(),
      .out_value(out97_value),
      .out_meta(out97_meta),
      .vote_err(lift97_err)
  );

  // New column state. Pass 0 starts it, even passes update it and odd passes
  // store their sample. The first pass past the end keeps its high-pass value
  // for the second.
  wire [11:0] pass_e = lift_meta[14:3];
  wire [11:0] col_e = lift_meta[26:15];
  wire [11:0] w_e = lift_meta[38:27];
  wire [11:0] h_e = lift_meta[50:39];
  wire [2:0] level_e = lift_meta[2:0];
  reg [COL_W-1:0] state_e;

  always @(*) begin
    state_e = {COL_W{1'b0}};
    if (col_e < w_e) begin
      if (pass_e == 12'd0) begin
        state_e[0+:W] = lift_x;
      end else if (!pass_e[0]) begin
        state_e[0+:W]   = lift_x;
        state_e[W+:W]   = lift_odd;
        state_e[2*W+:W] = lift_high;
      end else begin
        state_e[0+:W]   = lift_even;
        state_e[W+:W]   = lift_x;
        state_e[2*W+:W] = lift_prev;
      end
    end
  end

  // 9/7 column state, written from the tenth step stage
  wire [11:0] pass_t = st97_meta[14:3];
  wire [11:0] col_t = st97_meta[26:15];
  wire [11:0] w_t = st97_meta[38:27];
  wire [11:0] h_t = st97_meta[50:39];
  wire [2:0] level_t = st97_meta[2:0];
  wire [COL_W-1:0] state_t = (col_t < w_t) ? {{(COL_W - 5 * W) {1'b0}}, st97_state} : {COL_W{1'b0}};

  // write the pair back
  reg [COL_W-1:0] state_even_q;

  always @(posedge clk) begin
    state_even_q <= wave97 ? state_t : state_e;
  end

  // The 9/7 write lands thirteen cycles after the read, still in an odd
  // column slot, so it never meets a read.
  always @(*) begin
    if (wave97) begin
      lb_we = st97_valid && col_t[0] && ({1'b0, pass_t} <= {1'b0, h_t} + 13'd2) &&
          ({1'b0, col_t} <= {1'b0, w_t});
      lb_wr_addr = lb_base(level_t) + col_t[11:1];
      lb_wdata = {state_t, state_even_q};
    end else begin
      lb_we = lift_valid && col_e[0] && (pass_e <= h_e) && ({1'b0, col_e} <= {1'b0, w_e});
      lb_wr_addr = lb_base(level_e) + col_e[11:1];
      lb_wdata = {state_e, state_even_q};
    end
  end

  // the sixth field of a column, the depth of a result and the 9/7 state's
  // deepest flag are not needed here
  wire [W-1:0] unused_col_spare = col_state_b[5*W+:W];
  wire unused_state_deepest = st97_meta[51];

  // pick the path's results
  wire [META_W-1:0] out_meta = wave97 ? out97_meta : lift_meta;

  assign v_valid = wave97 ? out97_valid : lift_valid;
  assign v_level = out_meta[2:0];
  assign v_pass = out_meta[14:3];
  assign v_col = out_meta[26:15];
  assign v_w = out_meta[38:27];
  assign v_deepest = out_meta[51];
  wire [11:0] unused_out_height = out_meta[50:39];
  assign v_value = wave97 ? out97_value : lift_value;

  assign vote_err = align_err | lift_err | lift97_err;

  assign lb_cor = lb_err_cor;
  assign lb_unc = lb_err_unc;
  assign lb_err_level = level_b;
  assign lb_err_pass = pass_b;

endmodule
