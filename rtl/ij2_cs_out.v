// Codestream output and resume

module ij2_cs_out #(
    parameter DATA_W = 128,
    parameter OFF_W = 32,
    parameter BEAT_W = 28
) (
    input wire clk,
    input wire rst_n,

    // sequencer steps
    input wire fresh,
    input wire start,
    input wire load,
    input wire active,
    input wire again,
    input wire [OFF_W-1:0] staged,
    input wire spare,
    input wire [OFF_W-1:0] resume,
    input wire [1:0] band,

    // staged beats read back
    input wire beat_valid,
    input wire [DATA_W-1:0] beat_data,
    input wire beat_err,
    output wire beat_pop,

    // codestream output
    output wire [63:0] m_cs_tdata,
    output wire [7:0] m_cs_tkeep,
    output wire m_cs_tlast,
    output wire [1:0] m_cs_tdest,
    output wire m_cs_tvalid,
    input wire m_cs_tready,

    // status to the sequencer
    output wire out_step,
    output wire out_last,
    output wire readback_bad,
    output wire sent_bad,
    output wire rb_retried,
    output wire [BEAT_W-1:0] sent_beats,
    output wire rebuild_log,
    output wire prefix_match,
    output wire port_cor
);

  reg [OFF_W-1:0] out_left_q;
  reg [7:0] out_keep_q;
  reg out_tlast_q;
  reg out_half_q;
  reg [7:0] beat_low_q;
  reg [BEAT_W-9:0] beat_high_q;
  reg beat_low_full_q;
  wire beat_count;
  reg rb_retried_q;
  reg [OFF_W-1:0] skip_left_q;
  reg rebuild_pending_q;
  reg [31:0] sent_crc_q;
  reg [31:0] skip_crc_q;
  reg out_crc_valid_q;
  reg out_crc_skip_q;
  reg [63:0] out_crc_data_q;
  reg [3:0] out_crc_count_q;
  wire [31:0] out_crc_next;
  wire skip_active;
  wire beat_out_valid;
  wire beat_out_ready;
  wire [63:0] beat_out_data;

  // output beats, eight bytes at a time
  assign beat_out_valid = active && beat_valid && (out_left_q != {OFF_W{1'b0}}) &&
      !readback_bad && !skip_active && !rebuild_pending_q;
  assign skip_active = (skip_left_q != {OFF_W{1'b0}}) && (out_left_q > 8);
  assign out_step = active && (skip_active ? (beat_valid && !readback_bad) :
      (beat_out_valid && beat_out_ready));
  assign beat_pop = out_step && (out_half_q || out_left_q <= 8);
  assign out_last = (out_left_q <= 8);

  // A staged beat that comes back with an error is read once more before any of it leaves, and
  // a second error starts the rebuild. Only a rebuilt tile-part sends such a beat as read.
  assign readback_bad = active && beat_valid && beat_err && !out_half_q && !(rb_retried_q && spare);
  assign sent_bad = rb_retried_q && beat_valid && beat_err && !out_half_q && out_step;
  assign beat_out_data = out_half_q ? beat_data[64+:64] : beat_data[63:0];

  function [7:0] keep_of;
    input [OFF_W-1:0] left;
    begin
      keep_of = (left >= 8) ? 8'hFF : ((8'd1 << left[2:0]) - 8'd1);
    end
  endfunction

  // Every output port is driven from a flop of the slice. A beat counts as sent once the slice
  // takes it, because nothing clears the slice before it leaves.
  ij2_port_slice #(
      .WIDTH(64 + 8 + 1 + 2)
  ) u_port (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(beat_out_valid),
      .in_ready(beat_out_ready),
      .in_data({beat_out_data, out_keep_q, out_tlast_q, band}),
      .out_valid(m_cs_tvalid),
      .out_ready(m_cs_tready),
      .out_data({m_cs_tdata, m_cs_tkeep, m_cs_tlast, m_cs_tdest}),
      .err_cor(port_cor)
  );

  // load the keep and last flags with the byte count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_left_q <= {OFF_W{1'b0}};
      out_keep_q <= 8'd0;
      out_tlast_q <= 1'b1;
      out_half_q <= 1'b0;
    end else if (load) begin
      out_left_q <= staged;
      out_keep_q <= keep_of(staged);
      out_tlast_q <= (staged <= 8);
      out_half_q <= 1'b0;
    end else if (active && !readback_bad && out_step) begin
      out_half_q <= ~out_half_q;
      out_left_q <= (out_left_q <= 8) ? {OFF_W{1'b0}} : out_left_q - 8;
      out_keep_q <= (out_left_q <= 8) ? 8'd0 : keep_of(out_left_q - 8);
      out_tlast_q <= (out_left_q <= 16);
    end
  end

  // Count the beats already sent in two parts. The high part steps on a flag registered with
  // the low part, so no carry runs the whole width in one cycle.
  assign beat_count = active && beat_valid && beat_pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_low_q      <= 8'd0;
      beat_high_q     <= {(BEAT_W - 8) {1'b0}};
      beat_low_full_q <= 1'b0;
    end else if (start) begin
      beat_low_q      <= 8'd0;
      beat_high_q     <= {(BEAT_W - 8) {1'b0}};
      beat_low_full_q <= 1'b0;
    end else if (beat_count) begin
      beat_low_q      <= beat_low_q + 8'd1;
      beat_low_full_q <= (beat_low_q == 8'hFE);
      if (beat_low_full_q) begin
        beat_high_q <= beat_high_q + 1'b1;
      end
    end
  end

  // allow one retry per tile-part
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_retried_q <= 1'b0;
    end else if (start) begin
      rb_retried_q <= 1'b0;
    end else if (again) begin
      rb_retried_q <= 1'b1;
    end
  end

  // skip the prefix that already left before a rebuild
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_left_q <= {OFF_W{1'b0}};
      rebuild_pending_q <= 1'b0;
    end else if (start) begin
      skip_left_q <= spare ? resume : {OFF_W{1'b0}};
      rebuild_pending_q <= spare;
    end else begin
      if (out_step && skip_active) begin
        skip_left_q <= skip_left_q - 8;
      end
      if (rebuild_log) begin
        rebuild_pending_q <= 1'b0;
      end
    end
  end

  assign rebuild_log = active && rebuild_pending_q && !skip_active && !out_crc_valid_q;
  assign prefix_match = (skip_crc_q == sent_crc_q);

  // CRC of the bytes sent, and of the rebuilt prefix
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_crc_valid_q <= 1'b0;
    end else begin
      out_crc_valid_q <= out_step;
    end
  end

  always @(posedge clk) begin
    if (out_step) begin
      out_crc_data_q  <= beat_out_data;
      out_crc_count_q <= (out_left_q >= 8) ? 4'd8 : {1'b0, out_left_q[2:0]};
      out_crc_skip_q  <= skip_active;
    end
    if (fresh) begin
      sent_crc_q <= 32'hFFFF_FFFF;
    end
    if (start) begin
      skip_crc_q <= 32'hFFFF_FFFF;
    end else if (out_crc_valid_q && out_crc_skip_q) begin
      skip_crc_q <= out_crc_next;
    end else if (out_crc_valid_q) begin
      sent_crc_q <= out_crc_next;
    end
  end

  ij2_crc32 #(
      .BYTES(8)
  ) u_out_crc (
      .crc_in(out_crc_skip_q ? skip_crc_q : sent_crc_q),
      .data(out_crc_data_q),
      .count(out_crc_count_q),
      .crc_out(out_crc_next)
  );

  assign rb_retried = rb_retried_q;
  assign sent_beats = {beat_high_q, beat_low_q};

endmodule
