// Scan demand, supply, volume and surplus

`include "bw_defs.vh"

module bw_unx_eval (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    clear,
    input  wire [   `BW_SUM_W-1:0] buy_const,
    input  wire [   `BW_SUM_W-1:0] sell_const,
    input  wire [   `BW_SUM_W-1:0] io_buy_total,
    input  wire                    in_valid,
    input  wire                    in_cand,
    input  wire                    in_last,
    input  wire [  `BW_TICK_W-1:0] in_tick,
    input  wire                    in_buy_found,
    input  wire [   `BW_SUM_W-1:0] in_buy_qty,
    input  wire [`BW_HANDLE_W-1:0] in_buy_head,
    input  wire                    in_sell_found,
    input  wire [   `BW_SUM_W-1:0] in_sell_qty,
    input  wire [`BW_HANDLE_W-1:0] in_sell_head,
    input  wire                    in_buy_io_found,
    input  wire [   `BW_SUM_W-1:0] in_buy_io_qty,
    input  wire                    in_sell_io_found,
    input  wire [   `BW_SUM_W-1:0] in_sell_io_qty,
    output wire                    out_valid,
    output wire                    out_cand,
    output wire                    out_last,
    output wire [  `BW_TICK_W-1:0] out_tick,
    output wire [`BW_HANDLE_W-1:0] out_head,
    output wire [   `BW_SUM_W-1:0] out_volume,
    output wire [   `BW_SUM_W-1:0] out_abs_surplus,
    output wire                    out_buy_surplus,
    output wire                    out_sell_surplus,
    output wire [   `BW_SUM_W-1:0] out_extra,
    output wire                    out_covered
);

  localparam integer SUM_W = `BW_SUM_W;
  localparam integer HALF = SUM_W / 2;
  localparam integer STAGES = 8;
  localparam integer IO_DELAY = 2;

  // Token tags through every stage
  reg valid_reg[0:STAGES-1];
  reg cand_reg[0:STAGES-1];
  reg last_reg[0:STAGES-1];
  reg [`BW_TICK_W-1:0] tick_reg[0:STAGES-1];
  reg [`BW_HANDLE_W-1:0] head_reg[0:STAGES-1];

  // Stage 0: registered level response
  reg [SUM_W-1:0] buy_qty_reg;
  reg [SUM_W-1:0] sell_qty_reg;

  // Stage 1: low halves of the running sums
  reg [HALF-1:0] buy_acc_lo_reg;
  reg [HALF-1:0] sell_acc_lo_reg;
  reg [HALF-1:0] below_lo_reg;
  reg [HALF-1:0] cum_lo_reg;
  reg buy_carry_reg;
  reg sell_carry_reg;
  reg [HALF-1:0] buy_qty_hi_reg;
  reg [HALF-1:0] sell_qty_hi_reg;

  // Stage 2: high halves of the running sums
  reg [HALF-1:0] buy_acc_hi_reg;
  reg [HALF-1:0] sell_acc_hi_reg;
  reg [SUM_W-1:0] below_reg;
  reg [SUM_W-1:0] cum_reg;

  // Stages 3 and 4: demand and supply
  reg [HALF-1:0] demand_lo_reg;
  reg demand_borrow_reg;
  reg [HALF-1:0] supply_lo_reg;
  reg supply_carry_reg;
  reg [HALF-1:0] below_hi_reg;
  reg [HALF-1:0] cum_hi_reg;
  reg [SUM_W-1:0] demand_reg;
  reg [SUM_W-1:0] supply_reg;

  // Stages 5 and 6: both differences
  reg [HALF-1:0] excess_lo_reg;
  reg excess_borrow_reg;
  reg [HALF-1:0] shortfall_lo_reg;
  reg shortfall_borrow_reg;
  reg [SUM_W-1:0] demand5_reg;
  reg [SUM_W-1:0] supply5_reg;
  reg [SUM_W-1:0] excess_reg;
  reg [SUM_W-1:0] shortfall_reg;
  reg short_reg;
  reg [SUM_W-1:0] demand6_reg;
  reg [SUM_W-1:0] supply6_reg;

  // Stage 7: volume and surplus
  reg [SUM_W-1:0] volume_reg;
  reg [SUM_W-1:0] abs_reg;
  reg buy_surplus_reg;
  reg sell_surplus_reg;

  // IO buys and sells, summed beside the regular sides from stage 0 to stage 4 and held to stage 6
  reg [SUM_W-1:0] io_buy_qty_reg;
  reg [SUM_W-1:0] io_sell_qty_reg;
  reg [HALF-1:0] io_buy_acc_lo_reg;
  reg [HALF-1:0] io_sell_acc_lo_reg;
  reg [HALF-1:0] io_below_lo_reg;
  reg [HALF-1:0] io_cum_lo_reg;
  reg io_buy_carry_reg;
  reg io_sell_carry_reg;
  reg [HALF-1:0] io_buy_qty_hi_reg;
  reg [HALF-1:0] io_sell_qty_hi_reg;
  reg [HALF-1:0] io_buy_acc_hi_reg;
  reg [HALF-1:0] io_sell_acc_hi_reg;
  reg [SUM_W-1:0] io_below_reg;
  reg [SUM_W-1:0] io_cum_reg;
  reg [HALF-1:0] io_demand_lo_reg;
  reg io_demand_borrow_reg;
  reg [HALF-1:0] io_below_hi_reg;
  reg [SUM_W-1:0] io_cum3_reg;
  reg [SUM_W-1:0] io_demand_reg[0:IO_DELAY];
  reg [SUM_W-1:0] io_supply_reg[0:IO_DELAY];

  // Stage 7: the extra volume that the IO side opposite the surplus could add here
  reg [SUM_W-1:0] extra_reg;
  reg covered_reg;

  wire [HALF:0] buy_lo_sum = {1'b0, buy_acc_lo_reg} + {1'b0, buy_qty_reg[HALF-1:0]};
  wire [HALF:0] sell_lo_sum = {1'b0, sell_acc_lo_reg} + {1'b0, sell_qty_reg[HALF-1:0]};
  wire [        HALF-1:0] buy_hi_sum = buy_acc_hi_reg + buy_qty_hi_reg + {{(HALF - 1) {1'b0}}, buy_carry_reg};
  wire [        HALF-1:0] sell_hi_sum = sell_acc_hi_reg + sell_qty_hi_reg + {{(HALF - 1) {1'b0}}, sell_carry_reg};
  wire [HALF:0] demand_lo = {1'b0, buy_const[HALF-1:0]} - {1'b0, below_reg[HALF-1:0]};
  wire [HALF:0] supply_lo = {1'b0, sell_const[HALF-1:0]} + {1'b0, cum_reg[HALF-1:0]};
  wire [        HALF-1:0] demand_hi =
      buy_const[SUM_W-1:HALF] - below_hi_reg - {{(HALF - 1) {1'b0}}, demand_borrow_reg};
  wire [        HALF-1:0] supply_hi =
      sell_const[SUM_W-1:HALF] + cum_hi_reg + {{(HALF - 1) {1'b0}}, supply_carry_reg};
  wire [HALF:0] excess_lo = {1'b0, demand_reg[HALF-1:0]} - {1'b0, supply_reg[HALF-1:0]};
  wire [HALF:0] shortfall_lo = {1'b0, supply_reg[HALF-1:0]} - {1'b0, demand_reg[HALF-1:0]};
  wire [          HALF:0] excess_hi =
      {1'b0, demand5_reg[SUM_W-1:HALF]} - {1'b0, supply5_reg[SUM_W-1:HALF]} - {{HALF{1'b0}}, excess_borrow_reg};
  wire [        HALF-1:0] shortfall_hi =
      supply5_reg[SUM_W-1:HALF] - demand5_reg[SUM_W-1:HALF] - {{(HALF - 1) {1'b0}}, shortfall_borrow_reg};
  wire [HALF:0] io_buy_lo_sum = {1'b0, io_buy_acc_lo_reg} + {1'b0, io_buy_qty_reg[HALF-1:0]};
  wire [HALF:0] io_sell_lo_sum = {1'b0, io_sell_acc_lo_reg} + {1'b0, io_sell_qty_reg[HALF-1:0]};
  wire [        HALF-1:0] io_buy_hi_sum =
      io_buy_acc_hi_reg + io_buy_qty_hi_reg + {{(HALF - 1) {1'b0}}, io_buy_carry_reg};
  wire [        HALF-1:0] io_sell_hi_sum =
      io_sell_acc_hi_reg + io_sell_qty_hi_reg + {{(HALF - 1) {1'b0}}, io_sell_carry_reg};
  wire [HALF:0] io_demand_lo = {1'b0, io_buy_total[HALF-1:0]} - {1'b0, io_below_reg[HALF-1:0]};
  wire [        HALF-1:0] io_demand_hi =
      io_buy_total[SUM_W-1:HALF] - io_below_hi_reg - {{(HALF - 1) {1'b0}}, io_demand_borrow_reg};
  wire [SUM_W-1:0] abs6 = short_reg ? shortfall_reg : excess_reg;
  wire [SUM_W-1:0] io_opposite = short_reg ? io_demand_reg[IO_DELAY] : io_supply_reg[IO_DELAY];
  wire io_hi_lt = io_opposite[SUM_W-1:HALF] < abs6[SUM_W-1:HALF];
  wire io_hi_eq = io_opposite[SUM_W-1:HALF] == abs6[SUM_W-1:HALF];
  wire io_lo_lt = io_opposite[HALF-1:0] < abs6[HALF-1:0];
  wire io_less = io_hi_lt || (io_hi_eq && io_lo_lt);

  // Move the tags
  integer stage;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < STAGES; stage = stage + 1) begin
        valid_reg[stage] <= 1'b0;
        cand_reg[stage]  <= 1'b0;
        last_reg[stage]  <= 1'b0;
      end
    end else begin
      valid_reg[0] <= in_valid;
      cand_reg[0]  <= in_cand;
      last_reg[0]  <= in_last;
      for (stage = 1; stage < STAGES; stage = stage + 1) begin
        valid_reg[stage] <= valid_reg[stage-1];
        cand_reg[stage]  <= cand_reg[stage-1];
        last_reg[stage]  <= last_reg[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    tick_reg[0] <= in_tick;
    head_reg[0] <= in_buy_found ? in_buy_head : in_sell_head;
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      tick_reg[stage] <= tick_reg[stage-1];
      head_reg[stage] <= head_reg[stage-1];
    end
  end

  // Register the level quantities, zero where no level exists
  always @(posedge clk) begin
    buy_qty_reg  <= (in_cand && in_buy_found) ? in_buy_qty : {SUM_W{1'b0}};
    sell_qty_reg <= (in_cand && in_sell_found) ? in_sell_qty : {SUM_W{1'b0}};
  end

  // Accumulate both sides, low half first and the high half one stage later
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      buy_acc_lo_reg  <= {HALF{1'b0}};
      sell_acc_lo_reg <= {HALF{1'b0}};
      buy_acc_hi_reg  <= {HALF{1'b0}};
      sell_acc_hi_reg <= {HALF{1'b0}};
    end else begin
      if (valid_reg[0]) begin
        buy_acc_lo_reg  <= buy_lo_sum[HALF-1:0];
        sell_acc_lo_reg <= sell_lo_sum[HALF-1:0];
      end
      if (valid_reg[1]) begin
        buy_acc_hi_reg  <= buy_hi_sum;
        sell_acc_hi_reg <= sell_hi_sum;
      end
    end
  end

  always @(posedge clk) begin
    below_lo_reg    <= buy_acc_lo_reg;
    cum_lo_reg      <= sell_lo_sum[HALF-1:0];
    buy_carry_reg   <= valid_reg[0] && buy_lo_sum[HALF];
    sell_carry_reg  <= valid_reg[0] && sell_lo_sum[HALF];
    buy_qty_hi_reg  <= valid_reg[0] ? buy_qty_reg[SUM_W-1:HALF] : {HALF{1'b0}};
    sell_qty_hi_reg <= valid_reg[0] ? sell_qty_reg[SUM_W-1:HALF] : {HALF{1'b0}};

    below_reg       <= {buy_acc_hi_reg, below_lo_reg};
    cum_reg         <= {sell_hi_sum, cum_lo_reg};
  end

  // Form demand from the buys below the candidate and supply from the sells up to it
  always @(posedge clk) begin
    demand_lo_reg     <= demand_lo[HALF-1:0];
    demand_borrow_reg <= demand_lo[HALF];
    supply_lo_reg     <= supply_lo[HALF-1:0];
    supply_carry_reg  <= supply_lo[HALF];
    below_hi_reg      <= below_reg[SUM_W-1:HALF];
    cum_hi_reg        <= cum_reg[SUM_W-1:HALF];

    demand_reg        <= {demand_hi, demand_lo_reg};
    supply_reg        <= {supply_hi, supply_lo_reg};
  end

  // Subtract both ways so that neither needs a negation
  always @(posedge clk) begin
    excess_lo_reg        <= excess_lo[HALF-1:0];
    excess_borrow_reg    <= excess_lo[HALF];
    shortfall_lo_reg     <= shortfall_lo[HALF-1:0];
    shortfall_borrow_reg <= shortfall_lo[HALF];
    demand5_reg          <= demand_reg;
    supply5_reg          <= supply_reg;

    excess_reg           <= {excess_hi[HALF-1:0], excess_lo_reg};
    shortfall_reg        <= {shortfall_hi, shortfall_lo_reg};
    short_reg            <= excess_hi[HALF];
    demand6_reg          <= demand5_reg;
    supply6_reg          <= supply5_reg;
  end

  // Pick the smaller side and the magnitude of the surplus, and cap the IO side opposite it by the
  // surplus. A buy surplus meets the IO sells at the band index and below, a sell surplus the IO buys
  // at it and above, and a zero surplus takes nothing.
  always @(posedge clk) begin
    volume_reg       <= short_reg ? demand6_reg : supply6_reg;
    abs_reg          <= abs6;
    extra_reg        <= io_less ? io_opposite : abs6;
    covered_reg      <= !io_less;
    buy_surplus_reg  <= !short_reg && (excess_reg != {SUM_W{1'b0}});
    sell_surplus_reg <= short_reg;
  end

  // Register the IO quantities, zero where no IO level exists
  always @(posedge clk) begin
    io_buy_qty_reg  <= in_buy_io_found ? in_buy_io_qty : {SUM_W{1'b0}};
    io_sell_qty_reg <= in_sell_io_found ? in_sell_io_qty : {SUM_W{1'b0}};
  end

  // Accumulate the IO sides in halves as the regular ones, on every band index read
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      io_buy_acc_lo_reg  <= {HALF{1'b0}};
      io_sell_acc_lo_reg <= {HALF{1'b0}};
      io_buy_acc_hi_reg  <= {HALF{1'b0}};
      io_sell_acc_hi_reg <= {HALF{1'b0}};
    end else begin
      if (valid_reg[0]) begin
        io_buy_acc_lo_reg  <= io_buy_lo_sum[HALF-1:0];
        io_sell_acc_lo_reg <= io_sell_lo_sum[HALF-1:0];
      end
      if (valid_reg[1]) begin
        io_buy_acc_hi_reg  <= io_buy_hi_sum;
        io_sell_acc_hi_reg <= io_sell_hi_sum;
      end
    end
  end

  always @(posedge clk) begin
    io_below_lo_reg    <= io_buy_acc_lo_reg;
    io_cum_lo_reg      <= io_sell_lo_sum[HALF-1:0];
    io_buy_carry_reg   <= valid_reg[0] && io_buy_lo_sum[HALF];
    io_sell_carry_reg  <= valid_reg[0] && io_sell_lo_sum[HALF];
    io_buy_qty_hi_reg  <= valid_reg[0] ? io_buy_qty_reg[SUM_W-1:HALF] : {HALF{1'b0}};
    io_sell_qty_hi_reg <= valid_reg[0] ? io_sell_qty_reg[SUM_W-1:HALF] : {HALF{1'b0}};

    io_below_reg       <= {io_buy_acc_hi_reg, io_below_lo_reg};
    io_cum_reg         <= {io_sell_hi_sum, io_cum_lo_reg};
  end

  // Form IO demand from the IO buys below the band index and IO supply from the IO sells up to it
  always @(posedge clk) begin
    io_demand_lo_reg     <= io_demand_lo[HALF-1:0];
    io_demand_borrow_reg <= io_demand_lo[HALF];
    io_below_hi_reg      <= io_below_reg[SUM_W-1:HALF];
    io_cum3_reg          <= io_cum_reg;

    io_demand_reg[0]     <= {io_demand_hi, io_demand_lo_reg};
    io_supply_reg[0]     <= io_cum3_reg;
    for (stage = 1; stage <= IO_DELAY; stage = stage + 1) begin
      io_demand_reg[stage] <= io_demand_reg[stage-1];
      io_supply_reg[stage] <= io_supply_reg[stage-1];
    end
  end

  assign out_valid        = valid_reg[STAGES-1];
  assign out_cand         = cand_reg[STAGES-1];
  assign out_last         = last_reg[STAGES-1];
  assign out_tick         = tick_reg[STAGES-1];
  assign out_head         = head_reg[STAGES-1];
  assign out_volume       = volume_reg;
  assign out_abs_surplus  = abs_reg;
  assign out_buy_surplus  = buy_surplus_reg;
  assign out_sell_surplus = sell_surplus_reg;
  assign out_extra        = extra_reg;
  assign out_covered      = covered_reg;

endmodule
