// Rate allocation float helpers and subband norms

// The float helpers keep only the top bits of their aligned values.
/* verilator lint_off UNUSEDSIGNAL */

// value m * 2^(e - 128) of a 64-bit integer, as {e, m}
function [23:0] float64;
  input [63:0] value;
  integer bit_index;
  reg [5:0] lead;
  reg [63:0] aligned;
  begin
    lead = 6'd0;
    for (bit_index = 0; bit_index < 64; bit_index = bit_index + 1) begin
      if (value[bit_index]) lead = bit_index[5:0];
    end
    aligned = value << (6'd63 - lead);
    if (value == 64'd0) begin
      float64 = 24'd0;
    end else begin
      float64 = {8'd113 + {2'd0, lead}, aligned[63:48]};
    end
  end
endfunction

// product of two values in {e, m} form, from the product of their mantissas
function [23:0] fproduct;
  input [31:0] product;
  input [7:0] exponent_a;
  input [7:0] exponent_b;
  reg [9:0] exponent;
  begin
    exponent = {2'd0, exponent_a} + {2'd0, exponent_b} - (product[31] ? 10'd112 : 10'd113);
    if (product == 32'd0) begin
      fproduct = 24'd0;
    end else if (exponent[9] || exponent == 10'd0) begin
      fproduct = {8'd1, 16'h8000};
    end else if (exponent[8]) begin
      fproduct = {8'hFF, 16'hFFFF};
    end else begin
      fproduct = {exponent[7:0], product[31] ? product[31:16] : product[30:15]};
    end
  end
endfunction

// a 36-bit product scaled by 2^(e - 128), as {e, m}
function [23:0] float36;
  input [35:0] value;
  input [7:0] exponent;
  integer bit_index;
  reg [5:0] lead;
  reg [35:0] aligned;
  reg [9:0] result;
  begin
    lead = 6'd0;
    for (bit_index = 0; bit_index < 36; bit_index = bit_index + 1) begin
      if (value[bit_index]) lead = bit_index[5:0];
    end
    aligned = value << (6'd35 - lead);
    result  = {2'd0, exponent} + {4'd0, lead} - 10'd15;
    if (value == 36'd0) begin
      float36 = 24'd0;
    end else if (result[9] || result == 10'd0) begin
      float36 = {8'd1, aligned[35:20]};
    end else if (result[8]) begin
      float36 = {8'hFF, 16'hFFFF};
    end else begin
      float36 = {result[7:0], aligned[35:20]};
    end
  end
endfunction

/* verilator lint_on UNUSEDSIGNAL */

// squared synthesis norm of a subband, as {e, m}
function [23:0] norm_square;
  input wave;
  input [2:0] level;
  input [1:0] orient;
  begin
    case ({
      wave, level, orient
    })
      {1'b0, 3'd1, 2'd0} : norm_square = 24'h72_9000;
      {1'b0, 3'd1, 2'd1}, {1'b0, 3'd1, 2'd2} : norm_square = 24'h71_8A00;
      {1'b0, 3'd1, 2'd3} : norm_square = 24'h70_8440;
      {1'b0, 3'd2, 2'd0} : norm_square = 24'h73_F200;
      {1'b0, 3'd2, 2'd1}, {1'b0, 3'd2, 2'd2} : norm_square = 24'h72_A240;
      {1'b0, 3'd2, 2'd3} : norm_square = 24'h70_D990;
      {1'b0, 3'd3, 2'd0} : norm_square = 24'h75_E720;
      {1'b0, 3'd3, 2'd1}, {1'b0, 3'd3, 2'd2} : norm_square = 24'h74_8864;
      {1'b0, 3'd3, 2'd3} : norm_square = 24'h72_A0F9;
      {1'b0, 3'd4, 2'd0} : norm_square = 24'h77_E472;
      {1'b0, 3'd4, 2'd1}, {1'b0, 3'd4, 2'd2} : norm_square = 24'h76_8216;
      {1'b0, 3'd4, 2'd3} : norm_square = 24'h74_9428;
      {1'b0, 3'd5, 2'd0} : norm_square = 24'h79_E3C7;
      {1'b0, 3'd5, 2'd1}, {1'b0, 3'd5, 2'd2} : norm_square = 24'h78_8085;
      {1'b0, 3'd5, 2'd3} : norm_square = 24'h76_9108;
      {1'b1, 3'd1, 2'd0} : norm_square = 24'h72_F759;
      {1'b1, 3'd1, 2'd1}, {1'b1, 3'd1, 2'd2} : norm_square = 24'h71_82E8;
      {1'b1, 3'd1, 2'd3} : norm_square = 24'h6F_8A90;
      {1'b1, 3'd2, 2'd0} : norm_square = 24'h75_87F4;
      {1'b1, 3'd2, 2'd1}, {1'b1, 3'd2, 2'd2} : norm_square = 24'h72_FF2F;
      {1'b1, 3'd2, 2'd3} : norm_square = 24'h70_EF7D;
      {1'b1, 3'd3, 2'd0} : norm_square = 24'h77_8DAF;
      {1'b1, 3'd3, 2'd1}, {1'b1, 3'd3, 2'd2} : norm_square = 24'h75_8C01;
      {1'b1, 3'd3, 2'd3} : norm_square = 24'h73_8A59;
      {1'b1, 3'd4, 2'd0} : norm_square = 24'h79_8F68;
      {1'b1, 3'd4, 2'd1}, {1'b1, 3'd4, 2'd2} : norm_square = 24'h77_91AA;
      {1'b1, 3'd4, 2'd3} : norm_square = 24'h75_93F4;
      {1'b1, 3'd5, 2'd0} : norm_square = 24'h7B_8FDD;
      {1'b1, 3'd5, 2'd1}, {1'b1, 3'd5, 2'd2} : norm_square = 24'h79_9359;
      {1'b1, 3'd5, 2'd3} : norm_square = 24'h77_96EB;
      default: norm_square = 24'h80_8000;
    endcase
  end
endfunction
