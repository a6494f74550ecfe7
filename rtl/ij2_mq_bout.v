// MQ code register and byte-out

module ij2_mq_bout (
    input wire clk,
    input wire rst_n,

    input wire init,
    input wire abort,
    input wire termall,
    input wire pterm,

    // interval stage items
    input  wire        item_valid,
    output wire        item_ready,
    input  wire [49:0] item_data,

    // final codeword bytes
    output wire       byte_valid,
    input  wire       byte_ready,
    output wire [7:0] byte_data,

    // pass ends and the codeword end
    output wire        pass_valid,
    output wire [19:0] pass_bytes,
    output wire [31:0] pass_dist,
    output wire        final_valid,
    output wire [19:0] final_len,
    output wire [31:0] final_dist,

    output wire vote_cor,
    output wire idle
);

  localparam FL_IDLE = 3'd0;
  localparam FL_OUT1 = 3'd1;
  localparam FL_OUT2 = 3'd2;
  localparam FL_LAST = 3'd3;
  localparam FL_PLOOP = 3'd4;
  localparam FL_PBYTE = 3'd5;

  wire        item_pass;
  wire        item_last;
  wire [15:0] item_add;
  wire [ 3:0] item_shift;
  wire [15:0] item_a;
  wire [31:0] item_dist;

  wire [27:0] c_q;
  wire [ 3:0] ct_q;
  wire [ 7:0] b_q;
  reg  [27:0] c_d;
  reg  [ 3:0] ct_d;
  reg  [ 7:0] b_d;
  wire        c_err;
  wire        ct_err;
  wire        b_err;

  reg  [19:0] n_q;
  reg  [ 3:0] rem_q;
  reg         busy_q;
  reg  [ 2:0] fl_q;
  reg  [ 4:0] pt_left_q;
  reg         out_valid_q;
  reg  [ 7:0] out_byte_q;
  reg         pass_valid_q;
  reg  [19:0] pass_bytes_q;
  reg  [31:0] pass_dist_q;
  reg         final_valid_q;
  reg  [19:0] final_len_q;
  reg  [31:0] final_dist_q;

  wire        step_ok;
  wire [27:0] c_added;
  wire [ 3:0] shift_now;
  wire [27:0] c_sum;
  wire        reach;
  wire [ 3:0] shift_used;
  wire [27:0] c_shifted;
  wire [28:0] c_top;
  wire [27:0] c_set;
  wire [27:0] c_flush;

  reg         bo_emit;
  reg  [ 7:0] bo_emit_byte;
  reg  [ 7:0] bo_b;
  reg  [27:0] bo_c;
  reg  [ 3:0] bo_ct;
  reg  [27:0] bo_in;
  reg         do_byteout;
  reg         do_pop;
  reg         do_emit_last;
  reg         do_pass;
  reg         do_final;
  reg  [ 3:0] rem_d;
  reg         busy_d;
  reg  [ 2:0] fl_d;
  reg  [ 4:0] pt_left_d;
  reg         seg_cut;
  reg  [ 7:0] bc;

  assign item_pass = item_data[49];
  assign item_last = item_data[48];
  assign item_add = item_data[19:4];
  assign item_shift = item_data[3:0];
  assign item_a = item_data[47:32];
  assign item_dist = item_data[31:0];

  // Work only when a byte can leave, so a step never has to hold one back.
  assign step_ok = item_valid & (~out_valid_q | byte_ready);

  // add, then shift up to the next byte boundary
  assign c_added = c_q + {12'd0, item_add};
  assign shift_now = busy_q ? rem_q : item_shift;
  assign c_sum = busy_q ? c_q : c_added;
  assign reach = (shift_now >= ct_q);
  assign shift_used = reach ? ct_q : shift_now;
  assign c_shifted = c_sum << shift_used;

  // flush with SETBITS, then two byte-outs
  assign c_top = {1'b0, c_q} + {13'd0, item_a};
  assign c_set = ({1'b0, c_q | 28'h000FFFF} >= c_top) ? ((c_q | 28'h000FFFF) - 28'h0008000) :
      (c_q | 28'h000FFFF);
  assign c_flush = c_q << ct_q;

  // run the byte-out of Annex C, with the carry into the held byte
  always @(*) begin
    bo_emit_byte = b_q;
    bc = b_q + 8'd1;
    if (b_q == 8'hFF) begin
      bo_b  = bo_in[27:20];
      bo_c  = {8'd0, bo_in[19:0]};
      bo_ct = 4'd7;
    end else if (!bo_in[27]) begin
      bo_b  = bo_in[26:19];
      bo_c  = {9'd0, bo_in[18:0]};
      bo_ct = 4'd8;
    end else begin
      bo_emit_byte = bc;
      if (bc == 8'hFF) begin
        bo_b  = {1'b0, bo_in[26:20]};
        bo_c  = {8'd0, bo_in[19:0]};
        bo_ct = 4'd7;
      end else begin
        bo_b  = bo_in[26:19];
        bo_c  = {9'd0, bo_in[18:0]};
        bo_ct = 4'd8;
      end
    end
    bo_emit = (n_q != 20'd0);
  end

  // control the step
  always @(*) begin
    c_d = c_q;
    ct_d = ct_q;
    b_d = b_q;
    rem_d = rem_q;
    busy_d = busy_q;
    fl_d = fl_q;
    pt_left_d = pt_left_q;
    seg_cut = 1'b0;
    bo_in = c_shifted;
    do_byteout = 1'b0;
    do_pop = 1'b0;
    do_emit_last = 1'b0;
    do_pass = 1'b0;
    do_final = 1'b0;
    if (init) begin
      c_d = 28'd0;
      ct_d = 4'd12;
      b_d = 8'd0;
      rem_d = 4'd0;
      busy_d = 1'b0;
      fl_d = FL_IDLE;
    end else if (step_ok && !abort) begin
      if (!item_pass) begin
        if (reach) begin
          do_byteout = 1'b1;
          c_d = bo_c;
          ct_d = bo_ct;
          b_d = bo_b;
          rem_d = shift_now - ct_q;
          busy_d = (shift_now != ct_q);
          do_pop = (shift_now == ct_q);
        end else begin
          c_d = c_shifted;
          ct_d = ct_q - shift_now;
          busy_d = 1'b0;
          do_pop = 1'b1;
        end
      end else if (!item_last && !termall) begin
        do_pass = 1'b1;
        do_pop  = 1'b1;
      end else begin
        case (fl_q)
          FL_IDLE: begin
            if (pterm) begin
              pt_left_d = 5'd12 - {1'b0, ct_q};
              fl_d = FL_PLOOP;
            end else begin
              c_d  = c_set;
              fl_d = FL_OUT1;
            end
          end
          FL_OUT1, FL_OUT2: begin
            bo_in = c_flush;
            do_byteout = 1'b1;
            c_d = bo_c;
            ct_d = bo_ct;
            b_d = bo_b;
            fl_d = (fl_q == FL_OUT1) ? FL_OUT2 : FL_LAST;
          end

          // terminate predictably: push out 12 - CT bits, then one more byte
          FL_PLOOP: begin
            if (pt_left_q[4] || pt_left_q == 5'd0) begin
              fl_d = FL_PBYTE;
            end else begin
              bo_in = c_flush;
              do_byteout = 1'b1;
              c_d = bo_c;
              ct_d = bo_ct;
              b_d = bo_b;
              pt_left_d = pt_left_q - {1'b0, bo_ct};
            end
          end
          FL_PBYTE: begin
            if (b_q != 8'hFF) begin
              bo_in = c_q;
              do_byteout = 1'b1;
              c_d = bo_c;
              ct_d = bo_ct;
              b_d = bo_b;
            end
            fl_d = FL_LAST;
          end
          default: begin
            do_emit_last = ~pterm & (b_q != 8'hFF);
            seg_cut = pterm | (b_q == 8'hFF);
            do_final = item_last;
            do_pass = ~item_last;
            do_pop = 1'b1;
            fl_d = FL_IDLE;
            c_d = 28'd0;
            ct_d = 4'd12;
            b_d = 8'd0;
          end
        endcase
      end
    end
  end

  // vote the code, counter and byte registers
  ij2_vote_bit #(
      .WIDTH(28),
      .RESET_VALUE(28'd0)
  ) u_c_vote (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (c_d),
      .q    (c_q),
      .err  (c_err)
  );

  ij2_vote_bit #(
      .WIDTH(4),
      .RESET_VALUE(4'd12)
  ) u_ct_vote (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (ct_d),
      .q    (ct_q),
      .err  (ct_err)
  );

  ij2_vote_bit #(
      .WIDTH(8),
      .RESET_VALUE(8'd0)
  ) u_b_vote (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (b_d),
      .q    (b_q),
      .err  (b_err)
  );

  // keep step counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n_q <= 20'd0;
      pt_left_q <= 5'd0;
      rem_q <= 4'd0;
      busy_q <= 1'b0;
      fl_q <= FL_IDLE;
    end else begin
      rem_q <= rem_d;
      pt_left_q <= pt_left_d;
      busy_q <= busy_d;
      fl_q <= fl_d;
      if (init || abort) begin
        n_q <= 20'd0;
        busy_q <= 1'b0;
        fl_q <= FL_IDLE;
      end else if (do_byteout) begin
        n_q <= n_q + 20'd1;
      end else if (do_pop && fl_q == FL_LAST) begin
        n_q <= 20'd0;
      end
    end
  end

  // register the output byte
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (init || abort) begin
      out_valid_q <= 1'b0;
    end else if ((do_byteout && bo_emit) || do_emit_last) begin
      out_valid_q <= 1'b1;
    end else if (byte_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (do_byteout && bo_emit) begin
      out_byte_q <= bo_emit_byte;
    end else if (do_emit_last) begin
      out_byte_q <= b_q;
    end
  end

  // Pass and codeword ends follow the bytes they count by one cycle at
  // most, and the record stage waits for the bytes before using them.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid_q  <= 1'b0;
      final_valid_q <= 1'b0;
    end else begin
      pass_valid_q  <= do_pass & ~init & ~abort;
      final_valid_q <= do_final & ~init & ~abort;
    end
  end

  always @(posedge clk) begin
    if (do_pass) begin
      pass_bytes_q <= (fl_q == FL_LAST) ? n_q - {19'd0, seg_cut} : n_q;
      pass_dist_q  <= item_dist;
    end
    if (do_final) begin
      final_len_q  <= n_q - {19'd0, seg_cut};
      final_dist_q <= item_dist;
    end
  end

  assign item_ready = abort | do_pop;
  assign byte_valid = out_valid_q;
  assign byte_data = out_byte_q;
  assign pass_valid = pass_valid_q;
  assign pass_bytes = pass_bytes_q;
  assign pass_dist = pass_dist_q;
  assign final_valid = final_valid_q;
  assign final_len = final_len_q;
  assign final_dist = final_dist_q;
  assign vote_cor = c_err | ct_err | b_err;
  assign idle = ~out_valid_q & ~busy_q & (fl_q == FL_IDLE);

endmodule
