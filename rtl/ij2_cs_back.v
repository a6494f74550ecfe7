// Reads and output of the codestream unit

`include "ij2_widths.vh"

module ij2_cs_back (
    input wire clk,
    input wire rst_n,
    input wire [`IJ2_CS_STATE_W-1:0] state_q,
    input wire [`IJ2_CS_STATE_W-1:0] state_d,
    input wire [`IJ2_GLB_W-1:0] cfg_glb,
    input wire [`IJ2_TMSG_W-1:0] tile_q,

    // where the tile-part and the current piece are
    input wire [`IJ2_ADDR_W-1:0] slot_addr_q,
    input wire [`IJ2_ADDR_W-1:0] tp_base_q,
    input wire [`IJ2_CS_OFF_W-1:0] staged_q,
    input wire [`IJ2_ADDR_W-1:0] body_src_q,
    input wire [`IJ2_CS_BEAT_W-1:0] rd_body_beats,
    input wire [`IJ2_DESC_BLK_W-1:0] body_k_q,
    input wire spare_q,
    input wire [`IJ2_CS_OFF_W-1:0] resume_q,
    input wire [`IJ2_CS_OFF_W-1:0] area_size_q,

    // write side status
    input wire [`IJ2_CS_OUT_W-1:0] wr_out,
    input wire patch_err,
    input wire patch_retry,

    // read beats to the unit
    output wire rd_idle,
    output wire rd_drained,
    output wire rq_out_valid,
    input wire rq_out_ready,
    output wire [`IJ2_DATA_W:0] rq_out_data,
    output wire readback_start,

    // output status
    output wire out_pop,
    output wire out_step,
    output wire out_last,
    output wire readback_bad,
    output wire sent_bad,
    output wire rb_retried,
    output wire [`IJ2_CS_BEAT_W-1:0] out_beat,
    output wire rebuild_log,
    output wire prefix_match,

    // memory read port
    output wire mem_ar_valid,
    input wire mem_ar_ready,
    output wire [`IJ2_ADDR_W-1:0] mem_ar_addr,
    output wire [`IJ2_LEN_W-1:0] mem_ar_len,
    input wire mem_r_valid,
    input wire [`IJ2_DATA_W-1:0] mem_r_data,
    input wire mem_r_last,
    input wire mem_r_err,

    // codestream output
    output wire [`IJ2_CS_DATA_W-1:0] m_cs_tdata,
    output wire [`IJ2_CS_KEEP_W-1:0] m_cs_tkeep,
    output wire m_cs_tlast,
    output wire [`IJ2_BAND_W-1:0] m_cs_tdest,
    output wire m_cs_tvalid,
    input wire m_cs_tready,
    output wire queue_cor
);

  `include "ij2_defs.vh"
  `include "ij2_cs_states.vh"

  localparam K_W = IJ2_DESC_BLK_W;

  wire rd_start;
  reg [IJ2_ADDR_W-1:0] rd_start_addr;
  reg [IJ2_CS_BEAT_W-1:0] rd_start_beats;
  wire [IJ2_CS_BEAT_W-1:0] rd_staged_beats;
  reg [IJ2_CS_BEAT_W-1:0] rd_inside_beats_q;
  reg [IJ2_ADDR_W-1:0] desc_base_q;

  // reads: codeword pieces, the descriptor, then the staged tile-part
  assign readback_start = (state_q == S_PATCH_WAIT) && (wr_out == 6'd0) &&
      !(patch_err && !(patch_retry && spare_q));
  assign rd_staged_beats = staged_q[31:4] + {27'd0, staged_q[3:0] != 4'd0};
  assign rd_start = (state_q == S_BODY_ADDR) || (state_q == S_RB_AGAIN) || readback_start ||
      (state_q == S_DESC1);

  // Read back only the beats that end inside the staging area. The reader sends zero beats for
  // the rest, so the output keeps the length of Psot.
  always @(posedge clk) begin
    rd_inside_beats_q <= (rd_staged_beats < area_size_q[31:4]) ? rd_staged_beats :
        area_size_q[31:4];
  end

  always @(*) begin
    if (state_q == S_BODY_ADDR) begin
      rd_start_addr  = {body_src_q[31:4], 4'd0};
      rd_start_beats = rd_body_beats;
    end else if (state_q == S_RB_AGAIN) begin
      rd_start_addr  = tp_base_q + {out_beat, 4'd0};
      rd_start_beats = rd_inside_beats_q - out_beat;
    end else if (state_q == S_DESC1) begin
      rd_start_addr = desc_base_q + {{(IJ2_ADDR_W - K_W - IJ2_REC_BYTES_LOG2) {1'b0}}, body_k_q,
          IJ2_REC_DESC_OFF[IJ2_REC_BYTES_LOG2-1:0]};
      rd_start_beats = 28'd1;
    end else begin
      rd_start_addr  = tp_base_q;
      rd_start_beats = rd_inside_beats_q;
    end
  end

  always @(posedge clk) begin
    if (state_q == S_DESC0) begin
      desc_base_q <= slot_addr_q + cfg_glb[IJ2_GLB_REC_OFF_LSB+:32];
    end
  end

  wire queue_unc;
  wire reader_queue_cor;
  wire port_cor;

  ij2_cs_rd #(
      .ADDR_W(IJ2_ADDR_W),
      .DATA_W(IJ2_DATA_W),
      .LEN_W (IJ2_LEN_W),
      .BEAT_W(IJ2_CS_BEAT_W)
  ) u_reader (
      .clk(clk),
      .rst_n(rst_n),
      .start(rd_start),
      .start_addr(rd_start_addr),
      .start_beats(rd_start_beats),
      .start_fill(readback_start || state_q == S_RB_AGAIN),
      .stop(state_q == S_RB_DRAIN),
      .finish(state_q == S_BODY_CHECK || state_q == S_DONE ||
              (state_q == S_DESC_WAIT && rq_out_valid)),
      .idle(rd_idle),
      .drained(rd_drained),
      .beat_valid(rq_out_valid),
      .beat_ready(rq_out_ready),
      .beat_data(rq_out_data[IJ2_DATA_W-1:0]),
      .beat_err(rq_out_data[IJ2_DATA_W]),
      .mem_ar_valid(mem_ar_valid),
      .mem_ar_ready(mem_ar_ready),
      .mem_ar_addr(mem_ar_addr),
      .mem_ar_len(mem_ar_len),
      .mem_r_valid(mem_r_valid),
      .mem_r_data(mem_r_data),
      .mem_r_last(mem_r_last),
      .mem_r_err(mem_r_err),
      .queue_cor(reader_queue_cor),
      .queue_unc(queue_unc)
  );

  ij2_cs_out #(
      .DATA_W(IJ2_DATA_W),
      .OFF_W (IJ2_CS_OFF_W),
      .BEAT_W(IJ2_CS_BEAT_W)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .fresh(state_q == S_SETUP0 && !spare_q),
      .start(readback_start),
      .load(state_q == S_PATCH_WAIT && state_d == S_OUT),
      .active(state_q == S_OUT),
      .again(state_q == S_RB_AGAIN),
      .staged(staged_q),
      .spare(spare_q),
      .resume(resume_q),
      .band(tile_q[IJ2_TMSG_BAND_LSB+:2]),
      .beat_valid(rq_out_valid),
      .beat_data(rq_out_data[IJ2_DATA_W-1:0]),
      .beat_err(rq_out_data[IJ2_DATA_W]),
      .beat_pop(out_pop),
      .m_cs_tdata(m_cs_tdata),
      .m_cs_tkeep(m_cs_tkeep),
      .m_cs_tlast(m_cs_tlast),
      .m_cs_tdest(m_cs_tdest),
      .m_cs_tvalid(m_cs_tvalid),
      .m_cs_tready(m_cs_tready),
      .out_step(out_step),
      .out_last(out_last),
      .readback_bad(readback_bad),
      .sent_bad(sent_bad),
      .rb_retried(rb_retried),
      .sent_beats(out_beat),
      .rebuild_log(rebuild_log),
      .prefix_match(prefix_match),
      .port_cor(port_cor)
  );

  // count the output slice's flag votes with the read queue
  assign queue_cor = reader_queue_cor | port_cor;

  // Bits this block leaves unused, gathered for the linter. An uncorrectable read queue beat
  // reaches the unit as a read error.
  wire unused_inputs = &{1'b0, cfg_glb, tile_q, body_src_q[3:0], queue_unc, area_size_q[3:0]};

endmodule
