// Order store and op sequencer

`include "bw_defs.vh"

module bw_ost #(
    parameter integer NUM_ORDERS = 32768,
    parameter integer ORDER_W    = 15
) (
    input wire clk,
    input wire rst_n,
    input wire enable,


    // Ops from the arbiter
    input  wire                s_op_valid,
    output wire                s_op_ready,
    input  wire [`BW_OP_W-1:0] s_op_data,

    // Order-ID table
    output wire                     oid_req_valid,
    input  wire                     oid_req_ready,
    output reg  [              1:0] oid_req_cmd,
    output reg  [`BW_SESSION_W-1:0] oid_req_session,
    output reg  [   `BW_COID_W-1:0] oid_req_coid,
    output reg  [ `BW_HANDLE_W-1:0] oid_req_handle,
    output reg  [`BW_OID_LOC_W-1:0] oid_req_location,
    output reg                      oid_req_reserve,
    input  wire                     oid_rsp_valid,
    input  wire                     oid_rsp_found,
    input  wire [ `BW_HANDLE_W-1:0] oid_rsp_handle,
    input  wire [`BW_OID_LOC_W-1:0] oid_rsp_location,
    input  wire                     oid_rsp_full,
    input  wire                     oid_loc_valid,
    output wire                     oid_loc_ready,
    input  wire [ `BW_HANDLE_W-1:0] oid_loc_handle,
    input  wire [`BW_OID_LOC_W-1:0] oid_loc_location,

    // Level table
    output wire                       lvl_req_valid,
    input  wire                       lvl_req_ready,
    output reg  [                1:0] lvl_req_cmd,
    output reg  [    `BW_INSTR_W-1:0] lvl_req_instrument,
    output reg  [     `BW_TICK_W-1:0] lvl_req_tick,
    output reg  [  `BW_LVL_LOC_W-1:0] lvl_req_location,
    output reg  [`BW_LVL_ENTRY_W-1:0] lvl_req_entry,
    output reg                        lvl_req_create,
    input  wire                       lvl_rsp_valid,
    input  wire                       lvl_rsp_buy_found,
    input  wire [  `BW_LVL_LOC_W-1:0] lvl_rsp_buy_location,
    input  wire [`BW_LVL_ENTRY_W-1:0] lvl_rsp_buy_entry,
    input  wire                       lvl_rsp_sell_found,
    input  wire [  `BW_LVL_LOC_W-1:0] lvl_rsp_sell_location,
    input  wire [`BW_LVL_ENTRY_W-1:0] lvl_rsp_sell_entry,
    input  wire                       lvl_rsp_free_valid,
    input  wire [  `BW_LVL_LOC_W-1:0] lvl_rsp_free_location,
    input  wire [`BW_LVL_ENTRY_W-1:0] lvl_rsp_read_entry,

    // Bitmap
    output wire                   bmp_req_valid,
    input  wire                   bmp_req_ready,
    output wire                   bmp_req_set,
    output wire [`BW_INSTR_W-1:0] bmp_req_instrument,
    output wire                   bmp_req_side,
    output wire [ `BW_TICK_W-1:0] bmp_req_tick,

    // Queues and totals
    output wire                       agg_req_valid,
    input  wire                       agg_req_ready,
    output reg                        agg_req_write,
    output reg  [    `BW_INSTR_W-1:0] agg_req_instrument,
    output reg                        agg_req_side,
    output reg  [`BW_AGG_ENTRY_W-1:0] agg_req_entry,
    input  wire                       agg_rsp_valid,
    input  wire [`BW_AGG_ENTRY_W-1:0] agg_rsp_entry,

    // Walkers
    input  wire                    walk_buy_req_valid,
    output wire                    walk_buy_req_ready,
    input  wire [`BW_HANDLE_W-1:0] walk_buy_req_handle,
    output wire                    walk_buy_rsp_valid,
    output wire                    walk_buy_rsp_next_valid,
    output wire [`BW_HANDLE_W-1:0] walk_buy_rsp_next,
    output wire [   `BW_QTY_W-1:0] walk_buy_rsp_qty,
    output wire [   `BW_QTY_W-1:0] walk_buy_rsp_disp,
    output wire [ `BW_PRICE_W-1:0] walk_buy_rsp_price,
    input  wire                    walk_sell_req_valid,
    output wire                    walk_sell_req_ready,
    input  wire [`BW_HANDLE_W-1:0] walk_sell_req_handle,
    output wire                    walk_sell_rsp_valid,
    output wire                    walk_sell_rsp_next_valid,
    output wire [`BW_HANDLE_W-1:0] walk_sell_rsp_next,
    output wire [   `BW_QTY_W-1:0] walk_sell_rsp_qty,
    output wire [   `BW_QTY_W-1:0] walk_sell_rsp_disp,
    output wire [ `BW_PRICE_W-1:0] walk_sell_rsp_price,

    // Messages and commit notices
    output wire                    m_msg_valid,
    input  wire                    m_msg_ready,
    output wire [   `BW_MSG_W-1:0] m_msg_data,
    output wire                    commit_valid,
    output wire [`BW_COMMIT_W-1:0] commit_data,

    output wire [15:0] orders_live,
    output wire [15:0] free_handles,

    // Level table changes still held here, for the live and stash counts
    output wire [3:0] levels_held_removed,
    output wire [3:0] stash_held_removed,
    output wire [2:0] levels_held_created,
    output wire [2:0] stash_held_created
);

  // Sequencer states
  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_ISSUE = 3'd1;
  localparam [2:0] S_READ = 3'd2;
  localparam [2:0] S_WAIT = 3'd3;
  localparam [2:0] S_COMMIT = 3'd4;

  // Queue and FIFO sizes
  localparam integer OP_COUNT_W = 2;
  localparam integer MSG_DEPTH = 4;
  localparam integer MSG_COUNT_W = 3;
  localparam integer MSG_QUEUE_W = 2 + `BW_COMMIT_W + `BW_MSG_W;
  localparam integer LOOKUP_W = 2 + `BW_HANDLE_W + `BW_OID_LOC_W;
  localparam integer LOOKUP_COUNT_W = 2;
  localparam integer LIVE_W = 16;
  localparam integer WRITE_DEPTH = 4;
  localparam integer WRITE_COUNT_W = 3;
  localparam integer LEVEL_WRITE_W = 1 + `BW_LVL_LOC_W + `BW_LVL_ENTRY_W;
  localparam integer BITMAP_WRITE_W = 1 + `BW_INSTR_W + `BW_TICK_W;
  localparam integer BIT_W = `BW_TICK_W - `BW_ROW_W;
  localparam [WRITE_COUNT_W-1:0] WRITE_FULL = WRITE_DEPTH[WRITE_COUNT_W-1:0];
  localparam [LIVE_W-1:0] ALL_ORDERS = NUM_ORDERS[LIVE_W-1:0];

  // Op queue and key stage

  wire                  op_queue_valid;
  wire [  `BW_OP_W-1:0] op_queue_data;
  wire                  op_queue_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy is not needed, the FIFO ready is enough
  wire [OP_COUNT_W-1:0] op_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bw_fifo #(
      .WIDTH  (`BW_OP_W),
      .DEPTH  (2),
      .COUNT_W(OP_COUNT_W)
  ) u_op_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_op_valid),
      .s_ready(s_op_ready),
      .s_data (s_op_data),
      .m_valid(op_queue_valid),
      .m_ready(op_queue_pop),
      .m_data (op_queue_data),
      .count  (op_queue_count)
  );

  reg next_valid_reg;
  reg [`BW_OP_W-1:0] next_op_reg;
  reg next_key_done_reg;
  wire [`BW_OPCODE_W-1:0] next_code = next_op_reg[`BW_OP_CODE];
  wire [`BW_HANDLE_W-1:0] next_handle_field = next_op_reg[`BW_OP_HANDLE];
  wire next_needs_key = (next_code == `BW_OP_ADD) || (next_code == `BW_OP_CANCEL);

  // Sequencer registers

  reg [2:0] state_reg;
  reg [`BW_OP_W-1:0] op_reg;
  reg oid_pending_reg;
  reg [`BW_REASON_W-1:0] reject_reason_reg;

  // Lookup result of the current op
  reg key_have_reg;
  reg key_found_reg;
  reg key_full_reg;
  reg [`BW_HANDLE_W-1:0] key_handle_reg;
  reg [`BW_OID_LOC_W-1:0] key_location_reg;

  // Requests still to send
  reg level_wb_todo_reg;
  reg level_read_todo_reg;
  reg level_probe_todo_reg;
  reg totals_wb_todo_reg;
  reg totals_read_todo_reg;
  reg delete_todo_reg;
  reg pending_side_reg;
  reg [`BW_INSTR_W-1:0] pending_instr_reg;
  reg [`BW_LVL_LOC_W-1:0] pending_location_reg;
  reg [`BW_OID_LOC_W-1:0] delete_location_reg;
  reg level_wait_reg;
  reg level_wait_probe_reg;
  reg totals_wait_reg;

  // Probe result
  reg probe_buy_found_reg;
  reg [`BW_LVL_LOC_W-1:0] probe_buy_location_reg;
  reg [`BW_LVL_ENTRY_W-1:0] probe_buy_entry_reg;
  reg probe_sell_found_reg;
  reg [`BW_LVL_LOC_W-1:0] probe_sell_location_reg;
  reg [`BW_LVL_ENTRY_W-1:0] probe_sell_entry_reg;
  reg probe_free_valid_reg;
  reg [`BW_LVL_LOC_W-1:0] probe_free_location_reg;

  // Level and totals cache, one entry per side
  reg [1:0] level_valid_reg;
  reg [1:0] level_dirty_reg;
  reg [`BW_LVL_LOC_W-1:0] level_location_reg[0:1];
  reg [`BW_LVL_ENTRY_W-1:0] level_entry_reg[0:1];
  reg [1:0] totals_valid_reg;
  reg [1:0] totals_dirty_reg;
  reg [`BW_INSTR_W-1:0] totals_instr_reg[0:1];
  reg [`BW_AGG_ENTRY_W-1:0] totals_entry_reg[0:1];

  // Replaced cache entries waiting for their write-back
  reg [`BW_LVL_LOC_W-1:0] victim_level_location_reg;
  reg [`BW_LVL_ENTRY_W-1:0] victim_level_entry_reg;
  reg [`BW_INSTR_W-1:0] victim_totals_instr_reg;
  reg victim_totals_side_reg;
  reg [`BW_AGG_ENTRY_W-1:0] victim_totals_entry_reg;

  // Deferred link of the old tail, and queued level and bitmap writes
  reg link_pending_reg;
  reg [`BW_HANDLE_W-1:0] link_handle_reg;
  reg [`BW_HANDLE_W-1:0] link_next_reg;
  wire level_write_ready;
  wire level_write_valid;
  wire [LEVEL_WRITE_W-1:0] level_write_data;
  wire level_write_create = level_write_data[LEVEL_WRITE_W-1];
  wire [`BW_LVL_LOC_W-1:0] level_write_location = level_write_data[`BW_LVL_ENTRY_W+:`BW_LVL_LOC_W];
  wire [`BW_LVL_ENTRY_W-1:0] level_write_entry = level_write_data[`BW_LVL_ENTRY_W-1:0];
  wire bitmap_write_ready;
  wire bitmap_write_valid;
  reg [WRITE_COUNT_W-1:0] queue_removed_reg;
  reg [WRITE_COUNT_W-1:0] queue_removed_stash_reg;
  reg [WRITE_COUNT_W-1:0] queue_created_reg;
  reg [WRITE_COUNT_W-1:0] queue_created_stash_reg;
  reg [LIVE_W-1:0] orders_live_reg;

  // The previous link of the current order has been read
  reg prev_known_reg;

  // Inserts whose location notices may still be on their way
  reg [1:0] insert_age_reg;


  // Current op fields

  wire [`BW_OPCODE_W-1:0] op_code = op_reg[`BW_OP_CODE];
  wire [`BW_INSTR_W-1:0] op_instr = op_reg[`BW_OP_INSTR];
  wire [`BW_SESSION_W-1:0] op_session = op_reg[`BW_OP_SESSION];
  wire op_side = op_reg[`BW_OP_SIDE];
  wire op_otype = op_reg[`BW_OP_OTYPE];
  wire [`BW_PLACE_W-1:0] op_place = op_reg[`BW_OP_PLACE];
  wire [`BW_TICK_W-1:0] op_tick = op_reg[`BW_OP_TICK];
  wire [`BW_COID_W-1:0] op_coid = op_reg[`BW_OP_COID];
  wire [`BW_PRICE_W-1:0] op_price = op_reg[`BW_OP_PRICE];
  wire [`BW_QTY_W-1:0] op_qty = op_reg[`BW_OP_QTY];
  wire [`BW_QTY_W-1:0] op_disp = op_reg[`BW_OP_DISP];
  wire [`BW_HANDLE_W-1:0] op_handle = op_reg[`BW_OP_HANDLE];
  wire [`BW_QTY_W-1:0] op_fill_qty = op_reg[`BW_OP_FILL_QTY];

  wire op_is_add = (op_code == `BW_OP_ADD);
  wire op_is_cancel = (op_code == `BW_OP_CANCEL);
  wire op_is_fill = (op_code == `BW_OP_FILL);
  wire op_is_purge = (op_code == `BW_OP_PURGE);
  wire op_is_remove = op_is_cancel || op_is_fill || op_is_purge;
  wire op_is_notice = (op_code == `BW_OP_UNCROSS) || (op_code == `BW_OP_STATE) ||
      (op_code == `BW_OP_AUCTION) || (op_code == `BW_OP_EXTENSION) ||
      (op_code == `BW_OP_FENCE) || (op_code == `BW_OP_DONE);
  wire op_is_simple = !op_is_add && !op_is_remove;

  // Order store

  wire walk_any;
  wire order_read;
  wire prev_read;
  wire wait_done;
  wire chain_read;
  wire chain_prev;
  wire [`BW_HANDLE_W-1:0] read_handle_now;
  wire [`BW_SESSION_W-1:0] order_session_now;
  wire [`BW_COID_W-1:0] order_coid_now;
  wire [`BW_INSTR_W-1:0] order_instr_now;
  wire order_side_now;
  wire order_otype_now;
  wire [`BW_PLACE_W-1:0] order_place_now;
  wire [`BW_TICK_W-1:0] order_tick_now;
  wire [`BW_PRICE_W-1:0] order_price_now;
  wire [`BW_QTY_W-1:0] order_remaining_now;
  wire [`BW_QTY_W-1:0] order_disp;
  wire order_next_valid_now;
  wire [`BW_HANDLE_W-1:0] order_next_now;
  wire order_prev_valid_now;
  wire [`BW_HANDLE_W-1:0] order_prev_now;
  wire [`BW_LVL_LOC_W-1:0] order_level_location;
  wire [`BW_OID_LOC_W-1:0] order_oid_location;
  reg static_write;
  reg qty_we;
  reg [`BW_HANDLE_W-1:0] qty_handle;
  reg [`BW_QTY_W-1:0] qty_remaining;
  reg [`BW_QTY_W-1:0] qty_displayed;
  reg next_we;
  reg [`BW_HANDLE_W-1:0] next_handle;
  reg next_link_valid;
  reg [`BW_HANDLE_W-1:0] next_link;
  reg prev_we;
  reg [`BW_HANDLE_W-1:0] prev_handle;
  reg prev_link_valid;
  reg [`BW_HANDLE_W-1:0] prev_link;
  wire link_done;
  wire [`BW_LVL_LOC_W-1:0] add_level_location;
  wire add_in_band;
  wire [`BW_HANDLE_W-1:0] free_handle;

  bw_ost_store #(
      .NUM_ORDERS(NUM_ORDERS),
      .ORDER_W   (ORDER_W)
  ) u_store (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .enable                  (enable),
      .walk_buy_req_valid      (walk_buy_req_valid),
      .walk_buy_req_ready      (walk_buy_req_ready),
      .walk_buy_req_handle     (walk_buy_req_handle),
      .walk_buy_rsp_valid      (walk_buy_rsp_valid),
      .walk_buy_rsp_next_valid (walk_buy_rsp_next_valid),
      .walk_buy_rsp_next       (walk_buy_rsp_next),
      .walk_buy_rsp_qty        (walk_buy_rsp_qty),
      .walk_buy_rsp_disp       (walk_buy_rsp_disp),
      .walk_buy_rsp_price      (walk_buy_rsp_price),
      .walk_sell_req_valid     (walk_sell_req_valid),
      .walk_sell_req_ready     (walk_sell_req_ready),
      .walk_sell_req_handle    (walk_sell_req_handle),
      .walk_sell_rsp_valid     (walk_sell_rsp_valid),
      .walk_sell_rsp_next_valid(walk_sell_rsp_next_valid),
      .walk_sell_rsp_next      (walk_sell_rsp_next),
      .walk_sell_rsp_qty       (walk_sell_rsp_qty),
      .walk_sell_rsp_disp      (walk_sell_rsp_disp),
      .walk_sell_rsp_price     (walk_sell_rsp_price),
      .walk_busy               (walk_any),
      .read                    (order_read),
      .read_prev               (prev_read),
      .read_handle             (read_handle_now),
      .order_session           (order_session_now),
      .order_coid              (order_coid_now),
      .order_instr             (order_instr_now),
      .order_side              (order_side_now),
      .order_otype             (order_otype_now),
      .order_place             (order_place_now),
      .order_tick              (order_tick_now),
      .order_price             (order_price_now),
      .order_remaining         (order_remaining_now),
      .order_displayed         (order_disp),
      .order_next_valid        (order_next_valid_now),
      .order_next              (order_next_now),
      .order_prev_valid        (order_prev_valid_now),
      .order_prev              (order_prev_now),
      .order_level_loc         (order_level_location),
      .order_oid_loc           (order_oid_location),
      .add_write               (static_write),
      .add_handle              (free_handle),
      .add_session             (op_session),
      .add_coid                (op_coid),
      .add_instr               (op_instr),
      .add_side                (op_side),
      .add_otype               (op_otype),
      .add_place               (op_place),
      .add_tick                (op_tick),
      .add_price               (op_price),
      .add_level_loc           (add_in_band ? add_level_location : {`BW_LVL_LOC_W{1'b0}}),
      .qty_write               (qty_we),
      .qty_handle              (qty_handle),
      .qty_remaining           (qty_remaining),
      .qty_displayed           (qty_displayed),
      .next_write              (next_we),
      .next_handle             (next_handle),
      .next_link_valid         (next_link_valid),
      .next_link               (next_link),
      .prev_write              (prev_we),
      .prev_handle             (prev_handle),
      .prev_link_valid         (prev_link_valid),
      .prev_link               (prev_link),
      .tail_link_valid         (link_pending_reg),
      .tail_link_done          (link_done),
      .tail_link_handle        (link_handle_reg),
      .tail_link_next          (link_next_reg),
      .oid_loc_valid           (oid_loc_valid),
      .oid_loc_ready           (oid_loc_ready),
      .oid_loc_handle          (oid_loc_handle),
      .oid_loc_location        (oid_loc_location)
  );

  // Lookup results, taken live or from a two-entry FIFO

  wire lookup_fifo_valid;
  wire [LOOKUP_W-1:0] lookup_fifo_data;
  // The checker holds the FIFO never full on a push
  /* verilator lint_off UNUSEDSIGNAL */
  wire lookup_fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LOOKUP_COUNT_W-1:0] lookup_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire lookup_take;
  wire lookup_valid = lookup_fifo_valid || oid_rsp_valid;
  wire [LOOKUP_W-1:0] lookup_live = {oid_rsp_found, oid_rsp_full, oid_rsp_handle, oid_rsp_location};
  wire [LOOKUP_W-1:0] lookup_result = lookup_fifo_valid ? lookup_fifo_data : lookup_live;
  wire lookup_push = oid_rsp_valid && !(lookup_take && !lookup_fifo_valid);

  bw_fifo #(
      .WIDTH  (LOOKUP_W),
      .DEPTH  (2),
      .COUNT_W(LOOKUP_COUNT_W)
  ) u_lookups (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(lookup_push),
      .s_ready(lookup_fifo_ready),
      .s_data (lookup_live),
      .m_valid(lookup_fifo_valid),
      .m_ready(lookup_take && lookup_fifo_valid),
      .m_data (lookup_fifo_data),
      .count  (lookup_count)
  );

  wire found_now = key_have_reg ? key_found_reg : lookup_result[LOOKUP_W-1];
  wire [`BW_HANDLE_W-1:0] handle_now = key_have_reg ? key_handle_reg :
      lookup_result[`BW_OID_LOC_W+:`BW_HANDLE_W];
  wire result_now = key_have_reg || lookup_valid;

  // The current add or cancel takes the oldest result
  assign lookup_take = !key_have_reg && lookup_valid && (op_is_add || op_is_cancel) &&
      ((state_reg == S_ISSUE) || (state_reg == S_WAIT));

  // Free list

  wire free_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // Availability is implied by the live count
  wire free_available;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  free_take;
  reg  free_give;

  bw_ost_free #(
      .NUM_ORDERS(NUM_ORDERS),
      .ORDER_W   (ORDER_W)
  ) u_free (
      .clk        (clk),
      .rst_n      (rst_n),
      .ready      (free_ready),
      .available  (free_available),
      .take_handle(free_handle),
      .take       (free_take),
      .give       (free_give),
      .give_handle(op_is_cancel ? key_handle_reg : op_handle),
      .free_count (free_handles)
  );

  // Add: decide and build the new entries

  // Responses are used in the cycle they arrive, the captured copy after
  wire probe_arriving = lvl_rsp_valid && level_wait_probe_reg;
  wire read_arriving = lvl_rsp_valid && !level_wait_probe_reg;
  wire key_found_now = key_have_reg ? key_found_reg : lookup_result[LOOKUP_W-1];
  wire key_full_now = key_have_reg ? key_full_reg : lookup_result[LOOKUP_W-2];
  wire [`BW_AGG_ENTRY_W-1:0] add_totals = (agg_rsp_valid && (pending_side_reg == op_side)) ? agg_rsp_entry :
      totals_entry_reg[op_side];
  wire [`BW_REASON_W-1:0] add_reason;
  wire add_owes;
  wire add_new_level;
  wire [`BW_LVL_ENTRY_W-1:0] add_level_entry;
  wire add_tail_valid;
  wire [`BW_HANDLE_W-1:0] add_tail;
  wire [`BW_AGG_ENTRY_W-1:0] add_totals_next;

  bw_ost_add u_add (
      .instr         (op_instr),
      .side          (op_side),
      .otype         (op_otype),
      .place         (op_place),
      .tick          (op_tick),
      .qty           (op_qty),
      .handle        (free_handle),
      .key_found     (key_found_now),
      .key_full      (key_full_now),
      .store_full    (orders_live_reg == ALL_ORDERS),
      .buy_found     (probe_arriving ? lvl_rsp_buy_found : probe_buy_found_reg),
      .buy_location  (probe_arriving ? lvl_rsp_buy_location : probe_buy_location_reg),
      .buy_entry     (probe_arriving ? lvl_rsp_buy_entry : probe_buy_entry_reg),
      .sell_found    (probe_arriving ? lvl_rsp_sell_found : probe_sell_found_reg),
      .sell_location (probe_arriving ? lvl_rsp_sell_location : probe_sell_location_reg),
      .sell_entry    (probe_arriving ? lvl_rsp_sell_entry : probe_sell_entry_reg),
      .free_valid    (probe_arriving ? lvl_rsp_free_valid : probe_free_valid_reg),
      .free_location (probe_arriving ? lvl_rsp_free_location : probe_free_location_reg),
      .totals        (add_totals),
      .reason        (add_reason),
      .owed          (add_owes),
      .in_band       (add_in_band),
      .new_level     (add_new_level),
      .level_location(add_level_location),
      .level_entry   (add_level_entry),
      .tail_valid    (add_tail_valid),
      .tail          (add_tail),
      .totals_next   (add_totals_next)
  );

  wire add_accept = (add_reason == `BW_RSN_NONE);

  // Cancel, fill and purge: remove quantity from the order and its queue

  // A fill that completes an order alone on its level removes the level, so
  // the old entry is not read and a one-order entry of the same key stands in
  wire alone_in_band = (order_otype_now != `BW_OTYPE_MARKET) && (order_place_now == `BW_PLACE_IN_BAND);
  wire alone_complete = !op_is_fill || (order_remaining_now == op_fill_qty);
  wire alone_cached = level_valid_reg[order_side_now] && (level_location_reg[order_side_now] == order_level_location);
  wire rem_alone = (op_is_fill || op_is_purge) && alone_in_band && alone_complete && prev_known_reg &&
      !order_prev_valid_now && !order_next_valid_now && !alone_cached;
  reg [`BW_LVL_ENTRY_W-1:0] alone_level;
  always @(*) begin
    alone_level = {`BW_LVL_ENTRY_W{1'b0}};
    alone_level[`BW_LVL_VALID] = 1'b1;
    alone_level[`BW_LVL_INSTR] = order_instr_now;
    alone_level[`BW_LVL_SIDE] = order_side_now;
    alone_level[`BW_LVL_TICK] = order_tick_now;
    alone_level[`BW_LVL_QTY] = {{(`BW_SUM_W - `BW_QTY_W) {1'b0}}, order_remaining_now};
    alone_level[`BW_LVL_COUNT] = 16'd1;
    alone_level[`BW_LVL_HEAD] = op_handle;
    alone_level[`BW_LVL_TAIL] = op_handle;
  end

  wire [`BW_LVL_ENTRY_W-1:0] rem_level = rem_alone ? alone_level :
      ((read_arriving && (pending_side_reg == order_side_now)) ? lvl_rsp_read_entry : level_entry_reg[order_side_now]);
  wire [`BW_AGG_ENTRY_W-1:0] rem_totals = (agg_rsp_valid && (pending_side_reg == order_side_now)) ? agg_rsp_entry :
      totals_entry_reg[order_side_now];
  wire rem_in_band;
  wire [`BW_QTY_W-1:0] rem_amount;
  wire rem_complete;
  wire [`BW_QTY_W-1:0] rem_remaining_next;
  wire rem_empty;
  wire [`BW_HANDLE_W-1:0] rem_head;
  wire rem_prev_valid;
  wire [`BW_LVL_ENTRY_W-1:0] rem_level_next;
  wire [`BW_AGG_ENTRY_W-1:0] rem_totals_next;

  bw_ost_remove u_remove (
      .is_fill       (op_is_fill),
      .fill_qty      (op_fill_qty),
      .otype         (order_otype_now),
      .place         (order_place_now),
      .remaining     (order_remaining_now),
      .next_valid    (order_next_valid_now),
      .next          (order_next_now),
      .prev_valid    (rem_prev_valid),
      .prev          (order_prev_now),
      .level         (rem_level),
      .totals        (rem_totals),
      .in_band       (rem_in_band),
      .amount        (rem_amount),
      .complete      (rem_complete),
      .remaining_next(rem_remaining_next),
      .queue_empty   (rem_empty),
      .head          (rem_head),
      .level_next    (rem_level_next),
      .totals_next   (rem_totals_next)
  );

  // Cache hits for the order just read
  wire rem_level_hit = !rem_in_band || rem_alone || (level_valid_reg[order_side_now] && (level_location_reg[order_side_now] == order_level_location));
  wire rem_totals_hit = totals_valid_reg[order_side_now] && (totals_instr_reg[order_side_now] == order_instr_now);
  wire rem_deletes = rem_complete;
  wire rem_instr_bad = op_is_cancel && (order_instr_now != op_instr);

  // Add needs its side's totals entry
  wire add_totals_hit = totals_valid_reg[op_side] && (totals_instr_reg[op_side] == op_instr);

  // Per-state decisions

  // An add flushes a cached level only when it is removed or is the add's own
  // price, because only those change what its probe returns
  reg [1:0] level_drop;
  integer side;
  always @(*) begin
    for (side = 0; side < 2; side = side + 1) begin
      level_drop[side] = !level_entry_reg[side][`BW_LVL_VALID] ||
          ((level_entry_reg[side][`BW_LVL_INSTR] == op_instr) && (level_entry_reg[side][`BW_LVL_TICK] == op_tick));
    end
  end
  wire [1:0] flush_level_mask = op_is_notice ? level_dirty_reg :
      ((op_is_add && add_in_band) ? (level_dirty_reg & level_drop) : 2'b00);
  wire flush_level = (flush_level_mask != 2'b00);
  wire flush_totals = op_is_notice && (totals_dirty_reg != 2'b00);
  wire in_issue = (state_reg == S_ISSUE);
  wire in_read = (state_reg == S_READ);
  // A notice waits for the queued level and bitmap writes, because its
  // listener may start reading the book at once
  wire writes_drained = !level_write_valid && !bitmap_write_valid;
  wire issue_go = in_issue && !flush_level && !flush_totals && (!op_is_notice || writes_drained);

  // Store reads wait for walkers, location notices, the deferred link and
  // inserts whose notices are still arriving
  wire oid_settled = (insert_age_reg == 2'd0) && oid_req_ready && !oid_loc_valid;
  wire read_port_free = !walk_any && !oid_loc_valid && !link_pending_reg;
  wire cancel_read = issue_go && op_is_cancel && result_now && found_now && read_port_free;
  wire fill_read = issue_go && (op_is_fill || op_is_purge) && read_port_free && oid_settled;
  assign order_read = cancel_read || fill_read || chain_read;

  assign read_handle_now = chain_read ? next_handle_field : (op_is_cancel ? handle_now : op_handle);

  // New requests raised this cycle
  wire new_level_probe = issue_go && op_is_add && add_in_band;
  wire new_totals_for_add = issue_go && op_is_add && !add_totals_hit;
  wire read_ok = in_read && !rem_instr_bad;
  wire new_level_read = read_ok && !rem_level_hit;
  wire new_level_wb = new_level_read && level_valid_reg[order_side_now] && level_dirty_reg[order_side_now];
  wire new_totals_read = (read_ok && !rem_totals_hit) || new_totals_for_add;
  wire new_totals_wb = new_totals_read && (read_ok ? (totals_valid_reg[order_side_now] && totals_dirty_reg[order_side_now]) :
      (totals_valid_reg[op_side] && totals_dirty_reg[op_side]));
  wire new_delete = read_ok && rem_deletes;

  wire want_level_wb = level_wb_todo_reg || new_level_wb;
  wire want_level_read = level_read_todo_reg || new_level_read;
  wire want_level_probe = level_probe_todo_reg || new_level_probe;
  wire want_totals_wb = totals_wb_todo_reg || new_totals_wb;
  wire want_totals_read = totals_read_todo_reg || new_totals_read;
  wire want_delete = delete_todo_reg || new_delete;
  wire want_side = in_read ? order_side_now : (in_issue ? op_side : pending_side_reg);
  wire [`BW_INSTR_W-1:0] want_instr = in_read ? order_instr_now : (in_issue ? op_instr : pending_instr_reg);
  wire [`BW_LVL_LOC_W-1:0] want_location = in_read ? order_level_location : pending_location_reg;
  wire [`BW_OID_LOC_W-1:0] want_delete_location = in_read ? (op_is_cancel ? key_location_reg : order_oid_location) : delete_location_reg;

  // A chained fill skips the previous link, which it needs only when the order
  // is not at the head of its queue; it is read then before the commit
  wire [`BW_HANDLE_W-1:0] rem_handle = op_is_cancel ? key_handle_reg : op_handle;
  wire rem_is_head = (rem_handle == rem_head);
  wire rem_prev_ok = prev_known_reg || rem_is_head;
  assign rem_prev_valid = prev_known_reg && order_prev_valid_now;
  wire head_ready = (in_read && read_ok && !new_level_read && !new_totals_read) ||
      ((state_reg == S_WAIT) && wait_done) || (state_reg == S_COMMIT);
  wire prev_go = op_is_remove && (reject_reason_reg == `BW_RSN_NONE) && !prev_known_reg && head_ready &&
      !rem_is_head;
  assign prev_read = cancel_read || fill_read || prev_go || chain_prev;

  // Level port: queued write, flush, write-back, read, probe

  wire flush_level_side = !flush_level_mask[0];
  wire level_from_queue = level_write_valid;
  wire level_from_flush = !level_from_queue && in_issue && flush_level;
  wire level_from_read = !level_from_queue && !level_from_flush && want_level_read;
  wire level_from_wb = !level_from_queue && !level_from_flush && !want_level_read && want_level_wb;
  wire level_from_probe = !level_from_queue && !level_from_flush && !want_level_read && !want_level_wb && want_level_probe;
  assign lvl_req_valid = level_from_queue || level_from_flush || level_from_wb || level_from_read || level_from_probe;
  wire level_fire = lvl_req_valid && lvl_req_ready;

  always @(*) begin
    lvl_req_cmd        = `BW_LVLREQ_WRITE;
    lvl_req_instrument = op_instr;
    lvl_req_tick       = op_tick;
    lvl_req_location   = level_write_location;
    lvl_req_entry      = level_write_entry;
    lvl_req_create     = 1'b0;
    if (level_from_queue) begin
      lvl_req_create = level_write_create;
    end else if (level_from_flush) begin
      lvl_req_location = level_location_reg[flush_level_side];
      lvl_req_entry    = level_entry_reg[flush_level_side];
    end else if (level_from_wb) begin
      lvl_req_location = victim_level_location_reg;
      lvl_req_entry    = victim_level_entry_reg;
    end else if (level_from_read) begin
      lvl_req_cmd      = `BW_LVLREQ_READ;
      lvl_req_location = want_location;
    end else if (level_from_probe) begin
      lvl_req_cmd = `BW_LVLREQ_PROBE;
    end
  end

  // Totals port: flush, write-back, read

  wire flush_totals_side = !totals_dirty_reg[0];
  wire totals_from_flush = in_issue && flush_totals;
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
      agg_req_instrument = want_instr;
      agg_req_side       = want_side;
    end
  end

  // Bitmap port from its queue register

  assign bmp_req_valid = bitmap_write_valid;

  // Commit

  wire msg_queue_ready;
  wire add_ok = op_is_add && add_accept;
  wire add_owed = op_is_add && add_owes;
  wire remove_ok = op_is_remove && (reject_reason_reg == `BW_RSN_NONE);
  wire remove_level_empty = rem_in_band && rem_empty;
  wire simple_go = issue_go && op_is_simple;
  wire fast_go = read_ok && !new_level_read && !new_totals_read && (!new_delete || oid_req_ready);

  wire commit_state = (state_reg == S_COMMIT) || simple_go || fast_go ||
      ((state_reg == S_WAIT) && wait_done);
  wire msg_valid;
  wire [`BW_MSG_W-1:0] msg_data;
  wire notice_valid;
  wire [`BW_COMMIT_W-1:0] notice_data;

  wire remove_writes_links = remove_ok && (!rem_complete || rem_prev_valid);
  wire commit_ok = msg_queue_ready &&
      (!add_owed || oid_req_ready) &&
      (!(add_ok || remove_writes_links) || !walk_any) &&
      (!remove_ok || rem_prev_ok) &&
      (!(add_ok || remove_ok) || (!link_pending_reg && free_ready)) &&
      (!(add_ok && add_in_band) || (level_write_ready && bitmap_write_ready)) &&
      (!(remove_ok && remove_level_empty) || bitmap_write_ready) &&
      (!(remove_ok && rem_alone) || level_write_ready);
  wire commit_fire = commit_state && commit_ok;

  // A fill committing from the read cycle reads the next fill's order at once
  wire next_is_fill = next_valid_reg && ((next_code == `BW_OP_FILL) || (next_code == `BW_OP_PURGE));
  assign chain_read = in_read && commit_fire && next_is_fill && !remove_writes_links && read_port_free &&
      oid_settled;

  // The chained order's previous link is read too unless the committing op
  // writes that RAM this cycle
  assign chain_prev = chain_read && !prev_we;

  bw_ost_msg u_msg (
      .op           (op_reg),
      .reason       (op_is_add ? add_reason : reject_reason_reg),
      .order_session(order_session_now),
      .order_coid   (order_coid_now),
      .order_instr  (order_instr_now),
      .order_side   (order_side_now),
      .order_otype  (order_otype_now),
      .order_price  (order_price_now),
      .amount       (rem_amount),
      .complete     (rem_complete),
      .msg_valid    (msg_valid),
      .msg          (msg_data),
      .notice_valid (notice_valid),
      .notice       (notice_data)
  );

  // Store writes of the committing op
  always @(*) begin
    static_write    = commit_fire && add_ok;
    qty_we          = 1'b0;
    qty_handle      = free_handle;
    qty_remaining   = op_qty;
    qty_displayed   = op_disp;
    next_we         = 1'b0;
    next_handle     = free_handle;
    next_link_valid = 1'b0;
    next_link       = {`BW_HANDLE_W{1'b0}};
    prev_we         = 1'b0;
    prev_handle     = free_handle;
    prev_link_valid = add_tail_valid;
    prev_link       = add_tail;
    if (commit_fire && add_ok) begin
      qty_we  = 1'b1;
      next_we = 1'b1;
      prev_we = 1'b1;
    end else if (commit_fire && remove_ok) begin
      qty_we          = !rem_complete;
      qty_handle      = op_handle;
      qty_remaining   = rem_remaining_next;
      qty_displayed   = order_disp;
      next_we         = rem_complete && rem_prev_valid;
      next_handle     = order_prev_now;
      next_link_valid = order_next_valid_now;
      next_link       = order_next_now;
      prev_we         = rem_complete && order_next_valid_now;
      prev_handle     = order_next_now;
      prev_link_valid = rem_prev_valid;
      prev_link       = order_prev_now;
    end
    free_take = commit_fire && add_ok;
    free_give = commit_fire && remove_ok && rem_complete;
  end

  // Order-ID port: the sequencer's write, else the next op's lookup

  wire oid_from_insert = commit_fire && add_owed;
  // Only removals delete and only adds insert, so the two never meet
  wire oid_from_delete = want_delete;
  // A cancel's lookup may pass the delete of the cancel ahead of it when the keys
  // differ, because a delete never moves another key
  wire key_other = (next_op_reg[`BW_OP_SESSION] != op_session) || (next_op_reg[`BW_OP_COID] != op_coid);
  wire key_hoist = (next_code == `BW_OP_CANCEL) && op_is_cancel && (state_reg != S_IDLE) && key_other;
  wire key_issue = next_valid_reg && next_needs_key && !next_key_done_reg &&
      (!oid_pending_reg || key_hoist) && !oid_from_insert && !oid_from_delete;
  assign oid_req_valid = oid_from_insert || oid_from_delete || key_issue;
  wire oid_fire = oid_req_valid && oid_req_ready;
  wire key_fire = key_issue && oid_req_ready;
  wire delete_fire = oid_from_delete && oid_req_ready;

  always @(*) begin
    oid_req_cmd      = `BW_OIDREQ_LOOKUP;
    oid_req_session  = next_op_reg[`BW_OP_SESSION];
    oid_req_coid     = next_op_reg[`BW_OP_COID];
    oid_req_handle   = free_handle;
    oid_req_location = want_delete_location;
    oid_req_reserve  = (next_code == `BW_OP_ADD);
    if (oid_from_insert) begin
      oid_req_cmd     = add_accept ? `BW_OIDREQ_INSERT : `BW_OIDREQ_RELEASE;
      oid_req_session = op_session;
      oid_req_coid    = op_coid;
      oid_req_reserve = 1'b0;
    end else if (oid_from_delete) begin
      oid_req_cmd     = `BW_OIDREQ_DELETE;
      oid_req_reserve = 1'b0;
    end
  end

  // Loading the next op

  wire next_ready = next_valid_reg && (!next_needs_key || next_key_done_reg || key_fire);
  wire seq_idle = (state_reg == S_IDLE) || commit_fire;
  wire seq_load = seq_idle && next_ready;
  wire next_free = !next_valid_reg || seq_load;
  assign op_queue_pop = op_queue_valid && next_free;
  wire [`BW_OPCODE_W-1:0] next_op_code_load = next_op_reg[`BW_OP_CODE];
  wire next_needs_oid = (next_op_code_load == `BW_OP_ADD) || (next_op_code_load == `BW_OP_CANCEL) ||
      (next_op_code_load == `BW_OP_FILL) || (next_op_code_load == `BW_OP_PURGE);

  always @(posedge clk) begin
    if (!rst_n) begin
      next_valid_reg    <= 1'b0;
      next_key_done_reg <= 1'b0;
    end else begin
      if (op_queue_pop) begin
        next_valid_reg    <= 1'b1;
        next_key_done_reg <= 1'b0;
      end else if (seq_load) begin
        next_valid_reg    <= 1'b0;
        next_key_done_reg <= 1'b0;
      end else if (key_fire) begin
        next_key_done_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (op_queue_pop) next_op_reg <= op_queue_data;
  end

  // Sequencer state

  wire probe_capture = lvl_rsp_valid && level_wait_probe_reg;
  wire read_capture = lvl_rsp_valid && !level_wait_probe_reg;
  wire level_wb_todo_next = want_level_wb && !(level_from_wb && lvl_req_ready);
  wire level_read_todo_next = want_level_read && !(level_from_read && lvl_req_ready);
  wire level_probe_todo_next = want_level_probe && !(level_from_probe && lvl_req_ready);
  wire totals_wb_todo_next = want_totals_wb && !(totals_from_wb && agg_req_ready);
  wire totals_read_todo_next = want_totals_read && !(totals_from_read && agg_req_ready);
  wire delete_todo_next = want_delete && !delete_fire;
  wire level_wait_next = (level_wait_reg && !lvl_rsp_valid) || (level_fire && (level_from_read || level_from_probe));
  wire totals_wait_next = (totals_wait_reg && !agg_rsp_valid) || (totals_fire && totals_from_read);
  wire key_have_next = key_have_reg || lookup_take;
  assign wait_done = !level_wb_todo_next && !level_read_todo_next && !level_probe_todo_next && !totals_wb_todo_next &&
      !totals_read_todo_next && !delete_todo_next && !level_wait_next && !totals_wait_next &&
      (!op_is_add || key_have_next);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg            <= S_IDLE;
      prev_known_reg       <= 1'b0;
      oid_pending_reg      <= 1'b0;
      reject_reason_reg    <= `BW_RSN_NONE;
      key_have_reg         <= 1'b0;
      level_wb_todo_reg    <= 1'b0;
      level_read_todo_reg  <= 1'b0;
      level_probe_todo_reg <= 1'b0;
      totals_wb_todo_reg   <= 1'b0;
      totals_read_todo_reg <= 1'b0;
      delete_todo_reg      <= 1'b0;
      level_wait_reg       <= 1'b0;
      totals_wait_reg      <= 1'b0;
    end else begin
      level_wb_todo_reg <= level_wb_todo_next;
      level_read_todo_reg <= level_read_todo_next;
      level_probe_todo_reg <= level_probe_todo_next;
      totals_wb_todo_reg <= totals_wb_todo_next;
      totals_read_todo_reg <= totals_read_todo_next;
      delete_todo_reg <= delete_todo_next;
      level_wait_reg <= level_wait_next;
      totals_wait_reg <= totals_wait_next;
      if (lookup_take) key_have_reg <= 1'b1;
      if (delete_fire || (in_read && !new_delete)) oid_pending_reg <= 1'b0;
      if (oid_from_insert && oid_req_ready) oid_pending_reg <= 1'b0;

      case (state_reg)
        S_ISSUE: begin
          if (issue_go) begin
            if (op_is_add) begin
              state_reg <= S_WAIT;
            end else if (op_is_cancel) begin
              if (result_now && !found_now) begin
                state_reg         <= S_COMMIT;
                reject_reason_reg <= `BW_RSN_UNKNOWN_ID;
                oid_pending_reg   <= 1'b0;
              end else if (order_read) begin
                state_reg <= S_READ;
              end
            end else if (op_is_fill || op_is_purge) begin
              if (order_read) state_reg <= S_READ;
            end
          end
        end
        S_READ: begin
          if (rem_instr_bad) begin
            state_reg         <= S_COMMIT;
            reject_reason_reg <= `BW_RSN_UNKNOWN_ID;
            oid_pending_reg   <= 1'b0;
          end else if (!commit_fire) begin
            state_reg <= wait_done ? S_COMMIT : S_WAIT;
          end
        end
        S_WAIT: begin
          if (wait_done) state_reg <= S_COMMIT;
        end
        default: ;
      endcase

      if (commit_fire) oid_pending_reg <= 1'b0;
      if (cancel_read || fill_read || prev_go) prev_known_reg <= 1'b1;
      if (seq_load) begin
        prev_known_reg    <= chain_prev;
        state_reg         <= chain_read ? S_READ : S_ISSUE;
        oid_pending_reg   <= next_needs_oid;
        reject_reason_reg <= `BW_RSN_NONE;
        key_have_reg      <= 1'b0;
      end else if (commit_fire) begin
        state_reg <= S_IDLE;
      end
    end
  end

  always @(posedge clk) begin
    if (seq_load) op_reg <= next_op_reg;
  end

  // Capture the lookup result for the current op
  always @(posedge clk) begin
    if (lookup_take) begin
      key_found_reg  <= lookup_result[LOOKUP_W-1];
      key_full_reg   <= lookup_result[LOOKUP_W-2];
      key_handle_reg <= lookup_result[`BW_OID_LOC_W+:`BW_HANDLE_W];
      key_location_reg    <= lookup_result[`BW_OID_LOC_W-1:0];
    end
  end

  // Remember where the pending requests point
  always @(posedge clk) begin
    if (in_read) begin
      pending_side_reg <= order_side_now;
      pending_instr_reg <= order_instr_now;
      pending_location_reg <= order_level_location;
      delete_location_reg <= op_is_cancel ? key_location_reg : order_oid_location;
    end else if (issue_go && op_is_add) begin
      pending_side_reg  <= op_side;
      pending_instr_reg <= op_instr;
    end
    if (level_fire && (level_from_read || level_from_probe))
      level_wait_probe_reg <= level_from_probe;
  end

  // Probe results
  always @(posedge clk) begin
    if (probe_capture) begin
      probe_buy_found_reg  <= lvl_rsp_buy_found;
      probe_buy_location_reg    <= lvl_rsp_buy_location;
      probe_buy_entry_reg  <= lvl_rsp_buy_entry;
      probe_sell_found_reg <= lvl_rsp_sell_found;
      probe_sell_location_reg   <= lvl_rsp_sell_location;
      probe_sell_entry_reg <= lvl_rsp_sell_entry;
      probe_free_valid_reg <= lvl_rsp_free_valid;
      probe_free_location_reg   <= lvl_rsp_free_location;
    end
  end

  // Caches

  wire order_cache_side = order_side_now;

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
      if (new_level_wb) level_dirty_reg[order_side_now] <= 1'b0;
      if (new_totals_wb) totals_dirty_reg[want_side] <= 1'b0;

      // Reads fill the entry of their side
      if (read_capture) level_valid_reg[pending_side_reg] <= 1'b1;
      if (agg_rsp_valid) totals_valid_reg[pending_side_reg] <= 1'b1;

      // Flushed entries are dropped
      if (issue_go && op_is_notice) begin
        level_valid_reg  <= 2'b00;
        totals_valid_reg <= 2'b00;
      end else if (issue_go && op_is_add && add_in_band) begin
        level_valid_reg <= level_valid_reg & ~level_drop;
      end

      // Committed changes stay in the cache until written back
      if (commit_fire && add_ok) totals_dirty_reg[op_side] <= 1'b1;
      if (commit_fire && remove_ok) begin
        totals_dirty_reg[order_cache_side] <= 1'b1;
        if (rem_in_band && !rem_alone) level_dirty_reg[order_cache_side] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (new_level_wb) begin
      victim_level_location_reg <= level_location_reg[order_side_now];
      victim_level_entry_reg <= level_entry_reg[order_side_now];
    end
    if (new_totals_wb) begin
      victim_totals_instr_reg <= totals_instr_reg[want_side];
      victim_totals_side_reg  <= want_side;
      victim_totals_entry_reg <= totals_entry_reg[want_side];
    end
    if (read_capture) begin
      level_entry_reg[pending_side_reg] <= lvl_rsp_read_entry;
      level_location_reg[pending_side_reg] <= pending_location_reg;
    end
    if (agg_rsp_valid) begin
      totals_entry_reg[pending_side_reg] <= agg_rsp_entry;
      totals_instr_reg[pending_side_reg] <= pending_instr_reg;
    end
    if (commit_fire && add_ok) begin
      totals_entry_reg[op_side] <= add_totals_next;
    end
    if (commit_fire && remove_ok) begin
      totals_entry_reg[order_cache_side] <= rem_totals_next;
      if (rem_in_band && !rem_alone) level_entry_reg[order_cache_side] <= rem_level_next;
    end
  end

  // Deferred link, level write queue, bitmap queue, live count

  always @(posedge clk) begin
    if (!rst_n) begin
      link_pending_reg <= 1'b0;
      orders_live_reg  <= {LIVE_W{1'b0}};
      insert_age_reg   <= 2'd0;
    end else begin
      if (commit_fire && add_ok && add_tail_valid) link_pending_reg <= 1'b1;
      else if (link_done) link_pending_reg <= 1'b0;

      if (commit_fire && add_ok) orders_live_reg <= orders_live_reg + 1'b1;
      else if (commit_fire && remove_ok && rem_complete) orders_live_reg <= orders_live_reg - 1'b1;

      if (oid_fire && oid_from_insert && add_accept) insert_age_reg <= 2'd3;
      else if (insert_age_reg != 2'd0) insert_age_reg <= insert_age_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (commit_fire && add_ok) begin
      link_handle_reg <= add_tail;
      link_next_reg   <= free_handle;
    end
  end

  // Level and bitmap write queues, so a commit does not wait for a port that a
  // walker holds
  wire level_write_push = commit_fire && ((add_ok && add_in_band) || (remove_ok && rem_alone));
  wire level_write_create_in = add_ok && add_new_level;
  wire [`BW_LVL_LOC_W-1:0] level_write_location_in = add_ok ? add_level_location : order_level_location;
  wire [`BW_LVL_ENTRY_W-1:0] level_write_entry_in = add_ok ? add_level_entry : rem_level_next;
  wire level_write_pop = level_write_valid && lvl_req_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // Fullness is taken from the ready
  wire [WRITE_COUNT_W-1:0] level_write_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bw_fifo #(
      .WIDTH  (LEVEL_WRITE_W),
      .DEPTH  (WRITE_DEPTH),
      .COUNT_W(WRITE_COUNT_W)
  ) u_level_write_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(level_write_push),
      .s_ready(level_write_ready),
      .s_data ({level_write_create_in, level_write_location_in, level_write_entry_in}),
      .m_valid(level_write_valid),
      .m_ready(level_write_pop),
      .m_data (level_write_data),
      .count  (level_write_count)
  );

  // Bitmap writes queue per side. Writes of the two sides touch different bits,
  // so they may be sent out of order, and a side that stays in the row of the
  // last write avoids a row fill in the bitmap.
  wire bitmap_write_push = commit_fire && ((add_ok && add_new_level) || (remove_ok && remove_level_empty));
  wire bitmap_side_in = add_ok ? op_side : order_side_now;
  wire [BITMAP_WRITE_W-1:0] bitmap_data_in = {
    add_ok, add_ok ? op_instr : order_instr_now, add_ok ? op_tick : order_tick_now
  };
  wire [1:0] bitmap_side_ready;
  wire [1:0] bitmap_side_valid;
  wire [BITMAP_WRITE_W-1:0] bitmap_side_data[0:1];
  wire [WRITE_COUNT_W-1:0] bitmap_side_count[0:1];
  reg bitmap_pick;
  reg bitmap_last_side_reg;
  reg [`BW_INSTR_W-1:0] bitmap_last_instr_reg;
  reg [`BW_ROW_W-1:0] bitmap_last_row_reg;

  genvar queue_side;
  generate
    for (queue_side = 0; queue_side < 2; queue_side = queue_side + 1) begin : g_bitmap_queue
      bw_fifo #(
          .WIDTH  (BITMAP_WRITE_W),
          .DEPTH  (WRITE_DEPTH),
          .COUNT_W(WRITE_COUNT_W)
      ) u_bitmap_write_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(bitmap_write_push && (bitmap_side_in == queue_side)),
          .s_ready(bitmap_side_ready[queue_side]),
          .s_data (bitmap_data_in),
          .m_valid(bitmap_side_valid[queue_side]),
          .m_ready(bmp_req_ready && (bitmap_pick == queue_side)),
          .m_data (bitmap_side_data[queue_side]),
          .count  (bitmap_side_count[queue_side])
      );
    end
  endgenerate

  assign bitmap_write_ready = bitmap_side_ready[bitmap_side_in];
  assign bitmap_write_valid = |bitmap_side_valid;

  // Pick the side whose head is in the last row, else stay on the last side
  // unless the other side is full
  wire [1:0] bitmap_side_hit;
  assign bitmap_side_hit[0] = bitmap_side_valid[0] &&
      (bitmap_side_data[0][`BW_TICK_W+:`BW_INSTR_W] == bitmap_last_instr_reg) &&
      (bitmap_side_data[0][BIT_W+:`BW_ROW_W] == bitmap_last_row_reg);
  assign bitmap_side_hit[1] = bitmap_side_valid[1] &&
      (bitmap_side_data[1][`BW_TICK_W+:`BW_INSTR_W] == bitmap_last_instr_reg) &&
      (bitmap_side_data[1][BIT_W+:`BW_ROW_W] == bitmap_last_row_reg);
  wire bitmap_other = !bitmap_last_side_reg;
  always @(*) begin
    if (!bitmap_side_valid[0]) bitmap_pick = 1'b1;
    else if (!bitmap_side_valid[1]) bitmap_pick = 1'b0;
    else if (bitmap_side_hit[0] != bitmap_side_hit[1]) bitmap_pick = bitmap_side_hit[1];
    else if (bitmap_side_count[bitmap_other] == WRITE_FULL) bitmap_pick = bitmap_other;
    else bitmap_pick = bitmap_last_side_reg;
  end

  wire [BITMAP_WRITE_W-1:0] bitmap_head = bitmap_side_data[bitmap_pick];
  assign bmp_req_set = bitmap_head[BITMAP_WRITE_W-1];
  assign bmp_req_instrument = bitmap_head[`BW_TICK_W+:`BW_INSTR_W];
  assign bmp_req_side = bitmap_pick;
  assign bmp_req_tick = bitmap_head[`BW_TICK_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      bitmap_last_side_reg  <= 1'b0;
      bitmap_last_instr_reg <= {`BW_INSTR_W{1'b0}};
      bitmap_last_row_reg   <= {`BW_ROW_W{1'b0}};
    end else if (bitmap_write_valid && bmp_req_ready) begin
      bitmap_last_side_reg  <= bitmap_pick;
      bitmap_last_instr_reg <= bmp_req_instrument;
      bitmap_last_row_reg   <= bmp_req_tick[BIT_W+:`BW_ROW_W];
    end
  end

  // Count level creations and removals waiting in the queue
  wire push_removed = level_write_push && !level_write_entry_in[`BW_LVL_VALID];
  wire push_created = level_write_push && level_write_create_in;
  wire push_stash = level_write_location_in[`BW_LVL_LOC_STASH];
  wire pop_removed = level_write_pop && !level_write_entry[`BW_LVL_VALID];
  wire pop_created = level_write_pop && level_write_create;
  wire pop_stash = level_write_location[`BW_LVL_LOC_STASH];

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_removed_reg       <= {WRITE_COUNT_W{1'b0}};
      queue_removed_stash_reg <= {WRITE_COUNT_W{1'b0}};
      queue_created_reg       <= {WRITE_COUNT_W{1'b0}};
      queue_created_stash_reg <= {WRITE_COUNT_W{1'b0}};
    end else begin
      queue_removed_reg <= queue_removed_reg + {{(WRITE_COUNT_W - 1) {1'b0}}, push_removed} -
          {{(WRITE_COUNT_W - 1) {1'b0}}, pop_removed};
      queue_removed_stash_reg <= queue_removed_stash_reg +
          {{(WRITE_COUNT_W - 1) {1'b0}}, push_removed && push_stash} -
          {{(WRITE_COUNT_W - 1) {1'b0}}, pop_removed && pop_stash};
      queue_created_reg <= queue_created_reg + {{(WRITE_COUNT_W - 1) {1'b0}}, push_created} -
          {{(WRITE_COUNT_W - 1) {1'b0}}, pop_created};
      queue_created_stash_reg <= queue_created_stash_reg +
          {{(WRITE_COUNT_W - 1) {1'b0}}, push_created && push_stash} -
          {{(WRITE_COUNT_W - 1) {1'b0}}, pop_created && pop_stash};
    end
  end

  assign orders_live = orders_live_reg;

  // Count removed levels not yet written back, and a created one not yet sent
  wire [1:0] cache_removed;
  assign cache_removed[0] = level_dirty_reg[0] && !level_entry_reg[0][`BW_LVL_VALID];
  assign cache_removed[1] = level_dirty_reg[1] && !level_entry_reg[1][`BW_LVL_VALID];
  wire victim_removed = level_wb_todo_reg && !victim_level_entry_reg[`BW_LVL_VALID];
  wire [2:0] stash_flags = {
    victim_level_location_reg[`BW_LVL_LOC_STASH],
    level_location_reg[1][`BW_LVL_LOC_STASH],
    level_location_reg[0][`BW_LVL_LOC_STASH]
  };
  wire [2:0] held_removed = {victim_removed, cache_removed};
  wire [2:0] held_removed_stash = held_removed & stash_flags;

  assign levels_held_removed = {3'b000, held_removed[0]} + {3'b000, held_removed[1]} + {3'b000, held_removed[2]} +
      {1'b0, queue_removed_reg};
  assign stash_held_removed = {3'b000, held_removed_stash[0]} + {3'b000, held_removed_stash[1]} +
      {3'b000, held_removed_stash[2]} + {1'b0, queue_removed_stash_reg};
  assign levels_held_created = queue_created_reg;
  assign stash_held_created = queue_created_stash_reg;

  // Message queue

  wire                   msg_queue_valid;
  wire [MSG_QUEUE_W-1:0] msg_queue_data;
  wire                   msg_queue_has_msg = msg_queue_data[MSG_QUEUE_W-2];
  wire                   msg_queue_has_notice = msg_queue_data[MSG_QUEUE_W-1];
  wire                   msg_queue_pop = msg_queue_valid && (!msg_queue_has_msg || m_msg_ready);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MSG_COUNT_W-1:0] msg_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bw_fifo #(
      .WIDTH  (MSG_QUEUE_W),
      .DEPTH  (MSG_DEPTH),
      .COUNT_W(MSG_COUNT_W)
  ) u_msg_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(commit_fire && (msg_valid || notice_valid)),
      .s_ready(msg_queue_ready),
      .s_data ({notice_valid, msg_valid, notice_data, msg_data}),
      .m_valid(msg_queue_valid),
      .m_ready(msg_queue_pop),
      .m_data (msg_queue_data),
      .count  (msg_queue_count)
  );

  assign m_msg_valid = msg_queue_valid && msg_queue_has_msg;
  assign m_msg_data = msg_queue_data[`BW_MSG_W-1:0];
  assign commit_valid = msg_queue_valid && msg_queue_has_notice && (!msg_queue_has_msg || m_msg_ready);
  assign commit_data = msg_queue_data[`BW_MSG_W+:`BW_COMMIT_W];

endmodule
