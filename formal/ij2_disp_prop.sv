// Dispatcher proof harness

module ij2_disp_prop (
    input wire         clk,
    input wire         rst_n,
    input wire [335:0] cfg_glb,
    input wire         cst_desc_valid,
    input wire [ 79:0] cst_desc_data,
    input wire [  7:0] eng_job_ready,
    input wire [  7:0] eng_res_valid,
    input wire [551:0] eng_res_data,
    input wire [  7:0] eng_start_valid,
    input wire [ 47:0] eng_start_id,
    input wire         disp_ret_ready,
    input wire         cs_reenc_valid,
    input wire [ 79:0] cs_reenc_data,
    input wire         regs_fence_clear,
    input wire         ev_ready,
    input wire         pick,
    input wire [  5:0] probe_id
);

  `include "ij2_defs.vh"

  localparam NSLOT = 2 * IJ2_NENG;

  wire         cst_desc_ready;
  wire [  7:0] disp_job_valid;
  wire [703:0] disp_job_data;
  wire [  7:0] disp_kill_valid;
  wire [ 47:0] disp_kill_id;
  wire         disp_ret_valid;
  wire [139:0] disp_ret_data;
  wire         cs_reenc_ready;
  wire         disp_reenc_done;
  wire [  7:0] disp_fenced;
  wire         ev_valid;
  wire [ 63:0] ev_data;
  wire [  5:0] cor;
  wire [  6:0] held;

  ij2_disp u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_frame      ({1890{1'b0}}),
      .cfg_glb        (cfg_glb),
      .cst_desc_valid (cst_desc_valid),
      .cst_desc_ready (cst_desc_ready),
      .cst_desc_data  (cst_desc_data),
      .disp_job_valid (disp_job_valid),
      .eng_job_ready  (eng_job_ready),
      .disp_job_data  (disp_job_data),
      .eng_res_valid  (eng_res_valid),
      .eng_res_data   (eng_res_data),
      .eng_start_valid(eng_start_valid),
      .eng_start_id   (eng_start_id),
      .disp_kill_valid(disp_kill_valid),
      .disp_kill_id   (disp_kill_id),
      .disp_ret_valid (disp_ret_valid),
      .disp_ret_ready (disp_ret_ready),
      .disp_ret_data  (disp_ret_data),
      .cs_reenc_valid (cs_reenc_valid),
      .cs_reenc_ready (cs_reenc_ready),
      .cs_reenc_data  (cs_reenc_data),
      .disp_reenc_done(disp_reenc_done),
      .regs_fence_clear(regs_fence_clear),
      .disp_fenced    (disp_fenced),
      .ev_valid       (ev_valid),
      .ev_ready       (ev_ready),
      .ev_data        (ev_data),
      .cor            (cor),
      .mem_vote_err   (1'b0)
  );

  reg         started_q = 1'b0;
  reg [335:0] glb_q;
  integer     first;

  // start in reset, settings held
  always @(posedge clk) begin
    started_q <= 1'b1;
    glb_q     <= cfg_glb;
  end

  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (cfg_glb == glb_q);
    end
  end

`ifdef CHECK_OWNERSHIP
  // A job id is held by one slot at most. The id is a free value held
  // from the first cycle, so the check covers every id.
  reg [IJ2_JOBID_W-1:0] probe_q;
  reg [            4:0] holders;

  always @(posedge clk) probe_q <= probe_id;

  always @(*) begin
    if (started_q) begin
      assume (probe_id == probe_q);
    end
    holders = 5'd0;
    for (first = 0; first < NSLOT; first = first + 1) begin
      if (u_dut.slot_busy[first] &&
          u_dut.u_slots.slot_id[first] == probe_id) begin
        holders = holders + 5'd1;
      end
    end
    if (rst_n) begin
      assert (holders <= 5'd1);
    end
  end
`endif

`ifdef CHECK_ORDER
  // every item retires once, in allocation order
  ij2_fv_queue #(
      .WIDTH(IJ2_DESC_W),
      .DEPTH(IJ2_ROB_DEPTH + 1),
      .EAGER(0)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_fire  (u_dut.allocate),
      .in_data  (u_dut.alloc_desc),
      .out_valid(disp_ret_valid),
      .out_fire (disp_ret_valid & disp_ret_ready),
      .out_data (disp_ret_data[IJ2_DESC_W-1:0]),
      .pick     (pick),
      .held_q   (held)
  );

`endif

`ifdef CHECK_RETIRE
  // every entry that leaves the buffer retires once, in order, with its descriptor
  wire [0:0] retiring;

  ij2_fv_queue #(
      .WIDTH(IJ2_DESC_W),
      .DEPTH(1)
  ) u_retire (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_fire  (u_dut.rob_pop),
      .in_data  (u_dut.head_desc),
      .out_valid(disp_ret_valid),
      .out_fire (disp_ret_valid & disp_ret_ready),
      .out_data (disp_ret_data[IJ2_DESC_W-1:0]),
      .pick     (pick),
      .held_q   (retiring)
  );

  always @(*) begin
    if (rst_n) begin
      assert (u_dut.u_ctl.copy_a_q == u_dut.u_ctl.copy_b_q);
      assert (u_dut.u_ctl.copy_a_q == u_dut.u_ctl.copy_c_q);
    end
  end

`endif

  // A descriptor at the head of its queue with a free unfenced engine is
  // dispatched in that cycle unless a re-encode or retry goes first.
  wire       head_block;
  wire [7:0] free_engines;
  genvar     engine;

  assign head_block = u_dut.new_valid && !u_dut.new_desc[IJ2_DESC_KIND_LSB] &&
      !u_dut.new_desc[IJ2_DESC_WRERR_LSB] && !u_dut.new_desc[IJ2_DESC_OMIT_LSB];

  generate
    for (engine = 0; engine < IJ2_NENG; engine = engine + 1) begin : g_free
      assign free_engines[engine] = eng_job_ready[engine] && !disp_fenced[engine] &&
          !(u_dut.slot_busy[2*engine] && u_dut.slot_busy[2*engine+1]);
    end
  endgenerate

`ifdef COVER
  // reach the first allocation, dispatch, retirement, second slot of an engine and retry
  always @(*) begin
    if (rst_n) begin
      cover (u_dut.allocate);
      cover (u_dut.dispatch);
      cover (disp_ret_valid);
      cover (u_dut.slot_busy[0] && u_dut.slot_busy[1]);
      cover (u_dut.take_retry);
    end
  end

`endif
`ifdef CHECK_PROGRESS
  always @(*) begin
    if (rst_n && head_block && free_engines != 8'd0 && !u_dut.out_valid_q &&
        u_dut.rob_in_ready && u_dut.inflight_q < NSLOT) begin
      assert (u_dut.dispatch);
    end
  end

`endif

endmodule
