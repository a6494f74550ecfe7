// Rate allocation passes over the hull segments

`include "ij2_widths.vh"

module ij2_pcrd_pass (
    input wire clk,
    input wire rst_n,

    // pass settings, held for the whole pass
    input wire run_go,
    input wire [1:0] run_kind,
    input wire [`IJ2_DESC_BLK_W-1:0] nblocks,
    input wire [`IJ2_ADDR_W-1:0] hull_base,
    input wire [`IJ2_ADDR_W-1:0] rec_base,
    input wire [2:0] last_budget,
    input wire [3:0] layers,
    input wire [`IJ2_MAX_LAYERS*`IJ2_PCRD_BIN_W-1:0] keys,
    input wire [`IJ2_MAX_LAYERS*`IJ2_PCRD_BIN_W-1:0] bounds,
    input wire [`IJ2_MAX_LAYERS*`IJ2_PCRD_TGT_W-1:0] rooms,

    // listed blocks of the tile's slot
    input wire [`IJ2_VOID_N*`IJ2_DESC_BLK_W-1:0] void_k,
    input wire [`IJ2_VOID_N-1:0] void_here,
    input wire slot_void,

    // results
    output wire run_busy,
    output wire [`IJ2_MAX_LAYERS*`IJ2_PCRD_TGT_W-1:0] spent,
    output wire beat_err,
    output wire [23:0] beat_pos,
    output wire writes_idle,
    output wire hdr_err_valid,
    output wire [`IJ2_DESC_BLK_W-1:0] hdr_err_block,
    output wire rec_err_valid,
    output wire [`IJ2_DESC_BLK_W-1:0] rec_err_block,
    output wire sum_unc_valid,
    output wire [`IJ2_DESC_BLK_W-1:0] sum_unc_block,
    output wire cor,
    output wire vote_err,

    // segments to the histogram
    output wire add_valid,
    output wire [`IJ2_PCRD_BIN_W-1:0] add_bin,
    output wire add_first,
    output wire [19:0] add_dlen,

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
  localparam BIN_W = IJ2_PCRD_BIN_W;
  localparam [1:0] RUN_COUNTS = IJ2_PCRD_RUN_COUNTS;
  localparam [1:0] RUN_HIST = IJ2_PCRD_RUN_SEARCH;
  localparam [1:0] RUN_FILL = IJ2_PCRD_RUN_COMMIT;
  localparam [1:0] RUN_DRY = 2'd3;

  // block summary: segment count, total passes, length and CRC of the codeword
  localparam B_COUNT = 0;
  localparam B_PASS = 7;
  localparam B_LEN = 14;
  localparam B_CRC = 34;
  localparam BLK_W = IJ2_PCRD_SUM_W;

  // record fields of a segment: passes, length, CRC
  localparam REC_W = PASS_W + LEN_W + 32;

  // tag of a segment through the bins: last of its block, length step, record
  localparam TAG_W = 1 + LEN_W + REC_W;

  // marker of a block whose segments are on the way: its segment count
  localparam M_W = PASS_W;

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
  reg [PASS_W:0] iss_left_d;
  wire [7:0] flight_q;
  reg [7:0] flight_d;
  localparam ISSUE_W = (K_W + 1) + (PASS_W + 1) + 11;
  wire [8:0] iss_to_page;
  wire [4:0] iss_burst;
  wire ar_fire;
  wire iss_lookup;
  wire blk_has_segments;
  reg count_listed;
  reg iss_listed;
  reg iss_listed_q;
  integer entry;
  wire blk_push;
  wire blk_ready;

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
  reg [PASS_W-1:0] seg_index_q;
  reg r0_valid_q;
  reg r0_last_q;
  reg r0_first_q;
  reg r0_err_q;
  reg [23:0] beat_count_q;
  reg [LEN_W+96-1:0] r0_data_q;
  wire bin_valid;
  wire bin_first;
  wire [BIN_W-1:0] bin_prefix;
  wire [BIN_W-1:0] bin_raw;
  wire [TAG_W-1:0] bin_tag;
  reg [7:0] bin_count_q;
  reg b1_valid_q;
  reg b1_first_q;
  reg [BIN_W-1:0] b1_bin_q;
  reg [TAG_W-1:0] b1_tag_q;
  wire b1_last;
  wire [LEN_W-1:0] b1_dlen;
  wire [REC_W-1:0] b1_rec;

  // fill and records
  wire fill_busy;
  wire fill_out_valid;
  wire [IJ2_MAX_LAYERS*REC_W-1:0] fill_out_records;
  wire fill_out_tag;
  wire rec_idle;
  wire rec_vote_err;
  wire issue_vote_err;

  assign writes_idle = rec_idle;
  assign hdr_err_valid = (run_kind == RUN_COUNTS) && mem_r_valid && mem_r_err && !count_listed;
  assign hdr_err_block = count_k_q;
  assign beat_err = r0_valid_q && r0_err_q;
  assign beat_pos = beat_count_q;

  // a pass is busy while any of its beats, segments or records is on the way
  assign run_busy = iss_busy_q || iss_blk_valid_q || iss_seg_busy_q || (flight_q != 8'd0) ||
      r0_valid_q || (bin_count_q != 8'd0) || b1_valid_q || fill_busy || !rec_idle;

  // issue side: one block summary a cycle, then the block's segment reads
  assign iss_to_page = 9'd256 - {1'b0, iss_addr_q[11:4]};
  assign iss_burst = ({1'b0, iss_left_q} < 9'd16 && {1'b0, iss_left_q} <= iss_to_page) ?
      iss_left_q[4:0] : ((iss_to_page < 9'd16) ? iss_to_page[4:0] : 5'd16);
  assign mem_ar_valid = (run_kind == RUN_COUNTS) ? (iss_busy_q && flight_q < 8'd16) :
      (iss_seg_busy_q && flight_q < 8'd128);
  assign mem_ar_addr = (run_kind == RUN_COUNTS) ?
      (hull_base + {10'd0, iss_k_q[K_W-1:0], 11'd0}) : iss_addr_q;
  assign mem_ar_len = (run_kind == RUN_COUNTS) ? 4'd0 : iss_burst[3:0] - 4'd1;
  assign ar_fire = mem_ar_valid & mem_ar_ready;
  assign iss_lookup = iss_busy_q && !iss_blk_valid_q && !iss_seg_busy_q &&
      (run_kind != RUN_COUNTS) && !sum_wr_q;
  assign blk_has_segments = (blk_rdata[B_COUNT+:PASS_W] != {PASS_W{1'b0}}) && !iss_listed_q;

  // The summary load reads no header of a listed block, and a pass takes a block listed by the
  // time of its lookup as one without segments.
  always @(*) begin
    count_listed = slot_void;
    iss_listed = slot_void;
    for (entry = 0; entry < IJ2_VOID_N; entry = entry + 1) begin
      count_listed = count_listed | (void_here[entry] && void_k[entry*K_W+:K_W] == count_k_q);
      iss_listed = iss_listed |
          (void_here[entry] && void_k[entry*K_W+:K_W] == iss_k_q[K_W-1:0]);
    end
  end

  always @(posedge clk) begin
    if (iss_lookup) begin
      iss_listed_q <= iss_listed;
    end
  end

  // vote the issue control
  ij2_vote_bit #(
      .WIDTH(ISSUE_W)
  ) u_issue_vote (
      .clk(clk),
      .rst_n(rst_n),
      .d({iss_busy_d, iss_blk_valid_d, iss_seg_busy_d, iss_k_d, flight_d, iss_left_d}),
      .q({iss_busy_q, iss_blk_valid_q, iss_seg_busy_q, iss_k_q, flight_q, iss_left_q}),
      .err(issue_vote_err)
  );

  // step the issue control
  always @(*) begin
    iss_busy_d = iss_busy_q;
    iss_blk_valid_d = iss_blk_valid_q;
    iss_seg_busy_d = iss_seg_busy_q;
    iss_k_d = iss_k_q;
    flight_d = flight_q;
    iss_left_d = iss_left_q;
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
      // look the block up, then send its reads, or skip it once its record has a place
      if (iss_lookup) begin
        iss_blk_valid_d = 1'b1;
      end else if (iss_blk_valid_q) begin
        if (blk_has_segments) begin
          if (mq_in_valid) begin
            iss_blk_valid_d = 1'b0;
            iss_seg_busy_d = 1'b1;
            iss_left_d = {1'b0, blk_rdata[B_COUNT+:PASS_W]};
          end
        end else if (run_kind != RUN_FILL || blk_ready) begin
          iss_blk_valid_d = 1'b0;
          iss_k_d = iss_k_q + 1'b1;
          if (iss_k_q + 1'b1 == {1'b0, nblocks}) begin
            iss_busy_d = 1'b0;
          end
        end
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

    // beats requested and not yet returned
    if (ar_fire && !mem_r_valid) begin
      flight_d = flight_q + ((run_kind == RUN_COUNTS) ? 8'd1 : {3'd0, iss_burst});
    end else if (ar_fire) begin
      flight_d = flight_q + ((run_kind == RUN_COUNTS) ? 8'd1 : {3'd0, iss_burst}) - 8'd1;
    end else if (mem_r_valid) begin
      flight_d = flight_q - 8'd1;
    end
  end

  always @(posedge clk) begin
    if (iss_blk_valid_q) begin
      iss_addr_q <= hull_base + {10'd0, iss_k_q[K_W-1:0], 11'd0} + 32'd16;
    end else if (ar_fire) begin
      iss_addr_q <= iss_addr_q + {23'd0, iss_burst, 4'd0};
    end
  end

  // A block of the fill pass that writes records is issued only with a place for them.
  always @(*) begin
    mq_in_valid = iss_blk_valid_q && blk_has_segments && (run_kind != RUN_COUNTS) &&
        mq_in_ready && (run_kind != RUN_FILL || blk_ready);
    mq_in_data = blk_rdata[B_COUNT+:PASS_W];
  end

  assign blk_push = (run_kind == RUN_FILL) && iss_blk_valid_q &&
      (blk_has_segments ? mq_in_valid : blk_ready);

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
      if (!mem_r_err && !count_listed) begin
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

  // segment beats, registered because the read data arrives late
  assign mq_out_ready = (run_kind != RUN_COUNTS) && mem_r_valid &&
      (seg_index_q + 1'b1 == mq_out_data);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_index_q <= {PASS_W{1'b0}};
      r0_valid_q  <= 1'b0;
      b1_valid_q  <= 1'b0;
      bin_count_q <= 8'd0;
    end else begin
      r0_valid_q <= (run_kind != RUN_COUNTS) && mem_r_valid;
      b1_valid_q <= bin_valid;
      if (r0_valid_q && !bin_valid) begin
        bin_count_q <= bin_count_q + 8'd1;
      end else if (!r0_valid_q && bin_valid) begin
        bin_count_q <= bin_count_q - 8'd1;
      end
      if (run_go) begin
        seg_index_q <= {PASS_W{1'b0}};
      end else if ((run_kind != RUN_COUNTS) && mem_r_valid) begin
        seg_index_q <= mq_out_ready ? {PASS_W{1'b0}} : seg_index_q + 1'b1;
      end
    end
  end

  // count the segment beats of the pass, so an unreadable one has a position
  always @(posedge clk) begin
    if (run_go) begin
      beat_count_q <= 24'd0;
    end else if (r0_valid_q) begin
      beat_count_q <= beat_count_q + 24'd1;
    end
  end

  always @(posedge clk) begin
    r0_last_q <= mq_out_ready;
    r0_first_q <= (seg_index_q == {PASS_W{1'b0}});
    r0_data_q <= mem_r_data[LEN_W+96-1:0];
    r0_err_q <= mem_r_err;
  end

  // prefix bins of the segments
  ij2_pcrd_bin #(
      .TAG_W(TAG_W)
  ) u_bin (
      .clk(clk),
      .rst_n(rst_n),
      .advance(1'b1),
      .in_valid(r0_valid_q),
      .in_first(r0_first_q),
      .in_bad(r0_err_q),
      .in_weighted(r0_data_q[95:72]),
      .in_dlen(r0_data_q[96+:LEN_W]),
      .in_tag({r0_last_q, r0_data_q[96+:LEN_W], r0_data_q[63:32], r0_data_q[LEN_W-1:0],
               r0_data_q[70:64]}),
      .out_valid(bin_valid),
      .out_first(bin_first),
      .out_bin(bin_prefix),
      .out_raw(bin_raw),
      .out_tag(bin_tag)
  );

  always @(posedge clk) begin
    b1_first_q <= bin_first;
    b1_bin_q <= bin_prefix;
    b1_tag_q <= bin_tag;
  end

  assign {b1_last, b1_dlen, b1_rec} = b1_tag_q;

  // histogram pass: every segment to the histogram
  assign add_valid = b1_valid_q && (run_kind == RUN_HIST);
  assign add_bin = b1_bin_q;
  assign add_first = b1_first_q;
  assign add_dlen = b1_dlen;

  // fill passes: every layer at once, first without records to learn the rooms of the second chain
  ij2_pcrd_fill #(
      .REC_W(REC_W),
      .TAG_W(1)
  ) u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .start(run_go && (run_kind == RUN_FILL || run_kind == RUN_DRY)),
      .second_pass(run_kind == RUN_FILL),
      .keys(keys),
      .bounds(bounds),
      .rooms(rooms),
      .spent(spent),
      .in_valid(b1_valid_q && (run_kind == RUN_FILL || run_kind == RUN_DRY)),
      .in_first(b1_first_q),
      .in_last(b1_last),
      .in_bin(b1_bin_q),
      .in_dlen(b1_dlen),
      .in_rec(b1_rec),
      .in_tag(b1_last),
      .out_valid(fill_out_valid),
      .out_records(fill_out_records),
      .out_tag(fill_out_tag),
      .busy(fill_busy)
  );

  wire rec_queue_cor;

  ij2_pcrd_pass_rec #(
      .REC_W(REC_W)
  ) u_rec (
      .clk(clk),
      .rst_n(rst_n),
      .rec_base(rec_base),
      .last_budget(last_budget),
      .layers(layers),
      .blk_valid(blk_push),
      .blk_ready(blk_ready),
      .blk_direct(!blk_has_segments),
      .blk_k(iss_k_q[K_W-1:0]),
      .blk_total(iss_listed_q ? {REC_W{1'b0}} :
                 {blk_rdata[B_CRC+:32], blk_rdata[B_LEN+:LEN_W], blk_rdata[B_PASS+:PASS_W]}),
      .fill_valid(fill_out_valid && run_kind == RUN_FILL),
      .fill_records(fill_out_records),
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
      .mem_b_err(mem_b_err),
      .fail_valid(rec_err_valid),
      .fail_k(rec_err_block),
      .vote_err(rec_vote_err),
      .queue_cor(rec_queue_cor)
  );

  assign vote_err = issue_vote_err | rec_vote_err;

  // Fields and status this module leaves unused, gathered for the linter.
  wire unused_inputs = &{
    1'b0,
    mem_r_last,
    mem_r_data,
    mq_count,
    mq_out_valid,
    r0_data_q[31:20],
    r0_data_q[71],
    bin_raw,
    fill_out_tag
  };

  // queue errors to the unit
  assign queue_cor = |fifo_cor | rec_queue_cor;

endmodule
