// Void record list of rate control

`include "ij2_widths.vh"

module ij2_pcrd_void (
    input wire clk,
    input wire rst_n,

    // block whose record write and rewrite both failed
    input wire add_valid,
    input wire [`IJ2_DESC_SLOT_W-1:0] add_slot,
    input wire [`IJ2_DESC_BLK_W-1:0] add_k,
    input wire [`IJ2_DESC_BP_W-1:0] add_zbp,
    output wire add_lost,

    // slot freed by the codestream unit
    input wire free_valid,
    input wire [`IJ2_DESC_SLOT_W-1:0] free_slot,

    // entries to tier-2
    output wire [`IJ2_VOID_W-1:0] list,
    output wire vote_err
);

  `include "ij2_defs.vh"

  localparam N = IJ2_VOID_N;
  localparam ENTRY_W = IJ2_VOID_ENTRY_W;

  wire [IJ2_VOID_W-1:0] list_q;
  reg [IJ2_VOID_W-1:0] list_d;
  reg [N-1:0] kept;
  reg [N-1:0] same;
  reg [N-1:0] pick;
  reg found;
  integer i;

  // drop the entries of a freed slot
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      kept[i] = list_q[i*ENTRY_W+IJ2_VOID_VALID] &&
          !(free_valid && list_q[i*ENTRY_W+IJ2_VOID_SLOT_LSB+:IJ2_DESC_SLOT_W] == free_slot);
      same[i] = kept[i] &&
          list_q[i*ENTRY_W+IJ2_VOID_SLOT_LSB+:IJ2_DESC_SLOT_W] == add_slot &&
          list_q[i*ENTRY_W+IJ2_VOID_K_LSB+:IJ2_DESC_BLK_W] == add_k;
    end
  end

  // place a new block in the lowest free entry
  always @(*) begin
    found = |same;
    pick  = {N{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (!found && !kept[i]) begin
        pick[i] = 1'b1;
        found   = 1'b1;
      end
    end
  end

  assign add_lost = add_valid & ~found;

  always @(*) begin
    list_d = {IJ2_VOID_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      list_d[i*ENTRY_W+:ENTRY_W] = list_q[i*ENTRY_W+:ENTRY_W];
      list_d[i*ENTRY_W+IJ2_VOID_VALID] = kept[i];
      if (add_valid && pick[i]) begin
        list_d[i*ENTRY_W+IJ2_VOID_VALID] = 1'b1;
        list_d[i*ENTRY_W+IJ2_VOID_ALLOC] = 1'b1;
        list_d[i*ENTRY_W+IJ2_VOID_SLOT_LSB+:IJ2_DESC_SLOT_W] = add_slot;
        list_d[i*ENTRY_W+IJ2_VOID_K_LSB+:IJ2_DESC_BLK_W] = add_k;
        list_d[i*ENTRY_W+IJ2_VOID_ZBP_LSB+:IJ2_DESC_BP_W] = add_zbp;
      end
    end
  end

  // vote every entry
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
