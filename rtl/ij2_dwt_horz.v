// DWT horizontal lifting and subband routing

`include "ij2_widths.vh"

module ij2_dwt_horz (
    input wire clk,
    input wire rst_n,

    // tile uses the 9/7 path
    input wire wave97,

    // vertical results
    input wire v_valid,
    input wire [`IJ2_LEVEL_W-1:0] v_level,
    input wire [`IJ2_TILE_DIM_W-1:0] v_pass,
    input wire [`IJ2_TILE_DIM_W-1:0] v_col,
    input wire [`IJ2_TILE_DIM_W-1:0] v_w,
    input wire v_deepest,
    input wire [`IJ2_COEF_W-1:0] v_value,

    // slot leaving the pipeline
    output wire slot_exit,

    // coefficients for the output queue
    output wire coef_valid,
    output wire [`IJ2_DC_PAYLOAD_W-1:0] coef_payload,

    // low-low rows for the next level
    output wire rb_wr_en,
    output wire [`IJ2_LEVEL_W-1:0] rb_wr_level,
    output wire [`IJ2_RB_ADDR_W-1:0] rb_wr_addr,
    output wire [`IJ2_COEF_W-1:0] rb_wr_data,
    output wire [`IJ2_MAX_LEVELS-1:0] row_done,

    // a voted valid copy disagreed
    output wire vote_err
);

  `include "ij2_defs.vh"

  localparam W = IJ2_COEF_W;
  localparam META_W = 3 + 12 + 12 + 12 + 1;

  // skip passes without a result row
  wire [11:0] row_delay = wave97 ? 12'd4 : 12'd2;
  wire has_row = (v_pass >= row_delay);
  wire [2:0] kind_s0;
  wire first_s0;

  ij2_dwt_kind u_kind (
      .pos  (v_col),
      .len  (v_w),
      .kind (kind_s0),
      .first(first_s0)
  );

  // keep the last two samples
  reg [W-1:0] even_q;
  reg [W-1:0] odd_q;

  always @(posedge clk) begin
    if (v_valid && has_row && (v_col < v_w)) begin
      if (v_col[0]) begin
        odd_q <= v_value;
      end else begin
        even_q <= v_value;
      end
    end
  end

  // forward the last high-pass value
  wire high_valid_s3;
  wire [W-1:0] high_s3;
  reg [W-1:0] high_last_q;
  wire [W-1:0] prev_high = high_valid_s3 ? high_s3 : high_last_q;

  always @(posedge clk) begin
    if (high_valid_s3) begin
      high_last_q <= high_s3;
    end
  end

  wire lift_valid;
  wire lift_emit;
  wire [W-1:0] lift_value;
  wire [META_W-1:0] lift_meta;
  wire [11:0] row_index = v_pass - row_delay;

  ij2_dwt_lift #(
      .META_W(META_W)
  ) u_lift (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v_valid && !wave97),
      .in_kind(has_row ? kind_s0 : 3'd0),
      .in_first(first_s0),
      .in_x(v_value),
      .in_even(even_q),
      .in_odd(odd_q),
      .in_meta({v_deepest, v_w, v_col, row_index, v_level}),
      .prev_high_s3(prev_high),
      .high_valid_s3(high_valid_s3),
      .high_s3(high_s3),
      .out_valid(lift_valid),
      .out_emit(lift_emit),
      .out_value(lift_value),
      .out_high(),
      .out_prev_high(),
      .out_x(),
      .out_even(),
      .out_odd(),
      .out_meta(lift_meta)
  );

  // run the 9/7 steps beside the 5/3 ones
  wire out97_valid;
  wire out97_emit;
  wire [W-1:0] out97_value;
  wire [META_W-1:0] out97_meta;

  ij2_dwt_lift97 #(
      .META_W (META_W),
      .FORWARD(1)
  ) u_lift97 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v_valid && wave97),
      .in_row(has_row),
      .in_pos(v_col),
      .in_len(v_w),
      .in_x(v_value),
      .in_even(even_q),
      .in_odd(odd_q),
      .in_y1({W{1'b0}}),
      .in_y2({W{1'b0}}),
      .in_y3({W{1'b0}}),
      .in_meta({v_deepest, v_w, v_col, row_index, v_level}),
      .st_valid(),
      .st_state(),
      .st_meta(),
      .out_valid(out97_valid),
      .out_emit(out97_emit),
      .out_value(out97_value),
      .out_meta(out97_meta),
      .vote_err(vote_err)
  );

  // pick the path's result
  wire res_valid = wave97 ? out97_valid : lift_valid;
  wire res_emit = wave97 ? out97_emit : lift_emit;
  wire [W-1:0] res_value = wave97 ? out97_value : lift_value;
  wire [META_W-1:0] res_meta = wave97 ? out97_meta : lift_meta;

  // locate the result
  wire [2:0] level_r = res_meta[2:0];
  wire [11:0] row_r = res_meta[14:3];
  wire [11:0] pos_r = res_meta[26:15] - (wave97 ? 12'd4 : 12'd2);
  wire [11:0] w_r = res_meta[38:27];
  wire deepest_r = res_meta[39];
  wire [1:0] sb_r = {row_r[0], pos_r[0]};
  wire row_end_r = (pos_r + 12'd2 >= w_r);
  wire to_next_level = res_emit && (sb_r == IJ2_SB_LL) && !deepest_r;

  reg exit_q;
  reg coef_valid_q;
  reg [IJ2_DC_PAYLOAD_W-1:0] coef_payload_q;
  reg rb_wr_en_q;
  reg [2:0] rb_wr_level_q;
  reg [9:0] rb_wr_addr_q;
  reg [W-1:0] rb_wr_data_q;
  reg [4:0] row_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exit_q <= 1'b0;
      coef_valid_q <= 1'b0;
      rb_wr_en_q <= 1'b0;
      row_done_q <= 5'd0;
    end else begin
      exit_q <= res_valid;
      coef_valid_q <= res_emit && !to_next_level;
      rb_wr_en_q <= to_next_level;
      row_done_q <= (to_next_level && row_end_r) ? (5'd1 << level_r) : 5'd0;
    end
  end

  always @(posedge clk) begin
    coef_payload_q <= {
      {(IJ2_DC_PAYLOAD_W - IJ2_DC_ROWEND_LSB - 1) {1'b0}},
      row_end_r,
      row_r[11:1],
      pos_r[11:1],
      sb_r,
      level_r,
      res_value
    };
    rb_wr_level_q <= level_r + 3'd1;
    rb_wr_addr_q <= pos_r[10:1];
    rb_wr_data_q <= res_value;
  end

  assign slot_exit = exit_q;
  assign coef_valid = coef_valid_q;
  assign coef_payload = coef_payload_q;
  assign rb_wr_en = rb_wr_en_q;
  assign rb_wr_level = rb_wr_level_q;
  assign rb_wr_addr = rb_wr_addr_q;
  assign rb_wr_data = rb_wr_data_q;
  assign row_done = row_done_q;

endmodule
