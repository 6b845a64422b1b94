// Scan row walk step

`include "bw_defs.vh"

module bw_unx_rows (
    input  wire [`BW_BAND_ROWS-1:0] sum_buy,
    input  wire [`BW_BAND_ROWS-1:0] sum_sell,
    input  wire [`BW_BAND_ROWS-1:0] sum_buy_io,
    input  wire [`BW_BAND_ROWS-1:0] sum_sell_io,
    output wire [`BW_BAND_ROWS-1:0] band_rows,
    input  wire [`BW_BAND_ROWS-1:0] rows_left,
    output wire [    `BW_ROW_W-1:0] next_row,
    output wire [`BW_BAND_ROWS-1:0] rows_rest
);

  localparam integer ROWS = `BW_BAND_ROWS;
  localparam integer INDEX_W = $clog2(`BW_WORD_BITS);
  localparam [`BW_TICK_W-1:0] REF_INDEX = `BW_REF_INDEX;
  localparam [`BW_ROW_W-1:0] REF_ROW = REF_INDEX[`BW_TICK_W-1:INDEX_W];

  integer shift;
  integer row_number;
  reg [ROWS-1:0] above;
  reg [`BW_ROW_W-1:0] index;

  // Mark every row above the lowest one left
  always @(*) begin
    above = rows_left;
    for (shift = 1; shift < ROWS; shift = shift * 2) above = above | (above << shift);
    above = above << 1;
  end

  // Encode the lowest row left
  wire [ROWS-1:0] lowest = rows_left & ~above;
  always @(*) begin
    index = {`BW_ROW_W{1'b0}};
    for (row_number = 0; row_number < ROWS; row_number = row_number + 1)
    if (lowest[row_number]) index = index | row_number[`BW_ROW_W-1:0];
  end

  // Start from the summaries of all four planes and the reference row
  assign band_rows = sum_buy | sum_sell | sum_buy_io | sum_sell_io | ({{(ROWS - 1) {1'b0}}, 1'b1} << REF_ROW);
  assign next_row = index;
  assign rows_rest = rows_left & above;

endmodule
