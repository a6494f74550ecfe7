// SECDED decoder

module ij2_secded_dec #(
    parameter DATA_W = 32
) (
    input  wire [DATA_W+$clog2(DATA_W+$clog2(DATA_W)+1):0] code,
    output wire [                              DATA_W-1:0] data,
    output wire                                            err_cor,
    output wire                                            err_unc
);

  localparam CHK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1;
  localparam CODE_W = DATA_W + CHK_W;

  // every column, odd weights from 3 up in ascending values
  function [DATA_W*CHK_W-1:0] secded_columns;
    input integer count;
    integer weight;
    integer value;
    integer ones;
    integer found;
    integer bit_index;
    begin
      secded_columns = {DATA_W*CHK_W{1'b0}};
      found = 0;
      for (weight = 3; weight <= CHK_W; weight = weight + 2) begin
        for (value = 0; (value < (1 << CHK_W)) && (found < count); value = value + 1) begin
          ones = 0;
          for (bit_index = 0; bit_index < CHK_W; bit_index = bit_index + 1) begin
            ones = ones + ((value >> bit_index) & 1);
          end
          if (ones == weight) begin
            secded_columns[found*CHK_W+:CHK_W] = value[CHK_W-1:0];
            found = found + 1;
          end
        end
      end
    end
  endfunction

  localparam [DATA_W*CHK_W-1:0] COLUMNS = secded_columns(DATA_W);

  wire [CODE_W-1:0] dec_recode;
  wire [ CHK_W-1:0] dec_syndrome;
  wire [DATA_W-1:0] dec_flip;
  wire              dec_check_hit;

  genvar data_index;

  // recompute the check bits
  ij2_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(code[DATA_W-1:0]),
      .code(dec_recode)
  );

  assign dec_syndrome = dec_recode[CODE_W-1:DATA_W] ^ code[CODE_W-1:DATA_W];

  // locate a single data-bit error
  generate
    for (data_index = 0; data_index < DATA_W; data_index = data_index + 1) begin : g_flip
      assign dec_flip[data_index] = (dec_syndrome == COLUMNS[data_index*CHK_W+:CHK_W]);
    end
  endgenerate

  // a one-hot syndrome is a check-bit error
  assign dec_check_hit = (dec_syndrome != {CHK_W{1'b0}}) &&
      ((dec_syndrome & (dec_syndrome - 1'b1)) == {CHK_W{1'b0}});

  assign data = dec_recode[DATA_W-1:0] ^ dec_flip;
  assign err_cor = (|dec_flip) | dec_check_hit;
  assign err_unc = (dec_syndrome != {CHK_W{1'b0}}) & ~err_cor;

endmodule
