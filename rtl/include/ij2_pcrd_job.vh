// Rate allocation job word

// fields of a hull job or tile end, from the retirement side to the hull builder
localparam JOB_EOT = 0;
localparam JOB_LOSSY = 1;
localparam JOB_BANK = 2;
localparam JOB_BAND = 3;
localparam JOB_TILE = 5;
localparam JOB_SLOT = 29;
localparam JOB_RES = 37;
localparam JOB_SB = 40;
localparam JOB_K = 42;
localparam JOB_ZBP = 53;
localparam JOB_MB = 58;
localparam JOB_NPASS = 63;
localparam JOB_LEN = 70;
localparam JOB_CRC = 90;
localparam JOB_REALLOC = 122;
localparam JOB_W = IJ2_PCRD_JOB_W;
