// Order store op intake and decisions

`include "bw_defs.vh"

module bw_ost_decide #(
    parameter integer NUM_ORDERS = 32768,
    parameter integer LIVE_W = 16
) (
    input  wire                       clk,
    input  wire                       rst_n,
    output wire                       add_accept,
    output wire                       add_in_band,
    output wire [`BW_LVL_ENTRY_W-1:0] add_level_entry,
    output wire [  `BW_LVL_LOC_W-1:0] add_level_location,
    output wire                       add_new_level,
    output wire                       add_new_price,
    output wire                       add_owes,
    output wire [   `BW_REASON_W-1:0] add_reason,
    output wire [   `BW_HANDLE_W-1:0] add_tail,
    output wire                       add_tail_valid,
    output wire [`BW_AGG_ENTRY_W-1:0] add_totals_next,
    input  wire                       bitmap_write_valid,
    input  wire                       cache_busy_next,
    input  wire                       cache_flushing,
    input  wire                       commit_fire,
    output wire                       commit_state,
    input  wire [   `BW_HANDLE_W-1:0] free_handle,
    output wire                       in_issue,
    input  wire                       inserts_settled,
    output wire                       issue_first,
    output wire                       issue_go,
    output wire [   `BW_HANDLE_W-1:0] key_handle,
    input  wire                       level_write_valid,
    input  wire                       link_pending,
    output wire                       mod_clears,
    output wire                       mod_keep,
    output wire                       mod_keep_ok,
    output wire                       mod_move_ok,
    output wire                       mod_ok,
    output wire [   `BW_REASON_W-1:0] mod_reason,
    output wire                       mod_same_level,
    output wire                       new_level_probe,
    output wire                       new_level_read,
    output wire                       new_totals_read,
    input  wire                       oid_from_insert,
    input  wire                       oid_loc_valid,
    output wire [                1:0] oid_req_cmd,
    output wire [     `BW_COID_W-1:0] oid_req_coid,
    output wire [   `BW_HANDLE_W-1:0] oid_req_handle,
    output wire [  `BW_OID_LOC_W-1:0] oid_req_location,
    input  wire                       oid_req_ready,
    output wire                       oid_req_reserve,
    output wire [  `BW_SESSION_W-1:0] oid_req_session,
    output wire                       oid_req_valid,
    input  wire                       oid_rsp_found,
    input  wire                       oid_rsp_full,
    input  wire [   `BW_HANDLE_W-1:0] oid_rsp_handle,
    input  wire [  `BW_OID_LOC_W-1:0] oid_rsp_location,
    input  wire                       oid_rsp_valid,
    output wire [   `BW_OPCODE_W-1:0] op_code,
    output wire [    `BW_CLASS_W-1:0] op_class,
    output wire [     `BW_COID_W-1:0] op_coid,
    output wire [      `BW_QTY_W-1:0] op_disp,
    output wire [    `BW_EPOCH_W-1:0] op_epoch,
    output wire [   `BW_HANDLE_W-1:0] op_handle,
    output wire [    `BW_INSTR_W-1:0] op_instr,
    output wire                       op_is_add,
    output wire                       op_is_cancel,
    output wire                       op_is_indicative,
    output wire                       op_is_modify,
    output wire                       op_is_notice,
    output wire                       op_is_remove,
    output wire                       op_is_sync,
    output wire                       op_otype,
    output wire [    `BW_PLACE_W-1:0] op_place,
    output wire                       op_places,
    output wire [    `BW_PRICE_W-1:0] op_price,
    output wire [      `BW_QTY_W-1:0] op_qty,
    output wire [       `BW_OP_W-1:0] op,
    output wire                       level_ahead_read,
    output wire [  `BW_LVL_LOC_W-1:0] op_level_location,
    output wire [  `BW_SESSION_W-1:0] op_session,
    output wire                       op_side,
    output wire [     `BW_TICK_W-1:0] op_tick,
    input  wire [`BW_AGG_ENTRY_W-1:0] op_totals_entry,
    input  wire                       op_totals_hit,
    input  wire [    `BW_INSTR_W-1:0] order_instr_now,
    input  wire                       order_level_cached,
    input  wire                       order_level_victim,
    input  wire [`BW_LVL_ENTRY_W-1:0] order_level_entry,
    input  wire [  `BW_LVL_LOC_W-1:0] order_level_location,
    input  wire [   `BW_HANDLE_W-1:0] order_next_now,
    input  wire                       order_next_valid_now,
    input  wire [  `BW_OID_LOC_W-1:0] order_oid_location,
    input  wire                       order_otype_now,
    input  wire [    `BW_PLACE_W-1:0] order_place_now,
    input  wire [   `BW_HANDLE_W-1:0] order_prev_now,
    input  wire                       order_prev_valid_now,
    input  wire [    `BW_PRICE_W-1:0] order_price_now,
    input  wire [    `BW_CLASS_W-1:0] order_class_now,
    output wire                       order_read,
    input  wire [      `BW_QTY_W-1:0] order_remaining_now,
    input  wire                       order_side_now,
    input  wire [     `BW_TICK_W-1:0] order_tick_now,
    input  wire [`BW_AGG_ENTRY_W-1:0] order_totals_entry,
    input  wire                       order_totals_hit,
    input  wire [         LIVE_W-1:0] orders_live_count,
    output wire [    `BW_INSTR_W-1:0] pending_instr,
    output wire [  `BW_LVL_LOC_W-1:0] pending_location,
    output wire                       pending_side,
    output wire [   `BW_HANDLE_W-1:0] place_handle,
    output wire                       prev_read,
    input  wire                       prev_busy,
    input  wire [`BW_LVL_ENTRY_W-1:0] probe_buy_entry,
    input  wire                       probe_buy_found,
    input  wire [  `BW_LVL_LOC_W-1:0] probe_buy_location,
    output wire                       probe_first,
    input  wire [  `BW_LVL_LOC_W-1:0] probe_free_location,
    input  wire                       probe_free_valid,
    input  wire [`BW_LVL_ENTRY_W-1:0] probe_sell_entry,
    input  wire                       probe_sell_found,
    input  wire [  `BW_LVL_LOC_W-1:0] probe_sell_location,
    input  wire [`BW_LVL_ENTRY_W-1:0] probe_buy_io_entry,
    input  wire                       probe_buy_io_found,
    input  wire [  `BW_LVL_LOC_W-1:0] probe_buy_io_location,
    input  wire [`BW_LVL_ENTRY_W-1:0] probe_sell_io_entry,
    input  wire                       probe_sell_io_found,
    input  wire [  `BW_LVL_LOC_W-1:0] probe_sell_io_location,
    input  wire                       probe_room,
    output reg  [`BW_LVL_ENTRY_W-1:0] probe_side_entry,
    output reg                        probe_side_found,
    output wire [   `BW_HANDLE_W-1:0] read_handle_now,
    output wire [   `BW_REASON_W-1:0] reject_reason,
    output wire                       rem_alone,
    output wire [      `BW_QTY_W-1:0] rem_amount,
    output wire                       rem_complete,
    output wire                       rem_empty,
    output wire                       rem_in_band,
    output wire [`BW_LVL_ENTRY_W-1:0] rem_level_next,
    output wire                       rem_prev_ok,
    output wire                       rem_prev_valid,
    output wire [      `BW_QTY_W-1:0] rem_remaining_next,
    output wire [`BW_AGG_ENTRY_W-1:0] rem_totals_next,
    input  wire                       remove_writes_links,
    input  wire [       `BW_OP_W-1:0] s_op_data,
    output wire                       s_op_ready,
    input  wire                       s_op_valid,
    output wire                       seq_busy,
    input  wire                       unlink_fire,
    output wire                       unlinked,
    input  wire                       walk_any,
    output wire [    `BW_INSTR_W-1:0] want_instr,
    output wire [  `BW_LVL_LOC_W-1:0] want_location,
    output wire                       want_side
);

  localparam [LIVE_W-1:0] ALL_ORDERS = NUM_ORDERS[LIVE_W-1:0];
  localparam [`BW_SUM_W-`BW_QTY_W-1:0] SUM_PAD = {(`BW_SUM_W - `BW_QTY_W) {1'b0}};

  wire in_read;
  wire key_found_now;
  wire key_full_now;
  wire lookup_found;
  wire lookup_full;
  wire [`BW_HANDLE_W-1:0] lookup_handle;
  wire [`BW_OID_LOC_W-1:0] lookup_location;
  wire lookup_take;
  wire lookup_valid;
  wire mod_chain;
  wire mod_change_now;
  wire [`BW_QTY_W-1:0] mod_diff;
  wire mod_from_probe;
  wire mod_keeps;
  wire [`BW_LVL_ENTRY_W-1:0] mod_level;
  wire mod_same_level_now;
  wire [`BW_OP_W-1:0] next_op;
  wire next_ready;
  wire next_valid;
  wire oid_from_delete;
  wire oid_pending;
  wire oid_write_ready;
  wire prev_known;
  wire [`BW_HANDLE_W-1:0] rem_head;
  wire seq_load;
  wire [`BW_OID_LOC_W-1:0] want_delete_location;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  wire lookup_push;
  wire lookup_room;
  wire writes_drained;
  /* verilator lint_on UNUSEDSIGNAL */

  // Current op

  reg [`BW_OP_W-1:0] op_reg;

  always @(posedge clk) begin
    if (seq_load) op_reg <= next_op;
  end

  assign op = op_reg;

  assign op_code = op_reg[`BW_OP_CODE];
  assign op_instr = op_reg[`BW_OP_INSTR];
  assign op_session = op_reg[`BW_OP_SESSION];
  assign op_side = op_reg[`BW_OP_SIDE];
  assign op_otype = op_reg[`BW_OP_OTYPE];
  assign op_place = op_reg[`BW_OP_PLACE];
  assign op_tick = op_reg[`BW_OP_TICK];
  assign op_coid = op_reg[`BW_OP_COID];
  assign op_class = op_reg[`BW_OP_CLASS];
  assign op_price = op_reg[`BW_OP_PRICE];
  assign op_qty = op_reg[`BW_OP_QTY];
  assign op_disp = op_reg[`BW_OP_DISP];
  assign op_handle = op_reg[`BW_OP_HANDLE];
  wire [`BW_QTY_W-1:0] op_fill_qty = op_reg[`BW_OP_FILL_QTY];
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the export and sibling flags are read here; the message copies the rest
  wire [7:0] op_flags = op_reg[`BW_OP_FLAGS];
  /* verilator lint_on UNUSEDSIGNAL */
  assign op_epoch = op_reg[`BW_OP_EPOCH];
  /* verilator lint_off UNUSEDSIGNAL */
  // A walker op carries its level's location and read-ahead flag here
  wire [63:0] op_aux = op_reg[`BW_OP_AUX];
  /* verilator lint_on UNUSEDSIGNAL */
  assign op_level_location = op_aux[`BW_AUX_LEVEL_LOC];

  assign op_is_add = (op_code == `BW_OP_ADD);
  assign op_is_cancel = (op_code == `BW_OP_CANCEL);
  assign op_is_modify = (op_code == `BW_OP_MODIFY);
  wire op_is_fill = (op_code == `BW_OP_FILL);
  wire op_is_purge = (op_code == `BW_OP_PURGE);
  wire op_is_export = (op_code == `BW_OP_EXPORT);
  assign op_is_indicative = (op_code == `BW_OP_INDICATIVE);
  wire op_is_peek = op_is_export && op_flags[`BW_EXPORT_FIRST];
  wire op_is_free = op_is_purge || (op_is_export && !op_flags[`BW_EXPORT_FIRST]);
  wire op_by_handle = op_is_fill || op_is_purge || op_is_export;
  assign op_is_remove = op_is_cancel || op_is_fill || op_is_free;
  wire op_is_fill_like = op_is_fill || op_is_free;
  assign op_is_sync = op_is_indicative && op_flags[`BW_IND_SYNC];

  // A walker op that removes quantity may take its level's read ahead as its order is read
  assign level_ahead_read = in_read && op_is_fill_like && op_aux[`BW_AUX_LEVEL_AHEAD];
  // An indicative sync op flushes and drains like a notice op, so the tables match the book as it commits
  assign op_is_notice = op_is_sync || (op_code == `BW_OP_UNCROSS) || (op_code == `BW_OP_STATE) ||
      (op_code == `BW_OP_AUCTION) || (op_code == `BW_OP_EXTENSION) ||
      (op_code == `BW_OP_FENCE) || (op_code == `BW_OP_DONE);
  wire op_is_simple = !op_is_add && !op_is_modify && !op_by_handle && !op_is_cancel;
  assign op_places = op_is_add || op_is_modify;

  // A modify rewrites its own order, an add takes a free handle
  assign place_handle = op_is_modify ? key_handle : free_handle;

  // Op queue and order-ID lookups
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

  // Select the probe results of the op's own level and of the other class's level at its price
  wire op_io = (op_class == `BW_CLASS_IO);
  reg [`BW_LVL_LOC_W-1:0] probe_side_location;
  reg probe_sibling_found;
  wire [1:0] op_plane = {op_io, op_side};

  always @(*) begin
    case (op_plane)
      2'b01: begin
        probe_side_found    = probe_sell_found;
        probe_side_entry    = probe_sell_entry;
        probe_side_location = probe_sell_location;
        probe_sibling_found = probe_sell_io_found;
      end
      2'b10: begin
        probe_side_found    = probe_buy_io_found;
        probe_side_entry    = probe_buy_io_entry;
        probe_side_location = probe_buy_io_location;
        probe_sibling_found = probe_buy_found;
      end
      2'b11: begin
        probe_side_found    = probe_sell_io_found;
        probe_side_entry    = probe_sell_io_entry;
        probe_side_location = probe_sell_io_location;
        probe_sibling_found = probe_sell_found;
      end
      default: begin
        probe_side_found    = probe_buy_found;
        probe_side_entry    = probe_buy_entry;
        probe_side_location = probe_buy_location;
        probe_sibling_found = probe_buy_io_found;
      end
    endcase
  end

  // Add, and the placing half of a modify that moves its order
  bw_ost_add u_add (
      .instr         (op_instr),
      .side          (op_side),
      .otype         (op_otype),
      .place         (op_place),
      .tick          (op_tick),
      .io            (op_io),
      .qty           (op_qty),
      .handle        (place_handle),
      .key_found     (key_found_now && !op_is_modify),
      .key_full      (key_full_now && !op_is_modify),
      .store_full    ((orders_live_count == ALL_ORDERS) && !op_is_modify),
      .found         (probe_side_found),
      .found_location(probe_side_location),
      .found_entry   (mod_chain ? mod_level : probe_side_entry),
      .sibling       (probe_sibling_found),
      .room          (probe_room),
      .free_valid    (probe_free_valid),
      .free_location (probe_free_location),
      .totals        (op_totals_entry),
      .reason        (add_reason),
      .owed          (add_owes),
      .in_band       (add_in_band),
      .new_level     (add_new_level),
      .new_price     (add_new_price),
      .level_location(add_level_location),
      .level_entry   (add_level_entry),
      .tail_valid    (add_tail_valid),
      .tail          (add_tail),
      .totals_next   (add_totals_next)
  );

  assign add_accept = (add_reason == `BW_RSN_NONE);

  // Cancel, fill, purge, export and the unlinking half of a modify: remove
  // quantity from the order and its queue. A fill that completes an order alone
  // on its level removes the level, so the old entry is not read and a one-order
  // entry of the same key stands in.
  wire alone_in_band = (order_otype_now != `BW_OTYPE_MARKET) && (order_place_now == `BW_PLACE_IN_BAND);
  wire alone_complete = !op_is_fill || (order_remaining_now == op_fill_qty);
  wire alone_cached = order_level_cached;
  // A level waiting in the victim buffer is read instead, so that its removal follows
  // the write-back
  assign rem_alone = op_is_fill_like && alone_in_band && alone_complete && prev_known &&
      !order_prev_valid_now && !order_next_valid_now && !alone_cached && !order_level_victim;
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
    alone_level[`BW_LVL_IO] = (order_class_now == `BW_CLASS_IO);
  end

  wire [`BW_LVL_ENTRY_W-1:0] rem_level = rem_alone ? alone_level : (mod_from_probe ? probe_side_entry : order_level_entry);

  bw_ost_remove u_remove (
      .is_fill       (op_is_fill || mod_keeps),
      .fill_qty      (op_is_modify ? mod_diff : op_fill_qty),
      .otype         (order_otype_now),
      .place         (order_place_now),
      .io            (order_class_now == `BW_CLASS_IO),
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
      .op_class       (op_class),
      .op_price       (op_price),
      .op_qty         (op_qty),
      .op_tick        (op_tick),
      .reject_reason  (reject_reason),
      .add_reason     (add_reason),
      .add_in_band    (add_in_band),
      .in_read        (in_read),
      .order_side     (order_side_now),
      .order_otype    (order_otype_now),
      .order_class    (order_class_now),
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
      .prev_busy           (prev_busy),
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

endmodule
