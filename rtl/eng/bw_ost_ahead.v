// Level read-ahead entries

`include "bw_defs.vh"

module bw_ost_ahead (
    input wire clk,
    input wire rst_n,

    // Level of a presented walker op
    input wire                     request,
    input wire                     request_side,
    input wire [  `BW_INSTR_W-1:0] request_instr,
    input wire [   `BW_TICK_W-1:0] request_tick,
    input wire                     request_io,
    input wire [`BW_LVL_LOC_W-1:0] request_location,

    // Level each side's cache entry holds
    input wire [              1:0] cache_valid,
    input wire [`BW_LVL_LOC_W-1:0] cache_location_buy,
    input wire [`BW_LVL_LOC_W-1:0] cache_location_sell,

    // Entry of the op's level, and its use by the cache
    input  wire                       find_side,
    input  wire [  `BW_LVL_LOC_W-1:0] find_location,
    output wire                       find_held,
    output wire                       find_live,
    output wire [`BW_LVL_ENTRY_W-1:0] find_entry,
    output wire                       find_sibling,
    output wire [    `BW_INSTR_W-1:0] find_instr,
    output wire [     `BW_TICK_W-1:0] find_tick,
    output wire                       find_io,
    input  wire                       take,

    // Writes and reads that make an entry stale
    input wire drop_all,
    input wire port_write,
    input wire [`BW_LVL_LOC_W-1:0] port_location,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the key of a write is compared
    input wire [`BW_LVL_ENTRY_W-1:0] port_entry,
    input wire push_valid,
    input wire [`BW_LVL_ENTRY_W-1:0] push_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire read_arriving,
    input wire read_side,
    input wire [`BW_LVL_LOC_W-1:0] read_location,

    // Reads to send on the level port
    output wire                     issue_valid,
    output wire [              2:0] issue_index,
    output wire [  `BW_INSTR_W-1:0] issue_instr,
    output wire [   `BW_TICK_W-1:0] issue_tick,
    output wire [`BW_LVL_LOC_W-1:0] issue_location,
    input  wire                     issue_fire,

    // Answer of a read ahead, with every level found at its price
    input wire                       arrive,
    input wire [                2:0] arrive_index,
    input wire [`BW_LVL_ENTRY_W-1:0] arrive_entry,
    input wire                       arrive_buy_found,
    input wire                       arrive_sell_found,
    input wire                       arrive_buy_io_found,
    input wire                       arrive_sell_io_found,

    // Held entries of each side, and entries with a read in flight
    output wire [1:0] held,
    output wire [1:0] held_cached,
    output wire [5:0] in_flight
);

  // Three entries a side, in a ring per side; entry side * 3 + slot
  localparam integer PER_SIDE = 3;
  localparam integer SLOTS = 2 * PER_SIDE;

  reg [SLOTS-1:0] want_reg;
  reg [SLOTS-1:0] wait_reg;
  reg [SLOTS-1:0] stale_reg;
  reg [SLOTS-1:0] valid_reg;
  reg [`BW_LVL_LOC_W-1:0] location_reg[0:SLOTS-1];
  reg [`BW_INSTR_W-1:0] instr_reg[0:SLOTS-1];
  reg [`BW_TICK_W-1:0] tick_reg[0:SLOTS-1];
  reg [SLOTS-1:0] io_reg;
  reg [`BW_LVL_ENTRY_W-1:0] entry_reg[0:SLOTS-1];
  reg [SLOTS-1:0] sibling_reg;

  // Next entry of each side to take a request, which is also its oldest
  reg [1:0] next_slot_reg[0:1];

  // Compare every entry with the cache, the op's level and the request
  wire [SLOTS-1:0] live;
  wire [SLOTS-1:0] cached_now;
  wire [SLOTS-1:0] found;
  wire [SLOTS-1:0] known;
  wire [SLOTS-1:0] drop;
  genvar entry;
  generate
    for (entry = 0; entry < SLOTS; entry = entry + 1) begin : g_compare
      localparam [0:0] SIDE = (entry >= PER_SIDE) ? 1'b1 : 1'b0;
      wire [`BW_LVL_LOC_W-1:0] cache_location = SIDE ? cache_location_sell : cache_location_buy;
      wire write_key = (port_entry[`BW_LVL_SIDE] == SIDE) && (port_entry[`BW_LVL_INSTR] == instr_reg[entry]) &&
          (port_entry[`BW_LVL_TICK] == tick_reg[entry]);
      wire push_key = (push_entry[`BW_LVL_SIDE] == SIDE) && (push_entry[`BW_LVL_INSTR] == instr_reg[entry]) &&
          (push_entry[`BW_LVL_TICK] == tick_reg[entry]);
      assign live[entry] = want_reg[entry] || valid_reg[entry] || (wait_reg[entry] && !stale_reg[entry]);
      assign cached_now[entry] = cache_valid[SIDE] && (location_reg[entry] == cache_location);
      assign found[entry] = (find_side == SIDE) && (location_reg[entry] == find_location);
      assign known[entry] = live[entry] && (request_side == SIDE) && (location_reg[entry] == request_location);
      assign drop[entry] = drop_all || (port_write && ((port_location == location_reg[entry]) || write_key)) ||
          (push_valid && push_key) || (read_arriving && (read_side == SIDE) && (read_location == location_reg[entry]));
    end
  endgenerate

  // Level of the op being decided; a location has at most one live entry of a side
  wire [SLOTS-1:0] found_live = found & live;
  wire [SLOTS-1:0] found_held = found & valid_reg;
  reg [2:0] found_index;
  integer f;
  always @(*) begin
    found_index = 3'd0;
    for (f = SLOTS - 1; f >= 0; f = f - 1) begin
      if (found_live[f]) found_index = f[2:0];
    end
  end
  assign find_held = (found_held != {SLOTS{1'b0}});
  assign find_live = (found_live != {SLOTS{1'b0}});
  assign find_entry = entry_reg[found_index];
  assign find_sibling = sibling_reg[found_index];
  assign find_instr = instr_reg[found_index];
  assign find_tick = tick_reg[found_index];
  assign find_io = io_reg[found_index];

  // A new level takes the side's oldest entry once that one is no longer needed, and
  // waits otherwise, because the older levels are reached first. The op stays
  // presented, and the level's later ops ask again.
  wire request_cached = cache_valid[request_side] &&
      (request_location == (request_side ? cache_location_sell : cache_location_buy));
  wire [1:0] request_slot = next_slot_reg[request_side];
  wire [2:0] target_index = request_side ? {1'b0, request_slot} + 3'd3 : {1'b0, request_slot};
  wire target = request && !request_cached && (known == {SLOTS{1'b0}}) && !live[target_index];
  wire [1:0] request_slot_after = (request_slot == 2'd2) ? 2'd0 : request_slot + 2'd1;

  // Send each side's wanted entries oldest first, buy first
  wire [SLOTS-1:0] ready = want_reg & ~wait_reg & ~cached_now;
  wire [2:0] pick_index[0:1];
  wire [1:0] side_ready;
  genvar side;
  generate
    for (side = 0; side < 2; side = side + 1) begin : g_pick
      wire [2:0] side_wants = side ? ready[5:3] : ready[2:0];
      wire [1:0] first = next_slot_reg[side];
      wire [1:0] second = (first == 2'd2) ? 2'd0 : first + 2'd1;
      wire [1:0] third = (first == 2'd0) ? 2'd2 : first - 2'd1;
      wire [1:0] pick = side_wants[first] ? first : (side_wants[second] ? second : third);
      assign pick_index[side] = side ? {1'b0, pick} + 3'd3 : {1'b0, pick};
      assign side_ready[side] = (side_wants != 3'b000);
    end
  endgenerate
  wire issue_side = !side_ready[0];
  assign issue_index = pick_index[issue_side];
  assign issue_valid = (side_ready != 2'b00);
  assign issue_instr = instr_reg[issue_index];
  assign issue_tick = tick_reg[issue_index];
  assign issue_location = location_reg[issue_index];

  // The answer belongs to the entry its tag names
  wire [SLOTS-1:0] arriving = {{(SLOTS - 1) {1'b0}}, arrive} << arrive_index;
  wire arrive_side = (arrive_index >= 3'd3);
  wire arrive_io = io_reg[arrive_index];
  reg arrive_sibling;
  always @(*) begin
    case ({
      arrive_io, arrive_side
    })
      2'b01:   arrive_sibling = arrive_sell_io_found;
      2'b10:   arrive_sibling = arrive_buy_found;
      2'b11:   arrive_sibling = arrive_sell_found;
      default: arrive_sibling = arrive_buy_io_found;
    endcase
  end

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam [2:0] INDEX = slot;
      wire aimed = target && (target_index == INDEX);
      wire send = issue_fire && (issue_index == INDEX);
      wire keep = arriving[slot] && !stale_reg[slot] && !drop[slot] && !cached_now[slot];
      wire taken = take && found_held[slot];

      always @(posedge clk) begin
        if (!rst_n) begin
          want_reg[slot]  <= 1'b0;
          wait_reg[slot]  <= 1'b0;
          stale_reg[slot] <= 1'b0;
          valid_reg[slot] <= 1'b0;
        end else begin
          // Wanted until sent, or until the cache holds the level
          if (aimed) want_reg[slot] <= 1'b1;
          else if (send || drop_all || (want_reg[slot] && cached_now[slot])) want_reg[slot] <= 1'b0;

          // One read in flight, let go when its level is no longer wanted
          if (send) wait_reg[slot] <= 1'b1;
          else if (arriving[slot]) wait_reg[slot] <= 1'b0;
          if (send) stale_reg[slot] <= drop[slot] || aimed;
          else if (arriving[slot]) stale_reg[slot] <= 1'b0;
          else if (wait_reg[slot] && (drop[slot] || aimed)) stale_reg[slot] <= 1'b1;

          // Held from its answer until taken, dropped or replaced
          if (aimed || taken || drop[slot]) valid_reg[slot] <= 1'b0;
          else if (keep) valid_reg[slot] <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (aimed) begin
          location_reg[slot] <= request_location;
          instr_reg[slot]    <= request_instr;
          tick_reg[slot]     <= request_tick;
          io_reg[slot]       <= request_io;
        end
        if (arriving[slot]) begin
          entry_reg[slot]   <= arrive_entry;
          sibling_reg[slot] <= arrive_sibling;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      next_slot_reg[0] <= 2'd0;
      next_slot_reg[1] <= 2'd0;
    end else if (target) begin
      next_slot_reg[request_side] <= request_slot_after;
    end
  end

  assign held = {valid_reg[5:3] != 3'b000, valid_reg[2:0] != 3'b000};
  assign held_cached = {(valid_reg[5:3] & cached_now[5:3]) != 3'b000, (valid_reg[2:0] & cached_now[2:0]) != 3'b000};
  assign in_flight = wait_reg;

endmodule
