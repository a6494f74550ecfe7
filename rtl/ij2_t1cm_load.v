// Code-block coefficient loader

module ij2_t1cm_load (
    input wire clk,
    input wire rst_n,

    input wire        start,
    input wire        abort,
    input wire [31:0] base,
    input wire [ 6:0] width,
    input wire [ 6:0] height,
    input wire [ 1:0] roi_mode,
    input wire [31:0] roi_base,

    // external memory reads
    output wire         mem_ar_valid,
    input  wire         mem_ar_ready,
    output wire [ 31:0] mem_ar_addr,
    output wire [  3:0] mem_ar_len,
    input  wire         mem_r_valid,
    input  wire [127:0] mem_r_data,
    input  wire         mem_r_last,
    input  wire         mem_r_err,

    // block memory writes
    output wire         wr_en,
    output wire [  1:0] wr_row,
    output wire [  6:0] wr_addr,
    output wire [135:0] wr_data,

    output wire done,
    output wire rd_err,
    output wire idle,

    // a voted copy disagreed
    output wire vote_err
);

  `include "ij2_defs.vh"

  reg          busy_q;
  reg          issue_end_q;
  reg  [  5:0] iy_q;
  reg  [  2:0] ij_q;
  wire [  5:0] ry_q;
  reg  [  5:0] ry_d;
  wire [  2:0] rj_q;
  reg  [  2:0] rj_d;
  reg  [  9:0] pend_q;
  reg  [  3:0] owed_q;
  reg          err_q;
  reg          done_q;
  reg          ar_hold_q;
  wire         wr_en_q;
  wire [  1:0] wr_row_q;
  wire [  6:0] wr_addr_q;
  reg  [135:0] wr_data_q;
  reg          map_sent_q;
  wire         map_got_q;
  reg          map_got_d;
  reg  [127:0] map_q;

  wire [  3:0] beats_m1;
  wire [  6:0] rows_m1;
  wire [  2:0] last_beat;
  wire [  5:0] last_row;
  wire [ 31:0] row_addr;
  wire [  3:0] row_left;
  wire [  8:0] page_left;
  wire [  3:0] burst_len;
  wire         ar_fire;
  wire         stop;
  wire         row_end;
  wire         map_mode;
  wire         map_issue;
  wire         map_rx;
  wire [  7:0] roi_byte;

  // count beats per row and rows of the block
  assign beats_m1 = width[6:3] + {3'd0, width[2:0] != 3'd0} - 4'd1;
  assign rows_m1 = height - 7'd1;
  assign last_beat = beats_m1[2:0];
  assign last_row = rows_m1[5:0];

  // One burst per row, split where the row crosses a 4 KB page.
  assign row_addr = base + {18'd0, iy_q, 7'd0} + {25'd0, ij_q, 4'd0};
  assign row_left = {1'b0, last_beat} - {1'b0, ij_q} + 4'd1;
  assign page_left = 9'd256 - {1'b0, row_addr[11:4]};
  assign burst_len = ({5'd0, row_left} > page_left) ? page_left[3:0] : row_left;
  assign row_end = ({1'b0, ij_q} + burst_len > {1'b0, last_beat});

  // With a region map, one beat of the bitmap (two rows) goes ahead of every
  // pair of rows, so its bits are at hand when their coefficients arrive.
  assign map_mode = (roi_mode == IJ2_ROI_MAP);
  assign map_issue = map_mode & ~iy_q[0] & (ij_q == 3'd0) & ~map_sent_q;
  assign map_rx = map_mode & ~ry_q[0] & (rj_q == 3'd0) & ~map_got_q;

  assign stop = err_q | abort;

  // A request already offered stays up until it is taken.
  assign mem_ar_valid = busy_q & ~issue_end_q & (~stop | ar_hold_q);
  assign mem_ar_addr = map_issue ? roi_base + {22'd0, iy_q[5:1], 4'd0} : row_addr;
  assign mem_ar_len = map_issue ? 4'd0 : burst_len - 4'd1;
  assign ar_fire = mem_ar_valid & mem_ar_ready;

  // issue the row bursts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      issue_end_q <= 1'b0;
      iy_q <= 6'd0;
      ij_q <= 3'd0;
      map_sent_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start && !busy_q) begin
        busy_q <= 1'b1;
        issue_end_q <= 1'b0;
        iy_q <= 6'd0;
        ij_q <= 3'd0;
        map_sent_q <= 1'b0;
      end else if (busy_q) begin
        if (ar_fire && map_issue) begin
          map_sent_q <= 1'b1;
        end else if (ar_fire) begin
          if (row_end) begin
            ij_q <= 3'd0;
            iy_q <= iy_q + 6'd1;
            if (iy_q[0]) begin
              map_sent_q <= 1'b0;
            end
            if (iy_q == last_row) begin
              issue_end_q <= 1'b1;
            end
          end else begin
            ij_q <= ij_q + burst_len[2:0];
          end
        end
        if ((issue_end_q || stop) && pend_q == 10'd0 && owed_q == 4'd0 && !ar_fire) begin
          busy_q <= 1'b0;
          done_q <= ~abort;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_hold_q <= 1'b0;
    end else begin
      ar_hold_q <= mem_ar_valid & ~mem_ar_ready;
    end
  end

  // Count beats owed by memory. A granted burst is added a cycle late, so that mem_ar_ready,
  // which comes across the die from the arbiter, reaches only a register. No beat of a burst
  // can arrive in the cycle after its grant.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= 4'd0;
      pend_q <= 10'd0;
    end else begin
      owed_q <= ar_fire ? (map_issue ? 4'd1 : burst_len) : 4'd0;
      pend_q <= pend_q + {6'd0, owed_q} - {9'd0, mem_r_valid};
    end
  end

  // receive beats in request order
  always @(*) begin
    ry_d = ry_q;
    rj_d = rj_q;
    map_got_d = map_got_q;
    if (start && !busy_q) begin
      ry_d = 6'd0;
      rj_d = 3'd0;
      map_got_d = 1'b0;
    end else if (mem_r_valid) begin
      if (map_rx) begin
        map_got_d = 1'b1;
      end else if (rj_q == last_beat) begin
        rj_d = 3'd0;
        ry_d = ry_q + 6'd1;
        if (ry_q[0]) begin
          map_got_d = 1'b0;
        end
      end else begin
        rj_d = rj_q + 3'd1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= 1'b0;
    end else if (start && !busy_q) begin
      err_q <= 1'b0;
    end else if (mem_r_valid && mem_r_err) begin
      err_q <= 1'b1;
    end
  end

  // Vote the beat position and the block memory write, because a flip there stores the beat in
  // another word, which the code then takes as correct.
  wire [1:0] wr_row_d = mem_r_valid ? ry_q[1:0] : wr_row_q;
  wire [6:0] wr_addr_d = mem_r_valid ? {ry_q[5:2], rj_q} : wr_addr_q;

  ij2_vote_bit #(
      .WIDTH(6 + 3 + 1 + 1 + 2 + 7)
  ) u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .d({ry_d, rj_d, map_got_d, mem_r_valid & busy_q & ~abort & ~map_rx, wr_row_d, wr_addr_d}),
      .q({ry_q, rj_q, map_got_q, wr_en_q, wr_row_q, wr_addr_q}),
      .err(vote_err)
  );

  // attach the region bits of the eight samples to each beat
  assign roi_byte = map_mode ? map_q[{ry_q[0], rj_q, 3'd0}+:8] :
      ((roi_mode == IJ2_ROI_ALL) ? 8'hFF : 8'h00);

  always @(posedge clk) begin
    if (mem_r_valid && map_rx) begin
      map_q <= mem_r_data;
    end
    if (mem_r_valid) begin
      wr_data_q <= {roi_byte, mem_r_data};
    end
  end

  assign wr_en = wr_en_q;
  assign wr_row = wr_row_q;
  assign wr_addr = wr_addr_q;
  assign wr_data = wr_data_q;
  assign done = done_q;
  assign rd_err = err_q;
  assign idle = ~busy_q;

  // Bits this unit leaves unused, gathered for the linter.
  wire unused_inputs = &{1'b0, mem_r_last, beats_m1[3], rows_m1[6]};

endmodule
