// Upset injection into protected state

// Register every behavioral RAM array
module ij2_tb_upset_ram #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 2,
    parameter int ADDR_W = 1
) (
    input logic              clk,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr
);
  import ij2_tb_pkg::*;

  initial ram_width[ij2_tb_parent_path($sformatf("%m"))] = WIDTH;

  // Arrays above 4,096 bits are macro tilings and register through the macro models
  if (WIDTH * DEPTH <= 4096) begin : g_array_ref
    string path;
    int index = -1;
    int watch_word = -1;
    bit watch_double = 0;
    int written_word = -1;
    int wait_cycles = -1;

    initial begin
      path = ij2_tb_parent_path(ij2_tb_parent_path($sformatf("%m")));
      upset_register(UPSET_RAM, path);
      wait (upset_registry_ready);
      index = upset_index_of(UPSET_RAM, path);
    end

    // Follow a flipped word until it is read or overwritten, and catch writes while a flip waits
    always @(posedge clk) begin
      if (watch_word >= 0 && en && addr == ADDR_W'(watch_word)) begin
        if (we) upset_ram_overwritten++;
        else upset_ram_read++;
        if (!we && watch_double) upset_double_read++;
        note("upset", $sformatf("%s word %0d %s", path, watch_word, we ? "overwritten" : "read back"));
        watch_word = -1;
      end
      if (wait_cycles >= 0) begin
        if (en && we) written_word = addr;
        else wait_cycles++;
      end
    end

    // Flip a bit of the next word written, which the design will read later. Without a write
    // in upset_write_wait cycles, take any word holding a known value instead.
    always @(negedge clk) begin
      if (upset_go && !upset_done && upset_target_kind == UPSET_RAM && upset_target_index == index) begin
        if (wait_cycles < 0) wait_cycles = 0;
        if (written_word >= 0 || wait_cycles > upset_write_wait) begin
          int word;
          int bit_index;
          bit found;
          found = written_word >= 0;
          word = found ? written_word : upset_word_pick % DEPTH;
          bit_index = upset_bit_pick % (WIDTH);
          for (int probe = 0; probe < DEPTH && !found; probe++) begin
            if (!$isunknown(g_array.mem_q[word])) found = 1;
            else word = (word + 1) % DEPTH;
          end
          if (found) begin
            g_array.mem_q[word][bit_index] = ~g_array.mem_q[word][bit_index];
            if (upset_flip_bits > 1)
              g_array.mem_q[word][(bit_index+1)%WIDTH] = ~g_array.mem_q[word][(bit_index+1)%WIDTH];
            watch_word = word;
            watch_double = upset_flip_bits > 1;
            upset_report = $sformatf("%s word %0d bit %0d%s%s", path, word, bit_index,
                                     upset_flip_bits > 1 ? " and the next" : "",
                                     written_word >= 0 ? " after a write" : "");
          end else begin
            upset_report = $sformatf("%s has no written word", path);
          end
          upset_applied = found;
          upset_done = 1;
          wait_cycles = -1;
          written_word = -1;
        end
      end
    end
  end
endmodule

// Register every RAM macro model of a tiling; the wrapper names each macro instance u_macro,
// so the array is reached upward by that name
module ij2_tb_upset_macro #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 2,
    parameter int ADDR_W = 1
) (
    input logic              clk,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr
);
  import ij2_tb_pkg::*;

  string path;
  int index = -1;
  int watch_word = -1;
  bit watch_double = 0;
  int written_word = -1;
  int wait_cycles = -1;

  initial begin
    path = ij2_tb_parent_path($sformatf("%m"));
    upset_register(UPSET_RAM, path);
    wait (upset_registry_ready);
    index = upset_index_of(UPSET_RAM, path);
  end

  // Follow a flipped word until it is read or overwritten, and catch writes while a flip waits
  always @(posedge clk) begin
    if (watch_word >= 0 && en && addr == ADDR_W'(watch_word)) begin
      if (we) upset_ram_overwritten++;
      else upset_ram_read++;
      if (!we && watch_double) upset_double_read++;
      note("upset", $sformatf("%s word %0d %s", path, watch_word, we ? "overwritten" : "read back"));
      watch_word = -1;
    end
    if (wait_cycles >= 0) begin
      if (en && we) written_word = addr;
      else wait_cycles++;
    end
  end

  // Flip a bit of the next word written, which the design will read later. Without a write
  // in upset_write_wait cycles, take any word holding a known value instead.
  always @(negedge clk) begin
    if (upset_go && !upset_done && upset_target_kind == UPSET_RAM && upset_target_index == index) begin
      if (wait_cycles < 0) wait_cycles = 0;
      if (written_word >= 0 || wait_cycles > upset_write_wait) begin
        int word;
        int bit_index;
        bit found;
        found = written_word >= 0;
        word = found ? written_word : upset_word_pick % DEPTH;
        bit_index = upset_bit_pick % (macro_used_bits(path, WIDTH));
        for (int probe = 0; probe < DEPTH && !found; probe++) begin
          if (!$isunknown(u_macro.mem_q[word])) found = 1;
          else word = (word + 1) % DEPTH;
        end
        if (found) begin
          u_macro.mem_q[word][bit_index] = ~u_macro.mem_q[word][bit_index];
          if (upset_flip_bits > 1) begin
            int second;
            second = (bit_index + 1) % macro_used_bits(path, WIDTH);
            u_macro.mem_q[word][second] = ~u_macro.mem_q[word][second];
          end
          watch_word = word;
          watch_double = upset_flip_bits > 1;
          upset_report = $sformatf("%s word %0d bit %0d%s%s", path, word, bit_index,
                                   upset_flip_bits > 1 ? " and the next" : "",
                                   written_word >= 0 ? " after a write" : "");
        end else begin
          upset_report = $sformatf("%s has no written word", path);
        end
        upset_applied = found;
        upset_done = 1;
        wait_cycles = -1;
        written_word = -1;
      end
    end
  end
endmodule

// Register every SECDED wrapper
module ij2_tb_upset_secded (
    input logic clk
);
  import ij2_tb_pkg::*;

  initial upset_register(UPSET_SECDED, ij2_tb_parent_path($sformatf("%m")));
endmodule

// Register the module around every SECDED decoder, so that a RAM coded by hand in a unit is a
// protected target like one inside the SECDED wrapper
module ij2_tb_upset_decoder (
    input logic clk
);
  import ij2_tb_pkg::*;

  initial upset_register(UPSET_SECDED, module_scope(ij2_tb_parent_path(ij2_tb_parent_path($sformatf("%m")))));
endmodule

// Register the store of every FIFO as a RAM under SECDED
module ij2_tb_upset_queue #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic in_fire,
    input logic out_fire,
    input logic [$clog2(DEPTH):0] held,
    input logic [$clog2(DEPTH)-1:0] wr_ptr,
    input logic [$clog2(DEPTH)-1:0] rd_ptr
);
  import ij2_tb_pkg::*;

  localparam int CHECK_W = $bits(ij2_fifo.check_q[0]);

  string path;
  int index = -1;
  int watch_slot = -1;
  bit watch_double = 0;
  int written_slot = -1;
  int wait_cycles = -1;

  initial begin
    path = ij2_tb_parent_path($sformatf("%m"));
    upset_register(UPSET_SECDED, path);
    upset_register(UPSET_RAM, {path, ".store_q"});
    queue_paths.push_back(path);
    wait (upset_registry_ready);
    index = upset_index_of(UPSET_RAM, {path, ".store_q"});
  end

  // Flip one stored bit, check bits above the data
  function automatic void flip_stored(int slot, int bit_index);
    if (bit_index < WIDTH) ij2_fifo.store_q[slot][bit_index] = ~ij2_fifo.store_q[slot][bit_index];
    else ij2_fifo.check_q[slot][bit_index-WIDTH] = ~ij2_fifo.check_q[slot][bit_index-WIDTH];
  endfunction

  // Follow a flipped word until it is taken, and catch writes while a flip waits
  always @(posedge clk) begin
    if (watch_slot >= 0 && !rst_n) begin
      upset_ram_overwritten++;
      note("upset", $sformatf("%s.store_q word %0d cleared by reset", path, watch_slot));
      watch_slot = -1;
    end
    if (watch_slot >= 0 && out_fire && int'(rd_ptr) == watch_slot) begin
      upset_ram_read++;
      if (watch_double) upset_double_read++;
      note("upset", $sformatf("%s.store_q word %0d read back", path, watch_slot));
      watch_slot = -1;
    end
    if (wait_cycles >= 0) begin
      if (in_fire) written_slot = int'(wr_ptr);
      else wait_cycles++;
    end
  end

  // Flip a bit of the word written last, while it waits to be taken. Without a write in
  // upset_write_wait cycles, take the oldest word held, if any.
  always @(negedge clk) begin
    if (upset_go && !upset_done && upset_target_kind == UPSET_RAM && upset_target_index == index) begin
      if (wait_cycles < 0) wait_cycles = 0;
      if (written_slot >= 0 || wait_cycles > upset_write_wait) begin
        int slot;
        int bit_index;
        bit found;
        found = held != 0;
        slot = written_slot >= 0 ? written_slot : int'(rd_ptr);
        if (written_slot >= 0 && held == 0) found = 0;
        bit_index = upset_bit_pick % (WIDTH + CHECK_W);
        if (found) begin
          flip_stored(slot, bit_index);
          if (upset_flip_bits > 1) flip_stored(slot, (bit_index + 1) % (WIDTH + CHECK_W));
          watch_slot = slot;
          watch_double = upset_flip_bits > 1;
          upset_report = $sformatf("%s.store_q word %0d bit %0d%s%s", path, slot, bit_index,
                                   upset_flip_bits > 1 ? " and the next" : "",
                                   written_slot >= 0 ? " after a write" : "");
        end else begin
          upset_report = $sformatf("%s.store_q holds no word", path);
        end
        upset_applied = found;
        upset_done = 1;
        wait_cycles = -1;
        written_slot = -1;
      end
    end
  end
endmodule

// Register every voted word
module ij2_tb_upset_vote_word #(
    parameter int WIDTH = 1
) (
    input logic clk
);
  import ij2_tb_pkg::*;

  string path;
  int index = -1;

  initial begin
    path = ij2_tb_parent_path($sformatf("%m"));
    upset_register(UPSET_VOTE_WORD, path);
    wait (upset_registry_ready);
    index = upset_index_of(UPSET_VOTE_WORD, path);
  end

  // flip one bit of one copy, or neighbouring bits of copies B and C
  always @(negedge clk) begin
    if (upset_go && !upset_done && upset_target_kind == UPSET_VOTE_WORD && upset_target_index == index) begin
      int bit_index;
      bit_index = upset_bit_pick % WIDTH;
      if (upset_two_copies && WIDTH == 1) begin
        upset_report = $sformatf("%s has one bit, so two flipped copies would agree", path);
      end else if (upset_two_copies) begin
        // Copy A keeps the value, because a word without a majority takes copy A
        ij2_vote_word.copy_b_q[bit_index] = ~ij2_vote_word.copy_b_q[bit_index];
        ij2_vote_word.copy_c_q[(bit_index+1)%WIDTH] = ~ij2_vote_word.copy_c_q[(bit_index+1)%WIDTH];
        upset_report = $sformatf("%s copy 1 bit %0d and copy 2 bit %0d", path, bit_index, (bit_index + 1) % WIDTH);
        upset_applied = 1;
      end else begin
        case (upset_copy_pick % 3)
          0: ij2_vote_word.copy_a_q[bit_index] = ~ij2_vote_word.copy_a_q[bit_index];
          1: ij2_vote_word.copy_b_q[bit_index] = ~ij2_vote_word.copy_b_q[bit_index];
          default: ij2_vote_word.copy_c_q[bit_index] = ~ij2_vote_word.copy_c_q[bit_index];
        endcase
        upset_report = $sformatf("%s copy %0d bit %0d", path, upset_copy_pick % 3, bit_index);
        upset_applied = 1;
      end
      upset_done = 1;
    end
  end
endmodule

// Register every word of the scrubbed configuration store
module ij2_tb_upset_regs_vote #(
    parameter int WIDTH = 1
) (
    input logic clk
);
  import ij2_tb_pkg::*;

  string path;
  int index = -1;

  initial begin
    path = ij2_tb_parent_path($sformatf("%m"));
    upset_register(UPSET_VOTE_WORD, path);
    wait (upset_registry_ready);
    index = upset_index_of(UPSET_VOTE_WORD, path);
  end

  // flip one bit of one copy
  always @(negedge clk) begin
    if (upset_go && !upset_done && upset_target_kind == UPSET_VOTE_WORD && upset_target_index == index) begin
      int bit_index;
      bit_index = upset_bit_pick % WIDTH;
      case (upset_copy_pick % 3)
        0: ij2_regs_vote.copy_a_q[bit_index] = ~ij2_regs_vote.copy_a_q[bit_index];
        1: ij2_regs_vote.copy_b_q[bit_index] = ~ij2_regs_vote.copy_b_q[bit_index];
        default: ij2_regs_vote.copy_c_q[bit_index] = ~ij2_regs_vote.copy_c_q[bit_index];
      endcase
      upset_report = $sformatf("%s copy %0d bit %0d", path, upset_copy_pick % 3, bit_index);
      upset_applied = 1;
      upset_done = 1;
    end
  end
endmodule

// Register every voted bit group
module ij2_tb_upset_vote_bit #(
    parameter int WIDTH = 1
) (
    input logic clk
);
  import ij2_tb_pkg::*;

  string path;
  int index = -1;

  initial begin
    path = ij2_tb_parent_path($sformatf("%m"));
    upset_register(UPSET_VOTE_BIT, path);
    wait (upset_registry_ready);
    index = upset_index_of(UPSET_VOTE_BIT, path);
  end

  function automatic void flip_copy(int bit_index);
    case (upset_copy_pick % 3)
      0: ij2_vote_bit.copy_a_q[bit_index] = ~ij2_vote_bit.copy_a_q[bit_index];
      1: ij2_vote_bit.copy_b_q[bit_index] = ~ij2_vote_bit.copy_b_q[bit_index];
      default: ij2_vote_bit.copy_c_q[bit_index] = ~ij2_vote_bit.copy_c_q[bit_index];
    endcase
  endfunction

  // flip one bit of one copy, or two neighbouring bits of the same copy
  always @(negedge clk) begin
    if (upset_go && !upset_done && upset_target_kind == UPSET_VOTE_BIT && upset_target_index == index) begin
      int bit_index;
      bit_index = upset_bit_pick % WIDTH;
      flip_copy(bit_index);
      if (upset_flip_bits > 1) flip_copy((bit_index + 1) % WIDTH);
      upset_report = $sformatf("%s copy %0d bit %0d%s", path, upset_copy_pick % 3, bit_index,
                               upset_flip_bits > 1 ? " and the next" : "");
      upset_applied = 1;
      upset_done = 1;
    end
  end
endmodule

// Register the three chains of the reset synchronizer as a bit-voted target
module ij2_tb_upset_rst_sync (
    input logic clk
);
  import ij2_tb_pkg::*;

  string path;
  int index = -1;

  initial begin
    path = ij2_tb_parent_path($sformatf("%m"));
    upset_register(UPSET_VOTE_BIT, path);
    wait (upset_registry_ready);
    index = upset_index_of(UPSET_VOTE_BIT, path);
  end

  function automatic void flip_stage(int stage);
    case (upset_copy_pick % 3)
      0: ij2_rst_sync.copy_a_q[stage] = ~ij2_rst_sync.copy_a_q[stage];
      1: ij2_rst_sync.copy_b_q[stage] = ~ij2_rst_sync.copy_b_q[stage];
      default: ij2_rst_sync.copy_c_q[stage] = ~ij2_rst_sync.copy_c_q[stage];
    endcase
  endfunction

  // Flip one stage of one chain. The chains may differ after a release, so the design counts
  // no disagreement, and the flip is left out of the correction count.
  always @(negedge clk) begin
    if (upset_go && !upset_done && upset_target_kind == UPSET_VOTE_BIT && upset_target_index == index) begin
      int stage;
      stage = upset_bit_pick % 2;
      flip_stage(stage);
      upset_vote_uncounted++;
      upset_report = $sformatf("%s chain %0d stage %0d", path, upset_copy_pick % 3, stage);
      upset_applied = 1;
      upset_done = 1;
    end
  end
endmodule

// Flip one copy of a port slice's ready or valid flag when asked. The ready copy is flipped while
// both words are held and a word waits at the input, the valid copy while the slice is empty and
// the sink is ready, which are the states in which a single port flop lost or doubled a word.
module ij2_tb_upset_port (
    input logic clk,
    input logic main_valid,
    input logic skid_valid,
    input logic in_valid,
    input logic out_ready
);
  import ij2_tb_pkg::*;

  string path;
  int waited = 0;

  initial begin
    path = ij2_tb_parent_path($sformatf("%m"));
    port_slice_paths.push_back(path);
  end

  function automatic bit aimed_here();
    foreach (port_slice_paths[i]) if (path_contains(port_slice_paths[i], aim_slice)) return port_slice_paths[i] == path;
    return 0;
  endfunction

  always @(negedge clk) begin
    if (aim_go && !aim_done && aimed_here()) begin
      bit ready_state;
      ready_state = aim_ready ? main_valid && skid_valid && in_valid : !main_valid && out_ready;
      if (ready_state) begin
        if (aim_ready) ij2_port_slice.u_port.copy_a_q[1] = ~ij2_port_slice.u_port.copy_a_q[1];
        else ij2_port_slice.u_port.copy_a_q[0] = ~ij2_port_slice.u_port.copy_a_q[0];
        aim_report = $sformatf("%s %s copy flipped after %0d cycles", path, aim_ready ? "ready" : "valid", waited);
        aim_applied = 1;
        aim_done = 1;
        waited = 0;
      end else if (waited++ > aim_wait) begin
        aim_report = $sformatf("%s never %s in %0d cycles", path, aim_ready ? "full" : "empty", aim_wait);
        aim_done = 1;
        waited = 0;
      end
    end
  end
endmodule

// Register the held words of every register slice, coded by hand
module ij2_tb_upset_slice (
    input logic clk,
    input logic main_valid,
    input logic in_fire,
    input logic out_fire
);
  import ij2_tb_pkg::*;

  localparam int CODE_W = $bits(ij2_reg_slice.main_code_q);

  string path;
  int index = -1;
  int wait_cycles = -1;
  bit watching = 0;
  bit watch_double = 0;
  bit counts_as_vote = 0;

  initial begin
    path = {ij2_tb_parent_path($sformatf("%m")), ".main_code_q"};
    counts_as_vote = path_contains(path, "u_mem.");
    upset_register(UPSET_RAM, path);
    wait (upset_registry_ready);
    index = upset_index_of(UPSET_RAM, path);
  end

  // Follow a flipped word until it is taken
  always @(posedge clk) begin
    if (watching && out_fire) begin
      if (counts_as_vote) upset_vote_slice_read++;
      else upset_ram_read++;
      if (watch_double) upset_double_read++;
      note("upset", $sformatf("%s word taken", path));
      watching = 0;
    end
  end

  // Flip bits of the word the slice presents, which it passes on through its decoder
  always @(negedge clk) begin
    if (upset_go && !upset_done && upset_target_kind == UPSET_RAM && upset_target_index == index) begin
      int bit_index;
      if (wait_cycles < 0) wait_cycles = 0;
      bit_index = upset_bit_pick % CODE_W;
      if (main_valid) begin
        ij2_reg_slice.main_code_q[bit_index] = ~ij2_reg_slice.main_code_q[bit_index];
        if (upset_flip_bits > 1)
          ij2_reg_slice.main_code_q[(bit_index+1)%CODE_W] = ~ij2_reg_slice.main_code_q[(bit_index+1)%CODE_W];
        upset_report = $sformatf("%s bit %0d%s", path, bit_index, upset_flip_bits > 1 ? " and the next" : "");
        watching = 1;
        watch_double = upset_flip_bits > 1;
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

// Register the coded job words of the dispatcher's slots
module ij2_tb_upset_slot_words (
    input logic clk,
    input logic [15:0] slot_busy,
    input logic wr_valid
);
  import ij2_tb_pkg::*;

  localparam int CODE_W = $bits(ij2_disp_slots.code_q[0]);

  string path;
  int index = -1;
  int wait_cycles = -1;
  int watch_slot = -1;
  bit watch_double = 0;

  initial begin
    path = {ij2_tb_parent_path($sformatf("%m")), ".code_q"};
    upset_register(UPSET_RAM, path);
    wait (upset_registry_ready);
    index = upset_index_of(UPSET_RAM, path);
  end

  // Follow a flipped word until its slot is freed, which follows the read of the word
  always @(posedge clk) begin
    if (watch_slot >= 0 && !slot_busy[watch_slot]) begin
      upset_ram_read++;
      if (watch_double) upset_double_read++;
      note("upset", $sformatf("%s word %0d read back", path, watch_slot));
      watch_slot = -1;
    end
  end

  // Flip bits of the word of a busy slot, which the dispatcher decodes when the job finishes
  always @(negedge clk) begin
    if (upset_go && !upset_done && upset_target_kind == UPSET_RAM && upset_target_index == index) begin
      int slot;
      int bit_index;
      if (wait_cycles < 0) wait_cycles = 0;
      bit_index = upset_bit_pick % CODE_W;
      if (slot_busy != 0) begin
        slot = upset_word_pick % 16;
        while (!slot_busy[slot]) slot = (slot + 1) % 16;
        ij2_disp_slots.code_q[slot][bit_index] = ~ij2_disp_slots.code_q[slot][bit_index];
        if (upset_flip_bits > 1)
          ij2_disp_slots.code_q[slot][(bit_index+1)%CODE_W] = ~ij2_disp_slots.code_q[slot][(bit_index+1)%CODE_W];
        upset_report = $sformatf("%s word %0d bit %0d%s", path, slot, bit_index,
                                 upset_flip_bits > 1 ? " and the next" : "");
        watch_slot = slot;
        watch_double = upset_flip_bits > 1;
        upset_applied = 1;
        upset_done = 1;
        wait_cycles = -1;
      end else if (wait_cycles++ > upset_write_wait) begin
        upset_report = $sformatf("%s held no job", path);
        upset_done = 1;
        wait_cycles = -1;
      end
    end
  end
endmodule

// Seeded injector driven by the test sequence
module ij2_tb_upset_injector (
    input logic clk
);
  import ij2_tb_pkg::*;

  localparam int DECK_SEED = 2000;
  localparam int MAX_DRAWS = 64;
  localparam int CAMPAIGN_WRITE_WAIT = 500;

  ij2_tb_rng rng = new(1);
  int deck[$];
  int deck_next = 0;
  int waiting[$];
  string flop_stores[$];
  int injected[4] = '{0, 0, 0, 0};
  int skipped = 0;
  int queue_pointer_flips = 0;
  int voted_queue_flips = 0;
  string protected_rams[$];
  int landed[string];
  int targets_of[string];

  function automatic string kind_name(upset_kind_e kind);
    case (kind)
      UPSET_RAM: return "ram";
      UPSET_VOTE_WORD: return "vote_word";
      UPSET_VOTE_BIT: return "vote_bit";
      default: return "secded";
    endcase
  endfunction

  // Name the kind of a target, with FIFO stores, FIFO pointers and coded words in flops apart
  function automatic string kind_of(upset_kind_e kind, string path);
    foreach (flop_stores[i]) if (kind == UPSET_RAM && flop_stores[i] == path) return "flop_store";
    if (kind == UPSET_RAM && path_contains(path, ".store_q")) return "queue";
    if (kind == UPSET_VOTE_BIT && in_queue(path)) return "queue_ptr";
    return kind_name(kind);
  endfunction

  function automatic string target_path(upset_kind_e kind, int index);
    case (kind)
      UPSET_RAM: return ram_paths[index];
      UPSET_VOTE_WORD: return vote_word_paths[index];
      default: return vote_bit_paths[index];
    endcase
  endfunction

  // Print every target, and the count of each kind per unit
  function void list_targets();
    foreach (protected_rams[i]) note("upset", $sformatf("target ram %s", protected_rams[i]));
    foreach (vote_word_paths[i]) note("upset", $sformatf("target vote_word %s", vote_word_paths[i]));
    foreach (vote_bit_paths[i]) note("upset", $sformatf("target vote_bit %s", vote_bit_paths[i]));
  endfunction

  // Count a flip by kind and unit
  function void account(upset_kind_e kind, string path);
    string key;
    key = {kind_of(kind, path), " ", upset_unit_of(path)};
    if (kind == UPSET_VOTE_BIT && in_queue(path)) queue_pointer_flips++;
    if (kind == UPSET_VOTE_BIT && in_voted_queue(path)) voted_queue_flips++;
    if (landed.exists(key)) landed[key]++;
    else landed[key] = 1;
    note("upset", $sformatf("landed %s in %s", key, path));
  endfunction

  function void report_landed();
    foreach (landed[key]) note("upset", $sformatf("share %s %0d", key, landed[key]));
    report_waiting();
  endfunction

  // Close the registry once elaboration has run every registration
  initial begin
    #1;
    upset_registry_close();
    foreach (ram_paths[i]) if (ram_is_protected(ram_paths[i])) protected_rams.push_back(ram_paths[i]);
    foreach (protected_rams[i])
      count_target({kind_of(UPSET_RAM, protected_rams[i]), " ", upset_unit_of(protected_rams[i])});
    foreach (vote_word_paths[i]) count_target({"vote_word ", upset_unit_of(vote_word_paths[i])});
    foreach (vote_bit_paths[i])
      count_target({kind_of(UPSET_VOTE_BIT, vote_bit_paths[i]), " ", upset_unit_of(vote_bit_paths[i])});
    foreach (targets_of[key]) note("upset", $sformatf("targets %s %0d", key, targets_of[key]));
    foreach (protected_rams[i]) note("upset", {"registered ram ", protected_rams[i]});
    foreach (vote_word_paths[i]) note("upset", {"registered vote_word ", vote_word_paths[i]});
    foreach (vote_bit_paths[i]) note("upset", {"registered vote_bit ", vote_bit_paths[i]});
    note("upset", $sformatf("%0d RAMs (%0d under SECDED), %0d voted words, %0d voted bit groups",
                            ram_paths.size(), protected_rams.size(), vote_word_paths.size(),
                            vote_bit_paths.size()));
  end

  function void count_target(string key);
    if (targets_of.exists(key)) targets_of[key]++;
    else targets_of[key] = 1;
  endfunction

  function void reseed(int unsigned seed);
    rng = new(seed);
  endfunction

  function int target_count();
    return protected_rams.size() + vote_word_paths.size() + vote_bit_paths.size();
  endfunction

  // Let the chosen target flip its bit, and count the flip by kind and unit
  task automatic fire(output bit applied);
    upset_word_pick = rng.next();
    upset_bit_pick = rng.next();
    upset_copy_pick = rng.next();
    upset_done = 0;
    upset_applied = 0;
    upset_go = 1;
    for (int wait_edges = 0; wait_edges < upset_write_wait + 3000 && !upset_done; wait_edges++) begin
      @(negedge clk);
      @(posedge clk);
    end
    upset_go = 0;
    applied = 0;
    if (!upset_done) begin
      fail("upset", $sformatf("%s did not answer", target_path(upset_target_kind, upset_target_index)));
      return;
    end
    applied = upset_applied;
    if (applied) begin
      injected[upset_target_kind]++;
      account(upset_target_kind, target_path(upset_target_kind, upset_target_index));
    end else begin
      skipped++;
    end
    note("upset", upset_report);
  endtask

  // Aim the next flip at a target of the deck: its RAMs under SECDED, then voted words, then bit groups
  function void aim(int pick);
    if (pick < protected_rams.size()) begin
      upset_target_kind = UPSET_RAM;
      upset_target_index = upset_index_of(UPSET_RAM, protected_rams[pick]);
    end else if (pick < protected_rams.size() + vote_word_paths.size()) begin
      upset_target_kind = UPSET_VOTE_WORD;
      upset_target_index = pick - protected_rams.size();
    end else begin
      upset_target_kind = UPSET_VOTE_BIT;
      upset_target_index = pick - protected_rams.size() - vote_word_paths.size();
    end
  endfunction

  // Shuffle every target once with a fixed seed, so that the runs of a campaign share one deck
  function void build_deck();
    ij2_tb_rng order;
    order = new(DECK_SEED);
    deck.delete();
    for (int pick = 0; pick < target_count(); pick++) deck.push_back(pick);
    for (int i = deck.size() - 1; i > 0; i--) begin
      int j;
      int held;
      j = order.below(i + 1);
      held = deck[i];
      deck[i] = deck[j];
      deck[j] = held;
    end
    if (!$value$plusargs("upset_deck_start=%d", deck_next)) deck_next = 0;
  endfunction

  // Flip one bit in the next target of the deck. A target with nothing live to flip waits for a
  // later upset, and the next one is drawn instead, so every upset of the campaign is applied.
  task automatic inject_one(output bit applied);
    int held_wait;
    applied = 0;
    if (target_count() == 0) begin
      fail("upset", "no protected RAM or voted register was registered");
      return;
    end
    if (deck.size() == 0) build_deck();

    // Wait a shorter time for a write, because every redraw delays the upsets still to come
    held_wait = upset_write_wait;
    upset_write_wait = CAMPAIGN_WRITE_WAIT;
    for (int draw = 0; draw < MAX_DRAWS && !applied; draw++) begin
      int pick;
      if (draw == 0 && waiting.size() != 0) pick = waiting.pop_front();
      else pick = deck[deck_next++ % deck.size()];
      aim(pick);
      fire(applied);
      if (!applied) waiting.push_back(pick);
    end
    upset_write_wait = held_wait;
    if (!applied) fail("upset", $sformatf("no target took an upset in %0d draws", MAX_DRAWS));
  endtask

  // List the targets that waited to the end of the run
  function void report_waiting();
    foreach (waiting[i]) begin
      aim(waiting[i]);
      note("upset", {"not reached ", target_path(upset_target_kind, upset_target_index)});
    end
  endfunction

  // Flip every target of a kind whose path contains the name, one after the other. The eight
  // engines are alike, so only engine 0 is taken.
  task automatic inject_each(string kind, string name, int bits, int gap);
    string paths[$];
    if (kind == "ram") paths = protected_rams;
    else paths = {vote_word_paths, vote_bit_paths};
    foreach (paths[i]) begin
      bit applied;
      if (!path_contains(paths[i], name)) continue;
      if (path_contains(paths[i], "g_eng[") && !path_contains(paths[i], "g_eng[0]")) continue;
      inject_at(paths[i], bits, applied);
      repeat (gap) @(posedge clk);
    end
  endtask

  // Flip the first target whose path contains the name, RAMs under SECDED first
  task automatic inject_at(string name, int bits, output bit applied);
    applied = 0;
    upset_target_index = -1;
    foreach (protected_rams[i])
      if (upset_target_index < 0 && path_contains(protected_rams[i], name)) begin
        upset_target_kind = UPSET_RAM;
        upset_target_index = upset_index_of(UPSET_RAM, protected_rams[i]);
      end
    foreach (vote_word_paths[i])
      if (upset_target_index < 0 && path_contains(vote_word_paths[i], name)) begin
        upset_target_kind = UPSET_VOTE_WORD;
        upset_target_index = i;
      end
    foreach (vote_bit_paths[i])
      if (upset_target_index < 0 && path_contains(vote_bit_paths[i], name)) begin
        upset_target_kind = UPSET_VOTE_BIT;
        upset_target_index = i;
      end
    if (upset_target_index < 0) begin
      fail("upset", {"no registered target contains ", name});
      return;
    end
    upset_flip_bits = bits;
    fire(applied);
    upset_flip_bits = 1;
  endtask

  // Count of flips that reached SECDED RAMs and voted registers
  function int total_injected();
    return injected[UPSET_RAM] + injected[UPSET_VOTE_WORD] + injected[UPSET_VOTE_BIT];
  endfunction
endmodule

// Name a voted FIFO for the correction counts
module ij2_tb_upset_voted_queue;
  import ij2_tb_pkg::*;

  initial voted_queue_paths.push_back(ij2_tb_parent_path($sformatf("%m")));
endmodule
