// Tier-2 header bit writer

`include "ij2_widths.vh"

module ij2_t2_hdr (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire emit,

    // bit items, most significant bit first
    input wire item_valid,
    output wire item_ready,
    input wire [`IJ2_T2_ITEM_W-1:0] item_value,
    input wire [`IJ2_T2_ITEM_BITS_W-1:0] item_bits,
    input wire item_flush,

    // marker bytes, never stuffed
    input wire raw_valid,
    output wire raw_ready,
    input wire [`IJ2_BYTE_W-1:0] raw_byte,
    input wire pack_flush,
    output wire byte_valid,
    output wire idle,

    // header byte groups
    output wire tok_valid,
    input wire tok_ready,
    output wire [`IJ2_TK_HDR_W-1:0] tok_bytes,
    output wire [`IJ2_TK_HDR_COUNT_W-1:0] tok_count,
    output wire vote_err,
    output wire queue_cor,
    output wire queue_unc
);

  localparam ITEM_W = 39;
  localparam ITEM_DEPTH = 8;

  // flush steps
  localparam [1:0] FL_NONE = 2'd0;
  localparam [1:0] FL_PAD = 2'd1;
  localparam [1:0] FL_ZERO = 2'd2;
  localparam [1:0] FL_PACK = 2'd3;

  wire fifo_out_valid;
  wire fifo_out_ready;
  wire [ITEM_W-1:0] fifo_out_data;
  wire [$clog2(ITEM_DEPTH):0] fifo_count;

  wire item_active_q;
  reg item_active_d;
  reg [31:0] item_shift_q;
  reg [5:0] item_left_q;
  wire [1:0] flush_q;
  wire drop_q;
  reg [1:0] flush_d;
  reg drop_d;
  reg [7:0] stuff_byte_q;
  reg [3:0] stuff_count_q;
  reg [3:0] stuff_cap_q;
  reg stuff_last_ff_q;

  reg [63:0] pack_bytes_q;
  reg [3:0] pack_count_q;
  wire tok_valid_q;
  reg tok_valid_d;
  reg [63:0] tok_bytes_q;
  reg [3:0] tok_count_q;
  reg pack_flush_q;

  wire pack_ready;
  reg put_valid;
  reg [7:0] put_byte;
  wire [7:0] shifted_byte;
  wire load_item;
  wire bit_step;

  // hold readies low in reset
  wire live_q;

  ij2_live u_live (
      .clk(clk),
      .rst_n(rst_n),
      .live(live_q)
  );

  wire item_fifo_ready;

  assign item_ready = live_q & (fifo_count != ITEM_DEPTH[$clog2(ITEM_DEPTH):0]);

  // queue error pulses
  wire [0:0] fifo_cor;
  wire [0:0] fifo_unc;

  ij2_fifo #(
      .WIDTH(ITEM_W),
      .DEPTH(ITEM_DEPTH)
  ) u_item_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(item_valid & item_ready),
      .in_ready(item_fifo_ready),
      .in_data({item_flush, item_bits, item_value}),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data(fifo_out_data),
      .count(fifo_count),
      .err_cor(fifo_cor[0]),
      .err_unc(fifo_unc[0])
  );

  // take a new item when the last one is done
  assign load_item = fifo_out_valid & ~item_active_q & (flush_q == FL_NONE) & ~drop_q;
  assign fifo_out_ready = load_item | (drop_q & fifo_out_valid);
  assign pack_ready = ~tok_valid_q | ~emit;
  assign bit_step = item_active_q & pack_ready;
  assign shifted_byte = {stuff_byte_q[6:0], item_shift_q[31]};

  // byte leaving the stuffer or the marker path
  always @(*) begin
    put_valid = 1'b0;
    put_byte  = 8'd0;
    if (bit_step && (stuff_count_q + 1'b1 == stuff_cap_q)) begin
      put_valid = 1'b1;
      put_byte  = shifted_byte;
    end else if (flush_q == FL_PAD && pack_ready && stuff_count_q != 4'd0) begin
      put_valid = 1'b1;
      put_byte  = stuff_byte_q << (stuff_cap_q - stuff_count_q);
    end else if (flush_q == FL_ZERO && pack_ready && stuff_last_ff_q) begin
      put_valid = 1'b1;
      put_byte  = 8'd0;
    end else if (raw_valid && raw_ready) begin
      put_valid = 1'b1;
      put_byte  = raw_byte;
    end
  end

  assign raw_ready = pack_ready & ~item_active_q & ~fifo_out_valid & (flush_q == FL_NONE) & ~drop_q;

  // stuffer, one bit per cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_left_q <= 6'd0;
      stuff_count_q <= 4'd0;
      stuff_cap_q <= 4'd8;
      stuff_last_ff_q <= 1'b0;
      stuff_byte_q <= 8'd0;
      item_shift_q <= 32'd0;
    end else if (clear) begin
      stuff_count_q <= 4'd0;
      stuff_cap_q <= 4'd8;
      stuff_last_ff_q <= 1'b0;
      stuff_byte_q <= 8'd0;
    end else begin
      if (load_item) begin
        if (!fifo_out_data[38] && fifo_out_data[37:32] != 6'd0) begin
          item_left_q  <= fifo_out_data[37:32];
          item_shift_q <= fifo_out_data[31:0] << (6'd32 - fifo_out_data[37:32]);
        end
      end else if (bit_step) begin
        item_shift_q <= {item_shift_q[30:0], 1'b0};
        item_left_q  <= item_left_q - 1'b1;
        if (stuff_count_q + 1'b1 == stuff_cap_q) begin
          stuff_byte_q <= 8'd0;
          stuff_count_q <= 4'd0;
          stuff_cap_q <= (shifted_byte == 8'hFF) ? 4'd7 : 4'd8;
          stuff_last_ff_q <= (shifted_byte == 8'hFF);
        end else begin
          stuff_byte_q  <= shifted_byte;
          stuff_count_q <= stuff_count_q + 1'b1;
        end
      end else if (pack_ready) begin
        case (flush_q)
          FL_PAD: begin
            if (stuff_count_q != 4'd0) begin
              stuff_last_ff_q <= 1'b0;
            end
            stuff_byte_q  <= 8'd0;
            stuff_count_q <= 4'd0;
          end
          FL_ZERO: begin
            stuff_last_ff_q <= 1'b0;
            stuff_cap_q <= 4'd8;
          end
          default: begin
          end
        endcase
      end
    end
  end

  // next item, flush and token state
  always @(*) begin
    item_active_d = item_active_q;
    flush_d = flush_q;
    drop_d = drop_q;
    tok_valid_d = tok_valid_q & ~tok_ready;
    if (clear) begin
      item_active_d = 1'b0;
      flush_d = FL_NONE;
      drop_d = 1'b1;
    end else begin
      if (drop_q && !fifo_out_valid && !item_valid) begin
        drop_d = 1'b0;
      end
      if (load_item) begin
        if (fifo_out_data[38]) begin
          flush_d = FL_PAD;
        end else if (fifo_out_data[37:32] != 6'd0) begin
          item_active_d = 1'b1;
        end
      end else if (bit_step) begin
        if (item_left_q == 6'd1) begin
          item_active_d = 1'b0;
        end
      end else if (pack_ready) begin
        case (flush_q)
          FL_PAD:  flush_d = FL_ZERO;
          FL_ZERO: flush_d = FL_PACK;
          default: flush_d = FL_NONE;
        endcase
      end
      if (put_valid) begin
        if (pack_count_q == 4'd7) begin
          tok_valid_d = emit;
        end
      end else if ((pack_flush_q || (flush_q == FL_PACK)) && pack_ready && pack_count_q != 4'd0) begin
        tok_valid_d = emit;
      end
    end
  end

  ij2_vote_bit #(
      .WIDTH(5)
  ) u_control_vote (
      .clk(clk),
      .rst_n(rst_n),
      .d({item_active_d, flush_d, drop_d, tok_valid_d}),
      .q({item_active_q, flush_q, drop_q, tok_valid_q}),
      .err(vote_err)
  );

  // gather bytes into groups of eight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_count_q <= 4'd0;
      tok_count_q  <= 4'd0;
      pack_flush_q <= 1'b0;
    end else begin
      if (pack_flush) begin
        pack_flush_q <= 1'b1;
      end
      if (clear) begin
        pack_count_q <= 4'd0;
        pack_flush_q <= 1'b0;
      end else if (put_valid) begin
        if (pack_count_q == 4'd7) begin
          tok_count_q  <= 4'd8;
          pack_count_q <= 4'd0;
        end else begin
          pack_count_q <= pack_count_q + 1'b1;
        end
      end else if ((pack_flush_q || (flush_q == FL_PACK)) && pack_ready) begin
        pack_flush_q <= 1'b0;
        if (pack_count_q != 4'd0) begin
          tok_count_q  <= pack_count_q;
          pack_count_q <= 4'd0;
        end
      end
    end
  end

  // A short flush sends the unused lanes with the token, and the token queue codes them into
  // its check bits, so the packer is cleared in reset.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_bytes_q <= 64'd0;
    end else if (put_valid) begin
      pack_bytes_q[8*pack_count_q+:8] <= put_byte;
    end
  end

  always @(posedge clk) begin
    if (put_valid) begin
      if (pack_count_q == 4'd7) begin
        tok_bytes_q <= {put_byte, pack_bytes_q[55:0]};
      end
    end else if ((pack_flush_q || (flush_q == FL_PACK)) && pack_ready) begin
      tok_bytes_q <= pack_bytes_q;
    end
  end

  assign byte_valid = put_valid;
  assign idle = ~item_active_q & ~fifo_out_valid & (flush_q == FL_NONE) & ~drop_q &
      (pack_count_q == 4'd0) & ~tok_valid_q & ~pack_flush_q & ~pack_flush & ~item_valid;
  assign tok_valid = tok_valid_q;
  assign tok_bytes = tok_bytes_q;
  assign tok_count = tok_count_q;

  // Queue status this unit leaves unused, gathered for the linter.
  wire unused_inputs = &{1'b0, item_fifo_ready};

  // queue errors to the unit
  assign queue_cor = |fifo_cor;
  assign queue_unc = |fifo_unc;

endmodule
