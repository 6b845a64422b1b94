// Beyond-band test

`include "bw_defs.vh"

module bw_unx_beyond (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       clear,
    input  wire                       agg_valid,
    // The IO totals take no part in the test
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`BW_AGG_ENTRY_W-1:0] agg_buy_entry,
    input  wire [`BW_AGG_ENTRY_W-1:0] agg_sell_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       ready,
    output wire                       high_test,
    output wire                       low_test,
    output wire                       zero_high,
    output wire                       zero_low,
    output wire [      `BW_SUM_W-1:0] demand,
    output wire [      `BW_SUM_W-1:0] supply
);

  localparam integer SUM_W = `BW_SUM_W;
  localparam integer HALF = SUM_W / 2;
  localparam integer STAGES = 3;

  // Queue fields of both sides; heads and tails play no part in the test
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BW_AGG_Q_W-1:0] buy_market = agg_buy_entry[`BW_AGG_MARKET];
  wire [`BW_AGG_Q_W-1:0] buy_through = agg_buy_entry[`BW_AGG_THROUGH];
  wire [`BW_AGG_Q_W-1:0] buy_outside = agg_buy_entry[`BW_AGG_OUTSIDE];
  wire [`BW_AGG_Q_W-1:0] sell_market = agg_sell_entry[`BW_AGG_MARKET];
  wire [`BW_AGG_Q_W-1:0] sell_through = agg_sell_entry[`BW_AGG_THROUGH];
  wire [`BW_AGG_Q_W-1:0] sell_outside = agg_sell_entry[`BW_AGG_OUTSIDE];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SUM_W-1:0] buy_market_total = buy_market[`BW_AGG_Q_TOTAL];
  wire [SUM_W-1:0] buy_through_total = buy_through[`BW_AGG_Q_TOTAL];
  wire [SUM_W-1:0] buy_inband = agg_buy_entry[`BW_AGG_INBAND];
  wire [SUM_W-1:0] sell_market_total = sell_market[`BW_AGG_Q_TOTAL];
  wire [SUM_W-1:0] sell_through_total = sell_through[`BW_AGG_Q_TOTAL];
  wire [SUM_W-1:0] sell_inband = agg_sell_entry[`BW_AGG_INBAND];

  reg [STAGES-1:0] valid_reg;
  reg ready_reg;

  // Stage 1: low halves and order counts
  reg [HALF+1:0] demand_lo_reg;
  reg [HALF+1:0] supply_lo_reg;
  reg [HALF:0] buy_fixed_lo_reg;
  reg [HALF:0] sell_fixed_lo_reg;
  reg [HALF-1:0] buy_market_hi_reg;
  reg [HALF-1:0] buy_through_hi_reg;
  reg [HALF-1:0] buy_inband_hi_reg;
  reg [HALF-1:0] sell_market_hi_reg;
  reg [HALF-1:0] sell_through_hi_reg;
  reg [HALF-1:0] sell_inband_hi_reg;
  reg buy_through_any_reg;
  reg sell_through_any_reg;
  reg buy_fixed_any_reg;
  reg sell_fixed_any_reg;
  reg buy_outside_any_reg;
  reg sell_outside_any_reg;

  // Stage 2: whole totals
  reg [SUM_W-1:0] demand_reg;
  reg [SUM_W-1:0] supply_reg;
  reg [SUM_W-1:0] buy_fixed_reg;
  reg [SUM_W-1:0] sell_fixed_reg;

  // Stage 3: compare by halves
  reg buy_hi_gt_reg;
  reg buy_hi_eq_reg;
  reg buy_lo_ge_reg;
  reg sell_hi_gt_reg;
  reg sell_hi_eq_reg;
  reg sell_lo_ge_reg;
  reg demand_zero_reg;
  reg supply_zero_reg;

  // Stage 4: the four tests
  reg high_test_reg;
  reg low_test_reg;
  reg zero_high_reg;
  reg zero_low_reg;

  // Track the job's totals through the stages and hold the result until the next job
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_reg <= {STAGES{1'b0}};
      ready_reg <= 1'b0;
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], agg_valid};
      if (valid_reg[STAGES-1]) ready_reg <= 1'b1;
    end
  end

  // Add the low halves and note which queues hold orders
  always @(posedge clk) begin
    if (agg_valid) begin
      demand_lo_reg <= {2'b00, buy_market_total[HALF-1:0]} + {2'b00, buy_through_total[HALF-1:0]} +
          {2'b00, buy_inband[HALF-1:0]};
      supply_lo_reg <= {2'b00, sell_market_total[HALF-1:0]} + {2'b00, sell_through_total[HALF-1:0]} +
          {2'b00, sell_inband[HALF-1:0]};
      buy_fixed_lo_reg <= {1'b0, buy_market_total[HALF-1:0]} + {1'b0, buy_through_total[HALF-1:0]};
      sell_fixed_lo_reg <= {1'b0, sell_market_total[HALF-1:0]} + {1'b0, sell_through_total[HALF-1:0]};
      buy_market_hi_reg <= buy_market_total[SUM_W-1:HALF];
      buy_through_hi_reg <= buy_through_total[SUM_W-1:HALF];
      buy_inband_hi_reg <= buy_inband[SUM_W-1:HALF];
      sell_market_hi_reg <= sell_market_total[SUM_W-1:HALF];
      sell_through_hi_reg <= sell_through_total[SUM_W-1:HALF];
      sell_inband_hi_reg <= sell_inband[SUM_W-1:HALF];
      buy_through_any_reg <= buy_through[`BW_AGG_Q_COUNT] != 0;
      sell_through_any_reg <= sell_through[`BW_AGG_Q_COUNT] != 0;
      buy_fixed_any_reg <= (buy_market[`BW_AGG_Q_COUNT] != 0) || (buy_through[`BW_AGG_Q_COUNT] != 0);
      sell_fixed_any_reg <= (sell_market[`BW_AGG_Q_COUNT] != 0) || (sell_through[`BW_AGG_Q_COUNT] != 0);
      buy_outside_any_reg <= buy_outside[`BW_AGG_Q_COUNT] != 0;
      sell_outside_any_reg <= sell_outside[`BW_AGG_Q_COUNT] != 0;
    end
  end

  // Add the high halves with the carries
  always @(posedge clk) begin
    if (valid_reg[0]) begin
      demand_reg <= {
        buy_market_hi_reg + buy_through_hi_reg + buy_inband_hi_reg + {{(HALF - 2) {1'b0}}, demand_lo_reg[HALF+1:HALF]},
        demand_lo_reg[HALF-1:0]
      };
      supply_reg <= {
        sell_market_hi_reg + sell_through_hi_reg + sell_inband_hi_reg +
            {{(HALF - 2) {1'b0}}, supply_lo_reg[HALF+1:HALF]},
        supply_lo_reg[HALF-1:0]
      };
      buy_fixed_reg <= {
        buy_market_hi_reg + buy_through_hi_reg + {{(HALF - 1) {1'b0}}, buy_fixed_lo_reg[HALF]},
        buy_fixed_lo_reg[HALF-1:0]
      };
      sell_fixed_reg <= {
        sell_market_hi_reg + sell_through_hi_reg + {{(HALF - 1) {1'b0}}, sell_fixed_lo_reg[HALF]},
        sell_fixed_lo_reg[HALF-1:0]
      };
    end
  end

  // Compare each side's market and through total with the whole other side
  always @(posedge clk) begin
    if (valid_reg[1]) begin
      buy_hi_gt_reg   <= buy_fixed_reg[SUM_W-1:HALF] > supply_reg[SUM_W-1:HALF];
      buy_hi_eq_reg   <= buy_fixed_reg[SUM_W-1:HALF] == supply_reg[SUM_W-1:HALF];
      buy_lo_ge_reg   <= buy_fixed_reg[HALF-1:0] >= supply_reg[HALF-1:0];
      sell_hi_gt_reg  <= sell_fixed_reg[SUM_W-1:HALF] > demand_reg[SUM_W-1:HALF];
      sell_hi_eq_reg  <= sell_fixed_reg[SUM_W-1:HALF] == demand_reg[SUM_W-1:HALF];
      sell_lo_ge_reg  <= sell_fixed_reg[HALF-1:0] >= demand_reg[HALF-1:0];
      demand_zero_reg <= demand_reg == {SUM_W{1'b0}};
      supply_zero_reg <= supply_reg == {SUM_W{1'b0}};
    end
  end

  // Form the tests; the winner's volume and surplus sign complete the first two
  always @(posedge clk) begin
    if (valid_reg[2]) begin
      high_test_reg <= buy_through_any_reg && (buy_hi_gt_reg || (buy_hi_eq_reg && buy_lo_ge_reg));
      low_test_reg  <= sell_through_any_reg && (sell_hi_gt_reg || (sell_hi_eq_reg && sell_lo_ge_reg));
      zero_high_reg <= supply_zero_reg && buy_fixed_any_reg && sell_outside_any_reg;
      zero_low_reg <= demand_zero_reg && sell_fixed_any_reg && buy_outside_any_reg;
    end
  end

  assign ready     = ready_reg;
  assign high_test = high_test_reg;
  assign low_test  = low_test_reg;
  assign zero_high = zero_high_reg;
  assign zero_low  = zero_low_reg;
  assign demand    = demand_reg;
  assign supply    = supply_reg;

endmodule
