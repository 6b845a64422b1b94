// Narrow band geometry for the bitmap proof

`include "bw_defs.vh"

// A band of 16 ticks in four rows of four
`undef BW_TICK_W
`define BW_TICK_W 4
`undef BW_BAND_TICKS
`define BW_BAND_TICKS 16
`undef BW_REF_INDEX
`define BW_REF_INDEX 4'd8
`undef BW_BAND_ROWS
`define BW_BAND_ROWS 4
`undef BW_ROW_W
`define BW_ROW_W 2
`undef BW_WORD_BITS
`define BW_WORD_BITS 4
