// Codeword body copy and CRC check

`include "ij2_widths.vh"

module ij2_cs_body (
    input wire clk,
    input wire rst_n,
    input wire [`IJ2_CS_STATE_W-1:0] state_q,
    input wire [`IJ2_GLB_W-1:0] cfg_glb,
    input wire [`IJ2_ADDR_W-1:0] cw_base_q,
    input wire [`IJ2_DESC_BLK_W-1:0] body_k_q,
    input wire spare_q,
    input wire [`IJ2_CS_OFF_W-1:0] staged_q,
    input wire [`IJ2_CS_OFF_W-1:0] area_size_q,

    // body tokens from tier-2
    input wire tk_take,
    input wire [`IJ2_TK_TYPE_W-1:0] tk_type,
    input wire [`IJ2_TK_PAYLOAD_W-1:0] tk_payload,

    // codeword beats from the reader
    input wire rq_out_valid,
    input wire [`IJ2_DATA_W:0] rq_out_data,
    output wire body_pop,
    output reg [`IJ2_ADDR_W-1:0] body_src_q,
    output wire [`IJ2_CS_BEAT_W-1:0] rd_body_beats,

    // pieces to the packer
    input wire pack_ready,
    input wire pack_push,
    output wire piece_load,
    output reg piece_valid_q,
    output reg [63:0] piece_data_q,
    output reg [3:0] piece_count_q,
    output reg [19:0] body_left_q,

    // check result
    input wire reenc_used_q,
    input wire [`IJ2_DESC_BLK_W-1:0] reenc_k_q,
    output reg body_err_q,
    output reg body_out_q,
    output reg body_past_q,
    output reg crc_lost_q,
    output wire body_fail,
    output wire body_reenc,
    output wire crc_ram_cor
);

  `include "ij2_defs.vh"
  `include "ij2_cs_states.vh"

  localparam K_W = IJ2_DESC_BLK_W;

  reg [19:0] body_off_q;
  reg [19:0] body_len_q;
  reg [31:0] body_crc_exp_q;
  reg [3:0] body_pos_q;
  reg [31:0] crc_q;
  reg body_zero_q;
  wire body_skip;
  wire [4:0] body_room;
  wire [3:0] body_take;
  wire [127:0] body_shift;
  wire [31:0] crc_next;
  wire crc_ram_en;
  wire crc_ram_we;
  wire [31:0] crc_ram_rdata;
  wire crc_ram_valid;
  wire crc_ram_unc;

  // Bodies move at most one half beat a cycle, so the CRC step spans eight bytes and fits the
  // clock period.
  assign body_room = body_pos_q[3] ? 5'd16 - {1'b0, body_pos_q} : 5'd8 - {1'b0, body_pos_q};
  assign body_take = ({15'd0, body_room} > body_left_q) ? body_left_q[3:0] : body_room[3:0];
  assign body_shift = rq_out_data[IJ2_DATA_W-1:0] >> {body_pos_q, 3'd0};
  assign body_pop = !body_zero_q && (({1'b0, body_pos_q} + {1'b0, body_take} == 5'd16) ||
      ({16'd0, body_take} == body_left_q));
  assign body_skip = body_out_q || body_past_q;
  assign rd_body_beats = (body_len_q == 20'd0 || body_skip) ? 28'd0 :
      ({24'd0, body_src_q[3:0]} + {8'd0, body_len_q} + 28'd15) >> 4;

  // The shifted half beat is registered before the CRC step and the packer, which keeps the
  // read queue, the byte shift and the CRC out of one cycle.
  assign piece_load = (state_q == S_BODY) && (rq_out_valid || body_zero_q) &&
      (body_left_q != 20'd0) &&
      (!piece_valid_q || pack_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piece_valid_q <= 1'b0;
    end else if (piece_load) begin
      piece_valid_q <= 1'b1;
    end else if (pack_push && state_q == S_BODY) begin
      piece_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (piece_load) begin
      piece_data_q  <= (body_zero_q || (spare_q && rq_out_data[IJ2_DATA_W])) ? 64'd0 :
          body_shift[63:0];
      piece_count_q <= body_take;
    end
  end

  // A piece that would end past the block's codeword area, or past the end of the staging area,
  // is never read and counts as a read error, so a damaged record cannot move the copy outside
  // the slot. An empty piece writes nothing and never fails this way.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      body_out_q  <= 1'b0;
      body_past_q <= 1'b0;
    end else if (state_q == S_BODY_SETUP) begin
      body_out_q <= ({13'd0, body_off_q} + {13'd0, body_len_q}) >
          (33'd1 << cfg_glb[IJ2_GLB_CW_LOG2_LSB+:5]);
      body_past_q <= (body_len_q != 20'd0) &&
          ({1'b0, staged_q} + {13'd0, body_len_q} > {1'b0, area_size_q});
    end
  end

  // In a rebuild such a piece is copied as zero bytes instead, which keeps every length.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      body_zero_q <= 1'b0;
    end else if (state_q == S_BODY_ADDR) begin
      body_zero_q <= spare_q && body_skip;
    end
  end

  // note a read error in the piece
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      body_err_q <= 1'b0;
    end else if (state_q == S_BODY_ADDR) begin
      body_err_q <= body_skip;
    end else if (state_q == S_BODY) begin
      if (piece_load && !body_zero_q && rq_out_data[IJ2_DATA_W]) begin
        body_err_q <= 1'b1;
      end
    end
  end

  // piece position, length and running CRC
  always @(posedge clk) begin
    case (state_q)
      S_TOK: begin
        if (tk_take && tk_type == IJ2_TK_BODY) begin
          body_off_q <= tk_payload[IJ2_TK_BODY_OFF_LSB+:20];
          body_len_q <= tk_payload[IJ2_TK_BODY_LEN_LSB+:20];
          body_crc_exp_q <= tk_payload[IJ2_TK_BODY_CRC_LSB+:32];
        end
      end
      S_BODY_SETUP: begin
        body_src_q <= cw_base_q + ({21'd0, body_k_q} << cfg_glb[IJ2_GLB_CW_LOG2_LSB+:5]) +
            {12'd0, body_off_q};
        body_left_q <= body_len_q;
      end
      S_BODY_ADDR: begin
        crc_q <= 32'hFFFF_FFFF;
        body_pos_q <= body_src_q[3:0];
        if (body_skip && !spare_q) begin
          body_left_q <= 20'd0;
        end
      end
      S_BODY: begin
        if (piece_load) begin
          body_left_q <= body_left_q - {16'd0, body_take};
          body_pos_q  <= body_pos_q + body_take;
        end
        if (pack_push) begin
          crc_q <= crc_next;
        end else if (crc_ram_valid && body_off_q != 20'd0) begin
          crc_q <= crc_ram_rdata;
        end
      end
      default: begin
      end
    endcase
  end

  ij2_crc32 #(
      .BYTES(8)
  ) u_crc (
      .crc_in(crc_q),
      .data(piece_data_q),
      .count(piece_count_q),
      .crc_out(crc_next)
  );

  // A failed piece is re-encoded once, so its prefix CRC is kept only when no retry follows.
  assign body_fail  = body_err_q || (~crc_q != body_crc_exp_q && !crc_lost_q);
  assign body_reenc = body_fail && !(reenc_used_q && reenc_k_q == body_k_q);

  // Read the prefix CRC only for a piece past the first, because the first piece of a block finds
  // an unwritten word whose check bits would count an unknown correction.
  assign crc_ram_en = ((state_q == S_BODY_SETUP) && (body_off_q != 20'd0)) || crc_ram_we;
  assign crc_ram_we = (state_q == S_BODY_CHECK) && !body_reenc;

  ij2_ram_secded #(
      .DATA_W(32),
      .DEPTH (2048),
      .ADDR_W(K_W)
  ) u_crc_ram (
      .clk(clk),
      .rst_n(rst_n),
      .en(crc_ram_en),
      .we(crc_ram_we),
      .addr(body_k_q),
      .wdata(crc_q),
      .rd_valid(crc_ram_valid),
      .rdata(crc_ram_rdata),
      .err_cor(crc_ram_cor),
      .err_unc(crc_ram_unc)
  );

  // A prefix CRC lost to an uncorrectable error cannot check the piece, so its bytes are sent as
  // read and the computed CRC is stored for the next piece.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_lost_q <= 1'b0;
    end else if (state_q == S_BODY_ADDR) begin
      crc_lost_q <= 1'b0;
    end else if (state_q == S_BODY && crc_ram_valid && crc_ram_unc && body_off_q != 20'd0) begin
      crc_lost_q <= 1'b1;
    end
  end

  // Fields this block leaves unused, gathered for the linter.
  wire unused_fields = &{1'b0, body_shift, tk_payload, cfg_glb};

endmodule
