// Memory area checker

module ij2_tb_chk_areas (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] awid,
    input logic [31:0] awaddr,
    input logic [ 7:0] awlen,
    input logic        awvalid,
    input logic        awready,
    input logic [ 3:0] arid,
    input logic [31:0] araddr,
    input logic [ 7:0] arlen,
    input logic        arvalid,
    input logic        arready
);
  import ij2_tb_pkg::*;

  localparam int NID = 16;
  localparam int STAGE_BUFFERS = 12;
  localparam int REPORTED = 8;
  localparam int ID_STAGE_WRITE = 0;
  localparam int ID_STAGE_READ = 1;
  localparam int ID_LAST = 13;

  bit enabled = 0;
  int first_slot = 0;
  int last_slot = 255;
  int checked = 0;
  int violations = 0;

  // end address and area of the last burst of each ID and direction
  longint next_low[NID][2];
  longint last_area[NID][2];

  function automatic void enable(int first, int last);
    enabled = 1;
    first_slot = first;
    last_slot = last;
    foreach (next_low[id, write]) next_low[id][write] = -1;
  endfunction

  // End of the slot area that holds offset, at the next area or the slot end
  function automatic longint area_end(longint offset, longint slot_size);
    longint starts[7];
    longint found;
    starts = '{0, map_cw_off, map_rec_off, map_hull_off, map_roi_off, map_tp_off, map_spare_off};
    found  = slot_size;
    foreach (starts[i]) if (starts[i] > offset && starts[i] < found) found = starts[i];
    return found;
  endfunction

  // Ring address that names the area of an address, the block's own area for codewords
  function automatic longint area_of(longint slot_start, longint offset, longint slot_size);
    longint codeword_end = area_end(map_cw_off, slot_size);
    if (offset >= map_cw_off && offset < codeword_end)
      return slot_start + map_cw_off + ((offset - map_cw_off) >> map_cw_log2 << map_cw_log2);
    return slot_start + area_end(offset, slot_size);
  endfunction

  // A read from the start of a block's codeword area is that block's first piece. The codeword
  // before it can end in the last beat of its own area, so the read may follow on from it.
  function automatic bit codeword_start_read(bit write, longint low, longint area, longint offset,
                                            longint slot_size);
    return !write && low == area && offset >= map_cw_off && offset < area_end(map_cw_off, slot_size);
  endfunction

  // Empty when the burst lies inside one permitted area, the reason otherwise
  function automatic string misplaced(int id, bit write, longint low, longint high, output longint area);
    longint stage_size;
    longint slot_size;
    longint slot;
    longint slot_start;
    longint offset;
    area = -1;
    if (id > ID_LAST) return "from an ID that no client uses";

    // staging buffers
    if (id == ID_STAGE_WRITE || id == ID_STAGE_READ) begin
      stage_size = longint'(1) << map_stage_log2;
      if (low < map_stage_base || high >= map_stage_base + STAGE_BUFFERS * stage_size)
        return "outside the staging area";
      if ((low - map_stage_base) / stage_size != (high - map_stage_base) / stage_size)
        return "across two staging buffers";
      return "";
    end

    // slots of the plan
    slot_size = longint'(1) << map_slot_log2;
    if (low < map_slot_base || high >= map_slot_base + map_slot_count * slot_size) return "outside the slot ring";
    slot = (low - map_slot_base) / slot_size;
    if ((high - map_slot_base) / slot_size != slot) return "across two slots";
    if (slot < first_slot || slot > last_slot)
      return $sformatf("in slot %0d, outside slots %0d to %0d of the plan", slot, first_slot, last_slot);
    slot_start = map_slot_base + slot * slot_size;
    offset = low - slot_start;
    if (high - slot_start >= area_end(offset, slot_size))
      return $sformatf("across the end of the area that holds slot offset %0h", offset);

    // A burst that continues the last one of its ID must stay in that area or block area
    area = area_of(slot_start, offset, slot_size);
    if (low == next_low[id][write] && area != last_area[id][write]
        && !codeword_start_read(write, low, area, offset, slot_size))
      return "running on from the area of the burst before it into the next";
    return "";
  endfunction

  function automatic void check(int id, bit write, logic [31:0] addr, logic [7:0] len);
    string  reason;
    longint area;
    longint low = longint'(addr);
    longint high = low + 16 * (longint'(len) + 1) - 1;
    checked++;
    reason = misplaced(id, write, low, high, area);
    if (id < NID) begin
      next_low[id][write]  = high + 1;
      last_area[id][write] = area;
    end
    if (reason == "") return;
    violations++;
    if (violations <= REPORTED)
      fail("areas", $sformatf("%s of ID %0d at %08x to %08x %s", write ? "write" : "read", id, low, high, reason));
    else errors++;
  endfunction

  function automatic void report();
    if (enabled) note("areas", $sformatf("%0d bursts checked, %0d outside their areas", checked, violations));
  endfunction

  always @(posedge clk) begin
    if (rst_n && enabled) begin
      if (awvalid && awready) check(int'(awid), 1'b1, awaddr, awlen);
      if (arvalid && arready) check(int'(arid), 1'b0, araddr, arlen);
    end
  end

endmodule
