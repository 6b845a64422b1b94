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

    // First level of a side whose walker waits for the other side
    input wire                     ahead_hint_valid,
    input wire                     ahead_hint_side,
    input wire [  `BW_INSTR_W-1:0] ahead_hint_instrument,
    input wire [   `BW_TICK_W-1:0] ahead_hint_tick,
    input wire                     ahead_hint_io,
    input wire [`BW_LVL_LOC_W-1:0] ahead_hint_location,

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
    output wire                       lvl_req_wanted,
    output wire                       lvl_req_urgent,
    input  wire                       lvl_req_ready,
    output wire [                1:0] lvl_req_cmd,
    output wire [    `BW_INSTR_W-1:0] lvl_req_instrument,
    output wire [     `BW_TICK_W-1:0] lvl_req_tick,
    output wire [  `BW_LVL_LOC_W-1:0] lvl_req_location,
    output wire [`BW_LVL_ENTRY_W-1:0] lvl_req_entry,
    output wire                       lvl_req_create,
    output wire                       lvl_req_price,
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

    // Bitmap
    output wire                   bmp_req_valid,
    input  wire                   bmp_req_ready,
    output wire                   bmp_req_set,
    output wire [`BW_INSTR_W-1:0] bmp_req_instrument,
    output wire                   bmp_req_side,
    output wire                   bmp_req_io,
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
    output wire [ `BW_CLASS_W-1:0] walk_buy_rsp_class,
    input  wire                    walk_sell_req_valid,
    output wire                    walk_sell_req_ready,
    input  wire [`BW_HANDLE_W-1:0] walk_sell_req_handle,
    output wire                    walk_sell_rsp_valid,
    output wire                    walk_sell_rsp_next_valid,
    output wire [`BW_HANDLE_W-1:0] walk_sell_rsp_next,
    output wire [   `BW_QTY_W-1:0] walk_sell_rsp_qty,
    output wire [   `BW_QTY_W-1:0] walk_sell_rsp_disp,
    output wire [ `BW_PRICE_W-1:0] walk_sell_rsp_price,
    output wire [ `BW_CLASS_W-1:0] walk_sell_rsp_class,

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
    output wire                   lvl_change_io,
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

  // Nets between the store, the caches and the control
  wire add_in_band;
  wire [`BW_LVL_LOC_W-1:0] add_level_location;
  wire [`BW_AGG_ENTRY_W-1:0] add_totals_next;
  wire cache_busy_next;
  wire cache_flushing;
  wire in_issue;
  wire issue_first;
  wire issue_go;
  wire level_write_create;
  wire level_push_valid;
  wire [`BW_LVL_ENTRY_W-1:0] level_push_entry;
  wire level_write_price;
  wire [`BW_LVL_ENTRY_W-1:0] level_write_entry;
  wire level_write_found;
  wire [`BW_LVL_LOC_W-1:0] level_write_location;
  wire level_write_pop;
  wire [`BW_SUM_W-1:0] level_write_qty;
  wire level_write_valid;
  wire level_write_more;
  wire link_done;
  wire [`BW_HANDLE_W-1:0] link_handle;
  wire [`BW_HANDLE_W-1:0] link_next;
  wire link_pending;
  wire new_level_probe;
  wire new_level_read;
  wire new_totals_read;
  wire [`BW_HANDLE_W-1:0] next_handle;
  wire [`BW_HANDLE_W-1:0] next_link;
  wire next_link_valid;
  wire next_we;
  wire [`BW_CLASS_W-1:0] op_class;
  wire [`BW_COID_W-1:0] op_coid;
  wire [`BW_INSTR_W-1:0] op_instr;
  wire op_is_notice;
  wire op_is_record;
  wire op_otype;
  wire [`BW_PLACE_W-1:0] op_place;
  wire op_places;
  wire [`BW_PRICE_W-1:0] op_price;
  wire [`BW_SESSION_W-1:0] op_session;
  wire op_side;
  wire [`BW_TICK_W-1:0] op_tick;
  wire [`BW_AGG_ENTRY_W-1:0] op_totals_entry;
  wire op_totals_hit;
  wire [`BW_COID_W-1:0] order_coid_now;
  wire [`BW_QTY_W-1:0] order_disp;
  wire [`BW_INSTR_W-1:0] order_instr_now;
  wire order_level_cached;
  wire order_level_victim;
  wire [`BW_LVL_ENTRY_W-1:0] order_level_entry;
  wire [`BW_LVL_LOC_W-1:0] order_level_location;
  wire [`BW_HANDLE_W-1:0] order_next_now;
  wire order_next_valid_now;
  wire [`BW_OID_LOC_W-1:0] order_oid_location;
  wire order_otype_now;
  wire [`BW_PLACE_W-1:0] order_place_now;
  wire [`BW_HANDLE_W-1:0] order_prev_now;
  wire order_prev_valid_now;
  wire [`BW_PRICE_W-1:0] order_price_now;
  wire [`BW_CLASS_W-1:0] order_class_now;
  wire order_read;
  wire [`BW_QTY_W-1:0] order_remaining_now;
  wire [`BW_SESSION_W-1:0] order_session_now;
  wire order_side_now;
  wire [`BW_TICK_W-1:0] order_tick_now;
  wire [`BW_AGG_ENTRY_W-1:0] order_totals_entry;
  wire order_totals_hit;
  wire [`BW_INSTR_W-1:0] pending_instr;
  wire [`BW_LVL_LOC_W-1:0] pending_location;
  wire pending_side;
  wire [`BW_HANDLE_W-1:0] place_handle;
  wire place_totals;
  wire [`BW_HANDLE_W-1:0] prev_handle;
  wire [`BW_HANDLE_W-1:0] prev_link;
  wire prev_link_valid;
  wire prev_read;
  wire prev_we;
  wire prev_busy;
  wire [`BW_LVL_ENTRY_W-1:0] probe_buy_entry;
  wire probe_buy_found;
  wire [`BW_LVL_LOC_W-1:0] probe_buy_location;
  wire probe_first;
  wire [`BW_LVL_LOC_W-1:0] probe_free_location;
  wire probe_free_valid;
  wire [`BW_LVL_ENTRY_W-1:0] probe_sell_entry;
  wire probe_sell_found;
  wire [`BW_LVL_LOC_W-1:0] probe_sell_location;
  wire [`BW_LVL_ENTRY_W-1:0] probe_buy_io_entry;
  wire probe_buy_io_found;
  wire [`BW_LVL_LOC_W-1:0] probe_buy_io_location;
  wire [`BW_LVL_ENTRY_W-1:0] probe_sell_io_entry;
  wire probe_sell_io_found;
  wire [`BW_LVL_LOC_W-1:0] probe_sell_io_location;
  wire probe_room;
  wire [`BW_QTY_W-1:0] qty_displayed;
  wire [`BW_HANDLE_W-1:0] qty_handle;
  wire [`BW_QTY_W-1:0] qty_remaining;
  wire qty_we;
  wire [2:0] queue_created;
  wire [2:0] queue_created_stash;
  wire [2:0] queue_removed;
  wire [2:0] queue_removed_stash;
  wire [`BW_HANDLE_W-1:0] read_handle_now;
  wire [`BW_LVL_ENTRY_W-1:0] rem_level_next;
  wire [`BW_AGG_ENTRY_W-1:0] rem_totals_next;
  wire remove_to_cache;
  wire remove_totals;
  wire seq_busy;
  wire static_write;
  wire unlinked;
  wire walk_any;
  wire [`BW_INSTR_W-1:0] want_instr;
  wire [`BW_LVL_LOC_W-1:0] want_location;
  wire want_side;
  wire level_ahead_read;
  wire [`BW_LVL_LOC_W-1:0] op_level_location;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  wire level_waiting;
  /* verilator lint_on UNUSEDSIGNAL */

  // Read the level of a walker op ahead from the cycle it is presented, while the ops
  // before it run
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] arriving_aux = s_op_data[`BW_OP_AUX];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`BW_OPCODE_W-1:0] arriving_code = s_op_data[`BW_OP_CODE];
  wire arriving_walk = (arriving_code == `BW_OP_FILL) || (arriving_code == `BW_OP_PURGE) ||
      (arriving_code == `BW_OP_EXPORT);
  wire ahead_request = s_op_valid && arriving_walk && arriving_aux[`BW_AUX_LEVEL_AHEAD];

  // Order store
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
      .walk_buy_rsp_class      (walk_buy_rsp_class),
      .walk_sell_req_valid     (walk_sell_req_valid),
      .walk_sell_req_ready     (walk_sell_req_ready),
      .walk_sell_req_handle    (walk_sell_req_handle),
      .walk_sell_rsp_valid     (walk_sell_rsp_valid),
      .walk_sell_rsp_next_valid(walk_sell_rsp_next_valid),
      .walk_sell_rsp_next      (walk_sell_rsp_next),
      .walk_sell_rsp_qty       (walk_sell_rsp_qty),
      .walk_sell_rsp_disp      (walk_sell_rsp_disp),
      .walk_sell_rsp_price     (walk_sell_rsp_price),
      .walk_sell_rsp_class     (walk_sell_rsp_class),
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
      .order_class             (order_class_now),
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
      .add_class               (op_class),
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
      .prev_busy               (prev_busy),
      .tail_link_valid         (link_pending),
      .tail_link_done          (link_done),
      .tail_link_handle        (link_handle),
      .tail_link_next          (link_next),
      .oid_loc_valid           (oid_loc_valid),
      .oid_loc_ready           (oid_loc_ready),
      .oid_loc_handle          (oid_loc_handle),
      .oid_loc_location        (oid_loc_location)
  );

  // Caches and the level and totals ports
  bw_ost_cache u_cache (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .op_instr                (op_instr),
      .op_tick                 (op_tick),
      .op_side                 (op_side),
      .ahead_request           (ahead_request),
      .ahead_side              (s_op_data[`BW_OP_SIDE]),
      .ahead_instr             (s_op_data[`BW_OP_INSTR]),
      .ahead_tick              (arriving_aux[`BW_AUX_LEVEL_TICK]),
      .ahead_io                (arriving_aux[`BW_AUX_LEVEL_IO]),
      .ahead_location          (arriving_aux[`BW_AUX_LEVEL_LOC]),
      .ahead_read              (level_ahead_read),
      .ahead_read_location     (op_level_location),
      .hint_valid              (ahead_hint_valid),
      .hint_side               (ahead_hint_side),
      .hint_instr              (ahead_hint_instrument),
      .hint_tick               (ahead_hint_tick),
      .hint_io                 (ahead_hint_io),
      .hint_location           (ahead_hint_location),
      .in_issue                (in_issue),
      .flush_all               (op_is_notice),
      .flush_price             (probe_first),
      .flushing                (cache_flushing),
      .idle                    (!seq_busy),
      .drop_all                (issue_go && op_is_notice),
      .drop_price              (issue_first && op_places && add_in_band),
      .order_side              (order_side_now),
      .order_instr             (order_instr_now),
      .order_level_location    (order_level_location),
      .order_level_cached      (order_level_cached),
      .order_level_victim      (order_level_victim),
      .order_level_entry       (order_level_entry),
      .order_totals_hit        (order_totals_hit),
      .order_totals_entry      (order_totals_entry),
      .op_totals_hit           (op_totals_hit),
      .op_totals_entry         (op_totals_entry),
      .probe_buy_found         (probe_buy_found),
      .probe_buy_location      (probe_buy_location),
      .probe_buy_entry         (probe_buy_entry),
      .probe_sell_found        (probe_sell_found),
      .probe_sell_location     (probe_sell_location),
      .probe_sell_entry        (probe_sell_entry),
      .probe_buy_io_found      (probe_buy_io_found),
      .probe_buy_io_location   (probe_buy_io_location),
      .probe_buy_io_entry      (probe_buy_io_entry),
      .probe_sell_io_found     (probe_sell_io_found),
      .probe_sell_io_location  (probe_sell_io_location),
      .probe_sell_io_entry     (probe_sell_io_entry),
      .probe_room              (probe_room),
      .probe_free_valid        (probe_free_valid),
      .probe_free_location     (probe_free_location),
      .new_level_read          (new_level_read),
      .new_level_probe         (new_level_probe),
      .new_totals_read         (new_totals_read),
      .read_location           (want_location),
      .totals_side             (want_side),
      .totals_instr            (want_instr),
      .pending_side            (pending_side),
      .pending_instr           (pending_instr),
      .pending_location        (pending_location),
      .busy_next               (cache_busy_next),
      .level_waiting           (level_waiting),
      .level_update            (remove_to_cache),
      .level_update_entry      (rem_level_next),
      .totals_remove           (remove_totals),
      .totals_remove_entry     (rem_totals_next),
      .totals_place            (place_totals),
      .totals_place_entry      (add_totals_next),
      .level_write_valid       (level_write_valid),
      .level_write_more        (level_write_more),
      .level_write_pop         (level_write_pop),
      .level_write_create      (level_write_create),
      .level_push_valid        (level_push_valid),
      .level_push_entry        (level_push_entry),
      .order_tick              (order_tick_now),
      .order_class             (order_class_now),
      .level_write_price       (level_write_price),
      .level_write_location    (level_write_location),
      .level_write_entry       (level_write_entry),
      .level_write_found       (level_write_found),
      .level_write_qty         (level_write_qty),
      .lvl_req_valid           (lvl_req_valid),
      .lvl_req_wanted          (lvl_req_wanted),
      .lvl_req_urgent          (lvl_req_urgent),
      .record_op               (op_is_record),
      .record_read             (order_read && op_is_record),
      .lvl_req_ready           (lvl_req_ready),
      .lvl_req_cmd             (lvl_req_cmd),
      .lvl_req_instrument      (lvl_req_instrument),
      .lvl_req_tick            (lvl_req_tick),
      .lvl_req_location        (lvl_req_location),
      .lvl_req_entry           (lvl_req_entry),
      .lvl_req_create          (lvl_req_create),
      .lvl_req_price           (lvl_req_price),
      .lvl_rsp_valid           (lvl_rsp_valid),
      .lvl_rsp_buy_found       (lvl_rsp_buy_found),
      .lvl_rsp_buy_location    (lvl_rsp_buy_location),
      .lvl_rsp_buy_entry       (lvl_rsp_buy_entry),
      .lvl_rsp_sell_found      (lvl_rsp_sell_found),
      .lvl_rsp_sell_location   (lvl_rsp_sell_location),
      .lvl_rsp_sell_entry      (lvl_rsp_sell_entry),
      .lvl_rsp_buy_io_found    (lvl_rsp_buy_io_found),
      .lvl_rsp_buy_io_location (lvl_rsp_buy_io_location),
      .lvl_rsp_buy_io_entry    (lvl_rsp_buy_io_entry),
      .lvl_rsp_sell_io_found   (lvl_rsp_sell_io_found),
      .lvl_rsp_sell_io_location(lvl_rsp_sell_io_location),
      .lvl_rsp_sell_io_entry   (lvl_rsp_sell_io_entry),
      .lvl_rsp_room            (lvl_rsp_room),
      .lvl_rsp_free_valid      (lvl_rsp_free_valid),
      .lvl_rsp_free_location   (lvl_rsp_free_location),
      .lvl_rsp_read_entry      (lvl_rsp_read_entry),
      .agg_req_valid           (agg_req_valid),
      .agg_req_ready           (agg_req_ready),
      .agg_req_write           (agg_req_write),
      .agg_req_instrument      (agg_req_instrument),
      .agg_req_side            (agg_req_side),
      .agg_req_entry           (agg_req_entry),
      .agg_rsp_valid           (agg_rsp_valid),
      .agg_rsp_entry           (agg_rsp_entry),
      .lvl_change_valid        (lvl_change_valid),
      .lvl_change_instrument   (lvl_change_instrument),
      .lvl_change_side         (lvl_change_side),
      .lvl_change_io           (lvl_change_io),
      .lvl_change_tick         (lvl_change_tick),
      .lvl_change_found        (lvl_change_found),
      .lvl_change_qty          (lvl_change_qty),
      .queue_removed           (queue_removed),
      .queue_removed_stash     (queue_removed_stash),
      .queue_created           (queue_created),
      .queue_created_stash     (queue_created_stash),
      .levels_held_removed     (levels_held_removed),
      .stash_held_removed      (stash_held_removed),
      .levels_held_created     (levels_held_created),
      .stash_held_created      (stash_held_created)
  );

  // Op intake, decisions and commit
  bw_ost_ctrl #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_ORDERS(NUM_ORDERS),
      .ORDER_W(ORDER_W),
      .LIVE_W(LIVE_W)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .add_in_band(add_in_band),
      .add_level_location(add_level_location),
      .add_totals_next(add_totals_next),
      .bmp_req_instrument(bmp_req_instrument),
      .bmp_req_ready(bmp_req_ready),
      .bmp_req_set(bmp_req_set),
      .bmp_req_side(bmp_req_side),
      .bmp_req_io(bmp_req_io),
      .bmp_req_tick(bmp_req_tick),
      .bmp_req_valid(bmp_req_valid),
      .cache_busy_next(cache_busy_next),
      .cache_flushing(cache_flushing),
      .commit_data(commit_data),
      .commit_valid(commit_valid),
      .free_handles(free_handles),
      .in_issue(in_issue),
      .ind_dropped(ind_dropped),
      .ind_dropped_instrument(ind_dropped_instrument),
      .ind_published(ind_published),
      .ind_published_instrument(ind_published_instrument),
      .ind_sync(ind_sync),
      .issue_first(issue_first),
      .issue_go(issue_go),
      .level_write_create(level_write_create),
      .level_push_valid(level_push_valid),
      .level_push_entry(level_push_entry),
      .level_write_price(level_write_price),
      .level_write_entry(level_write_entry),
      .level_write_found(level_write_found),
      .level_write_location(level_write_location),
      .level_write_pop(level_write_pop),
      .level_write_qty(level_write_qty),
      .level_write_valid(level_write_valid),
      .level_write_more(level_write_more),
      .link_done(link_done),
      .link_handle(link_handle),
      .link_next(link_next),
      .link_pending(link_pending),
      .m_msg_data(m_msg_data),
      .m_msg_ready(m_msg_ready),
      .m_msg_valid(m_msg_valid),
      .new_level_probe(new_level_probe),
      .new_level_read(new_level_read),
      .new_totals_read(new_totals_read),
      .next_handle(next_handle),
      .next_link(next_link),
      .next_link_valid(next_link_valid),
      .next_we(next_we),
      .oid_loc_valid(oid_loc_valid),
      .oid_req_cmd(oid_req_cmd),
      .oid_req_coid(oid_req_coid),
      .oid_req_handle(oid_req_handle),
      .oid_req_location(oid_req_location),
      .oid_req_ready(oid_req_ready),
      .oid_req_reserve(oid_req_reserve),
      .oid_req_session(oid_req_session),
      .oid_req_valid(oid_req_valid),
      .oid_rsp_found(oid_rsp_found),
      .oid_rsp_full(oid_rsp_full),
      .oid_rsp_handle(oid_rsp_handle),
      .oid_rsp_location(oid_rsp_location),
      .oid_rsp_valid(oid_rsp_valid),
      .op_class(op_class),
      .op_coid(op_coid),
      .op_instr(op_instr),
      .op_is_notice(op_is_notice),
      .op_is_record(op_is_record),
      .op_otype(op_otype),
      .op_place(op_place),
      .op_places(op_places),
      .level_ahead_read(level_ahead_read),
      .op_level_location(op_level_location),
      .op_price(op_price),
      .op_session(op_session),
      .op_side(op_side),
      .op_tick(op_tick),
      .op_totals_entry(op_totals_entry),
      .op_totals_hit(op_totals_hit),
      .order_coid_now(order_coid_now),
      .order_disp(order_disp),
      .order_instr_now(order_instr_now),
      .order_level_cached(order_level_cached),
      .order_level_victim(order_level_victim),
      .order_level_entry(order_level_entry),
      .order_level_location(order_level_location),
      .order_next_now(order_next_now),
      .order_next_valid_now(order_next_valid_now),
      .order_oid_location(order_oid_location),
      .order_otype_now(order_otype_now),
      .order_place_now(order_place_now),
      .order_prev_now(order_prev_now),
      .order_prev_valid_now(order_prev_valid_now),
      .order_price_now(order_price_now),
      .order_class_now(order_class_now),
      .order_read(order_read),
      .order_remaining_now(order_remaining_now),
      .order_session_now(order_session_now),
      .order_side_now(order_side_now),
      .order_tick_now(order_tick_now),
      .order_totals_entry(order_totals_entry),
      .order_totals_hit(order_totals_hit),
      .orders_live(orders_live),
      .pending_instr(pending_instr),
      .pending_location(pending_location),
      .pending_side(pending_side),
      .place_handle(place_handle),
      .place_totals(place_totals),
      .prev_handle(prev_handle),
      .prev_link(prev_link),
      .prev_link_valid(prev_link_valid),
      .prev_read(prev_read),
      .prev_we(prev_we),
      .prev_busy(prev_busy),
      .probe_buy_entry(probe_buy_entry),
      .probe_buy_found(probe_buy_found),
      .probe_buy_location(probe_buy_location),
      .probe_first(probe_first),
      .probe_free_location(probe_free_location),
      .probe_free_valid(probe_free_valid),
      .probe_sell_entry(probe_sell_entry),
      .probe_sell_found(probe_sell_found),
      .probe_sell_location(probe_sell_location),
      .probe_buy_io_entry(probe_buy_io_entry),
      .probe_buy_io_found(probe_buy_io_found),
      .probe_buy_io_location(probe_buy_io_location),
      .probe_sell_io_entry(probe_sell_io_entry),
      .probe_sell_io_found(probe_sell_io_found),
      .probe_sell_io_location(probe_sell_io_location),
      .probe_room(probe_room),
      .qty_displayed(qty_displayed),
      .qty_handle(qty_handle),
      .qty_remaining(qty_remaining),
      .qty_we(qty_we),
      .queue_created(queue_created),
      .queue_created_stash(queue_created_stash),
      .queue_removed(queue_removed),
      .queue_removed_stash(queue_removed_stash),
      .read_handle_now(read_handle_now),
      .rem_level_next(rem_level_next),
      .rem_totals_next(rem_totals_next),
      .remove_to_cache(remove_to_cache),
      .remove_totals(remove_totals),
      .s_op_data(s_op_data),
      .s_op_ready(s_op_ready),
      .s_op_valid(s_op_valid),
      .seq_busy(seq_busy),
      .static_write(static_write),
      .unlinked(unlinked),
      .ver_epoch(ver_epoch),
      .ver_instrument(ver_instrument),
      .ver_version(ver_version),
      .walk_any(walk_any),
      .want_instr(want_instr),
      .want_location(want_location),
      .want_side(want_side)
  );

endmodule
