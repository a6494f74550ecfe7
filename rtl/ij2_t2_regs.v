// Tier-2 tile settings and block coding registers

`include "ij2_widths.vh"

module ij2_t2_regs (
    input wire clk,
    input wire rst_n,
    input wire [`IJ2_CFG_W-1:0] cfg_in,
    input wire [`IJ2_CFG_W-1:0] cfg_tile,
    input wire closed_q,
    input wire [`IJ2_RES_NPASS_W-1:0] ent_np,
    input wire [`IJ2_T2_ENT_W-1:0] ent_rdata,
    input wire [`IJ2_DESC_BLK_W-1:0] geom_base,
    input wire geom_busy,
    input wire geom_done,
    input wire [5:0] geom_nbx,
    input wire [5:0] geom_nby,
    input wire [`IJ2_LEVEL_W-1:0] geom_root,
    input wire item_ready,
    input wire [`IJ2_DESC_BLK_W-1:0] kbase_q,
    input wire [`IJ2_DESC_BLK_W-1:0] kend_q,
    input wire [`IJ2_LAYER_W-1:0] layer_q,
    input wire [`IJ2_T2_LBLOCK_W-1:0] len_bits,
    input wire [`IJ2_SB_IDX_W-1:0] locate_sel,
    input wire [`IJ2_T2_NODE_W-1:0] node_rdata,
    input wire [`IJ2_T2_LOG2_W-1:0] np_log2,
    input wire raw_ready,
    input wire [`IJ2_RES_NPASS_W-1:0] rec_cur_pass,
    input wire rec_err,
    input wire [`IJ2_RES_NPASS_W-1:0] rec_prev_pass,
    input wire rec_valid,
    input wire [`IJ2_LEVEL_W-1:0] res_q,
    input wire [`IJ2_SB_IDX_W-1:0] sb_q,
    input wire [`IJ2_T2_LBLOCK_W-1:0] seg_max_bits,
    input wire [`IJ2_T2_STATE_W-1:0] state_q,
    input wire [`IJ2_TMSG_W-1:0] tile_msg,
    input wire [`IJ2_T2_ITEM_BITS_W-1:0] walk_bits,
    input wire [`IJ2_T2_TREE_W-1:0] walk_new_low,
    input wire [`IJ2_T2_NODE_W-1:0] walk_node,
    input wire [`IJ2_GLB_W-1:0] cfg_glb,
    output reg any_err_q,
    output reg any_np_q,
    output reg empty_q,
    output reg [`IJ2_T2_ENT_W-1:0] ent_q,
    output reg eph_q,
    output reg [1:0] fetch_pipe_q,
    output reg [`IJ2_SB_IDX_W-1:0] geom_sel,
    output reg geom_start,
    output reg [`IJ2_T2_LBLOCK_W-1:0] grow_q,
    output reg [`IJ2_NLAYER_W-1:0] layers_q,
    output reg [`IJ2_T2_LBLOCK_W-1:0] lblock_new_q,
    output reg [`IJ2_T2_NODE_W-1:0] leaf_q,
    output reg [`IJ2_LEVEL_W-1:0] levels_q,
    output reg [`IJ2_T2_LOG2_W-1:0] lg_q,
    output reg [4:0] nbx_q,
    output reg [4:0] nby_q,
    output reg [`IJ2_T2_NODE_W-1:0] node_q,
    output reg [`IJ2_RES_NPASS_W-1:0] np_q,
    output reg prog_q,
    output reg [`IJ2_LEVEL_W-1:0] raw_index_q,
    output reg [`IJ2_ADDR_W-1:0] rec_base_q,
    output reg [`IJ2_DESC_BLK_W:0] rec_k_count,
    output reg [`IJ2_DESC_BLK_W-1:0] rec_k_first,
    output reg rec_packet_mode,
    output reg rec_start,
    output reg [`IJ2_LEVEL_W-1:0] root_q,
    output reg [`IJ2_DESC_BLK_W-1:0] sb_base_q,
    output reg [`IJ2_SB_IDX_W-1:0] sb_last_q,
    output reg [`IJ2_RES_LEN_W-1:0] seg_len_q,
    output reg sop_q,
    output reg termall_q,
    output reg [11:0] tile_h_q,
    output reg [11:0] tile_w_q,
    output reg [`IJ2_T2_TREE_W-1:0] walk_carry_q,
    output reg [`IJ2_LEVEL_W-1:0] walk_level_q,
    output reg walk_tree_q
);

  `include "ij2_defs.vh"
  `include "ij2_t2_states.vh"

  localparam K_W = IJ2_DESC_BLK_W;
  localparam LEN_W = IJ2_RES_LEN_W;
  localparam N_IV = 0;
  localparam N_LB = 22;
  localparam E_CUR_LEN = 32;
  localparam E_PREV_LEN = E_CUR_LEN + LEN_W;

  reg [1:0] fetch_np_q;
  reg [IJ2_ADDR_W-1:0] rec_off_q;

  reg [16:0] rem_h_q;
  reg [16:0] rem_w_q;
  reg [IJ2_ADDR_W-1:0] slot_addr_q;

  // datapath registers of the sequencer
  always @(posedge clk) begin
    case (state_q)
      S_IDLE: begin
        levels_q <= cfg_in[IJ2_CFG_LEVELS_LSB+:3];
        layers_q <= cfg_in[IJ2_CFG_LAYERS_LSB+:4];
        prog_q <= cfg_in[IJ2_CFG_PROG_LSB];
        sop_q <= cfg_in[IJ2_CFG_SOP_LSB];
        termall_q <= cfg_in[IJ2_CFG_CBS_LSB+IJ2_CBS_TERMALL];
        eph_q <= cfg_in[IJ2_CFG_EPH_LSB];
      end
      S_DIM0: begin
        rem_w_q <= {2'b0, cfg_tile[IJ2_CFG_WIDTH_LSB+:15]} -
            ({11'd0, tile_msg[IJ2_TMSG_TILE_LSB+IJ2_TILE_TX_LSB+:6]} << (5'd8 +
            {3'd0, cfg_tile[IJ2_CFG_TILE_LSB+:2]}));
        rem_h_q <= {2'b0, cfg_tile[IJ2_CFG_HEIGHT_LSB+:15]} -
            ({11'd0, tile_msg[IJ2_TMSG_TILE_LSB+IJ2_TILE_TY_LSB+:6]} << (5'd8 +
            {3'd0, cfg_tile[IJ2_CFG_TILE_LSB+:2]}));
        rec_off_q <= cfg_glb[IJ2_GLB_REC_OFF_LSB+:32];
        slot_addr_q <= cfg_glb[IJ2_GLB_SLOT_BASE_LSB+:32] +
            ({24'd0, tile_msg[IJ2_TMSG_SLOT_LSB+:8]} << cfg_glb[IJ2_GLB_SLOT_LOG2_LSB+:5]);
      end
      S_DIM1: begin
        tile_w_q <= (rem_w_q > ({5'd0, 12'd256} << cfg_tile[IJ2_CFG_TILE_LSB+:2])) ?
            (12'd256 << cfg_tile[IJ2_CFG_TILE_LSB+:2]) : rem_w_q[11:0];
        tile_h_q <= (rem_h_q > ({5'd0, 12'd256} << cfg_tile[IJ2_CFG_TILE_LSB+:2])) ?
            (12'd256 << cfg_tile[IJ2_CFG_TILE_LSB+:2]) : rem_h_q[11:0];
        rec_base_q <= slot_addr_q + rec_off_q;
      end
      S_B_SB2: begin
        nbx_q <= geom_nbx[4:0];
        nby_q <= geom_nby[4:0];
        sb_base_q <= geom_base;
        root_q <= geom_root;
      end
      S_P_INIT: begin
        any_err_q <= 1'b0;
        sb_last_q <= (res_q == 3'd0) ? 4'd0 : {res_q, 1'b0} + {1'b0, res_q};
      end
      S_P_BIT1: begin
        empty_q <= closed_q | ~any_np_q;
      end
      S_P_FETCH: begin
        if (rec_valid) begin
          any_err_q <= any_err_q | rec_err;
        end
      end
      S_P_START, S_REWIND: begin
        raw_index_q <= 3'd0;
      end
      S_P_SOP: begin
        if (raw_ready) begin
          raw_index_q <= raw_index_q + 1'b1;
        end
      end
      S_K_SB2: begin
        nbx_q  <= geom_nbx[4:0];
        nby_q  <= geom_nby[4:0];
        root_q <= geom_root;
      end
      S_K_WAIT: begin
        leaf_q <= node_rdata;
        ent_q  <= ent_rdata;
      end
      S_K_DEC: begin
        walk_tree_q <= 1'b0;
        walk_level_q <= root_q;
        walk_carry_q <= 6'd0;
        np_q <= ent_np;
        seg_len_q <= ent_q[E_CUR_LEN+:LEN_W] - ent_q[E_PREV_LEN+:LEN_W];
      end
      S_W_WAIT: begin
        node_q <= node_rdata;
      end
      S_W_UPD: begin
        if (walk_bits == 6'd0 || item_ready) begin
          walk_carry_q <= walk_new_low;
          if (walk_level_q == 3'd0) begin
            leaf_q <= walk_node;
            walk_tree_q <= 1'b1;
            walk_level_q <= root_q;
            walk_carry_q <= 6'd0;
          end else begin
            walk_level_q <= walk_level_q - 1'b1;
          end
        end
      end
      S_K_CODE: begin
        lg_q <= np_log2;
        if ({1'b0, len_bits} > {3'd0, np_log2} + {1'b0, leaf_q[N_LB+:5]}) begin
          grow_q <= len_bits - {2'd0, np_log2} - leaf_q[N_LB+:5];
          lblock_new_q <= len_bits - {2'd0, np_log2};
        end else begin
          grow_q <= 5'd0;
          lblock_new_q <= leaf_q[N_LB+:5];
        end
      end
      S_K_LEN: begin
        leaf_q[N_LB+:5] <= lblock_new_q;
      end
      S_K_SEGLB: begin
        lg_q <= 3'd0;
        if ({1'b0, seg_max_bits} > {1'b0, leaf_q[N_LB+:5]}) begin
          grow_q <= seg_max_bits - leaf_q[N_LB+:5];
          lblock_new_q <= seg_max_bits;
        end else begin
          grow_q <= 5'd0;
          lblock_new_q <= leaf_q[N_LB+:5];
        end
      end
      S_K_SEGP: begin
        if (item_ready) begin
          leaf_q[N_LB+:5] <= lblock_new_q;
        end
      end
      S_P_FLWAIT: begin
        raw_index_q <= 3'd0;
      end
      S_P_EPH: begin
        if (raw_ready) begin
          raw_index_q <= raw_index_q + 1'b1;
        end
      end
      S_D_WAIT: begin
        leaf_q <= node_rdata;
        ent_q  <= ent_rdata;
      end
      default: begin
      end
    endcase
  end

  // a block adds to the packet only when its leaf lets it in by this layer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_pipe_q <= 2'b00;
      fetch_np_q   <= 2'b00;
    end else begin
      fetch_pipe_q <= {fetch_pipe_q[0], (state_q == S_P_FETCH) & rec_valid};
      fetch_np_q   <= {fetch_np_q[0], rec_cur_pass != rec_prev_pass};
    end
  end

  always @(posedge clk) begin
    if (state_q == S_P_INIT) begin
      any_np_q <= 1'b0;
    end else if (fetch_pipe_q[1] && fetch_np_q[1] &&
                 {1'b0, node_rdata[N_IV+:4]} <= {2'b0, layer_q}) begin
      any_np_q <= 1'b1;
    end
  end

  // geometry table select
  always @(*) begin
    geom_start = (state_q == S_GEOM);
    case (state_q)
      S_P_INIT: geom_sel = (res_q == 3'd0) ? 4'd0 : {res_q, 1'b0} + {1'b0, res_q} - 4'd2;
      S_P_INIT2: geom_sel = {res_q, 1'b0} + {1'b0, res_q} + 4'd1;
      S_PRE, S_P_FETCH, S_P_FWAIT: geom_sel = locate_sel;
      default: geom_sel = sb_q;
    endcase
  end

  // record reader jobs
  always @(*) begin
    rec_start = 1'b0;
    rec_packet_mode = 1'b0;
    rec_k_first = {K_W{1'b0}};
    rec_k_count = {1'b0, tile_msg[IJ2_TMSG_NBLK_LSB+:K_W]};
    if (state_q == S_GEOM_WAIT && geom_done && !geom_busy) begin
      rec_start = 1'b1;
    end
    if (state_q == S_P_INIT3 && !closed_q) begin
      rec_start = 1'b1;
      rec_packet_mode = 1'b1;
      rec_k_first = kbase_q;
      rec_k_count = {1'b0, kend_q} - {1'b0, kbase_q};
    end
  end

  // Fields this block leaves unused, gathered for the linter.
  wire unused_inputs = &{1'b0, cfg_tile, geom_nbx[5], geom_nby[5], tile_msg};

endmodule
