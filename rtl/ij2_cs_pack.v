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
    output wire [4:0] pack_fill_q,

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
    output wire [`IJ2_CS_OFF_W-1:0] piece_off_q,

    // protection
    output wire code_cor,
    output wire code_unc,
    output wire vote_cor
);

  `include "ij2_defs.vh"
  `include "ij2_cs_states.vh"

  // Every byte lane is an SECDED code word of its own, so bytes can be placed at any lane. The
  // data bytes sit in the low bits and the check bits of each lane above them.
  localparam LANE_W = 8;
  localparam LANE_CHK_W = 5;
  localparam LANE_CODE_W = LANE_W + LANE_CHK_W;
  localparam BEAT_LANES = IJ2_DATA_W / LANE_W;
  localparam BEAT_CHK_W = BEAT_LANES * LANE_CHK_W;
  localparam ACC_DATA_W = 2 * IJ2_DATA_W;
  localparam ACC_CHK_W = 2 * BEAT_CHK_W;
  localparam ACC_W = ACC_DATA_W + ACC_CHK_W;
  localparam SAVE_W = IJ2_DATA_W + BEAT_CHK_W;
  localparam VOTE_W = IJ2_CS_PACK_COUNT_W + 2 * IJ2_CS_OFF_W;

  reg [ACC_W-1:0] pack_acc_q;
  reg [SAVE_W-1:0] pkt_acc_q;
  reg [SAVE_W-1:0] piece_acc_q;
  reg [IJ2_CS_PACK_COUNT_W-1:0] pack_fill_d;
  reg [ACC_DATA_W-1:0] push_data;
  reg [ACC_CHK_W-1:0] push_check;
  reg code_cor_q;
  reg code_unc_q;
  wire [IJ2_DATA_W-1:0] in_data;
  wire [BEAT_CHK_W-1:0] in_check;
  wire [IJ2_DATA_W-1:0] beat_data;
  wire [IJ2_STRB_W-1:0] beat_strb;
  wire [BEAT_LANES-1:0] lane_cor;
  wire [BEAT_LANES-1:0] lane_unc;
  wire [IJ2_CS_OFF_W-1:0] pkt_off_q;
  wire [VOTE_W-1:0] vote_q;
  wire pack_pop;
  wire beat_take;
  wire pkt_save;
  wire piece_save;
  wire [SAVE_W-1:0] rewind_acc;
  integer stage;

  genvar lane;

  // code the counted bytes lane by lane
  generate
    for (lane = 0; lane < BEAT_LANES; lane = lane + 1) begin : g_in
      wire [LANE_CODE_W-1:0] lane_code;
      wire lane_kept;

      ij2_secded_enc #(
          .DATA_W(LANE_W)
      ) u_enc (
          .data(pack_data[LANE_W*lane+:LANE_W]),
          .code(lane_code)
      );

      assign lane_kept = (lane < pack_count);
      assign in_data[LANE_W*lane+:LANE_W] = lane_code[LANE_W-1:0] & {LANE_W{lane_kept}};
      assign in_check[LANE_CHK_W*lane+:LANE_CHK_W] = lane_code[LANE_W+:LANE_CHK_W] &
          {LANE_CHK_W{lane_kept}};
    end
  endgenerate

  // place the new lanes above the filled ones
  always @(*) begin
    push_data  = {{(ACC_DATA_W - IJ2_DATA_W) {1'b0}}, in_data};
    push_check = {{(ACC_CHK_W - BEAT_CHK_W) {1'b0}}, in_check};
    for (stage = 0; stage < IJ2_CS_PACK_COUNT_W; stage = stage + 1) begin
      if (pack_fill_q[stage]) begin
        push_data  = push_data << (LANE_W << stage);
        push_check = push_check << (LANE_CHK_W << stage);
      end
    end
  end

  // correct the lanes of the outgoing beat
  generate
    for (lane = 0; lane < BEAT_LANES; lane = lane + 1) begin : g_out
      ij2_secded_dec #(
          .DATA_W(LANE_W)
      ) u_dec (
          .code({
            pack_acc_q[ACC_DATA_W+LANE_CHK_W*lane+:LANE_CHK_W], pack_acc_q[LANE_W*lane+:LANE_W]
          }),
          .data(beat_data[LANE_W*lane+:LANE_W]),
          .err_cor(lane_cor[lane]),
          .err_unc(lane_unc[lane])
      );
    end
  endgenerate

  // pack bytes into 16-byte beats
  assign pack_ready = (pack_fill_q < 5'd16);
  assign pack_pop = (pack_fill_q >= 5'd16) && wq_in_ready;
  assign wq_in_valid = pack_pop ||
      (pack_flush && pack_fill_q != 5'd0 && pack_fill_q < 5'd16 && state_q != S_REWIND);
  assign beat_strb = (pack_fill_q >= 5'd16) ? 16'hFFFF : ((16'd1 << pack_fill_q[3:0]) - 16'd1);
  assign wq_in_data = {beat_strb, beat_data};
  assign beat_take = wq_in_valid && wq_in_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_acc_q <= {ACC_W{1'b0}};
    end else if (rewind_ready) begin
      pack_acc_q <= {
        {(ACC_CHK_W - BEAT_CHK_W) {1'b0}},
        rewind_acc[SAVE_W-1:IJ2_DATA_W],
        {(ACC_DATA_W - IJ2_DATA_W) {1'b0}},
        rewind_acc[IJ2_DATA_W-1:0]
      };
    end else if (beat_take) begin
      pack_acc_q <= {
        {BEAT_CHK_W{1'b0}},
        pack_acc_q[ACC_W-1:ACC_DATA_W+BEAT_CHK_W],
        {IJ2_DATA_W{1'b0}},
        pack_acc_q[ACC_DATA_W-1:IJ2_DATA_W]
      };
    end else if (pack_push) begin
      pack_acc_q <= pack_acc_q | {push_check, push_data};
    end
  end

  // step the fill count
  always @(*) begin
    pack_fill_d = pack_fill_q;
    if (rewind_ready) begin
      pack_fill_d = {1'b0, rewind_off[3:0]};
    end else if (beat_take) begin
      pack_fill_d = (pack_fill_q >= 5'd16) ? pack_fill_q - 5'd16 : 5'd0;
    end else if (pack_push) begin
      pack_fill_d = pack_fill_q + pack_count;
    end
  end

  // A piece restart rewinds like a packet, to the staged offset where the piece began.
  assign rewind_ready = (state_q == S_REWIND) && (pack_fill_q < 5'd16) && (wq_count == 0) &&
      !wr_in_burst && !wr_aw_pending;
  assign rewind_off = rewind_piece_q ? piece_off_q : pkt_off_q;
  assign rewind_acc = rewind_piece_q ? piece_acc_q : pkt_acc_q;

  // save the staged offset and partial beat at each packet and piece start
  assign pkt_save = (state_q == S_TOK) && tk_take && (tk_type == IJ2_TK_PKT_START) &&
      !tk_payload[PK_REWIND];
  assign piece_save = (state_q == S_BODY_SETUP) && pack_ready;

  always @(posedge clk) begin
    if (pkt_save) begin
      pkt_acc_q <= {pack_acc_q[ACC_DATA_W+:BEAT_CHK_W], pack_acc_q[IJ2_DATA_W-1:0]};
    end
    if (piece_save) begin
      piece_acc_q <= {pack_acc_q[ACC_DATA_W+:BEAT_CHK_W], pack_acc_q[IJ2_DATA_W-1:0]};
    end
  end

  // vote the fill count and both saved offsets bit by bit
  ij2_vote_bit #(
      .WIDTH(VOTE_W)
  ) u_vote (
      .clk(clk),
      .rst_n(rst_n),
      .d({
        piece_save ? staged_q : piece_off_q, pkt_save ? staged_q : pkt_off_q, pack_fill_d
      }),
      .q(vote_q),
      .err(vote_cor)
  );
  assign pack_fill_q = vote_q[IJ2_CS_PACK_COUNT_W-1:0];
  assign pkt_off_q = vote_q[IJ2_CS_PACK_COUNT_W+:IJ2_CS_OFF_W];
  assign piece_off_q = vote_q[IJ2_CS_PACK_COUNT_W+IJ2_CS_OFF_W+:IJ2_CS_OFF_W];

  // Count a lane error only on a written byte of a beat that leaves, because the lanes past a
  // partial beat hold nothing.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_cor_q <= 1'b0;
      code_unc_q <= 1'b0;
    end else begin
      code_cor_q <= beat_take && |(lane_cor & beat_strb);
      code_unc_q <= beat_take && |(lane_unc & beat_strb);
    end
  end

  assign code_cor = code_cor_q;
  assign code_unc = code_unc_q;

  // Fields this block leaves unused, gathered for the linter.
  wire unused_fields = &{1'b0, tk_payload};

endmodule
