// Tier-2 packet bytes and size replies

`include "ij2_widths.vh"

module ij2_t2_size (
    input wire clk,
    input wire rst_n,

    // sequencer
    input wire [`IJ2_T2_STATE_W-1:0] state,
    input wire [`IJ2_CFG_W-1:0] cfg_in,
    input wire [`IJ2_LAYER_W-1:0] layer,
    input wire [`IJ2_NLAYER_W-1:0] layers,
    input wire presize,
    input wire close_dirty,
    input wire fsm_tok_ready,

    // bytes of the current packet
    input wire hdr_byte,
    input wire body_valid,
    input wire [`IJ2_RES_LEN_W-1:0] body_len,

    // padding and replies
    output wire pad_in,
    output reg pad,
    output reg [`IJ2_SIZE_W-1:0] tile_size,
    output wire size_last,
    output reg t2_size_valid,
    output reg [`IJ2_SIZE_W-1:0] t2_size_bytes
);

  `include "ij2_defs.vh"
  `include "ij2_t2_states.vh"

  // SOT and SOD ahead of the first packet
  localparam [IJ2_SIZE_W-1:0] TILE_HEAD_BYTES = 32'd14;

  reg [IJ2_SIZE_W-1:0] bytes_q;
  reg [IJ2_SIZE_W-1:0] total_bytes_q;
  reg [IJ2_SIZE_W-IJ2_SIZE_W/2-1:0] high_bytes_q;
  reg total_carry_q;
  reg total_high_q;
  wire [IJ2_SIZE_W/2:0] total_low_sum;
  reg [IJ2_SIZE_W-1:0] layer_bytes_q[0:IJ2_MAX_LAYERS-1];
  reg [IJ2_SIZE_W-1:0] size_sum_q;
  reg [IJ2_LAYER_W-1:0] size_index_q;
  wire [IJ2_NLAYER_W-1:0] in_last_layer;
  integer layer_index;

  assign size_last = ({1'b0, size_index_q} + 4'd1 == layers);

  // count the packet, then reply layer by layer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t2_size_valid <= 1'b0;
      bytes_q <= {IJ2_SIZE_W{1'b0}};
      size_index_q <= {IJ2_LAYER_W{1'b0}};
    end else begin
      t2_size_valid <= (state == S_SIZE_OUT);
      if (state == S_P_INIT || state == S_REWIND) begin
        bytes_q <= {IJ2_SIZE_W{1'b0}};
      end else if (hdr_byte) begin
        bytes_q <= bytes_q + 32'd1;
      end else if (body_valid) begin
        bytes_q <= bytes_q + {{(IJ2_SIZE_W - IJ2_RES_LEN_W) {1'b0}}, body_len};
      end
      if (state == S_T_END && !close_dirty && !presize && fsm_tok_ready) begin
        size_index_q <= {IJ2_LAYER_W{1'b0}};
      end else if (state == S_SIZE_OUT) begin
        size_index_q <= size_index_q + 1'b1;
      end
    end
  end

  // tile-part length of a padded tile, from its sizing pass
  // The sum takes two cycles, the high half one cycle after the low half with its carry, to keep
  // the 32-bit carry out of one cycle. S_T_END, which reads the sum, comes two cycles after the
  // last S_P_NEXT at the earliest.
  assign total_low_sum = {1'b0, total_bytes_q[IJ2_SIZE_W/2-1:0]} +
      {1'b0, bytes_q[IJ2_SIZE_W/2-1:0]};

  always @(posedge clk) begin
    if (state == S_IDLE) begin
      total_bytes_q <= TILE_HEAD_BYTES;
      pad <= pad_in;
    end else if (state == S_P_NEXT) begin
      total_bytes_q[IJ2_SIZE_W/2-1:0] <= total_low_sum[IJ2_SIZE_W/2-1:0];
    end else if (total_high_q) begin
      total_bytes_q[IJ2_SIZE_W-1:IJ2_SIZE_W/2] <= total_bytes_q[IJ2_SIZE_W-1:IJ2_SIZE_W/2] +
          high_bytes_q + {{(IJ2_SIZE_W - IJ2_SIZE_W / 2 - 1) {1'b0}}, total_carry_q};
    end
  end

  // hold the high half for the second cycle
  always @(posedge clk) begin
    if (state == S_P_NEXT) begin
      high_bytes_q  <= bytes_q[IJ2_SIZE_W-1:IJ2_SIZE_W/2];
      total_carry_q <= total_low_sum[IJ2_SIZE_W/2];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_high_q <= 1'b0;
    end else begin
      total_high_q <= (state == S_P_NEXT);
    end
  end

  // The size goes into every tile-start token, sized or not, and its queue codes it into check
  // bits, so it is cleared in reset rather than left unknown until the first sizing pass.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_size <= {IJ2_SIZE_W{1'b0}};
    end else if (state == S_T_END && presize) begin
      tile_size <= total_bytes_q;
    end
  end

  // Padding needs the size first: it is on in the bank and the last layer has a budget.
  assign in_last_layer = cfg_in[IJ2_CFG_LAYERS_LSB+:IJ2_NLAYER_W] - 4'd1;
  assign pad_in = cfg_in[IJ2_CFG_PAD_LSB] && (cfg_in[IJ2_CFG_RATE_LSB+IJ2_CFG_RATE_W*
      in_last_layer[2:0]+:IJ2_CFG_RATE_W] != {IJ2_CFG_RATE_W{1'b0}});

  // Bytes are counted per layer, and the size reply gives, layer by layer, the tile-part length
  // up to and including that layer.
  always @(posedge clk) begin
    if (state == S_IDLE) begin
      for (layer_index = 0; layer_index < IJ2_MAX_LAYERS; layer_index = layer_index + 1) begin
        layer_bytes_q[layer_index] <= {IJ2_SIZE_W{1'b0}};
      end
      size_sum_q <= TILE_HEAD_BYTES;
    end else if (state == S_P_NEXT) begin
      layer_bytes_q[layer] <= layer_bytes_q[layer] + bytes_q;
    end else if (state == S_SIZE_OUT) begin
      size_sum_q <= size_sum_q + layer_bytes_q[size_index_q];
      t2_size_bytes <= size_sum_q + layer_bytes_q[size_index_q];
    end
  end

  // Fields this block leaves unused, gathered for the linter.
  wire unused_inputs = &{1'b0, cfg_in, in_last_layer};

endmodule
