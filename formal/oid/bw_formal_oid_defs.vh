// Narrow key and handle widths for the order-ID proof

`include "bw_defs.vh"

`undef BW_SESSION_W
`define BW_SESSION_W 1
`undef BW_COID_W
`define BW_COID_W 4
`undef BW_HANDLE_W
`define BW_HANDLE_W 2
