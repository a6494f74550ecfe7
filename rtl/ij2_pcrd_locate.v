// Block resolution and subband lookup

`include "ij2_widths.vh"

module ij2_pcrd_locate (
    input wire clk,
    input wire rst_n,

    // tile
    input wire start,
    input wire [`IJ2_TILE_DIM_W-1:0] tile_w,
    input wire [`IJ2_TILE_DIM_W-1:0] tile_h,
    input wire [`IJ2_LEVEL_W-1:0] levels,
    output wire busy,
    output wire [`IJ2_DESC_BLK_W-1:0] total,

    // lookup
    input wire [`IJ2_DESC_BLK_W-1:0] block,
    output reg [`IJ2_LEVEL_W-1:0] res,
    output reg [`IJ2_ORIENT_W-1:0] orient,

    output wire vote_err
);

  `include "ij2_defs.vh"

  localparam NSB = 1 << IJ2_SB_IDX_W;
  localparam BLK_SIDE_LOG2 = 6;
  localparam CTRL_W = 2 + IJ2_SB_IDX_W + IJ2_LEVEL_W + IJ2_ORIENT_W;

  wire busy_q;
  wire phase_q;
  wire [IJ2_SB_IDX_W-1:0] index_q;
  wire [IJ2_LEVEL_W-1:0] level_q;
  wire [IJ2_ORIENT_W-1:0] orient_q;
  reg busy_d;
  reg phase_d;
  reg [IJ2_SB_IDX_W-1:0] index_d;
  reg [IJ2_LEVEL_W-1:0] level_d;
  reg [IJ2_ORIENT_W-1:0] orient_d;
  wire last_step;

  reg [IJ2_TILE_DIM_W-1:0] width_q;
  reg [IJ2_TILE_DIM_W-1:0] height_q;
  reg [IJ2_LEVEL_W-1:0] levels_q;
  reg [IJ2_NBLK_W-1:0] across_q;
  reg [IJ2_NBLK_W-1:0] down_q;
  reg [IJ2_DESC_BLK_W-1:0] base_q;
  reg [IJ2_SB_IDX_W:0] count_q;
  reg [IJ2_DESC_BLK_W-1:0] first_q[0:NSB-1];
  reg [IJ2_LEVEL_W-1:0] res_q[0:NSB-1];
  reg [IJ2_ORIENT_W-1:0] orient_tab_q[0:NSB-1];

  reg [IJ2_TILE_DIM_W-1:0] low_w;
  reg [IJ2_TILE_DIM_W-1:0] low_h;
  reg [IJ2_TILE_DIM_W-1:0] band_w;
  reg [IJ2_TILE_DIM_W-1:0] band_h;
  reg [IJ2_LEVEL_W-1:0] shift;

  // A block count fits its six bits and a subband's product its eleven, so the top bits are
  // dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IJ2_TILE_DIM_W-1:0] across;
  wire [IJ2_TILE_DIM_W-1:0] down;
  wire [2*IJ2_NBLK_W-1:0] blocks;
  /* verilator lint_on UNUSEDSIGNAL */
  integer entry;

  assign busy = busy_q;
  assign total = base_q;

  // vote the walk control
  ij2_vote_bit #(
      .WIDTH(CTRL_W)
  ) u_walk_vote (
      .clk(clk),
      .rst_n(rst_n),
      .d({busy_d, phase_d, index_d, level_d, orient_d}),
      .q({busy_q, phase_q, index_q, level_q, orient_q}),
      .err(vote_err)
  );

  // The walk also ends at the sixteenth subband, so a damaged level cannot keep it busy.
  assign last_step = (orient_q == IJ2_SB_LL) ? (levels_q == {IJ2_LEVEL_W{1'b0}}) :
      (level_q <= {{(IJ2_LEVEL_W - 1) {1'b0}}, 1'b1} && orient_q == 2'd3);

  // step through the subbands in codestream order
  always @(*) begin
    busy_d = busy_q;
    phase_d = phase_q;
    index_d = index_q;
    level_d = level_q;
    orient_d = orient_q;
    if (start) begin
      busy_d = 1'b1;
      phase_d = 1'b0;
      index_d = {IJ2_SB_IDX_W{1'b0}};
      level_d = levels;
      orient_d = IJ2_SB_LL;
    end else if (busy_q) begin
      phase_d = !phase_q;
      if (phase_q) begin
        index_d = index_q + 1'b1;
        if (last_step || index_q == {IJ2_SB_IDX_W{1'b1}}) begin
          busy_d = 1'b0;
        end else if (orient_q == 2'd3) begin
          level_d = level_q - 1'b1;
          orient_d = 2'd1;
        end else begin
          orient_d = orient_q + 1'b1;
        end
      end
    end
  end

  // size of the current subband
  always @(*) begin
    shift = (orient_q == IJ2_SB_LL) ? level_q : level_q - 1'b1;
    low_w = (width_q + ((12'd1 << shift) - 12'd1)) >> shift;
    low_h = (height_q + ((12'd1 << shift) - 12'd1)) >> shift;
    band_w = (orient_q == IJ2_SB_LL) ? low_w :
        (orient_q == 2'd2) ? ((low_w + 12'd1) >> 1) : (low_w >> 1);
    band_h = (orient_q == IJ2_SB_LL) ? low_h :
        (orient_q == 2'd1) ? ((low_h + 12'd1) >> 1) : (low_h >> 1);
  end

  assign across = (band_w + 12'd63) >> BLK_SIDE_LOG2;
  assign down = (band_h + 12'd63) >> BLK_SIDE_LOG2;
  assign blocks = across_q * down_q;

  // record each subband's first block
  always @(posedge clk) begin
    if (start) begin
      width_q <= tile_w;
      height_q <= tile_h;
      levels_q <= levels;
      base_q <= {IJ2_DESC_BLK_W{1'b0}};
      count_q <= {(IJ2_SB_IDX_W + 1) {1'b0}};
    end else if (busy_q && !phase_q) begin
      across_q <= across[IJ2_NBLK_W-1:0];
      down_q <= down[IJ2_NBLK_W-1:0];
    end else if (busy_q) begin
      first_q[index_q] <= base_q;
      res_q[index_q] <= (orient_q == IJ2_SB_LL) ? {IJ2_LEVEL_W{1'b0}} :
          levels_q + 1'b1 - level_q;
      orient_tab_q[index_q] <= orient_q;
      base_q <= base_q + blocks[IJ2_DESC_BLK_W-1:0];
      count_q <= {1'b0, index_q} + 1'b1;
    end
  end

  // last subband that starts at or before the block
  always @(*) begin
    res = {IJ2_LEVEL_W{1'b0}};
    orient = IJ2_SB_LL;
    for (entry = 0; entry < NSB; entry = entry + 1) begin
      if (entry < count_q && first_q[entry] <= block) begin
        res = res_q[entry];
        orient = orient_tab_q[entry];
      end
    end
  end

endmodule
