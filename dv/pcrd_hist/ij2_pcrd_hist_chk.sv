// Rate allocation histogram checkers

module ij2_pcrd_bin_chk #(
    parameter TAG_W = 1
) (
    input wire clk,
    input wire rst_n,
    input wire advance,
    input wire in_valid,
    input wire out_valid,
    input wire out_first,
    input wire [10:0] out_bin,
    input wire [10:0] out_raw
);

  logic [10:0] last_bin_q;
  logic seen_q;

  // keep the bin of the last segment taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
    end else if (advance && out_valid) begin
      seen_q <= 1'b1;
      last_bin_q <= out_bin;
    end
  end

  // bins are -1 or 0..1023
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> !$isunknown({out_first, out_bin, out_raw}) &&
      (out_raw == 11'h7FF || out_raw < 11'd1024) && (out_bin == 11'h7FF || out_bin < 11'd1024))
  else $error("ij2_pcrd_bin_chk: bin out of range or unknown");

  // the prefix bin never exceeds the own bin
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> $signed(out_bin) <= $signed(out_raw))
  else $error("ij2_pcrd_bin_chk: prefix bin above the own bin");

  // prefix bins never grow along a block
  assert property (@(posedge clk) disable iff (!rst_n)
      advance && out_valid && !out_first && seen_q |-> $signed(out_bin) <= $signed(last_bin_q))
  else $error("ij2_pcrd_bin_chk: prefix bin grew inside a block");

  // a block starts with its own bin
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_first |-> out_bin == out_raw)
  else $error("ij2_pcrd_bin_chk: first prefix bin differs from the own bin");

  // nothing moves while advance is low
  assert property (@(posedge clk) disable iff (!rst_n)
      !advance |=> $stable({out_valid, out_first, out_bin, out_raw}))
  else $error("ij2_pcrd_bin_chk: output moved without advance");

endmodule

module ij2_pcrd_hist_chk (
    input wire clk,
    input wire rst_n,
    input wire hist_ready,
    input wire add_valid,
    input wire walk_go,
    input wire [2:0] walk_last,
    input wire walk_done,
    input wire [8*11-1:0] walk_keys,
    input wire [8*36-1:0] walk_rooms,
    input wire [8*36-1:0] walk_estimates
);

  localparam WALK_LIMIT = 1024 + 24;

  logic walking_q;
  logic results_q;
  logic [2:0] last_q;
  int walk_cycles_q;

  // follow the walk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking_q <= 1'b0;
      results_q <= 1'b0;
      walk_cycles_q <= 0;
    end else begin
      if (walk_go && hist_ready) begin
        walking_q <= 1'b1;
        results_q <= 1'b0;
        last_q <= walk_last;
        walk_cycles_q <= 0;
      end else if (walk_done) begin
        walking_q <= 1'b0;
        results_q <= 1'b1;
      end else if (walking_q) begin
        walk_cycles_q <= walk_cycles_q + 1;
      end
    end
  end

  // adds and walks start only when the histogram is ready
  assert property (@(posedge clk) disable iff (!rst_n) add_valid |-> hist_ready)
  else $error("ij2_pcrd_hist_chk: add while the histogram is not ready");
  assert property (@(posedge clk) disable iff (!rst_n) walk_go |-> hist_ready)
  else $error("ij2_pcrd_hist_chk: walk_go while the histogram is not ready");

  // walk_done is one pulse per walk_go, within the walk's length
  assert property (@(posedge clk) disable iff (!rst_n) walk_done |-> walking_q)
  else $error("ij2_pcrd_hist_chk: walk_done without walk_go");
  assert property (@(posedge clk) disable iff (!rst_n) walk_done |=> !walk_done)
  else $error("ij2_pcrd_hist_chk: walk_done longer than one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) walking_q |-> walk_cycles_q < WALK_LIMIT)
  else $error("ij2_pcrd_hist_chk: walk longer than %0d cycles", WALK_LIMIT);
  assert property (@(posedge clk) disable iff (!rst_n) walking_q && !walk_done |-> !hist_ready)
  else $error("ij2_pcrd_hist_chk: ready during a walk");
  assert property (@(posedge clk) disable iff (!rst_n) walk_done |-> hist_ready)
  else $error("ij2_pcrd_hist_chk: histogram not clear at walk_done");

  // keys fall with the layer, rooms are never negative, unused layers stay empty
  always @(posedge clk) begin
    if (rst_n && walk_done) begin
      for (int layer = 0; layer < 8; layer++) begin
        automatic logic [10:0] key = walk_keys[layer*11+:11];
        automatic logic [35:0] room = walk_rooms[layer*36+:36];
        assert (key <= 11'd1024)
        else $error("ij2_pcrd_hist_chk: layer %0d key %0d above 1024", layer, key);
        assert (!room[35])
        else $error("ij2_pcrd_hist_chk: layer %0d room negative", layer);
        if (layer > 0 && layer <= last_q) begin
          assert (key <= walk_keys[(layer-1)*11+:11])
          else $error("ij2_pcrd_hist_chk: layer %0d key %0d above the key of layer %0d", layer,
                      key, layer - 1);
        end
        if (layer > last_q) begin
          assert (key == 11'd1024 && room == '0)
          else $error("ij2_pcrd_hist_chk: layer %0d above the last one has key %0d", layer, key);
        end
      end
    end
  end

  // results hold until the next walk
  assert property (@(posedge clk) disable iff (!rst_n)
      results_q && !walk_go |=> $stable({walk_keys, walk_rooms, walk_estimates}))
  else $error("ij2_pcrd_hist_chk: results changed before the next walk_go");

endmodule
