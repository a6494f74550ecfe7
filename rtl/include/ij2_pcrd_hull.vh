// Hull builder states and vertex fields

localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_IDLE = 5'd0;
localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_EOT = 5'd1;
localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_SETUP0 = 5'd2;
localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_SETUP1 = 5'd3;
localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_P_WAIT = 5'd4;
localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_P_SHIFT = 5'd5;
localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_P_ADDLO = 5'd6;
localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_P_ADDHI = 5'd7;
localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_P_DIFFLO = 5'd8;
localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_P_DIFFHI = 5'd9;
localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_P_CONV = 5'd10;
localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_P_TEST = 5'd11;
localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_P_MUL = 5'd12;
localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_P_CMP = 5'd13;
localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_POP = 5'd14;
localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_POP_WAIT = 5'd15;
localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_PUSH = 5'd16;
localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_P_NEXT = 5'd17;
localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_O_HDR = 5'd18;
localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_O_RD = 5'd19;
localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_O_MUL = 5'd20;
localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_O_PUSH = 5'd21;
localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_O_DONE = 5'd22;
localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_DRAIN = 5'd23;
localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_O_SEL = 5'd24;
localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_P_DIFFCHK = 5'd25;
localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_O_CHK = 5'd26;
localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_O_CHKEND = 5'd27;
localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_FIX_WAIT = 5'd28;
localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_FIX_HDR = 5'd29;
localparam [`IJ2_PCRD_HULL_STATE_W-1:0] S_O_NORM = 5'd30;

// hull vertex: cumulative distortion, length, CRC, passes, step from the previous vertex
localparam V_D = 0;
localparam V_L = 64;
localparam V_C = 84;
localparam V_P = 116;
localparam V_FD = 123;
localparam V_DL = 147;
localparam V_W = IJ2_PCRD_VERTEX_W;
