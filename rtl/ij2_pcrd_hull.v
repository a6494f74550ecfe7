// Rate allocation hull builder

`include "ij2_widths.vh"

module ij2_pcrd_hull (
    input wire clk,
    input wire rst_n,
    input wire [`IJ2_NBANK*`IJ2_CFG_W-1:0] cfg_frame,
    input wire [`IJ2_GLB_W-1:0] cfg_glb,

    // jobs from the retirement side
    input wire job_valid,
    output wire job_ready,
    input wire [`IJ2_PCRD_JOB_W-1:0] job_data,

    // finished tiles
    output wire tile_valid,
    input wire tile_ready,
    output wire [`IJ2_TMSG_W:0] tile_data,

    // pass record reads
    output wire mem_ar_valid,
    input wire mem_ar_ready,
    output wire [`IJ2_ADDR_W-1:0] mem_ar_addr,
    output wire [`IJ2_LEN_W-1:0] mem_ar_len,
    input wire mem_r_valid,
    input wire [`IJ2_DATA_W-1:0] mem_r_data,
    input wire mem_r_last,
    input wire mem_r_err,

    // hull writes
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

    // block whose hull header rewrite failed, to the void list
    output wire void_add,
    output wire [`IJ2_DESC_SLOT_W-1:0] void_slot,
    output wire [`IJ2_DESC_BLK_W-1:0] void_k,
    input wire void_lost,

    // events
    output wire ev_valid,
    input wire ev_ready,
    output wire [`IJ2_EV_W-1:0] ev_data,
    output wire cor,
    output wire vote_err,
    output wire queue_cor,
    output wire queue_unc
);

  `include "ij2_defs.vh"
  `include "ij2_pcrd_job.vh"
  `include "ij2_pcrd_hull.vh"

  // tile to the allocator: the tile message and the lossy flag
  localparam TILE_W = IJ2_TMSG_W + 1;

  localparam TAG_W = IJ2_PCRD_HTAG_W;

  localparam STATE_W = `IJ2_PCRD_HULL_STATE_W;

  localparam LEN_W = IJ2_RES_LEN_W;
  localparam PASS_W = IJ2_RES_NPASS_W;

  wire [STATE_W-1:0] state_q;
  reg [STATE_W-1:0] state_d;
  reg [JOB_W-1:0] job_q;
  wire [IJ2_CFG_W-1:0] cfg_job;

  // block settings
  reg [IJ2_ADDR_W-1:0] slot_addr_q;
  reg [IJ2_ADDR_W-1:0] hull_off_q;
  reg [IJ2_ADDR_W-1:0] pass_off_q;
  reg [PASS_W-1:0] pass_q;
  wire rd_err_q;
  reg rd_err_d;
  wire rec_unc_q;
  reg rec_unc_d;
  wire rd_queue_unc;
  wire wr_queue_cor;
  wire wr_queue_unc;
  wire hull_lost;
  wire beat_unc_q;
  reg beat_unc_d;
  wire beat_lost;
  wire fix_start;

  // header rewrites after failed hull bursts
  localparam TAG_K = 2 + IJ2_TILE_IDX_W + 3 + 2;
  wire in_block;
  wire own_fail;
  wire old_fail;
  wire failed_q;
  reg failed_d;
  wire fix_pending_q;
  reg fix_pending_d;
  wire fix_old_q;
  reg fix_old_d;
  wire fixing_q;
  reg fixing_d;
  reg [TAG_W-1:0] fix_tag_q;
  reg [IJ2_ADDR_W-1:0] fix_addr_q;
  reg [7:0] fix_slot_q;
  reg [7:0] slot_q;
  wire fix_due;
  wire wr_older_idle;
  wire wr_fail_fix;
  wire drain_done;

  // stack: top and second in flops, the rest in RAM
  wire [V_W-1:0] top_q;
  wire [V_W-1:0] second_q;
  wire [PASS_W:0] depth_q;
  reg [PASS_W:0] depth_d;
  reg stack_en;
  reg stack_we;
  reg [PASS_W-1:0] stack_addr;
  reg [V_W-1:0] stack_wdata;
  wire [V_W-1:0] stack_rdata;
  wire state_vote_err;
  wire depth_vote_err;
  wire read_vote_err;
  wire write_vote_err;
  wire stack_unc_q;
  reg [PASS_W:0] check_index_q;

  // output
  reg [PASS_W:0] out_index_q;
  wire out_done_q;
  reg out_done_d;

  // pass record reads and hull writes
  wire rq_out_valid;
  reg rq_out_ready;
  wire [IJ2_PCRD_PREC_W-1:0] rq_out_data;
  wire rd_idle;
  wire wq_in_valid;
  wire [IJ2_DATA_W-1:0] wq_in_data;
  wire wq_in_ready;
  wire wr_idle;
  wire wr_responses_idle;
  wire wr_fail_valid;
  wire [TAG_W-1:0] burst_tag_in;
  wire [TAG_W-1:0] burst_tag;

  // finished tiles
  wire tq_in_valid;
  wire tq_in_ready;
  wire [TILE_W-1:0] tq_in_data;

  wire [PASS_W-1:0] npass;
  wire no_gain;
  wire no_length;
  wire pop_now;

  assign cfg_job = cfg_frame[job_q[JOB_BANK]*IJ2_CFG_W+:IJ2_CFG_W];
  assign npass   = job_q[JOB_NPASS+:PASS_W];

  // vote the sequencer state
  ij2_vote_bit #(
      .WIDTH(STATE_W),
      .RESET_VALUE(S_IDLE)
  ) u_state_vote (
      .clk(clk),
      .rst_n(rst_n),
      .d(state_d),
      .q(state_q),
      .err(state_vote_err)
  );

  // choose the next state
  always @(*) begin
    state_d = state_q;
    case (state_q)
      S_IDLE: begin
        if (job_valid && (!job_data[JOB_REALLOC] || wr_responses_idle)) begin
          state_d = job_data[JOB_EOT] ? S_EOT : S_SETUP0;
        end
      end
      S_EOT: begin
        if (wr_responses_idle && fix_pending_q) begin
          state_d = S_FIX_WAIT;
        end else if (wr_responses_idle && tq_in_ready) begin
          state_d = S_IDLE;
        end
      end
      S_SETUP0: state_d = S_SETUP1;
      S_SETUP1: begin
        state_d = (npass == {PASS_W{1'b0}}) ? S_O_HDR : S_P_WAIT;
      end
      S_P_WAIT: begin
        if (rq_out_valid) begin
          state_d = S_P_SHIFT;
        end
      end
      S_P_SHIFT: state_d = S_P_ADDLO;
      S_P_ADDLO: state_d = S_P_ADDHI;
      S_P_ADDHI: state_d = S_P_DIFFLO;
      S_P_DIFFLO: state_d = S_P_DIFFHI;
      S_P_DIFFHI: state_d = S_P_DIFFCHK;
      S_P_DIFFCHK: begin
        state_d = no_gain ? S_P_NEXT : S_P_CONV;
      end
      S_P_CONV: state_d = S_P_TEST;
      S_P_TEST: begin
        if (depth_q < 2) begin
          state_d = S_PUSH;
        end else if (no_length) begin
          state_d = S_POP;
        end else if (top_q[V_DL+:LEN_W] == {LEN_W{1'b0}}) begin
          state_d = S_PUSH;
        end else begin
          state_d = S_P_MUL;
        end
      end
      S_P_MUL: state_d = S_P_CMP;
      S_P_CMP: state_d = pop_now ? S_POP : S_PUSH;
      S_POP: begin
        state_d = S_POP_WAIT;
      end
      S_POP_WAIT: state_d = S_P_DIFFLO;
      S_PUSH: begin
        state_d = S_P_NEXT;
      end
      S_P_NEXT: begin
        if (pass_q + 1'b1 == npass) begin
          state_d = (depth_q > 3) ? S_O_CHK : S_O_HDR;
        end else begin
          state_d = S_P_WAIT;
        end
      end
      S_O_CHK: begin
        if (check_index_q + {{(PASS_W - 1) {1'b0}}, 2'd3} == depth_q) begin
          state_d = S_O_CHKEND;
        end
      end
      S_O_CHKEND: state_d = S_O_HDR;
      S_O_HDR: begin
        if (wq_in_ready) begin
          state_d = (hull_lost || depth_q < 2) ? S_O_DONE : S_O_RD;
        end
      end
      S_O_RD: state_d = S_O_SEL;
      S_O_SEL: state_d = S_O_MUL;
      S_O_MUL: state_d = S_O_NORM;
      S_O_NORM: state_d = S_O_PUSH;
      S_O_PUSH: begin
        if (wq_in_ready) begin
          state_d = (out_index_q + 1'b1 == depth_q) ? S_O_DONE : S_O_RD;
        end
      end
      S_O_DONE: begin
        state_d = S_DRAIN;
      end
      S_DRAIN: begin
        if (drain_done) begin
          if (fix_due) begin
            state_d = S_FIX_WAIT;
          end else begin
            state_d = (job_q[JOB_REALLOC] || job_q[JOB_EOT]) ? S_EOT : S_IDLE;
          end
        end
      end
      S_FIX_WAIT: begin
        if (wr_responses_idle) begin
          state_d = S_FIX_HDR;
        end
      end
      S_FIX_HDR: begin
        if (wq_in_ready) begin
          state_d = S_O_DONE;
        end
      end
      default: state_d = S_IDLE;
    endcase
  end

  // vote the stack depth and flags
  ij2_vote_bit #(
      .WIDTH((PASS_W + 1) + 8)
  ) u_depth_vote (
      .clk(clk),
      .rst_n(rst_n),
      .d({depth_d, rd_err_d, rec_unc_d, out_done_d, beat_unc_d, failed_d, fix_pending_d, fix_old_d,
          fixing_d}),
      .q({depth_q, rd_err_q, rec_unc_q, out_done_q, beat_unc_q, failed_q, fix_pending_q, fix_old_q,
          fixing_q}),
      .err(depth_vote_err)
  );

  // step the stack depth and flags
  always @(*) begin
    depth_d = depth_q;
    rd_err_d = rd_err_q;
    rec_unc_d = rec_unc_q;
    out_done_d = out_done_q;
    beat_unc_d = beat_unc_q;
    failed_d = failed_q;
    fix_pending_d = fix_pending_q;
    fix_old_d = fix_old_q;
    fixing_d = fixing_q;

    // A failed burst of the block being built asks for its header to be written again before
    // the block is left. A failure that answers after the block was left belongs to the block
    // before, which is mended before the next block is left.
    if (own_fail) begin
      failed_d = 1'b1;
    end
    if (old_fail) begin
      fix_pending_d = 1'b1;
    end
    // A record's queue word reports its error the cycle after the record is taken, while the
    // block is still being built, so the block loses its hull as for a read error.
    if (rd_queue_unc) begin
      rec_unc_d = 1'b1;
    end
    if (wr_queue_unc) begin
      beat_unc_d = 1'b1;
    end
    case (state_q)
      S_SETUP1: begin
        depth_d = {{PASS_W{1'b0}}, 1'b1};
        rd_err_d = 1'b0;
        rec_unc_d = 1'b0;
        out_done_d = 1'b0;
        beat_unc_d = 1'b0;
        failed_d = 1'b0;
      end
      S_P_WAIT: begin
        if (rq_out_valid && rq_out_data[84]) begin
          rd_err_d = 1'b1;
        end
      end
      S_POP: begin
        depth_d = depth_q - 1'b1;
      end
      S_PUSH: begin
        depth_d = depth_q + 1'b1;
      end
      S_O_DONE: begin
        out_done_d = 1'b1;
      end
      S_DRAIN: begin
        if (drain_done) begin
          out_done_d = 1'b0;
          fixing_d = 1'b0;
        end
      end
      S_FIX_WAIT: begin
        if (wr_responses_idle) begin
          fix_old_d = fix_pending_q;
          fixing_d = 1'b1;
        end
      end
      S_FIX_HDR: begin
        if (wq_in_ready && fix_old_q) begin
          fix_pending_d = old_fail;
        end else if (wq_in_ready) begin
          beat_unc_d = 1'b0;
          failed_d = own_fail;
        end
      end
      default: begin
      end
    endcase
  end

  assign job_ready = ((state_q == S_EOT) && wr_responses_idle && !fix_pending_q && tq_in_ready) ||
      ((state_q == S_DRAIN) && drain_done && !fix_due && !job_q[JOB_REALLOC] && !job_q[JOB_EOT]);

  // datapath of the sequencer
  always @(posedge clk) begin
    case (state_q)
      S_IDLE: begin
        job_q <= job_data;
      end
      S_SETUP0: begin
        slot_q <= job_q[JOB_SLOT+:8];
        hull_off_q <= cfg_glb[IJ2_GLB_HULL_OFF_LSB+:32] + {10'd0, job_q[JOB_K+:IJ2_DESC_BLK_W], 11'd0};
        pass_off_q <= cfg_glb[IJ2_GLB_REC_OFF_LSB+:32] +
            {10'd0, job_q[JOB_K+:IJ2_DESC_BLK_W], IJ2_REC_PASS_OFF[10:0]};
        slot_addr_q <= cfg_glb[IJ2_GLB_SLOT_BASE_LSB+:32] +
            ({24'd0, job_q[JOB_SLOT+:8]} << cfg_glb[IJ2_GLB_SLOT_LOG2_LSB+:5]);
        pass_q <= {PASS_W{1'b0}};
      end
      S_P_NEXT: begin
        pass_q <= pass_q + 1'b1;
        check_index_q <= {{PASS_W{1'b0}}, 1'b1};
      end
      S_O_CHK: begin
        check_index_q <= check_index_q + 1'b1;
      end
      S_O_HDR: begin
        out_index_q <= {{PASS_W{1'b0}}, 1'b1};
      end
      S_O_PUSH: begin
        if (wq_in_ready) begin
          out_index_q <= out_index_q + 1'b1;
        end
      end
      default: begin
      end
    endcase
  end

  // sum the passes and test the slopes
  ij2_pcrd_hull_slope u_slope (
      .clk(clk),
      .state_q(state_q),
      .job_q(job_q),
      .pass_q(pass_q),
      .rec_data(rq_out_data),
      .stack_rdata(stack_rdata),
      .top_q(top_q),
      .second_q(second_q),
      .no_gain(no_gain),
      .no_length(no_length),
      .pop_now(pop_now)
  );

  // stack RAM port
  always @(*) begin
    stack_en = 1'b0;
    stack_we = 1'b0;
    stack_addr = {PASS_W{1'b0}};
    stack_wdata = second_q;
    case (state_q)
      S_POP: begin
        stack_en   = (depth_q > 2);
        stack_addr = depth_q[PASS_W-1:0] - {{(PASS_W - 2) {1'b0}}, 2'd3};
      end
      S_PUSH: begin
        stack_en   = (depth_q >= 2);
        stack_we   = 1'b1;
        stack_addr = depth_q[PASS_W-1:0] - {{(PASS_W - 2) {1'b0}}, 2'd2};
      end
      S_O_CHK: begin
        stack_en   = 1'b1;
        stack_addr = check_index_q[PASS_W-1:0];
      end
      // The top two vertices come from their flops, and their RAM words may never have been
      // written, so they are not read.
      S_O_RD: begin
        stack_en   = (out_index_q + 1'b1 != depth_q) &&
            (out_index_q + {{(PASS_W - 1) {1'b0}}, 2'd2} != depth_q);
        stack_addr = out_index_q[PASS_W-1:0];
      end
      default: begin
      end
    endcase
  end

  ij2_pcrd_hull_stack u_stack (
      .clk(clk),
      .rst_n(rst_n),
      .clear(state_q == S_SETUP1),
      .en(stack_en),
      .we(stack_we),
      .addr(stack_addr),
      .wdata(stack_wdata),
      .rdata(stack_rdata),
      .cor(cor),
      .unc(stack_unc_q)
  );

  assign vote_err = state_vote_err | depth_vote_err | read_vote_err | write_vote_err;

  // weight the hull vertices and form the beats
  ij2_pcrd_hull_weight u_weight (
      .clk(clk),
      .state_q(state_q),
      .job_q(job_q),
      .cfg_job(cfg_job),
      .depth_q(depth_q),
      .out_index_q(out_index_q),
      .top_q(top_q),
      .second_q(second_q),
      .stack_rdata(stack_rdata),
      .hull_lost(hull_lost),
      .wq_in_valid(wq_in_valid),
      .wq_in_data(wq_in_data)
  );

  // Sort failed hull bursts by block. A realloc job starts only with every response in, so an
  // older block always shares the slot of the last block set up.
  assign in_block = (state_q != S_IDLE) && (state_q != S_EOT);
  assign own_fail = wr_fail_valid && !wr_fail_fix && in_block && (burst_tag == burst_tag_in);
  assign old_fail = wr_fail_valid && !wr_fail_fix && !(in_block && (burst_tag == burst_tag_in));
  assign fix_due = failed_q || beat_lost || fix_pending_q;
  assign drain_done = wr_idle && rd_idle && wr_older_idle && (!fixing_q || wr_responses_idle);

  always @(posedge clk) begin
    if (old_fail) begin
      fix_tag_q  <= burst_tag;
      fix_addr_q <= slot_addr_q + cfg_glb[IJ2_GLB_HULL_OFF_LSB+:32] +
          {10'd0, burst_tag[TAG_K+:IJ2_DESC_BLK_W], 11'd0};
      fix_slot_q <= slot_q;
    end
  end

  // list the block whose header rewrite failed
  assign void_add  = wr_fail_valid && wr_fail_fix;
  assign void_slot = fix_old_q ? fix_slot_q : job_q[JOB_SLOT+:8];
  assign void_k    = burst_tag[TAG_K+:IJ2_DESC_BLK_W];

  // pass record reads
  always @(*) begin
    rq_out_ready = (state_q == S_P_WAIT);
  end

  wire rd_queue_cor;

  assign hull_lost = rd_err_q | stack_unc_q | rec_unc_q;

  // A hull beat that left its queue damaged is already in memory, and the header can promise
  // segments that no longer hold. Once every burst of the block is answered, the header is
  // written again as an empty hull, so the block gets zero passes as for a lost pass record.
  assign beat_lost = beat_unc_q | wr_queue_unc;
  assign fix_start = (state_q == S_FIX_WAIT) && wr_responses_idle;

  ij2_pcrd_hull_rd u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .start(state_q == S_SETUP1),
      .start_addr(slot_addr_q + pass_off_q),
      .npass(npass),
      .idle(rd_idle),
      .rec_valid(rq_out_valid),
      .rec_ready(rq_out_ready),
      .rec_data(rq_out_data),
      .mem_ar_valid(mem_ar_valid),
      .mem_ar_ready(mem_ar_ready),
      .mem_ar_addr(mem_ar_addr),
      .mem_ar_len(mem_ar_len),
      .mem_r_valid(mem_r_valid),
      .mem_r_data(mem_r_data),
      .mem_r_last(mem_r_last),
      .mem_r_err(mem_r_err),
      .vote_err(read_vote_err),
      .queue_cor(rd_queue_cor),
      .queue_unc(rd_queue_unc)
  );

  // hull writes
  assign burst_tag_in = {
    job_q[JOB_BANK],
    job_q[JOB_K+:IJ2_DESC_BLK_W],
    job_q[JOB_SB+:2],
    job_q[JOB_RES+:3],
    job_q[JOB_TILE+:IJ2_TILE_IDX_W],
    job_q[JOB_BAND+:2]
  };

  ij2_pcrd_hull_wr u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .start(state_q == S_SETUP1 || fix_start),
      .start_addr((fix_start && fix_pending_q) ? fix_addr_q : slot_addr_q + hull_off_q),
      .block_tag((fixing_q && fix_old_q) ? fix_tag_q : burst_tag_in),
      .fix(fixing_q),
      .flush(out_done_q || state_q == S_DRAIN),
      .idle(wr_idle),
      .responses_idle(wr_responses_idle),
      .older_idle(wr_older_idle),
      .beat_valid(wq_in_valid),
      .beat_ready(wq_in_ready),
      .beat_data(wq_in_data),
      .fail_valid(wr_fail_valid),
      .fail_tag(burst_tag),
      .fail_fix(wr_fail_fix),
      .mem_aw_valid(mem_aw_valid),
      .mem_aw_ready(mem_aw_ready),
      .mem_aw_addr(mem_aw_addr),
      .mem_aw_len(mem_aw_len),
      .mem_w_valid(mem_w_valid),
      .mem_w_ready(mem_w_ready),
      .mem_w_data(mem_w_data),
      .mem_w_last(mem_w_last),
      .mem_b_valid(mem_b_valid),
      .mem_b_err(mem_b_err),
      .vote_err(write_vote_err),
      .queue_cor(wr_queue_cor),
      .queue_unc(wr_queue_unc)
  );

  // finished tile word
  assign tq_in_valid = (state_q == S_EOT) && wr_responses_idle;
  assign tq_in_data = {
    job_q[JOB_LOSSY],
    IJ2_TMSG_EMIT,
    job_q[JOB_REALLOC] ? {IJ2_DESC_BLK_W{1'b0}} : job_q[JOB_K+:IJ2_DESC_BLK_W],
    job_q[JOB_SLOT+:8],
    job_q[JOB_TILE+:IJ2_TILE_W],
    job_q[JOB_BAND+:2],
    job_q[JOB_BANK]
  };

  // queue finished tiles and events
  wire out_queue_cor;
  wire out_queue_unc;

  ij2_pcrd_hull_out u_out (
      .clk(clk),
      .rst_n(rst_n),
      .job_q(job_q),
      .hdr_ready(state_q == S_O_HDR && wq_in_ready),
      .rd_err_q(rd_err_q),
      .stack_unc_q(stack_unc_q),
      .rec_unc_q(rec_unc_q),
      .beat_lost(fix_start && !fix_pending_q && beat_lost),
      .wr_fail_valid(wr_fail_valid),
      .wr_fail_lost(void_lost),
      .burst_tag(burst_tag),
      .tq_in_valid(tq_in_valid),
      .tq_in_ready(tq_in_ready),
      .tq_in_data(tq_in_data),
      .tile_valid(tile_valid),
      .tile_ready(tile_ready),
      .tile_data(tile_data),
      .ev_valid(ev_valid),
      .ev_ready(ev_ready),
      .ev_data(ev_data),
      .queue_cor(out_queue_cor),
      .queue_unc(out_queue_unc)
  );

  // Fields and status this module leaves unused, gathered for the linter.
  wire unused_inputs = &{1'b0, cfg_glb};

  // queue errors to the unit
  assign queue_cor = out_queue_cor | rd_queue_cor | wr_queue_cor;
  assign queue_unc = out_queue_unc | rd_queue_unc | wr_queue_unc;

endmodule
