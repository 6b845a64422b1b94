// Special queue of an order in its side's totals entry

`include "bw_defs.vh"

module bw_ost_queue (
    input  wire [`BW_AGG_ENTRY_W-1:0] totals,
    input  wire                       otype,
    input  wire [    `BW_PLACE_W-1:0] place,
    input  wire                       io,
    input  wire [    `BW_AGG_Q_W-1:0] queue_in,
    input  wire [      `BW_SUM_W-1:0] inband_in,
    output wire [      `BW_SUM_W-1:0] inband,
    output wire                       in_band,
    output reg  [    `BW_AGG_Q_W-1:0] queue,
    output reg  [`BW_AGG_ENTRY_W-1:0] totals_next
);

  localparam [1:0] KIND_LEVEL = 2'd0;
  localparam [1:0] KIND_MARKET = 2'd1;
  localparam [1:0] KIND_THROUGH = 2'd2;
  localparam [1:0] KIND_OUTSIDE = 2'd3;

  reg [1:0] kind;

  // Market orders go to the market queue whatever their place
  always @(*) begin
    if ((otype == `BW_OTYPE_MARKET) || (place == `BW_PLACE_MARKET)) kind = KIND_MARKET;
    else if (place == `BW_PLACE_IN_BAND) kind = KIND_LEVEL;
    else if (place == `BW_PLACE_THROUGH) kind = KIND_THROUGH;
    else kind = KIND_OUTSIDE;
  end

  assign in_band = (kind == KIND_LEVEL);

  // IO orders rest only in band, and their quantity stays out of the in-band total
  assign inband  = io ? totals[`BW_AGG_IO] : totals[`BW_AGG_INBAND];

  // Select the queue record, and place the new one with the in-band total
  always @(*) begin
    case (kind)
      KIND_THROUGH: queue = totals[`BW_AGG_THROUGH];
      KIND_OUTSIDE: queue = totals[`BW_AGG_OUTSIDE];
      default: queue = totals[`BW_AGG_MARKET];
    endcase
    totals_next = totals;
    if (io) totals_next[`BW_AGG_IO] = inband_in;
    else totals_next[`BW_AGG_INBAND] = inband_in;
    case (kind)
      KIND_MARKET: totals_next[`BW_AGG_MARKET] = queue_in;
      KIND_THROUGH: totals_next[`BW_AGG_THROUGH] = queue_in;
      KIND_OUTSIDE: totals_next[`BW_AGG_OUTSIDE] = queue_in;
      default: totals_next[`BW_AGG_MARKET] = totals[`BW_AGG_MARKET];
    endcase
  end

endmodule
