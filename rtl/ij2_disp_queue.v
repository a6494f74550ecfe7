// Dispatcher queue with voted pointers

module ij2_disp_queue #(
    parameter WIDTH  = 8,
    parameter DEPTH  = 4,
    parameter VOTE_W = 0
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output wire             vote_err
);

  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = PTR_W + 1;
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH[COUNT_W-1:0];
  localparam PLAIN_W = WIDTH - VOTE_W;

  reg  [PLAIN_W-1:0] store_q [0:DEPTH-1];
  wire [  PTR_W-1:0] wr_ptr_q;
  wire [  PTR_W-1:0] rd_ptr_q;
  wire [COUNT_W-1:0] count_q;
  reg  [  PTR_W-1:0] wr_ptr_d;
  reg  [  PTR_W-1:0] rd_ptr_d;
  reg  [COUNT_W-1:0] count_d;
  wire               in_fire;
  wire               out_fire;
  wire               ptr_err;
  wire               live_q;

  // hold the ready low until the first edge after reset
  ij2_live u_live (
      .clk(clk),
      .rst_n(rst_n),
      .live(live_q)
  );

  // handshakes
  assign in_ready  = live_q & (count_q != COUNT_FULL);
  assign out_valid = (count_q != {COUNT_W{1'b0}});
  assign in_fire   = in_valid & in_ready;
  assign out_fire  = out_valid & out_ready;

  // step the pointers and the count
  always @* begin
    wr_ptr_d = in_fire ? wr_ptr_q + 1'b1 : wr_ptr_q;
    rd_ptr_d = out_fire ? rd_ptr_q + 1'b1 : rd_ptr_q;
    count_d  = count_q;
    if (in_fire && !out_fire) begin
      count_d = count_q + 1'b1;
    end else if (out_fire && !in_fire) begin
      count_d = count_q - 1'b1;
    end
  end

  ij2_vote_bit #(
      .WIDTH(2 * PTR_W + COUNT_W)
  ) u_ptr (
      .clk(clk),
      .rst_n(rst_n),
      .d({wr_ptr_d, rd_ptr_d, count_d}),
      .q({wr_ptr_q, rd_ptr_q, count_q}),
      .err(ptr_err)
  );

  // keep the entries
  always @(posedge clk) begin
    if (in_fire) begin
      store_q[wr_ptr_q] <= in_data[PLAIN_W-1:0];
    end
  end

  assign out_data[PLAIN_W-1:0] = store_q[rd_ptr_q];

  // Vote the top VOTE_W bits of every entry, which carry what orders a job. Each entry holds
  // itself through its own feedback, so a flipped copy is outvoted in the next cycle.
  generate
    if (VOTE_W > 0) begin : g_vote
      wire [DEPTH*VOTE_W-1:0] voted_q;
      reg  [DEPTH*VOTE_W-1:0] voted_d;
      reg  [      VOTE_W-1:0] voted_out;
      wire                    entry_err;
      integer entry;
      integer read_entry;

      always @* begin
        voted_d = voted_q;
        for (entry = 0; entry < DEPTH; entry = entry + 1) begin
          if (in_fire && wr_ptr_q == entry[PTR_W-1:0]) begin
            voted_d[entry*VOTE_W+:VOTE_W] = in_data[WIDTH-1:PLAIN_W];
          end
        end
      end

      always @* begin
        voted_out = {VOTE_W{1'b0}};
        for (read_entry = 0; read_entry < DEPTH; read_entry = read_entry + 1) begin
          if (rd_ptr_q == read_entry[PTR_W-1:0]) begin
            voted_out = voted_q[read_entry*VOTE_W+:VOTE_W];
          end
        end
      end

      ij2_vote_bit #(
          .WIDTH(DEPTH * VOTE_W)
      ) u_entry (
          .clk(clk),
          .rst_n(rst_n),
          .d(voted_d),
          .q(voted_q),
          .err(entry_err)
      );

      assign out_data[WIDTH-1:PLAIN_W] = voted_out;
      assign vote_err = ptr_err | entry_err;
    end else begin : g_plain
      assign vote_err = ptr_err;
    end
  endgenerate

endmodule
