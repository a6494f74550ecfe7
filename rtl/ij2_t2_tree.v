// Tag-tree build and node RAM ports

`include "ij2_widths.vh"

module ij2_t2_tree #(
    parameter NODE_AW = 12,
    parameter ENT_AW = 10,
    parameter ENT_W = 86
) (
    input wire clk,
    input wire [`IJ2_T2_STATE_W-1:0] state_q,

    // subband of the current block
    input wire [`IJ2_SB_IDX_W-1:0] sb_q,
    input wire [4:0] nbx_q,
    input wire [4:0] nby_q,
    input wire [`IJ2_DESC_BLK_W-1:0] sb_base_q,
    input wire [5:0] geom_nbx,
    input wire [5:0] geom_nby,
    output wire [2:0] geom_root,

    // build position, read by the sequencer
    output reg [2:0] bl_level_q,
    output reg [3:0] bl_px_q,
    output reg [3:0] bl_py_q,
    output reg [2:0] bl_child_q,
    output reg [2:0] bl_pend_q,
    output wire [3:0] level_w,
    output wire [3:0] level_h,

    // block records
    input wire rec_valid,
    input wire [`IJ2_DESC_BLK_W-1:0] rec_k,
    input wire rec_err,
    input wire [`IJ2_ZBP_W-1:0] rec_zbp,
    input wire [3:0] rec_first,
    input wire [2:0] rec_last,
    input wire [`IJ2_RES_NPASS_W-1:0] rec_prev_pass,
    input wire [`IJ2_RES_NPASS_W-1:0] rec_cur_pass,
    input wire [`IJ2_RES_LEN_W-1:0] rec_prev_len,
    input wire [`IJ2_RES_LEN_W-1:0] rec_cur_len,
    input wire [`IJ2_CRC_W-1:0] rec_crc,
    input wire [`IJ2_NLAYER_W-1:0] layers_q,

    // packet and tree walk position
    input wire [`IJ2_DESC_BLK_W-1:0] k_q,
    input wire [`IJ2_DESC_BLK_W-1:0] kbase_q,
    input wire [`IJ2_DESC_BLK_W-1:0] kend_q,
    input wire empty_q,
    input wire [3:0] bx_q,
    input wire [3:0] by_q,
    input wire [2:0] walk_level_q,
    input wire [`IJ2_T2_ITEM_BITS_W-1:0] walk_bits,
    input wire item_ready,
    input wire [`IJ2_T2_NODE_W-1:0] walk_node,
    input wire [`IJ2_T2_NODE_W-1:0] leaf_q,

    // node and entry RAM ports
    input wire node_rd_valid,
    input wire [`IJ2_T2_NODE_W-1:0] node_rdata,
    output reg node_en,
    output reg node_we,
    output reg [NODE_AW-1:0] node_addr,
    output reg [`IJ2_T2_NODE_W-1:0] node_wdata,
    output reg ent_en,
    output reg ent_we,
    output reg [ENT_AW-1:0] ent_addr,
    output reg [ENT_W-1:0] ent_wdata
);

  `include "ij2_defs.vh"
  `include "ij2_t2_states.vh"

  localparam K_W = IJ2_DESC_BLK_W;
  localparam PASS_W = IJ2_RES_NPASS_W;
  localparam LEN_W = IJ2_RES_LEN_W;
  localparam NODE_W = IJ2_T2_NODE_W;
  localparam [NODE_AW-1:0] NODE_INNER_BASE = 12'd2048;
  localparam [2:0] LBLOCK_INIT = 3'd3;

  // node and entry fields
  localparam N_IV = 0;
  localparam N_ZV = 9;
  localparam N_LB = 22;
  localparam N_LAST = 27;
  localparam E_CRC = 0;
  localparam E_CUR_LEN = 32;
  localparam E_PREV_LEN = E_CUR_LEN + LEN_W;
  localparam E_CUR_PASS = E_PREV_LEN + LEN_W;
  localparam E_PREV_PASS = E_CUR_PASS + PASS_W;

  reg [3:0] bl_min_iv_q;
  reg [5:0] bl_min_zv_q;
  wire [4:0] child_w;
  wire [4:0] child_h;
  wire [5:0] level_span_w;
  wire [5:0] level_span_h;
  wire [5:0] child_span_w;
  wire [5:0] child_span_h;
  wire [4:0] child_x;
  wire [4:0] child_y;
  wire child_ok;
  wire [K_W-1:0] leaf_index;

  // node address of the tree level and position
  function [NODE_AW-1:0] inner_addr;
    input [3:0] sb;
    input [2:0] level;
    input [3:0] x;
    input [3:0] y;
    reg [NODE_AW-1:0] level_off;
    reg [NODE_AW-1:0] row;
    begin
      case (level)
        3'd1: level_off = 12'd0;
        3'd2: level_off = 12'd64;
        3'd3: level_off = 12'd80;
        default: level_off = 12'd84;
      endcase
      row = {8'd0, y} << (3'd4 - level);
      inner_addr = NODE_INNER_BASE + {1'b0, sb, 7'd0} + level_off + row + {8'd0, x};
    end
  endfunction

  // tag-tree build: parent level size and child position
  assign level_span_w = ({1'b0, nbx_q} + ((6'd1 << bl_level_q) - 6'd1)) >> bl_level_q;
  assign level_span_h = ({1'b0, nby_q} + ((6'd1 << bl_level_q) - 6'd1)) >> bl_level_q;
  assign child_span_w = ({1'b0, nbx_q} + ((6'd1 << (bl_level_q - 3'd1)) - 6'd1)) >>
      (bl_level_q - 3'd1);
  assign child_span_h = ({1'b0, nby_q} + ((6'd1 << (bl_level_q - 3'd1)) - 6'd1)) >>
      (bl_level_q - 3'd1);
  assign level_w = level_span_w[3:0];
  assign level_h = level_span_h[3:0];
  assign child_w = child_span_w[4:0];
  assign child_h = child_span_h[4:0];
  assign child_x = {bl_px_q, bl_child_q[0]};
  assign child_y = {bl_py_q, bl_child_q[1]};
  assign child_ok = (child_x < child_w) && (child_y < child_h) && (bl_child_q < 3'd4);
  assign leaf_index = sb_base_q + child_y[3:0] * nbx_q + {7'd0, child_x[3:0]};

  // root level of a subband tree
  function [2:0] root_of;
    input [4:0] nbx;
    input [4:0] nby;
    reg [4:0] span;
    begin
      span = (nbx > nby) ? nbx : nby;
      if (span > 5'd8) root_of = 3'd4;
      else if (span > 5'd4) root_of = 3'd3;
      else if (span > 5'd2) root_of = 3'd2;
      else if (span > 5'd1) root_of = 3'd1;
      else root_of = 3'd0;
    end
  endfunction

  assign geom_root = root_of(geom_nbx[4:0], geom_nby[4:0]);

  // build one parent level at a time, four children per node
  always @(posedge clk) begin
    case (state_q)
      S_B_SB2: begin
        bl_level_q <= 3'd1;
        bl_px_q <= 4'd0;
        bl_py_q <= 4'd0;
        bl_child_q <= 3'd0;
        bl_min_iv_q <= 4'hF;
        bl_min_zv_q <= 6'h3F;
      end
      S_B_RD: begin
        bl_child_q <= bl_child_q + 1'b1;
      end
      S_B_WR: begin
        bl_child_q  <= 3'd0;
        bl_min_iv_q <= 4'hF;
        bl_min_zv_q <= 6'h3F;
        if ({1'b0, bl_px_q} + 5'd1 < {1'b0, level_w}) begin
          bl_px_q <= bl_px_q + 1'b1;
        end else if ({1'b0, bl_py_q} + 5'd1 < {1'b0, level_h}) begin
          bl_px_q <= 4'd0;
          bl_py_q <= bl_py_q + 1'b1;
        end else begin
          bl_px_q <= 4'd0;
          bl_py_q <= 4'd0;
          bl_level_q <= bl_level_q + 1'b1;
        end
      end
      default: begin
      end
    endcase
    if (state_q == S_B_SB2) begin
      bl_pend_q <= 3'd0;
    end else if ((state_q == S_B_RD && child_ok) && !node_rd_valid) begin
      bl_pend_q <= bl_pend_q + 1'b1;
    end else if (!(state_q == S_B_RD && child_ok) && node_rd_valid && bl_pend_q != 3'd0) begin
      bl_pend_q <= bl_pend_q - 1'b1;
    end
    if ((state_q == S_B_RD || state_q == S_B_WAIT) && node_rd_valid) begin
      if (node_rdata[N_IV+:4] < bl_min_iv_q) bl_min_iv_q <= node_rdata[N_IV+:4];
      if (node_rdata[N_ZV+:6] < bl_min_zv_q) bl_min_zv_q <= node_rdata[N_ZV+:6];
    end
  end

  // RAM port use by state
  always @(*) begin
    node_en = 1'b0;
    node_we = 1'b0;
    node_addr = {NODE_AW{1'b0}};
    node_wdata = {NODE_W{1'b0}};
    ent_en = 1'b0;
    ent_we = 1'b0;
    ent_addr = {ENT_AW{1'b0}};
    ent_wdata = {ENT_W{1'b0}};
    case (state_q)
      S_PRE: begin
        node_en = rec_valid;
        node_we = 1'b1;
        node_addr = {1'b0, rec_k};
        node_wdata[N_IV+:4] = rec_err ? layers_q : rec_first;
        node_wdata[N_ZV+:6] = rec_err ? 6'd31 : rec_zbp;
        node_wdata[N_LB+:5] = {2'b0, LBLOCK_INIT};
        node_wdata[N_LAST+:3] = rec_last;
      end
      S_B_RD: begin
        node_en = child_ok;
        node_addr = (bl_level_q == 3'd1) ? {1'b0, leaf_index} :
            inner_addr(sb_q, bl_level_q - 3'd1, child_x[3:0], child_y[3:0]);
      end
      S_B_WR: begin
        node_en = 1'b1;
        node_we = 1'b1;
        node_addr = inner_addr(sb_q, bl_level_q, bl_px_q, bl_py_q);
        node_wdata[N_IV+:4] = bl_min_iv_q;
        node_wdata[N_ZV+:6] = bl_min_zv_q;
      end
      S_P_FETCH: begin
        node_en = rec_valid;
        node_addr = {1'b0, rec_k};
        ent_en = rec_valid;
        ent_we = 1'b1;
        ent_addr = rec_k[ENT_AW-1:0] - kbase_q[ENT_AW-1:0];
        ent_wdata[E_CRC+:32] = rec_crc;
        ent_wdata[E_CUR_LEN+:LEN_W] = rec_cur_len;
        ent_wdata[E_PREV_LEN+:LEN_W] = rec_prev_len;
        ent_wdata[E_CUR_PASS+:PASS_W] = rec_cur_pass;
        ent_wdata[E_PREV_PASS+:PASS_W] = rec_prev_pass;
      end
      S_K_RD, S_D_RD: begin
        node_en = (state_q == S_K_RD) || !(empty_q || k_q == kend_q);
        node_addr = {1'b0, k_q};
        ent_en = node_en;
        ent_addr = k_q[ENT_AW-1:0] - kbase_q[ENT_AW-1:0];
      end
      S_W_RD: begin
        node_en = 1'b1;
        node_addr = (walk_level_q == 3'd0) ? {1'b0, k_q} :
            inner_addr(sb_q, walk_level_q, bx_q >> walk_level_q, by_q >> walk_level_q);
      end
      S_W_UPD: begin
        node_en = (walk_bits == 6'd0) || item_ready;
        node_we = 1'b1;
        node_addr = (walk_level_q == 3'd0) ? {1'b0, k_q} :
            inner_addr(sb_q, walk_level_q, bx_q >> walk_level_q, by_q >> walk_level_q);
        node_wdata = walk_node;
      end
      S_K_WR: begin
        node_en = 1'b1;
        node_we = 1'b1;
        node_addr = {1'b0, k_q};
        node_wdata = leaf_q;
      end
      default: begin
      end
    endcase
  end

  // Spans and fields this block leaves unused, gathered for the linter.
  wire unused_fields = &{1'b0, level_span_w, level_span_h, child_span_w, child_span_h,
      geom_nbx[5], geom_nby[5], kbase_q[K_W-1:ENT_AW], node_rdata};

endmodule
