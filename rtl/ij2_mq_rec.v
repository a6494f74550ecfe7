// Codeword CRC, pass records and beat packing

module ij2_mq_rec (
    input wire clk,
    input wire rst_n,

    input wire init,
    input wire empty,
    input wire abort,
    input wire termall,

    // final codeword bytes
    input  wire       byte_valid,
    output wire       byte_ready,
    input  wire [7:0] byte_data,

    // pass and codeword ends
    input wire        pass_valid,
    input wire [19:0] pass_bytes,
    input wire [31:0] pass_dist,
    input wire        final_valid,
    input wire [19:0] final_len,
    input wire [31:0] final_dist,

    // beats for the writer, codeword first, then the block record
    output wire         beat_valid,
    input  wire         beat_ready,
    output wire [127:0] beat_data,
    output wire [ 15:0] beat_strb,
    output wire         cw_closed,
    output wire [ 15:0] cw_beats,
    output wire         rec_closed,
    output wire [  7:0] rec_beats,

    output wire [ 6:0] npasses,
    output wire [19:0] cw_len,
    output wire [31:0] cw_crc,
    output wire        idle,

    // record store errors
    output wire        rec_cor,
    output wire        rec_unc,
    output wire        vote_err
);

  localparam PH_IDLE = 2'd0;
  localparam PH_RUN = 2'd1;
  localparam PH_GEN = 2'd2;
  localparam PH_DONE = 2'd3;

  localparam REC_W = 84;
  localparam CODE_W = REC_W + 8;

  wire [      1:0] phase_q;
  reg  [      1:0] phase_d;
  reg  [     19:0] f_q;
  reg  [     31:0] crc_q;
  wire             final_q;
  reg              final_d;
  reg  [     19:0] lfin_q;
  reg  [     19:0] seg_base_q;
  wire [      6:0] np_q;
  reg  [      6:0] np_d;
  wire [      6:0] rp_q;
  reg  [      6:0] rp_d;
  wire             cw_closed_q;
  reg              cw_closed_d;
  reg  [    127:0] pack_q;
  reg              out_valid_q;
  reg  [    127:0] out_data_q;
  reg  [     15:0] out_strb_q;
  wire [      7:0] gen_idx_q;
  reg  [      7:0] gen_idx_d;
  wire             gen_rd_q;
  reg              gen_rd_d;

  wire [     31:0] crc_next;
  wire             byte_fire;
  wire             out_free;
  wire             lane_last;

  wire             q_in_valid;
  wire             head_valid_q;
  reg              head_valid_d;
  wire             head_rd_q;
  reg              head_rd_d;
  reg  [     19:0] head_len_q;
  reg  [     31:0] head_dist_q;
  wire             head_last;
  wire             back_off;
  reg  [     31:0] crc_prev_q;
  reg  [      7:0] last_byte_q;
  wire             head_reach;
  wire             pending;
  wire             pop_write;
  wire             head_read;
  wire             all_bytes;

  wire             ram_en;
  wire             ram_we;
  wire [      6:0] ram_addr;
  wire [REC_W-1:0] ram_wdata;
  wire [REC_W-1:0] ram_rdata;
  wire [CODE_W-1:0] ram_wcode;
  wire [CODE_W-1:0] ram_rcode;
  wire             dec_cor;
  wire             dec_unc;
  reg              rec_cor_q;
  reg              rec_unc_q;

  wire             gen_header;
  wire             gen_issue;
  wire [     19:0] pass_len;
  wire [     19:0] final_total;

  // set pass lengths three bytes past the byte-out count, or at the segment end
  assign pass_len = termall ? seg_base_q + pass_bytes : pass_bytes + 20'd3;
  assign final_total = termall ? seg_base_q + final_len : final_len;

  assign q_in_valid = (pass_valid | final_valid) & ~abort;

  // Passes wait in the record store until the byte count reaches their
  // length; the oldest one is held in the head registers. Bytes wait while it
  // is due or not yet read, so that equal lengths all see the same CRC.
  assign all_bytes = final_q & (f_q == lfin_q);
  assign head_reach = head_valid_q & ((head_len_q == f_q) | all_bytes);
  assign pending = (rp_q != np_q) & ~head_valid_q;
  assign pop_write = head_reach & (phase_q == PH_RUN) & ~q_in_valid;
  assign head_read = pending & ~head_rd_q & (phase_q == PH_RUN) & ~q_in_valid;

  ij2_crc32 #(
      .BYTES(1)
  ) u_crc (
      .crc_in (crc_q),
      .data   (byte_data),
      .count  (1'b1),
      .crc_out(crc_next)
  );

  assign out_free = ~out_valid_q | beat_ready;
  assign lane_last = (f_q[3:0] == 4'hF);
  assign byte_ready = abort | (~(head_valid_q & (head_len_q == f_q)) & ~pending & ~q_in_valid &
                                out_free & (phase_q == PH_RUN));
  assign byte_fire = byte_valid & byte_ready & ~abort;

  // address the record store
  assign gen_header = (phase_q == PH_GEN) && (gen_idx_q == 8'd0);
  assign gen_issue = (phase_q == PH_GEN) && (gen_idx_q != 8'd0) && (gen_idx_q <= {1'b0, np_q}) &&
      !gen_rd_q && out_free;
  assign ram_en = q_in_valid | pop_write | head_read | gen_issue;
  assign ram_we = q_in_valid | pop_write;
  assign ram_addr = q_in_valid ? np_q : ((pop_write || head_read) ? rp_q : gen_idx_q[6:0] - 7'd1);
  assign ram_wdata = q_in_valid ?
      {32'd0, (final_valid ? final_dist : pass_dist), (final_valid ? final_total : pass_len)} :
      {(back_off ? ~crc_prev_q : ~crc_q), head_dist_q, f_q - {19'd0, back_off}};

  // A pass other than the last that would end on a 0xFF byte ends one byte
  // earlier, so that a truncated codeword never ends in 0xFF.
  assign head_last = final_q & (rp_q + 7'd1 == np_q);
  assign back_off = ~termall & ~head_last & (f_q != 20'd0) & (last_byte_q == 8'hFF);

  // store records with check bits
  ij2_secded_enc #(
      .DATA_W(REC_W)
  ) u_rec_enc (
      .data(ram_wdata),
      .code(ram_wcode)
  );

  ij2_ram_sp #(
      .WIDTH (CODE_W),
      .DEPTH (128),
      .ADDR_W(7)
  ) u_rec_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wcode),
      .rdata(ram_rcode)
  );

  // Correct the word on its way to the head and beat registers. A head word is rewritten with
  // its CRC anyway, and a word read for its beat is not read again, so nothing is written back.
  ij2_secded_dec #(
      .DATA_W(REC_W)
  ) u_rec_dec (
      .code   (ram_rcode),
      .data   (ram_rdata),
      .err_cor(dec_cor),
      .err_unc(dec_unc)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_cor_q <= 1'b0;
      rec_unc_q <= 1'b0;
    end else begin
      rec_cor_q <= (head_rd_q | gen_rd_q) & dec_cor & ~abort;
      rec_unc_q <= (head_rd_q | gen_rd_q) & dec_unc & ~abort;
    end
  end

  assign rec_cor = rec_cor_q;
  assign rec_unc = rec_unc_q;

  // track the byte count and CRC
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_q <= 20'd0;
      crc_q <= 32'hFFFF_FFFF;
      crc_prev_q <= 32'hFFFF_FFFF;
      last_byte_q <= 8'd0;
      lfin_q <= 20'd0;
      seg_base_q <= 20'd0;
    end else if (init && !abort) begin
      f_q <= 20'd0;
      crc_q <= 32'hFFFF_FFFF;
      crc_prev_q <= 32'hFFFF_FFFF;
      last_byte_q <= 8'd0;
      lfin_q <= 20'd0;
      seg_base_q <= 20'd0;
    end else if (!abort) begin
      if (byte_fire) begin
        f_q <= f_q + 20'd1;
        crc_q <= crc_next;
        crc_prev_q <= crc_q;
        last_byte_q <= byte_data;
      end
      if (pass_valid) begin
        seg_base_q <= pass_len;
      end
      if (final_valid) begin
        lfin_q <= final_total;
      end
    end
  end

  // step the phase and the record pointers
  always @* begin
    phase_d = phase_q;
    final_d = final_q;
    np_d = np_q;
    rp_d = rp_q;
    head_valid_d = head_valid_q;
    head_rd_d = head_rd_q;
    cw_closed_d = cw_closed_q;
    gen_idx_d = gen_idx_q;
    gen_rd_d = gen_rd_q;
    if (abort) begin
      phase_d = PH_IDLE;
      final_d = 1'b0;
      head_valid_d = 1'b0;
      head_rd_d = 1'b0;
      cw_closed_d = 1'b0;
      gen_rd_d = 1'b0;
    end else if (init) begin
      phase_d = empty ? PH_GEN : PH_RUN;
      final_d = empty;
      np_d = 7'd0;
      rp_d = 7'd0;
      head_valid_d = 1'b0;
      head_rd_d = 1'b0;
      cw_closed_d = empty;
      gen_idx_d = 8'd0;
      gen_rd_d = 1'b0;
    end else begin
      if (pass_valid || final_valid) begin
        np_d = np_q + 7'd1;
      end
      if (final_valid) begin
        final_d = 1'b1;
      end

      // read the oldest waiting pass, hold it, store it with its CRC
      head_rd_d = head_read;
      if (head_rd_q) begin
        head_valid_d = 1'b1;
      end else if (pop_write) begin
        head_valid_d = 1'b0;
        rp_d = rp_q + 7'd1;
      end

      // close the codeword once its last beat has left the packer
      if (phase_q == PH_RUN && all_bytes && !cw_closed_q && (f_q[3:0] == 4'd0 || out_free)) begin
        cw_closed_d = 1'b1;
      end
      if (phase_q == PH_RUN && cw_closed_q && !head_valid_q && !head_rd_q && rp_q == np_q) begin
        phase_d = PH_GEN;
      end

      // send the header beat, then one read and one beat per pass
      if (gen_header && out_free) begin
        gen_idx_d = 8'd1;
      end else if (gen_issue) begin
        gen_rd_d = 1'b1;
      end else if (gen_rd_q) begin
        gen_rd_d  = 1'b0;
        gen_idx_d = gen_idx_q + 8'd1;
      end
      if (phase_q == PH_GEN && gen_idx_q == {1'b0, np_q} + 8'd1 && !gen_rd_q) begin
        phase_d = PH_DONE;
      end
    end
  end

  ij2_vote_bit #(
      .WIDTH(29)
  ) u_ctl (
      .clk(clk),
      .rst_n(rst_n),
      .d({phase_d, final_d, np_d, rp_d, head_valid_d, head_rd_d, cw_closed_d, gen_idx_d, gen_rd_d}),
      .q({phase_q, final_q, np_q, rp_q, head_valid_q, head_rd_q, cw_closed_q, gen_idx_q, gen_rd_q}),
      .err(vote_err)
  );

  always @(posedge clk) begin
    if (head_rd_q) begin
      head_len_q  <= ram_rdata[19:0];
      head_dist_q <= ram_rdata[51:20];
    end
  end

  // pack bytes into beats
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (abort || init) begin
      out_valid_q <= 1'b0;
    end else if ((byte_fire && lane_last) ||
                 (phase_q == PH_RUN && all_bytes && !cw_closed_q && f_q[3:0] != 4'd0 && out_free) ||
                 (gen_header && out_free) || gen_rd_q) begin
      out_valid_q <= 1'b1;
    end else if (beat_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  // The packer is cleared in reset, because a short codeword sends its unused lanes with the
  // beat and the queue behind codes them into its check bits, which must not be unknown.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_q <= 128'd0;
    end else if (byte_fire) begin
      pack_q[f_q[3:0]*8+:8] <= byte_data;
    end
  end

  always @(posedge clk) begin
    if (byte_fire && lane_last) begin
      out_data_q <= {byte_data, pack_q[119:0]};
      out_strb_q <= 16'hFFFF;
    end else if (phase_q == PH_RUN && all_bytes && !cw_closed_q && f_q[3:0] != 4'd0 && out_free) begin
      out_data_q <= pack_q;
      out_strb_q <= (16'd1 << f_q[3:0]) - 16'd1;
    end else if (gen_header && out_free) begin
      out_data_q <= {32'd0, ~crc_q, 12'd0, lfin_q, 25'd0, np_q};
      out_strb_q <= 16'hFFFF;
    end else if (gen_rd_q) begin
      out_data_q <= {32'd0, ram_rdata[83:52], ram_rdata[51:20], 12'd0, ram_rdata[19:0]};
      out_strb_q <= 16'hFFFF;
    end
  end

  assign beat_valid = out_valid_q;
  assign beat_data = out_data_q;
  assign beat_strb = out_strb_q;
  assign cw_closed = cw_closed_q;
  assign cw_beats = lfin_q[19:4] + {15'd0, lfin_q[3:0] != 4'd0};
  assign rec_closed = (phase_q == PH_GEN) || (phase_q == PH_DONE);
  assign rec_beats = {1'b0, np_q} + 8'd1;
  assign npasses = np_q;
  assign cw_len = lfin_q;
  assign cw_crc = ~crc_q;
  assign idle = (phase_q == PH_IDLE || phase_q == PH_DONE) && !out_valid_q;


endmodule
