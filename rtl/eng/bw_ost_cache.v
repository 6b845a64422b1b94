// Level and totals caches and the level and totals ports

`include "bw_defs.vh"

module bw_ost_cache (
    input wire clk,
    input wire rst_n,

    // Current op
    input  wire [`BW_INSTR_W-1:0] op_instr,
    input  wire [ `BW_TICK_W-1:0] op_tick,
    input  wire                   op_side,
    input  wire                   in_issue,
    input  wire                   flush_all,
    input  wire                   flush_price,
    output wire                   flushing,
    input  wire                   idle,
    input  wire                   record_op,
    input  wire                   record_read,
    input  wire                   drop_all,
    input  wire                   drop_price,

    // Levels of presented walker ops to read ahead, and the op in its read cycle that may take one
    input wire                     ahead_request,
    input wire                     ahead_side,
    input wire [  `BW_INSTR_W-1:0] ahead_instr,
    input wire [   `BW_TICK_W-1:0] ahead_tick,
    input wire                     ahead_io,
    input wire [`BW_LVL_LOC_W-1:0] ahead_location,
    input wire                     ahead_read,
    input wire [`BW_LVL_LOC_W-1:0] ahead_read_location,

    // First level of a side whose walker waits, to read ahead
    input wire                     hint_valid,
    input wire                     hint_side,
    input wire [  `BW_INSTR_W-1:0] hint_instr,
    input wire [   `BW_TICK_W-1:0] hint_tick,
    input wire                     hint_io,
    input wire [`BW_LVL_LOC_W-1:0] hint_location,

    // Order just read
    input  wire                       order_side,
    input  wire [    `BW_INSTR_W-1:0] order_instr,
    input  wire [     `BW_TICK_W-1:0] order_tick,
    input  wire [    `BW_CLASS_W-1:0] order_class,
    input  wire [  `BW_LVL_LOC_W-1:0] order_level_location,
    output wire                       order_level_cached,
    output wire                       order_level_victim,
    output wire [`BW_LVL_ENTRY_W-1:0] order_level_entry,
    output wire                       order_totals_hit,
    output wire [`BW_AGG_ENTRY_W-1:0] order_totals_entry,
    output wire                       op_totals_hit,
    output wire [`BW_AGG_ENTRY_W-1:0] op_totals_entry,

    // Probe result, live in the cycle it arrives
    output wire                       probe_buy_found,
    output wire [  `BW_LVL_LOC_W-1:0] probe_buy_location,
    output wire [`BW_LVL_ENTRY_W-1:0] probe_buy_entry,
    output wire                       probe_sell_found,
    output wire [  `BW_LVL_LOC_W-1:0] probe_sell_location,
    output wire [`BW_LVL_ENTRY_W-1:0] probe_sell_entry,
    output wire                       probe_buy_io_found,
    output wire [  `BW_LVL_LOC_W-1:0] probe_buy_io_location,
    output wire [`BW_LVL_ENTRY_W-1:0] probe_buy_io_entry,
    output wire                       probe_sell_io_found,
    output wire [  `BW_LVL_LOC_W-1:0] probe_sell_io_location,
    output wire [`BW_LVL_ENTRY_W-1:0] probe_sell_io_entry,
    output wire                       probe_room,
    output wire                       probe_free_valid,
    output wire [  `BW_LVL_LOC_W-1:0] probe_free_location,

    // Requests raised this cycle, and where pending ones point
    input  wire                     new_level_read,
    input  wire                     new_level_probe,
    input  wire                     new_totals_read,
    input  wire [`BW_LVL_LOC_W-1:0] read_location,
    input  wire                     totals_side,
    input  wire [  `BW_INSTR_W-1:0] totals_instr,
    input  wire                     pending_side,
    input  wire [  `BW_INSTR_W-1:0] pending_instr,
    input  wire [`BW_LVL_LOC_W-1:0] pending_location,
    output wire                     busy_next,
    output wire                     level_waiting,

    // Committed changes
    input wire                       level_update,
    input wire [`BW_LVL_ENTRY_W-1:0] level_update_entry,
    input wire                       totals_remove,
    input wire [`BW_AGG_ENTRY_W-1:0] totals_remove_entry,
    input wire                       totals_place,
    input wire [`BW_AGG_ENTRY_W-1:0] totals_place_entry,

    // Oldest queued level write
    input  wire                       level_write_valid,
    input  wire                       level_write_more,
    output wire                       level_write_pop,
    input  wire                       level_write_create,
    input  wire                       level_push_valid,
    // Only the key and valid bit of a queued write are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`BW_LVL_ENTRY_W-1:0] level_push_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       level_write_price,
    input  wire [  `BW_LVL_LOC_W-1:0] level_write_location,
    input  wire [`BW_LVL_ENTRY_W-1:0] level_write_entry,
    input  wire                       level_write_found,
    input  wire [      `BW_SUM_W-1:0] level_write_qty,

    // Level table
    output wire                       lvl_req_valid,
    output wire                       lvl_req_wanted,
    output wire                       lvl_req_urgent,
    input  wire                       lvl_req_ready,
    output reg  [                1:0] lvl_req_cmd,
    output reg  [    `BW_INSTR_W-1:0] lvl_req_instrument,
    output reg  [     `BW_TICK_W-1:0] lvl_req_tick,
    output reg  [  `BW_LVL_LOC_W-1:0] lvl_req_location,
    output reg  [`BW_LVL_ENTRY_W-1:0] lvl_req_entry,
    output reg                        lvl_req_create,
    output reg                        lvl_req_price,
    input  wire                       lvl_rsp_valid,
    input  wire                       lvl_rsp_buy_found,
    input  wire [  `BW_LVL_LOC_W-1:0] lvl_rsp_buy_location,
    input  wire [`BW_LVL_ENTRY_W-1:0] lvl_rsp_buy_entry,
    input  wire                       lvl_rsp_sell_found,
    input  wire [  `BW_LVL_LOC_W-1:0] lvl_rsp_sell_location,
    input  wire [`BW_LVL_ENTRY_W-1:0] lvl_rsp_sell_entry,
    input  wire                       lvl_rsp_buy_io_found,
    input  wire [  `BW_LVL_LOC_W-1:0] lvl_rsp_buy_io_location,
    input  wire [`BW_LVL_ENTRY_W-1:0] lvl_rsp_buy_io_entry,
    input  wire                       lvl_rsp_sell_io_found,
    input  wire [  `BW_LVL_LOC_W-1:0] lvl_rsp_sell_io_location,
    input  wire [`BW_LVL_ENTRY_W-1:0] lvl_rsp_sell_io_entry,
    input  wire                       lvl_rsp_room,
    input  wire                       lvl_rsp_free_valid,
    input  wire [  `BW_LVL_LOC_W-1:0] lvl_rsp_free_location,
    input  wire [`BW_LVL_ENTRY_W-1:0] lvl_rsp_read_entry,

    // Queues and totals
    output wire                       agg_req_valid,
    input  wire                       agg_req_ready,
    output reg                        agg_req_write,
    output reg  [    `BW_INSTR_W-1:0] agg_req_instrument,
    output reg                        agg_req_side,
    output reg  [`BW_AGG_ENTRY_W-1:0] agg_req_entry,
    input  wire                       agg_rsp_valid,
    input  wire [`BW_AGG_ENTRY_W-1:0] agg_rsp_entry,

    // Level writes as the table takes them, with the level as it stood
    output wire                   lvl_change_valid,
    output wire [`BW_INSTR_W-1:0] lvl_change_instrument,
    output wire                   lvl_change_side,
    output wire                   lvl_change_io,
    output wire [ `BW_TICK_W-1:0] lvl_change_tick,
    output reg                    lvl_change_found,
    output reg  [  `BW_SUM_W-1:0] lvl_change_qty,

    // Level creations and removals held here and in the write queue
    input  wire [2:0] queue_removed,
    input  wire [2:0] queue_removed_stash,
    input  wire [2:0] queue_created,
    input  wire [2:0] queue_created_stash,
    output wire [3:0] levels_held_removed,
    output wire [3:0] stash_held_removed,
    output wire [2:0] levels_held_created,
    output wire [2:0] stash_held_created
);

  localparam integer TAG_COUNT_W = 2;
  localparam integer TAG_W = 4;
  localparam [TAG_W-1:0] TAG_READ = 4'd0;
  localparam [TAG_W-1:0] TAG_PROBE = 4'd1;

  // Requests still to send
  reg level_read_todo_reg;
  reg level_probe_todo_reg;
  reg totals_wb_todo_reg;
  reg totals_read_todo_reg;
  reg totals_wait_reg;

  // Level reads and probes in flight, at most three, oldest tag in bits 1:0. A tag is
  // TAG_READ, TAG_PROBE or a read ahead with its entry in bits 2:0 and bit 3 set.
  reg [TAG_COUNT_W-1:0] level_count_reg;
  reg [TAG_COUNT_W-1:0] seq_count_reg;
  reg [3*TAG_W-1:0] level_tag_reg;

  // A replacement that waits for its side's victim buffer to drain, and a level read
  // that a read-ahead entry serves
  reg capture_wait_reg;
  reg capture_side_reg;
  reg serve_reg;

  // Probe result
  reg probe_buy_found_reg;
  reg [`BW_LVL_LOC_W-1:0] probe_buy_location_reg;
  reg [`BW_LVL_ENTRY_W-1:0] probe_buy_entry_reg;
  reg probe_sell_found_reg;
  reg [`BW_LVL_LOC_W-1:0] probe_sell_location_reg;
  reg [`BW_LVL_ENTRY_W-1:0] probe_sell_entry_reg;
  reg probe_buy_io_found_reg;
  reg [`BW_LVL_LOC_W-1:0] probe_buy_io_location_reg;
  reg [`BW_LVL_ENTRY_W-1:0] probe_buy_io_entry_reg;
  reg probe_sell_io_found_reg;
  reg [`BW_LVL_LOC_W-1:0] probe_sell_io_location_reg;
  reg [`BW_LVL_ENTRY_W-1:0] probe_sell_io_entry_reg;
  reg probe_room_reg;
  reg probe_free_valid_reg;
  reg [`BW_LVL_LOC_W-1:0] probe_free_location_reg;

  // One entry per side, with the level as the table holds it
  reg [1:0] level_valid_reg;
  reg [1:0] level_dirty_reg;
  reg [`BW_LVL_LOC_W-1:0] level_location_reg[0:1];
  reg [`BW_LVL_ENTRY_W-1:0] level_entry_reg[0:1];
  reg [1:0] level_table_found_reg;
  reg [`BW_SUM_W-1:0] level_table_qty_reg[0:1];
  reg [1:0] level_sibling_reg;
  reg [1:0] level_price_reg;
  reg [1:0] totals_valid_reg;
  reg [1:0] totals_dirty_reg;
  reg [`BW_INSTR_W-1:0] totals_instr_reg[0:1];
  reg [`BW_AGG_ENTRY_W-1:0] totals_entry_reg[0:1];

  // Replaced entries waiting for their write-back, one level entry per side
  reg [1:0] level_wb_todo_reg;
  reg [`BW_LVL_LOC_W-1:0] victim_level_location_reg[0:1];
  reg [`BW_LVL_ENTRY_W-1:0] victim_level_entry_reg[0:1];
  reg [1:0] victim_table_found_reg;
  reg [`BW_SUM_W-1:0] victim_table_qty_reg[0:1];
  reg [1:0] victim_price_reg;
  reg [`BW_INSTR_W-1:0] victim_totals_instr_reg;
  reg victim_totals_side_reg;
  reg [`BW_AGG_ENTRY_W-1:0] victim_totals_entry_reg;

  // Responses are used in the cycle they arrive, the captured copy after
  wire [TAG_W-1:0] oldest_tag = level_tag_reg[TAG_W-1:0];
  wire probe_arriving = lvl_rsp_valid && (oldest_tag == TAG_PROBE);
  wire read_arriving = lvl_rsp_valid && (oldest_tag == TAG_READ);
  wire ahead_arriving = lvl_rsp_valid && oldest_tag[3];
  wire [2:0] ahead_arriving_index = oldest_tag[2:0];

  assign probe_buy_found = probe_arriving ? lvl_rsp_buy_found : probe_buy_found_reg;
  assign probe_buy_location = probe_arriving ? lvl_rsp_buy_location : probe_buy_location_reg;
  assign probe_buy_entry = probe_arriving ? lvl_rsp_buy_entry : probe_buy_entry_reg;
  assign probe_sell_found = probe_arriving ? lvl_rsp_sell_found : probe_sell_found_reg;
  assign probe_sell_location = probe_arriving ? lvl_rsp_sell_location : probe_sell_location_reg;
  assign probe_sell_entry = probe_arriving ? lvl_rsp_sell_entry : probe_sell_entry_reg;
  assign probe_buy_io_found = probe_arriving ? lvl_rsp_buy_io_found : probe_buy_io_found_reg;
  assign probe_buy_io_location = probe_arriving ? lvl_rsp_buy_io_location : probe_buy_io_location_reg;
  assign probe_buy_io_entry = probe_arriving ? lvl_rsp_buy_io_entry : probe_buy_io_entry_reg;
  assign probe_sell_io_found = probe_arriving ? lvl_rsp_sell_io_found : probe_sell_io_found_reg;
  assign probe_sell_io_location = probe_arriving ? lvl_rsp_sell_io_location : probe_sell_io_location_reg;
  assign probe_sell_io_entry = probe_arriving ? lvl_rsp_sell_io_entry : probe_sell_io_entry_reg;
  assign probe_room = probe_arriving ? lvl_rsp_room : probe_room_reg;
  assign probe_free_valid = probe_arriving ? lvl_rsp_free_valid : probe_free_valid_reg;
  assign probe_free_location = probe_arriving ? lvl_rsp_free_location : probe_free_location_reg;

  // Read-ahead entries
  wire find_side = serve_reg ? pending_side : op_side;
  wire [`BW_LVL_LOC_W-1:0] find_location = serve_reg ? pending_location : ahead_read_location;
  wire find_held;
  wire find_live;
  wire [`BW_LVL_ENTRY_W-1:0] find_entry;
  wire find_sibling;
  wire [`BW_INSTR_W-1:0] find_instr;
  wire [`BW_TICK_W-1:0] find_tick;
  wire find_io;
  wire ahead_issue_valid;
  wire [2:0] ahead_issue_index;
  wire [`BW_INSTR_W-1:0] ahead_issue_instr;
  wire [`BW_TICK_W-1:0] ahead_issue_tick;
  wire [`BW_LVL_LOC_W-1:0] ahead_issue_location;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  wire [1:0] ahead_held_cached;
  wire ahead_issue_next;
  /* verilator lint_on UNUSEDSIGNAL */

  // An op takes its level from a held read ahead when the cache misses it. The choice
  // uses the location the op carries, so that it waits for no store read. The entry
  // replaced goes to the side's victim buffer, which must be free for a dirty one, and
  // a buffer that still holds the other class's level at that price would change the
  // held entry's flag.
  wire ahead_cached = level_valid_reg[op_side] && (level_location_reg[op_side] == ahead_read_location);
  wire [1:0] victim_busy = level_wb_todo_reg;
  wire find_dirty = level_valid_reg[find_side] && level_dirty_reg[find_side];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BW_LVL_ENTRY_W-1:0] find_victim = victim_level_entry_reg[find_side];
  /* verilator lint_on UNUSEDSIGNAL */
  wire find_victim_key = victim_busy[find_side] && (find_victim[`BW_LVL_INSTR] == find_instr) &&
      (find_victim[`BW_LVL_TICK] == find_tick);
  wire take_ok = find_held && !(find_dirty && victim_busy[find_side]) && !find_victim_key;
  wire ahead_hit = ahead_read && !serve_reg && take_ok && !ahead_cached;

  // A level read of an op whose level a read-ahead entry holds, awaits or wants is
  // served from that entry once it is held and can be taken, and otherwise sent
  wire serve_start = new_level_read && ahead_read && find_live;
  wire serve_take = serve_reg && take_ok;
  wire serve_lost = serve_reg && !find_live;
  wire ahead_take = ahead_hit || serve_take;
  wire serve_next = serve_start || (serve_reg && !serve_take && !serve_lost);

  // Entries for the order just read and for the op's own side
  // A served read, like a read, may let its op commit in the cycle it is taken
  assign order_level_cached = ahead_take ||
      (level_valid_reg[order_side] && (level_location_reg[order_side] == order_level_location));
  // The order's level still waits in a victim buffer for its write-back
  assign order_level_victim = (victim_busy[0] && (victim_level_location_reg[0] == order_level_location)) ||
      (victim_busy[1] && (victim_level_location_reg[1] == order_level_location));
  assign order_level_entry = ahead_take ? find_entry :
      ((read_arriving && (pending_side == order_side)) ? lvl_rsp_read_entry : level_entry_reg[order_side]);
  assign order_totals_hit = totals_valid_reg[order_side] && (totals_instr_reg[order_side] == order_instr);
  assign order_totals_entry = (agg_rsp_valid && (pending_side == order_side)) ? agg_rsp_entry :
      totals_entry_reg[order_side];
  assign op_totals_hit = totals_valid_reg[op_side] && (totals_instr_reg[op_side] == op_instr);
  assign op_totals_entry = (agg_rsp_valid && (pending_side == op_side)) ? agg_rsp_entry : totals_entry_reg[op_side];

  // A read or a taken read ahead that replaces a dirty entry writes the old one back. A
  // read that finds its side's victim buffer still full waits until it has drained,
  // because the read may land before the old write-back leaves.
  wire read_wb = new_level_read && level_valid_reg[order_side] && level_dirty_reg[order_side];
  wire capture_late = capture_wait_reg && !victim_busy[capture_side_reg];
  wire ahead_wb = ahead_take && find_dirty && !capture_late;
  wire new_level_wb = (read_wb && !victim_busy[order_side]) || ahead_wb || capture_late;
  wire wb_side = capture_late ? capture_side_reg : (ahead_wb ? find_side : order_side);
  wire capture_wait_next = capture_wait_reg ? victim_busy[capture_side_reg] : (read_wb && victim_busy[order_side]);

  // A taken read ahead lets its op commit while its write-back waits, so a later read
  // waits for every write-back in case it reads the same level
  wire read_blocked = capture_wait_reg || (victim_busy != 2'b00);
  wire new_totals_wb = new_totals_read && totals_valid_reg[totals_side] && totals_dirty_reg[totals_side];

  // A placing op flushes a cached level only when it is removed or is the
  // op's own price, because only those change what its probe returns
  reg [1:0] level_drop;
  integer side;
  always @(*) begin
    for (side = 0; side < 2; side = side + 1) begin
      level_drop[side] = !level_entry_reg[side][`BW_LVL_VALID] ||
          ((level_entry_reg[side][`BW_LVL_INSTR] == op_instr) && (level_entry_reg[side][`BW_LVL_TICK] == op_tick));
    end
  end
  wire [1:0] flush_level_mask = flush_all ? level_dirty_reg : (flush_price ? (level_dirty_reg & level_drop) : 2'b00);
  wire flush_level = (flush_level_mask != 2'b00);
  wire flush_totals = flush_all && (totals_dirty_reg != 2'b00);
  // A notice op also waits for the victim buffer, so that its listeners see every write
  assign flushing = flush_level || flush_totals || (flush_all && (level_wb_todo_reg != 2'b00));

  // With no op in the sequencer, write dirty entries back so the tables catch
  // up with the committed book; the entries stay valid for later hits
  wire [1:0] write_back_mask = in_issue ? flush_level_mask : (idle ? level_dirty_reg : 2'b00);
  wire level_write_back = (write_back_mask != 2'b00);
  wire totals_write_back = in_issue ? flush_totals : (idle && (totals_dirty_reg != 2'b00));

  // Level port: queued write, flush, read, read ahead or write-back, probe

  wire want_level_wb = (level_wb_todo_reg != 2'b00);
  wire wb_pick = !level_wb_todo_reg[0];
  wire want_level_read = level_read_todo_reg || (new_level_read && !serve_start) || serve_lost;
  wire want_level_probe = level_probe_todo_reg || new_level_probe;
  wire want_level_ahead = ahead_issue_valid;
  wire read_go = want_level_read && !read_blocked;
  wire flush_level_side = !write_back_mask[0];
  wire level_from_queue = level_write_valid;
  wire level_from_flush = !level_from_queue && level_write_back;
  wire level_from_read = !level_from_queue && !level_from_flush && read_go;
  // A read ahead goes before a write-back unless an op's read or probe waits for that
  // write-back. A read ahead that passes a write of its level is let go as stale.
  wire ahead_first = !want_level_read && !want_level_probe && want_level_ahead;
  wire level_from_wb = !level_from_queue && !level_from_flush && !read_go && want_level_wb && !ahead_first;
  wire level_from_probe = !level_from_queue && !level_from_flush && !want_level_read && !want_level_wb &&
      want_level_probe;
  wire level_from_ahead = !level_from_queue && !level_from_flush && ahead_first;
  assign lvl_req_valid = level_from_queue || level_from_flush || level_from_wb || level_from_read ||
      level_from_probe || level_from_ahead;
  wire level_fire = lvl_req_valid && lvl_req_ready;
  wire seq_issue = level_fire && (level_from_read || level_from_probe);
  wire ahead_fire = level_fire && level_from_ahead;
  wire level_issue = seq_issue || ahead_fire;
  assign level_write_pop = level_write_valid && lvl_req_ready;
  // Send the level's key with a read, so that the read also finds the level of the
  // other class at that price
  reg  [`BW_INSTR_W-1:0] read_instr_reg;
  reg  [ `BW_TICK_W-1:0] read_tick_reg;
  wire [`BW_INSTR_W-1:0] read_instr = new_level_read ? order_instr : read_instr_reg;
  wire [ `BW_TICK_W-1:0] read_tick = new_level_read ? order_tick : read_tick_reg;

  always @(*) begin
    lvl_req_cmd        = `BW_LVLREQ_WRITE;
    lvl_req_instrument = op_instr;
    lvl_req_tick       = op_tick;
    lvl_req_location   = level_write_location;
    lvl_req_entry      = level_write_entry;
    lvl_req_create     = 1'b0;
    lvl_req_price      = level_write_price;
    lvl_change_found   = level_write_found;
    lvl_change_qty     = level_write_qty;
    if (level_from_queue) begin
      lvl_req_create = level_write_create;
    end else if (level_from_flush) begin
      lvl_req_location = level_location_reg[flush_level_side];
      lvl_req_entry    = level_entry_reg[flush_level_side];
      lvl_req_price    = level_price_reg[flush_level_side];
      lvl_change_found = level_table_found_reg[flush_level_side];
      lvl_change_qty   = level_table_qty_reg[flush_level_side];
    end else if (level_from_wb) begin
      lvl_req_location = victim_level_location_reg[wb_pick];
      lvl_req_entry    = victim_level_entry_reg[wb_pick];
      lvl_req_price    = victim_price_reg[wb_pick];
      lvl_change_found = victim_table_found_reg[wb_pick];
      lvl_change_qty   = victim_table_qty_reg[wb_pick];
    end else if (level_from_read) begin
      lvl_req_cmd        = `BW_LVLREQ_READ;
      lvl_req_instrument = read_instr;
      lvl_req_tick       = read_tick;
      lvl_req_location   = read_location;
    end else if (level_from_probe) begin
      lvl_req_cmd = `BW_LVLREQ_PROBE;
    end else if (level_from_ahead) begin
      lvl_req_cmd        = `BW_LVLREQ_READ;
      lvl_req_instrument = ahead_issue_instr;
      lvl_req_tick       = ahead_issue_tick;
      lvl_req_location   = ahead_issue_location;
    end
    if (!lvl_change_found) lvl_change_qty = {`BW_SUM_W{1'b0}};
  end

  // Announce every level write as the table takes it
  assign lvl_change_valid = level_fire && (lvl_req_cmd == `BW_LVLREQ_WRITE);
  assign lvl_change_instrument = lvl_req_entry[`BW_LVL_INSTR];
  assign lvl_change_side = lvl_req_entry[`BW_LVL_SIDE];
  assign lvl_change_io = lvl_req_entry[`BW_LVL_IO];
  assign lvl_change_tick = lvl_req_entry[`BW_LVL_TICK];

  // Totals port: flush, read, write-back

  wire want_totals_wb = totals_wb_todo_reg || new_totals_wb;
  wire want_totals_read = totals_read_todo_reg || new_totals_read;
  wire flush_totals_side = !totals_dirty_reg[0];
  wire totals_from_flush = totals_write_back;
  wire totals_from_read = !totals_from_flush && want_totals_read;
  wire totals_from_wb = !totals_from_flush && !want_totals_read && want_totals_wb;
  assign agg_req_valid = totals_from_flush || totals_from_wb || totals_from_read;
  wire totals_fire = agg_req_valid && agg_req_ready;

  always @(*) begin
    agg_req_write      = `BW_AGGREQ_WRITE;
    agg_req_instrument = totals_instr_reg[flush_totals_side];
    agg_req_side       = flush_totals_side;
    agg_req_entry      = totals_entry_reg[flush_totals_side];
    if (totals_from_wb) begin
      agg_req_instrument = victim_totals_instr_reg;
      agg_req_side       = victim_totals_side_reg;
      agg_req_entry      = victim_totals_entry_reg;
    end else if (totals_from_read) begin
      agg_req_write      = `BW_AGGREQ_READ;
      agg_req_instrument = totals_instr;
      agg_req_side       = totals_side;
    end
  end

  // Requests and responses outstanding

  reg [1:0] level_wb_todo_next;
  always @(*) begin
    level_wb_todo_next = level_wb_todo_reg;
    if (level_from_wb && lvl_req_ready) level_wb_todo_next[wb_pick] = 1'b0;
    if (new_level_wb) level_wb_todo_next[wb_side] = 1'b1;
  end
  wire level_read_todo_next = want_level_read && !(level_from_read && lvl_req_ready);
  wire level_probe_todo_next = want_level_probe && !(level_from_probe && lvl_req_ready);
  wire totals_wb_todo_next = want_totals_wb && !(totals_from_wb && agg_req_ready);
  wire totals_read_todo_next = want_totals_read && !(totals_from_read && agg_req_ready);
  wire [TAG_COUNT_W-1:0] level_count_next = level_count_reg + {{(TAG_COUNT_W - 1) {1'b0}}, level_issue} -
      {{(TAG_COUNT_W - 1) {1'b0}}, lvl_rsp_valid};
  wire seq_answer = read_arriving || probe_arriving;
  wire [TAG_COUNT_W-1:0] seq_count_next = seq_count_reg + {{(TAG_COUNT_W - 1) {1'b0}}, seq_issue} -
      {{(TAG_COUNT_W - 1) {1'b0}}, seq_answer};
  wire totals_wait_next = (totals_wait_reg && !agg_rsp_valid) || (totals_fire && totals_from_read);
  // The op waits for its own reads and probes, never for a read ahead
  assign busy_next = (level_wb_todo_next != 2'b00) || level_read_todo_next || serve_next || level_probe_todo_next || totals_wb_todo_next ||
      totals_read_todo_next || (seq_count_next != {TAG_COUNT_W{1'b0}}) || totals_wait_next || capture_wait_next;
  assign level_waiting = (level_count_reg != {TAG_COUNT_W{1'b0}});

  // Shift out the answered tag, place a new one behind the rest
  wire [TAG_W-1:0] issue_tag = level_from_ahead ? {1'b1, ahead_issue_index} : (level_from_probe ? TAG_PROBE : TAG_READ);
  wire [TAG_COUNT_W-1:0] tag_slot = level_count_reg - {{(TAG_COUNT_W - 1) {1'b0}}, lvl_rsp_valid};
  reg [3*TAG_W-1:0] level_tag_next;
  always @(*) begin
    level_tag_next = lvl_rsp_valid ? {{TAG_W{1'b0}}, level_tag_reg[3*TAG_W-1:TAG_W]} : level_tag_reg;
    if (level_issue) begin
      case (tag_slot)
        2'd0:    level_tag_next[TAG_W-1:0] = issue_tag;
        2'd1:    level_tag_next[2*TAG_W-1:TAG_W] = issue_tag;
        default: level_tag_next[3*TAG_W-1:2*TAG_W] = issue_tag;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      level_wb_todo_reg    <= 2'b00;
      level_read_todo_reg  <= 1'b0;
      level_probe_todo_reg <= 1'b0;
      totals_wb_todo_reg   <= 1'b0;
      totals_read_todo_reg <= 1'b0;
      totals_wait_reg      <= 1'b0;
      level_count_reg      <= {TAG_COUNT_W{1'b0}};
      seq_count_reg        <= {TAG_COUNT_W{1'b0}};
      level_tag_reg        <= {3 * TAG_W{1'b0}};
      capture_wait_reg     <= 1'b0;
      serve_reg            <= 1'b0;
    end else begin
      level_wb_todo_reg    <= level_wb_todo_next;
      level_read_todo_reg  <= level_read_todo_next;
      level_probe_todo_reg <= level_probe_todo_next;
      totals_wb_todo_reg   <= totals_wb_todo_next;
      totals_read_todo_reg <= totals_read_todo_next;
      totals_wait_reg      <= totals_wait_next;
      level_count_reg      <= level_count_next;
      seq_count_reg        <= seq_count_next;
      level_tag_reg        <= level_tag_next;
      capture_wait_reg     <= capture_wait_next;
      serve_reg            <= serve_next;
      if (read_wb && victim_busy[order_side]) capture_side_reg <= order_side;
    end
  end

  // Capture probe results
  always @(posedge clk) begin
    if (probe_arriving) begin
      probe_buy_found_reg        <= lvl_rsp_buy_found;
      probe_buy_location_reg     <= lvl_rsp_buy_location;
      probe_buy_entry_reg        <= lvl_rsp_buy_entry;
      probe_sell_found_reg       <= lvl_rsp_sell_found;
      probe_sell_location_reg    <= lvl_rsp_sell_location;
      probe_sell_entry_reg       <= lvl_rsp_sell_entry;
      probe_buy_io_found_reg     <= lvl_rsp_buy_io_found;
      probe_buy_io_location_reg  <= lvl_rsp_buy_io_location;
      probe_buy_io_entry_reg     <= lvl_rsp_buy_io_entry;
      probe_sell_io_found_reg    <= lvl_rsp_sell_io_found;
      probe_sell_io_location_reg <= lvl_rsp_sell_io_location;
      probe_sell_io_entry_reg    <= lvl_rsp_sell_io_entry;
      probe_room_reg             <= lvl_rsp_room;
      probe_free_valid_reg       <= lvl_rsp_free_valid;
      probe_free_location_reg    <= lvl_rsp_free_location;
    end
  end

  // Track whether the other class's level at a cached level's price is live. A read
  // takes it from the table, unless the entry the read replaces is that level with
  // a change the table has not yet seen.
  wire order_io = (order_class == `BW_CLASS_IO);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BW_LVL_ENTRY_W-1:0] replaced_entry = level_entry_reg[order_side];
  /* verilator lint_on UNUSEDSIGNAL */
  wire replaced_sibling = level_valid_reg[order_side] && level_dirty_reg[order_side] &&
      (replaced_entry[`BW_LVL_INSTR] == order_instr) && (replaced_entry[`BW_LVL_TICK] == order_tick) &&
      (replaced_entry[`BW_LVL_IO] != order_io);
  reg read_io_reg;
  reg read_override_reg;
  reg read_override_live_reg;

  always @(posedge clk) begin
    if (new_level_read) begin
      read_instr_reg         <= order_instr;
      read_tick_reg          <= order_tick;
      read_io_reg            <= order_io;
      read_override_reg      <= replaced_sibling;
      read_override_live_reg <= replaced_entry[`BW_LVL_VALID];
    end
  end

  reg table_sibling;
  always @(*) begin
    case ({
      read_io_reg, pending_side
    })
      2'b01:   table_sibling = lvl_rsp_sell_io_found;
      2'b10:   table_sibling = lvl_rsp_buy_found;
      2'b11:   table_sibling = lvl_rsp_sell_found;
      default: table_sibling = lvl_rsp_buy_io_found;
    endcase
  end
  wire read_sibling = read_override_reg ? read_override_live_reg : table_sibling;

  // A level read ahead takes the flag from the table in the same way, and from the
  // entry it replaces when that is its other level with changes not yet written
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BW_LVL_ENTRY_W-1:0] ahead_replaced = level_entry_reg[find_side];
  /* verilator lint_on UNUSEDSIGNAL */
  wire ahead_override = find_dirty && (ahead_replaced[`BW_LVL_INSTR] == find_instr) &&
      (ahead_replaced[`BW_LVL_TICK] == find_tick) && (ahead_replaced[`BW_LVL_IO] != find_io);
  wire ahead_sibling = ahead_override ? ahead_replaced[`BW_LVL_VALID] : find_sibling;

  // A removal may commit in the cycle its level's read arrives
  wire order_sibling = ahead_take ? ahead_sibling :
      ((read_arriving && (pending_side == order_side)) ? read_sibling : level_sibling_reg[order_side]);

  // A level created or removed by a queued write is the other level of a cached one
  wire [1:0] push_sibling_hit;
  genvar hit_side;
  generate
    for (hit_side = 0; hit_side < 2; hit_side = hit_side + 1) begin : g_push_sibling
      assign push_sibling_hit[hit_side] = level_push_valid && level_valid_reg[hit_side] &&
          (level_push_entry[`BW_LVL_SIDE] == hit_side) &&
          (level_push_entry[`BW_LVL_INSTR] == level_entry_reg[hit_side][`BW_LVL_INSTR]) &&
          (level_push_entry[`BW_LVL_TICK] == level_entry_reg[hit_side][`BW_LVL_TICK]) &&
          (level_push_entry[`BW_LVL_IO] != level_entry_reg[hit_side][`BW_LVL_IO]);
    end
  endgenerate


  // A removal held in the cache takes a price level with it when no other level is left there
  always @(posedge clk) begin
    if (read_arriving) level_sibling_reg[pending_side] <= read_sibling;
    if (ahead_take) level_sibling_reg[find_side] <= ahead_sibling;
    if (push_sibling_hit[0]) level_sibling_reg[0] <= level_push_entry[`BW_LVL_VALID];
    if (push_sibling_hit[1]) level_sibling_reg[1] <= level_push_entry[`BW_LVL_VALID];
    if (level_update && !level_update_entry[`BW_LVL_VALID])
      level_price_reg[order_side] <= !order_sibling;
    if (new_level_wb) victim_price_reg[wb_side] <= level_price_reg[wb_side];
  end

  // Cache flags

  always @(posedge clk) begin
    if (!rst_n) begin
      level_valid_reg  <= 2'b00;
      level_dirty_reg  <= 2'b00;
      totals_valid_reg <= 2'b00;
      totals_dirty_reg <= 2'b00;
    end else begin
      // Write-backs leave the entry clean
      if (level_fire && level_from_flush) level_dirty_reg[flush_level_side] <= 1'b0;
      if (totals_fire && totals_from_flush) totals_dirty_reg[flush_totals_side] <= 1'b0;

      // A replaced entry moves to the victim buffer until written back
      if (new_level_wb) level_dirty_reg[wb_side] <= 1'b0;
      if (new_totals_wb) totals_dirty_reg[totals_side] <= 1'b0;

      // Reads fill the entry of their side
      if (read_arriving) level_valid_reg[pending_side] <= 1'b1;
      if (ahead_take) level_valid_reg[find_side] <= 1'b1;
      if (agg_rsp_valid) totals_valid_reg[pending_side] <= 1'b1;

      // Flushed entries are dropped
      if (drop_all) begin
        level_valid_reg  <= 2'b00;
        totals_valid_reg <= 2'b00;
      end else if (drop_price) begin
        level_valid_reg <= level_valid_reg & ~level_drop;
      end

      // Committed changes stay in the cache until written back
      if (totals_place) totals_dirty_reg[op_side] <= 1'b1;
      if (totals_remove) totals_dirty_reg[order_side] <= 1'b1;
      if (level_update) level_dirty_reg[order_side] <= 1'b1;
    end
  end

  // Cache contents

  always @(posedge clk) begin
    if (new_level_wb) begin
      victim_level_location_reg[wb_side] <= level_location_reg[wb_side];
      victim_level_entry_reg[wb_side]    <= level_entry_reg[wb_side];
      victim_table_found_reg[wb_side]    <= level_table_found_reg[wb_side];
      victim_table_qty_reg[wb_side]      <= level_table_qty_reg[wb_side];
    end
    if (new_totals_wb) begin
      victim_totals_instr_reg <= totals_instr_reg[totals_side];
      victim_totals_side_reg  <= totals_side;
      victim_totals_entry_reg <= totals_entry_reg[totals_side];
    end
    if (read_arriving) begin
      level_entry_reg[pending_side]       <= lvl_rsp_read_entry;
      level_location_reg[pending_side]    <= pending_location;
      level_table_found_reg[pending_side] <= 1'b1;
      level_table_qty_reg[pending_side]   <= lvl_rsp_read_entry[`BW_LVL_QTY];
    end
    if (ahead_take) begin
      level_entry_reg[find_side]       <= find_entry;
      level_location_reg[find_side]    <= find_location;
      level_table_found_reg[find_side] <= 1'b1;
      level_table_qty_reg[find_side]   <= find_entry[`BW_LVL_QTY];
    end
    if (level_fire && level_from_flush) begin
      level_table_found_reg[flush_level_side] <= level_entry_reg[flush_level_side][`BW_LVL_VALID];
      level_table_qty_reg[flush_level_side]   <= level_entry_reg[flush_level_side][`BW_LVL_QTY];
    end
    if (agg_rsp_valid) begin
      totals_entry_reg[pending_side] <= agg_rsp_entry;
      totals_instr_reg[pending_side] <= pending_instr;
    end
    if (totals_place) totals_entry_reg[op_side] <= totals_place_entry;
    if (totals_remove) totals_entry_reg[order_side] <= totals_remove_entry;
    if (level_update) level_entry_reg[order_side] <= level_update_entry;
  end

  // Read-ahead entries, dropped when a write that the table takes or the write queue
  // receives touches their price on their side, or when the cache reads the same level,
  // so that a held entry always equals the table's entry
  wire port_write = level_fire && (lvl_req_cmd == `BW_LVLREQ_WRITE);

  bw_ost_ahead u_ahead (
      .clk                 (clk),
      .rst_n               (rst_n),
      .request             (ahead_request),
      .request_side        (ahead_side),
      .request_instr       (ahead_instr),
      .request_tick        (ahead_tick),
      .request_io          (ahead_io),
      .request_location    (ahead_location),
      .hint                (hint_valid),
      .hint_side           (hint_side),
      .hint_instr          (hint_instr),
      .hint_tick           (hint_tick),
      .hint_io             (hint_io),
      .hint_location       (hint_location),
      .cache_valid         (level_valid_reg),
      .cache_location_buy  (level_location_reg[0]),
      .cache_location_sell (level_location_reg[1]),
      .find_side           (find_side),
      .find_location       (find_location),
      .find_held           (find_held),
      .find_live           (find_live),
      .find_entry          (find_entry),
      .find_sibling        (find_sibling),
      .find_instr          (find_instr),
      .find_tick           (find_tick),
      .find_io             (find_io),
      .take                (ahead_take),
      .drop_all            (drop_all),
      .port_write          (port_write),
      .port_location       (lvl_req_location),
      .port_entry          (lvl_req_entry),
      .push_valid          (level_push_valid),
      .push_entry          (level_push_entry),
      .read_arriving       (read_arriving),
      .read_side           (pending_side),
      .read_location       (pending_location),
      .issue_valid         (ahead_issue_valid),
      .issue_index         (ahead_issue_index),
      .issue_instr         (ahead_issue_instr),
      .issue_tick          (ahead_issue_tick),
      .issue_location      (ahead_issue_location),
      .issue_fire          (ahead_fire),
      .arrive              (ahead_arriving),
      .arrive_index        (ahead_arriving_index),
      .arrive_entry        (lvl_rsp_read_entry),
      .arrive_buy_found    (lvl_rsp_buy_found),
      .arrive_sell_found   (lvl_rsp_sell_found),
      .arrive_buy_io_found (lvl_rsp_buy_io_found),
      .arrive_sell_io_found(lvl_rsp_sell_io_found),
      .issue_next          (ahead_issue_next),
      .held_cached         (ahead_held_cached)
  );

  // Tell the level table from a register that the port is wanted, so that its grant to a
  // walker never waits on the request logic above. A refused request, a write entering the
  // queue or a second queued write, a pending write-back, read or probe, a read ahead still to
  // send, and a record op's order read, whose level read may follow, raise the flag for the
  // next cycle. A flag raised for a request that has gone costs the table one idle cycle.
  reg port_wanted_reg;
  reg port_urgent_reg;
  wire port_wanted_next = (lvl_req_valid && !lvl_req_ready) || level_push_valid || level_write_more ||
      (level_wb_todo_next != 2'b00) || level_read_todo_next || level_probe_todo_next || ahead_issue_next ||
      record_read;

  always @(posedge clk) begin
    if (!rst_n) port_wanted_reg <= 1'b0;
    else port_wanted_reg <= port_wanted_next;
  end

  // Rank the port above every walker while a record op is in the sequencer, because an end
  // waits for the records stamped below it, and an export only keeps its rate while no
  // records of other instruments compete
  always @(posedge clk) begin
    if (!rst_n) port_urgent_reg <= 1'b0;
    else port_urgent_reg <= port_wanted_next && record_op && !idle;
  end

  assign lvl_req_wanted = port_wanted_reg;
  assign lvl_req_urgent = port_urgent_reg;

  // Count removed levels not yet written back, and created ones not yet sent
  wire [1:0] cache_removed;
  assign cache_removed[0] = level_dirty_reg[0] && !level_entry_reg[0][`BW_LVL_VALID];
  assign cache_removed[1] = level_dirty_reg[1] && !level_entry_reg[1][`BW_LVL_VALID];
  wire [1:0] victim_removed;
  assign victim_removed[0] = level_wb_todo_reg[0] && !victim_level_entry_reg[0][`BW_LVL_VALID];
  assign victim_removed[1] = level_wb_todo_reg[1] && !victim_level_entry_reg[1][`BW_LVL_VALID];
  wire [3:0] held_price = {victim_price_reg, level_price_reg[1], level_price_reg[0]};
  wire [3:0] stash_flags = {
    victim_level_location_reg[1][`BW_LVL_LOC_STASH],
    victim_level_location_reg[0][`BW_LVL_LOC_STASH],
    level_location_reg[1][`BW_LVL_LOC_STASH],
    level_location_reg[0][`BW_LVL_LOC_STASH]
  };
  wire [3:0] held_removed = {victim_removed, cache_removed};
  wire [3:0] held_removed_stash = held_removed & stash_flags;

  wire [3:0] held_removed_price = held_removed & held_price;

  // A write the table took in the last cycle reaches its counts one cycle later
  wire write_fire = level_fire && (lvl_req_cmd == `BW_LVLREQ_WRITE);
  wire write_stash = lvl_req_location[`BW_LVL_LOC_STASH];
  wire write_removes = write_fire && !lvl_req_create && !lvl_req_entry[`BW_LVL_VALID];
  wire write_creates = write_fire && lvl_req_create && lvl_req_entry[`BW_LVL_VALID];
  reg landing_removed_reg;
  reg landing_removed_stash_reg;
  reg landing_created_reg;
  reg landing_created_stash_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      landing_removed_reg       <= 1'b0;
      landing_removed_stash_reg <= 1'b0;
      landing_created_reg       <= 1'b0;
      landing_created_stash_reg <= 1'b0;
    end else begin
      landing_removed_reg       <= write_removes && lvl_req_price;
      landing_removed_stash_reg <= write_removes && write_stash;
      landing_created_reg       <= write_creates && lvl_req_price;
      landing_created_stash_reg <= write_creates && write_stash;
    end
  end

  assign levels_held_removed = {3'b000, held_removed_price[0]} + {3'b000, held_removed_price[1]} +
      {3'b000, held_removed_price[2]} + {3'b000, held_removed_price[3]} + {1'b0, queue_removed} +
      {3'b000, landing_removed_reg};
  assign stash_held_removed = {3'b000, held_removed_stash[0]} + {3'b000, held_removed_stash[1]} +
      {3'b000, held_removed_stash[2]} + {3'b000, held_removed_stash[3]} + {1'b0, queue_removed_stash} +
      {3'b000, landing_removed_stash_reg};
  assign levels_held_created = queue_created + {2'b00, landing_created_reg};
  assign stash_held_created = queue_created_stash + {2'b00, landing_created_stash_reg};

endmodule
