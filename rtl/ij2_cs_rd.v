// Codeword and read-back reads

module ij2_cs_rd #(
    parameter ADDR_W = 32,
    parameter DATA_W = 128,
    parameter LEN_W = 4,
    parameter BEAT_W = 28
) (
    input wire clk,
    input wire rst_n,

    // requests from the sequencer
    input wire start,
    input wire [ADDR_W-1:0] start_addr,
    input wire [BEAT_W-1:0] start_beats,
    input wire start_fill,
    input wire stop,
    input wire finish,
    output wire idle,
    output wire drained,

    // read beats with their error flag
    output wire beat_valid,
    input wire beat_ready,
    output wire [DATA_W-1:0] beat_data,
    output wire beat_err,

    // memory read port
    output wire mem_ar_valid,
    input wire mem_ar_ready,
    output wire [ADDR_W-1:0] mem_ar_addr,
    output wire [LEN_W-1:0] mem_ar_len,
    input wire mem_r_valid,
    input wire [DATA_W-1:0] mem_r_data,
    input wire mem_r_last,
    input wire mem_r_err,
    output wire queue_cor,
    output wire queue_unc
);

  `include "ij2_defs.vh"

  localparam RQ_DEPTH = 32;

  reg rd_busy_q;
  reg [ADDR_W-1:0] rd_addr_q;
  reg [BEAT_W-1:0] rd_beats_q;
  reg [6:0] rd_reserved_q;
  wire [8:0] rd_to_page;
  wire [4:0] rd_burst;
  wire [4:0] rd_page_max;
  wire ar_fire;
  wire beat_pop;
  wire [$clog2(RQ_DEPTH):0] rq_count;
  wire rq_in_ready;
  wire eq_in_ready;
  wire eq_out_valid;
  wire [$clog2(RQ_DEPTH):0] eq_count;
  reg fill_q;
  reg real_done_q;
  wire fill_valid;

  // bursts of up to 16 beats, never across a page, with room reserved for every beat
  assign rd_to_page = 9'd256 - {1'b0, rd_addr_q[11:4]};
  assign rd_page_max = (rd_to_page < 9'd16) ? rd_to_page[4:0] : 5'd16;
  assign rd_burst = (rd_beats_q < {23'd0, rd_page_max}) ? rd_beats_q[4:0] : rd_page_max;
  assign mem_ar_valid = rd_busy_q && (rd_beats_q != 28'd0) &&
      ({2'b0, rd_reserved_q} + {4'd0, rd_burst} <= RQ_DEPTH);
  assign mem_ar_addr = rd_addr_q;
  assign mem_ar_len = rd_burst[3:0] - 4'd1;
  assign ar_fire = mem_ar_valid & mem_ar_ready;
  assign beat_pop = beat_valid & beat_ready & !fill_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy_q <= 1'b0;
      rd_beats_q <= 28'd0;
      rd_reserved_q <= 7'd0;
    end else begin
      if (start) begin
        rd_busy_q  <= 1'b1;
        rd_beats_q <= start_beats;
      end else if (stop) begin
        rd_beats_q <= 28'd0;
      end else if (ar_fire) begin
        rd_beats_q <= rd_beats_q - {23'd0, rd_burst};
      end
      if (ar_fire && !beat_pop) begin
        rd_reserved_q <= rd_reserved_q + {2'd0, rd_burst};
      end else if (ar_fire) begin
        rd_reserved_q <= rd_reserved_q + {2'd0, rd_burst} - 7'd1;
      end else if (beat_pop) begin
        rd_reserved_q <= rd_reserved_q - 7'd1;
      end
      if (finish) begin
        rd_busy_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      rd_addr_q <= start_addr;
    end else if (ar_fire) begin
      rd_addr_q <= rd_addr_q + {23'd0, rd_burst, 4'd0};
    end
  end

  // Once every beat that may be read has been taken, a filling read goes on with zero beats
  // until it is finished or stopped. The flag is registered, so the zeros follow a cycle late.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= 1'b0;
      real_done_q <= 1'b0;
    end else begin
      if (start) begin
        fill_q <= start_fill;
      end else if (stop || finish) begin
        fill_q <= 1'b0;
      end
      real_done_q <= !start && (rd_beats_q == 28'd0) && (rd_reserved_q == 7'd0);
    end
  end

  assign fill_valid = fill_q && real_done_q;

  assign idle = !rd_busy_q || (rd_beats_q == 28'd0 && rd_reserved_q == 7'd0);
  assign drained = (rd_reserved_q == 7'd0);

  // queue error pulses
  wire [1:0] fifo_cor;
  wire [1:0] fifo_unc;
  wire fifo_valid;
  wire fifo_ready;
  wire [DATA_W-1:0] fifo_data;
  wire fifo_err;

  ij2_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(RQ_DEPTH),
      .HEAD_REG(1)
  ) u_read_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(mem_r_valid),
      .in_ready(rq_in_ready),
      .in_data(mem_r_data),
      .out_valid(fifo_valid),
      .out_ready(fifo_ready),
      .out_data(fifo_data),
      .count(rq_count),
      .err_cor(fifo_cor[0]),
      .err_unc(fifo_unc[0])
  );

  ij2_fifo #(
      .WIDTH(1),
      .DEPTH(RQ_DEPTH),
      .HEAD_REG(1)
  ) u_read_err_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(mem_r_valid),
      .in_ready(eq_in_ready),
      .in_data(mem_r_err),
      .out_valid(eq_out_valid),
      .out_ready(fifo_ready),
      .out_data(fifo_err),
      .count(eq_count),
      .err_cor(fifo_cor[1]),
      .err_unc(fifo_unc[1])
  );

  // Hold the oldest beat in a register, so that an uncorrectable queue word is known before any
  // of it is used. The queue reports it in the cycle after the word was taken, which is the
  // first cycle the register holds it, and the beat then reads as a memory read error. The
  // register keeps the beat and its error flag coded again, so its own decoder reports a later
  // upset in the same way.
  localparam HEAD_W = DATA_W + 1;
  localparam HEAD_CHK_W = $clog2(HEAD_W + $clog2(HEAD_W) + 1) + 1;

  reg head_valid_q;
  reg [HEAD_W+HEAD_CHK_W-1:0] head_code_q;
  reg head_unc_q;
  reg head_cor_q;
  wire head_load;
  wire [HEAD_W+HEAD_CHK_W-1:0] head_code_d;
  wire [HEAD_W-1:0] head_dec_data;
  reg [HEAD_W-1:0] head_word;
  wire head_code_cor;
  wire head_code_unc;

  // Test the error pulses in an if, so that a padding beat with unknown bits, whose pulse is
  // unknown in simulation, counts as intact there. The logic is the same.
  reg unc_pulse;
  reg cor_pulse;

  always @(*) begin
    unc_pulse = 1'b0;
    cor_pulse = 1'b0;
    if ((|fifo_unc) || head_code_unc) begin
      unc_pulse = 1'b1;
    end
    if (head_code_cor) begin
      cor_pulse = 1'b1;
    end
  end

  assign fifo_ready = !head_valid_q || beat_ready;
  assign head_load = fifo_valid && fifo_ready;

  // code the beat again
  ij2_secded_enc #(
      .DATA_W(HEAD_W)
  ) u_head_enc (
      .data({fifo_err, fifo_data}),
      .code(head_code_d)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      head_unc_q <= 1'b0;
      head_cor_q <= 1'b0;
    end else begin
      if (head_load) begin
        head_valid_q <= 1'b1;
      end else if (beat_ready) begin
        head_valid_q <= 1'b0;
      end
      head_unc_q <= !head_load && head_valid_q && (head_unc_q || unc_pulse);
      head_cor_q <= head_valid_q && beat_ready && cor_pulse;
    end
  end

  always @(posedge clk) begin
    if (head_load) begin
      head_code_q <= head_code_d;
    end
  end

  // decode the held beat
  ij2_secded_dec #(
      .DATA_W(HEAD_W)
  ) u_head_dec (
      .code(head_code_q),
      .data(head_dec_data),
      .err_cor(head_code_cor),
      .err_unc(head_code_unc)
  );

  // take the decoded beat only when it was corrected, as the queue does
  always @(*) begin
    head_word = head_code_q[HEAD_W-1:0];
    if (head_code_cor) begin
      head_word = head_dec_data;
    end
  end

  assign beat_valid = head_valid_q || fill_valid;
  assign beat_data = fill_valid ? {DATA_W{1'b0}} : head_word[DATA_W-1:0];
  assign beat_err = !fill_valid && (head_word[DATA_W] || head_unc_q || unc_pulse);

  // Fields and status this module leaves unused, gathered for the linter.
  wire unused_inputs = &{1'b0, mem_r_last, rq_count, rq_in_ready, eq_in_ready, eq_out_valid, eq_count};

  // queue errors to the unit
  assign queue_cor = (|fifo_cor) || head_cor_q;
  assign queue_unc = head_valid_q && unc_pulse && !head_unc_q;

endmodule
