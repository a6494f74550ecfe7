// Dispatcher engine slot table

module ij2_disp_slots (
    input wire clk,
    input wire rst_n,

    // watchdog settings
    input wire [31:0] wdog_base,
    input wire [15:0] wdog_bp,

    // new job into a free slot
    input  wire        wr_valid,
    input  wire [ 3:0] wr_slot,
    input  wire [87:0] wr_job,
    input  wire [ 7:0] wr_avoid,
    output wire [15:0] slot_busy,

    // engine side
    input  wire [  7:0] eng_res_valid,
    input  wire [551:0] eng_res_data,
    input  wire [  7:0] eng_start_valid,
    input  wire [ 47:0] eng_start_id,
    output reg  [  7:0] disp_kill_valid,
    output reg  [ 47:0] disp_kill_id,

    // finished slot, one per cycle
    output reg         done_valid,
    input  wire        done_ready,
    output reg  [ 2:0] done_eng,
    output reg  [87:0] done_job,
    output reg  [ 7:0] done_avoid,
    output reg  [ 1:0] done_status,
    output reg         done_killed,
    output reg  [58:0] done_result,
    output reg         done_lost,

    // corrected voted copies and job words
    output wire [15:0] vote_err,
    output wire        job_cor
);

  `include "ij2_defs.vh"

  localparam NSLOT = 2 * IJ2_NENG;
  localparam PAY_W = IJ2_RES_TRY_LSB - IJ2_RES_NPASS_LSB;
  localparam [1:0] SLOT_FREE = 2'd0;
  localparam [1:0] SLOT_LIVE = 2'd1;
  localparam [1:0] SLOT_PEND = 2'd2;

  localparam CTL_W = 9 + 2 * IJ2_DESC_BP_W + IJ2_JOBID_W;
  localparam TAG_LSB = 7 + IJ2_DESC_BP_W;
  localparam TOTAL_LSB = TAG_LSB + IJ2_JOBID_W + 2;
  localparam WORD_W = IJ2_DESC_W + IJ2_NENG;
  localparam CODE_W = WORD_W + $clog2(WORD_W + $clog2(WORD_W) + 1) + 1;

  wire [              1:0] state_q     [0:NSLOT-1];
  wire                     started_q   [0:NSLOT-1];
  wire                     killed_q    [0:NSLOT-1];
  wire                     expired_q   [0:NSLOT-1];
  wire [IJ2_DESC_BP_W-1:0] planes_q    [0:NSLOT-1];
  wire [              1:0] status_q    [0:NSLOT-1];
  reg  [       CODE_W-1:0] code_q      [0:NSLOT-1];
  wire [IJ2_DESC_BP_W-1:0] total_q     [0:NSLOT-1];
  wire [        NSLOT-1:0] ctl_err;
  wire [  IJ2_JOBID_W-1:0] slot_id     [0:NSLOT-1];
  wire [              1:0] slot_try    [0:NSLOT-1];
  reg  [        PAY_W-1:0] result_q    [0:NSLOT-1];

  wire [        NSLOT-1:0] live;
  wire [        NSLOT-1:0] pend;
  wire [        NSLOT-1:0] res_hit;
  wire [        NSLOT-1:0] start_hit;
  wire [        NSLOT-1:0] expire_req;
  wire [        NSLOT-1:0] expire_take;
  wire [        NSLOT-1:0] ticking;
  wire [     IJ2_NENG-1:0] eng_coding;
  reg  [             15:0] bp_reload_q;
  wire [        NSLOT-1:0] timer_zero;
  wire [        NSLOT-1:0] timer_err;
  wire                     c1_take;
  reg  [        NSLOT-1:0] c1_grant;
  reg  [              3:0] c1_index;
  reg                      c1_any;

  genvar slot;

  assign vote_err = timer_err | ctl_err;

  // Code the descriptor and avoided engines of a new job, and count its bit-planes for the
  // watchdog here, so that the slot keeps the count in its voted word.
  wire [CODE_W-1:0] wr_code;
  wire [IJ2_DESC_BP_W-1:0] wr_mb;
  wire [IJ2_DESC_BP_W-1:0] wr_zbp;
  wire [IJ2_DESC_BP_W-1:0] wr_total;

  ij2_secded_enc #(
      .DATA_W(WORD_W)
  ) u_enc (
      .data({wr_avoid, wr_job[IJ2_DESC_W-1:0]}),
      .code(wr_code)
  );

  assign wr_mb = wr_job[IJ2_DESC_MB_LSB+:IJ2_DESC_BP_W];
  assign wr_zbp = wr_job[IJ2_DESC_ZBP_LSB+:IJ2_DESC_BP_W];
  assign wr_total = (wr_mb > wr_zbp) ? wr_mb - wr_zbp : {IJ2_DESC_BP_W{1'b0}};

  assign c1_take   = c1_any & (~done_valid | done_ready);

  // Register the per-plane reload, because the setting comes across the die and only changes
  // between frames.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bp_reload_q <= 16'd0;
    end else begin
      bp_reload_q <= (wdog_bp == 16'd0) ? 16'd0 : wdog_bp - 16'd1;
    end
  end

  // decode each slot
  generate
    for (slot = 0; slot < NSLOT; slot = slot + 1) begin : g_dec
      wire [IJ2_JOBID_W-1:0] res_id;
      wire [IJ2_JOBID_W-1:0] job_id;
      wire [1:0] res_try;
      wire [1:0] job_try;
      assign res_id = eng_res_data[(slot/2)*IJ2_RES_W+IJ2_RES_ID_LSB+:IJ2_JOBID_W];
      assign res_try = eng_res_data[(slot/2)*IJ2_RES_W+IJ2_RES_TRY_LSB+:2];
      assign job_id = slot_id[slot];
      assign job_try = slot_try[slot];

      assign live[slot] = (state_q[slot] == SLOT_LIVE);
      assign pend[slot] = (state_q[slot] == SLOT_PEND);
      assign slot_busy[slot] = (state_q[slot] != SLOT_FREE);
      assign res_hit[slot] = eng_res_valid[slot/2] & slot_busy[slot] & (res_id == job_id) &
          (res_try == job_try);
      assign start_hit[slot] = eng_start_valid[slot/2] & live[slot] &
          (eng_start_id[(slot/2)*IJ2_JOBID_W+:IJ2_JOBID_W] == job_id);
      assign expire_req[slot] = live[slot] & expired_q[slot] & ~res_hit[slot];
      assign ticking[slot] = live[slot] & (started_q[slot] | ~eng_coding[slot/2]);
    end
  endgenerate

  // kill one job per engine per cycle, even slot first
  generate
    for (slot = 0; slot < NSLOT; slot = slot + 1) begin : g_kill
      if (slot % 2 == 0) begin : g_even
        assign expire_take[slot] = expire_req[slot];
        assign eng_coding[slot/2] = (live[slot] & started_q[slot]) |
            (live[slot+1] & started_q[slot+1]);
      end else begin : g_odd
        assign expire_take[slot] = expire_req[slot] & ~expire_req[slot-1];
      end
    end
  endgenerate

  // pick the lowest finished slot
  integer index;
  always @* begin
    c1_grant = {NSLOT{1'b0}};
    c1_index = 4'd0;
    c1_any   = 1'b0;
    for (index = NSLOT - 1; index >= 0; index = index - 1) begin
      if (pend[index]) begin
        c1_index = index[3:0];
        c1_any   = 1'b1;
      end
    end
    c1_grant[c1_index] = c1_any;
  end

  // advance each slot
  generate
    for (slot = 0; slot < NSLOT; slot = slot + 1) begin : g_slot
      wire [IJ2_RES_TRY_LSB-IJ2_RES_STATUS_LSB-1:0] res_word;
      wire write_here;
      wire timer_load;
      wire timer_tick;
      wire [31:0] timer_value;
      assign res_word = eng_res_data[(slot/2)*IJ2_RES_W+IJ2_RES_STATUS_LSB+:IJ2_RES_TRY_LSB-IJ2_RES_STATUS_LSB];
      assign write_here = wr_valid & (wr_slot == slot);

      // count the watchdog
      wire slot_idle_step;
      assign slot_idle_step = live[slot] & ~res_hit[slot] & ~expire_take[slot] & ~start_hit[slot] &
          ticking[slot] & ~expired_q[slot];
      // Hold a free slot's timer at the base, so that the engine choice does not reach the timer.
      assign timer_load = ~slot_busy[slot] |
          (live[slot] & ~res_hit[slot] & ~expire_take[slot] & start_hit[slot]) |
          (slot_idle_step & timer_zero[slot] & (planes_q[slot] != {IJ2_DESC_BP_W{1'b0}}));
      assign timer_value = (slot_idle_step & timer_zero[slot]) ? {16'd0, bp_reload_q} : wdog_base;
      assign timer_tick = slot_idle_step;

      ij2_disp_timer u_timer (
          .clk(clk),
          .rst_n(rst_n),
          .load(timer_load),
          .load_value(timer_value),
          .tick(timer_tick),
          .zero(timer_zero[slot]),
          .err(timer_err[slot])
      );

      // step the slot's control word
      reg [1:0] state_d;
      reg started_d;
      reg killed_d;
      reg expired_d;
      reg [IJ2_DESC_BP_W-1:0] planes_d;
      reg [1:0] status_d;
      reg [IJ2_JOBID_W+1:0] tag_d;
      reg [IJ2_DESC_BP_W-1:0] total_d;
      wire [CTL_W-1:0] ctl_q;

      always @* begin
        state_d   = state_q[slot];
        started_d = started_q[slot];
        killed_d  = killed_q[slot];
        expired_d = expired_q[slot];
        planes_d  = planes_q[slot];
        status_d  = status_q[slot];
        tag_d     = {slot_try[slot], slot_id[slot]};
        total_d   = total_q[slot];
        case (state_q[slot])
          SLOT_FREE: begin
            if (write_here) begin
              state_d   = SLOT_LIVE;
              started_d = 1'b0;
              killed_d  = 1'b0;
              expired_d = 1'b0;
              planes_d  = {IJ2_DESC_BP_W{1'b0}};
              tag_d     = {wr_job[IJ2_JOB_TRY_LSB+:2], wr_job[IJ2_JOB_ID_LSB+:IJ2_JOBID_W]};
              total_d   = wr_total;
            end
          end
          SLOT_LIVE: begin
            if (res_hit[slot]) begin
              state_d  = SLOT_PEND;
              status_d = res_word[1:0];
            end else if (expire_take[slot]) begin
              state_d  = SLOT_PEND;
              status_d = IJ2_ST_FAULT;
              killed_d = 1'b1;
            end else if (start_hit[slot]) begin
              started_d = 1'b1;
              expired_d = 1'b0;
              planes_d  = total_q[slot];
            end else if (ticking[slot] && !expired_q[slot] && timer_zero[slot]) begin
              if (planes_q[slot] != {IJ2_DESC_BP_W{1'b0}}) begin
                planes_d = planes_q[slot] - 1'b1;
              end else begin
                expired_d = 1'b1;
              end
            end
          end
          default: begin
            if (c1_grant[slot] && c1_take) begin
              state_d = SLOT_FREE;
            end
          end
        endcase
      end

      // A free slot reads as state 0 with a cleared control word, which is the reset value.
      ij2_vote_bit #(
          .WIDTH(CTL_W)
      ) u_ctl (
          .clk(clk),
          .rst_n(rst_n),
          .d({total_d, tag_d, status_d, planes_d, expired_d, killed_d, started_d, state_d}),
          .q(ctl_q),
          .err(ctl_err[slot])
      );

      assign state_q[slot] = ctl_q[1:0];
      assign started_q[slot] = ctl_q[2];
      assign killed_q[slot] = ctl_q[3];
      assign expired_q[slot] = ctl_q[4];
      assign planes_q[slot] = ctl_q[5+:IJ2_DESC_BP_W];
      assign status_q[slot] = ctl_q[5+IJ2_DESC_BP_W+:2];
      assign slot_id[slot] = ctl_q[TAG_LSB+:IJ2_JOBID_W];
      assign slot_try[slot] = ctl_q[TAG_LSB+IJ2_JOBID_W+:2];
      assign total_q[slot] = ctl_q[TOTAL_LSB+:IJ2_DESC_BP_W];

      // keep the coded job word and result payload
      always @(posedge clk) begin
        if (write_here && state_q[slot] == SLOT_FREE) begin
          code_q[slot] <= wr_code;
        end
        if (live[slot] && res_hit[slot]) begin
          result_q[slot] <= res_word[IJ2_RES_TRY_LSB-IJ2_RES_STATUS_LSB-1:2];
        end
      end
    end
  endgenerate

  // send kill pulses
  integer eng;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_kill_valid <= {IJ2_NENG{1'b0}};
      disp_kill_id    <= {IJ2_NENG * IJ2_JOBID_W{1'b0}};
    end else begin
      for (eng = 0; eng < IJ2_NENG; eng = eng + 1) begin
        disp_kill_valid[eng] <= expire_take[2*eng] | expire_take[2*eng+1];
        disp_kill_id[eng*IJ2_JOBID_W+:IJ2_JOBID_W] <= expire_take[2*eng] ?
            slot_id[2*eng] : slot_id[2*eng+1];
      end
    end
  end

  // correct the job word of the finished slot
  wire [WORD_W-1:0] c1_word;
  wire c1_cor;
  wire c1_unc;

  ij2_secded_dec #(
      .DATA_W(WORD_W)
  ) u_dec (
      .code(code_q[c1_index]),
      .data(c1_word),
      .err_cor(c1_cor),
      .err_unc(c1_unc)
  );

  // pass the finished slot to the outcome stage
  reg job_cor_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      job_cor_q  <= 1'b0;
    end else begin
      job_cor_q <= c1_take & c1_cor;
      if (c1_take) begin
        done_valid <= 1'b1;
      end else if (done_ready) begin
        done_valid <= 1'b0;
      end
    end
  end

  assign job_cor = job_cor_q;

  always @(posedge clk) begin
    if (c1_take) begin
      done_eng    <= c1_index[3:1];
      done_job    <= {slot_try[c1_index], slot_id[c1_index], c1_word[IJ2_DESC_W-1:0]};
      done_avoid  <= c1_word[WORD_W-1-:IJ2_NENG];
      done_status <= status_q[c1_index];
      done_killed <= killed_q[c1_index];
      done_result <= result_q[c1_index];
      done_lost   <= c1_unc;
    end
  end

endmodule
