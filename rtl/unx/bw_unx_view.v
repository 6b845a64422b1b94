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
  localparam integer MARK_W = PLANE_W + `BW_ROW_W;
  localparam integer MARKS = PLANES * ROWS;
  localparam integer SUM_W = `BW_SUM_W;
  localparam integer BIT_W = `BW_TICK_W - `BW_ROW_W;
  localparam integer TICKS = 1 << `BW_TICK_W;
  localparam integer ENTRY_W = 1 + SUM_W;

  // Saved marks, one bit per plane and band index, kept as rows of the bitmap
  reg [WORD-1:0] level_saved_reg[0:MARKS-1];
  reg [WORD-1:0] bit_saved_reg[0:MARKS-1];
  reg [WORD-1:0] bit_old_reg[0:MARKS-1];
  reg [PLANES-1:0] level_hit_reg;

  reg level_stage_valid_reg;
  reg [PLANE_W-1:0] level_stage_plane_reg;
  reg [`BW_TICK_W-1:0] level_stage_tick_reg;
  reg level_stage_found_reg;
  reg [SUM_W-1:0] level_stage_qty_reg;
  reg bit_stage_valid_reg;
  reg [PLANE_W-1:0] bit_stage_plane_reg;
  reg [`BW_TICK_W-1:0] bit_stage_tick_reg;
  reg bit_stage_set_reg;

  integer mark;
  integer plane_index;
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
  wire [MARK_W-1:0] change_mark = {level_stage_plane_reg, level_stage_tick_reg[`BW_TICK_W-1:BIT_W]};
  wire [BIT_W-1:0] change_bit = level_stage_tick_reg[BIT_W-1:0];
  wire [WORD-1:0] change_onehot = {{(WORD - 1) {1'b0}}, 1'b1} << change_bit;
  wire change_save = level_stage_valid_reg && !clear && !level_saved_reg[change_mark][change_bit];

  // Keep the first old bit of every bitmap write to a row the scan has not read yet
  wire [MARK_W-1:0] bit_mark = {bit_stage_plane_reg, bit_stage_tick_reg[`BW_TICK_W-1:BIT_W]};
  wire [BIT_W-1:0] bit_index = bit_stage_tick_reg[BIT_W-1:0];
  wire [WORD-1:0] bit_onehot = {{(WORD - 1) {1'b0}}, 1'b1} << bit_index;
  wire bit_save = bit_stage_valid_reg && !clear && !bit_saved_reg[bit_mark][bit_index];

  // Mark saved levels and bits by plane and row
  always @(posedge clk) begin
    if (!rst_n) begin
      for (mark = 0; mark < MARKS; mark = mark + 1) begin
        level_saved_reg[mark] <= {WORD{1'b0}};
        bit_saved_reg[mark]   <= {WORD{1'b0}};
      end
    end else begin
      for (mark = 0; mark < MARKS; mark = mark + 1) begin
        level_saved_reg[mark] <= (clear ? {WORD{1'b0}} : level_saved_reg[mark]) |
            ((change_save && (change_mark == mark[MARK_W-1:0])) ? change_onehot : {WORD{1'b0}});
        bit_saved_reg[mark] <= (clear ? {WORD{1'b0}} : bit_saved_reg[mark]) |
            ((bit_save && (bit_mark == mark[MARK_W-1:0])) ? bit_onehot : {WORD{1'b0}});
      end
    end
  end

  // A write that sets a bit found it clear, and one that clears it found it set
  always @(posedge clk) begin
    if (bit_save)
      bit_old_reg[bit_mark] <= (bit_old_reg[bit_mark] & ~bit_onehot) | (bit_stage_set_reg ? {WORD{1'b0}} : bit_onehot);
  end

  // Look up every plane of one level a cycle after its read, with the RAM data
  wire [`BW_ROW_W-1:0] read_row = level_read_tick[`BW_TICK_W-1:BIT_W];
  wire [BIT_W-1:0] read_bit = level_read_tick[BIT_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) level_hit_reg <= {PLANES{1'b0}};
    else if (level_read)
      for (plane_index = 0; plane_index < PLANES; plane_index = plane_index + 1)
      level_hit_reg[plane_index] <= level_saved_reg[{plane_index[PLANE_W-1:0], read_row}][read_bit];
  end

  generate
    for (plane = 0; plane < PLANES; plane = plane + 1) begin : g_plane
      localparam [PLANE_W-1:0] PLANE = plane;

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
          .wr_en  (change_save && (level_stage_plane_reg == PLANE)),
          .wr_addr(level_stage_tick_reg),
          .wr_data({level_stage_found_reg, level_stage_qty_reg})
      );

      // Gather the saved bits of one bitmap row
      assign row_hit[plane*WORD+:WORD]   = bit_saved_reg[{PLANE, row}];
      assign row_found[plane*WORD+:WORD] = bit_saved_reg[{PLANE, row}] & bit_old_reg[{PLANE, row}];
    end
  endgenerate

  assign level_hit = level_hit_reg;

endmodule
