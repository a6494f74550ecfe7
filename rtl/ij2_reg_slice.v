// Full register slice

module ij2_reg_slice #(
    parameter WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output wire             err_cor,
    output wire             err_unc
);

  localparam CODE_W = WIDTH + $clog2(WIDTH + $clog2(WIDTH) + 1) + 1;

  wire              main_valid_q;
  wire              skid_valid_q;
  reg               main_valid_d;
  reg               skid_valid_d;
  reg  [CODE_W-1:0] main_code_q;
  reg  [CODE_W-1:0] skid_code_q;
  wire [CODE_W-1:0] in_code;
  wire              live_q;
  wire              in_fire;
  wire              out_fire;
  wire              flag_err;
  wire              word_cor;
  wire              word_unc;
  reg               cor_q;
  reg               unc_q;

  // hold the input ready low in reset
  ij2_live u_live (
      .clk  (clk),
      .rst_n(rst_n),
      .live (live_q)
  );

  // ready from the skid flag only
  assign in_ready = live_q & ~skid_valid_q;
  assign in_fire  = in_valid & in_ready;
  assign out_fire = main_valid_q & out_ready;

  // code the word before it is held
  ij2_secded_enc #(
      .DATA_W(WIDTH)
  ) u_enc (
      .data(in_data),
      .code(in_code)
  );

  // next valid flags
  always @* begin
    main_valid_d = main_valid_q;
    skid_valid_d = skid_valid_q;
    if (out_fire || !main_valid_q) begin
      main_valid_d = skid_valid_q | in_fire;
      skid_valid_d = 1'b0;
    end else if (in_fire) begin
      skid_valid_d = 1'b1;
    end
  end

  // A flipped valid flag would add or drop a beat of a burst, so the flags are voted.
  ij2_vote_bit #(
      .WIDTH(2)
  ) u_flags (
      .clk(clk),
      .rst_n(rst_n),
      .d({main_valid_d, skid_valid_d}),
      .q({main_valid_q, skid_valid_q}),
      .err(flag_err)
  );

  // hold the coded words
  always @(posedge clk) begin
    if (out_fire || !main_valid_q) begin
      if (skid_valid_q) begin
        main_code_q <= skid_code_q;
      end else if (in_fire) begin
        main_code_q <= in_code;
      end
    end
    if (in_fire && main_valid_q && !out_fire) begin
      skid_code_q <= in_code;
    end
  end

  // correct the word on its way out
  ij2_secded_dec #(
      .DATA_W(WIDTH)
  ) u_dec (
      .code(main_code_q),
      .data(out_data),
      .err_cor(word_cor),
      .err_unc(word_unc)
  );

  // report each word once, when it is taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cor_q <= 1'b0;
      unc_q <= 1'b0;
    end else begin
      cor_q <= (out_fire & word_cor) | flag_err;
      unc_q <= out_fire & word_unc;
    end
  end

  assign out_valid = main_valid_q;
  assign err_cor   = cor_q;
  assign err_unc   = unc_q;

endmodule
