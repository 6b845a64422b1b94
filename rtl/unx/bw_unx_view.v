// Indicative start view

`include "bw_defs.vh"

module bw_unx_view (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    clear,
    input  wire                                    active,
    input  wire [                 `BW_INSTR_W-1:0] instrument,
    input  wire                                    frontier_valid,
    input  wire [                  `BW_TICK_W-1:0] frontier_tick,
    input  wire                                    change_valid,
    input  wire [                 `BW_INSTR_W-1:0] change_instrument,
    input  wire                                    change_side,
    input  wire                                    change_io,
    input  wire [                  `BW_TICK_W-1:0] change_tick,
    input  wire                                    change_found,
    input  wire [                   `BW_SUM_W-1:0] change_qty,
    input  wire                                    row_frontier_valid,
    input  wire [                   `BW_ROW_W-1:0] row_frontier,
    input  wire                                    bit_change_valid,
    input  wire [                 `BW_INSTR_W-1:0] bit_change_instrument,
    input  wire                                    bit_change_side,
    input  wire                                    bit_change_io,
    input  wire [                  `BW_TICK_W-1:0] bit_change_tick,
    input  wire                                    bit_change_set,
    input  wire                                    level_read,
    input  wire [                  `BW_TICK_W-1:0] level_read_tick,
    output wire [              `BW_BMP_PLANES-1:0] level_hit,
    output wire [              `BW_BMP_PLANES-1:0] level_found,
    output wire [    `BW_BMP_PLANES*`BW_SUM_W-1:0] level_qty,
    input  wire [                   `BW_ROW_W-1:0] row,
    output wire [`BW_BMP_PLANES*`BW_WORD_BITS-1:0] row_hit,
    output wire [`BW_BMP_PLANES*`BW_WORD_BITS-1:0] row_found
);

  localparam integer ROWS = `BW_BAND_ROWS;
  localparam integer WORD = `BW_WORD_BITS;
  localparam integer PLANES = `BW_BMP_PLANES;
  localparam integer PLANE_W = `BW_BMP_PLANE_W;
  localparam integer SUM_W = `BW_SUM_W;
  localparam integer BIT_W = `BW_TICK_W - `BW_ROW_W;
  localparam integer TICKS = 1 << `BW_TICK_W;
  localparam integer ENTRY_W = 1 + SUM_W;

  reg level_stage_valid_reg;
  reg [PLANE_W-1:0] level_stage_plane_reg;
  reg [`BW_TICK_W-1:0] level_stage_tick_reg;
  reg level_stage_found_reg;
  reg [SUM_W-1:0] level_stage_qty_reg;
  reg bit_stage_valid_reg;
  reg [PLANE_W-1:0] bit_stage_plane_reg;
  reg [`BW_TICK_W-1:0] bit_stage_tick_reg;
  reg bit_stage_set_reg;
  reg [PLANES-1:0] level_hit_reg;

  wire [PLANES-1:0] level_seen;
  wire [PLANES-1:0] bit_seen;
  wire [PLANES-1:0] level_mark;

  genvar plane;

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
    level_stage_plane_reg <= {change_io, change_side};
    level_stage_tick_reg  <= change_tick;
    level_stage_found_reg <= change_found;
    level_stage_qty_reg   <= change_qty;
    bit_stage_plane_reg   <= {bit_change_io, bit_change_side};
    bit_stage_tick_reg    <= bit_change_tick;
    bit_stage_set_reg     <= bit_change_set;
  end

  // Save only the first change of each level. A stage that meets the clear came from before the
  // sync point, which the tables already hold, so it is dropped.
  wire [`BW_ROW_W-1:0] change_row = level_stage_tick_reg[`BW_TICK_W-1:BIT_W];
  wire [BIT_W-1:0] change_bit = level_stage_tick_reg[BIT_W-1:0];
  wire [WORD-1:0] change_onehot = {{(WORD - 1) {1'b0}}, 1'b1} << change_bit;
  wire change_save = level_stage_valid_reg && !clear && !level_seen[level_stage_plane_reg];

  // Keep the first old bit of every bitmap write to a row the scan has not read yet
  wire [`BW_ROW_W-1:0] bit_row = bit_stage_tick_reg[`BW_TICK_W-1:BIT_W];
  wire [BIT_W-1:0] bit_index = bit_stage_tick_reg[BIT_W-1:0];
  wire [WORD-1:0] bit_onehot = {{(WORD - 1) {1'b0}}, 1'b1} << bit_index;
  wire bit_save = bit_stage_valid_reg && !clear && !bit_seen[bit_stage_plane_reg];

  // Look up every plane of one level a cycle after its read, with the RAM data
  wire [`BW_ROW_W-1:0] read_row = level_read_tick[`BW_TICK_W-1:BIT_W];
  wire [BIT_W-1:0] read_bit = level_read_tick[BIT_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) level_hit_reg <= {PLANES{1'b0}};
    else if (level_read) level_hit_reg <= level_mark;
  end

  // Keep the marks of each plane in arrays of their own, one bit per band index kept as rows of
  // the bitmap, because synthesis takes flop arrays of at most 4,096 bits
  generate
    for (plane = 0; plane < PLANES; plane = plane + 1) begin : g_plane
      localparam [PLANE_W-1:0] PLANE = plane;

      reg [WORD-1:0] level_saved_reg[0:ROWS-1];
      reg [WORD-1:0] bit_saved_reg[0:ROWS-1];
      reg [WORD-1:0] bit_old_reg[0:ROWS-1];

      wire save_level = change_save && (level_stage_plane_reg == PLANE);
      wire save_bit = bit_save && (bit_stage_plane_reg == PLANE);
      integer row_index;

      assign level_seen[plane] = level_saved_reg[change_row][change_bit];
      assign bit_seen[plane]   = bit_saved_reg[bit_row][bit_index];
      assign level_mark[plane] = level_saved_reg[read_row][read_bit];

      // Mark saved levels and bits by row
      always @(posedge clk) begin
        if (!rst_n) begin
          for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin
            level_saved_reg[row_index] <= {WORD{1'b0}};
            bit_saved_reg[row_index]   <= {WORD{1'b0}};
          end
        end else begin
          for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin
            level_saved_reg[row_index] <= (clear ? {WORD{1'b0}} : level_saved_reg[row_index]) |
                ((save_level && (change_row == row_index[`BW_ROW_W-1:0])) ? change_onehot : {WORD{1'b0}});
            bit_saved_reg[row_index] <= (clear ? {WORD{1'b0}} : bit_saved_reg[row_index]) |
                ((save_bit && (bit_row == row_index[`BW_ROW_W-1:0])) ? bit_onehot : {WORD{1'b0}});
          end
        end
      end

      // A write that sets a bit found it clear, and one that clears it found it set
      always @(posedge clk) begin
        if (save_bit)
          bit_old_reg[bit_row] <= (bit_old_reg[bit_row] & ~bit_onehot) | (bit_stage_set_reg ? {WORD{1'b0}} : bit_onehot);
      end

      // Keep each saved level's old presence and quantity by band index
      bw_ram_1r1w #(
          .DEPTH (TICKS),
          .WIDTH (ENTRY_W),
          .ADDR_W(`BW_TICK_W)
      ) u_levels (
          .clk    (clk),
          .rd_en  (level_read),
          .rd_addr(level_read_tick),
          .rd_data({level_found[plane], level_qty[plane*SUM_W+:SUM_W]}),
          .wr_en  (save_level),
          .wr_addr(level_stage_tick_reg),
          .wr_data({level_stage_found_reg, level_stage_qty_reg})
      );

      // Gather the saved bits of one bitmap row
      assign row_hit[plane*WORD+:WORD]   = bit_saved_reg[row];
      assign row_found[plane*WORD+:WORD] = bit_saved_reg[row] & bit_old_reg[row];
    end
  endgenerate

  assign level_hit = level_hit_reg;

endmodule
