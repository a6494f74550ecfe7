// Rate allocation unit checker

module ij2_pcrd_chk (
    input logic clk,
    input logic rst_n,
    input logic disp_ret_ready,
    input logic pcrd_tile_valid,
    input logic pcrd_tile_ready,
    input logic [46:0] pcrd_tile_data,
    input logic ev_valid,
    input logic ev_ready,
    input logic [63:0] ev_data,
    input logic mem_b_valid,
    input logic ret_eot,
    input logic [3:0] ret_out_count,
    input logic hull_tile,
    input logic [5:0] hull_out_count,
    input logic [5:0] alloc_out_count,
    input logic alloc_size_request,
    input logic stack_en,
    input logic stack_we,
    input logic [6:0] stack_addr,
    input logic summary_en,
    input logic summary_we,
    input logic [10:0] summary_addr,
    input logic [3:0] hist_en,
    input logic [3:0] hist_we,
    input logic [35:0] hist_addr,
    input logic [2:0] void_add
);

  // words of the SECDED RAMs written since reset
  bit stack_written[128];
  bit summary_written[2048];
  bit hist_written[4][512];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stack_written = '{default: 1'b0};
      summary_written = '{default: 1'b0};
      hist_written = '{default: '{default: 1'b0}};
    end else begin
      if (stack_en && stack_we) stack_written[stack_addr] = 1'b1;
      if (summary_en && summary_we) summary_written[summary_addr] = 1'b1;
      for (int ram = 0; ram < 4; ram++) begin
        if (hist_en[ram] && hist_we[ram]) hist_written[ram][hist_addr[ram*9+:9]] = 1'b1;
      end
    end
  end

  // no RAM word is read before it is written
  always @(posedge clk) begin
    if (rst_n) begin
      if (stack_en === 1'b1 && stack_we === 1'b0) begin
        a_stack_written :
        assert (stack_written[stack_addr])
        else $error("ij2_pcrd_chk: hull stack word %0d read before it was written", stack_addr);
      end
      if (summary_en === 1'b1 && summary_we === 1'b0) begin
        a_summary_written :
        assert (summary_written[summary_addr])
        else $error("ij2_pcrd_chk: block summary %0d read before it was written", summary_addr);
      end
      for (int ram = 0; ram < 4; ram++) begin
        if (hist_en[ram] === 1'b1 && hist_we[ram] === 1'b0) begin
          a_hist_written :
          assert (hist_written[ram][hist_addr[ram*9+:9]])
          else
            $error(
                "ij2_pcrd_chk: histogram RAM %0d word %0d read before it was written",
                ram,
                hist_addr[ram*9+:9]
            );
        end
      end
    end
  end

  // tile messages held until taken
  a_tile_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pcrd_tile_valid && !pcrd_tile_ready |=> pcrd_tile_valid && $stable(
      pcrd_tile_data
  ))
  else $error("ij2_pcrd_chk: tile message dropped or changed before it was taken");

  // events held until taken
  a_ev_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_valid && !ev_ready |=> ev_valid && $stable(
      ev_data
  ))
  else $error("ij2_pcrd_chk: event dropped or changed before it was taken");

  // a tile moves on only with every record and hull write answered
  a_eot_after_acks :
  assert property (@(posedge clk) disable iff (!rst_n) ret_eot |-> ret_out_count == 4'd0)
  else $error("ij2_pcrd_chk: tile end with %0d record writes unanswered", ret_out_count);

  a_tile_after_hull :
  assert property (@(posedge clk) disable iff (!rst_n) hull_tile |-> hull_out_count == 6'd0)
  else $error("ij2_pcrd_chk: tile queued with %0d hull writes unanswered", hull_out_count);

  // tier-2 sizes a tile only from records that are all in memory
  a_size_after_acks :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_size_request |-> alloc_out_count == 6'd0)
  else $error("ij2_pcrd_chk: sizing requested with %0d layer records unanswered", alloc_out_count);

  // never more than eight record bursts in flight
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) ret_out_count <= 4'd8)
  else $error("ij2_pcrd_chk: %0d record writes outstanding", ret_out_count);

  // The void list takes one block a cycle, because the memory answers one burst a cycle.
  a_void_one_add :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(void_add))
  else $error("ij2_pcrd_chk: void list adds %b in one cycle", void_add);

  // no ready while in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !disp_ret_ready)
  else $error("ij2_pcrd_chk: retirement accepted in reset");

endmodule

bind ij2_pcrd ij2_pcrd_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .disp_ret_ready(disp_ret_ready),
    .pcrd_tile_valid(pcrd_tile_valid),
    .pcrd_tile_ready(pcrd_tile_ready),
    .pcrd_tile_data(pcrd_tile_data),
    .ev_valid(ev_valid),
    .ev_ready(ev_ready),
    .ev_data(ev_data),
    .mem_b_valid(mem_b_valid),
    .ret_eot(u_ret.eot_ready),
    .ret_out_count(u_ret.out_count_q),
    .hull_tile(u_hull.tq_in_valid),
    .hull_out_count(u_hull.u_wr.wr_out_q),
    .alloc_out_count(u_alloc.u_run.u_pass.u_rec.wr_out_q),
    .alloc_size_request(u_alloc.pcrd_tile_valid && u_alloc.size_mode_q),
    .stack_en(u_hull.stack_en),
    .stack_we(u_hull.stack_we),
    .stack_addr(u_hull.stack_addr),
    .summary_en(u_alloc.u_run.u_pass.blk_en),
    .summary_we(u_alloc.u_run.u_pass.blk_we),
    .summary_addr(u_alloc.u_run.u_pass.blk_addr),
    .hist_en(u_alloc.u_run.u_hist.ram_en),
    .hist_we(u_alloc.u_run.u_hist.ram_we),
    .hist_addr(u_alloc.u_run.u_hist.ram_addr),
    .void_add(void_add)
);
