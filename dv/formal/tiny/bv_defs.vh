`ifndef BV_DEFS_VH
`define BV_DEFS_VH

// REDUCED RENAME GEOMETRY
`define BV_AREGS 4
`define BV_AREG_W 2
`define BV_PREGS 8
`define BV_PREG_W 3
`define BV_ROB_DEPTH 4
`define BV_ROB_W 2
`define BV_PLIST_W 24

`endif
