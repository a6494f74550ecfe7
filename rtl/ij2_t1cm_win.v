// Context modeler quad window and decision sequencer

module ij2_t1cm_win #(
    parameter ENTRY_W = 355
) (
    input wire clk,
    input wire rst_n,

    input wire       start,
    input wire       abort,
    input wire [6:0] width,
    input wire [6:0] height,
    input wire       segsym,
    input wire [4:0] roi_shift,

    // current pass
    input  wire [1:0] pass_kind,
    input  wire [4:0] pass_plane,
    input  wire       pass_first,
    input  wire       pass_last,
    output wire       pass_done,
    output wire       block_done,

    // quads from the fetch stage
    input  wire               head_valid,
    output wire               head_pop,
    input  wire [ENTRY_W-1:0] head_data,
    input  wire [        9:0] head_edge,

    // write the state back
    output wire        wb_valid,
    output wire        wb_ram,
    output wire [ 6:0] wb_addr,
    output wire [63:0] wb_data,

    // coding records for the context stage
    output wire        x_valid,
    input  wire        x_ready,
    output wire [ 2:0] x_kind,
    output wire        x_bit,
    output wire [ 7:0] x_nbr,
    output wire [ 3:0] x_nsgn,
    output wire        x_ref,
    output wire [14:0] x_mag,
    output wire        x_neg,
    output wire [ 4:0] x_plane,
    output wire        x_last,

    output wire idle,
    output wire vote_err
);

  localparam PASS_CUP = 2'd0;
  localparam PASS_SPP = 2'd1;
  localparam PASS_MRP = 2'd2;

  localparam K_ZC = 3'd0;
  localparam K_SC = 3'd1;
  localparam K_MR = 3'd2;
  localparam K_RL = 3'd3;
  localparam K_UNI = 3'd4;
  localparam K_PASS = 3'd5;

  localparam PH_NORMAL = 3'd0;
  localparam PH_SIGN = 3'd1;
  localparam PH_UNI1 = 3'd2;
  localparam PH_UNI2 = 3'd3;
  localparam PH_SEG = 3'd4;
  localparam PH_PEND = 3'd5;
  localparam PH_PDONE = 3'd6;

  // name the entry fields
  localparam E_BELOW = 64;
  localparam E_COEF = 72;
  localparam E_S = 328;
  localparam E_Q = 332;
  localparam E_LSTRIPE = 336;
  localparam E_LPASS = 337;
  localparam E_FORCE = 338;
  localparam E_ROI = 339;

  reg             cur_valid_q;
  reg     [  3:0] cur_s_q;
  reg     [  3:0] cur_q_q;
  reg             cur_lstripe_q;
  reg             cur_lpass_q;
  reg             cur_force_q;
  reg     [ 15:0] sig_q;
  reg     [ 15:0] sgn_q;
  reg     [ 15:0] ref_q;
  reg     [ 15:0] vis_q;
  reg     [ 15:0] done_q;
  reg     [239:0] mag_q;
  reg     [ 15:0] neg_q;
  reg     [  7:0] below_q;
  reg             dec_made_q;

  reg     [  3:0] left_sig_q;
  reg     [  3:0] left_sgn_q;
  reg             lb_sig_q;
  reg             lb_sgn_q;
  reg             al_sig_q;
  reg             al_sgn_q;
  reg     [ 63:0] prow_sig_q;
  reg     [ 63:0] prow_sgn_q;

  wire    [  2:0] phase_q;
  reg     [  3:0] sign_i_q;
  reg     [  1:0] rl_r_q;
  reg     [  1:0] seg_cnt_q;
  reg             pass_done_q;
  reg             block_done_q;

  wire            wb_valid_q;
  reg             wb_valid_d;
  wire            wb_ram_q;
  wire    [  6:0] wb_addr_q;
  wire            phase_err;
  wire            wb_err;
  reg     [ 63:0] wb_data_q;

  reg             x_valid_q;
  reg     [  2:0] x_kind_q;
  reg             x_bit_q;
  reg     [  7:0] x_nbr_q;
  reg     [  3:0] x_nsgn_q;
  reg             x_ref_q;
  reg     [ 14:0] x_mag_q;
  reg             x_neg_q;
  reg     [  4:0] x_plane_q;
  reg             x_last_q;

  wire            x_free;
  wire            can_go;
  wire    [  3:0] row_valid;
  wire    [  3:0] col_valid;
  reg     [ 15:0] valid;
  reg     [ 15:0] bitp;
  reg     [ 31:0] mag_word;
  reg     [ 15:0] roi_q;
  wire    [  4:0] plane_roi;
  reg     [ 79:0] plane_eff;
  wire    [ 67:0] prow_sig_ext;
  wire    [ 67:0] prow_sig_win;
  wire    [ 67:0] prow_sgn_win;
  wire    [ 67:0] prow_sgn_ext;
  wire    [  4:0] above_sig;
  wire    [  4:0] above_sgn;
  reg     [ 35:0] wsig;
  reg     [ 35:0] wsgn;
  reg     [127:0] nbr8;
  reg     [ 63:0] nsgn4;
  reg     [ 15:0] nbr_any;
  reg     [ 15:0] elig;
  reg     [  3:0] first;
  wire    [  1:0] first_col;
  wire    [  1:0] first_row;
  wire    [  3:0] col_elig;
  wire    [  3:0] col_nbr;
  wire    [  3:0] col_bits;
  wire            rl_take;
  wire            rl_any;
  reg     [  1:0] rl_row;
  wire    [ 15:0] col_mask;
  wire    [ 15:0] one_hot;
  wire            above_on;
  wire    [  5:0] col_base;

  reg             emit;
  reg     [  2:0] emit_kind;
  reg             emit_bit;
  reg     [  3:0] emit_i;
  reg             emit_last;
  reg             advance;
  reg     [  2:0] phase_d;
  reg     [  3:0] sign_i_d;
  reg     [  1:0] rl_r_d;
  reg     [ 15:0] sig_d;
  reg     [ 15:0] sgn_d;
  reg     [ 15:0] ref_d;
  reg     [ 15:0] vis_d;
  reg     [ 15:0] done_d;
  reg             step;
  reg             finish_pass;

  wire            load;
  wire            need_wb;
  wire    [ 15:0] vis_wb;

  integer         i;
  integer         c;
  integer         r;

  assign x_free = ~x_valid_q | x_ready;

  // A quad is coded once the next quad of its stripe is at the queue head,
  // because that quad supplies the right-hand neighbors.
  assign can_go = cur_valid_q & (cur_lstripe_q | head_valid);

  // Samples in the region code their magnitude shifted up by the ROI shift,
  // so they read bit p - s; plane 31 stands for a plane below their bit 0.
  assign plane_roi = (pass_plane >= roi_shift) ? pass_plane - roi_shift : 5'd31;

  // find the samples inside the block
  assign row_valid[0] = 1'b1;
  assign row_valid[1] = ({1'b0, cur_s_q, 2'd1} < height);
  assign row_valid[2] = ({1'b0, cur_s_q, 2'd2} < height);
  assign row_valid[3] = ({1'b0, cur_s_q, 2'd3} < height);
  assign col_valid[0] = 1'b1;
  assign col_valid[1] = ({1'b0, cur_q_q, 2'd1} < width);
  assign col_valid[2] = ({1'b0, cur_q_q, 2'd2} < width);
  assign col_valid[3] = ({1'b0, cur_q_q, 2'd3} < width);

  always @(*) begin
    for (i = 0; i < 16; i = i + 1) begin
      valid[i] = row_valid[i%4] & col_valid[i/4];
      mag_word = {17'd0, mag_q[15*i+:15]};
      plane_eff[5*i+:5] = roi_q[i] ? plane_roi : pass_plane;
      bitp[i] = mag_word[plane_eff[5*i+:5]];
    end
  end

  // build the six by six significance window around the quad
  assign above_on = (cur_s_q != 4'd0);
  assign col_base = {cur_q_q, 2'd0};
  assign prow_sig_ext = {4'd0, prow_sig_q};
  assign prow_sig_win = prow_sig_ext >> col_base;
  assign prow_sgn_ext = {4'd0, prow_sgn_q};
  assign prow_sgn_win = prow_sgn_ext >> col_base;
  assign above_sig = prow_sig_win[4:0];
  assign above_sgn = prow_sgn_win[4:0];

  always @(*) begin
    wsig = 36'd0;
    wsgn = 36'd0;
    for (c = 0; c < 4; c = c + 1) begin
      wsig[1+c]  = above_on & above_sig[c];
      wsgn[1+c]  = above_on & above_sgn[c];
      wsig[31+c] = below_q[c];
      wsgn[31+c] = below_q[4+c];
      for (r = 0; r < 4; r = r + 1) begin
        wsig[(r+1)*6+c+1] = sig_q[4*c+r];
        wsgn[(r+1)*6+c+1] = sgn_q[4*c+r];
      end
    end
    if (cur_q_q != 4'd0) begin
      wsig[0]  = above_on & al_sig_q;
      wsgn[0]  = above_on & al_sgn_q;
      wsig[30] = lb_sig_q;
      wsgn[30] = lb_sgn_q;
      for (r = 0; r < 4; r = r + 1) begin
        wsig[(r+1)*6] = left_sig_q[r];
        wsgn[(r+1)*6] = left_sgn_q[r];
      end
    end
    if (!cur_lstripe_q) begin
      wsig[5]  = above_on & above_sig[4];
      wsgn[5]  = above_on & above_sgn[4];
      wsig[35] = head_edge[8];
      wsgn[35] = head_edge[9];
      for (r = 0; r < 4; r = r + 1) begin
        wsig[(r+1)*6+5] = head_edge[r];
        wsgn[(r+1)*6+5] = head_edge[4+r];
      end
    end
  end

  // gather the neighbors of every sample: W, E, N, S, NW, NE, SW, SE
  always @(*) begin
    for (c = 0; c < 4; c = c + 1) begin
      for (r = 0; r < 4; r = r + 1) begin
        nbr8[8*(4*c+r)+0] = wsig[(r+1)*6+c];
        nbr8[8*(4*c+r)+1] = wsig[(r+1)*6+c+2];
        nbr8[8*(4*c+r)+2] = wsig[r*6+c+1];
        nbr8[8*(4*c+r)+3] = wsig[(r+2)*6+c+1];
        nbr8[8*(4*c+r)+4] = wsig[r*6+c];
        nbr8[8*(4*c+r)+5] = wsig[r*6+c+2];
        nbr8[8*(4*c+r)+6] = wsig[(r+2)*6+c];
        nbr8[8*(4*c+r)+7] = wsig[(r+2)*6+c+2];
        nsgn4[4*(4*c+r)+0] = wsgn[(r+1)*6+c];
        nsgn4[4*(4*c+r)+1] = wsgn[(r+1)*6+c+2];
        nsgn4[4*(4*c+r)+2] = wsgn[r*6+c+1];
        nsgn4[4*(4*c+r)+3] = wsgn[(r+2)*6+c+1];
        nbr_any[4*c+r] = |nbr8[8*(4*c+r)+:8];
      end
    end
  end

  // Samples the pass still has to code. The significance pass marks every
  // sample up to the one it codes as done, because a sample that gains a
  // significant neighbor behind the scan position waits for the next pass.
  always @(*) begin
    for (i = 0; i < 16; i = i + 1) begin
      case (pass_kind)
        PASS_SPP: elig[i] = valid[i] & ~sig_q[i] & ~vis_q[i] & ~done_q[i] & nbr_any[i];
        PASS_MRP: elig[i] = valid[i] & sig_q[i] & ~vis_q[i] & ~done_q[i];
        default:  elig[i] = valid[i] & ~sig_q[i] & ~vis_q[i] & ~done_q[i];
      endcase
    end
    first = 4'd0;
    for (i = 15; i >= 0; i = i - 1) begin
      if (elig[i]) begin
        first = i[3:0];
      end
    end
  end

  // take run mode for a whole stripe column still to code with no significant neighbor
  assign first_col = first[3:2];
  assign first_row = first[1:0];
  assign col_elig = elig[4*first_col+:4];
  assign col_nbr = nbr_any[4*first_col+:4];
  assign col_bits = bitp[4*first_col+:4];
  assign rl_take = (pass_kind == PASS_CUP) && (first_row == 2'd0) && (col_elig == 4'hF) &&
      (col_nbr == 4'h0) && row_valid[3];
  assign rl_any = |col_bits;
  assign col_mask = 16'hF << {first_col, 2'b00};
  assign one_hot = 16'd1 << first;

  always @(*) begin
    rl_row = 2'd3;
    for (r = 3; r >= 0; r = r - 1) begin
      if (col_bits[r]) begin
        rl_row = r[1:0];
      end
    end
  end

  // code one decision per step
  always @(*) begin
    emit = 1'b0;
    emit_kind = K_ZC;
    emit_bit = 1'b0;
    emit_i = first;
    emit_last = 1'b0;
    advance = 1'b0;
    finish_pass = 1'b0;
    phase_d = phase_q;
    sign_i_d = sign_i_q;
    rl_r_d = rl_r_q;
    sig_d = sig_q;
    sgn_d = sgn_q;
    ref_d = ref_q;
    vis_d = vis_q;
    done_d = done_q;
    step = 1'b0;
    case (phase_q)
      PH_NORMAL: begin
        if (can_go) begin
          if (elig == 16'd0) begin
            step = 1'b1;
            advance = 1'b1;
          end else if (x_free) begin
            step = 1'b1;
            emit = 1'b1;
            if (rl_take) begin
              emit_kind = K_RL;
              emit_bit  = rl_any;
              if (rl_any) begin
                done_d = done_q | (col_mask & ~(16'hFFFE << {first_col, rl_row}));
                sig_d = sig_q | (16'd1 << {first_col, rl_row});
                sgn_d = sgn_q | ({15'd0, neg_q[{first_col, rl_row}]} << {first_col, rl_row});
                rl_r_d = rl_row;
                sign_i_d = {first_col, rl_row};
                phase_d = PH_UNI1;
              end else begin
                done_d  = done_q | col_mask;
                advance = ((elig & ~col_mask) == 16'd0);
              end
            end else begin
              emit_kind = (pass_kind == PASS_MRP) ? K_MR : K_ZC;
              emit_bit  = bitp[first];
              if (pass_kind == PASS_MRP) begin
                done_d  = done_q | one_hot;
                ref_d   = ref_q | one_hot;
                advance = ((elig & ~one_hot) == 16'd0);
              end else begin
                if (pass_kind == PASS_SPP) begin
                  vis_d  = vis_q | one_hot;
                  done_d = done_q | ~(16'hFFFE << first);
                end else begin
                  done_d = done_q | one_hot;
                end
                if (bitp[first]) begin
                  sig_d = sig_q | one_hot;
                  sgn_d = sgn_q | (neg_q[first] ? one_hot : 16'd0);
                  sign_i_d = first;
                  phase_d = PH_SIGN;
                end else begin
                  advance = ((elig & ~one_hot) == 16'd0);
                end
              end
            end
          end
        end
      end
      PH_SIGN: begin
        if (x_free) begin
          step = 1'b1;
          emit = 1'b1;
          emit_kind = K_SC;
          emit_i = sign_i_q;
          emit_bit = neg_q[sign_i_q];
          phase_d = PH_NORMAL;
          advance = (elig == 16'd0);
        end
      end
      PH_UNI1, PH_UNI2: begin
        if (x_free) begin
          step = 1'b1;
          emit = 1'b1;
          emit_kind = K_UNI;
          emit_bit = (phase_q == PH_UNI1) ? rl_r_q[1] : rl_r_q[0];
          phase_d = (phase_q == PH_UNI1) ? PH_UNI2 : PH_SIGN;
        end
      end
      PH_SEG: begin
        if (x_free) begin
          step = 1'b1;
          emit = 1'b1;
          emit_kind = K_UNI;
          emit_bit = ~seg_cnt_q[0];
          if (seg_cnt_q == 2'd3) begin
            phase_d = PH_PEND;
          end
        end
      end
      PH_PEND: begin
        if (x_free) begin
          step = 1'b1;
          emit = 1'b1;
          emit_kind = K_PASS;
          emit_last = pass_last;
          phase_d = PH_PDONE;
        end
      end
      default: begin
        if (!wb_valid_q) begin
          finish_pass = 1'b1;
          phase_d = PH_NORMAL;
        end
      end
    endcase
    if (advance && cur_lpass_q) begin
      phase_d = (segsym && pass_kind == PASS_CUP) ? PH_SEG : PH_PEND;
    end
  end

  // load the next quad
  assign load = ~abort & head_valid &
      ((~cur_valid_q & (phase_q == PH_NORMAL)) | (advance & step & ~cur_lpass_q));
  assign head_pop = load;

  // write back what changed; cleanup clears the visited flags
  assign vis_wb = (pass_kind == PASS_CUP) ? 16'd0 : vis_d;
  assign need_wb = pass_first | cur_force_q | dec_made_q | emit | ((pass_kind == PASS_CUP) & (|vis_q));

  // vote the decision phase
  ij2_vote_bit #(
      .WIDTH(3),
      .RESET_VALUE(PH_NORMAL)
  ) u_phase (
      .clk(clk),
      .rst_n(rst_n),
      .d((abort || start) ? PH_NORMAL : phase_d),
      .q(phase_q),
      .err(phase_err)
  );

  wire [7:0] wb_place_d = (advance && step) ? {cur_s_q[0], cur_s_q[3:1], cur_q_q} :
      {wb_ram_q, wb_addr_q};

  // Vote the state write-back's valid and address, because a flip there writes the quad's state
  // into another quad's word, which the code then takes as correct.
  ij2_vote_bit #(
      .WIDTH(9)
  ) u_wb (
      .clk(clk),
      .rst_n(rst_n),
      .d({wb_valid_d, wb_place_d}),
      .q({wb_valid_q, wb_ram_q, wb_addr_q}),
      .err(wb_err)
  );

  assign vote_err = phase_err | wb_err;

  always @(*) begin
    wb_valid_d = 1'b0;
    if (!abort && !start) begin
      wb_valid_d = advance & step & need_wb;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
      seg_cnt_q <= 2'd0;
      dec_made_q <= 1'b0;
      pass_done_q <= 1'b0;
      block_done_q <= 1'b0;
    end else if (abort || start) begin
      cur_valid_q <= 1'b0;
      seg_cnt_q <= 2'd0;
      dec_made_q <= 1'b0;
      pass_done_q <= 1'b0;
      block_done_q <= 1'b0;
    end else begin
      pass_done_q <= finish_pass;
      block_done_q <= finish_pass & pass_last;
      if (phase_q == PH_SEG && step) begin
        seg_cnt_q <= seg_cnt_q + 2'd1;
      end
      if (load) begin
        cur_valid_q <= 1'b1;
        dec_made_q  <= 1'b0;
      end else if (advance && step) begin
        cur_valid_q <= 1'b0;
        dec_made_q  <= 1'b0;
      end else if (emit) begin
        dec_made_q <= 1'b1;
      end
    end
  end

  // update the quad registers
  always @(posedge clk) begin
    if (step) begin
      sign_i_q <= sign_i_d;
      rl_r_q   <= rl_r_d;
    end
    if (load) begin
      cur_s_q <= head_data[E_S+:4];
      cur_q_q <= head_data[E_Q+:4];
      cur_lstripe_q <= head_data[E_LSTRIPE];
      cur_lpass_q <= head_data[E_LPASS];
      cur_force_q <= head_data[E_FORCE];
      roi_q <= head_data[E_ROI+:16];
      sig_q <= head_data[15:0];
      sgn_q <= head_data[31:16];
      ref_q <= head_data[47:32];
      vis_q <= head_data[63:48];
      done_q <= 16'd0;
      below_q <= head_data[E_BELOW+:8];
      for (c = 0; c < 4; c = c + 1) begin
        for (r = 0; r < 4; r = r + 1) begin
          mag_q[15*(4*c+r)+:15] <= head_data[E_COEF+64*r+16*c+:15];
          neg_q[4*c+r] <= head_data[E_COEF+64*r+16*c+15];
        end
      end
    end else if (step) begin
      sig_q  <= sig_d;
      sgn_q  <= sgn_d;
      ref_q  <= ref_d;
      vis_q  <= vis_d;
      done_q <= done_d;
    end
  end

  // keep neighbors for the next quad and the next stripe
  always @(posedge clk) begin
    if (advance && step) begin
      left_sig_q <= sig_d[15:12];
      left_sgn_q <= sgn_d[15:12];
      lb_sig_q <= below_q[3];
      lb_sgn_q <= below_q[7];
      al_sig_q <= above_sig[3];
      al_sgn_q <= above_sgn[3];
      prow_sig_q[col_base+:4] <= {sig_d[15], sig_d[11], sig_d[7], sig_d[3]};
      prow_sgn_q[col_base+:4] <= {sgn_d[15], sgn_d[11], sgn_d[7], sgn_d[3]};
    end
  end

  // write the state back
  always @(posedge clk) begin
    if (advance && step) begin
      wb_data_q <= {vis_wb, ref_d, sgn_d, sig_d};
    end
  end

  // register the coding record
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_valid_q <= 1'b0;
    end else if (abort || start) begin
      x_valid_q <= 1'b0;
    end else if (emit) begin
      x_valid_q <= 1'b1;
    end else if (x_ready) begin
      x_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      x_kind_q  <= emit_kind;
      x_bit_q   <= emit_bit;
      x_nbr_q   <= nbr8[8*emit_i+:8];
      x_nsgn_q  <= nsgn4[4*emit_i+:4];
      x_ref_q   <= ref_q[emit_i];
      x_mag_q   <= mag_q[15*emit_i+:15];
      x_neg_q   <= neg_q[emit_i];
      x_plane_q <= plane_eff[5*emit_i+:5];
      x_last_q  <= emit_last;
    end
  end

  assign pass_done = pass_done_q;
  assign block_done = block_done_q;
  assign wb_valid = wb_valid_q;
  assign wb_ram = wb_ram_q;
  assign wb_addr = wb_addr_q;
  assign wb_data = wb_data_q;
  assign x_valid = x_valid_q;
  assign x_kind = x_kind_q;
  assign x_bit = x_bit_q;
  assign x_nbr = x_nbr_q;
  assign x_nsgn = x_nsgn_q;
  assign x_ref = x_ref_q;
  assign x_mag = x_mag_q;
  assign x_neg = x_neg_q;
  assign x_plane = x_plane_q;
  assign x_last = x_last_q;
  assign idle = ~cur_valid_q & (phase_q == PH_NORMAL) & ~x_valid_q & ~wb_valid_q;

  // Bits this unit leaves unused, gathered for the linter.
  wire unused_bits = &{1'b0, prow_sig_win[67:5], prow_sgn_win[67:5]};

endmodule
