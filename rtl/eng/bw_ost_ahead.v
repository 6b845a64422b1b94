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

    // First level of a side whose walker waits for the other side
    input wire                     hint,
    input wire                     hint_side,
    input wire [  `BW_INSTR_W-1:0] hint_instr,
    input wire [   `BW_TICK_W-1:0] hint_tick,
    input wire                     hint_io,
    input wire [`BW_LVL_LOC_W-1:0] hint_location,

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

    // A read to send in the next cycle: an entry aimed now, or a wanted one not sent now
    output wire issue_next,

    // Held entries that copy their side's cached level, for the bound checker
    output wire [1:0] held_cached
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
  wire [SLOTS-1:0] hint_known;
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
      assign hint_known[entry] = live[entry] && (hint_side == SIDE) && (location_reg[entry] == hint_location);
      assign drop[entry] = drop_all || (port_write && ((port_location == location_reg[entry]) || write_key)) ||
          (push_valid && push_key) || (read_arriving && (read_side == SIDE) && (read_location == location_reg[entry]));
    end
  endgenerate

  // Level of the op being decided; a location has at most one live entry of a side
  wire [SLOTS-1:0] found_live = found & live;
  wire [SLOTS-1:0] found_held = found & valid_reg;
  reg [`BW_LVL_ENTRY_W-1:0] found_entry;
  reg [`BW_INSTR_W-1:0] found_instr;
  reg [`BW_TICK_W-1:0] found_tick;
  integer f;
  always @(*) begin
    found_entry = {`BW_LVL_ENTRY_W{1'b0}};
    found_instr = {`BW_INSTR_W{1'b0}};
    found_tick  = {`BW_TICK_W{1'b0}};
    for (f = 0; f < SLOTS; f = f + 1) begin
      if (found_live[f]) begin
        found_entry = found_entry | entry_reg[f];
        found_instr = found_instr | instr_reg[f];
        found_tick  = found_tick | tick_reg[f];
      end
    end
  end
  assign find_held = (found_held != {SLOTS{1'b0}});
  assign find_live = (found_live != {SLOTS{1'b0}});
  assign find_entry = found_entry;
  assign find_sibling = ((found_live & sibling_reg) != {SLOTS{1'b0}});
  assign find_instr = found_instr;
  assign find_tick = found_tick;
  assign find_io = ((found_live & io_reg) != {SLOTS{1'b0}});

  // A new level takes the side's oldest entry once that one is no longer needed, and
  // waits otherwise, because the older levels are reached first. The op stays
  // presented, and the level's later ops ask again.
  wire request_cached = cache_valid[request_side] &&
      (request_location == (request_side ? cache_location_sell : cache_location_buy));
  wire [1:0] request_slot = next_slot_reg[request_side];
  wire [2:0] slot_onehot = (request_slot == 2'd0) ? 3'b001 : ((request_slot == 2'd1) ? 3'b010 : 3'b100);
  wire [SLOTS-1:0] target_onehot = request_side ? {slot_onehot, 3'b000} : {3'b000, slot_onehot};
  wire target = request && !request_cached && (known == {SLOTS{1'b0}}) && ((live & target_onehot) == {SLOTS{1'b0}});
  wire [1:0] request_slot_after = (request_slot == 2'd2) ? 2'd0 : request_slot + 2'd1;

  // A hint takes its side's oldest entry by the same rule, in a cycle in which no op of that
  // side is presented, so the two never aim at one entry
  wire hint_cached = cache_valid[hint_side] &&
      (hint_location == (hint_side ? cache_location_sell : cache_location_buy));
  wire [1:0] hint_slot = next_slot_reg[hint_side];
  wire [2:0] hint_slot_onehot = (hint_slot == 2'd0) ? 3'b001 : ((hint_slot == 2'd1) ? 3'b010 : 3'b100);
  wire [SLOTS-1:0] hint_onehot = hint_side ? {hint_slot_onehot, 3'b000} : {3'b000, hint_slot_onehot};
  wire hint_target = hint && !(request && (request_side == hint_side)) && !hint_cached &&
      (hint_known == {SLOTS{1'b0}}) && ((live & hint_onehot) == {SLOTS{1'b0}});
  wire [1:0] hint_slot_after = (hint_slot == 2'd2) ? 2'd0 : hint_slot + 2'd1;

  // Send each side's wanted entries oldest first, buy first
  wire [SLOTS-1:0] ready = want_reg & ~wait_reg & ~cached_now;
  function automatic [2:0] oldest_ready;
    input [2:0] ready_side;
    input [1:0] oldest;
    begin
      case (oldest)
        2'd1: oldest_ready = ready_side[1] ? 3'b010 : (ready_side[2] ? 3'b100 : (ready_side[0] ? 3'b001 : 3'b000));
        2'd2: oldest_ready = ready_side[2] ? 3'b100 : (ready_side[0] ? 3'b001 : (ready_side[1] ? 3'b010 : 3'b000));
        default: oldest_ready = ready_side[0] ? 3'b001 : (ready_side[1] ? 3'b010 : (ready_side[2] ? 3'b100 : 3'b000));
      endcase
    end
  endfunction
  wire [2:0] pick_buy = oldest_ready(ready[2:0], next_slot_reg[0]);
  wire [2:0] pick_sell = oldest_ready(ready[5:3], next_slot_reg[1]);
  wire [SLOTS-1:0] issue_onehot = (pick_buy != 3'b000) ? {3'b000, pick_buy} : {pick_sell, 3'b000};
  assign issue_valid = (ready != {SLOTS{1'b0}});
  assign issue_index = issue_onehot[0] ? 3'd0 : (issue_onehot[1] ? 3'd1 : (issue_onehot[2] ? 3'd2 :
      (issue_onehot[3] ? 3'd3 : (issue_onehot[4] ? 3'd4 : 3'd5))));
  reg [`BW_INSTR_W-1:0] issue_instr_mux;
  reg [`BW_TICK_W-1:0] issue_tick_mux;
  reg [`BW_LVL_LOC_W-1:0] issue_location_mux;
  integer i;
  always @(*) begin
    issue_instr_mux    = {`BW_INSTR_W{1'b0}};
    issue_tick_mux     = {`BW_TICK_W{1'b0}};
    issue_location_mux = {`BW_LVL_LOC_W{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (issue_onehot[i]) begin
        issue_instr_mux    = issue_instr_mux | instr_reg[i];
        issue_tick_mux     = issue_tick_mux | tick_reg[i];
        issue_location_mux = issue_location_mux | location_reg[i];
      end
    end
  end
  assign issue_instr = issue_instr_mux;
  assign issue_tick = issue_tick_mux;
  assign issue_location = issue_location_mux;

  // The answer belongs to the entry its tag names
  wire [SLOTS-1:0] arriving = {{(SLOTS - 1) {1'b0}}, arrive} << arrive_index;
  wire arrive_side = (arrive_index >= 3'd3);
  wire arrive_io = ((arriving & io_reg) != {SLOTS{1'b0}});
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
      wire aimed_request = target && target_onehot[slot];
      wire aimed = aimed_request || (hint_target && hint_onehot[slot]);
      wire send = issue_fire && issue_onehot[slot];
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
          location_reg[slot] <= aimed_request ? request_location : hint_location;
          instr_reg[slot]    <= aimed_request ? request_instr : hint_instr;
          tick_reg[slot]     <= aimed_request ? request_tick : hint_tick;
          io_reg[slot]       <= aimed_request ? request_io : hint_io;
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
    end else begin
      if (target) next_slot_reg[request_side] <= request_slot_after;
      if (hint_target) next_slot_reg[hint_side] <= hint_slot_after;
    end
  end

  wire [SLOTS-1:0] issue_left = ready & ~(issue_fire ? issue_onehot : {SLOTS{1'b0}});
  assign issue_next  = target || hint_target || (issue_left != {SLOTS{1'b0}});

  assign held_cached = {(valid_reg[5:3] & cached_now[5:3]) != 3'b000, (valid_reg[2:0] & cached_now[2:0]) != 3'b000};

endmodule
