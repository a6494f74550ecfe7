// Coefficient store tile contexts

`include "ij2_widths.vh"

module ij2_cstore_tile #(
    parameter NCTX  = 4,
    parameter CTX_W = 2
) (
    input wire clk,
    input wire rst_n,

    // tile start
    input wire start,
    input wire [`IJ2_DC_PAYLOAD_W-1:0] ts_payload,
    input wire [`IJ2_CFG_W-1:0] ts_cfg,
    input wire [`IJ2_LEVEL_W-1:0] ts_levels,
    input wire [`IJ2_GLB_W-1:0] cfg_glb,

    // settings of the tile being filled
    output wire [`IJ2_LEVEL_W-1:0] levels,
    output wire bank,
    output wire wave97,
    output wire roi_en,
    output wire [`IJ2_ROI_SHIFT_W-1:0] roi_shift,
    output wire [`IJ2_ADDR_W-1:0] roi_base,
    output wire omit,
    output wire [`IJ2_ADDR_W-1:0] slot_addr,
    output wire [CTX_W-1:0] ctx_cur,
    output wire ctx_next_free,
    output wire start_wait,

    // tile end, with the block count
    input wire tile_end,
    input wire [`IJ2_DESC_BLK_W-1:0] nblocks,

    // geometry voter state
    input wire geom_unc,
    input wire geom_in_use,

    // context of the block being released
    input wire [CTX_W-1:0] rd_ctx,
    output wire [`IJ2_DESC_W-1:0] rd_desc,
    output wire rd_bad,
    input wire free_valid,
    input wire [CTX_W-1:0] free_id,

    output wire vote_cor
);

  `include "ij2_defs.vh"

  localparam CTX_FIELD_W = IJ2_DESC_RES_LSB - IJ2_DESC_BANK_LSB;
  localparam CTX_WORD_W = IJ2_DESC_BLK_W + CTX_FIELD_W;

  wire [IJ2_ADDR_W-1:0] slot_base = cfg_glb[IJ2_GLB_SLOT_BASE_LSB+:IJ2_ADDR_W];
  wire [4:0] slot_log2 = cfg_glb[IJ2_GLB_SLOT_LOG2_LSB+:5];
  wire [IJ2_ADDR_W-1:0] roi_off = cfg_glb[IJ2_GLB_ROI_OFF_LSB+:IJ2_ADDR_W];

  wire [IJ2_LEVEL_W-1:0] levels_q;
  reg [IJ2_LEVEL_W-1:0] levels_d;
  wire bank_q;
  reg bank_d;
  wire wave97_q;
  reg wave97_d;
  wire roi_en_q;
  reg roi_en_d;
  wire [IJ2_ROI_SHIFT_W-1:0] roi_shift_q;
  reg [IJ2_ROI_SHIFT_W-1:0] roi_shift_d;
  wire [IJ2_ADDR_W-1:0] roi_base_q;
  reg [IJ2_ADDR_W-1:0] roi_base_d;
  wire omit_q;
  reg omit_d;
  wire [IJ2_ADDR_W-1:0] slot_addr_q;
  reg [IJ2_ADDR_W-1:0] slot_addr_d;
  wire [CTX_W-1:0] ctx_cur_q;
  reg [CTX_W-1:0] ctx_cur_d;
  wire [NCTX-1:0] ctx_used_q;
  reg [NCTX-1:0] ctx_used_d;
  wire start_wait_q;
  wire tile_err;
  wire [CTX_W-1:0] ctx_next = ctx_cur_q + 1'b1;
  wire [NCTX*CTX_WORD_W-1:0] ctx_word_q;

  // The slot addresses are summed in the cycle after the start, from the slot number in the new
  // context, to keep the adders off the path from the input queue's decoder. Nothing reads them
  // in that cycle, because start_wait holds the input queue and the pipeline is empty.
  wire [IJ2_DESC_SLOT_W-1:0] cur_slot =
      ctx_word_q[ctx_cur_q*CTX_WORD_W+CTX_FIELD_W-IJ2_DESC_SLOT_W+:IJ2_DESC_SLOT_W];
  wire [IJ2_ADDR_W-1:0] cur_slot_addr = slot_base +
      ({{(IJ2_ADDR_W - IJ2_DESC_SLOT_W) {1'b0}}, cur_slot} << slot_log2);

  // start a tile
  always @(*) begin
    levels_d = levels_q;
    bank_d = bank_q;
    wave97_d = wave97_q;
    roi_en_d = roi_en_q;
    roi_shift_d = roi_shift_q;
    roi_base_d = roi_base_q;
    omit_d = omit_q;
    slot_addr_d = slot_addr_q;
    ctx_cur_d = ctx_cur_q;
    ctx_used_d = ctx_used_q;
    if (free_valid) begin
      ctx_used_d[free_id] = 1'b0;
    end
    if (start) begin
      levels_d = ts_levels;
      omit_d = ts_cfg[IJ2_CFG_OMITHH_LSB];
      bank_d = ts_payload[IJ2_DC_TS_BANK_LSB];
      wave97_d = (ts_cfg[IJ2_CFG_WAVE_LSB] == IJ2_WAVE_97);
      roi_en_d = ts_cfg[IJ2_CFG_ROIEN_LSB];
      roi_shift_d = ts_cfg[IJ2_CFG_ROIEN_LSB] ? ts_cfg[IJ2_CFG_ROISH_LSB+:IJ2_ROI_SHIFT_W] : 5'd0;
      ctx_cur_d = ctx_next;
      ctx_used_d[ctx_next] = 1'b1;
    end
    if (start_wait_q) begin
      slot_addr_d = cur_slot_addr;
      roi_base_d = cur_slot_addr + roi_off;
    end
  end

  ij2_vote_bit #(
      .WIDTH(2 * IJ2_ADDR_W + IJ2_LEVEL_W + IJ2_ROI_SHIFT_W + CTX_W + NCTX + 5),
      .RESET_VALUE({
        3'd1,
        1'b0,
        1'b0,
        1'b0,
        5'd0,
        {IJ2_ADDR_W{1'b0}},
        1'b0,
        {IJ2_ADDR_W{1'b0}},
        {CTX_W{1'b0}},
        {NCTX{1'b0}},
        1'b0
      })
  ) u_tile (
      .clk(clk),
      .rst_n(rst_n),
      .d({
        levels_d,
        bank_d,
        wave97_d,
        roi_en_d,
        roi_shift_d,
        roi_base_d,
        omit_d,
        slot_addr_d,
        ctx_cur_d,
        ctx_used_d,
        start
      }),
      .q({
        levels_q,
        bank_q,
        wave97_q,
        roi_en_q,
        roi_shift_q,
        roi_base_q,
        omit_q,
        slot_addr_q,
        ctx_cur_q,
        ctx_used_q,
        start_wait_q
      }),
      .err(tile_err)
  );

  // record the tile fields
  wire [NCTX-1:0] ctx_cor;
  wire [NCTX-1:0] ctx_unc;
  wire [CTX_FIELD_W-1:0] ts_fields = {
    ts_payload[IJ2_DC_TS_SLOT_LSB+:IJ2_DESC_SLOT_W],
    ts_payload[IJ2_DC_TS_TILE_LSB+:IJ2_TILE_W],
    ts_payload[IJ2_DC_TS_BAND_LSB+:IJ2_BAND_W],
    ts_payload[IJ2_DC_TS_BANK_LSB]
  };

  genvar ctx;
  generate
    for (ctx = 0; ctx < NCTX; ctx = ctx + 1) begin : g_ctx
      wire ctx_load = start && (ctx_next == ctx);
      wire ctx_count = tile_end && (ctx_cur_q == ctx);
      wire [CTX_FIELD_W-1:0] ctx_fields = ctx_word_q[ctx*CTX_WORD_W+:CTX_FIELD_W];

      ij2_vote_word #(
          .WIDTH(CTX_WORD_W),
          .RESET_VALUE({CTX_WORD_W{1'b0}})
      ) u_ctx (
          .clk(clk),
          .rst_n(rst_n),
          .we(ctx_load || ctx_count),
          .d(ctx_load ? {{IJ2_DESC_BLK_W{1'b0}}, ts_fields} : {nblocks, ctx_fields}),
          .q(ctx_word_q[ctx*CTX_WORD_W+:CTX_WORD_W]),
          .err_cor(ctx_cor[ctx]),
          .err_unc(ctx_unc[ctx])
      );
    end
  endgenerate

  // A tile context or geometry entry without a majority spoils the rest of
  // the tile, so every block of it released from then on gets zero passes.
  // The error flag of a voted word lags its rewrite by a cycle, so a context
  // just loaded and a geometry table being refilled are not blamed for it.
  reg [NCTX-1:0] ctx_bad_d;
  wire [NCTX-1:0] ctx_bad_q;
  wire [NCTX-1:0] ctx_fresh_q;
  wire ctx_bad_err;

  always @(*) begin
    ctx_bad_d = ctx_bad_q | (ctx_unc & ~ctx_fresh_q);
    if (geom_unc && geom_in_use) begin
      ctx_bad_d[ctx_cur_q] = 1'b1;
    end
    if (start) begin
      ctx_bad_d[ctx_next] = 1'b0;
    end
  end

  ij2_vote_bit #(
      .WIDTH(2 * NCTX),
      .RESET_VALUE({(2 * NCTX) {1'b0}})
  ) u_ctx_bad (
      .clk(clk),
      .rst_n(rst_n),
      .d({ctx_bad_d, {{(NCTX - 1) {1'b0}}, start} << ctx_next}),
      .q({ctx_bad_q, ctx_fresh_q}),
      .err(ctx_bad_err)
  );

  // read the context of a released block
  wire [CTX_WORD_W-1:0] rd_word = ctx_word_q[rd_ctx*CTX_WORD_W+:CTX_WORD_W];

  assign rd_desc = {
    {(IJ2_DESC_W - IJ2_DESC_BLK_LSB - IJ2_DESC_BLK_W) {1'b0}},
    rd_word[CTX_FIELD_W+:IJ2_DESC_BLK_W],
    {(IJ2_DESC_BLK_LSB - IJ2_DESC_RES_LSB) {1'b0}},
    rd_word[CTX_FIELD_W-1:0],
    IJ2_KIND_BLOCK
  };
  assign rd_bad = ctx_bad_q[rd_ctx];
  assign levels = levels_q;
  assign bank = bank_q;
  assign wave97 = wave97_q;
  assign roi_en = roi_en_q;
  assign roi_shift = roi_shift_q;
  assign roi_base = roi_base_q;
  assign omit = omit_q;
  assign slot_addr = slot_addr_q;
  assign ctx_cur = ctx_cur_q;
  assign ctx_next_free = !ctx_used_q[ctx_next];
  assign start_wait = start_wait_q;
  assign vote_cor = tile_err | (|ctx_cor) | ctx_bad_err;

endmodule
