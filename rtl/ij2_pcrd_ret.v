// Retirement side of rate allocation

`include "ij2_widths.vh"

module ij2_pcrd_ret (
    input wire clk,
    input wire rst_n,

    // configuration
    input wire [`IJ2_NBANK*`IJ2_CFG_W-1:0] cfg_frame,
    input wire [`IJ2_GLB_W-1:0] cfg_glb,

    // retired blocks and end-of-tile tokens
    input wire disp_ret_valid,
    output wire disp_ret_ready,
    input wire [`IJ2_RET_W-1:0] disp_ret_data,

    // re-encode requests seen on their way to the dispatcher
    input wire reenc_valid,
    input wire reenc_ready,
    input wire [`IJ2_DESC_W-1:0] reenc_data,

    // zero-pass rewrite of a block that failed again after its re-encode
    input wire zero_valid,
    output wire zero_ready,
    input wire [`IJ2_DESC_W-1:0] zero_data,
    output wire zero_done,

    // block whose record write and rewrite both failed, to the void list
    output wire void_add,
    output wire [`IJ2_DESC_SLOT_W-1:0] void_slot,
    output wire [`IJ2_DESC_BLK_W-1:0] void_k,
    output wire [`IJ2_DESC_BP_W-1:0] void_zbp,
    input wire void_lost,

    // budgeted tile to allocate again, named by the descriptor of its zeroed block
    input wire realloc_valid,
    output wire realloc_ready,
    input wire [`IJ2_DESC_W-1:0] realloc_data,

    // hull jobs and tile ends, in retirement order
    output wire job_valid,
    input wire job_ready,
    output wire [`IJ2_PCRD_JOB_W-1:0] job_data,

    // record writes
    output wire mem_aw_valid,
    input wire mem_aw_ready,
    output wire [`IJ2_ADDR_W-1:0] mem_aw_addr,
    output wire [`IJ2_LEN_W-1:0] mem_aw_len,
    output wire mem_w_valid,
    input wire mem_w_ready,
    output wire [`IJ2_DATA_W-1:0] mem_w_data,
    output wire mem_w_last,
    input wire mem_b_valid,
    input wire mem_b_err,

    // events
    output wire ev_valid,
    input wire ev_ready,
    output wire [`IJ2_EV_W-1:0] ev_data,
    output wire [`IJ2_PCRD_OUT_W-1:0] out_count,
    output wire vote_err,
    output wire queue_cor,
    output wire queue_unc
);

  `include "ij2_defs.vh"
  `include "ij2_pcrd_job.vh"

  // record writer states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_ADDR = 3'd1;
  localparam [2:0] ST_AW = 3'd2;
  localparam [2:0] ST_W = 3'd3;
  localparam [2:0] ST_NEXT = 3'd4;
  localparam [2:0] ST_SUM = 3'd5;

  // burst tag: the block as a job, last burst of the record, rewrite
  localparam TAG_LAST = JOB_W;
  localparam TAG_REWRITE = JOB_W + 1;
  localparam TAG_W = JOB_W + 2;

  localparam OUTSTANDING_MAX = 8;
  localparam OUT_W = IJ2_PCRD_OUT_W;
  localparam JOB_DEPTH = 16;
  localparam EV_QUEUE_DEPTH = 4;
  localparam BEAT_W = 4;
  localparam integer RECORD_LAST = (IJ2_REC_DESC_OFF - IJ2_REC_ALLOC_OFF) >> 4;
  localparam [BEAT_W-1:0] RECORD_BEATS = RECORD_LAST[BEAT_W-1:0] + 1'b1;
  localparam [IJ2_EV_DETAIL_W-1:0] DETAIL_VOID_LOST = 11;

  // input register
  reg ret_valid_q;
  reg [IJ2_RET_W-1:0] ret_q;
  wire ret_take;
  wire ret_is_eot;
  reg reenc_pending_q;
  reg [IJ2_DESC_SLOT_W-1:0] reenc_slot_q;
  reg [IJ2_DESC_BLK_W-1:0] reenc_k_q;
  wire reenc_match;
  wire serve_reenc;

  // record writer
  wire [2:0] wr_state_q;
  reg [2:0] wr_state_d;
  wire state_vote_err;
  wire count_vote_err;
  reg [JOB_W-1:0] wr_job_q;
  reg wr_zero_q;
  reg wr_rewrite_q;
  reg [IJ2_ADDR_W-1:0] wr_addr_q;
  reg [IJ2_ADDR_W-1:0] wr_slot_addr_q;
  reg [IJ2_ADDR_W-1:0] wr_blk_off_q;
  reg [BEAT_W-1:0] wr_beats_q;
  reg [BEAT_W-1:0] wr_beat_q;
  reg [BEAT_W-1:0] wr_burst_end_q;
  reg [IJ2_LEN_W-1:0] wr_len_field_q;
  reg [IJ2_MAX_LAYERS-1:0] wr_full_q;
  reg [3:0] wr_layers_q;
  reg [IJ2_DESC_W-1:0] wr_desc_q;
  reg job_room_q;
  reg ret_lossless_q;

  // outstanding bursts
  wire [OUT_W-1:0] out_count_q;
  reg [OUT_W-1:0] out_count_d;
  wire b_err_acc_q;
  reg b_err_acc_d;

  wire [IJ2_CFG_W-1:0] ret_cfg;
  wire [IJ2_CFG_W-1:0] rw_cfg;
  wire [IJ2_CFG_W-1:0] sel_cfg;
  wire [IJ2_CFG_RATE_W-1:0] realloc_rate0;
  wire [IJ2_MAX_LAYERS-1:0] sel_rate_zero;
  wire sel_lossy;
  wire [31:0] slot_base;
  wire [4:0] slot_log2;
  wire [31:0] rec_off;
  wire [31:0] slot_addr;
  wire [31:0] blk_off;
  wire [BEAT_W-1:0] beats_left;
  wire [8:0] beats_to_page;
  wire [BEAT_W-1:0] first_burst_beats;

  wire rw_in_valid;
  wire rw_in_ready;
  wire [TAG_W-1:0] rw_in_data;
  wire rw_out_valid;
  wire rw_out_ready;
  wire [TAG_W-1:0] rw_out_data;
  wire [$clog2(OUTSTANDING_MAX):0] rw_count;

  wire tag_in_valid;
  wire tag_in_ready;
  wire [TAG_W-1:0] tag_in_data;
  wire tag_out_valid;
  wire [TAG_W-1:0] tag_out_data;
  wire [$clog2(OUTSTANDING_MAX):0] tag_count;

  reg jq_in_valid;
  wire jq_in_ready;
  reg [JOB_W-1:0] jq_in_data;
  wire [$clog2(JOB_DEPTH):0] jq_count;

  wire ev_in_valid;
  wire ev_in_ready;
  reg [IJ2_EV_W-1:0] ev_in_data;
  wire [$clog2(EV_QUEUE_DEPTH):0] ev_count;
  reg [15:0] ev_lost_q;

  wire aw_fire;
  wire w_fire;
  wire room;
  wire serve_rewrite;
  wire own_rewrite;
  reg [TAG_W-1:0] zero_tag;
  wire serve_block;
  wire eot_ready;
  wire burst_done;
  wire burst_fail;
  reg [IJ2_DATA_W-1:0] beat_data;
  reg [3:0] beat_layer;

  // pick the bank settings of the work item
  assign ret_cfg = cfg_frame[ret_q[IJ2_DESC_BANK_LSB]*IJ2_CFG_W+:IJ2_CFG_W];
  assign rw_cfg = cfg_frame[rw_out_data[JOB_BANK]*IJ2_CFG_W+:IJ2_CFG_W];
  assign sel_cfg = serve_rewrite ? rw_cfg : ret_cfg;
  assign sel_rate_zero = rate_zero_prefix(sel_cfg[IJ2_CFG_RATE_LSB+:IJ2_MAX_LAYERS*IJ2_CFG_RATE_W]);
  assign sel_lossy = ~lossless(sel_cfg[IJ2_CFG_RATE_LSB+:IJ2_CFG_RATE_W]);
  assign slot_base = cfg_glb[IJ2_GLB_SLOT_BASE_LSB+:32];
  assign slot_log2 = cfg_glb[IJ2_GLB_SLOT_LOG2_LSB+:5];
  assign rec_off = cfg_glb[IJ2_GLB_REC_OFF_LSB+:32];

  // a bank is lossless when its first layer takes every pass
  function lossless;
    input [IJ2_CFG_RATE_W-1:0] first_rate;
    begin
      lossless = (first_rate == {IJ2_CFG_RATE_W{1'b0}});
    end
  endfunction

  // layers that take every remaining pass
  function [IJ2_MAX_LAYERS-1:0] rate_zero_prefix;
    input [IJ2_MAX_LAYERS*IJ2_CFG_RATE_W-1:0] rates;
    integer layer;
    reg seen;
    begin
      seen = 1'b0;
      for (layer = 0; layer < IJ2_MAX_LAYERS; layer = layer + 1) begin
        seen = seen | (rates[layer*IJ2_CFG_RATE_W+:IJ2_CFG_RATE_W] == {IJ2_CFG_RATE_W{1'b0}});
        rate_zero_prefix[layer] = seen;
      end
    end
  endfunction

  // hold the readies low in reset
  wire live_q;

  ij2_live u_live (
      .clk(clk),
      .rst_n(rst_n),
      .live(live_q)
  );

  // accept one retirement at a time
  assign ret_is_eot = ret_q[IJ2_DESC_KIND_LSB] == IJ2_KIND_EOT;
  assign disp_ret_ready = live_q & ~ret_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid_q <= 1'b0;
    end else if (disp_ret_valid && disp_ret_ready) begin
      ret_valid_q <= 1'b1;
    end else if (ret_take) begin
      ret_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (disp_ret_valid && disp_ret_ready) begin
      ret_q <= disp_ret_data;
      ret_lossless_q <= lossless(cfg_frame[disp_ret_data[IJ2_DESC_BANK_LSB]*IJ2_CFG_W+
          IJ2_CFG_RATE_LSB+:IJ2_CFG_RATE_W]);
    end
  end

  // Every burst in flight may still queue a job or a rewrite when it is answered, so a new record
  // starts only while both queues keep room for all of them. A record that queues no job (a
  // lossless block or a requested zero-pass rewrite) skips the job room. The job queue of a deep
  // backlog drains only after ij2_cs takes the tile messages that wait behind such a rewrite.
  assign room = (out_count_q + rw_count < OUTSTANDING_MAX) &&
      (!wr_job_q[JOB_LOSSY] || (jq_count + out_count_q + rw_count + 1 < JOB_DEPTH));

  // A lossy block waits in the idle state until its job will find room, so that it never holds
  // the writer in front of a zero-pass rewrite. A lossless block must not wait there, because a
  // re-encoded block can only retire once the input register is free. The room flag is a cycle
  // old and keeps one more entry free, which covers a zero-pass request that joins the rewrite
  // queue as the block is served. A wrong flag only moves the wait to the room check above.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_room_q <= 1'b0;
    end else begin
      job_room_q <= (jq_count + out_count_q + rw_count + 2 < JOB_DEPTH);
    end
  end

  assign serve_rewrite = (wr_state_q == ST_IDLE) & rw_out_valid;
  assign serve_block = (wr_state_q == ST_IDLE) & ~rw_out_valid & ret_valid_q & ~ret_is_eot &
      ~reenc_match & (job_room_q | ret_lossless_q);
  assign eot_ready = (wr_state_q == ST_IDLE) & ~rw_out_valid & ret_valid_q & ret_is_eot &
      (out_count_q == {OUT_W{1'b0}}) & jq_in_ready & ~burst_done;
  assign ret_take = serve_block | eot_ready | serve_reenc;

  // A reallocation queues one job once no record is open, so the queue room of every record
  // still holds. A request for a lossless bank is taken and dropped.
  assign realloc_ready = live_q & (wr_state_q == ST_IDLE) & ~rw_out_valid & ~serve_block &
      ~eot_ready & (out_count_q == {OUT_W{1'b0}}) & jq_in_ready;
  assign realloc_rate0 = cfg_frame[realloc_data[IJ2_DESC_BANK_LSB]*IJ2_CFG_W+IJ2_CFG_RATE_LSB+:
      IJ2_CFG_RATE_W];

  // A re-encoded block belongs to a tile that has already been allocated. Its codeword and
  // records come out identical, so its retirement is taken without a record write or a hull job.
  assign reenc_match = reenc_pending_q && !ret_is_eot &&
      (ret_q[IJ2_DESC_SLOT_LSB+:IJ2_DESC_SLOT_W] == reenc_slot_q) &&
      (ret_q[IJ2_DESC_BLK_LSB+:IJ2_DESC_BLK_W] == reenc_k_q);
  assign serve_reenc = ret_valid_q & reenc_match;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reenc_pending_q <= 1'b0;
    end else if (reenc_valid && reenc_ready) begin
      reenc_pending_q <= 1'b1;
    end else if (serve_reenc) begin
      reenc_pending_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (reenc_valid && reenc_ready) begin
      reenc_slot_q <= reenc_data[IJ2_DESC_SLOT_LSB+:IJ2_DESC_SLOT_W];
      reenc_k_q <= reenc_data[IJ2_DESC_BLK_LSB+:IJ2_DESC_BLK_W];
    end
  end
  assign rw_out_ready = serve_rewrite;

  // address of the block record
  assign slot_addr = slot_base + ({24'd0, wr_job_q[JOB_SLOT+:8]} << slot_log2);
  assign blk_off = rec_off + {10'd0, wr_job_q[JOB_K+:IJ2_DESC_BLK_W], 11'd0} + IJ2_REC_ALLOC_OFF;

  // split at 4 KB pages
  assign beats_left = wr_beats_q - wr_beat_q;
  assign beats_to_page = 9'd256 - {1'b0, wr_addr_q[11:4]};
  assign first_burst_beats = ({5'd0, beats_left} > beats_to_page) ? beats_to_page[BEAT_W-1:0] :
      beats_left;

  // vote the record writer state
  ij2_vote_bit #(
      .WIDTH(3),
      .RESET_VALUE(ST_IDLE)
  ) u_state_vote (
      .clk(clk),
      .rst_n(rst_n),
      .d(wr_state_d),
      .q(wr_state_q),
      .err(state_vote_err)
  );

  // choose the next writer state
  always @(*) begin
    wr_state_d = wr_state_q;
    case (wr_state_q)
      ST_IDLE: begin
        if (serve_rewrite || serve_block) begin
          wr_state_d = ST_ADDR;
        end
      end
      ST_ADDR: begin
        wr_state_d = ST_SUM;
      end
      ST_SUM: begin
        wr_state_d = ST_NEXT;
      end
      ST_NEXT: begin
        if (room) begin
          wr_state_d = ST_AW;
        end
      end
      ST_AW: begin
        if (mem_aw_ready) begin
          wr_state_d = ST_W;
        end
      end
      ST_W: begin
        if (mem_w_ready) begin
          if (wr_beat_q + 1'b1 == wr_burst_end_q) begin
            wr_state_d = (wr_burst_end_q == wr_beats_q) ? ST_IDLE : ST_NEXT;
          end
        end
      end
      default: wr_state_d = ST_IDLE;
    endcase
  end

  // step the beat counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_beat_q <= {BEAT_W{1'b0}};
      wr_burst_end_q <= {BEAT_W{1'b0}};
      wr_rewrite_q <= 1'b0;
    end else begin
      case (wr_state_q)
        ST_IDLE: begin
          if (serve_rewrite || serve_block) begin
            wr_rewrite_q <= serve_rewrite;
          end
        end
        ST_ADDR: begin
          wr_beat_q  <= {BEAT_W{1'b0}};
        end
        ST_NEXT: begin
          wr_burst_end_q <= wr_beat_q + first_burst_beats;
        end
        ST_W: begin
          if (mem_w_ready) begin
            wr_beat_q <= wr_beat_q + 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // load the block, or its zero-pass rewrite
  always @(posedge clk) begin
    if (serve_rewrite) begin
      wr_job_q <= rw_out_data[JOB_W-1:0];
      wr_job_q[JOB_NPASS+:IJ2_RES_NPASS_W] <= {IJ2_RES_NPASS_W{1'b0}};
      wr_job_q[JOB_LEN+:IJ2_RES_LEN_W] <= {IJ2_RES_LEN_W{1'b0}};
      wr_job_q[JOB_CRC+:32] <= 32'd0;
      wr_zero_q <= 1'b1;
      wr_desc_q <= {IJ2_DESC_W{1'b0}};
    end else if (serve_block) begin
      wr_desc_q <= ret_q[IJ2_DESC_W-1:0];
      wr_job_q <= {JOB_W{1'b0}};
      wr_job_q[JOB_BANK] <= ret_q[IJ2_DESC_BANK_LSB];
      wr_job_q[JOB_BAND+:2] <= ret_q[IJ2_DESC_BAND_LSB+:2];
      wr_job_q[JOB_TILE+:IJ2_TILE_W] <= ret_q[IJ2_DESC_TILE_LSB+:IJ2_TILE_W];
      wr_job_q[JOB_SLOT+:8] <= ret_q[IJ2_DESC_SLOT_LSB+:IJ2_DESC_SLOT_W];
      wr_job_q[JOB_RES+:3] <= ret_q[IJ2_DESC_RES_LSB+:3];
      wr_job_q[JOB_SB+:2] <= ret_q[IJ2_DESC_SB_LSB+:2];
      wr_job_q[JOB_K+:IJ2_DESC_BLK_W] <= ret_q[IJ2_DESC_BLK_LSB+:IJ2_DESC_BLK_W];
      wr_job_q[JOB_ZBP+:5] <= ret_q[IJ2_DESC_ZBP_LSB+:IJ2_DESC_BP_W];
      wr_job_q[JOB_MB+:5] <= ret_q[IJ2_DESC_MB_LSB+:IJ2_DESC_BP_W];
      wr_job_q[JOB_NPASS+:IJ2_RES_NPASS_W] <= ret_q[IJ2_RET_ZERO_LSB] ?
          {IJ2_RES_NPASS_W{1'b0}} : ret_q[IJ2_RET_NPASS_LSB+:IJ2_RES_NPASS_W];
      wr_job_q[JOB_LEN+:IJ2_RES_LEN_W] <= ret_q[IJ2_RET_ZERO_LSB] ? {IJ2_RES_LEN_W{1'b0}} :
          ret_q[IJ2_RET_LEN_LSB+:IJ2_RES_LEN_W];
      wr_job_q[JOB_CRC+:32] <= ret_q[IJ2_RET_ZERO_LSB] ? 32'd0 : ret_q[IJ2_RET_CRC_LSB+:32];
      wr_zero_q <= ret_q[IJ2_RET_ZERO_LSB];
    end
    if (serve_rewrite || serve_block) begin
      wr_job_q[JOB_LOSSY] <= sel_lossy;
      wr_beats_q <= RECORD_BEATS;
      wr_layers_q <= sel_lossy ? 4'd0 : sel_cfg[IJ2_CFG_LAYERS_LSB+:4];
      wr_full_q <= sel_rate_zero;
    end
    if (serve_rewrite && rw_out_data[JOB_EOT]) begin
      wr_job_q[JOB_LOSSY] <= 1'b0;
    end
    if (wr_state_q == ST_ADDR) begin
      wr_slot_addr_q <= slot_addr;
      wr_blk_off_q   <= blk_off;
    end
    if (wr_state_q == ST_SUM) begin
      wr_addr_q <= wr_slot_addr_q + wr_blk_off_q;
    end
    if (wr_state_q == ST_NEXT) begin
      wr_len_field_q <= first_burst_beats - 1'b1;
    end
    if (w_fire && (wr_beat_q + 1'b1 == wr_burst_end_q)) begin
      wr_addr_q <= wr_addr_q +
          {{(IJ2_ADDR_W - IJ2_LEN_W - 5) {1'b0}}, {1'b0, wr_len_field_q} + 1'b1, 4'd0};
    end
  end

  // record beats
  always @(*) begin
    beat_layer = wr_beat_q - 1'b1;
    beat_data  = {IJ2_DATA_W{1'b0}};
    if (wr_beat_q == {BEAT_W{1'b0}}) begin
      beat_data[7:0]  = {3'd0, wr_job_q[JOB_ZBP+:5]};
      beat_data[15:8] = {1'b0, wr_job_q[JOB_NPASS+:IJ2_RES_NPASS_W]};
      beat_data[16]   = wr_zero_q;
    end else if (wr_beat_q == RECORD_BEATS - 1'b1) begin
      beat_data[IJ2_DESC_W-1:0] = wr_desc_q;
    end else if (beat_layer < wr_layers_q && wr_full_q[beat_layer[2:0]]) begin
      beat_data[31:0]  = {25'd0, wr_job_q[JOB_NPASS+:IJ2_RES_NPASS_W]};
      beat_data[63:32] = {12'd0, wr_job_q[JOB_LEN+:IJ2_RES_LEN_W]};
      beat_data[95:64] = wr_job_q[JOB_CRC+:32];
    end
  end

  assign mem_aw_valid = (wr_state_q == ST_AW);
  assign mem_aw_addr = wr_addr_q;
  assign mem_aw_len = wr_len_field_q;
  assign aw_fire = mem_aw_valid & mem_aw_ready;
  assign mem_w_valid = (wr_state_q == ST_W);
  assign mem_w_data = beat_data;
  assign mem_w_last = (wr_beat_q + 1'b1 == wr_burst_end_q);
  assign w_fire = mem_w_valid & mem_w_ready;

  // tag every burst until its response
  assign tag_in_valid = aw_fire;
  assign tag_in_data = {wr_rewrite_q, (wr_burst_end_q == wr_beats_q), wr_job_q};

  // queue error pulses
  wire [3:0] fifo_cor;
  wire ev_fifo_unc;

  ij2_fifo_vote #(
      .WIDTH(TAG_W),
      .DEPTH(OUTSTANDING_MAX)
  ) u_tag_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(tag_in_valid),
      .in_ready(tag_in_ready),
      .in_data(tag_in_data),
      .out_valid(tag_out_valid),
      .out_ready(mem_b_valid),
      .out_data(tag_out_data),
      .count(tag_count),
      .err_cor(fifo_cor[0])
  );

  assign vote_err = state_vote_err | count_vote_err;

  // vote the bursts outstanding
  ij2_vote_bit #(
      .WIDTH(OUT_W + 1)
  ) u_count_vote (
      .clk(clk),
      .rst_n(rst_n),
      .d({out_count_d, b_err_acc_d}),
      .q({out_count_q, b_err_acc_q}),
      .err(count_vote_err)
  );

  // step the bursts outstanding
  always @(*) begin
    out_count_d = out_count_q;
    b_err_acc_d = b_err_acc_q;
    if (aw_fire && !mem_b_valid) begin
      out_count_d = out_count_q + 1'b1;
    end else if (mem_b_valid && !aw_fire) begin
      out_count_d = out_count_q - 1'b1;
    end
    if (mem_b_valid) begin
      b_err_acc_d = tag_out_data[TAG_LAST] ? 1'b0 : (b_err_acc_q | mem_b_err);
    end
  end

  // failed record: rewrite once with zero passes
  assign burst_done  = mem_b_valid & tag_out_data[TAG_LAST];
  assign burst_fail  = burst_done & (b_err_acc_q | mem_b_err);
  assign rw_in_valid = own_rewrite | zero_valid;
  assign rw_in_data  = own_rewrite ? tag_out_data : zero_tag;
  assign own_rewrite = burst_fail & ~tag_out_data[TAG_REWRITE];

  // A requested rewrite is marked by JOB_EOT and written as a lossless record, so that no hull
  // job follows for its tile, which is already allocated.
  assign zero_ready = rw_in_ready & ~own_rewrite;
  assign zero_done = burst_done & tag_out_data[TAG_REWRITE] & tag_out_data[JOB_EOT];

  always @(*) begin
    zero_tag = {TAG_W{1'b0}};
    zero_tag[TAG_REWRITE] = 1'b1;
    zero_tag[JOB_EOT] = 1'b1;
    zero_tag[JOB_BANK] = zero_data[IJ2_DESC_BANK_LSB];
    zero_tag[JOB_BAND+:2] = zero_data[IJ2_DESC_BAND_LSB+:2];
    zero_tag[JOB_TILE+:IJ2_TILE_W] = zero_data[IJ2_DESC_TILE_LSB+:IJ2_TILE_W];
    zero_tag[JOB_SLOT+:8] = zero_data[IJ2_DESC_SLOT_LSB+:IJ2_DESC_SLOT_W];
    zero_tag[JOB_RES+:3] = zero_data[IJ2_DESC_RES_LSB+:3];
    zero_tag[JOB_SB+:2] = zero_data[IJ2_DESC_SB_LSB+:2];
    zero_tag[JOB_K+:IJ2_DESC_BLK_W] = zero_data[IJ2_DESC_BLK_LSB+:IJ2_DESC_BLK_W];
    zero_tag[JOB_ZBP+:5] = zero_data[IJ2_DESC_ZBP_LSB+:IJ2_DESC_BP_W];
    zero_tag[JOB_MB+:5] = zero_data[IJ2_DESC_MB_LSB+:IJ2_DESC_BP_W];
  end

  ij2_fifo_vote #(
      .WIDTH(TAG_W),
      .DEPTH(OUTSTANDING_MAX)
  ) u_rewrite_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rw_in_valid),
      .in_ready(rw_in_ready),
      .in_data(rw_in_data),
      .out_valid(rw_out_valid),
      .out_ready(rw_out_ready),
      .out_data(rw_out_data),
      .count(rw_count),
      .err_cor(fifo_cor[1])
  );

  // A lossy block goes to the hull builder once its record is in memory, with zero passes when
  // the record could only be rewritten. The tile end follows its last block.
  always @(*) begin
    jq_in_valid = 1'b0;
    jq_in_data  = tag_out_data[JOB_W-1:0];
    if (burst_done && tag_out_data[JOB_LOSSY] &&
        (tag_out_data[TAG_REWRITE] || !(b_err_acc_q | mem_b_err))) begin
      jq_in_valid = 1'b1;
      if (tag_out_data[TAG_REWRITE]) begin
        jq_in_data[JOB_NPASS+:IJ2_RES_NPASS_W] = {IJ2_RES_NPASS_W{1'b0}};
      end
    end else if (realloc_valid && realloc_ready) begin
      jq_in_valid = ~lossless(realloc_rate0);
      jq_in_data = {JOB_W{1'b0}};
      jq_in_data[JOB_REALLOC] = 1'b1;
      jq_in_data[JOB_LOSSY] = 1'b1;
      jq_in_data[JOB_BANK] = realloc_data[IJ2_DESC_BANK_LSB];
      jq_in_data[JOB_BAND+:2] = realloc_data[IJ2_DESC_BAND_LSB+:2];
      jq_in_data[JOB_TILE+:IJ2_TILE_W] = realloc_data[IJ2_DESC_TILE_LSB+:IJ2_TILE_W];
      jq_in_data[JOB_SLOT+:8] = realloc_data[IJ2_DESC_SLOT_LSB+:IJ2_DESC_SLOT_W];
      jq_in_data[JOB_RES+:3] = realloc_data[IJ2_DESC_RES_LSB+:3];
      jq_in_data[JOB_SB+:2] = realloc_data[IJ2_DESC_SB_LSB+:2];
      jq_in_data[JOB_K+:IJ2_DESC_BLK_W] = realloc_data[IJ2_DESC_BLK_LSB+:IJ2_DESC_BLK_W];
    end else if (eot_ready) begin
      jq_in_valid = 1'b1;
      jq_in_data = {JOB_W{1'b0}};
      jq_in_data[JOB_EOT] = 1'b1;
      jq_in_data[JOB_LOSSY] = ~lossless(ret_cfg[IJ2_CFG_RATE_LSB+:IJ2_CFG_RATE_W]);
      jq_in_data[JOB_BANK] = ret_q[IJ2_DESC_BANK_LSB];
      jq_in_data[JOB_BAND+:2] = ret_q[IJ2_DESC_BAND_LSB+:2];
      jq_in_data[JOB_TILE+:IJ2_TILE_W] = ret_q[IJ2_DESC_TILE_LSB+:IJ2_TILE_W];
      jq_in_data[JOB_SLOT+:8] = ret_q[IJ2_DESC_SLOT_LSB+:IJ2_DESC_SLOT_W];
      jq_in_data[JOB_K+:IJ2_DESC_BLK_W] = ret_q[IJ2_DESC_BLK_LSB+:IJ2_DESC_BLK_W];
    end
  end

  ij2_fifo_vote #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(jq_in_valid),
      .in_ready(jq_in_ready),
      .in_data(jq_in_data),
      .out_valid(job_valid),
      .out_ready(job_ready),
      .out_data(job_data),
      .count(jq_count),
      .err_cor(fifo_cor[2])
  );

  // A failed rewrite leaves the record undefined, so tier-2 must take the block from the list.
  assign void_add  = burst_fail & tag_out_data[TAG_REWRITE];
  assign void_slot = tag_out_data[JOB_SLOT+:IJ2_DESC_SLOT_W];
  assign void_k    = tag_out_data[JOB_K+:IJ2_DESC_BLK_W];
  assign void_zbp  = tag_out_data[JOB_ZBP+:IJ2_DESC_BP_W];

  // one event per failed record write
  assign ev_in_valid = burst_fail;

  always @(*) begin
    ev_in_data = {IJ2_EV_W{1'b0}};
    ev_in_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_PCRD_MERR;
    ev_in_data[IJ2_EV_BAND_LSB+:2] = tag_out_data[JOB_BAND+:2];
    ev_in_data[IJ2_EV_TILE_LSB+:IJ2_TILE_IDX_W] = tag_out_data[JOB_TILE+:IJ2_TILE_IDX_W];
    ev_in_data[IJ2_EV_RES_LSB+:3] = tag_out_data[JOB_RES+:3];
    ev_in_data[IJ2_EV_SB_LSB+:2] = tag_out_data[JOB_SB+:2];
    ev_in_data[IJ2_EV_BLK_LSB+:IJ2_DESC_BLK_W] = tag_out_data[JOB_K+:IJ2_DESC_BLK_W];
    ev_in_data[IJ2_EV_ENG_LSB+:4] = IJ2_EV_ENG_NONE;
    ev_in_data[IJ2_EV_BANK_LSB] = tag_out_data[JOB_BANK];
    ev_in_data[IJ2_EV_DETAIL_LSB+:IJ2_EV_DETAIL_W] = void_lost ? DETAIL_VOID_LOST :
        {22'd0, tag_out_data[TAG_REWRITE]};
  end

  ij2_fifo #(
      .WIDTH(IJ2_EV_W),
      .DEPTH(EV_QUEUE_DEPTH)
  ) u_ev_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ev_in_valid),
      .in_ready(ev_in_ready),
      .in_data(ev_in_data),
      .out_valid(ev_valid),
      .out_ready(ev_ready),
      .out_data(ev_data),
      .count(ev_count),
      .err_cor(fifo_cor[3]),
      .err_unc(ev_fifo_unc)
  );

  // count events lost to a full queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_lost_q <= 16'd0;
    end else if (ev_in_valid && !ev_in_ready && (ev_lost_q != 16'hFFFF)) begin
      ev_lost_q <= ev_lost_q + 1'b1;
    end
  end

  assign out_count = out_count_q;

  // Fields and status this module leaves unused, gathered for the linter.
  wire unused_inputs = &{
    1'b0,
    cfg_glb,
    reenc_data,
    sel_cfg,
    rw_in_ready,
    rw_out_data,
    tag_in_ready,
    tag_out_valid,
    tag_count,
    ev_count,
    beat_layer
  };

  // queue errors to the unit
  assign queue_cor = |fifo_cor;
  assign queue_unc = ev_fifo_unc;

endmodule
