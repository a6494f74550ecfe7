// Subband and code-block geometry of a tile

`include "ij2_widths.vh"

module ij2_band_geom (
    input wire clk,
    input wire rst_n,

    // tile to describe
    input wire start,
    input wire [`IJ2_TILE_DIM_W-1:0] tile_w,
    input wire [`IJ2_TILE_DIM_W-1:0] tile_h,
    input wire [`IJ2_LEVEL_W-1:0] levels,
    output wire busy,
    output wire done,

    // table lookup, subband in codestream order
    input wire [`IJ2_SB_IDX_W-1:0] rd_sb,
    output wire [`IJ2_TILE_DIM_W-1:0] rd_w,
    output wire [`IJ2_TILE_DIM_W-1:0] rd_h,
    output wire [`IJ2_NBLK_W-1:0] rd_nbx,
    output wire [`IJ2_NBLK_W-1:0] rd_nby,
    output wire [`IJ2_DESC_BLK_W-1:0] rd_base,
    output wire [`IJ2_LEVEL_W-1:0] rd_level,
    output wire [`IJ2_ORIENT_W-1:0] rd_orient,
    output wire [`IJ2_DESC_BLK_W-1:0] nblocks,

    // voted table errors
    output wire vote_cor,
    output wire vote_unc
);

  localparam NSB = 16;
  localparam SB_W = 12;
  localparam NB_W = 6;
  localparam BASE_W = 11;
  localparam ENTRY_W = 2 * SB_W + 2 * NB_W + BASE_W + 3;
  localparam SEQ_W = 2 * SB_W + BASE_W + 10;
  localparam SIZE_W = 2 * SB_W + 3;

  wire [11:0] geom_w_q;
  wire [11:0] geom_h_q;
  wire [2:0] geom_levels_q;
  wire geom_busy_q;
  wire geom_done_q;
  wire [3:0] geom_idx_q;
  wire [BASE_W-1:0] geom_base_q;
  reg [11:0] geom_w_d;
  reg [11:0] geom_h_d;
  reg [2:0] geom_levels_d;
  reg geom_busy_d;
  reg geom_done_d;
  reg [3:0] geom_idx_d;
  reg [BASE_W-1:0] geom_base_d;
  wire geom_phase_q;
  reg geom_phase_d;
  wire seq_err;
  wire [SB_W-1:0] size_w_q;
  wire [SB_W-1:0] size_h_q;
  wire [2:0] size_level_q;
  wire size_err;

  wire [NSB*ENTRY_W-1:0] tab_q;
  wire [NSB-1:0] tab_cor;
  wire [NSB-1:0] tab_unc;

  // The orientation of a table step follows from its index alone.
  function [1:0] orient_of;
    input [3:0] index;
    begin
      if (index == 4'd0) begin
        orient_of = 2'd0;
      end else begin
        orient_of = index[1:0] - (index >= 4'd13 ? 2'd0 : index >= 4'd10 ? 2'd1 :
            index >= 4'd7 ? 2'd2 : index >= 4'd4 ? 2'd3 : 2'd0);
      end
    end
  endfunction

  // Decode the subband of the next step: resolution, orientation, level. The decode is held in
  // a voted register, so the size arithmetic starts from flops.
  reg [2:0] next_res;
  reg [1:0] next_orient;
  reg [2:0] next_level;
  reg next_valid;
  wire [1:0] step_orient;
  wire [2:0] step_level;
  wire step_valid;
  wire step_err;

  always @(*) begin
    case (geom_idx_d)
      4'd0: begin
        next_res = 3'd0;
      end
      4'd1, 4'd2, 4'd3: begin
        next_res = 3'd1;
      end
      4'd4, 4'd5, 4'd6: begin
        next_res = 3'd2;
      end
      4'd7, 4'd8, 4'd9: begin
        next_res = 3'd3;
      end
      4'd10, 4'd11, 4'd12: begin
        next_res = 3'd4;
      end
      default: begin
        next_res = 3'd5;
      end
    endcase
    next_orient = orient_of(geom_idx_d);
    if (geom_idx_d == 4'd0) begin
      next_level = geom_levels_d;
    end else begin
      next_level = geom_levels_d + 3'd1 - next_res;
    end
    next_valid = (next_res <= geom_levels_d);
  end

  ij2_vote_bit #(
      .WIDTH(6),
      .RESET_VALUE({2'd0, 3'd1, 1'b1})
  ) u_step (
      .clk(clk),
      .rst_n(rst_n),
      .d({next_orient, next_level, next_valid}),
      .q({step_orient, step_level, step_valid}),
      .err(step_err)
  );

  // low-pass sizes at the step's level and the level above
  wire [12:0] low_w_here = ({1'b0, geom_w_q} + ((13'd1 << step_level) - 13'd1)) >> step_level;
  wire [12:0] low_h_here = ({1'b0, geom_h_q} + ((13'd1 << step_level) - 13'd1)) >> step_level;
  wire [2:0] level_above = step_level - 3'd1;
  wire [12:0] low_w_above = ({1'b0, geom_w_q} + ((13'd1 << level_above) - 13'd1)) >> level_above;
  wire [12:0] low_h_above = ({1'b0, geom_h_q} + ((13'd1 << level_above) - 13'd1)) >> level_above;
  wire [12:0] high_w_here = low_w_above - low_w_here;
  wire [12:0] high_h_here = low_h_above - low_h_here;

  // subband size by orientation
  reg [SB_W-1:0] step_w;
  reg [SB_W-1:0] step_h;

  // a high band is at most half the tile, so bit 12 of its size is always zero
  wire unused_high_msb = high_w_here[12] | high_h_here[12];

  always @(*) begin
    case (step_orient)
      2'd0: begin
        step_w = low_w_here[SB_W-1:0];
        step_h = low_h_here[SB_W-1:0];
      end
      2'd1: begin
        step_w = high_w_here[SB_W-1:0];
        step_h = low_h_here[SB_W-1:0];
      end
      2'd2: begin
        step_w = low_w_here[SB_W-1:0];
        step_h = high_h_here[SB_W-1:0];
      end
      default: begin
        step_w = high_w_here[SB_W-1:0];
        step_h = high_h_here[SB_W-1:0];
      end
    endcase
    if (!step_valid) begin
      step_w = {SB_W{1'b0}};
      step_h = {SB_W{1'b0}};
    end
  end

  // Hold the step's subband size for a cycle, because the size arithmetic, the block count
  // and the running base do not fit in one clock together.
  ij2_vote_bit #(
      .WIDTH(SIZE_W),
      .RESET_VALUE({SIZE_W{1'b0}})
  ) u_size (
      .clk(clk),
      .rst_n(rst_n),
      .d({step_w, step_h, step_level}),
      .q({size_w_q, size_h_q, size_level_q}),
      .err(size_err)
  );

  // count the blocks of the held size
  wire [SB_W-1:0] size_w_round = size_w_q + 12'd63;
  wire [SB_W-1:0] size_h_round = size_h_q + 12'd63;
  wire [NB_W-1:0] size_nbx = size_w_round[SB_W-1:6];
  wire [NB_W-1:0] size_nby = size_h_round[SB_W-1:6];
  wire unused_round_low = |{size_w_round[5:0], size_h_round[5:0]};
  wire [BASE_W-1:0] size_count = size_nbx * size_nby;

  // sequence one subband every two cycles: size first, then count and store
  always @(*) begin
    geom_w_d = geom_w_q;
    geom_h_d = geom_h_q;
    geom_levels_d = geom_levels_q;
    geom_busy_d = geom_busy_q;
    geom_done_d = geom_done_q;
    geom_idx_d = geom_idx_q;
    geom_base_d = geom_base_q;
    geom_phase_d = geom_phase_q;
    if (start) begin
      geom_w_d = tile_w;
      geom_h_d = tile_h;
      geom_levels_d = levels;
      geom_busy_d = 1'b1;
      geom_done_d = 1'b0;
      geom_idx_d = 4'd0;
      geom_base_d = {BASE_W{1'b0}};
      geom_phase_d = 1'b0;
    end else if (geom_busy_q) begin
      geom_phase_d = ~geom_phase_q;
      if (geom_phase_q) begin
        geom_base_d = geom_base_q + size_count;
        geom_idx_d  = geom_idx_q + 4'd1;
        if (geom_idx_q == 4'd15) begin
          geom_busy_d = 1'b0;
          geom_done_d = 1'b1;
        end
      end
    end
  end

  ij2_vote_bit #(
      .WIDTH(SEQ_W),
      .RESET_VALUE({12'd0, 12'd0, 3'd1, 1'b0, 1'b0, 4'd0, {BASE_W{1'b0}}, 1'b0})
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .d({geom_w_d, geom_h_d, geom_levels_d, geom_busy_d, geom_done_d, geom_idx_d, geom_base_d,
          geom_phase_d}),
      .q({geom_w_q, geom_h_q, geom_levels_q, geom_busy_q, geom_done_q, geom_idx_q, geom_base_q,
          geom_phase_q}),
      .err(seq_err)
  );

  // Each step's entry is registered for a cycle before the table write, because
  // the step arithmetic and the voted table input do not fit in one clock.
  wire stage_valid_q;
  wire [3:0] stage_idx_q;
  wire [ENTRY_W-1:0] stage_entry_q;
  wire stage_err;

  ij2_vote_bit #(
      .WIDTH(ENTRY_W + 5),
      .RESET_VALUE({(ENTRY_W + 5) {1'b0}})
  ) u_stage (
      .clk(clk),
      .rst_n(rst_n),
      .d({
        geom_busy_q && geom_phase_q && !start,
        geom_idx_q,
        size_w_q,
        size_h_q,
        size_nbx,
        size_nby,
        geom_base_q,
        size_level_q
      }),
      .q({stage_valid_q, stage_idx_q, stage_entry_q}),
      .err(stage_err)
  );

  // store each step's entry in a voted word
  genvar entry;
  generate
    for (entry = 0; entry < NSB; entry = entry + 1) begin : g_tab
      ij2_vote_word #(
          .WIDTH(ENTRY_W),
          .RESET_VALUE({ENTRY_W{1'b0}})
      ) u_entry (
          .clk(clk),
          .rst_n(rst_n),
          .we(stage_valid_q && (stage_idx_q == entry)),
          .d(stage_entry_q),
          .q(tab_q[entry*ENTRY_W+:ENTRY_W]),
          .err_cor(tab_cor[entry]),
          .err_unc(tab_unc[entry])
      );
    end
  endgenerate

  // read the table
  wire [ENTRY_W-1:0] rd_entry = tab_q[rd_sb*ENTRY_W+:ENTRY_W];

  assign busy = geom_busy_q || stage_valid_q;
  assign done = geom_done_q && !stage_valid_q;
  assign rd_w = rd_entry[ENTRY_W-1-:SB_W];
  assign rd_h = rd_entry[ENTRY_W-1-SB_W-:SB_W];
  assign rd_nbx = rd_entry[3+BASE_W+NB_W+:NB_W];
  assign rd_nby = rd_entry[3+BASE_W+:NB_W];
  assign rd_base = rd_entry[3+:BASE_W];
  assign rd_level = rd_entry[2:0];
  assign rd_orient = orient_of(rd_sb);
  assign nblocks = geom_base_q;
  assign vote_cor = seq_err | step_err | size_err | stage_err | (|tab_cor);
  assign vote_unc = |tab_unc;

endmodule
