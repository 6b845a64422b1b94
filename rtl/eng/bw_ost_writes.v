// Queued level and bitmap writes of committed ops

`include "bw_defs.vh"

module bw_ost_writes (
    input wire clk,
    input wire rst_n,

    // Level write of a committing op, with the level as it stood before
    input  wire                       level_push,
    output wire                       level_push_ready,
    input  wire                       level_push_create,
    input  wire                       level_push_price,
    input  wire [  `BW_LVL_LOC_W-1:0] level_push_location,
    input  wire [`BW_LVL_ENTRY_W-1:0] level_push_entry,
    input  wire                       level_push_found,
    input  wire [      `BW_SUM_W-1:0] level_push_qty,

    // Oldest queued level write, taken when the level port accepts it
    output wire                       level_valid,
    input  wire                       level_pop,
    output wire                       level_create,
    output wire                       level_price,
    output wire [  `BW_LVL_LOC_W-1:0] level_location,
    output wire [`BW_LVL_ENTRY_W-1:0] level_entry,
    output wire                       level_found,
    output wire [      `BW_SUM_W-1:0] level_qty,

    // Bitmap write of a committing op
    input  wire                   bitmap_push,
    input  wire                   bitmap_push_set,
    input  wire                   bitmap_push_side,
    input  wire                   bitmap_push_io,
    input  wire [`BW_INSTR_W-1:0] bitmap_push_instrument,
    input  wire [ `BW_TICK_W-1:0] bitmap_push_tick,
    output wire [            1:0] bitmap_ready,
    output wire [            1:0] bitmap_room_two,
    output wire                   bitmap_valid,

    // Bitmap port
    output wire                   bmp_req_valid,
    input  wire                   bmp_req_ready,
    output wire                   bmp_req_set,
    output wire [`BW_INSTR_W-1:0] bmp_req_instrument,
    output wire                   bmp_req_side,
    output wire                   bmp_req_io,
    output wire [ `BW_TICK_W-1:0] bmp_req_tick,

    // Level creations and removals still in the queue, price levels and stash entries
    output reg  [2:0] queue_removed,
    output reg  [2:0] queue_removed_stash,
    output reg  [2:0] queue_created,
    output reg  [2:0] queue_created_stash,
    output wire [2:0] level_count
);

  localparam integer WRITE_DEPTH = 4;
  localparam integer WRITE_COUNT_W = 3;
  localparam integer LEVEL_WRITE_W = 3 + `BW_SUM_W + `BW_LVL_LOC_W + `BW_LVL_ENTRY_W;
  localparam integer BITMAP_WRITE_W = 2 + `BW_INSTR_W + `BW_TICK_W;
  localparam integer BIT_W = `BW_TICK_W - `BW_ROW_W;
  localparam [WRITE_COUNT_W-1:0] WRITE_FULL = WRITE_DEPTH[WRITE_COUNT_W-1:0];
  localparam [WRITE_COUNT_W-1:0] WRITE_ROOM_TWO = WRITE_DEPTH[WRITE_COUNT_W-1:0] - 3'd2;

  // Level write queue
  wire [LEVEL_WRITE_W-1:0] level_data;

  bw_fifo #(
      .WIDTH  (LEVEL_WRITE_W),
      .DEPTH  (WRITE_DEPTH),
      .COUNT_W(WRITE_COUNT_W)
  ) u_level_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(level_push),
      .s_ready(level_push_ready),
      .s_data({
        level_push_price,
        level_push_create,
        level_push_found,
        level_push_qty,
        level_push_location,
        level_push_entry
      }),
      .m_valid(level_valid),
      .m_ready(level_pop),
      .m_data(level_data),
      .count(level_count)
  );

  assign level_entry = level_data[`BW_LVL_ENTRY_W-1:0];
  assign level_location = level_data[`BW_LVL_ENTRY_W+:`BW_LVL_LOC_W];
  assign level_qty = level_data[`BW_LVL_ENTRY_W+`BW_LVL_LOC_W+:`BW_SUM_W];
  assign level_found = level_data[LEVEL_WRITE_W-3];
  assign level_create = level_data[LEVEL_WRITE_W-2];
  assign level_price = level_data[LEVEL_WRITE_W-1];

  // Bitmap writes queue per side. Writes of the two sides touch different bits,
  // so they may be sent out of order, and a side that stays in the row of the
  // last write avoids a row fill in the bitmap.
  wire [BITMAP_WRITE_W-1:0] bitmap_data_in = {
    bitmap_push_io, bitmap_push_set, bitmap_push_instrument, bitmap_push_tick
  };
  wire [1:0] side_valid;
  wire [BITMAP_WRITE_W-1:0] side_data[0:1];
  wire [WRITE_COUNT_W-1:0] side_count[0:1];
  reg pick;
  reg last_side_reg;
  reg [`BW_INSTR_W-1:0] last_instr_reg;
  reg [`BW_ROW_W-1:0] last_row_reg;

  genvar queue_side;
  generate
    for (queue_side = 0; queue_side < 2; queue_side = queue_side + 1) begin : g_bitmap_queue
      bw_fifo #(
          .WIDTH  (BITMAP_WRITE_W),
          .DEPTH  (WRITE_DEPTH),
          .COUNT_W(WRITE_COUNT_W)
      ) u_bitmap_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(bitmap_push && (bitmap_push_side == queue_side)),
          .s_ready(bitmap_ready[queue_side]),
          .s_data (bitmap_data_in),
          .m_valid(side_valid[queue_side]),
          .m_ready(bmp_req_ready && (pick == queue_side)),
          .m_data (side_data[queue_side]),
          .count  (side_count[queue_side])
      );

      assign bitmap_room_two[queue_side] = (side_count[queue_side] <= WRITE_ROOM_TWO);
    end
  endgenerate

  assign bitmap_valid  = |side_valid;
  assign bmp_req_valid = bitmap_valid;

  // Pick the side whose head is in the last row, else stay on the last side
  // unless the other side is full
  wire [1:0] side_hit;
  assign side_hit[0] = side_valid[0] && (side_data[0][`BW_TICK_W+:`BW_INSTR_W] == last_instr_reg) &&
      (side_data[0][BIT_W+:`BW_ROW_W] == last_row_reg);
  assign side_hit[1] = side_valid[1] && (side_data[1][`BW_TICK_W+:`BW_INSTR_W] == last_instr_reg) &&
      (side_data[1][BIT_W+:`BW_ROW_W] == last_row_reg);
  wire other = !last_side_reg;
  always @(*) begin
    if (!side_valid[0]) pick = 1'b1;
    else if (!side_valid[1]) pick = 1'b0;
    else if (side_hit[0] != side_hit[1]) pick = side_hit[1];
    else if (side_count[other] == WRITE_FULL) pick = other;
    else pick = last_side_reg;
  end

  wire [BITMAP_WRITE_W-1:0] head = side_data[pick];
  assign bmp_req_io = head[BITMAP_WRITE_W-1];
  assign bmp_req_set = head[BITMAP_WRITE_W-2];
  assign bmp_req_instrument = head[`BW_TICK_W+:`BW_INSTR_W];
  assign bmp_req_side = pick;
  assign bmp_req_tick = head[`BW_TICK_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      last_side_reg  <= 1'b0;
      last_instr_reg <= {`BW_INSTR_W{1'b0}};
      last_row_reg   <= {`BW_ROW_W{1'b0}};
    end else if (bitmap_valid && bmp_req_ready) begin
      last_side_reg  <= pick;
      last_instr_reg <= bmp_req_instrument;
      last_row_reg   <= bmp_req_tick[BIT_W+:`BW_ROW_W];
    end
  end

  // Count level creations and removals waiting in the queue
  wire push_removed = level_push && !level_push_entry[`BW_LVL_VALID];
  wire push_created = level_push && level_push_create;
  wire push_stash = level_push_location[`BW_LVL_LOC_STASH];
  wire pop_removed = level_pop && !level_entry[`BW_LVL_VALID];
  wire pop_created = level_pop && level_create;
  wire pop_stash = level_location[`BW_LVL_LOC_STASH];

  function [WRITE_COUNT_W-1:0] step;
    input [WRITE_COUNT_W-1:0] count;
    input up;
    input down;
    begin
      step = count + {{(WRITE_COUNT_W - 1) {1'b0}}, up} - {{(WRITE_COUNT_W - 1) {1'b0}}, down};
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_removed       <= {WRITE_COUNT_W{1'b0}};
      queue_removed_stash <= {WRITE_COUNT_W{1'b0}};
      queue_created       <= {WRITE_COUNT_W{1'b0}};
      queue_created_stash <= {WRITE_COUNT_W{1'b0}};
    end else begin
      queue_removed <= step(
          queue_removed, push_removed && level_push_price, pop_removed && level_price
      );
      queue_removed_stash <= step(
          queue_removed_stash, push_removed && push_stash, pop_removed && pop_stash
      );
      queue_created <= step(
          queue_created, push_created && level_push_price, pop_created && level_price
      );
      queue_created_stash <= step(
          queue_created_stash, push_created && push_stash, pop_created && pop_stash
      );
    end
  end

endmodule
