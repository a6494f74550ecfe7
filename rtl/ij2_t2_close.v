// Tier-2 closing-packet record

`include "ij2_widths.vh"

module ij2_t2_close (
    input wire clk,
    input wire rst_n,

    // sequencer
    input wire [`IJ2_T2_STATE_W-1:0] state,
    input wire tile_accept,
    input wire [`IJ2_TMSG_NBLK_LSB-1:0] tile_id,
    input wire [`IJ2_PKT_W-1:0] pkt,
    input wire closed,
    input wire item_ready,
    input wire fault_close,
    input wire [`IJ2_EV_CODE_W-1:0] close_cause,
    input wire [`IJ2_ADDR_W-1:0] rec_base,

    // replay of an earlier tile
    input wire replay_valid,
    input wire [`IJ2_DESC_SLOT_W-1:0] replay_slot,

    // record state
    output wire close_mode,
    output wire [`IJ2_ADDR_W-1:0] close_addr,
    output wire close_known,
    output wire close_dirty,
    output wire [`IJ2_PKT_W-1:0] close_at,
    output wire close_bad,
    output wire vote_cor,
    output wire vote_unc,

    // memory
    input wire mem_r_valid,
    input wire [`IJ2_DATA_W-1:0] mem_r_data,
    input wire mem_r_err,
    output wire mem_aw_valid,
    input wire mem_aw_ready,
    output wire [`IJ2_ADDR_W-1:0] mem_aw_addr,
    output wire [`IJ2_LEN_W-1:0] mem_aw_len,
    output wire mem_w_valid,
    input wire mem_w_ready,
    output wire [`IJ2_DATA_W-1:0] mem_w_data,
    output wire [`IJ2_STRB_W-1:0] mem_w_strb,
    output wire mem_w_last,
    input wire mem_b_valid,
    input wire mem_b_err,
    output wire write_done
);

  `include "ij2_defs.vh"
  `include "ij2_t2_states.vh"

  // record word
  localparam CR_PKT_LSB = 0;
  localparam CR_CLOSED = 16;
  localparam CR_CODE_LSB = 17;
  localparam CR_ID_LSB = 24;
  localparam CR_ID_W = IJ2_TMSG_NBLK_LSB;
  localparam [IJ2_PKT_W-1:0] CLOSE_NONE = 16'hFFFF;
  localparam CLOSE_W = 2 * CR_ID_W + 1 + 1 + IJ2_EV_CODE_W + 1 + 1 + 1 + 1 + IJ2_PKT_W;

  wire [CR_ID_W-1:0] last_id_q;
  wire [CR_ID_W-1:0] run_id_q;
  wire last_id_valid_q;
  wire close_known_q;
  wire [IJ2_PKT_W-1:0] close_at_q;
  wire [IJ2_EV_CODE_W-1:0] close_code_q;
  wire close_dirty_q;
  wire write_failed_q;
  wire close_aw_done_q;
  wire close_w_done_q;
  reg [CR_ID_W-1:0] last_id_d;
  reg [CR_ID_W-1:0] run_id_d;
  reg last_id_valid_d;
  reg close_known_d;
  reg [IJ2_PKT_W-1:0] close_at_d;
  reg [IJ2_EV_CODE_W-1:0] close_code_d;
  reg close_dirty_d;
  reg write_failed_d;
  reg close_aw_done_d;
  reg close_w_done_d;
  wire [CLOSE_W-1:0] close_word_d;
  wire [CLOSE_W-1:0] close_word_q;
  wire replay_in;
  wire first_run_in;

  // record of block 0
  assign close_mode = (state == S_C_RD) || (state == S_C_WAIT);
  assign close_addr = rec_base + {{(IJ2_ADDR_W - 11) {1'b0}}, IJ2_REC_CLOSE_OFF[10:0]};
  // A record whose last write failed may still hold an earlier band-tile's word with the same
  // tile fields, so it is treated as unreadable.
  assign close_bad = mem_r_err || write_failed_q || (mem_r_data[CR_ID_LSB+:CR_ID_W] != run_id_q);
  assign mem_aw_valid = (state == S_C_WR) && !close_aw_done_q;
  assign mem_aw_addr = close_addr;
  assign mem_aw_len = {IJ2_LEN_W{1'b0}};
  assign mem_w_valid = (state == S_C_WR) && !close_w_done_q;
  assign mem_w_strb = {IJ2_STRB_W{1'b1}};
  assign mem_w_last = 1'b1;
  assign mem_w_data = {
    {(IJ2_DATA_W - CR_ID_LSB - CR_ID_W) {1'b0}},
    run_id_q,
    1'b0,
    close_code_q,
    close_at_q != CLOSE_NONE,
    close_at_q
  };

  // A replay of an earlier tile for a rebuild is never a first run, and it leaves the last tile
  // alone so that tile's later runs still find their record.
  assign replay_in = replay_valid && (tile_id[IJ2_TMSG_SLOT_LSB+:IJ2_DESC_SLOT_W] == replay_slot);
  assign first_run_in = !replay_in && !(last_id_valid_q && tile_id == last_id_q);

  always @(*) begin
    last_id_d = last_id_q;
    last_id_valid_d = last_id_valid_q;
    run_id_d = run_id_q;
    close_known_d = close_known_q;
    close_at_d = close_at_q;
    close_code_d = close_code_q;
    close_dirty_d = close_dirty_q;
    write_failed_d = write_failed_q;
    close_aw_done_d = 1'b0;
    close_w_done_d = 1'b0;
    if (tile_accept) begin
      close_known_d = first_run_in;
      close_dirty_d = first_run_in;
      if (first_run_in) begin
        write_failed_d = 1'b0;
      end
      close_at_d = CLOSE_NONE;
      close_code_d = {IJ2_EV_CODE_W{1'b0}};
      run_id_d = tile_id;
      if (!replay_in) begin
        last_id_d = tile_id;
        last_id_valid_d = 1'b1;
      end
    end

    // take the record, or close from the first packet when it is unreadable
    if (state == S_C_WAIT && mem_r_valid) begin
      close_known_d = 1'b1;
      if (close_bad) begin
        close_at_d = {IJ2_PKT_W{1'b0}};
        close_code_d = IJ2_EVC_T2_MERR;
        close_dirty_d = 1'b1;
      end else if (mem_r_data[CR_CLOSED]) begin
        close_at_d   = mem_r_data[CR_PKT_LSB+:IJ2_PKT_W];
        close_code_d = mem_r_data[CR_CODE_LSB+:IJ2_EV_CODE_W];
      end
    end

    // note the first empty packet of this run if it is earlier than the record
    if (state == S_P_BIT1 && item_ready && closed && pkt < close_at_q) begin
      close_at_d = pkt;
      close_dirty_d = 1'b1;
    end
    if (!closed && fault_close) begin
      close_code_d = close_cause;
    end

    // write the record, one beat
    if (state == S_C_WR) begin
      close_aw_done_d = close_aw_done_q | mem_aw_ready;
      close_w_done_d  = close_w_done_q | mem_w_ready;
    end
    if (state == S_C_RESP && mem_b_valid) begin
      close_dirty_d  = 1'b0;
      write_failed_d = mem_b_err;
    end
  end

  assign close_word_d = {
    last_id_d,
    run_id_d,
    last_id_valid_d,
    close_known_d,
    close_code_d,
    close_dirty_d,
    write_failed_d,
    close_aw_done_d,
    close_w_done_d,
    close_at_d
  };
  assign {last_id_q, run_id_q, last_id_valid_q, close_known_q, close_code_q, close_dirty_q,
      write_failed_q, close_aw_done_q, close_w_done_q, close_at_q} = close_word_q;

  ij2_vote_word #(
      .WIDTH(CLOSE_W),
      .RESET_VALUE({{(CLOSE_W - IJ2_PKT_W) {1'b0}}, CLOSE_NONE})
  ) u_close_vote (
      .clk(clk),
      .rst_n(rst_n),
      .we(close_word_d != close_word_q || vote_unc),
      .d(close_word_d),
      .q(close_word_q),
      .err_cor(vote_cor),
      .err_unc(vote_unc)
  );

  assign write_done = (close_aw_done_q || mem_aw_ready) && (close_w_done_q || mem_w_ready);
  assign close_known = close_known_q;
  assign close_dirty = close_dirty_q;
  assign close_at = close_at_q;

endmodule
