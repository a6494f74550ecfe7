// Codestream sequencer states

localparam [IJ2_CS_STATE_W-1:0] S_IDLE = 6'd0;
localparam [IJ2_CS_STATE_W-1:0] S_SETUP0 = 6'd1;
localparam [IJ2_CS_STATE_W-1:0] S_SETUP1 = 6'd2;
localparam [IJ2_CS_STATE_W-1:0] S_MAIN = 6'd3;
localparam [IJ2_CS_STATE_W-1:0] S_SOT = 6'd4;
localparam [IJ2_CS_STATE_W-1:0] S_TOK = 6'd5;
localparam [IJ2_CS_STATE_W-1:0] S_BODY_SETUP = 6'd6;
localparam [IJ2_CS_STATE_W-1:0] S_BODY_ADDR = 6'd7;
localparam [IJ2_CS_STATE_W-1:0] S_BODY = 6'd8;
localparam [IJ2_CS_STATE_W-1:0] S_BODY_CHECK = 6'd9;
localparam [IJ2_CS_STATE_W-1:0] S_EOC = 6'd10;
localparam [IJ2_CS_STATE_W-1:0] S_FLUSH = 6'd11;
localparam [IJ2_CS_STATE_W-1:0] S_DRAIN = 6'd12;
localparam [IJ2_CS_STATE_W-1:0] S_PATCH = 6'd13;
localparam [IJ2_CS_STATE_W-1:0] S_PATCH_WAIT = 6'd14;
localparam [IJ2_CS_STATE_W-1:0] S_OUT = 6'd15;
localparam [IJ2_CS_STATE_W-1:0] S_DONE = 6'd16;
localparam [IJ2_CS_STATE_W-1:0] S_REWIND = 6'd17;
localparam [IJ2_CS_STATE_W-1:0] S_RB_DRAIN = 6'd18;
localparam [IJ2_CS_STATE_W-1:0] S_RB_AGAIN = 6'd19;
localparam [IJ2_CS_STATE_W-1:0] S_SETUP2 = 6'd20;
localparam [IJ2_CS_STATE_W-1:0] S_SETUP3 = 6'd21;
localparam [IJ2_CS_STATE_W-1:0] S_COM = 6'd22;
localparam [IJ2_CS_STATE_W-1:0] S_COM_ZERO = 6'd23;
localparam [IJ2_CS_STATE_W-1:0] S_SOD = 6'd24;
localparam [IJ2_CS_STATE_W-1:0] S_SETUP4 = 6'd25;
localparam [IJ2_CS_STATE_W-1:0] S_DESC0 = 6'd26;
localparam [IJ2_CS_STATE_W-1:0] S_DESC1 = 6'd27;
localparam [IJ2_CS_STATE_W-1:0] S_DESC_WAIT = 6'd28;
localparam [IJ2_CS_STATE_W-1:0] S_REENC_REQ = 6'd29;
localparam [IJ2_CS_STATE_W-1:0] S_REENC_WAIT = 6'd30;
localparam [IJ2_CS_STATE_W-1:0] S_REENC_FAIL = 6'd31;
localparam [IJ2_CS_STATE_W-1:0] S_FAIL_LOG = 6'd32;
localparam [IJ2_CS_STATE_W-1:0] S_REPLAY = 6'd33;
localparam [IJ2_CS_STATE_W-1:0] S_ZERO_REQ = 6'd34;
localparam [IJ2_CS_STATE_W-1:0] S_ZERO_WAIT = 6'd35;
localparam [IJ2_CS_STATE_W-1:0] S_REALLOC_REQ = 6'd36;
localparam [IJ2_CS_STATE_W-1:0] S_REALLOC_WAIT = 6'd37;

// token payload fields read by this unit
localparam TS_SIZE_LSB = 48;
localparam TS_SIZED = 80;
localparam PK_REWIND = 23;
localparam PK_RES_LSB = 20;
