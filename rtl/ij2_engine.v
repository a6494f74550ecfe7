// Tier-1 block coder engine

`include "ij2_widths.vh"

module ij2_engine #(
    parameter ENGINE_ID = 0,
    parameter FRAME_W = 1890,
    parameter GLB_W = 336
) (
    input wire clk,
    input wire rst_n,

    // configuration
    input wire [FRAME_W-1:0] cfg_frame,
    input wire [  GLB_W-1:0] cfg_glb,

    // jobs and results
    input  wire        job_valid,
    output wire        job_ready,
    input  wire [`IJ2_JOB_W-1:0] job_data,
    output wire        res_valid,
    output wire [`IJ2_RES_W-1:0] res_data,
    output wire        start_valid,
    output wire [`IJ2_JOBID_W-1:0] start_id,
    input  wire        kill_valid,
    input  wire [`IJ2_JOBID_W-1:0] kill_id,

    // external memory
    output wire         mem_ar_valid,
    input  wire         mem_ar_ready,
    output wire [`IJ2_ADDR_W-1:0] mem_ar_addr,
    output wire [`IJ2_LEN_W-1:0] mem_ar_len,
    input  wire         mem_r_valid,
    input  wire [`IJ2_DATA_W-1:0] mem_r_data,
    input  wire         mem_r_last,
    input  wire         mem_r_err,
    output wire         mem_aw_valid,
    input  wire         mem_aw_ready,
    output wire [`IJ2_ADDR_W-1:0] mem_aw_addr,
    output wire [`IJ2_LEN_W-1:0] mem_aw_len,
    output wire         mem_w_valid,
    input  wire         mem_w_ready,
    output wire [`IJ2_DATA_W-1:0] mem_w_data,
    output wire [`IJ2_STRB_W-1:0] mem_w_strb,
    output wire         mem_w_last,
    input  wire         mem_b_valid,
    input  wire         mem_b_err,

    // events and corrected errors
    output wire        ev_valid,
    input  wire        ev_ready,
    output wire [`IJ2_EV_W-1:0] ev_data,
    output wire [`IJ2_NCOR-1:0] cor
);

  `include "ij2_defs.vh"

  // name the job slot states
  localparam [2:0] SL_FREE = 3'd0;
  localparam [2:0] SL_WAIT = 3'd1;
  localparam [2:0] SL_LOAD = 3'd2;
  localparam [2:0] SL_READY = 3'd3;
  localparam [2:0] SL_CODE = 3'd4;
  localparam [2:0] SL_BASE = 3'd5;

  // name the coder states
  localparam [2:0] CD_IDLE = 3'd0;
  localparam [2:0] CD_PREP = 3'd1;
  localparam [2:0] CD_RUN = 3'd2;
  localparam [2:0] CD_DRAIN = 3'd3;
  localparam [2:0] CD_RESULT = 3'd4;

  wire    [87:0] job_q         [0:1];
  wire    [ 1:0] job_vote_cor;
  wire    [ 1:0] job_vote_unc;
  wire    [31:0] tile_base_q   [0:1];
  reg     [31:0] tile_base_d   [0:1];
  wire    [ 1:0] lost_q;
  reg     [ 1:0] lost_d;
  wire    [ 1:0] killed_q;
  reg     [ 1:0] killed_d;
  reg     [ 2:0] slot_d        [0:1];
  wire    [ 2:0] slot_q        [0:1];
  wire    [ 1:0] slot_vote_err;
  wire           older_q;
  reg            older_d;
  wire           ready_en_q;

  wire           ld_slot_q;
  reg            ld_slot_d;
  wire           ld_start_q;
  reg            ld_start_d;
  wire    [31:0] ld_base_q;
  reg     [31:0] ld_base_d;
  wire    [31:0] ld_roi_base_q;
  reg     [31:0] ld_roi_base_d;
  wire    [ 4:0] roi_shift_q;
  reg     [ 4:0] roi_shift_d;

  reg     [ 2:0] cd_d;
  wire    [ 2:0] cd_q;
  wire           cd_vote_err;
  wire           cd_slot_q;
  reg            cd_slot_d;
  wire           cd_start_q;
  reg            cd_start_d;
  wire           cd_empty_q;
  reg            cd_empty_d;
  wire    [ 1:0] cd_status_q;
  reg     [ 1:0] cd_status_d;
  wire    [ 5:0] cd_event_q;
  reg     [ 5:0] cd_event_d;
  wire    [31:0] cw_base_q;
  reg     [31:0] cw_base_d;
  wire    [31:0] rec_base_q;
  reg     [31:0] rec_base_d;
  wire    [ 5:0] style_q;
  reg     [ 5:0] style_d;
  wire    [ 3:0] low_plane_q;
  reg     [ 3:0] low_plane_d;
  wire    [ 3:0] cd_drop;
  wire    [ 4:0] cw_log2_q;
  reg     [ 4:0] cw_log2_d;
  wire    [ 6:0] cd_width_q;
  reg     [ 6:0] cd_width_d;
  wire    [ 6:0] cd_height_q;
  reg     [ 6:0] cd_height_d;
  wire           res_valid_q;
  reg            res_valid_d;
  reg     [68:0] res_data_q;
  wire           start_valid_q;
  reg            start_valid_d;
  reg     [ 5:0] start_id_q;
  wire           ctl_vote_err;
  wire           setup_vote_err;

  wire    [31:0] glb_slot_base;
  wire    [ 4:0] glb_slot_log2;
  wire    [ 4:0] glb_cw_log2;
  wire    [31:0] glb_cw_off;
  wire    [31:0] glb_rec_off;
  wire    [31:0] glb_roi_off;

  wire           job_fire;
  wire           new_slot;
  wire           load_pick;
  wire           load_slot;
  wire           code_pick;
  wire           code_slot;
  wire           ld_done;
  wire           ld_err;
  wire           ld_idle;
  wire           ld_abort;
  wire           cm_done;
  wire           cm_idle;
  wire           cm_abort;
  wire           mq_done;
  wire           mq_wr_err;
  wire    [ 6:0] mq_npasses;
  wire    [19:0] mq_len;
  wire    [31:0] mq_crc;
  wire           mq_ctx_err;
  wire           mq_vote_cor;
  wire           mq_rec_cor;
  wire           cm_vote_err;
  wire           mq_rec_unc;
  wire           mq_idle;
  wire           blk_unc;
  wire           state_unc;
  wire           blk_cor;
  wire           state_cor;
  wire           fault;
  wire           job_queue_unc;
  wire    [87:0] cd_job;
  wire    [ 4:0] cd_mb;
  wire    [ 4:0] cd_zbp;
  wire    [ 4:0] cd_planes;
  wire    [87:0] ld_job;

  integer        slot;

  // pick the global settings
  assign glb_slot_base = cfg_glb[IJ2_GLB_SLOT_BASE_LSB+:32];
  assign glb_slot_log2 = cfg_glb[IJ2_GLB_SLOT_LOG2_LSB+:5];
  assign glb_cw_log2 = cfg_glb[IJ2_GLB_CW_LOG2_LSB+:5];
  assign glb_cw_off = cfg_glb[IJ2_GLB_CW_OFF_LSB+:32];
  assign glb_rec_off = cfg_glb[IJ2_GLB_REC_OFF_LSB+:32];
  assign glb_roi_off = cfg_glb[IJ2_GLB_ROI_OFF_LSB+:32];

  // accept into a free slot
  assign job_ready = ready_en_q & ((slot_q[0] == SL_FREE) | (slot_q[1] == SL_FREE));
  assign job_fire = job_valid & job_ready;
  assign new_slot = (slot_q[0] == SL_FREE) ? 1'b0 : 1'b1;

  // load the older waiting job first
  assign load_pick = ld_idle & ~ld_start_q & ((slot_q[0] == SL_WAIT) | (slot_q[1] == SL_WAIT));
  assign load_slot = (slot_q[older_q] == SL_WAIT) ? older_q : ~older_q;
  assign ld_job = job_q[load_slot];

  // code the older loaded job first
  assign code_pick = (cd_q == CD_IDLE) & ((slot_q[0] == SL_READY) | (slot_q[1] == SL_READY));
  assign code_slot = (slot_q[older_q] == SL_READY) ? older_q : ~older_q;

  // step the slot states
  always @(*) begin
    for (slot = 0; slot < 2; slot = slot + 1) begin
      slot_d[slot] = slot_q[slot];
      case (slot_q[slot])
        SL_FREE: begin
          if (job_fire && new_slot == slot[0]) begin
            slot_d[slot] = SL_BASE;
          end
        end
        SL_BASE: begin
          slot_d[slot] = killed_q[slot] ? SL_FREE : SL_WAIT;
        end
        SL_WAIT: begin
          if (killed_q[slot]) begin
            slot_d[slot] = SL_FREE;
          end else if (load_pick && load_slot == slot[0]) begin
            slot_d[slot] = (job_q[slot][IJ2_DESC_ZBP_LSB+:5] >= job_q[slot][IJ2_DESC_MB_LSB+:5]) ?
                SL_READY : SL_LOAD;
          end
        end
        SL_LOAD: begin
          if (ld_slot_q == slot[0] && ld_idle && !ld_start_q) begin
            slot_d[slot] = killed_q[slot] ? SL_FREE : SL_READY;
          end
        end
        SL_READY: begin
          if (killed_q[slot]) begin
            slot_d[slot] = SL_FREE;
          end else if (code_pick && code_slot == slot[0]) begin
            slot_d[slot] = SL_CODE;
          end
        end
        default: begin
          if (cd_slot_q == slot[0] && cd_q == CD_IDLE) begin
            slot_d[slot] = SL_FREE;
          end
        end
      endcase
    end
  end

  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < 2; slot_index = slot_index + 1) begin : g_slot
      ij2_vote_bit #(
          .WIDTH(3),
          .RESET_VALUE(SL_FREE)
      ) u_slot_vote (
          .clk  (clk),
          .rst_n(rst_n),
          .d    (slot_d[slot_index]),
          .q    (slot_q[slot_index]),
          .err  (slot_vote_err[slot_index])
      );

      // The job word steers every address, size and id of the job, so it is voted as a word and
      // scrubbed while it holds.
      ij2_vote_word #(
          .WIDTH(88)
      ) u_job_vote (
          .clk    (clk),
          .rst_n  (rst_n),
          .we     (job_fire && new_slot == slot_index),
          .d      (job_data),
          .q      (job_q[slot_index]),
          .err_cor(job_vote_cor[slot_index]),
          .err_unc(job_vote_unc[slot_index])
      );
    end
  endgenerate

  // step the slot contents
  always @(*) begin
    older_d  = older_q;
    lost_d   = lost_q;
    killed_d = killed_q;
    if (job_fire) begin
      older_d = (slot_q[~new_slot] == SL_FREE) ? new_slot : ~new_slot;
      lost_d[new_slot] = 1'b0;
      killed_d[new_slot] = 1'b0;
    end
    for (slot = 0; slot < 2; slot = slot + 1) begin
      if (kill_valid && slot_q[slot] != SL_FREE &&
          job_q[slot][IJ2_JOB_ID_LSB+:IJ2_JOBID_W] == kill_id) begin
        killed_d[slot] = 1'b1;
      end
      if (ld_done && ld_slot_q == slot[0]) begin
        lost_d[slot] = ld_err;
      end
    end
  end

  // The tile base is added in the cycle after the job is taken, from the slot's own copy, so
  // the dispatcher's job word reaches only flops across the die.
  always @(*) begin
    for (slot = 0; slot < 2; slot = slot + 1) begin
      tile_base_d[slot] = tile_base_q[slot];
      if (slot_q[slot] == SL_BASE) begin
        tile_base_d[slot] = glb_slot_base +
            ({24'd0, job_q[slot][IJ2_DESC_SLOT_LSB+:IJ2_DESC_SLOT_W]} << glb_slot_log2);
      end
    end
  end

  // start the loader
  always @(*) begin
    ld_slot_d = ld_slot_q;
    ld_start_d = 1'b0;
    ld_base_d = ld_base_q;
    ld_roi_base_d = ld_roi_base_q;
    if (load_pick && job_q[load_slot][IJ2_DESC_ZBP_LSB+:5] < job_q[load_slot][IJ2_DESC_MB_LSB+:5]) begin
      ld_slot_d  = load_slot;
      ld_start_d = 1'b1;
    end
    if (load_pick) begin
      ld_base_d = tile_base_q[load_slot] + {8'd0, ld_job[IJ2_DESC_BLK_LSB+:IJ2_DESC_BLK_W], 13'd0};
      ld_roi_base_d = tile_base_q[load_slot] + glb_roi_off +
          {12'd0, ld_job[IJ2_DESC_BLK_LSB+:IJ2_DESC_BLK_W], 9'd0};
    end
  end

  assign ld_abort = killed_q[ld_slot_q] & (slot_q[ld_slot_q] == SL_LOAD);

  // run the coder
  assign cd_job = job_q[cd_slot_q];
  assign cd_mb = cd_job[IJ2_DESC_MB_LSB+:5];
  assign cd_zbp = cd_job[IJ2_DESC_ZBP_LSB+:5];
  assign cd_planes = (cd_zbp >= cd_mb) ? 5'd0 : cd_mb - cd_zbp;

  // Bit-planes below CODING.DROP are not coded; a block with none above codes nothing.
  assign cd_drop = cfg_frame[cd_job[IJ2_DESC_BANK_LSB]*IJ2_CFG_W+IJ2_CFG_DROP_LSB+:4];
  // A lost coefficient or codeword word in a queue faults the job, which is then retried.
  assign fault = blk_unc | state_unc | mq_ctx_err | mq_rec_unc | job_queue_unc;
  assign cm_abort = (cd_q == CD_DRAIN);

  always @(*) begin
    cd_d = cd_q;
    case (cd_q)
      CD_IDLE: begin
        if (code_pick) begin
          cd_d = CD_PREP;
        end
      end
      CD_PREP: begin
        cd_d = (lost_q[cd_slot_q] || killed_q[cd_slot_q]) ? CD_RESULT : CD_RUN;
      end
      CD_RUN: begin
        if (fault || killed_q[cd_slot_q]) begin
          cd_d = CD_DRAIN;
        end else if (mq_done) begin
          cd_d = CD_RESULT;
        end
      end
      CD_DRAIN: begin
        if (cm_idle && mq_idle) begin
          cd_d = CD_RESULT;
        end
      end
      default: cd_d = CD_IDLE;
    endcase
  end

  ij2_vote_bit #(
      .WIDTH(3),
      .RESET_VALUE(CD_IDLE)
  ) u_cd_vote (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (cd_d),
      .q    (cd_q),
      .err  (cd_vote_err)
  );

  // step the coder's job registers
  always @(*) begin
    cd_slot_d = cd_slot_q;
    cd_start_d = 1'b0;
    cd_empty_d = cd_empty_q;
    cd_status_d = cd_status_q;
    cd_event_d = cd_event_q;
    start_valid_d = 1'b0;
    res_valid_d = 1'b0;
    if (cd_q == CD_IDLE && code_pick) begin
      cd_slot_d = code_slot;
      start_valid_d = 1'b1;
    end
    if (cd_q == CD_PREP) begin
      cd_start_d  = ~lost_q[cd_slot_q] & ~killed_q[cd_slot_q];
      cd_empty_d  = ({1'b0, cd_drop} >= cd_planes);
      cd_status_d = lost_q[cd_slot_q] ? IJ2_ST_LOST : IJ2_ST_DONE;
      cd_event_d  = lost_q[cd_slot_q] ? IJ2_EVC_COEF_RERR : 6'd0;
    end
    if (cd_q == CD_RUN && fault) begin
      cd_status_d = IJ2_ST_FAULT;
      cd_event_d = blk_unc ? IJ2_EVC_BLKMEM_UNC : (state_unc ? IJ2_EVC_STATE_UNC :
          (mq_ctx_err ? IJ2_EVC_MQ_CTX : (mq_rec_unc ? IJ2_EVC_REC_UNC : IJ2_EVC_QUEUE_UNC)));
    end
    if (cd_q == CD_RUN && mq_done && !fault && mq_wr_err) begin
      cd_status_d = IJ2_ST_CWERR;
      cd_event_d  = IJ2_EVC_CW_WERR;
    end
    if (cd_q == CD_RESULT && !killed_q[cd_slot_q]) begin
      res_valid_d = 1'b1;
    end
  end

  // set up the job's addresses and coding settings
  always @(*) begin
    cw_base_d = cw_base_q;
    rec_base_d = rec_base_q;
    style_d = style_q;
    low_plane_d = low_plane_q;
    roi_shift_d = roi_shift_q;
    cw_log2_d = cw_log2_q;
    cd_width_d = cd_width_q;
    cd_height_d = cd_height_q;
    if (cd_q == CD_PREP) begin
      cw_base_d = tile_base_q[cd_slot_q] + glb_cw_off +
          ({21'd0, cd_job[IJ2_DESC_BLK_LSB+:IJ2_DESC_BLK_W]} << glb_cw_log2);
      rec_base_d = tile_base_q[cd_slot_q] + glb_rec_off +
          {10'd0, cd_job[IJ2_DESC_BLK_LSB+:IJ2_DESC_BLK_W], 11'd0};
      style_d = cfg_frame[cd_job[IJ2_DESC_BANK_LSB]*IJ2_CFG_W+IJ2_CFG_CBS_LSB+:6];
      low_plane_d = cd_drop;
      roi_shift_d = cfg_frame[cd_job[IJ2_DESC_BANK_LSB]*IJ2_CFG_W+IJ2_CFG_ROISH_LSB+:5];
      cw_log2_d = glb_cw_log2;
      cd_width_d = cd_job[IJ2_DESC_WIDTH_LSB+:IJ2_DESC_DIM_W];
      cd_height_d = cd_job[IJ2_DESC_HEIGHT_LSB+:IJ2_DESC_DIM_W];
    end
  end

  // Vote the slot and coder control bits and the job's addresses and settings, because a flip
  // there codes or writes the wrong block without any other trace. The start id and the result
  // word are read only in the cycle after they are written, so they are left plain.
  localparam CTL_W = 21;
  localparam SETUP_W = 4 * 32 + 2 * 32 + 5 + 6 + 4 + 5 + 2 * IJ2_DESC_DIM_W;
  localparam [CTL_W-1:0] CTL_RESET = {{(CTL_W - 2) {1'b0}}, IJ2_ST_DONE[1:0]};

  ij2_vote_bit #(
      .WIDTH(CTL_W),
      .RESET_VALUE(CTL_RESET)
  ) u_ctl_vote (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({1'b1, older_d, lost_d, killed_d, ld_slot_d, ld_start_d, cd_slot_d, cd_start_d,
              cd_empty_d, start_valid_d, res_valid_d, cd_event_d, cd_status_d}),
      .q    ({ready_en_q, older_q, lost_q, killed_q, ld_slot_q, ld_start_q, cd_slot_q, cd_start_q,
              cd_empty_q, start_valid_q, res_valid_q, cd_event_q, cd_status_q}),
      .err  (ctl_vote_err)
  );

  ij2_vote_bit #(
      .WIDTH(SETUP_W)
  ) u_setup_vote (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({ld_base_d, ld_roi_base_d, cw_base_d, rec_base_d, tile_base_d[1], tile_base_d[0],
              roi_shift_d, style_d, low_plane_d, cw_log2_d, cd_width_d, cd_height_d}),
      .q    ({ld_base_q, ld_roi_base_q, cw_base_q, rec_base_q, tile_base_q[1], tile_base_q[0],
              roi_shift_q, style_q, low_plane_q, cw_log2_q, cd_width_q, cd_height_q}),
      .err  (setup_vote_err)
  );

  // hold the start id and the result word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_id_q <= 6'd0;
    end else if (cd_q == CD_IDLE && code_pick) begin
      start_id_q <= job_q[code_slot][IJ2_JOB_ID_LSB+:IJ2_JOBID_W];
    end
  end

  always @(posedge clk) begin
    if (cd_q == CD_RESULT) begin
      res_data_q[IJ2_RES_ID_LSB+:IJ2_JOBID_W] <= cd_job[IJ2_JOB_ID_LSB+:IJ2_JOBID_W];
      res_data_q[IJ2_RES_STATUS_LSB+:2] <= cd_status_q;
      res_data_q[IJ2_RES_TRY_LSB+:2] <= cd_job[IJ2_JOB_TRY_LSB+:2];
      if (cd_status_q == IJ2_ST_DONE) begin
        res_data_q[IJ2_RES_NPASS_LSB+:IJ2_RES_NPASS_W] <= mq_npasses;
        res_data_q[IJ2_RES_LEN_LSB+:IJ2_RES_LEN_W] <= mq_len;
        res_data_q[IJ2_RES_CRC_LSB+:32] <= mq_crc;
      end else begin
        res_data_q[IJ2_RES_NPASS_LSB+:IJ2_RES_NPASS_W] <= 7'd0;
        res_data_q[IJ2_RES_LEN_LSB+:IJ2_RES_LEN_W] <= 20'd0;
        res_data_q[IJ2_RES_CRC_LSB+:32] <= 32'd0;
      end
    end
  end

  // load, store and model the block
  wire        dec_valid;
  wire        dec_ready;
  wire        dec_pass_end;
  wire        dec_last;
  wire [ 4:0] dec_cx;
  wire        dec_bit;
  wire [31:0] dec_dist;

  wire t1cm_queue_cor;
  wire t1cm_queue_unc;

  ij2_t1cm u_t1cm (
      .clk         (clk),
      .rst_n       (rst_n),
      .ld_start    (ld_start_q),
      .ld_abort    (ld_abort),
      .ld_bank     (ld_slot_q),
      .ld_base     (ld_base_q),
      .ld_width    (job_q[ld_slot_q][IJ2_DESC_WIDTH_LSB+:IJ2_DESC_DIM_W]),
      .ld_height   (job_q[ld_slot_q][IJ2_DESC_HEIGHT_LSB+:IJ2_DESC_DIM_W]),
      .ld_roi_mode (job_q[ld_slot_q][IJ2_DESC_ROI_LSB+:2]),
      .ld_roi_base (ld_roi_base_q),
      .ld_done     (ld_done),
      .ld_err      (ld_err),
      .ld_idle     (ld_idle),
      .cm_start    (cd_start_q & ~cd_empty_q),
      .cm_abort    (cm_abort),
      .cm_bank     (cd_slot_q),
      .cm_width    (cd_width_q),
      .cm_height   (cd_height_q),
      .cm_nplanes  (cd_planes),
      .cm_orient   (cd_job[IJ2_DESC_SB_LSB+:2]),
      .cm_style    (style_q),
      .cm_low_plane(low_plane_q),
      .cm_roi_shift(roi_shift_q),
      .cm_done     (cm_done),
      .cm_idle     (cm_idle),
      .dec_valid   (dec_valid),
      .dec_ready   (dec_ready),
      .dec_pass_end(dec_pass_end),
      .dec_last    (dec_last),
      .dec_cx      (dec_cx),
      .dec_bit     (dec_bit),
      .dec_dist    (dec_dist),
      .mem_ar_valid(mem_ar_valid),
      .mem_ar_ready(mem_ar_ready),
      .mem_ar_addr (mem_ar_addr),
      .mem_ar_len  (mem_ar_len),
      .mem_r_valid (mem_r_valid),
      .mem_r_data  (mem_r_data),
      .mem_r_last  (mem_r_last),
      .mem_r_err   (mem_r_err),
      .blk_unc     (blk_unc),
      .state_unc   (state_unc),
      .blk_cor     (blk_cor),
      .state_cor   (state_cor),
      .vote_err    (cm_vote_err),
      .queue_cor(t1cm_queue_cor),
      .queue_unc(t1cm_queue_unc)
  );

  wire mq_queue_cor;
  wire mq_queue_unc;

  // MQ coder and writer
  ij2_mq u_mq (
      .clk         (clk),
      .rst_n       (rst_n),
      .init        (cd_start_q),
      .empty       (cd_empty_q),
      .abort       (cm_abort),
      .style       (style_q),
      .cw_base     (cw_base_q),
      .cw_log2     (cw_log2_q),
      .rec_base    (rec_base_q),
      .dec_valid   (dec_valid),
      .dec_ready   (dec_ready),
      .dec_pass_end(dec_pass_end),
      .dec_last    (dec_last),
      .dec_cx      (dec_cx),
      .dec_bit     (dec_bit),
      .dec_dist    (dec_dist),
      .mem_aw_valid(mem_aw_valid),
      .mem_aw_ready(mem_aw_ready),
      .mem_aw_addr (mem_aw_addr),
      .mem_aw_len  (mem_aw_len),
      .mem_w_valid (mem_w_valid),
      .mem_w_ready (mem_w_ready),
      .mem_w_data  (mem_w_data),
      .mem_w_strb  (mem_w_strb),
      .mem_w_last  (mem_w_last),
      .mem_b_valid (mem_b_valid),
      .mem_b_err   (mem_b_err),
      .done        (mq_done),
      .wr_err      (mq_wr_err),
      .npasses     (mq_npasses),
      .cw_len      (mq_len),
      .cw_crc      (mq_crc),
      .ctx_err     (mq_ctx_err),
      .vote_cor    (mq_vote_cor),
      .rec_cor     (mq_rec_cor),
      .rec_unc     (mq_rec_unc),
      .idle        (mq_idle),
      .queue_cor(mq_queue_cor),
      .queue_unc(mq_queue_unc)
  );

  // hold the event of a finished job until the log takes it
  wire        ev_push;
  wire [63:0] ev_entry;
  wire        ev_in_ready;
  wire [ 2:0] ev_count;
  reg  [ 6:0] ev_lost_q;

  assign ev_push = (cd_q == CD_RESULT) && !killed_q[cd_slot_q] && (cd_event_q != 6'd0);
  assign ev_entry = {
    cd_event_q,
    cd_job[IJ2_DESC_BAND_LSB+:2],
    cd_job[IJ2_DESC_TILE_LSB+:IJ2_TILE_IDX_W],
    cd_job[IJ2_DESC_RES_LSB+:3],
    cd_job[IJ2_DESC_SB_LSB+:2],
    cd_job[IJ2_DESC_BLK_LSB+:IJ2_DESC_BLK_W],
    ENGINE_ID[3:0],
    cd_job[IJ2_DESC_BANK_LSB],
    ev_lost_q,
    14'd0,
    cd_job[IJ2_JOB_TRY_LSB+:2]
  };

  // queue error pulses
  wire [0:0] fifo_cor;
  wire [0:0] fifo_unc;

  ij2_fifo #(
      .WIDTH(64),
      .DEPTH(4),
      .DROP_UNC(1)
  ) u_ev_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ev_push),
      .in_ready (ev_in_ready),
      .in_data  (ev_entry),
      .out_valid(ev_valid),
      .out_ready(ev_ready),
      .out_data (ev_data),
      .count    (ev_count),
      .err_cor(fifo_cor[0]),
      .err_unc(fifo_unc[0])
  );

  // Tell an entry dropped as uncorrectable from one taken as read, which raises the same flag a
  // cycle later.
  reg         ev_taken_q;
  wire        ev_dropped;
  wire [ 7:0] ev_lost_sum;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_taken_q <= 1'b0;
    end else begin
      ev_taken_q <= ev_valid & ev_ready;
    end
  end

  assign ev_dropped = fifo_unc[0] & ~ev_taken_q;
  assign ev_lost_sum = {1'b0, ev_lost_q} + {7'd0, ev_push & ~ev_in_ready} + {7'd0, ev_dropped};

  // count events lost to a full queue or dropped, reported in the next one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_lost_q <= 7'd0;
    end else if (ev_push && ev_in_ready) begin
      ev_lost_q <= {6'd0, ev_dropped};
    end else if (ev_lost_sum[7]) begin
      ev_lost_q <= 7'h7F;
    end else begin
      ev_lost_q <= ev_lost_sum[6:0];
    end
  end

  // drive the outputs
  assign res_valid = res_valid_q;
  assign res_data = res_data_q;
  assign start_valid = start_valid_q;
  assign start_id = start_id_q;

  assign cor[IJ2_COR_DWT] = 1'b0;
  assign cor[IJ2_COR_BLKMEM] = blk_cor | mq_rec_cor | (|fifo_cor) | mq_queue_cor | t1cm_queue_cor;
  assign cor[IJ2_COR_STATE] = state_cor;
  assign cor[IJ2_COR_T2] = 1'b0;
  assign cor[IJ2_COR_LOG] = 1'b0;
  assign cor[IJ2_COR_VOTE] = mq_vote_cor | cd_vote_err | (|slot_vote_err) | cm_vote_err |
      (|job_vote_cor) | ctl_vote_err | setup_vote_err;

  // Fields and status this unit leaves unused, gathered for the linter.
  wire unused_inputs = &{1'b0, cfg_glb, cm_done, ld_job, ev_count};

  // A job word with three different copies faults its job, which is then retried.
  assign job_queue_unc = mq_queue_unc | t1cm_queue_unc | job_vote_unc[cd_slot_q];

endmodule
