// Add decision and the entries it writes

`include "bw_defs.vh"

module bw_ost_add (
    // Op fields
    input wire [ `BW_INSTR_W-1:0] instr,
    input wire                    side,
    input wire                    otype,
    input wire [ `BW_PLACE_W-1:0] place,
    input wire [  `BW_TICK_W-1:0] tick,
    input wire                    io,
    input wire [   `BW_QTY_W-1:0] qty,
    input wire [`BW_HANDLE_W-1:0] handle,

    // Checks and probe results
    input wire                       key_found,
    input wire                       key_full,
    input wire                       store_full,
    input wire                       found,
    input wire [  `BW_LVL_LOC_W-1:0] found_location,
    // The key bits of a probed entry are rebuilt from the op
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`BW_LVL_ENTRY_W-1:0] found_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                       sibling,
    input wire                       room,
    input wire                       free_valid,
    input wire [  `BW_LVL_LOC_W-1:0] free_location,
    input wire [`BW_AGG_ENTRY_W-1:0] totals,

    // Outcome
    output reg  [   `BW_REASON_W-1:0] reason,
    output wire                       owed,
    output wire                       in_band,
    output wire                       new_level,
    output wire                       new_price,
    output wire [  `BW_LVL_LOC_W-1:0] level_location,
    output reg  [`BW_LVL_ENTRY_W-1:0] level_entry,
    output wire                       tail_valid,
    output wire [   `BW_HANDLE_W-1:0] tail,
    output wire [`BW_AGG_ENTRY_W-1:0] totals_next
);

  localparam integer COUNT_W = 16;
  localparam [`BW_SUM_W-`BW_QTY_W-1:0] SUM_PAD = {(`BW_SUM_W - `BW_QTY_W) {1'b0}};

  wire [`BW_AGG_Q_W-1:0] queue;
  wire [`BW_SUM_W-1:0] inband_now;

  wire [`BW_HANDLE_W-1:0] new_head;
  wire [COUNT_W-1:0] new_count;
  wire [`BW_SUM_W-1:0] new_total;
  wire [`BW_SUM_W-1:0] inband_total;

  bw_ost_queue u_queue (
      .totals     (totals),
      .otype      (otype),
      .place      (place),
      .io         (io),
      .queue_in   ({new_total, new_count, handle, new_head}),
      .inband_in  (inband_total),
      .inband     (inband_now),
      .in_band    (in_band),
      .queue      (queue),
      .totals_next(totals_next)
  );

  // A new level beside the other class's level of its price takes no price level
  assign new_level = in_band && !found;
  assign new_price = new_level && !sibling;

  // Checks in code order
  always @(*) begin
    if (key_found) reason = `BW_RSN_DUPLICATE_ID;
    else if (store_full) reason = `BW_RSN_STORE_FULL;
    else if (key_full) reason = `BW_RSN_ID_TABLE_FULL;
    else if (new_level && (!free_valid || (new_price && !room))) reason = `BW_RSN_LEVEL_TABLE_FULL;
    else reason = `BW_RSN_NONE;
  end

  assign owed = !key_found && !key_full;
  assign level_location = found ? found_location : free_location;

  // Queue the add joins, as head, tail, count and total
  wire [`BW_HANDLE_W-1:0] old_head = in_band ? (found ? found_entry[`BW_LVL_HEAD] : {`BW_HANDLE_W{1'b0}}) :
      queue[`BW_AGG_Q_HEAD];
  wire [`BW_HANDLE_W-1:0] old_tail = in_band ? found_entry[`BW_LVL_TAIL] : queue[`BW_AGG_Q_TAIL];
  wire [COUNT_W-1:0] old_count = in_band ? (found ? found_entry[`BW_LVL_COUNT] : {COUNT_W{1'b0}}) :
      queue[`BW_AGG_Q_COUNT];
  wire [`BW_SUM_W-1:0] old_total = in_band ? (found ? found_entry[`BW_LVL_QTY] : {`BW_SUM_W{1'b0}}) :
      queue[`BW_AGG_Q_TOTAL];

  assign tail_valid = (old_count != {COUNT_W{1'b0}});
  assign tail = old_tail;

  assign new_head = tail_valid ? old_head : handle;
  assign new_count = old_count + 1'b1;
  assign new_total = old_total + {SUM_PAD, qty};
  assign inband_total = inband_now + (in_band ? {SUM_PAD, qty} : {`BW_SUM_W{1'b0}});

  always @(*) begin
    level_entry = {`BW_LVL_ENTRY_W{1'b0}};
    level_entry[`BW_LVL_VALID] = 1'b1;
    level_entry[`BW_LVL_INSTR] = instr;
    level_entry[`BW_LVL_SIDE] = side;
    level_entry[`BW_LVL_TICK] = tick;
    level_entry[`BW_LVL_QTY] = new_total;
    level_entry[`BW_LVL_COUNT] = new_count;
    level_entry[`BW_LVL_HEAD] = new_head;
    level_entry[`BW_LVL_TAIL] = handle;
    level_entry[`BW_LVL_IO] = io;
  end


endmodule
