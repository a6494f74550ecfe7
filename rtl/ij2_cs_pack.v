// Byte packer and rewind

`include "ij2_widths.vh"

module ij2_cs_pack (
    input wire clk,
    input wire rst_n,
    input wire [`IJ2_CS_STATE_W-1:0] state_q,

    // bytes in
    input wire pack_push,
    input wire [127:0] pack_data,
    input wire [4:0] pack_count,
    input wire pack_flush,
    output wire pack_ready,
    output reg [4:0] pack_fill_q,

    // beats to the writer
    output wire wq_in_valid,
    input wire wq_in_ready,
    output wire [`IJ2_DATA_W+`IJ2_STRB_W-1:0] wq_in_data,
    input wire [`IJ2_CS_OUT_W-1:0] wq_count,
    input wire wr_in_burst,
    input wire wr_aw_pending,

    // rewind to a packet or piece start
    input wire tk_take,
    input wire [`IJ2_TK_TYPE_W-1:0] tk_type,
    input wire [`IJ2_TK_PAYLOAD_W-1:0] tk_payload,
    input wire [`IJ2_CS_OFF_W-1:0] staged_q,
    input wire rewind_piece_q,
    output wire rewind_ready,
    output wire [`IJ2_CS_OFF_W-1:0] rewind_off,
    output reg [`IJ2_CS_OFF_W-1:0] piece_off_q
);

  `include "ij2_defs.vh"
  `include "ij2_cs_states.vh"

  reg [255:0] pack_acc_q;
  reg [127:0] pack_mask;
  reg [31:0] pkt_off_q;
  reg [127:0] pkt_acc_q;
  reg [127:0] piece_acc_q;
  wire pack_pop;
  wire [127:0] rewind_acc;
  integer lane;

  // keep only the counted bytes
  always @(*) begin
    for (lane = 0; lane < 16; lane = lane + 1) begin
      pack_mask[8*lane+:8] = (lane < pack_count) ? 8'hFF : 8'h00;
    end
  end

  // pack bytes into 16-byte beats
  assign pack_ready = (pack_fill_q < 5'd16);
  assign pack_pop = (pack_fill_q >= 5'd16) && wq_in_ready;
  assign wq_in_valid = pack_pop ||
      (pack_flush && pack_fill_q != 5'd0 && pack_fill_q < 5'd16 && state_q != S_REWIND);
  assign wq_in_data = {
    (pack_fill_q >= 5'd16) ? 16'hFFFF : ((16'd1 << pack_fill_q[3:0]) - 16'd1), pack_acc_q[127:0]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_fill_q <= 5'd0;
      pack_acc_q  <= 256'd0;
    end else if (rewind_ready) begin
      pack_acc_q  <= {128'd0, rewind_acc};
      pack_fill_q <= {1'b0, rewind_off[3:0]};
    end else if (wq_in_valid && wq_in_ready) begin
      pack_acc_q  <= {128'd0, pack_acc_q[255:128]};
      pack_fill_q <= (pack_fill_q >= 5'd16) ? pack_fill_q - 5'd16 : 5'd0;
    end else if (pack_push) begin
      pack_acc_q  <= pack_acc_q | ({128'd0, pack_data & pack_mask} << {pack_fill_q, 3'd0});
      pack_fill_q <= pack_fill_q + pack_count;
    end
  end

  // A piece restart rewinds like a packet, to the staged offset where the piece began.
  assign rewind_ready = (state_q == S_REWIND) && (pack_fill_q < 5'd16) && (wq_count == 0) &&
      !wr_in_burst && !wr_aw_pending;
  assign rewind_off = rewind_piece_q ? piece_off_q : pkt_off_q;
  assign rewind_acc = rewind_piece_q ? piece_acc_q : pkt_acc_q;

  // save the staged offset and partial beat at each packet and piece start
  always @(posedge clk) begin
    if (state_q == S_TOK && tk_take && tk_type == IJ2_TK_PKT_START && !tk_payload[PK_REWIND]) begin
      pkt_off_q <= staged_q;
      pkt_acc_q <= pack_acc_q[127:0];
    end
    if (state_q == S_BODY_SETUP && pack_ready) begin
      piece_off_q <= staged_q;
      piece_acc_q <= pack_acc_q[127:0];
    end
  end

  // Fields this block leaves unused, gathered for the linter.
  wire unused_fields = &{1'b0, tk_payload};

endmodule
