// Block job dispatcher

`include "ij2_defs_unit.vh"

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
    input  wire [IJ2_DESC_W-1:0] cst_desc_data,

    // engines
    output wire [IJ2_NENG-1:0] disp_job_valid,
    input  wire [IJ2_NENG-1:0] eng_job_ready,
    output wire [IJ2_JOB_BUS_W-1:0] disp_job_data,
    input  wire [IJ2_NENG-1:0] eng_res_valid,
    input  wire [IJ2_RES_BUS_W-1:0] eng_res_data,
    input  wire [IJ2_NENG-1:0] eng_start_valid,
    input  wire [IJ2_JOBID_BUS_W-1:0] eng_start_id,
    output wire [IJ2_NENG-1:0] disp_kill_valid,
    output wire [IJ2_JOBID_BUS_W-1:0] disp_kill_id,

    // retire the head entry
    output wire         disp_ret_valid,
    input  wire         disp_ret_ready,
    output wire [IJ2_RET_W-1:0] disp_ret_data,

    // re-encode requests
    input  wire        cs_reenc_valid,
    output wire        cs_reenc_ready,
    input  wire [IJ2_DESC_W-1:0] cs_reenc_data,
    output reg         disp_reenc_done,

    // fences
    input  wire       regs_fence_clear,
    output wire [IJ2_NENG-1:0] disp_fenced,

    // events
    output wire        ev_valid,
    input  wire        ev_ready,
    output wire [IJ2_EV_W-1:0] ev_data,
    output wire [IJ2_NCOR-1:0] cor,

    // corrected voted copies of the memory arbiter
    input wire mem_vote_err
);

  `include "ij2_defs.vh"

  localparam NSLOT = 2 * IJ2_NENG;
  localparam RETRY_W = IJ2_NENG + IJ2_JOB_W;
  localparam ROB_W = IJ2_DESC_W + 1;
  localparam RES_PAY_W = IJ2_RES_TRY_LSB - IJ2_RES_NPASS_LSB;
  localparam [4:0] INFLIGHT_MAX = NSLOT;

  // read the settings
  wire [31:0] wdog_base;
  wire [15:0] wdog_bp;
  wire [ 7:0] fence_win;

  assign wdog_base = cfg_glb[IJ2_GLB_WDOG_BASE_LSB+:32];
  assign wdog_bp   = cfg_glb[IJ2_GLB_WDOG_BP_LSB+:16];
  assign fence_win = cfg_glb[IJ2_GLB_FENCE_WIN_LSB+:8];

  // queue the inputs
  wire new_q_err;
  wire reenc_q_err;
  wire retry_q_err;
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

  ij2_disp_queue #(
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
      .vote_err(new_q_err)
  );

  ij2_disp_queue #(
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
      .vote_err(reenc_q_err)
  );

  ij2_disp_queue #(
      .WIDTH(RETRY_W),
      .DEPTH(NSLOT),
      .VOTE_W(RETRY_W - IJ2_DESC_W)
  ) u_retry_q (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(retry_push),
      .in_ready(retry_in_ready),
      .in_data(retry_push_entry),
      .out_valid(retry_valid),
      .out_ready(retry_pop),
      .out_data(retry_entry),
      .vote_err(retry_q_err)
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
  wire done_lost;
  wire [NSLOT-1:0] slot_vote_err;
  wire slot_job_cor;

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
      .done_lost(done_lost),
      .vote_err(slot_vote_err),
      .job_cor(slot_job_cor)
  );

  // keep the fence tables
  wire [IJ2_NENG-1:0] fence_err_cor;
  wire [IJ2_NENG-1:0] fence_unc_new;
  wire [IJ2_NENG-1:0] fenced;
  wire c2_counted;
  wire c2_apply;
  wire c2_fences;
  wire dispatch;
  wire [2:0] disp_eng;

  ij2_disp_fence u_fence (
      .clk(clk),
      .rst_n(rst_n),
      .fence_win(fence_win),
      .fence_clear(regs_fence_clear),
      .fault_counted(c2_counted),
      .fault_apply(c2_apply),
      .fault_eng(done_eng),
      .fault_fences(c2_fences),
      .dispatch(dispatch),
      .dispatch_eng(disp_eng),
      .fenced(fenced),
      .err_cor(fence_err_cor),
      .unc_new(fence_unc_new)
  );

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
  wire allocate;
  wire [IJ2_JOB_W-1:0] disp_job;
  wire [IJ2_NENG-1:0] disp_avoid;
  wire [IJ2_DESC_W-1:0] alloc_desc;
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
  wire c2_failed;
  wire c2_final;
  wire c2_finish;
  wire [1:0] c2_try;
  wire [IJ2_JOBID_W-1:0] c2_id;
  wire [IJ2_NENG-1:0] c2_new_avoid;
  wire hold_wdog_free;
  wire hold_limit_free;
  wire hold_fence_free;

  assign c2_try = done_job[IJ2_JOB_TRY_LSB+:2];
  assign c2_id = done_job[IJ2_JOB_ID_LSB+:IJ2_JOBID_W];
  assign c2_counted = (done_status == IJ2_ST_FAULT);
  assign c2_failed = (done_status == IJ2_ST_FAULT) | (done_status == IJ2_ST_CWERR);
  assign c2_final = c2_failed & (c2_try == 2'd2);

  // A job whose slot word cannot be corrected is finished at once with zero passes, because a
  // retry would code the damaged descriptor. Its block is logged at retirement as ROB_UNC.
  assign c2_finish = ~c2_failed | c2_final | done_lost;
  assign c2_new_avoid = done_avoid | ({{(IJ2_NENG - 1) {1'b0}}, c2_counted} << done_eng);

  assign c2_apply = done_valid & (~done_killed | hold_wdog_free) & (~c2_final | hold_limit_free) &
      (~c2_fences | hold_fence_free);
  assign done_ready = c2_apply;

  // rely on the in-flight limit to keep the retry queue from filling
  wire unused_retry_ready;
  assign unused_retry_ready = retry_in_ready;
  assign retry_push = c2_apply & c2_failed & ~c2_final & ~done_lost;
  assign retry_push_entry = {
    c2_new_avoid, c2_try + 2'd1, done_job[IJ2_JOB_ID_LSB+:IJ2_JOBID_W], done_job[IJ2_DESC_W-1:0]
  };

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
  wire rob_head_key_lost;
  wire rob_err_cor;
  wire rob_vote_err;

  // Pick the entry by reenc_valid, which arrives early, instead of take_reenc, because the
  // reorder buffer encodes it in the allocation cycle. Both pick the same item whenever one is
  // allocated, since a new item is taken only while no re-encode request waits.
  wire [ROB_W-1:0] rob_in_entry;

  assign rob_in_entry = reenc_valid ? {1'b1, reenc_desc} : {1'b0, new_desc};

  ij2_disp_rob u_rob (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(allocate),
      .in_ready(rob_in_ready),
      .in_data(rob_in_entry),
      .out_valid(rob_out_valid),
      .out_ready(rob_pop),
      .out_data(rob_head_entry),
      .out_unc(rob_head_unc),
      .out_key_lost(rob_head_key_lost),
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

  // record the outcome of every finished entry
  wire [RES_PAY_W:0] head_result;
  wire head_result_cor;
  wire head_result_unc;

  ij2_disp_outcome u_outcome (
      .clk(clk),
      .wr_valid(c2_apply & c2_finish),
      .wr_id(c2_id),
      .wr_done((done_status == IJ2_ST_DONE) & ~done_lost),
      .wr_lost(done_lost),
      .wr_result(done_result),
      .rd_id(rob_head_q),
      .rd_data(head_result),
      .rd_cor(head_result_cor),
      .rd_unc(head_result_unc)
  );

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
  wire head_zero;
  wire head_coded;
  wire head_unc;
  wire head_lost;
  wire rob_hold_free;

  assign ret_free = ~ret_valid_q | disp_ret_ready;
  assign head_desc = rob_head_entry[IJ2_DESC_W-1:0];
  assign head_block = (head_desc[IJ2_DESC_KIND_LSB] == IJ2_KIND_BLOCK);
  assign head_flagged = head_desc[IJ2_DESC_WRERR_LSB] | head_desc[IJ2_DESC_OMIT_LSB];

  // An entry that cannot be read retires with zero passes and is logged.
  assign head_coded = head_block & ~head_flagged;
  assign head_lost = head_coded & ~head_result_unc & head_result[RES_PAY_W] & head_result[0];
  assign head_unc = rob_head_unc | (head_coded & head_result_unc) | head_lost;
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
  ij2_disp_events u_events (
      .clk(clk),
      .rst_n(rst_n),
      .wdog_set(c2_apply & done_killed & ~done_lost),
      .limit_set(c2_apply & c2_final & ~done_lost),
      .fence_set(c2_apply & c2_fences & ~regs_fence_clear),
      .job_desc(done_job[IJ2_DESC_W-1:0]),
      .job_eng(done_eng),
      .job_try(c2_try),
      .job_avoid(c2_new_avoid),
      .fenced(fenced),
      .wdog_free(hold_wdog_free),
      .limit_free(hold_limit_free),
      .fence_free(hold_fence_free),
      .omit_set(take_new_direct & omit_event),
      .omit_desc(new_desc),
      .omit_free(omit_hold_free),
      .rob_set(rob_pop & head_unc),
      .rob_desc(head_desc),
      .rob_detail({head_lost, rob_head_key_lost, head_coded & head_result_unc, rob_head_unc}),
      .rob_free(rob_hold_free),
      .vote_unc(fence_unc_new),
      .ev_valid(ev_valid),
      .ev_ready(ev_ready),
      .ev_data(ev_data)
  );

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
    vote_new = vote_new + {5'd0, ctl_err} + {5'd0, rob_vote_err} + {5'd0, mem_vote_err} +
        {5'd0, new_q_err} + {5'd0, reenc_q_err} + {5'd0, retry_q_err};
  end

  assign vote_cor = (vote_pending_q != 6'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vote_pending_q <= 6'd0;
    end else begin
      vote_pending_q <= vote_pending_q + vote_new - {5'd0, vote_cor};
    end
  end

  // Count corrected reorder-buffer, outcome and slot words, which can come in the same cycle.
  reg [2:0] mem_pending_q;
  reg result_cor_q;
  wire mem_cor;

  assign mem_cor = (mem_pending_q != 3'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_cor_q  <= 1'b0;
      mem_pending_q <= 3'd0;
    end else begin
      result_cor_q  <= rob_pop & head_coded & head_result_cor;
      mem_pending_q <= mem_pending_q + {2'b0, rob_err_cor} + {2'b0, result_cor_q} +
          {2'b0, slot_job_cor} - {2'b0, mem_cor};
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
