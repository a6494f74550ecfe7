// Main header byte generator

module ij2_cs_hdr #(
    parameter CFG_W = 945,
    parameter INDEX_W = 7
) (
    input wire [CFG_W-1:0] cfg,
    input wire [INDEX_W-1:0] index,
    output reg [INDEX_W-1:0] length,
    output reg [7:0] data
);

  `include "ij2_defs.vh"

  wire [14:0] width;
  wire [14:0] height;
  wire [11:0] tile_size;
  wire [2:0] levels;
  wire [4:0] nsb;
  wire wave;
  wire roi;
  wire [6:0] qcd_start;
  wire [6:0] qcd_len;
  wire [6:0] rgn_start;
  wire [6:0] entry;
  wire [4:0] entry_sb;
  wire [15:0] qstep;
  reg [7:0] eps_byte;

  assign width = cfg[IJ2_CFG_WIDTH_LSB+:15];
  assign height = cfg[IJ2_CFG_HEIGHT_LSB+:15];
  assign tile_size = 12'd256 << cfg[IJ2_CFG_TILE_LSB+:2];
  assign levels = cfg[IJ2_CFG_LEVELS_LSB+:3];
  assign nsb = {levels, 1'b0} + {2'd0, levels} + 5'd1;
  assign wave = cfg[IJ2_CFG_WAVE_LSB];
  assign roi = cfg[IJ2_CFG_ROIEN_LSB];

  // SOC 2, SIZ 43, COD 14, then QCD and RGN
  assign qcd_start = 7'd59;
  assign qcd_len = wave ? 7'd5 + {1'b0, nsb, 1'b0} : 7'd5 + {2'd0, nsb};
  assign rgn_start = qcd_start + qcd_len;
  assign entry = index - qcd_start - 7'd5;
  assign entry_sb = wave ? entry[5:1] : entry[4:0];
  assign qstep = cfg[IJ2_CFG_QSTEP_LSB+IJ2_CFG_QSTEP_W*entry_sb[3:0]+:16];

  always @(*) begin
    length = rgn_start + (roi ? 7'd7 : 7'd0);
  end

  // exponent byte of a reversible subband
  always @(*) begin
    case (entry_sb)
      5'd0: eps_byte = 8'h60;
      5'd3, 5'd6, 5'd9, 5'd12, 5'd15: eps_byte = 8'h70;
      default: eps_byte = 8'h68;
    endcase
  end

  always @(*) begin
    data = 8'h00;
    case (index)
      7'd0:  data = 8'hFF;
      7'd1:  data = 8'h4F;
      7'd2:  data = 8'hFF;
      7'd3:  data = 8'h51;
      7'd5:  data = 8'd41;
      7'd10: data = {1'b0, width[14:8]};
      7'd11: data = width[7:0];
      7'd14: data = {1'b0, height[14:8]};
      7'd15: data = height[7:0];
      7'd26: data = {4'd0, tile_size[11:8]};
      7'd27: data = tile_size[7:0];
      7'd30: data = {4'd0, tile_size[11:8]};
      7'd31: data = tile_size[7:0];
      7'd41: data = 8'h01;
      7'd42: data = 8'h0B;
      7'd43: data = 8'h01;
      7'd44: data = 8'h01;
      7'd45: data = 8'hFF;
      7'd46: data = 8'h52;
      7'd48: data = 8'd12;
      7'd49: data = {5'd0, cfg[IJ2_CFG_EPH_LSB], cfg[IJ2_CFG_SOP_LSB], 1'b0};
      7'd50: data = {6'd0, cfg[IJ2_CFG_PROG_LSB], 1'b0};
      7'd52: data = {4'd0, cfg[IJ2_CFG_LAYERS_LSB+:4]};
      7'd54: data = {5'd0, levels};
      7'd55: data = 8'h04;
      7'd56: data = 8'h04;
      7'd57: data = {2'd0, cfg[IJ2_CFG_CBS_LSB+:6]};
      7'd58: data = {7'd0, ~wave};
      7'd59: data = 8'hFF;
      7'd60: data = 8'h5C;
      7'd62: data = qcd_len - 7'd2;
      7'd63: data = wave ? 8'h42 : 8'h40;
      default: begin
        if (index >= qcd_start + 7'd5 && index < rgn_start) begin
          if (!wave) begin
            data = eps_byte;
          end else begin
            data = entry[0] ? qstep[7:0] : qstep[15:8];
          end
        end else if (roi && index == rgn_start) begin
          data = 8'hFF;
        end else if (roi && index == rgn_start + 7'd1) begin
          data = 8'h5E;
        end else if (roi && index == rgn_start + 7'd3) begin
          data = 8'h05;
        end else if (roi && index == rgn_start + 7'd6) begin
          data = {3'd0, cfg[IJ2_CFG_ROISH_LSB+:5]};
        end
      end
    endcase
  end

  // Bits this unit leaves unused, gathered for the linter.
  wire unused_inputs = &{1'b0, entry};

endmodule
