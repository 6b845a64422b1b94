// Scan side totals

`include "bw_defs.vh"

module bw_unx_totals (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       agg_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the totals of the entries count here
    input  wire [`BW_AGG_ENTRY_W-1:0] agg_buy_entry,
    input  wire [`BW_AGG_ENTRY_W-1:0] agg_sell_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [      `BW_SUM_W-1:0] demand,
    input  wire [      `BW_SUM_W-1:0] supply,
    output wire [      `BW_SUM_W-1:0] buy_const,
    output wire [      `BW_SUM_W-1:0] sell_const,
    output wire [      `BW_SUM_W-1:0] io_buy_total,
    output wire [      `BW_SUM_W-1:0] book_abs,
    output wire                       book_sell
);

  localparam integer SUM_W = `BW_SUM_W;
  localparam integer HALF = SUM_W / 2;

  reg                    totals_lo_valid_reg;
  reg  [       HALF+1:0] buy_total_lo_reg;
  reg  [         HALF:0] sell_total_lo_reg;
  reg  [       HALF-1:0] buy_market_hi_reg;
  reg  [       HALF-1:0] buy_through_hi_reg;
  reg  [       HALF-1:0] buy_inband_hi_reg;
  reg  [       HALF-1:0] sell_market_hi_reg;
  reg  [       HALF-1:0] sell_through_hi_reg;
  reg  [      SUM_W-1:0] buy_const_reg;
  reg  [      SUM_W-1:0] sell_const_reg;
  reg  [      SUM_W-1:0] io_buy_total_reg;
  reg  [         HALF:0] excess_lo_reg;
  reg  [         HALF:0] shortfall_lo_reg;
  reg  [      SUM_W-1:0] book_abs_reg;
  reg                    book_sell_reg;

  // Add the unconditional totals in two halves
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the total of each queue counts
  wire [`BW_AGG_Q_W-1:0] buy_market = agg_buy_entry[`BW_AGG_MARKET];
  wire [`BW_AGG_Q_W-1:0] buy_through = agg_buy_entry[`BW_AGG_THROUGH];
  wire [`BW_AGG_Q_W-1:0] sell_market = agg_sell_entry[`BW_AGG_MARKET];
  wire [`BW_AGG_Q_W-1:0] sell_through = agg_sell_entry[`BW_AGG_THROUGH];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      SUM_W-1:0] buy_inband = agg_buy_entry[`BW_AGG_INBAND];
  wire [      SUM_W-1:0] buy_market_total = buy_market[`BW_AGG_Q_TOTAL];
  wire [      SUM_W-1:0] buy_through_total = buy_through[`BW_AGG_Q_TOTAL];
  wire [      SUM_W-1:0] sell_market_total = sell_market[`BW_AGG_Q_TOTAL];
  wire [      SUM_W-1:0] sell_through_total = sell_through[`BW_AGG_Q_TOTAL];

  always @(posedge clk) begin
    if (!rst_n) totals_lo_valid_reg <= 1'b0;
    else totals_lo_valid_reg <= agg_valid;
  end

  always @(posedge clk) begin
    if (agg_valid) begin
      buy_total_lo_reg <= {2'b00, buy_market_total[HALF-1:0]} + {2'b00, buy_through_total[HALF-1:0]} +
          {2'b00, buy_inband[HALF-1:0]};
      sell_total_lo_reg <= {1'b0, sell_market_total[HALF-1:0]} + {1'b0, sell_through_total[HALF-1:0]};
      buy_market_hi_reg <= buy_market_total[SUM_W-1:HALF];
      buy_through_hi_reg <= buy_through_total[SUM_W-1:HALF];
      buy_inband_hi_reg <= buy_inband[SUM_W-1:HALF];
      sell_market_hi_reg <= sell_market_total[SUM_W-1:HALF];
      sell_through_hi_reg <= sell_through_total[SUM_W-1:HALF];
      io_buy_total_reg <= agg_buy_entry[`BW_AGG_IO];
    end
    if (totals_lo_valid_reg) begin
      buy_const_reg <= {
        buy_market_hi_reg + buy_through_hi_reg + buy_inband_hi_reg + {{(HALF - 2) {1'b0}}, buy_total_lo_reg[HALF+1:HALF]},
        buy_total_lo_reg[HALF-1:0]
      };
      sell_const_reg <= {
        sell_market_hi_reg + sell_through_hi_reg + {{(HALF - 1) {1'b0}}, sell_total_lo_reg[HALF]},
        sell_total_lo_reg[HALF-1:0]
      };
    end
  end

  // Form the whole book's imbalance for an indicative, D minus S, while the scan runs
  always @(posedge clk) begin
    excess_lo_reg <= {1'b0, demand[HALF-1:0]} - {1'b0, supply[HALF-1:0]};
    shortfall_lo_reg <= {1'b0, supply[HALF-1:0]} - {1'b0, demand[HALF-1:0]};
    book_sell_reg <= supply > demand;
    book_abs_reg <= book_sell_reg ?
        {supply[SUM_W-1:HALF] - demand[SUM_W-1:HALF] - {{(HALF - 1) {1'b0}}, shortfall_lo_reg[HALF]},
         shortfall_lo_reg[HALF-1:0]} :
        {demand[SUM_W-1:HALF] - supply[SUM_W-1:HALF] - {{(HALF - 1) {1'b0}}, excess_lo_reg[HALF]},
         excess_lo_reg[HALF-1:0]};
  end

  assign buy_const = buy_const_reg;
  assign sell_const = sell_const_reg;
  assign io_buy_total = io_buy_total_reg;
  assign book_abs = book_abs_reg;
  assign book_sell = book_sell_reg;

endmodule
