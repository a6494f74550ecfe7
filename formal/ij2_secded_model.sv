// SECDED codec stand-in for proofs

module ij2_secded_enc #(
    parameter DATA_W = 32
) (
    input  wire [                              DATA_W-1:0] data,
    output wire [DATA_W+$clog2(DATA_W+$clog2(DATA_W)+1):0] code
);

  localparam CHK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1;

  assign code = {{CHK_W{1'b0}}, data};

endmodule

module ij2_secded_dec #(
    parameter DATA_W = 32
) (
    input  wire [DATA_W+$clog2(DATA_W+$clog2(DATA_W)+1):0] code,
    output wire [                              DATA_W-1:0] data,
    output wire                                            err_cor,
    output wire                                            err_unc
);

  localparam CHK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1;

  assign data    = code[DATA_W-1:0];
  assign err_cor = 1'b0;
  assign err_unc = |code[DATA_W+:CHK_W];

endmodule
