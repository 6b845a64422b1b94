// Scan equilibrium choice

`include "bw_defs.vh"

module bw_unx_pick (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    clear,
    input  wire                    in_valid,
    input  wire                    in_cand,
    input  wire                    in_last,
    input  wire [  `BW_TICK_W-1:0] in_tick,
    input  wire [`BW_HANDLE_W-1:0] in_head,
    input  wire [   `BW_SUM_W-1:0] in_volume,
    input  wire [   `BW_SUM_W-1:0] in_abs_surplus,
    input  wire                    in_buy_surplus,
    input  wire                    in_sell_surplus,
    input  wire [   `BW_SUM_W-1:0] in_extra,
    input  wire                    in_covered,
    output wire [   `BW_SUM_W-1:0] best_abs_surplus,
    output wire                    done,
    output wire [  `BW_TICK_W-1:0] done_tick,
    output wire [`BW_HANDLE_W-1:0] done_head,
    output wire [   `BW_SUM_W-1:0] done_volume,
    output wire                    done_buy_surplus,
    output wire                    done_sell_surplus,
    output wire [   `BW_SUM_W-1:0] done_extra,
    output wire                    done_covered,
    output wire [   `BW_SUM_W/2:0] done_volume_lo,
    output wire [   `BW_SUM_W/2:0] done_abs_lo
);

  localparam integer SUM_W = `BW_SUM_W;
  localparam integer HALF = SUM_W / 2;
  localparam [`BW_TICK_W-1:0] REF_INDEX = `BW_REF_INDEX;
  localparam integer LOW_W = HALF + 1;
  localparam integer FILL_W = 2 * LOW_W + SUM_W + 1;

  reg                     any_reg;
  reg  [       SUM_W-1:0] volume_reg;
  reg  [       SUM_W-1:0] abs_reg;
  reg                     any_buy_reg;
  reg                     any_sell_reg;
  reg  [  `BW_TICK_W-1:0] low_tick_reg;
  reg  [`BW_HANDLE_W-1:0] low_head_reg;
  reg  [  `BW_TICK_W-1:0] high_tick_reg;
  reg  [`BW_HANDLE_W-1:0] high_head_reg;
  reg                     below_valid_reg;
  reg  [  `BW_TICK_W-1:0] below_tick_reg;
  reg  [`BW_HANDLE_W-1:0] below_head_reg;
  reg                     above_valid_reg;
  reg  [  `BW_TICK_W-1:0] above_tick_reg;
  reg  [`BW_HANDLE_W-1:0] above_head_reg;
  reg  [             1:0] low_sign_reg;
  reg  [             1:0] high_sign_reg;
  reg  [             1:0] below_sign_reg;
  reg  [             1:0] above_sign_reg;
  reg                     final_reg;
  reg                     done_reg;
  reg  [  `BW_TICK_W-1:0] done_tick_reg;
  reg  [`BW_HANDLE_W-1:0] done_head_reg;
  reg  [       SUM_W-1:0] done_volume_reg;
  reg  [             1:0] done_sign_reg;
  reg  [      FILL_W-1:0] low_fill_reg;
  reg  [      FILL_W-1:0] high_fill_reg;
  reg  [      FILL_W-1:0] below_fill_reg;
  reg  [      FILL_W-1:0] above_fill_reg;
  reg  [      FILL_W-1:0] done_fill_reg;

  // Compare halves side by side instead of one long carry chain
  wire                    volume_hi_gt = in_volume[SUM_W-1:HALF] > volume_reg[SUM_W-1:HALF];
  wire                    volume_hi_eq = in_volume[SUM_W-1:HALF] == volume_reg[SUM_W-1:HALF];
  wire                    volume_lo_gt = in_volume[HALF-1:0] > volume_reg[HALF-1:0];
  wire                    volume_lo_eq = in_volume[HALF-1:0] == volume_reg[HALF-1:0];
  wire                    abs_hi_lt = in_abs_surplus[SUM_W-1:HALF] < abs_reg[SUM_W-1:HALF];
  wire                    abs_hi_eq = in_abs_surplus[SUM_W-1:HALF] == abs_reg[SUM_W-1:HALF];
  wire                    abs_lo_lt = in_abs_surplus[HALF-1:0] < abs_reg[HALF-1:0];
  wire                    abs_lo_eq = in_abs_surplus[HALF-1:0] == abs_reg[HALF-1:0];
  wire                    volume_gt = volume_hi_gt || (volume_hi_eq && volume_lo_gt);
  wire                    volume_eq = volume_hi_eq && volume_lo_eq;
  wire                    abs_lt = abs_hi_lt || (abs_hi_eq && abs_lo_lt);
  wire                    abs_eq = abs_hi_eq && abs_lo_eq;

  wire                    take = in_valid && in_cand;
  wire                    better = !any_reg || volume_gt || (volume_eq && abs_lt);
  wire                    tied = any_reg && volume_eq && abs_eq;
  wire                    in_below = in_tick < REF_INDEX;
  wire [             1:0] in_sign = {in_sell_surplus, in_buy_surplus};
  // Keep with each point the extra volume of the IO side opposite its surplus, and the low halves of
  // the volume with it and of the surplus without it
  wire [       LOW_W-1:0] in_volume_lo = {1'b0, in_volume[HALF-1:0]} + {1'b0, in_extra[HALF-1:0]};
  wire [       LOW_W-1:0] in_abs_lo = {1'b0, in_abs_surplus[HALF-1:0]} - {1'b0, in_extra[HALF-1:0]};
  wire [      FILL_W-1:0] in_fill = {in_abs_lo, in_volume_lo, in_covered, in_extra};

  // Keep the best candidates seen so far and the bounds of their tie
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      any_reg         <= 1'b0;
      volume_reg      <= {SUM_W{1'b0}};
      abs_reg         <= {SUM_W{1'b0}};
      any_buy_reg     <= 1'b0;
      any_sell_reg    <= 1'b0;
      below_valid_reg <= 1'b0;
      above_valid_reg <= 1'b0;
    end else if (take && better) begin
      any_reg         <= 1'b1;
      volume_reg      <= in_volume;
      abs_reg         <= in_abs_surplus;
      any_buy_reg     <= in_buy_surplus;
      any_sell_reg    <= in_sell_surplus;
      below_valid_reg <= in_below;
      above_valid_reg <= !in_below;
    end else if (take && tied) begin
      any_buy_reg  <= any_buy_reg || in_buy_surplus;
      any_sell_reg <= any_sell_reg || in_sell_surplus;
      if (in_below) below_valid_reg <= 1'b1;
      else above_valid_reg <= 1'b1;
    end
  end

  // Candidates arrive in ascending order, so the first of a tie is its lowest
  always @(posedge clk) begin
    if (take && better) begin
      low_tick_reg   <= in_tick;
      low_head_reg   <= in_head;
      low_sign_reg   <= in_sign;
      low_fill_reg   <= in_fill;
      high_tick_reg  <= in_tick;
      high_head_reg  <= in_head;
      high_sign_reg  <= in_sign;
      high_fill_reg  <= in_fill;
      below_tick_reg <= in_tick;
      below_head_reg <= in_head;
      below_sign_reg <= in_sign;
      below_fill_reg <= in_fill;
      above_tick_reg <= in_tick;
      above_head_reg <= in_head;
      above_sign_reg <= in_sign;
      above_fill_reg <= in_fill;
    end else if (take && tied) begin
      high_tick_reg <= in_tick;
      high_head_reg <= in_head;
      high_sign_reg <= in_sign;
      high_fill_reg <= in_fill;
      if (in_below) begin
        below_tick_reg <= in_tick;
        below_head_reg <= in_head;
        below_sign_reg <= in_sign;
        below_fill_reg <= in_fill;
      end else if (!above_valid_reg) begin
        above_tick_reg <= in_tick;
        above_head_reg <= in_head;
        above_sign_reg <= in_sign;
        above_fill_reg <= in_fill;
      end
    end
  end

  // Apply market pressure, then the distance to the reference
  wire all_buy = any_buy_reg && !any_sell_reg;
  wire all_sell = any_sell_reg && !any_buy_reg;
  wire [`BW_TICK_W-1:0] above_distance = above_tick_reg - REF_INDEX;
  wire [`BW_TICK_W-1:0] below_distance = REF_INDEX - below_tick_reg;
  wire take_above = above_valid_reg && (!below_valid_reg || (above_distance <= below_distance));

  always @(posedge clk) begin
    if (!rst_n) begin
      final_reg <= 1'b0;
      done_reg  <= 1'b0;
    end else begin
      final_reg <= in_valid && in_last;
      done_reg  <= final_reg;
    end
  end

  always @(posedge clk) begin
    if (final_reg) begin
      done_volume_reg <= volume_reg;
      if (all_buy) begin
        done_tick_reg <= high_tick_reg;
        done_head_reg <= high_head_reg;
        done_sign_reg <= high_sign_reg;
        done_fill_reg <= high_fill_reg;
      end else if (all_sell) begin
        done_tick_reg <= low_tick_reg;
        done_head_reg <= low_head_reg;
        done_sign_reg <= low_sign_reg;
        done_fill_reg <= low_fill_reg;
      end else if (take_above) begin
        done_tick_reg <= above_tick_reg;
        done_head_reg <= above_head_reg;
        done_sign_reg <= above_sign_reg;
        done_fill_reg <= above_fill_reg;
      end else begin
        done_tick_reg <= below_tick_reg;
        done_head_reg <= below_head_reg;
        done_sign_reg <= below_sign_reg;
        done_fill_reg <= below_fill_reg;
      end
    end
  end

  assign best_abs_surplus  = abs_reg;
  assign done              = done_reg;
  assign done_tick         = done_tick_reg;
  assign done_head         = done_head_reg;
  assign done_volume       = done_volume_reg;
  assign done_buy_surplus  = done_sign_reg[0];
  assign done_sell_surplus = done_sign_reg[1];
  assign done_extra        = done_fill_reg[SUM_W-1:0];
  assign done_covered      = done_fill_reg[SUM_W];
  assign done_volume_lo    = done_fill_reg[SUM_W+LOW_W:SUM_W+1];
  assign done_abs_lo       = done_fill_reg[FILL_W-1:SUM_W+LOW_W+1];

endmodule
