// Indicative start-view buffer

`include "bw_defs.vh"

module bw_unx_view #(
    parameter integer DEPTH = 16
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       clear,
    input  wire                       active,
    input  wire [    `BW_INSTR_W-1:0] instrument,
    input  wire                       frontier_valid,
    input  wire [     `BW_TICK_W-1:0] frontier_tick,
    input  wire                       change_valid,
    input  wire [    `BW_INSTR_W-1:0] change_instrument,
    input  wire                       change_side,
    input  wire [     `BW_TICK_W-1:0] change_tick,
    input  wire                       change_found,
    input  wire [      `BW_SUM_W-1:0] change_qty,
    input  wire                       row_frontier_valid,
    input  wire [      `BW_ROW_W-1:0] row_frontier,
    input  wire                       bit_change_valid,
    input  wire [    `BW_INSTR_W-1:0] bit_change_instrument,
    input  wire                       bit_change_side,
    input  wire [     `BW_TICK_W-1:0] bit_change_tick,
    input  wire                       bit_change_set,
    input  wire [     `BW_TICK_W-1:0] level_tick,
    output reg                        level_buy_hit,
    output reg                        level_buy_found,
    output reg  [      `BW_SUM_W-1:0] level_buy_qty,
    output reg                        level_sell_hit,
    output reg                        level_sell_found,
    output reg  [      `BW_SUM_W-1:0] level_sell_qty,
    input  wire [      `BW_ROW_W-1:0] row,
    output reg  [  `BW_WORD_BITS-1:0] row_buy_hit,
    output reg  [  `BW_WORD_BITS-1:0] row_buy_found,
    output reg  [  `BW_WORD_BITS-1:0] row_sell_hit,
    output reg  [  `BW_WORD_BITS-1:0] row_sell_found,
    output wire                       overflow,
    output wire [$clog2(DEPTH+1)-1:0] used
);

  localparam integer WORD = `BW_WORD_BITS;
  localparam integer BIT_W = `BW_TICK_W - `BW_ROW_W;
  localparam integer COUNT_W = $clog2(DEPTH + 1);

  reg [DEPTH-1:0] valid_reg;
  reg side_reg[0:DEPTH-1];
  reg [`BW_TICK_W-1:0] tick_reg[0:DEPTH-1];
  reg found_reg[0:DEPTH-1];
  reg [`BW_SUM_W-1:0] qty_reg[0:DEPTH-1];
  reg overflow_reg;
  reg [COUNT_W-1:0] used_reg;

  integer entry;

  // Match a change against every entry and find the lowest free one; a clear empties the buffer first
  wire [DEPTH-1:0] valid_now = clear ? {DEPTH{1'b0}} : valid_reg;
  reg change_hit;
  reg [DEPTH-1:0] free_onehot;
  reg [DEPTH-1:0] taken;
  always @(*) begin
    change_hit = 1'b0;
    for (entry = 0; entry < DEPTH; entry = entry + 1)
    if (valid_now[entry] && (side_reg[entry] == change_side) && (tick_reg[entry] == change_tick))
      change_hit = 1'b1;
    free_onehot = {DEPTH{1'b0}};
    taken = valid_now;
    for (entry = 0; entry < DEPTH; entry = entry + 1)
    if (!taken[entry]) begin
      free_onehot[entry] = 1'b1;
      taken = {DEPTH{1'b1}};
    end
  end

  // Save only the first change of a level the scan has not read yet
  wire unread = !frontier_valid || (change_tick > frontier_tick);
  wire save_want = active && change_valid && (change_instrument == instrument) && unread && !change_hit;
  wire full = (free_onehot == {DEPTH{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg    <= {DEPTH{1'b0}};
      overflow_reg <= 1'b0;
      used_reg     <= {COUNT_W{1'b0}};
    end else begin
      valid_reg    <= valid_now | (save_want && !full ? free_onehot : {DEPTH{1'b0}});
      overflow_reg <= (overflow_reg && !clear) || (save_want && full);
      if (clear) used_reg <= {{(COUNT_W - 1) {1'b0}}, save_want};
      else if (save_want && !full) used_reg <= used_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1)
    if (save_want && free_onehot[entry]) begin
      side_reg[entry]  <= change_side;
      tick_reg[entry]  <= change_tick;
      found_reg[entry] <= change_found;
      qty_reg[entry]   <= change_qty;
    end
  end

  // Look up both sides of one level
  always @(*) begin
    level_buy_hit    = 1'b0;
    level_buy_found  = 1'b0;
    level_buy_qty    = {`BW_SUM_W{1'b0}};
    level_sell_hit   = 1'b0;
    level_sell_found = 1'b0;
    level_sell_qty   = {`BW_SUM_W{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1)
    if (valid_reg[entry] && (tick_reg[entry] == level_tick)) begin
      if (side_reg[entry] == `BW_SIDE_SELL) begin
        level_sell_hit   = 1'b1;
        level_sell_found = found_reg[entry];
        level_sell_qty   = qty_reg[entry];
      end else begin
        level_buy_hit   = 1'b1;
        level_buy_found = found_reg[entry];
        level_buy_qty   = qty_reg[entry];
      end
    end
  end

  // Keep the first old bit of every bitmap write to a row the scan has not read yet
  reg [DEPTH-1:0] bit_valid_reg;
  reg bit_side_reg[0:DEPTH-1];
  reg [`BW_TICK_W-1:0] bit_tick_reg[0:DEPTH-1];
  reg bit_old_reg[0:DEPTH-1];
  reg bit_overflow_reg;

  wire [DEPTH-1:0] bit_valid_now = clear ? {DEPTH{1'b0}} : bit_valid_reg;
  reg bit_hit;
  reg [DEPTH-1:0] bit_free_onehot;
  reg [DEPTH-1:0] bit_taken;
  always @(*) begin
    bit_hit = 1'b0;
    for (entry = 0; entry < DEPTH; entry = entry + 1)
    if (bit_valid_now[entry] && (bit_side_reg[entry] == bit_change_side) &&
        (bit_tick_reg[entry] == bit_change_tick))
      bit_hit = 1'b1;
    bit_free_onehot = {DEPTH{1'b0}};
    bit_taken = bit_valid_now;
    for (entry = 0; entry < DEPTH; entry = entry + 1)
    if (!bit_taken[entry]) begin
      bit_free_onehot[entry] = 1'b1;
      bit_taken = {DEPTH{1'b1}};
    end
  end

  wire [`BW_ROW_W-1:0] bit_row = bit_change_tick[`BW_TICK_W-1:BIT_W];
  wire bit_unread = !row_frontier_valid || (bit_row > row_frontier);
  wire bit_save = active && bit_change_valid && (bit_change_instrument == instrument) && bit_unread && !bit_hit;
  wire bit_full = (bit_free_onehot == {DEPTH{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      bit_valid_reg    <= {DEPTH{1'b0}};
      bit_overflow_reg <= 1'b0;
    end else begin
      bit_valid_reg    <= bit_valid_now | (bit_save && !bit_full ? bit_free_onehot : {DEPTH{1'b0}});
      bit_overflow_reg <= (bit_overflow_reg && !clear) || (bit_save && bit_full);
    end
  end

  // A write that sets a bit found it clear, and one that clears it found it set
  always @(posedge clk) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1)
    if (bit_save && bit_free_onehot[entry]) begin
      bit_side_reg[entry] <= bit_change_side;
      bit_tick_reg[entry] <= bit_change_tick;
      bit_old_reg[entry]  <= !bit_change_set;
    end
  end

  // Gather the saved bits of one bitmap row
  reg [WORD-1:0] bit_onehot;
  always @(*) begin
    row_buy_hit    = {WORD{1'b0}};
    row_buy_found  = {WORD{1'b0}};
    row_sell_hit   = {WORD{1'b0}};
    row_sell_found = {WORD{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      bit_onehot = {{(WORD - 1) {1'b0}}, 1'b1} << bit_tick_reg[entry][BIT_W-1:0];
      if (bit_valid_reg[entry] && (bit_tick_reg[entry][`BW_TICK_W-1:BIT_W] == row)) begin
        if (bit_side_reg[entry] == `BW_SIDE_SELL) begin
          row_sell_hit = row_sell_hit | bit_onehot;
          if (bit_old_reg[entry]) row_sell_found = row_sell_found | bit_onehot;
        end else begin
          row_buy_hit = row_buy_hit | bit_onehot;
          if (bit_old_reg[entry]) row_buy_found = row_buy_found | bit_onehot;
        end
      end
    end
  end

  assign overflow = overflow_reg || bit_overflow_reg;
  assign used     = used_reg;

endmodule
