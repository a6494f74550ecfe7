// Void record list of rate control

`include "ij2_widths.vh"

module ij2_pcrd_void (
    input wire clk,
    input wire rst_n,

    // blocks to list: 0 failed rewrite, 1 failed hull header rewrite, 2 failed layer records
    input wire [2:0] add_valid,
    input wire [3*`IJ2_DESC_SLOT_W-1:0] add_slot,
    input wire [3*`IJ2_DESC_BLK_W-1:0] add_k,
    input wire [`IJ2_DESC_BP_W-1:0] add_zbp,
    output wire [2:0] add_lost,

    // slot freed by the codestream unit
    input wire free_valid,
    input wire [`IJ2_DESC_SLOT_W-1:0] free_slot,

    // entries and slot flags to tier-2
    output wire [`IJ2_VOID_W-1:0] list,
    output wire vote_err
);

  `include "ij2_defs.vh"

  localparam N = IJ2_VOID_N;
  localparam ENTRY_W = IJ2_VOID_ENTRY_W;
  localparam SLOTS = IJ2_VOID_SLOTS;
  localparam SLOT_W = IJ2_DESC_SLOT_W;
  localparam K_W = IJ2_DESC_BLK_W;

  wire [IJ2_VOID_W-1:0] list_q;
  reg [IJ2_VOID_W-1:0] list_d;
  reg [N-1:0] kept;
  reg [N-1:0] same;
  reg [N-1:0] pick;
  reg found;
  reg add_any;
  reg add_alloc;
  reg [SLOT_W-1:0] slot;
  reg [K_W-1:0] k;
  wire [SLOTS-1:0] voided_q;
  wire slot_voided;
  integer i;

  assign voided_q = list_q[IJ2_VOID_TILE_LSB+:SLOTS];

  // Take the one add of the cycle. The three sources list a block on a write response of the
  // unit's memory port, which answers one burst a cycle, so they never add together.
  always @(*) begin
    add_any = |add_valid;
    add_alloc = add_valid[0];
    slot = add_slot[0+:SLOT_W];
    k = add_k[0+:K_W];
    if (add_valid[1]) begin
      slot = add_slot[SLOT_W+:SLOT_W];
      k = add_k[K_W+:K_W];
    end else if (add_valid[2]) begin
      slot = add_slot[2*SLOT_W+:SLOT_W];
      k = add_k[2*K_W+:K_W];
    end
  end

  assign slot_voided = voided_q[slot];

  // drop the entries of a freed slot, find the block's own entry
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      kept[i] = list_q[i*ENTRY_W+IJ2_VOID_VALID] &&
          !(free_valid && list_q[i*ENTRY_W+IJ2_VOID_SLOT_LSB+:SLOT_W] == free_slot);
      same[i] = kept[i] && list_q[i*ENTRY_W+IJ2_VOID_SLOT_LSB+:SLOT_W] == slot &&
          list_q[i*ENTRY_W+IJ2_VOID_K_LSB+:K_W] == k;
    end
  end

  // place a new block in the lowest free entry
  always @(*) begin
    found = slot_voided || (|same);
    pick  = {N{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (!found && !kept[i]) begin
        pick[i] = 1'b1;
        found   = 1'b1;
      end
    end
  end

  assign add_lost = add_valid & {3{~found}};

  // update the entries and the slot flags
  always @(*) begin
    list_d = list_q;
    for (i = 0; i < N; i = i + 1) begin
      list_d[i*ENTRY_W+IJ2_VOID_VALID] = kept[i];
      if (add_any && pick[i]) begin
        list_d[i*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
        list_d[i*ENTRY_W+IJ2_VOID_VALID] = 1'b1;
        list_d[i*ENTRY_W+IJ2_VOID_ALLOC] = add_alloc;
        list_d[i*ENTRY_W+IJ2_VOID_SLOT_LSB+:SLOT_W] = slot;
        list_d[i*ENTRY_W+IJ2_VOID_K_LSB+:K_W] = k;
        if (add_alloc) begin
          list_d[i*ENTRY_W+IJ2_VOID_ZBP_LSB+:IJ2_DESC_BP_W] = add_zbp;
        end
      end

      // upgrade a layers-only entry once the allocation word is lost too
      if (add_alloc && same[i] && !slot_voided) begin
        list_d[i*ENTRY_W+IJ2_VOID_ALLOC] = 1'b1;
        list_d[i*ENTRY_W+IJ2_VOID_ZBP_LSB+:IJ2_DESC_BP_W] = add_zbp;
      end
    end

    if (free_valid) begin
      list_d[IJ2_VOID_TILE_LSB+free_slot] = 1'b0;
    end
    if (add_any && !found) begin
      list_d[IJ2_VOID_TILE_LSB+slot] = 1'b1;
    end
  end

  // vote every entry and flag
  ij2_vote_bit #(
      .WIDTH(IJ2_VOID_W)
  ) u_list_vote (
      .clk(clk),
      .rst_n(rst_n),
      .d(list_d),
      .q(list_q),
      .err(vote_err)
  );

  assign list = list_q;

endmodule
