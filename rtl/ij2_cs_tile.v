// Tile registers of the codestream unit

`include "ij2_widths.vh"

module ij2_cs_tile (
    input wire clk,
    input wire rst_n,
    input wire [`IJ2_CS_STATE_W-1:0] state_q,
    input wire [`IJ2_CS_STATE_W-1:0] state_d,
    input wire [`IJ2_GLB_W-1:0] cfg_glb,
    input wire [`IJ2_CFG_W-1:0] cfg_tile,

    // tokens, and the voted tile message and block number they carry
    input wire t2_tk_valid,
    input wire [`IJ2_TK_TYPE_W-1:0] tk_type,
    input wire [`IJ2_TK_PAYLOAD_W-1:0] tk_payload,
    input wire pack_ready,
    output wire tk_take,
    output wire [`IJ2_TMSG_W-1:0] tile_q,
    output wire [`IJ2_DESC_BLK_W-1:0] body_k_q,
    output wire tile_cor,
    output wire tile_unc,
    output wire block_cor,
    output wire block_unc,

    // packer
    input wire [`IJ2_CS_INDEX_W-1:0] main_len,
    input wire pack_push,
    input wire [`IJ2_CS_PACK_COUNT_W-1:0] pack_count,
    input wire [`IJ2_CS_PACK_COUNT_W-1:0] pack_fill_q,
    input wire wq_in_valid,
    input wire wq_in_ready,
    input wire rewind_ready,
    input wire [`IJ2_CS_OFF_W-1:0] rewind_off,
    input wire cs_reenc_ready,
    input wire rd_drained,
    input wire rq_out_valid,
    input wire [`IJ2_ADDR_W-1:0] tp_area,
    input wire spare_q,

    // tile-part position
    output reg [`IJ2_CS_INDEX_W-1:0] index_q,
    output reg [`IJ2_CS_OFF_W-1:0] staged_q,
    output reg wr_flush_q,
    output reg [`IJ2_ADDR_W-1:0] slot_addr_q,
    output reg [`IJ2_ADDR_W-1:0] tp_base_q,
    output reg [`IJ2_ADDR_W-1:0] cw_base_q,
    output wire [`IJ2_ADDR_W-1:0] patch_addr,
    output wire [`IJ2_CS_PATCH_W-1:0] patch_data,
    output wire [`IJ2_CS_PATCH_STRB_W-1:0] patch_strb,
    output reg [`IJ2_CS_OFF_W-1:0] area_size_q,
    output reg [`IJ2_ADDR_W:0] area_end_q,

    // tile position in the band, and padding
    output wire first_tile_q,
    output wire last_tile_q,
    output wire com_more,
    output wire [`IJ2_CS_OFF_W-1:0] seg_left,
    output wire seg_some,
    output wire seg_eight,
    output wire seg_last,
    output wire [`IJ2_CS_LCOM_W-1:0] com_lcom,

    // slot and frame
    output reg cs_slot_free,
    output reg cs_eoc_valid,
    output reg [`IJ2_BAND_W-1:0] cs_eoc_band,
    output reg cs_eoc_bank
);

  `include "ij2_defs.vh"
  `include "ij2_cs_states.vh"

  wire [IJ2_ADDR_W-1:0] slot_addr;
  wire live_q;
  reg [IJ2_CS_OFF_W-1:0] sot_off_q;
  reg [IJ2_CS_OFF_W-1:0] psot_q;
  reg tp_sized_q;
  reg [IJ2_CS_OFF_W-1:0] tp_size_q;
  wire [3:0] pad_last;
  wire [IJ2_ADDR_W-1:0] patch_pos;
  reg [2:0] end_scan_q;
  reg [IJ2_ADDR_W-1:0] end_offset;
  reg [IJ2_ADDR_W-1:0] tp_bound_q;
  reg [IJ2_ADDR_W-1:0] spare_bound_q;
  reg [IJ2_CS_OFF_W-1:0] tp_limit_q;
  reg [IJ2_CS_OFF_W-1:0] spare_limit_q;
  wire [IJ2_ADDR_W-1:0] tp_off;
  wire [IJ2_ADDR_W-1:0] spare_off;
  wire [IJ2_ADDR_W-1:0] slot_size;
  wire [IJ2_ADDR_W:0] tp_span;
  wire [IJ2_ADDR_W:0] spare_span;

  // Hold the token ready low in reset from a flop, not from the reset net, so the reset
  // reaches only asynchronous pins.
  ij2_live u_live (
      .clk(clk),
      .rst_n(rst_n),
      .live(live_q)
  );

  // tokens are taken only in the token state
  assign tk_take = live_q && ((state_q == S_IDLE && t2_tk_valid && tk_type == IJ2_TK_TILE_START) ||
      (state_q == S_TOK && t2_tk_valid && (tk_type == IJ2_TK_TILE_END ||
      tk_type == IJ2_TK_BODY || ((tk_type == IJ2_TK_HDR || tk_type == IJ2_TK_PKT_START) &&
      pack_ready))));

  // voted tile message and block number
  ij2_vote_word #(
      .WIDTH(IJ2_TMSG_W)
  ) u_tile_vote (
      .clk(clk),
      .rst_n(rst_n),
      .we(state_q == S_IDLE && tk_take),
      .d(tk_payload[IJ2_TMSG_W-1:0]),
      .q(tile_q),
      .err_cor(tile_cor),
      .err_unc(tile_unc)
  );

  ij2_vote_word #(
      .WIDTH(IJ2_DESC_BLK_W)
  ) u_block_vote (
      .clk(clk),
      .rst_n(rst_n),
      .we(state_q == S_TOK && tk_take && tk_type == IJ2_TK_BODY),
      .d(tk_payload[IJ2_TK_BODY_BLK_LSB+:IJ2_DESC_BLK_W]),
      .q(body_k_q),
      .err_cor(block_cor),
      .err_unc(block_unc)
  );

  // Psot bytes at SOT + 6, big-endian
  assign patch_pos = sot_off_q + 32'd6;
  assign patch_data = {224'd0, psot_q[7:0], psot_q[15:8], psot_q[23:16], psot_q[31:24]} <<
      {patch_pos[3:0], 3'd0};
  assign patch_strb = 32'h0000_000F << patch_pos[3:0];
  assign patch_addr = tp_base_q + {patch_pos[IJ2_ADDR_W-1:4], 4'd0};

  // tile size, position and padding
  ij2_cs_pad #(
      .DIM_W (IJ2_CFG_DIM_W),
      .TILE_W(IJ2_TILE_W),
      .RATE_W(IJ2_CFG_RATE_W),
      .OFF_W (IJ2_CS_OFF_W)
  ) u_pad (
      .clk(clk),
      .setup0(state_q == S_SETUP0),
      .setup1(state_q == S_SETUP1),
      .setup2(state_q == S_SETUP2),
      .setup3(state_q == S_SETUP3),
      .setup4(state_q == S_SETUP4),
      .com_push(state_q == S_COM && pack_push),
      .zero_push(state_q == S_COM_ZERO && pack_push),
      .tile(tile_q[IJ2_TMSG_TILE_LSB+:IJ2_TILE_W]),
      .image_w(cfg_tile[IJ2_CFG_WIDTH_LSB+:IJ2_CFG_DIM_W]),
      .image_h(cfg_tile[IJ2_CFG_HEIGHT_LSB+:IJ2_CFG_DIM_W]),
      .tile_code(cfg_tile[IJ2_CFG_TILE_LSB+:2]),
      .pad_on(cfg_tile[IJ2_CFG_PAD_LSB] && tp_sized_q),
      .last_rate(cfg_tile[IJ2_CFG_RATE_LSB+IJ2_CFG_RATE_W*pad_last[2:0]+:IJ2_CFG_RATE_W]),
      .tp_size(tp_size_q),
      .first_tile(first_tile_q),
      .last_tile(last_tile_q),
      .com_more(com_more),
      .seg_left(seg_left),
      .seg_some(seg_some),
      .seg_eight(seg_eight),
      .seg_last(seg_last),
      .com_lcom(com_lcom)
  );
  assign pad_last = cfg_tile[IJ2_CFG_LAYERS_LSB+:4] - 4'd1;

  // slot of the tile
  assign slot_addr = cfg_glb[IJ2_GLB_SLOT_BASE_LSB+:32] +
      ({24'd0, tile_q[IJ2_TMSG_SLOT_LSB+:8]} << cfg_glb[IJ2_GLB_SLOT_LOG2_LSB+:5]);

  // Work out where both staging areas end, one area offset a cycle. The scan runs all the time, so
  // a register change or an upset in these flops is mended within two rounds of seven cycles.
  assign tp_off = cfg_glb[IJ2_GLB_TP_OFF_LSB+:32];
  assign spare_off = cfg_glb[IJ2_GLB_SPARE_OFF_LSB+:32];
  assign slot_size = 32'd1 << cfg_glb[IJ2_GLB_SLOT_LOG2_LSB+:5];

  always @(*) begin
    case (end_scan_q)
      3'd0: end_offset = cfg_glb[IJ2_GLB_CW_OFF_LSB+:32];
      3'd1: end_offset = cfg_glb[IJ2_GLB_REC_OFF_LSB+:32];
      3'd2: end_offset = cfg_glb[IJ2_GLB_HULL_OFF_LSB+:32];
      3'd3: end_offset = tp_off;
      3'd4: end_offset = spare_off;
      default: end_offset = cfg_glb[IJ2_GLB_ROI_OFF_LSB+:32];
    endcase
  end

  assign tp_span = {1'b0, tp_bound_q} - {1'b0, tp_off};
  assign spare_span = {1'b0, spare_bound_q} - {1'b0, spare_off};

  // The sizes leave reset at their largest value, so nothing is cut before the first scan ends.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_scan_q <= 3'd6;
      tp_limit_q <= {IJ2_CS_OFF_W{1'b1}};
      spare_limit_q <= {IJ2_CS_OFF_W{1'b1}};
      area_size_q <= {IJ2_CS_OFF_W{1'b1}};
    end else begin
      end_scan_q <= (end_scan_q == 3'd6) ? 3'd0 : end_scan_q + 3'd1;
      if (end_scan_q == 3'd6) begin
        tp_limit_q <= tp_span[IJ2_ADDR_W] ? {IJ2_CS_OFF_W{1'b0}} : tp_span[IJ2_ADDR_W-1:0];
        spare_limit_q <= spare_span[IJ2_ADDR_W] ? {IJ2_CS_OFF_W{1'b0}} :
            spare_span[IJ2_ADDR_W-1:0];
      end
      area_size_q <= spare_q ? spare_limit_q : tp_limit_q;
    end
  end

  // keep the lowest offset above each area, starting from the slot end
  always @(posedge clk) begin
    if (end_scan_q == 3'd6) begin
      tp_bound_q <= slot_size;
      spare_bound_q <= slot_size;
    end else begin
      if (end_offset > tp_off && end_offset < tp_bound_q) begin
        tp_bound_q <= end_offset;
      end
      if (end_offset > spare_off && end_offset < spare_bound_q) begin
        spare_bound_q <= end_offset;
      end
    end
  end

  // The tile-part base is cleared in reset, because the area end follows it from the first cycle
  // and the writer's burst room follows the area end.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_base_q <= {IJ2_ADDR_W{1'b0}};
    end else if (state_q == S_SETUP1) begin
      tp_base_q <= tp_area;
    end
  end

  // end address of the area in use
  always @(posedge clk) begin
    area_end_q <= {1'b0, tp_base_q} + {1'b0, area_size_q};
  end

  // tile-part position, flushes, slot free and EOC
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_flush_q <= 1'b0;
      cs_slot_free <= 1'b0;
      cs_eoc_valid <= 1'b0;
      cs_eoc_band <= 2'd0;
      cs_eoc_bank <= 1'b0;
      index_q <= 7'd0;
      staged_q <= 32'd0;
    end else begin
      cs_slot_free <= 1'b0;
      cs_eoc_valid <= 1'b0;
      if (pack_push) begin
        staged_q <= staged_q + {27'd0, pack_count};
      end
      case (state_q)
        S_IDLE: begin
          if (tk_take) begin
            staged_q <= 32'd0;
            wr_flush_q <= 1'b0;
          end
        end
        S_SETUP4: index_q <= 7'd0;
        S_MAIN: begin
          if (pack_push) begin
            index_q <= (index_q + 7'd1 == main_len) ? 7'd0 : index_q + 7'd1;
          end
        end
        S_SOT, S_SOD, S_EOC: begin
          if (pack_push) begin
            index_q <= index_q + 7'd1;
          end
        end
        S_TOK: begin
          if (tk_take && tk_type == IJ2_TK_PKT_START && tk_payload[PK_REWIND]) begin
            wr_flush_q <= 1'b1;
          end else if (tk_take && tk_type == IJ2_TK_TILE_END) begin
            index_q <= 7'd0;
          end
        end
        S_REENC_REQ: begin
          if (cs_reenc_ready) begin
            wr_flush_q <= 1'b1;
          end
        end
        S_FLUSH: begin
          if (pack_fill_q == 5'd0 || (wq_in_valid && wq_in_ready && pack_fill_q < 5'd16)) begin
            wr_flush_q <= 1'b1;
          end
        end
        S_REWIND: begin
          if (rewind_ready) begin
            wr_flush_q <= 1'b0;
            staged_q <= rewind_off;
          end
        end
        S_DRAIN: begin
          if (state_d != S_DRAIN) begin
            wr_flush_q <= 1'b0;
          end
        end
        S_DONE: begin
          if (rd_drained && !rq_out_valid) begin
            cs_slot_free <= 1'b1;
            cs_eoc_valid <= last_tile_q;
            cs_eoc_band <= tile_q[IJ2_TMSG_BAND_LSB+:2];
            cs_eoc_bank <= tile_q[IJ2_TMSG_BANK_LSB];
          end
        end
        default: begin
        end
      endcase
    end
  end

  // tile registers
  always @(posedge clk) begin
    case (state_q)
      S_IDLE: begin
        tp_sized_q <= tk_payload[TS_SIZED];
        tp_size_q <= tk_payload[TS_SIZE_LSB+:32];
      end
      S_SETUP0: begin
        slot_addr_q <= slot_addr;
      end
      S_SETUP1: begin
        cw_base_q <= slot_addr_q + cfg_glb[IJ2_GLB_CW_OFF_LSB+:32];
        sot_off_q <= first_tile_q ? {25'd0, main_len} : 32'd0;
      end
      S_TOK: begin
        if (tk_take && tk_type == IJ2_TK_TILE_END) begin
          psot_q <= staged_q - sot_off_q;
        end
      end
      default: begin
      end
    endcase
  end

  // Layer bit this block leaves unused, gathered for the linter.
  wire unused_layer = &{1'b0, pad_last[3]};

endmodule
