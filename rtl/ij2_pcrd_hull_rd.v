// Hull builder pass record reads

`include "ij2_widths.vh"

module ij2_pcrd_hull_rd (
    input wire clk,
    input wire rst_n,

    // block
    input wire start,
    input wire [`IJ2_ADDR_W-1:0] start_addr,
    input wire [`IJ2_RES_NPASS_W-1:0] npass,
    output wire idle,

    // records to the sequencer: error, CRC, distortion, length
    output wire rec_valid,
    input wire rec_ready,
    output wire [`IJ2_PCRD_PREC_W-1:0] rec_data,

    // memory reads
    output wire mem_ar_valid,
    input wire mem_ar_ready,
    output wire [`IJ2_ADDR_W-1:0] mem_ar_addr,
    output wire [`IJ2_LEN_W-1:0] mem_ar_len,
    input wire mem_r_valid,
    input wire [`IJ2_DATA_W-1:0] mem_r_data,
    input wire mem_r_last,
    input wire mem_r_err,

    output wire vote_err,
    output wire queue_cor,
    output wire queue_unc
);

  `include "ij2_defs.vh"

  localparam LEN_W = IJ2_RES_LEN_W;
  localparam PASS_W = IJ2_RES_NPASS_W;
  localparam RQ_DEPTH = 16;

  wire [PASS_W:0] rd_left_q;
  reg [PASS_W:0] rd_left_d;
  reg [IJ2_ADDR_W-1:0] rd_addr_q;
  wire [5:0] rd_flight_q;
  reg [5:0] rd_flight_d;
  wire [8:0] rd_to_page;
  wire [4:0] rd_burst;
  wire rd_room;
  wire ar_fire;
  wire rq_in_ready;
  wire [$clog2(RQ_DEPTH):0] rq_count;

  // only with room for every beat
  assign rd_to_page = 9'd256 - {1'b0, rd_addr_q[11:4]};
  assign rd_burst = ({1'b0, rd_left_q} < 9'd16 && {1'b0, rd_left_q} <= rd_to_page) ?
      rd_left_q[4:0] : ((rd_to_page < 9'd16) ? rd_to_page[4:0] : 5'd16);
  assign rd_room = ({1'b0, rq_count} + rd_flight_q + {1'b0, rd_burst} <= RQ_DEPTH);
  assign mem_ar_valid = (rd_left_q != 0) && rd_room;
  assign mem_ar_addr = rd_addr_q;
  assign mem_ar_len = rd_burst[3:0] - 4'd1;
  assign ar_fire = mem_ar_valid & mem_ar_ready;
  assign idle = (rd_left_q == 0) && (rd_flight_q == 6'd0) && !rec_valid;

  // vote the read counters
  ij2_vote_bit #(
      .WIDTH((PASS_W + 1) + 6)
  ) u_read_vote (
      .clk(clk),
      .rst_n(rst_n),
      .d({rd_left_d, rd_flight_d}),
      .q({rd_left_q, rd_flight_q}),
      .err(vote_err)
  );

  // step the read counters
  always @(*) begin
    rd_left_d = rd_left_q;
    rd_flight_d = rd_flight_q;
    if (start) begin
      rd_left_d = {1'b0, npass};
    end else if (ar_fire) begin
      rd_left_d = rd_left_q - {{(PASS_W - 4) {1'b0}}, rd_burst};
    end
    if (ar_fire && !mem_r_valid) begin
      rd_flight_d = rd_flight_q + {1'b0, rd_burst};
    end else if (ar_fire) begin
      rd_flight_d = rd_flight_q + {1'b0, rd_burst} - 6'd1;
    end else if (mem_r_valid) begin
      rd_flight_d = rd_flight_q - 6'd1;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      rd_addr_q <= start_addr;
    end else if (ar_fire) begin
      rd_addr_q <= rd_addr_q + {23'd0, rd_burst, 4'd0};
    end
  end

  // queue error pulses
  wire [0:0] fifo_cor;
  wire [0:0] fifo_unc;

  ij2_fifo #(
      .WIDTH(IJ2_PCRD_PREC_W),
      .DEPTH(RQ_DEPTH)
  ) u_pass_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(mem_r_valid),
      .in_ready(rq_in_ready),
      .in_data({mem_r_err, mem_r_data[95:64], mem_r_data[63:32], mem_r_data[LEN_W-1:0]}),
      .out_valid(rec_valid),
      .out_ready(rec_ready),
      .out_data(rec_data),
      .count(rq_count),
      .err_cor(fifo_cor[0]),
      .err_unc(fifo_unc[0])
  );

  // Fields and status this module leaves unused, gathered for the linter.
  wire unused_inputs = &{1'b0, mem_r_last, mem_r_data, rq_in_ready};

  // queue errors to the unit
  assign queue_cor = |fifo_cor;
  assign queue_unc = |fifo_unc;

endmodule
