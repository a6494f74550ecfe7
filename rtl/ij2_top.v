// Iisalmi-J2K top level

`include "ij2_widths.vh"

module ij2_top (
    input wire clk,
    input wire rst_n,

    // host registers
    input wire [`IJ2_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input wire [`IJ2_AXIL_PROT_W-1:0] s_axil_awprot,
    input wire s_axil_awvalid,
    output wire s_axil_awready,
    input wire [`IJ2_AXIL_DATA_W-1:0] s_axil_wdata,
    input wire [`IJ2_AXIL_STRB_W-1:0] s_axil_wstrb,
    input wire s_axil_wvalid,
    output wire s_axil_wready,
    output wire [`IJ2_AXIL_RESP_W-1:0] s_axil_bresp,
    output wire s_axil_bvalid,
    input wire s_axil_bready,
    input wire [`IJ2_AXIL_ADDR_W-1:0] s_axil_araddr,
    input wire [`IJ2_AXIL_PROT_W-1:0] s_axil_arprot,
    input wire s_axil_arvalid,
    output wire s_axil_arready,
    output wire [`IJ2_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [`IJ2_AXIL_RESP_W-1:0] s_axil_rresp,
    output wire s_axil_rvalid,
    input wire s_axil_rready,
    output wire irq,

    // pixel inputs, one lane per band
    input  wire [`IJ2_NBAND-1:0] s_pix_tvalid,
    output wire [`IJ2_NBAND-1:0] s_pix_tready,
    input  wire [`IJ2_NBAND*`IJ2_PIX_W-1:0] s_pix_tdata,
    input  wire [`IJ2_NBAND-1:0] s_pix_tuser,
    input  wire [`IJ2_NBAND-1:0] s_pix_tlast,

    // external memory
    output wire [`IJ2_AXI_ID_W-1:0] m_axi_awid,
    output wire [`IJ2_ADDR_W-1:0] m_axi_awaddr,
    output wire [`IJ2_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [`IJ2_AXI_SIZE_W-1:0] m_axi_awsize,
    output wire [`IJ2_AXI_BURST_W-1:0] m_axi_awburst,
    output wire [`IJ2_AXI_CACHE_W-1:0] m_axi_awcache,
    output wire [`IJ2_AXI_PROT_W-1:0] m_axi_awprot,
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire [`IJ2_DATA_W-1:0] m_axi_wdata,
    output wire [`IJ2_STRB_W-1:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire [`IJ2_AXI_ID_W-1:0] m_axi_bid,
    input wire [`IJ2_AXI_RESP_W-1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    output wire m_axi_bready,
    output wire [`IJ2_AXI_ID_W-1:0] m_axi_arid,
    output wire [`IJ2_ADDR_W-1:0] m_axi_araddr,
    output wire [`IJ2_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [`IJ2_AXI_SIZE_W-1:0] m_axi_arsize,
    output wire [`IJ2_AXI_BURST_W-1:0] m_axi_arburst,
    output wire [`IJ2_AXI_CACHE_W-1:0] m_axi_arcache,
    output wire [`IJ2_AXI_PROT_W-1:0] m_axi_arprot,
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire [`IJ2_AXI_ID_W-1:0] m_axi_rid,
    input wire [`IJ2_DATA_W-1:0] m_axi_rdata,
    input wire [`IJ2_AXI_RESP_W-1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire [`IJ2_AXI_USER_W-1:0] m_axi_ruser,
    input wire m_axi_rvalid,
    output wire m_axi_rready,

    // codestream output
    output wire [`IJ2_CS_DATA_W-1:0] m_cs_tdata,
    output wire [`IJ2_CS_KEEP_W-1:0] m_cs_tkeep,
    output wire m_cs_tlast,
    output wire [`IJ2_BAND_W-1:0] m_cs_tdest,
    output wire m_cs_tvalid,
    input wire m_cs_tready
);

  `include "ij2_defs.vh"

  // reset
  wire rst_sync_n;

  // host port side of the register unit
  wire regs_aw_valid;
  wire regs_aw_ready;
  wire [IJ2_AXIL_ADDR_W-1:0] regs_aw_addr;
  wire [IJ2_AXIL_PROT_W-1:0] regs_aw_prot;
  wire regs_w_valid;
  wire regs_w_ready;
  wire [IJ2_AXIL_DATA_W-1:0] regs_w_data;
  wire [IJ2_AXIL_STRB_W-1:0] regs_w_strb;
  wire [IJ2_AXIL_RESP_W-1:0] regs_b_resp;
  wire regs_b_valid;
  wire regs_b_ready;
  wire regs_ar_valid;
  wire regs_ar_ready;
  wire [IJ2_AXIL_ADDR_W-1:0] regs_ar_addr;
  wire [IJ2_AXIL_PROT_W-1:0] regs_ar_prot;
  wire [IJ2_AXIL_DATA_W-1:0] regs_r_data;
  wire [IJ2_AXIL_RESP_W-1:0] regs_r_resp;
  wire regs_r_valid;
  wire regs_r_ready;
  wire regs_irq;
  wire irq_q;
  wire irq_cor;
  wire [4:0] host_cor;

  // pixel port side of the pixel input
  wire [IJ2_NBAND-1:0] pix_in_valid;
  wire [IJ2_NBAND-1:0] pix_in_ready;
  wire [IJ2_NBAND*IJ2_PIX_W-1:0] pix_in_data;
  wire [IJ2_NBAND-1:0] pix_in_user;
  wire [IJ2_NBAND-1:0] pix_in_last;
  wire [IJ2_NBAND-1:0] pix_cor;

  // memory port side of the memory master
  wire [IJ2_AXI_ID_W-1:0] axi_aw_id;
  wire [IJ2_ADDR_W-1:0] axi_aw_addr;
  wire [IJ2_AXI_LEN_W-1:0] axi_aw_len;
  wire [IJ2_AXI_SIZE_W-1:0] axi_aw_size;
  wire [IJ2_AXI_BURST_W-1:0] axi_aw_burst;
  wire [IJ2_AXI_CACHE_W-1:0] axi_aw_cache;
  wire [IJ2_AXI_PROT_W-1:0] axi_aw_prot;
  wire axi_aw_valid;
  wire axi_aw_ready;
  wire [IJ2_DATA_W-1:0] axi_w_data;
  wire [IJ2_STRB_W-1:0] axi_w_strb;
  wire axi_w_last;
  wire axi_w_valid;
  wire axi_w_ready;
  wire [IJ2_AXI_ID_W-1:0] axi_b_id;
  wire [IJ2_AXI_RESP_W-1:0] axi_b_resp;
  wire axi_b_valid;
  wire axi_b_ready;
  wire [IJ2_AXI_ID_W-1:0] axi_ar_id;
  wire [IJ2_ADDR_W-1:0] axi_ar_addr;
  wire [IJ2_AXI_LEN_W-1:0] axi_ar_len;
  wire [IJ2_AXI_SIZE_W-1:0] axi_ar_size;
  wire [IJ2_AXI_BURST_W-1:0] axi_ar_burst;
  wire [IJ2_AXI_CACHE_W-1:0] axi_ar_cache;
  wire [IJ2_AXI_PROT_W-1:0] axi_ar_prot;
  wire axi_ar_valid;
  wire axi_ar_ready;
  wire [IJ2_AXI_ID_W-1:0] axi_r_id;
  wire [IJ2_DATA_W-1:0] axi_r_data;
  wire [IJ2_AXI_RESP_W-1:0] axi_r_resp;
  wire axi_r_last;
  wire [IJ2_AXI_USER_W-1:0] axi_r_user;
  wire axi_r_valid;
  wire axi_r_ready;
  wire [4:0] axi_cor;
  wire pix_ev_cor;
  wire vote_err_any;

  // configuration
  wire [IJ2_NBANK*IJ2_CFG_W-1:0] cfg_frame;
  wire [IJ2_GLB_W-1:0] cfg_glb;

  // frame banks and control
  wire [IJ2_NBAND-1:0] pix_sof_req;
  wire [IJ2_NBAND-1:0] regs_sof_grant;
  wire [IJ2_NBAND-1:0] regs_sof_bank;
  wire [IJ2_NBAND-1:0] regs_abort;
  wire regs_fence_clear;
  wire [IJ2_NENG-1:0] disp_fenced;
  wire mem_vote_err;
  wire cs_eoc_valid;
  wire [1:0] cs_eoc_band;
  wire cs_eoc_bank;
  wire eoc_valid_q;
  wire [1:0] eoc_band_q;
  wire eoc_bank_q;
  wire eoc_cor;

  // events and correctable-error pulses
  wire [IJ2_NEVSRC-1:0] ev_valid;
  wire [IJ2_NEVSRC-1:0] ev_ready;
  wire [IJ2_NEVSRC*IJ2_EV_W-1:0] ev_data;
  wire [IJ2_NEVSRC*IJ2_NCOR-1:0] cor_pulse;
  wire pix_ev_valid;
  wire pix_ev_ready;
  wire [IJ2_EV_W-1:0] pix_ev_data;

  // memory clients
  wire [IJ2_NCLIENT-1:0] cl_ar_valid;
  wire [IJ2_NCLIENT-1:0] cl_ar_ready;
  wire [IJ2_NCLIENT*IJ2_ADDR_W-1:0] cl_ar_addr;
  wire [IJ2_NCLIENT*IJ2_LEN_W-1:0] cl_ar_len;
  wire [IJ2_NCLIENT-1:0] cl_r_valid;
  wire [IJ2_DATA_W-1:0] mem_r_data;
  wire mem_r_last;
  wire mem_r_err;
  wire [IJ2_NCLIENT-1:0] cl_aw_valid;
  wire [IJ2_NCLIENT-1:0] cl_aw_ready;
  wire [IJ2_NCLIENT*IJ2_ADDR_W-1:0] cl_aw_addr;
  wire [IJ2_NCLIENT*IJ2_LEN_W-1:0] cl_aw_len;
  wire [IJ2_NCLIENT-1:0] cl_w_valid;
  wire [IJ2_NCLIENT-1:0] cl_w_ready;
  wire [IJ2_NCLIENT*IJ2_DATA_W-1:0] cl_w_data;
  wire [IJ2_NCLIENT*IJ2_STRB_W-1:0] cl_w_strb;
  wire [IJ2_NCLIENT-1:0] cl_w_last;
  wire [IJ2_NCLIENT-1:0] cl_b_valid;
  wire mem_b_err;

  // pix to dwt
  wire pix_row_valid;
  wire pix_row_ready;
  wire [IJ2_ROWMSG_W-1:0] pix_row_data;
  wire dwt_strel_valid;
  wire [IJ2_STREL_W-1:0] dwt_strel_data;

  // dwt to cstore
  wire dwt_cs_valid;
  wire dwt_cs_ready;
  wire [IJ2_DC_W-1:0] dwt_cs_data;
  wire cs_slot_free;
  wire [IJ2_DESC_SLOT_W-1:0] cs_free_slot;
  wire [IJ2_VOID_W-1:0] pcrd_void_list;

  // cstore to disp
  wire cst_desc_valid;
  wire cst_desc_ready;
  wire [IJ2_DESC_W-1:0] cst_desc_data;

  // disp and engines
  wire [IJ2_NENG-1:0] disp_job_valid;
  wire [IJ2_NENG-1:0] eng_job_ready;
  wire [IJ2_JOB_BUS_W-1:0] disp_job_data;
  wire [IJ2_NENG-1:0] eng_res_valid;
  wire [IJ2_RES_BUS_W-1:0] eng_res_data;
  wire [IJ2_NENG-1:0] eng_start_valid;
  wire [IJ2_JOBID_BUS_W-1:0] eng_start_id;
  wire [IJ2_NENG-1:0] disp_kill_valid;
  wire [IJ2_JOBID_BUS_W-1:0] disp_kill_id;

  // retirement, re-encode
  wire disp_ret_valid;
  wire disp_ret_ready;
  wire [IJ2_RET_W-1:0] disp_ret_data;
  wire cs_reenc_valid;
  wire cs_reenc_ready;
  wire [IJ2_DESC_W-1:0] cs_reenc_data;
  wire disp_reenc_done;
  wire cs_zero_valid;
  wire cs_zero_ready;
  wire [IJ2_DESC_W-1:0] cs_zero_data;
  wire cs_realloc_valid;
  wire cs_realloc_ready;
  wire [IJ2_DESC_W-1:0] cs_realloc_data;
  wire pcrd_zero_done;
  wire t2_replay_valid;
  wire [7:0] t2_replay_slot;

  // rate allocation and tier-2
  wire pcrd_tile_valid;
  wire pcrd_tile_ready;
  wire [IJ2_TMSG_W-1:0] pcrd_tile_data;
  wire t2_tile_valid;
  wire t2_tile_ready;
  wire [IJ2_TMSG_W-1:0] t2_tile_data;
  wire t2_size_valid;
  wire [31:0] t2_size_bytes;
  wire t2_tk_valid;
  wire t2_tk_ready;
  wire [IJ2_TK_W-1:0] t2_tk_data;

  ij2_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(rst_sync_n)
  );

  ij2_regs u_regs (
      .clk(clk),
      .rst_n(rst_sync_n),
      .s_axil_awaddr(regs_aw_addr),
      .s_axil_awprot(regs_aw_prot),
      .s_axil_awvalid(regs_aw_valid),
      .s_axil_awready(regs_aw_ready),
      .s_axil_wdata(regs_w_data),
      .s_axil_wstrb(regs_w_strb),
      .s_axil_wvalid(regs_w_valid),
      .s_axil_wready(regs_w_ready),
      .s_axil_bresp(regs_b_resp),
      .s_axil_bvalid(regs_b_valid),
      .s_axil_bready(regs_b_ready),
      .s_axil_araddr(regs_ar_addr),
      .s_axil_arprot(regs_ar_prot),
      .s_axil_arvalid(regs_ar_valid),
      .s_axil_arready(regs_ar_ready),
      .s_axil_rdata(regs_r_data),
      .s_axil_rresp(regs_r_resp),
      .s_axil_rvalid(regs_r_valid),
      .s_axil_rready(regs_r_ready),
      .irq(regs_irq),
      .cfg_frame(cfg_frame),
      .cfg_glb(cfg_glb),
      .pix_sof_req(pix_sof_req),
      .regs_sof_grant(regs_sof_grant),
      .regs_sof_bank(regs_sof_bank),
      .regs_abort(regs_abort),
      .regs_fence_clear(regs_fence_clear),
      .disp_fenced(disp_fenced),
      .cs_eoc_valid(eoc_valid_q),
      .cs_eoc_band(eoc_band_q),
      .cs_eoc_bank(eoc_bank_q),
      .ev_valid(ev_valid),
      .ev_ready(ev_ready),
      .ev_data(ev_data),
      .cor_pulse(cor_pulse)
  );

  ij2_pix u_pix (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_frame(cfg_frame),
      .cfg_glb(cfg_glb),
      .s_pix_tvalid(pix_in_valid),
      .s_pix_tready(pix_in_ready),
      .s_pix_tdata(pix_in_data),
      .s_pix_tuser(pix_in_user),
      .s_pix_tlast(pix_in_last),
      .pix_sof_req(pix_sof_req),
      .regs_sof_grant(regs_sof_grant),
      .regs_sof_bank(regs_sof_bank),
      .regs_abort(regs_abort),
      .pix_row_valid(pix_row_valid),
      .pix_row_ready(pix_row_ready),
      .pix_row_data(pix_row_data),
      .dwt_strel_valid(dwt_strel_valid),
      .dwt_strel_data(dwt_strel_data),
      .mem_aw_valid(cl_aw_valid[IJ2_CL_PIX]),
      .mem_aw_ready(cl_aw_ready[IJ2_CL_PIX]),
      .mem_aw_addr(cl_aw_addr[IJ2_CL_PIX*IJ2_ADDR_W+:IJ2_ADDR_W]),
      .mem_aw_len(cl_aw_len[IJ2_CL_PIX*IJ2_LEN_W+:IJ2_LEN_W]),
      .mem_w_valid(cl_w_valid[IJ2_CL_PIX]),
      .mem_w_ready(cl_w_ready[IJ2_CL_PIX]),
      .mem_w_data(cl_w_data[IJ2_CL_PIX*IJ2_DATA_W+:IJ2_DATA_W]),
      .mem_w_strb(cl_w_strb[IJ2_CL_PIX*IJ2_STRB_W+:IJ2_STRB_W]),
      .mem_w_last(cl_w_last[IJ2_CL_PIX]),
      .mem_b_valid(cl_b_valid[IJ2_CL_PIX]),
      .mem_b_err(mem_b_err),
      .ev_valid(pix_ev_valid),
      .ev_ready(pix_ev_ready),
      .ev_data(pix_ev_data),
      .cor(cor_pulse[IJ2_EVS_PIX*IJ2_NCOR+:IJ2_NCOR])
  );
  assign cl_ar_valid[IJ2_CL_PIX] = 1'b0;
  assign cl_ar_addr[IJ2_CL_PIX*IJ2_ADDR_W+:IJ2_ADDR_W] = {IJ2_ADDR_W{1'b0}};
  assign cl_ar_len[IJ2_CL_PIX*IJ2_LEN_W+:IJ2_LEN_W] = {IJ2_LEN_W{1'b0}};

  ij2_dwt u_dwt (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_frame(cfg_frame),
      .cfg_glb(cfg_glb),
      .pix_row_valid(pix_row_valid),
      .pix_row_ready(pix_row_ready),
      .pix_row_data(pix_row_data),
      .dwt_strel_valid(dwt_strel_valid),
      .dwt_strel_data(dwt_strel_data),
      .cs_slot_free(cs_slot_free),
      .dwt_cs_valid(dwt_cs_valid),
      .dwt_cs_ready(dwt_cs_ready),
      .dwt_cs_data(dwt_cs_data),
      .mem_ar_valid(cl_ar_valid[IJ2_CL_DWT]),
      .mem_ar_ready(cl_ar_ready[IJ2_CL_DWT]),
      .mem_ar_addr(cl_ar_addr[IJ2_CL_DWT*IJ2_ADDR_W+:IJ2_ADDR_W]),
      .mem_ar_len(cl_ar_len[IJ2_CL_DWT*IJ2_LEN_W+:IJ2_LEN_W]),
      .mem_r_valid(cl_r_valid[IJ2_CL_DWT]),
      .mem_r_data(mem_r_data),
      .mem_r_last(mem_r_last),
      .mem_r_err(mem_r_err),
      .ev_valid(ev_valid[IJ2_EVS_DWT]),
      .ev_ready(ev_ready[IJ2_EVS_DWT]),
      .ev_data(ev_data[IJ2_EVS_DWT*IJ2_EV_W+:IJ2_EV_W]),
      .cor(cor_pulse[IJ2_EVS_DWT*IJ2_NCOR+:IJ2_NCOR])
  );
  assign cl_aw_valid[IJ2_CL_DWT] = 1'b0;
  assign cl_aw_addr[IJ2_CL_DWT*IJ2_ADDR_W+:IJ2_ADDR_W] = {IJ2_ADDR_W{1'b0}};
  assign cl_aw_len[IJ2_CL_DWT*IJ2_LEN_W+:IJ2_LEN_W] = {IJ2_LEN_W{1'b0}};
  assign cl_w_valid[IJ2_CL_DWT] = 1'b0;
  assign cl_w_data[IJ2_CL_DWT*IJ2_DATA_W+:IJ2_DATA_W] = {IJ2_DATA_W{1'b0}};
  assign cl_w_strb[IJ2_CL_DWT*IJ2_STRB_W+:IJ2_STRB_W] = {IJ2_STRB_W{1'b0}};
  assign cl_w_last[IJ2_CL_DWT] = 1'b0;

  ij2_cstore u_cstore (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_frame(cfg_frame),
      .cfg_glb(cfg_glb),
      .dwt_cs_valid(dwt_cs_valid),
      .dwt_cs_ready(dwt_cs_ready),
      .dwt_cs_data(dwt_cs_data),
      .cst_desc_valid(cst_desc_valid),
      .cst_desc_ready(cst_desc_ready),
      .cst_desc_data(cst_desc_data),
      .mem_aw_valid(cl_aw_valid[IJ2_CL_CSTORE]),
      .mem_aw_ready(cl_aw_ready[IJ2_CL_CSTORE]),
      .mem_aw_addr(cl_aw_addr[IJ2_CL_CSTORE*IJ2_ADDR_W+:IJ2_ADDR_W]),
      .mem_aw_len(cl_aw_len[IJ2_CL_CSTORE*IJ2_LEN_W+:IJ2_LEN_W]),
      .mem_w_valid(cl_w_valid[IJ2_CL_CSTORE]),
      .mem_w_ready(cl_w_ready[IJ2_CL_CSTORE]),
      .mem_w_data(cl_w_data[IJ2_CL_CSTORE*IJ2_DATA_W+:IJ2_DATA_W]),
      .mem_w_strb(cl_w_strb[IJ2_CL_CSTORE*IJ2_STRB_W+:IJ2_STRB_W]),
      .mem_w_last(cl_w_last[IJ2_CL_CSTORE]),
      .mem_b_valid(cl_b_valid[IJ2_CL_CSTORE]),
      .mem_b_err(mem_b_err),
      .ev_valid(ev_valid[IJ2_EVS_CSTORE]),
      .ev_ready(ev_ready[IJ2_EVS_CSTORE]),
      .ev_data(ev_data[IJ2_EVS_CSTORE*IJ2_EV_W+:IJ2_EV_W]),
      .cor(cor_pulse[IJ2_EVS_CSTORE*IJ2_NCOR+:IJ2_NCOR])
  );
  assign cl_ar_valid[IJ2_CL_CSTORE] = 1'b0;
  assign cl_ar_addr[IJ2_CL_CSTORE*IJ2_ADDR_W+:IJ2_ADDR_W] = {IJ2_ADDR_W{1'b0}};
  assign cl_ar_len[IJ2_CL_CSTORE*IJ2_LEN_W+:IJ2_LEN_W] = {IJ2_LEN_W{1'b0}};

  ij2_disp u_disp (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_frame(cfg_frame),
      .cfg_glb(cfg_glb),
      .cst_desc_valid(cst_desc_valid),
      .cst_desc_ready(cst_desc_ready),
      .cst_desc_data(cst_desc_data),
      .disp_job_valid(disp_job_valid),
      .eng_job_ready(eng_job_ready),
      .disp_job_data(disp_job_data),
      .eng_res_valid(eng_res_valid),
      .eng_res_data(eng_res_data),
      .eng_start_valid(eng_start_valid),
      .eng_start_id(eng_start_id),
      .disp_kill_valid(disp_kill_valid),
      .disp_kill_id(disp_kill_id),
      .disp_ret_valid(disp_ret_valid),
      .disp_ret_ready(disp_ret_ready),
      .disp_ret_data(disp_ret_data),
      .cs_reenc_valid(cs_reenc_valid),
      .cs_reenc_ready(cs_reenc_ready),
      .cs_reenc_data(cs_reenc_data),
      .disp_reenc_done(disp_reenc_done),
      .regs_fence_clear(regs_fence_clear),
      .disp_fenced(disp_fenced),
      .ev_valid(ev_valid[IJ2_EVS_DISP]),
      .ev_ready(ev_ready[IJ2_EVS_DISP]),
      .ev_data(ev_data[IJ2_EVS_DISP*IJ2_EV_W+:IJ2_EV_W]),
      .cor(cor_pulse[IJ2_EVS_DISP*IJ2_NCOR+:IJ2_NCOR]),
      .mem_vote_err(vote_err_any)
  );

  genvar eng;
  generate
    for (eng = 0; eng < IJ2_NENG; eng = eng + 1) begin : g_eng
      ij2_engine #(
          .ENGINE_ID(eng)
      ) u_engine (
          .clk(clk),
          .rst_n(rst_sync_n),
          .cfg_frame(cfg_frame),
          .cfg_glb(cfg_glb),
          .job_valid(disp_job_valid[eng]),
          .job_ready(eng_job_ready[eng]),
          .job_data(disp_job_data[eng*IJ2_JOB_W+:IJ2_JOB_W]),
          .res_valid(eng_res_valid[eng]),
          .res_data(eng_res_data[eng*IJ2_RES_W+:IJ2_RES_W]),
          .start_valid(eng_start_valid[eng]),
          .start_id(eng_start_id[eng*IJ2_JOBID_W+:IJ2_JOBID_W]),
          .kill_valid(disp_kill_valid[eng]),
          .kill_id(disp_kill_id[eng*IJ2_JOBID_W+:IJ2_JOBID_W]),
          .mem_ar_valid(cl_ar_valid[IJ2_CL_ENG0+eng]),
          .mem_ar_ready(cl_ar_ready[IJ2_CL_ENG0+eng]),
          .mem_ar_addr(cl_ar_addr[(IJ2_CL_ENG0+eng)*IJ2_ADDR_W+:IJ2_ADDR_W]),
          .mem_ar_len(cl_ar_len[(IJ2_CL_ENG0+eng)*IJ2_LEN_W+:IJ2_LEN_W]),
          .mem_r_valid(cl_r_valid[IJ2_CL_ENG0+eng]),
          .mem_r_data(mem_r_data),
          .mem_r_last(mem_r_last),
          .mem_r_err(mem_r_err),
          .mem_aw_valid(cl_aw_valid[IJ2_CL_ENG0+eng]),
          .mem_aw_ready(cl_aw_ready[IJ2_CL_ENG0+eng]),
          .mem_aw_addr(cl_aw_addr[(IJ2_CL_ENG0+eng)*IJ2_ADDR_W+:IJ2_ADDR_W]),
          .mem_aw_len(cl_aw_len[(IJ2_CL_ENG0+eng)*IJ2_LEN_W+:IJ2_LEN_W]),
          .mem_w_valid(cl_w_valid[IJ2_CL_ENG0+eng]),
          .mem_w_ready(cl_w_ready[IJ2_CL_ENG0+eng]),
          .mem_w_data(cl_w_data[(IJ2_CL_ENG0+eng)*IJ2_DATA_W+:IJ2_DATA_W]),
          .mem_w_strb(cl_w_strb[(IJ2_CL_ENG0+eng)*IJ2_STRB_W+:IJ2_STRB_W]),
          .mem_w_last(cl_w_last[IJ2_CL_ENG0+eng]),
          .mem_b_valid(cl_b_valid[IJ2_CL_ENG0+eng]),
          .mem_b_err(mem_b_err),
          .ev_valid(ev_valid[IJ2_EVS_ENG0+eng]),
          .ev_ready(ev_ready[IJ2_EVS_ENG0+eng]),
          .ev_data(ev_data[(IJ2_EVS_ENG0+eng)*IJ2_EV_W+:IJ2_EV_W]),
          .cor(cor_pulse[(IJ2_EVS_ENG0+eng)*IJ2_NCOR+:IJ2_NCOR])
      );
    end
  endgenerate

  ij2_pcrd u_pcrd (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_frame(cfg_frame),
      .cfg_glb(cfg_glb),
      .disp_ret_valid(disp_ret_valid),
      .disp_ret_ready(disp_ret_ready),
      .disp_ret_data(disp_ret_data),
      .cs_reenc_valid(cs_reenc_valid),
      .cs_reenc_ready(cs_reenc_ready),
      .cs_reenc_data(cs_reenc_data),
      .cs_zero_valid(cs_zero_valid),
      .cs_zero_ready(cs_zero_ready),
      .cs_zero_data(cs_zero_data),
      .pcrd_zero_done(pcrd_zero_done),
      .cs_free_valid(cs_slot_free),
      .cs_free_slot(cs_free_slot),
      .pcrd_void_list(pcrd_void_list),
      .cs_realloc_valid(cs_realloc_valid),
      .cs_realloc_ready(cs_realloc_ready),
      .cs_realloc_data(cs_realloc_data),
      .pcrd_tile_valid(pcrd_tile_valid),
      .pcrd_tile_ready(pcrd_tile_ready),
      .pcrd_tile_data(pcrd_tile_data),
      .t2_size_valid(t2_size_valid),
      .t2_size_bytes(t2_size_bytes),
      .mem_ar_valid(cl_ar_valid[IJ2_CL_PCRD]),
      .mem_ar_ready(cl_ar_ready[IJ2_CL_PCRD]),
      .mem_ar_addr(cl_ar_addr[IJ2_CL_PCRD*IJ2_ADDR_W+:IJ2_ADDR_W]),
      .mem_ar_len(cl_ar_len[IJ2_CL_PCRD*IJ2_LEN_W+:IJ2_LEN_W]),
      .mem_r_valid(cl_r_valid[IJ2_CL_PCRD]),
      .mem_r_data(mem_r_data),
      .mem_r_last(mem_r_last),
      .mem_r_err(mem_r_err),
      .mem_aw_valid(cl_aw_valid[IJ2_CL_PCRD]),
      .mem_aw_ready(cl_aw_ready[IJ2_CL_PCRD]),
      .mem_aw_addr(cl_aw_addr[IJ2_CL_PCRD*IJ2_ADDR_W+:IJ2_ADDR_W]),
      .mem_aw_len(cl_aw_len[IJ2_CL_PCRD*IJ2_LEN_W+:IJ2_LEN_W]),
      .mem_w_valid(cl_w_valid[IJ2_CL_PCRD]),
      .mem_w_ready(cl_w_ready[IJ2_CL_PCRD]),
      .mem_w_data(cl_w_data[IJ2_CL_PCRD*IJ2_DATA_W+:IJ2_DATA_W]),
      .mem_w_strb(cl_w_strb[IJ2_CL_PCRD*IJ2_STRB_W+:IJ2_STRB_W]),
      .mem_w_last(cl_w_last[IJ2_CL_PCRD]),
      .mem_b_valid(cl_b_valid[IJ2_CL_PCRD]),
      .mem_b_err(mem_b_err),
      .ev_valid(ev_valid[IJ2_EVS_PCRD]),
      .ev_ready(ev_ready[IJ2_EVS_PCRD]),
      .ev_data(ev_data[IJ2_EVS_PCRD*IJ2_EV_W+:IJ2_EV_W]),
      .cor(cor_pulse[IJ2_EVS_PCRD*IJ2_NCOR+:IJ2_NCOR])
  );

  ij2_t2 u_t2 (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_frame(cfg_frame),
      .cfg_glb(cfg_glb),
      .pcrd_tile_valid(t2_tile_valid),
      .pcrd_tile_ready(t2_tile_ready),
      .pcrd_tile_data(t2_tile_data),
      .replay_valid(t2_replay_valid),
      .replay_slot(t2_replay_slot),
      .pcrd_void_list(pcrd_void_list),
      .t2_size_valid(t2_size_valid),
      .t2_size_bytes(t2_size_bytes),
      .t2_tk_valid(t2_tk_valid),
      .t2_tk_ready(t2_tk_ready),
      .t2_tk_data(t2_tk_data),
      .mem_ar_valid(cl_ar_valid[IJ2_CL_T2]),
      .mem_ar_ready(cl_ar_ready[IJ2_CL_T2]),
      .mem_ar_addr(cl_ar_addr[IJ2_CL_T2*IJ2_ADDR_W+:IJ2_ADDR_W]),
      .mem_ar_len(cl_ar_len[IJ2_CL_T2*IJ2_LEN_W+:IJ2_LEN_W]),
      .mem_r_valid(cl_r_valid[IJ2_CL_T2]),
      .mem_r_data(mem_r_data),
      .mem_r_last(mem_r_last),
      .mem_r_err(mem_r_err),
      .mem_aw_valid(cl_aw_valid[IJ2_CL_T2]),
      .mem_aw_ready(cl_aw_ready[IJ2_CL_T2]),
      .mem_aw_addr(cl_aw_addr[IJ2_CL_T2*IJ2_ADDR_W+:IJ2_ADDR_W]),
      .mem_aw_len(cl_aw_len[IJ2_CL_T2*IJ2_LEN_W+:IJ2_LEN_W]),
      .mem_w_valid(cl_w_valid[IJ2_CL_T2]),
      .mem_w_ready(cl_w_ready[IJ2_CL_T2]),
      .mem_w_data(cl_w_data[IJ2_CL_T2*IJ2_DATA_W+:IJ2_DATA_W]),
      .mem_w_strb(cl_w_strb[IJ2_CL_T2*IJ2_STRB_W+:IJ2_STRB_W]),
      .mem_w_last(cl_w_last[IJ2_CL_T2]),
      .mem_b_valid(cl_b_valid[IJ2_CL_T2]),
      .mem_b_err(mem_b_err),
      .ev_valid(ev_valid[IJ2_EVS_T2]),
      .ev_ready(ev_ready[IJ2_EVS_T2]),
      .ev_data(ev_data[IJ2_EVS_T2*IJ2_EV_W+:IJ2_EV_W]),
      .cor(cor_pulse[IJ2_EVS_T2*IJ2_NCOR+:IJ2_NCOR])
  );

  ij2_cs u_cs (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_frame(cfg_frame),
      .cfg_glb(cfg_glb),
      .t2_tk_valid(t2_tk_valid),
      .t2_tk_ready(t2_tk_ready),
      .t2_tk_data(t2_tk_data),
      .pcrd_tile_valid(pcrd_tile_valid),
      .pcrd_tile_ready(pcrd_tile_ready),
      .pcrd_tile_data(pcrd_tile_data),
      .t2_tile_valid(t2_tile_valid),
      .t2_tile_ready(t2_tile_ready),
      .t2_tile_data(t2_tile_data),
      .m_cs_tdata(m_cs_tdata),
      .m_cs_tkeep(m_cs_tkeep),
      .m_cs_tlast(m_cs_tlast),
      .m_cs_tdest(m_cs_tdest),
      .m_cs_tvalid(m_cs_tvalid),
      .m_cs_tready(m_cs_tready),
      .cs_slot_free(cs_slot_free),
      .cs_free_slot(cs_free_slot),
      .cs_eoc_valid(cs_eoc_valid),
      .cs_eoc_band(cs_eoc_band),
      .cs_eoc_bank(cs_eoc_bank),
      .cs_reenc_valid(cs_reenc_valid),
      .cs_reenc_ready(cs_reenc_ready),
      .cs_reenc_data(cs_reenc_data),
      .disp_reenc_done(disp_reenc_done),
      .cs_zero_valid(cs_zero_valid),
      .cs_zero_ready(cs_zero_ready),
      .cs_zero_data(cs_zero_data),
      .pcrd_zero_done(pcrd_zero_done),
      .t2_replay_valid(t2_replay_valid),
      .t2_replay_slot(t2_replay_slot),
      .cs_realloc_valid(cs_realloc_valid),
      .cs_realloc_ready(cs_realloc_ready),
      .cs_realloc_data(cs_realloc_data),
      .mem_ar_valid(cl_ar_valid[IJ2_CL_CS]),
      .mem_ar_ready(cl_ar_ready[IJ2_CL_CS]),
      .mem_ar_addr(cl_ar_addr[IJ2_CL_CS*IJ2_ADDR_W+:IJ2_ADDR_W]),
      .mem_ar_len(cl_ar_len[IJ2_CL_CS*IJ2_LEN_W+:IJ2_LEN_W]),
      .mem_r_valid(cl_r_valid[IJ2_CL_CS]),
      .mem_r_data(mem_r_data),
      .mem_r_last(mem_r_last),
      .mem_r_err(mem_r_err),
      .mem_aw_valid(cl_aw_valid[IJ2_CL_CS]),
      .mem_aw_ready(cl_aw_ready[IJ2_CL_CS]),
      .mem_aw_addr(cl_aw_addr[IJ2_CL_CS*IJ2_ADDR_W+:IJ2_ADDR_W]),
      .mem_aw_len(cl_aw_len[IJ2_CL_CS*IJ2_LEN_W+:IJ2_LEN_W]),
      .mem_w_valid(cl_w_valid[IJ2_CL_CS]),
      .mem_w_ready(cl_w_ready[IJ2_CL_CS]),
      .mem_w_data(cl_w_data[IJ2_CL_CS*IJ2_DATA_W+:IJ2_DATA_W]),
      .mem_w_strb(cl_w_strb[IJ2_CL_CS*IJ2_STRB_W+:IJ2_STRB_W]),
      .mem_w_last(cl_w_last[IJ2_CL_CS]),
      .mem_b_valid(cl_b_valid[IJ2_CL_CS]),
      .mem_b_err(mem_b_err),
      .ev_valid(ev_valid[IJ2_EVS_CS]),
      .ev_ready(ev_ready[IJ2_EVS_CS]),
      .ev_data(ev_data[IJ2_EVS_CS*IJ2_EV_W+:IJ2_EV_W]),
      .cor(cor_pulse[IJ2_EVS_CS*IJ2_NCOR+:IJ2_NCOR])
  );

  ij2_mem u_mem (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cl_ar_valid(cl_ar_valid),
      .cl_ar_ready(cl_ar_ready),
      .cl_ar_addr(cl_ar_addr),
      .cl_ar_len(cl_ar_len),
      .cl_r_valid(cl_r_valid),
      .mem_r_data(mem_r_data),
      .mem_r_last(mem_r_last),
      .mem_r_err(mem_r_err),
      .cl_aw_valid(cl_aw_valid),
      .cl_aw_ready(cl_aw_ready),
      .cl_aw_addr(cl_aw_addr),
      .cl_aw_len(cl_aw_len),
      .cl_w_valid(cl_w_valid),
      .cl_w_ready(cl_w_ready),
      .cl_w_data(cl_w_data),
      .cl_w_strb(cl_w_strb),
      .cl_w_last(cl_w_last),
      .cl_b_valid(cl_b_valid),
      .mem_b_err(mem_b_err),
      .m_axi_awid(axi_aw_id),
      .m_axi_awaddr(axi_aw_addr),
      .m_axi_awlen(axi_aw_len),
      .m_axi_awsize(axi_aw_size),
      .m_axi_awburst(axi_aw_burst),
      .m_axi_awcache(axi_aw_cache),
      .m_axi_awprot(axi_aw_prot),
      .m_axi_awvalid(axi_aw_valid),
      .m_axi_awready(axi_aw_ready),
      .m_axi_wdata(axi_w_data),
      .m_axi_wstrb(axi_w_strb),
      .m_axi_wlast(axi_w_last),
      .m_axi_wvalid(axi_w_valid),
      .m_axi_wready(axi_w_ready),
      .m_axi_bid(axi_b_id),
      .m_axi_bresp(axi_b_resp),
      .m_axi_bvalid(axi_b_valid),
      .m_axi_bready(axi_b_ready),
      .m_axi_arid(axi_ar_id),
      .m_axi_araddr(axi_ar_addr),
      .m_axi_arlen(axi_ar_len),
      .m_axi_arsize(axi_ar_size),
      .m_axi_arburst(axi_ar_burst),
      .m_axi_arcache(axi_ar_cache),
      .m_axi_arprot(axi_ar_prot),
      .m_axi_arvalid(axi_ar_valid),
      .m_axi_arready(axi_ar_ready),
      .m_axi_rid(axi_r_id),
      .m_axi_rdata(axi_r_data),
      .m_axi_rresp(axi_r_resp),
      .m_axi_rlast(axi_r_last),
      .m_axi_ruser(axi_r_user),
      .m_axi_rvalid(axi_r_valid),
      .m_axi_rready(axi_r_ready),
      .vote_err(mem_vote_err)
  );

  // Every output port is driven from voted flops of a slice, with only the majority gate after
  // them, because the units drive theirs through voters and decoders that leave too little of
  // the port budget.

  // slice the host write address, data and response
  ij2_port_slice #(
      .WIDTH(IJ2_AXIL_ADDR_W + IJ2_AXIL_PROT_W)
  ) u_host_aw (
      .clk(clk),
      .rst_n(rst_sync_n),
      .in_valid(s_axil_awvalid),
      .in_ready(s_axil_awready),
      .in_data({s_axil_awaddr, s_axil_awprot}),
      .out_valid(regs_aw_valid),
      .out_ready(regs_aw_ready),
      .out_data({regs_aw_addr, regs_aw_prot}),
      .err_cor(host_cor[0])
  );

  ij2_port_slice #(
      .WIDTH(IJ2_AXIL_DATA_W + IJ2_AXIL_STRB_W)
  ) u_host_w (
      .clk(clk),
      .rst_n(rst_sync_n),
      .in_valid(s_axil_wvalid),
      .in_ready(s_axil_wready),
      .in_data({s_axil_wdata, s_axil_wstrb}),
      .out_valid(regs_w_valid),
      .out_ready(regs_w_ready),
      .out_data({regs_w_data, regs_w_strb}),
      .err_cor(host_cor[1])
  );

  ij2_port_slice #(
      .WIDTH(IJ2_AXIL_RESP_W)
  ) u_host_b (
      .clk(clk),
      .rst_n(rst_sync_n),
      .in_valid(regs_b_valid),
      .in_ready(regs_b_ready),
      .in_data(regs_b_resp),
      .out_valid(s_axil_bvalid),
      .out_ready(s_axil_bready),
      .out_data(s_axil_bresp),
      .err_cor(host_cor[2])
  );

  // slice the host read address and data
  ij2_port_slice #(
      .WIDTH(IJ2_AXIL_ADDR_W + IJ2_AXIL_PROT_W)
  ) u_host_ar (
      .clk(clk),
      .rst_n(rst_sync_n),
      .in_valid(s_axil_arvalid),
      .in_ready(s_axil_arready),
      .in_data({s_axil_araddr, s_axil_arprot}),
      .out_valid(regs_ar_valid),
      .out_ready(regs_ar_ready),
      .out_data({regs_ar_addr, regs_ar_prot}),
      .err_cor(host_cor[3])
  );

  ij2_port_slice #(
      .WIDTH(IJ2_AXIL_DATA_W + IJ2_AXIL_RESP_W)
  ) u_host_r (
      .clk(clk),
      .rst_n(rst_sync_n),
      .in_valid(regs_r_valid),
      .in_ready(regs_r_ready),
      .in_data({regs_r_data, regs_r_resp}),
      .out_valid(s_axil_rvalid),
      .out_ready(s_axil_rready),
      .out_data({s_axil_rdata, s_axil_rresp}),
      .err_cor(host_cor[4])
  );

  // register the interrupt
  ij2_vote_bit #(
      .WIDTH(1)
  ) u_irq (
      .clk(clk),
      .rst_n(rst_sync_n),
      .d(regs_irq),
      .q(irq_q),
      .err(irq_cor)
  );

  assign irq = irq_q;

  // slice the pixel lanes
  genvar band;
  generate
    for (band = 0; band < IJ2_NBAND; band = band + 1) begin : g_pix_port
      ij2_port_slice #(
          .WIDTH(IJ2_PIX_W + 2)
      ) u_lane (
          .clk(clk),
          .rst_n(rst_sync_n),
          .in_valid(s_pix_tvalid[band]),
          .in_ready(s_pix_tready[band]),
          .in_data({s_pix_tdata[band*IJ2_PIX_W+:IJ2_PIX_W], s_pix_tuser[band], s_pix_tlast[band]}),
          .out_valid(pix_in_valid[band]),
          .out_ready(pix_in_ready[band]),
          .out_data({pix_in_data[band*IJ2_PIX_W+:IJ2_PIX_W], pix_in_user[band], pix_in_last[band]}),
          .err_cor(pix_cor[band])
      );
    end
  endgenerate

  // slice the memory write address, data and response
  ij2_port_slice #(
      .WIDTH(IJ2_AXI_ID_W + IJ2_ADDR_W + IJ2_AXI_LEN_W + IJ2_AXI_SIZE_W + IJ2_AXI_BURST_W +
             IJ2_AXI_CACHE_W + IJ2_AXI_PROT_W)
  ) u_axi_aw (
      .clk(clk),
      .rst_n(rst_sync_n),
      .in_valid(axi_aw_valid),
      .in_ready(axi_aw_ready),
      .in_data({axi_aw_id, axi_aw_addr, axi_aw_len, axi_aw_size, axi_aw_burst, axi_aw_cache,
                axi_aw_prot}),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst,
                 m_axi_awcache, m_axi_awprot}),
      .err_cor(axi_cor[0])
  );

  ij2_port_slice #(
      .WIDTH(IJ2_DATA_W + IJ2_STRB_W + 1)
  ) u_axi_w (
      .clk(clk),
      .rst_n(rst_sync_n),
      .in_valid(axi_w_valid),
      .in_ready(axi_w_ready),
      .in_data({axi_w_data, axi_w_strb, axi_w_last}),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data({m_axi_wdata, m_axi_wstrb, m_axi_wlast}),
      .err_cor(axi_cor[1])
  );

  ij2_port_slice #(
      .WIDTH(IJ2_AXI_ID_W + IJ2_AXI_RESP_W)
  ) u_axi_b (
      .clk(clk),
      .rst_n(rst_sync_n),
      .in_valid(m_axi_bvalid),
      .in_ready(m_axi_bready),
      .in_data({m_axi_bid, m_axi_bresp}),
      .out_valid(axi_b_valid),
      .out_ready(axi_b_ready),
      .out_data({axi_b_id, axi_b_resp}),
      .err_cor(axi_cor[2])
  );

  // slice the memory read address and data
  ij2_port_slice #(
      .WIDTH(IJ2_AXI_ID_W + IJ2_ADDR_W + IJ2_AXI_LEN_W + IJ2_AXI_SIZE_W + IJ2_AXI_BURST_W +
             IJ2_AXI_CACHE_W + IJ2_AXI_PROT_W)
  ) u_axi_ar (
      .clk(clk),
      .rst_n(rst_sync_n),
      .in_valid(axi_ar_valid),
      .in_ready(axi_ar_ready),
      .in_data({axi_ar_id, axi_ar_addr, axi_ar_len, axi_ar_size, axi_ar_burst, axi_ar_cache,
                axi_ar_prot}),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst,
                 m_axi_arcache, m_axi_arprot}),
      .err_cor(axi_cor[3])
  );

  ij2_port_slice #(
      .WIDTH(IJ2_AXI_ID_W + IJ2_DATA_W + IJ2_AXI_RESP_W + 1 + IJ2_AXI_USER_W)
  ) u_axi_r (
      .clk(clk),
      .rst_n(rst_sync_n),
      .in_valid(m_axi_rvalid),
      .in_ready(m_axi_rready),
      .in_data({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast, m_axi_ruser}),
      .out_valid(axi_r_valid),
      .out_ready(axi_r_ready),
      .out_data({axi_r_id, axi_r_data, axi_r_resp, axi_r_last, axi_r_user}),
      .err_cor(axi_cor[4])
  );

  // The pixel input's events and the end of each codestream cross the die to the register
  // unit, which has most of the cycle after its pins, so both get a register stage.
  ij2_port_slice #(
      .WIDTH(IJ2_EV_W)
  ) u_pix_ev (
      .clk(clk),
      .rst_n(rst_sync_n),
      .in_valid(pix_ev_valid),
      .in_ready(pix_ev_ready),
      .in_data(pix_ev_data),
      .out_valid(ev_valid[IJ2_EVS_PIX]),
      .out_ready(ev_ready[IJ2_EVS_PIX]),
      .out_data(ev_data[IJ2_EVS_PIX*IJ2_EV_W+:IJ2_EV_W]),
      .err_cor(pix_ev_cor)
  );

  // delay the end of codestream
  ij2_vote_bit #(
      .WIDTH(4)
  ) u_eoc (
      .clk(clk),
      .rst_n(rst_sync_n),
      .d({cs_eoc_valid, cs_eoc_band, cs_eoc_bank}),
      .q({eoc_valid_q, eoc_band_q, eoc_bank_q}),
      .err(eoc_cor)
  );

  // count slice, interrupt and end-of-codestream corrections with the memory master's votes
  assign vote_err_any = mem_vote_err | (|host_cor) | (|pix_cor) | (|axi_cor) | pix_ev_cor | irq_cor |
      eoc_cor;

endmodule
