// Spare-area rebuild and tile message path

`include "ij2_widths.vh"

module ij2_cs_rebuild (
    input wire clk,
    input wire rst_n,
    input wire [`IJ2_CS_STATE_W-1:0] state_q,
    input wire tk_take,
    input wire [`IJ2_GLB_W-1:0] cfg_glb,
    input wire [`IJ2_TMSG_W-1:0] tile_q,
    input wire [`IJ2_ADDR_W-1:0] slot_addr_q,

    // write, read-back and output status
    input wire mem_b_valid,
    input wire mem_b_err,
    input wire wr_data_retried,
    input wire replay_unc,
    input wire [`IJ2_CS_OUT_W-1:0] wr_out,
    input wire patch_err,
    input wire patch_retry,
    input wire readback_start,
    input wire readback_bad,
    input wire rb_retried,
    input wire [`IJ2_CS_BEAT_W-1:0] out_beat,
    input wire rd_drained,
    input wire rq_out_valid,
    input wire body_err_q,
    input wire [`IJ2_CS_OFF_W-1:0] piece_off_q,

    // rebuild state
    output reg spare_q,
    output reg tp_lost_q,
    output reg rebuild_go_q,
    output reg [1:0] rebuild_cause_q,
    output reg [`IJ2_CS_OFF_W-1:0] resume_q,
    output reg zero_prefix_q,
    output reg realloc_q,
    output reg reemit_q,
    output reg zero_done_q,
    output wire [`IJ2_ADDR_W-1:0] tp_area,

    // zero-pass request
    input wire [`IJ2_DESC_W-1:0] desc_q,
    input wire [`IJ2_DESC_BLK_W-1:0] body_k_q,
    input wire [2:0] fail_res,
    input wire [1:0] fail_sb,
    output wire cs_zero_valid,
    output wire [`IJ2_DESC_W-1:0] cs_zero_data,
    input wire pcrd_zero_done,

    // tile messages to tier-2, with the replay of a rebuilt tile
    input wire pcrd_tile_valid,
    output wire pcrd_tile_ready,
    input wire [`IJ2_TMSG_W-1:0] pcrd_tile_data,
    output wire t2_tile_valid,
    input wire t2_tile_ready,
    output wire [`IJ2_TMSG_W-1:0] t2_tile_data,
    output wire t2_replay_valid,
    output wire [7:0] t2_replay_slot,

    // reallocation of a budgeted tile
    input wire budget_q,
    output wire cs_realloc_valid,
    input wire cs_realloc_ready,
    output wire [`IJ2_DESC_W-1:0] cs_realloc_data,
    output wire realloc_left,
    output wire realloc_none,
    output wire realloc_taken,
    output wire park_unc,
    output wire park_both_unc,
    output wire [`IJ2_TMSG_W-1:0] park_msg,
    output wire skip_log,
    output wire [1:0] skip_cause,
    output wire realloc_cor,
    output wire queue_cor
);

  `include "ij2_defs.vh"
  `include "ij2_cs_states.vh"

  localparam K_W = IJ2_DESC_BLK_W;

  localparam LIST_LIMIT = 4;
  localparam LIST_DEPTH = 8;
  localparam LIST_W = 3 + 2 + K_W;
  localparam LIST_COUNT_W = $clog2(LIST_DEPTH) + 1;
  localparam PARK_DEPTH = 256;
  localparam COUNT_W = 3;

  reg reemit_go_q;
  reg [IJ2_DESC_W-1:0] zero_desc;
  reg [IJ2_DESC_W-1:0] realloc_desc;
  wire replay_emit;
  wire tile_open;

  wire list_in_valid;
  wire list_push;
  wire list_in_ready;
  wire list_out_valid;
  wire list_out_ready;
  wire [LIST_W-1:0] list_out_data;
  wire [LIST_COUNT_W-1:0] list_count;
  wire list_cor;
  wire list_unc;
  wire list_rotate;
  wire list_skip;
  wire [LIST_COUNT_W-1:0] check_count;
  wire checked;
  wire list_bad;
  reg [LIST_COUNT_W-1:0] check_count_d;
  reg checked_d;
  reg list_bad_d;

  wire park_mode;
  wire same_tile;
  wire park_in_valid;
  wire park_in_ready;
  wire park_out_valid;
  wire park_out_ready;
  wire [IJ2_TMSG_W-1:0] park_out_data;
  wire park_held;
  wire park_cor;
  wire park_release;
  wire park_hold;

  wire pcrd_emit;
  wire realloc_emit;
  wire realloc_drop;
  wire realloc_sent;
  wire realloc_lost;
  reg [COUNT_W:0] realloc_d;
  wire [COUNT_W:0] realloc_state;
  wire [LIST_COUNT_W+COUNT_W+2:0] realloc_vote_q;

  // Rebuild in the spare area: a tile-part whose data burst or Psot write failed twice, or whose
  // read-back failed twice, is staged again from a replay of the tile by tier-2.
  assign tp_area = slot_addr_q + (spare_q ? cfg_glb[IJ2_GLB_SPARE_OFF_LSB+:32] :
      cfg_glb[IJ2_GLB_TP_OFF_LSB+:32]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_q <= 1'b0;
      tp_lost_q <= 1'b0;
      rebuild_go_q <= 1'b0;
      rebuild_cause_q <= 2'd0;
      resume_q <= 32'd0;
      zero_prefix_q <= 1'b0;
      realloc_q <= 1'b0;
      reemit_go_q <= 1'b0;
      reemit_q <= 1'b0;
      zero_done_q <= 1'b0;
    end else begin
      // note a data burst lost twice
      if (state_q == S_IDLE && tk_take) begin
        tp_lost_q <= 1'b0;
      end else if ((mem_b_valid && mem_b_err && wr_data_retried && state_q != S_PATCH &&
                    state_q != S_PATCH_WAIT) || replay_unc) begin
        tp_lost_q <= 1'b1;
      end

      // choose the cause and the resume offset
      if (state_q == S_DRAIN && !spare_q) begin
        rebuild_cause_q <= 2'd0;
        resume_q <= 32'd0;
      end
      if (state_q == S_PATCH_WAIT && wr_out == 6'd0 && patch_err && patch_retry && !spare_q) begin
        rebuild_cause_q <= 2'd1;
      end
      if (readback_start) begin
        rebuild_go_q <= 1'b0;
      end else if (state_q == S_OUT && readback_bad) begin
        rebuild_go_q <= rb_retried;
        if (rb_retried) begin
          rebuild_cause_q <= 2'd2;
          resume_q <= {out_beat, 4'd0};
        end
      end

      // enter and leave the spare area, or emit a reallocated tile again in place
      if (state_q == S_DRAIN) begin
        reemit_go_q <= realloc_q && !(tp_lost_q && !spare_q);
      end
      if (state_q == S_REPLAY || realloc_taken) begin
        spare_q <= spare_q || !reemit_go_q;
        reemit_q <= reemit_q || reemit_go_q;
        zero_prefix_q <= 1'b0;
      end else if (state_q == S_DONE && rd_drained && !rq_out_valid) begin
        spare_q <= 1'b0;
        reemit_q <= 1'b0;
      end

      // note a block given zero passes
      if (state_q == S_REPLAY || realloc_taken) begin
        realloc_q <= 1'b0;
      end else if (state_q == S_ZERO_WAIT && zero_done_q) begin
        realloc_q <= 1'b1;
      end
      if (state_q == S_ZERO_REQ) begin
        zero_done_q <= 1'b0;
      end else if (pcrd_zero_done) begin
        zero_done_q <= 1'b1;
      end

      // note a zero-filled block inside the prefix already sent
      if (state_q == S_BODY_CHECK && spare_q && body_err_q && piece_off_q < resume_q) begin
        zero_prefix_q <= 1'b1;
      end
    end
  end

  // Emit messages wait while a tile is open, so that tier-2 is free for its replay.
  assign replay_emit = (state_q == S_REPLAY);
  assign t2_replay_valid = replay_emit || realloc_emit;
  assign t2_replay_slot = tile_q[IJ2_TMSG_SLOT_LSB+:8];

  // zero-pass request, named by the tile and block in case the record was unreadable
  assign cs_zero_valid = (state_q == S_ZERO_REQ);
  always @(*) begin
    zero_desc = desc_q;
    zero_desc[IJ2_DESC_BANK_LSB] = tile_q[IJ2_TMSG_BANK_LSB];
    zero_desc[IJ2_DESC_BAND_LSB+:2] = tile_q[IJ2_TMSG_BAND_LSB+:2];
    zero_desc[IJ2_DESC_TILE_LSB+:IJ2_TILE_W] = tile_q[IJ2_TMSG_TILE_LSB+:IJ2_TILE_W];
    zero_desc[IJ2_DESC_SLOT_LSB+:IJ2_DESC_SLOT_W] = tile_q[IJ2_TMSG_SLOT_LSB+:8];
    zero_desc[IJ2_DESC_BLK_LSB+:K_W] = body_k_q;
    zero_desc[IJ2_DESC_RES_LSB+:3] = fail_res;
    zero_desc[IJ2_DESC_SB_LSB+:2] = fail_sb;
  end
  assign cs_zero_data = zero_desc;

  // List the zero-pass blocks of a budgeted tile. The requests wait until the tile-part is
  // drained, because rate control rewrites the records that tier-2 is still reading.
  assign list_in_valid = (state_q == S_ZERO_WAIT) && zero_done_q && budget_q;
  assign list_push = (list_in_valid && (list_count < LIST_LIMIT)) || list_rotate;

  ij2_fifo #(
      .WIDTH(LIST_W),
      .DEPTH(LIST_DEPTH)
  ) u_list_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(list_push),
      .in_ready(list_in_ready),
      .in_data(list_rotate ? list_out_data : {fail_res, fail_sb, body_k_q}),
      .out_valid(list_out_valid),
      .out_ready(list_out_ready),
      .out_data(list_out_data),
      .count(list_count),
      .err_cor(list_cor),
      .err_unc(list_unc)
  );

  // Before the first request, pass every entry once through the queue, so that a damaged entry
  // is known before any request leaves. The queue reports it in the cycle after the entry is
  // taken, and the check ends one cycle after the last entry.
  assign list_rotate = (state_q == S_REALLOC_REQ) && !checked && (check_count != list_count);

  // Request one reallocation per listed block. A list that overflowed or holds a damaged entry
  // sends none and is emptied, and the tile is coded again from its first allocation.
  assign list_skip = realloc_lost || list_bad;
  assign realloc_left = !checked || (list_out_valid && !list_skip);
  assign cs_realloc_valid = (state_q == S_REALLOC_REQ) && checked && list_out_valid && !list_skip;
  assign realloc_sent = cs_realloc_valid && cs_realloc_ready;
  assign list_out_ready = list_rotate || realloc_sent || (checked && list_skip);
  assign skip_log = (state_q == S_REALLOC_REQ) && checked && list_skip;
  assign skip_cause = {list_bad, realloc_lost};

  always @(*) begin
    realloc_desc = {IJ2_DESC_W{1'b0}};
    realloc_desc[IJ2_DESC_BANK_LSB] = tile_q[IJ2_TMSG_BANK_LSB];
    realloc_desc[IJ2_DESC_BAND_LSB+:2] = tile_q[IJ2_TMSG_BAND_LSB+:2];
    realloc_desc[IJ2_DESC_TILE_LSB+:IJ2_TILE_W] = tile_q[IJ2_TMSG_TILE_LSB+:IJ2_TILE_W];
    realloc_desc[IJ2_DESC_SLOT_LSB+:IJ2_DESC_SLOT_W] = tile_q[IJ2_TMSG_SLOT_LSB+:8];
    realloc_desc[IJ2_DESC_BLK_LSB+:K_W] = list_out_data[K_W-1:0];
    realloc_desc[IJ2_DESC_SB_LSB+:2] = list_out_data[K_W+:2];
    realloc_desc[IJ2_DESC_RES_LSB+:3] = list_out_data[K_W+2+:3];
  end
  assign cs_realloc_data = realloc_desc;

  // Every request brings one EMIT message of the tile. Only the last one carries the allocation
  // without every listed block, so the earlier ones are taken and dropped.
  assign pcrd_emit = pcrd_tile_valid && (pcrd_tile_data[IJ2_TMSG_MODE_LSB] == IJ2_TMSG_EMIT);
  assign same_tile = (pcrd_tile_data[IJ2_TMSG_NBLK_LSB-1:0] == tile_q[IJ2_TMSG_NBLK_LSB-1:0]);
  assign realloc_drop = pcrd_emit && same_tile && (
      ((state_q == S_REALLOC_REQ) && (realloc_state[COUNT_W-1:0] != 3'd0)) ||
      ((state_q == S_REALLOC_WAIT) && (realloc_state[COUNT_W-1:0] > 3'd1)));
  assign realloc_emit = (state_q == S_REALLOC_WAIT) && pcrd_emit && same_tile &&
      (realloc_state[COUNT_W-1:0] == 3'd1);
  assign realloc_taken = realloc_emit && t2_tile_ready;

  // Count requests in flight and note a list that overflowed. The note stays until the next
  // tile starts, because the list is emptied one entry a cycle while the tile is replayed.
  always @(*) begin
    realloc_d = realloc_state;
    if (realloc_sent && !(realloc_drop || realloc_taken)) begin
      realloc_d[COUNT_W-1:0] = realloc_state[COUNT_W-1:0] + 3'd1;
    end else if (!realloc_sent && (realloc_drop || realloc_taken)) begin
      realloc_d[COUNT_W-1:0] = realloc_state[COUNT_W-1:0] - 3'd1;
    end
    if (list_in_valid && (list_count >= LIST_LIMIT)) begin
      realloc_d[COUNT_W] = 1'b1;
    end else if (state_q == S_IDLE && tk_take) begin
      realloc_d[COUNT_W] = 1'b0;
    end
  end

  // check progress of the list, cleared with each new tile
  always @(*) begin
    check_count_d = check_count;
    checked_d = checked;
    list_bad_d = list_bad || ((state_q == S_REALLOC_REQ) && !checked && list_unc);
    if (state_q == S_IDLE && tk_take) begin
      check_count_d = {LIST_COUNT_W{1'b0}};
      checked_d = 1'b0;
      list_bad_d = 1'b0;
    end else if (list_rotate) begin
      check_count_d = check_count + 1'b1;
    end else if (state_q == S_REALLOC_REQ) begin
      checked_d = 1'b1;
    end
  end

  ij2_vote_bit #(
      .WIDTH(LIST_COUNT_W + COUNT_W + 3)
  ) u_realloc_vote (
      .clk(clk),
      .rst_n(rst_n),
      .d({list_bad_d, checked_d, check_count_d, realloc_d}),
      .q(realloc_vote_q),
      .err(realloc_cor)
  );
  assign realloc_state = realloc_vote_q[COUNT_W:0];
  assign check_count = realloc_vote_q[COUNT_W+1+:LIST_COUNT_W];
  assign checked = realloc_vote_q[COUNT_W+1+LIST_COUNT_W];
  assign list_bad = realloc_vote_q[COUNT_W+2+LIST_COUNT_W];
  assign realloc_lost = realloc_state[COUNT_W];
  assign realloc_none = (realloc_state[COUNT_W-1:0] == 3'd0);

  // Park the emit messages of later tiles while rate control allocates this one again, because
  // they come first and would otherwise hold the reallocation back for good.
  assign park_mode = (state_q == S_REALLOC_REQ) || (state_q == S_REALLOC_WAIT);
  assign park_in_valid = park_mode && pcrd_emit && !same_tile;

  ij2_cs_park #(
      .WIDTH(IJ2_TMSG_W),
      .DEPTH(PARK_DEPTH),
      .ADDR_W($clog2(PARK_DEPTH))
  ) u_park (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(park_in_valid),
      .in_ready(park_in_ready),
      .in_data(pcrd_tile_data),
      .release_open(!tile_open),
      .held(park_held),
      .out_valid(park_out_valid),
      .out_ready(park_out_ready),
      .out_data(park_out_data),
      .copy_unc(park_unc),
      .both_unc(park_both_unc),
      .err_cor(park_cor)
  );
  assign park_msg = park_out_data;

  // Parked messages go to tier-2 first once the tile is closed, and a new message from rate
  // control waits until the last of them has left.
  assign tile_open = (state_q != S_IDLE) || spare_q || reemit_q;
  assign park_hold = !tile_open && park_held;
  assign park_release = park_hold && park_out_valid;
  assign park_out_ready = park_release && t2_tile_ready;

  assign t2_tile_valid = replay_emit || park_release || realloc_emit ||
      (pcrd_tile_valid && !(tile_open && pcrd_emit) && !park_hold);
  assign t2_tile_data = replay_emit ? {IJ2_TMSG_EMIT, tile_q[IJ2_TMSG_MODE_LSB-1:0]} :
      park_release ? park_out_data : pcrd_tile_data;
  assign pcrd_tile_ready = !replay_emit && !park_hold && (
      (t2_tile_ready && !(tile_open && pcrd_emit)) ||
      (t2_tile_ready && realloc_emit) || realloc_drop ||
      (park_in_valid && park_in_ready));

  assign queue_cor = list_cor | park_cor;

  // Configuration fields this block leaves unused, gathered for the linter.
  wire unused_inputs = &{1'b0, cfg_glb, list_in_ready};

endmodule
