// Narrow widths and band geometry for the order store proofs

`include "bw_defs.vh"

// Keys, handles, quantities and prices
`undef BW_SESSION_W
`define BW_SESSION_W 1
`undef BW_COID_W
`define BW_COID_W 3
`undef BW_HANDLE_W
`define BW_HANDLE_W 3
`undef BW_QTY_W
`define BW_QTY_W 3
`undef BW_PRICE_W
`define BW_PRICE_W 2

// The message image takes an imbalance wider than 32 bits
`undef BW_SUM_W
`define BW_SUM_W 33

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

// Level entry: the key bits keep their places, the rest follow the narrow widths
`undef BW_LVL_ENTRY_W
`define BW_LVL_ENTRY_W 76
`undef BW_LVL_QTY
`define BW_LVL_QTY 52:20
`undef BW_LVL_COUNT
`define BW_LVL_COUNT 68:53
`undef BW_LVL_HEAD
`define BW_LVL_HEAD 71:69
`undef BW_LVL_TAIL
`define BW_LVL_TAIL 74:72
`undef BW_LVL_IO
`define BW_LVL_IO 75

// Special queue and side totals entry
`undef BW_AGG_Q_W
`define BW_AGG_Q_W 55
`undef BW_AGG_Q_HEAD
`define BW_AGG_Q_HEAD 2:0
`undef BW_AGG_Q_TAIL
`define BW_AGG_Q_TAIL 5:3
`undef BW_AGG_Q_COUNT
`define BW_AGG_Q_COUNT 21:6
`undef BW_AGG_Q_TOTAL
`define BW_AGG_Q_TOTAL 54:22
`undef BW_AGG_ENTRY_W
`define BW_AGG_ENTRY_W 231
`undef BW_AGG_MARKET
`define BW_AGG_MARKET 54:0
`undef BW_AGG_THROUGH
`define BW_AGG_THROUGH 109:55
`undef BW_AGG_OUTSIDE
`define BW_AGG_OUTSIDE 164:110
`undef BW_AGG_INBAND
`define BW_AGG_INBAND 197:165
`undef BW_AGG_IO
`define BW_AGG_IO 230:198
