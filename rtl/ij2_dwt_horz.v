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

    // a voted copy disagreed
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
  wire lift_err;
  wire lift97_err;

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
      .out_meta(lift_meta),
      .vote_err(lift_err)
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
      .vote_err(lift97_err)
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

  // Vote the valids and the position of every result. They steer the handshakes, the row buffers
  // and the placing of each coefficient, so a flip there goes unnoticed downstream.
  localparam PLACE_W = IJ2_DC_ROWEND_LSB + 1 - W;
  localparam OUT_W = 3 + 5 + 3 + 10 + PLACE_W;

  wire exit_q;
  wire coef_valid_q;
  wire rb_wr_en_q;
  wire [4:0] row_done_q;
  wire [2:0] rb_wr_level_q;
  wire [9:0] rb_wr_addr_q;
  wire [PLACE_W-1:0] coef_place_q;
  wire out_err;
  reg [W-1:0] coef_value_q;
  reg [W-1:0] rb_wr_data_q;

  wire [PLACE_W-1:0] place_r = {row_end_r, row_r[11:1], pos_r[11:1], sb_r, level_r};
  wire [4:0] row_done_r = (to_next_level && row_end_r) ? (5'd1 << level_r) : 5'd0;

  ij2_vote_bit #(
      .WIDTH(OUT_W)
  ) u_out_vote (
      .clk(clk),
      .rst_n(rst_n),
      .d({res_valid, res_emit && !to_next_level, to_next_level, row_done_r, level_r + 3'd1,
          pos_r[10:1], place_r}),
      .q({exit_q, coef_valid_q, rb_wr_en_q, row_done_q, rb_wr_level_q, rb_wr_addr_q, coef_place_q}),
      .err(out_err)
  );

  always @(posedge clk) begin
    coef_value_q <= res_value;
    rb_wr_data_q <= res_value;
  end

  assign vote_err = lift_err | lift97_err | out_err;

  assign slot_exit = exit_q;
  assign coef_valid = coef_valid_q;
  assign coef_payload = {
    {(IJ2_DC_PAYLOAD_W - IJ2_DC_ROWEND_LSB - 1) {1'b0}}, coef_place_q, coef_value_q
  };
  assign rb_wr_en = rb_wr_en_q;
  assign rb_wr_level = rb_wr_level_q;
  assign rb_wr_addr = rb_wr_addr_q;
  assign rb_wr_data = rb_wr_data_q;
  assign row_done = row_done_q;

endmodule
