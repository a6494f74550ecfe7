// Header items, marker bytes and tokens

`include "ij2_widths.vh"

module ij2_t2_items #(
    parameter ENT_W = 86
) (
    input wire clk,
    input wire rst_n,
    input wire [`IJ2_T2_STATE_W-1:0] state_q,
    input wire size_mode_q,
    input wire presize_q,
    input wire closed_q,
    input wire close_dirty,

    // tile and packet position
    input wire [`IJ2_TMSG_W-1:0] tile_msg,
    input wire [`IJ2_SIZE_W-1:0] tile_size,
    input wire pad,
    input wire [`IJ2_PKT_W-1:0] pkt_q,
    input wire [`IJ2_PKT_W-1:0] tok_pkt,
    input wire [`IJ2_LAYER_W-1:0] tok_layer,
    input wire [`IJ2_LEVEL_W-1:0] tok_res,
    input wire [`IJ2_LAYER_W-1:0] layer_q,
    input wire [`IJ2_DESC_BLK_W-1:0] k_q,
    input wire [2:0] raw_index_q,
    input wire any_np_q,

    // current block
    input wire [`IJ2_T2_NODE_W-1:0] leaf_q,
    input wire [ENT_W-1:0] ent_q,
    input wire [`IJ2_RES_NPASS_W-1:0] ent_np,
    input wire incl_before,
    input wire body_in,
    input wire [`IJ2_T2_ITEM_BITS_W-1:0] walk_bits,
    input wire walk_one,
    input wire [`IJ2_T2_ITEM_BITS_W-1:0] pass_bits,
    input wire [`IJ2_T2_ITEM_W-1:0] pass_value,
    input wire [`IJ2_T2_LBLOCK_W-1:0] grow_q,
    input wire [`IJ2_T2_LBLOCK_W-1:0] lblock_new_q,
    input wire [`IJ2_T2_LOG2_W-1:0] lg_q,
    input wire [`IJ2_RES_LEN_W-1:0] seg_len_q,
    input wire [`IJ2_RES_LEN_W-1:0] seg_item,

    // RAM faults that clear the header
    input wire node_rd_valid,
    input wire ram_unc,
    input wire seg_rd_valid,
    input wire seg_unc,
    input wire seg_err,

    // header writer
    output reg item_valid,
    output reg [`IJ2_T2_ITEM_W-1:0] item_value,
    output reg [`IJ2_T2_ITEM_BITS_W-1:0] item_bits,
    output reg item_flush,
    output reg raw_valid,
    input wire raw_ready,
    output reg [`IJ2_BYTE_W-1:0] raw_byte,
    output reg pack_flush,
    output reg hdr_clear,
    input wire hdr_idle,
    input wire hdr_tok_valid,
    output wire hdr_tok_ready,
    input wire [`IJ2_TK_HDR_W-1:0] hdr_tok_bytes,
    input wire [`IJ2_TK_HDR_COUNT_W-1:0] hdr_tok_count,

    // token queue to the codestream unit
    output wire fsm_tok_ready,
    output wire tok_idle,
    output wire t2_tk_valid,
    input wire t2_tk_ready,
    output wire [`IJ2_TK_W-1:0] t2_tk_data,
    output wire queue_cor,
    output wire queue_unc,
    output wire token_note,
    output wire [`IJ2_T2_NOTE_W-1:0] token_note_detail
);

  `include "ij2_defs.vh"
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

  // type copy with the rewind flag of a packet start
  localparam TYPE_W = IJ2_TK_TYPE_W + 1;

  reg fsm_tok_valid;
  reg [IJ2_TK_TYPE_W-1:0] fsm_tok_type;
  reg [IJ2_TK_PAYLOAD_W-1:0] fsm_tok_payload;
  wire tk_in_valid;
  wire tk_in_ready;
  wire [IJ2_TK_W-1:0] tk_in_data;
  wire [$clog2(4):0] tk_count;
  wire tk_fifo_ready;
  reg [IJ2_TK_PAYLOAD_W-1:0] pkt_payload;

  // fill packet start fields of the queued packet
  always @(*) begin
    pkt_payload = {IJ2_TK_PAYLOAD_W{1'b0}};
    pkt_payload[PK_NUM_LSB+:16] = tok_pkt;
    pkt_payload[PK_LAYER_LSB+:4] = {1'b0, tok_layer};
    pkt_payload[PK_RES_LSB+:3] = tok_res;
  end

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
        fsm_tok_payload = pkt_payload;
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
  wire live_q;

  ij2_live u_live (
      .clk(clk),
      .rst_n(rst_n),
      .live(live_q)
  );

  // tokens from the header writer or the sequencer
  assign tk_in_valid = hdr_tok_valid | fsm_tok_valid;
  assign tk_in_ready = live_q & (tk_count != 3'd4);
  assign hdr_tok_ready = tk_in_ready;
  assign fsm_tok_ready = (tk_in_ready & ~hdr_tok_valid) | size_mode_q;
  assign tk_in_data = hdr_tok_valid ?
      {IJ2_TK_HDR, 28'd0, hdr_tok_count, hdr_tok_bytes} : {fsm_tok_type, fsm_tok_payload};

  // queue error pulses
  wire [1:0] fifo_cor;
  wire [1:0] fifo_unc;
  wire fifo_valid;
  wire fifo_ready;
  wire [IJ2_TK_W-1:0] fifo_data;
  wire [TYPE_W-1:0] fifo_type;
  wire type_in_ready;
  wire type_out_valid;
  wire [$clog2(4):0] type_count;

  ij2_fifo #(
      .WIDTH(IJ2_TK_W),
      .DEPTH(4)
  ) u_tok_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(tk_in_valid & ~size_mode_q & tk_in_ready),
      .in_ready(tk_fifo_ready),
      .in_data(tk_in_data),
      .out_valid(fifo_valid),
      .out_ready(fifo_ready),
      .out_data(fifo_data),
      .count(tk_count),
      .err_cor(fifo_cor[0]),
      .err_unc(fifo_unc[0])
  );

  // Queue each token's type a second time in a word of its own, so that a damaged token can
  // still be told apart. A packet start also keeps its rewind flag there, so it can be rebuilt.
  ij2_fifo #(
      .WIDTH(TYPE_W),
      .DEPTH(4)
  ) u_type_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(tk_in_valid & ~size_mode_q & tk_in_ready),
      .in_ready(type_in_ready),
      .in_data({
        !hdr_tok_valid && fsm_tok_type == IJ2_TK_PKT_START && fsm_tok_payload[PK_REWIND],
        tk_in_data[IJ2_TK_PAYLOAD_W+:IJ2_TK_TYPE_W]
      }),
      .out_valid(type_out_valid),
      .out_ready(fifo_ready),
      .out_data(fifo_type),
      .count(type_count),
      .err_cor(fifo_cor[1]),
      .err_unc(fifo_unc[1])
  );

  // Hold the oldest token and its type copy in registers in front of the codestream unit. The
  // queue reports a damaged word in the first cycle a register holds it, before the codestream
  // unit can take it. Both registers keep their word coded again, so their own decoders catch an
  // upset while the codestream unit is busy.
  localparam TK_CHK_W = $clog2(IJ2_TK_W + $clog2(IJ2_TK_W) + 1) + 1;
  localparam TYPE_CHK_W = 4;

  reg head_valid_q;
  reg [IJ2_TK_W+TK_CHK_W-1:0] head_code_q;
  reg [TYPE_W+TYPE_CHK_W-1:0] type_code_q;
  reg head_unc_q;
  reg type_unc_q;
  reg head_cor_q;
  reg head_pulse;
  reg type_pulse;
  reg code_pulse;
  wire head_load;
  wire head_bad;
  wire type_bad;
  wire [IJ2_TK_TYPE_W-1:0] head_type;
  wire head_void;
  reg [IJ2_TK_W-1:0] head_out;

  wire [IJ2_TK_W+TK_CHK_W-1:0] head_code_d;
  wire [TYPE_W+TYPE_CHK_W-1:0] type_code_d;
  wire [IJ2_TK_W-1:0] head_dec_data;
  reg [IJ2_TK_W-1:0] head_data;
  wire [TYPE_W-1:0] head_type_word;
  wire [IJ2_TK_TYPE_W-1:0] head_type_q;
  wire head_rewind_q;
  wire head_code_cor;
  wire head_code_unc;
  wire type_code_cor;
  wire type_code_unc;

  assign fifo_ready = !head_valid_q || t2_tk_ready || head_void;
  assign head_load = fifo_valid && fifo_ready;

  // code the token and its type again
  ij2_secded_enc #(
      .DATA_W(IJ2_TK_W)
  ) u_head_enc (
      .data(fifo_data),
      .code(head_code_d)
  );

  ij2_secded_enc #(
      .DATA_W(TYPE_W)
  ) u_type_enc (
      .data(fifo_type),
      .code(type_code_d)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      head_unc_q <= 1'b0;
      type_unc_q <= 1'b0;
      head_cor_q <= 1'b0;
    end else begin
      if (head_load) begin
        head_valid_q <= 1'b1;
      end else if (t2_tk_ready || head_void) begin
        head_valid_q <= 1'b0;
      end
      head_unc_q <= !head_load && head_bad;
      type_unc_q <= !head_load && type_bad;
      head_cor_q <= head_valid_q && (t2_tk_ready || head_void) && code_pulse;
    end
  end

  always @(posedge clk) begin
    if (head_load) begin
      head_code_q <= head_code_d;
      type_code_q <= type_code_d;
    end
  end

  // decode the held token and type
  ij2_secded_dec #(
      .DATA_W(IJ2_TK_W)
  ) u_head_dec (
      .code(head_code_q),
      .data(head_dec_data),
      .err_cor(head_code_cor),
      .err_unc(head_code_unc)
  );

  // take the decoded token only when it was corrected, as the queue does
  always @(*) begin
    head_data = head_code_q[IJ2_TK_W-1:0];
    if (head_code_cor) begin
      head_data = head_dec_data;
    end
  end

  ij2_secded_dec #(
      .DATA_W(TYPE_W)
  ) u_type_dec (
      .code(type_code_q),
      .data(head_type_word),
      .err_cor(type_code_cor),
      .err_unc(type_code_unc)
  );

  assign head_type_q = head_type_word[IJ2_TK_TYPE_W-1:0];
  assign head_rewind_q = head_type_word[IJ2_TK_TYPE_W];

  // Test the error pulses in an if, so that a word with unknown padding bits, whose pulse is
  // unknown in simulation, counts as intact there. The logic is the same.
  always @(*) begin
    head_pulse = 1'b0;
    type_pulse = 1'b0;
    code_pulse = 1'b0;
    if (head_code_cor || type_code_cor) begin
      code_pulse = 1'b1;
    end
    if (fifo_unc[0] || head_code_unc) begin
      head_pulse = 1'b1;
    end
    if (fifo_unc[1] || type_code_unc) begin
      type_pulse = 1'b1;
    end
  end

  assign head_bad = head_valid_q && (head_unc_q || head_pulse);
  assign type_bad = head_valid_q && (type_unc_q || type_pulse);
  assign head_type = (head_bad && !type_bad) ? head_type_q :
      head_data[IJ2_TK_PAYLOAD_W+:IJ2_TK_TYPE_W];

  // A damaged header or body token is dropped, because the rewind that closes the tile voids it
  // anyway. A damaged tile start is built again from the tile's voted message and size, which
  // hold until its tile end. A damaged packet start is built again from the sequencer's position
  // of the queued packet, because the codestream unit must still record where the packet starts.
  // A damaged tile end keeps its payload as read.
  assign head_void = head_bad && (head_type == IJ2_TK_HDR || head_type == IJ2_TK_BODY);

  always @(*) begin
    head_out = head_data;
    head_out[IJ2_TK_PAYLOAD_W+:IJ2_TK_TYPE_W] = head_type;
    if (head_bad && head_type == IJ2_TK_TILE_START) begin
      head_out[IJ2_TK_PAYLOAD_W-1:0] = {IJ2_TK_PAYLOAD_W{1'b0}};
      head_out[IJ2_TMSG_W-1:0] = tile_msg;
      head_out[TS_SIZE_LSB+:IJ2_SIZE_W] = tile_size;
      head_out[TS_SIZED] = pad;
    end
    if (head_bad && head_type == IJ2_TK_PKT_START) begin
      head_out[IJ2_TK_PAYLOAD_W-1:0] = pkt_payload;
      head_out[PK_REWIND] = !type_bad && head_rewind_q;
    end
  end

  assign t2_tk_valid = head_valid_q && !head_void;
  assign t2_tk_data = head_out;
  assign tok_idle = (tk_count == 3'd0) && !head_valid_q;

  // Fields and status this block leaves unused, gathered for the linter.
  wire unused_status = &{1'b0, tk_fifo_ready, type_in_ready, type_out_valid, type_count, leaf_q[N_LAST-1:0], ent_q[ENT_W-1:E_PREV_LEN+LEN_W]};

  // Report a damaged token once: a packet start, header or body closes the tile, and a tile start
  // or tile end is only logged.
  wire head_first = head_valid_q && head_pulse && !head_unc_q;
  wire head_edge = head_first && (head_type == IJ2_TK_TILE_START || head_type == IJ2_TK_TILE_END);

  assign queue_cor = (|fifo_cor) || head_cor_q;
  assign queue_unc = head_first && !head_edge;
  assign token_note = head_edge;
  assign token_note_detail = (head_type == IJ2_TK_TILE_START) ? 3'd5 : 3'd6;

endmodule
