// Level match and slot pick

`include "bw_defs.vh"

module bw_lvl_pick #(
    parameter integer LVL_BUCKET_W = 12,
    parameter integer NUM_WAYS     = 4,
    parameter integer NUM_RAMS     = 8,
    parameter integer STASH_DEPTH  = 8,
    parameter integer STASH_IDX_W  = 3
) (
    input  wire [NUM_RAMS*`BW_LVL_ENTRY_W-1:0] way_entries,
    input  wire [             `BW_INSTR_W-1:0] instrument,
    input  wire [              `BW_TICK_W-1:0] tick,
    input  wire [            LVL_BUCKET_W-1:0] bucket0,
    input  wire [            LVL_BUCKET_W-1:0] bucket1,
    input  wire                                stash_buy_hit,
    input  wire [             STASH_IDX_W-1:0] stash_buy_index,
    input  wire [         `BW_LVL_ENTRY_W-1:0] stash_buy_entry,
    input  wire                                stash_sell_hit,
    input  wire [             STASH_IDX_W-1:0] stash_sell_index,
    input  wire [         `BW_LVL_ENTRY_W-1:0] stash_sell_entry,
    input  wire                                stash_buy_io_hit,
    input  wire [             STASH_IDX_W-1:0] stash_buy_io_index,
    input  wire [         `BW_LVL_ENTRY_W-1:0] stash_buy_io_entry,
    input  wire                                stash_sell_io_hit,
    input  wire [             STASH_IDX_W-1:0] stash_sell_io_index,
    input  wire [         `BW_LVL_ENTRY_W-1:0] stash_sell_io_entry,
    input  wire [             STASH_DEPTH-1:0] stash_valid,
    output reg                                 buy_found,
    output reg  [           `BW_LVL_LOC_W-1:0] buy_location,
    output reg  [         `BW_LVL_ENTRY_W-1:0] buy_entry,
    output reg                                 sell_found,
    output reg  [           `BW_LVL_LOC_W-1:0] sell_location,
    output reg  [         `BW_LVL_ENTRY_W-1:0] sell_entry,
    output reg                                 buy_io_found,
    output reg  [           `BW_LVL_LOC_W-1:0] buy_io_location,
    output reg  [         `BW_LVL_ENTRY_W-1:0] buy_io_entry,
    output reg                                 sell_io_found,
    output reg  [           `BW_LVL_LOC_W-1:0] sell_io_location,
    output reg  [         `BW_LVL_ENTRY_W-1:0] sell_io_entry,
    output reg                                 free_valid,
    output reg  [           `BW_LVL_LOC_W-1:0] free_location
);

  localparam integer ENTRY_W = `BW_LVL_ENTRY_W;
  localparam integer LOC_W = `BW_LVL_LOC_W;
  localparam integer LOC_BUCKET_W = 12;
  localparam integer WAY_W = 2;
  localparam integer WAY_COUNT_W = 3;
  // Valid, instrument, side and tick sit in the low bits of an entry, the class at the top
  localparam integer ENTRY_KEY_W = 20;

  integer i;

  // Location of a way entry
  function [LOC_W-1:0] way_location;
    input table_bit;
    input [LVL_BUCKET_W-1:0] bucket;
    input [WAY_W-1:0] way;
    reg [LOC_BUCKET_W-1:0] bucket_field;
    begin
      bucket_field = {LOC_BUCKET_W{1'b0}};
      bucket_field[LVL_BUCKET_W-1:0] = bucket;
      way_location = {LOC_W{1'b0}};
      way_location[`BW_LVL_LOC_TABLE] = table_bit;
      way_location[`BW_LVL_LOC_BUCKET] = bucket_field;
      way_location[`BW_LVL_LOC_WAY] = way;
    end
  endfunction

  // Location of a stash entry
  function [LOC_W-1:0] stash_location;
    input [STASH_IDX_W-1:0] index;
    begin
      stash_location = {LOC_W{1'b0}};
      stash_location[`BW_LVL_LOC_STASH] = 1'b1;
      stash_location[STASH_IDX_W-1:0] = index;
    end
  endfunction

  // Match the ways and pick every level of the tick, ways before the stash
  reg [NUM_RAMS-1:0] way_valid;
  reg [NUM_RAMS-1:0] way_hit_buy;
  reg [NUM_RAMS-1:0] way_hit_sell;
  reg [NUM_RAMS-1:0] way_hit_buy_io;
  reg [NUM_RAMS-1:0] way_hit_sell_io;
  reg [ENTRY_KEY_W-1:0] way_key;
  reg way_io;
  reg way_tick_hit;
  reg [LOC_W-1:0] location;

  always @* begin
    for (i = 0; i < NUM_RAMS; i = i + 1) begin
      way_key = way_entries[i*ENTRY_W+:ENTRY_KEY_W];
      way_io = way_entries[i*ENTRY_W+`BW_LVL_IO];
      way_valid[i] = way_key[`BW_LVL_VALID];
      way_tick_hit = way_key[`BW_LVL_VALID] && (way_key[`BW_LVL_INSTR] == instrument) &&
                     (way_key[`BW_LVL_TICK] == tick);
      way_hit_buy[i] = way_tick_hit && (way_key[`BW_LVL_SIDE] == `BW_SIDE_BUY) && !way_io;
      way_hit_sell[i] = way_tick_hit && (way_key[`BW_LVL_SIDE] == `BW_SIDE_SELL) && !way_io;
      way_hit_buy_io[i] = way_tick_hit && (way_key[`BW_LVL_SIDE] == `BW_SIDE_BUY) && way_io;
      way_hit_sell_io[i] = way_tick_hit && (way_key[`BW_LVL_SIDE] == `BW_SIDE_SELL) && way_io;
    end

    buy_found = stash_buy_hit;
    buy_entry = stash_buy_entry;
    buy_location = stash_buy_hit ? stash_location(stash_buy_index) : {LOC_W{1'b0}};
    sell_found = stash_sell_hit;
    sell_entry = stash_sell_entry;
    sell_location = stash_sell_hit ? stash_location(stash_sell_index) : {LOC_W{1'b0}};
    buy_io_found = stash_buy_io_hit;
    buy_io_entry = stash_buy_io_entry;
    buy_io_location = stash_buy_io_hit ? stash_location(stash_buy_io_index) : {LOC_W{1'b0}};
    sell_io_found = stash_sell_io_hit;
    sell_io_entry = stash_sell_io_entry;
    sell_io_location = stash_sell_io_hit ? stash_location(stash_sell_io_index) : {LOC_W{1'b0}};
    for (i = NUM_RAMS - 1; i >= 0; i = i - 1) begin
      location = way_location(i >= NUM_WAYS, (i >= NUM_WAYS) ? bucket1 : bucket0, i[WAY_W-1:0]);
      if (way_hit_buy[i]) begin
        buy_found = 1'b1;
        buy_entry = way_entries[i*ENTRY_W+:ENTRY_W];
        buy_location = location;
      end
      if (way_hit_sell[i]) begin
        sell_found = 1'b1;
        sell_entry = way_entries[i*ENTRY_W+:ENTRY_W];
        sell_location = location;
      end
      if (way_hit_buy_io[i]) begin
        buy_io_found = 1'b1;
        buy_io_entry = way_entries[i*ENTRY_W+:ENTRY_W];
        buy_io_location = location;
      end
      if (way_hit_sell_io[i]) begin
        sell_io_found = 1'b1;
        sell_io_entry = way_entries[i*ENTRY_W+:ENTRY_W];
        sell_io_location = location;
      end
    end
  end

  // Pick the lowest free way of the emptier bucket, table 0 on a tie, else the stash
  reg [WAY_COUNT_W-1:0] used0;
  reg [WAY_COUNT_W-1:0] used1;
  reg use_table1;
  reg [NUM_WAYS-1:0] free_ways;
  reg [WAY_W-1:0] free_way;
  reg [STASH_IDX_W-1:0] free_stash;

  always @* begin
    used0 = {WAY_COUNT_W{1'b0}};
    used1 = {WAY_COUNT_W{1'b0}};
    for (i = 0; i < NUM_WAYS; i = i + 1) begin
      used0 = used0 + {{(WAY_COUNT_W - 1) {1'b0}}, way_valid[i]};
      used1 = used1 + {{(WAY_COUNT_W - 1) {1'b0}}, way_valid[NUM_WAYS+i]};
    end
    use_table1 = (used1 < used0);
    free_ways  = use_table1 ? ~way_valid[NUM_RAMS-1:NUM_WAYS] : ~way_valid[NUM_WAYS-1:0];
    free_way   = {WAY_W{1'b0}};
    for (i = NUM_WAYS - 1; i >= 0; i = i - 1) begin
      if (free_ways[i]) free_way = i[WAY_W-1:0];
    end
    free_stash = {STASH_IDX_W{1'b0}};
    for (i = STASH_DEPTH - 1; i >= 0; i = i - 1) begin
      if (!stash_valid[i]) free_stash = i[STASH_IDX_W-1:0];
    end
    if (|free_ways) begin
      free_valid = 1'b1;
      free_location = way_location(use_table1, use_table1 ? bucket1 : bucket0, free_way);
    end else begin
      free_valid = !(&stash_valid);
      free_location = stash_location(free_stash);
    end
  end

endmodule
