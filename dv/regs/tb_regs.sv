// Register unit testbench

module tb_regs;
  `include "ij2_defs.vh"
  `include "ij2_regmap.vh"

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic [11:0] s_axil_awaddr = '0;
  logic [2:0] s_axil_awprot = '0;
  logic s_axil_awvalid = 1'b0;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready = 1'b0;
  logic [11:0] s_axil_araddr = '0;
  logic [2:0] s_axil_arprot = '0;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready = 1'b0;
  logic irq;
  logic [IJ2_NBANK*IJ2_CFG_W-1:0] cfg_frame;
  logic [IJ2_GLB_W-1:0] cfg_glb;
  logic [IJ2_NBAND-1:0] pix_sof_req = '0;
  logic [IJ2_NBAND-1:0] regs_sof_grant;
  logic [IJ2_NBAND-1:0] regs_sof_bank;
  logic [IJ2_NBAND-1:0] regs_abort;
  logic regs_fence_clear;
  logic [IJ2_NENG-1:0] disp_fenced = '0;
  logic cs_eoc_valid = 1'b0;
  logic [1:0] cs_eoc_band = '0;
  logic cs_eoc_bank = 1'b0;
  logic [IJ2_NEVSRC-1:0] ev_valid = '0;
  logic [IJ2_NEVSRC-1:0] ev_ready;
  logic [IJ2_NEVSRC*IJ2_EV_W-1:0] ev_data = '0;
  logic [IJ2_NEVSRC*IJ2_NCOR-1:0] cor_pulse = '0;

  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  ij2_regs dut (.*);

  // cycle watchdog
  initial begin
    #4000000;
    $error("watchdog: run did not finish");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL %s", what);
    end
  endtask

  // register table from the specification
  typedef struct {
    logic [11:0] addr;
    logic [31:0] reset;
    logic [31:0] rw;
    bit shadow;
  } reg_t;

  reg_t regs[$];

  function automatic void add_reg(input logic [11:0] addr, input logic [31:0] reset,
                                  input logic [31:0] rw, input bit shadow);
    reg_t r;
    r.addr = addr;
    r.reset = reset;
    r.rw = rw;
    r.shadow = shadow;
    regs.push_back(r);
  endfunction

  initial begin
    add_reg(12'h014, 32'h0, 32'h1F, 0);
    for (int i = 0; i < 6; i++) add_reg(12'h030 + 4 * i, 32'h0, 32'hFFFF_FFFF, 0);
    add_reg(12'h060, 32'h0, 32'hFFFF_FFF0, 0);
    add_reg(12'h064, 32'h0, 32'h1F, 0);
    add_reg(12'h068, 32'h0, 32'hFFFF_FFF0, 0);
    add_reg(12'h06C, 32'h000E_0004, 32'h001F_1FFF, 0);
    for (int i = 0; i < 6; i++) add_reg(12'h070 + 4 * i, 32'h0, 32'hFFFF_FFFF, 0);
    add_reg(12'h088, 32'h0004_0000, 32'hFFFF_FFFF, 0);
    add_reg(12'h08C, 32'h0000_8000, 32'hFFFF, 0);
    add_reg(12'h090, 32'd64, 32'hFF, 0);
    add_reg(12'h094, 32'd16, 32'hFFFF, 0);
    add_reg(12'h100, 32'h0100_0100, 32'h7FFF_7FFF, 1);
    add_reg(12'h104, 32'h0000_1050, 32'h0000_F373, 1);
    add_reg(12'h108, 32'h1, 32'h07F3_3F0F, 1);
    add_reg(12'h10C, 32'h0, 32'h1F, 1);
    for (int i = 0; i < 8; i++) add_reg(12'h110 + 4 * i, 32'h0, 32'h7FFF_7FFF, 1);
    for (int i = 0; i < 8; i++) add_reg(12'h130 + 4 * i, 32'h0, 32'hFFFF, 1);
    for (int i = 0; i < 16; i++) add_reg(12'h150 + 4 * i, 32'h0, 32'hFFFF_FFFF, 1);
  end

  // host model: AW and W skewed at random, response ready delayed
  bit host_busy = 0;

  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp);
    int aw_delay = $urandom_range(0, 3);
    int w_delay = $urandom_range(0, 3);
    fork
      begin
        repeat (aw_delay) @(posedge clk);
        s_axil_awaddr <= addr;
        s_axil_awvalid <= 1'b1;
        do @(posedge clk); while (!s_axil_awready);
        s_axil_awvalid <= 1'b0;
      end
      begin
        repeat (w_delay) @(posedge clk);
        s_axil_wdata <= data;
        s_axil_wstrb <= strb;
        s_axil_wvalid <= 1'b1;
        do @(posedge clk); while (!s_axil_wready);
        s_axil_wvalid <= 1'b0;
      end
    join
    s_axil_bready <= ($urandom_range(0, 1) == 1);
    do begin
      @(posedge clk);
      if (!(s_axil_bvalid && s_axil_bready)) s_axil_bready <= ($urandom_range(0, 2) != 0);
    end while (!(s_axil_bvalid && s_axil_bready));
    resp = s_axil_bresp;
    s_axil_bready <= 1'b0;
  endtask

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data);
    s_axil_araddr <= addr;
    s_axil_arvalid <= 1'b1;
    do @(posedge clk); while (!s_axil_arready);
    s_axil_arvalid <= 1'b0;
    s_axil_rready <= ($urandom_range(0, 1) == 1);
    do begin
      @(posedge clk);
      if (!(s_axil_rvalid && s_axil_rready)) s_axil_rready <= ($urandom_range(0, 2) != 0);
    end while (!(s_axil_rvalid && s_axil_rready));
    data = s_axil_rdata;
    s_axil_rready <= 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    axil_write(addr, data, 4'hF, resp);
    check(resp == 2'b00, $sformatf("write 0x%03h gets OKAY (got %0d)", addr, resp));
  endtask

  task automatic rd_expect(input logic [11:0] addr, input logic [31:0] expected,
                           input string what);
    logic [31:0] data;
    axil_read(addr, data);
    check(data == expected, $sformatf("%s: 0x%03h reads 0x%08h, expected 0x%08h", what, addr,
                                      data, expected));
  endtask

  // pixel-side SOF model: the request drops the cycle after its grant
  bit [IJ2_NBAND-1:0] granted = '0;
  logic [IJ2_NBAND-1:0] granted_bank = '0;
  always @(posedge clk) begin
    for (int b = 0; b < IJ2_NBAND; b++) begin
      if (regs_sof_grant[b]) begin
        pix_sof_req[b] <= 1'b0;
        granted[b] <= 1'b1;
        granted_bank[b] <= regs_sof_bank[b];
      end
    end
  end

  task automatic sof_request(input int band);
    @(posedge clk);
    granted[band] <= 1'b0;
    pix_sof_req[band] <= 1'b1;
  endtask

  task automatic sof_wait(input int band, input int limit, output bit ok, output logic bank);
    ok = 0;
    for (int i = 0; i < limit; i++) begin
      @(posedge clk);
      if (granted[band]) begin
        ok = 1;
        break;
      end
    end
    bank = granted_bank[band];
  endtask

  task automatic sof(input int band, output logic bank);
    bit ok;
    sof_request(band);
    sof_wait(band, 50, ok, bank);
    check(ok, $sformatf("SOF of band %0d granted", band));
  endtask

  task automatic eoc(input int band, input logic bank);
    @(posedge clk);
    cs_eoc_valid <= 1'b1;
    cs_eoc_band <= band[1:0];
    cs_eoc_bank <= bank;
    @(posedge clk);
    cs_eoc_valid <= 1'b0;
  endtask

  // expected bank image from shadow register words
  function automatic logic [IJ2_CFG_W-1:0] pack_cfg(input logic [31:0] w[36]);
    logic [IJ2_CFG_W-1:0] c = '0;
    c[0+:15] = w[0][14:0];
    c[15+:15] = w[0][30:16];
    c[30+:2] = w[1][1:0];
    c[32+:3] = w[1][6:4];
    c[35] = w[1][8];
    c[36] = w[1][9];
    c[37+:4] = w[1][15:12];
    c[41+:4] = w[2][3:0];
    c[45+:6] = w[2][13:8];
    c[51] = w[2][16];
    c[52] = w[2][17];
    c[53+:4] = w[2][23:20];
    c[57] = w[2][24];
    c[58] = w[2][25];
    c[59] = w[2][26];
    c[60+:5] = w[3][4:0];
    for (int j = 0; j < 4; j++) begin
      c[65+60*j+:15] = w[4+2*j][14:0];
      c[65+60*j+15+:15] = w[4+2*j][30:16];
      c[65+60*j+30+:15] = w[5+2*j][14:0];
      c[65+60*j+45+:15] = w[5+2*j][30:16];
    end
    for (int l = 0; l < 8; l++) c[305+16*l+:16] = w[12+l][15:0];
    for (int i = 0; i < 16; i++) c[433+32*i+:32] = w[20+i];
    return c;
  endfunction

  logic [31:0] shadow_model[36];

  function automatic void shadow_reset();
    foreach (shadow_model[i]) shadow_model[i] = '0;
    shadow_model[0] = 32'h0100_0100;
    shadow_model[1] = 32'h0000_1050;
    shadow_model[2] = 32'h1;
  endfunction

  function automatic logic [31:0] shadow_mask(input int i);
    if (i == 0) return 32'h7FFF_7FFF;
    if (i == 1) return 32'h0000_F373;
    if (i == 2) return 32'h07F3_3F0F;
    if (i == 3) return 32'h1F;
    if (i < 12) return 32'h7FFF_7FFF;
    if (i < 20) return 32'hFFFF;
    return 32'hFFFF_FFFF;
  endfunction

  task automatic shadow_write(input int i, input logic [31:0] data);
    wr(12'h100 + 4 * i, data);
    shadow_model[i] = data & shadow_mask(i);
  endtask

  function automatic logic [IJ2_CFG_W-1:0] bank_image(input logic bank);
    return cfg_frame[bank*IJ2_CFG_W+:IJ2_CFG_W];
  endfunction

  // event sources
  task automatic send_event(input int source, input logic [63:0] data);
    @(posedge clk);
    ev_valid[source] <= 1'b1;
    ev_data[source*64+:64] <= data;
    do @(posedge clk); while (!ev_ready[source]);
    ev_valid[source] <= 1'b0;
  endtask

  task automatic do_reset();
    @(posedge clk);
    rst_n <= 1'b0;
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid <= 1'b0;
    s_axil_arvalid <= 1'b0;
    s_axil_bready <= 1'b0;
    s_axil_rready <= 1'b0;
    pix_sof_req <= '0;
    ev_valid <= '0;
    cor_pulse <= '0;
    cs_eoc_valid <= 1'b0;
    granted <= '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    shadow_reset();
  endtask

  // reset values and access types
  task automatic test_reset_values();
    logic [31:0] data;
    logic [1:0] resp;
    logic [11:0] undefined_offsets[5] = '{12'h048, 12'h098, 12'h0FC, 12'h190, 12'hFFC};
    $display("[%0d] reset values and access types", cycle);
    rd_expect(IJ2_REG_ID, 32'h494A_3200, "ID");
    rd_expect(IJ2_REG_VERSION, 32'h0001_0000, "VERSION 1.0");
    rd_expect(IJ2_REG_CTRL, 32'h0, "CTRL reset");
    rd_expect(IJ2_REG_STATUS, 32'h8, "STATUS reset (idle)");
    rd_expect(IJ2_REG_IRQ_STATUS, 32'h0, "IRQ_STATUS reset");
    rd_expect(IJ2_REG_LOG_STATUS, 32'h0, "LOG_STATUS reset");
    rd_expect(IJ2_REG_LOG_DATA_LO, 32'h0, "LOG_DATA_LO empty");
    rd_expect(IJ2_REG_LOG_DATA_HI, 32'h0, "LOG_DATA_HI empty");
    rd_expect(IJ2_REG_FRAME_COUNT, 32'h0, "FRAME_COUNT reset");
    foreach (regs[i]) rd_expect(regs[i].addr, regs[i].reset, "reset value");

    $display("[%0d] read-only registers ignore writes", cycle);
    wr(IJ2_REG_ID, 32'hFFFF_FFFF);
    rd_expect(IJ2_REG_ID, 32'h494A_3200, "ID after write");
    wr(IJ2_REG_VERSION, 32'h0);
    rd_expect(IJ2_REG_VERSION, 32'h0001_0000, "VERSION after write");
    wr(IJ2_REG_FRAME_COUNT, 32'h1234);
    rd_expect(IJ2_REG_FRAME_COUNT, 32'h0, "FRAME_COUNT after write");
    wr(IJ2_REG_LOG_STATUS, 32'hFFFF_FFFF);
    rd_expect(IJ2_REG_LOG_STATUS, 32'h0, "LOG_STATUS after write");
    disp_fenced <= 8'hA5;
    wr(IJ2_REG_FENCE, 32'h0);
    rd_expect(IJ2_REG_FENCE, 32'hA5, "FENCE follows the dispatcher");
    rd_expect(IJ2_REG_STATUS, 32'h0000_A508, "STATUS fenced field");
    disp_fenced <= 8'h00;

    $display("[%0d] undefined offsets", cycle);
    foreach (undefined_offsets[i]) begin
      logic [11:0] a = undefined_offsets[i];
      axil_write(a, 32'hFFFF_FFFF, 4'hF, resp);
      check(resp == 2'b00, "undefined offset write gets OKAY");
      rd_expect(a, 32'h0, "undefined offset reads 0");
    end

    $display("[%0d] read-write registers: ones, zeros, own bits only", cycle);
    foreach (regs[i]) begin
      wr(regs[i].addr, 32'hFFFF_FFFF);
      rd_expect(regs[i].addr, regs[i].rw, "all ones");
      wr(regs[i].addr, 32'h0);
      rd_expect(regs[i].addr, 32'h0, "all zeros");
      data = $urandom();
      wr(regs[i].addr, data);
      rd_expect(regs[i].addr, data & regs[i].rw, "random value");
    end

    $display("[%0d] partial strobes", cycle);
    foreach (regs[i]) begin
      logic [31:0] old_value = $urandom() & regs[i].rw;
      logic [31:0] new_value = $urandom();
      logic [3:0] strb = $urandom_range(1, 14);
      logic [31:0] bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      wr(regs[i].addr, old_value);
      axil_write(regs[i].addr, new_value, strb, resp);
      check(resp == 2'b00, "strobed write OKAY");
      rd_expect(regs[i].addr, ((old_value & ~bytes) | (new_value & bytes)) & regs[i].rw,
                $sformatf("strobe %b", strb));
    end

    $display("[%0d] CTRL: ENABLE, W1P bits and the global bus", cycle);
    wr(IJ2_REG_CTRL, 32'h1);
    rd_expect(IJ2_REG_CTRL, 32'h1, "CTRL.ENABLE set");
    check(cfg_glb[IJ2_GLB_ENABLE_LSB] == 1'b1, "cfg_glb ENABLE");
    fork
      begin
        wr(IJ2_REG_CTRL, 32'h0000_00F9);
      end
      begin
        bit saw_abort = 0;
        bit saw_fence = 0;
        repeat (20) begin
          @(posedge clk);
          if (regs_abort == 4'hF) saw_abort = 1;
          if (regs_fence_clear) saw_fence = 1;
        end
        check(saw_abort, "ABORT pulses every band");
        check(saw_fence, "FENCE_CLEAR pulses");
      end
    join
    rd_expect(IJ2_REG_CTRL, 32'h1, "W1P bits read 0");
    axil_write(IJ2_REG_CTRL, 32'h0, 4'hE, resp);
    rd_expect(IJ2_REG_CTRL, 32'h1, "CTRL byte 0 disabled keeps ENABLE");
    wr(IJ2_REG_CTRL, 32'h0);
    rd_expect(IJ2_REG_CTRL, 32'h0, "CTRL.ENABLE cleared");

    $display("[%0d] global settings reach cfg_glb", cycle);
    wr(IJ2_REG_STAGE_BASE, 32'h1234_5678);
    wr(IJ2_REG_SLOT_CFG, 32'h0015_1208);
    wr(IJ2_REG_FENCE_WIN, 32'h33);
    wr(IJ2_REG_WDOG_BP, 32'h0000_4321);
    wr(IJ2_REG_ROI_OFF, 32'hCAFE_0000);
    check(cfg_glb[IJ2_GLB_STAGE_BASE_LSB+:32] == 32'h1234_5670, "cfg_glb STAGE_BASE");
    check(cfg_glb[IJ2_GLB_SLOT_COUNT_LSB+:8] == 8'h08, "cfg_glb SLOT_COUNT");
    check(cfg_glb[IJ2_GLB_SLOT_LOG2_LSB+:5] == 5'h12, "cfg_glb SLOT_LOG2");
    check(cfg_glb[IJ2_GLB_CW_LOG2_LSB+:5] == 5'h15, "cfg_glb CW_LOG2");
    check(cfg_glb[IJ2_GLB_FENCE_WIN_LSB+:8] == 8'h33, "cfg_glb FENCE_WIN");
    check(cfg_glb[IJ2_GLB_WDOG_BP_LSB+:16] == 16'h4321, "cfg_glb WDOG_BP");
    check(cfg_glb[IJ2_GLB_ROI_OFF_LSB+:32] == 32'hCAFE_0000, "cfg_glb ROI_OFF");
  endtask

  // IRQ_STATUS W1C, enables and the irq pin
  task automatic test_irq();
    $display("[%0d] interrupt status, enable and pin", cycle);
    wr(IJ2_REG_IRQ_ENABLE, 32'h0);
    send_event(3, {6'h12, 58'h1});
    repeat (4) @(posedge clk);
    rd_expect(IJ2_REG_IRQ_STATUS, 32'h1, "EVENT set while the log holds an entry");
    check(irq == 1'b0, "irq low while disabled");
    wr(IJ2_REG_IRQ_ENABLE, 32'h1);
    repeat (3) @(posedge clk);
    check(irq == 1'b1, "irq high when enabled");
    wr(IJ2_REG_LOG_POP, 32'h1);
    wr(IJ2_REG_IRQ_STATUS, 32'h1);
    repeat (3) @(posedge clk);
    rd_expect(IJ2_REG_IRQ_STATUS, 32'h0, "EVENT cleared once the log is empty");
    check(irq == 1'b0, "irq low after clear");
    wr(IJ2_REG_IRQ_ENABLE, 32'h0);
  endtask

  // DR-08: SOF during a configuration sequence
  task automatic test_commit_sequence();
    logic bank;
    logic [1:0] resp;
    logic [31:0] committed_set[36];
    $display("[%0d] commit request, SLVERR while pending, SOF during writes", cycle);
    do_reset();
    repeat (2) @(posedge clk);

    // half-written set, no request: SOF copies the previous frame
    shadow_write(1, 32'h0000_4050);
    shadow_write(12, 32'd100);
    sof(0, bank);
    check(bank == 1'b0, "frame 0 takes bank 0");
    shadow_reset();
    check(bank_image(0) == pack_cfg(shadow_model), "bank 0 holds the reset settings");
    shadow_model[1] = 32'h0000_4050;
    shadow_model[12] = 32'd100;
    shadow_write(13, 32'd200);
    shadow_write(14, 32'd300);
    shadow_write(15, 32'd400);
    committed_set = shadow_model;

    // request, then refused writes
    wr(IJ2_REG_CTRL, 32'h2);
    rd_expect(IJ2_REG_CTRL, 32'h2, "COMMIT reads 1 while pending");
    rd_expect(IJ2_REG_STATUS, 32'h0001_0005, "STATUS pending, bank 0 busy, band 0 in a frame");
    axil_write(12'h13C, 32'd999, 4'hF, resp);
    check(resp == 2'b10, "shadow write while pending gets SLVERR");
    rd_expect(12'h13C, 32'd400, "refused write leaves the register");
    axil_write(12'h104, 32'h0, 4'hF, resp);
    check(resp == 2'b10, "second refused write");
    wr(IJ2_REG_SCRUB, 32'd16);

    // the frame 1 SOF takes the request
    eoc(0, 1'b0);
    sof(0, bank);
    check(bank == 1'b1, "frame 1 takes bank 1");
    check(bank_image(1) == pack_cfg(committed_set), "bank 1 holds exactly the set before the request");
    rd_expect(IJ2_REG_CTRL, 32'h0, "request cleared by the SOF");
    axil_write(12'h13C, 32'd999, 4'hF, resp);
    check(resp == 2'b00, "shadow write accepted after the SOF");
    shadow_model[15] = 32'd999;

    // withdraw
    wr(IJ2_REG_CTRL, 32'h2);
    wr(IJ2_REG_CTRL, 32'h4);
    rd_expect(IJ2_REG_CTRL, 32'h0, "WITHDRAW cancels the request");
    eoc(0, 1'b1);
    sof(0, bank);
    check(bank == 1'b0, "frame 2 takes bank 0");
    check(bank_image(0) == pack_cfg(committed_set), "withdrawn request: frame 2 repeats frame 1");

    // request and SOF in the same cycle
    eoc(0, 1'b0);
    repeat (3) @(posedge clk);
    s_axil_awaddr <= IJ2_REG_CTRL;
    s_axil_awvalid <= 1'b1;
    s_axil_wdata <= 32'h2;
    s_axil_wstrb <= 4'hF;
    s_axil_wvalid <= 1'b1;
    s_axil_bready <= 1'b1;
    granted[0] <= 1'b0;
    @(posedge clk);
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid <= 1'b0;
    pix_sof_req[0] <= 1'b1;
    @(posedge clk);
    check(dut.commit_set && dut.u_frame.fill_valid, "commit write and SOF meet in one cycle");
    repeat (4) @(posedge clk);
    s_axil_bready <= 1'b0;
    check(granted[0] && granted_bank[0] == 1'b1, "frame 3 granted in bank 1");
    rd_expect(IJ2_REG_CTRL, 32'h0, "request taken by the meeting SOF");
    check(bank_image(1) == pack_cfg(shadow_model), "frame 3 took the committed set");
    eoc(0, 1'b1);
  endtask

  // skewed SOFs of two bands with a commit between them
  task automatic test_skew();
    logic bank0;
    logic bank1;
    logic [IJ2_CFG_W-1:0] image;
    $display("[%0d] skewed SOFs with a commit in between", cycle);
    do_reset();
    shadow_write(2, 32'h3);
    wr(IJ2_REG_CTRL, 32'h2);
    sof(0, bank0);
    image = bank_image(bank0);
    check(image[IJ2_CFG_BANDEN_LSB+:4] == 4'h3, "frame 0 enables bands 0 and 1");
    shadow_write(0, 32'h0200_0300);
    wr(IJ2_REG_CTRL, 32'h2);
    sof(1, bank1);
    check(bank0 == bank1, "both bands of frame 0 share one bank");
    check(bank_image(bank0) == image, "the commit did not touch the open frame");
    rd_expect(IJ2_REG_CTRL, 32'h2, "request still pending");
    rd_expect(IJ2_REG_STATUS, 32'h0003_0005, "both bands in a frame");
    eoc(0, bank0);
    rd_expect(IJ2_REG_STATUS, 32'h0002_0005, "band 1 still in the frame");
    eoc(1, bank0);
    repeat (3) @(posedge clk);
    rd_expect(IJ2_REG_FRAME_COUNT, 32'd1, "frame 0 complete");
    rd_expect(IJ2_REG_STATUS, 32'h0000_000C, "idle again, request pending");
    sof(1, bank1);
    check(bank1 == ~bank0, "frame 1 opened by band 1 in the other bank");
    check(bank_image(bank1) == pack_cfg(shadow_model), "frame 1 took the commit");
    sof(0, bank0);
    check(bank0 == bank1, "band 0 joins frame 1");
    eoc(1, bank1);
    eoc(0, bank1);
    repeat (3) @(posedge clk);
    rd_expect(IJ2_REG_FRAME_COUNT, 32'd2, "frame 1 complete");
    rd_expect(IJ2_REG_IRQ_STATUS, 32'h4, "FRAME_DONE set");
  endtask

  // third bank held off until a release
  task automatic test_hold();
    logic bank;
    bit ok;
    $display("[%0d] third frame held until a bank is released", cycle);
    do_reset();
    sof(0, bank);
    check(bank == 1'b0, "frame 0 in bank 0");
    sof(0, bank);
    check(bank == 1'b1, "frame 1 in bank 1");
    sof_request(0);
    sof_wait(0, 60, ok, bank);
    check(!ok, "frame 2 held while both banks are busy");
    rd_expect(IJ2_REG_IRQ_STATUS, 32'h8, "SOF_HELD set");
    rd_expect(IJ2_REG_STATUS, 32'h0001_0003, "both banks busy");
    eoc(0, 1'b0);
    sof_wait(0, 20, ok, bank);
    check(ok && bank == 1'b0, "frame 2 granted bank 0 after the release");
    rd_expect(IJ2_REG_FRAME_COUNT, 32'd1, "one frame complete");
    eoc(0, 1'b1);
    eoc(0, 1'b0);
    repeat (3) @(posedge clk);
    rd_expect(IJ2_REG_FRAME_COUNT, 32'd3, "three frames complete");
  endtask

  // abort of a band that never starts
  task automatic test_abort();
    logic bank;
    logic bank1;
    bit saw_abort;
    $display("[%0d] abort of a silent band", cycle);
    do_reset();
    shadow_write(2, 32'h3);
    wr(IJ2_REG_CTRL, 32'h2);
    sof(0, bank);
    eoc(0, bank);
    repeat (5) @(posedge clk);
    rd_expect(IJ2_REG_STATUS, 32'h0000_0001, "bank held for band 1");
    saw_abort = 0;
    fork
      wr(IJ2_REG_CTRL, 32'h20);
      repeat (12) begin
        @(posedge clk);
        if (regs_abort == 4'b0010) saw_abort = 1;
      end
    join
    check(saw_abort, "regs_abort pulses band 1");
    repeat (3) @(posedge clk);
    rd_expect(IJ2_REG_FRAME_COUNT, 32'd1, "frame released after the abort");

    // later frames no longer wait for band 1
    sof(0, bank);
    check(bank == 1'b1, "frame 1 in bank 1");
    eoc(0, bank);
    repeat (3) @(posedge clk);
    rd_expect(IJ2_REG_FRAME_COUNT, 32'd2, "frame 1 complete without band 1");

    // band 1 returns and opens the next frame, band 0 joins it
    sof(1, bank1);
    check(bank1 == 1'b0, "band 1 opens frame 2 in bank 0");
    sof(0, bank);
    check(bank == bank1, "band 0 joins frame 2");
    rd_expect(IJ2_REG_STATUS, 32'h0003_0001, "both bands in frame 2");

    // abort of a joined band keeps the bank until its EOC
    wr(IJ2_REG_CTRL, 32'h20);
    eoc(0, bank);
    repeat (3) @(posedge clk);
    rd_expect(IJ2_REG_STATUS, 32'h0002_0001, "joined band still holds its frame");
    eoc(1, bank);
    repeat (3) @(posedge clk);
    rd_expect(IJ2_REG_FRAME_COUNT, 32'd3, "frame 2 complete");
  endtask

  // an aborted band that returns while the newest frame is open joins it
  task automatic test_rejoin();
    logic bank0;
    logic bank1;
    $display("[%0d] aborted band rejoins the open frame", cycle);
    do_reset();
    shadow_write(2, 32'h3);
    wr(IJ2_REG_CTRL, 32'h2);
    sof(0, bank0);
    wr(IJ2_REG_CTRL, 32'h20);
    rd_expect(IJ2_REG_STATUS, 32'h0001_0001, "band 1 no longer awaited");
    sof(1, bank1);
    check(bank1 == bank0, "returning band joins the open frame");
    rd_expect(IJ2_REG_STATUS, 32'h0003_0001, "both bands in the frame again");
    eoc(0, bank0);
    repeat (3) @(posedge clk);
    rd_expect(IJ2_REG_FRAME_COUNT, 32'd0, "frame waits for the returning band");
    eoc(1, bank0);
    repeat (3) @(posedge clk);
    rd_expect(IJ2_REG_FRAME_COUNT, 32'd1, "frame complete after both EOCs");
  endtask

  // a band two frames behind joins the older of the two open frames
  task automatic test_two_behind();
    logic bank;
    $display("[%0d] band two frames behind", cycle);
    do_reset();
    shadow_write(2, 32'h3);
    wr(IJ2_REG_CTRL, 32'h2);
    sof(0, bank);
    check(bank == 1'b0, "frame 0 opened by band 0");
    sof(0, bank);
    check(bank == 1'b1, "frame 1 opened by band 0");
    sof(1, bank);
    check(bank == 1'b0, "band 1 joins frame 0");
    sof(1, bank);
    check(bank == 1'b1, "band 1 joins frame 1");
    eoc(0, 1'b0);
    eoc(1, 1'b0);
    eoc(0, 1'b1);
    eoc(1, 1'b1);
    repeat (3) @(posedge clk);
    rd_expect(IJ2_REG_FRAME_COUNT, 32'd2, "both frames complete");
    rd_expect(IJ2_REG_STATUS, 32'h0000_0008, "idle");
  endtask

  // A SOF held for a busy bank must not keep a lagging band from joining the frame that the bank
  // waits for.
  task automatic test_held_lagging();
    logic bank;
    bit ok;
    $display("[%0d] held SOF beside a lagging band", cycle);
    do_reset();
    shadow_write(2, 32'h3);
    wr(IJ2_REG_CTRL, 32'h2);
    sof(0, bank);
    check(bank == 1'b0, "frame 0 opened by band 0");
    eoc(0, 1'b0);
    sof(0, bank);
    check(bank == 1'b1, "frame 1 opened by band 0");
    eoc(0, 1'b1);
    sof_request(0);
    sof_wait(0, 30, ok, bank);
    check(!ok, "frame 2 of band 0 held while bank 0 waits for band 1");
    sof_request(1);
    sof_wait(1, 30, ok, bank);
    check(ok && bank == 1'b0, "band 1 joins frame 0 beside the held SOF");
    eoc(1, 1'b0);
    sof_wait(0, 30, ok, bank);
    check(ok && bank == 1'b0, "frame 2 of band 0 granted bank 0 after the release");
    sof(1, bank);
    check(bank == 1'b1, "band 1 joins frame 1");
    eoc(1, 1'b1);
    sof(1, bank);
    check(bank == 1'b0, "band 1 joins frame 2");
    eoc(0, 1'b0);
    eoc(1, 1'b0);
    repeat (3) @(posedge clk);
    rd_expect(IJ2_REG_FRAME_COUNT, 32'd3, "three frames complete");
  endtask

  // scrubbing of flipped copies
  task automatic test_scrub();
    logic [31:0] data;
    logic [63:0] entry;
    $display("[%0d] scrub of a flipped configuration copy", cycle);
    do_reset();
    wr(IJ2_REG_SCRUB, 32'd1);
    shadow_write(2, 32'h0000_0005);
    repeat (300) @(posedge clk);
    rd_expect(12'h030 + 4 * IJ2_COR_VOTE, 32'd0, "no corrections yet");
    dut.u_cfg.g_word[2].u_vote.copy_a_q[4] = ~dut.u_cfg.g_word[2].u_vote.copy_a_q[4];
    rd_expect(IJ2_REG_CODING, 32'h5, "voted value unchanged by one copy");
    repeat (300) @(posedge clk);
    check(dut.u_cfg.g_word[2].u_vote.copy_a_q == 32'h5, "copy rewritten by the scrubber");
    rd_expect(12'h030 + 4 * IJ2_COR_VOTE, 32'd1, "one correction counted");

    $display("[%0d] scrub period of 16 cycles per word", cycle);
    wr(IJ2_REG_SCRUB, 32'd16);
    wait (dut.u_cfg.pointer_q == 7'd31);
    dut.u_cfg.g_word[30].u_vote.copy_b_q[0] = ~dut.u_cfg.g_word[30].u_vote.copy_b_q[0];
    repeat (1900) @(posedge clk);
    check(dut.u_cfg.g_word[30].u_vote.copy_b_q[0] == 1'b1, "not yet scrubbed after 1900 cycles");
    repeat (200) @(posedge clk);
    check(dut.u_cfg.g_word[30].u_vote.copy_b_q[0] == 1'b0, "scrubbed within one round");
    rd_expect(12'h030 + 4 * IJ2_COR_VOTE, 32'd2, "two corrections counted");

    $display("[%0d] flipped control-state copy", cycle);
    dut.u_frame_count.copy_c_q[7] = 1'b1;
    repeat (4) @(posedge clk);
    rd_expect(IJ2_REG_FRAME_COUNT, 32'd0, "frame count kept");
    rd_expect(12'h030 + 4 * IJ2_COR_VOTE, 32'd3, "control correction counted");

    $display("[%0d] three different copies raise VOTE_UNC", cycle);
    wr(IJ2_REG_SCRUB, 32'd1);
    dut.u_cfg.g_word[20].u_vote.copy_a_q[1] = 1'b1;
    dut.u_cfg.g_word[20].u_vote.copy_b_q[2] = 1'b1;
    repeat (300) @(posedge clk);
    rd_expect(IJ2_REG_IRQ_STATUS, 32'h11, "VOTE_UNC and EVENT set");
    axil_read(IJ2_REG_LOG_DATA_HI, data);
    entry[63:32] = data;
    axil_read(IJ2_REG_LOG_DATA_LO, data);
    entry[31:0] = data;
    check(entry[63:58] == IJ2_EVC_VOTE_UNC, "VOTE_UNC logged");
    check(entry[22:0] == 23'd20, "event names the register word");
    check(entry[27:24] == 4'hF, "no engine");
    rd_expect(12'h150, 32'h0, "bitwise majority still reads 0");
    wr(IJ2_REG_LOG_POP, 32'h1);
    wr(IJ2_REG_IRQ_STATUS, 32'h1F);

    $display("[%0d] control word without majority", cycle);
    dut.u_frame_count.copy_a_q[3] = 1'b1;
    dut.u_frame_count.copy_b_q[5] = 1'b1;
    repeat (10) @(posedge clk);
    rd_expect(IJ2_REG_IRQ_STATUS, 32'h11, "VOTE_UNC and EVENT set by a control word");
    axil_read(IJ2_REG_LOG_DATA_LO, data);
    check(data[22:0] == 23'd130, $sformatf("event names FRAME_COUNT's word (%0d)", data[22:0]));
    axil_read(IJ2_REG_LOG_STATUS, data);
    check(data[5:0] == 1, "one event for the failure");
  endtask

  // event log order, overflow and SECDED counting
  task automatic test_log();
    logic [31:0] data;
    logic [63:0] entry;
    logic [63:0] expected[$];
    $display("[%0d] event log: same-cycle events lowest source first", cycle);
    do_reset();
    @(posedge clk);
    for (int s = 0; s < IJ2_NEVSRC; s++) begin
      ev_valid[s] <= 1'b1;
      ev_data[s*64+:64] <= {6'(s + 1), 2'(s), 56'(s * 1000 + 7)};
    end
    begin
      bit [IJ2_NEVSRC-1:0] waiting = '1;
      while (waiting != '0) begin
        @(posedge clk);
        for (int s = 0; s < IJ2_NEVSRC; s++) begin
          if (waiting[s] && ev_ready[s]) begin
            check((waiting & ((1 << (s + 1)) - 1)) == (1 << s), $sformatf("source %0d taken after lower ones", s));
            waiting[s] = 1'b0;
            ev_valid[s] <= 1'b0;
          end
        end
      end
    end
    for (int s = 0; s < IJ2_NEVSRC; s++) expected.push_back({6'(s + 1), 2'(s), 56'(s * 1000 + 7)});

    $display("[%0d] event log: overflow", cycle);
    for (int e = 0; e < 25; e++) begin
      send_event(e % IJ2_NEVSRC, {6'h05, 58'(e + 5000)});
      if (expected.size() < 32) expected.push_back({6'h05, 58'(e + 5000)});
    end
    repeat (4) @(posedge clk);
    rd_expect(IJ2_REG_LOG_STATUS, {16'd8, 16'd32}, "32 entries kept and 8 lost");
    rd_expect(IJ2_REG_IRQ_STATUS, 32'h3, "LOG_OVF and EVENT set");

    // flip one stored bit: corrected on read, counted at pop
    dut.u_log.log_mem_q[dut.u_log.rd_ptr_q][9] = ~dut.u_log.log_mem_q[dut.u_log.rd_ptr_q][9];
    repeat (4) @(posedge clk);
    for (int e = 0; e < 32; e++) begin
      axil_read(IJ2_REG_LOG_DATA_LO, data);
      entry[31:0] = data;
      axil_read(IJ2_REG_LOG_DATA_HI, data);
      entry[63:32] = data;
      check(entry == expected[e], $sformatf("entry %0d is 0x%016h, expected 0x%016h", e, entry,
                                            expected[e]));
      wr(IJ2_REG_LOG_POP, 32'h1);
    end
    rd_expect(IJ2_REG_LOG_STATUS, {16'd8, 16'd0}, "log empty, loss count kept");
    rd_expect(IJ2_REG_LOG_DATA_LO, 32'h0, "empty log reads 0");
    rd_expect(12'h030 + 4 * IJ2_COR_LOG, 32'd1, "corrected log word counted");
    wr(IJ2_REG_LOG_POP, 32'h1);
    rd_expect(IJ2_REG_LOG_STATUS, {16'd8, 16'd0}, "pop of an empty log does nothing");
  endtask

  // corrected-error counters
  task automatic test_counters();
    int expected[IJ2_NCOR];
    logic [31:0] data;
    $display("[%0d] corrected-error counters", cycle);
    do_reset();
    foreach (expected[c]) expected[c] = 0;
    for (int t = 0; t < 400; t++) begin
      logic [IJ2_NEVSRC*IJ2_NCOR-1:0] pulses;
      @(posedge clk);
      for (int i = 0; i < IJ2_NEVSRC * IJ2_NCOR; i++) pulses[i] = ($urandom_range(0, 3) == 0);
      cor_pulse <= pulses;
      for (int s = 0; s < IJ2_NEVSRC; s++)
      for (int c = 0; c < IJ2_NCOR; c++) expected[c] += pulses[s*IJ2_NCOR+c];
    end
    @(posedge clk);
    cor_pulse <= '0;
    repeat (4) @(posedge clk);
    for (int c = 0; c < IJ2_NCOR; c++)
    rd_expect(12'h030 + 4 * c, expected[c], $sformatf("COR_COUNT[%0d]", c));

    wr(12'h030, 32'hFFFF_FFF0);
    repeat (10) begin
      @(posedge clk);
      cor_pulse <= '1;
    end
    @(posedge clk);
    cor_pulse <= '0;
    repeat (4) @(posedge clk);
    rd_expect(12'h030, 32'hFFFF_FFFF, "counter saturates");
  endtask

  // access in the first cycle after reset
  task automatic test_first_cycle();
    bit aw_seen;
    bit ar_seen;
    bit early;
    logic [31:0] data;
    $display("[%0d] transfer in the first cycle after reset", cycle);
    @(posedge clk);
    rst_n <= 1'b0;
    granted <= '0;
    pix_sof_req <= '0;
    s_axil_awaddr <= IJ2_REG_SCRUB;
    s_axil_awvalid <= 1'b1;
    s_axil_wdata <= 32'd77;
    s_axil_wstrb <= 4'hF;
    s_axil_wvalid <= 1'b1;
    s_axil_araddr <= IJ2_REG_ID;
    s_axil_arvalid <= 1'b1;
    early = 0;
    repeat (4) begin
      @(posedge clk);
      if (s_axil_awready || s_axil_wready || s_axil_arready) early = 1;
    end
    check(!early, "no ready while in reset");
    rst_n <= 1'b1;
    @(posedge clk);
    check(!s_axil_awready && !s_axil_wready && !s_axil_arready,
          "AW, W and AR held in the first cycle after reset");
    @(posedge clk);
    aw_seen = s_axil_awready;
    ar_seen = s_axil_arready;
    check(aw_seen && s_axil_wready && ar_seen, "AW, W and AR accepted in the second cycle");
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid <= 1'b0;
    s_axil_arvalid <= 1'b0;
    s_axil_bready <= 1'b1;
    s_axil_rready <= 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    check(s_axil_rdata == 32'h494A_3200, "first read returns ID");
    repeat (6) @(posedge clk);
    s_axil_bready <= 1'b0;
    s_axil_rready <= 1'b0;
    shadow_reset();
    rd_expect(IJ2_REG_SCRUB, 32'd77, "first write landed");
  endtask

  // reset with traffic in flight
  task automatic test_reset_traffic();
    logic bank;
    $display("[%0d] reset in mid-traffic", cycle);
    for (int round = 0; round < 6; round++) begin
      fork
        begin : traffic
          fork
            forever begin
              logic [31:0] data;
              logic [1:0] resp;
              int pick = $urandom_range(0, regs.size() - 1);
              if ($urandom_range(0, 1)) axil_write(regs[pick].addr, $urandom(), 4'hF, resp);
              else axil_read(regs[pick].addr, data);
            end
            forever begin
              send_event($urandom_range(0, IJ2_NEVSRC - 1), 64'($urandom()));
            end
            forever begin
              sof(0, bank);
              eoc(0, bank);
            end
          join
        end
        begin
          repeat ($urandom_range(20, 200)) @(posedge clk);
          disable traffic;
        end
      join
      do_reset();
      foreach (regs[i]) rd_expect(regs[i].addr, regs[i].reset, "reset value after traffic");
      rd_expect(IJ2_REG_LOG_STATUS, 32'h0, "log emptied by reset");
      rd_expect(IJ2_REG_STATUS, 32'h8, "banks free after reset");
      rd_expect(IJ2_REG_FRAME_COUNT, 32'h0, "frame count reset");
    end
  endtask

  initial begin
    shadow_reset();
    #0.5 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    test_reset_values();
    test_irq();
    test_commit_sequence();
    test_skew();
    test_hold();
    test_abort();
    test_rejoin();
    test_two_behind();
    test_held_lagging();
    test_scrub();
    test_log();
    test_counters();
    test_first_cycle();
    test_reset_traffic();
    test_first_cycle();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "register tests failed");
    $finish;
  end

endmodule
