// SECDED encoder

module ij2_secded_enc #(
    parameter DATA_W = 32
) (
    input  wire [                              DATA_W-1:0] data,
    output wire [DATA_W+$clog2(DATA_W+$clog2(DATA_W)+1):0] code
);

  // check bits: the smallest r with 2^(r-1) >= DATA_W + r
  localparam CHK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1;

  // one check row over the data bits, columns of odd weights from 3 up in ascending values
  function [DATA_W-1:0] secded_row;
    input integer row;
    integer weight;
    integer value;
    integer ones;
    integer found;
    integer bit_index;
    begin
      secded_row = {DATA_W{1'b0}};
      found = 0;
      for (weight = 3; weight <= CHK_W; weight = weight + 2) begin
        for (value = 0; (value < (1 << CHK_W)) && (found < DATA_W); value = value + 1) begin
          ones = 0;
          for (bit_index = 0; bit_index < CHK_W; bit_index = bit_index + 1) begin
            ones = ones + ((value >> bit_index) & 1);
          end
          if (ones == weight) begin
            secded_row[found] = ((value >> row) & 1) != 0;
            found = found + 1;
          end
        end
      end
    end
  endfunction

  wire [CHK_W-1:0] enc_check;

  genvar chk_index;

  // parity of each row
  generate
    for (chk_index = 0; chk_index < CHK_W; chk_index = chk_index + 1) begin : g_check
      localparam [DATA_W-1:0] ROW = secded_row(chk_index);
      assign enc_check[chk_index] = ^(data & ROW);
    end
  endgenerate

  assign code = {enc_check, data};

endmodule
