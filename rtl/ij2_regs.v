// Host registers, frame banks and event log

`include "ij2_widths.vh"

module ij2_regs (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite slave
    input wire [`IJ2_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input wire [`IJ2_AXIL_PROT_W-1:0] s_axil_awprot,
    input wire s_axil_awvalid,
    output wire s_axil_awready,
    input wire [`IJ2_AXIL_DATA_W-1:0] s_axil_wdata,
    input wire [`IJ2_AXIL_STRB_W-1:0] s_axil_wstrb,
    input wire s_axil_wvalid,
    output wire s_axil_wready,
    output wire [`IJ2_AXIL_RESP_W-1:0] s_axil_bresp,
    output wire s_axil_bvalid,
    input wire s_axil_bready,
    input wire [`IJ2_AXIL_ADDR_W-1:0] s_axil_araddr,
    input wire [`IJ2_AXIL_PROT_W-1:0] s_axil_arprot,
    input wire s_axil_arvalid,
    output wire s_axil_arready,
    output wire [`IJ2_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [`IJ2_AXIL_RESP_W-1:0] s_axil_rresp,
    output wire s_axil_rvalid,
    input wire s_axil_rready,
    output wire irq,

    // settings
    output wire [`IJ2_NBANK*`IJ2_CFG_W-1:0] cfg_frame,
    output wire [`IJ2_GLB_W-1:0] cfg_glb,

    // frames, banks and control
    input wire [`IJ2_NBAND-1:0] pix_sof_req,
    output wire [`IJ2_NBAND-1:0] regs_sof_grant,
    output wire [`IJ2_NBAND-1:0] regs_sof_bank,
    output wire [`IJ2_NBAND-1:0] regs_abort,
    output wire regs_fence_clear,
    input wire [`IJ2_NENG-1:0] disp_fenced,
    input wire cs_eoc_valid,
    input wire [`IJ2_BAND_W-1:0] cs_eoc_band,
    input wire cs_eoc_bank,

    // events and corrected errors
    input wire [`IJ2_NEVSRC-1:0] ev_valid,
    output wire [`IJ2_NEVSRC-1:0] ev_ready,
    input wire [`IJ2_NEVSRC*`IJ2_EV_W-1:0] ev_data,
    input wire [`IJ2_NEVSRC*`IJ2_NCOR-1:0] cor_pulse
);

  `include "ij2_defs.vh"
  `include "ij2_regmap.vh"

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  // voted handshake and pulse bits
  localparam HS_AW_FULL = 0;
  localparam HS_W_FULL = 1;
  localparam HS_BVALID = 2;
  localparam HS_BERR = 3;
  localparam HS_AR_FULL = 4;
  localparam HS_RVALID = 5;
  localparam HS_IRQ = 6;
  localparam HS_FENCE_CLEAR = 7;
  localparam HS_ABORT = 8;
  localparam HS_W = 12;

  // voted words of the unit, numbered in VOTE_UNC events from 128
  localparam NCTL = 4 + IJ2_NCOR;
  localparam [IJ2_EV_DETAIL_W-1:0] UNC_CTL_BASE = 128;

  wire [HS_W-1:0] hs_q;
  reg [HS_W-1:0] hs_d;
  wire hs_err;

  reg [11:0] aw_addr_q;
  reg [31:0] w_data_q;
  reg [3:0] w_strb_q;
  reg [11:0] ar_addr_q;
  reg [31:0] rdata_q;

  wire aw_fire;
  wire w_fire;
  wire ar_fire;
  wire wr_fire;
  wire wr_refused;
  wire wr_ctrl;
  wire [IJ2_NCOR-1:0] wr_cor_count;

  wire cfg_wr_shadow;
  wire cfg_rd_hit;
  wire [31:0] cfg_rd_data;
  wire [IJ2_NBAND-1:0] shadow_band_mask;
  wire [IJ2_NBANK*IJ2_NBAND-1:0] bank_band_mask;
  wire ctrl_enable;
  wire [IJ2_NIRQ-1:0] irq_enable;
  wire scrub_cor;
  wire scrub_unc;
  wire [6:0] scrub_unc_word;
  wire timer_cor;

  wire commit_set;
  wire commit_withdraw;
  wire [IJ2_NBAND-1:0] abort_set;
  wire fence_clear_set;
  wire commit_pending;
  wire fill_valid;
  wire fill_bank;
  wire fill_shadow;
  wire [IJ2_NBANK-1:0] bank_held;
  wire [IJ2_NBAND-1:0] bands_in_frame;
  wire [1:0] frame_done;
  wire sof_held;
  wire frame_vote_cor;
  wire frame_vote_unc;

  wire [IJ2_NIRQ-1:0] irq_status_q;
  wire [IJ2_NIRQ-1:0] irq_set;
  wire [IJ2_NIRQ-1:0] irq_clear;
  wire [IJ2_NIRQ-1:0] irq_status_d;
  wire irq_status_cor;
  wire irq_status_unc;
  wire vote_unc_pulse;

  wire own_ev_ready;
  wire log_pop;
  wire [5:0] log_count;
  wire [15:0] log_lost;
  wire [IJ2_EV_W-1:0] log_head;
  wire log_overflow;
  wire log_cor;
  wire log_vote_cor;
  wire log_vote_unc;
  wire live_q;

  // Drive the host readies from a flop rather than from the reset net, so that the reset
  // reaches only asynchronous pins.
  ij2_live u_live (
      .clk(clk),
      .rst_n(rst_n),
      .live(live_q)
  );

  // host handshakes
  assign s_axil_awready = live_q & ~hs_q[HS_AW_FULL];
  assign s_axil_wready = live_q & ~hs_q[HS_W_FULL];
  assign s_axil_arready = live_q & ~hs_q[HS_AR_FULL] & ~hs_q[HS_RVALID];
  assign aw_fire = s_axil_awvalid & s_axil_awready;
  assign w_fire = s_axil_wvalid & s_axil_wready;
  assign ar_fire = s_axil_arvalid & s_axil_arready;
  assign wr_fire = hs_q[HS_AW_FULL] & hs_q[HS_W_FULL] & ~hs_q[HS_BVALID];

  always @(posedge clk) begin
    if (aw_fire) begin
      aw_addr_q <= s_axil_awaddr;
    end
    if (w_fire) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
    if (ar_fire) begin
      ar_addr_q <= s_axil_araddr;
    end
  end

  // decode the write
  assign wr_refused = cfg_wr_shadow & commit_pending;
  assign wr_ctrl = wr_fire & (aw_addr_q[11:2] == IJ2_REG_CTRL[11:2]) & w_strb_q[0];
  assign commit_set = wr_ctrl & w_data_q[IJ2_CTRL_COMMIT];
  assign commit_withdraw = wr_ctrl & w_data_q[IJ2_CTRL_WITHDRAW];
  assign fence_clear_set = wr_ctrl & w_data_q[IJ2_CTRL_FENCE_CLEAR];
  assign abort_set = {IJ2_NBAND{wr_ctrl}} & w_data_q[IJ2_CTRL_ABORT_LSB+:IJ2_NBAND];
  assign log_pop = wr_fire & (aw_addr_q[11:2] == IJ2_REG_LOG_POP[11:2]) & w_strb_q[0] & w_data_q[0];

  genvar counter;
  generate
    for (counter = 0; counter < IJ2_NCOR; counter = counter + 1) begin : g_cor_wr
      localparam [11:0] ADDR = IJ2_REG_COR_COUNT0 + 4 * counter;
      assign wr_cor_count[counter] = wr_fire & (aw_addr_q[11:2] == ADDR[11:2]);
    end
  endgenerate

  // update the handshake state
  always @* begin
    hs_d = hs_q;
    hs_d[HS_FENCE_CLEAR] = fence_clear_set;
    hs_d[HS_ABORT+:IJ2_NBAND] = abort_set;
    if (aw_fire) begin
      hs_d[HS_AW_FULL] = 1'b1;
    end
    if (w_fire) begin
      hs_d[HS_W_FULL] = 1'b1;
    end
    if (wr_fire) begin
      hs_d[HS_AW_FULL] = 1'b0;
      hs_d[HS_W_FULL] = 1'b0;
      hs_d[HS_BVALID] = 1'b1;
      hs_d[HS_BERR] = wr_refused;
    end else if (s_axil_bready) begin
      hs_d[HS_BVALID] = 1'b0;
    end
    if (ar_fire) begin
      hs_d[HS_AR_FULL] = 1'b1;
    end else if (hs_q[HS_AR_FULL]) begin
      hs_d[HS_AR_FULL] = 1'b0;
      hs_d[HS_RVALID]  = 1'b1;
    end else if (s_axil_rready) begin
      hs_d[HS_RVALID] = 1'b0;
    end
    hs_d[HS_IRQ] = |(irq_status_q & irq_enable);
  end

  ij2_vote_bit #(
      .WIDTH(HS_W),
      .RESET_VALUE({HS_W{1'b0}})
  ) u_hs (
      .clk(clk),
      .rst_n(rst_n),
      .d(hs_d),
      .q(hs_q),
      .err(hs_err)
  );

  assign s_axil_bvalid = hs_q[HS_BVALID];
  assign s_axil_bresp = hs_q[HS_BERR] ? RESP_SLVERR : RESP_OKAY;
  assign s_axil_rvalid = hs_q[HS_RVALID];
  assign s_axil_rresp = RESP_OKAY;
  assign s_axil_rdata = rdata_q;
  assign irq = hs_q[HS_IRQ];
  assign regs_fence_clear = hs_q[HS_FENCE_CLEAR];
  assign regs_abort = hs_q[HS_ABORT+:IJ2_NBAND];

  // hold the configuration
  ij2_regs_cfg u_cfg (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(wr_fire & ~wr_refused),
      .wr_addr(aw_addr_q),
      .wr_data(w_data_q),
      .wr_strb(w_strb_q),
      .wr_shadow(cfg_wr_shadow),
      .rd_addr(ar_addr_q),
      .rd_hit(cfg_rd_hit),
      .rd_data(cfg_rd_data),
      .fill_valid(fill_valid),
      .fill_bank(fill_bank),
      .fill_shadow(fill_shadow),
      .cfg_frame(cfg_frame),
      .cfg_glb(cfg_glb),
      .shadow_band_mask(shadow_band_mask),
      .bank_band_mask(bank_band_mask),
      .ctrl_enable(ctrl_enable),
      .irq_enable(irq_enable),
      .scrub_cor(scrub_cor),
      .scrub_unc(scrub_unc),
      .scrub_unc_word(scrub_unc_word),
      .timer_cor(timer_cor)
  );

  // own the frame banks
  ij2_regs_frame u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .pix_sof_req(pix_sof_req),
      .regs_sof_grant(regs_sof_grant),
      .regs_sof_bank(regs_sof_bank),
      .abort(abort_set),
      .cs_eoc_valid(cs_eoc_valid),
      .cs_eoc_band(cs_eoc_band),
      .cs_eoc_bank(cs_eoc_bank),
      .commit_set(commit_set),
      .commit_withdraw(commit_withdraw),
      .shadow_band_mask(shadow_band_mask),
      .bank_band_mask(bank_band_mask),
      .commit_pending(commit_pending),
      .fill_valid(fill_valid),
      .fill_bank(fill_bank),
      .fill_shadow(fill_shadow),
      .bank_held(bank_held),
      .bands_in_frame(bands_in_frame),
      .frame_done(frame_done),
      .sof_held(sof_held),
      .vote_cor(frame_vote_cor),
      .vote_unc(frame_vote_unc)
  );

  // count finished frames
  wire [31:0] frame_count_q;
  wire frame_count_cor;
  wire frame_count_unc;

  ij2_vote_word #(
      .WIDTH(32),
      .RESET_VALUE(32'd0)
  ) u_frame_count (
      .clk(clk),
      .rst_n(rst_n),
      .we(frame_done != 2'd0),
      .d(frame_count_q + {30'd0, frame_done}),
      .q(frame_count_q),
      .err_cor(frame_count_cor),
      .err_unc(frame_count_unc)
  );

  // count corrected errors
  wire [IJ2_NCOR*32-1:0] cor_count_q;
  wire [IJ2_NCOR-1:0] cor_count_cor;
  wire [IJ2_NCOR-1:0] cor_count_unc;
  reg [IJ2_NCOR*5-1:0] cor_sum_q;
  reg [IJ2_NCOR*5-1:0] cor_sum_d;
  wire [IJ2_NCOR-1:0] own_cor;
  wire [4:0] own_vote_cor_sum;
  integer source;
  integer column;

  assign own_vote_cor_sum = {4'd0, scrub_cor} + {4'd0, timer_cor} + {4'd0, hs_err} +
      {4'd0, frame_vote_cor} + {4'd0, log_vote_cor} + {4'd0, frame_count_cor} +
      {4'd0, irq_status_cor} + {4'd0, |cor_count_cor};
  assign own_cor = {IJ2_NCOR{1'b0}} | ({{(IJ2_NCOR - 1) {1'b0}}, log_cor} << IJ2_COR_LOG);

  // count pulses a stage ahead of the add
  always @* begin
    for (column = 0; column < IJ2_NCOR; column = column + 1) begin
      cor_sum_d[column*5+:5] = {4'd0, own_cor[column]};
      for (source = 0; source < IJ2_NEVSRC; source = source + 1) begin
        cor_sum_d[column*5+:5] = cor_sum_d[column*5+:5] + {4'd0, cor_pulse[source*IJ2_NCOR+column]};
      end
    end
    cor_sum_d[IJ2_COR_VOTE*5+:5] = cor_sum_d[IJ2_COR_VOTE*5+:5] + own_vote_cor_sum;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cor_sum_q <= {IJ2_NCOR * 5{1'b0}};
    end else begin
      cor_sum_q <= cor_sum_d;
    end
  end

  generate
    for (counter = 0; counter < IJ2_NCOR; counter = counter + 1) begin : g_cor
      wire [31:0] count_q;
      wire [32:0] count_sum;
      wire [31:0] count_next;
      wire [31:0] host_value;

      assign count_q = cor_count_q[counter*32+:32];
      assign count_sum = {1'b0, count_q} + {28'd0, cor_sum_q[counter*5+:5]};
      assign host_value = (count_q & ~{{8{w_strb_q[3]}}, {8{w_strb_q[2]}}, {8{w_strb_q[1]}},
          {8{w_strb_q[0]}}}) | (w_data_q & {{8{w_strb_q[3]}}, {8{w_strb_q[2]}},
          {8{w_strb_q[1]}}, {8{w_strb_q[0]}}});

      // A host write wins over the pulses counted in the same cycle.
      assign count_next = wr_cor_count[counter] ? host_value :
          count_sum[32] ? 32'hFFFF_FFFF : count_sum[31:0];

      ij2_vote_word #(
          .WIDTH(32),
          .RESET_VALUE(32'd0)
      ) u_count (
          .clk(clk),
          .rst_n(rst_n),
          .we(wr_cor_count[counter] | (cor_sum_q[counter*5+:5] != 5'd0)),
          .d(count_next),
          .q(cor_count_q[counter*32+:32]),
          .err_cor(cor_count_cor[counter]),
          .err_unc(cor_count_unc[counter])
      );
    end
  endgenerate

  // set and clear the interrupt status

  assign irq_clear = (wr_fire && aw_addr_q[11:2] == IJ2_REG_IRQ_STATUS[11:2] && w_strb_q[0]) ?
      w_data_q[IJ2_NIRQ-1:0] : {IJ2_NIRQ{1'b0}};
  assign irq_set[IJ2_IRQ_EVENT] = (log_count != 6'd0);
  assign irq_set[IJ2_IRQ_LOG_OVF] = log_overflow;
  assign irq_set[IJ2_IRQ_FRAME_DONE] = (frame_done != 2'd0);
  assign irq_set[IJ2_IRQ_SOF_HELD] = sof_held;
  assign irq_set[IJ2_IRQ_VOTE_UNC] = vote_unc_pulse;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set;

  ij2_vote_word #(
      .WIDTH(IJ2_NIRQ),
      .RESET_VALUE({IJ2_NIRQ{1'b0}})
  ) u_irq_status (
      .clk(clk),
      .rst_n(rst_n),
      .we(irq_status_d != irq_status_q),
      .d(irq_status_d),
      .q(irq_status_q),
      .err_cor(irq_status_cor),
      .err_unc(irq_status_unc)
  );

  // raise one event per vote failure
  wire [NCTL-1:0] ctl_unc;
  reg [NCTL-1:0] ctl_unc_q;
  wire [NCTL-1:0] ctl_unc_rise;
  reg [IJ2_EV_DETAIL_W-1:0] unc_word;
  reg own_ev_valid_q;
  reg [IJ2_EV_DETAIL_W-1:0] own_ev_word_q;
  integer bit_index;

  assign ctl_unc = {cor_count_unc, irq_status_unc, frame_count_unc, log_vote_unc, frame_vote_unc};
  assign ctl_unc_rise = ctl_unc & ~ctl_unc_q;
  assign vote_unc_pulse = scrub_unc | (|ctl_unc_rise);

  always @* begin
    unc_word = {{(IJ2_EV_DETAIL_W - 7) {1'b0}}, scrub_unc_word};
    if (!scrub_unc) begin
      for (bit_index = NCTL - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (ctl_unc_rise[bit_index]) begin
          unc_word = UNC_CTL_BASE | bit_index[IJ2_EV_DETAIL_W-1:0];
        end
      end
    end
  end

  // Hold one VOTE_UNC event. A second one while it waits only sets the
  // interrupt, because the log would show the same fault again.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_unc_q <= {NCTL{1'b0}};
      own_ev_valid_q <= 1'b0;
      own_ev_word_q <= {IJ2_EV_DETAIL_W{1'b0}};
    end else begin
      ctl_unc_q <= ctl_unc;
      if (own_ev_valid_q && own_ev_ready) begin
        own_ev_valid_q <= 1'b0;
      end else if (vote_unc_pulse && !own_ev_valid_q) begin
        own_ev_valid_q <= 1'b1;
        own_ev_word_q  <= unc_word;
      end
    end
  end

  // log the events
  wire [IJ2_EV_W-1:0] own_ev_data;

  assign own_ev_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = IJ2_EVC_VOTE_UNC;
  assign own_ev_data[IJ2_EV_CODE_LSB-1:IJ2_EV_ENG_LSB+4] = {(IJ2_EV_CODE_LSB - IJ2_EV_ENG_LSB - 4) {1'b0}};
  assign own_ev_data[IJ2_EV_ENG_LSB+:4] = IJ2_EV_ENG_NONE;
  assign own_ev_data[IJ2_EV_BANK_LSB] = 1'b0;
  assign own_ev_data[IJ2_EV_DETAIL_LSB+:IJ2_EV_DETAIL_W] = own_ev_word_q;

  ij2_regs_log u_log (
      .clk(clk),
      .rst_n(rst_n),
      .ev_valid(ev_valid),
      .ev_ready(ev_ready),
      .ev_data(ev_data),
      .own_valid(own_ev_valid_q),
      .own_ready(own_ev_ready),
      .own_data(own_ev_data),
      .pop(log_pop),
      .log_count(log_count),
      .log_lost(log_lost),
      .head_data(log_head),
      .overflow(log_overflow),
      .log_cor(log_cor),
      .vote_cor(log_vote_cor),
      .vote_unc(log_vote_unc)
  );

  // select the read data
  reg [31:0] rd_value;
  integer index;

  always @* begin
    rd_value = 32'd0;
    case (ar_addr_q[11:2])
      IJ2_REG_ID[11:2]: rd_value = IJ2_ID_VALUE;
      IJ2_REG_VERSION[11:2]: rd_value = IJ2_VERSION_VALUE;
      IJ2_REG_CTRL[11:2]: rd_value = {30'd0, commit_pending, ctrl_enable};
      IJ2_REG_STATUS[11:2]: begin
        rd_value[1:0] = bank_held;
        rd_value[2] = commit_pending;
        rd_value[3] = ~(|bank_held) & ~(|pix_sof_req);
        rd_value[15:8] = disp_fenced;
        rd_value[19:16] = bands_in_frame;
      end
      IJ2_REG_IRQ_STATUS[11:2]: rd_value[IJ2_NIRQ-1:0] = irq_status_q;
      IJ2_REG_LOG_STATUS[11:2]: rd_value = {log_lost, 10'd0, log_count};
      IJ2_REG_LOG_DATA_LO[11:2]: rd_value = log_head[31:0];
      IJ2_REG_LOG_DATA_HI[11:2]: rd_value = log_head[63:32];
      IJ2_REG_FENCE[11:2]: rd_value[IJ2_NENG-1:0] = disp_fenced;
      IJ2_REG_FRAME_COUNT[11:2]: rd_value = frame_count_q;
      default: begin
        if (cfg_rd_hit) begin
          rd_value = cfg_rd_data;
        end
        for (index = 0; index < IJ2_NCOR; index = index + 1) begin
          if (ar_addr_q[11:2] == IJ2_REG_COR_COUNT0[11:2] + index[9:0]) begin
            rd_value = cor_count_q[index*32+:32];
          end
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (hs_q[HS_AR_FULL]) begin
      rdata_q <= rd_value;
    end
  end

endmodule
