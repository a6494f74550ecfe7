// Synchronous FIFO with SECDED words

module ij2_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter HEAD_REG = 0,
    parameter HEAD_COPY = 0,
    parameter IN_STAGE = 0,
    parameter DROP_UNC = 0,
    parameter SYNDROME_SELECT = 0
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   in_valid,
    output wire                   in_ready,
    input  wire [      WIDTH-1:0] in_data,
    output wire                   out_valid,
    input  wire                   out_ready,
    output wire [      WIDTH-1:0] out_data,
    output wire [$clog2(DEPTH):0] count,
    output wire                   err_cor,
    output wire                   err_unc
);

  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = PTR_W + 1;
  localparam FLAG_W = ((HEAD_REG != 0) || (DROP_UNC != 0)) ? 1 : 0;
  localparam STATE_W = 2 * PTR_W + COUNT_W + FLAG_W;
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH[COUNT_W-1:0];

  // The code needs four data bits at least, so narrower words are coded with zero padding
  // that is never stored.
  localparam CODED_W = (WIDTH < 4) ? 4 : WIDTH;
  localparam CHK_W = $clog2(CODED_W + $clog2(CODED_W) + 1) + 1;
  localparam STORE_W = WIDTH + CHK_W;

  // Check bits are kept apart from the data, so a queue that fills the flop array limit with
  // data still fits.
  reg  [    WIDTH-1:0] store_q    [0:DEPTH-1];
  reg  [    CHK_W-1:0] check_q    [0:DEPTH-1];

  wire [  CODED_W-1:0] enc_data;
  wire [CODED_W+CHK_W-1:0] enc_code;
  wire [  STORE_W-1:0] head_word;
  wire [CODED_W+CHK_W-1:0] dec_code;
  wire [  CODED_W-1:0] dec_data;
  wire                 dec_err_cor;
  wire                 dec_err_unc;

  wire [  STATE_W-1:0] state_d;
  wire [  STATE_W-1:0] state_q;
  wire                 state_err;
  reg  [    PTR_W-1:0] wr_ptr_d;
  reg  [    PTR_W-1:0] rd_ptr_d;
  reg  [  COUNT_W-1:0] count_d;
  wire [    PTR_W-1:0] wr_ptr_q;
  wire [    PTR_W-1:0] rd_ptr_q;
  wire [  COUNT_W-1:0] count_q;

  reg                  err_cor_q;
  reg                  err_unc_q;

  wire                 live_q;
  wire                 in_fire;
  wire                 out_fire;
  wire                 store_push;
  wire                 store_pop;
  wire                 head_flag_d;
  wire                 head_flag_q;
  wire                 head_valid_q;
  wire                 head_drop;
  wire                 wr_valid;
  wire [    WIDTH-1:0] wr_data;
  wire                 stage_valid_q;
  wire                 stage_err;
  wire [    WIDTH-1:0] head_data;
  wire                 copy_err;
  reg  [    WIDTH-1:0] out_word;

  // pad narrow words
  generate
    if (WIDTH < 4) begin : g_pad
      assign enc_data = {{(4 - WIDTH) {1'b0}}, wr_data};
      assign dec_code = {head_word[STORE_W-1:WIDTH], {(4 - WIDTH) {1'b0}}, head_word[WIDTH-1:0]};
    end else begin : g_full
      assign enc_data = wr_data;
      assign dec_code = head_word;
    end
  endgenerate

  // hold the input ready low in reset
  ij2_live u_live (
      .clk  (clk),
      .rst_n(rst_n),
      .live (live_q)
  );

  // handshakes
  assign in_fire  = in_valid & in_ready;
  assign out_fire = out_valid & out_ready;

  // Register the word ahead of the encoder when asked, so the write cycle holds no encoder. The
  // stage is voted because the word has no check bits yet, and it always moves on at the next
  // edge, as in_ready keeps a place for it.
  generate
    if (IN_STAGE != 0) begin : g_stage
      wire [WIDTH:0] stage_q;
      wire [WIDTH:0] stage_d;

      assign stage_d = {in_fire, in_fire ? in_data : stage_q[WIDTH-1:0]};

      ij2_vote_bit #(
          .WIDTH(WIDTH + 1)
      ) u_stage (
          .clk  (clk),
          .rst_n(rst_n),
          .d    (stage_d),
          .q    (stage_q),
          .err  (stage_err)
      );

      assign stage_valid_q = stage_q[WIDTH];
      assign wr_valid = stage_valid_q;
      assign wr_data  = stage_q[WIDTH-1:0];
      assign in_ready = live_q & (({1'b0, count_q} + {{COUNT_W{1'b0}}, stage_valid_q}) <
          {1'b0, COUNT_FULL});
    end else begin : g_no_stage
      assign stage_valid_q = 1'b0;
      assign stage_err = 1'b0;
      assign wr_valid = in_fire;
      assign wr_data  = in_data;
      assign in_ready = live_q & (count_q != COUNT_FULL);
    end
  endgenerate

  // step pointers and occupancy
  always @(*) begin
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    count_d  = count_q;
    if (store_push) begin
      wr_ptr_d = wr_ptr_q + 1'b1;
    end
    if (store_pop) begin
      rd_ptr_d = rd_ptr_q + 1'b1;
    end
    if (store_push && !store_pop) begin
      count_d = count_q + 1'b1;
    end else if (store_pop && !store_push) begin
      count_d = count_q - 1'b1;
    end
  end

  // vote pointers, occupancy and head flag
  generate
    if (FLAG_W != 0) begin : g_state_flag
      assign state_d = {head_flag_d, count_d, rd_ptr_d, wr_ptr_d};
      assign head_flag_q = state_q[STATE_W-1];
    end else begin : g_state
      assign state_d = {count_d, rd_ptr_d, wr_ptr_d};
      assign head_flag_q = 1'b0;
    end
  endgenerate

  ij2_vote_bit #(
      .WIDTH(STATE_W)
  ) u_state (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (state_d),
      .q    (state_q),
      .err  (state_err)
  );

  assign wr_ptr_q = state_q[PTR_W-1:0];
  assign rd_ptr_q = state_q[2*PTR_W-1:PTR_W];
  assign count_q  = state_q[2*PTR_W+:COUNT_W];

  // encode on the way in
  ij2_secded_enc #(
      .DATA_W(CODED_W)
  ) u_enc (
      .data(enc_data),
      .code(enc_code)
  );

  always @(posedge clk) begin
    if (store_push) begin
      store_q[wr_ptr_q] <= wr_data;
      check_q[wr_ptr_q] <= enc_code[CODED_W+:CHK_W];
    end
  end

  // pick the oldest word
  generate
    if (HEAD_REG != 0) begin : g_head
      reg  [STORE_W-1:0] head_code_q;
      wire               head_load;
      wire               store_empty;

      // The head register holds the code word as stored and loads whenever it is empty or
      // taken. A word meets an empty array only when it can go straight to the register.
      assign head_load   = ~head_valid_q | out_fire;
      assign store_empty = (count_q == {COUNT_W{1'b0}});
      assign store_pop   = head_load & ~store_empty;
      assign store_push  = wr_valid & ~(head_load & store_empty);

      assign head_valid_q = head_flag_q;
      assign head_flag_d  = head_load ? (~store_empty | wr_valid) : head_valid_q;
      assign head_drop    = 1'b0;

      // load the raw head word
      always @(posedge clk) begin
        if (store_pop) begin
          head_code_q <= {check_q[rd_ptr_q], store_q[rd_ptr_q]};
        end else if (head_load && wr_valid) begin
          head_code_q <= {enc_code[CODED_W+:CHK_W], wr_data};
        end
      end

      assign head_word = head_code_q;
      assign out_valid = head_valid_q;
      assign count     = count_q + {{PTR_W{1'b0}}, head_valid_q} + {{PTR_W{1'b0}}, stage_valid_q};

      // The copy option keeps the head's data a second time, corrected as it is loaded, and
      // drives the output from it, so no decoder lies between the head and the consumer. A copy
      // that differs from the corrected code word when its word is taken counts as uncorrectable,
      // because the consumer may already have used it.
      if (HEAD_COPY != 0) begin : g_copy
        reg  [      WIDTH-1:0] head_copy_q;
        wire [CODED_W+CHK_W-1:0] fill_code;
        wire [      CODED_W-1:0] fill_data;
        wire                     fill_err_cor;
        wire                     fill_err_unc;
        wire [      WIDTH-1:0] fill_word;

        // correct the oldest stored word
        if (WIDTH < 4) begin : g_fill_pad
          assign fill_code = {check_q[rd_ptr_q], {(4 - WIDTH) {1'b0}}, store_q[rd_ptr_q]};
        end else begin : g_fill_full
          assign fill_code = {check_q[rd_ptr_q], store_q[rd_ptr_q]};
        end

        ij2_secded_dec #(
            .DATA_W(CODED_W)
        ) u_fill_dec (
            .code   (fill_code),
            .data   (fill_data),
            .err_cor(fill_err_cor),
            .err_unc(fill_err_unc)
        );

        assign fill_word = fill_err_cor ? fill_data[WIDTH-1:0] : store_q[rd_ptr_q];

        // load the copy with the head
        always @(posedge clk) begin
          if (store_pop) begin
            head_copy_q <= fill_word;
          end else if (head_load && wr_valid) begin
            head_copy_q <= wr_data;
          end
        end

        assign head_data = head_copy_q;
        assign copy_err  = (head_copy_q != out_word);

        // The head's own decoder counts a flip of the stored word when it is taken.
        wire unused_fill = &{1'b0, fill_err_unc};
      end else begin : g_no_copy
        assign head_data = out_word;
        assign copy_err  = 1'b0;
      end
    end else if (DROP_UNC != 0) begin : g_drop
      wire head_present;

      // A head is offered only after a cycle in which the decoder found it correctable, so
      // out_valid comes from flops. An uncorrectable head is dropped in that cycle instead. The
      // check costs every head a cycle, which suits a queue of rare words such as events.
      assign head_present = (count_q != {COUNT_W{1'b0}});
      assign head_drop    = head_present & ~head_flag_q & dec_err_unc;
      assign store_pop    = out_fire | head_drop;
      assign store_push   = wr_valid;

      assign head_flag_d = ~store_pop & head_present & (head_flag_q | ~dec_err_unc);

      assign head_valid_q = 1'b0;
      assign head_word = {check_q[rd_ptr_q], store_q[rd_ptr_q]};
      assign out_valid = head_present & head_flag_q;
      assign count     = count_q + {{PTR_W{1'b0}}, stage_valid_q};
      assign head_data = out_word;
      assign copy_err  = 1'b0;
    end else begin : g_direct
      assign store_pop  = out_fire;
      assign store_push = wr_valid;

      assign head_valid_q = 1'b0;
      assign head_flag_d  = 1'b0;
      assign head_drop    = 1'b0;

      assign head_word = {check_q[rd_ptr_q], store_q[rd_ptr_q]};
      assign out_valid = (count_q != {COUNT_W{1'b0}});
      assign count     = count_q + {{PTR_W{1'b0}}, stage_valid_q};
      assign head_data = out_word;
      assign copy_err  = 1'b0;
    end
  endgenerate

  // correct the oldest word
  ij2_secded_dec #(
      .DATA_W(CODED_W)
  ) u_dec (
      .code   (dec_code),
      .data   (dec_data),
      .err_cor(dec_err_cor),
      .err_unc(dec_err_unc)
  );

  // Take the decoded word only when a correction was made. The logic is the same, but a word
  // with unknown bits, such as a padding beat read from an unwritten RAM word, then keeps its known
  // bits in simulation instead of turning wholly unknown through the syndrome. SYNDROME_SELECT
  // takes it whenever the syndrome is not zero, which gives the same word, known bits included,
  // and keeps the match of every column and the wide OR behind it off the data path.
  wire out_select;

  generate
    if (SYNDROME_SELECT != 0) begin : g_syndrome_select
      wire [CODED_W+CHK_W-1:0] select_code;

      // recode the head, which shares its gates with the decoder's own encoder
      ij2_secded_enc #(
          .DATA_W(CODED_W)
      ) u_select_enc (
          .data(dec_code[CODED_W-1:0]),
          .code(select_code)
      );

      assign out_select = (select_code[CODED_W+:CHK_W] != dec_code[CODED_W+:CHK_W]);

      wire unused_select = &{1'b0, select_code[CODED_W-1:0]};
    end else begin : g_cor_select
      assign out_select = dec_err_cor;
    end
  endgenerate

  always @(*) begin
    out_word = head_word[WIDTH-1:0];
    if (out_select) begin
      out_word = dec_data[WIDTH-1:0];
    end
  end

  assign out_data = head_data;

  // Data bits of the code word, the decoded padding and the unused head flag, gathered for the
  // linter.
  wire unused_code = &{1'b0, enc_code[CODED_W-1:0], dec_data, head_flag_d, head_flag_q, head_valid_q};

  // Count a word once, when it is taken, because the oldest word can wait many cycles.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_cor_q <= 1'b0;
      err_unc_q <= 1'b0;
    end else begin
      err_cor_q <= out_fire & dec_err_cor;
      err_unc_q <= (out_fire & (dec_err_unc | copy_err)) | head_drop;
    end
  end

  assign err_cor = err_cor_q | state_err | stage_err;
  assign err_unc = err_unc_q;

endmodule
