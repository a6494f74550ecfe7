// FIFO and register slice test

module tb_fifo_lane #(
    parameter int  DEPTH = 4,
    parameter int  WIDTH = 16,
    parameter bit  SLICE = 1'b0,
    parameter bit  VOTED = 1'b0,
    parameter bit  HEAD  = 1'b0,
    parameter bit  STAGE = 1'b0,
    parameter bit  DROP  = 1'b0,
    parameter bit  SYNDROME = 1'b0,
    parameter int  SEED  = 1
) (
    input  logic clk,
    input  logic rst_n,
    input  int   in_pct,
    input  int   out_pct,
    output int   moved,
    output int   errors
);

  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [WIDTH-1:0] expect_q[$];
  bit spoiled_q[$];
  int pending_flip = -1;
  bit head_fresh = 0;
  int head_hits = 0;
  int array_hits = 0;
  int stage_hits = 0;
  int drop_count = 0;
  int want_cor = 0;
  int want_unc = 0;
  int cor_seen = 0;
  int unc_seen = 0;
  logic [WIDTH-1:0] next_word;
  logic err_cor;
  logic err_unc;
  logic dropped;
  int unsigned rng;

  // words the lane can hold, the head register counted and the input stage not
  localparam int CAPACITY = SLICE ? 2 : DEPTH + int'(HEAD);

  if (SLICE) begin : g_slice
    assign dropped = 1'b0;

    ij2_reg_slice #(
        .WIDTH(WIDTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .err_cor  (err_cor),
        .err_unc  (err_unc)
    );

    // count the reported errors
    always @(posedge clk) begin
      if (rst_n) begin
        cor_seen += int'(err_cor);
        unc_seen += int'(err_unc);
      end
    end

    // Flip a held word once only, because a second flip would make it uncorrectable
    bit flip_held = 0;
    always @(posedge clk) if (out_valid && out_ready) flip_held = 0;

    // Flip one bit of the held main word, or one copy of a valid flag
    task automatic upset(bit in_flags, int unsigned pick, output bit applied);
      int bit_index;
      applied = 0;
      if (in_flags) begin
        bit_index = pick % 2;
        case ((pick / 7) % 3)
          0: g_slice.u_dut.u_flags.copy_a_q[bit_index] = ~g_slice.u_dut.u_flags.copy_a_q[bit_index];
          1: g_slice.u_dut.u_flags.copy_b_q[bit_index] = ~g_slice.u_dut.u_flags.copy_b_q[bit_index];
          default: g_slice.u_dut.u_flags.copy_c_q[bit_index] = ~g_slice.u_dut.u_flags.copy_c_q[bit_index];
        endcase
        applied = 1;
      end else if (g_slice.u_dut.main_valid_q && !flip_held) begin
        bit_index = pick % $bits(g_slice.u_dut.main_code_q);
        g_slice.u_dut.main_code_q[bit_index] = ~g_slice.u_dut.main_code_q[bit_index];
        flip_held = 1;
        applied = 1;
      end
    endtask

    ij2_vr_chk #(
        .WIDTH(WIDTH),
        .NAME ("ij2_reg_slice output")
    ) u_out_chk (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(out_valid),
        .ready(out_ready),
        .data (out_data)
    );
  end else if (VOTED) begin : g_vote
    logic [$clog2(DEPTH):0] count;
    assign dropped = 1'b0;
    ij2_fifo_vote #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count),
        .err_cor  (err_cor)
    );
    assign err_unc = 1'b0;

    // count the reported errors
    always @(posedge clk) begin
      if (rst_n) cor_seen += int'(err_cor);
    end

    // Flip two neighbouring bits of one copy of the voted words and pointers
    task automatic upset(int unsigned pick, output bit applied);
      int bit_index;
      int state_w;
      state_w = $bits(g_vote.u_dut.u_state.copy_a_q);
      bit_index = pick % state_w;
      for (int step = 0; step < 2; step++) begin
        case ((pick / 7) % 3)
          0: g_vote.u_dut.u_state.copy_a_q[bit_index] = ~g_vote.u_dut.u_state.copy_a_q[bit_index];
          1: g_vote.u_dut.u_state.copy_b_q[bit_index] = ~g_vote.u_dut.u_state.copy_b_q[bit_index];
          default: g_vote.u_dut.u_state.copy_c_q[bit_index] = ~g_vote.u_dut.u_state.copy_c_q[bit_index];
        endcase
        bit_index = (bit_index + 1) % state_w;
      end
      applied = 1;
    endtask
  end else begin : g_fifo
    logic [$clog2(DEPTH):0] count;
    ij2_fifo #(
        .WIDTH   (WIDTH),
        .DEPTH   (DEPTH),
        .HEAD_REG(HEAD),
        .IN_STAGE(STAGE),
        .DROP_UNC(DROP),
        .SYNDROME_SELECT(SYNDROME)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count),
        .err_cor  (err_cor),
        .err_unc  (err_unc)
    );

    // count the reported errors
    always @(posedge clk) begin
      if (rst_n) begin
        cor_seen += int'(err_cor);
        unc_seen += int'(err_unc);
      end
    end

    assign dropped = g_fifo.u_dut.head_drop;

    // Flip one stored bit, check bits above the data
    task automatic flip_stored(int slot, int bit_index);
      if (bit_index < WIDTH) g_fifo.u_dut.store_q[slot][bit_index] = ~g_fifo.u_dut.store_q[slot][bit_index];
      else g_fifo.u_dut.check_q[slot][bit_index-WIDTH] = ~g_fifo.u_dut.check_q[slot][bit_index-WIDTH];
    endtask

    // Apply the head register and input stage flips that the upset tasks ask for. Only some
    // queues have them, so the flips go through events rather than tasks that name them.
    int head_flip_bits[$];
    event head_flip_go;
    int stage_flip_bits[$];
    int stage_flip_copy;
    event stage_flip_go;

    if (HEAD) begin : g_reach_head
      always @(head_flip_go) begin
        foreach (head_flip_bits[index]) begin
          g_fifo.u_dut.g_head.head_code_q[head_flip_bits[index]] =
              ~g_fifo.u_dut.g_head.head_code_q[head_flip_bits[index]];
        end
        head_flip_bits.delete();
      end
    end

    if (STAGE) begin : g_reach_stage
      always @(stage_flip_go) begin
        foreach (stage_flip_bits[index]) begin
          case (stage_flip_copy)
            0: g_fifo.u_dut.g_stage.u_stage.copy_a_q[stage_flip_bits[index]] =
                   ~g_fifo.u_dut.g_stage.u_stage.copy_a_q[stage_flip_bits[index]];
            1: g_fifo.u_dut.g_stage.u_stage.copy_b_q[stage_flip_bits[index]] =
                   ~g_fifo.u_dut.g_stage.u_stage.copy_b_q[stage_flip_bits[index]];
            default: g_fifo.u_dut.g_stage.u_stage.copy_c_q[stage_flip_bits[index]] =
                   ~g_fifo.u_dut.g_stage.u_stage.copy_c_q[stage_flip_bits[index]];
          endcase
        end
        stage_flip_bits.delete();
      end
    end

    // Flip bits of one copy of the input stage while it holds a word, which the vote repairs
    // before the word is coded
    task automatic upset_stage(int bits, int unsigned pick, output bit applied);
      int bit_index;
      applied = 0;
      if (!g_fifo.u_dut.stage_valid_q) return;
      bit_index = pick % (WIDTH + 1);
      stage_flip_copy = (pick / 7) % 3;
      stage_flip_bits.push_back(bit_index);
      if (bits > 1) stage_flip_bits.push_back((bit_index + 1) % (WIDTH + 1));
      ->stage_flip_go;
      stage_hits++;
      want_cor++;
      applied = 1;
    endtask

    // Flip bits of the head register, or of one word behind it. A double flip changes the
    // output, so it only hits a head that no transfer was waiting on at the last edge.
    task automatic upset_head(int bits, int unsigned pick, int held, int store_w, output bit applied);
      int slot;
      int bit_index;
      applied = 0;
      if (pending_flip >= 0 || !g_fifo.u_dut.head_valid_q ||
          expect_q.size() != held + 1 + int'(g_fifo.u_dut.stage_valid_q)) return;
      bit_index = pick % store_w;
      if ((pick / 11) % 2 == 0) begin
        if (bits > 1 && !head_fresh) return;
        pending_flip = 0;
        head_hits++;
        head_flip_bits.push_back(bit_index);
        if (bits > 1) head_flip_bits.push_back((bit_index + 1) % store_w);
        ->head_flip_go;
      end else begin
        if (held == 0) return;
        pending_flip = 1 + (pick / 3) % held;
        array_hits++;
        slot = (int'(g_fifo.u_dut.rd_ptr_q) + pending_flip - 1) % DEPTH;
        flip_stored(slot, bit_index);
        if (bits > 1) flip_stored(slot, (bit_index + 1) % store_w);
      end
      if (bits > 1) spoiled_q[pending_flip] = 1'b1;
      if (bits > 1) want_unc++;
      else want_cor++;
      applied = 1;
    endtask

    // Flip bits of one held word, or one bit of one copy of the pointers and count
    task automatic upset(bit in_state, int bits, int unsigned pick, output bit applied);
      int store_w;
      int held;
      int slot;
      int bit_index;
      store_w = WIDTH + $bits(g_fifo.u_dut.check_q[0]);
      held = int'(g_fifo.u_dut.count_q);
      applied = 0;
      if (STAGE && !in_state && (pick / 13) % 3 == 0) begin
        upset_stage(bits, pick, applied);
      end else if (HEAD && !in_state) begin
        upset_head(bits, pick, held, store_w, applied);
      end else if (in_state) begin
        bit_index = pick % $bits(g_fifo.u_dut.u_state.copy_a_q);
        case ((pick / 7) % 3)
          0: g_fifo.u_dut.u_state.copy_a_q[bit_index] = ~g_fifo.u_dut.u_state.copy_a_q[bit_index];
          1: g_fifo.u_dut.u_state.copy_b_q[bit_index] = ~g_fifo.u_dut.u_state.copy_b_q[bit_index];
          default: g_fifo.u_dut.u_state.copy_c_q[bit_index] = ~g_fifo.u_dut.u_state.copy_c_q[bit_index];
        endcase
        want_cor++;
        applied = 1;
      end else if (held > bits - 1 && pending_flip < 0 &&
                   held + int'(g_fifo.u_dut.stage_valid_q) == expect_q.size()) begin
        // Keep a double flip off the oldest word, whose output must not change while it waits.
        pending_flip = (bits > 1) ? 1 + (pick / 3) % (held - 1) : (pick / 3) % held;
        slot = (int'(g_fifo.u_dut.rd_ptr_q) + pending_flip) % DEPTH;
        bit_index = pick % store_w;
        flip_stored(slot, bit_index);
        if (bits > 1) begin
          flip_stored(slot, (bit_index + 1) % store_w);
          spoiled_q[pending_flip] = 1'b1;
          want_unc++;
        end else begin
          want_cor++;
        end
        array_hits++;
        applied = 1;
      end
    endtask

    ij2_fifo_chk #(
        .WIDTH   (WIDTH),
        .DEPTH   (DEPTH),
        .HEAD_REG(HEAD),
        .IN_STAGE(STAGE),
        .DROP_UNC(DROP)
    ) u_chk (.*);
  end

  ij2_vr_chk #(
      .WIDTH(WIDTH),
      .NAME ("test input")
  ) u_in_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(in_valid),
      .ready(in_ready),
      .data (in_data)
  );

  function automatic int unsigned roll();
    rng = rng * 1664525 + 1013904223;
    return (rng >> 8) % 100;
  endfunction

  initial begin
    rng = SEED;
    next_word = WIDTH'(SEED * 977);
  end

  // driver and scoreboard
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_data <= '0;
      out_ready <= 1'b0;
      expect_q.delete();
      spoiled_q.delete();
      pending_flip = -1;
    end else begin
      head_fresh = !out_valid || out_ready;
      if (in_valid && in_ready) begin
        expect_q.push_back(in_data);
        spoiled_q.push_back(1'b0);
      end
      // A lane that drops uncorrectable words must drop exactly the spoiled ones
      if (dropped) begin
        if (expect_q.size() == 0 || !spoiled_q[0]) begin
          errors++;
          $error("lane depth %0d: dropped a word that was not spoiled", DEPTH);
        end
        drop_count++;
        if (expect_q.size() != 0) begin
          void'(expect_q.pop_front());
          void'(spoiled_q.pop_front());
          if (pending_flip >= 0) pending_flip--;
        end
      end
      if (out_valid && out_ready) begin
        if (expect_q.size() == 0) begin
          errors++;
          $error("lane depth %0d: output with nothing written", DEPTH);
        end else begin
          if (DROP && spoiled_q[0]) begin
            errors++;
            $error("lane depth %0d: passed on a spoiled word", DEPTH);
          end else if (out_data !== expect_q[0] && !spoiled_q[0]) begin
            errors++;
            $error("lane depth %0d: got %h, expected %h", DEPTH, out_data, expect_q[0]);
          end
          void'(expect_q.pop_front());
          void'(spoiled_q.pop_front());
          if (pending_flip >= 0) pending_flip--;
        end
        moved++;
      end
      if (!in_valid || in_ready) begin
        in_valid <= (roll() < in_pct);
        next_word = next_word * 5 + 1;
        in_data <= next_word;
      end
      out_ready <= (roll() < out_pct);
    end
  end

endmodule

module tb_fifo;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  // Assert reset by an edge before the first clock, so the reset-cleared flops that hold the
  // readies low are cleared before anything samples them, as a power-on reset does.
  initial #0.25 rst_n = 1'b0;

  int in_pct = 50;
  int out_pct = 50;
  localparam int LANES = 13;
  localparam int DROP_LANE = 11;
  localparam int CODED = 9;

  int moved[LANES];
  int errors[LANES];
  int passed = 0;
  int failed = 0;

  tb_fifo_lane #(
      .DEPTH(2),
      .SEED (11)
  ) u_lane_d2 (
      .clk,
      .rst_n,
      .in_pct,
      .out_pct,
      .moved (moved[0]),
      .errors(errors[0])
  );
  tb_fifo_lane #(
      .DEPTH(4),
      .SEED (12)
  ) u_lane_d4 (
      .clk,
      .rst_n,
      .in_pct,
      .out_pct,
      .moved (moved[1]),
      .errors(errors[1])
  );
  tb_fifo_lane #(
      .DEPTH(16),
      .SEED (13)
  ) u_lane_d16 (
      .clk,
      .rst_n,
      .in_pct,
      .out_pct,
      .moved (moved[2]),
      .errors(errors[2])
  );
  tb_fifo_lane #(
      .DEPTH(32),
      .SEED (14)
  ) u_lane_d32 (
      .clk,
      .rst_n,
      .in_pct,
      .out_pct,
      .moved (moved[3]),
      .errors(errors[3])
  );
  tb_fifo_lane #(
      .DEPTH(16),
      .VOTED(1'b1),
      .SEED (17)
  ) u_lane_vote (
      .clk,
      .rst_n,
      .in_pct,
      .out_pct,
      .moved (moved[6]),
      .errors(errors[6])
  );
  tb_fifo_lane #(
      .SLICE(1'b1),
      .SEED (15)
  ) u_lane_slice (
      .clk,
      .rst_n,
      .in_pct,
      .out_pct,
      .moved (moved[4]),
      .errors(errors[4])
  );
  tb_fifo_lane #(
      .DEPTH(4),
      .WIDTH(2),
      .SEED (16)
  ) u_lane_narrow (
      .clk,
      .rst_n,
      .in_pct,
      .out_pct,
      .moved (moved[5]),
      .errors(errors[5])
  );
  tb_fifo_lane #(
      .DEPTH(2),
      .HEAD (1'b1),
      .SEED (18)
  ) u_lane_head2 (
      .clk,
      .rst_n,
      .in_pct,
      .out_pct,
      .moved (moved[7]),
      .errors(errors[7])
  );
  tb_fifo_lane #(
      .DEPTH(8),
      .WIDTH(3),
      .HEAD (1'b1),
      .SEED (19)
  ) u_lane_head8 (
      .clk,
      .rst_n,
      .in_pct,
      .out_pct,
      .moved (moved[8]),
      .errors(errors[8])
  );
  tb_fifo_lane #(
      .DEPTH(4),
      .STAGE(1'b1),
      .SEED (20)
  ) u_lane_stage4 (
      .clk,
      .rst_n,
      .in_pct,
      .out_pct,
      .moved (moved[9]),
      .errors(errors[9])
  );
  tb_fifo_lane #(
      .DEPTH(2),
      .WIDTH(3),
      .HEAD (1'b1),
      .STAGE(1'b1),
      .SEED (21)
  ) u_lane_both2 (
      .clk,
      .rst_n,
      .in_pct,
      .out_pct,
      .moved (moved[10]),
      .errors(errors[10])
  );
  tb_fifo_lane #(
      .DEPTH(4),
      .DROP (1'b1),
      .SEED (22)
  ) u_lane_drop4 (
      .clk,
      .rst_n,
      .in_pct,
      .out_pct,
      .moved (moved[11]),
      .errors(errors[11])
  );
  tb_fifo_lane #(
      .DEPTH(8),
      .HEAD (1'b1),
      .STAGE(1'b1),
      .SYNDROME(1'b1),
      .SEED (23)
  ) u_lane_syndrome8 (
      .clk,
      .rst_n,
      .in_pct,
      .out_pct,
      .moved (moved[12]),
      .errors(errors[12])
  );

  int unsigned upset_rng = 99;

  // Drain the lanes so that every flipped word is read
  task automatic drain();
    in_pct = 0;
    out_pct = 100;
    repeat (60) @(posedge clk);
  endtask

  string fifo_lane_names[CODED] = '{"d4", "d16", "narrow", "head2", "head8", "stage4", "both2", "drop4",
                                           "syndrome8"};

  // Counts of the SECDED lanes, in the order of fifo_lane_names: reported corrections and
  // uncorrectable words, the counts the lane's flips call for, and where its flips landed
  typedef struct {
    int cor;
    int unc;
    int want_cor;
    int want_unc;
    int head;
    int array;
    int stage;
  } lane_counts_t;

  function automatic lane_counts_t counts_of(int cor, int unc, int want_cor, int want_unc, int head,
                                             int array, int stage);
    lane_counts_t counts;
    counts = '{cor, unc, want_cor, want_unc, head, array, stage};
    return counts;
  endfunction

  // Gather one lane's counts
`define TB_FIFO_LANE_COUNTS(lane) \
    counts_of(lane.cor_seen, lane.unc_seen, lane.want_cor, lane.want_unc, lane.head_hits, \
              lane.array_hits, lane.stage_hits)

  function automatic void fifo_lane_counts(output lane_counts_t counts[CODED]);
    counts[0] = `TB_FIFO_LANE_COUNTS(u_lane_d4);
    counts[1] = `TB_FIFO_LANE_COUNTS(u_lane_d16);
    counts[2] = `TB_FIFO_LANE_COUNTS(u_lane_narrow);
    counts[3] = `TB_FIFO_LANE_COUNTS(u_lane_head2);
    counts[4] = `TB_FIFO_LANE_COUNTS(u_lane_head8);
    counts[5] = `TB_FIFO_LANE_COUNTS(u_lane_stage4);
    counts[6] = `TB_FIFO_LANE_COUNTS(u_lane_both2);
    counts[7] = `TB_FIFO_LANE_COUNTS(u_lane_drop4);
    counts[8] = `TB_FIFO_LANE_COUNTS(u_lane_syndrome8);
  endfunction

  // Flip stored words and voted copies in the SECDED lanes and count what they report
  task automatic check_upsets(string name, bit in_state, int bits, int rounds);
    lane_counts_t counts_before[CODED];
    lane_counts_t counts_after[CODED];
    int flips[CODED];
    int errors_before;
    int drops_before;
    errors_before = total(errors);
    drops_before = u_lane_drop4.drop_count;
    fifo_lane_counts(counts_before);
    foreach (flips[lane]) flips[lane] = 0;
    in_pct = 60;
    out_pct = 40;
    for (int round = 0; round < rounds; round++) begin
      bit applied;
      repeat (15) @(negedge clk);
      upset_rng = upset_rng * 1664525 + 1013904223;
      case (round % CODED)
        0: u_lane_d4.g_fifo.upset(in_state, bits, upset_rng >> 4, applied);
        1: u_lane_d16.g_fifo.upset(in_state, bits, upset_rng >> 4, applied);
        2: u_lane_narrow.g_fifo.upset(in_state, bits, upset_rng >> 4, applied);
        3: u_lane_head2.g_fifo.upset(in_state, bits, upset_rng >> 4, applied);
        4: u_lane_head8.g_fifo.upset(in_state, bits, upset_rng >> 4, applied);
        5: u_lane_stage4.g_fifo.upset(in_state, bits, upset_rng >> 4, applied);
        6: u_lane_both2.g_fifo.upset(in_state, bits, upset_rng >> 4, applied);
        8: u_lane_syndrome8.g_fifo.upset(in_state, bits, upset_rng >> 4, applied);
        default: u_lane_drop4.g_fifo.upset(in_state, bits, upset_rng >> 4, applied);
      endcase
      flips[round%CODED] += int'(applied);
    end
    drain();
    in_pct = 50;
    out_pct = 50;
    fifo_lane_counts(counts_after);
    foreach (flips[lane]) begin
      check_lane_errors(name, fifo_lane_names[lane], flips[lane],
                        counts_after[lane].cor - counts_before[lane].cor,
                        counts_after[lane].unc - counts_before[lane].unc,
                        counts_after[lane].want_cor - counts_before[lane].want_cor,
                        counts_after[lane].want_unc - counts_before[lane].want_unc);
    end
    if (!in_state) begin
      check_split(name, "head2", counts_after[3].head - counts_before[3].head,
                  counts_after[3].array - counts_before[3].array, -1);
      check_split(name, "head8", counts_after[4].head - counts_before[4].head,
                  counts_after[4].array - counts_before[4].array, -1);
      check_split(name, "stage4", -1, counts_after[5].array - counts_before[5].array,
                  counts_after[5].stage - counts_before[5].stage);
      check_split(name, "both2", counts_after[6].head - counts_before[6].head,
                  counts_after[6].array - counts_before[6].array,
                  counts_after[6].stage - counts_before[6].stage);
      check_split(name, "syndrome8", counts_after[8].head - counts_before[8].head,
                  counts_after[8].array - counts_before[8].array,
                  counts_after[8].stage - counts_before[8].stage);
    end

    // Every double flip of the dropping lane hits a word that is not yet offered, so each must
    // be dropped, and no single flip may be
    begin
      int drops;
      int want;
      drops = u_lane_drop4.drop_count - drops_before;
      want = (bits > 1 && !in_state) ? flips[7] : 0;
      if (drops == want) begin
        passed++;
        $display("tb_fifo: %s, lane drop4: %0d words dropped", name, drops);
      end else begin
        failed++;
        $display("tb_fifo: %s, lane drop4 FAILED: %0d words dropped, %0d expected", name, drops, want);
      end
    end
    if (total(errors) == errors_before) passed++;
    else begin
      failed++;
      $display("tb_fifo: %s changed an output word", name);
    end
  endtask

  // Flip pairs of bits in one copy of the voted FIFO and count the corrections
  task automatic check_voted_upsets(string name, int rounds);
    int cor_before;
    int flips;
    int errors_before;
    errors_before = total(errors);
    cor_before = u_lane_vote.cor_seen;
    flips = 0;
    in_pct = 60;
    out_pct = 40;
    for (int round = 0; round < rounds; round++) begin
      bit applied;
      repeat (15) @(negedge clk);
      upset_rng = upset_rng * 1664525 + 1013904223;
      u_lane_vote.g_vote.upset(upset_rng >> 4, applied);
      flips += int'(applied);
    end
    drain();
    in_pct = 50;
    out_pct = 50;
    check_lane_errors(name, "voted", flips, u_lane_vote.cor_seen - cor_before, 0, flips, 0);
    if (total(errors) == errors_before) passed++;
    else begin
      failed++;
      $display("tb_fifo: %s changed an output word", name);
    end
  endtask

  // Flip held slice words and valid flag copies, one at a time, and count the corrections
  task automatic check_slice_upsets(string name, bit in_flags, int rounds);
    int cor_before;
    int unc_before;
    int flips;
    int errors_before;
    errors_before = total(errors);
    cor_before = u_lane_slice.cor_seen;
    unc_before = u_lane_slice.unc_seen;
    flips = 0;
    in_pct = 60;
    out_pct = 40;
    for (int round = 0; round < rounds; round++) begin
      bit applied;
      repeat (15) @(negedge clk);
      upset_rng = upset_rng * 1664525 + 1013904223;
      u_lane_slice.g_slice.upset(in_flags, upset_rng >> 4, applied);
      flips += int'(applied);
    end
    drain();
    in_pct = 50;
    out_pct = 50;
    check_lane_errors(name, "slice", flips, u_lane_slice.cor_seen - cor_before,
                      u_lane_slice.unc_seen - unc_before, flips, 0);
    if (total(errors) == errors_before) passed++;
    else begin
      failed++;
      $display("tb_fifo: %s changed an output word", name);
    end
  endtask

  // A lane with a head register or an input stage must have been hit there and in its array.
  // A count of -1 stands for a part the lane does not have.
  task automatic check_split(string name, string lane, int head, int array, int stage);
    string where;
    where = $sformatf("%0d in the array", array);
    if (head >= 0) where = {where, $sformatf(", %0d in the head register", head)};
    if (stage >= 0) where = {where, $sformatf(", %0d in the input stage", stage)};
    if (head != 0 && array > 0 && stage != 0) begin
      passed++;
      $display("tb_fifo: %s, lane %s: %s", name, lane, where);
    end else begin
      failed++;
      $display("tb_fifo: %s, lane %s FAILED: %s", name, lane, where);
    end
  endtask

  task automatic check_lane_errors(string name, string lane, int flips, int cor, int unc,
                                   int want_cor, int want_unc);
    if (flips > 0 && cor == want_cor && unc == want_unc) begin
      passed++;
      $display("tb_fifo: %s, lane %s: %0d flips, %0d corrected, %0d uncorrectable", name, lane,
               flips, cor, unc);
    end else begin
      failed++;
      $display("tb_fifo: %s, lane %s FAILED: %0d flips, %0d corrected, %0d uncorrectable", name,
               lane, flips, cor, unc);
    end
  endtask

  function automatic int total(ref int values[LANES]);
    int sum = 0;
    foreach (values[lane]) sum += values[lane];
    return sum;
  endfunction

  task automatic phase(string name, int in_rate, int out_rate, int cycles);
    int errors_before = total(errors);
    int moved_before = total(moved);
    in_pct = in_rate;
    out_pct = out_rate;
    repeat (cycles) @(posedge clk);
    if (total(errors) == errors_before && total(moved) > moved_before) begin
      passed++;
      $display("tb_fifo: %s passed, %0d words moved", name, total(moved) - moved_before);
    end else begin
      failed++;
      $display("tb_fifo: %s FAILED", name);
    end
  endtask

  // Count the lanes that show in_ready
  function automatic int lanes_ready();
    return int'(u_lane_d2.in_ready) + int'(u_lane_d4.in_ready) + int'(u_lane_d16.in_ready) +
        int'(u_lane_d32.in_ready) + int'(u_lane_vote.in_ready) + int'(u_lane_slice.in_ready) +
        int'(u_lane_narrow.in_ready) + int'(u_lane_head2.in_ready) + int'(u_lane_head8.in_ready) +
        int'(u_lane_stage4.in_ready) + int'(u_lane_both2.in_ready) + int'(u_lane_drop4.in_ready) +
        int'(u_lane_syndrome8.in_ready);
  endfunction

  // Compare one lane's held words, taken from its scoreboard, and its handshakes with a full or
  // an empty queue
  task automatic check_fill(string lane, int held, int capacity, bit in_ready, bit out_valid,
                            bit full);
    int want;
    want = full ? capacity : 0;
    if (held == want && in_ready == !full && out_valid == full) passed++;
    else begin
      failed++;
      $display("tb_fifo: %s lane %s FAILED: %0d words held of %0d, in_ready %0b, out_valid %0b",
               full ? "full" : "empty", lane, held, capacity, in_ready, out_valid);
    end
  endtask

  // Check one lane against its capacity
`define TB_FIFO_CHECK_FILL(name, lane) \
    check_fill(name, lane.expect_q.size(), lane.CAPACITY, lane.in_ready, lane.out_valid, full)

  // Fill every lane with the reader stopped, then drain it, and check that each holds its
  // capacity exactly
  task automatic check_capacity();
    int failed_before = failed;
    in_pct = 100;
    out_pct = 0;
    repeat (80) @(negedge clk);
    for (int pass = 0; pass < 2; pass++) begin
      bit full = (pass == 0);
      `TB_FIFO_CHECK_FILL("d2", u_lane_d2);
      `TB_FIFO_CHECK_FILL("d4", u_lane_d4);
      `TB_FIFO_CHECK_FILL("d16", u_lane_d16);
      `TB_FIFO_CHECK_FILL("d32", u_lane_d32);
      `TB_FIFO_CHECK_FILL("voted", u_lane_vote);
      `TB_FIFO_CHECK_FILL("slice", u_lane_slice);
      `TB_FIFO_CHECK_FILL("narrow", u_lane_narrow);
      `TB_FIFO_CHECK_FILL("head2", u_lane_head2);
      `TB_FIFO_CHECK_FILL("head8", u_lane_head8);
      `TB_FIFO_CHECK_FILL("stage4", u_lane_stage4);
      `TB_FIFO_CHECK_FILL("both2", u_lane_both2);
      `TB_FIFO_CHECK_FILL("drop4", u_lane_drop4);
      `TB_FIFO_CHECK_FILL("syndrome8", u_lane_syndrome8);
      if (full) begin
        in_pct = 0;
        out_pct = 100;
        repeat (80) @(negedge clk);
      end
    end
    in_pct = 50;
    out_pct = 50;
    if (failed == failed_before) $display("tb_fifo: every lane holds its capacity and drains empty");
  endtask

  // Hold reset for some cycles, release it between edges and check that every in_ready stays
  // low in reset and up to the first edge after it, and is high after that edge.
  task automatic check_reset_ready(string name, int cycles);
    int early = 0;
    rst_n = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      early += lanes_ready();
    end
    rst_n = 1'b1;
    #0.5;
    early += lanes_ready();
    @(negedge clk);
    if (early == 0 && lanes_ready() == LANES) begin
      passed++;
      $display("tb_fifo: %s, every lane ready from the first edge after reset", name);
    end else begin
      failed++;
      $display("tb_fifo: %s FAILED: %0d early readies, %0d of %0d lanes ready after the first edge",
               name, early, lanes_ready(), LANES);
    end
  endtask

  // throughput at full rate
  task automatic check_rate();
    int start_count[LANES];
    start_count = moved;
    in_pct = 100;
    out_pct = 100;
    repeat (20) @(posedge clk);
    start_count = moved;
    repeat (200) @(posedge clk);
    foreach (moved[lane]) begin
      // A queue that checks every head before it offers it moves a word every two cycles
      int want = (lane == DROP_LANE) ? 99 : 198;
      if (moved[lane] - start_count[lane] >= want) passed++;
      else begin
        failed++;
        $display("tb_fifo: lane %0d moved %0d words in 200 cycles", lane, moved[lane] - start_count[lane]);
      end
    end
    $display("tb_fifo: full-rate streaming checked");
  endtask

  initial begin
    check_reset_ready("first reset", 3);
    phase("balanced traffic", 50, 50, 3000);
    phase("slow reader", 90, 20, 3000);
    phase("slow writer", 20, 90, 3000);
    check_rate();
    check_capacity();
    phase("bursty traffic", 70, 70, 3000);

    // reset in mid-traffic
    in_pct = 80;
    out_pct = 30;
    repeat (50) @(negedge clk);
    check_reset_ready("reset in mid-traffic", 2);
    phase("traffic after reset", 60, 60, 2000);

    // Leave the upsets out under the bound proof properties, which assume no upset
    if (!$test$plusargs("no_upsets")) begin
      check_upsets("single flips in held words", 1'b0, 1, 420);
      check_upsets("double flips in held words", 1'b0, 2, 350);
      check_upsets("flips in pointer and count copies", 1'b1, 1, 420);
      check_voted_upsets("double flips in one copy of a voted FIFO", 200);
      check_slice_upsets("single flips in slice words", 1'b0, 200);
      check_slice_upsets("flips in slice valid copies", 1'b1, 100);
      phase("traffic after upsets", 50, 50, 2000);
    end

    $display("tb_fifo: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_fifo failed");
    $finish;
  end

  initial begin
    #200000;
    $fatal(1, "tb_fifo: watchdog expired");
  end

endmodule
