// Top-level testbench package

package ij2_tb_pkg;

  `include "ij2_defs.vh"
  `include "ij2_regmap.vh"

  // error count shared by models and checkers
  int errors = 0;
  int warnings = 0;

  function automatic void fail(string who, string what);
    errors++;
    $display("[%0t] ERROR %s: %s", $time, who, what);
  endfunction

  function automatic void note(string who, string what);
    $display("[%0t] %s: %s", $time, who, what);
  endfunction

  // set once the design has seen a clock edge in reset; state before that is random
  bit armed = 0;

  // memory map as the host programmed it
  logic [31:0] map_slot_base = 0;
  int map_slot_log2 = 0;
  logic [31:0] map_cw_off = 0;
  int map_cw_log2 = 14;
  logic [31:0] map_stage_base = 0;
  int map_stage_log2 = 0;
  int map_slot_count = 4;
  logic [31:0] map_rec_off = 0;
  logic [31:0] map_hull_off = 0;
  logic [31:0] map_tp_off = 0;
  logic [31:0] map_spare_off = 0;
  logic [31:0] map_roi_off = 0;
  int unsigned map_layer_rate[8] = '{default: 0};

  // layer rates of each frame a band was given, taken in order as its codestreams start
  typedef int unsigned rate_list_t[8];
  // Each entry wraps its rates in a struct, because Verilator loses the array elements of a queue
  // of unpacked arrays after the first pop.
  typedef struct {rate_list_t rate;} frame_rate_t;
  frame_rate_t frame_rates[4][$];

  // small seeded generator, identical in every simulator
  class ij2_tb_rng;
    int unsigned state;

    function new(int unsigned seed);
      state = seed ^ 32'h9E37_79B9;
      if (state == 0) state = 32'h1234_5678;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return next() % limit;
    endfunction

    function bit percent(int pct);
      return below(100) < pct;
    endfunction
  endclass

  // CRC-32 as zlib computes it
  function automatic logic [31:0] crc32_byte(logic [31:0] crc, logic [7:0] data);
    logic [31:0] value;
    value = crc ^ {24'd0, data};
    for (int i = 0; i < 8; i++) value = value[0] ? (value >> 1) ^ 32'hEDB8_8320 : value >> 1;
    return value;
  endfunction

  // upset registry, filled by the modules bound into the primitives
  typedef enum int {
    UPSET_RAM,
    UPSET_SECDED,
    UPSET_VOTE_WORD,
    UPSET_VOTE_BIT
  } upset_kind_e;

  string ram_paths[$];
  string secded_paths[$];
  string vote_word_paths[$];
  string vote_bit_paths[$];
  bit upset_registry_ready = 0;

  // one pending flip at a time
  bit upset_go = 0;
  upset_kind_e upset_target_kind;
  int upset_target_index;
  int unsigned upset_word_pick;
  int unsigned upset_bit_pick;
  int unsigned upset_copy_pick;
  bit upset_done = 0;
  bit upset_applied = 0;
  string upset_report;

  // a second flipped bit in the same RAM word makes it uncorrectable
  int upset_flip_bits = 1;

  // flip two copies of a voted word in neighbouring bits, so that no two copies agree
  bit upset_two_copies = 0;

  // cycles a RAM target waits for a write before it flips any word holding a known value
  int upset_write_wait = 2000;

  // width of every RAM wrapper, for the unused bits of a macro tiling
  int ram_width[string];

  // Bits of a macro that hold wrapper bits; the wrapper writes the rest of its last column as zero
  function automatic int macro_used_bits(string path, int macro_width);
    int cut;
    int column;
    string wrapper;
    cut = -1;
    for (int i = 0; i + 8 <= path.len(); i++) if (path.substr(i, i + 7) == ".g_macro") cut = i;
    if (cut < 0) return macro_width;
    wrapper = path.substr(0, cut - 1);
    column = 0;
    for (int i = cut; i + 6 <= path.len(); i++) begin
      if (path.substr(i, i + 5) == "g_col[") begin
        for (int j = i + 6; j < path.len() && path[j] >= "0" && path[j] <= "9"; j++)
          column = column * 10 + (path[j] - "0");
        break;
      end
    end
    if (!ram_width.exists(wrapper)) return macro_width;
    if (ram_width[wrapper] - column * macro_width < macro_width) return ram_width[wrapper] - column * macro_width;
    return macro_width;
  endfunction

  // fate of RAM flips: read back before a write, or overwritten first
  int upset_ram_read = 0;
  int upset_ram_overwritten = 0;
  int upset_double_read = 0;

  // slice words read back whose corrections count with the voted registers (COR_COUNT[5])
  int upset_vote_slice_read = 0;

  // bit-voted flips that the design does not count (the reset synchronizer's chains)
  int upset_vote_uncounted = 0;

  // aimed flip of a port slice's handshake flag, in the state that needs it
  string aim_slice;
  bit aim_ready = 0;
  bit aim_go = 0;
  bit aim_done = 0;
  bit aim_applied = 0;
  int aim_wait = 0;
  string aim_report;
  string port_slice_paths[$];

  // Strip the last name from an instance path
  function automatic string ij2_tb_parent_path(string path);
    for (int i = path.len() - 1; i > 0; i--) if (path[i] == ".") return path.substr(0, i - 1);
    return path;
  endfunction

  function automatic void upset_register(upset_kind_e kind, string path);
    case (kind)
      UPSET_SECDED: secded_paths.push_back(path);
      UPSET_VOTE_WORD: vote_word_paths.push_back(path);
      UPSET_VOTE_BIT: vote_bit_paths.push_back(path);
      default: ram_paths.push_back(path);
    endcase
  endfunction

  // sort so that indices do not depend on the simulator's start order
  function automatic void upset_registry_close();
    ram_paths.sort();
    secded_paths.sort();
    vote_word_paths.sort();
    vote_bit_paths.sort();
    upset_registry_ready = 1;
  endfunction

  function automatic int upset_index_of(upset_kind_e kind, string path);
    case (kind)
      UPSET_SECDED: foreach (secded_paths[i]) if (secded_paths[i] == path) return i;
      UPSET_VOTE_WORD: foreach (vote_word_paths[i]) if (vote_word_paths[i] == path) return i;
      UPSET_VOTE_BIT: foreach (vote_bit_paths[i]) if (vote_bit_paths[i] == path) return i;
      default: foreach (ram_paths[i]) if (ram_paths[i] == path) return i;
    endcase
    return -1;
  endfunction

  // Name the design unit of an instance path: the instance below the top, engines counted as one
  function automatic string upset_unit_of(string path);
    string tail;
    int start;
    start = -1;
    for (int i = 0; i + 6 <= path.len(); i++)
      if (path.substr(i, i + 5) == "u_dut.") begin
        start = i + 6;
        break;
      end
    if (start < 0) return path;
    tail = path.substr(start, path.len() - 1);
    for (int i = 0; i < tail.len(); i++) if (tail[i] == "." || tail[i] == "[") return tail.substr(0, i - 1);
    return tail;
  endfunction

  // True when the path holds every part of the name between the stars, in order
  function automatic bit path_contains(string path, string name);
    int from;
    int part_start;
    from = 0;
    part_start = 0;
    for (int cut = 0; cut <= name.len(); cut++) begin
      if (cut == name.len() || name[cut] == "*") begin
        string part;
        bit found;
        part = cut > part_start ? name.substr(part_start, cut - 1) : "";
        found = part.len() == 0;
        for (int i = from; !found && i + part.len() <= path.len(); i++)
          if (path.substr(i, i + part.len() - 1) == part) begin
            found = 1;
            from = i + part.len();
          end
        if (!found) return 0;
        part_start = cut + 1;
      end
    end
    return 1;
  endfunction

  // FIFOs, whose stores and pointers are targets of their own kinds
  string queue_paths[$];

  function automatic bit in_queue(string path);
    foreach (queue_paths[i]) begin
      string prefix;
      prefix = {queue_paths[i], "."};
      if (path.len() > prefix.len() && path.substr(0, prefix.len() - 1) == prefix) return 1;
    end
    return 0;
  endfunction

  // Voted FIFOs, whose bit-voted state counts its corrections in the unit's own source
  string voted_queue_paths[$];

  function automatic bit in_voted_queue(string path);
    foreach (voted_queue_paths[i]) if (path == {voted_queue_paths[i], ".u_state"}) return 1;
    return 0;
  endfunction

  // Strip generate block names from the end of a path, which leaves the module instance
  function automatic string module_scope(string path);
    string scope;
    scope = path;
    forever begin
      int cut;
      cut = -1;
      for (int i = scope.len() - 1; i > 0; i--)
        if (scope[i] == ".") begin
          cut = i;
          break;
        end
      if (cut < 0 || scope.len() < cut + 3 || scope.substr(cut + 1, cut + 2) != "g_") return scope;
      scope = scope.substr(0, cut - 1);
    end
  endfunction

  // a plain RAM inside a SECDED wrapper, or inside a module that decodes it, holds a code word
  function automatic bit ram_is_protected(string path);
    foreach (secded_paths[i]) begin
      string prefix;
      prefix = {secded_paths[i], "."};
      if (path.len() > prefix.len() && path.substr(0, prefix.len() - 1) == prefix) return 1;
    end
    return 0;
  endfunction

  // First edge after the release of rst_n at which a port may move, by port group. The run script
  // reads them from the reset table of the specification and passes them as plusargs.
  function automatic int reset_edge(string port);
    int value;
    if (!$value$plusargs({"RESET_EDGE_", port, "=%d"}, value)) begin
      fail("reset", {"no +RESET_EDGE_", port, " given, so the reset timing cannot be checked"});
      return -1;
    end
    return value;
  endfunction

endpackage
