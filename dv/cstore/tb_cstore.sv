// Coefficient store testbench

module tb_cstore;
  `include "ij2_defs.vh"

  logic [31:0] SLOT_BASE = 32'h4000_0000;
  localparam int SLOT_LOG2 = 24;
  localparam logic [31:0] ROI_OFF = 32'h0080_0000;
  localparam longint WATCHDOG_CYCLES = 3_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [IJ2_NBANK*IJ2_CFG_W-1:0] cfg_frame = '0;
  logic [IJ2_GLB_W-1:0] cfg_glb = '0;
  logic dwt_cs_valid = 1'b0;
  logic dwt_cs_ready;
  logic [IJ2_DC_W-1:0] dwt_cs_data = '0;
  logic cst_desc_valid;
  logic cst_desc_ready = 1'b0;
  logic [IJ2_DESC_W-1:0] cst_desc_data;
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

  always #1 clk = ~clk;

  ij2_cstore dut (.*);

  ij2_client_mem #(
      .WRITE_LATENCY(60),
      .SEED(5)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .mem_ar_valid(1'b0),
      .mem_ar_ready(),
      .mem_ar_addr(32'd0),
      .mem_ar_len(4'd0),
      .mem_r_valid(),
      .mem_r_data(),
      .mem_r_last(),
      .mem_r_err(),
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

  // one code-block as the testbench works it out
  typedef struct {
    int res;
    int sb;
    int level;
    int x0;
    int y0;
    int w;
    int h;
    int mb;
    int zbp;
    int roi;
    bit omit;
    bit err;
  } block_t;

  typedef struct {
    int level;
    int orient;
    int res;
    int w;
    int h;
    int first_k;
    int nbx;
  } band_t;

  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  int desc_ready_pct = 100;
  bit werr_any;
  int werr_ppm = 0;
  bit rate_check;
  int ev_ready_pct = 100;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  // tile being checked
  band_t bands[$];
  block_t blocks[$];
  int coef[int];
  int tile_slot;
  int tile_band;
  int tile_index;
  bit tile_omit;
  int desc_seen[int];
  bit eot_seen;
  int aw_block[$];
  bit failed_block[int];
  int issued[int];
  int acked[int];
  int events_werr = 0;
  int werr_blocks[$];
  int events_unc = 0;
  bit unc_block[int];
  // a block whose summary was lost has zero passes, so its zbp and ROI mode are not checked
  bit summary_lost[int];
  int upset_bits = 0;
  int cor_count = 0;
  int col_bits = 0;
  int vote_cor_count = 0;
  int vote_flips = 0;
  int events_sum = 0;
  int events_vote = 0;
  longint spoil_from = 0;
  bit spoil_active = 1'b0;
  int spoiled = 0;

  // tile options: wavelet, quantizer steps, ROI rectangles and shift
  bit tile_wave97;
  bit tile_roi;
  int tile_shift;
  int tile_code;
  int tile_tx;
  int tile_ty;
  int tile_w;
  int tile_h;
  int tile_levels;
  int qstep_eps[16];
  int qstep_recip[16];
  int rect_x0[4];
  int rect_y0[4];
  int rect_x1[4];
  int rect_y1[4];
  bit roi_mask[int];
  int roi_modes[3];
  int bitmap_checked;
  int saturated;

  // a band-tile read from the reference model's cases
  bit model_tile;
  int model_values[int][$];
  int model_block_info[int][$];
  int model_words[int][$];
  int model_bits[int][$];
  int model_blocks;
  function automatic logic [31:0] slot_addr(int slot);
    return SLOT_BASE + (slot << SLOT_LOG2);
  endfunction

  function automatic int coef_key(int sb_index, int x, int y);
    return (sb_index << 24) | (x << 12) | y;
  endfunction

  // subbands in codestream order and their blocks, by repeated halving
  task automatic build_geometry(int w, int h, int levels);
    int low_w[0:5];
    int low_h[0:5];
    int k;
    bands.delete();
    blocks.delete();
    low_w[0] = w;
    low_h[0] = h;
    for (int d = 1; d <= 5; d++) begin
      low_w[d] = (low_w[d-1] + 1) / 2;
      low_h[d] = (low_h[d-1] + 1) / 2;
    end
    k = 0;
    for (int res = 0; res <= levels; res++) begin
      for (int orient = (res == 0 ? 0 : 1); orient <= (res == 0 ? 0 : 3); orient++) begin
        band_t band;
        band.level = (res == 0) ? levels : levels + 1 - res;
        band.orient = orient;
        band.res = res;
        band.w = (orient == 0 || orient == 2) ? low_w[band.level] :
            low_w[band.level-1] - low_w[band.level];
        band.h = (orient == 0 || orient == 1) ? low_h[band.level] :
            low_h[band.level-1] - low_h[band.level];
        band.first_k = k;
        band.nbx = (band.w + 63) / 64;
        for (int by = 0; by < (band.h + 63) / 64; by++) begin
          for (int bx = 0; bx < band.nbx; bx++) begin
            block_t blk;
            blk.res = res;
            blk.sb = orient;
            blk.level = band.level;
            blk.x0 = 64 * bx;
            blk.y0 = 64 * by;
            blk.w = (band.w - 64 * bx < 64) ? band.w - 64 * bx : 64;
            blk.h = (band.h - 64 * by < 64) ? band.h - 64 * by : 64;
            blk.mb = tile_wave97 ? qstep_eps[bands.size()] + 1 :
                13 + (orient == 3 ? 2 : orient == 0 ? 0 : 1);
            blk.omit = tile_omit && band.level == 1 && orient == 3;
            blk.err = 1'b0;
            blocks.push_back(blk);
            k++;
          end
        end
        bands.push_back(band);
      end
    end
  endtask

  // quantize one coefficient as the quantizer rule gives it
  function automatic int quantize(int sb_index, int value);
    longint magnitude;
    longint limit;
    int gain;
    int shift;
    if (!tile_wave97) return value;
    gain = (bands[sb_index].orient == 0) ? 0 : (bands[sb_index].orient == 3) ? 2 : 1;
    shift = 19 + 12 + gain - qstep_eps[sb_index];
    magnitude = (longint'(value < 0 ? -value : value) * qstep_recip[sb_index]) >>> shift;

    // saturate to min(Mb, 15) bits, Mb = eps + 1
    limit = (longint'(1) << ((qstep_eps[sb_index] + 1 < 15) ? qstep_eps[sb_index] + 1 : 15)) - 1;
    if (magnitude > limit) begin
      magnitude = limit;
      saturated++;
    end
    return (value < 0) ? -int'(magnitude) : int'(magnitude);
  endfunction

  function automatic int bit_count(int value);
    int bits = 0;
    while (value > 0) begin
      bits++;
      value >>= 1;
    end
    return bits;
  endfunction

  function automatic int floor_half(int value);
    return value >>> 1;
  endfunction

  // ROI masks of every subband, mapped level by level from the tile's rectangles
  task automatic build_roi_masks();
    roi_mask.delete();
    if (!tile_roi) return;
    for (int rect = 0; rect < 4; rect++) begin
      int first[2];
      int last[2];
      int size[2];
      int origin[2];
      int low_reach[2];
      int high_reach[2];
      origin[0] = tile_tx * (256 << tile_code);
      origin[1] = tile_ty * (256 << tile_code);
      size[0] = tile_w;
      size[1] = tile_h;
      first[0] = (rect_x0[rect] - origin[0] > 0) ? rect_x0[rect] - origin[0] : 0;
      first[1] = (rect_y0[rect] - origin[1] > 0) ? rect_y0[rect] - origin[1] : 0;
      last[0] = ((rect_x1[rect] - origin[0] < size[0]) ? rect_x1[rect] - origin[0] : size[0]) - 1;
      last[1] = ((rect_y1[rect] - origin[1] < size[1]) ? rect_y1[rect] - origin[1] : size[1]) - 1;
      if (first[0] > last[0] || first[1] > last[1]) continue;
      low_reach = tile_wave97 ? '{-3, 3} : '{-1, 1};
      high_reach = tile_wave97 ? '{-3, 5} : '{-1, 3};
      for (int level = 1; level <= tile_levels; level++) begin
        int low_first[2];
        int low_last[2];
        int high_first[2];
        int high_last[2];
        int res;
        for (int axis = 0; axis < 2; axis++) begin
          int num_low;
          int num_high;
          num_low = (size[axis] + 1) / 2;
          num_high = size[axis] / 2;
          low_first[axis] = -floor_half(low_reach[1] - first[axis]);
          low_last[axis] = floor_half(last[axis] - low_reach[0]);
          high_first[axis] = -floor_half(high_reach[1] - first[axis]);
          high_last[axis] = floor_half(last[axis] - high_reach[0]);
          if (low_first[axis] < 0) low_first[axis] = 0;
          if (high_first[axis] < 0) high_first[axis] = 0;
          if (low_last[axis] > num_low - 1) low_last[axis] = num_low - 1;
          if (high_last[axis] > num_high - 1) high_last[axis] = num_high - 1;
        end
        res = tile_levels + 1 - level;
        mark_region(3 * res - 2, low_first[1], low_last[1], high_first[0], high_last[0]);
        mark_region(3 * res - 1, high_first[1], high_last[1], low_first[0], low_last[0]);
        mark_region(3 * res, high_first[1], high_last[1], high_first[0], high_last[0]);
        for (int axis = 0; axis < 2; axis++) begin
          first[axis] = low_first[axis];
          last[axis] = low_last[axis];
          size[axis] = (size[axis] + 1) / 2;
        end
      end
      mark_region(0, first[1], last[1], first[0], last[0]);
    end
  endtask

  task automatic mark_region(int sb_index, int row_first, int row_last, int col_first,
                             int col_last);
    for (int y = row_first; y <= row_last; y++) begin
      for (int x = col_first; x <= col_last; x++) begin
        roi_mask[coef_key(sb_index, x, y)] = 1'b1;
      end
    end
  endtask

  function automatic bit in_region(int sb_index, int x, int y);
    return roi_mask.exists(coef_key(sb_index, x, y));
  endfunction

  // read one case: options, subband values, and every block as the model codes it
  function automatic bit read_model_case(int fd, output string name, output int w, output int h,
                                         output int levels);
    string word;
    int code;
    int wave97;
    int roi_on;
    logic [31:0] qstep;
    if ($fscanf(fd, "%s", word) != 1) return 1'b0;
    code = $fscanf(fd, "%s %d %d %d %d %d %d %d %d %d", name, w, h, levels, wave97, roi_on,
                   tile_shift, tile_code, tile_tx, tile_ty);
    tile_wave97 = (wave97 != 0);
    tile_roi = (roi_on != 0);
    for (int rect = 0; rect < 4; rect++) begin
      code = $fscanf(fd, "%s %d %d %d %d", word, rect_x0[rect], rect_y0[rect], rect_x1[rect],
                     rect_y1[rect]);
    end
    code = $fscanf(fd, "%s", word);
    for (int sb_index = 0; sb_index < 16; sb_index++) begin
      code = $fscanf(fd, "%h", qstep);
      qstep_eps[sb_index] = qstep[15:11];
      qstep_recip[sb_index] = qstep[31:16];
    end
    model_values.delete();
    model_block_info.delete();
    model_words.delete();
    model_bits.delete();
    for (int sb_index = 0; sb_index < 3 * levels + 1; sb_index++) begin
      int index, sb_w, sb_h;
      code = $fscanf(fd, "%s %d %d %d", word, index, sb_w, sb_h);
      for (int item = 0; item < sb_w * sb_h; item++) begin
        int value;
        code = $fscanf(fd, "%d", value);
        model_values[sb_index].push_back(value);
      end
    end
    code = $fscanf(fd, "%s %d", word, model_blocks);
    for (int k = 0; k < model_blocks; k++) begin
      int info[7];
      code = $fscanf(fd, "%s %d %d %d %d %d %d %d", word, info[0], info[1], info[2], info[3],
                     info[4], info[5], info[6]);
      foreach (info[field]) model_block_info[k].push_back(info[field]);
      for (int item = 0; item < info[2] * info[3]; item++) begin
        int value;
        code = $fscanf(fd, "%h", value);
        model_words[k].push_back(value);
      end
      if (tile_roi) begin
        for (int item = 0; item < info[2] * info[3]; item++) begin
          int value;
          code = $fscanf(fd, "%d", value);
          model_bits[k].push_back(value);
        end
      end
    end
    return 1'b1;
  endfunction

  // take the model's values, masks and block fields in place of the drawn ones
  task automatic load_model_tile();
    roi_mask.delete();
    coef.delete();
    check(model_blocks == blocks.size(),
          $sformatf("model tile has %0d blocks, testbench %0d", model_blocks, blocks.size()));
    foreach (bands[sb_index]) begin
      for (int y = 0; y < bands[sb_index].h; y++) begin
        for (int x = 0; x < bands[sb_index].w; x++) begin
          coef[coef_key(sb_index, x, y)] = model_values[sb_index][y*bands[sb_index].w+x];
        end
      end
    end
    foreach (blocks[k]) begin
      int sb_index;
      if (k >= model_blocks) break;
      sb_index = model_block_info[k][1];
      check(model_block_info[k][2] == blocks[k].w && model_block_info[k][3] == blocks[k].h,
            $sformatf("model block %0d is %0dx%0d", k, model_block_info[k][2],
                      model_block_info[k][3]));
      blocks[k].mb = model_block_info[k][4];
      blocks[k].zbp = model_block_info[k][5];
      blocks[k].roi = model_block_info[k][6];
      if (tile_roi) begin
        for (int y = 0; y < blocks[k].h; y++) begin
          for (int x = 0; x < blocks[k].w; x++) begin
            if (model_bits[k][y*blocks[k].w+x] != 0) begin
              roi_mask[coef_key(sb_index, blocks[k].x0 + x, blocks[k].y0 + y)] = 1'b1;
            end
          end
        end
      end
    end
  endtask

  // random magnitudes up to a per-block bit count, some blocks all zero
  task automatic fill_coefficients();
    coef.delete();
    foreach (bands[sb_index]) begin
      band_t band;
      band = bands[sb_index];
      for (int by = 0; by < (band.h + 63) / 64; by++) begin
        for (int bx = 0; bx < band.nbx; bx++) begin
          int bits;
          int peak;
          int peak_in;
          int k;
          bit any_in;
          bit all_in;
          int mb;
          int top;
          k = band.first_k + by * band.nbx + bx;
          if (tile_wave97) begin
            bits = ($urandom_range(0, 5) == 0) ? 0 : $urandom_range(1, 19);
          end else begin
            bits = ($urandom_range(0, 5) == 0) ? 0 : $urandom_range(1, blocks[k].mb);
          end
          peak = 0;
          peak_in = 0;
          any_in = 1'b0;
          all_in = 1'b1;
          for (int y = blocks[k].y0; y < blocks[k].y0 + blocks[k].h; y++) begin
            for (int x = blocks[k].x0; x < blocks[k].x0 + blocks[k].w; x++) begin
              int value;
              int magnitude;
              value = (bits == 0) ? 0 : $urandom_range(0, (1 << bits) - 1);
              if ($urandom_range(0, 1)) value = -value;
              coef[coef_key(sb_index, x, y)] = value;
              magnitude = quantize(sb_index, value);
              if (magnitude < 0) magnitude = -magnitude;
              if (in_region(sb_index, x, y)) begin
                any_in = 1'b1;
                if (magnitude > peak_in) peak_in = magnitude;
              end else begin
                all_in = 1'b0;
                if (magnitude > peak) peak = magnitude;
              end
            end
          end

          // Region magnitudes count with the shift, and the shift raises Mb of every block.
          top = bit_count(peak);
          if (peak_in > 0 && bit_count(peak_in) + tile_shift > top) begin
            top = bit_count(peak_in) + tile_shift;
          end
          mb = blocks[k].mb + tile_shift;
          blocks[k].mb = mb;
          blocks[k].zbp = (mb > top) ? mb - top : 0;
          blocks[k].roi = !any_in ? IJ2_ROI_NONE : all_in ? IJ2_ROI_ALL : IJ2_ROI_MAP;
        end
      end
    end
  endtask

  // send one item
  task automatic send(logic [1:0] kind, logic [63:0] payload);
    @(negedge clk);
    dwt_cs_valid = 1'b1;
    dwt_cs_data = {kind, payload};
    do @(posedge clk); while (!dwt_cs_ready);
    @(negedge clk);
    dwt_cs_valid = 1'b0;
  endtask

  // subbands interleaved in random runs, each in raster order
  task automatic send_tile(int w, int h, int levels, int slot, int band_id, int tile_id,
                           int run_max, int gap_pct);
    int next_pos[int];
    int left;
    int current;
    logic [63:0] payload;
    payload = '0;
    payload[IJ2_DC_TS_BANK_LSB] = 1'b0;
    payload[IJ2_DC_TS_BAND_LSB+:2] = band_id;
    payload[IJ2_DC_TS_TILE_LSB+:IJ2_TILE_W] = tile_id;
    payload[IJ2_DC_TS_SLOT_LSB+:8] = slot;
    payload[IJ2_DC_TS_WIDTH_LSB+:12] = w;
    payload[IJ2_DC_TS_HEIGHT_LSB+:12] = h;
    send(IJ2_DC_TILE_START, payload);
    left = 0;
    foreach (bands[sb_index]) begin
      next_pos[sb_index] = 0;
      left += bands[sb_index].w * bands[sb_index].h;
    end
    current = 0;
    while (left > 0) begin
      int run;
      if (next_pos[current] >= bands[current].w * bands[current].h || $urandom_range(0, 3) == 0)
      begin
        do current = $urandom_range(0, bands.size() - 1);
        while (next_pos[current] >= bands[current].w * bands[current].h);
      end
      run = $urandom_range(1, run_max);
      for (int step = 0; step < run && next_pos[current] < bands[current].w * bands[current].h;
           step++) begin
        int x, y, value;
        x = next_pos[current] % bands[current].w;
        y = next_pos[current] / bands[current].w;
        value = coef[coef_key(current, x, y)];
        payload = '0;
        payload[IJ2_DC_COEF_LSB+:IJ2_COEF_W] = value;
        payload[IJ2_DC_LEVEL_LSB+:3] = bands[current].level;
        payload[IJ2_DC_SB_LSB+:2] = bands[current].orient;
        payload[IJ2_DC_X_LSB+:IJ2_DC_XY_W] = x;
        payload[IJ2_DC_Y_LSB+:IJ2_DC_XY_W] = y;
        payload[IJ2_DC_ROWEND_LSB] = (x == bands[current].w - 1);
        @(negedge clk);
        if (gap_pct > 0 && $urandom_range(0, 99) < gap_pct) begin
          dwt_cs_valid = 1'b0;
          @(negedge clk);
        end
        dwt_cs_valid = 1'b1;
        dwt_cs_data = {IJ2_DC_COEF, payload};
        do @(posedge clk); while (!dwt_cs_ready);
        next_pos[current]++;
        left--;
      end
    end
    @(negedge clk);
    dwt_cs_valid = 1'b0;
    send(IJ2_DC_TILE_END, 64'd0);
  endtask

  // write requests and responses per block
  always @(posedge clk) begin
    if (rst_n && mem_aw_valid && mem_aw_ready) begin
      int k;
      logic [31:0] offset;
      offset = mem_aw_addr - slot_addr(tile_slot);
      if (offset >= ROI_OFF) begin
        k = (offset - ROI_OFF) >> 9;
        check(tile_roi && mem_aw_len == 0,
              $sformatf("bitmap write to block %0d at %h, ROI %0d", k, mem_aw_addr, tile_roi));
      end else begin
        k = offset >> 13;
      end
      aw_block.push_back(k);
      issued[k] = issued.exists(k) ? issued[k] + 1 : 1;
      check(k >= 0 && k < blocks.size() && !blocks[k].omit,
            $sformatf("write to block %0d at %h", k, mem_aw_addr));
    end
    if (rst_n && mem_b_valid) begin
      int k;
      if (aw_block.size() == 0) begin
        check(0, "write response with no write");
      end else begin
        k = aw_block.pop_front();
        acked[k] = acked.exists(k) ? acked[k] + 1 : 1;
        if (mem_b_err) failed_block[k] = 1'b1;
      end
    end
  end

  // descriptors: each block once, after its writes, then the end-of-tile token
  always @(posedge clk) begin
    if (rst_n && cst_desc_valid && cst_desc_ready) begin
      logic [IJ2_DESC_W-1:0] d;
      int k;
      d = cst_desc_data;
      k = d[IJ2_DESC_BLK_LSB+:IJ2_DESC_BLK_W];
      // Blocks released 40 cycles after a voter of the tile lost its
      // majority must carry the flag, the ones in between may.
      if (spoil_active && cycle >= spoil_from && d[IJ2_DESC_KIND_LSB] != IJ2_KIND_EOT &&
          (cycle > spoil_from + 40 || d[IJ2_DESC_WRERR_LSB])) begin
        failed_block[k] = 1'b1;
        unc_block[k] = 1'b1;
        spoiled++;
      end
      check(d[IJ2_DESC_BAND_LSB+:2] == tile_band && d[IJ2_DESC_SLOT_LSB+:8] == tile_slot &&
            d[IJ2_DESC_TILE_LSB+:IJ2_TILE_W] == tile_index,
            $sformatf("descriptor tile fields %h", d));
      if (d[IJ2_DESC_KIND_LSB] == IJ2_KIND_EOT) begin
        check(!eot_seen && desc_seen.size() == blocks.size() && k == blocks.size(),
              $sformatf("end-of-tile token after %0d of %0d blocks, count %0d", desc_seen.size(),
                        blocks.size(), k));
        eot_seen = 1'b1;
      end else if (k >= blocks.size()) begin
        check(0, $sformatf("descriptor of block %0d, tile has %0d", k, blocks.size()));
      end else begin
        block_t blk;
        int expect_bursts;
        blk = blocks[k];
        check((blk.err || werr_any || unc_block.exists(k) || !failed_block.exists(k)) &&
              (!blk.err || failed_block.exists(k)),
              $sformatf("block %0d: planned write error %0d, seen %0d", k, blk.err,
                        failed_block.exists(k)));
        check(!desc_seen.exists(k), $sformatf("block %0d released twice", k));
        desc_seen[k] = 1;
        check(d[IJ2_DESC_RES_LSB+:3] == blk.res && d[IJ2_DESC_SB_LSB+:2] == blk.sb &&
              d[IJ2_DESC_WIDTH_LSB+:IJ2_DESC_DIM_W] == blk.w &&
              d[IJ2_DESC_HEIGHT_LSB+:IJ2_DESC_DIM_W] == blk.h &&
              d[IJ2_DESC_MB_LSB+:IJ2_DESC_BP_W] == blk.mb &&
              (summary_lost.exists(k) ||
               d[IJ2_DESC_ZBP_LSB+:IJ2_DESC_BP_W] == (blk.omit ? blk.mb : blk.zbp)) &&
              d[IJ2_DESC_OMIT_LSB] == blk.omit &&
              d[IJ2_DESC_WRERR_LSB] == failed_block.exists(k) &&
              (summary_lost.exists(k) ||
               d[IJ2_DESC_ROI_LSB+:2] == (blk.omit ? IJ2_ROI_NONE : blk.roi)),
              $sformatf({"block %0d descriptor %h: res %0d sb %0d %0dx%0d mb %0d zbp %0d roi %0d ",
                         "omit %0d err %0d"}, k, d, blk.res, blk.sb, blk.w, blk.h, blk.mb, blk.zbp,
                        blk.roi, blk.omit, blk.err));
        if (!blk.omit) roi_modes[blk.roi]++;

        // every row burst of the block acknowledged, and its image in memory
        expect_bursts = blk.omit ? 0 : tile_roi ? 2 * blk.h : blk.h;
        check((issued.exists(k) ? issued[k] : 0) >= expect_bursts &&
              (issued.exists(k) ? issued[k] : 0) == (acked.exists(k) ? acked[k] : 0),
              $sformatf("block %0d released with %0d of %0d writes acknowledged", k,
                        acked.exists(k) ? acked[k] : 0, issued.exists(k) ? issued[k] : 0));
        if (!blk.omit && !failed_block.exists(k)) check_block_image(k);
        if (!blk.omit && !failed_block.exists(k) && tile_roi) check_bitmap(k);
      end
    end
  end

  task automatic check_block_image(int k);
    block_t blk;
    int sb_index;
    int bad;
    blk = blocks[k];
    sb_index = 0;
    foreach (bands[index]) begin
      if (bands[index].res == blk.res && bands[index].orient == blk.sb) sb_index = index;
    end
    bad = 0;
    for (int y = 0; y < blk.h; y++) begin
      for (int x = 0; x < blk.w; x++) begin
        logic [31:0] addr;
        logic [15:0] got;
        int value;
        logic [15:0] want;
        addr = slot_addr(tile_slot) + (k << 13) + y * 128 + 2 * x;
        got = {u_mem.backdoor_read_byte(addr + 1), u_mem.backdoor_read_byte(addr)};
        value = quantize(sb_index, coef[coef_key(sb_index, blk.x0 + x, blk.y0 + y)]);
        want = (value < 0) ? {1'b1, 15'(-value)} : {1'b0, 15'(value)};
        if (model_tile) want = model_words[k][y*blk.w+x];
        if (got != want && bad < 4) begin
          bad++;
          $error("block %0d (%0d,%0d): memory %h, expected %h", k, x, y, got, want);
        end
      end
    end
    check(bad == 0, $sformatf("block %0d image", k));
  endtask

  // The bitmap of a block has one bit per sample, and rows past its height are not written.
  task automatic check_bitmap(int k);
    block_t blk;
    int sb_index;
    int bad;
    blk = blocks[k];
    sb_index = 0;
    foreach (bands[index]) begin
      if (bands[index].res == blk.res && bands[index].orient == blk.sb) sb_index = index;
    end
    bad = 0;
    for (int y = 0; y < blk.h; y++) begin
      for (int x = 0; x < 64; x++) begin
        logic [31:0] addr;
        bit got;
        bit want;
        addr = slot_addr(tile_slot) + ROI_OFF + (k << 9) + 8 * y + x / 8;
        got = u_mem.backdoor_read_byte(addr) >> (x % 8);
        want = (x < blk.w) && in_region(sb_index, blk.x0 + x, blk.y0 + y);
        if (got != want && bad < 4) begin
          bad++;
          $error("block %0d bitmap (%0d,%0d): %0d, expected %0d", k, x, y, got, want);
        end
      end
    end
    bitmap_checked++;
    check(bad == 0, $sformatf("block %0d bitmap", k));
  endtask

  // backpressure on descriptors and events
  always @(negedge clk) begin
    cst_desc_ready <= ($urandom_range(0, 99) < desc_ready_pct);
    ev_ready <= ($urandom_range(0, 99) < ev_ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n && ev_valid && ev_ready) begin
      if (ev_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] == IJ2_EVC_COEF_WERR) begin
        events_werr++;
        werr_blocks.push_back(ev_data[IJ2_EV_BLK_LSB+:11]);
      end else if (ev_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] inside
                   {IJ2_EVC_SEG_UNC, IJ2_EVC_SUM_UNC, IJ2_EVC_CST_VOTE}) begin
        int k;
        logic [5:0] code;
        code = ev_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W];
        k = ev_data[IJ2_EV_BLK_LSB+:11];
        events_werr++;
        if (code == IJ2_EVC_SEG_UNC) events_unc++;
        if (code == IJ2_EVC_SUM_UNC) events_sum++;
        if (code == IJ2_EVC_CST_VOTE) events_vote++;
        werr_blocks.push_back(k);
        check((code == IJ2_EVC_CST_VOTE ? spoil_active : unc_block.exists(k)) && k < blocks.size() &&
              ev_data[IJ2_EV_BAND_LSB+:2] == tile_band &&
              ev_data[IJ2_EV_TILE_LSB+:12] == tile_index[IJ2_TILE_IDX_LSB+:12] &&
              ev_data[IJ2_EV_RES_LSB+:3] == blocks[k].res &&
              ev_data[IJ2_EV_SB_LSB+:2] == blocks[k].sb &&
              ev_data[IJ2_EV_ENG_LSB+:4] == IJ2_EV_ENG_NONE,
              $sformatf("event %h", ev_data));
        $display("[%0d] event %h: band %0d tile %0d res %0d sb %0d block %0d", cycle, code,
                 ev_data[IJ2_EV_BAND_LSB+:2], ev_data[IJ2_EV_TILE_LSB+:12],
                 ev_data[IJ2_EV_RES_LSB+:3], ev_data[IJ2_EV_SB_LSB+:2], k);
      end else begin
        check(0, $sformatf("unexpected event %h", ev_data));
      end
    end
  end

  // one tile from start to its end-of-tile token
  task automatic run_tile(string name, int w, int h, int levels, int slot, bit omit,
                          int err_block, int run_max, int gap_pct);
    logic [IJ2_CFG_W-1:0] bank_cfg;
    int errors_before;
    longint start_cycle;
    real rate;
    tile_omit = omit;
    tile_w = w;
    tile_h = h;
    tile_levels = levels;
    build_geometry(w, h, levels);
    if (model_tile) begin
      load_model_tile();
    end else begin
      build_roi_masks();
      fill_coefficients();
    end
    tile_slot = slot;
    tile_band = $urandom_range(0, 3);
    tile_index = $urandom_range(0, 4095) | (tile_tx << IJ2_TILE_TX_LSB) |
        (tile_ty << IJ2_TILE_TY_LSB);
    desc_seen.delete();
    issued.delete();
    acked.delete();
    eot_seen = 1'b0;
    bank_cfg = '0;
    bank_cfg[IJ2_CFG_LEVELS_LSB+:3] = levels;
    bank_cfg[IJ2_CFG_OMITHH_LSB] = omit;
    bank_cfg[IJ2_CFG_TILE_LSB+:2] = tile_code;
    bank_cfg[IJ2_CFG_WAVE_LSB] = tile_wave97 ? IJ2_WAVE_97 : IJ2_WAVE_53;
    bank_cfg[IJ2_CFG_ROIEN_LSB] = tile_roi;
    bank_cfg[IJ2_CFG_ROISH_LSB+:5] = tile_shift;
    for (int rect = 0; rect < 4; rect++) begin
      bank_cfg[IJ2_CFG_ROI_LSB+rect*IJ2_CFG_ROI_RECT_W+:IJ2_CFG_ROI_RECT_W] = {
        15'(rect_y1[rect]), 15'(rect_x1[rect]), 15'(rect_y0[rect]), 15'(rect_x0[rect])
      };
    end
    for (int sb_index = 0; sb_index < 16; sb_index++) begin
      bank_cfg[IJ2_CFG_QSTEP_LSB+sb_index*IJ2_CFG_QSTEP_W+:IJ2_CFG_QSTEP_W] = {
        16'(qstep_recip[sb_index]), 5'(qstep_eps[sb_index]), 11'($urandom_range(0, 2047))
      };
    end
    cfg_frame[IJ2_CFG_W-1:0] = bank_cfg;
    u_mem.clear_errors();
    u_mem.set_error_rate(0, werr_ppm);
    if (err_block >= 0 && err_block < blocks.size() && !blocks[err_block].omit) begin
      // one row of the block fails
      logic [31:0] addr;
      addr = slot_addr(slot) + (err_block << 13) + 128 * (blocks[err_block].h - 1);
      u_mem.add_write_error(addr, addr + 127);
      blocks[err_block].err = 1'b1;
    end
    errors_before = events_werr;
    failed_block.delete();
    unc_block.delete();
    summary_lost.delete();
    spoil_active = 1'b0;
    werr_blocks.delete();
    $display("[%0d] %s: tile %0dx%0d, %0d levels, %0d blocks, slot %0d%s%s%s", cycle, name, w, h,
             levels, blocks.size(), slot, omit ? ", level-1 HH omitted" : "",
             tile_wave97 ? ", 9/7" : "", tile_roi ? $sformatf(", ROI shift %0d", tile_shift) : "");
    start_cycle = cycle;
    send_tile(w, h, levels, slot, tile_band, tile_index, run_max, gap_pct);
    rate = real'(w * h) / real'(cycle - start_cycle);
    $display("[%0d] %s: input took %0d cycles, %0.3f coefficients per cycle", cycle, name,
             cycle - start_cycle, rate);
    if (rate_check && gap_pct == 0 && run_max >= 64 && w * h >= 16384) begin
      check(rate >= 0.95, $sformatf("%s: %0.3f coefficients per cycle", name, rate));
    end
    wait (eot_seen);
    repeat (20) @(posedge clk);
    check(events_werr - errors_before == failed_block.size(),
          $sformatf("%0d COEF_WERR events for %0d failed blocks", events_werr - errors_before,
                    failed_block.size()));
    if (err_block >= 0 && blocks[err_block].err) begin
      int named[$];
      named = werr_blocks.find_first with (item == err_block);
      check(named.size() > 0, $sformatf("no COEF_WERR names block %0d", err_block));
    end
  endtask

  // draw quantizer steps, tile position, rectangles and shift for the next tile
  task automatic draw_options(bit wave97, bit roi, int max_shift);
    int tile_size;
    tile_wave97 = wave97;
    tile_roi = roi;
    tile_code = $urandom_range(0, 1);
    tile_tx = $urandom_range(0, 3);
    tile_ty = $urandom_range(0, 3);
    tile_shift = roi ? $urandom_range(0, max_shift) : 0;
    for (int sb_index = 0; sb_index < 16; sb_index++) begin
      qstep_eps[sb_index] = $urandom_range(10, 16);
      qstep_recip[sb_index] = $urandom_range(16392, 32768);
    end
    tile_size = 256 << tile_code;
    for (int rect = 0; rect < 4; rect++) begin
      int origin_x;
      int origin_y;
      origin_x = tile_tx * tile_size;
      origin_y = tile_ty * tile_size;
      rect_x0[rect] = origin_x - 40 + $urandom_range(0, 120);
      rect_y0[rect] = origin_y - 40 + $urandom_range(0, 120);
      if (rect_x0[rect] < 0) rect_x0[rect] = 0;
      if (rect_y0[rect] < 0) rect_y0[rect] = 0;
      rect_x1[rect] = rect_x0[rect] + $urandom_range(0, 140);
      rect_y1[rect] = rect_y0[rect] + $urandom_range(0, 140);
    end
  endtask

  // plain 5/3 tiles without ROI
  task automatic clear_options();
    tile_wave97 = 1'b0;
    tile_roi = 1'b0;
    tile_shift = 0;
    tile_code = 0;
    tile_tx = 0;
    tile_ty = 0;
    foreach (rect_x0[rect]) begin
      rect_x0[rect] = 0;
      rect_y0[rect] = 0;
      rect_x1[rect] = 0;
      rect_y1[rect] = 0;
    end
  endtask

  // reset in the middle of a tile, then a tile start in the first cycle after it
  task automatic reset_in_tile(int after_cycles);
    tile_omit = 1'b0;
    clear_options();
    tile_w = 200;
    tile_h = 150;
    tile_levels = 3;
    build_geometry(200, 150, 3);
    build_roi_masks();
    fill_coefficients();
    tile_slot = 2;
    tile_band = 0;
    tile_index = 7;
    desc_seen.delete();
    issued.delete();
    acked.delete();
    failed_block.delete();
    eot_seen = 1'b0;
    cfg_frame[IJ2_CFG_W-1:0] = '0;
    cfg_frame[IJ2_CFG_LEVELS_LSB+:3] = 3;
    $display("[%0d] reset: tile 200x150 cut after %0d cycles", cycle, after_cycles);
    fork
      send_tile(200, 150, 3, 2, 0, 7, 64, 0);
      repeat (after_cycles) @(posedge clk);
    join_any
    disable fork;
    @(negedge clk);
    rst_n = 1'b0;
    dwt_cs_valid = 1'b0;
    repeat (3) @(posedge clk);
    aw_block.delete();
    issued.delete();
    acked.delete();
    desc_seen.delete();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // A segment-buffer upset flips bits of one word on its way out of the RAM,
  // as a cell upset would, so the decoder sees it once. The block being
  // copied then fails when more than one bit flips.
  initial begin
    logic [$bits(dut.u_seg_ram.ram_rcode)-1:0] word;
    void'($value$plusargs("upset=%d", upset_bits));
    if (upset_bits > 0) begin
      int k;
      wait (rst_n);
      repeat (3000) @(posedge clk);
      @(negedge clk iff dut.u_seg_ram.rd_pend_q);
      k = (dut.u_wr.job_addr - slot_addr(tile_slot)) >> 13;
      word = dut.u_seg_ram.ram_rcode;
      for (int bit_index = 0; bit_index < upset_bits; bit_index++) word[5+37*bit_index] ^= 1'b1;
      force dut.u_seg_ram.ram_rcode = word;
      @(posedge clk);
      #0.1 release dut.u_seg_ram.ram_rcode;
      if (upset_bits > 1) begin
        failed_block[k] = 1'b1;
        unc_block[k] = 1'b1;
      end
      $display("[%0d] upset: %0d bits flipped in a segment-buffer read of block %0d", cycle,
               upset_bits, k);
    end
  end

  always @(posedge clk) begin
    if (rst_n && cor[IJ2_COR_DWT]) cor_count++;
    if (rst_n && cor[IJ2_COR_VOTE]) vote_cor_count++;
  end

  // A block-summary upset lands in the entry of a block column just written,
  // in a block at least two wide, so that the next row reads it from the array.
  initial begin
    void'($value$plusargs("col_upset=%d", col_bits));
    if (col_bits > 0) begin
      int k;
      int entry;
      wait (rst_n);
      repeat (3000) @(posedge clk);
      @(posedge clk iff dut.col_wr && !dut.f2_final_row_q && dut.f2_bw_q > 1);
      entry = dut.f2_entry_q;
      k = dut.f2_k_q;
      @(negedge clk);
      for (int bit_index = 0; bit_index < col_bits; bit_index++) begin
        dut.u_sum.bg_code_q[entry][2+9*bit_index] ^= 1'b1;
      end
      if (col_bits > 1) begin
        failed_block[k] = 1'b1;
        unc_block[k] = 1'b1;
        summary_lost[k] = 1'b1;
      end
      $display("[%0d] upset: %0d bits flipped in the block summary of block %0d", cycle, col_bits,
               k);
    end
  end

  // One bit of one copy of every voted register, a few hundred cycles apart.
  task automatic flip_copy(string name);
    vote_flips++;
    $display("[%0d] upset: one copy of %s", cycle, name);
    repeat (300) @(negedge clk);
  endtask

  initial begin
    if ($test$plusargs("vote_upset")) begin
      wait (rst_n);
      repeat (2000) @(negedge clk);
      dut.u_quant.u_p_valid.copy_a_q[0] ^= 1'b1;
      flip_copy("the front pipeline valid bits");
      dut.u_blk.u_f1_valid.copy_b_q[1] ^= 1'b1;
      flip_copy("the f1 valid bit");
      dut.u_blk.u_f2_valid.copy_c_q[0] ^= 1'b1;
      flip_copy("the f2 kind");
      dut.u_seg.u_halves.copy_a_q[5] ^= 1'b1;
      flip_copy("the segment halves");
      dut.u_tile.u_tile.copy_b_q[3] ^= 1'b1;
      flip_copy("the tile state");
      dut.u_tile.g_ctx[1].u_ctx.copy_c_q[7] ^= 1'b1;
      flip_copy("tile context 1");
      dut.u_tile.u_ctx_bad.copy_a_q[2] ^= 1'b1;
      flip_copy("the spoiled-tile flags");
      dut.u_geom.u_seq.copy_b_q[4] ^= 1'b1;
      flip_copy("the geometry sequencer");
      dut.u_geom.g_tab[2].u_entry.copy_c_q[11] ^= 1'b1;
      flip_copy("geometry entry 2");
      dut.u_wr.u_head.copy_b_q[116] ^= 1'b1;
      flip_copy("the writer's job head");
      dut.u_wr.u_copy.copy_a_q[1] ^= 1'b1;
      flip_copy("the segment copy state");
      dut.u_wr.u_aw_ahead.copy_b_q[2] ^= 1'b1;
      flip_copy("the AW-ahead count");
      dut.u_wr.u_release.copy_c_q[9] ^= 1'b1;
      flip_copy("the release state");
    end
  end

  // Two copies of a voter of the current tile are flipped in different bits, which
  // leaves no majority. Every block of the tile released later must be flagged.
  initial begin
    string target;
    if ($value$plusargs("vote_unc=%s", target)) begin
      int ctx;
      wait (rst_n);
      repeat (3000) @(negedge clk);
      ctx = dut.ctx_cur;
      if (target == "ctx") begin
        case (ctx)
          0: begin
            dut.u_tile.g_ctx[0].u_ctx.copy_b_q[3] ^= 1'b1;
            dut.u_tile.g_ctx[0].u_ctx.copy_c_q[40] ^= 1'b1;
          end
          1: begin
            dut.u_tile.g_ctx[1].u_ctx.copy_b_q[3] ^= 1'b1;
            dut.u_tile.g_ctx[1].u_ctx.copy_c_q[40] ^= 1'b1;
          end
          2: begin
            dut.u_tile.g_ctx[2].u_ctx.copy_b_q[3] ^= 1'b1;
            dut.u_tile.g_ctx[2].u_ctx.copy_c_q[40] ^= 1'b1;
          end
          default: begin
            dut.u_tile.g_ctx[3].u_ctx.copy_b_q[3] ^= 1'b1;
            dut.u_tile.g_ctx[3].u_ctx.copy_c_q[40] ^= 1'b1;
          end
        endcase
      end else begin
        dut.u_geom.g_tab[9].u_entry.copy_b_q[1] ^= 1'b1;
        dut.u_geom.g_tab[9].u_entry.copy_c_q[30] ^= 1'b1;
      end
      spoil_from = cycle;
      spoil_active = 1'b1;
      $display("[%0d] upset: no majority left in the %s voter of tile context %0d", cycle, target,
               ctx);
    end
  end

  // cycle watchdog
  initial begin
    wait (cycle == WATCHDOG_CYCLES);
    $error("watchdog: run did not finish after %0d cycles", cycle);
    $display("tb_cstore: %0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

  initial begin
    int seed_tiles;
    int slot_offset;
    bit options;
    string model_file;
    void'($value$plusargs("desc_ready_pct=%d", desc_ready_pct));
    void'($value$plusargs("ev_ready_pct=%d", ev_ready_pct));
    werr_any = $test$plusargs("werr_any");
    void'($value$plusargs("ij2_mem_werr_ppm=%d", werr_ppm));
    rate_check = $test$plusargs("rate");
    options = $test$plusargs("options");
    if (!$value$plusargs("tiles=%d", seed_tiles)) seed_tiles = 6;
    if ($value$plusargs("slot_offset=%d", slot_offset)) SLOT_BASE += slot_offset;
    cfg_glb[IJ2_GLB_SLOT_BASE_LSB+:32] = SLOT_BASE;
    cfg_glb[IJ2_GLB_SLOT_LOG2_LSB+:5] = SLOT_LOG2;
    cfg_glb[IJ2_GLB_SLOT_COUNT_LSB+:8] = 4;
    cfg_glb[IJ2_GLB_ROI_OFF_LSB+:32] = ROI_OFF;
    clear_options();
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // tiles of the reference model only
    if ($value$plusargs("model=%s", model_file)) begin
      int fd;
      int count;
      string name;
      int w, h, levels;
      fd = $fopen(model_file, "r");
      if (fd == 0) $fatal(1, "cannot open %s", model_file);
      count = 0;
      model_tile = 1'b1;
      while (read_model_case(fd, name, w, h, levels)) begin
        run_tile(name, w, h, levels, count % 4, 1'b0, -1, $urandom_range(1, 70),
                 $urandom_range(0, 10));
        count++;
      end
      $fclose(fd);
      check(count > 0, $sformatf("no model tiles in %s", model_file));
      $display("tb_cstore: %0d model tiles", count);
    end else begin
      run_drawn_tiles(seed_tiles, options);
    end
    $display("tb_cstore: %0d write errors, %0d COEF_WERR events", u_mem.write_errs, events_werr);
    $display("tb_cstore: %0d RAM corrections counted, %0d SEG_UNC and %0d SUM_UNC events",
             cor_count, events_unc, events_sum);
    $display("tb_cstore: %0d voted copies flipped, %0d vote corrections counted", vote_flips,
             vote_cor_count);
    $display("tb_cstore: %0d blocks flagged after a voter lost its majority, %0d CST_VOTE events",
             spoiled, events_vote);
    check(cor_count == (upset_bits == 1 ? 1 : 0) + (col_bits == 1 ? 1 : 0),
          $sformatf("%0d RAM corrections counted", cor_count));
    check(events_unc == (upset_bits > 1 ? 1 : 0), $sformatf("%0d SEG_UNC events", events_unc));
    check(events_sum == (col_bits > 1 ? 1 : 0), $sformatf("%0d SUM_UNC events", events_sum));
    check(vote_cor_count == vote_flips, $sformatf("%0d vote corrections for %0d flips",
                                                  vote_cor_count, vote_flips));
    check(events_vote == spoiled && (spoil_from == 0) == (spoiled == 0),
          $sformatf("%0d CST_VOTE events for %0d flagged blocks", events_vote, spoiled));
    $display("tb_cstore: ROI modes none %0d, all %0d, map %0d; %0d bitmaps checked, %0d saturated",
             roi_modes[0], roi_modes[1], roi_modes[2], bitmap_checked, saturated);
    $display("tb_cstore: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  // directed tiles, then random ones
  task automatic run_drawn_tiles(int seed_tiles, bit options);
    // directed: whole tile, edge tiles, one-sample tile, omitted HH, write error
    run_tile("whole", 256, 256, 5, 0, 1'b0, -1, 70, 0);
    run_tile("tiny", 1, 1, 5, 1, 1'b0, -1, 4, 0);
    run_tile("narrow", 3, 130, 5, 2, 1'b0, -1, 3, 10);
    run_tile("omit", 200, 72, 2, 3, 1'b1, -1, 40, 0);
    run_tile("werr", 140, 70, 3, 0, 1'b0, 5, 64, 0);
    run_tile("onelevel", 256, 65, 1, 1, 1'b0, 2, 1, 0);
    reset_in_tile(5000);
    run_tile("after_reset", 90, 70, 2, 0, 1'b0, -1, 30, 0);

    // quantizer and ROI
    draw_options(1'b1, 1'b0, 0);
    run_tile("quantize", 256, 256, 5, 2, 1'b0, -1, 70, 0);
    draw_options(1'b0, 1'b1, 16);
    run_tile("roi_53", 230, 170, 3, 3, 1'b0, -1, 50, 5);
    draw_options(1'b1, 1'b1, 14);
    run_tile("roi_97", 256, 140, 5, 0, 1'b0, -1, 64, 0);
    draw_options(1'b0, 1'b1, 0);
    tile_shift = 16;
    rect_x0[0] = 0;
    rect_y0[0] = 0;
    rect_x1[0] = 30000;
    rect_y1[0] = 30000;
    run_tile("roi_all_top", 160, 100, 2, 1, 1'b1, 4, 40, 0);
    draw_options(1'b1, 1'b1, 12);
    run_tile("roi_tiny", 5, 3, 5, 2, 1'b0, -1, 3, 0);
    clear_options();

    // random tiles
    for (int index = 0; index < seed_tiles; index++) begin
      int w, h;
      w = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 8) : $urandom_range(9, 300);
      h = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 8) : $urandom_range(9, 200);
      if (options) draw_options($urandom_range(0, 1), $urandom_range(0, 3) != 0, 14);
      run_tile($sformatf("random%0d", index), w, h, $urandom_range(1, 5), $urandom_range(0, 3),
               $urandom_range(0, 1), ($urandom_range(0, 2) == 0) ? $urandom_range(0, 20) : -1,
               $urandom_range(1, 80), $urandom_range(0, 20));
    end
  endtask

endmodule
