// SECDED codec proof harness

module ij2_secded_prop #(
    parameter DATA_W = 81
) (
    input wire [DATA_W-1:0] data
);

  localparam CODE_W = DATA_W + $clog2(DATA_W + $clog2(DATA_W) + 1) + 1;

  wire [CODE_W-1:0] code;
  wire [DATA_W-1:0] decoded;
  wire              err_cor;
  wire              err_unc;

  ij2_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(data),
      .code(code)
  );

  ij2_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code   (code),
      .data   (decoded),
      .err_cor(err_cor),
      .err_unc(err_unc)
  );

  // decode a stored word unchanged
  always @(*) begin
    assert (code[DATA_W-1:0] == data);
    assert (decoded == data);
    assert (!err_cor && !err_unc);
  end

endmodule
