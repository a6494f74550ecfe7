// Packer input of the codestream unit

`include "ij2_widths.vh"

module ij2_cs_feed (
    input wire [`IJ2_CS_STATE_W-1:0] state_q,
    input wire [`IJ2_CFG_W-1:0] cfg_tile,
    input wire [`IJ2_TMSG_W-1:0] tile_q,
    input wire [`IJ2_CS_INDEX_W-1:0] index_q,
    output wire [`IJ2_CS_INDEX_W-1:0] main_len,

    // tokens, padding and body pieces
    input wire t2_tk_valid,
    input wire [`IJ2_TK_TYPE_W-1:0] tk_type,
    input wire [`IJ2_TK_PAYLOAD_W-1:0] tk_payload,
    input wire [`IJ2_CS_LCOM_W-1:0] com_lcom,
    input wire seg_some,
    input wire seg_eight,
    input wire [`IJ2_CS_OFF_W-1:0] seg_left,
    input wire piece_valid_q,
    input wire [`IJ2_CS_DATA_W-1:0] piece_data_q,
    input wire [`IJ2_CS_PIECE_COUNT_W-1:0] piece_count_q,
    input wire piece_load,
    input wire body_pop,

    // packer and read queue
    input wire pack_ready,
    output reg pack_push,
    output reg [`IJ2_CS_PACK_W-1:0] pack_data,
    output reg [`IJ2_CS_PACK_COUNT_W-1:0] pack_count,
    output reg pack_flush,
    input wire out_pop,
    input wire rq_out_valid,
    output reg rq_out_ready
);

  `include "ij2_defs.vh"
  `include "ij2_cs_states.vh"

  wire [7:0] main_byte;
  reg [7:0] sot_byte;

  // main header bytes of the tile's bank
  ij2_cs_hdr #(
      .CFG_W  (IJ2_CFG_W),
      .INDEX_W(IJ2_CS_INDEX_W)
  ) u_main_hdr (
      .cfg(cfg_tile),
      .index(index_q),
      .length(main_len),
      .data(main_byte)
  );

  // SOT and SOD
  always @(*) begin
    case (index_q[3:0])
      4'd0: sot_byte = 8'hFF;
      4'd1: sot_byte = 8'h90;
      4'd3: sot_byte = 8'h0A;
      4'd4: sot_byte = {4'd0, tile_q[IJ2_TMSG_TILE_LSB+8+:4]};
      4'd5: sot_byte = tile_q[IJ2_TMSG_TILE_LSB+:8];
      4'd11: sot_byte = 8'h01;
      4'd12: sot_byte = 8'hFF;
      4'd13: sot_byte = 8'h93;
      default: sot_byte = 8'h00;
    endcase
  end

  // packer input by state
  always @(*) begin
    pack_push = 1'b0;
    pack_data = 128'd0;
    pack_count = 5'd0;
    pack_flush = 1'b0;
    rq_out_ready = 1'b0;
    case (state_q)
      S_MAIN: begin
        pack_push = pack_ready;
        pack_data[7:0] = main_byte;
        pack_count = 5'd1;
      end
      S_SOT, S_SOD: begin
        pack_push = pack_ready;
        pack_data[7:0] = sot_byte;
        pack_count = 5'd1;
      end
      S_COM: begin
        pack_push = pack_ready;
        pack_data[47:0] = {16'd0, com_lcom[7:0], com_lcom[15:8], 8'h64, 8'hFF};
        pack_count = 5'd6;
      end
      S_COM_ZERO: begin
        pack_push  = pack_ready && seg_some;
        pack_count = seg_eight ? 5'd8 : {1'b0, seg_left[3:0]};
      end
      S_TOK: begin
        pack_push = t2_tk_valid && tk_type == IJ2_TK_HDR && pack_ready;
        pack_data[63:0] = tk_payload[63:0];
        pack_count = {1'b0, tk_payload[IJ2_TK_HDR_BYTES_LSB+:4]};
      end
      S_BODY: begin
        pack_push = piece_valid_q && pack_ready;
        pack_data = {64'd0, piece_data_q};
        pack_count = {1'b0, piece_count_q};
        rq_out_ready = piece_load && body_pop;
      end
      S_EOC: begin
        pack_push = pack_ready;
        pack_data[7:0] = index_q[0] ? 8'hD9 : 8'hFF;
        pack_count = 5'd1;
      end
      S_FLUSH: begin
        pack_flush = 1'b1;
      end
      S_OUT: begin
        rq_out_ready = out_pop;
      end
      S_RB_DRAIN, S_DESC_WAIT: begin
        rq_out_ready = rq_out_valid;
      end
      default: begin
      end
    endcase
  end

  // Bits this block leaves unused, gathered for the linter.
  wire unused_inputs = &{1'b0, seg_left[IJ2_CS_OFF_W-1:4], tile_q, tk_payload[IJ2_TK_PAYLOAD_W-1:64]};

endmodule
