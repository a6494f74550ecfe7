// Synchronous FIFO with voted words

module ij2_fifo_vote #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   in_valid,
    output wire                   in_ready,
    input  wire [      WIDTH-1:0] in_data,
    output wire                   out_valid,
    input  wire                   out_ready,
    output wire [      WIDTH-1:0] out_data,
    output wire [$clog2(DEPTH):0] count,
    output wire                   err_cor
);

  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = PTR_W + 1;
  localparam STATE_W = DEPTH * WIDTH + 2 * PTR_W + COUNT_W;
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH[COUNT_W-1:0];

  reg  [DEPTH*WIDTH-1:0] store_d;
  wire [DEPTH*WIDTH-1:0] store_q;
  reg  [      PTR_W-1:0] wr_ptr_d;
  reg  [      PTR_W-1:0] rd_ptr_d;
  reg  [    COUNT_W-1:0] count_d;
  wire [      PTR_W-1:0] wr_ptr_q;
  wire [      PTR_W-1:0] rd_ptr_q;
  wire [    COUNT_W-1:0] count_q;
  reg  [      WIDTH-1:0] head;
  wire                   live_q;
  wire                   in_fire;
  wire                   out_fire;
  integer                entry;

  // hold the input ready low in reset
  ij2_live u_live (
      .clk  (clk),
      .rst_n(rst_n),
      .live (live_q)
  );

  // handshakes
  assign in_ready  = live_q & (count_q != COUNT_FULL);
  assign out_valid = (count_q != {COUNT_W{1'b0}});
  assign in_fire   = in_valid & in_ready;
  assign out_fire  = out_valid & out_ready;

  // step the words, pointers and occupancy
  always @* begin
    store_d  = store_q;
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    count_d  = count_q;
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (in_fire && wr_ptr_q == entry[PTR_W-1:0]) begin
        store_d[entry*WIDTH+:WIDTH] = in_data;
      end
    end
    if (in_fire) begin
      wr_ptr_d = wr_ptr_q + 1'b1;
    end
    if (out_fire) begin
      rd_ptr_d = rd_ptr_q + 1'b1;
    end
    if (in_fire && !out_fire) begin
      count_d = count_q + 1'b1;
    end else if (out_fire && !in_fire) begin
      count_d = count_q - 1'b1;
    end
  end

  // Every copy reloads from the majority each cycle, so flips confined to one copy of a word,
  // a pointer or the count are outvoted at the next edge.
  ij2_vote_bit #(
      .WIDTH(STATE_W)
  ) u_state (
      .clk(clk),
      .rst_n(rst_n),
      .d({store_d, wr_ptr_d, rd_ptr_d, count_d}),
      .q({store_q, wr_ptr_q, rd_ptr_q, count_q}),
      .err(err_cor)
  );

  // select the oldest word
  always @* begin
    head = {WIDTH{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (rd_ptr_q == entry[PTR_W-1:0]) begin
        head = store_q[entry*WIDTH+:WIDTH];
      end
    end
  end

  assign out_data = head;
  assign count = count_q;

endmodule
