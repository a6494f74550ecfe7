// Dispatcher reorder buffer entry store

module ij2_disp_rob (
    input wire clk,
    input wire rst_n,

    // allocation at the tail
    input  wire        in_valid,
    output wire        in_ready,
    input  wire [80:0] in_data,

    // retirement at the head
    output wire        out_valid,
    input  wire        out_ready,
    output wire [80:0] out_data,
    output wire        out_unc,
    output wire        out_key_lost,

    // corrected entry at retirement and voted copy
    output wire        err_cor,
    output wire        vote_err
);

  `include "ij2_defs.vh"

  localparam ENTRY_W = 81;
  localparam CODE_W = ENTRY_W + 8;
  localparam ADDR_W = IJ2_JOBID_W - 1;
  localparam NWORD = IJ2_ROB_DEPTH / 2;
  localparam KEY_DESC_W = IJ2_DESC_BLK_LSB + IJ2_DESC_BLK_W;
  localparam KEY_W = KEY_DESC_W + 1;
  localparam KEY_CODE_W = KEY_W + $clog2(KEY_W + $clog2(KEY_W) + 1) + 1;
  localparam SLOT_W = CODE_W + KEY_CODE_W;

  // Two entries share one RAM word, so that allocation and retirement at one entry per cycle
  // each need the single port only every other cycle. Words being filled or waiting for the
  // port are read from their own registers. Every register holds an entry as its code word
  // ({key copy code, entry code}), so that an upset anywhere between allocation and retirement
  // is corrected by the decoders at the head.
  wire [IJ2_JOBID_W-1:0] tail_q;
  wire [IJ2_JOBID_W-1:0] head_q;
  wire [  IJ2_JOBID_W:0] count_q;
  reg  [     SLOT_W-1:0] even_q;
  wire                   pend_valid_q;
  wire [     ADDR_W-1:0] pend_word_q;
  reg  [   2*SLOT_W-1:0] pend_data_q;
  wire                   read_valid_q;
  wire [     ADDR_W-1:0] read_word_q;
  wire [            1:0] held_valid_q;
  wire [     ADDR_W-1:0] held_word_q  [0:1];
  reg  [   2*SLOT_W-1:0] held_data_q  [0:1];
  reg  [IJ2_JOBID_W-1:0] tail_d;
  reg  [IJ2_JOBID_W-1:0] head_d;
  reg  [  IJ2_JOBID_W:0] count_d;
  reg                    pend_valid_d;
  reg  [     ADDR_W-1:0] pend_word_d;
  reg  [            1:0] held_valid_d;
  reg  [     ADDR_W-1:0] held_word_d  [0:1];
  reg                    err_cor_q;

  wire                   push;
  wire                   pop;
  wire [     ADDR_W-1:0] head_word;
  wire [     ADDR_W-1:0] next_word;
  wire                   head_odd;
  wire [  IJ2_JOBID_W:0] span;
  wire                   head_in_even;
  wire                   head_in_pend;
  wire                   head_held;
  wire                   next_held;
  wire                   head_stored;
  wire                   next_stored;
  wire                   read_head;
  wire                   read_next;
  wire                   ram_en;
  wire                   ram_we;
  wire [     ADDR_W-1:0] ram_addr;
  wire [     SLOT_W-1:0] in_code;
  wire [   2*CODE_W-1:0] ram_wcode;
  wire [   2*CODE_W-1:0] ram_rcode;
  wire [2*KEY_CODE_W-1:0] key_wcode;
  wire [2*KEY_CODE_W-1:0] key_rcode;
  wire [   2*SLOT_W-1:0] read_pair;
  wire [   2*SLOT_W-1:0] head_pair;
  wire [     SLOT_W-1:0] head_code;
  wire [    ENTRY_W-1:0] head_data;
  wire [      KEY_W-1:0] head_key;
  wire                   dec_cor;
  wire                   dec_unc;
  wire                   key_cor;
  wire                   key_unc;
  wire                   live_q;

  // hold allocation off until the first edge after reset
  ij2_live u_live (
      .clk(clk),
      .rst_n(rst_n),
      .live(live_q)
  );

  assign in_ready = live_q & (count_q != IJ2_ROB_DEPTH[IJ2_JOBID_W:0]);
  assign push = in_valid & in_ready;
  assign pop = out_valid & out_ready;

  assign head_word = head_q[IJ2_JOBID_W-1:1];
  assign next_word = head_word + 1'b1;
  assign head_odd = head_q[0];

  // count entries from the start of the head word
  assign span = count_q + {{IJ2_JOBID_W{1'b0}}, head_odd};

  // locate the head entry
  assign head_in_even = (count_q != 0) & ~head_odd & tail_q[0] & (tail_q[IJ2_JOBID_W-1:1] == head_word);
  assign head_in_pend = (count_q != 0) & pend_valid_q & (pend_word_q == head_word);
  assign head_held = held_valid_q[head_word[0]] & (held_word_q[head_word[0]] == head_word);
  assign next_held = held_valid_q[next_word[0]] & (held_word_q[next_word[0]] == next_word);

  // find complete words already in the RAM
  assign head_stored = (span >= 2) & ~(pend_valid_q & (pend_word_q == head_word));
  assign next_stored = (span >= 4) & ~(pend_valid_q & (pend_word_q == next_word));

  // read the head word, else fetch the next one, after any pending write
  assign read_head = ~pend_valid_q & head_stored & ~head_held &
      ~(read_valid_q & (read_word_q == head_word));
  assign read_next = ~pend_valid_q & ~read_head & next_stored & ~next_held &
      ~(read_valid_q & (read_word_q == next_word));

  assign ram_en = pend_valid_q | read_head | read_next;
  assign ram_we = pend_valid_q;
  assign ram_addr = pend_valid_q ? pend_word_q : (read_head ? head_word : next_word);

  // encode the entry and its key copy at allocation
  ij2_secded_enc #(
      .DATA_W(ENTRY_W)
  ) u_enc (
      .data(in_data),
      .code(in_code[CODE_W-1:0])
  );

  // Keep a second, separately coded copy of the fields that name the entry: kind, bank, band,
  // tile, slot, resolution, subband, block and the re-encode flag. A double flip in the entry
  // then still retires and logs the block that was allocated.
  ij2_secded_enc #(
      .DATA_W(KEY_W)
  ) u_key_enc (
      .data({in_data[ENTRY_W-1], in_data[KEY_DESC_W-1:0]}),
      .code(in_code[SLOT_W-1:CODE_W])
  );

  // Each entry of a word has check bits of its own, so that a word with one bad entry still
  // retires the other one normally. The entry codes go to u_ram, the key codes to u_key_ram.
  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half
      assign ram_wcode[half*CODE_W+:CODE_W] = pend_data_q[half*SLOT_W+:CODE_W];
      assign key_wcode[half*KEY_CODE_W+:KEY_CODE_W] = pend_data_q[half*SLOT_W+CODE_W+:KEY_CODE_W];
      assign read_pair[half*SLOT_W+:SLOT_W] = {key_rcode[half*KEY_CODE_W+:KEY_CODE_W],
                                               ram_rcode[half*CODE_W+:CODE_W]};
    end
  endgenerate

  ij2_ram_sp #(
      .WIDTH (2 * CODE_W),
      .DEPTH (NWORD),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk(clk),
      .en(ram_en),
      .we(ram_we),
      .addr(ram_addr),
      .wdata(ram_wcode),
      .rdata(ram_rcode)
  );

  ij2_ram_sp #(
      .WIDTH (2 * KEY_CODE_W),
      .DEPTH (NWORD),
      .ADDR_W(ADDR_W)
  ) u_key_ram (
      .clk(clk),
      .en(ram_en),
      .we(ram_we),
      .addr(ram_addr),
      .wdata(key_wcode),
      .rdata(key_rcode)
  );

  // select the head entry
  assign head_pair = head_in_pend ? pend_data_q : held_data_q[head_word[0]];
  assign head_code = head_in_even ? even_q :
      (head_odd ? head_pair[2*SLOT_W-1:SLOT_W] : head_pair[SLOT_W-1:0]);
  assign out_valid = head_in_even | head_in_pend | ((count_q != 0) & head_held);

  // decode the head entry and its key copy
  ij2_secded_dec #(
      .DATA_W(ENTRY_W)
  ) u_dec (
      .code   (head_code[CODE_W-1:0]),
      .data   (head_data),
      .err_cor(dec_cor),
      .err_unc(dec_unc)
  );

  ij2_secded_dec #(
      .DATA_W(KEY_W)
  ) u_key_dec (
      .code   (head_code[SLOT_W-1:CODE_W]),
      .data   (head_key),
      .err_cor(key_cor),
      .err_unc(key_unc)
  );

  // name a damaged entry from its key copy
  assign out_data = (dec_unc & ~key_unc) ?
      {head_key[KEY_W-1], head_data[ENTRY_W-2:KEY_DESC_W], head_key[KEY_DESC_W-1:0]} : head_data;
  assign out_unc = dec_unc;
  assign out_key_lost = dec_unc & key_unc;

  // move pointers, the pending word and reads
  always @* begin
    tail_d = tail_q;
    head_d = head_q;
    count_d = count_q;
    held_valid_d = held_valid_q;
    held_word_d[0] = held_word_q[0];
    held_word_d[1] = held_word_q[1];
    if (push) begin
      tail_d = tail_q + 1'b1;
    end
    if (pop) begin
      head_d = head_q + 1'b1;
    end
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end

    // write a completed word in the next cycle
    pend_valid_d = push & tail_q[0];
    pend_word_d  = (push && tail_q[0]) ? tail_q[IJ2_JOBID_W-1:1] : pend_word_q;

    // free a read-ahead register with its word's odd entry
    if (pop && head_odd && held_word_q[head_word[0]] == head_word) begin
      held_valid_d[head_word[0]] = 1'b0;
    end
    if (read_valid_q) begin
      held_valid_d[read_word_q[0]] = 1'b1;
      held_word_d[read_word_q[0]]  = read_word_q;
    end
  end

  localparam CTL_W = 3 * IJ2_JOBID_W + 5 + 4 * ADDR_W;
  wire [CTL_W-1:0] ctl_q;

  ij2_vote_bit #(
      .WIDTH(CTL_W)
  ) u_ctl (
      .clk(clk),
      .rst_n(rst_n),
      .d({tail_d, head_d, count_d, pend_valid_d, pend_word_d, ram_en & ~ram_we, ram_addr,
          held_valid_d, held_word_d[1], held_word_d[0]}),
      .q(ctl_q),
      .err(vote_err)
  );

  assign {tail_q, head_q, count_q, pend_valid_q, pend_word_q, read_valid_q, read_word_q,
          held_valid_q, held_word_q[1], held_word_q[0]} = ctl_q;

  // Count a correction when its entry retires, because the head can be decoded for many cycles
  // while it waits.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_cor_q <= 1'b0;
    end else begin
      err_cor_q <= pop & (dec_cor | key_cor | (key_unc & ~dec_unc));
    end
  end

  // capture entry code words
  always @(posedge clk) begin
    if (push && !tail_q[0]) begin
      even_q <= in_code;
    end
    if (push && tail_q[0]) begin
      pend_data_q <= {in_code, even_q};
    end
    if (read_valid_q) begin
      held_data_q[read_word_q[0]] <= read_pair;
    end
  end

  assign err_cor = err_cor_q;

endmodule
