// Configuration store, frame banks and scrubber

`include "ij2_widths.vh"

module ij2_regs_cfg (
    input wire clk,
    input wire rst_n,

    // host access
    input wire wr_valid,
    input wire [`IJ2_AXIL_ADDR_W-1:0] wr_addr,
    input wire [`IJ2_AXIL_DATA_W-1:0] wr_data,
    input wire [`IJ2_AXIL_STRB_W-1:0] wr_strb,
    output wire wr_shadow,
    input wire [`IJ2_AXIL_ADDR_W-1:0] rd_addr,
    output wire rd_hit,
    output wire [`IJ2_AXIL_DATA_W-1:0] rd_data,

    // bank fill at a frame opening
    input wire fill_valid,
    input wire fill_bank,
    input wire fill_shadow,

    // settings out
    output wire [`IJ2_NBANK*`IJ2_CFG_W-1:0] cfg_frame,
    output wire [`IJ2_GLB_W-1:0] cfg_glb,
    output wire [`IJ2_NBAND-1:0] shadow_band_mask,
    output wire [`IJ2_NBANK*`IJ2_NBAND-1:0] bank_band_mask,
    output wire ctrl_enable,
    output wire [`IJ2_NIRQ-1:0] irq_enable,

    // scrub results
    output reg scrub_cor,
    output reg scrub_unc,
    output reg [`IJ2_SCRUB_WORD_W-1:0] scrub_unc_word,
    output wire timer_cor
);

  `include "ij2_defs.vh"
  `include "ij2_regmap.vh"

  // word map of the store
  localparam NSHADOW = 36;
  localparam BANK0_BASE = 36;
  localparam BANK1_BASE = 72;
  localparam CTRL_WORD = 108;
  localparam IRQEN_WORD = 109;
  localparam GLB_BASE = 110;
  localparam NWORD = 124;
  localparam NWORD_POW2 = 128;
  localparam SCRUB_WORD = GLB_BASE + 13;

  // defined bits of a word
  function [31:0] word_mask;
    input integer index;
    integer shadow_index;
    begin
      shadow_index = (index >= BANK1_BASE) ? index - BANK1_BASE :
          (index >= BANK0_BASE) ? index - BANK0_BASE : index;
      if (index < BANK1_BASE + NSHADOW) begin
        if (shadow_index == 0) word_mask = 32'h7FFF_7FFF;
        else if (shadow_index == 1) word_mask = 32'h0000_F373;
        else if (shadow_index == 2) word_mask = 32'h07F3_3F0F;
        else if (shadow_index == 3) word_mask = 32'h0000_001F;
        else if (shadow_index < 12) word_mask = 32'h7FFF_7FFF;
        else if (shadow_index < 20) word_mask = 32'h0000_FFFF;
        else word_mask = 32'hFFFF_FFFF;
      end else if (index == CTRL_WORD) word_mask = 32'h0000_0001;
      else if (index == IRQEN_WORD) word_mask = (32'd1 << IJ2_NIRQ) - 32'd1;
      else begin
        case (index - GLB_BASE)
          0: word_mask = 32'hFFFF_FFF0;
          1: word_mask = 32'h0000_001F;
          2: word_mask = 32'hFFFF_FFF0;
          3: word_mask = 32'h001F_1FFF;
          11: word_mask = 32'h0000_FFFF;
          12: word_mask = 32'h0000_00FF;
          13: word_mask = 32'h0000_FFFF;
          default: word_mask = 32'hFFFF_FFFF;
        endcase
      end
    end
  endfunction

  // stored width of a word
  function integer word_width;
    input integer index;
    reg [31:0] mask;
    integer bit_index;
    begin
      mask = word_mask(index);
      word_width = 1;
      for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1) begin
        if (mask[bit_index]) word_width = bit_index + 1;
      end
    end
  endfunction

  // reset value of a word
  function [31:0] word_reset;
    input integer index;
    integer shadow_index;
    begin
      shadow_index = (index >= BANK1_BASE) ? index - BANK1_BASE :
          (index >= BANK0_BASE) ? index - BANK0_BASE : index;
      word_reset = 32'd0;
      if (index < BANK1_BASE + NSHADOW) begin
        if (shadow_index == 0) word_reset = 32'h0100_0100;
        else if (shadow_index == 1) word_reset = 32'h0000_1050;
        else if (shadow_index == 2) word_reset = 32'h0000_0001;
      end else if (index >= GLB_BASE) begin
        case (index - GLB_BASE)
          3: word_reset = 32'h000E_0004;
          10: word_reset = 32'h0004_0000;
          11: word_reset = 32'h0000_8000;
          12: word_reset = 32'h0000_0040;
          13: word_reset = 32'h0000_0010;
          default: word_reset = 32'd0;
        endcase
      end
    end
  endfunction

  wire [NWORD_POW2*32-1:0] word_q;
  wire [NWORD-1:0] word_we;
  wire [NWORD-1:0] word_scrub;
  wire [NWORD-1:0] word_cor;
  wire [NWORD-1:0] word_unc;

  reg [6:0] wr_index;
  reg wr_index_hit;
  reg [6:0] rd_index;
  reg rd_index_hit;
  wire [31:0] wr_bytes;
  wire [31:0] wr_old;
  wire [31:0] wr_new;

  // decode the host word
  always @* begin
    wr_index = 7'd0;
    wr_index_hit = 1'b0;
    if (wr_addr >= IJ2_REG_IMG_SIZE && wr_addr < IJ2_REG_SHADOW_END) begin
      wr_index = wr_addr[8:2] - IJ2_REG_IMG_SIZE[8:2];
      wr_index_hit = 1'b1;
    end else if (wr_addr >= IJ2_REG_STAGE_BASE && wr_addr <= IJ2_REG_SCRUB) begin
      wr_index = GLB_BASE + (wr_addr[8:2] - IJ2_REG_STAGE_BASE[8:2]);
      wr_index_hit = 1'b1;
    end else if (wr_addr[11:2] == IJ2_REG_CTRL[11:2]) begin
      wr_index = CTRL_WORD;
      wr_index_hit = 1'b1;
    end else if (wr_addr[11:2] == IJ2_REG_IRQ_ENABLE[11:2]) begin
      wr_index = IRQEN_WORD;
      wr_index_hit = 1'b1;
    end
  end

  always @* begin
    rd_index = 7'd0;
    rd_index_hit = 1'b0;
    if (rd_addr >= IJ2_REG_IMG_SIZE && rd_addr < IJ2_REG_SHADOW_END) begin
      rd_index = rd_addr[8:2] - IJ2_REG_IMG_SIZE[8:2];
      rd_index_hit = 1'b1;
    end else if (rd_addr >= IJ2_REG_STAGE_BASE && rd_addr <= IJ2_REG_SCRUB) begin
      rd_index = GLB_BASE + (rd_addr[8:2] - IJ2_REG_STAGE_BASE[8:2]);
      rd_index_hit = 1'b1;
    end else if (rd_addr[11:2] == IJ2_REG_CTRL[11:2]) begin
      rd_index = CTRL_WORD;
      rd_index_hit = 1'b1;
    end else if (rd_addr[11:2] == IJ2_REG_IRQ_ENABLE[11:2]) begin
      rd_index = IRQEN_WORD;
      rd_index_hit = 1'b1;
    end
  end

  assign wr_shadow = wr_index_hit & (wr_index < NSHADOW);
  assign rd_hit = rd_index_hit;
  assign rd_data = word_q[rd_index*32+:32];

  // merge the enabled bytes
  assign wr_bytes = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};
  assign wr_old = word_q[wr_index*32+:32];
  assign wr_new = (wr_old & ~wr_bytes) | (wr_data & wr_bytes);

  // pace the scrubber
  wire [15:0] scrub_period;
  wire [15:0] timer_q;
  wire [6:0] pointer_q;
  wire timer_err_cor;
  wire timer_err_unc;
  wire scrub_step;
  wire [15:0] timer_d;
  wire [6:0] pointer_d;

  assign scrub_period = word_q[SCRUB_WORD*32+:16];
  assign scrub_step = (timer_q + 16'd1 >= scrub_period);
  assign timer_d = scrub_step ? 16'd0 : timer_q + 16'd1;
  assign pointer_d = !scrub_step ? pointer_q : (pointer_q == NWORD - 1) ? 7'd0 : pointer_q + 7'd1;

  ij2_vote_word #(
      .WIDTH(23),
      .RESET_VALUE(23'd0)
  ) u_timer (
      .clk(clk),
      .rst_n(rst_n),
      .we(1'b1),
      .d({pointer_d, timer_d}),
      .q({pointer_q, timer_q}),
      .err_cor(timer_err_cor),
      .err_unc(timer_err_unc)
  );
  assign timer_cor = timer_err_cor;

  // read unused indices as zero
  assign word_q[NWORD_POW2*32-1:NWORD*32] = {(NWORD_POW2 - NWORD) * 32{1'b0}};

  // build the voted words
  genvar word;
  generate
    for (word = 0; word < NWORD; word = word + 1) begin : g_word
      localparam [31:0] MASK = word_mask(word);
      localparam [31:0] RESET = word_reset(word);
      localparam WIDTH = word_width(word);
      wire host_we;
      wire fill_we;
      wire [WIDTH-1:0] fill_d;
      wire [WIDTH-1:0] word_d;

      assign host_we = wr_valid & wr_index_hit & (wr_index == word);
      if (word >= BANK0_BASE && word < BANK1_BASE + NSHADOW) begin : g_bank
        localparam BANK = (word >= BANK1_BASE) ? 1 : 0;
        localparam KEY = (word >= BANK1_BASE) ? word - BANK1_BASE : word - BANK0_BASE;
        localparam OTHER = (BANK == 1) ? BANK0_BASE + KEY : BANK1_BASE + KEY;
        assign fill_we = fill_valid & (fill_bank == BANK);
        assign fill_d  = fill_shadow ? word_q[KEY*32+:WIDTH] : word_q[OTHER*32+:WIDTH];
      end else begin : g_plain
        assign fill_we = 1'b0;
        assign fill_d  = {WIDTH{1'b0}};
      end

      assign word_we[word] = host_we | fill_we;
      assign word_d = (fill_we ? fill_d : wr_new[WIDTH-1:0]) & MASK[WIDTH-1:0];
      assign word_scrub[word] = scrub_step & (pointer_q == word);

      // Store a word only up to its highest defined bit, because the copies
      // carry keep and synthesis would not remove the constant ones.
      ij2_regs_vote #(
          .WIDTH(WIDTH),
          .RESET_VALUE(RESET[WIDTH-1:0])
      ) u_vote (
          .clk(clk),
          .rst_n(rst_n),
          .we(word_we[word]),
          .d(word_d),
          .scrub(word_scrub[word]),
          .q(word_q[word*32+:WIDTH]),
          .err_cor(word_cor[word]),
          .err_unc(word_unc[word])
      );
      if (WIDTH < 32) begin : g_pad
        assign word_q[word*32+WIDTH+:32-WIDTH] = {(32 - WIDTH) {1'b0}};
      end
    end
  endgenerate

  // report one scrub step
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_cor <= 1'b0;
      scrub_unc <= 1'b0;
      scrub_unc_word <= 7'd0;
    end else begin
      scrub_cor <= |word_cor;
      scrub_unc <= |word_unc | timer_err_unc;
      scrub_unc_word <= timer_err_unc ? 7'h7F : pointer_q;
    end
  end

  // pack the frame banks
  genvar bank;
  generate
    for (bank = 0; bank < IJ2_NBANK; bank = bank + 1) begin : g_pack
      localparam BASE = (bank == 0) ? BANK0_BASE : BANK1_BASE;
      wire [IJ2_CFG_W-1:0] bank_cfg;
      genvar item;

      assign bank_cfg[IJ2_CFG_WIDTH_LSB+:IJ2_CFG_DIM_W] = word_q[BASE*32+:15];
      assign bank_cfg[IJ2_CFG_HEIGHT_LSB+:IJ2_CFG_DIM_W] = word_q[BASE*32+16+:15];
      assign bank_cfg[IJ2_CFG_TILE_LSB+:2] = word_q[(BASE+1)*32+:2];
      assign bank_cfg[IJ2_CFG_LEVELS_LSB+:3] = word_q[(BASE+1)*32+4+:3];
      assign bank_cfg[IJ2_CFG_WAVE_LSB] = word_q[(BASE+1)*32+8];
      assign bank_cfg[IJ2_CFG_PROG_LSB] = word_q[(BASE+1)*32+9];
      assign bank_cfg[IJ2_CFG_LAYERS_LSB+:4] = word_q[(BASE+1)*32+12+:4];
      assign bank_cfg[IJ2_CFG_BANDEN_LSB+:4] = word_q[(BASE+2)*32+:4];
      assign bank_cfg[IJ2_CFG_CBS_LSB+:6] = word_q[(BASE+2)*32+8+:6];
      assign bank_cfg[IJ2_CFG_SOP_LSB] = word_q[(BASE+2)*32+16];
      assign bank_cfg[IJ2_CFG_EPH_LSB] = word_q[(BASE+2)*32+17];
      assign bank_cfg[IJ2_CFG_DROP_LSB+:4] = word_q[(BASE+2)*32+20+:4];
      assign bank_cfg[IJ2_CFG_OMITHH_LSB] = word_q[(BASE+2)*32+24];
      assign bank_cfg[IJ2_CFG_PAD_LSB] = word_q[(BASE+2)*32+25];
      assign bank_cfg[IJ2_CFG_ROIEN_LSB] = word_q[(BASE+2)*32+26];
      assign bank_cfg[IJ2_CFG_ROISH_LSB+:5] = word_q[(BASE+3)*32+:5];
      for (item = 0; item < 4; item = item + 1) begin : g_rect
        localparam LSB = IJ2_CFG_ROI_LSB + item * IJ2_CFG_ROI_RECT_W;
        localparam WORD = 4 + 2 * item;
        assign bank_cfg[LSB+:15] = word_q[(BASE+WORD)*32+:15];
        assign bank_cfg[LSB+15+:15] = word_q[(BASE+WORD)*32+16+:15];
        assign bank_cfg[LSB+30+:15] = word_q[(BASE+WORD+1)*32+:15];
        assign bank_cfg[LSB+45+:15] = word_q[(BASE+WORD+1)*32+16+:15];
      end
      for (item = 0; item < IJ2_MAX_LAYERS; item = item + 1) begin : g_rate
        assign bank_cfg[IJ2_CFG_RATE_LSB+item*IJ2_CFG_RATE_W+:IJ2_CFG_RATE_W] =
            word_q[BASE*32+(12+item)*32+:IJ2_CFG_RATE_W];
      end
      for (item = 0; item < IJ2_CFG_NQSTEP; item = item + 1) begin : g_qstep
        assign bank_cfg[IJ2_CFG_QSTEP_LSB+item*IJ2_CFG_QSTEP_W+:IJ2_CFG_QSTEP_W] =
            word_q[BASE*32+(20+item)*32+:IJ2_CFG_QSTEP_W];
      end

      assign cfg_frame[bank*IJ2_CFG_W+:IJ2_CFG_W] = bank_cfg;
      assign bank_band_mask[bank*IJ2_NBAND+:IJ2_NBAND] = word_q[(BASE+2)*32+:IJ2_NBAND];
    end
  endgenerate

  assign shadow_band_mask = word_q[2*32+:IJ2_NBAND];

  // pack the global settings
  assign cfg_glb[IJ2_GLB_ENABLE_LSB] = word_q[CTRL_WORD*32];
  assign cfg_glb[IJ2_GLB_STAGE_BASE_LSB+:32] = word_q[(GLB_BASE+0)*32+:32];
  assign cfg_glb[IJ2_GLB_STAGE_LOG2_LSB+:5] = word_q[(GLB_BASE+1)*32+:5];
  assign cfg_glb[IJ2_GLB_SLOT_BASE_LSB+:32] = word_q[(GLB_BASE+2)*32+:32];
  assign cfg_glb[IJ2_GLB_SLOT_COUNT_LSB+:8] = word_q[(GLB_BASE+3)*32+:8];
  assign cfg_glb[IJ2_GLB_SLOT_LOG2_LSB+:5] = word_q[(GLB_BASE+3)*32+8+:5];
  assign cfg_glb[IJ2_GLB_CW_LOG2_LSB+:5] = word_q[(GLB_BASE+3)*32+16+:5];
  assign cfg_glb[IJ2_GLB_CW_OFF_LSB+:32] = word_q[(GLB_BASE+4)*32+:32];
  assign cfg_glb[IJ2_GLB_REC_OFF_LSB+:32] = word_q[(GLB_BASE+5)*32+:32];
  assign cfg_glb[IJ2_GLB_HULL_OFF_LSB+:32] = word_q[(GLB_BASE+6)*32+:32];
  assign cfg_glb[IJ2_GLB_TP_OFF_LSB+:32] = word_q[(GLB_BASE+7)*32+:32];
  assign cfg_glb[IJ2_GLB_SPARE_OFF_LSB+:32] = word_q[(GLB_BASE+8)*32+:32];
  assign cfg_glb[IJ2_GLB_ROI_OFF_LSB+:32] = word_q[(GLB_BASE+9)*32+:32];
  assign cfg_glb[IJ2_GLB_WDOG_BASE_LSB+:32] = word_q[(GLB_BASE+10)*32+:32];
  assign cfg_glb[IJ2_GLB_WDOG_BP_LSB+:16] = word_q[(GLB_BASE+11)*32+:16];
  assign cfg_glb[IJ2_GLB_FENCE_WIN_LSB+:8] = word_q[(GLB_BASE+12)*32+:8];

  assign ctrl_enable = word_q[CTRL_WORD*32];
  assign irq_enable = word_q[IRQEN_WORD*32+:IJ2_NIRQ];

endmodule
