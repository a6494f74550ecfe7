// Staging burst issue

`include "ij2_widths.vh"

module ij2_pix_issue (
    input wire clk,
    input wire rst_n,
    input wire [`IJ2_ADDR_W-1:0] stage_base,
    input wire [`IJ2_STAGE_LOG2_W-1:0] stage_log2,

    // beats queued and rows opened per band
    input wire [`IJ2_NBAND-1:0] beat_push,
    input wire [`IJ2_NBAND-1:0] rowq_out_valid,
    output wire [`IJ2_NBAND-1:0] rowq_out_ready,
    input wire [`IJ2_NBAND*(`IJ2_STAGE_BUF_W+`IJ2_ROW_BEATS_W)-1:0] rowq_out_data,

    // bursts to the memory port and the W queue
    output wire mem_aw_valid,
    input wire mem_aw_ready,
    output wire [`IJ2_ADDR_W-1:0] mem_aw_addr,
    output wire [`IJ2_LEN_W-1:0] mem_aw_len,
    output wire [`IJ2_BAND_W-1:0] aw_band,
    output wire [`IJ2_STAGE_BUF_W-1:0] aw_buf,
    output wire aw_end,
    input wire [`IJ2_STAGE_WQ_COUNT_W-1:0] wq_count,
    input wire b_fire,
    output wire vote_err
);

  `include "ij2_defs.vh"

  localparam ROWQ_W = IJ2_STAGE_BUF_W + IJ2_ROW_BEATS_W;
  localparam [4:0] MAX_OUTSTANDING = 5'd16;

  wire [IJ2_NBAND-1:0] active_q;
  reg [IJ2_NBAND-1:0] active_d;
  wire [IJ2_NBAND*32-1:0] addr_q;
  reg [IJ2_NBAND*32-1:0] addr_d;
  wire [IJ2_NBAND*23-1:0] rem_q;
  reg [IJ2_NBAND*23-1:0] rem_d;
  wire [IJ2_NBAND*5-1:0] len_q;
  reg [IJ2_NBAND*5-1:0] len_d;
  wire [IJ2_NBAND-1:0] len_ok_q;
  reg [IJ2_NBAND-1:0] len_ok_d;
  wire [IJ2_NBAND*6-1:0] avail_q;
  reg [IJ2_NBAND*6-1:0] avail_d;
  wire [1:0] rr_q;
  reg [1:0] rr_d;
  wire [4:0] outstanding_q;
  reg [4:0] outstanding_d;
  wire [IJ2_NBAND*2-1:0] issue_buf_q;
  reg [IJ2_NBAND*2-1:0] issue_buf_d;

  wire aw_valid_q;
  reg aw_valid_d;
  wire [IJ2_ADDR_W-1:0] aw_addr_q;
  reg [IJ2_ADDR_W-1:0] aw_addr_d;
  wire [IJ2_LEN_W-1:0] aw_len_q;
  reg [IJ2_LEN_W-1:0] aw_len_d;
  wire [1:0] aw_band_q;
  reg [1:0] aw_band_d;
  wire [1:0] aw_buf_q;
  reg [1:0] aw_buf_d;
  wire aw_end_q;
  reg aw_end_d;

  reg [IJ2_NBAND-1:0] candidate;
  reg issue_found;
  reg [1:0] issue_band;
  reg [1:0] scan_band;
  wire issue_room;
  wire issue;
  integer step;

  // pick a band whose next burst is fully buffered, round robin
  always @* begin
    for (step = 0; step < IJ2_NBAND; step = step + 1) begin
      candidate[step] = active_q[step] & len_ok_q[step] &
          (avail_q[step*6+:6] >= {1'b0, len_q[step*5+:5]});
    end
    issue_found = 1'b0;
    issue_band  = 2'd0;
    for (step = IJ2_NBAND - 1; step >= 0; step = step - 1) begin
      scan_band = rr_q + step[1:0];
      if (candidate[scan_band]) begin
        issue_found = 1'b1;
        issue_band  = scan_band;
      end
    end
  end

  // The W queue is filled at the AW handshake, so an issue needs room for
  // the burst still waiting in the AW register as well.
  assign issue_room = (~aw_valid_q | mem_aw_ready) & (wq_count + {2'd0, aw_valid_q} < 3'd3) &
      (outstanding_q != MAX_OUTSTANDING);
  assign issue = issue_found & issue_room;

  // issue bursts and walk the addresses
  always @(*) begin : p_issue
    integer b;
    reg [31:0] row_base;
    reg [8:0] to_boundary;
    reg [22:0] limit;
    row_base = 32'd0;
    to_boundary = 9'd0;
    limit = 23'd0;
    active_d = active_q;
    addr_d = addr_q;
    rem_d = rem_q;
    len_d = len_q;
    len_ok_d = len_ok_q;
    avail_d = avail_q;
    rr_d = rr_q;
    aw_valid_d = aw_valid_q;
    aw_addr_d = aw_addr_q;
    aw_len_d = aw_len_q;
    aw_band_d = aw_band_q;
    aw_buf_d = aw_buf_q;
    aw_end_d = aw_end_q;
    if (mem_aw_ready) begin
      aw_valid_d = 1'b0;
    end
    if (issue) begin
      aw_valid_d = 1'b1;
      aw_addr_d = addr_q[issue_band*32+:32];
      aw_len_d = len_q[issue_band*5+:4] - 4'd1;
      aw_band_d = issue_band;
      aw_buf_d = issue_buf_q[issue_band*2+:2];
      aw_end_d = (rem_q[issue_band*23+:23] == {18'd0, len_q[issue_band*5+:5]});
      rr_d = issue_band + 2'd1;
    end
    for (b = 0; b < IJ2_NBAND; b = b + 1) begin
      avail_d[b*6+:6] = avail_q[b*6+:6] + {5'd0, beat_push[b]} -
          ((issue && issue_band == b[1:0]) ? {1'b0, len_q[b*5+:5]} : 6'd0);
      if (rowq_out_ready[b]) begin
        row_base = ({30'd0, rowq_out_data[b*ROWQ_W+23+:2]} + 3 * b) << stage_log2;
        addr_d[b*32+:32] = stage_base + row_base;
        rem_d[b*23+:23] = rowq_out_data[b*ROWQ_W+:23];
        active_d[b] = 1'b1;
        len_ok_d[b] = 1'b0;
      end else if (issue && issue_band == b[1:0]) begin
        addr_d[b*32+:32] = addr_q[b*32+:32] + {23'd0, len_q[b*5+:5], 4'd0};
        rem_d[b*23+:23] = rem_q[b*23+:23] - {18'd0, len_q[b*5+:5]};
        len_ok_d[b] = 1'b0;
        if (rem_q[b*23+:23] == {18'd0, len_q[b*5+:5]}) begin
          active_d[b] = 1'b0;
        end
      end else if (active_q[b] && !len_ok_q[b]) begin
        to_boundary = 9'd256 - {1'b0, addr_q[b*32+4+:8]};
        limit = (to_boundary < 9'd16) ? {14'd0, to_boundary} : 23'd16;
        len_d[b*5+:5] = (rem_q[b*23+:23] < limit) ? rem_q[b*23+:5] : limit[4:0];
        len_ok_d[b] = 1'b1;
      end
    end
  end

  localparam ISSUE_W = IJ2_NBAND * (1 + 32 + 23 + 5 + 1 + 6) + IJ2_ADDR_W + IJ2_LEN_W + 8;
  wire issue_err;

  ij2_vote_bit #(
      .WIDTH(ISSUE_W),
      .RESET_VALUE({
        {IJ2_NBAND{1'b0}},
        {IJ2_NBAND * 32{1'b0}},
        {IJ2_NBAND * 23{1'b0}},
        {IJ2_NBAND * 5{1'b0}},
        {IJ2_NBAND{1'b0}},
        {IJ2_NBAND * 6{1'b0}},
        2'd0,
        1'b0,
        {IJ2_ADDR_W{1'b0}},
        {IJ2_LEN_W{1'b0}},
        2'd0,
        2'd0,
        1'b0
      })
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .d({
        active_d,
        addr_d,
        rem_d,
        len_d,
        len_ok_d,
        avail_d,
        rr_d,
        aw_valid_d,
        aw_addr_d,
        aw_len_d,
        aw_band_d,
        aw_buf_d,
        aw_end_d
      }),
      .q({
        active_q,
        addr_q,
        rem_q,
        len_q,
        len_ok_q,
        avail_q,
        rr_q,
        aw_valid_q,
        aw_addr_q,
        aw_len_q,
        aw_band_q,
        aw_buf_q,
        aw_end_q
      }),
      .err(issue_err)
  );

  assign mem_aw_valid = aw_valid_q;
  assign mem_aw_addr  = aw_addr_q;
  assign mem_aw_len   = aw_len_q;

  // count bursts in flight
  always @(*) begin
    outstanding_d = outstanding_q;
    outstanding_d = outstanding_q + {4'd0, issue} - {4'd0, b_fire};
  end

  localparam OUTSTANDING_W = 5;
  wire outstanding_err;

  ij2_vote_bit #(
      .WIDTH(OUTSTANDING_W),
      .RESET_VALUE({5'd0})
  ) u_outstanding (
      .clk(clk),
      .rst_n(rst_n),
      .d({outstanding_d}),
      .q({outstanding_q}),
      .err(outstanding_err)
  );

  // remember the buffer of each band's active row
  always @(*) begin : p_buf
    integer b;
    issue_buf_d = issue_buf_q;
    for (b = 0; b < IJ2_NBAND; b = b + 1) begin
      if (rowq_out_ready[b]) begin
        issue_buf_d[b*2+:2] = rowq_out_data[b*ROWQ_W+23+:2];
      end
    end
  end

  localparam ISSUE_BUF_W = (IJ2_NBAND * 2);
  wire issue_buf_err;

  ij2_vote_bit #(
      .WIDTH(ISSUE_BUF_W),
      .RESET_VALUE({{IJ2_NBAND * 2{1'b0}}})
  ) u_row_buf (
      .clk(clk),
      .rst_n(rst_n),
      .d({issue_buf_d}),
      .q({issue_buf_q}),
      .err(issue_buf_err)
  );

  assign rowq_out_ready = ~active_q & rowq_out_valid;
  assign aw_band = aw_band_q;
  assign aw_buf = aw_buf_q;
  assign aw_end = aw_end_q;
  assign vote_err = issue_err | outstanding_err | issue_buf_err;

endmodule
