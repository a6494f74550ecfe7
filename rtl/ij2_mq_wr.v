// Codeword and block record writer

module ij2_mq_wr (
    input wire clk,
    input wire rst_n,

    input wire        init,
    input wire        abort,
    input wire [31:0] cw_base,
    input wire [ 4:0] cw_log2,
    input wire [31:0] rec_base,

    // beats, codeword first, then the block record
    input  wire         beat_valid,
    output wire         beat_ready,
    input  wire [127:0] beat_data,
    input  wire [ 15:0] beat_strb,
    input  wire         cw_closed,
    input  wire [ 15:0] cw_beats,
    input  wire         rec_closed,
    input  wire [  7:0] rec_beats,

    // external memory writes
    output wire         mem_aw_valid,
    input  wire         mem_aw_ready,
    output wire [ 31:0] mem_aw_addr,
    output wire [  3:0] mem_aw_len,
    output wire         mem_w_valid,
    input  wire         mem_w_ready,
    output wire [127:0] mem_w_data,
    output wire [ 15:0] mem_w_strb,
    output wire         mem_w_last,
    input  wire         mem_b_valid,
    input  wire         mem_b_err,

    output wire done,
    output wire wr_err,
    output wire idle,
    output wire vote_err,
    output wire queue_cor,
    output wire queue_unc
);

  localparam ST_IDLE = 3'd0;
  localparam ST_PICK = 3'd1;
  localparam ST_ADDR = 3'd2;
  localparam ST_DATA = 3'd3;
  localparam ST_DROP = 3'd4;
  localparam ST_WAIT = 3'd5;

  localparam BEAT_W = 144;

  localparam CTL_W = 3 + 1 + 16 + 5 + 5 + 5 + 2;

  wire [       2:0] state_q;
  wire              region_q;
  wire [      15:0] issued_q;
  wire [       4:0] burst_q;
  wire [       4:0] sent_q;
  reg  [      31:0] addr_q;
  wire [       4:0] b_pend_q;
  wire              err_q;
  wire              done_q;
  reg  [       2:0] state_d;
  reg               region_d;
  reg  [      15:0] issued_d;
  reg  [       4:0] burst_d;
  reg  [       4:0] sent_d;
  reg  [       4:0] b_pend_d;
  reg               err_d;
  reg               done_d;

  wire              fifo_out_valid;
  wire              fifo_out_ready;
  wire [BEAT_W-1:0] fifo_out_data;
  wire [       4:0] fifo_count;

  wire [      31:0] region_base;
  wire [      15:0] region_total;
  wire              region_closed;
  wire [      15:0] region_left;
  wire [      15:0] cw_cap;
  wire [      31:0] next_addr;
  wire [       4:0] room;
  wire [      15:0] cap_left;
  wire [      15:0] want_left;
  wire [      15:0] want;
  wire [       4:0] burst_len;
  wire              burst_ok;
  wire              over_cap;
  wire              region_end;
  wire              cut_beat;
  wire              w_fire;
  wire              aw_fire;

  // queue error pulses
  wire [0:0] fifo_cor;
  wire [0:0] fifo_unc;

  // The head is held as a code word, so the beat leaves for the memory port from its decoder
  // alone and not through the array's read pointer and multiplexer.
  ij2_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(16),
      .HEAD_REG(1)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid & ~abort),
      .in_ready (beat_ready),
      .in_data  ({beat_strb, beat_data}),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out_data),
      .count    (fifo_count),
      .err_cor(fifo_cor[0]),
      .err_unc(fifo_unc[0])
  );

  // size the region
  assign region_base = region_q ? rec_base : cw_base;
  assign region_total = region_q ? {8'd0, rec_beats} : cw_beats;
  assign region_closed = region_q ? rec_closed : cw_closed;
  assign region_left = region_total - issued_q;
  assign cw_cap = (cw_log2 >= 5'd20) ? 16'hFFFF : (16'd1 << (cw_log2 - 5'd4));
  assign over_cap = ~region_q & (issued_q >= cw_cap);
  assign region_end = region_closed & (region_left == 16'd0);
  assign next_addr = region_base + {12'd0, issued_q, 4'd0};

  // Bursts stop at 256-byte boundaries, so no burst crosses 4 KB.
  assign room = 5'd16 - {1'b0, next_addr[7:4]};
  assign cap_left = region_q ? 16'hFFFF : cw_cap - issued_q;
  assign want_left = region_closed ? region_left : 16'hFFFF;
  assign want = (want_left < cap_left) ? want_left : cap_left;
  assign burst_len = (want < {11'd0, room}) ? want[4:0] : room;
  assign burst_ok = (burst_len != 5'd0) && ({11'd0, fifo_count} >= {11'd0, burst_len});

  // Drop a beat past the cap only while the codeword has beats to come. When it ends at or past
  // the cap, issued_q is still over the cap in the cycle that moves on to the record, and the
  // record header can be at the queue head by then.
  assign cut_beat = (state_q == ST_PICK) & ~abort & ~region_end & over_cap & fifo_out_valid;

  assign aw_fire = mem_aw_valid & mem_aw_ready;
  assign w_fire = mem_w_valid & mem_w_ready;

  // sequence the bursts
  always @* begin
    state_d  = state_q;
    region_d = region_q;
    issued_d = issued_q;
    burst_d  = burst_q;
    sent_d   = sent_q;
    err_d    = err_q;
    done_d   = 1'b0;
    case (state_q)
      ST_IDLE: begin
        if (init && !abort) begin
          state_d  = ST_PICK;
          region_d = 1'b0;
          issued_d = 16'd0;
          err_d    = 1'b0;
        end
      end
      ST_PICK: begin
        if (abort) begin
          state_d = ST_DROP;
        end else if (region_end) begin
          if (region_q) begin
            state_d = ST_WAIT;
          end else begin
            region_d = 1'b1;
            issued_d = 16'd0;
          end
        end else if (cut_beat) begin
          // A codeword larger than its area is cut at the area end.
          err_d = 1'b1;
          issued_d = issued_q + 16'd1;
        end else if (burst_ok) begin
          state_d = ST_ADDR;
          burst_d = burst_len;
          sent_d  = 5'd0;
        end
      end
      ST_ADDR: begin
        if (aw_fire) begin
          state_d  = ST_DATA;
          issued_d = issued_q + {11'd0, burst_q};
        end
      end
      ST_DATA: begin
        if (w_fire) begin
          sent_d = sent_q + 5'd1;
          if (sent_q + 5'd1 == burst_q) begin
            state_d = abort ? ST_DROP : ST_PICK;
          end
        end
      end
      ST_DROP: begin
        if (!fifo_out_valid && b_pend_q == 5'd0) begin
          state_d = ST_IDLE;
        end
      end
      default: begin
        if (abort) begin
          state_d = ST_DROP;
        end else if (b_pend_q == 5'd0) begin
          state_d = ST_IDLE;
          done_d  = 1'b1;
        end
      end
    endcase
    if (mem_b_valid && mem_b_err) begin
      err_d = 1'b1;
    end
  end

  // count outstanding bursts
  always @* begin
    b_pend_d = b_pend_q;
    if (aw_fire && !mem_b_valid) begin
      b_pend_d = b_pend_q + 5'd1;
    end else if (!aw_fire && mem_b_valid) begin
      b_pend_d = b_pend_q - 5'd1;
    end
  end

  ij2_vote_bit #(
      .WIDTH(CTL_W)
  ) u_ctl (
      .clk(clk),
      .rst_n(rst_n),
      .d({state_d, region_d, issued_d, burst_d, sent_d, b_pend_d, err_d, done_d}),
      .q({state_q, region_q, issued_q, burst_q, sent_q, b_pend_q, err_q, done_q}),
      .err(vote_err)
  );

  // keep the burst address
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_q <= 32'd0;
    end else if (state_q == ST_PICK && !abort && !region_end && !cut_beat && burst_ok) begin
      addr_q <= next_addr;
    end
  end

  assign fifo_out_ready = w_fire | (state_q == ST_DROP) | cut_beat;
  assign mem_aw_valid = (state_q == ST_ADDR);
  assign mem_aw_addr = addr_q;
  assign mem_aw_len = burst_q[3:0] - 4'd1;
  assign mem_w_valid = (state_q == ST_DATA) & fifo_out_valid;
  assign mem_w_data = fifo_out_data[127:0];
  assign mem_w_strb = fifo_out_data[143:128];
  assign mem_w_last = (sent_q + 5'd1 == burst_q);
  assign done = done_q;
  assign wr_err = err_q;
  assign idle = (state_q == ST_IDLE);

  // queue errors to the unit
  assign queue_cor = |fifo_cor;
  assign queue_unc = |fifo_unc;

endmodule
