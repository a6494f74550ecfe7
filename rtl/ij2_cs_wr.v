// Tile-part writer

module ij2_cs_wr #(
    parameter ADDR_W = 32,
    parameter DATA_W = 128,
    parameter STRB_W = 16,
    parameter LEN_W = 4,
    parameter OUT_W = 6,
    parameter WQ_DEPTH = 32
) (
    input wire clk,
    input wire rst_n,

    // staged beats with their byte strobes
    input wire beat_valid,
    output wire beat_ready,
    input wire [DATA_W+STRB_W-1:0] beat_data,
    output wire [$clog2(WQ_DEPTH):0] beat_count,
    input wire flush,

    // write address
    input wire start,
    input wire [ADDR_W-1:0] start_addr,
    input wire rewind,
    input wire [ADDR_W-1:0] rewind_addr,
    input wire [ADDR_W:0] area_end,

    // Psot patch
    input wire patch,
    input wire patch_wait,
    input wire patch_clear,
    input wire [ADDR_W-1:0] patch_addr,
    input wire [2*DATA_W-1:0] patch_data,
    input wire [2*STRB_W-1:0] patch_strb,
    output wire patch_done,
    output wire patch_err,
    output wire patch_retry,

    // status
    output wire wr_in_burst,
    output wire wr_aw_pending,
    output wire [OUT_W-1:0] wr_out,
    output wire replay_idle,
    output wire data_retried,
    output wire area_drop,

    // protection
    output wire replay_cor,
    output wire replay_unc,
    output wire state_cor,

    // memory write port
    output wire mem_aw_valid,
    input wire mem_aw_ready,
    output wire [ADDR_W-1:0] mem_aw_addr,
    output wire [LEN_W-1:0] mem_aw_len,
    output wire mem_w_valid,
    input wire mem_w_ready,
    output wire [DATA_W-1:0] mem_w_data,
    output wire [STRB_W-1:0] mem_w_strb,
    output wire mem_w_last,
    input wire mem_b_valid,
    input wire mem_b_err,
    output wire queue_cor,
    output wire queue_unc
);

  `include "ij2_defs.vh"

  // replay of a failed data burst
  localparam [2:0] RP_IDLE = 3'd0;
  localparam [2:0] RP_AW = 3'd1;
  localparam [2:0] RP_FILL = 3'd2;
  localparam [2:0] RP_W = 3'd3;
  localparam RPQ_DEPTH = 4;

  wire wq_out_valid;
  wire wq_out_ready;
  wire [DATA_W+STRB_W-1:0] wq_out_data;
  wire sq_in_ready;
  wire sq_out_valid;
  wire [$clog2(WQ_DEPTH):0] sq_count;

  // write bursts
  reg wr_aw_pending_q;
  reg [ADDR_W-1:0] wr_addr_q;
  reg [4:0] wr_burst_q;
  reg [4:0] wr_beat_q;
  reg wr_in_burst_q;
  reg [5:0] wr_out_q;
  wire [8:0] wr_to_page;
  wire [ADDR_W:0] wr_to_end;
  wire [4:0] wr_page_max;
  wire [4:0] wr_burst_max;
  reg [4:0] wr_room_q;
  reg [1:0] wr_room_wait_q;
  wire wr_room_ok;
  wire wr_drop;
  reg dropped_q;
  reg [1:0] patch_inside_q;
  wire patch_inside;
  wire patch_skip;
  wire wr_can_issue;
  wire normal_aw_fire;
  wire replay_read;
  wire [3:0] replay_beat;
  wire data_b;
  reg [1:0] slot_busy_q;
  reg [1:0] slot_retried_q;
  reg [1:0] replay_req_q;
  reg issue_slot_q;
  reg cur_slot_q;
  wire [2:0] rp_state_q;
  reg [2:0] rp_state_d;
  wire replay_valid;
  reg [4:0] rp_read_q;
  reg [1:0] rp_inflight_q;
  wire rp_issue;
  wire rpq_out_valid;
  wire [DATA_W+STRB_W-1:0] rpq_out_data;
  wire [$clog2(RPQ_DEPTH):0] rpq_count;
  wire rpq_in_ready;
  wire [4:0] rp_fill_need;
  reg rp_slot_q;
  reg [4:0] rp_beat_q;
  reg [ADDR_W-1:0] slot_base_q[0:1];
  reg [4:0] slot_len_q[0:1];
  wire slotq_in_ready;
  wire slotq_out_valid;
  wire slotq_out_data;
  wire [1:0] slotq_count;
  wire [DATA_W+STRB_W-1:0] replay_rdata;
  wire [4:0] wr_burst_len;

  // Psot patch
  reg [1:0] patch_beat_q;
  reg patch_phase_q;
  reg patch_err_q;
  reg patch_retry_q;

  // queue error pulses
  wire [3:0] fifo_cor;
  wire [3:0] fifo_unc;

  // Keep the head coded, so mem_w_data starts from a register and not from the read multiplexer.
  ij2_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(WQ_DEPTH),
      .HEAD_REG(1)
  ) u_write_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(beat_valid),
      .in_ready(beat_ready),
      .in_data(beat_data[DATA_W-1:0]),
      .out_valid(wq_out_valid),
      .out_ready(wq_out_ready),
      .out_data(wq_out_data[DATA_W-1:0]),
      .count(beat_count),
      .err_cor(fifo_cor[0]),
      .err_unc(fifo_unc[0])
  );

  // Give the strobes a head register as well. The data queue holds one beat more than its array
  // with its head register, and a strobe queue without one would drop the strobe of that beat.
  ij2_fifo #(
      .WIDTH(STRB_W),
      .DEPTH(WQ_DEPTH),
      .HEAD_REG(1)
  ) u_strobe_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(beat_valid),
      .in_ready(sq_in_ready),
      .in_data(beat_data[DATA_W+:STRB_W]),
      .out_valid(sq_out_valid),
      .out_ready(wq_out_ready),
      .out_data(wq_out_data[DATA_W+:STRB_W]),
      .count(sq_count),
      .err_cor(fifo_cor[1]),
      .err_unc(fifo_unc[1])
  );

  // Write bursts of up to 16 beats, never across a page nor past the staging area end. The room
  // is registered from the address and the area end, which follows the tile-part base a cycle
  // later, so it is trusted two cycles after a start and one cycle after any other move.
  assign wr_to_page = 9'd256 - {1'b0, wr_addr_q[11:4]};
  assign wr_page_max = (wr_to_page < 9'd16) ? wr_to_page[4:0] : 5'd16;
  assign wr_to_end = area_end - {1'b0, wr_addr_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_room_q <= 5'd0;
      wr_room_wait_q <= 2'b11;
    end else begin
      if (wr_to_end[ADDR_W] || wr_to_end[ADDR_W-1:4] < {{(ADDR_W - 9) {1'b0}}, wr_page_max}) begin
        wr_room_q <= wr_to_end[ADDR_W] ? 5'd0 : wr_to_end[8:4];
      end else begin
        wr_room_q <= wr_page_max;
      end
      if (start) begin
        wr_room_wait_q <= 2'b11;
      end else if (rewind || normal_aw_fire) begin
        wr_room_wait_q <= 2'b01;
      end else begin
        wr_room_wait_q <= {1'b0, wr_room_wait_q[1]};
      end
    end
  end

  assign wr_room_ok = (wr_room_wait_q == 2'b00);
  assign wr_burst_max = wr_room_q;
  assign wr_burst_len = (beat_count < {1'b0, wr_burst_max}) ? beat_count[4:0] : wr_burst_max;
  assign wr_can_issue = !wr_in_burst_q && !wr_aw_pending_q && !patch && wr_room_ok &&
      (wr_room_q != 5'd0) &&
      ((beat_count >= {1'b0, wr_burst_max}) || (flush && beat_count != 0)) &&
      !slot_busy_q[issue_slot_q] && (replay_req_q == 2'b00) && (rp_state_q == RP_IDLE);

  // Drop the beats at or past the area end. They are taken from the queue without a burst.
  assign wr_drop = wq_out_valid && wr_room_ok && (wr_room_q == 5'd0) && !wr_in_burst_q &&
      !wr_aw_pending_q && !patch && (rp_state_q == RP_IDLE);

  // Skip a Psot beat that lies past the area end
  always @(posedge clk) begin
    patch_inside_q[0] <= {1'b0, patch_addr} + 33'd16 <= area_end;
    patch_inside_q[1] <= {1'b0, patch_addr} + 33'd32 <= area_end;
  end

  assign patch_inside = patch_beat_q[0] ? patch_inside_q[1] : patch_inside_q[0];
  assign patch_skip = patch && !patch_phase_q && !patch_inside;

  // note the first beat of the tile-part that is dropped
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q <= 1'b0;
    end else if (start) begin
      dropped_q <= 1'b0;
    end else if (wr_drop || patch_skip) begin
      dropped_q <= 1'b1;
    end
  end

  assign area_drop = (wr_drop || patch_skip) && !dropped_q;

  assign mem_aw_valid = patch ? (!patch_phase_q && patch_inside) :
      ((rp_state_q == RP_AW) || wr_aw_pending_q);
  assign mem_aw_addr = patch ?
      (patch_addr + {27'd0, patch_beat_q[0], 4'd0}) :
      ((rp_state_q == RP_AW) ? slot_base_q[rp_slot_q] : wr_addr_q);
  assign mem_aw_len = patch ? 4'd0 :
      ((rp_state_q == RP_AW) ? slot_len_q[rp_slot_q][3:0] - 4'd1 : wr_burst_q[3:0] - 4'd1);
  assign mem_w_valid = patch ? (patch_phase_q == 1'b1) :
      ((rp_state_q == RP_W && rpq_out_valid) || (wr_in_burst_q && wq_out_valid));
  assign mem_w_data = patch ?
      (patch_beat_q[0] ? patch_data[255:128] : patch_data[127:0]) :
      ((rp_state_q == RP_W) ? rpq_out_data[DATA_W-1:0] : wq_out_data[DATA_W-1:0]);
  assign mem_w_strb = patch ?
      (patch_beat_q[0] ? patch_strb[31:16] : patch_strb[15:0]) :
      ((rp_state_q == RP_W) ? rpq_out_data[DATA_W+:STRB_W] :
      wq_out_data[DATA_W+:STRB_W]);
  assign mem_w_last = patch ? 1'b1 : ((rp_state_q == RP_W) ?
      (rp_beat_q + 5'd1 == slot_len_q[rp_slot_q]) : (wr_beat_q + 5'd1 == wr_burst_q));
  assign wq_out_ready = (!patch && (rp_state_q != RP_W) && wr_in_burst_q && mem_w_ready) ||
      wr_drop;

  // Each data burst keeps its beats in one of two replay slots until its response, so a failed
  // burst is written once more; a second failure is logged and the bytes are left as written.
  assign normal_aw_fire = wr_aw_pending_q && mem_aw_ready && !patch && (rp_state_q != RP_AW);
  assign data_b = mem_b_valid && slotq_out_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q <= 2'b00;
      slot_retried_q <= 2'b00;
      replay_req_q <= 2'b00;
      issue_slot_q <= 1'b0;
      cur_slot_q <= 1'b0;
      rp_slot_q <= 1'b0;
      rp_read_q <= 5'd0;
      rp_inflight_q <= 2'd0;
      rp_beat_q <= 5'd0;
    end else begin
      if (normal_aw_fire) begin
        slot_busy_q[issue_slot_q] <= 1'b1;
        slot_retried_q[issue_slot_q] <= 1'b0;
        cur_slot_q <= issue_slot_q;
        issue_slot_q <= ~issue_slot_q;
      end
      if (data_b) begin
        if (mem_b_err && !slot_retried_q[slotq_out_data]) begin
          replay_req_q[slotq_out_data] <= 1'b1;
        end else begin
          slot_busy_q[slotq_out_data] <= 1'b0;
        end
      end
      if (rp_state_q == RP_IDLE && rp_state_d == RP_FILL) begin
        rp_slot_q <= replay_req_q[0] ? 1'b0 : 1'b1;
        rp_read_q <= 5'd0;
      end else if (rp_issue) begin
        rp_read_q <= rp_read_q + 5'd1;
      end
      if (rp_issue && !replay_valid) begin
        rp_inflight_q <= rp_inflight_q + 2'd1;
      end else if (replay_valid && !rp_issue) begin
        rp_inflight_q <= rp_inflight_q - 2'd1;
      end
      if (rp_state_q == RP_AW && mem_aw_ready) begin
        rp_beat_q <= 5'd0;
        replay_req_q[rp_slot_q] <= 1'b0;
        slot_retried_q[rp_slot_q] <= 1'b1;
      end
      if (rp_state_q == RP_W && mem_w_ready && rpq_out_valid) begin
        rp_beat_q <= rp_beat_q + 5'd1;
      end
    end
  end

  // A replayed burst is read two cycles ahead of its write through a four-beat queue. The burst
  // starts once three beats (or all of a shorter burst) are queued, so W never drops inside it.
  assign rp_fill_need = (slot_len_q[rp_slot_q] < 5'd3) ? slot_len_q[rp_slot_q] : 5'd3;
  assign rp_issue = (rp_state_q != RP_IDLE) && (rp_read_q != slot_len_q[rp_slot_q]) &&
      ({1'b0, rpq_count} + {2'd0, rp_inflight_q} < RPQ_DEPTH);

  always @(*) begin
    rp_state_d = rp_state_q;
    case (rp_state_q)
      RP_IDLE: begin
        if (replay_req_q != 2'b00 && !wr_in_burst_q && !wr_aw_pending_q && !patch) begin
          rp_state_d = RP_FILL;
        end
      end
      RP_FILL: begin
        if ({2'd0, rpq_count} >= rp_fill_need) begin
          rp_state_d = RP_AW;
        end
      end
      RP_AW: begin
        if (mem_aw_ready) begin
          rp_state_d = RP_W;
        end
      end
      RP_W: begin
        if (mem_w_ready && rpq_out_valid && rp_beat_q + 5'd1 == slot_len_q[rp_slot_q]) begin
          rp_state_d = RP_IDLE;
        end
      end
      default: rp_state_d = RP_IDLE;
    endcase
  end

  ij2_fifo #(
      .WIDTH(DATA_W + STRB_W),
      .DEPTH(RPQ_DEPTH)
  ) u_replay_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(replay_valid),
      .in_ready(rpq_in_ready),
      .in_data(replay_rdata),
      .out_valid(rpq_out_valid),
      .out_ready(rp_state_q == RP_W && mem_w_ready),
      .out_data(rpq_out_data),
      .count(rpq_count),
      .err_cor(fifo_cor[2]),
      .err_unc(fifo_unc[2])
  );

  ij2_vote_bit #(
      .WIDTH(3),
      .RESET_VALUE(RP_IDLE)
  ) u_rp_state_vote (
      .clk(clk),
      .rst_n(rst_n),
      .d(rp_state_d),
      .q(rp_state_q),
      .err(state_cor)
  );

  always @(posedge clk) begin
    if (normal_aw_fire) begin
      slot_base_q[issue_slot_q] <= wr_addr_q;
      slot_len_q[issue_slot_q]  <= wr_burst_q;
    end
  end

  assign replay_read = rp_issue;
  assign replay_beat = rp_read_q[3:0];

  // slots of the data bursts waiting for their response, in order
  ij2_fifo #(
      .WIDTH(1),
      .DEPTH(2)
  ) u_slot_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(normal_aw_fire || (rp_state_q == RP_AW && mem_aw_ready)),
      .in_ready(slotq_in_ready),
      .in_data((rp_state_q == RP_AW) ? rp_slot_q : issue_slot_q),
      .out_valid(slotq_out_valid),
      .out_ready(data_b),
      .out_data(slotq_out_data),
      .count(slotq_count),
      .err_cor(fifo_cor[3]),
      .err_unc(fifo_unc[3])
  );

  ij2_ram_secded #(
      .DATA_W(DATA_W + STRB_W),
      .DEPTH (32),
      .ADDR_W(5)
  ) u_replay_ram (
      .clk(clk),
      .rst_n(rst_n),
      .en((wq_out_valid && wq_out_ready && !wr_drop) || replay_read),
      .we(!replay_read),
      .addr(replay_read ? {rp_slot_q, replay_beat} : {cur_slot_q, wr_beat_q[3:0]}),
      .wdata(wq_out_data),
      .rd_valid(replay_valid),
      .rdata(replay_rdata),
      .err_cor(replay_cor),
      .err_unc(replay_unc)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_aw_pending_q <= 1'b0;
      wr_in_burst_q <= 1'b0;
      wr_burst_q <= 5'd0;
      wr_beat_q <= 5'd0;
      wr_out_q <= 6'd0;
      patch_beat_q <= 2'd0;
      patch_phase_q <= 1'b0;
    end else begin
      if (wr_can_issue) begin
        wr_aw_pending_q <= 1'b1;
        wr_burst_q <= wr_burst_len;
      end
      if (normal_aw_fire) begin
        wr_aw_pending_q <= 1'b0;
        wr_in_burst_q <= 1'b1;
        wr_beat_q <= 5'd0;
      end
      if (wq_out_valid && wq_out_ready && !wr_drop) begin
        wr_beat_q <= wr_beat_q + 5'd1;
        if (wr_beat_q + 5'd1 == wr_burst_q) begin
          wr_in_burst_q <= 1'b0;
        end
      end

      // Psot beats, one or two single-beat bursts
      if (patch) begin
        if (patch_skip) begin
          patch_beat_q <= patch_beat_q + 2'd1;
        end else if (!patch_phase_q && mem_aw_ready) begin
          patch_phase_q <= 1'b1;
        end else if (patch_phase_q && mem_w_ready) begin
          patch_phase_q <= 1'b0;
          patch_beat_q  <= patch_beat_q + 2'd1;
        end
      end else begin
        patch_beat_q  <= 2'd0;
        patch_phase_q <= 1'b0;
      end

      // bursts waiting for their response
      if (mem_aw_valid && mem_aw_ready && !mem_b_valid) begin
        wr_out_q <= wr_out_q + 6'd1;
      end else if (mem_b_valid && !(mem_aw_valid && mem_aw_ready)) begin
        wr_out_q <= wr_out_q - 6'd1;
      end
    end
  end

  // reset the address, because it feeds the burst-size logic behind mem_aw_valid
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_addr_q <= {ADDR_W{1'b0}};
    end else if (start) begin
      wr_addr_q <= start_addr;
    end else if (normal_aw_fire) begin
      wr_addr_q <= wr_addr_q + {23'd0, wr_burst_q, 4'd0};
    end else if (rewind) begin
      wr_addr_q <= rewind_addr;
    end
  end

  // a failed Psot write is written once more
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      patch_err_q   <= 1'b0;
      patch_retry_q <= 1'b0;
    end else if (patch_clear) begin
      patch_err_q   <= 1'b0;
      patch_retry_q <= 1'b0;
    end else if (patch_wait && wr_out_q == 6'd0 && patch_err_q && !patch_retry_q) begin
      patch_err_q   <= 1'b0;
      patch_retry_q <= 1'b1;
    end else if ((patch || patch_wait) && mem_b_valid && mem_b_err) begin
      patch_err_q <= 1'b1;
    end
  end

  // status to the sequencer
  assign wr_in_burst = wr_in_burst_q;
  assign wr_aw_pending = wr_aw_pending_q;
  assign wr_out = wr_out_q;
  assign replay_idle = (replay_req_q == 2'b00) && (rp_state_q == RP_IDLE);
  assign data_retried = slotq_out_valid && slot_retried_q[slotq_out_data];
  assign patch_done = patch && ((patch_phase_q && mem_w_ready) || patch_skip) &&
      (patch_beat_q[0] || patch_strb[31:16] == 16'd0);
  assign patch_err = patch_err_q;
  assign patch_retry = patch_retry_q;

  // Fields and status this module leaves unused, gathered for the linter.
  wire unused_inputs = &{
    1'b0, sq_in_ready, sq_out_valid, sq_count, slotq_in_ready, slotq_count, rpq_in_ready
  };

  // queue errors to the unit
  assign queue_cor = |fifo_cor;
  assign queue_unc = |fifo_unc;

endmodule
