// Reallocation probe

module ij2_tb_probe_realloc
  import ij2_tb_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       pcrd_tile_valid,
    input logic                       pcrd_tile_ready,
    input logic [     IJ2_TMSG_W-1:0] pcrd_tile_data,
    input logic                       cs_realloc_valid,
    input logic                       cs_realloc_ready,
    input logic                       t2_tile_valid,
    input logic                       t2_tile_ready,
    input logic                       t2_replay_valid,
    input logic [IJ2_DESC_SLOT_W-1:0] t2_replay_slot
);
  bit waiting;
  int requests = 0;
  int taken_slots[$];

  // Count the emit messages taken from rate control between the first reallocation request of a
  // tile and the replay that ends it; the messages of other tiles among them were parked
  always @(posedge clk) begin
    if (!rst_n) begin
      waiting = 0;
      taken_slots.delete();
    end else begin
      if (cs_realloc_valid && cs_realloc_ready) begin
        if (!waiting) taken_slots.delete();
        waiting = 1;
        requests++;
      end
      if (waiting && pcrd_tile_valid && pcrd_tile_ready &&
          pcrd_tile_data[IJ2_TMSG_MODE_LSB] == IJ2_TMSG_EMIT)
        taken_slots.push_back(int'(pcrd_tile_data[IJ2_TMSG_SLOT_LSB+:8]));
      if (waiting && t2_tile_valid && t2_tile_ready && t2_replay_valid) begin
        int others;
        others = 0;
        foreach (taken_slots[index]) if (taken_slots[index] != int'(t2_replay_slot)) others++;
        $display("TB realloc slot %0d: %0d requests, %0d emit messages of other tiles parked",
                 t2_replay_slot, requests, others);
        waiting = 0;
        requests = 0;
      end
    end
  end
endmodule

bind ij2_cs ij2_tb_probe_realloc u_tb_realloc (
    .clk(clk),
    .rst_n(rst_n),
    .pcrd_tile_valid(pcrd_tile_valid),
    .pcrd_tile_ready(pcrd_tile_ready),
    .pcrd_tile_data(pcrd_tile_data),
    .cs_realloc_valid(cs_realloc_valid),
    .cs_realloc_ready(cs_realloc_ready),
    .t2_tile_valid(t2_tile_valid),
    .t2_tile_ready(t2_tile_ready),
    .t2_replay_valid(t2_replay_valid),
    .t2_replay_slot(t2_replay_slot)
);
