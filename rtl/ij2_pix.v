// Pixel input and tile row staging

`include "ij2_widths.vh"

module ij2_pix (
    input wire clk,
    input wire rst_n,

    // settings
    input wire [`IJ2_NBANK*`IJ2_CFG_W-1:0] cfg_frame,
    input wire [`IJ2_GLB_W-1:0] cfg_glb,

    // sensor streams
    input wire [`IJ2_NBAND-1:0] s_pix_tvalid,
    output wire [`IJ2_NBAND-1:0] s_pix_tready,
    input wire [`IJ2_NBAND*`IJ2_PIX_W-1:0] s_pix_tdata,
    input wire [`IJ2_NBAND-1:0] s_pix_tuser,
    input wire [`IJ2_NBAND-1:0] s_pix_tlast,

    // frame banks
    output wire [`IJ2_NBAND-1:0] pix_sof_req,
    input  wire [`IJ2_NBAND-1:0] regs_sof_grant,
    input  wire [`IJ2_NBAND-1:0] regs_sof_bank,
    input  wire [`IJ2_NBAND-1:0] regs_abort,

    // tile rows to the DWT
    output wire pix_row_valid,
    input wire pix_row_ready,
    output wire [`IJ2_ROWMSG_W-1:0] pix_row_data,
    input wire dwt_strel_valid,
    input wire [`IJ2_STREL_W-1:0] dwt_strel_data,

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

    // events and corrected errors
    output wire ev_valid,
    input wire ev_ready,
    output wire [`IJ2_EV_W-1:0] ev_data,
    output wire [`IJ2_NCOR-1:0] cor
);

  `include "ij2_defs.vh"

  localparam NEV = IJ2_NBAND + 1;
  localparam NEV_POW2 = 8;

  wire [IJ2_NBAND-1:0] beat_valid;
  wire [IJ2_NBAND-1:0] beat_room;
  wire [IJ2_NBAND*IJ2_DATA_W-1:0] beat_data;
  wire [IJ2_NBAND*5-1:0] beat_group;
  wire [IJ2_NBAND-1:0] row_valid;
  wire [IJ2_NBAND*2-1:0] row_buf;
  wire [IJ2_NBAND*23-1:0] row_beats;
  wire [IJ2_NBAND-1:0] row_bank;
  wire [IJ2_NBAND*6-1:0] row_ty;
  wire [IJ2_NBAND*12-1:0] row_lines;
  wire [IJ2_NBAND-1:0] row_last;
  wire [IJ2_NBAND*2-1:0] row_tcode;
  wire [NEV_POW2-1:0] src_ev_valid;
  wire [NEV-1:0] src_ev_ready;
  wire [NEV_POW2*IJ2_EV_W-1:0] src_ev_data;

  wire [IJ2_NBAND-1:0] lane_vote_err;
  wire wr_vote_err;

  // build one lane per band
  genvar band;
  generate
    for (band = 0; band < IJ2_NBAND; band = band + 1) begin : g_lane
      localparam [1:0] BAND_ID = band;
      wire strel_hit;

      assign strel_hit = dwt_strel_valid & (dwt_strel_data[IJ2_STREL_BAND_LSB+:2] == BAND_ID);

      ij2_pix_lane u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .band_id(BAND_ID),
          .cfg_frame(cfg_frame),
          .glb_enable(cfg_glb[IJ2_GLB_ENABLE_LSB]),
          .in_valid(s_pix_tvalid[band]),
          .in_ready(s_pix_tready[band]),
          .in_data(s_pix_tdata[band*IJ2_PIX_W+:IJ2_PIX_W]),
          .in_sof(s_pix_tuser[band]),
          .in_eol(s_pix_tlast[band]),
          .sof_req(pix_sof_req[band]),
          .sof_grant(regs_sof_grant[band]),
          .sof_bank(regs_sof_bank[band]),
          .band_abort(regs_abort[band]),
          .strel_valid(strel_hit),
          .strel_buf(dwt_strel_data[IJ2_STREL_BUF_LSB+:2]),
          .beat_valid(beat_valid[band]),
          .beat_room(beat_room[band]),
          .beat_data(beat_data[band*IJ2_DATA_W+:IJ2_DATA_W]),
          .beat_group(beat_group[band*5+:5]),
          .beat_row_end(),
          .row_valid(row_valid[band]),
          .row_buf(row_buf[band*2+:2]),
          .row_beats(row_beats[band*23+:23]),
          .row_bank(row_bank[band]),
          .row_ty(row_ty[band*6+:6]),
          .row_lines(row_lines[band*12+:12]),
          .row_last(row_last[band]),
          .row_tcode(row_tcode[band*2+:2]),
          .ev_valid(src_ev_valid[band]),
          .ev_ready(src_ev_ready[band]),
          .ev_data(src_ev_data[band*IJ2_EV_W+:IJ2_EV_W]),
          .vote_err(lane_vote_err[band])
      );
    end
  endgenerate

  wire wr_queue_cor;
  wire wr_queue_unc;

  // share the write port
  ij2_pix_wr u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .stage_base(cfg_glb[IJ2_GLB_STAGE_BASE_LSB+:32]),
      .stage_log2(cfg_glb[IJ2_GLB_STAGE_LOG2_LSB+:5]),
      .beat_valid(beat_valid),
      .beat_room(beat_room),
      .beat_data(beat_data),
      .beat_group(beat_group),
      .row_valid(row_valid),
      .row_buf(row_buf),
      .row_beats(row_beats),
      .row_bank(row_bank),
      .row_ty(row_ty),
      .row_lines(row_lines),
      .row_last(row_last),
      .row_tcode(row_tcode),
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
      .mem_b_err(mem_b_err),
      .pix_row_valid(pix_row_valid),
      .pix_row_ready(pix_row_ready),
      .pix_row_data(pix_row_data),
      .ev_valid(src_ev_valid[IJ2_NBAND]),
      .ev_ready(src_ev_ready[IJ2_NBAND]),
      .ev_data(src_ev_data[IJ2_NBAND*IJ2_EV_W+:IJ2_EV_W]),
      .vote_err(wr_vote_err),
      .queue_cor(wr_queue_cor),
      .queue_unc(wr_queue_unc)
  );

  // merge the event sources, round robin
  assign src_ev_valid[NEV_POW2-1:NEV] = {(NEV_POW2 - NEV) {1'b0}};
  assign src_ev_data[NEV_POW2*IJ2_EV_W-1:NEV*IJ2_EV_W] = {(NEV_POW2 - NEV) * IJ2_EV_W{1'b0}};
  reg [2:0] ev_rr_q;
  reg ev_out_valid_q;
  reg [IJ2_EV_W-1:0] ev_out_data_q;
  reg ev_pick_found;
  reg [2:0] ev_pick;
  reg [2:0] ev_scan;
  wire ev_load;
  integer step;

  always @* begin
    ev_pick_found = 1'b0;
    ev_pick = 3'd0;
    for (step = NEV - 1; step >= 0; step = step - 1) begin
      ev_scan = (ev_rr_q + step[2:0] >= NEV) ? ev_rr_q + step[2:0] - NEV : ev_rr_q + step[2:0];
      if (src_ev_valid[ev_scan]) begin
        ev_pick_found = 1'b1;
        ev_pick = ev_scan;
      end
    end
  end

  assign ev_load = ev_pick_found & (~ev_out_valid_q | ev_ready);
  assign src_ev_ready = ev_load ? ({{(NEV - 1) {1'b0}}, 1'b1} << ev_pick) : {NEV{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_rr_q <= 3'd0;
      ev_out_valid_q <= 1'b0;
      ev_out_data_q <= {IJ2_EV_W{1'b0}};
    end else if (ev_load) begin
      ev_out_valid_q <= 1'b1;
      ev_out_data_q <= src_ev_data[ev_pick*IJ2_EV_W+:IJ2_EV_W];
      ev_rr_q <= (ev_pick == NEV - 1) ? 3'd0 : ev_pick + 3'd1;
    end else if (ev_ready) begin
      ev_out_valid_q <= 1'b0;
    end
  end

  assign ev_valid = ev_out_valid_q;
  assign ev_data = ev_out_data_q;
  assign cor = ({{(IJ2_NCOR - 1) {1'b0}}, wr_queue_cor} << IJ2_COR_DWT) |
      ({{(IJ2_NCOR - 1) {1'b0}}, |{lane_vote_err, wr_vote_err}} << IJ2_COR_VOTE);

  // The write port acts on its own uncorrectable queue words and logs them.
  wire unused_queue_unc = &{1'b0, wr_queue_unc};

endmodule
