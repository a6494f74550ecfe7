// Iisalmi-J2K port widths

`ifndef IJ2_WIDTHS_VH
`define IJ2_WIDTHS_VH

// Port lists are read before the module body, so the widths they need are macros.
// ij2_defs.vh and ij2_regmap.vh give each one again as a localparam of the same name,
// so change a value here only.

// sizes
`define IJ2_NBAND 4
`define IJ2_NENG 8
`define IJ2_NBANK 2
`define IJ2_MAX_LEVELS 5
`define IJ2_MAX_LAYERS 8
`define IJ2_PIX_W 16

// external memory bus
`define IJ2_ADDR_W 32
`define IJ2_DATA_W 128
`define IJ2_STRB_W 16
`define IJ2_LEN_W 4

// codestream output
`define IJ2_CS_DATA_W 64
`define IJ2_CS_KEEP_W 8
`define IJ2_CS_OFF_W 32
`define IJ2_CS_BEAT_W 28
`define IJ2_CS_INDEX_W 7
`define IJ2_CS_OUT_W 6
`define IJ2_CS_QUEUE_DEPTH 32
`define IJ2_CS_STATE_W 6
`define IJ2_CS_PACK_W 128
`define IJ2_CS_PACK_COUNT_W 5
`define IJ2_CS_PIECE_COUNT_W 4
`define IJ2_CS_LCOM_W 16
`define IJ2_CS_PATCH_W 256
`define IJ2_CS_PATCH_STRB_W 32

// coefficients
`define IJ2_COEF_W 20
`define IJ2_SM_W 16

// rate allocation: threshold keys, candidate keys per pass, pass kinds
`define IJ2_PCRD_KEY_W 19
`define IJ2_PCRD_CANDS 16

// rate allocation histogram: prefix bin (signed, -1 for none), bins, bin word of length sum and
// block count, signed targets, estimates and rooms
`define IJ2_PCRD_BIN_W 11
`define IJ2_PCRD_BINS 1024
`define IJ2_PCRD_HLEN_W 32
`define IJ2_PCRD_HCNT_W 12
`define IJ2_PCRD_TGT_W 36

// rate allocation words: hull job, pass record entry, hull vertex, hull write tag, block
// summary, records in flight, search target
`define IJ2_PCRD_JOB_W 123
`define IJ2_PCRD_PREC_W 85
`define IJ2_PCRD_VERTEX_W 167
`define IJ2_PCRD_HTAG_W 31
`define IJ2_PCRD_SUM_W 66
`define IJ2_PCRD_OUT_W 4
`define IJ2_PCRD_ADJ_W 30

// rate allocation hull builder: sequencer state
`define IJ2_PCRD_HULL_STATE_W 5

// tile field: index, column, row
`define IJ2_TILE_W 24
`define IJ2_TILE_TXY_W 6

// pix to dwt: tile row staged
`define IJ2_ROWMSG_LINES_W 12
`define IJ2_ROWMSG_W 56

// dwt to pix: staging buffer released
`define IJ2_STREL_W 4

// dwt to cstore stream: type plus payload
`define IJ2_DC_TYPE_W 2
`define IJ2_DC_PAYLOAD_W 64
`define IJ2_DC_W 66
`define IJ2_DC_XY_W 11

// block descriptor and end-of-tile token (cstore to disp)
`define IJ2_DESC_SLOT_W 8
`define IJ2_DESC_BLK_W 11
`define IJ2_DESC_BP_W 5
`define IJ2_DESC_W 80

// job (disp to engine): descriptor, job id, attempt
`define IJ2_JOBID_W 6
`define IJ2_JOB_W 88

// engine result (engine to disp)
`define IJ2_RES_NPASS_W 7
`define IJ2_RES_LEN_W 20
`define IJ2_RES_W 69

// retirement (disp to pcrd): descriptor plus outcome
`define IJ2_RET_W 140

// tile allocated (pcrd to t2)
`define IJ2_TMSG_NBLK_LSB 35
`define IJ2_TMSG_W 47

// blocks whose records may be undefined, and voided slots (pcrd to t2): four entries, then one
// flag per slot
`define IJ2_VOID_N 4
`define IJ2_VOID_ENTRY_W 26
`define IJ2_VOID_SLOTS 256
`define IJ2_VOID_W 360

// tier-2 to codestream tokens
`define IJ2_TK_TYPE_W 3
`define IJ2_TK_PAYLOAD_W 96
`define IJ2_TK_W 99

// tier-2 internal widths
`define IJ2_T2_STATE_W 6
`define IJ2_T2_NODE_W 30
`define IJ2_T2_ITEM_W 32
`define IJ2_T2_ITEM_BITS_W 6
`define IJ2_T2_TREE_W 6
`define IJ2_T2_LBLOCK_W 5
`define IJ2_T2_LOG2_W 3
`define IJ2_T2_ENT_W 86
`define IJ2_T2_NOTE_W 3
`define IJ2_PKT_W 16
`define IJ2_LAYER_W 3
`define IJ2_NLAYER_W 4
`define IJ2_LEVEL_W 3
`define IJ2_ZBP_W 6
`define IJ2_SIZE_W 32
`define IJ2_CRC_W 32
`define IJ2_BYTE_W 8
`define IJ2_TK_HDR_W 64
`define IJ2_TK_HDR_COUNT_W 4

// event log entry
`define IJ2_EV_W 64
`define IJ2_EV_CODE_W 6

// event sources at ij2_regs
`define IJ2_NEVSRC 15

// correctable-error counter sources
`define IJ2_NCOR 6

// per-frame configuration bank fields
`define IJ2_CFG_W 945

// global configuration fields
`define IJ2_GLB_W 336

// front-end port widths
`define IJ2_BAND_W 2
`define IJ2_ORIENT_W 2
`define IJ2_SB_IDX_W 4
`define IJ2_TILE_DIM_W 12
`define IJ2_NBLK_W 6
`define IJ2_ROI_SHIFT_W 5
`define IJ2_NROI 4
`define IJ2_ROI_RANGE_W 48
`define IJ2_SUM_W 32
`define IJ2_SEG_ADDR_W 8
`define IJ2_STAGE_BUF_W 2
`define IJ2_STAGE_LOG2_W 5
`define IJ2_GROUP_W 5
`define IJ2_ROW_BEATS_W 23
`define IJ2_STAGE_WQ_COUNT_W 3
`define IJ2_TCODE_W 2
`define IJ2_RB_ADDR_W 10
`define IJ2_STEP_KIND_W 3
`define IJ2_AXIL_ADDR_W 12
`define IJ2_AXIL_DATA_W 32
`define IJ2_AXIL_STRB_W 4
`define IJ2_AXIL_PROT_W 3
`define IJ2_AXIL_RESP_W 2
`define IJ2_JOB_BUS_W (`IJ2_NENG * `IJ2_JOB_W)
`define IJ2_RES_BUS_W (`IJ2_NENG * `IJ2_RES_W)
`define IJ2_JOBID_BUS_W (`IJ2_NENG * `IJ2_JOBID_W)
`define IJ2_AXI_ID_W 4
`define IJ2_AXI_LEN_W 8
`define IJ2_AXI_SIZE_W 3
`define IJ2_AXI_BURST_W 2
`define IJ2_AXI_CACHE_W 4
`define IJ2_AXI_PROT_W 3
`define IJ2_AXI_RESP_W 2
`define IJ2_AXI_USER_W 1
`define IJ2_SCRUB_WORD_W 7
`define IJ2_LOG_COUNT_W 6
`define IJ2_LOG_LOST_W 16

// IRQ bits
`define IJ2_NIRQ 5

`endif
