// Block job dispatcher

module ij2_disp #(
    parameter FRAME_W = 1890,
    parameter GLB_W = 336,
    parameter LOG_OMITTED = 0
) (
    input wire clk,
    input wire rst_n,

    // configuration
    input wire [FRAME_W-1:0] cfg_frame,
    input wire [  GLB_W-1:0] cfg_glb,

    // descriptors and end-of-tile tokens
    input  wire        cst_desc_valid,
    output wire        cst_desc_ready,
    input  wire [79:0] cst_desc_data,

    // engines
    output wire [  7:0] disp_job_valid,
    input  wire [  7:0] eng_job_ready,
    output wire [703:0] disp_job_data,
    input  wire [  7:0] eng_res_valid,
    input  wire [551:0] eng_res_data,
    input  wire [  7:0] eng_start_valid,
    input  wire [ 47:0] eng_start_id,
    output wire [  7:0] disp_kill_valid,
    output wire [ 47:0] disp_kill_id,

    // retire the head entry
    output wire         disp_ret_valid,
    input  wire         disp_ret_ready,
    output wire [139:0] disp_ret_data,

    // re-encode requests
    input  wire        cs_reenc_valid,
    output wire        cs_reenc_ready,
    input  wire [79:0] cs_reenc_data,
    output reg         disp_reenc_done,

    // fences
    input  wire       regs_fence_clear,
    output wire [7:0] disp_fenced,

    // events
    output wire        ev_valid,
    input  wire        ev_ready,
    output wire [63:0] ev_data,
    output wire [ 5:0] cor,

    // corrected voted copies of the memory arbiter
    input wire mem_vote_err
);

  `include "ij2_defs.vh"

  localparam NSLOT = 2 * IJ2_NENG;
  localparam RETRY_W = IJ2_NENG + IJ2_JOB_W;
  localparam ROB_W = IJ2_DESC_W + 1;
  localparam RES_PAY_W = IJ2_RES_TRY_LSB - IJ2_RES_NPASS_LSB;
  localparam FENCE_W = 10;
  localparam RESULT_CODE_W = RES_PAY_W + 9;
  localparam [4:0] INFLIGHT_MAX = NSLOT;

  // read the settings
  wire [31:0] wdog_base;
  wire [15:0] wdog_bp;
  wire [ 7:0] fence_win;

  assign wdog_base = cfg_glb[IJ2_GLB_WDOG_BASE_LSB+:32];
  assign wdog_bp   = cfg_glb[IJ2_GLB_WDOG_BP_LSB+:16];
  assign fence_win = cfg_glb[IJ2_GLB_FENCE_WIN_LSB+:8];

  // queue the inputs
  wire new_valid;
  wire new_pop;
  wire [IJ2_DESC_W-1:0] new_desc;
  wire reenc_valid;
  wire reenc_pop;
  wire [IJ2_DESC_W-1:0] reenc_desc;
  wire retry_valid;
  wire retry_pop;
  wire [RETRY_W-1:0] retry_entry;
  wire retry_push;
  wire retry_in_ready;
  wire [RETRY_W-1:0] retry_push_entry;

  ij2_fifo #(
      .WIDTH(IJ2_DESC_W),
      .DEPTH(4)
  ) u_new_q (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cst_desc_valid),
      .in_ready(cst_desc_ready),
      .in_data(cst_desc_data),
      .out_valid(new_valid),
      .out_ready(new_pop),
      .out_data(new_desc),
      .count()
  );

  ij2_fifo #(
      .WIDTH(IJ2_DESC_W),
      .DEPTH(2)
  ) u_reenc_q (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cs_reenc_valid),
      .in_ready(cs_reenc_ready),
      .in_data(cs_reenc_data),
      .out_valid(reenc_valid),
      .out_ready(reenc_pop),
      .out_data(reenc_desc),
      .count()
  );

  ij2_fifo #(
      .WIDTH(RETRY_W),
      .DEPTH(NSLOT)
  ) u_retry_q (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(retry_push),
      .in_ready(retry_in_ready),
      .in_data(retry_push_entry),
      .out_valid(retry_valid),
      .out_ready(retry_pop),
      .out_data(retry_entry),
      .count()
  );

  // keep the engine slots
  wire [NSLOT-1:0] slot_busy;
  wire slot_wr_valid;
  wire [3:0] slot_wr_index;
  wire [IJ2_JOB_W-1:0] slot_wr_job;
  wire [IJ2_NENG-1:0] slot_wr_avoid;
  wire done_valid;
  wire done_ready;
  wire [2:0] done_eng;
  wire [IJ2_JOB_W-1:0] done_job;
  wire [IJ2_NENG-1:0] done_avoid;
  wire [1:0] done_status;
  wire done_killed;
  wire [RES_PAY_W-1:0] done_result;
  wire [NSLOT-1:0] slot_vote_err;

  ij2_disp_slots u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .wdog_base(wdog_base),
      .wdog_bp(wdog_bp),
      .wr_valid(slot_wr_valid),
      .wr_slot(slot_wr_index),
      .wr_job(slot_wr_job),
      .wr_avoid(slot_wr_avoid),
      .slot_busy(slot_busy),
      .eng_res_valid(eng_res_valid),
      .eng_res_data(eng_res_data),
      .eng_start_valid(eng_start_valid),
      .eng_start_id(eng_start_id),
      .disp_kill_valid(disp_kill_valid),
      .disp_kill_id(disp_kill_id),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done_eng(done_eng),
      .done_job(done_job),
      .done_avoid(done_avoid),
      .done_status(done_status),
      .done_killed(done_killed),
      .done_result(done_result),
      .vote_err(slot_vote_err)
  );

  // vote the fence tables
  wire [FENCE_W-1:0] fence_q[0:IJ2_NENG-1];
  reg [FENCE_W-1:0] fence_d[0:IJ2_NENG-1];
  reg [IJ2_NENG-1:0] fence_we;
  wire [IJ2_NENG-1:0] fence_err_cor;
  wire [IJ2_NENG-1:0] fence_err_unc;
  wire [IJ2_NENG-1:0] fence_unc_new;
  reg [IJ2_NENG-1:0] fence_unc_seen_q;
  wire [IJ2_NENG-1:0] fenced;

  genvar eng_index;
  generate
    for (eng_index = 0; eng_index < IJ2_NENG; eng_index = eng_index + 1) begin : g_fence
      ij2_vote_word #(
          .WIDTH(FENCE_W),
          .RESET_VALUE({FENCE_W{1'b0}})
      ) u_fence (
          .clk(clk),
          .rst_n(rst_n),
          .we(fence_we[eng_index]),
          .d(fence_d[eng_index]),
          .q(fence_q[eng_index]),
          .err_cor(fence_err_cor[eng_index]),
          .err_unc(fence_err_unc[eng_index])
      );
      assign fenced[eng_index] = fence_q[eng_index][9];
    end
  endgenerate

  // A word without majority is cleared, and its error is reported one cycle late, so the flag
  // of the cycle after the clear is ignored.
  assign fence_unc_new = fence_err_unc & ~fence_unc_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_unc_seen_q <= {IJ2_NENG{1'b0}};
    end else begin
      fence_unc_seen_q <= fence_unc_new;
    end
  end

  assign disp_fenced = fenced;

  // find engines that can take a job
  reg [IJ2_NENG-1:0] eng_has_room;
  reg [IJ2_NENG-1:0] eng_idle;
  wire [IJ2_NENG-1:0] base_ok;
  wire [IJ2_NENG-1:0] retry_avoid;
  wire [IJ2_NENG-1:0] retry_unavoided;
  wire [IJ2_NENG-1:0] retry_allowed;
  wire [IJ2_NENG-1:0] elig_new;
  wire [IJ2_NENG-1:0] elig_retry;

  integer room_index;
  always @* begin
    for (room_index = 0; room_index < IJ2_NENG; room_index = room_index + 1) begin
      eng_has_room[room_index] = ~(slot_busy[2*room_index] & slot_busy[2*room_index+1]);
      eng_idle[room_index] = ~(slot_busy[2*room_index] | slot_busy[2*room_index+1]);
    end
  end

  assign retry_avoid = retry_entry[IJ2_JOB_W+:IJ2_NENG];
  assign base_ok = ~fenced & eng_has_room & eng_job_ready;
  assign retry_unavoided = ~fenced & ~retry_avoid;
  assign retry_allowed = (|retry_unavoided) ? retry_unavoided : ~fenced;
  assign elig_new = base_ok;
  assign elig_retry = base_ok & retry_allowed;

  // prefer idle engines, then the lowest index
  function [2:0] pick_engine;
    input [IJ2_NENG-1:0] elig;
    input [IJ2_NENG-1:0] idle;
    reg [IJ2_NENG-1:0] pool;
    integer index;
    begin
      pool = ((elig & idle) != {IJ2_NENG{1'b0}}) ? (elig & idle) : elig;
      pick_engine = 3'd0;
      for (index = IJ2_NENG - 1; index >= 0; index = index - 1) begin
        if (pool[index]) begin
          pick_engine = index[2:0];
        end
      end
    end
  endfunction

  wire [2:0] pick_new;
  wire [2:0] pick_retry;
  assign pick_new   = pick_engine(elig_new, eng_idle);
  assign pick_retry = pick_engine(elig_retry, eng_idle);

  // choose the item to dispatch
  wire out_valid_q;
  wire [2:0] out_eng_q;
  reg out_valid_d;
  reg [2:0] out_eng_d;
  reg [IJ2_JOB_W-1:0] out_job_q;
  wire [4:0] inflight_q;
  reg [4:0] inflight_d;
  wire [IJ2_JOBID_W-1:0] rob_tail_q;
  wire out_free;
  wire rob_room;
  wire inflight_ok;
  wire new_is_block;
  wire new_flagged;
  wire omit_event;
  wire omit_hold_free;
  wire take_reenc;
  wire take_retry;
  wire take_new_block;
  wire take_new_direct;
  wire dispatch;
  wire allocate;
  wire [2:0] disp_eng;
  wire [IJ2_JOB_W-1:0] disp_job;
  wire [IJ2_NENG-1:0] disp_avoid;
  wire [IJ2_DESC_W-1:0] alloc_desc;
  wire alloc_reenc;
  wire alloc_complete;
  wire rob_in_ready;

  assign out_free = ~out_valid_q | eng_job_ready[out_eng_q];
  assign rob_room = rob_in_ready;
  assign inflight_ok = (inflight_q < INFLIGHT_MAX);
  assign new_is_block = (new_desc[IJ2_DESC_KIND_LSB] == IJ2_KIND_BLOCK);
  assign new_flagged = new_desc[IJ2_DESC_WRERR_LSB] | new_desc[IJ2_DESC_OMIT_LSB];
  assign omit_event = (LOG_OMITTED != 0) & new_is_block & new_desc[IJ2_DESC_OMIT_LSB] &
      ~new_desc[IJ2_DESC_WRERR_LSB];

  // hold the descriptor queue, never the retries, behind a waiting re-encode
  assign take_reenc = reenc_valid & rob_room & inflight_ok & out_free & (|elig_new);
  assign take_retry = ~take_reenc & retry_valid & out_free & (|elig_retry);
  assign take_new_block = ~reenc_valid & ~take_retry & new_valid & new_is_block & ~new_flagged &
      rob_room & inflight_ok & out_free & (|elig_new);
  assign take_new_direct = ~reenc_valid & ~take_retry & new_valid &
      (~new_is_block | new_flagged) & rob_room & (~omit_event | omit_hold_free);

  assign dispatch = take_reenc | take_retry | take_new_block;
  assign allocate = take_reenc | take_new_block | take_new_direct;
  assign reenc_pop = take_reenc;
  assign retry_pop = take_retry;
  assign new_pop = take_new_block | take_new_direct;

  assign disp_eng = take_retry ? pick_retry : pick_new;
  assign alloc_desc = take_reenc ? reenc_desc : new_desc;
  assign alloc_reenc = take_reenc;
  assign alloc_complete = take_new_direct;
  assign disp_job = take_retry ? retry_entry[IJ2_JOB_W-1:0] : {2'd0, rob_tail_q, alloc_desc};
  assign disp_avoid = take_retry ? retry_avoid : {IJ2_NENG{1'b0}};

  assign slot_wr_valid = dispatch;
  assign slot_wr_index = {disp_eng, slot_busy[2*disp_eng]};
  assign slot_wr_job = disp_job;
  assign slot_wr_avoid = disp_avoid;

  // present the job to one engine at a time
  always @* begin
    out_valid_d = out_valid_q;
    out_eng_d   = out_eng_q;
    if (dispatch) begin
      out_valid_d = 1'b1;
      out_eng_d   = disp_eng;
    end else if (out_free) begin
      out_valid_d = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (dispatch) begin
      out_job_q <= disp_job;
    end
  end

  genvar job_lane;
  generate
    for (job_lane = 0; job_lane < IJ2_NENG; job_lane = job_lane + 1) begin : g_job
      assign disp_job_valid[job_lane] = out_valid_q & (out_eng_q == job_lane);
      assign disp_job_data[job_lane*IJ2_JOB_W+:IJ2_JOB_W] = out_job_q;
    end
  endgenerate

  // apply outcomes
  wire c2_counted;
  wire c2_failed;
  wire c2_final;
  wire c2_finish;
  wire [1:0] c2_try;
  wire [IJ2_JOBID_W-1:0] c2_id;
  wire c2_fences;
  wire [IJ2_NENG-1:0] c2_new_avoid;
  reg [3:0] unfenced_count;
  wire [FENCE_W-1:0] c2_fence_word;
  wire hold_wdog_free;
  wire hold_limit_free;
  wire hold_fence_free;
  wire c2_apply;

  integer count_index;
  always @* begin
    unfenced_count = 4'd0;
    for (count_index = 0; count_index < IJ2_NENG; count_index = count_index + 1) begin
      unfenced_count = unfenced_count + {3'd0, ~fenced[count_index]};
    end
  end

  assign c2_try = done_job[IJ2_JOB_TRY_LSB+:2];
  assign c2_id = done_job[IJ2_JOB_ID_LSB+:IJ2_JOBID_W];
  assign c2_counted = (done_status == IJ2_ST_FAULT);
  assign c2_failed = (done_status == IJ2_ST_FAULT) | (done_status == IJ2_ST_CWERR);
  assign c2_final = c2_failed & (c2_try == 2'd2);
  assign c2_finish = ~c2_failed | c2_final;
  assign c2_fence_word = fence_q[done_eng];
  assign c2_fences = c2_counted & ~c2_fence_word[9] & c2_fence_word[8] &
      (c2_fence_word[7:0] < fence_win) & (unfenced_count > 4'd1);
  assign c2_new_avoid = done_avoid | ({{(IJ2_NENG - 1) {1'b0}}, c2_counted} << done_eng);

  assign c2_apply = done_valid & (~done_killed | hold_wdog_free) & (~c2_final | hold_limit_free) &
      (~c2_fences | hold_fence_free);
  assign done_ready = c2_apply;

  // rely on the in-flight limit to keep the retry queue from filling
  wire unused_retry_ready;
  assign unused_retry_ready = retry_in_ready;
  assign retry_push = c2_apply & c2_failed & ~c2_final;
  assign retry_push_entry = {
    c2_new_avoid, c2_try + 2'd1, done_job[IJ2_JOB_ID_LSB+:IJ2_JOBID_W], done_job[IJ2_DESC_W-1:0]
  };

  // update the fence tables: clear, then fault, then dispatch
  integer eng;
  always @* begin
    for (eng = 0; eng < IJ2_NENG; eng = eng + 1) begin
      fence_d[eng]  = fence_q[eng];
      fence_we[eng] = 1'b0;
      if (regs_fence_clear || fence_unc_new[eng]) begin
        fence_d[eng]  = {FENCE_W{1'b0}};
        fence_we[eng] = 1'b1;
      end else if (c2_apply && c2_counted && done_eng == eng[2:0]) begin
        fence_we[eng] = ~fence_q[eng][9];
        if (c2_fences) begin
          fence_d[eng] = {1'b1, 1'b0, 8'd0};
        end else begin
          fence_d[eng] = {1'b0, 1'b1, 8'd0};
        end
      end else if (dispatch && disp_eng == eng[2:0] && fence_q[eng][8] &&
                   fence_q[eng][7:0] != 8'hFF) begin
        fence_d[eng]  = {fence_q[eng][9:8], fence_q[eng][7:0] + 8'd1};
        fence_we[eng] = 1'b1;
      end
    end
  end

  // count jobs out on engines or in the retry queue
  always @* begin
    case ({
      take_reenc | take_new_block, c2_apply & c2_finish
    })
      2'b10:   inflight_d = inflight_q + 5'd1;
      2'b01:   inflight_d = inflight_q - 5'd1;
      default: inflight_d = inflight_q;
    endcase
  end

  // store reorder buffer entries
  wire rob_out_valid;
  wire rob_pop;
  wire [ROB_W-1:0] rob_head_entry;
  wire [IJ2_JOBID_W-1:0] rob_head_q;
  wire [IJ2_ROB_DEPTH-1:0] complete_q;
  reg [IJ2_JOBID_W-1:0] rob_tail_d;
  reg [IJ2_JOBID_W-1:0] rob_head_d;
  reg [IJ2_ROB_DEPTH-1:0] complete_d;
  wire rob_head_unc;
  wire rob_err_cor;
  wire rob_vote_err;
  reg [RES_PAY_W:0] result_q[0:IJ2_ROB_DEPTH-1];
  reg [RESULT_CODE_W-RES_PAY_W-2:0] result_check_q[0:IJ2_ROB_DEPTH-1];
  reg [RES_PAY_W:0] result_word;
  wire [RESULT_CODE_W-1:0] result_code;

  ij2_disp_rob u_rob (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(allocate),
      .in_ready(rob_in_ready),
      .in_data({alloc_reenc, alloc_desc}),
      .out_valid(rob_out_valid),
      .out_ready(rob_pop),
      .out_data(rob_head_entry),
      .out_unc(rob_head_unc),
      .err_cor(rob_err_cor),
      .vote_err(rob_vote_err)
  );

  always @* begin
    rob_tail_d = rob_tail_q;
    rob_head_d = rob_head_q;
    complete_d = complete_q;
    if (allocate) begin
      rob_tail_d = rob_tail_q + 1'b1;
      complete_d[rob_tail_q] = alloc_complete;
    end
    if (c2_apply && c2_finish) begin
      complete_d[c2_id] = 1'b1;
    end
    if (rob_pop) begin
      rob_head_d = rob_head_q + 1'b1;
    end
  end

  // record the outcome with check bits: zero flag and engine result
  always @* begin
    if (done_status == IJ2_ST_DONE) begin
      result_word = {1'b0, done_result};
    end else begin
      result_word = {1'b1, {RES_PAY_W{1'b0}}};
    end
  end

  ij2_secded_enc #(
      .DATA_W(RES_PAY_W + 1)
  ) u_result_enc (
      .data(result_word),
      .code(result_code)
  );

  // Keep the check bits in an array of their own, because synthesis maps a flop array over
  // 4,096 bits to a RAM macro, and the outcome store is written and read in the same cycle.
  always @(posedge clk) begin
    if (c2_apply && c2_finish) begin
      result_q[c2_id] <= result_code[RES_PAY_W:0];
      result_check_q[c2_id] <= result_code[RESULT_CODE_W-1:RES_PAY_W+1];
    end
  end

  // retire the head entry
  wire ret_valid_q;
  wire ret_reenc_q;
  reg ret_valid_d;
  reg ret_reenc_d;
  reg [IJ2_RET_W-1:0] ret_data_q;
  wire ret_free;
  wire [IJ2_DESC_W-1:0] head_desc;
  wire head_block;
  wire head_flagged;
  wire [RES_PAY_W:0] head_result;
  wire head_zero;
  wire head_result_cor;
  wire head_result_unc;
  wire head_coded;
  wire head_unc;
  wire rob_hold_free;

  assign ret_free = ~ret_valid_q | disp_ret_ready;
  assign head_desc = rob_head_entry[IJ2_DESC_W-1:0];
  assign head_block = (head_desc[IJ2_DESC_KIND_LSB] == IJ2_KIND_BLOCK);
  assign head_flagged = head_desc[IJ2_DESC_WRERR_LSB] | head_desc[IJ2_DESC_OMIT_LSB];

  ij2_secded_dec #(
      .DATA_W(RES_PAY_W + 1)
  ) u_result_dec (
      .code   ({result_check_q[rob_head_q], result_q[rob_head_q]}),
      .data   (head_result),
      .err_cor(head_result_cor),
      .err_unc(head_result_unc)
  );

  // An entry that cannot be read retires with zero passes and is logged.
  assign head_coded = head_block & ~head_flagged;
  assign head_unc = rob_head_unc | (head_coded & head_result_unc);
  assign rob_pop = ret_free & rob_out_valid & complete_q[rob_head_q] & (~head_unc | rob_hold_free);
  assign head_zero = head_block & (head_flagged | head_result[RES_PAY_W] | head_unc);

  always @* begin
    ret_valid_d = ret_valid_q;
    ret_reenc_d = ret_reenc_q;
    if (rob_pop) begin
      ret_valid_d = 1'b1;
      ret_reenc_d = rob_head_entry[IJ2_DESC_W];
    end else if (disp_ret_ready) begin
      ret_valid_d = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_reenc_done <= 1'b0;
    end else begin
      disp_reenc_done <= ret_valid_q & disp_ret_ready & ret_reenc_q;
    end
  end

  // vote the control state that orders jobs and retirements
  localparam CTL_W = 5 + 2 * IJ2_JOBID_W + IJ2_ROB_DEPTH + 6;
  wire [CTL_W-1:0] ctl_q;
  wire ctl_err;

  ij2_vote_bit #(
      .WIDTH(CTL_W)
  ) u_ctl (
      .clk(clk),
      .rst_n(rst_n),
      .d({inflight_d, rob_tail_d, rob_head_d, complete_d, out_valid_d, out_eng_d, ret_valid_d,
          ret_reenc_d}),
      .q(ctl_q),
      .err(ctl_err)
  );

  assign {inflight_q, rob_tail_q, rob_head_q, complete_q, out_valid_q, out_eng_q, ret_valid_q,
          ret_reenc_q} = ctl_q;

  always @(posedge clk) begin
    if (rob_pop) begin
      ret_data_q[IJ2_DESC_W-1:0] <= head_desc;
      ret_data_q[IJ2_RET_ZERO_LSB] <= head_zero;
      ret_data_q[IJ2_RET_W-1:IJ2_RET_NPASS_LSB] <= (head_zero | ~head_block) ?
          {RES_PAY_W{1'b0}} : head_result[RES_PAY_W-1:0];
    end
  end

  assign disp_ret_valid = ret_valid_q;
  assign disp_ret_data  = ret_data_q;

  // hold events
  reg hold_wdog_q;
  reg hold_limit_q;
  reg hold_fence_q;
  reg hold_omit_q;
  reg hold_rob_q;
  reg [IJ2_EV_W-1:0] ev_rob_q;
  reg hold_vote_q;
  reg [IJ2_NENG-1:0] vote_mask_q;
  reg [IJ2_EV_W-1:0] ev_wdog_q;
  reg [IJ2_EV_W-1:0] ev_limit_q;
  reg [IJ2_EV_W-1:0] ev_fence_q;
  reg [IJ2_EV_W-1:0] ev_omit_q;
  reg ev_valid_q;
  reg [IJ2_EV_W-1:0] ev_data_q;
  wire ev_out_free;
  wire [5:0] ev_grant;

  // build an event word from a descriptor
  function [IJ2_EV_W-1:0] event_word;
    input [5:0] code;
    input [IJ2_DESC_W-1:0] desc;
    input [3:0] engine;
    input [IJ2_EV_DETAIL_W-1:0] detail;
    begin
      event_word = {IJ2_EV_W{1'b0}};
      event_word[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = code;
      event_word[IJ2_EV_BAND_LSB+:2] = desc[IJ2_DESC_BAND_LSB+:2];
      event_word[IJ2_EV_TILE_LSB+:IJ2_TILE_IDX_W] =
          desc[IJ2_DESC_TILE_LSB+IJ2_TILE_IDX_LSB+:IJ2_TILE_IDX_W];
      event_word[IJ2_EV_RES_LSB+:3] = desc[IJ2_DESC_RES_LSB+:3];
      event_word[IJ2_EV_SB_LSB+:2] = desc[IJ2_DESC_SB_LSB+:2];
      event_word[IJ2_EV_BLK_LSB+:IJ2_DESC_BLK_W] = desc[IJ2_DESC_BLK_LSB+:IJ2_DESC_BLK_W];
      event_word[IJ2_EV_ENG_LSB+:4] = engine;
      event_word[IJ2_EV_BANK_LSB] = desc[IJ2_DESC_BANK_LSB];
      event_word[IJ2_EV_DETAIL_LSB+:IJ2_EV_DETAIL_W] = detail;
    end
  endfunction

  assign hold_wdog_free = ~hold_wdog_q | ev_grant[0];
  assign hold_limit_free = ~hold_limit_q | ev_grant[1];
  assign hold_fence_free = ~hold_fence_q | ev_grant[2];
  assign omit_hold_free = ~hold_omit_q | ev_grant[3];
  assign rob_hold_free = ~hold_rob_q | ev_grant[4];

  // grant in fixed order: watchdog, retry limit, fence, omitted, reorder buffer, fence voter
  assign ev_out_free = ~ev_valid_q | ev_ready;
  assign ev_grant[0] = ev_out_free & hold_wdog_q;
  assign ev_grant[1] = ev_out_free & hold_limit_q & ~hold_wdog_q;
  assign ev_grant[2] = ev_out_free & hold_fence_q & ~hold_wdog_q & ~hold_limit_q;
  assign ev_grant[3] = ev_out_free & hold_omit_q & ~hold_wdog_q & ~hold_limit_q & ~hold_fence_q;
  assign ev_grant[4] = ev_out_free & hold_rob_q & ~hold_wdog_q & ~hold_limit_q & ~hold_fence_q &
      ~hold_omit_q;
  assign ev_grant[5] = ev_out_free & hold_vote_q & ~hold_wdog_q & ~hold_limit_q & ~hold_fence_q &
      ~hold_omit_q & ~hold_rob_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_wdog_q  <= 1'b0;
      hold_limit_q <= 1'b0;
      hold_fence_q <= 1'b0;
      hold_omit_q  <= 1'b0;
      hold_rob_q   <= 1'b0;
      hold_vote_q  <= 1'b0;
      vote_mask_q  <= {IJ2_NENG{1'b0}};
      ev_valid_q   <= 1'b0;
    end else begin
      if (c2_apply && done_killed) begin
        hold_wdog_q <= 1'b1;
      end else if (ev_grant[0]) begin
        hold_wdog_q <= 1'b0;
      end
      if (c2_apply && c2_final) begin
        hold_limit_q <= 1'b1;
      end else if (ev_grant[1]) begin
        hold_limit_q <= 1'b0;
      end
      // a fence clear in the same cycle wins, and the fence is not logged
      if (c2_apply && c2_fences && !regs_fence_clear) begin
        hold_fence_q <= 1'b1;
      end else if (ev_grant[2]) begin
        hold_fence_q <= 1'b0;
      end
      if (take_new_direct && omit_event) begin
        hold_omit_q <= 1'b1;
      end else if (ev_grant[3]) begin
        hold_omit_q <= 1'b0;
      end
      if (rob_pop && head_unc) begin
        hold_rob_q <= 1'b1;
      end else if (ev_grant[4]) begin
        hold_rob_q <= 1'b0;
      end
      // merge further words without majority into the waiting event
      if (|fence_unc_new) begin
        hold_vote_q <= 1'b1;
        vote_mask_q <= (ev_grant[5] ? {IJ2_NENG{1'b0}} : vote_mask_q) | fence_unc_new;
      end else if (ev_grant[5]) begin
        hold_vote_q <= 1'b0;
        vote_mask_q <= {IJ2_NENG{1'b0}};
      end
      if (|ev_grant) begin
        ev_valid_q <= 1'b1;
      end else if (ev_ready) begin
        ev_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (c2_apply && done_killed) begin
      ev_wdog_q <=
          event_word(IJ2_EVC_WATCHDOG, done_job[IJ2_DESC_W-1:0], {1'b0, done_eng}, {21'd0, c2_try});
    end
    if (c2_apply && c2_final) begin
      ev_limit_q <= event_word(IJ2_EVC_RETRY_LIMIT, done_job[IJ2_DESC_W-1:0], {1'b0, done_eng},
                               {15'd0, c2_new_avoid});
    end
    if (c2_apply && c2_fences && !regs_fence_clear) begin
      ev_fence_q <= event_word(
          IJ2_EVC_FENCE,
          done_job[IJ2_DESC_W-1:0],
          {
            1'b0, done_eng
          },
          {
            15'd0, fenced | (8'd1 << done_eng)
          }
      );
    end
    if (take_new_direct && omit_event) begin
      ev_omit_q <= event_word(IJ2_EVC_OMITTED, new_desc, IJ2_EV_ENG_NONE, {IJ2_EV_DETAIL_W{1'b0}});
    end
    if (rob_pop && head_unc) begin
      ev_rob_q <= event_word(IJ2_EVC_ROB_UNC, head_desc, IJ2_EV_ENG_NONE,
                             {21'd0, head_coded & head_result_unc, rob_head_unc});
    end
    if (ev_grant[0]) begin
      ev_data_q <= ev_wdog_q;
    end else if (ev_grant[1]) begin
      ev_data_q <= ev_limit_q;
    end else if (ev_grant[2]) begin
      ev_data_q <= ev_fence_q;
    end else if (ev_grant[3]) begin
      ev_data_q <= ev_omit_q;
    end else if (ev_grant[4]) begin
      ev_data_q <= ev_rob_q;
    end else if (ev_grant[5]) begin
      ev_data_q <= event_word(IJ2_EVC_STATE_VOTE, {IJ2_DESC_W{1'b0}}, IJ2_EV_ENG_NONE,
                              {15'd0, vote_mask_q});
    end
  end

  assign ev_valid = ev_valid_q;
  assign ev_data  = ev_data_q;

  // Count every corrected copy: several voters can correct in one cycle, and each one is
  // reported as a pulse of its own in the following cycles.
  reg [5:0] vote_pending_q;
  reg [5:0] vote_new;
  wire vote_cor;

  integer cor_index;
  always @* begin
    vote_new = 6'd0;
    for (cor_index = 0; cor_index < IJ2_NENG; cor_index = cor_index + 1) begin
      vote_new = vote_new + {5'd0, fence_err_cor[cor_index]};
    end
    for (cor_index = 0; cor_index < NSLOT; cor_index = cor_index + 1) begin
      vote_new = vote_new + {5'd0, slot_vote_err[cor_index]};
    end
    vote_new = vote_new + {5'd0, ctl_err} + {5'd0, rob_vote_err} + {5'd0, mem_vote_err};
  end

  assign vote_cor = (vote_pending_q != 6'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vote_pending_q <= 6'd0;
    end else begin
      vote_pending_q <= vote_pending_q + vote_new - {5'd0, vote_cor};
    end
  end

  // Count corrected reorder-buffer and outcome words, which can come in the same cycle.
  reg [1:0] mem_pending_q;
  reg result_cor_q;
  wire mem_cor;

  assign mem_cor = (mem_pending_q != 2'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_cor_q  <= 1'b0;
      mem_pending_q <= 2'd0;
    end else begin
      result_cor_q  <= rob_pop & head_coded & head_result_cor;
      mem_pending_q <= mem_pending_q + {1'b0, rob_err_cor} + {1'b0, result_cor_q} -
          {1'b0, mem_cor};
    end
  end

  assign cor = {
    {(IJ2_NCOR - IJ2_COR_VOTE - 1) {1'b0}},
    vote_cor,
    {(IJ2_COR_VOTE - IJ2_COR_BLKMEM - 1) {1'b0}},
    mem_cor,
    {IJ2_COR_BLKMEM{1'b0}}
  };

endmodule
