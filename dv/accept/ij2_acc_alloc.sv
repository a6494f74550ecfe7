// Allocation time probe

module ij2_acc_alloc
  import ij2_tb_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  disp_ret_valid,
    input logic                  disp_ret_ready,
    input logic [ IJ2_RET_W-1:0] disp_ret_data,
    input logic                  pcrd_tile_valid,
    input logic                  pcrd_tile_ready,
    input logic [IJ2_TMSG_W-1:0] pcrd_tile_data
);
  longint cycle = 0;
  longint tile_end[256];
  longint first_size[256];
  longint held[256];
  int sizing_runs[256];

  // Time each tile from its end-of-tile token to its emitted tile message, by slot
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (disp_ret_valid && disp_ret_ready && disp_ret_data[IJ2_DESC_KIND_LSB] == IJ2_KIND_EOT) begin
        int slot;
        slot = int'(disp_ret_data[IJ2_DESC_SLOT_LSB+:IJ2_DESC_SLOT_W]);
        tile_end[slot] = cycle;
        first_size[slot] = 0;
        held[slot] = 0;
        sizing_runs[slot] = 0;
      end

      // Count the cycles in which tier-2 does not take a tile message
      if (pcrd_tile_valid && !pcrd_tile_ready) held[int'(pcrd_tile_data[IJ2_TMSG_SLOT_LSB+:8])]++;

      if (pcrd_tile_valid && pcrd_tile_ready) begin
        int slot;
        slot = int'(pcrd_tile_data[IJ2_TMSG_SLOT_LSB+:8]);
        if (pcrd_tile_data[IJ2_TMSG_MODE_LSB] == IJ2_TMSG_SIZE) begin
          if (sizing_runs[slot] == 0) first_size[slot] = cycle;
          sizing_runs[slot]++;
        end else
          $display("ACC alloc band %0d tile %0d slot %0d cycles %0d sizing %0d at %0d first_size %0d held %0d",
                   pcrd_tile_data[IJ2_TMSG_BAND_LSB+:2], pcrd_tile_data[IJ2_TMSG_TILE_LSB+:12], slot,
                   cycle - tile_end[slot], sizing_runs[slot], cycle, first_size[slot], held[slot]);
      end
    end
  end
endmodule

bind ij2_pcrd ij2_acc_alloc u_acc_alloc (
    .clk(clk),
    .rst_n(rst_n),
    .disp_ret_valid(disp_ret_valid),
    .disp_ret_ready(disp_ret_ready),
    .disp_ret_data(disp_ret_data),
    .pcrd_tile_valid(pcrd_tile_valid),
    .pcrd_tile_ready(pcrd_tile_ready),
    .pcrd_tile_data(pcrd_tile_data)
);
