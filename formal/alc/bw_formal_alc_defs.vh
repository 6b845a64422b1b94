// Narrow quantity, handle and tick widths for the allocation proof

`include "bw_defs.vh"

`undef BW_QTY_W
`define BW_QTY_W 4
`undef BW_SUM_W
`define BW_SUM_W 6
`undef BW_HANDLE_W
`define BW_HANDLE_W 3
`undef BW_TICK_W
`define BW_TICK_W 3
