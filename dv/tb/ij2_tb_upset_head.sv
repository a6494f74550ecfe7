// Upset injection into coded queue heads

// Register the head word of every FIFO that keeps one
module ij2_tb_upset_fifo_head #(
    parameter int HEAD_WIDTH = 0
) (
    input logic clk,
    input logic rst_n,
    input logic head_valid,
    input logic out_fire,
    input logic err_cor,
    input logic err_unc
);
  // A FIFO without a head register binds this with a head width of zero. One parameter only is
  // passed, because Verilator 5.052 crashes on this bind with two.
  localparam int CODED_W = (HEAD_WIDTH < 4) ? 4 : HEAD_WIDTH;
  localparam int CODE_W = HEAD_WIDTH + $clog2(CODED_W + $clog2(CODED_W) + 1) + 1;

  if (HEAD_WIDTH != 0) begin : g_watch
    ij2_tb_upset_held #(
        .CODE_W(CODE_W),
        .IN_QUEUE(1)
    ) u_held (
        .clk(clk),
        .rst_n(rst_n),
        .head_valid(head_valid),
        .taken(out_fire),
        .cor(err_cor),
        .unc(err_unc)
    );

    always @(u_held.flip) begin
      g_head.head_code_q[u_held.flip_bit] = ~g_head.head_code_q[u_held.flip_bit];
      if (u_held.flip_two)
        g_head.head_code_q[(u_held.flip_bit+1)%CODE_W] = ~g_head.head_code_q[(u_held.flip_bit+1)%CODE_W];
    end
  end
endmodule

bind ij2_fifo ij2_tb_upset_fifo_head #(
    .HEAD_WIDTH((HEAD_REG != 0) ? WIDTH : 0)
) u_tb_upset_head (
    .clk(clk),
    .rst_n(rst_n),
    .head_valid(out_valid),
    .out_fire(out_fire),
    .err_cor(err_cor_q),
    .err_unc(err_unc_q)
);

// Register both head copies of the codestream unit's park queue
module ij2_tb_upset_park_head #(
    parameter int CODE_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic head_valid,
    input logic out_fire,
    input logic err_cor,
    input logic copy_unc
);
  import ij2_tb_pkg::*;

  string path[2];
  int index[2] = '{-1, -1};
  int wait_cycles = -1;
  int watch_copy = -1;
  bit watch_double = 0;
  bit taken = 0;

  // Take the instance path in a block without local variables, because in Verilator such a
  // variable gives %m a scope of its own.
  initial begin
    path[0] = {ij2_tb_parent_path($sformatf("%m")), ".g_copy[0].head_code_q"};
    path[1] = {ij2_tb_parent_path($sformatf("%m")), ".g_copy[1].head_code_q"};
    upset_register(UPSET_RAM, path[0]);
    upset_register(UPSET_RAM, path[1]);
    wait (upset_registry_ready);
    index[0] = upset_index_of(UPSET_RAM, path[0]);
    index[1] = upset_index_of(UPSET_RAM, path[1]);
  end

  function automatic void flip_head(int copy, int bit_index);
    if (copy == 0) ij2_cs_park.g_copy[0].head_code_q[bit_index] = ~ij2_cs_park.g_copy[0].head_code_q[bit_index];
    else ij2_cs_park.g_copy[1].head_code_q[bit_index] = ~ij2_cs_park.g_copy[1].head_code_q[bit_index];
  endfunction

  // Follow a flipped message until it is taken, and check that the queue reports it then
  always @(posedge clk) begin
    if (taken) begin
      if (watch_double ? !copy_unc : !err_cor)
        fail("upset", $sformatf("%s taken without a %s", path[watch_copy], watch_double ? "copy error" : "correction"));
      taken = 0;
      watch_copy = -1;
    end
    if (watch_copy >= 0 && !rst_n) begin
      upset_ram_overwritten++;
      note("upset", $sformatf("%s cleared by reset", path[watch_copy]));
      watch_copy = -1;
    end
    if (watch_copy >= 0 && out_fire) begin
      upset_ram_read++;
      if (watch_double) upset_double_read++;
      note("upset", $sformatf("%s word taken", path[watch_copy]));
      taken = 1;
    end
  end

  // Flip bits of the message the head holds, waiting up to upset_write_wait cycles for one
  always @(negedge clk) begin
    for (int copy = 0; copy < 2; copy++) begin
      if (upset_go && !upset_done && upset_target_kind == UPSET_RAM && upset_target_index == index[copy]) begin
        int bit_index;
        if (wait_cycles < 0) wait_cycles = 0;
        bit_index = upset_bit_pick % CODE_W;
        if (head_valid) begin
          flip_head(copy, bit_index);
          if (upset_flip_bits > 1) flip_head(copy, (bit_index + 1) % CODE_W);
          upset_report = $sformatf("%s bit %0d%s", path[copy], bit_index,
                                   upset_flip_bits > 1 ? " and the next" : "");
          watch_copy = copy;
          watch_double = upset_flip_bits > 1;
          upset_applied = 1;
          upset_done = 1;
          wait_cycles = -1;
        end else if (wait_cycles++ > upset_write_wait) begin
          upset_report = $sformatf("%s held no message", path[copy]);
          upset_done = 1;
          wait_cycles = -1;
        end
      end
    end
  end
endmodule

bind ij2_cs_park ij2_tb_upset_park_head #(
    .CODE_W(CODE_W)
) u_tb_upset_head (
    .clk(clk),
    .rst_n(rst_n),
    .head_valid(head_valid),
    .out_fire(out_fire),
    .err_cor(err_cor),
    .copy_unc(copy_unc)
);

// Register a coded head or holding register, which the module around it flips on request. The
// head register of a queue flags a double flip when its word is taken, and the holding register
// of a unit in the cycle after the flip.
module ij2_tb_upset_held #(
    parameter int CODE_W = 8,
    parameter bit IN_QUEUE = 0
) (
    input logic clk,
    input logic rst_n,
    input logic head_valid,
    input logic taken,
    input logic cor,
    input logic unc
);
  import ij2_tb_pkg::*;

  event flip;
  int flip_bit;
  bit flip_two;

  string path;
  int index = -1;
  int wait_cycles = -1;
  bit watching = 0;
  bit watch_double = 0;
  bit flipped = 0;
  bit checking = 0;

  initial begin
    path = {ij2_tb_parent_path(module_scope(ij2_tb_parent_path($sformatf("%m")))),
            IN_QUEUE ? ".g_head.head_code_q" : ".head_code_q"};
    upset_register(UPSET_RAM, path);
    wait (upset_registry_ready);
    index = upset_index_of(UPSET_RAM, path);
  end

  // Follow a flipped word until it leaves, and check that it is reported
  always @(posedge clk) begin
    if (checking) begin
      if (watch_double ? !unc : !cor)
        fail("upset", $sformatf("%s taken without %s", path, watch_double ? "an uncorrectable flag" : "a correction"));
      checking = 0;
    end
    if (flipped) begin
      if (watch_double && !IN_QUEUE && !unc) fail("upset", $sformatf("%s not flagged after a double flip", path));
      flipped = 0;
    end
    if (watching && !rst_n) begin
      upset_ram_overwritten++;
      note("upset", $sformatf("%s cleared by reset", path));
      watching = 0;
    end
    if (watching && taken) begin
      upset_ram_read++;
      if (watch_double) upset_double_read++;
      note("upset", $sformatf("%s word taken", path));
      watching = 0;
      checking = IN_QUEUE || !watch_double;
    end
  end

  // Ask for a flip of the held word, waiting up to upset_write_wait cycles for one
  always @(negedge clk) begin
    if (upset_go && !upset_done && upset_target_kind == UPSET_RAM && upset_target_index == index) begin
      if (wait_cycles < 0) wait_cycles = 0;
      if (head_valid) begin
        flip_bit = upset_bit_pick % CODE_W;
        flip_two = upset_flip_bits > 1;
        ->flip;
        upset_report = $sformatf("%s bit %0d%s", path, flip_bit, flip_two ? " and the next" : "");
        watching = 1;
        watch_double = flip_two;
        flipped = 1;
        upset_applied = 1;
        upset_done = 1;
        wait_cycles = -1;
      end else if (wait_cycles++ > upset_write_wait) begin
        upset_report = $sformatf("%s held no word", path);
        upset_done = 1;
        wait_cycles = -1;
      end
    end
  end
endmodule

// Flip tier-2's coded token register
module ij2_tb_upset_token_held #(
    parameter int CODE_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic head_valid,
    input logic taken,
    input logic cor,
    input logic unc
);
  ij2_tb_upset_held #(.CODE_W(CODE_W)) u_held (.*);

  always @(u_held.flip) begin
    ij2_t2_items.head_code_q[u_held.flip_bit] = ~ij2_t2_items.head_code_q[u_held.flip_bit];
    if (u_held.flip_two)
      ij2_t2_items.head_code_q[(u_held.flip_bit+1)%CODE_W] = ~ij2_t2_items.head_code_q[(u_held.flip_bit+1)%CODE_W];
  end
endmodule

// Flip the codestream reader's coded beat register
module ij2_tb_upset_beat_held #(
    parameter int CODE_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic head_valid,
    input logic taken,
    input logic cor,
    input logic unc
);
  ij2_tb_upset_held #(.CODE_W(CODE_W)) u_held (.*);

  always @(u_held.flip) begin
    ij2_cs_rd.head_code_q[u_held.flip_bit] = ~ij2_cs_rd.head_code_q[u_held.flip_bit];
    if (u_held.flip_two)
      ij2_cs_rd.head_code_q[(u_held.flip_bit+1)%CODE_W] = ~ij2_cs_rd.head_code_q[(u_held.flip_bit+1)%CODE_W];
  end
endmodule

bind ij2_t2_items ij2_tb_upset_token_held #(
    .CODE_W(IJ2_TK_W + TK_CHK_W)
) u_tb_upset_held (
    .clk(clk),
    .rst_n(rst_n),
    .head_valid(head_valid_q),
    .taken(head_valid_q && (t2_tk_ready || head_void)),
    .cor(head_cor_q),
    .unc(queue_unc || token_note)
);

bind ij2_cs_rd ij2_tb_upset_beat_held #(
    .CODE_W(HEAD_W + HEAD_CHK_W)
) u_tb_upset_held (
    .clk(clk),
    .rst_n(rst_n),
    .head_valid(head_valid_q),
    .taken(head_valid_q && beat_ready),
    .cor(head_cor_q),
    .unc(queue_unc)
);

// Register the codestream packer's accumulator, whose byte lanes are code words of their own
module ij2_tb_upset_pack (
    input logic clk,
    input logic rst_n,
    input logic [4:0] fill,
    input logic packet,
    input logic taken,
    input logic rewind,
    input logic cor,
    input logic unc
);
  import ij2_tb_pkg::*;

  // The widths are repeated here, because a bind with parameters crashes Verilator 5.052.
  localparam int LANE_W = 8;
  localparam int LANE_CHK_W = 5;
  localparam int BEAT_LANES = 16;
  localparam int ACC_DATA_W = 2 * BEAT_LANES * LANE_W;

  string path;
  int index = -1;
  int wait_cycles = -1;
  int lane = -1;
  bit watch_double = 0;
  bit checking = 0;

  initial begin
    path = {ij2_tb_parent_path($sformatf("%m")), ".pack_acc_q"};
    upset_register(UPSET_RAM, path);
    wait (upset_registry_ready);
    index = upset_index_of(UPSET_RAM, path);
  end

  // Flip one bit of a lane's code word: data bits in the low half, check bits above all data
  function automatic void flip_lane(int lane_index, int code_bit);
    int position;
    position = (code_bit < LANE_W) ? LANE_W * lane_index + code_bit :
        ACC_DATA_W + LANE_CHK_W * lane_index + code_bit - LANE_W;
    ij2_cs_pack.pack_acc_q[position] = ~ij2_cs_pack.pack_acc_q[position];
  endfunction

  // Follow the flipped lane until its beat leaves, and check the report of that beat
  always @(posedge clk) begin
    if (checking) begin
      if (watch_double ? !unc : !cor)
        fail("upset", $sformatf("%s beat taken without %s", path,
                                watch_double ? "an uncorrectable flag" : "a correction"));
      checking = 0;
    end
    if (lane >= 0 && (!rst_n || rewind)) begin
      upset_ram_overwritten++;
      note("upset", $sformatf("%s lane %0d %s", path, lane, rst_n ? "dropped by a rewind" : "cleared by reset"));
      lane = -1;
    end else if (lane >= 0 && taken) begin
      if (lane < BEAT_LANES) begin
        upset_ram_read++;
        if (watch_double) upset_double_read++;
        note("upset", $sformatf("%s lane %0d taken", path, lane));
        checking = 1;
        lane = -1;
      end else begin
        lane -= BEAT_LANES;
      end
    end
  end

  // Flip a lane that holds a byte while body bytes are packed, waiting up to upset_write_wait
  // cycles for one
  always @(negedge clk) begin
    if (upset_go && !upset_done && upset_target_kind == UPSET_RAM && upset_target_index == index) begin
      if (wait_cycles < 0) wait_cycles = 0;
      if (rst_n && packet && fill != 0) begin
        int code_bit;
        lane = upset_bit_pick % fill;
        code_bit = (upset_bit_pick / fill) % (LANE_W + LANE_CHK_W);
        flip_lane(lane, code_bit);
        if (upset_flip_bits > 1) flip_lane(lane, (code_bit + 1) % (LANE_W + LANE_CHK_W));
        upset_report = $sformatf("%s lane %0d bit %0d%s", path, lane, code_bit,
                                 upset_flip_bits > 1 ? " and the next" : "");
        watch_double = upset_flip_bits > 1;
        upset_applied = 1;
        upset_done = 1;
        wait_cycles = -1;
      end else if (wait_cycles++ > upset_write_wait) begin
        upset_report = $sformatf("%s held no body byte", path);
        upset_done = 1;
        wait_cycles = -1;
      end
    end
  end
endmodule

bind ij2_cs_pack ij2_tb_upset_pack u_tb_upset_pack (
    .clk(clk),
    .rst_n(rst_n),
    .fill(pack_fill_q),
    .packet(state_q == S_BODY),
    .taken(beat_take),
    .rewind(rewind_ready),
    .cor(code_cor_q),
    .unc(code_unc_q)
);
