// Iisalmi-J2K register offsets

`include "ij2_widths.vh"

localparam IJ2_REG_ADDR_W = 12;

// identity and control
localparam IJ2_REG_ID = 12'h000;
localparam IJ2_REG_VERSION = 12'h004;
localparam IJ2_REG_CTRL = 12'h008;
localparam IJ2_REG_STATUS = 12'h00C;
localparam IJ2_REG_IRQ_STATUS = 12'h010;
localparam IJ2_REG_IRQ_ENABLE = 12'h014;
localparam IJ2_REG_LOG_STATUS = 12'h018;
localparam IJ2_REG_LOG_DATA_LO = 12'h01C;
localparam IJ2_REG_LOG_DATA_HI = 12'h020;
localparam IJ2_REG_LOG_POP = 12'h024;
localparam IJ2_REG_FENCE = 12'h028;
localparam IJ2_REG_FRAME_COUNT = 12'h02C;
localparam IJ2_REG_COR_COUNT0 = 12'h030;

// global settings
localparam IJ2_REG_STAGE_BASE = 12'h060;
localparam IJ2_REG_STAGE_LOG2 = 12'h064;
localparam IJ2_REG_SLOT_BASE = 12'h068;
localparam IJ2_REG_SLOT_CFG = 12'h06C;
localparam IJ2_REG_CW_OFF = 12'h070;
localparam IJ2_REG_REC_OFF = 12'h074;
localparam IJ2_REG_HULL_OFF = 12'h078;
localparam IJ2_REG_TP_OFF = 12'h07C;
localparam IJ2_REG_SPARE_OFF = 12'h080;
localparam IJ2_REG_ROI_OFF = 12'h084;
localparam IJ2_REG_WDOG_BASE = 12'h088;
localparam IJ2_REG_WDOG_BP = 12'h08C;
localparam IJ2_REG_FENCE_WIN = 12'h090;
localparam IJ2_REG_SCRUB = 12'h094;

// per-frame shadow set
localparam IJ2_REG_IMG_SIZE = 12'h100;
localparam IJ2_REG_TILING = 12'h104;
localparam IJ2_REG_CODING = 12'h108;
localparam IJ2_REG_ROI_SHIFT = 12'h10C;
localparam IJ2_REG_ROI_RECT0 = 12'h110;
localparam IJ2_REG_LAYER_RATE0 = 12'h130;
localparam IJ2_REG_QSTEP0 = 12'h150;
localparam IJ2_REG_SHADOW_END = 12'h190;

// CTRL bits
localparam IJ2_CTRL_ENABLE = 0;
localparam IJ2_CTRL_COMMIT = 1;
localparam IJ2_CTRL_WITHDRAW = 2;
localparam IJ2_CTRL_FENCE_CLEAR = 3;
localparam IJ2_CTRL_ABORT_LSB = 4;

// IRQ bits
localparam IJ2_IRQ_EVENT = 0;
localparam IJ2_IRQ_LOG_OVF = 1;
localparam IJ2_IRQ_FRAME_DONE = 2;
localparam IJ2_IRQ_SOF_HELD = 3;
localparam IJ2_IRQ_VOTE_UNC = 4;
localparam IJ2_NIRQ = `IJ2_NIRQ;

localparam IJ2_ID_VALUE = 32'h494A_3200;
localparam [15:0] IJ2_VERSION_MAJOR = 16'd1;
localparam [15:0] IJ2_VERSION_MINOR = 16'd0;
localparam IJ2_VERSION_VALUE = {IJ2_VERSION_MAJOR, IJ2_VERSION_MINOR};
