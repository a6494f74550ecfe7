// Rate allocation memory port sharing

`include "ij2_widths.vh"

module ij2_pcrd_port #(
    parameter NRD = 2,
    parameter NWR = 3
) (
    input wire clk,
    input wire rst_n,

    // readers: 0 hull builder, 1 allocator
    input wire [NRD-1:0] rd_ar_valid,
    output wire [NRD-1:0] rd_ar_ready,
    input wire [NRD*`IJ2_ADDR_W-1:0] rd_ar_addr,
    input wire [NRD*`IJ2_LEN_W-1:0] rd_ar_len,
    output wire [NRD-1:0] rd_r_valid,

    // writers: 0 retirement, 1 hull builder, 2 allocator
    input wire [NWR-1:0] wr_aw_valid,
    output wire [NWR-1:0] wr_aw_ready,
    input wire [NWR*`IJ2_ADDR_W-1:0] wr_aw_addr,
    input wire [NWR*`IJ2_LEN_W-1:0] wr_aw_len,
    input wire [NWR-1:0] wr_w_valid,
    output wire [NWR-1:0] wr_w_ready,
    input wire [NWR*`IJ2_DATA_W-1:0] wr_w_data,
    input wire [NWR-1:0] wr_w_last,
    output wire [NWR-1:0] wr_b_valid,

    // shared client port
    output wire mem_ar_valid,
    input wire mem_ar_ready,
    output wire [`IJ2_ADDR_W-1:0] mem_ar_addr,
    output wire [`IJ2_LEN_W-1:0] mem_ar_len,
    input wire mem_r_valid,
    input wire mem_r_last,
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

    // queue and voter errors
    output wire queue_cor,
    output wire vote_err
);

  `include "ij2_defs.vh"

  localparam TAG_DEPTH = 16;

  reg rd_last_q;
  reg [1:0] wr_last_q;
  reg rd_pick;
  reg [1:0] wr_pick;
  reg rd_any;
  reg rd_hold_q;
  reg rd_held_q;
  reg wr_hold_q;
  reg [1:0] wr_held_q;
  reg wr_any;

  wire rtag_in_ready;
  wire rtag_out_valid;
  wire rtag_out;
  wire [$clog2(TAG_DEPTH):0] rtag_count;
  wire wtag_in_ready;
  wire wtag_out_valid;
  wire [1:0] wtag_out;
  wire [$clog2(TAG_DEPTH):0] wtag_count;
  wire btag_in_ready;
  wire btag_out_valid;
  wire [1:0] btag_out;
  wire [$clog2(TAG_DEPTH):0] btag_count;
  wire ar_fire;
  wire aw_fire;
  wire pick_w_valid;
  wire pick_w_last;
  wire [IJ2_DATA_W-1:0] pick_w_data;
  wire w_stage_ready;
  wire w_take;
  reg w_valid_d;
  reg w_last_d;
  reg [IJ2_DATA_W-1:0] w_data_d;

  // Round-robin pick of the next read request. A request that waits for the memory keeps its
  // place, so the address never changes under a pending valid.
  always @(*) begin
    rd_any  = |rd_ar_valid;
    rd_pick = rd_last_q;
    if (rd_hold_q) begin
      rd_pick = rd_held_q;
    end else if (rd_ar_valid[~rd_last_q]) begin
      rd_pick = ~rd_last_q;
    end else if (rd_ar_valid[rd_last_q]) begin
      rd_pick = rd_last_q;
    end
  end

  // round-robin pick of the next write request, held the same way
  always @(*) begin
    wr_any  = |wr_aw_valid;
    wr_pick = 2'd0;
    case (wr_last_q)
      2'd0: wr_pick = wr_aw_valid[1] ? 2'd1 : (wr_aw_valid[2] ? 2'd2 : 2'd0);
      2'd1: wr_pick = wr_aw_valid[2] ? 2'd2 : (wr_aw_valid[0] ? 2'd0 : 2'd1);
      default: wr_pick = wr_aw_valid[0] ? 2'd0 : (wr_aw_valid[1] ? 2'd1 : 2'd2);
    endcase
    if (wr_hold_q) begin
      wr_pick = wr_held_q;
    end
  end

  assign mem_ar_valid = rd_any & rtag_in_ready;
  assign mem_ar_addr = rd_ar_addr[rd_pick*IJ2_ADDR_W+:IJ2_ADDR_W];
  assign mem_ar_len = rd_ar_len[rd_pick*IJ2_LEN_W+:IJ2_LEN_W];
  assign ar_fire = mem_ar_valid & mem_ar_ready;
  assign rd_ar_ready = {NRD{ar_fire}} & ({{(NRD - 1) {1'b0}}, 1'b1} << rd_pick);

  assign mem_aw_valid = wr_any & wtag_in_ready & btag_in_ready;
  assign mem_aw_addr = (wr_pick == 2'd2) ? wr_aw_addr[2*IJ2_ADDR_W+:IJ2_ADDR_W] :
      ((wr_pick == 2'd1) ? wr_aw_addr[IJ2_ADDR_W+:IJ2_ADDR_W] : wr_aw_addr[0+:IJ2_ADDR_W]);
  assign mem_aw_len = (wr_pick == 2'd2) ? wr_aw_len[2*IJ2_LEN_W+:IJ2_LEN_W] :
      ((wr_pick == 2'd1) ? wr_aw_len[IJ2_LEN_W+:IJ2_LEN_W] : wr_aw_len[0+:IJ2_LEN_W]);
  assign aw_fire = mem_aw_valid & mem_aw_ready;
  assign wr_aw_ready = {NWR{aw_fire}} & ({{(NWR - 1) {1'b0}}, 1'b1} << wr_pick);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_last_q <= 1'b0;
      wr_last_q <= 2'd0;
      rd_hold_q <= 1'b0;
      rd_held_q <= 1'b0;
      wr_hold_q <= 1'b0;
      wr_held_q <= 2'd0;
    end else begin
      rd_hold_q <= mem_ar_valid && !mem_ar_ready;
      rd_held_q <= rd_pick;
      wr_hold_q <= mem_aw_valid && !mem_aw_ready;
      wr_held_q <= wr_pick;
      if (ar_fire) begin
        rd_last_q <= rd_pick;
      end
      if (aw_fire) begin
        wr_last_q <= wr_pick;
      end
    end
  end

  // queue error pulses
  wire [2:0] fifo_cor;

  // read beats return to the requester in order
  ij2_fifo_vote #(
      .WIDTH(1),
      .DEPTH(TAG_DEPTH)
  ) u_rtag (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ar_fire),
      .in_ready(rtag_in_ready),
      .in_data(rd_pick),
      .out_valid(rtag_out_valid),
      .out_ready(mem_r_valid & mem_r_last),
      .out_data(rtag_out),
      .count(rtag_count),
      .err_cor(fifo_cor[0])
  );

  assign rd_r_valid = {NRD{mem_r_valid & rtag_out_valid}} &
      ({{(NRD - 1) {1'b0}}, 1'b1} << rtag_out);

  // write beats follow their addresses in order
  ij2_fifo_vote #(
      .WIDTH(2),
      .DEPTH(TAG_DEPTH)
  ) u_wtag (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_fire),
      .in_ready(wtag_in_ready),
      .in_data(wr_pick),
      .out_valid(wtag_out_valid),
      .out_ready(w_take & pick_w_last),
      .out_data(wtag_out),
      .count(wtag_count),
      .err_cor(fifo_cor[1])
  );

  // pick the beat of the burst at the head
  assign pick_w_valid = wtag_out_valid & ((wtag_out == 2'd2) ? wr_w_valid[2] :
      ((wtag_out == 2'd1) ? wr_w_valid[1] : wr_w_valid[0]));
  assign pick_w_data = (wtag_out == 2'd2) ? wr_w_data[2*IJ2_DATA_W+:IJ2_DATA_W] :
      ((wtag_out == 2'd1) ? wr_w_data[IJ2_DATA_W+:IJ2_DATA_W] : wr_w_data[0+:IJ2_DATA_W]);
  assign pick_w_last = (wtag_out == 2'd2) ? wr_w_last[2] :
      ((wtag_out == 2'd1) ? wr_w_last[1] : wr_w_last[0]);
  assign w_stage_ready = ~mem_w_valid | mem_w_ready;
  assign w_take = pick_w_valid & w_stage_ready;
  assign wr_w_ready = {NWR{w_stage_ready & wtag_out_valid}} &
      ({{(NWR - 1) {1'b0}}, 1'b1} << wtag_out);

  // load the W stage
  always @(*) begin
    w_valid_d = mem_w_valid;
    w_last_d = mem_w_last;
    w_data_d = mem_w_data;
    if (w_stage_ready) begin
      w_valid_d = pick_w_valid;
    end
    if (w_take) begin
      w_last_d = pick_w_last;
      w_data_d = pick_w_data;
    end
  end

  // The W beat leaves from this stage, because the head decode of the hull write queue does not
  // fit in the port budget. The data is voted with its flags, so an upset of a held beat is not
  // written to memory.
  ij2_vote_bit #(
      .WIDTH(IJ2_DATA_W + 2)
  ) u_w_stage (
      .clk(clk),
      .rst_n(rst_n),
      .d({w_valid_d, w_last_d, w_data_d}),
      .q({mem_w_valid, mem_w_last, mem_w_data}),
      .err(vote_err)
  );

  assign mem_w_strb = {IJ2_STRB_W{1'b1}};

  // write responses to the writer of the burst
  ij2_fifo_vote #(
      .WIDTH(2),
      .DEPTH(TAG_DEPTH)
  ) u_btag (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_fire),
      .in_ready(btag_in_ready),
      .in_data(wr_pick),
      .out_valid(btag_out_valid),
      .out_ready(mem_b_valid),
      .out_data(btag_out),
      .count(btag_count),
      .err_cor(fifo_cor[2])
  );

  assign wr_b_valid = {NWR{mem_b_valid & btag_out_valid}} &
      ({{(NWR - 1) {1'b0}}, 1'b1} << btag_out);

  // Fields this module leaves unused, gathered for the linter.
  wire unused_inputs = &{1'b0, rtag_count, wtag_count, btag_count};

  // queue errors to the unit
  assign queue_cor = |fifo_cor;

endmodule
