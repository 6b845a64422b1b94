// Indicative start view

`include "bw_defs.vh"

module bw_unx_view (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     clear,
    input  wire                     active,
    input  wire [  `BW_INSTR_W-1:0] instrument,
    input  wire                     frontier_valid,
    input  wire [   `BW_TICK_W-1:0] frontier_tick,
    input  wire                     change_valid,
    input  wire [  `BW_INSTR_W-1:0] change_instrument,
    input  wire                     change_side,
    input  wire [   `BW_TICK_W-1:0] change_tick,
    input  wire                     change_found,
    input  wire [    `BW_SUM_W-1:0] change_qty,
    input  wire                     row_frontier_valid,
    input  wire [    `BW_ROW_W-1:0] row_frontier,
    input  wire                     bit_change_valid,
    input  wire [  `BW_INSTR_W-1:0] bit_change_instrument,
    input  wire                     bit_change_side,
    input  wire [   `BW_TICK_W-1:0] bit_change_tick,
    input  wire                     bit_change_set,
    input  wire                     level_read,
    input  wire [   `BW_TICK_W-1:0] level_read_tick,
    output wire                     level_buy_hit,
    output wire                     level_buy_found,
    output wire [    `BW_SUM_W-1:0] level_buy_qty,
    output wire                     level_sell_hit,
    output wire                     level_sell_found,
    output wire [    `BW_SUM_W-1:0] level_sell_qty,
    input  wire [    `BW_ROW_W-1:0] row,
    output wire [`BW_WORD_BITS-1:0] row_buy_hit,
    output wire [`BW_WORD_BITS-1:0] row_buy_found,
    output wire [`BW_WORD_BITS-1:0] row_sell_hit,
    output wire [`BW_WORD_BITS-1:0] row_sell_found
);

  localparam integer ROWS = `BW_BAND_ROWS;
  localparam integer WORD = `BW_WORD_BITS;
  localparam integer BIT_W = `BW_TICK_W - `BW_ROW_W;
  localparam integer TICKS = 1 << `BW_TICK_W;
  localparam integer ENTRY_W = 1 + `BW_SUM_W;

  // Saved marks, one bit per side and band index, kept as rows of the bitmap
  reg [WORD-1:0] level_buy_saved_reg[0:ROWS-1];
  reg [WORD-1:0] level_sell_saved_reg[0:ROWS-1];
  reg [WORD-1:0] bit_buy_saved_reg[0:ROWS-1];
  reg [WORD-1:0] bit_sell_saved_reg[0:ROWS-1];
  reg [WORD-1:0] bit_buy_old_reg[0:ROWS-1];
  reg [WORD-1:0] bit_sell_old_reg[0:ROWS-1];
  reg level_buy_hit_reg;
  reg level_sell_hit_reg;

  reg level_stage_valid_reg;
  reg level_stage_side_reg;
  reg [`BW_TICK_W-1:0] level_stage_tick_reg;
  reg level_stage_found_reg;
  reg [`BW_SUM_W-1:0] level_stage_qty_reg;
  reg bit_stage_valid_reg;
  reg bit_stage_side_reg;
  reg [`BW_TICK_W-1:0] bit_stage_tick_reg;
  reg bit_stage_set_reg;

  integer row_index;

  // Stage every change of the instrument that the scan has not read yet. The frontier is
  // tested in the cycle of the change, and the mark lookup starts from a register.
  wire [`BW_ROW_W-1:0] bit_change_row = bit_change_tick[`BW_TICK_W-1:BIT_W];
  wire level_take = active && change_valid && (change_instrument == instrument) &&
      (!frontier_valid || (change_tick > frontier_tick));
  wire bit_take = active && bit_change_valid && (bit_change_instrument == instrument) &&
      (!row_frontier_valid || (bit_change_row > row_frontier));

  always @(posedge clk) begin
    if (!rst_n) begin
      level_stage_valid_reg <= 1'b0;
      bit_stage_valid_reg   <= 1'b0;
    end else begin
      level_stage_valid_reg <= level_take;
      bit_stage_valid_reg   <= bit_take;
    end
  end

  always @(posedge clk) begin
    level_stage_side_reg  <= change_side;
    level_stage_tick_reg  <= change_tick;
    level_stage_found_reg <= change_found;
    level_stage_qty_reg   <= change_qty;
    bit_stage_side_reg    <= bit_change_side;
    bit_stage_tick_reg    <= bit_change_tick;
    bit_stage_set_reg     <= bit_change_set;
  end

  // Save only the first change of each level. A stage that meets the clear came from before the
  // sync point, which the tables already hold, so it is dropped.
  wire [`BW_ROW_W-1:0] change_row = level_stage_tick_reg[`BW_TICK_W-1:BIT_W];
  wire [BIT_W-1:0] change_bit = level_stage_tick_reg[BIT_W-1:0];
  wire [WORD-1:0] change_onehot = {{(WORD - 1) {1'b0}}, 1'b1} << change_bit;
  wire change_seen = (level_stage_side_reg == `BW_SIDE_SELL) ? level_sell_saved_reg[change_row][change_bit] :
      level_buy_saved_reg[change_row][change_bit];
  wire change_save = level_stage_valid_reg && !clear && !change_seen;
  wire save_buy = change_save && (level_stage_side_reg != `BW_SIDE_SELL);
  wire save_sell = change_save && (level_stage_side_reg == `BW_SIDE_SELL);

  // Keep the first old bit of every bitmap write to a row the scan has not read yet
  wire [`BW_ROW_W-1:0] bit_row = bit_stage_tick_reg[`BW_TICK_W-1:BIT_W];
  wire [BIT_W-1:0] bit_index = bit_stage_tick_reg[BIT_W-1:0];
  wire [WORD-1:0] bit_onehot = {{(WORD - 1) {1'b0}}, 1'b1} << bit_index;
  wire bit_seen = (bit_stage_side_reg == `BW_SIDE_SELL) ? bit_sell_saved_reg[bit_row][bit_index] :
      bit_buy_saved_reg[bit_row][bit_index];
  wire bit_save = bit_stage_valid_reg && !clear && !bit_seen;
  wire bit_save_buy = bit_save && (bit_stage_side_reg != `BW_SIDE_SELL);
  wire bit_save_sell = bit_save && (bit_stage_side_reg == `BW_SIDE_SELL);

  // Mark saved levels and bits by row
  always @(posedge clk) begin
    if (!rst_n) begin
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin
        level_buy_saved_reg[row_index]  <= {WORD{1'b0}};
        level_sell_saved_reg[row_index] <= {WORD{1'b0}};
        bit_buy_saved_reg[row_index]    <= {WORD{1'b0}};
        bit_sell_saved_reg[row_index]   <= {WORD{1'b0}};
      end
    end else begin
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin
        level_buy_saved_reg[row_index] <= (clear ? {WORD{1'b0}} : level_buy_saved_reg[row_index]) |
            ((save_buy && (change_row == row_index[`BW_ROW_W-1:0])) ? change_onehot : {WORD{1'b0}});
        level_sell_saved_reg[row_index] <= (clear ? {WORD{1'b0}} : level_sell_saved_reg[row_index]) |
            ((save_sell && (change_row == row_index[`BW_ROW_W-1:0])) ? change_onehot : {WORD{1'b0}});
        bit_buy_saved_reg[row_index] <= (clear ? {WORD{1'b0}} : bit_buy_saved_reg[row_index]) |
            ((bit_save_buy && (bit_row == row_index[`BW_ROW_W-1:0])) ? bit_onehot : {WORD{1'b0}});
        bit_sell_saved_reg[row_index] <= (clear ? {WORD{1'b0}} : bit_sell_saved_reg[row_index]) |
            ((bit_save_sell && (bit_row == row_index[`BW_ROW_W-1:0])) ? bit_onehot : {WORD{1'b0}});
      end
    end
  end

  // A write that sets a bit found it clear, and one that clears it found it set
  always @(posedge clk) begin
    if (bit_save_buy)
      bit_buy_old_reg[bit_row] <= (bit_buy_old_reg[bit_row] & ~bit_onehot) |
          (bit_stage_set_reg ? {WORD{1'b0}} : bit_onehot);
    if (bit_save_sell)
      bit_sell_old_reg[bit_row] <= (bit_sell_old_reg[bit_row] & ~bit_onehot) |
          (bit_stage_set_reg ? {WORD{1'b0}} : bit_onehot);
  end

  // Keep each saved level's old presence and quantity by band index
  bw_ram_1r1w #(
      .DEPTH (TICKS),
      .WIDTH (ENTRY_W),
      .ADDR_W(`BW_TICK_W)
  ) u_buy_levels (
      .clk    (clk),
      .rd_en  (level_read),
      .rd_addr(level_read_tick),
      .rd_data({level_buy_found, level_buy_qty}),
      .wr_en  (save_buy),
      .wr_addr(level_stage_tick_reg),
      .wr_data({level_stage_found_reg, level_stage_qty_reg})
  );

  bw_ram_1r1w #(
      .DEPTH (TICKS),
      .WIDTH (ENTRY_W),
      .ADDR_W(`BW_TICK_W)
  ) u_sell_levels (
      .clk    (clk),
      .rd_en  (level_read),
      .rd_addr(level_read_tick),
      .rd_data({level_sell_found, level_sell_qty}),
      .wr_en  (save_sell),
      .wr_addr(level_stage_tick_reg),
      .wr_data({level_stage_found_reg, level_stage_qty_reg})
  );

  // Look up both sides of one level a cycle after its read, with the RAM data
  wire [`BW_ROW_W-1:0] read_row = level_read_tick[`BW_TICK_W-1:BIT_W];
  wire [BIT_W-1:0] read_bit = level_read_tick[BIT_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      level_buy_hit_reg  <= 1'b0;
      level_sell_hit_reg <= 1'b0;
    end else if (level_read) begin
      level_buy_hit_reg  <= level_buy_saved_reg[read_row][read_bit];
      level_sell_hit_reg <= level_sell_saved_reg[read_row][read_bit];
    end
  end

  // Gather the saved bits of one bitmap row
  assign row_buy_hit    = bit_buy_saved_reg[row];
  assign row_buy_found  = bit_buy_saved_reg[row] & bit_buy_old_reg[row];
  assign row_sell_hit   = bit_sell_saved_reg[row];
  assign row_sell_found = bit_sell_saved_reg[row] & bit_sell_old_reg[row];
  assign level_buy_hit  = level_buy_hit_reg;
  assign level_sell_hit = level_sell_hit_reg;

endmodule
