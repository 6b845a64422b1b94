// Order store and op sequencer

`include "bw_defs.vh"

module bw_ost #(
    parameter integer NUM_INSTRUMENTS = 128,
    parameter integer NUM_ORDERS      = 32768,
    parameter integer ORDER_W         = 15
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
    output wire [              1:0] oid_req_cmd,
    output wire [`BW_SESSION_W-1:0] oid_req_session,
    output wire [   `BW_COID_W-1:0] oid_req_coid,
    output wire [ `BW_HANDLE_W-1:0] oid_req_handle,
    output wire [`BW_OID_LOC_W-1:0] oid_req_location,
    output wire                     oid_req_reserve,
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
    output wire [                1:0] lvl_req_cmd,
    output wire [    `BW_INSTR_W-1:0] lvl_req_instrument,
    output wire [     `BW_TICK_W-1:0] lvl_req_tick,
    output wire [  `BW_LVL_LOC_W-1:0] lvl_req_location,
    output wire [`BW_LVL_ENTRY_W-1:0] lvl_req_entry,
    output wire                       lvl_req_create,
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
    output wire                       agg_req_write,
    output wire [    `BW_INSTR_W-1:0] agg_req_instrument,
    output wire                       agg_req_side,
    output wire [`BW_AGG_ENTRY_W-1:0] agg_req_entry,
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

    // Book version and phase epoch
    input  wire [   `BW_INSTR_W-1:0] ver_instrument,
    output wire [`BW_BOOK_VER_W-1:0] ver_version,
    output wire [   `BW_EPOCH_W-1:0] ver_epoch,

    // Indicative outcomes
    output wire                   ind_published,
    output wire [`BW_INSTR_W-1:0] ind_published_instrument,
    output wire                   ind_dropped,
    output wire [`BW_INSTR_W-1:0] ind_dropped_instrument,

    // Level writes as they reach the level table
    output wire                   lvl_change_valid,
    output wire [`BW_INSTR_W-1:0] lvl_change_instrument,
    output wire                   lvl_change_side,
    output wire [ `BW_TICK_W-1:0] lvl_change_tick,
    output wire                   lvl_change_found,
    output wire [  `BW_SUM_W-1:0] lvl_change_qty,
    output wire                   ind_sync,

    output wire [15:0] orders_live,
    output wire [15:0] free_handles,

    // Level table changes still held here, for the live and stash counts
    output wire [3:0] levels_held_removed,
    output wire [3:0] stash_held_removed,
    output wire [2:0] levels_held_created,
    output wire [2:0] stash_held_created
);

  localparam integer LIVE_W = 16;
  localparam [LIVE_W-1:0] ALL_ORDERS = NUM_ORDERS[LIVE_W-1:0];
  localparam [`BW_SUM_W-`BW_QTY_W-1:0] SUM_PAD = {(`BW_SUM_W - `BW_QTY_W) {1'b0}};

  // Front: op queue, next op and its lookup

  wire next_valid;
  wire [`BW_OP_W-1:0] next_op;
  wire next_ready;
  wire seq_load;
  wire oid_write_ready;
  wire lookup_valid;
  wire lookup_take;
  wire lookup_found;
  wire lookup_full;
  wire [`BW_HANDLE_W-1:0] lookup_handle;
  wire [`BW_OID_LOC_W-1:0] lookup_location;
  /* verilator lint_off UNUSEDSIGNAL */
  // The checker holds the lookup FIFO never full on a push
  wire lookup_push;
  wire lookup_room;
  /* verilator lint_on UNUSEDSIGNAL */
  wire oid_from_insert;
  wire oid_from_delete;
  wire [`BW_OID_LOC_W-1:0] want_delete_location;
  wire [`BW_HANDLE_W-1:0] free_handle;
  wire add_accept;

  // Current op

  reg [`BW_OP_W-1:0] op_reg;

  always @(posedge clk) begin
    if (seq_load) op_reg <= next_op;
  end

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
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the export flag is read here; the message copies the rest
  wire [7:0] op_flags = op_reg[`BW_OP_FLAGS];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`BW_EPOCH_W-1:0] op_epoch = op_reg[`BW_OP_EPOCH];

  wire op_is_add = (op_code == `BW_OP_ADD);
  wire op_is_cancel = (op_code == `BW_OP_CANCEL);
  wire op_is_modify = (op_code == `BW_OP_MODIFY);
  wire op_is_fill = (op_code == `BW_OP_FILL);
  wire op_is_purge = (op_code == `BW_OP_PURGE);
  wire op_is_export = (op_code == `BW_OP_EXPORT);
  wire op_is_indicative = (op_code == `BW_OP_INDICATIVE);
  wire op_is_peek = op_is_export && op_flags[`BW_EXPORT_FIRST];
  wire op_is_free = op_is_purge || (op_is_export && !op_flags[`BW_EXPORT_FIRST]);
  wire op_by_handle = op_is_fill || op_is_purge || op_is_export;
  wire op_is_remove = op_is_cancel || op_is_fill || op_is_free;
  wire op_is_sync = op_is_indicative && op_flags[`BW_IND_SYNC];
  // An indicative sync op flushes and drains like a notice op, so the tables match the book as it commits
  wire op_is_notice = op_is_sync || (op_code == `BW_OP_UNCROSS) || (op_code == `BW_OP_STATE) ||
      (op_code == `BW_OP_AUCTION) || (op_code == `BW_OP_EXTENSION) ||
      (op_code == `BW_OP_FENCE) || (op_code == `BW_OP_DONE);
  wire op_is_simple = !op_is_add && !op_is_modify && !op_by_handle && !op_is_cancel;
  wire op_places = op_is_add || op_is_modify;

  // Sequencer, modify decisions and commit

  wire seq_busy;
  wire in_issue;
  wire in_read;
  wire issue_go;
  wire issue_first;
  wire probe_first;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  wire writes_drained;
  /* verilator lint_on UNUSEDSIGNAL */
  wire oid_pending;
  wire commit_state;
  wire [`BW_REASON_W-1:0] reject_reason;
  wire unlinked;
  wire key_found_now;
  wire key_full_now;
  wire [`BW_HANDLE_W-1:0] key_handle;
  wire prev_known;
  wire rem_prev_valid;
  wire rem_prev_ok;
  wire new_level_probe;
  wire new_level_read;
  wire new_totals_read;
  wire want_side;
  wire [`BW_INSTR_W-1:0] want_instr;
  wire [`BW_LVL_LOC_W-1:0] want_location;
  wire pending_side;
  wire [`BW_INSTR_W-1:0] pending_instr;
  wire [`BW_LVL_LOC_W-1:0] pending_location;

  wire mod_change_now;
  wire mod_same_level_now;
  wire mod_keep;
  wire mod_same_level;
  wire [`BW_QTY_W-1:0] mod_diff;
  wire [`BW_LVL_ENTRY_W-1:0] mod_level;
  wire mod_chain;
  wire mod_keeps;
  wire mod_from_probe;
  wire [`BW_REASON_W-1:0] mod_reason;
  wire mod_ok;
  wire mod_keep_ok;
  wire mod_move_ok;
  wire mod_clears;

  wire add_ok;
  wire remove_ok;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  wire remove_level_empty;
  /* verilator lint_on UNUSEDSIGNAL */
  wire remove_writes_links;
  wire commit_fire;
  wire unlink_fire;
  wire inserts_settled;
  wire remove_to_cache;
  wire remove_totals;
  wire place_totals;
  wire places_level;
  wire level_write_push;
  wire bitmap_set_push;
  wire bitmap_write_push;
  wire [LIVE_W-1:0] orders_live_count;

  // Order store

  wire walk_any;
  wire order_read;
  wire prev_read;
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
  wire static_write;
  wire qty_we;
  wire [`BW_HANDLE_W-1:0] qty_handle;
  wire [`BW_QTY_W-1:0] qty_remaining;
  wire [`BW_QTY_W-1:0] qty_displayed;
  wire next_we;
  wire [`BW_HANDLE_W-1:0] next_handle;
  wire next_link_valid;
  wire [`BW_HANDLE_W-1:0] next_link;
  wire prev_we;
  wire [`BW_HANDLE_W-1:0] prev_handle;
  wire prev_link_valid;
  wire [`BW_HANDLE_W-1:0] prev_link;
  wire link_pending;
  wire [`BW_HANDLE_W-1:0] link_handle;
  wire [`BW_HANDLE_W-1:0] link_next;
  wire link_done;
  wire [`BW_LVL_LOC_W-1:0] add_level_location;
  wire add_in_band;

  // A modify rewrites its own order, an add takes a free handle
  wire [`BW_HANDLE_W-1:0] place_handle = op_is_modify ? key_handle : free_handle;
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
      .walk_hold               (unlinked),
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
      .add_handle              (place_handle),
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
      .tail_link_valid         (link_pending),
      .tail_link_done          (link_done),
      .tail_link_handle        (link_handle),
      .tail_link_next          (link_next),
      .oid_loc_valid           (oid_loc_valid),
      .oid_loc_ready           (oid_loc_ready),
      .oid_loc_handle          (oid_loc_handle),
      .oid_loc_location        (oid_loc_location)
  );

  bw_ost_front u_front (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_op_valid      (s_op_valid),
      .s_op_ready      (s_op_ready),
      .s_op_data       (s_op_data),
      .next_valid      (next_valid),
      .next_op         (next_op),
      .next_ready      (next_ready),
      .next_load       (seq_load),
      .current_busy    (seq_busy),
      .current_cancel  (op_is_cancel),
      .current_session (op_session),
      .current_coid    (op_coid),
      .oid_pending     (oid_pending),
      .insert_valid    (oid_from_insert),
      .insert_accept   (add_accept),
      .insert_handle   (free_handle),
      .delete_valid    (oid_from_delete),
      .delete_location (want_delete_location),
      .write_ready     (oid_write_ready),
      .oid_req_valid   (oid_req_valid),
      .oid_req_ready   (oid_req_ready),
      .oid_req_cmd     (oid_req_cmd),
      .oid_req_session (oid_req_session),
      .oid_req_coid    (oid_req_coid),
      .oid_req_handle  (oid_req_handle),
      .oid_req_location(oid_req_location),
      .oid_req_reserve (oid_req_reserve),
      .oid_rsp_valid   (oid_rsp_valid),
      .oid_rsp_found   (oid_rsp_found),
      .oid_rsp_handle  (oid_rsp_handle),
      .oid_rsp_location(oid_rsp_location),
      .oid_rsp_full    (oid_rsp_full),
      .lookup_valid    (lookup_valid),
      .lookup_take     (lookup_take),
      .lookup_found    (lookup_found),
      .lookup_full     (lookup_full),
      .lookup_handle   (lookup_handle),
      .lookup_location (lookup_location),
      .lookup_push     (lookup_push),
      .lookup_room     (lookup_room)
  );

  // Free list

  wire free_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // Availability is implied by the live count; the checker reads it
  wire free_available;
  /* verilator lint_on UNUSEDSIGNAL */
  wire free_take;
  wire free_give;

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
      .give_handle(op_is_cancel ? key_handle : op_handle),
      .free_count (free_handles)
  );

  // Cache and probe views
  wire cache_flushing;
  wire cache_busy_next;
  /* verilator lint_off UNUSEDSIGNAL */
  // The checker expects a level response only while one is in flight
  wire level_waiting;
  /* verilator lint_on UNUSEDSIGNAL */
  wire order_level_cached;
  wire [`BW_LVL_ENTRY_W-1:0] order_level_entry;
  wire order_totals_hit;
  wire [`BW_AGG_ENTRY_W-1:0] order_totals_entry;
  wire op_totals_hit;
  wire [`BW_AGG_ENTRY_W-1:0] op_totals_entry;
  wire probe_buy_found;
  wire [`BW_LVL_LOC_W-1:0] probe_buy_location;
  wire [`BW_LVL_ENTRY_W-1:0] probe_buy_entry;
  wire probe_sell_found;
  wire [`BW_LVL_LOC_W-1:0] probe_sell_location;
  wire [`BW_LVL_ENTRY_W-1:0] probe_sell_entry;
  wire probe_free_valid;
  wire [`BW_LVL_LOC_W-1:0] probe_free_location;
  wire probe_side_found = op_side ? probe_sell_found : probe_buy_found;
  wire [`BW_LVL_ENTRY_W-1:0] probe_side_entry = op_side ? probe_sell_entry : probe_buy_entry;

  // Add, and the placing half of a modify that moves its order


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
      .handle        (place_handle),
      .key_found     (key_found_now && !op_is_modify),
      .key_full      (key_full_now && !op_is_modify),
      .store_full    ((orders_live_count == ALL_ORDERS) && !op_is_modify),
      .buy_found     (probe_buy_found),
      .buy_location  (probe_buy_location),
      .buy_entry     ((mod_chain && !op_side) ? mod_level : probe_buy_entry),
      .sell_found    (probe_sell_found),
      .sell_location (probe_sell_location),
      .sell_entry    ((mod_chain && op_side) ? mod_level : probe_sell_entry),
      .free_valid    (probe_free_valid),
      .free_location (probe_free_location),
      .totals        (op_totals_entry),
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

  assign add_accept = (add_reason == `BW_RSN_NONE);

  // Cancel, fill, purge, export and the unlinking half of a modify: remove
  // quantity from the order and its queue

  // A fill that completes an order alone on its level removes the level, so
  // the old entry is not read and a one-order entry of the same key stands in
  wire op_is_fill_like = op_is_fill || op_is_free;
  wire alone_in_band = (order_otype_now != `BW_OTYPE_MARKET) && (order_place_now == `BW_PLACE_IN_BAND);
  wire alone_complete = !op_is_fill || (order_remaining_now == op_fill_qty);
  wire alone_cached = order_level_cached;
  wire rem_alone = op_is_fill_like && alone_in_band && alone_complete && prev_known &&
      !order_prev_valid_now && !order_next_valid_now && !alone_cached;
  reg [`BW_LVL_ENTRY_W-1:0] alone_level;
  always @(*) begin
    alone_level = {`BW_LVL_ENTRY_W{1'b0}};
    alone_level[`BW_LVL_VALID] = 1'b1;
    alone_level[`BW_LVL_INSTR] = order_instr_now;
    alone_level[`BW_LVL_SIDE] = order_side_now;
    alone_level[`BW_LVL_TICK] = order_tick_now;
    alone_level[`BW_LVL_QTY] = {SUM_PAD, order_remaining_now};
    alone_level[`BW_LVL_COUNT] = 16'd1;
    alone_level[`BW_LVL_HEAD] = op_handle;
    alone_level[`BW_LVL_TAIL] = op_handle;
  end

  wire [`BW_LVL_ENTRY_W-1:0] rem_level = rem_alone ? alone_level : (mod_from_probe ? probe_side_entry : order_level_entry);
  wire rem_in_band;
  wire [`BW_QTY_W-1:0] rem_amount;
  wire rem_complete;
  wire [`BW_QTY_W-1:0] rem_remaining_next;
  wire rem_empty;
  wire [`BW_HANDLE_W-1:0] rem_head;
  wire [`BW_LVL_ENTRY_W-1:0] rem_level_next;
  wire [`BW_AGG_ENTRY_W-1:0] rem_totals_next;

  bw_ost_remove u_remove (
      .is_fill       (op_is_fill || mod_keeps),
      .fill_qty      (op_is_modify ? mod_diff : op_fill_qty),
      .otype         (order_otype_now),
      .place         (order_place_now),
      .remaining     (order_remaining_now),
      .next_valid    (order_next_valid_now),
      .next          (order_next_now),
      .prev_valid    (rem_prev_valid),
      .prev          (order_prev_now),
      .level         (rem_level),
      .totals        (order_totals_entry),
      .in_band       (rem_in_band),
      .amount        (rem_amount),
      .complete      (rem_complete),
      .remaining_next(rem_remaining_next),
      .queue_empty   (rem_empty),
      .head          (rem_head),
      .level_next    (rem_level_next),
      .totals_next   (rem_totals_next)
  );

  // Modify checks and decisions, taken as the order is read

  bw_ost_modify u_modify (
      .clk            (clk),
      .op_is_modify   (op_is_modify),
      .op_side        (op_side),
      .op_otype       (op_otype),
      .op_price       (op_price),
      .op_qty         (op_qty),
      .op_tick        (op_tick),
      .reject_reason  (reject_reason),
      .add_reason     (add_reason),
      .add_in_band    (add_in_band),
      .in_read        (in_read),
      .order_side     (order_side_now),
      .order_otype    (order_otype_now),
      .order_price    (order_price_now),
      .order_remaining(order_remaining_now),
      .order_tick     (order_tick_now),
      .rem_in_band    (rem_in_band),
      .rem_empty      (rem_empty),
      .unlink_fire    (unlink_fire),
      .unlinked       (unlinked),
      .rem_level_next (rem_level_next),
      .change_now     (mod_change_now),
      .same_level_now (mod_same_level_now),
      .keep           (mod_keep),
      .same_level     (mod_same_level),
      .diff           (mod_diff),
      .level          (mod_level),
      .chain          (mod_chain),
      .keeps          (mod_keeps),
      .from_probe     (mod_from_probe),
      .reason         (mod_reason),
      .ok             (mod_ok),
      .keep_ok        (mod_keep_ok),
      .move_ok        (mod_move_ok),
      .clears         (mod_clears)
  );

  // Op states, lookups and store reads

  wire level_write_valid;
  wire bitmap_write_valid;

  bw_ost_seq u_seq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .op_is_add           (op_is_add),
      .op_is_cancel        (op_is_cancel),
      .op_is_modify        (op_is_modify),
      .op_is_peek          (op_is_peek),
      .op_by_handle        (op_by_handle),
      .op_is_remove        (op_is_remove),
      .op_is_notice        (op_is_notice),
      .op_is_simple        (op_is_simple),
      .op_places           (op_places),
      .op_instr            (op_instr),
      .op_side             (op_side),
      .op_handle           (op_handle),
      .next_valid          (next_valid),
      .next_code           (next_op[`BW_OP_CODE]),
      .next_handle         (next_op[`BW_OP_HANDLE]),
      .next_ready          (next_ready),
      .seq_load            (seq_load),
      .lookup_valid        (lookup_valid),
      .lookup_take         (lookup_take),
      .lookup_found        (lookup_found),
      .lookup_full         (lookup_full),
      .lookup_handle       (lookup_handle),
      .lookup_location     (lookup_location),
      .key_found_now       (key_found_now),
      .key_full_now        (key_full_now),
      .key_handle          (key_handle),
      .order_instr_now     (order_instr_now),
      .order_side_now      (order_side_now),
      .order_level_location(order_level_location),
      .order_oid_location  (order_oid_location),
      .order_prev_valid_now(order_prev_valid_now),
      .order_level_cached  (order_level_cached),
      .order_totals_hit    (order_totals_hit),
      .op_totals_hit       (op_totals_hit),
      .add_in_band         (add_in_band),
      .rem_in_band         (rem_in_band),
      .rem_alone           (rem_alone),
      .rem_complete        (rem_complete),
      .rem_head            (rem_head),
      .mod_change_now      (mod_change_now),
      .mod_same_level_now  (mod_same_level_now),
      .walk_busy           (walk_any),
      .oid_loc_valid       (oid_loc_valid),
      .oid_req_ready       (oid_req_ready),
      .oid_insert          (oid_from_insert),
      .oid_write_ready     (oid_write_ready),
      .inserts_settled     (inserts_settled),
      .link_pending        (link_pending),
      .cache_flushing      (cache_flushing),
      .cache_busy_next     (cache_busy_next),
      .level_write_valid   (level_write_valid),
      .bitmap_write_valid  (bitmap_write_valid),
      .prev_write          (prev_we),
      .commit_fire         (commit_fire),
      .unlink_fire         (unlink_fire),
      .remove_writes_links (remove_writes_links),
      .commit_state        (commit_state),
      .reject_reason       (reject_reason),
      .unlinked            (unlinked),
      .busy                (seq_busy),
      .in_issue            (in_issue),
      .in_read             (in_read),
      .issue_go            (issue_go),
      .issue_first         (issue_first),
      .probe_first         (probe_first),
      .writes_drained      (writes_drained),
      .oid_pending         (oid_pending),
      .order_read          (order_read),
      .prev_read           (prev_read),
      .read_handle         (read_handle_now),
      .prev_known          (prev_known),
      .rem_prev_valid      (rem_prev_valid),
      .rem_prev_ok         (rem_prev_ok),
      .new_level_probe     (new_level_probe),
      .new_level_read      (new_level_read),
      .new_totals_read     (new_totals_read),
      .want_side           (want_side),
      .want_instr          (want_instr),
      .want_location       (want_location),
      .want_delete         (oid_from_delete),
      .want_delete_location(want_delete_location),
      .pending_side        (pending_side),
      .pending_instr       (pending_instr),
      .pending_location    (pending_location)
  );

  // Commit

  wire msg_queue_ready;
  wire level_write_ready;
  wire [1:0] bitmap_side_ready;
  wire [1:0] bitmap_room_two;

  bw_ost_commit #(
      .LIVE_W(LIVE_W)
  ) u_commit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .commit_state        (commit_state),
      .op_is_add           (op_is_add),
      .op_is_remove        (op_is_remove),
      .op_is_sync          (op_is_sync),
      .op_side             (op_side),
      .op_qty              (op_qty),
      .op_disp             (op_disp),
      .op_handle           (op_handle),
      .reject_reason       (reject_reason),
      .unlinked            (unlinked),
      .add_accept          (add_accept),
      .add_owes            (add_owes),
      .add_in_band         (add_in_band),
      .add_new_level       (add_new_level),
      .add_tail_valid      (add_tail_valid),
      .add_tail            (add_tail),
      .place_handle        (place_handle),
      .rem_complete        (rem_complete),
      .rem_prev_valid      (rem_prev_valid),
      .rem_prev_ok         (rem_prev_ok),
      .rem_in_band         (rem_in_band),
      .rem_empty           (rem_empty),
      .rem_alone           (rem_alone),
      .rem_remaining_next  (rem_remaining_next),
      .order_side_now      (order_side_now),
      .order_disp          (order_disp),
      .order_prev_now      (order_prev_now),
      .order_next_valid_now(order_next_valid_now),
      .order_next_now      (order_next_now),
      .mod_ok              (mod_ok),
      .mod_keep_ok         (mod_keep_ok),
      .mod_move_ok         (mod_move_ok),
      .mod_same_level      (mod_same_level),
      .mod_clears          (mod_clears),
      .msg_queue_ready     (msg_queue_ready),
      .oid_req_valid       (oid_req_valid),
      .oid_req_ready       (oid_req_ready),
      .walk_busy           (walk_any),
      .free_ready          (free_ready),
      .level_write_ready   (level_write_ready),
      .bitmap_side_ready   (bitmap_side_ready),
      .bitmap_room_two     (bitmap_room_two),
      .link_done           (link_done),
      .add_ok              (add_ok),
      .remove_ok           (remove_ok),
      .remove_level_empty  (remove_level_empty),
      .remove_writes_links (remove_writes_links),
      .commit_fire         (commit_fire),
      .unlink_fire         (unlink_fire),
      .oid_insert          (oid_from_insert),
      .inserts_settled     (inserts_settled),
      .static_write        (static_write),
      .qty_we              (qty_we),
      .qty_handle          (qty_handle),
      .qty_remaining       (qty_remaining),
      .qty_displayed       (qty_displayed),
      .next_we             (next_we),
      .next_handle         (next_handle),
      .next_link_valid     (next_link_valid),
      .next_link           (next_link),
      .prev_we             (prev_we),
      .prev_handle         (prev_handle),
      .prev_link_valid     (prev_link_valid),
      .prev_link           (prev_link),
      .link_pending        (link_pending),
      .link_handle         (link_handle),
      .link_next           (link_next),
      .free_take           (free_take),
      .free_give           (free_give),
      .remove_to_cache     (remove_to_cache),
      .remove_totals       (remove_totals),
      .place_totals        (place_totals),
      .places_level        (places_level),
      .level_write_push    (level_write_push),
      .bitmap_set_push     (bitmap_set_push),
      .bitmap_write_push   (bitmap_write_push),
      .orders_live         (orders_live_count),
      .ind_sync            (ind_sync)
  );

  assign orders_live = orders_live_count;

  // Message image

  wire msg_valid;
  wire [`BW_MSG_W-1:0] msg_data;
  wire notice_valid;
  wire [`BW_COMMIT_W-1:0] notice_data;
  wire epoch_match;

  bw_ost_msg u_msg (
      .op             (op_reg),
      .reason         (op_is_add ? add_reason : (op_is_modify ? mod_reason : reject_reason)),
      .order_session  (order_session_now),
      .order_coid     (order_coid_now),
      .order_instr    (order_instr_now),
      .order_side     (order_side_now),
      .order_otype    (order_otype_now),
      .order_price    (order_price_now),
      .order_remaining(order_remaining_now),
      .order_displayed(order_disp),
      .amount         (rem_amount),
      .complete       (rem_complete),
      .kept           (mod_keep),
      .epoch_match    (epoch_match),
      .msg_valid      (msg_valid),
      .msg            (msg_data),
      .notice_valid   (notice_valid),
      .notice         (notice_data)
  );

  // Level and bitmap write queues, so a commit does not wait for a port that a
  // walker holds

  wire level_write_pop;
  wire level_write_create;
  wire [`BW_LVL_LOC_W-1:0] level_write_location;
  wire [`BW_LVL_ENTRY_W-1:0] level_write_entry;
  wire level_write_found;
  wire [`BW_SUM_W-1:0] level_write_qty;
  wire [2:0] queue_removed;
  wire [2:0] queue_removed_stash;
  wire [2:0] queue_created;
  wire [2:0] queue_created_stash;
  /* verilator lint_off UNUSEDSIGNAL */
  // The checker bounds the held counts by it
  wire [2:0] level_write_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bw_ost_writes u_writes (
      .clk(clk),
      .rst_n(rst_n),
      .level_push(level_write_push),
      .level_push_ready(level_write_ready),
      .level_push_create(places_level && add_new_level),
      .level_push_location(places_level ? add_level_location : order_level_location),
      .level_push_entry(add_ok || mod_move_ok ? add_level_entry : rem_level_next),
      .level_push_found(places_level ? probe_side_found : 1'b1),
      .level_push_qty        (places_level ? probe_side_entry[`BW_LVL_QTY] : {SUM_PAD, order_remaining_now}),
      .level_valid(level_write_valid),
      .level_pop(level_write_pop),
      .level_create(level_write_create),
      .level_location(level_write_location),
      .level_entry(level_write_entry),
      .level_found(level_write_found),
      .level_qty(level_write_qty),
      .bitmap_push(bitmap_write_push),
      .bitmap_push_set(bitmap_set_push),
      .bitmap_push_side(bitmap_set_push ? op_side : order_side_now),
      .bitmap_push_instrument(bitmap_set_push ? op_instr : order_instr_now),
      .bitmap_push_tick(bitmap_set_push ? op_tick : order_tick_now),
      .bitmap_ready(bitmap_side_ready),
      .bitmap_room_two(bitmap_room_two),
      .bitmap_valid(bitmap_write_valid),
      .bmp_req_valid(bmp_req_valid),
      .bmp_req_ready(bmp_req_ready),
      .bmp_req_set(bmp_req_set),
      .bmp_req_instrument(bmp_req_instrument),
      .bmp_req_side(bmp_req_side),
      .bmp_req_tick(bmp_req_tick),
      .queue_removed(queue_removed),
      .queue_removed_stash(queue_removed_stash),
      .queue_created(queue_created),
      .queue_created_stash(queue_created_stash),
      .level_count(level_write_count)
  );

  // Caches and the level and totals ports

  bw_ost_cache u_cache (
      .clk                  (clk),
      .rst_n                (rst_n),
      .op_instr             (op_instr),
      .op_tick              (op_tick),
      .op_side              (op_side),
      .in_issue             (in_issue),
      .flush_all            (op_is_notice),
      .flush_price          (probe_first),
      .flushing             (cache_flushing),
      .idle                 (!seq_busy),
      .drop_all             (issue_go && op_is_notice),
      .drop_price           (issue_first && op_places && add_in_band),
      .order_side           (order_side_now),
      .order_instr          (order_instr_now),
      .order_level_location (order_level_location),
      .order_level_cached   (order_level_cached),
      .order_level_entry    (order_level_entry),
      .order_totals_hit     (order_totals_hit),
      .order_totals_entry   (order_totals_entry),
      .op_totals_hit        (op_totals_hit),
      .op_totals_entry      (op_totals_entry),
      .probe_buy_found      (probe_buy_found),
      .probe_buy_location   (probe_buy_location),
      .probe_buy_entry      (probe_buy_entry),
      .probe_sell_found     (probe_sell_found),
      .probe_sell_location  (probe_sell_location),
      .probe_sell_entry     (probe_sell_entry),
      .probe_free_valid     (probe_free_valid),
      .probe_free_location  (probe_free_location),
      .new_level_read       (new_level_read),
      .new_level_probe      (new_level_probe),
      .new_totals_read      (new_totals_read),
      .read_location        (want_location),
      .totals_side          (want_side),
      .totals_instr         (want_instr),
      .pending_side         (pending_side),
      .pending_instr        (pending_instr),
      .pending_location     (pending_location),
      .busy_next            (cache_busy_next),
      .level_waiting        (level_waiting),
      .level_update         (remove_to_cache),
      .level_update_entry   (rem_level_next),
      .totals_remove        (remove_totals),
      .totals_remove_entry  (rem_totals_next),
      .totals_place         (place_totals),
      .totals_place_entry   (add_totals_next),
      .level_write_valid    (level_write_valid),
      .level_write_pop      (level_write_pop),
      .level_write_create   (level_write_create),
      .level_write_location (level_write_location),
      .level_write_entry    (level_write_entry),
      .level_write_found    (level_write_found),
      .level_write_qty      (level_write_qty),
      .lvl_req_valid        (lvl_req_valid),
      .lvl_req_ready        (lvl_req_ready),
      .lvl_req_cmd          (lvl_req_cmd),
      .lvl_req_instrument   (lvl_req_instrument),
      .lvl_req_tick         (lvl_req_tick),
      .lvl_req_location     (lvl_req_location),
      .lvl_req_entry        (lvl_req_entry),
      .lvl_req_create       (lvl_req_create),
      .lvl_rsp_valid        (lvl_rsp_valid),
      .lvl_rsp_buy_found    (lvl_rsp_buy_found),
      .lvl_rsp_buy_location (lvl_rsp_buy_location),
      .lvl_rsp_buy_entry    (lvl_rsp_buy_entry),
      .lvl_rsp_sell_found   (lvl_rsp_sell_found),
      .lvl_rsp_sell_location(lvl_rsp_sell_location),
      .lvl_rsp_sell_entry   (lvl_rsp_sell_entry),
      .lvl_rsp_free_valid   (lvl_rsp_free_valid),
      .lvl_rsp_free_location(lvl_rsp_free_location),
      .lvl_rsp_read_entry   (lvl_rsp_read_entry),
      .agg_req_valid        (agg_req_valid),
      .agg_req_ready        (agg_req_ready),
      .agg_req_write        (agg_req_write),
      .agg_req_instrument   (agg_req_instrument),
      .agg_req_side         (agg_req_side),
      .agg_req_entry        (agg_req_entry),
      .agg_rsp_valid        (agg_rsp_valid),
      .agg_rsp_entry        (agg_rsp_entry),
      .lvl_change_valid     (lvl_change_valid),
      .lvl_change_instrument(lvl_change_instrument),
      .lvl_change_side      (lvl_change_side),
      .lvl_change_tick      (lvl_change_tick),
      .lvl_change_found     (lvl_change_found),
      .lvl_change_qty       (lvl_change_qty),
      .queue_removed        (queue_removed),
      .queue_removed_stash  (queue_removed_stash),
      .queue_created        (queue_created),
      .queue_created_stash  (queue_created_stash),
      .levels_held_removed  (levels_held_removed),
      .stash_held_removed   (stash_held_removed),
      .levels_held_created  (levels_held_created),
      .stash_held_created   (stash_held_created)
  );

  // Book version and phase epoch

  wire [`BW_EPOCH_W-1:0] epoch_now;
  wire book_changed = commit_fire && (add_ok || remove_ok || mod_ok);
  wire phase_changed = commit_fire && ((op_code == `BW_OP_UNCROSS) || (op_code == `BW_OP_STATE));

  bw_ost_ver #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_ver (
      .clk             (clk),
      .rst_n           (rst_n),
      .count_valid     (book_changed || phase_changed),
      .count_instrument(op_instr),
      .count_version   (book_changed),
      .count_epoch     (phase_changed),
      .epoch_instrument(op_instr),
      .epoch_value     (epoch_now),
      .ver_instrument  (ver_instrument),
      .ver_version     (ver_version),
      .ver_epoch       (ver_epoch)
  );

  assign epoch_match = (op_epoch == epoch_now);

  // Messages and notices

  bw_ost_out u_out (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .push                    (commit_fire && (msg_valid || notice_valid)),
      .push_ready              (msg_queue_ready),
      .push_msg_valid          (msg_valid),
      .push_msg                (msg_data),
      .push_notice_valid       (notice_valid),
      .push_notice             (notice_data),
      .push_indicative         (op_is_indicative),
      .drop                    (commit_fire && op_is_indicative && !op_is_sync && !epoch_match),
      .drop_instrument         (op_instr),
      .m_msg_valid             (m_msg_valid),
      .m_msg_ready             (m_msg_ready),
      .m_msg_data              (m_msg_data),
      .commit_valid            (commit_valid),
      .commit_data             (commit_data),
      .ind_published           (ind_published),
      .ind_published_instrument(ind_published_instrument),
      .ind_dropped             (ind_dropped),
      .ind_dropped_instrument  (ind_dropped_instrument)
  );

endmodule
