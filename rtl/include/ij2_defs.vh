// Iisalmi-J2K shared definitions

`include "ij2_widths.vh"

// sizes
localparam IJ2_NBAND = `IJ2_NBAND;
localparam IJ2_NENG = `IJ2_NENG;
localparam IJ2_NBANK = `IJ2_NBANK;
localparam IJ2_NSTAGE = 3;
localparam IJ2_MAX_LEVELS = `IJ2_MAX_LEVELS;
localparam IJ2_MAX_LAYERS = `IJ2_MAX_LAYERS;
localparam IJ2_MAX_PASSES = 88;
localparam IJ2_PIX_W = `IJ2_PIX_W;
localparam IJ2_SAMPLE_BITS = 12;
localparam IJ2_DC_OFFSET = 2048;

// external memory bus
localparam IJ2_ADDR_W = `IJ2_ADDR_W;
localparam IJ2_DATA_W = `IJ2_DATA_W;
localparam IJ2_STRB_W = `IJ2_STRB_W;
localparam IJ2_LEN_W = `IJ2_LEN_W;
localparam IJ2_ID_W = 4;
localparam IJ2_MAX_OUTSTANDING = 16;

// memory clients, also the AXI ID of each
localparam IJ2_NCLIENT = 14;
localparam IJ2_CL_PIX = 0;
localparam IJ2_CL_DWT = 1;
localparam IJ2_CL_CSTORE = 2;
localparam IJ2_CL_ENG0 = 3;
localparam IJ2_CL_PCRD = 11;
localparam IJ2_CL_T2 = 12;
localparam IJ2_CL_CS = 13;

// codestream output
localparam IJ2_CS_DATA_W = `IJ2_CS_DATA_W;
localparam IJ2_CS_KEEP_W = `IJ2_CS_KEEP_W;
localparam IJ2_CS_OFF_W = `IJ2_CS_OFF_W;
localparam IJ2_CS_BEAT_W = `IJ2_CS_BEAT_W;
localparam IJ2_CS_INDEX_W = `IJ2_CS_INDEX_W;
localparam IJ2_CS_OUT_W = `IJ2_CS_OUT_W;
localparam IJ2_CS_QUEUE_DEPTH = `IJ2_CS_QUEUE_DEPTH;
localparam IJ2_CS_STATE_W = `IJ2_CS_STATE_W;
localparam IJ2_CS_PACK_W = `IJ2_CS_PACK_W;
localparam IJ2_CS_PACK_COUNT_W = `IJ2_CS_PACK_COUNT_W;
localparam IJ2_CS_PIECE_COUNT_W = `IJ2_CS_PIECE_COUNT_W;
localparam IJ2_CS_LCOM_W = `IJ2_CS_LCOM_W;
localparam IJ2_CS_PATCH_W = `IJ2_CS_PATCH_W;
localparam IJ2_CS_PATCH_STRB_W = `IJ2_CS_PATCH_STRB_W;

// coefficients
localparam IJ2_COEF_W = `IJ2_COEF_W;
localparam IJ2_97_FRAC = 4;
localparam IJ2_SM_W = `IJ2_SM_W;
localparam IJ2_MAG_W = 15;
localparam IJ2_GUARD_BITS = 2;
localparam IJ2_BLK_SIZE = 64;
localparam IJ2_BLK_BYTES_LOG2 = 13;
localparam IJ2_REC_BYTES_LOG2 = 11;
localparam IJ2_REC_PASS_OFF = 16;
localparam IJ2_REC_ALLOC_OFF = 1536;
localparam IJ2_REC_LAYER_OFF = 1552;
localparam IJ2_REC_DESC_OFF = 1680;
localparam IJ2_REC_CLOSE_OFF = 1696;

// rate allocation: threshold keys, candidate keys per pass, pass kinds
localparam IJ2_PCRD_KEY_W = `IJ2_PCRD_KEY_W;
localparam IJ2_PCRD_CANDS = `IJ2_PCRD_CANDS;
localparam [1:0] IJ2_PCRD_RUN_COUNTS = 2'd0;
localparam [1:0] IJ2_PCRD_RUN_SEARCH = 2'd1;
localparam [1:0] IJ2_PCRD_RUN_COMMIT = 2'd2;

// rate allocation histogram
localparam IJ2_PCRD_BIN_W = `IJ2_PCRD_BIN_W;
localparam IJ2_PCRD_BINS = `IJ2_PCRD_BINS;
localparam IJ2_PCRD_HLEN_W = `IJ2_PCRD_HLEN_W;
localparam IJ2_PCRD_HCNT_W = `IJ2_PCRD_HCNT_W;
localparam IJ2_PCRD_TGT_W = `IJ2_PCRD_TGT_W;

// cycles from the last histogram add to the earliest walk start
localparam IJ2_PCRD_HIST_DRAIN = 4;

// rate allocation words: hull job, pass record entry, hull vertex, hull write tag, block
// summary, records in flight, search target
localparam IJ2_PCRD_JOB_W = `IJ2_PCRD_JOB_W;
localparam IJ2_PCRD_PREC_W = `IJ2_PCRD_PREC_W;
localparam IJ2_PCRD_VERTEX_W = `IJ2_PCRD_VERTEX_W;
localparam IJ2_PCRD_HTAG_W = `IJ2_PCRD_HTAG_W;
localparam IJ2_PCRD_SUM_W = `IJ2_PCRD_SUM_W;
localparam IJ2_PCRD_OUT_W = `IJ2_PCRD_OUT_W;
localparam IJ2_PCRD_ADJ_W = `IJ2_PCRD_ADJ_W;

// subbands
localparam IJ2_SB_LL = 2'd0;
localparam IJ2_SB_HL = 2'd1;
localparam IJ2_SB_LH = 2'd2;
localparam IJ2_SB_HH = 2'd3;

// wavelet and progression codes
localparam IJ2_WAVE_53 = 1'b0;
localparam IJ2_WAVE_97 = 1'b1;
localparam IJ2_PROG_LRCP = 1'b0;
localparam IJ2_PROG_RPCL = 1'b1;

// code-block style bits, as in the COD marker
localparam IJ2_CBS_BYPASS = 0;
localparam IJ2_CBS_RESET = 1;
localparam IJ2_CBS_TERMALL = 2;
localparam IJ2_CBS_VCAUSAL = 3;
localparam IJ2_CBS_PTERM = 4;
localparam IJ2_CBS_SEGSYM = 5;

// tile field: index, column, row
localparam IJ2_TILE_W = `IJ2_TILE_W;
localparam IJ2_TILE_IDX_LSB = 0;
localparam IJ2_TILE_IDX_W = 12;
localparam IJ2_TILE_TX_LSB = 12;
localparam IJ2_TILE_TY_LSB = 18;
localparam IJ2_TILE_TXY_W = `IJ2_TILE_TXY_W;

// pix to dwt: tile row staged
localparam IJ2_ROWMSG_BANK_LSB = 0;
localparam IJ2_ROWMSG_BAND_LSB = 1;
localparam IJ2_ROWMSG_BUF_LSB = 3;
localparam IJ2_ROWMSG_TY_LSB = 5;
localparam IJ2_ROWMSG_LINES_LSB = 11;
localparam IJ2_ROWMSG_LINES_W = `IJ2_ROWMSG_LINES_W;
localparam IJ2_ROWMSG_BAD_LSB = 23;
localparam IJ2_ROWMSG_BAD_W = 32;
localparam IJ2_ROWMSG_LAST_LSB = 55;
localparam IJ2_ROWMSG_W = `IJ2_ROWMSG_W;

// dwt to pix: staging buffer released
localparam IJ2_STREL_BAND_LSB = 0;
localparam IJ2_STREL_BUF_LSB = 2;
localparam IJ2_STREL_W = `IJ2_STREL_W;

// dwt to cstore stream: type plus payload
localparam IJ2_DC_TYPE_W = `IJ2_DC_TYPE_W;
localparam IJ2_DC_COEF = 2'd0;
localparam IJ2_DC_TILE_START = 2'd1;
localparam IJ2_DC_TILE_END = 2'd2;
localparam IJ2_DC_PAYLOAD_W = `IJ2_DC_PAYLOAD_W;
localparam IJ2_DC_W = `IJ2_DC_W;
localparam IJ2_DC_COEF_LSB = 0;
localparam IJ2_DC_LEVEL_LSB = 20;
localparam IJ2_DC_SB_LSB = 23;
localparam IJ2_DC_X_LSB = 25;
localparam IJ2_DC_Y_LSB = 36;
localparam IJ2_DC_XY_W = `IJ2_DC_XY_W;
localparam IJ2_DC_ROWEND_LSB = 47;
localparam IJ2_DC_TS_BANK_LSB = 0;
localparam IJ2_DC_TS_BAND_LSB = 1;
localparam IJ2_DC_TS_TILE_LSB = 3;
localparam IJ2_DC_TS_SLOT_LSB = 27;
localparam IJ2_DC_TS_WIDTH_LSB = 35;
localparam IJ2_DC_TS_HEIGHT_LSB = 47;
localparam IJ2_DC_TS_DIM_W = 12;
localparam IJ2_DC_TE_CORRUPT_LSB = 0;

// block descriptor and end-of-tile token (cstore to disp)
localparam IJ2_DESC_KIND_LSB = 0;
localparam IJ2_DESC_BANK_LSB = 1;
localparam IJ2_DESC_BAND_LSB = 2;
localparam IJ2_DESC_TILE_LSB = 4;
localparam IJ2_DESC_SLOT_LSB = 28;
localparam IJ2_DESC_SLOT_W = `IJ2_DESC_SLOT_W;
localparam IJ2_DESC_RES_LSB = 36;
localparam IJ2_DESC_SB_LSB = 39;
localparam IJ2_DESC_BLK_LSB = 41;
localparam IJ2_DESC_BLK_W = `IJ2_DESC_BLK_W;
localparam IJ2_DESC_WIDTH_LSB = 52;
localparam IJ2_DESC_HEIGHT_LSB = 59;
localparam IJ2_DESC_DIM_W = 7;
localparam IJ2_DESC_MB_LSB = 66;
localparam IJ2_DESC_ZBP_LSB = 71;
localparam IJ2_DESC_BP_W = `IJ2_DESC_BP_W;
localparam IJ2_DESC_ROI_LSB = 76;
localparam IJ2_DESC_WRERR_LSB = 78;
localparam IJ2_DESC_OMIT_LSB = 79;
localparam IJ2_DESC_W = `IJ2_DESC_W;
localparam IJ2_KIND_BLOCK = 1'b0;
localparam IJ2_KIND_EOT = 1'b1;
localparam IJ2_ROI_NONE = 2'd0;
localparam IJ2_ROI_ALL = 2'd1;
localparam IJ2_ROI_MAP = 2'd2;

// job (disp to engine): descriptor, job id, attempt
localparam IJ2_JOBID_W = `IJ2_JOBID_W;
localparam IJ2_ROB_DEPTH = 64;
localparam IJ2_JOB_ID_LSB = 80;
localparam IJ2_JOB_TRY_LSB = 86;
localparam IJ2_JOB_W = `IJ2_JOB_W;

// engine result (engine to disp)
localparam IJ2_RES_ID_LSB = 0;
localparam IJ2_RES_STATUS_LSB = 6;
localparam IJ2_RES_NPASS_LSB = 8;
localparam IJ2_RES_NPASS_W = `IJ2_RES_NPASS_W;
localparam IJ2_RES_LEN_LSB = 15;
localparam IJ2_RES_LEN_W = `IJ2_RES_LEN_W;
localparam IJ2_RES_CRC_LSB = 35;
localparam IJ2_RES_TRY_LSB = 67;
localparam IJ2_RES_W = `IJ2_RES_W;
localparam IJ2_ST_DONE = 2'd0;
localparam IJ2_ST_FAULT = 2'd1;
localparam IJ2_ST_LOST = 2'd2;
localparam IJ2_ST_CWERR = 2'd3;

// retirement (disp to pcrd): descriptor plus outcome
localparam IJ2_RET_ZERO_LSB = 80;
localparam IJ2_RET_NPASS_LSB = 81;
localparam IJ2_RET_LEN_LSB = 88;
localparam IJ2_RET_CRC_LSB = 108;
localparam IJ2_RET_W = `IJ2_RET_W;

// tile allocated (pcrd to t2)
localparam IJ2_TMSG_BANK_LSB = 0;
localparam IJ2_TMSG_BAND_LSB = 1;
localparam IJ2_TMSG_TILE_LSB = 3;
localparam IJ2_TMSG_SLOT_LSB = 27;
localparam IJ2_TMSG_NBLK_LSB = `IJ2_TMSG_NBLK_LSB;
localparam IJ2_TMSG_MODE_LSB = 46;
localparam IJ2_TMSG_W = `IJ2_TMSG_W;
localparam IJ2_VOID_N = `IJ2_VOID_N;
localparam IJ2_VOID_ENTRY_W = `IJ2_VOID_ENTRY_W;
localparam IJ2_VOID_W = `IJ2_VOID_W;
localparam IJ2_VOID_ZBP_LSB = 0;
localparam IJ2_VOID_K_LSB = 5;
localparam IJ2_VOID_SLOT_LSB = 16;
localparam IJ2_VOID_VALID = 24;
localparam IJ2_VOID_ALLOC = 25;
localparam IJ2_VOID_SLOTS = `IJ2_VOID_SLOTS;
localparam IJ2_VOID_TILE_LSB = IJ2_VOID_N * IJ2_VOID_ENTRY_W;
localparam IJ2_TMSG_EMIT = 1'b0;
localparam IJ2_TMSG_SIZE = 1'b1;

// tier-2 to codestream tokens
localparam IJ2_TK_TYPE_W = `IJ2_TK_TYPE_W;
localparam IJ2_TK_TILE_START = 3'd0;
localparam IJ2_TK_HDR = 3'd1;
localparam IJ2_TK_BODY = 3'd2;
localparam IJ2_TK_PKT_START = 3'd3;
localparam IJ2_TK_TILE_END = 3'd4;
localparam IJ2_TK_PAYLOAD_W = `IJ2_TK_PAYLOAD_W;
localparam IJ2_TK_W = `IJ2_TK_W;
localparam IJ2_TK_HDR_BYTES_LSB = 64;
localparam IJ2_TK_BODY_BLK_LSB = 0;
localparam IJ2_TK_BODY_OFF_LSB = 11;
localparam IJ2_TK_BODY_LEN_LSB = 31;
localparam IJ2_TK_BODY_CRC_LSB = 51;
localparam IJ2_TK_BODY_LAST_LSB = 83;
localparam IJ2_TK_OFF_W = 20;

// tier-2 internal widths
localparam IJ2_T2_STATE_W = `IJ2_T2_STATE_W;
localparam IJ2_T2_NODE_W = `IJ2_T2_NODE_W;
localparam IJ2_T2_ITEM_W = `IJ2_T2_ITEM_W;
localparam IJ2_T2_ITEM_BITS_W = `IJ2_T2_ITEM_BITS_W;
localparam IJ2_T2_TREE_W = `IJ2_T2_TREE_W;
localparam IJ2_T2_LBLOCK_W = `IJ2_T2_LBLOCK_W;
localparam IJ2_T2_LOG2_W = `IJ2_T2_LOG2_W;
localparam IJ2_T2_ENT_W = `IJ2_T2_ENT_W;
localparam IJ2_T2_NOTE_W = `IJ2_T2_NOTE_W;
localparam IJ2_PKT_W = `IJ2_PKT_W;
localparam IJ2_LAYER_W = `IJ2_LAYER_W;
localparam IJ2_NLAYER_W = `IJ2_NLAYER_W;
localparam IJ2_LEVEL_W = `IJ2_LEVEL_W;
localparam IJ2_ZBP_W = `IJ2_ZBP_W;
localparam IJ2_SIZE_W = `IJ2_SIZE_W;
localparam IJ2_CRC_W = `IJ2_CRC_W;
localparam IJ2_BYTE_W = `IJ2_BYTE_W;
localparam IJ2_TK_HDR_W = `IJ2_TK_HDR_W;
localparam IJ2_TK_HDR_COUNT_W = `IJ2_TK_HDR_COUNT_W;

// event log entry
localparam IJ2_EV_W = `IJ2_EV_W;
localparam IJ2_EV_DETAIL_LSB = 0;
localparam IJ2_EV_DETAIL_W = 23;
localparam IJ2_EV_BANK_LSB = 23;
localparam IJ2_EV_ENG_LSB = 24;
localparam IJ2_EV_BLK_LSB = 28;
localparam IJ2_EV_SB_LSB = 39;
localparam IJ2_EV_RES_LSB = 41;
localparam IJ2_EV_TILE_LSB = 44;
localparam IJ2_EV_BAND_LSB = 56;
localparam IJ2_EV_CODE_LSB = 58;
localparam IJ2_EV_CODE_W = `IJ2_EV_CODE_W;
localparam IJ2_EV_ENG_NONE = 4'hF;

// event codes
localparam IJ2_EVC_LINE_SHORT = 6'h01;
localparam IJ2_EVC_LINE_LONG = 6'h02;
localparam IJ2_EVC_SOF_EARLY = 6'h03;
localparam IJ2_EVC_NO_SOF = 6'h04;
localparam IJ2_EVC_STAGE_WERR = 6'h05;
localparam IJ2_EVC_BAND_ABORT = 6'h06;
localparam IJ2_EVC_PIX_UNC = 6'h07;
localparam IJ2_EVC_STAGE_RERR = 6'h08;
localparam IJ2_EVC_DWT_UNC = 6'h09;
localparam IJ2_EVC_COEF_WERR = 6'h0C;
localparam IJ2_EVC_SEG_UNC = 6'h0D;
localparam IJ2_EVC_CST_VOTE = 6'h0E;
localparam IJ2_EVC_SUM_UNC = 6'h0F;
localparam IJ2_EVC_BLKMEM_UNC = 6'h10;
localparam IJ2_EVC_STATE_UNC = 6'h11;
localparam IJ2_EVC_WATCHDOG = 6'h12;
localparam IJ2_EVC_COEF_RERR = 6'h13;
localparam IJ2_EVC_CW_WERR = 6'h14;
localparam IJ2_EVC_MQ_CTX = 6'h15;
localparam IJ2_EVC_RETRY_LIMIT = 6'h16;
localparam IJ2_EVC_FENCE = 6'h17;
localparam IJ2_EVC_OMITTED = 6'h18;
localparam IJ2_EVC_REC_UNC = 6'h19;
localparam IJ2_EVC_ROB_UNC = 6'h1A;
localparam IJ2_EVC_STATE_VOTE = 6'h1B;
localparam IJ2_EVC_PCRD_MERR = 6'h1C;
localparam IJ2_EVC_BUDGET_LOW = 6'h1D;
localparam IJ2_EVC_T2_MERR = 6'h20;
localparam IJ2_EVC_T2_VOTE = 6'h21;
localparam IJ2_EVC_T2_UNC = 6'h22;
localparam IJ2_EVC_T2_STATE = 6'h23;
localparam IJ2_EVC_CRC_MISMATCH = 6'h24;
localparam IJ2_EVC_CW_RERR = 6'h25;
localparam IJ2_EVC_TP_WERR = 6'h26;
localparam IJ2_EVC_READBACK_ERR = 6'h27;
localparam IJ2_EVC_REENCODE_FAIL = 6'h28;
localparam IJ2_EVC_REBUILD = 6'h29;
localparam IJ2_EVC_CS_CRC_UNC = 6'h2A;
localparam IJ2_EVC_REPLAY_UNC = 6'h2B;
localparam IJ2_EVC_CS_VOTE_UNC = 6'h2C;
localparam IJ2_EVC_REALLOC_SKIP = 6'h2D;
localparam IJ2_EVC_VOTE_UNC = 6'h30;
localparam IJ2_EVC_QUEUE_UNC = 6'h31;

// event sources at ij2_regs
localparam IJ2_EVS_PIX = 0;
localparam IJ2_EVS_DWT = 1;
localparam IJ2_EVS_CSTORE = 2;
localparam IJ2_EVS_DISP = 3;
localparam IJ2_EVS_ENG0 = 4;
localparam IJ2_EVS_PCRD = 12;
localparam IJ2_EVS_T2 = 13;
localparam IJ2_EVS_CS = 14;
localparam IJ2_NEVSRC = `IJ2_NEVSRC;

// correctable-error counter sources
localparam IJ2_COR_DWT = 0;
localparam IJ2_COR_BLKMEM = 1;
localparam IJ2_COR_STATE = 2;
localparam IJ2_COR_T2 = 3;
localparam IJ2_COR_LOG = 4;
localparam IJ2_COR_VOTE = 5;
localparam IJ2_NCOR = `IJ2_NCOR;

// per-frame configuration bank fields
localparam IJ2_CFG_WIDTH_LSB = 0;
localparam IJ2_CFG_HEIGHT_LSB = 15;
localparam IJ2_CFG_DIM_W = 15;
localparam IJ2_CFG_TILE_LSB = 30;
localparam IJ2_CFG_LEVELS_LSB = 32;
localparam IJ2_CFG_WAVE_LSB = 35;
localparam IJ2_CFG_PROG_LSB = 36;
localparam IJ2_CFG_LAYERS_LSB = 37;
localparam IJ2_CFG_BANDEN_LSB = 41;
localparam IJ2_CFG_CBS_LSB = 45;
localparam IJ2_CFG_SOP_LSB = 51;
localparam IJ2_CFG_EPH_LSB = 52;
localparam IJ2_CFG_DROP_LSB = 53;
localparam IJ2_CFG_OMITHH_LSB = 57;
localparam IJ2_CFG_PAD_LSB = 58;
localparam IJ2_CFG_ROIEN_LSB = 59;
localparam IJ2_CFG_ROISH_LSB = 60;
localparam IJ2_CFG_ROI_LSB = 65;
localparam IJ2_CFG_ROI_COORD_W = 15;
localparam IJ2_CFG_ROI_RECT_W = 60;
localparam IJ2_ROI_X0_LSB = 0;
localparam IJ2_ROI_Y0_LSB = 15;
localparam IJ2_ROI_X1_LSB = 30;
localparam IJ2_ROI_Y1_LSB = 45;
localparam IJ2_CFG_RATE_LSB = 305;
localparam IJ2_CFG_RATE_W = 16;
localparam IJ2_CFG_QSTEP_LSB = 433;
localparam IJ2_CFG_QSTEP_W = 32;
localparam IJ2_CFG_NQSTEP = 16;
localparam IJ2_CFG_W = `IJ2_CFG_W;

// global configuration fields
localparam IJ2_GLB_ENABLE_LSB = 0;
localparam IJ2_GLB_STAGE_BASE_LSB = 1;
localparam IJ2_GLB_STAGE_LOG2_LSB = 33;
localparam IJ2_GLB_SLOT_BASE_LSB = 38;
localparam IJ2_GLB_SLOT_COUNT_LSB = 70;
localparam IJ2_GLB_SLOT_LOG2_LSB = 78;
localparam IJ2_GLB_CW_LOG2_LSB = 83;
localparam IJ2_GLB_CW_OFF_LSB = 88;
localparam IJ2_GLB_REC_OFF_LSB = 120;
localparam IJ2_GLB_HULL_OFF_LSB = 152;
localparam IJ2_GLB_TP_OFF_LSB = 184;
localparam IJ2_GLB_SPARE_OFF_LSB = 216;
localparam IJ2_GLB_ROI_OFF_LSB = 248;
localparam IJ2_GLB_WDOG_BASE_LSB = 280;
localparam IJ2_GLB_WDOG_BP_LSB = 312;
localparam IJ2_GLB_FENCE_WIN_LSB = 328;
localparam IJ2_GLB_W = `IJ2_GLB_W;

// front-end port widths
localparam IJ2_BAND_W = `IJ2_BAND_W;
localparam IJ2_ORIENT_W = `IJ2_ORIENT_W;
localparam IJ2_SB_IDX_W = `IJ2_SB_IDX_W;
localparam IJ2_TILE_DIM_W = `IJ2_TILE_DIM_W;
localparam IJ2_NBLK_W = `IJ2_NBLK_W;
localparam IJ2_ROI_SHIFT_W = `IJ2_ROI_SHIFT_W;
localparam IJ2_NROI = `IJ2_NROI;
localparam IJ2_ROI_RANGE_W = `IJ2_ROI_RANGE_W;
localparam IJ2_SUM_W = `IJ2_SUM_W;
localparam IJ2_SEG_ADDR_W = `IJ2_SEG_ADDR_W;
localparam IJ2_STAGE_BUF_W = `IJ2_STAGE_BUF_W;
localparam IJ2_STAGE_LOG2_W = `IJ2_STAGE_LOG2_W;
localparam IJ2_GROUP_W = `IJ2_GROUP_W;
localparam IJ2_ROW_BEATS_W = `IJ2_ROW_BEATS_W;
localparam IJ2_STAGE_WQ_COUNT_W = `IJ2_STAGE_WQ_COUNT_W;
localparam IJ2_TCODE_W = `IJ2_TCODE_W;
localparam IJ2_RB_ADDR_W = `IJ2_RB_ADDR_W;
localparam IJ2_STEP_KIND_W = `IJ2_STEP_KIND_W;
localparam IJ2_AXIL_ADDR_W = `IJ2_AXIL_ADDR_W;
localparam IJ2_AXIL_DATA_W = `IJ2_AXIL_DATA_W;
localparam IJ2_AXIL_STRB_W = `IJ2_AXIL_STRB_W;
localparam IJ2_AXIL_PROT_W = `IJ2_AXIL_PROT_W;
localparam IJ2_AXIL_RESP_W = `IJ2_AXIL_RESP_W;
localparam IJ2_JOB_BUS_W = `IJ2_JOB_BUS_W;
localparam IJ2_RES_BUS_W = `IJ2_RES_BUS_W;
localparam IJ2_JOBID_BUS_W = `IJ2_JOBID_BUS_W;
localparam IJ2_AXI_ID_W = `IJ2_AXI_ID_W;
localparam IJ2_AXI_LEN_W = `IJ2_AXI_LEN_W;
localparam IJ2_AXI_SIZE_W = `IJ2_AXI_SIZE_W;
localparam IJ2_AXI_BURST_W = `IJ2_AXI_BURST_W;
localparam IJ2_AXI_CACHE_W = `IJ2_AXI_CACHE_W;
localparam IJ2_AXI_PROT_W = `IJ2_AXI_PROT_W;
localparam IJ2_AXI_RESP_W = `IJ2_AXI_RESP_W;
localparam IJ2_AXI_USER_W = `IJ2_AXI_USER_W;
localparam IJ2_SCRUB_WORD_W = `IJ2_SCRUB_WORD_W;
localparam IJ2_LOG_COUNT_W = `IJ2_LOG_COUNT_W;
localparam IJ2_LOG_LOST_W = `IJ2_LOG_LOST_W;

// SECDED check bits for a data width
function integer IJ2_SECDED_CHK;
  input integer data_width;
  begin
    IJ2_SECDED_CHK = $clog2(data_width + $clog2(data_width) + 1) + 1;
  end
endfunction
