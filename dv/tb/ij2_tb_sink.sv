// Downlink sink for the codestream output

module ij2_tb_sink (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [63:0] tdata,
    input  logic [ 7:0] tkeep,
    input  logic        tlast,
    input  logic [ 1:0] tdest,
    input  logic        tvalid,
    output logic        tready
);
  import ij2_tb_pkg::*;

  ij2_tb_rng rng = new(77);

  // run-time settings
  int busy_pct = 30;
  string out_dir = ".";

  // reassembly state per band
  byte unsigned transfer[4][$];
  byte unsigned stream[4][$];
  bit open_stream[4] = '{0, 0, 0, 0};
  int unsigned image_width[4];
  int unsigned image_height[4];
  int unsigned tile_width[4];
  int unsigned tile_height[4];
  int unsigned layers[4];
  int budgets_checked = 0;
  rate_list_t stream_rate[4];

  // results for the sequence
  int streams_done[4] = '{0, 0, 0, 0};
  int streams_total = 0;
  int transfers = 0;
  int partial_dropped = 0;
  longint beats = 0;
  longint last_beat_cycle = 0;
  longint cycle = 0;

  function void reseed(int unsigned seed);
    rng = new(seed + 77);
  endfunction

  // Drive ready with the configured share of busy cycles
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tready <= 1'b0;
    else tready <= !rng.percent(busy_pct);
  end

  always @(posedge clk) cycle++;

  // Drop half-received streams when the block is reset
  always @(negedge rst_n) begin
    for (int band = 0; band < 4; band++) begin
      if (open_stream[band] || transfer[band].size() != 0) begin
        partial_dropped++;
        note("sink", $sformatf("band %0d: partial codestream of %0d bytes dropped by reset", band,
                               stream[band].size() + transfer[band].size()));
      end
      open_stream[band] = 0;
      stream[band].delete();
      transfer[band].delete();
    end
  end

  function bit keep_ok(logic [7:0] keep);
    for (int lane = 0; lane < 8; lane++) begin
      if (lane > 0 && keep[lane] && !keep[lane-1]) return 0;
    end
    return keep != 8'd0;
  endfunction

  // Write one finished codestream as hex text, one byte per line
  function void write_stream(int band);
    string name;
    int fd;
    name = $sformatf("%s/cs_b%0d_%0d.hex", out_dir, band, streams_done[band]);
    fd = $fopen(name, "w");
    if (fd == 0) begin
      fail("sink", {"cannot open ", name});
      return;
    end
    for (int i = 0; i < stream[band].size(); i++) $fdisplay(fd, "%02x", stream[band][i]);
    $fclose(fd);
    note("sink", $sformatf("band %0d: codestream %0d, %0d bytes, %s", band, streams_done[band],
                           stream[band].size(), name));
    streams_done[band]++;
    streams_total++;
  endfunction

  // Read a big-endian field of a transfer
  function automatic int unsigned field(int band, int at, int bytes);
    int unsigned value;
    value = 0;
    for (int i = 0; i < bytes; i++) value = value << 8 | transfer[band][at+i];
    return value;
  endfunction

  // Check a tile-part against the budget of the last layer, which covers it from SOT to its last
  // packet (Psot). Tile and layer sizes come from the stream's own SIZ and COD.
  function void check_budget(int band);
    int at;
    int unsigned tile;
    int unsigned psot;
    int unsigned across;
    int unsigned width;
    int unsigned height;
    int unsigned budget;
    longint area;
    at = 0;
    if (transfer[band].size() >= 2 && transfer[band][0] == 8'hFF && transfer[band][1] == 8'h4F) begin
      at = 2;
      while (at + 4 <= transfer[band].size() && !(transfer[band][at] == 8'hFF && transfer[band][at+1] == 8'h90)) begin
        if (transfer[band][at+1] == 8'h51) begin
          image_width[band] = field(band, at + 6, 4);
          image_height[band] = field(band, at + 10, 4);
          tile_width[band] = field(band, at + 22, 4);
          tile_height[band] = field(band, at + 26, 4);
        end
        if (transfer[band][at+1] == 8'h52) layers[band] = field(band, at + 6, 2);
        at += 2 + field(band, at + 2, 2);
      end
    end
    if (at + 10 > transfer[band].size() || transfer[band][at] != 8'hFF || transfer[band][at+1] != 8'h90) return;
    if (layers[band] == 0 || tile_width[band] == 0 || stream_rate[band][layers[band]-1] == 0) return;
    tile = field(band, at + 4, 2);
    psot = field(band, at + 6, 4);
    across = (image_width[band] + tile_width[band] - 1) / tile_width[band];
    width = image_width[band] - (tile % across) * tile_width[band];
    height = image_height[band] - (tile / across) * tile_height[band];
    if (width > tile_width[band]) width = tile_width[band];
    if (height > tile_height[band]) height = tile_height[band];
    area = longint'(width) * height;
    budget = int'(area * stream_rate[band][layers[band]-1] / 2048);
    budgets_checked++;
    if (psot > budget)
      fail("budget", $sformatf("band %0d tile %0d: Psot %0d over the budget of %0d bytes", band, tile, psot, budget));
  endfunction

  // Close a transfer: SOC opens a codestream and EOC ends it
  function void end_transfer(int band);
    int size;
    frame_rate_t next_rates;
    size = transfer[band].size();
    transfers++;
    if (!open_stream[band]) begin
      if (size < 2 || transfer[band][0] != 8'hFF || transfer[band][1] != 8'h4F) begin
        fail("sink", $sformatf("band %0d: transfer of %0d bytes outside a codestream", band, size));
        transfer[band].delete();
        return;
      end
      open_stream[band] = 1;

      // Take the rates of the frame this codestream belongs to, since the host may already have
      // programmed the next frame's
      if (frame_rates[band].size() > 0) begin
        next_rates = frame_rates[band].pop_front();
        stream_rate[band] = next_rates.rate;
      end else begin
        stream_rate[band] = '{default: 0};
      end
    end else if (size >= 2 && transfer[band][0] == 8'hFF && transfer[band][1] == 8'h4F) begin
      fail("sink", $sformatf("band %0d: SOC inside an open codestream", band));
    end
    check_budget(band);
    for (int i = 0; i < size; i++) stream[band].push_back(transfer[band][i]);
    if (size >= 2 && transfer[band][size-2] == 8'hFF && transfer[band][size-1] == 8'hD9) begin
      write_stream(band);
      stream[band].delete();
      open_stream[band] = 0;
    end
    transfer[band].delete();
  endfunction

  // Take beats; only the last beat of a transfer may be partial
  always @(posedge clk) begin
    if (rst_n && tvalid && tready) begin
      int band;
      band = tdest;
      beats++;
      last_beat_cycle = cycle;
      if ($isunknown({tdata & {{8{tkeep[7]}}, {8{tkeep[6]}}, {8{tkeep[5]}}, {8{tkeep[4]}},
                              {8{tkeep[3]}}, {8{tkeep[2]}}, {8{tkeep[1]}}, {8{tkeep[0]}}},
                      tkeep, tlast, tdest}))
        fail("sink", "unknown bits in a transfer beat");
      if (!keep_ok(tkeep)) fail("sink", $sformatf("tkeep %02x is not contiguous from lane 0", tkeep));
      if (tkeep != 8'hFF && !tlast) fail("sink", $sformatf("partial beat (tkeep %02x) before tlast", tkeep));
      for (int lane = 0; lane < 8; lane++) if (tkeep[lane]) transfer[band].push_back(tdata[8*lane+:8]);
      if (tlast) end_transfer(band);
    end
  end

  // Report a stream that never closed
  function void final_check();
    for (int band = 0; band < 4; band++) begin
      if (open_stream[band] || transfer[band].size() != 0)
        fail("sink", $sformatf("band %0d: codestream left open with %0d bytes", band,
                               stream[band].size() + transfer[band].size()));
    end
  endfunction
endmodule
