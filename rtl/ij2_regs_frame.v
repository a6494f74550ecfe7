// Frame numbering and bank ownership

`include "ij2_widths.vh"

module ij2_regs_frame (
    input wire clk,
    input wire rst_n,

    // SOF requests and grants
    input  wire [`IJ2_NBAND-1:0] pix_sof_req,
    output wire [`IJ2_NBAND-1:0] regs_sof_grant,
    output wire [`IJ2_NBAND-1:0] regs_sof_bank,
    input  wire [`IJ2_NBAND-1:0] abort,

    // end of codestream
    input wire cs_eoc_valid,
    input wire [`IJ2_BAND_W-1:0] cs_eoc_band,
    input wire cs_eoc_bank,

    // commit request from the host
    input wire commit_set,
    input wire commit_withdraw,
    input wire [`IJ2_NBAND-1:0] shadow_band_mask,
    input wire [`IJ2_NBANK*`IJ2_NBAND-1:0] bank_band_mask,
    output wire commit_pending,

    // bank fill and status
    output reg fill_valid,
    output reg fill_bank,
    output reg fill_shadow,
    output wire [`IJ2_NBANK-1:0] bank_held,
    output wire [`IJ2_NBAND-1:0] bands_in_frame,
    output reg [`IJ2_NBANK-1:0] frame_done,
    output reg sof_held,
    output wire vote_cor,
    output wire vote_unc
);

  `include "ij2_defs.vh"

  // voted state layout
  localparam ST_PENDING = 0;
  localparam ST_OPEN_BANK = 1;
  localparam ST_LAG = 2;
  localparam ST_DETACHED = 10;
  localparam ST_HELD = 14;
  localparam ST_PEND = 16;
  localparam ST_JOINED = 24;
  localparam ST_GRANT = 32;
  localparam ST_GRANT_BANK = 36;
  localparam ST_W = 40;

  localparam [1:0] LAG_CURRENT = 2'd0;
  localparam [1:0] LAG_NEWEST = 2'd1;
  localparam [1:0] LAG_OLDER = 2'd2;
  localparam [1:0] LAG_STALE = 2'd3;

  wire [ST_W-1:0] state_q;
  reg [ST_W-1:0] state_d;
  wire state_err_cor;
  wire state_err_unc;

  reg pending;
  reg open_bank;
  reg [2*IJ2_NBAND-1:0] lag;
  reg [IJ2_NBAND-1:0] detached;
  reg [IJ2_NBANK-1:0] held;
  reg [IJ2_NBANK*IJ2_NBAND-1:0] pend;
  reg [IJ2_NBANK*IJ2_NBAND-1:0] joined;
  reg [IJ2_NBAND-1:0] grant;
  reg [IJ2_NBAND-1:0] grant_bank;

  reg [IJ2_NBAND-1:0] sof_candidates;
  reg [IJ2_NBAND-1:0] sof_blocked;
  reg sof_found;
  reg [1:0] sof_band;
  reg [1:0] sof_lag;
  reg sof_detached;
  reg open_new;
  reg join_bank;
  reg take_commit;
  reg [IJ2_NBAND-1:0] open_mask;
  reg new_bank;
  integer band;
  integer bank;

  // unpack the current state
  wire [IJ2_NBANK-1:0] held_q = state_q[ST_HELD+:IJ2_NBANK];
  wire [IJ2_NBANK*IJ2_NBAND-1:0] pend_q = state_q[ST_PEND+:IJ2_NBANK*IJ2_NBAND];
  wire [IJ2_NBANK*IJ2_NBAND-1:0] joined_q = state_q[ST_JOINED+:IJ2_NBANK*IJ2_NBAND];
  wire [IJ2_NBAND-1:0] grant_q = state_q[ST_GRANT+:IJ2_NBAND];
  wire open_bank_q = state_q[ST_OPEN_BANK];

  always @* begin
    pending = state_q[ST_PENDING];
    open_bank = open_bank_q;
    lag = state_q[ST_LAG+:2*IJ2_NBAND];
    detached = state_q[ST_DETACHED+:IJ2_NBAND];
    held = held_q;
    pend = pend_q;
    joined = joined_q;
    grant = {IJ2_NBAND{1'b0}};
    grant_bank = state_q[ST_GRANT_BANK+:IJ2_NBAND];
    frame_done = 2'd0;
    sof_held = 1'b0;
    fill_valid = 1'b0;
    fill_bank = 1'b0;
    fill_shadow = 1'b0;
    take_commit = 1'b0;
    open_new = 1'b0;
    join_bank = 1'b0;
    open_mask = {IJ2_NBAND{1'b0}};
    new_bank = ~open_bank_q;

    // retire codestreams
    if (cs_eoc_valid) begin
      pend[cs_eoc_bank*IJ2_NBAND+cs_eoc_band] = 1'b0;
    end

    // release finished banks
    for (bank = 0; bank < IJ2_NBANK; bank = bank + 1) begin
      if (held_q[bank] && pend_q[bank*IJ2_NBAND+:IJ2_NBAND] == {IJ2_NBAND{1'b0}}) begin
        held[bank] = 1'b0;
        joined[bank*IJ2_NBAND+:IJ2_NBAND] = {IJ2_NBAND{1'b0}};
        frame_done = frame_done + 2'd1;
      end
    end

    // detach aborted bands
    for (band = 0; band < IJ2_NBAND; band = band + 1) begin
      if (abort[band]) begin
        detached[band] = 1'b1;
        for (bank = 0; bank < IJ2_NBANK; bank = bank + 1) begin
          if (!joined_q[bank*IJ2_NBAND+band]) begin
            pend[bank*IJ2_NBAND+band] = 1'b0;
          end
        end
      end
    end

    // A SOF that would be held is picked only when no other can be granted,
    // so a held band never keeps a lagging band from the frame it waits for.
    sof_candidates = pix_sof_req & ~grant_q & ~abort;
    for (band = 0; band < IJ2_NBAND; band = band + 1) begin
      if (detached[band]) begin
        sof_blocked[band] = !(lag[band*2+:2] != LAG_CURRENT && held_q[open_bank_q]) &&
            held_q[new_bank];
      end else begin
        sof_blocked[band] = (lag[band*2+:2] != LAG_NEWEST) && (lag[band*2+:2] != LAG_OLDER) &&
            held_q[new_bank];
      end
    end
    if ((sof_candidates & ~sof_blocked) != {IJ2_NBAND{1'b0}}) begin
      sof_candidates = sof_candidates & ~sof_blocked;
    end

    // pick one SOF, lowest band first
    sof_found = 1'b0;
    sof_band  = 2'd0;
    for (band = IJ2_NBAND - 1; band >= 0; band = band - 1) begin
      if (sof_candidates[band]) begin
        sof_found = 1'b1;
        sof_band  = band[1:0];
      end
    end
    sof_lag = lag[sof_band*2+:2];
    sof_detached = detached[sof_band];

    // A detached band rejoins the newest frame while its bank is held, and
    // otherwise opens a new one. An attached band steps to its next frame.
    if (sof_found) begin
      if (sof_detached) begin
        if (sof_lag != LAG_CURRENT && held_q[open_bank_q]) begin
          join_bank = open_bank_q;
          grant[sof_band] = 1'b1;
          lag[sof_band*2+:2] = LAG_CURRENT;
          detached[sof_band] = 1'b0;
          joined[open_bank_q*IJ2_NBAND+sof_band] = 1'b1;
          pend[open_bank_q*IJ2_NBAND+sof_band] = bank_band_mask[open_bank_q*IJ2_NBAND+sof_band];
        end else begin
          open_new = 1'b1;
        end
      end else if (sof_lag == LAG_NEWEST) begin
        join_bank = open_bank_q;
        grant[sof_band] = 1'b1;
        lag[sof_band*2+:2] = LAG_CURRENT;
        joined[open_bank_q*IJ2_NBAND+sof_band] = 1'b1;
      end else if (sof_lag == LAG_OLDER) begin
        join_bank = new_bank;
        grant[sof_band] = 1'b1;
        lag[sof_band*2+:2] = LAG_NEWEST;
        joined[new_bank*IJ2_NBAND+sof_band] = 1'b1;
      end else begin
        open_new = 1'b1;
      end
    end

    // open a frame in the other bank, or hold the SOF
    if (open_new) begin
      if (held_q[new_bank]) begin
        sof_held = 1'b1;
      end else begin
        take_commit = pending | commit_set;
        fill_valid = 1'b1;
        fill_bank = new_bank;
        fill_shadow = take_commit;
        open_mask = take_commit ? shadow_band_mask :
            bank_band_mask[open_bank_q*IJ2_NBAND+:IJ2_NBAND];
        join_bank = new_bank;
        grant[sof_band] = 1'b1;
        detached[sof_band] = 1'b0;
        for (band = 0; band < IJ2_NBAND; band = band + 1) begin
          if (lag[band*2+:2] != LAG_STALE) begin
            lag[band*2+:2] = lag[band*2+:2] + 2'd1;
          end
        end
        lag[sof_band*2+:2] = LAG_CURRENT;
        open_bank = new_bank;
        held[new_bank] = 1'b1;
        pend[new_bank*IJ2_NBAND+:IJ2_NBAND] = open_mask & ~detached;
        joined[new_bank*IJ2_NBAND+:IJ2_NBAND] = {IJ2_NBAND{1'b0}};
        joined[new_bank*IJ2_NBAND+sof_band] = 1'b1;
      end
    end

    if (grant[sof_band]) begin
      grant_bank[sof_band] = join_bank;
    end

    // commit request, a same-cycle SOF takes it
    if (take_commit) begin
      pending = 1'b0;
    end else begin
      pending = (pending | commit_set) & ~commit_withdraw;
    end

    state_d = {grant_bank, grant, joined, pend, held, detached, lag, open_bank, pending};
  end

  // Frame 0 must land in bank 0, so the reset state has bank 1 as the
  // newest bank, free. The state is written every cycle, which rewrites an
  // upset copy from the voted next state and keeps a wide compare off the
  // copies' enable.
  ij2_vote_word #(
      .WIDTH(ST_W),
      .RESET_VALUE({{(ST_W - 2) {1'b0}}, 1'b1, 1'b0})
  ) u_state (
      .clk(clk),
      .rst_n(rst_n),
      .we(1'b1),
      .d(state_d),
      .q(state_q),
      .err_cor(state_err_cor),
      .err_unc(state_err_unc)
  );

  // drive the outputs
  assign regs_sof_grant = grant_q;
  assign regs_sof_bank = state_q[ST_GRANT_BANK+:IJ2_NBAND];
  assign commit_pending = state_q[ST_PENDING];
  assign bank_held = held_q;
  assign bands_in_frame = ({IJ2_NBAND{held_q[0]}} & pend_q[0+:IJ2_NBAND] & joined_q[0+:IJ2_NBAND]) |
      ({IJ2_NBAND{held_q[1]}} & pend_q[IJ2_NBAND+:IJ2_NBAND] & joined_q[IJ2_NBAND+:IJ2_NBAND]);
  assign vote_cor = state_err_cor;
  assign vote_unc = state_err_unc;

endmodule
