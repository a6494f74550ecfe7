// Tier-2 sequencer

`include "ij2_widths.vh"

module ij2_t2_seq (
    input wire clk,
    input wire rst_n,

    // tile message and settings
    input wire tile_accept,
    input wire tile_mode,
    input wire pad_in,
    input wire [`IJ2_DESC_BLK_W-1:0] tile_blocks,
    input wire [`IJ2_LEVEL_W-1:0] levels,
    input wire [`IJ2_NLAYER_W-1:0] layers,
    input wire prog,
    input wire sop,
    input wire eph,
    input wire termall,
    input wire vote_unc,

    // geometry and record reader
    input wire geom_done,
    input wire geom_busy,
    input wire [5:0] geom_nbx,
    input wire [5:0] geom_nby,
    input wire [`IJ2_DESC_BLK_W-1:0] geom_base,
    input wire [2:0] geom_root,
    input wire rec_done,
    input wire pre_done,
    input wire locate_idle,
    input wire [1:0] fetch_pipe,

    // tag-tree build
    input wire [2:0] bl_child,
    input wire [2:0] bl_pend,
    input wire [3:0] bl_px,
    input wire [3:0] bl_py,
    input wire [2:0] bl_level,
    input wire [3:0] level_w,
    input wire [3:0] level_h,
    input wire [2:0] root,

    // block coding
    input wire node_rd_valid,
    input wire node_unc,
    input wire ent_unc,
    input wire any_np,
    input wire [`IJ2_SB_IDX_W-1:0] sb_last,
    input wire [4:0] nbx,
    input wire [4:0] nby,
    input wire incl_before,
    input wire has_passes,
    input wire body_in,
    input wire empty,
    input wire walk_idle,
    input wire [2:0] walk_level,
    input wire walk_tree,
    input wire [3:0] leaf_incl,
    input wire seg_read_done,
    input wire seg_err,
    input wire seg_last,
    input wire seg_rd_valid,
    input wire seg_unc,

    // header writer and tokens
    input wire item_ready,
    input wire hdr_idle,
    input wire raw_ready,
    input wire [2:0] raw_index,
    input wire fsm_tok_ready,
    input wire tok_idle,
    input wire size_last,

    // closing record and memory
    input wire close_known,
    input wire close_dirty,
    input wire [`IJ2_PKT_W-1:0] close_at,
    input wire close_write_done,
    input wire close_vote_unc,
    input wire fault_close,
    input wire queue_rewind,
    input wire mem_ar_ready,
    input wire mem_r_valid,
    input wire mem_b_valid,

    // state and position
    output wire [`IJ2_T2_STATE_W-1:0] state_q,
    output wire [`IJ2_PKT_W-1:0] pkt_q,
    output wire [`IJ2_LAYER_W-1:0] layer_q,
    output wire [`IJ2_LEVEL_W-1:0] res_q,
    output wire [`IJ2_SB_IDX_W-1:0] sb_q,
    output wire [`IJ2_DESC_BLK_W-1:0] k_q,
    output wire [3:0] bx_q,
    output wire [3:0] by_q,
    output wire [`IJ2_DESC_BLK_W-1:0] kbase_q,
    output wire [`IJ2_DESC_BLK_W-1:0] kend_q,
    output wire [`IJ2_PKT_W-1:0] tok_pkt,
    output wire [`IJ2_LAYER_W-1:0] tok_layer,
    output wire [`IJ2_LEVEL_W-1:0] tok_res,
    output wire closed_q,
    output wire vote_logged_q,
    output wire size_mode_q,
    output wire presize_q,
    output wire vote_live,
    output wire state_unc,
    output wire vote_err
);

  `include "ij2_defs.vh"
  `include "ij2_t2_states.vh"

  localparam K_W = IJ2_DESC_BLK_W;
  localparam POS_W = IJ2_PKT_W + IJ2_LAYER_W + IJ2_LEVEL_W + IJ2_SB_IDX_W + K_W + 4 + 4;

  reg [IJ2_T2_STATE_W-1:0] state_d;
  reg [IJ2_PKT_W-1:0] pkt_d;
  reg [IJ2_LAYER_W-1:0] layer_d;
  reg [IJ2_LEVEL_W-1:0] res_d;
  reg [IJ2_SB_IDX_W-1:0] sb_d;
  reg [K_W-1:0] k_d;
  reg [3:0] bx_d;
  reg [3:0] by_d;
  reg closed_d;
  reg vote_logged_d;
  reg size_mode_d;
  reg presize_d;
  reg rewind_d;
  wire rewind_q;
  reg [IJ2_LAYER_W-1:0] back_layer;
  reg [IJ2_LEVEL_W-1:0] back_res;
  wire pos_ahead;
  wire [2*K_W-1:0] bounds_d;
  wire state_vote_err;
  wire position_vote_err;
  wire flag_vote_err;
  wire bounds_vote_cor;
  wire bounds_vote_unc;

  // The voter reports a cycle late, so the cycle after a new tile is written still shows the
  // previous tile's copies and is ignored.
  assign vote_live = (state_q != S_IDLE) && (state_q != S_DIM0);

  // voted state and packet position
  ij2_vote_bit #(
      .WIDTH(IJ2_T2_STATE_W),
      .RESET_VALUE(S_IDLE)
  ) u_state_vote (
      .clk(clk),
      .rst_n(rst_n),
      .d(state_d),
      .q(state_q),
      .err(state_vote_err)
  );

  ij2_vote_bit #(
      .WIDTH(POS_W)
  ) u_position_vote (
      .clk(clk),
      .rst_n(rst_n),
      .d({pkt_d, layer_d, res_d, sb_d, k_d, bx_d, by_d}),
      .q({pkt_q, layer_q, res_q, sb_q, k_q, bx_q, by_q}),
      .err(position_vote_err)
  );

  // step back one packet
  always @(*) begin
    back_layer = layer_q;
    back_res   = res_q;
    if (prog == IJ2_PROG_LRCP) begin
      if (res_q == 3'd0) begin
        back_layer = layer_q - 1'b1;
        back_res   = levels;
      end else begin
        back_res = res_q - 1'b1;
      end
    end else begin
      if (layer_q == 3'd0) begin
        back_layer = layers[IJ2_LAYER_W-1:0] - 1'b1;
        back_res   = res_q - 1'b1;
      end else begin
        back_layer = layer_q - 1'b1;
      end
    end
  end

  // Between the step to the next packet and its start, tokens still queued are the last packet's.
  assign pos_ahead = (state_q == S_P_INIT) || (state_q == S_P_INIT2) || (state_q == S_P_INIT3) ||
      (state_q == S_P_FETCH) || (state_q == S_P_FWAIT) || (state_q == S_P_DRAIN) ||
      (state_q == S_T_DRAIN);
  assign tok_pkt = pos_ahead ? pkt_q - 1'b1 : pkt_q;
  assign tok_layer = pos_ahead ? back_layer : layer_q;
  assign tok_res = pos_ahead ? back_res : res_q;

  // next state and packet position
  always @(*) begin
    state_d = state_q;
    pkt_d = pkt_q;
    layer_d = layer_q;
    res_d = res_q;
    sb_d = sb_q;
    case (state_q)
      S_IDLE: begin
        if (tile_accept) begin
          state_d = S_DIM0;
          pkt_d   = 16'd0;
          layer_d = 3'd0;
          res_d   = 3'd0;
        end
      end
      S_DIM0: state_d = S_DIM1;
      S_DIM1: state_d = S_T_START;
      S_T_START: begin
        if (fsm_tok_ready) begin
          state_d = close_known ? S_GEOM : S_C_RD;
        end
      end
      S_C_RD: begin
        if (mem_ar_ready) begin
          state_d = S_C_WAIT;
        end
      end
      S_C_WAIT: begin
        if (mem_r_valid) begin
          state_d = S_GEOM;
        end
      end
      S_C_WR: begin
        if (close_write_done) begin
          state_d = S_C_RESP;
        end
      end
      S_C_RESP: begin
        if (mem_b_valid) begin
          state_d = S_T_END;
        end
      end
      S_GEOM: state_d = S_GEOM_WAIT;
      S_GEOM_WAIT: begin
        if (geom_done && !geom_busy) begin
          state_d = S_PRE;
        end
      end
      S_PRE: begin
        if (pre_done) begin
          state_d = S_B_SB;
          sb_d = 4'd0;
        end
      end

      // tag-tree build, subband by subband
      S_B_SB: state_d = S_B_SB2;
      S_B_SB2: begin
        if (geom_root == 3'd0 || geom_nbx == 6'd0 || geom_nby == 6'd0) begin
          if (sb_q == {levels, 1'b0} + {1'b0, levels}) begin
            state_d = S_P_INIT;
          end else begin
            sb_d = sb_q + 1'b1;
            state_d = S_B_SB;
          end
        end else begin
          state_d = S_B_RD;
        end
      end
      S_B_RD: begin
        if (bl_child == 3'd3) begin
          state_d = S_B_WAIT;
        end
      end
      S_B_WAIT: begin
        if (bl_pend == 3'd0 || (bl_pend == 3'd1 && node_rd_valid)) begin
          state_d = S_B_WR;
        end
      end
      S_B_WR: begin
        if ({1'b0, bl_px} + 5'd1 < {1'b0, level_w}) begin
          state_d = S_B_RD;
        end else if ({1'b0, bl_py} + 5'd1 < {1'b0, level_h}) begin
          state_d = S_B_RD;
        end else if (bl_level < root) begin
          state_d = S_B_RD;
        end else if (sb_q == {levels, 1'b0} + {1'b0, levels}) begin
          state_d = S_P_INIT;
        end else begin
          sb_d = sb_q + 1'b1;
          state_d = S_B_SB;
        end
      end

      // packet setup and record fetch
      S_P_INIT:  state_d = S_P_INIT2;
      S_P_INIT2: state_d = S_P_INIT3;
      S_P_INIT3: state_d = closed_q ? S_P_DRAIN : S_P_FETCH;
      S_P_FWAIT: begin
        if (fetch_pipe == 2'b00 && locate_idle) begin
          state_d = S_P_DRAIN;
        end
      end

      // The next packet starts once the codestream unit has taken every token of the last one,
      // so the queue never holds two packets. A damaged token seen after the bodies restarts the
      // last packet from here.
      S_P_DRAIN, S_T_DRAIN: begin
        if (tok_idle) begin
          if (rewind_q) begin
            state_d = S_REWIND;
            pkt_d   = tok_pkt;
            layer_d = tok_layer;
            res_d   = tok_res;
          end else begin
            state_d = (state_q == S_T_DRAIN) ? S_T_END : S_P_START;
          end
        end
      end
      S_P_FETCH: begin
        if (rec_done) begin
          state_d = S_P_FWAIT;
        end
      end
      S_P_START: begin
        if (hdr_idle && fsm_tok_ready) begin
          state_d = sop ? S_P_SOP : S_P_BIT1;
        end
      end
      S_REWIND: begin
        if (hdr_idle && fsm_tok_ready) begin
          state_d = sop ? S_P_SOP : S_P_BIT1;
        end
      end
      S_P_SOP: begin
        if (raw_ready && raw_index == 3'd5) begin
          state_d = S_P_BIT1;
        end
      end
      S_P_BIT1: begin
        if (item_ready) begin
          if (closed_q || !any_np) begin
            state_d = S_P_FLUSH;
          end else begin
            state_d = S_K_SB;
            sb_d = (res_q == 3'd0) ? 4'd0 : {res_q, 1'b0} + {1'b0, res_q} - 4'd2;
          end
        end
      end

      // blocks of the packet
      S_K_SB:   state_d = S_K_SB2;
      S_K_SB2: begin
        if (geom_nbx == 6'd0 || geom_nby == 6'd0) begin
          if (sb_q == sb_last) begin
            state_d = S_P_FLUSH;
          end else begin
            sb_d = sb_q + 1'b1;
            state_d = S_K_SB;
          end
        end else begin
          state_d = S_K_RD;
        end
      end
      S_K_RD:   state_d = S_K_WAIT;
      S_K_WAIT: begin
        if (node_rd_valid) begin
          state_d = (node_unc || ent_unc) ? S_REWIND : S_K_DEC;
        end
      end
      S_K_DEC: begin
        if (incl_before) begin
          if (item_ready) begin
            state_d = has_passes ? S_K_CODE : S_K_NEXT;
          end
        end else begin
          state_d = S_W_RD;
        end
      end
      S_W_RD:   state_d = S_W_WAIT;
      S_W_WAIT: begin
        if (node_rd_valid) begin
          state_d = node_unc ? S_REWIND : S_W_UPD;
        end
      end
      S_W_UPD: begin
        if (walk_idle || item_ready) begin
          if (walk_level != 3'd0) begin
            state_d = S_W_RD;
          end else if (!walk_tree && leaf_incl == {1'b0, layer_q}) begin
            state_d = S_W_RD;
          end else if (!walk_tree) begin
            state_d = S_K_NEXT;
          end else begin
            state_d = S_K_CODE;
          end
        end
      end
      S_K_CODE: state_d = S_K_PASS;
      S_K_PASS: begin
        if (item_ready) begin
          state_d = termall ? S_K_SEGADR : S_K_LBLK;
        end
      end
      S_K_LBLK: begin
        if (item_ready) begin
          state_d = termall ? S_K_SEGR : S_K_LEN;
        end
      end

      // one length per pass when every pass is terminated
      S_K_SEGADR: state_d = S_K_SEGRD;
      S_K_SEGRD: begin
        if (seg_read_done) begin
          state_d = S_K_SEGLB;
        end
      end
      S_K_SEGLB: begin
        state_d = seg_err ? S_REWIND : S_K_LBLK;
      end
      S_K_SEGR: state_d = S_K_SEGW;
      S_K_SEGW: begin
        if (seg_rd_valid) begin
          state_d = seg_unc ? S_REWIND : S_K_SEGP;
        end
      end
      S_K_SEGP: begin
        if (item_ready) begin
          state_d = seg_last ? S_K_WR : S_K_SEGR;
        end
      end
      S_K_LEN: begin
        if (item_ready) begin
          state_d = S_K_WR;
        end
      end
      S_K_WR: state_d = S_K_NEXT;
      S_K_NEXT: begin
        if ({1'b0, bx_q} + 5'd1 < nbx || {1'b0, by_q} + 5'd1 < nby) begin
          state_d = S_K_RD;
        end else if (sb_q == sb_last) begin
          state_d = S_P_FLUSH;
        end else begin
          sb_d = sb_q + 1'b1;
          state_d = S_K_SB;
        end
      end

      // end of the header, markers and bodies
      S_P_FLUSH: begin
        if (item_ready) begin
          state_d = S_P_FLWAIT;
        end
      end
      S_P_FLWAIT: begin
        if (hdr_idle) begin
          state_d = eph ? S_P_EPH : S_D_RD;
        end
      end
      S_P_EPH: begin
        if (raw_ready && raw_index == 3'd1) begin
          state_d = S_P_EPHWAIT;
        end
      end
      S_P_EPHWAIT: begin
        if (hdr_idle) begin
          state_d = S_D_RD;
        end
      end
      S_D_RD: begin
        if (empty || k_q == kend_q) begin
          state_d = rewind_q ? S_REWIND : S_P_NEXT;
        end else begin
          state_d = S_D_WAIT;
        end
      end
      S_D_WAIT: begin
        if (node_rd_valid) begin
          state_d = S_D_EMIT;
        end
      end
      S_D_EMIT: begin
        if (fsm_tok_ready || !body_in) begin
          state_d = S_D_RD;
        end
      end
      S_P_NEXT: begin
        pkt_d   = pkt_q + 1'b1;
        state_d = S_P_INIT;
        if (prog == IJ2_PROG_LRCP) begin
          if (res_q == levels) begin
            res_d   = 3'd0;
            layer_d = layer_q + 1'b1;
            if ({1'b0, layer_q} + 4'd1 == layers) begin
              state_d = S_T_DRAIN;
            end
          end else begin
            res_d = res_q + 1'b1;
          end
        end else begin
          if ({1'b0, layer_q} + 4'd1 == layers) begin
            layer_d = 3'd0;
            res_d   = res_q + 1'b1;
            if (res_q == levels) begin
              state_d = S_T_DRAIN;
            end
          end else begin
            layer_d = layer_q + 1'b1;
          end
        end
      end
      S_T_END: begin
        if (close_dirty) begin
          state_d = S_C_WR;
        end else if (presize_q) begin

          // the padded tile is sized first, then coded again with its size in TILE_START
          state_d = S_T_START;
          pkt_d   = 16'd0;
          layer_d = 3'd0;
          res_d   = 3'd0;
        end else if (fsm_tok_ready) begin
          state_d = size_mode_q ? S_SIZE_OUT : S_IDLE;
        end
      end
      S_SIZE_OUT: begin
        if (size_last) begin
          state_d = S_IDLE;
        end
      end
      default: state_d = S_IDLE;
    endcase
  end

  // next block and its place in the subband
  always @(*) begin
    k_d  = k_q;
    bx_d = bx_q;
    by_d = by_q;
    case (state_q)
      S_P_INIT3, S_P_FETCH, S_P_FLWAIT: k_d = kbase_q;
      S_K_SB2: begin
        k_d  = geom_base;
        bx_d = 4'd0;
        by_d = 4'd0;
      end
      S_K_NEXT: begin
        k_d = k_q + 1'b1;
        if ({1'b0, bx_q} + 5'd1 < nbx) begin
          bx_d = bx_q + 1'b1;
        end else begin
          bx_d = 4'd0;
          by_d = by_q + 1'b1;
        end
      end
      S_D_EMIT: begin
        if (fsm_tok_ready || !body_in) begin
          k_d = k_q + 1'b1;
        end
      end
      default: begin
      end
    endcase
  end

  // sequencer flags
  always @(*) begin
    closed_d = closed_q;
    vote_logged_d = vote_logged_q;
    if (vote_unc && vote_live && !vote_logged_q) begin
      vote_logged_d = 1'b1;
    end
    size_mode_d = size_mode_q;
    presize_d   = presize_q;
    rewind_d    = rewind_q;
    if (state_q == S_IDLE && tile_accept) begin
      size_mode_d = tile_mode | pad_in;
      presize_d = (tile_mode == IJ2_TMSG_EMIT) && pad_in;
      closed_d = 1'b0;
      vote_logged_d = 1'b0;
      rewind_d = 1'b0;
    end
    if ((state_q == S_P_DRAIN || state_q == S_T_DRAIN) && tok_idle) begin
      rewind_d = 1'b0;
    end
    if (state_q == S_D_RD && (empty || k_q == kend_q)) begin
      rewind_d = 1'b0;
    end
    if (queue_rewind) begin
      rewind_d = 1'b1;
    end
    if (state_q == S_P_INIT && pkt_q >= close_at) begin
      closed_d = 1'b1;
    end
    if (state_q == S_T_END && !close_dirty && presize_q) begin
      presize_d = 1'b0;
      size_mode_d = IJ2_TMSG_EMIT;
      closed_d = 1'b0;
    end
    if (fault_close) begin
      closed_d = 1'b1;
    end
  end

  ij2_vote_bit #(
      .WIDTH(5)
  ) u_flag_vote (
      .clk(clk),
      .rst_n(rst_n),
      .d({rewind_d, closed_d, vote_logged_d, size_mode_d, presize_d}),
      .q({rewind_q, closed_q, vote_logged_q, size_mode_q, presize_q}),
      .err(flag_vote_err)
  );

  // bounds of the current packet's blocks
  assign bounds_d = {
    (state_q == S_P_INIT) ? geom_base : kbase_q,
    (state_q == S_P_INIT2) ? ((res_q == levels) ? tile_blocks : geom_base) : kend_q
  };

  ij2_vote_word #(
      .WIDTH(2 * K_W)
  ) u_bounds_vote (
      .clk(clk),
      .rst_n(rst_n),
      .we(state_q == S_P_INIT || state_q == S_P_INIT2 || bounds_vote_unc),
      .d(bounds_d),
      .q({kbase_q, kend_q}),
      .err_cor(bounds_vote_cor),
      .err_unc(bounds_vote_unc)
  );

  // Word voters report a cycle late and keep reporting until they are written, so a voted word
  // without majority closes the tile once it is live and is then rewritten from its first copy.
  assign state_unc = (close_vote_unc | bounds_vote_unc) & vote_live;

  assign vote_err  = state_vote_err | position_vote_err | flag_vote_err | bounds_vote_cor;

endmodule
