// Tier-1 block memory and context modeler

module ij2_t1cm (
    input wire clk,
    input wire rst_n,

    // loading into one bank
    input  wire        ld_start,
    input  wire        ld_abort,
    input  wire        ld_bank,
    input  wire [31:0] ld_base,
    input  wire [ 6:0] ld_width,
    input  wire [ 6:0] ld_height,
    input  wire [ 1:0] ld_roi_mode,
    input  wire [31:0] ld_roi_base,
    output wire        ld_done,
    output wire        ld_err,
    output wire        ld_idle,

    // coding from the other bank
    input  wire       cm_start,
    input  wire       cm_abort,
    input  wire       cm_bank,
    input  wire [6:0] cm_width,
    input  wire [6:0] cm_height,
    input  wire [4:0] cm_nplanes,
    input  wire [3:0] cm_low_plane,
    input  wire [1:0] cm_orient,
    input  wire [5:0] cm_style,
    input  wire [4:0] cm_roi_shift,
    output wire       cm_done,
    output wire       cm_idle,

    // decisions and pass ends
    output wire        dec_valid,
    input  wire        dec_ready,
    output wire        dec_pass_end,
    output wire        dec_last,
    output wire [ 4:0] dec_cx,
    output wire        dec_bit,
    output wire [31:0] dec_dist,

    // external memory reads
    output wire         mem_ar_valid,
    input  wire         mem_ar_ready,
    output wire [ 31:0] mem_ar_addr,
    output wire [  3:0] mem_ar_len,
    input  wire         mem_r_valid,
    input  wire [127:0] mem_r_data,
    input  wire         mem_r_last,
    input  wire         mem_r_err,

    // memory errors
    output wire blk_unc,
    output wire state_unc,
    output wire blk_cor,
    output wire state_cor,
    output wire vote_err,
    output wire queue_cor,
    output wire queue_unc
);

  `include "ij2_defs.vh"

  localparam ENTRY_W = 355;

  // load coefficients
  wire         ld_wr_en;
  wire [  1:0] ld_wr_row;
  wire [  6:0] ld_wr_addr;
  wire [135:0] ld_wr_data;
  wire         load_vote_err;

  ij2_t1cm_load u_load (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (ld_start),
      .abort       (ld_abort),
      .base        (ld_base),
      .width       (ld_width),
      .height      (ld_height),
      .roi_mode    (ld_roi_mode),
      .roi_base    (ld_roi_base),
      .mem_ar_valid(mem_ar_valid),
      .mem_ar_ready(mem_ar_ready),
      .mem_ar_addr (mem_ar_addr),
      .mem_ar_len  (mem_ar_len),
      .mem_r_valid (mem_r_valid),
      .mem_r_data  (mem_r_data),
      .mem_r_last  (mem_r_last),
      .mem_r_err   (mem_r_err),
      .wr_en       (ld_wr_en),
      .wr_row      (ld_wr_row),
      .wr_addr     (ld_wr_addr),
      .wr_data     (ld_wr_data),
      .done        (ld_done),
      .rd_err      (ld_err),
      .idle        (ld_idle),
      .vote_err    (load_vote_err)
  );

  // sequence the passes and fetch quads
  wire [        1:0] pass_kind;
  wire [        4:0] pass_plane;
  wire               pass_first;
  wire               pass_last;
  wire               pass_done;
  wire               wb_valid;
  wire               wb_ram;
  wire [        6:0] wb_addr;
  wire [       63:0] wb_data;
  wire [        1:0] st_en;
  wire [        6:0] st_addr0;
  wire [        6:0] st_addr1;
  wire [        1:0] st_rd_valid;
  wire [       63:0] st_rdata0;
  wire [       63:0] st_rdata1;
  wire [        1:0] st_cor;
  wire [        1:0] st_unc;
  wire [        3:0] cf_en;
  wire               cf_we;
  wire [        6:0] cf_addr;
  wire [      135:0] cf_wdata;
  reg  [        3:0] cf_rd_valid;
  reg  [      543:0] cf_rdata;
  reg  [        3:0] cf_cor;
  reg  [        3:0] cf_unc;
  wire               head_valid;
  wire               head_pop;
  wire [ENTRY_W-1:0] head_data;
  wire [        9:0] head_edge;
  wire               fetch_idle;
  wire               win_idle;
  wire               fetch_vote_err;
  wire               win_vote_err;

  wire fetch_queue_cor;
  wire fetch_queue_unc;

  ij2_t1cm_fetch #(
      .ENTRY_W(ENTRY_W)
  ) u_fetch (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (cm_start),
      .abort      (cm_abort),
      .width      (cm_width),
      .height     (cm_height),
      .nplanes    (cm_nplanes),
      .low_plane  (cm_low_plane),
      .vcausal    (cm_style[IJ2_CBS_VCAUSAL]),
      .pass_kind  (pass_kind),
      .pass_plane (pass_plane),
      .pass_first (pass_first),
      .pass_last  (pass_last),
      .pass_done  (pass_done),
      .wb_busy    (wb_valid),
      .st_en      (st_en),
      .st_addr0   (st_addr0),
      .st_addr1   (st_addr1),
      .st_rd_valid(st_rd_valid),
      .st_rdata0  (st_rdata0),
      .st_rdata1  (st_rdata1),
      .st_cor     (st_cor),
      .st_unc     (st_unc),
      .cf_en      (cf_en),
      .cf_we      (cf_we),
      .cf_addr    (cf_addr),
      .cf_wdata   (cf_wdata),
      .cf_rd_valid(cf_rd_valid),
      .cf_rdata   (cf_rdata),
      .cf_cor     (cf_cor),
      .cf_unc     (cf_unc),
      .head_valid (head_valid),
      .head_pop   (head_pop),
      .head_data  (head_data),
      .head_edge  (head_edge),
      .blk_unc    (blk_unc),
      .state_unc  (state_unc),
      .blk_cor    (blk_cor),
      .state_cor  (state_cor),
      .idle       (fetch_idle),
      .vote_err   (fetch_vote_err),
      .queue_cor(fetch_queue_cor),
      .queue_unc(fetch_queue_unc)
  );

  // code the quad in the window
  wire        x_valid;
  wire        x_ready;
  wire [ 2:0] x_kind;
  wire        x_bit;
  wire [ 7:0] x_nbr;
  wire [ 3:0] x_nsgn;
  wire        x_ref;
  wire [14:0] x_mag;
  wire        x_neg;
  wire [ 4:0] x_plane;
  wire        x_last;

  ij2_t1cm_win #(
      .ENTRY_W(ENTRY_W)
  ) u_win (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (cm_start),
      .abort     (cm_abort),
      .width     (cm_width),
      .height    (cm_height),
      .segsym    (cm_style[IJ2_CBS_SEGSYM]),
      .roi_shift (cm_roi_shift),
      .pass_kind (pass_kind),
      .pass_plane(pass_plane),
      .pass_first(pass_first),
      .pass_last (pass_last),
      .pass_done (pass_done),
      .block_done(cm_done),
      .head_valid(head_valid),
      .head_pop  (head_pop),
      .head_data (head_data),
      .head_edge (head_edge),
      .wb_valid  (wb_valid),
      .wb_ram    (wb_ram),
      .wb_addr   (wb_addr),
      .wb_data   (wb_data),
      .x_valid   (x_valid),
      .x_ready   (x_ready),
      .x_kind    (x_kind),
      .x_bit     (x_bit),
      .x_nbr     (x_nbr),
      .x_nsgn    (x_nsgn),
      .x_ref     (x_ref),
      .x_mag     (x_mag),
      .x_neg     (x_neg),
      .x_plane   (x_plane),
      .x_last    (x_last),
      .idle      (win_idle),
      .vote_err  (win_vote_err)
  );

  // label contexts and sum distortion
  ij2_t1cm_ctx u_ctx (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (cm_start),
      .abort       (cm_abort),
      .orient      (cm_orient),
      .x_valid     (x_valid),
      .x_ready     (x_ready),
      .x_kind      (x_kind),
      .x_bit       (x_bit),
      .x_nbr       (x_nbr),
      .x_nsgn      (x_nsgn),
      .x_ref       (x_ref),
      .x_mag       (x_mag),
      .x_neg       (x_neg),
      .x_plane     (x_plane),
      .x_last      (x_last),
      .dec_valid   (dec_valid),
      .dec_ready   (dec_ready),
      .dec_pass_end(dec_pass_end),
      .dec_last    (dec_last),
      .dec_cx      (dec_cx),
      .dec_bit     (dec_bit),
      .dec_dist    (dec_dist)
  );

  assign cm_idle = fetch_idle & win_idle & ~dec_valid;
  assign vote_err = fetch_vote_err | win_vote_err | load_vote_err;

  // keep state per stripe parity; the window's write-back wins
  wire [63:0] st_rdata[0:1];
  genvar part;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_state
      wire st_wr;
      assign st_wr = wb_valid & (wb_ram == part);

      ij2_ram_secded #(
          .DATA_W(64),
          .DEPTH (128),
          .ADDR_W(7)
      ) u_state_ram (
          .clk     (clk),
          .rst_n   (rst_n),
          .en      (st_wr | st_en[part]),
          .we      (st_wr),
          .addr    (st_wr ? wb_addr : ((part == 0) ? st_addr0 : st_addr1)),
          .wdata   (wb_data),
          .rd_valid(st_rd_valid[part]),
          .rdata   (st_rdata[part]),
          .err_cor (st_cor[part]),
          .err_unc (st_unc[part])
      );
    end
  endgenerate

  assign st_rdata0 = st_rdata[0];
  assign st_rdata1 = st_rdata[1];

  // store blocks in two banks of four stripe-row RAMs
  wire [7:0] bm_rd_valid;
  wire [1087:0] bm_rdata;
  wire [7:0] bm_cor;
  wire [7:0] bm_unc;
  genvar bank;
  genvar row;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      for (row = 0; row < 4; row = row + 1) begin : g_row
        wire load_here;
        wire ram_en;
        wire ram_we;
        wire [6:0] ram_addr;
        wire [135:0] ram_wdata;

        assign load_here = ~ld_idle & (ld_bank == bank);
        assign ram_en = load_here ? (ld_wr_en & (ld_wr_row == row)) : (cf_en[row] & (cm_bank == bank));
        assign ram_we = load_here | cf_we;
        assign ram_addr = load_here ? ld_wr_addr : cf_addr;
        assign ram_wdata = load_here ? ld_wr_data : cf_wdata;

        ij2_ram_secded #(
            .DATA_W(136),
            .DEPTH (128),
            .ADDR_W(7)
        ) u_blk_ram (
            .clk     (clk),
            .rst_n   (rst_n),
            .en      (ram_en),
            .we      (ram_we),
            .addr    (ram_addr),
            .wdata   (ram_wdata),
            .rd_valid(bm_rd_valid[4*bank+row]),
            .rdata   (bm_rdata[136*(4*bank+row)+:136]),
            .err_cor (bm_cor[4*bank+row]),
            .err_unc (bm_unc[4*bank+row])
        );
      end
    end
  endgenerate

  // select the coding bank's read data
  always @(*) begin
    if (cm_bank) begin
      cf_rd_valid = bm_rd_valid[7:4];
      cf_rdata = bm_rdata[1087:544];
      cf_cor = bm_cor[7:4];
      cf_unc = bm_unc[7:4];
    end else begin
      cf_rd_valid = bm_rd_valid[3:0];
      cf_rdata = bm_rdata[543:0];
      cf_cor = bm_cor[3:0];
      cf_unc = bm_unc[3:0];
    end
  end

  // queue errors to the unit
  assign queue_cor = fetch_queue_cor;
  assign queue_unc = fetch_queue_unc;

endmodule
