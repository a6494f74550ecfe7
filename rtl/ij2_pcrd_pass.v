// Rate allocation passes over the hull segments

`include "ij2_widths.vh"

module ij2_pcrd_pass (
    input wire clk,
    input wire rst_n,

    // pass settings, held for the whole pass
    input wire run_go,
    input wire [1:0] run_kind,
    input wire run_all,
    input wire [2:0] run_layer,
    input wire [`IJ2_PCRD_CANDS*`IJ2_PCRD_KEY_W-1:0] cand_keys,
    input wire fill_en,
    input wire floor_self,
    input wire [31:0] slack_init,
    input wire [15:0] hdr_base,
    input wire [`IJ2_DESC_BLK_W-1:0] nblocks,
    input wire [`IJ2_ADDR_W-1:0] hull_base,
    input wire [`IJ2_ADDR_W-1:0] rec_base,
    input wire [7:0] pk_bytes,

    // results
    output wire run_busy,
    output wire [`IJ2_PCRD_CANDS*32-1:0] estimates,
    output wire [31:0] room,
    output wire [31:0] next_cost,
    output wire round_took,
    output wire [`IJ2_DESC_BLK_W:0] added_blocks,
    output wire writes_idle,
    output wire hdr_err_valid,
    output wire [`IJ2_DESC_BLK_W-1:0] hdr_err_block,
    output wire rec_err_valid,
    output wire sum_unc_valid,
    output wire [`IJ2_DESC_BLK_W-1:0] sum_unc_block,
    output wire cor,
    output wire vote_err,

    // hull reads
    output wire mem_ar_valid,
    input wire mem_ar_ready,
    output wire [`IJ2_ADDR_W-1:0] mem_ar_addr,
    output wire [`IJ2_LEN_W-1:0] mem_ar_len,
    input wire mem_r_valid,
    input wire [`IJ2_DATA_W-1:0] mem_r_data,
    input wire mem_r_last,
    input wire mem_r_err,

    // layer record writes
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
    output wire queue_cor
);

  `include "ij2_defs.vh"

  localparam K_W = IJ2_DESC_BLK_W;
  localparam LEN_W = IJ2_RES_LEN_W;
  localparam PASS_W = IJ2_RES_NPASS_W;
  localparam KEY_W = IJ2_PCRD_KEY_W;
  localparam CANDS = IJ2_PCRD_CANDS;
  localparam [1:0] RUN_COUNTS = IJ2_PCRD_RUN_COUNTS;
  localparam [1:0] RUN_SEARCH = IJ2_PCRD_RUN_SEARCH;
  localparam [1:0] RUN_COMMIT = IJ2_PCRD_RUN_COMMIT;

  // block summary: segment count, total passes, length and CRC of the codeword
  localparam B_COUNT = 0;
  localparam B_PASS = 7;
  localparam B_LEN = 14;
  localparam B_CRC = 34;
  localparam BLK_W = IJ2_PCRD_SUM_W;

  // marker of a block whose segments are on the way
  localparam M_K = 0;
  localparam M_COUNT = K_W;
  localparam M_W = K_W + PASS_W;

  // issue side
  wire [K_W:0] iss_k_q;
  wire iss_busy_q;
  wire iss_blk_valid_q;
  wire iss_seg_busy_q;
  reg [K_W:0] iss_k_d;
  reg iss_busy_d;
  reg iss_blk_valid_d;
  reg iss_seg_busy_d;
  reg [IJ2_ADDR_W-1:0] iss_addr_q;
  wire [PASS_W:0] iss_left_q;
  wire iss_floor_q;
  reg [PASS_W:0] iss_left_d;
  reg iss_floor_d;
  wire [4:0] iss_beats;
  wire [IJ2_ADDR_W-1:0] floor_addr;
  wire floor_lower;
  wire [1:0] floor_beats;
  wire [K_W:0] pend_q;
  wire [7:0] flight_q;
  reg [K_W:0] pend_d;
  reg [7:0] flight_d;
  localparam ISSUE_W = 2 * (K_W + 1) + (PASS_W + 1) + 12;
  wire [8:0] iss_to_page;
  wire [4:0] iss_burst;
  wire ar_fire;
  wire iss_lookup;

  // block summaries
  reg [K_W-1:0] count_k_q;
  reg blk_en;
  reg blk_we;
  reg [K_W-1:0] blk_addr;
  reg [BLK_W-1:0] blk_wdata;
  wire [BLK_W-1:0] blk_rdata;
  reg sum_wr_q;
  reg [K_W-1:0] sum_wr_addr_q;
  reg [BLK_W-1:0] sum_wr_data_q;

  // markers of blocks with segments in flight
  reg mq_in_valid;
  wire mq_in_ready;
  reg [M_W-1:0] mq_in_data;
  wire mq_out_valid;
  wire mq_out_ready;
  wire [M_W-1:0] mq_out_data;
  wire [$clog2(16):0] mq_count;

  // segment pipeline
  wire [KEY_W-1:0] cand_key[0:CANDS-1];
  reg [PASS_W-1:0] seg_index_q;
  reg r0_valid_q;
  reg r0_last_q;
  reg r0_first_q;
  reg r0_floor_q;
  reg r0_own_q;
  reg r0_err_q;
  reg [K_W-1:0] r0_k_q;
  reg [LEN_W+96-1:0] r0_data_q;
  reg s1_valid_q;
  reg s1_last_q;
  reg s1_first_q;
  reg s1_floor_q;
  reg s1_own_q;
  reg s1_err_q;
  reg [K_W-1:0] s1_k_q;
  reg [35:0] s1_prod_q[0:CANDS-1];
  reg [23:0] s1_fw_q;
  reg [LEN_W-1:0] s1_len_q;
  reg [LEN_W-1:0] s1_dl_q;
  reg [31:0] s1_crc_q;
  reg [PASS_W-1:0] s1_pass_q;
  reg [PASS_W-1:0] floor_lower_q;
  reg [PASS_W-1:0] floor_own_q;
  wire [PASS_W-1:0] floor_lower_now;
  wire forced;
  reg [CANDS-1:0] seg_pass;
  reg [CANDS-1:0] alive_q;
  reg s2_valid_q;
  reg s2_last_q;
  reg s2_first_q;
  reg [K_W-1:0] s2_k_q;
  reg [CANDS-1:0] s2_taken_q;
  reg [LEN_W-1:0] s2_len_q;
  reg [31:0] s2_crc_q;
  reg [PASS_W-1:0] s2_pass_q;
  reg s2_beyond_q;
  reg [31:0] s2_cost_has_q;
  reg [31:0] s2_cost_new_q;

  // fill and records
  reg [CANDS-1:0] new_q;
  wire [CANDS-1:0] new_now;
  reg [31:0] next_cost_q;
  reg filling_q;
  wire filling_now;
  reg untried_q;
  wire untried_now;
  wire [31:0] fill_cost;
  wire fill_take;
  wire [CANDS-1:0] take;
  reg [LEN_W-1:0] pick_len_q[0:CANDS-1];
  reg [31:0] pick_crc_q;
  reg [PASS_W-1:0] pick_pass_q;
  reg round_took_q;
  reg [31:0] room_q;
  reg [31:0] sum_len_q[0:CANDS-1];
  reg [K_W:0] sum_blocks_q[0:CANDS-1];
  reg [31:0] est_q[0:CANDS-1];
  reg cons_done_valid;
  reg [K_W-1:0] cons_done_k;
  wire [LEN_W-1:0] cons_done_len;
  wire [31:0] cons_done_crc;
  wire [PASS_W-1:0] cons_done_pass;

  // layer record writes
  reg rq_in_valid;
  reg [IJ2_ADDR_W+96-1:0] rq_in_data;
  wire [$clog2(16):0] rq_count;
  wire rec_idle;
  wire rec_done_valid;
  wire direct_record;
  integer cand;
  genvar lane;

  // candidate keys and estimates, one lane each
  generate
    for (lane = 0; lane < CANDS; lane = lane + 1) begin : g_lane
      assign cand_key[lane] = cand_keys[lane*KEY_W+:KEY_W];
      assign estimates[lane*32+:32] = est_q[lane];
    end
  endgenerate

  assign room = room_q;
  assign next_cost = next_cost_q;
  assign round_took = round_took_q;
  assign added_blocks = sum_blocks_q[0];
  assign writes_idle = rec_idle;
  assign hdr_err_valid = (run_kind == RUN_COUNTS) && mem_r_valid && mem_r_err;
  assign hdr_err_block = count_k_q;
  assign rec_err_valid = mem_b_valid && mem_b_err;

  `include "ij2_pcrd_float.vh"

  // a pass is busy while any of its beats or records is on the way
  assign run_busy = iss_busy_q || iss_blk_valid_q || iss_seg_busy_q ||
      (pend_q != {(K_W + 1) {1'b0}}) || (flight_q != 8'd0) || r0_valid_q || s1_valid_q ||
      s2_valid_q ||
      cons_done_valid || !rec_idle;

  // issue side: one block summary a cycle, then the block's segment reads
  assign iss_to_page = 9'd256 - {1'b0, iss_addr_q[11:4]};
  assign iss_burst = ({1'b0, iss_left_q} < 9'd16 && {1'b0, iss_left_q} <= iss_to_page) ?
      iss_left_q[4:0] : ((iss_to_page < 9'd16) ? iss_to_page[4:0] : 5'd16);
  assign iss_beats = iss_floor_q ? {3'd0, floor_beats} : iss_burst;
  assign mem_ar_valid = (run_kind == RUN_COUNTS) ? (iss_busy_q && flight_q < 8'd16) :
      (iss_seg_busy_q && flight_q < 8'd128);
  assign mem_ar_addr = (run_kind == RUN_COUNTS) ?
      (hull_base + {10'd0, iss_k_q[K_W-1:0], 11'd0}) : (iss_floor_q ? floor_addr : iss_addr_q);
  assign mem_ar_len = (run_kind == RUN_COUNTS) ? 4'd0 :
      (iss_floor_q ? {3'd0, floor_beats[1]} : iss_burst[3:0] - 4'd1);

  // A block first reads its record of the layer below, and in a later fill round its own record.
  assign floor_lower = (run_layer != 3'd0);
  assign floor_beats = {1'b0, floor_lower} + {1'b0, floor_self};
  assign floor_addr = rec_base + {10'd0, iss_k_q[K_W-1:0], 11'd0} + IJ2_REC_LAYER_OFF +
      {25'd0, run_layer - {2'd0, floor_lower}, 4'd0};
  assign ar_fire = mem_ar_valid & mem_ar_ready;
  assign iss_lookup = iss_busy_q && !iss_blk_valid_q && !iss_seg_busy_q &&
      (run_kind != RUN_COUNTS) && !sum_wr_q;

  // vote the issue control
  ij2_vote_bit #(
      .WIDTH(ISSUE_W)
  ) u_issue_vote (
      .clk(clk),
      .rst_n(rst_n),
      .d({iss_busy_d, iss_blk_valid_d, iss_seg_busy_d, iss_k_d, pend_d, flight_d, iss_left_d,
          iss_floor_d}),
      .q({iss_busy_q, iss_blk_valid_q, iss_seg_busy_q, iss_k_q, pend_q, flight_q, iss_left_q,
          iss_floor_q}),
      .err(vote_err)
  );

  // step the issue control
  always @(*) begin
    iss_busy_d = iss_busy_q;
    iss_blk_valid_d = iss_blk_valid_q;
    iss_seg_busy_d = iss_seg_busy_q;
    iss_k_d = iss_k_q;
    pend_d = pend_q;
    flight_d = flight_q;
    iss_left_d = iss_left_q;
    iss_floor_d = iss_floor_q;
    if (run_go) begin
      iss_busy_d = (nblocks != {K_W{1'b0}});
      iss_k_d = {(K_W + 1) {1'b0}};
    end else if (run_kind == RUN_COUNTS) begin
      if (ar_fire) begin
        iss_k_d = iss_k_q + 1'b1;
        if (iss_k_q + 1'b1 == {1'b0, nblocks}) begin
          iss_busy_d = 1'b0;
        end
      end
    end else begin
      // look the block up, then send its reads or its record
      if (iss_lookup) begin
        iss_blk_valid_d = 1'b1;
      end else if (iss_blk_valid_q) begin
        if (blk_rdata[B_COUNT+:PASS_W] != {PASS_W{1'b0}} && !run_all) begin
          if (mq_in_valid) begin
            iss_blk_valid_d = 1'b0;
            iss_seg_busy_d = 1'b1;
            iss_floor_d = (floor_beats != 2'd0);
            iss_left_d = {1'b0, blk_rdata[B_COUNT+:PASS_W]};
          end
        end else if (run_kind == RUN_SEARCH || direct_record) begin
          iss_blk_valid_d = 1'b0;
          iss_k_d = iss_k_q + 1'b1;
          if (iss_k_q + 1'b1 == {1'b0, nblocks}) begin
            iss_busy_d = 1'b0;
          end
        end
      end else if (iss_seg_busy_q && ar_fire && iss_floor_q) begin
        iss_floor_d = 1'b0;
      end else if (iss_seg_busy_q && ar_fire) begin
        iss_left_d = iss_left_q - {{(PASS_W - 4) {1'b0}}, iss_burst};
        if ({1'b0, iss_left_q} == {4'd0, iss_burst}) begin
          iss_seg_busy_d = 1'b0;
          iss_k_d = iss_k_q + 1'b1;
          if (iss_k_q + 1'b1 == {1'b0, nblocks}) begin
            iss_busy_d = 1'b0;
          end
        end
      end
    end

    // blocks whose record is still to come
    if (mq_in_valid && mq_in_ready && !cons_done_valid) begin
      pend_d = pend_q + 1'b1;
    end else if (!(mq_in_valid && mq_in_ready) && cons_done_valid && run_kind != RUN_COUNTS) begin
      pend_d = pend_q - 1'b1;
    end
    if (run_kind == RUN_COUNTS) begin
      pend_d = {(K_W + 1) {1'b0}};
    end

    // beats requested and not yet returned
    if (ar_fire && !mem_r_valid) begin
      flight_d = flight_q + ((run_kind == RUN_COUNTS) ? 8'd1 : {3'd0, iss_beats});
    end else if (ar_fire) begin
      flight_d = flight_q + ((run_kind == RUN_COUNTS) ? 8'd1 : {3'd0, iss_beats}) - 8'd1;
    end else if (mem_r_valid) begin
      flight_d = flight_q - 8'd1;
    end
  end

  always @(posedge clk) begin
    if (iss_blk_valid_q) begin
      iss_addr_q <= hull_base + {10'd0, iss_k_q[K_W-1:0], 11'd0} + 32'd16;
    end else if (ar_fire && !iss_floor_q) begin
      iss_addr_q <= iss_addr_q + {23'd0, iss_burst, 4'd0};
    end
  end

  // a marker for every block whose segments are requested
  always @(*) begin
    mq_in_valid = iss_blk_valid_q && (blk_rdata[B_COUNT+:PASS_W] != {PASS_W{1'b0}}) &&
        !run_all && (run_kind != RUN_COUNTS) && mq_in_ready && (run_kind == RUN_SEARCH ||
        {7'd0, rq_count} + pend_q < 12'd15);
    mq_in_data = {
      blk_rdata[B_COUNT+:PASS_W] + {{(PASS_W - 2) {1'b0}}, floor_beats}, iss_k_q[K_W-1:0]
    };
  end

  // queue error pulses
  wire [0:0] fifo_cor;

  ij2_fifo_vote #(
      .WIDTH(M_W),
      .DEPTH(16)
  ) u_marker_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(mq_in_valid),
      .in_ready(mq_in_ready),
      .in_data(mq_in_data),
      .out_valid(mq_out_valid),
      .out_ready(mq_out_ready),
      .out_data(mq_out_data),
      .count(mq_count),
      .err_cor(fifo_cor[0])
  );

  // The count run's header beat is registered before it is encoded and written, so the memory
  // read data reaches only a flop. A lookup waits for a pending write.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_wr_q <= 1'b0;
    end else begin
      sum_wr_q <= (run_kind == RUN_COUNTS) && mem_r_valid;
    end
  end

  always @(posedge clk) begin
    if (run_kind == RUN_COUNTS && mem_r_valid) begin
      sum_wr_addr_q <= count_k_q;
      sum_wr_data_q <= {BLK_W{1'b0}};
      if (!mem_r_err) begin
        sum_wr_data_q[B_COUNT+:PASS_W] <= mem_r_data[6:0];
        sum_wr_data_q[B_PASS+:PASS_W] <= mem_r_data[14:8];
        sum_wr_data_q[B_LEN+:LEN_W] <= mem_r_data[32+:LEN_W];
        sum_wr_data_q[B_CRC+:32] <= mem_r_data[95:64];
      end
    end
  end

  // block summaries: written by the count run, read by the issue side
  always @(*) begin
    blk_en = 1'b0;
    blk_we = 1'b0;
    blk_addr = iss_k_q[K_W-1:0];
    blk_wdata = sum_wr_data_q;
    if (sum_wr_q) begin
      blk_en   = 1'b1;
      blk_we   = 1'b1;
      blk_addr = sum_wr_addr_q;
    end else if (iss_lookup) begin
      blk_en = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (run_go) begin
      count_k_q <= {K_W{1'b0}};
    end else if (run_kind == RUN_COUNTS && mem_r_valid) begin
      count_k_q <= count_k_q + 1'b1;
    end
  end

  ij2_pcrd_pass_sum u_sum (
      .clk(clk),
      .rst_n(rst_n),
      .clear(run_go && run_kind == RUN_COUNTS),
      .en(blk_en),
      .we(blk_we),
      .addr(blk_addr),
      .wdata(blk_wdata),
      .rdata(blk_rdata),
      .cor(cor),
      .lost_valid(sum_unc_valid),
      .lost_block(sum_unc_block)
  );

  // segment test: distortion against threshold times length, one beat a cycle
  assign mq_out_ready = (run_kind != RUN_COUNTS) && mem_r_valid &&
      (seg_index_q + 1'b1 == mq_out_data[M_COUNT+:PASS_W]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_index_q <= {PASS_W{1'b0}};
      r0_valid_q  <= 1'b0;
      s1_valid_q  <= 1'b0;
      s2_valid_q  <= 1'b0;
    end else begin
      r0_valid_q <= (run_kind != RUN_COUNTS) && mem_r_valid;
      s1_valid_q <= r0_valid_q;
      s2_valid_q <= s1_valid_q && !s1_floor_q;
      if (run_go) begin
        seg_index_q <= {PASS_W{1'b0}};
      end else if ((run_kind != RUN_COUNTS) && mem_r_valid) begin
        seg_index_q <= mq_out_ready ? {PASS_W{1'b0}} : seg_index_q + 1'b1;
      end
    end
  end

  // Register each beat before the candidate multipliers, because the read data arrives late.
  always @(posedge clk) begin
    r0_last_q <= mq_out_ready;
    r0_floor_q <= (seg_index_q < {{(PASS_W - 2) {1'b0}}, floor_beats});
    r0_own_q <= floor_self && (seg_index_q + 1'b1 == {{(PASS_W - 2) {1'b0}}, floor_beats});
    r0_first_q <= (seg_index_q == {{(PASS_W - 2) {1'b0}}, floor_beats});
    r0_k_q <= mq_out_data[M_K+:K_W];
    r0_data_q <= mem_r_data[LEN_W+96-1:0];
    r0_err_q <= mem_r_err;
  end

  // stage 1: products of every candidate key with the length step
  always @(posedge clk) begin
    s1_last_q <= r0_last_q;
    s1_floor_q <= r0_floor_q;
    s1_own_q <= r0_own_q;
    s1_first_q <= r0_first_q;
    s1_k_q <= r0_k_q;
    for (cand = 0; cand < CANDS; cand = cand + 1) begin
      s1_prod_q[cand] <= {1'b1, cand_key[cand][10:0], 4'd0} * r0_data_q[96+:LEN_W];
    end
    s1_fw_q <= r0_data_q[95:72];
    s1_len_q <= r0_data_q[LEN_W-1:0];
    s1_dl_q <= r0_data_q[96+:LEN_W];
    s1_crc_q <= r0_data_q[63:32];
    s1_pass_q <= r0_data_q[70:64];
    s1_err_q <= r0_err_q;
  end

  // A floor beat that fails to read leaves the block without that floor.
  always @(posedge clk) begin
    if (s1_valid_q && s1_floor_q && s1_own_q) begin
      floor_own_q <= s1_err_q ? {PASS_W{1'b0}} : s1_len_q[PASS_W-1:0];
    end else if (s1_valid_q && s1_floor_q) begin
      floor_lower_q <= s1_err_q ? {PASS_W{1'b0}} : s1_len_q[PASS_W-1:0];
    end
  end

  assign floor_lower_now = floor_lower ? floor_lower_q : {PASS_W{1'b0}};
  assign forced = (s1_pass_q <= (floor_self ? floor_own_q : floor_lower_now));

  always @(*) begin
    for (cand = 0; cand < CANDS; cand = cand + 1) begin
      seg_pass[cand] = !s1_err_q &&
          (s1_fw_q >= float36(s1_prod_q[cand], cand_key[cand][KEY_W-1:11]));
    end
  end

  // stage 2: segments each candidate takes, the floor first, then the run of passing segments
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= {CANDS{1'b0}};
    end else if (s1_valid_q && !s1_floor_q) begin
      alive_q <= (s1_first_q ? {CANDS{1'b1}} : alive_q) & seg_pass;
    end
  end

  always @(posedge clk) begin
    s2_last_q <= s1_last_q;
    s2_first_q <= s1_first_q;
    s2_k_q <= s1_k_q;
    s2_taken_q <= {CANDS{forced}} | ((s1_first_q ? {CANDS{1'b1}} : alive_q) & seg_pass);
    s2_len_q <= s1_len_q;
    s2_crc_q <= s1_crc_q;
    s2_pass_q <= s1_pass_q;
    s2_beyond_q <= (s1_pass_q > floor_lower_now);
    s2_cost_has_q <= {12'd0, s1_dl_q} + 32'd2;
    s2_cost_new_q <= {12'd0, s1_dl_q} + 32'd5;
  end

  // Stage 3 fills on candidate 0: a block takes the segment after its taken ones when it fits in
  // the room, one segment a round.
  assign new_now = s2_first_q ? {CANDS{1'b0}} : new_q;
  assign filling_now = s2_first_q | filling_q;
  assign untried_now = s2_first_q | untried_q;
  assign fill_cost = new_now[0] ? s2_cost_has_q : s2_cost_new_q;
  assign fill_take = fill_en && filling_now && !s2_taken_q[0] && (fill_cost <= room_q);
  assign take = s2_taken_q | {{(CANDS - 1) {1'b0}}, fill_take};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cons_done_valid <= 1'b0;
      new_q <= {CANDS{1'b0}};
      filling_q <= 1'b0;
      untried_q <= 1'b0;
    end else begin
      cons_done_valid <= s2_valid_q && s2_last_q;
      if (s2_valid_q) begin
        new_q <= new_now | (take & {CANDS{s2_beyond_q}});
        filling_q <= filling_now && s2_taken_q[0];
        untried_q <= untried_now && take[0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_took_q <= 1'b0;
    end else if (run_go) begin
      round_took_q <= 1'b0;
    end else if (s2_valid_q && fill_take) begin
      round_took_q <= 1'b1;
    end
  end

  // The cheapest segment that the next round would try, the first one this round left in each
  // block, decides whether that round is needed.
  always @(posedge clk) begin
    if (run_go) begin
      next_cost_q <= 32'hFFFF_FFFF;
    end else if (s2_valid_q && untried_now && !take[0] && fill_cost < next_cost_q) begin
      next_cost_q <= fill_cost;
    end
  end

  always @(posedge clk) begin
    if (run_go) begin
      room_q <= slack_init;
    end else if (s2_valid_q && fill_take) begin
      room_q <= room_q - fill_cost;
    end
  end

  always @(posedge clk) begin
    if (s2_valid_q) begin
      for (cand = 0; cand < CANDS; cand = cand + 1) begin
        if (take[cand]) begin
          pick_len_q[cand] <= s2_len_q;
        end else if (s2_first_q) begin
          pick_len_q[cand] <= {LEN_W{1'b0}};
        end
      end
      if (take[0]) begin
        pick_crc_q  <= s2_crc_q;
        pick_pass_q <= s2_pass_q;
      end else if (s2_first_q) begin
        pick_crc_q  <= 32'd0;
        pick_pass_q <= {PASS_W{1'b0}};
      end
      cons_done_k <= s2_k_q;
    end
  end

  assign cons_done_len  = pick_len_q[0];
  assign cons_done_crc  = pick_crc_q;
  assign cons_done_pass = pick_pass_q;

  // size estimate of each candidate: bodies, SOT and SOD, packets, the header bytes of the layers
  // below and three bytes a block that adds segments in this layer
  always @(posedge clk) begin
    for (cand = 0; cand < CANDS; cand = cand + 1) begin
      if (run_go) begin
        sum_len_q[cand] <= 32'd0;
        sum_blocks_q[cand] <= {(K_W + 1) {1'b0}};
      end else if (cons_done_valid) begin
        sum_len_q[cand] <= sum_len_q[cand] + {12'd0, pick_len_q[cand]};
        if (new_q[cand]) begin
          sum_blocks_q[cand] <= sum_blocks_q[cand] + 1'b1;
        end
      end
      est_q[cand] <= sum_len_q[cand] + 32'd14 + {16'd0, hdr_base} + packet_bytes(run_layer) +
          {19'd0, sum_blocks_q[cand][K_W-1:0], 1'b0} + {20'd0, sum_blocks_q[cand]};
    end
  end

  // empty packets up to a layer
  function [31:0] packet_bytes;
    input [2:0] index;
    begin
      packet_bytes = {24'd0, pk_bytes} * {28'd0, {1'b0, index} + 4'd1};
    end
  endfunction

  // layer records: from the segment run, or straight from the summary
  assign rec_done_valid = (run_kind == RUN_COMMIT) && cons_done_valid;

  // Records of the segment run are never held back, so a record straight from the summary waits
  // for a cycle without one, and only while the queue keeps room for every pending block.
  assign direct_record = (run_kind == RUN_COMMIT) && iss_blk_valid_q &&
      (blk_rdata[B_COUNT+:PASS_W] == {PASS_W{1'b0}} || run_all) && !cons_done_valid &&
      ({7'd0, rq_count} + pend_q < 12'd15);

  always @(*) begin
    rq_in_valid = 1'b0;
    rq_in_data  = {(IJ2_ADDR_W + 96) {1'b0}};
    if (rec_done_valid) begin
      rq_in_valid = 1'b1;
      rq_in_data[95:0] = {cons_done_crc, 12'd0, cons_done_len, 25'd0, cons_done_pass};
      rq_in_data[96+:IJ2_ADDR_W] = rec_base + {10'd0, cons_done_k, 11'd0} +
          IJ2_REC_LAYER_OFF + {25'd0, run_layer, 4'd0};
    end else if (direct_record) begin
      rq_in_valid = 1'b1;
      if (run_all) begin
        rq_in_data[95:0] = {
          blk_rdata[B_CRC+:32], 12'd0, blk_rdata[B_LEN+:LEN_W], 25'd0, blk_rdata[B_PASS+:PASS_W]
        };
      end
      rq_in_data[96+:IJ2_ADDR_W] = rec_base + {10'd0, iss_k_q[K_W-1:0], 11'd0} +
          IJ2_REC_LAYER_OFF + {25'd0, run_layer, 4'd0};
    end
  end

  wire rec_queue_cor;

  ij2_pcrd_pass_rec u_rec (
      .clk(clk),
      .rst_n(rst_n),
      .rec_valid(rq_in_valid),
      .rec_data(rq_in_data),
      .count(rq_count),
      .idle(rec_idle),
      .mem_aw_valid(mem_aw_valid),
      .mem_aw_ready(mem_aw_ready),
      .mem_aw_addr(mem_aw_addr),
      .mem_aw_len(mem_aw_len),
      .mem_w_valid(mem_w_valid),
      .mem_w_ready(mem_w_ready),
      .mem_w_data(mem_w_data),
      .mem_w_last(mem_w_last),
      .mem_b_valid(mem_b_valid),
      .queue_cor(rec_queue_cor)
  );

  // Fields and status this module leaves unused, gathered for the linter.
  wire unused_inputs = &{
    1'b0,
    mem_r_last,
    mem_r_data,
    mq_count,
    rq_count,
    mq_out_valid,
    r0_data_q[31:20],
    r0_data_q[71]
  };

  // queue errors to the unit
  assign queue_cor = |fifo_cor | rec_queue_cor;

endmodule
