// Rate allocation histogram and key walk

`include "ij2_widths.vh"

module ij2_pcrd_hist (
    input wire clk,
    input wire rst_n,

    // accumulate
    output wire hist_ready,
    input wire add_valid,
    input wire [`IJ2_PCRD_BIN_W-1:0] add_bin,
    input wire add_first,
    input wire [19:0] add_dlen,

    // walk
    input wire walk_go,
    input wire [2:0] walk_last,
    input wire [7:0] walk_packets,
    input wire [8*`IJ2_PCRD_TGT_W-1:0] walk_targets,
    output wire walk_done,
    output wire [8*`IJ2_PCRD_BIN_W-1:0] walk_keys,
    output wire [8*`IJ2_PCRD_TGT_W-1:0] walk_rooms,
    output wire [8*`IJ2_PCRD_TGT_W-1:0] walk_estimates,

    // errors
    output wire cor,
    output wire unc,
    output wire vote_err
);

  `include "ij2_defs.vh"

  localparam HIST_DRAIN = IJ2_PCRD_HIST_DRAIN;
  localparam BIN_W = IJ2_PCRD_BIN_W;
  localparam LEN_W = IJ2_PCRD_HLEN_W;
  localparam CNT_W = IJ2_PCRD_HCNT_W;
  localparam TGT_W = IJ2_PCRD_TGT_W;
  localparam LAYERS = 8;
  localparam DLEN_W = 20;
  localparam WORD_W = LEN_W + CNT_W;
  localparam ADDR_W = 9;
  localparam HALF_DEPTH = 1 << ADDR_W;
  localparam COST_W = LEN_W + 2;
  localparam SUM_W = TGT_W + 2;
  localparam LAG_W = 4;
  localparam SLOTS = LAYERS + 1;
  localparam HEADER_BYTES = 14;

  localparam [1:0] P_CLEAR = 2'd0;
  localparam [1:0] P_READY = 2'd1;
  localparam [1:0] P_WALK = 2'd2;

  localparam [BIN_W-1:0] SWEEP_TOP = IJ2_PCRD_BINS - 1;
  localparam [BIN_W-1:0] SWEEP_CLEAR = HALF_DEPTH - 1;
  localparam [BIN_W-1:0] SWEEP_END = {BIN_W{1'b1}} - 1'b1;
  localparam READ_STAGES = 4;
  localparam [BIN_W-1:0] SWEEP_START = SWEEP_TOP - READ_STAGES;
  localparam [BIN_W-1:0] KEY_NONE = IJ2_PCRD_BINS;
  localparam CONTROL_W = 2 + BIN_W + 1 + HIST_DRAIN + 1 + 1 + 3 + BIN_W + LAG_W + 3 + 1 + 1;

  // voted control
  wire [1:0] phase_q;
  reg [1:0] phase_d;
  wire [BIN_W-1:0] sweep_q;
  reg [BIN_W-1:0] sweep_d;
  wire toggle_q;
  wire active_q;
  reg active_d;
  wire decided_q;
  reg decided_d;
  wire [2:0] layer_q;
  reg [2:0] layer_d;
  wire [BIN_W-1:0] key_q;
  reg [BIN_W-1:0] key_d;
  wire [LAG_W-1:0] lag_q;
  reg [LAG_W-1:0] lag_d;
  wire [2:0] last_q;
  reg [2:0] last_d;
  wire result_valid_q;
  wire done_q;
  reg done_d;

  // One valid per add stage, so the last add is written back HIST_DRAIN cycles after it is taken.
  wire [HIST_DRAIN-1:0] acc_valid_q;
  reg [HIST_DRAIN-1:0] acc_valid_d;

  // accumulate datapath
  reg [BIN_W-2:0] a1_bin_q;
  reg a1_first_q;
  reg [DLEN_W-1:0] a1_dlen_q;
  reg [BIN_W-2:0] a2_bin_q;
  reg a2_first_q;
  reg [DLEN_W-1:0] a2_dlen_q;
  reg [BIN_W-2:0] a3_bin_q;
  reg a3_first_q;
  reg [DLEN_W-1:0] a3_dlen_q;
  reg a3_forward_q;
  reg [WORD_W-1:0] a3_forward_word_q;
  reg [BIN_W-2:0] w_bin_q;
  reg [WORD_W-1:0] w_word_q;
  reg [WORD_W-1:0] a3_base;

  // walk datapath
  reg [LEN_W-1:0] walk_length_q;
  reg [CNT_W-1:0] walk_blocks_q;
  reg [COST_W-1:0] slot_cost_q[0:SLOTS-1];
  reg [CNT_W-1:0] slot_blocks_q[0:SLOTS-1];
  reg [TGT_W-1:0] target_q[0:LAYERS-1];
  reg [7:0] packets_q;
  reg signed [SUM_W-1:0] first_room_q;
  reg signed [SUM_W-1:0] head_room_q;
  reg signed [SUM_W-1:0] step_q;
  reg [CNT_W-1:0] included_q;
  reg [BIN_W-1:0] key_result_q[0:LAYERS-1];
  reg [TGT_W-1:0] room_result_q[0:LAYERS-1];
  reg [TGT_W-1:0] estimate_result_q[0:LAYERS-1];
  reg [2:0] result_layer_q;
  reg signed [SUM_W-1:0] result_room_q;
  reg [TGT_W-1:0] result_target_q;
  reg [TGT_W-1:0] target_next[0:LAYERS-1];
  reg [COST_W-1:0] head_cost;
  reg [CNT_W-1:0] head_blocks;
  reg [COST_W-1:0] next_cost;
  reg [LEN_W-1:0] walk_length_d;
  reg [CNT_W-1:0] walk_blocks_d;

  // RAM ports, one RAM per copy and bank
  reg [3:0] ram_en;
  reg [3:0] ram_we;
  reg [4*ADDR_W-1:0] ram_addr;
  wire [WORD_W-1:0] ram_wdata;
  wire [4*WORD_W-1:0] ram_rdata;
  wire [3:0] ram_cor;
  wire [3:0] ram_unc;

  wire ready;
  wire walking;
  wire clearing;
  wire sweeping;
  wire swept;
  wire add_take;
  wire resolve;
  wire a2_match;
  wire [ADDR_W-1:0] sweep_above_addr;
  wire [WORD_W-1:0] a3_word;
  wire [WORD_W-1:0] copy0_word;
  wire [WORD_W-1:0] copy1_word;
  wire signed [SUM_W-1:0] target0_room;
  wire signed [SUM_W-1:0] step_d;
  wire signed [SUM_W-1:0] resolve_head_room;
  wire signed [SUM_W-1:0] advance_head_room;
  integer slot;
  integer layer;
  integer ram_index;

  assign ready = (phase_q == P_READY);
  assign walking = (phase_q == P_WALK);
  assign clearing = (phase_q == P_CLEAR);
  assign sweeping = walking && ($signed(sweep_q) >= -1);
  assign swept = (sweep_q == SWEEP_END);
  assign sweep_above_addr = sweep_q[ADDR_W:1] + {{(ADDR_W - 1) {1'b0}}, sweep_q[0]};
  assign add_take = ready && add_valid && !add_bin[BIN_W-1];
  assign resolve = active_q && (head_room_q[SUM_W-1] || key_q == {BIN_W{1'b0}});

  // vote the phase, sweep, accumulate and walk control
  ij2_vote_bit #(
      .WIDTH(CONTROL_W),
      .RESET_VALUE({P_CLEAR, SWEEP_CLEAR, {(CONTROL_W - 2 - BIN_W) {1'b0}}})
  ) u_control_vote (
      .clk(clk),
      .rst_n(rst_n),
      .d({
        phase_d,
        sweep_d,
        ~toggle_q,
        acc_valid_d,
        active_d,
        decided_d,
        layer_d,
        key_d,
        lag_d,
        last_d,
        resolve,
        done_d
      }),
      .q({
        phase_q,
        sweep_q,
        toggle_q,
        acc_valid_q,
        active_q,
        decided_q,
        layer_q,
        key_q,
        lag_q,
        last_q,
        result_valid_q,
        done_q
      }),
      .err(vote_err)
  );

  // step the phase, the sweep and the walk
  always @(*) begin
    phase_d = phase_q;
    sweep_d = sweep_q;
    active_d = active_q;
    decided_d = decided_q;
    layer_d = layer_q;
    key_d = key_q;
    lag_d = lag_q;
    last_d = last_q;
    done_d = 1'b0;
    acc_valid_d = {acc_valid_q[HIST_DRAIN-2:0], add_take};
    case (phase_q)
      P_CLEAR: begin
        sweep_d = sweep_q - 1'b1;
        if (sweep_q == {BIN_W{1'b0}}) begin
          phase_d = P_READY;
        end
      end
      P_READY: begin
        if (walk_go) begin
          phase_d = P_WALK;
          sweep_d = SWEEP_TOP;
          decided_d = 1'b0;
          last_d = walk_last;
        end
      end
      P_WALK: begin
        if (!swept) begin
          sweep_d = sweep_q - 1'b1;
        end
        if (sweep_q == SWEEP_START) begin
          active_d = 1'b1;
          layer_d = 3'd0;
          key_d = KEY_NONE;
          lag_d = {LAG_W{1'b0}};
        end else if (resolve) begin
          if (layer_q == last_q) begin
            active_d = 1'b0;
            decided_d = 1'b1;
          end else begin
            layer_d = layer_q + 1'b1;
            lag_d = lag_q + 1'b1;
          end
        end else if (active_q) begin
          key_d = key_q - 1'b1;
        end
        if (swept && decided_q && !result_valid_q) begin
          phase_d = P_READY;
          done_d = 1'b1;
        end
      end
      default: phase_d = P_CLEAR;
    endcase
  end

  // accumulate: register the add, read, add, write back
  assign a2_match = acc_valid_q[1] && acc_valid_q[HIST_DRAIN-1] && (a2_bin_q == w_bin_q);

  always @(posedge clk) begin
    a1_bin_q <= add_bin[BIN_W-2:0];
    a1_first_q <= add_first;
    a1_dlen_q <= add_dlen;

    a2_bin_q <= a1_bin_q;
    a2_first_q <= a1_first_q;
    a2_dlen_q <= a1_dlen_q;

    a3_bin_q <= a2_bin_q;
    a3_first_q <= a2_first_q;
    a3_dlen_q <= a2_dlen_q;
    a3_forward_q <= a2_match;
    a3_forward_word_q <= w_word_q;

    w_bin_q <= a3_bin_q;
    w_word_q <= {a3_base[WORD_W-1:LEN_W] + {{(CNT_W - 1) {1'b0}}, a3_first_q},
                 a3_base[LEN_W-1:0] + {{(LEN_W - DLEN_W) {1'b0}}, a3_dlen_q}};
  end

  // The add two cycles ahead on the same copy writes back after this add was read, so its
  // sum is taken instead of the RAM word. An uncorrectable word counts as zero.
  assign a3_word = ram_rdata[{toggle_q, a3_bin_q[0]}*WORD_W+:WORD_W];

  always @(*) begin
    if (a3_forward_q) begin
      a3_base = a3_forward_word_q;
    end else if (ram_unc[{toggle_q, a3_bin_q[0]}]) begin
      a3_base = {WORD_W{1'b0}};
    end else begin
      a3_base = a3_word;
    end
  end

  // Adds alternate between the two copies by cycle, so a copy is read in one cycle and
  // written back three cycles later while the other copy is read. The walk reads one bank of
  // both copies and clears the bin above it in the other bank.
  always @(*) begin
    for (ram_index = 0; ram_index < 4; ram_index = ram_index + 1) begin
      ram_en[ram_index] = 1'b0;
      ram_we[ram_index] = 1'b0;
      ram_addr[ram_index*ADDR_W+:ADDR_W] = sweep_q[ADDR_W-1:0];
      if (clearing) begin
        ram_en[ram_index] = 1'b1;
        ram_we[ram_index] = 1'b1;
      end else if (walking) begin
        if (sweeping && sweep_q[0] == ram_index[0] && !sweep_q[BIN_W-1]) begin
          ram_en[ram_index] = 1'b1;
          ram_addr[ram_index*ADDR_W+:ADDR_W] = sweep_q[ADDR_W:1];
        end else if (sweeping && sweep_q[0] != ram_index[0] && sweep_q != SWEEP_TOP) begin
          ram_en[ram_index] = 1'b1;
          ram_we[ram_index] = 1'b1;
          ram_addr[ram_index*ADDR_W+:ADDR_W] = sweep_above_addr;
        end
      end else if (acc_valid_q[0] && toggle_q == ram_index[1] && a1_bin_q[0] == ram_index[0]) begin
        ram_en[ram_index] = 1'b1;
        ram_addr[ram_index*ADDR_W+:ADDR_W] = a1_bin_q[ADDR_W:1];
      end else if (acc_valid_q[HIST_DRAIN-1] && toggle_q != ram_index[1] &&
                   w_bin_q[0] == ram_index[0]) begin
        ram_en[ram_index] = 1'b1;
        ram_we[ram_index] = 1'b1;
        ram_addr[ram_index*ADDR_W+:ADDR_W] = w_bin_q[ADDR_W:1];
      end
    end
  end

  assign ram_wdata = ready ? w_word_q : {WORD_W{1'b0}};

  genvar ram_gen;
  generate
    for (ram_gen = 0; ram_gen < 4; ram_gen = ram_gen + 1) begin : g_ram
      ij2_ram_secded #(
          .DATA_W(WORD_W),
          .DEPTH (HALF_DEPTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk(clk),
          .rst_n(rst_n),
          .en(ram_en[ram_gen]),
          .we(ram_we[ram_gen]),
          .addr(ram_addr[ram_gen*ADDR_W+:ADDR_W]),
          .wdata(ram_wdata),
          .rd_valid(),
          .rdata(ram_rdata[ram_gen*WORD_W+:WORD_W]),
          .err_cor(ram_cor[ram_gen]),
          .err_unc(ram_unc[ram_gen])
      );
    end
  endgenerate

  assign cor = |ram_cor;
  assign unc = |ram_unc;

  // The bank read two cycles ago has the parity of the sweep now.
  assign copy0_word = ram_unc[{1'b0, sweep_q[0]}] ? {WORD_W{1'b0}} :
      ram_rdata[{1'b0, sweep_q[0]}*WORD_W+:WORD_W];
  assign copy1_word = ram_unc[{1'b1, sweep_q[0]}] ? {WORD_W{1'b0}} :
      ram_rdata[{1'b1, sweep_q[0]}*WORD_W+:WORD_W];

  // sum the copies, then the bin's cost Lh + 3 Nh
  always @(*) begin
    walk_length_d = copy0_word[LEN_W-1:0] + copy1_word[LEN_W-1:0];
    walk_blocks_d = copy0_word[WORD_W-1:LEN_W] + copy1_word[WORD_W-1:LEN_W];
  end

  // The slots shift every cycle, and the walk reads them behind the sweep by its lag, which
  // grows by one at every resolved layer.
  always @(posedge clk) begin
    walk_length_q <= walk_length_d;
    walk_blocks_q <= walk_blocks_d;
    slot_cost_q[0] <= {2'd0, walk_length_q} +
        {{(COST_W - CNT_W - 1) {1'b0}}, walk_blocks_q, 1'b0} +
        {{(COST_W - CNT_W) {1'b0}}, walk_blocks_q};
    slot_blocks_q[0] <= walk_blocks_q;
    for (slot = 1; slot < SLOTS; slot = slot + 1) begin
      slot_cost_q[slot] <= slot_cost_q[slot-1];
      slot_blocks_q[slot] <= slot_blocks_q[slot-1];
    end
  end

  // pick the head bin and the one below it
  always @(*) begin
    head_cost = slot_cost_q[0];
    head_blocks = slot_blocks_q[0];
    next_cost = slot_cost_q[0];
    for (slot = 0; slot < SLOTS - 1; slot = slot + 1) begin
      if (lag_q == slot[LAG_W-1:0]) begin
        head_cost = slot_cost_q[slot+1];
        head_blocks = slot_blocks_q[slot+1];
        next_cost = slot_cost_q[slot];
      end
    end
  end

  // shift the targets at every resolved layer, so the current layer's is always first
  always @(*) begin
    for (layer = 0; layer < LAYERS; layer = layer + 1) begin
      if (resolve) begin
        target_next[layer] = (layer < LAYERS - 1) ? target_q[(layer+1)%LAYERS] : {TGT_W{1'b0}};
      end else begin
        target_next[layer] = target_q[layer];
      end
    end
  end

  // The walk keeps the room that layer l would have after the head bin, T_l - E_l(K - 1). A
  // resolved layer hands the next one T_(l+1) - T_l - P*M - 2 Nc(K) more room, the step.
  assign target0_room = $signed({{2{target_q[0][TGT_W-1]}}, target_q[0]}) - HEADER_BYTES -
      $signed({{(SUM_W - 8) {1'b0}}, packets_q});
  assign step_d = $signed({{2{target_next[1][TGT_W-1]}}, target_next[1]}) -
      $signed({{2{target_next[0][TGT_W-1]}}, target_next[0]}) -
      $signed({{(SUM_W - 8) {1'b0}}, packets_q});
  assign resolve_head_room = head_room_q + step_q -
      $signed({{(SUM_W - CNT_W - 1) {1'b0}}, included_q, 1'b0});
  assign advance_head_room = head_room_q - $signed({{(SUM_W - COST_W) {1'b0}}, next_cost});

  always @(posedge clk) begin
    if (ready && walk_go) begin
      packets_q <= walk_packets;
      for (layer = 0; layer < LAYERS; layer = layer + 1) begin
        target_q[layer] <= walk_targets[layer*TGT_W+:TGT_W];
      end
    end else begin
      for (layer = 0; layer < LAYERS; layer = layer + 1) begin
        target_q[layer] <= target_next[layer];
      end
    end

    step_q <= step_d;

    if (walking && sweep_q == SWEEP_TOP) begin
      first_room_q <= target0_room;
    end

    if (walking && sweep_q == SWEEP_START) begin
      head_room_q <= first_room_q - $signed({{(SUM_W - COST_W) {1'b0}}, slot_cost_q[0]});
      included_q <= {CNT_W{1'b0}};
    end else if (resolve) begin
      head_room_q <= resolve_head_room;
    end else if (active_q) begin
      head_room_q <= advance_head_room;
      included_q <= included_q + head_blocks;
    end
  end

  // record each resolved layer, then its room and estimate a cycle later
  always @(posedge clk) begin
    if (ready && walk_go) begin
      for (layer = 0; layer < LAYERS; layer = layer + 1) begin
        key_result_q[layer] <= KEY_NONE;
        room_result_q[layer] <= {TGT_W{1'b0}};
        estimate_result_q[layer] <= {TGT_W{1'b0}};
      end
    end else begin
      if (resolve) begin
        key_result_q[layer_q] <= key_q;
      end
      if (result_valid_q) begin
        room_result_q[result_layer_q] <= result_room_q[SUM_W-1] ? {TGT_W{1'b0}} :
            result_room_q[TGT_W-1:0];
        estimate_result_q[result_layer_q] <= result_target_q - result_room_q[TGT_W-1:0];
      end
    end
    result_layer_q  <= layer_q;
    result_room_q   <= head_room_q + $signed({{(SUM_W - COST_W) {1'b0}}, head_cost});
    result_target_q <= target_q[0];
  end

  genvar layer_gen;
  generate
    for (layer_gen = 0; layer_gen < LAYERS; layer_gen = layer_gen + 1) begin : g_result
      assign walk_keys[layer_gen*BIN_W+:BIN_W] = key_result_q[layer_gen];
      assign walk_rooms[layer_gen*TGT_W+:TGT_W] = room_result_q[layer_gen];
      assign walk_estimates[layer_gen*TGT_W+:TGT_W] = estimate_result_q[layer_gen];
    end
  endgenerate

  assign hist_ready = ready;
  assign walk_done = done_q;

endmodule
