// Order store commit and outputs

`include "bw_defs.vh"

module bw_ost_apply #(
    parameter integer NUM_INSTRUMENTS = 128,
    parameter integer NUM_ORDERS = 32768,
    parameter integer ORDER_W = 15,
    parameter integer LIVE_W = 16
) (
    input wire clk,
    input wire rst_n,
    input wire  add_accept,
    input wire  add_in_band,
    input wire [`BW_LVL_ENTRY_W-1:0] add_level_entry,
    input wire [`BW_LVL_LOC_W-1:0] add_level_location,
    input wire  add_new_level,
    input wire  add_new_price,
    input wire  add_owes,
    input wire [`BW_REASON_W-1:0] add_reason,
    input wire [`BW_HANDLE_W-1:0] add_tail,
    input wire  add_tail_valid,
    output wire  bitmap_write_valid,
    output wire [`BW_INSTR_W-1:0] bmp_req_instrument,
    input wire  bmp_req_ready,
    output wire  bmp_req_set,
    output wire  bmp_req_side,
    output wire  bmp_req_io,
    output wire [ `BW_TICK_W-1:0] bmp_req_tick,
    output wire  bmp_req_valid,
    output wire [`BW_COMMIT_W-1:0] commit_data,
    output wire  commit_fire,
    input wire  commit_state,
    output wire  commit_valid,
    output wire [`BW_HANDLE_W-1:0] free_handle,
    output wire [15:0] free_handles,
    output wire  ind_dropped,
    output wire [`BW_INSTR_W-1:0] ind_dropped_instrument,
    output wire  ind_published,
    output wire [`BW_INSTR_W-1:0] ind_published_instrument,
    output wire  ind_sync,
    output wire  inserts_settled,
    input wire [`BW_HANDLE_W-1:0] key_handle,
    output wire  level_write_create,
    output wire  level_push_valid,
    output wire [`BW_LVL_ENTRY_W-1:0] level_push_entry,
    output wire  level_write_price,
    output wire [`BW_LVL_ENTRY_W-1:0] level_write_entry,
    output wire  level_write_found,
    output wire [`BW_LVL_LOC_W-1:0] level_write_location,
    input wire  level_write_pop,
    output wire [`BW_SUM_W-1:0] level_write_qty,
    output wire  level_write_valid,
    output wire  level_write_more,
    input wire  link_done,
    output wire [`BW_HANDLE_W-1:0] link_handle,
    output wire [`BW_HANDLE_W-1:0] link_next,
    output wire  link_pending,
    output wire [   `BW_MSG_W-1:0] m_msg_data,
    input wire  m_msg_ready,
    output wire  m_msg_valid,
    input wire  mod_clears,
    input wire  mod_keep,
    input wire  mod_keep_ok,
    input wire  mod_move_ok,
    input wire  mod_ok,
    input wire [`BW_REASON_W-1:0] mod_reason,
    input wire  mod_same_level,
    output wire [`BW_HANDLE_W-1:0] next_handle,
    output wire [`BW_HANDLE_W-1:0] next_link,
    output wire  next_link_valid,
    output wire  next_we,
    output wire  oid_from_insert,
    input wire  oid_req_ready,
    input wire  oid_req_valid,
    input wire [`BW_OPCODE_W-1:0] op_code,
    input wire [`BW_QTY_W-1:0] op_disp,
    input wire [`BW_EPOCH_W-1:0] op_epoch,
    input wire [`BW_HANDLE_W-1:0] op_handle,
    input wire [`BW_INSTR_W-1:0] op_instr,
    input wire  op_is_add,
    input wire  op_is_cancel,
    input wire  op_is_indicative,
    input wire  op_is_modify,
    input wire  op_is_remove,
    input wire  op_is_sync,
    input wire [`BW_QTY_W-1:0] op_qty,
    input wire [`BW_OP_W-1:0] op,
    input wire  op_side,
    input wire [`BW_TICK_W-1:0] op_tick,
    input wire [`BW_COID_W-1:0] order_coid_now,
    input wire [`BW_QTY_W-1:0] order_disp,
    input wire [`BW_INSTR_W-1:0] order_instr_now,
    input wire [`BW_LVL_LOC_W-1:0] order_level_location,
    input wire [`BW_HANDLE_W-1:0] order_next_now,
    input wire  order_next_valid_now,
    input wire  order_otype_now,
    input wire [`BW_HANDLE_W-1:0] order_prev_now,
    input wire [`BW_PRICE_W-1:0] order_price_now,
    input wire [`BW_CLASS_W-1:0] order_class_now,
    input wire [`BW_QTY_W-1:0] order_remaining_now,
    input wire [`BW_SESSION_W-1:0] order_session_now,
    input wire  order_side_now,
    input wire [`BW_TICK_W-1:0] order_tick_now,
    output wire [15:0] orders_live,
    output wire [LIVE_W-1:0] orders_live_count,
    input wire [`BW_HANDLE_W-1:0] place_handle,
    output wire  place_totals,
    output wire [`BW_HANDLE_W-1:0] prev_handle,
    output wire [`BW_HANDLE_W-1:0] prev_link,
    output wire  prev_link_valid,
    output wire  prev_we,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the quantity field is read here
    input wire [`BW_LVL_ENTRY_W-1:0] probe_side_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire  probe_side_found,
    output wire [`BW_QTY_W-1:0] qty_displayed,
    output wire [`BW_HANDLE_W-1:0] qty_handle,
    output wire [`BW_QTY_W-1:0] qty_remaining,
    output wire  qty_we,
    output wire [2:0] queue_created,
    output wire [2:0] queue_created_stash,
    output wire [2:0] queue_removed,
    output wire [2:0] queue_removed_stash,
    input wire [`BW_REASON_W-1:0] reject_reason,
    input wire  rem_alone,
    input wire [`BW_QTY_W-1:0] rem_amount,
    input wire  rem_complete,
    input wire  rem_empty,
    input wire  rem_in_band,
    input wire [`BW_LVL_ENTRY_W-1:0] rem_level_next,
    input wire  rem_prev_ok,
    input wire  rem_prev_valid,
    input wire [`BW_QTY_W-1:0] rem_remaining_next,
    output wire  remove_to_cache,
    output wire  remove_totals,
    output wire  remove_writes_links,
    output wire  static_write,
    output wire  unlink_fire,
    input wire  unlinked,
    output wire [   `BW_EPOCH_W-1:0] ver_epoch,
    input wire [   `BW_INSTR_W-1:0] ver_instrument,
    output wire [`BW_BOOK_VER_W-1:0] ver_version,
    input wire  walk_any
);

  localparam [`BW_SUM_W-`BW_QTY_W-1:0] SUM_PAD = {(`BW_SUM_W - `BW_QTY_W) {1'b0}};

  wire add_ok;
  wire [1:0] bitmap_room_two;
  wire bitmap_set_push;
  wire [1:0] bitmap_side_ready;
  wire bitmap_write_push;
  wire epoch_match;
  wire [`BW_EPOCH_W-1:0] epoch_now;
  wire free_give;
  wire free_ready;
  wire free_take;
  wire level_write_push;
  wire level_write_ready;
  wire [`BW_MSG_W-1:0] msg_data;
  wire msg_queue_ready;
  wire msg_valid;
  wire [`BW_COMMIT_W-1:0] notice_data;
  wire notice_valid;
  wire places_level;
  wire remove_ok;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  wire free_available;
  wire [2:0] level_write_count;
  assign level_write_more = level_write_count > 3'd1;
  wire remove_level_empty;
  /* verilator lint_on UNUSEDSIGNAL */

  // Free list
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

  // Commit decision and store writes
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
  bw_ost_msg u_msg (
      .op             (op),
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

  // Find the class of the level an op places or removes, and the price flag of a removal
  wire op_io = (op[`BW_OP_CLASS] == `BW_CLASS_IO);
  wire order_io = (order_class_now == `BW_CLASS_IO);
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the sibling flag is read here
  wire [7:0] op_flags = op[`BW_OP_FLAGS];
  /* verilator lint_on UNUSEDSIGNAL */
  wire alone_price = !op_flags[`BW_WALK_SIBLING];

  assign level_push_valid = level_write_push;
  wire level_push_create = places_level && add_new_level;
  assign level_push_entry = add_ok || mod_move_ok ? add_level_entry : rem_level_next;

  // Level and bitmap write queues, so a commit does not wait for a port that a
  // walker holds
  bw_ost_writes u_writes (
      .clk(clk),
      .rst_n(rst_n),
      .level_push(level_write_push),
      .level_push_ready(level_write_ready),
      .level_push_create(level_push_create),
      .level_push_price(places_level ? add_new_price : alone_price),
      .level_push_location(places_level ? add_level_location : order_level_location),
      .level_push_entry(level_push_entry),
      .level_push_found(places_level ? probe_side_found : 1'b1),
      .level_push_qty        (places_level ? probe_side_entry[`BW_LVL_QTY] : {SUM_PAD, order_remaining_now}),
      .level_valid(level_write_valid),
      .level_pop(level_write_pop),
      .level_create(level_write_create),
      .level_price(level_write_price),
      .level_location(level_write_location),
      .level_entry(level_write_entry),
      .level_found(level_write_found),
      .level_qty(level_write_qty),
      .bitmap_push(bitmap_write_push),
      .bitmap_push_set(bitmap_set_push),
      .bitmap_push_side(bitmap_set_push ? op_side : order_side_now),
      .bitmap_push_io(bitmap_set_push ? op_io : order_io),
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
      .bmp_req_io(bmp_req_io),
      .bmp_req_tick(bmp_req_tick),
      .queue_removed(queue_removed),
      .queue_removed_stash(queue_removed_stash),
      .queue_created(queue_created),
      .queue_created_stash(queue_created_stash),
      .level_count(level_write_count)
  );

  wire book_changed = commit_fire && (add_ok || remove_ok || mod_ok);
  wire phase_changed = commit_fire && ((op_code == `BW_OP_UNCROSS) || (op_code == `BW_OP_STATE));

  // Book version and phase epoch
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
