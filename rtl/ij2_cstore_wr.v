// Coefficient store burst writer and block release

`include "ij2_widths.vh"

module ij2_cstore_wr #(
    parameter JOB_W   = 103,
    parameter ROI_W   = 98,
    parameter CTX_W   = 2,
    parameter ENTRY_W = 7,
    parameter NENTRY  = 109
) (
    input wire clk,
    input wire rst_n,

    // segments, omitted blocks and tile ends, in order
    input wire job_valid,
    output wire job_ready,
    input wire [JOB_W-1:0] job_data,
    input wire [ROI_W-1:0] job_roi,

    // segment buffer read port, when the front end leaves it free
    input wire seg_busy,
    output wire seg_rd_en,
    output wire [`IJ2_SEG_ADDR_W-1:0] seg_rd_addr,
    input wire [`IJ2_DATA_W-1:0] seg_rd_data,
    input wire seg_rd_unc,
    output wire seg_rd_done,
    output wire [`IJ2_SB_IDX_W-1:0] seg_rd_sb,
    output wire seg_rd_half,

    // tile context of the entry being released
    output wire [CTX_W-1:0] ctx_id,
    input wire [`IJ2_DESC_W-1:0] ctx_desc,
    input wire ctx_bad,
    output wire ctx_free_valid,
    output wire [CTX_W-1:0] ctx_free_id,

    // descriptors
    output wire cst_desc_valid,
    input wire cst_desc_ready,
    output wire [`IJ2_DESC_W-1:0] cst_desc_data,

    // memory write port
    output wire mem_aw_valid,
    input wire mem_aw_ready,
    output wire [`IJ2_ADDR_W-1:0] mem_aw_addr,
    output wire [`IJ2_LEN_W-1:0] mem_aw_len,
    output wire mem_w_valid,
    input wire mem_w_ready,
    output wire [`IJ2_DATA_W-1:0] mem_w_data,
    output wire [`IJ2_STRB_W-1:0] mem_w_strb,
    output wire mem_w_last,
    input wire mem_b_valid,
    input wire mem_b_err,

    // write-error events
    output wire ev_valid,
    input wire ev_ready,
    output wire [`IJ2_EV_W-1:0] ev_data,
    output wire vote_cor,
    output wire queue_cor,
    output wire queue_unc
);

  `include "ij2_defs.vh"

  localparam JOB_SEGMENT = 2'd0;
  localparam JOB_OMIT = 2'd1;
  localparam JOB_EOT = 2'd2;
  localparam W_DEPTH = 16;
  localparam DONE_DEPTH = 32;

  // size the completion entry
  localparam TAIL_W = JOB_W - 12 - IJ2_ADDR_W;
  localparam DONE_W = 4 + TAIL_W;

  // queue the jobs
  wire job_fifo_valid;
  wire [JOB_W-1:0] job_fifo_data;
  wire head_take;

  // queue error pulses
  wire [5:0] fifo_cor;
  wire [5:0] fifo_unc;

  ij2_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(8),
      .HEAD_REG(1),
      .IN_STAGE(1),
      .SYNDROME_SELECT(1)
  ) u_job_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(job_valid),
      .in_ready(job_ready),
      .in_data(job_data),
      .out_valid(job_fifo_valid),
      .out_ready(head_take),
      .out_data(job_fifo_data),
      .count(),
      .err_cor(fifo_cor[0]),
      .err_unc(fifo_unc[0])
  );

  // Queue each job's bitmap row beside it. The row reaches this queue a cycle before the job
  // reaches its own, and both are taken together, so this queue never holds more words than the
  // job queue and its input stage, and its in_ready is not needed.
  wire [ROI_W-1:0] roi_fifo_data;
  wire unused_roi_in_ready;

  ij2_fifo #(
      .WIDTH(ROI_W),
      .DEPTH(8),
      .HEAD_REG(1),
      .SYNDROME_SELECT(1)
  ) u_roi_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(job_valid),
      .in_ready(unused_roi_in_ready),
      .in_data(job_roi),
      .out_valid(),
      .out_ready(head_take),
      .out_data(roi_fifo_data),
      .count(),
      .err_cor(fifo_cor[1]),
      .err_unc(fifo_unc[1])
  );

  // The job and its bitmap row move together from their queues into a voted head, so the
  // queues' decoders end at flops and the writer starts from the voters. A queue counts a
  // corrected or uncorrectable word as it enters the head.
  localparam HEAD_W = 1 + JOB_W + ROI_W;

  wire job_out_valid;
  wire job_pop;
  wire [JOB_W-1:0] job;
  wire [ROI_W-1:0] roi;
  wire head_err;

  // load the head when it is empty or its job is done
  assign head_take = (!job_out_valid || job_pop) && job_fifo_valid;

  ij2_vote_bit #(
      .WIDTH(HEAD_W)
  ) u_head (
      .clk(clk),
      .rst_n(rst_n),
      .d(head_take ? {1'b1, job_fifo_data, roi_fifo_data} :
          {job_out_valid && !job_pop, job, roi}),
      .q({job_out_valid, job, roi}),
      .err(head_err)
  );

  // split the head
  wire [1:0] job_kind = job[1:0];
  wire [3:0] job_sb = job[5:2];
  wire job_half = job[6];
  wire [3:0] job_beats = job[10:7];
  wire [IJ2_ADDR_W-1:0] job_addr = job[11+:IJ2_ADDR_W];
  wire [TAIL_W-1:0] job_tail = job[JOB_W-1:12+IJ2_ADDR_W];
  wire roi_write = roi[0];
  wire [IJ2_ADDR_W-1:0] roi_addr = roi[1+:IJ2_ADDR_W];
  wire roi_odd_row = roi[1+IJ2_ADDR_W];
  wire [63:0] roi_row = roi[2+IJ2_ADDR_W+:64];

  // track the copy
  wire copy_active_q;
  reg copy_active_d;
  wire [3:0] copy_next_q;
  reg [3:0] copy_next_d;
  wire [3:0] copy_first_q;
  reg [3:0] copy_first_d;
  wire copy_second_q;
  reg copy_second_d;
  wire rd_issued_q;
  reg rd_issued_d;
  wire [1:0] rd_issued_ends_q;
  reg [1:0] rd_issued_ends_d;
  wire rd_pending_q;
  reg rd_pending_d;
  wire [1:0] rd_ends_q;
  reg [1:0] rd_ends_d;
  wire burst_unc_q;
  reg burst_unc_d;

  wire [8:0] to_boundary = 9'd256 - {1'b0, job_addr[11:4]};
  wire [3:0] first_beats = (to_boundary < {5'd0, job_beats}) ? to_boundary[3:0] : job_beats;

  wire [4:0] w_count;
  wire done_ready;
  wire [5:0] done_count;
  wire done_valid;
  wire [DONE_W-1:0] done_entry;
  wire [2:0] aw_count;
  wire [4:0] w_room = W_DEPTH[4:0] - w_count - {4'd0, rd_issued_q} - {4'd0, rd_pending_q};
  wire roi_step_q;
  reg roi_step_d;
  wire copy_seg = job_out_valid && (job_kind == JOB_SEGMENT) && !roi_step_q;

  // The last beat of a burst is read only while its AW and completion entry
  // have room for it and for two bursts closing in the two read cycles ahead.
  // The completion count includes the queue's head word.
  wire next_ends_job = (copy_next_q + 4'd1 == job_beats);
  wire next_ends_first = (copy_next_q + 4'd1 == copy_first_q);
  wire next_closes = next_ends_first || next_ends_job;
  wire close_room = (aw_count < 3'd2) &&
      (done_count < DONE_DEPTH[5:0] - 6'd2);

  assign seg_rd_en = copy_active_q && (copy_next_q != job_beats) && !seg_busy &&
      (w_room > 5'd1) && (!next_closes || close_room);
  assign seg_rd_addr = {job_sb, job_half, copy_next_q[2:0]};

  // Mark burst ends from the flags that each read carries from its issue, so that no compare lies
  // between the job head and the AW and W words.
  wire beat_ends_job = rd_ends_q[1];
  wire beat_last = rd_ends_q[1] || rd_ends_q[0];
  wire burst_closed = rd_pending_q && beat_last;
  wire second_burst = rd_pending_q && beat_ends_job && copy_second_q;
  wire marker = job_out_valid && (job_kind != JOB_SEGMENT);

  // A segment of a tile with ROI ends with a one-beat burst of its bitmap
  // row, sent once the queues have room for it.
  wire copy_end = rd_pending_q && beat_ends_job;
  wire roi_send = roi_step_q && (w_room > 5'd1) && close_room;

  // A job is split only where it would cross a 4 KB page, so its second burst starts at the
  // next page. The page number is incremented instead of adding the first burst's length.
  wire [IJ2_ADDR_W-1:0] next_page_addr = {job_addr[IJ2_ADDR_W-1:12] + 20'd1, 8'd0,
      job_addr[3:0]};

  // queue AW after the last beat
  wire aw_push = burst_closed || roi_send;
  wire [IJ2_ADDR_W-1:0] aw_addr_push = roi_step_q ? roi_addr : second_burst ? next_page_addr :
      job_addr;
  wire [3:0] aw_len_push = roi_step_q ? 4'd0 : second_burst ? job_beats - copy_first_q - 4'd1 :
      copy_first_q - 4'd1;
  wire done_push = aw_push || (marker && !copy_active_q);
  wire burst_unc = !roi_step_q && (burst_unc_q || (rd_pending_q && seg_rd_unc));
  wire done_final = marker || (job[11+IJ2_ADDR_W] && (roi_step_q ||
      (!roi_write && beat_ends_job)));

  assign job_pop = (copy_end && !roi_write) || roi_send || (marker && !copy_active_q && done_ready);
  assign seg_rd_done = copy_end;
  assign seg_rd_sb = job_sb;
  assign seg_rd_half = job_half;

  always @(*) begin
    copy_active_d = copy_active_q;
    copy_next_d = copy_next_q;
    copy_first_d = copy_first_q;
    copy_second_d = copy_second_q;
    rd_issued_d = rd_issued_q;
    rd_issued_ends_d = rd_issued_ends_q;
    rd_pending_d = rd_pending_q;
    rd_ends_d = rd_ends_q;
    burst_unc_d = burst_unc_q;
    roi_step_d = roi_step_q;
    if (copy_end && roi_write) begin
      roi_step_d = 1'b1;
    end else if (roi_send) begin
      roi_step_d = 1'b0;
    end
    rd_issued_d = seg_rd_en;
    rd_pending_d = rd_issued_q;
    rd_ends_d = rd_issued_ends_q;
    if (seg_rd_en) begin
      rd_issued_ends_d = {next_ends_job, next_ends_first};
      copy_next_d = copy_next_q + 4'd1;
    end
    if (aw_push) begin
      burst_unc_d = 1'b0;
    end else if (rd_pending_q && seg_rd_unc) begin
      burst_unc_d = 1'b1;
    end
    if (copy_end) begin
      copy_active_d = 1'b0;
    end else if (!copy_active_q && copy_seg) begin
      copy_active_d = 1'b1;
      copy_next_d   = 4'd0;
      copy_first_d  = first_beats;
      copy_second_d = (first_beats != job_beats);
    end
  end

  localparam COPY_W = 18;
  wire copy_err;

  ij2_vote_bit #(
      .WIDTH(COPY_W),
      .RESET_VALUE({1'b0, 4'd0, 4'd0, 1'b0, 1'b0, 2'd0, 1'b0, 2'd0, 1'b0, 1'b0})
  ) u_copy (
      .clk(clk),
      .rst_n(rst_n),
      .d({
        copy_active_d,
        copy_next_d,
        copy_first_d,
        copy_second_d,
        rd_issued_d,
        rd_issued_ends_d,
        rd_pending_d,
        rd_ends_d,
        burst_unc_d,
        roi_step_d
      }),
      .q({
        copy_active_q,
        copy_next_q,
        copy_first_q,
        copy_second_q,
        rd_issued_q,
        rd_issued_ends_q,
        rd_pending_q,
        rd_ends_q,
        burst_unc_q,
        roi_step_q
      }),
      .err(copy_err)
  );

  // queue the W beats
  wire w_out_valid;
  wire w_out_last;
  wire [1:0] w_out_half;
  wire [IJ2_DATA_W-1:0] w_out_data;
  wire [1:0] roi_half = roi_odd_row ? 2'b10 : 2'b01;

  ij2_fifo #(
      .WIDTH(IJ2_DATA_W + 3),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rd_pending_q || roi_send),
      .in_ready(),
      .in_data(roi_send ? {roi_half, 1'b1, roi_row, roi_row} : {2'b11, beat_last, seg_rd_data}),
      .out_valid(w_out_valid),
      .out_ready(mem_w_valid && mem_w_ready),
      .out_data({w_out_half, w_out_last, w_out_data}),
      .count(w_count),
      .err_cor(fifo_cor[2]),
      .err_unc(fifo_unc[2])
  );

  // send AW ahead of W
  wire aw_out_valid;
  wire [IJ2_ADDR_W+3:0] aw_out;
  wire [4:0] aw_ahead_q;
  reg [4:0] aw_ahead_d;

  // The AW word is registered ahead of the queue's encoder, so the address sum and the check bits
  // take a cycle each. The count includes the staged word.
  ij2_fifo #(
      .WIDTH(IJ2_ADDR_W + 4),
      .DEPTH(4),
      .IN_STAGE(1)
  ) u_aw_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_push),
      .in_ready(),
      .in_data({aw_len_push, aw_addr_push}),
      .out_valid(aw_out_valid),
      .out_ready(mem_aw_ready),
      .out_data(aw_out),
      .count(aw_count),
      .err_cor(fifo_cor[3]),
      .err_unc(fifo_unc[3])
  );

  wire aw_fire = aw_out_valid && mem_aw_ready;
  wire w_burst_end = mem_w_valid && mem_w_ready && w_out_last;

  always @(*) begin
    aw_ahead_d = aw_ahead_q;
    aw_ahead_d = aw_ahead_q + {4'd0, aw_fire} - {4'd0, w_burst_end};
  end

  localparam AW_AHEAD_W = 5;
  wire aw_ahead_err;

  ij2_vote_bit #(
      .WIDTH(AW_AHEAD_W),
      .RESET_VALUE({5'd0})
  ) u_aw_ahead (
      .clk(clk),
      .rst_n(rst_n),
      .d({aw_ahead_d}),
      .q({aw_ahead_q}),
      .err(aw_ahead_err)
  );

  assign mem_aw_valid = aw_out_valid;
  assign mem_aw_addr  = aw_out[IJ2_ADDR_W-1:0];
  assign mem_aw_len   = aw_out[IJ2_ADDR_W+:4];
  assign mem_w_valid  = w_out_valid && (aw_ahead_q != 5'd0);
  assign mem_w_data   = w_out_data;
  assign mem_w_strb   = {{(IJ2_STRB_W / 2) {w_out_half[1]}}, {(IJ2_STRB_W / 2) {w_out_half[0]}}};
  assign mem_w_last   = w_out_last;

  wire done_pop;

  // Record completions in order. The queue keeps its head as a code word and decodes it for the
  // release logic.
  ij2_fifo #(
      .WIDTH(DONE_W),
      .DEPTH(DONE_DEPTH),
      .HEAD_REG(1),
      .SYNDROME_SELECT(1)
  ) u_done_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(done_push),
      .in_ready(done_ready),
      .in_data({burst_unc, job_tail, done_final, job_kind}),
      .out_valid(done_valid),
      .out_ready(done_pop),
      .out_data(done_entry),
      .count(done_count),
      .err_cor(fifo_cor[4]),
      .err_unc(fifo_unc[4])
  );

  // take every write response
  wire resp_valid;
  wire resp_err;
  wire resp_pop;

  ij2_fifo #(
      .WIDTH(1),
      .DEPTH(DONE_DEPTH)
  ) u_resp_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(mem_b_valid),
      .in_ready(),
      .in_data(mem_b_err),
      .out_valid(resp_valid),
      .out_ready(resp_pop),
      .out_data(resp_err),
      .count(),
      .err_cor(fifo_cor[5]),
      .err_unc(fifo_unc[5])
  );

  // release blocks and markers
  wire [1:0] done_kind = done_entry[1:0];
  wire done_last = done_entry[2];
  wire [CTX_W-1:0] done_ctx = done_entry[3+:CTX_W];
  wire [2:0] done_res = done_entry[3+CTX_W+:3];
  wire [1:0] done_sb = done_entry[6+CTX_W+:2];
  wire [10:0] done_k = done_entry[8+CTX_W+:11];
  wire [6:0] done_bw = done_entry[19+CTX_W+:7];
  wire [6:0] done_bh = done_entry[26+CTX_W+:7];
  wire [4:0] done_mb = done_entry[33+CTX_W+:5];
  wire [IJ2_MAG_W-1:0] done_max = done_entry[38+CTX_W+:IJ2_MAG_W];
  wire [ENTRY_W-1:0] done_col = done_entry[38+CTX_W+IJ2_MAG_W+:ENTRY_W];
  wire [IJ2_MAG_W-1:0] done_in_max = done_entry[38+CTX_W+IJ2_MAG_W+ENTRY_W+:IJ2_MAG_W];
  wire done_any = done_entry[38+CTX_W+2*IJ2_MAG_W+ENTRY_W];
  wire done_all = done_entry[39+CTX_W+2*IJ2_MAG_W+ENTRY_W];
  wire [4:0] done_shift = done_entry[40+CTX_W+2*IJ2_MAG_W+ENTRY_W+:5];
  wire done_unc = done_entry[DONE_W-1];
  wire done_sum_unc = done_entry[DONE_W-2];

  wire [NENTRY-1:0] err_q;
  reg [NENTRY-1:0] err_d;
  wire [NENTRY-1:0] unc_q;
  reg [NENTRY-1:0] unc_d;
  wire [NENTRY-1:0] sum_q;
  reg [NENTRY-1:0] sum_d;
  wire desc_valid_q;
  reg desc_valid_d;
  wire [IJ2_DESC_W-1:0] desc_q;
  reg [IJ2_DESC_W-1:0] desc_d;
  wire out_free = !desc_valid_q || cst_desc_ready;
  wire is_burst = (done_kind == JOB_SEGMENT);
  wire ev_free;
  wire release_now = done_valid && out_free && (!is_burst || resp_valid) &&
      (!is_burst || !done_last || ev_free);
  wire block_sum_unc = done_sum_unc || sum_q[done_col];
  wire block_unc = done_unc || unc_q[done_col] || block_sum_unc;
  wire block_err = resp_err || err_q[done_col] || block_unc || ctx_bad;
  wire emit = release_now && done_last;

  assign done_pop = release_now;
  assign resp_pop = release_now && is_burst;
  assign ctx_id = done_ctx;
  assign ctx_free_valid = release_now && (done_kind == JOB_EOT);
  assign ctx_free_id = done_ctx;

  // count bits of the largest magnitudes
  reg [4:0] max_bits;
  reg [4:0] in_bits;
  integer bit_index;

  always @(*) begin
    max_bits = 5'd0;
    in_bits  = 5'd0;
    for (bit_index = 0; bit_index < IJ2_MAG_W; bit_index = bit_index + 1) begin
      if (done_max[bit_index]) begin
        max_bits = bit_index[4:0] + 5'd1;
      end
      if (done_in_max[bit_index]) begin
        in_bits = bit_index[4:0] + 5'd1;
      end
    end
  end

  // Region coefficients count with the shift. With ROI on, every block of
  // the tile codes in Mb + s planes, as the RGN marker tells the decoder.
  wire [5:0] in_top = (in_bits == 5'd0) ? 6'd0 : {1'b0, in_bits} + {1'b0, done_shift};
  wire [5:0] top_bits = (in_top > {1'b0, max_bits}) ? in_top : {1'b0, max_bits};
  wire [4:0] block_mb = done_mb + done_shift;
  wire [4:0] block_zbp = ({1'b0, block_mb} > top_bits) ? block_mb - top_bits[4:0] : 5'd0;
  wire [1:0] block_roi = !done_any ? IJ2_ROI_NONE : done_all ? IJ2_ROI_ALL : IJ2_ROI_MAP;

  reg [IJ2_DESC_W-1:0] desc_next;

  always @(*) begin
    desc_next = ctx_desc;
    if (done_kind != JOB_EOT) begin
      desc_next[IJ2_DESC_RES_LSB+:3] = done_res;
      desc_next[IJ2_DESC_SB_LSB+:2] = done_sb;
      desc_next[IJ2_DESC_BLK_LSB+:IJ2_DESC_BLK_W] = done_k;
      desc_next[IJ2_DESC_WIDTH_LSB+:IJ2_DESC_DIM_W] = done_bw;
      desc_next[IJ2_DESC_HEIGHT_LSB+:IJ2_DESC_DIM_W] = done_bh;
      desc_next[IJ2_DESC_MB_LSB+:IJ2_DESC_BP_W] = block_mb;
      desc_next[IJ2_DESC_ZBP_LSB+:IJ2_DESC_BP_W] = (done_kind == JOB_OMIT) ? block_mb : block_zbp;
      desc_next[IJ2_DESC_ROI_LSB+:2] = (done_kind == JOB_OMIT) ? IJ2_ROI_NONE : block_roi;
      desc_next[IJ2_DESC_WRERR_LSB] = is_burst && block_err;
      desc_next[IJ2_DESC_OMIT_LSB] = (done_kind == JOB_OMIT);
    end else begin
      desc_next[IJ2_DESC_KIND_LSB] = IJ2_KIND_EOT;
    end
  end

  always @(*) begin
    err_d = err_q;
    unc_d = unc_q;
    sum_d = sum_q;
    desc_valid_d = desc_valid_q;
    desc_d = desc_q;
    if (desc_valid_q && cst_desc_ready) begin
      desc_valid_d = 1'b0;
    end
    if (release_now && is_burst) begin
      err_d[done_col] = done_last ? 1'b0 : block_err;
      unc_d[done_col] = done_last ? 1'b0 : block_unc;
      sum_d[done_col] = done_last ? 1'b0 : block_sum_unc;
    end
    if (emit) begin
      desc_valid_d = 1'b1;
      desc_d = desc_next;
    end
  end

  localparam RELEASE_W = 3 * NENTRY + IJ2_DESC_W + 1;
  wire release_err;

  ij2_vote_bit #(
      .WIDTH(RELEASE_W),
      .RESET_VALUE({{(3 * NENTRY) {1'b0}}, 1'b0, {IJ2_DESC_W{1'b0}}})
  ) u_release (
      .clk(clk),
      .rst_n(rst_n),
      .d({err_d, unc_d, sum_d, desc_valid_d, desc_d}),
      .q({err_q, unc_q, sum_q, desc_valid_q, desc_q}),
      .err(release_err)
  );

  assign cst_desc_valid = desc_valid_q;
  assign cst_desc_data  = desc_q;

  // hold one event per failed block
  reg ev_valid_q;
  reg [IJ2_EV_W-1:0] ev_data_q;

  assign ev_free = !ev_valid_q || ev_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_q <= 1'b0;
      ev_data_q  <= {IJ2_EV_W{1'b0}};
    end else begin
      if (ev_valid_q && ev_ready) begin
        ev_valid_q <= 1'b0;
      end
      if (emit && is_burst && block_err) begin
        ev_valid_q <= 1'b1;
        ev_data_q <= {
          ctx_bad ? IJ2_EVC_CST_VOTE : block_sum_unc ? IJ2_EVC_SUM_UNC :
              block_unc ? IJ2_EVC_SEG_UNC : IJ2_EVC_COEF_WERR,
          ctx_desc[IJ2_DESC_BAND_LSB+:2],
          ctx_desc[IJ2_DESC_TILE_LSB+IJ2_TILE_IDX_LSB+:IJ2_TILE_IDX_W],
          done_res,
          done_sb,
          done_k,
          IJ2_EV_ENG_NONE,
          ctx_desc[IJ2_DESC_BANK_LSB],
          23'd0
        };
      end
    end
  end

  assign ev_valid = ev_valid_q;
  assign ev_data  = ev_data_q;

  assign vote_cor = head_err | copy_err | aw_ahead_err | release_err;

  // queue errors to the unit
  assign queue_cor = |fifo_cor;
  assign queue_unc = |fifo_unc;

endmodule
