// Context modeler pass sequencer and quad fetch

module ij2_t1cm_fetch #(
    parameter ENTRY_W = 355
) (
    input wire clk,
    input wire rst_n,

    // block
    input wire       start,
    input wire       abort,
    input wire [6:0] width,
    input wire [6:0] height,
    input wire [4:0] nplanes,
    input wire [3:0] low_plane,
    input wire       vcausal,

    // current pass
    output wire [1:0] pass_kind,
    output wire [4:0] pass_plane,
    output wire       pass_first,
    output wire       pass_last,
    input  wire       pass_done,
    input  wire       wb_busy,

    // state memory reads, one RAM per stripe parity
    output wire [ 1:0] st_en,
    output wire [ 6:0] st_addr0,
    output wire [ 6:0] st_addr1,
    input  wire [ 1:0] st_rd_valid,
    input  wire [63:0] st_rdata0,
    input  wire [63:0] st_rdata1,
    input  wire [ 1:0] st_cor,
    input  wire [ 1:0] st_unc,

    // coefficient memory of the coding bank, one RAM per stripe row
    output wire [  3:0] cf_en,
    output wire         cf_we,
    output wire [  6:0] cf_addr,
    output wire [135:0] cf_wdata,
    input  wire [  3:0] cf_rd_valid,
    input  wire [543:0] cf_rdata,
    input  wire [  3:0] cf_cor,
    input  wire [  3:0] cf_unc,

    // quads for the window stage
    output wire               head_valid,
    input  wire               head_pop,
    output wire [ENTRY_W-1:0] head_data,
    output wire [        9:0] head_edge,

    output wire blk_unc,
    output wire state_unc,
    output wire blk_cor,
    output wire state_cor,
    output wire idle,
    output wire vote_err,
    output wire queue_cor,
    output wire queue_unc
);

  localparam PASS_CUP = 2'd0;
  localparam PASS_SPP = 2'd1;
  localparam PASS_MRP = 2'd2;
  localparam ST_IDLE = 2'd0;
  localparam ST_RUN = 2'd1;
  localparam ST_WAIT = 2'd2;
  localparam TAG_W = 16;
  localparam FIFO_DEPTH = 4;

  wire    [        1:0] state_q;
  wire    [        1:0] kind_q;
  wire    [        4:0] plane_q;
  wire                  first_q;
  wire    [        3:0] s_q;
  wire    [        3:0] q_q;
  reg     [        1:0] state_d;
  reg     [        1:0] kind_d;
  reg     [        4:0] plane_d;
  reg                   first_d;
  reg     [        3:0] s_d;
  reg     [        3:0] q_d;
  wire                  t1_valid_q;
  wire    [  TAG_W-1:0] t1_tag_q;
  wire                  t2_valid_q;
  wire    [  TAG_W-1:0] t2_tag_q;
  wire                  fix_valid_q;
  wire    [        3:0] fix_row_q;
  wire    [        6:0] fix_addr_q;
  wire                  seq_err;
  wire                  tag_err;
  reg     [      135:0] fix_data_q;
  reg                   blk_unc_q;
  reg                   state_unc_q;
  reg                   blk_cor_q;
  reg                   state_cor_q;

  wire    [        4:0] stripes_m1;
  wire    [        4:0] quads_m1;
  wire    [        3:0] nstripes;
  wire    [        3:0] nquads;
  wire                  last_q_in_stripe;
  wire                  last_s;
  wire                  issue;
  wire    [        2:0] fifo_count;
  wire                  fifo_in_ready;
  wire    [        3:0] credit_used;
  wire    [        3:0] s_next;
  wire                  below_ok;
  wire    [        3:0] rows_ok;
  wire    [  TAG_W-1:0] tag_new;

  wire    [        3:0] t2_s;
  wire    [        3:0] t2_q;
  wire                  t2_own;
  wire                  t2_below;
  wire    [        3:0] t2_rows;
  wire                  own_par;
  wire    [       63:0] own_word;
  wire    [       63:0] below_word;
  wire    [        7:0] below_row;
  reg     [      255:0] coef_rows;
  reg     [        3:0] fix_pick;
  reg     [      135:0] fix_pick_data;
  reg     [       15:0] roi_bits;
  wire                  own_cor;
  wire                  own_unc;
  wire                  below_unc;
  wire    [        3:0] row_cor;
  wire    [        3:0] row_unc;
  wire    [ENTRY_W-1:0] entry;

  integer               row;
  integer               col;

  assign stripes_m1 = height[6:2] + {4'd0, height[1:0] != 2'd0} - 5'd1;
  assign quads_m1 = width[6:2] + {4'd0, width[1:0] != 2'd0} - 5'd1;
  assign nstripes = stripes_m1[3:0];
  assign nquads = quads_m1[3:0];
  assign last_q_in_stripe = (q_q == nquads);
  assign last_s = (s_q == nstripes);
  assign s_next = s_q + 4'd1;

  // read one quad: own state, first row of the stripe below, coefficients
  assign below_ok = ~first_q & ~vcausal & ~last_s;
  assign rows_ok[0] = 1'b1;
  assign rows_ok[1] = ({1'b0, s_q, 2'd1} < height);
  assign rows_ok[2] = ({1'b0, s_q, 2'd2} < height);
  assign rows_ok[3] = ({1'b0, s_q, 2'd3} < height);
  assign tag_new = {
    rows_ok, below_ok, ~first_q, last_q_in_stripe & last_s, last_q_in_stripe, q_q, s_q
  };

  // The window holds one quad and needs the next at the queue head, so the
  // queue keeps room for every read in flight. Its count includes the head word.
  assign credit_used = {1'b0, fifo_count} + {3'd0, t1_valid_q} + {3'd0, t2_valid_q};
  assign issue = (state_q == ST_RUN) && !abort && !wb_busy && !fix_valid_q &&
      (credit_used <= FIFO_DEPTH[3:0]);

  // step the pass sequencer
  always @* begin
    state_d = state_q;
    kind_d  = kind_q;
    plane_d = plane_q;
    first_d = first_q;
    s_d     = s_q;
    q_d     = q_q;
    if (abort) begin
      state_d = ST_IDLE;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start) begin
            state_d = ST_RUN;
            kind_d = PASS_CUP;
            plane_d = nplanes - 5'd1;
            first_d = 1'b1;
            s_d = 4'd0;
            q_d = 4'd0;
          end
        end
        ST_RUN: begin
          if (issue) begin
            if (last_q_in_stripe) begin
              q_d = 4'd0;
              s_d = s_next;
              if (last_s) begin
                state_d = ST_WAIT;
              end
            end else begin
              q_d = q_q + 4'd1;
            end
          end
        end
        default: begin
          if (pass_done) begin
            s_d = 4'd0;
            q_d = 4'd0;
            first_d = 1'b0;
            if (pass_last) begin
              state_d = ST_IDLE;
            end else begin
              state_d = ST_RUN;
              case (kind_q)
                PASS_CUP: begin
                  kind_d  = PASS_SPP;
                  plane_d = plane_q - 5'd1;
                end
                PASS_SPP: kind_d = PASS_MRP;
                default:  kind_d = PASS_CUP;
              endcase
            end
          end
        end
      endcase
    end
  end

  ij2_vote_bit #(
      .WIDTH(18),
      .RESET_VALUE({ST_IDLE, PASS_CUP, 5'd0, 1'b1, 4'd0, 4'd0})
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .d({state_d, kind_d, plane_d, first_d, s_d, q_d}),
      .q({state_q, kind_q, plane_q, first_q, s_q, q_q}),
      .err(seq_err)
  );

  assign st_en[0] = issue & ((~first_q & ~s_q[0]) | (below_ok & s_q[0]));
  assign st_en[1] = issue & ((~first_q & s_q[0]) | (below_ok & ~s_q[0]));
  assign st_addr0 = s_q[0] ? {s_next[3:1], q_q} : {s_q[3:1], q_q};
  assign st_addr1 = s_q[0] ? {s_q[3:1], q_q} : {s_next[3:1], q_q};
  assign cf_en = fix_valid_q ? fix_row_q : (issue ? rows_ok : 4'd0);
  assign cf_we = fix_valid_q;
  assign cf_addr = fix_valid_q ? fix_addr_q : {s_q, q_q[3:1]};
  assign cf_wdata = fix_data_q;

  // Tag the reads in flight, and vote the tags with the write-back of a corrected word. They name
  // the quad, rows and RAM word of every read, so a flip there codes or overwrites the wrong word.
  wire [3:0] fix_row_d;
  wire [6:0] fix_addr_d;

  ij2_vote_bit #(
      .WIDTH(2 + 2 * TAG_W + 1 + 4 + 7)
  ) u_tag (
      .clk(clk),
      .rst_n(rst_n),
      .d({issue, t1_valid_q & ~abort, issue ? tag_new : t1_tag_q, t1_tag_q,
          (|row_cor) & ~abort, fix_row_d, fix_addr_d}),
      .q({t1_valid_q, t2_valid_q, t1_tag_q, t2_tag_q, fix_valid_q, fix_row_q, fix_addr_q}),
      .err(tag_err)
  );

  assign vote_err = seq_err | tag_err;

  // assemble the quad as the words arrive
  assign t2_s = t2_tag_q[3:0];
  assign t2_q = t2_tag_q[7:4];
  assign t2_own = t2_tag_q[10];
  assign t2_below = t2_tag_q[11];
  assign t2_rows = t2_tag_q[15:12];
  assign own_par = t2_s[0];

  assign own_word = ~t2_own ? 64'd0 : (own_par ? st_rdata1 : st_rdata0);
  assign below_word = ~t2_below ? 64'd0 : (own_par ? st_rdata0 : st_rdata1);
  assign below_row = {
    below_word[28],
    below_word[24],
    below_word[20],
    below_word[16],
    below_word[12],
    below_word[8],
    below_word[4],
    below_word[0]
  };

  always @(*) begin
    for (row = 0; row < 4; row = row + 1) begin
      coef_rows[64*row+:64] = t2_rows[row] ?
          (t2_q[0] ? cf_rdata[136*row+64+:64] : cf_rdata[136*row+:64]) : 64'd0;
      for (col = 0; col < 4; col = col + 1) begin
        roi_bits[4*col+row] = t2_rows[row] & cf_rdata[136*row+128+4*t2_q[0]+col];
      end
    end
  end

  assign own_cor = t2_valid_q & t2_own & (own_par ? st_cor[1] : st_cor[0]);
  assign own_unc = t2_valid_q & t2_own & (own_par ? st_unc[1] : st_unc[0]);
  assign below_unc = t2_valid_q & t2_below & (own_par ? st_unc[0] : st_unc[1]);
  assign row_cor = {4{t2_valid_q}} & t2_rows & cf_cor;
  assign row_unc = {4{t2_valid_q}} & t2_rows & cf_unc;

  assign entry = {roi_bits, own_cor, t2_tag_q[9:0], coef_rows, below_row, own_word};

  // queue error pulses
  wire [1:0] fifo_cor;
  wire [1:0] fifo_unc;
  wire       edge_valid;
  wire       edge_in_ready;
  wire [2:0] edge_count;

  // The queue keeps its head as a code word and decodes it for the window, so no register between
  // the queue and the window's quad registers is outside the code. An abort drains the queue one
  // word per cycle.
  ij2_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(FIFO_DEPTH),
      .HEAD_REG(1)
  ) u_quad_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (t2_valid_q & ~abort),
      .in_ready (fifo_in_ready),
      .in_data  (entry),
      .out_valid(head_valid),
      .out_ready(head_pop | abort),
      .out_data (head_data),
      .count    (fifo_count),
      .err_cor(fifo_cor[0]),
      .err_unc(fifo_unc[0])
  );

  // The window codes a quad with the first column of the next quad beside it. Those ten bits also
  // go through a small queue of their own, which moves in step with the wide one. Its head keeps
  // a corrected copy beside the code word, so the window's decision path starts at a flop.
  ij2_fifo #(
      .WIDTH(10),
      .DEPTH(FIFO_DEPTH),
      .HEAD_REG(1),
      .HEAD_COPY(1)
  ) u_edge_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (t2_valid_q & ~abort),
      .in_ready (edge_in_ready),
      .in_data  ({below_row[4], below_row[0], own_word[19:16], own_word[3:0]}),
      .out_valid(edge_valid),
      .out_ready(head_pop | abort),
      .out_data (head_edge),
      .count    (edge_count),
      .err_cor(fifo_cor[1]),
      .err_unc(fifo_unc[1])
  );

  // Write one corrected coefficient word back; another row with an error in
  // the same read is corrected again on its next read.
  always @(*) begin
    fix_pick = 4'd0;
    fix_pick_data = cf_rdata[135:0];
    for (row = 3; row >= 0; row = row - 1) begin
      if (row_cor[row]) begin
        fix_pick = 4'd1 << row;
        fix_pick_data = cf_rdata[136*row+:136];
      end
    end
  end

  assign fix_row_d  = fix_pick;
  assign fix_addr_d = (|row_cor) ? {t2_s, t2_q[3:1]} : fix_addr_q;

  always @(posedge clk) begin
    if (|row_cor) begin
      fix_data_q <= fix_pick_data;
    end
  end

  // pulse memory errors
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_unc_q   <= 1'b0;
      state_unc_q <= 1'b0;
      blk_cor_q   <= 1'b0;
      state_cor_q <= 1'b0;
    end else begin
      blk_unc_q   <= |row_unc & ~abort;
      state_unc_q <= (own_unc | below_unc) & ~abort;
      blk_cor_q   <= |row_cor;
      state_cor_q <= own_cor;
    end
  end

  assign pass_kind = kind_q;
  assign pass_plane = plane_q;
  assign pass_first = first_q;
  assign pass_last = (kind_q == PASS_CUP) && (plane_q == {1'b0, low_plane});
  assign blk_unc = blk_unc_q;
  assign state_unc = state_unc_q;
  assign blk_cor = blk_cor_q;
  assign state_cor = state_cor_q;
  assign idle = (state_q == ST_IDLE) && !t1_valid_q && !t2_valid_q && !head_valid &&
      !fix_valid_q;

  // The tags track the read latency, so the read strobes and the queue's
  // ready are not needed; gathered for the linter.
  wire unused_inputs = &{
    1'b0, st_rd_valid, cf_rd_valid, stripes_m1[4], quads_m1[4], fifo_in_ready, below_word,
    edge_valid, edge_in_ready, edge_count
  };

  // queue errors to the unit
  assign queue_cor = |fifo_cor;
  assign queue_unc = |fifo_unc;

endmodule
