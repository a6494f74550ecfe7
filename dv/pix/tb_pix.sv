// Pixel input unit testbench

module tb_pix;
  `include "ij2_defs.vh"

  localparam int NB = IJ2_NBAND;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic [IJ2_NBANK*IJ2_CFG_W-1:0] cfg_frame = '0;
  logic [IJ2_GLB_W-1:0] cfg_glb = '0;
  logic [NB-1:0] s_pix_tvalid = '0;
  logic [NB-1:0] s_pix_tready;
  logic [NB*16-1:0] s_pix_tdata = '0;
  logic [NB-1:0] s_pix_tuser = '0;
  logic [NB-1:0] s_pix_tlast = '0;
  logic [NB-1:0] pix_sof_req;
  logic [NB-1:0] regs_sof_grant = '0;
  logic [NB-1:0] regs_sof_bank = '0;
  logic [NB-1:0] regs_abort = '0;
  logic pix_row_valid;
  logic pix_row_ready = 1'b0;
  logic [IJ2_ROWMSG_W-1:0] pix_row_data;
  logic dwt_strel_valid = 1'b0;
  logic [IJ2_STREL_W-1:0] dwt_strel_data = '0;
  logic mem_aw_valid;
  logic mem_aw_ready;
  logic [31:0] mem_aw_addr;
  logic [3:0] mem_aw_len;
  logic mem_w_valid;
  logic mem_w_ready;
  logic [127:0] mem_w_data;
  logic [15:0] mem_w_strb;
  logic mem_w_last;
  logic mem_b_valid;
  logic mem_b_err;
  logic ev_valid;
  logic ev_ready = 1'b0;
  logic [IJ2_EV_W-1:0] ev_data;
  logic [IJ2_NCOR-1:0] cor;

  logic mem_ar_ready;
  logic mem_r_valid;
  logic [127:0] mem_r_data;
  logic mem_r_last;
  logic mem_r_err;

  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  ij2_pix dut (.*);

  ij2_client_mem #(
      .READ_LATENCY(120),
      .WRITE_LATENCY(120),
      .READY_PCT(80),
      .GAP_PCT(5),
      .SEED(7)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .mem_ar_valid(1'b0),
      .mem_ar_ready(mem_ar_ready),
      .mem_ar_addr(32'd0),
      .mem_ar_len(4'd0),
      .mem_r_valid(mem_r_valid),
      .mem_r_data(mem_r_data),
      .mem_r_last(mem_r_last),
      .mem_r_err(mem_r_err),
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
      .mem_b_err(mem_b_err)
  );

  // cycle watchdog
  initial begin
    #40000000;
    $error("watchdog: run did not finish");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 40) $error("FAIL %s", what);
    end
  endtask

  // frame settings and the staging area
  typedef struct {
    int width;
    int height;
    int tcode;
    bit [3:0] enable;
  } geom_t;

  localparam logic [31:0] STAGE_BASE = 32'h1000_0340;
  localparam int STAGE_LOG2 = 20;

  geom_t geom_plan[$];

  function automatic logic [IJ2_CFG_W-1:0] make_cfg(input geom_t g);
    logic [IJ2_CFG_W-1:0] c = '0;
    c[IJ2_CFG_WIDTH_LSB+:15] = 15'(g.width);
    c[IJ2_CFG_HEIGHT_LSB+:15] = 15'(g.height);
    c[IJ2_CFG_TILE_LSB+:2] = 2'(g.tcode);
    c[IJ2_CFG_LEVELS_LSB+:3] = 3'd5;
    c[IJ2_CFG_LAYERS_LSB+:4] = 4'd1;
    c[IJ2_CFG_BANDEN_LSB+:4] = g.enable;
    return c;
  endfunction

  // bank model: frame f of every band gets bank f mod 2
  int frame_no[NB];
  int plan_index[NB];
  int grant_delay_max = 6;

  task automatic grant_band(input int band);
    forever begin
      geom_t g;
      logic bank;
      do @(posedge clk); while (!(pix_sof_req[band] && !regs_sof_grant[band]));
      repeat ($urandom_range(0, grant_delay_max)) @(posedge clk);
      if (!pix_sof_req[band] || !rst_n) continue;
      bank = frame_no[band][0];
      g = geom_plan[(plan_index[band] < geom_plan.size()) ? plan_index[band] : geom_plan.size() - 1];
      plan_index[band]++;
      cfg_frame[bank*IJ2_CFG_W+:IJ2_CFG_W] <= make_cfg(g);
      @(posedge clk);
      regs_sof_grant[band] <= 1'b1;
      regs_sof_bank[band] <= bank;
      frame_no[band]++;
      @(posedge clk);
      regs_sof_grant[band] <= 1'b0;
    end
  endtask

  // reference model of one lane, fed by the accepted samples
  // Rows and plans hold queues, so they are classes and not structs.
  class row_t;
    int bank;
    int ty;
    int lines;
    bit last;
    int width;
    int tcode;
    logic [15:0] data[$];
  endclass

  typedef struct {
    int code;
    int line;
    int bank;
  } event_t;

  row_t expected_rows[NB][$];
  event_t expected_events[NB][$];
  int ref_state[NB];
  bit ref_pending[NB];
  logic [15:0] ref_pending_data[NB];
  bit ref_pending_eol[NB];
  bit ref_excess[NB];
  bit ref_nosof[NB];
  int ref_x[NB];
  int ref_y[NB];
  int ref_bank[NB];
  geom_t ref_geom[NB];
  logic [15:0] ref_image[NB][$];

  localparam int RS_IDLE = 0;
  localparam int RS_WAIT = 1;
  localparam int RS_FRAME = 2;
  localparam int RS_DROP = 3;

  function automatic logic [15:0] level_shift(input logic [15:0] sample);
    int value = int'(sample[11:0]) - 2048;
    return 16'(value);
  endfunction

  // While the lane events are held, the unit's output register takes the first event and the
  // lane's own register the second. Later events of that lane are dropped and counted.
  bit lane_hold = 0;
  int lane_held = 0;
  int lane_lost_expected[NB];

  function automatic void ref_event(input int band, input int code, input int line);
    event_t e;
    e.code = code;
    e.line = line;
    e.bank = ref_bank[band];
    if (lane_hold && lane_held >= 2) begin
      lane_lost_expected[band]++;
    end else begin
      expected_events[band].push_back(e);
    end
    if (lane_hold) lane_held++;
  endfunction

  // close finished tile rows of the current frame
  function automatic void ref_emit_rows(input int band, input int upto_line);
    int t = 256 << ref_geom[band].tcode;
    int w = ref_geom[band].width;
    int h = ref_geom[band].height;
    static int emitted[NB];
    if (upto_line == 0) emitted[band] = 0;
    while (emitted[band] < h && upto_line >= ((emitted[band] + t < h) ? emitted[band] + t : h)) begin
      row_t r = new();
      int first = emitted[band];
      r.bank = ref_bank[band];
      r.ty = first / t;
      r.lines = (h - first < t) ? h - first : t;
      r.last = (first + r.lines >= h);
      r.width = w;
      r.tcode = ref_geom[band].tcode;
      for (int i = first * w; i < (first + r.lines) * w; i++) r.data.push_back(ref_image[band][i]);
      expected_rows[band].push_back(r);
      emitted[band] = first + r.lines;
    end
  endfunction

  function automatic void ref_finish_frame(input int band);
    int w = ref_geom[band].width;
    int h = ref_geom[band].height;
    while (ref_image[band].size() < w * h) ref_image[band].push_back(16'd0);
    ref_emit_rows(band, h);
    ref_state[band] = RS_IDLE;
    ref_excess[band] = 0;
  endfunction

  function automatic void ref_sample(input int band, input logic [15:0] data, input bit sof,
                                     input bit eol);
    int w = ref_geom[band].width;
    int h = ref_geom[band].height;
    if (ref_state[band] == RS_FRAME) begin
      if (sof) begin
        ref_event(band, IJ2_EVC_SOF_EARLY, ref_y[band]);
        ref_finish_frame(band);
        ref_pending[band] = 1;
        ref_pending_data[band] = data;
        ref_pending_eol[band] = eol;
        ref_state[band] = RS_WAIT;
        ref_nosof[band] = 0;
        return;
      end
      if (ref_excess[band]) begin
        if (eol) ref_excess[band] = 0;
        return;
      end
      ref_image[band].push_back(level_shift(data));
      if (ref_x[band] == w - 1 || eol) begin
        if (ref_x[band] < w - 1) begin
          ref_event(band, IJ2_EVC_LINE_SHORT, ref_y[band]);
          repeat (w - 1 - ref_x[band]) ref_image[band].push_back(16'd0);
        end else if (!eol) begin
          ref_event(band, IJ2_EVC_LINE_LONG, ref_y[band]);
          ref_excess[band] = 1;
        end
        ref_x[band] = 0;
        ref_y[band]++;
        ref_emit_rows(band, ref_y[band]);
        if (ref_y[band] == h) begin
          ref_state[band] = RS_IDLE;
        end
      end else begin
        ref_x[band]++;
      end
      return;
    end
    if (sof) begin
      ref_pending[band] = 1;
      ref_pending_data[band] = data;
      ref_pending_eol[band] = eol;
      ref_state[band] = RS_WAIT;
      ref_excess[band] = 0;
      ref_nosof[band] = 0;
    end else if (ref_excess[band]) begin
      if (eol) ref_excess[band] = 0;
    end else if (ref_state[band] == RS_IDLE && !ref_nosof[band]) begin
      ref_event(band, IJ2_EVC_NO_SOF, 0);
      ref_nosof[band] = 1;
    end
  endfunction

  function automatic void ref_grant(input int band, input int bank);
    ref_bank[band] = bank;
    ref_geom[band].width = cfg_frame[bank*IJ2_CFG_W+IJ2_CFG_WIDTH_LSB+:15];
    ref_geom[band].height = cfg_frame[bank*IJ2_CFG_W+IJ2_CFG_HEIGHT_LSB+:15];
    ref_geom[band].tcode = cfg_frame[bank*IJ2_CFG_W+IJ2_CFG_TILE_LSB+:2];
    ref_geom[band].enable = cfg_frame[bank*IJ2_CFG_W+IJ2_CFG_BANDEN_LSB+:4];
    ref_pending[band] = 0;
    if (!ref_geom[band].enable[band]) begin
      ref_state[band] = RS_DROP;
      return;
    end
    ref_state[band] = RS_FRAME;
    ref_x[band] = 0;
    ref_y[band] = 0;
    ref_image[band].delete();
    ref_emit_rows(band, 0);
    ref_sample(band, ref_pending_data[band], 1'b0, ref_pending_eol[band]);
  endfunction

  function automatic void ref_abort(input int band);
    if (ref_state[band] != RS_FRAME) return;
    ref_event(band, IJ2_EVC_BAND_ABORT, ref_y[band]);
    ref_finish_frame(band);
  endfunction

  function automatic void ref_reset();
    for (int b = 0; b < NB; b++) begin
      expected_rows[b].delete();
      expected_events[b].delete();
      ref_state[b] = RS_IDLE;
      ref_pending[b] = 0;
      ref_excess[b] = 0;
      ref_nosof[b] = 0;
      ref_bank[b] = 0;
      frame_no[b] = 0;
    end
  endfunction

  // Monitors sample at the falling edge what the next rising edge takes,
  // which keeps them independent of the simulator's ordering at the
  // rising edge.
  int valid_cycles[NB];
  int held_cycles[NB];
  bit monitor_on = 0;

  always @(negedge clk) begin
    if (rst_n && monitor_on) begin
      for (int b = 0; b < NB; b++) begin
        if (regs_sof_grant[b]) ref_grant(b, regs_sof_bank[b]);
        if (s_pix_tvalid[b] && s_pix_tready[b]) begin
          ref_sample(b, s_pix_tdata[b*16+:16], s_pix_tuser[b], s_pix_tlast[b]);
        end
        if (regs_abort[b]) ref_abort(b);
        if (s_pix_tvalid[b]) begin
          valid_cycles[b]++;
          if (!s_pix_tready[b] && !pix_sof_req[b]) held_cycles[b]++;
        end
      end
    end
  end

  // sensor: planned frames, each a list of line lengths
  class plan_t;
    int junk;
    int lines[$];
    bit last_open;
    bit no_sof;
  endclass

  plan_t sensor_plan[NB][$];
  int gap_pct = 10;
  bit sensor_done[NB];

  task automatic drive_sample(input int band, input logic [15:0] data, input bit sof,
                              input bit eol);
    while ($urandom_range(0, 99) < gap_pct) begin
      s_pix_tvalid[band] <= 1'b0;
      @(posedge clk);
    end
    s_pix_tvalid[band] <= 1'b1;
    s_pix_tdata[band*16+:16] <= data;
    s_pix_tuser[band] <= sof;
    s_pix_tlast[band] <= eol;
    do @(negedge clk); while (!s_pix_tready[band]);
    @(posedge clk);
  endtask

  task automatic sensor(input int band, input int skew);
    repeat (skew) @(posedge clk);
    while (sensor_plan[band].size() > 0) begin
      plan_t p = sensor_plan[band].pop_front();
      for (int j = 0; j < p.junk; j++) drive_sample(band, 16'($urandom()), 1'b0, (j % 7) == 6);
      foreach (p.lines[y]) begin
        for (int x = 0; x < p.lines[y]; x++) begin
          bit eol = (x == p.lines[y] - 1) && !(p.last_open && y == p.lines.size() - 1);
          drive_sample(band, 16'($urandom()), (x == 0 && y == 0 && !p.no_sof), eol);
        end
      end
    end
    s_pix_tvalid[band] <= 1'b0;
    sensor_done[band] = 1;
  endtask

  function automatic plan_t clean_frame(input int width, input int height);
    plan_t p = new();
    p.junk = 0;
    p.last_open = 0;
    p.no_sof = 0;
    for (int y = 0; y < height; y++) p.lines.push_back(width);
    return p;
  endfunction

  // DWT model: check each staged row, release its buffer later
  int rows_checked[NB];
  int rows_ready_pct = 70;
  int release_delay_max = 200;
  int next_buf[NB];
  bit [31:0] bad_expected[NB][3];

  function automatic logic [31:0] buffer_base(input int band, input int buffer);
    return STAGE_BASE + (32'(3 * band + buffer) << STAGE_LOG2);
  endfunction

  // one driver sends every release, at most one per cycle
  typedef struct {
    int band;
    int buffer;
    longint due;
  } release_t;

  release_t releases[$];

  function automatic void release_later(input int band, input int buffer);
    release_t r;
    r.band = band;
    r.buffer = buffer;
    r.due = cycle + $urandom_range(1, release_delay_max);
    releases.push_back(r);
  endfunction

  always @(posedge clk) begin
    dwt_strel_valid <= 1'b0;
    if (rst_n && monitor_on) begin
      foreach (releases[i]) begin
        if (releases[i].due <= cycle) begin
          dwt_strel_valid <= 1'b1;
          dwt_strel_data <= 4'(releases[i].band | (releases[i].buffer << 2));
          releases.delete(i);
          break;
        end
      end
    end
  end

  task automatic check_row(input logic [IJ2_ROWMSG_W-1:0] msg);
    int band = msg[IJ2_ROWMSG_BAND_LSB+:2];
    int buffer = msg[IJ2_ROWMSG_BUF_LSB+:2];
    int lines = msg[IJ2_ROWMSG_LINES_LSB+:IJ2_ROWMSG_LINES_W];
    logic [31:0] bad = msg[IJ2_ROWMSG_BAD_LSB+:32];
    row_t r;
    int errors = 0;
    int stride;
    int per_group;
    if (expected_rows[band].size() == 0) begin
      check(0, $sformatf("row message of band %0d with no row expected", band));
      return;
    end
    r = expected_rows[band].pop_front();
    check(buffer == next_buf[band], $sformatf("band %0d row %0d in buffer %0d, expected %0d",
                                             band, r.ty, buffer, next_buf[band]));
    next_buf[band] = (next_buf[band] + 1) % 3;
    check(msg[IJ2_ROWMSG_BANK_LSB] == r.bank[0], $sformatf("band %0d row %0d bank", band, r.ty));
    check(msg[IJ2_ROWMSG_TY_LSB+:6] == r.ty, $sformatf("band %0d row ty %0d", band, r.ty));
    check(lines == r.lines, $sformatf("band %0d row %0d lines %0d, expected %0d", band, r.ty,
                                      lines, r.lines));
    check(msg[IJ2_ROWMSG_LAST_LSB] == r.last, $sformatf("band %0d row %0d last flag", band, r.ty));
    check(bad == bad_expected[band][buffer], $sformatf(
          "band %0d row %0d bad mask %h, expected %h", band, r.ty, bad, bad_expected[band][buffer]));
    stride = 16 * ((r.width + 7) / 8);
    per_group = 8 << r.tcode;
    for (int y = 0; y < r.lines; y++) begin
      if (bad[y/per_group]) continue;
      for (int x = 0; x < r.width; x++) begin
        logic [31:0] addr = buffer_base(band, buffer) + 32'(y * stride + 2 * x);
        logic [15:0] got = {u_mem.backdoor_read_byte(addr + 1), u_mem.backdoor_read_byte(addr)};
        if (got !== r.data[y*r.width+x]) begin
          if (errors < 4) begin
            $error("band %0d row %0d line %0d column %0d: staged %h, expected %h", band, r.ty, y,
                   x, got, r.data[y*r.width+x]);
          end
          errors++;
        end
      end
    end
    check(errors == 0, $sformatf("band %0d row %0d staging contents (%0d wrong)", band, r.ty,
                                 errors));
    bad_expected[band][buffer] = 0;
    rows_checked[band]++;
    release_later(band, buffer);
  endtask

  always @(negedge clk) begin
    if (rst_n && monitor_on && pix_row_valid && pix_row_ready) check_row(pix_row_data);
  end

  always @(posedge clk) begin
    pix_row_ready <= ($urandom_range(0, 99) < rows_ready_pct);
  end

  // expected bad line groups from the bursts that failed
  typedef struct {
    logic [31:0] addr;
    int len;
  } burst_t;

  burst_t bursts[$];
  int werr_expected[NB];
  bit ev_hold = 1'b0;
  int werr_held = 0;
  int werr_lost_expected = 0;
  bit hold_out_taken;
  bit hold_werr_taken;
  bit hold_unc_taken;

  always @(negedge clk) begin
    if (rst_n && monitor_on) begin
      if (mem_aw_valid && mem_aw_ready) bursts.push_back('{mem_aw_addr, int'(mem_aw_len) + 1});
      if (mem_b_valid) begin
        automatic burst_t bu = bursts.pop_front();
        if (mem_b_err) begin
          automatic int index = (bu.addr - STAGE_BASE) >> STAGE_LOG2;
          automatic int band = index / 3;
          automatic int buffer = index % 3;
          automatic int offset = (bu.addr - buffer_base(band, buffer));
          automatic geom_t g = ref_geom[band];
          automatic int stride = 16 * ((g.width + 7) / 8);
          automatic int first_line = offset / stride;
          automatic int last_line = (offset + 16 * bu.len - 1) / stride;
          for (int y = first_line; y <= last_line; y++) begin
            bad_expected[band][buffer][y/(8<<g.tcode)] = 1'b1;
          end
          // While the event output is held, the unit's output register takes the first event
          // and the write port holds one STAGE_WERR. Later ones are lost and counted.
          if (!ev_hold) begin
            werr_expected[band]++;
          end else if (!hold_out_taken || !hold_werr_taken) begin
            werr_expected[band]++;
            if (hold_out_taken) hold_werr_taken = 1'b1;
            hold_out_taken = 1'b1;
          end else begin
            werr_lost_expected++;
          end
          if (ev_hold) werr_held++;
        end
      end
    end
  end

  // event sink
  int events_seen[NB];
  int werr_seen[NB];

  always @(negedge clk) begin
    if (rst_n && monitor_on && ev_valid && ev_ready) begin
      automatic int band = ev_data[IJ2_EV_BAND_LSB+:2];
      automatic int code = ev_data[IJ2_EV_CODE_LSB+:6];
      automatic int line = ev_data[IJ2_EV_DETAIL_LSB+:23];
      check(ev_data[IJ2_EV_ENG_LSB+:4] == 4'hF, "event names no engine");
      if (code == IJ2_EVC_STAGE_WERR) begin
        werr_seen[band]++;
      end else if (expected_events[band].size() == 0) begin
        check(0, $sformatf("unexpected event %0h of band %0d line %0d", code, band, line));
      end else begin
        automatic event_t e = expected_events[band].pop_front();
        check(code == e.code, $sformatf("band %0d event %0h, expected %0h", band, code, e.code));
        check(line == e.line, $sformatf("band %0d event %0h line %0d, expected %0d", band, code,
                                        line, e.line));
        if (code != IJ2_EVC_NO_SOF) check(ev_data[IJ2_EV_BANK_LSB] == e.bank[0], "event bank");
        events_seen[band]++;
      end
    end
  end

  always @(posedge clk) begin
    ev_ready <= !ev_hold && ($urandom_range(0, 3) != 0);
  end

  // Two flipped bits in one half of a planned beat make its queue word uncorrectable. Beats are
  // counted from the last reset, so the first frame's beat n holds frame line n / ceil(width/8).
  typedef struct {
    int beat;
    bit upper;
  } unc_plan_t;

  unc_plan_t unc_plan[NB][$];
  int beats_pushed[NB];
  int unc_held = 0;

  function automatic void expect_unc(input int band, input int beat, input bit upper);
    int tile = 256 << ref_geom[band].tcode;
    int line = beat / ((ref_geom[band].width + 7) / 8);
    int ty = line / tile;
    int group = (line % tile) / (tile / 32);
    event_t e;
    e.code = IJ2_EVC_PIX_UNC;
    e.line = upper ? (1 << 15) | (ty * tile) : ty * tile + group * (tile / 32);
    e.bank = ref_bank[band];
    $display("  upset: %s half of band %0d beat %0d, frame line %0d", upper ? "upper" : "lower",
             band, beat, line);

    // The event comes when the beat is taken, which the held phase keeps hundreds of cycles away
    // from every other event. A queue event that finds the held one waiting is dropped.
    if (!ev_hold) begin
      expected_events[band].push_back(e);
    end else if (!hold_out_taken || !hold_unc_taken) begin
      expected_events[band].push_back(e);
      if (hold_out_taken) hold_unc_taken = 1'b1;
      hold_out_taken = 1'b1;
    end
    if (ev_hold) unc_held++;
    bad_expected[band][ty%3] |= upper ? 32'hFFFF_FFFF : 32'd1 << group;
  endfunction

  for (genvar band = 0; band < NB; band++) begin : g_unc
    int slot = -1;
    bit upper;

    always @(negedge clk) begin
      if (slot >= 0) begin
        if (upper) dut.u_wr.g_band[band].u_beats_hi.store_q[slot] ^= 2'b11;
        else dut.u_wr.g_band[band].u_beats_lo.store_q[slot] ^= 2'b11;
        slot = -1;
      end
      if (rst_n && dut.u_wr.g_band[band].u_beats_lo.in_valid &&
          dut.u_wr.g_band[band].u_beats_lo.in_ready) begin
        if (unc_plan[band].size() != 0 && unc_plan[band][0].beat == beats_pushed[band]) begin
          slot  = int'(dut.u_wr.g_band[band].u_beats_lo.wr_ptr_q);
          upper = unc_plan[band][0].upper;
          expect_unc(band, beats_pushed[band], upper);
          void'(unc_plan[band].pop_front());
        end
        beats_pushed[band]++;
      end
    end
  end

  // run the planned frames of every band to the end
  task automatic run_phase(input string name, input int limit);
    int rows_before[NB];
    $display("[%0d] %s", cycle, name);
    foreach (rows_before[b]) begin
      rows_before[b] = rows_checked[b];
      plan_index[b] = 0;
      valid_cycles[b] = 0;
      held_cycles[b] = 0;
      sensor_done[b] = 0;
    end
    fork
      begin : sensors
        fork
          sensor(0, $urandom_range(0, 400));
          sensor(1, $urandom_range(0, 400));
          sensor(2, $urandom_range(0, 400));
          sensor(3, $urandom_range(0, 400));
        join
      end
    join_none
    for (int t = 0; t < limit; t += 100) begin
      bit busy = 0;
      repeat (100) @(posedge clk);
      for (int b = 0; b < NB; b++) begin
        if (!sensor_done[b] || expected_rows[b].size() != 0) busy = 1;
      end
      if (!busy) break;
    end
    repeat (400) @(posedge clk);
    for (int b = 0; b < NB; b++) begin
      check(sensor_done[b], $sformatf("band %0d sensor finished", b));
      check(expected_rows[b].size() == 0, $sformatf("band %0d: %0d rows never staged", b,
                                                     expected_rows[b].size()));
      check(expected_events[b].size() == 0, $sformatf("band %0d: %0d events never logged", b,
                                                       expected_events[b].size()));
      check(werr_seen[b] == werr_expected[b], $sformatf(
            "band %0d: %0d write error events, expected %0d", b, werr_seen[b], werr_expected[b]));
      $display("  band %0d: %0d rows staged, held off %0d of %0d valid cycles (%0.3f%%)", b,
               rows_checked[b] - rows_before[b], held_cycles[b], valid_cycles[b],
               100.0 * held_cycles[b] / (valid_cycles[b] > 0 ? valid_cycles[b] : 1));
    end
  endtask

  task automatic do_reset();
    monitor_on = 0;
    @(posedge clk);
    rst_n <= 1'b0;
    s_pix_tvalid <= '0;
    regs_abort <= '0;
    dwt_strel_valid <= 1'b0;
    repeat (4) @(posedge clk);
    ref_reset();
    releases.delete();
    bursts.delete();
    foreach (next_buf[b]) begin
      next_buf[b] = 0;
      werr_expected[b] = 0;
      werr_seen[b] = 0;
      beats_pushed[b] = 0;
      for (int i = 0; i < 3; i++) bad_expected[b][i] = 0;
    end
    rst_n <= 1'b1;
    monitor_on = 1;
  endtask

  // phases
  task automatic phase_clean();
    geom_plan.delete();
    geom_plan.push_back('{300, 600, 0, 4'hF});
    geom_plan.push_back('{1000, 300, 1, 4'hF});
    for (int b = 0; b < NB; b++) begin
      sensor_plan[b].push_back(clean_frame(300, 600));
      sensor_plan[b].push_back(clean_frame(1000, 300));
    end
    gap_pct = 0;
    run_phase("four full-rate streams with skew, 120-cycle memory latency", 3000000);
    for (int b = 0; b < NB; b++) begin
      check(held_cycles[b] * 100 < valid_cycles[b], $sformatf(
            "band %0d held off under 1%% of cycles", b));
    end
  endtask

  // One bit of one copy of every voted register, while frames run: the rows must come out
  // unchanged and every flip must be counted once.
  int vote_flips = 0;
  int vote_cor_count = 0;

  always @(posedge clk) if (rst_n && cor[IJ2_COR_VOTE]) vote_cor_count++;

  task automatic flip_note(input string name);
    vote_flips++;
    $display("  upset: one copy of %s", name);
    repeat (500) @(negedge clk);
  endtask

  task automatic phase_vote_upsets();
    int cor_before;
    geom_plan.delete();
    geom_plan.push_back('{300, 600, 0, 4'hF});
    for (int b = 0; b < NB; b++) sensor_plan[b].push_back(clean_frame(300, 600));
    gap_pct = 0;
    cor_before = vote_cor_count;
    vote_flips = 0;
    fork
      begin
        repeat (3000) @(negedge clk);
        dut.g_lane[0].u_lane.u_lane_state.copy_a_q[7] ^= 1'b1;
        flip_note("the lane 0 state");
        dut.g_lane[1].u_lane.u_lane_state.copy_b_q[60] ^= 1'b1;
        flip_note("the lane 1 position");
        dut.g_lane[2].u_lane.u_busy.copy_c_q[1] ^= 1'b1;
        flip_note("the lane 2 buffer flags");
        dut.g_lane[3].u_lane.u_lane_state.copy_c_q[169] ^= 1'b1;
        flip_note("the lane 3 frame state");
        dut.u_wr.u_issue.u_issue.copy_a_q[40] ^= 1'b1;
        flip_note("the burst issue state");
        dut.u_wr.u_issue.u_outstanding.copy_b_q[0] ^= 1'b1;
        flip_note("the outstanding burst count");
        dut.u_wr.u_issue.u_row_buf.copy_c_q[3] ^= 1'b1;
        flip_note("the issue buffer numbers");
        dut.u_wr.u_w_beat.copy_a_q[2] ^= 1'b1;
        flip_note("the W beat count");
        dut.u_wr.u_info.copy_b_q[100] ^= 1'b1;
        flip_note("the row details");
      end
      run_phase("upsets in the voted registers", 3000000);
    join
    $display("  %0d voted copies flipped, %0d corrections counted", vote_flips,
             vote_cor_count - cor_before);
    check(vote_cor_count - cor_before == vote_flips, $sformatf(
          "%0d vote corrections for %0d flips", vote_cor_count - cor_before, vote_flips));
  endtask

  task automatic phase_errors();
    plan_t p;
    geom_plan.delete();
    geom_plan.push_back('{100, 300, 0, 4'hF});
    geom_plan.push_back('{100, 300, 0, 4'hF});
    geom_plan.push_back('{64, 40, 0, 4'h7});

    // band 0: short and long lines
    p = clean_frame(100, 300);
    p.lines[3] = 40;
    p.lines[100] = 1;
    p.lines[257] = 150;
    p.lines[299] = 101;
    sensor_plan[0].push_back(p);
    sensor_plan[0].push_back(clean_frame(100, 300));
    sensor_plan[0].push_back(clean_frame(64, 40));

    // band 1: SOF inside the frame, mid-line and at a line start
    p = clean_frame(100, 300);
    p.lines = p.lines[0:260];
    p.lines[260] = 37;
    p.last_open = 1;
    sensor_plan[1].push_back(p);
    p = clean_frame(100, 300);
    p.lines = p.lines[0:9];
    sensor_plan[1].push_back(p);
    sensor_plan[1].push_back(clean_frame(64, 40));

    // band 2: samples before the first SOF and between frames
    p = clean_frame(100, 300);
    p.junk = 20;
    sensor_plan[2].push_back(p);
    p = clean_frame(100, 300);
    p.junk = 3;
    sensor_plan[2].push_back(p);
    sensor_plan[2].push_back(clean_frame(64, 40));

    // band 3: aborted in frame 0, disabled in frame 2
    sensor_plan[3].push_back(clean_frame(100, 300));
    sensor_plan[3].push_back(clean_frame(100, 300));
    sensor_plan[3].push_back(clean_frame(64, 40));
    fork
      begin
        wait (ref_state[3] == RS_FRAME && ref_y[3] == 120);
        @(posedge clk);
        regs_abort[3] <= 1'b1;
        @(posedge clk);
        regs_abort[3] <= 1'b0;
      end
    join_none
    gap_pct = 20;
    run_phase("line errors of each kind, abort and a disabled band", 3000000);
  endtask

  task automatic phase_write_errors();
    geom_plan.delete();
    geom_plan.push_back('{200, 520, 0, 4'hF});
    geom_plan.push_back('{8, 300, 0, 4'hF});
    for (int b = 0; b < NB; b++) begin
      sensor_plan[b].push_back(clean_frame(200, 520));
      sensor_plan[b].push_back(clean_frame(8, 300));
    end
    u_mem.add_write_error(buffer_base(0, 1) + 32'h1000, buffer_base(0, 1) + 32'h1000);
    u_mem.add_write_error(buffer_base(1, 0) + 32'h80, buffer_base(1, 0) + 32'h80);
    u_mem.add_write_error(buffer_base(2, 0) + 32'h4000, buffer_base(2, 0) + 32'h5200);
    u_mem.add_write_error(buffer_base(3, 2) + 32'h10, buffer_base(3, 2) + 32'h10);
    gap_pct = 5;
    run_phase("staging write errors", 3000000);
    u_mem.clear_errors();
  endtask

  task automatic phase_backpressure();
    geom_plan.delete();
    geom_plan.push_back('{520, 300, 0, 4'hF});
    geom_plan.push_back('{17, 40, 0, 4'hF});
    geom_plan.push_back('{1, 3, 0, 4'hF});
    geom_plan.push_back('{9, 600, 1, 4'hF});
    geom_plan.push_back('{9, 1100, 2, 4'hF});
    geom_plan.push_back('{3, 2100, 3, 4'hF});
    for (int b = 0; b < NB; b++) begin
      sensor_plan[b].push_back(clean_frame(520, 300));
      sensor_plan[b].push_back(clean_frame(17, 40));
      sensor_plan[b].push_back(clean_frame(1, 3));
      sensor_plan[b].push_back(clean_frame(9, 600));
      sensor_plan[b].push_back(clean_frame(9, 1100));
      sensor_plan[b].push_back(clean_frame(3, 2100));
    end
    u_mem.ready_pct = 30;
    rows_ready_pct = 20;
    release_delay_max = 3000;
    gap_pct = 0;
    run_phase("memory and row backpressure, slow buffer release, odd sizes, every tile size",
              8000000);
    u_mem.ready_pct = 80;
    rows_ready_pct = 70;
    release_delay_max = 200;
  endtask

  // Uncorrectable beat queue words: a lost lower half marks its line group, a lost upper half the
  // whole tile row. With the event output held, staging errors at frame lines 4 and 30 of band 0
  // fill the output register and the write port's register, queue words at lines 130 and 160 of
  // band 3 find the first queue event waiting and are dropped, and the staging error at line 258
  // of band 1 is lost and counted.
  task automatic phase_queue_errors(input bit hold);
    int lost_before = int'(dut.u_wr.ev_lost_q);
    geom_plan.delete();
    geom_plan.push_back('{64, 300, 0, 4'hF});
    for (int b = 0; b < NB; b++) sensor_plan[b].push_back(clean_frame(64, 300));
    if (!hold) begin
      unc_plan[1].push_back('{37 * 8 + 3, 1'b0});
      unc_plan[2].push_back('{270 * 8 + 5, 1'b1});
      unc_plan[3].push_back('{100 * 8 + 6, 1'b1});
      unc_plan[3].push_back('{290 * 8 + 1, 1'b0});
    end else begin
      unc_plan[3].push_back('{130 * 8 + 2, 1'b0});
      unc_plan[3].push_back('{160 * 8 + 4, 1'b0});
      u_mem.add_write_error(buffer_base(0, 0) + 32'h200, buffer_base(0, 0) + 32'h200);
      u_mem.add_write_error(buffer_base(0, 0) + 32'hF00, buffer_base(0, 0) + 32'hF00);
      u_mem.add_write_error(buffer_base(1, 1) + 32'h100, buffer_base(1, 1) + 32'h100);
      ev_hold = 1'b1;
      werr_held = 0;
      unc_held = 0;
      werr_lost_expected = 0;
      hold_out_taken = 1'b0;
      hold_werr_taken = 1'b0;
      hold_unc_taken = 1'b0;
      fork
        begin
          automatic bit busy;
          do begin
            repeat (100) @(posedge clk);
            busy = 0;
            for (int b = 0; b < NB; b++) begin
              if (!sensor_done[b] || expected_rows[b].size() != 0) busy = 1;
            end
          end while (busy);
          $display("  event output released after %0d STAGE_WERR and %0d PIX_UNC", werr_held,
                   unc_held);
          ev_hold = 1'b0;
        end
      join_none
    end
    gap_pct = 5;
    run_phase(hold ? "beat queue and staging errors with the event output held" :
              "uncorrectable beat queue words", 1000000);
    for (int b = 0; b < NB; b++) begin
      check(unc_plan[b].size() == 0, $sformatf("band %0d: %0d planned beat upsets never made", b,
                                               unc_plan[b].size()));
      unc_plan[b].delete();
    end
    if (hold) begin
      check(!ev_hold && werr_held == 3 && unc_held == 2, $sformatf(
            "%0d STAGE_WERR and %0d PIX_UNC while held, expected 3 and 2", werr_held, unc_held));
      check(int'(dut.u_wr.ev_lost_q) - lost_before == werr_lost_expected, $sformatf(
            "%0d STAGE_WERR counted as lost, expected %0d", int'(dut.u_wr.ev_lost_q) - lost_before,
            werr_lost_expected));
    end
    u_mem.clear_errors();
  endtask

  // Short lines in band 2 with the event output held: lines 5 and 40 fill the output register
  // and the lane's register, and the events of lines 90 and 150 are lost and counted.
  task automatic phase_lane_loss();
    plan_t p;
    int lost_before[NB];
    geom_plan.delete();
    geom_plan.push_back('{64, 300, 0, 4'hF});
    for (int b = 0; b < NB; b++) begin
      lost_before[b] = 0;
      lane_lost_expected[b] = 0;
      if (b != 2) sensor_plan[b].push_back(clean_frame(64, 300));
    end
    lost_before[0] = int'(dut.g_lane[0].u_lane.ev_lost_q);
    lost_before[1] = int'(dut.g_lane[1].u_lane.ev_lost_q);
    lost_before[2] = int'(dut.g_lane[2].u_lane.ev_lost_q);
    lost_before[3] = int'(dut.g_lane[3].u_lane.ev_lost_q);
    p = clean_frame(64, 300);
    p.lines[5] = 10;
    p.lines[40] = 20;
    p.lines[90] = 30;
    p.lines[150] = 1;
    sensor_plan[2].push_back(p);
    ev_hold = 1'b1;
    lane_hold = 1'b1;
    lane_held = 0;
    fork
      begin
        automatic bit busy;
        do begin
          repeat (100) @(posedge clk);
          busy = 0;
          for (int b = 0; b < NB; b++) begin
            if (!sensor_done[b] || expected_rows[b].size() != 0) busy = 1;
          end
        end while (busy);
        $display("  event output released after %0d line events of band 2", lane_held);
        ev_hold = 1'b0;
        lane_hold = 1'b0;
      end
    join_none
    gap_pct = 5;
    run_phase("short lines in one band with the event output held", 1000000);
    check(!ev_hold && lane_held == 4, $sformatf("%0d line events while held, expected 4",
                                                lane_held));
    check(lane_lost_expected[2] == 2, $sformatf("%0d line events to lose, expected 2",
                                                lane_lost_expected[2]));
    check(int'(dut.g_lane[0].u_lane.ev_lost_q) == lost_before[0] &&
          int'(dut.g_lane[1].u_lane.ev_lost_q) == lost_before[1] &&
          int'(dut.g_lane[3].u_lane.ev_lost_q) == lost_before[3], "loss counters of clean lanes");
    check(int'(dut.g_lane[2].u_lane.ev_lost_q) - lost_before[2] == lane_lost_expected[2],
          $sformatf("%0d line events of band 2 counted as lost, expected %0d",
                    int'(dut.g_lane[2].u_lane.ev_lost_q) - lost_before[2],
                    lane_lost_expected[2]));
  endtask

  // reset with streams and bursts in flight
  task automatic phase_reset();
    $display("[%0d] reset in mid-traffic", cycle);
    geom_plan.delete();
    geom_plan.push_back('{300, 300, 0, 4'hF});
    for (int b = 0; b < NB; b++) sensor_plan[b].push_back(clean_frame(300, 300));
    gap_pct = 5;
    fork
      begin : traffic
        fork
          sensor(0, 0);
          sensor(1, 10);
          sensor(2, 20);
          sensor(3, 30);
        join
      end
      begin
        repeat (20000) @(posedge clk);
        disable traffic;
      end
    join
    for (int b = 0; b < NB; b++) sensor_plan[b].delete();
    monitor_on = 0;
    @(posedge clk);
    rst_n <= 1'b0;
    s_pix_tvalid <= '1;
    s_pix_tuser <= '1;
    s_pix_tlast <= '0;
    dwt_strel_valid <= 1'b0;
    repeat (3) begin
      @(posedge clk);
      check(s_pix_tready == '0 && !mem_aw_valid && !mem_w_valid && !pix_row_valid && !ev_valid,
            "nothing accepted or offered in reset");
    end
    ref_reset();
    releases.delete();
    bursts.delete();
    foreach (next_buf[b]) begin
      next_buf[b] = 0;
      werr_expected[b] = 0;
      werr_seen[b] = 0;
      for (int i = 0; i < 3; i++) bad_expected[b][i] = 0;
    end
    rst_n <= 1'b1;
    monitor_on = 1;
    @(negedge clk);
    check(s_pix_tready == '0, "every input holds off in the first cycle after reset");
    @(negedge clk);
    check(s_pix_tready == '1, "every input accepts in the second cycle after reset");
    @(posedge clk);
    s_pix_tvalid <= '0;
    s_pix_tuser <= '0;

    // the first-cycle SOFs start a frame of one row
    geom_plan.delete();
    geom_plan.push_back('{40, 50, 0, 4'hF});
    for (int b = 0; b < NB; b++) begin
      plan_t p = clean_frame(40, 50);
      p.lines[0] = 39;
      p.no_sof = 1;
      sensor_plan[b].push_back(p);
    end
    run_phase("frames after reset, started in the first cycle", 1000000);
  endtask

  initial begin
    cfg_glb[IJ2_GLB_ENABLE_LSB] = 1'b1;
    cfg_glb[IJ2_GLB_STAGE_BASE_LSB+:32] = STAGE_BASE;
    cfg_glb[IJ2_GLB_STAGE_LOG2_LSB+:5] = STAGE_LOG2;
    #0.5 rst_n = 1'b0;
    fork
      grant_band(0);
      grant_band(1);
      grant_band(2);
      grant_band(3);
    join_none
    do_reset();
    phase_clean();
    phase_vote_upsets();
    phase_errors();
    do_reset();
    phase_write_errors();
    do_reset();
    phase_queue_errors(1'b0);
    do_reset();
    phase_queue_errors(1'b1);
    do_reset();
    phase_lane_loss();
    do_reset();
    phase_backpressure();
    phase_reset();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "pixel input tests failed");
    $finish;
  end

endmodule
