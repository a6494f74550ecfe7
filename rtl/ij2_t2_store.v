// Tier-2 tag-tree build, node RAM and packet buffer

`include "ij2_widths.vh"

module ij2_t2_store (
    input wire clk,
    input wire rst_n,
    input wire [3:0] bx_q,
    input wire [3:0] by_q,
    input wire empty_q,
    input wire [5:0] geom_nbx,
    input wire [5:0] geom_nby,
    input wire item_ready,
    input wire [`IJ2_DESC_BLK_W-1:0] k_q,
    input wire [`IJ2_DESC_BLK_W-1:0] kbase_q,
    input wire [`IJ2_DESC_BLK_W-1:0] kend_q,
    input wire [`IJ2_NLAYER_W-1:0] layers_q,
    input wire [`IJ2_T2_NODE_W-1:0] leaf_q,
    input wire [4:0] nbx_q,
    input wire [4:0] nby_q,
    input wire [`IJ2_CRC_W-1:0] rec_crc,
    input wire [`IJ2_RES_LEN_W-1:0] rec_cur_len,
    input wire [`IJ2_RES_NPASS_W-1:0] rec_cur_pass,
    input wire rec_err,
    input wire [3:0] rec_first,
    input wire [`IJ2_DESC_BLK_W-1:0] rec_k,
    input wire [2:0] rec_last,
    input wire [`IJ2_RES_LEN_W-1:0] rec_prev_len,
    input wire [`IJ2_RES_NPASS_W-1:0] rec_prev_pass,
    input wire rec_valid,
    input wire [`IJ2_ZBP_W-1:0] rec_zbp,
    input wire [`IJ2_DESC_BLK_W-1:0] sb_base_q,
    input wire [`IJ2_SB_IDX_W-1:0] sb_q,
    input wire [`IJ2_T2_STATE_W-1:0] state_q,
    input wire [`IJ2_T2_ITEM_BITS_W-1:0] walk_bits,
    input wire [`IJ2_LEVEL_W-1:0] walk_level_q,
    input wire [`IJ2_T2_NODE_W-1:0] walk_node,
    output wire [2:0] bl_child_q,
    output wire [`IJ2_LEVEL_W-1:0] bl_level_q,
    output wire [2:0] bl_pend_q,
    output wire [3:0] bl_px_q,
    output wire [3:0] bl_py_q,
    output wire ent_cor,
    output wire ent_rd_valid,
    output wire [`IJ2_T2_ENT_W-1:0] ent_rdata,
    output wire ent_unc,
    output wire [`IJ2_LEVEL_W-1:0] geom_root,
    output wire [3:0] level_h,
    output wire [3:0] level_w,
    output wire node_cor,
    output wire node_rd_valid,
    output wire [`IJ2_T2_NODE_W-1:0] node_rdata,
    output wire node_unc
);

  `include "ij2_defs.vh"
  `include "ij2_t2_states.vh"

  localparam PASS_W = IJ2_RES_NPASS_W;
  localparam LEN_W = IJ2_RES_LEN_W;
  localparam NODE_W = IJ2_T2_NODE_W;
  localparam NODE_AW = 12;
  localparam E_CUR_LEN = 32;
  localparam E_PREV_LEN = E_CUR_LEN + LEN_W;
  localparam E_CUR_PASS = E_PREV_LEN + LEN_W;
  localparam E_PREV_PASS = E_CUR_PASS + PASS_W;
  localparam ENT_W = E_PREV_PASS + PASS_W;
  localparam ENT_AW = 10;

  wire [ENT_AW-1:0] ent_addr;
  wire ent_en;
  wire [ENT_W-1:0] ent_wdata;
  wire ent_we;
  wire [NODE_AW-1:0] node_addr;
  wire node_en;
  wire [NODE_W-1:0] node_wdata;
  wire node_we;

  // tag-tree build and node RAM ports
  ij2_t2_tree #(
      .NODE_AW(NODE_AW),
      .ENT_AW (ENT_AW),
      .ENT_W  (ENT_W)
  ) u_tree (
      .clk(clk),
      .state_q(state_q),
      .sb_q(sb_q),
      .nbx_q(nbx_q),
      .nby_q(nby_q),
      .sb_base_q(sb_base_q),
      .geom_nbx(geom_nbx),
      .geom_nby(geom_nby),
      .geom_root(geom_root),
      .bl_level_q(bl_level_q),
      .bl_px_q(bl_px_q),
      .bl_py_q(bl_py_q),
      .bl_child_q(bl_child_q),
      .bl_pend_q(bl_pend_q),
      .level_w(level_w),
      .level_h(level_h),
      .rec_valid(rec_valid),
      .rec_k(rec_k),
      .rec_err(rec_err),
      .rec_zbp(rec_zbp),
      .rec_first(rec_first),
      .rec_last(rec_last),
      .rec_prev_pass(rec_prev_pass),
      .rec_cur_pass(rec_cur_pass),
      .rec_prev_len(rec_prev_len),
      .rec_cur_len(rec_cur_len),
      .rec_crc(rec_crc),
      .layers_q(layers_q),
      .k_q(k_q),
      .kbase_q(kbase_q),
      .kend_q(kend_q),
      .empty_q(empty_q),
      .bx_q(bx_q),
      .by_q(by_q),
      .walk_level_q(walk_level_q),
      .walk_bits(walk_bits),
      .item_ready(item_ready),
      .walk_node(walk_node),
      .leaf_q(leaf_q),
      .node_rd_valid(node_rd_valid),
      .node_rdata(node_rdata),
      .node_en(node_en),
      .node_we(node_we),
      .node_addr(node_addr),
      .node_wdata(node_wdata),
      .ent_en(ent_en),
      .ent_we(ent_we),
      .ent_addr(ent_addr),
      .ent_wdata(ent_wdata)
  );

  // node RAM and packet buffer
  ij2_ram_secded #(
      .DATA_W(NODE_W),
      .DEPTH (1 << NODE_AW),
      .ADDR_W(NODE_AW)
  ) u_node_ram (
      .clk(clk),
      .rst_n(rst_n),
      .en(node_en),
      .we(node_we),
      .addr(node_addr),
      .wdata(node_wdata),
      .rd_valid(node_rd_valid),
      .rdata(node_rdata),
      .err_cor(node_cor),
      .err_unc(node_unc)
  );

  ij2_ram_secded #(
      .DATA_W(ENT_W),
      .DEPTH (1 << ENT_AW),
      .ADDR_W(ENT_AW)
  ) u_entry_ram (
      .clk(clk),
      .rst_n(rst_n),
      .en(ent_en),
      .we(ent_we),
      .addr(ent_addr),
      .wdata(ent_wdata),
      .rd_valid(ent_rd_valid),
      .rdata(ent_rdata),
      .err_cor(ent_cor),
      .err_unc(ent_unc)
  );

endmodule
