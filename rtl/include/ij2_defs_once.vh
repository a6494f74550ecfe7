// Shared definitions at file scope, read once per compilation unit

`ifndef IJ2_DEFS_ONCE_VH
`define IJ2_DEFS_ONCE_VH
`include "ij2_defs.vh"
`endif
