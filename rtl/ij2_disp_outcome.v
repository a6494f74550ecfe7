// Dispatcher outcome store

module ij2_disp_outcome (
    input wire clk,

    // outcome of a finished entry
    input wire        wr_valid,
    input wire [ 5:0] wr_id,
    input wire        wr_done,
    input wire        wr_lost,
    input wire [58:0] wr_result,

    // the head entry, zero-pass flag on top
    input  wire [ 5:0] rd_id,
    output wire [59:0] rd_data,
    output wire        rd_cor,
    output wire        rd_unc
);

  `include "ij2_defs.vh"

  localparam DATA_W = IJ2_RES_TRY_LSB - IJ2_RES_NPASS_LSB + 1;
  localparam CHECK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1;

  // Keep the check bits in an array of their own, because synthesis maps a flop array over
  // 4,096 bits to a RAM macro, and the store is written and read in the same cycle.
  reg  [ DATA_W-1:0] data_q [0:IJ2_ROB_DEPTH-1];
  reg  [CHECK_W-1:0] check_q[0:IJ2_ROB_DEPTH-1];
  wire [ DATA_W-1:0] wr_word;
  wire [DATA_W+CHECK_W-1:0] wr_code;

  // Encode the zero flag and the engine result. Bit 0 under the zero flag marks a job whose slot
  // word was lost.
  assign wr_word = wr_done ? {1'b0, wr_result} : {1'b1, {(DATA_W - 2) {1'b0}}, wr_lost};

  ij2_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(wr_word),
      .code(wr_code)
  );

  always @(posedge clk) begin
    if (wr_valid) begin
      data_q[wr_id]  <= wr_code[DATA_W-1:0];
      check_q[wr_id] <= wr_code[DATA_W+CHECK_W-1:DATA_W];
    end
  end

  // correct the head entry
  ij2_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code   ({check_q[rd_id], data_q[rd_id]}),
      .data   (rd_data),
      .err_cor(rd_cor),
      .err_unc(rd_unc)
  );

endmodule
