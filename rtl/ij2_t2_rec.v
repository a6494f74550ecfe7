// Tier-2 block record reader

`include "ij2_widths.vh"

module ij2_t2_rec (
    input wire clk,
    input wire rst_n,

    // job: a run of blocks, whole records or one layer pair
    input wire start,
    input wire packet_mode,
    input wire [`IJ2_ADDR_W-1:0] rec_base,
    input wire [`IJ2_DESC_SLOT_W-1:0] tile_slot,
    input wire [`IJ2_VOID_W-1:0] void_list,
    input wire [`IJ2_DESC_BLK_W-1:0] k_first,
    input wire [`IJ2_DESC_BLK_W:0] k_count,
    input wire [`IJ2_NLAYER_W-1:0] layers,
    input wire [`IJ2_LAYER_W-1:0] layer,
    output wire done,

    // one result per block, in block order
    output reg res_valid,
    output reg [`IJ2_DESC_BLK_W-1:0] res_k,
    output reg res_err,
    output reg [`IJ2_ZBP_W-1:0] res_zbp,
    output reg [`IJ2_NLAYER_W-1:0] res_first,
    output reg [`IJ2_LAYER_W-1:0] res_last,
    output reg [`IJ2_RES_NPASS_W-1:0] res_prev_pass,
    output reg [`IJ2_RES_NPASS_W-1:0] res_cur_pass,
    output reg [`IJ2_RES_LEN_W-1:0] res_prev_len,
    output reg [`IJ2_RES_LEN_W-1:0] res_cur_len,
    output reg [`IJ2_CRC_W-1:0] res_crc,

    // memory read port
    output wire mem_ar_valid,
    input wire mem_ar_ready,
    output wire [`IJ2_ADDR_W-1:0] mem_ar_addr,
    output wire [`IJ2_LEN_W-1:0] mem_ar_len,
    input wire mem_r_valid,
    input wire [`IJ2_DATA_W-1:0] mem_r_data,
    input wire mem_r_last,
    input wire mem_r_err,
    output wire vote_err,
    output wire queue_cor,
    output wire queue_unc
);

  `include "ij2_defs.vh"

  localparam K_W = IJ2_DESC_BLK_W;
  localparam PASS_W = IJ2_RES_NPASS_W;
  localparam LEN_W = IJ2_RES_LEN_W;
  localparam TAG_DEPTH = 16;
  localparam BEAT_W = 4;
  localparam TAG_W = 3 + IJ2_DESC_BP_W;
  localparam TAG_END = 0;
  localparam TAG_VOID = 1;
  localparam TAG_ALLOC = 2;
  localparam TAG_ZBP = 3;

  // issue side
  localparam COUNT_W = 2 + 2 * (K_W + 1) + 2 * K_W;

  wire issue_busy_q;
  wire issue_addr_ok_q;
  wire [K_W:0] issue_left_q;
  wire [K_W-1:0] issue_k_q;
  reg issue_busy_d;
  reg issue_addr_ok_d;
  reg [K_W:0] issue_left_d;
  reg [K_W-1:0] issue_k_d;
  reg [IJ2_ADDR_W-1:0] issue_addr_q;
  reg [BEAT_W-1:0] issue_beats_q;
  reg [BEAT_W-1:0] block_beats_q;
  reg [11:0] block_off_q;
  reg packet_mode_q;
  reg [2:0] layer_q;
  reg issue_void_q;
  reg issue_alloc_q;
  reg [IJ2_DESC_BP_W-1:0] issue_zbp_q;
  reg slot_void_q;
  reg void_hit;
  reg void_alloc;
  reg [IJ2_DESC_BP_W-1:0] void_zbp;
  integer entry;

  // receive side
  wire [K_W:0] recv_left_q;
  wire [K_W-1:0] recv_k_q;
  reg [K_W:0] recv_left_d;
  reg [K_W-1:0] recv_k_d;
  reg [BEAT_W-1:0] recv_beat_q;
  reg recv_err_q;
  reg recv_found_q;
  reg [PASS_W-1:0] recv_prev_q;
  reg [5:0] recv_zbp_q;
  reg [3:0] recv_first_q;
  reg [2:0] recv_last_q;
  reg [PASS_W-1:0] recv_prev_pass_q;
  reg [LEN_W-1:0] recv_prev_len_q;
  reg done_q;

  wire [8:0] beats_to_page;
  wire [BEAT_W-1:0] burst_beats;
  wire ar_fire;
  wire tag_in_ready;
  wire tag_fifo_ready;
  wire tag_out_valid;
  wire [TAG_W-1:0] tag_out_data;
  wire beat_alloc_word;
  wire beat_void;
  reg [IJ2_DATA_W-1:0] rd_data;
  wire rd_err;
  wire [$clog2(TAG_DEPTH):0] tag_count;
  wire beat_fire;
  wire block_end;
  wire [3:0] beat_layer;
  wire [PASS_W-1:0] beat_pass;
  wire [LEN_W-1:0] beat_len;

  // split bursts at 4 KB pages
  assign beats_to_page = 9'd256 - {1'b0, issue_addr_q[11:4]};
  assign burst_beats = ({5'd0, issue_beats_q} > beats_to_page) ? beats_to_page[BEAT_W-1:0] :
      issue_beats_q;

  // hold readies low in reset
  wire live_q;

  ij2_live u_live (
      .clk(clk),
      .rst_n(rst_n),
      .live(live_q)
  );

  assign tag_in_ready = live_q & (tag_count != TAG_DEPTH[$clog2(TAG_DEPTH):0]);
  assign mem_ar_valid = issue_busy_q & issue_addr_ok_q & tag_in_ready;
  assign mem_ar_addr = issue_addr_q;
  assign mem_ar_len = burst_beats - 1'b1;
  assign ar_fire = mem_ar_valid & mem_ar_ready;

  // walk the blocks, one or two bursts each
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_mode_q <= 1'b0;
      layer_q <= 3'd0;
    end else if (start) begin
      packet_mode_q <= packet_mode;
      layer_q <= layer;
    end
  end

  always @(*) begin
    issue_busy_d = issue_busy_q;
    issue_addr_ok_d = issue_addr_ok_q;
    issue_left_d = issue_left_q;
    issue_k_d = issue_k_q;
    if (start) begin
      issue_busy_d = (k_count != {(K_W + 1) {1'b0}});
      issue_addr_ok_d = 1'b0;
      issue_left_d = k_count;
      issue_k_d = k_first;
    end else if (issue_busy_q) begin
      if (!issue_addr_ok_q) begin
        issue_addr_ok_d = 1'b1;
      end else if (ar_fire && burst_beats == issue_beats_q) begin
        issue_addr_ok_d = 1'b0;
        issue_left_d = issue_left_q - 1'b1;
        issue_k_d = issue_k_q + 1'b1;
        if (issue_left_q == {{K_W{1'b0}}, 1'b1}) begin
          issue_busy_d = 1'b0;
        end
      end
    end
  end

  // Block counters and issue state are voted, because a flip here loses or repeats a block.
  ij2_vote_bit #(
      .WIDTH(COUNT_W)
  ) u_count_vote (
      .clk(clk),
      .rst_n(rst_n),
      .d({issue_busy_d, issue_addr_ok_d, issue_left_d, issue_k_d, recv_left_d, recv_k_d}),
      .q({issue_busy_q, issue_addr_ok_q, issue_left_q, issue_k_q, recv_left_q, recv_k_q}),
      .err(vote_err)
  );

  always @(posedge clk) begin
    if (start) begin
      if (packet_mode) begin
        block_beats_q <= (layer == 3'd0) ? 4'd1 : 4'd2;
        block_off_q <= (layer == 3'd0) ? IJ2_REC_LAYER_OFF[11:0] :
            IJ2_REC_LAYER_OFF[11:0] + {5'd0, layer - 3'd1, 4'd0};
      end else begin
        block_beats_q <= layers + 1'b1;
        block_off_q   <= IJ2_REC_ALLOC_OFF[11:0];
      end
    end else if (issue_busy_q && !issue_addr_ok_q) begin
      issue_addr_q  <= rec_base + {{(IJ2_ADDR_W - K_W - 11) {1'b0}}, issue_k_q, block_off_q[10:0]};
      issue_beats_q <= block_beats_q;
      issue_void_q  <= void_hit | slot_void_q;
      issue_alloc_q <= void_alloc | slot_void_q;
      issue_zbp_q   <= slot_void_q ? {IJ2_DESC_BP_W{1'b0}} : void_zbp;
    end else if (ar_fire) begin
      issue_addr_q  <= issue_addr_q + {{(IJ2_ADDR_W - BEAT_W - 4) {1'b0}}, burst_beats, 4'd0};
      issue_beats_q <= issue_beats_q - burst_beats;
    end
  end

  // The flag of the tile's slot is a 256:1 select, so it is registered here and lags the slot by
  // one cycle. Both are settled long before the first burst address of a job is formed.
  always @(posedge clk) begin
    slot_void_q <= void_list[IJ2_VOID_TILE_LSB+tile_slot];
  end

  // find the block in the void record list of the tile's slot
  always @(*) begin
    void_hit = 1'b0;
    void_alloc = 1'b0;
    void_zbp = {IJ2_DESC_BP_W{1'b0}};
    for (entry = 0; entry < IJ2_VOID_N; entry = entry + 1) begin
      if (void_list[entry*IJ2_VOID_ENTRY_W+IJ2_VOID_VALID] &&
          void_list[entry*IJ2_VOID_ENTRY_W+IJ2_VOID_SLOT_LSB+:IJ2_DESC_SLOT_W] == tile_slot &&
          void_list[entry*IJ2_VOID_ENTRY_W+IJ2_VOID_K_LSB+:K_W] == issue_k_q) begin
        void_hit = 1'b1;
        void_alloc = void_list[entry*IJ2_VOID_ENTRY_W+IJ2_VOID_ALLOC];
        void_zbp = void_list[entry*IJ2_VOID_ENTRY_W+IJ2_VOID_ZBP_LSB+:IJ2_DESC_BP_W];
      end
    end
  end

  // queue error pulses
  wire [0:0] fifo_cor;
  wire [0:0] fifo_unc;

  // one tag per burst: block end, void block, undefined allocation word and its zbp
  ij2_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ar_fire),
      .in_ready(tag_fifo_ready),
      .in_data({issue_zbp_q, issue_alloc_q, issue_void_q, burst_beats == issue_beats_q}),
      .out_valid(tag_out_valid),
      .out_ready(mem_r_valid & mem_r_last),
      .out_data(tag_out_data),
      .count(tag_count),
      .err_cor(fifo_cor[0]),
      .err_unc(fifo_unc[0])
  );

  // A void block reads its layer words as zero, whatever memory returns. Its allocation word is
  // replaced by the entry's zbp only when the entry marks that word undefined too.
  assign beat_alloc_word = !packet_mode_q && recv_beat_q == {BEAT_W{1'b0}};
  assign beat_void = tag_out_data[TAG_VOID] & (tag_out_data[TAG_ALLOC] | ~beat_alloc_word);
  assign rd_err = mem_r_err & ~beat_void;

  always @(*) begin
    rd_data = mem_r_data;
    if (beat_void) begin
      rd_data = {IJ2_DATA_W{1'b0}};
      if (beat_alloc_word) begin
        rd_data[IJ2_DESC_BP_W-1:0] = tag_out_data[TAG_ZBP+:IJ2_DESC_BP_W];
        rd_data[16] = 1'b1;
      end
    end
  end

  // fields of the arriving beat
  assign beat_fire = mem_r_valid;
  assign block_end = mem_r_valid & mem_r_last & tag_out_data[TAG_END];
  assign beat_layer = recv_beat_q - 1'b1;
  assign beat_pass = (rd_data[31:PASS_W] != {(32 - PASS_W) {1'b0}}) ? {PASS_W{1'b1}} :
      rd_data[PASS_W-1:0];
  assign beat_len = rd_data[32+:LEN_W];

  // gather each block as its beats arrive
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recv_beat_q <= {BEAT_W{1'b0}};
      recv_err_q <= 1'b0;
      recv_found_q <= 1'b0;
      res_valid <= 1'b0;
      done_q <= 1'b0;
    end else begin
      res_valid <= 1'b0;
      done_q <= 1'b0;
      if (start) begin
        recv_beat_q <= {BEAT_W{1'b0}};
        recv_err_q <= 1'b0;
        recv_found_q <= 1'b0;
        done_q <= (k_count == {(K_W + 1) {1'b0}});
      end else if (beat_fire) begin
        if (block_end) begin
          recv_beat_q <= {BEAT_W{1'b0}};
          recv_err_q <= 1'b0;
          recv_found_q <= 1'b0;
          res_valid <= 1'b1;
          done_q <= (recv_left_q == {{K_W{1'b0}}, 1'b1});
        end else begin
          recv_beat_q <= recv_beat_q + 1'b1;
          recv_err_q  <= recv_err_q | rd_err;
          if (!packet_mode_q && recv_beat_q != {BEAT_W{1'b0}} && beat_pass != {PASS_W{1'b0}}) begin
            recv_found_q <= 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      recv_prev_q  <= {PASS_W{1'b0}};
      recv_first_q <= layers;
      recv_last_q  <= 3'd0;
    end else if (beat_fire) begin
      if (!packet_mode_q) begin
        if (recv_beat_q == {BEAT_W{1'b0}}) begin
          recv_zbp_q   <= (rd_data[7:5] != 3'd0) ? 6'd31 : {1'b0, rd_data[4:0]};
          recv_prev_q  <= {PASS_W{1'b0}};
          recv_first_q <= layers;
          recv_last_q  <= 3'd0;
        end else begin
          recv_prev_q <= beat_pass;
          if (!recv_found_q && beat_pass != {PASS_W{1'b0}}) begin
            recv_first_q <= beat_layer;
          end
          if (beat_pass > recv_prev_q) begin
            recv_last_q <= beat_layer[2:0];
          end
        end
      end else if (recv_beat_q == {BEAT_W{1'b0}}) begin
        recv_prev_pass_q <= beat_pass;
        recv_prev_len_q  <= beat_len;
      end
    end
  end

  always @(*) begin
    recv_left_d = recv_left_q;
    recv_k_d = recv_k_q;
    if (start) begin
      recv_left_d = k_count;
      recv_k_d = k_first;
    end else if (block_end) begin
      recv_left_d = recv_left_q - 1'b1;
      recv_k_d = recv_k_q + 1'b1;
    end
  end

  // present the finished block
  always @(posedge clk) begin
    if (block_end) begin
      res_k <= recv_k_q;
      res_err <= recv_err_q | rd_err;
      res_crc <= rd_data[64+:32];
      res_cur_pass <= beat_pass;
      res_cur_len <= beat_len;
      if (packet_mode_q) begin
        res_prev_pass <= (layer_q == 3'd0) ? {PASS_W{1'b0}} : recv_prev_pass_q;
        res_prev_len <= (layer_q == 3'd0) ? {LEN_W{1'b0}} : recv_prev_len_q;
        res_zbp <= 6'd0;
        res_first <= 4'd0;
        res_last <= 3'd0;
      end else begin
        res_prev_pass <= {PASS_W{1'b0}};
        res_prev_len <= {LEN_W{1'b0}};
        res_zbp <= recv_zbp_q;
        res_first <= (!recv_found_q && beat_pass != {PASS_W{1'b0}}) ? beat_layer : recv_first_q;
        res_last <= (beat_pass > recv_prev_q) ? beat_layer[2:0] : recv_last_q;
      end
    end
  end

  assign done = done_q;

  // Fields and status this unit leaves unused, gathered for the linter.
  wire unused_inputs = &{1'b0, rd_data, block_off_q, tag_out_valid, tag_fifo_ready, void_list};

  // queue errors to the unit
  assign queue_cor = |fifo_cor;
  assign queue_unc = |fifo_unc;

endmodule
