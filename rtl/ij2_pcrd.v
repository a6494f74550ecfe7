// Rate allocation and allocation records

`include "ij2_widths.vh"

module ij2_pcrd (
    input wire clk,
    input wire rst_n,

    // configuration
    input wire [`IJ2_NBANK*`IJ2_CFG_W-1:0] cfg_frame,
    input wire [`IJ2_GLB_W-1:0] cfg_glb,

    // retired blocks and end-of-tile tokens
    input wire disp_ret_valid,
    output wire disp_ret_ready,
    input wire [`IJ2_RET_W-1:0] disp_ret_data,

    // re-encode requests from assembly, observed only
    input wire cs_reenc_valid,
    input wire cs_reenc_ready,
    input wire [`IJ2_DESC_W-1:0] cs_reenc_data,
    input wire cs_zero_valid,
    output wire cs_zero_ready,
    input wire [`IJ2_DESC_W-1:0] cs_zero_data,
    output wire pcrd_zero_done,
    input wire cs_free_valid,
    input wire [`IJ2_DESC_SLOT_W-1:0] cs_free_slot,
    output wire [`IJ2_VOID_W-1:0] pcrd_void_list,

    // budgeted tiles to allocate again after a block got zero passes
    input wire cs_realloc_valid,
    output wire cs_realloc_ready,
    input wire [`IJ2_DESC_W-1:0] cs_realloc_data,

    // allocated tiles to tier-2
    output wire pcrd_tile_valid,
    input wire pcrd_tile_ready,
    output wire [`IJ2_TMSG_W-1:0] pcrd_tile_data,
    input wire t2_size_valid,
    input wire [31:0] t2_size_bytes,

    // memory read port
    output wire mem_ar_valid,
    input wire mem_ar_ready,
    output wire [`IJ2_ADDR_W-1:0] mem_ar_addr,
    output wire [`IJ2_LEN_W-1:0] mem_ar_len,
    input wire mem_r_valid,
    input wire [`IJ2_DATA_W-1:0] mem_r_data,
    input wire mem_r_last,
    input wire mem_r_err,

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

    // events
    output wire ev_valid,
    input wire ev_ready,
    output wire [`IJ2_EV_W-1:0] ev_data,
    output wire [`IJ2_NCOR-1:0] cor
);

  `include "ij2_defs.vh"

  localparam TILE_W = IJ2_TMSG_W + 1;
  localparam JOB_W = IJ2_PCRD_JOB_W;

  // retirement side to hull builder to allocator
  wire job_valid;
  wire job_ready;
  wire [JOB_W-1:0] job_data;
  wire tile_valid;
  wire tile_ready;
  wire [TILE_W-1:0] tile_data;
  wire [3:0] ret_out_count;

  // memory port shared by the three parts
  wire [1:0] rd_ar_valid;
  wire [1:0] rd_ar_ready;
  wire [2*IJ2_ADDR_W-1:0] rd_ar_addr;
  wire [2*IJ2_LEN_W-1:0] rd_ar_len;
  wire [1:0] rd_r_valid;
  wire [2:0] wr_aw_valid;
  wire [2:0] wr_aw_ready;
  wire [3*IJ2_ADDR_W-1:0] wr_aw_addr;
  wire [3*IJ2_LEN_W-1:0] wr_aw_len;
  wire [2:0] wr_w_valid;
  wire [2:0] wr_w_ready;
  wire [3*IJ2_DATA_W-1:0] wr_w_data;
  wire [2:0] wr_w_last;
  wire [2:0] wr_b_valid;

  // events of the three parts
  wire [2:0] part_ev_valid;
  wire [2:0] part_ev_ready;
  wire [3*IJ2_EV_W-1:0] part_ev_data;
  reg [1:0] ev_pick;
  reg [IJ2_EV_W-1:0] ev_pick_data;
  wire ev_in_ready;
  wire [1:0] ev_count;
  reg [15:0] ev_dropped_q;
  wire stack_cor;
  wire summary_cor;
  wire ret_vote_err;
  wire hull_vote_err;
  wire alloc_vote_err;
  reg [IJ2_NCOR-1:0] cor_q;

  // void record list: 0 retirement side, 1 hull builder, 2 allocator
  wire [2:0] void_add;
  wire [3*IJ2_DESC_SLOT_W-1:0] void_slot;
  wire [3*IJ2_DESC_BLK_W-1:0] void_k;
  wire [IJ2_DESC_BP_W-1:0] void_zbp;
  wire [2:0] void_lost;
  wire void_vote_err;

  wire ret_queue_cor;
  wire ret_queue_unc;

  ij2_pcrd_ret u_ret (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_frame(cfg_frame),
      .cfg_glb(cfg_glb),
      .disp_ret_valid(disp_ret_valid),
      .disp_ret_ready(disp_ret_ready),
      .disp_ret_data(disp_ret_data),
      .reenc_valid(cs_reenc_valid),
      .reenc_ready(cs_reenc_ready),
      .reenc_data(cs_reenc_data),
      .zero_valid(cs_zero_valid),
      .zero_ready(cs_zero_ready),
      .zero_data(cs_zero_data),
      .zero_done(pcrd_zero_done),
      .void_add(void_add[0]),
      .void_slot(void_slot[0*IJ2_DESC_SLOT_W+:IJ2_DESC_SLOT_W]),
      .void_k(void_k[0*IJ2_DESC_BLK_W+:IJ2_DESC_BLK_W]),
      .void_zbp(void_zbp),
      .void_lost(void_lost[0]),
      .realloc_valid(cs_realloc_valid),
      .realloc_ready(cs_realloc_ready),
      .realloc_data(cs_realloc_data),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job_data(job_data),
      .mem_aw_valid(wr_aw_valid[0]),
      .mem_aw_ready(wr_aw_ready[0]),
      .mem_aw_addr(wr_aw_addr[0*IJ2_ADDR_W+:IJ2_ADDR_W]),
      .mem_aw_len(wr_aw_len[0*IJ2_LEN_W+:IJ2_LEN_W]),
      .mem_w_valid(wr_w_valid[0]),
      .mem_w_ready(wr_w_ready[0]),
      .mem_w_data(wr_w_data[0*IJ2_DATA_W+:IJ2_DATA_W]),
      .mem_w_last(wr_w_last[0]),
      .mem_b_valid(wr_b_valid[0]),
      .mem_b_err(mem_b_err),
      .ev_valid(part_ev_valid[0]),
      .ev_ready(part_ev_ready[0]),
      .ev_data(part_ev_data[0*IJ2_EV_W+:IJ2_EV_W]),
      .out_count(ret_out_count),
      .vote_err(ret_vote_err),
      .queue_cor(ret_queue_cor),
      .queue_unc(ret_queue_unc)
  );

  wire hull_queue_cor;
  wire hull_queue_unc;

  ij2_pcrd_hull u_hull (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_frame(cfg_frame),
      .cfg_glb(cfg_glb),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job_data(job_data),
      .tile_valid(tile_valid),
      .tile_ready(tile_ready),
      .tile_data(tile_data),
      .mem_ar_valid(rd_ar_valid[0]),
      .mem_ar_ready(rd_ar_ready[0]),
      .mem_ar_addr(rd_ar_addr[0*IJ2_ADDR_W+:IJ2_ADDR_W]),
      .mem_ar_len(rd_ar_len[0*IJ2_LEN_W+:IJ2_LEN_W]),
      .mem_r_valid(rd_r_valid[0]),
      .mem_r_data(mem_r_data),
      .mem_r_last(mem_r_last),
      .mem_r_err(mem_r_err),
      .mem_aw_valid(wr_aw_valid[1]),
      .mem_aw_ready(wr_aw_ready[1]),
      .mem_aw_addr(wr_aw_addr[1*IJ2_ADDR_W+:IJ2_ADDR_W]),
      .mem_aw_len(wr_aw_len[1*IJ2_LEN_W+:IJ2_LEN_W]),
      .mem_w_valid(wr_w_valid[1]),
      .mem_w_ready(wr_w_ready[1]),
      .mem_w_data(wr_w_data[1*IJ2_DATA_W+:IJ2_DATA_W]),
      .mem_w_last(wr_w_last[1]),
      .mem_b_valid(wr_b_valid[1]),
      .mem_b_err(mem_b_err),
      .void_add(void_add[1]),
      .void_slot(void_slot[1*IJ2_DESC_SLOT_W+:IJ2_DESC_SLOT_W]),
      .void_k(void_k[1*IJ2_DESC_BLK_W+:IJ2_DESC_BLK_W]),
      .void_lost(void_lost[1]),
      .ev_valid(part_ev_valid[1]),
      .ev_ready(part_ev_ready[1]),
      .ev_data(part_ev_data[1*IJ2_EV_W+:IJ2_EV_W]),
      .cor(stack_cor),
      .vote_err(hull_vote_err),
      .queue_cor(hull_queue_cor),
      .queue_unc(hull_queue_unc)
  );

  wire alloc_queue_cor;
  wire alloc_queue_unc;

  ij2_pcrd_alloc u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_frame(cfg_frame),
      .cfg_glb(cfg_glb),
      .tile_valid(tile_valid),
      .tile_ready(tile_ready),
      .tile_data(tile_data),
      .pcrd_tile_valid(pcrd_tile_valid),
      .pcrd_tile_ready(pcrd_tile_ready),
      .pcrd_tile_data(pcrd_tile_data),
      .t2_size_valid(t2_size_valid),
      .t2_size_bytes(t2_size_bytes),
      .void_list(pcrd_void_list),
      .void_add(void_add[2]),
      .void_slot(void_slot[2*IJ2_DESC_SLOT_W+:IJ2_DESC_SLOT_W]),
      .void_k(void_k[2*IJ2_DESC_BLK_W+:IJ2_DESC_BLK_W]),
      .void_lost(void_lost[2]),
      .mem_ar_valid(rd_ar_valid[1]),
      .mem_ar_ready(rd_ar_ready[1]),
      .mem_ar_addr(rd_ar_addr[1*IJ2_ADDR_W+:IJ2_ADDR_W]),
      .mem_ar_len(rd_ar_len[1*IJ2_LEN_W+:IJ2_LEN_W]),
      .mem_r_valid(rd_r_valid[1]),
      .mem_r_data(mem_r_data),
      .mem_r_last(mem_r_last),
      .mem_r_err(mem_r_err),
      .mem_aw_valid(wr_aw_valid[2]),
      .mem_aw_ready(wr_aw_ready[2]),
      .mem_aw_addr(wr_aw_addr[2*IJ2_ADDR_W+:IJ2_ADDR_W]),
      .mem_aw_len(wr_aw_len[2*IJ2_LEN_W+:IJ2_LEN_W]),
      .mem_w_valid(wr_w_valid[2]),
      .mem_w_ready(wr_w_ready[2]),
      .mem_w_data(wr_w_data[2*IJ2_DATA_W+:IJ2_DATA_W]),
      .mem_w_last(wr_w_last[2]),
      .mem_b_valid(wr_b_valid[2]),
      .mem_b_err(mem_b_err),
      .ev_valid(part_ev_valid[2]),
      .ev_ready(part_ev_ready[2]),
      .ev_data(part_ev_data[2*IJ2_EV_W+:IJ2_EV_W]),
      .cor(summary_cor),
      .vote_err(alloc_vote_err),
      .queue_cor(alloc_queue_cor),
      .queue_unc(alloc_queue_unc)
  );

  ij2_pcrd_void u_void (
      .clk(clk),
      .rst_n(rst_n),
      .add_valid(void_add),
      .add_slot(void_slot),
      .add_k(void_k),
      .add_zbp(void_zbp),
      .add_lost(void_lost),
      .free_valid(cs_free_valid),
      .free_slot(cs_free_slot),
      .list(pcrd_void_list),
      .vote_err(void_vote_err)
  );

  wire port_queue_cor;
  wire port_vote_err;

  ij2_pcrd_port u_port (
      .clk(clk),
      .rst_n(rst_n),
      .rd_ar_valid(rd_ar_valid),
      .rd_ar_ready(rd_ar_ready),
      .rd_ar_addr(rd_ar_addr),
      .rd_ar_len(rd_ar_len),
      .rd_r_valid(rd_r_valid),
      .wr_aw_valid(wr_aw_valid),
      .wr_aw_ready(wr_aw_ready),
      .wr_aw_addr(wr_aw_addr),
      .wr_aw_len(wr_aw_len),
      .wr_w_valid(wr_w_valid),
      .wr_w_ready(wr_w_ready),
      .wr_w_data(wr_w_data),
      .wr_w_last(wr_w_last),
      .wr_b_valid(wr_b_valid),
      .mem_ar_valid(mem_ar_valid),
      .mem_ar_ready(mem_ar_ready),
      .mem_ar_addr(mem_ar_addr),
      .mem_ar_len(mem_ar_len),
      .mem_r_valid(mem_r_valid),
      .mem_r_last(mem_r_last),
      .mem_aw_valid(mem_aw_valid),
      .mem_aw_ready(mem_aw_ready),
      .mem_aw_addr(mem_aw_addr),
      .mem_aw_len(mem_aw_len),
      .mem_w_valid(mem_w_valid),
      .mem_w_ready(mem_w_ready),
      .mem_w_data(mem_w_data),
      .mem_w_strb(mem_w_strb),
      .mem_w_last(mem_w_last),
      .mem_b_valid(mem_b_valid),
      .queue_cor(port_queue_cor),
      .vote_err(port_vote_err)
  );

  // events in a fixed order, retirement side first
  always @(*) begin
    ev_pick = 2'd0;
    ev_pick_data = part_ev_data[0+:IJ2_EV_W];
    if (part_ev_valid[0]) begin
      ev_pick = 2'd0;
      ev_pick_data = part_ev_data[0+:IJ2_EV_W];
    end else if (part_ev_valid[1]) begin
      ev_pick = 2'd1;
      ev_pick_data = part_ev_data[IJ2_EV_W+:IJ2_EV_W];
    end else begin
      ev_pick = 2'd2;
      ev_pick_data = part_ev_data[2*IJ2_EV_W+:IJ2_EV_W];
    end
  end

  assign part_ev_ready = {3{ev_in_ready}} & (3'b001 << ev_pick);

  // queue error pulses
  wire [0:0] fifo_cor;
  wire [0:0] fifo_unc;

  // An entry that cannot be corrected is dropped before it is offered, and counted.
  ij2_fifo #(
      .WIDTH(IJ2_EV_W),
      .DEPTH(2),
      .DROP_UNC(1)
  ) u_ev_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(|part_ev_valid),
      .in_ready(ev_in_ready),
      .in_data(ev_pick_data),
      .out_valid(ev_valid),
      .out_ready(ev_ready),
      .out_data(ev_data),
      .count(ev_count),
      .err_cor(fifo_cor[0]),
      .err_unc(fifo_unc[0])
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_dropped_q <= 16'd0;
    end else if (fifo_unc[0] && ev_dropped_q != 16'hFFFF) begin
      ev_dropped_q <= ev_dropped_q + 16'd1;
    end
  end

  wire queue_cor = (|fifo_cor) | ret_queue_cor | hull_queue_cor | alloc_queue_cor | port_queue_cor;

  // Count corrected hull stack and summary words with the tier-2 memories. The pulses are
  // registered because the stack decode leaves little of the cycle for the path to the counters.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cor_q <= {IJ2_NCOR{1'b0}};
    end else begin
      cor_q <= ({{(IJ2_NCOR - 1) {1'b0}}, stack_cor | summary_cor | queue_cor} << IJ2_COR_T2) |
          ({{(IJ2_NCOR - 1) {1'b0}}, ret_vote_err | hull_vote_err | alloc_vote_err |
          port_vote_err | void_vote_err} << IJ2_COR_VOTE);
    end
  end

  assign cor = cor_q;

  // Status this unit leaves unused, gathered for the linter.
  wire unused_inputs = &{1'b0, ret_out_count, ev_count, ev_dropped_q};

  // The hull builder acts on its pass-record queue itself. The other queue words are passed on
  // as read.
  wire unused_queue_unc = &{1'b0, ret_queue_unc, hull_queue_unc, alloc_queue_unc};

endmodule
