`ifndef BV_DEFS_VH
`define BV_DEFS_VH

// REDUCED RENAME GEOMETRY
`define BV_AREGS 8
`define BV_AREG_W 3
`define BV_PREGS 16
`define BV_PREG_W 4
`define BV_ROB_DEPTH 8
`define BV_ROB_W 3
`define BV_PLIST_W 32

// REDUCED MEMORY PORT
`define BV_LINE_BITS 6
`define BV_BEAT_BITS 5
`define BV_AXI_DATA_W 256
`define BV_AXI_RID_W 1
`define BV_AXI_WID_W 2
`define BV_READ_IDS 2
`define BV_WRITE_IDS 4

`endif
