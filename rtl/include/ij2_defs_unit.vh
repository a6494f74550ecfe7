// Shared definitions for ANSI port lists

// Port widths are read before the module body, so they come from the
// compilation unit. The guard keeps one copy when several files include this.
`ifndef IJ2_DEFS_UNIT_VH
`define IJ2_DEFS_UNIT_VH
`include "ij2_defs.vh"
`include "ij2_regmap.vh"
`endif
