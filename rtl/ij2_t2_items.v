// Header items, marker bytes and tokens

`include "ij2_defs_unit.vh"

module ij2_t2_items #(
    parameter ENT_W = 86
) (
    input wire clk,
    input wire rst_n,
    input wire [IJ2_T2_STATE_W-1:0] state_q,
    input wire size_mode_q,
    input wire presize_q,
    input wire closed_q,
    input wire close_dirty,

    // tile and packet position
    input wire [IJ2_TMSG_W-1:0] tile_msg,
    input wire [IJ2_SIZE_W-1:0] tile_size,
    input wire pad,
    input wire [IJ2_PKT_W-1:0] pkt_q,
    input wire [IJ2_LAYER_W-1:0] layer_q,
    input wire [IJ2_LEVEL_W-1:0] res_q,
    input wire [IJ2_DESC_BLK_W-1:0] k_q,
    input wire [2:0] raw_index_q,
    input wire any_np_q,

    // current block
    input wire [IJ2_T2_NODE_W-1:0] leaf_q,
    input wire [ENT_W-1:0] ent_q,
    input wire [IJ2_RES_NPASS_W-1:0] ent_np,
    input wire incl_before,
    input wire body_in,
    input wire [IJ2_T2_ITEM_BITS_W-1:0] walk_bits,
    input wire walk_one,
    input wire [IJ2_T2_ITEM_BITS_W-1:0] pass_bits,
    input wire [IJ2_T2_ITEM_W-1:0] pass_value,
    input wire [IJ2_T2_LBLOCK_W-1:0] grow_q,
    input wire [IJ2_T2_LBLOCK_W-1:0] lblock_new_q,
    input wire [IJ2_T2_LOG2_W-1:0] lg_q,
    input wire [IJ2_RES_LEN_W-1:0] seg_len_q,
    input wire [IJ2_RES_LEN_W-1:0] seg_item,

    // RAM faults that clear the header
    input wire node_rd_valid,
    input wire ram_unc,
    input wire seg_rd_valid,
    input wire seg_unc,
    input wire seg_err,

    // header writer
    output reg item_valid,
    output reg [IJ2_T2_ITEM_W-1:0] item_value,
    output reg [IJ2_T2_ITEM_BITS_W-1:0] item_bits,
    output reg item_flush,
    output reg raw_valid,
    input wire raw_ready,
    output reg [IJ2_BYTE_W-1:0] raw_byte,
    output reg pack_flush,
    output reg hdr_clear,
    input wire hdr_idle,
    input wire hdr_tok_valid,
    output wire hdr_tok_ready,
    input wire [IJ2_TK_HDR_W-1:0] hdr_tok_bytes,
    input wire [IJ2_TK_HDR_COUNT_W-1:0] hdr_tok_count,

    // token queue to the codestream unit
    output wire fsm_tok_ready,
    output wire t2_tk_valid,
    input wire t2_tk_ready,
    output wire [IJ2_TK_W-1:0] t2_tk_data,
    output wire queue_cor,
    output wire queue_unc
);

  `include "ij2_t2_states.vh"

  localparam K_W = IJ2_DESC_BLK_W;
  localparam PASS_W = IJ2_RES_NPASS_W;
  localparam LEN_W = IJ2_RES_LEN_W;

  // leaf and packet buffer fields
  localparam N_LAST = 27;
  localparam E_CRC = 0;
  localparam E_CUR_LEN = 32;
  localparam E_PREV_LEN = E_CUR_LEN + LEN_W;

  // token payload fields of this unit
  localparam PK_NUM_LSB = 0;
  localparam PK_LAYER_LSB = 16;
  localparam PK_RES_LSB = 20;
  localparam PK_REWIND = 23;
  localparam TE_CLOSED = 16;
  localparam TS_SIZE_LSB = 48;
  localparam TS_SIZED = 80;

  reg fsm_tok_valid;
  reg [IJ2_TK_TYPE_W-1:0] fsm_tok_type;
  reg [IJ2_TK_PAYLOAD_W-1:0] fsm_tok_payload;
  wire tk_in_valid;
  wire tk_in_ready;
  wire [IJ2_TK_W-1:0] tk_in_data;
  wire [$clog2(4):0] tk_count;
  wire tk_fifo_ready;

  // header items, marker bytes and tokens by state
  always @(*) begin
    item_valid = 1'b0;
    item_value = 32'd0;
    item_bits = 6'd0;
    item_flush = 1'b0;
    raw_valid = 1'b0;
    raw_byte = 8'd0;
    pack_flush = 1'b0;
    hdr_clear = 1'b0;
    fsm_tok_valid = 1'b0;
    fsm_tok_type = IJ2_TK_PKT_START;
    fsm_tok_payload = {IJ2_TK_PAYLOAD_W{1'b0}};
    case (state_q)
      S_T_START: begin
        fsm_tok_valid = 1'b1;
        fsm_tok_type = IJ2_TK_TILE_START;
        fsm_tok_payload[IJ2_TMSG_W-1:0] = tile_msg;
        fsm_tok_payload[TS_SIZE_LSB+:IJ2_SIZE_W] = tile_size;
        fsm_tok_payload[TS_SIZED] = pad;
      end
      S_P_START, S_REWIND: begin
        fsm_tok_valid = hdr_idle;
        fsm_tok_type = IJ2_TK_PKT_START;
        fsm_tok_payload[PK_NUM_LSB+:16] = pkt_q;
        fsm_tok_payload[PK_LAYER_LSB+:4] = {1'b0, layer_q};
        fsm_tok_payload[PK_RES_LSB+:3] = res_q;
        fsm_tok_payload[PK_REWIND] = (state_q == S_REWIND);
      end
      S_P_SOP: begin
        raw_valid = 1'b1;
        case (raw_index_q)
          3'd0: raw_byte = 8'hFF;
          3'd1: raw_byte = 8'h91;
          3'd2: raw_byte = 8'h00;
          3'd3: raw_byte = 8'h04;
          3'd4: raw_byte = pkt_q[15:8];
          default: raw_byte = pkt_q[7:0];
        endcase
      end
      S_P_BIT1: begin
        item_valid = 1'b1;
        item_bits  = 6'd1;
        item_value = {31'd0, ~closed_q & any_np_q};
      end
      S_K_DEC: begin
        item_valid = incl_before;
        item_bits  = 6'd1;
        item_value = {31'd0, ent_np != {PASS_W{1'b0}}};
      end
      S_W_UPD: begin
        item_valid = (walk_bits != 6'd0);
        item_bits  = walk_bits;
        item_value = {31'd0, walk_one};
      end
      S_K_PASS: begin
        item_valid = 1'b1;
        item_bits  = pass_bits;
        item_value = pass_value;
      end
      S_K_LBLK: begin
        item_valid = 1'b1;
        item_bits  = {1'b0, grow_q} + 6'd1;
        item_value = ((32'd1 << grow_q) - 32'd1) << 1;
      end
      S_K_LEN: begin
        item_valid = 1'b1;
        item_bits  = {1'b0, lblock_new_q} + {3'd0, lg_q};
        item_value = {{(32 - LEN_W) {1'b0}}, seg_len_q};
      end
      S_K_SEGP: begin
        item_valid = 1'b1;
        item_bits  = {1'b0, lblock_new_q};
        item_value = {{(32 - LEN_W) {1'b0}}, seg_item};
      end
      S_P_FLUSH: begin
        item_valid = 1'b1;
        item_flush = 1'b1;
      end
      S_P_EPH: begin
        raw_valid  = 1'b1;
        raw_byte   = (raw_index_q == 3'd0) ? 8'hFF : 8'h92;
        pack_flush = raw_ready && (raw_index_q == 3'd1);
      end
      S_D_EMIT: begin
        fsm_tok_valid = body_in;
        fsm_tok_type = IJ2_TK_BODY;
        fsm_tok_payload[IJ2_TK_BODY_BLK_LSB+:K_W] = k_q;
        fsm_tok_payload[IJ2_TK_BODY_OFF_LSB+:IJ2_TK_OFF_W] = ent_q[E_PREV_LEN+:LEN_W];
        fsm_tok_payload[IJ2_TK_BODY_LEN_LSB+:IJ2_TK_OFF_W] =
            ent_q[E_CUR_LEN+:LEN_W] - ent_q[E_PREV_LEN+:LEN_W];
        fsm_tok_payload[IJ2_TK_BODY_CRC_LSB+:32] = ent_q[E_CRC+:32];
        fsm_tok_payload[IJ2_TK_BODY_LAST_LSB] = (leaf_q[N_LAST+:3] == layer_q);
      end
      S_T_END: begin
        fsm_tok_valid = !presize_q && !close_dirty;
        fsm_tok_type = IJ2_TK_TILE_END;
        fsm_tok_payload[15:0] = pkt_q;
        fsm_tok_payload[TE_CLOSED] = closed_q;
      end
      default: begin
      end
    endcase
    if ((state_q == S_K_WAIT || state_q == S_W_WAIT) && node_rd_valid && ram_unc) begin
      hdr_clear = 1'b1;
    end
    if (state_q == S_K_SEGW && seg_rd_valid && seg_unc) begin
      hdr_clear = 1'b1;
    end
    if (state_q == S_K_SEGLB && seg_err) begin
      hdr_clear = 1'b1;
    end
  end

  // hold readies low in reset
  reg live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // tokens from the header writer or the sequencer
  assign tk_in_valid = hdr_tok_valid | fsm_tok_valid;
  assign tk_in_ready = live_q & (tk_count != 3'd4);
  assign hdr_tok_ready = tk_in_ready;
  assign fsm_tok_ready = (tk_in_ready & ~hdr_tok_valid) | size_mode_q;
  assign tk_in_data = hdr_tok_valid ?
      {IJ2_TK_HDR, 28'd0, hdr_tok_count, hdr_tok_bytes} : {fsm_tok_type, fsm_tok_payload};

  // queue error pulses
  wire [0:0] fifo_cor;
  wire [0:0] fifo_unc;

  ij2_fifo #(
      .WIDTH(IJ2_TK_W),
      .DEPTH(4)
  ) u_tok_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(tk_in_valid & ~size_mode_q & tk_in_ready),
      .in_ready(tk_fifo_ready),
      .in_data(tk_in_data),
      .out_valid(t2_tk_valid),
      .out_ready(t2_tk_ready),
      .out_data(t2_tk_data),
      .count(tk_count),
      .err_cor(fifo_cor[0]),
      .err_unc(fifo_unc[0])
  );

  // Fields and status this block leaves unused, gathered for the linter.
  wire unused_status = &{1'b0, tk_fifo_ready, leaf_q[N_LAST-1:0], ent_q[ENT_W-1:E_PREV_LEN+LEN_W]};

  // queue errors to the unit
  assign queue_cor = |fifo_cor;
  assign queue_unc = |fifo_unc;

endmodule
