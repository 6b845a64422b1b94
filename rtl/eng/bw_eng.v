// Book engine

`include "bw_defs.vh"

module bw_eng #(
    parameter integer NUM_INSTRUMENTS = 128,
    parameter integer NUM_ORDERS      = 32768,
    parameter integer ORDER_W         = 15,
    parameter integer NUM_LEVELS      = 8192,
    parameter integer OID_BUCKETS     = 8192,
    parameter integer OID_BUCKET_W    = 13,
    parameter integer LVL_BUCKETS     = 4096,
    parameter integer LVL_BUCKET_W    = 12
) (
    input  wire clk,
    input  wire rst_n,
    output wire init_done,

    // Record and UNCROSS ops from the phase unit, uncross ops from allocation
    input wire s_rec_valid,
    output wire s_rec_ready,
    input wire [`BW_OP_W-1:0] s_rec_data,
    input wire s_uncross_valid,
    output wire s_uncross_ready,
    input wire [`BW_OP_W-1:0] s_uncross_data,
    input wire end_waiting,
    input wire record_next,
    input wire s_unx_valid,
    output wire s_unx_ready,
    input wire [`BW_OP_W-1:0] s_unx_data,
    input wire ahead_hint_valid,
    input wire ahead_hint_side,
    input wire [`BW_INSTR_W-1:0] ahead_hint_instrument,
    input wire [`BW_TICK_W-1:0] ahead_hint_tick,
    input wire ahead_hint_io,
    input wire [`BW_LVL_LOC_W-1:0] ahead_hint_location,
    input wire uncross_due,
    input wire s_ind_valid,
    output wire s_ind_ready,
    input wire [`BW_OP_W-1:0] s_ind_data,

    // Messages to egress and commit notices
    output wire m_msg_valid,
    input wire m_msg_ready,
    output wire [`BW_MSG_W-1:0] m_msg_data,
    output wire commit_valid,
    output wire [`BW_COMMIT_W-1:0] commit_data,

    // Scan and walker ports of the storage units
    input wire lvl_scan_req_valid,
    input wire lvl_scan_req_low,
    output wire lvl_scan_req_ready,
    input wire [`BW_INSTR_W-1:0] lvl_scan_req_instrument,
    input wire [`BW_TICK_W-1:0] lvl_scan_req_tick,
    output wire lvl_scan_rsp_valid,
    output wire lvl_scan_rsp_buy_found,
    output wire [`BW_SUM_W-1:0] lvl_scan_rsp_buy_qty,
    output wire [`BW_HANDLE_W-1:0] lvl_scan_rsp_buy_head,
    output wire lvl_scan_rsp_sell_found,
    output wire [`BW_SUM_W-1:0] lvl_scan_rsp_sell_qty,
    output wire [`BW_HANDLE_W-1:0] lvl_scan_rsp_sell_head,
    output wire lvl_scan_rsp_buy_io_found,
    output wire [`BW_SUM_W-1:0] lvl_scan_rsp_buy_io_qty,
    output wire lvl_scan_rsp_sell_io_found,
    output wire [`BW_SUM_W-1:0] lvl_scan_rsp_sell_io_qty,
    input wire lvl_walk_buy_req_valid,
    input wire lvl_walk_buy_req_low,
    output wire lvl_walk_buy_req_ready,
    input wire [`BW_INSTR_W-1:0] lvl_walk_buy_req_instrument,
    input wire lvl_walk_buy_req_side,
    input wire [`BW_TICK_W-1:0] lvl_walk_buy_req_tick,
    input wire lvl_walk_buy_req_io,
    output wire lvl_walk_buy_rsp_valid,
    output wire lvl_walk_buy_rsp_found,
    output wire [`BW_LVL_LOC_W-1:0] lvl_walk_buy_rsp_location,
    output wire [`BW_LVL_ENTRY_W-1:0] lvl_walk_buy_rsp_entry,
    output wire lvl_walk_buy_rsp_sibling,
    input wire lvl_walk_sell_req_valid,
    input wire lvl_walk_sell_req_low,
    output wire lvl_walk_sell_req_ready,
    input wire [`BW_INSTR_W-1:0] lvl_walk_sell_req_instrument,
    input wire lvl_walk_sell_req_side,
    input wire [`BW_TICK_W-1:0] lvl_walk_sell_req_tick,
    input wire lvl_walk_sell_req_io,
    output wire lvl_walk_sell_rsp_valid,
    output wire lvl_walk_sell_rsp_found,
    output wire [`BW_LVL_LOC_W-1:0] lvl_walk_sell_rsp_location,
    output wire [`BW_LVL_ENTRY_W-1:0] lvl_walk_sell_rsp_entry,
    output wire lvl_walk_sell_rsp_sibling,
    input wire [`BW_INSTR_W-1:0] bmp_scan_sum_instrument,
    output wire [`BW_BAND_ROWS-1:0] bmp_scan_sum_buy,
    output wire [`BW_BAND_ROWS-1:0] bmp_scan_sum_sell,
    input wire bmp_scan_req_valid,
    input wire bmp_scan_req_low,
    output wire bmp_scan_req_ready,
    input wire [`BW_INSTR_W-1:0] bmp_scan_req_instrument,
    input wire [`BW_ROW_W-1:0] bmp_scan_req_row,
    output wire bmp_scan_rsp_valid,
    output wire [`BW_WORD_BITS-1:0] bmp_scan_rsp_buy_word,
    output wire [`BW_WORD_BITS-1:0] bmp_scan_rsp_sell_word,
    output wire [`BW_BAND_ROWS-1:0] bmp_scan_sum_buy_io,
    output wire [`BW_BAND_ROWS-1:0] bmp_scan_sum_sell_io,
    output wire [`BW_WORD_BITS-1:0] bmp_scan_rsp_buy_io_word,
    output wire [`BW_WORD_BITS-1:0] bmp_scan_rsp_sell_io_word,
    input wire bmp_walk_buy_req_valid,
    output wire bmp_walk_buy_req_ready,
    input wire [`BW_INSTR_W-1:0] bmp_walk_buy_req_instrument,
    input wire bmp_walk_buy_req_side,
    input wire [`BW_TICK_W-1:0] bmp_walk_buy_req_tick,
    input wire bmp_walk_buy_req_down,
    input wire bmp_walk_buy_req_io,
    output wire bmp_walk_buy_rsp_valid,
    output wire bmp_walk_buy_rsp_found,
    output wire [`BW_TICK_W-1:0] bmp_walk_buy_rsp_tick,
    input wire bmp_walk_sell_req_valid,
    output wire bmp_walk_sell_req_ready,
    input wire [`BW_INSTR_W-1:0] bmp_walk_sell_req_instrument,
    input wire bmp_walk_sell_req_side,
    input wire [`BW_TICK_W-1:0] bmp_walk_sell_req_tick,
    input wire bmp_walk_sell_req_down,
    input wire bmp_walk_sell_req_io,
    output wire bmp_walk_sell_rsp_valid,
    output wire bmp_walk_sell_rsp_found,
    output wire [`BW_TICK_W-1:0] bmp_walk_sell_rsp_tick,
    input wire agg_scan_req_valid,
    input wire [`BW_INSTR_W-1:0] agg_scan_req_instrument,
    output wire agg_scan_rsp_valid,
    output wire [`BW_AGG_ENTRY_W-1:0] agg_scan_rsp_buy_entry,
    output wire [`BW_AGG_ENTRY_W-1:0] agg_scan_rsp_sell_entry,
    input wire agg_walk_buy_req_valid,
    output wire agg_walk_buy_req_ready,
    input wire [`BW_INSTR_W-1:0] agg_walk_buy_req_instrument,
    input wire agg_walk_buy_req_side,
    output wire agg_walk_buy_rsp_valid,
    output wire [`BW_AGG_ENTRY_W-1:0] agg_walk_buy_rsp_entry,
    input wire agg_walk_sell_req_valid,
    output wire agg_walk_sell_req_ready,
    input wire [`BW_INSTR_W-1:0] agg_walk_sell_req_instrument,
    input wire agg_walk_sell_req_side,
    output wire agg_walk_sell_rsp_valid,
    output wire [`BW_AGG_ENTRY_W-1:0] agg_walk_sell_rsp_entry,
    input wire ost_walk_buy_req_valid,
    output wire ost_walk_buy_req_ready,
    input wire [`BW_HANDLE_W-1:0] ost_walk_buy_req_handle,
    output wire ost_walk_buy_rsp_valid,
    output wire ost_walk_buy_rsp_next_valid,
    output wire [`BW_HANDLE_W-1:0] ost_walk_buy_rsp_next,
    output wire [`BW_QTY_W-1:0] ost_walk_buy_rsp_qty,
    output wire [`BW_QTY_W-1:0] ost_walk_buy_rsp_disp,
    output wire [`BW_PRICE_W-1:0] ost_walk_buy_rsp_price,
    output wire [`BW_CLASS_W-1:0] ost_walk_buy_rsp_class,
    input wire ost_walk_sell_req_valid,
    output wire ost_walk_sell_req_ready,
    input wire [`BW_HANDLE_W-1:0] ost_walk_sell_req_handle,
    output wire ost_walk_sell_rsp_valid,
    output wire ost_walk_sell_rsp_next_valid,
    output wire [`BW_HANDLE_W-1:0] ost_walk_sell_rsp_next,
    output wire [`BW_QTY_W-1:0] ost_walk_sell_rsp_qty,
    output wire [`BW_QTY_W-1:0] ost_walk_sell_rsp_disp,
    output wire [`BW_PRICE_W-1:0] ost_walk_sell_rsp_price,
    output wire [`BW_CLASS_W-1:0] ost_walk_sell_rsp_class,

    // Book version and phase epoch of one instrument
    input wire [`BW_INSTR_W-1:0] ver_instrument,
    output wire [`BW_BOOK_VER_W-1:0] ver_version,
    output wire [`BW_EPOCH_W-1:0] ver_epoch,

    // Indicative ops that published or were dropped
    output wire ind_published,
    output wire [`BW_INSTR_W-1:0] ind_published_instrument,
    output wire ind_dropped,
    output wire [`BW_INSTR_W-1:0] ind_dropped_instrument,

    // Level writes as the level table takes them
    output wire lvl_change_valid,
    output wire [`BW_INSTR_W-1:0] lvl_change_instrument,
    output wire lvl_change_side,
    output wire lvl_change_io,
    output wire [`BW_TICK_W-1:0] lvl_change_tick,
    output wire lvl_change_found,
    output wire [`BW_SUM_W-1:0] lvl_change_qty,
    output wire ind_sync,

    // Bitmap writes as the bitmap takes them
    output wire bmp_change_valid,
    output wire [`BW_INSTR_W-1:0] bmp_change_instrument,
    output wire bmp_change_side,
    output wire bmp_change_io,
    output wire [`BW_TICK_W-1:0] bmp_change_tick,
    output wire bmp_change_set,

    output wire [15:0] orders_live,
    output wire [15:0] levels_live,
    output wire [ 3:0] oid_stash_used,
    output wire [ 3:0] lvl_stash_used
);

  // Op arbiter to the order store
  wire op_valid;
  wire op_ready;
  wire [`BW_OP_W-1:0] op_data;

  // Order-ID table port
  wire oid_init_done;
  wire oid_req_valid;
  wire oid_req_ready;
  wire [1:0] oid_req_cmd;
  wire [`BW_SESSION_W-1:0] oid_req_session;
  wire [`BW_COID_W-1:0] oid_req_coid;
  wire [`BW_HANDLE_W-1:0] oid_req_handle;
  wire [`BW_OID_LOC_W-1:0] oid_req_location;
  wire oid_req_reserve;
  wire oid_rsp_valid;
  wire oid_rsp_found;
  wire [`BW_HANDLE_W-1:0] oid_rsp_handle;
  wire [`BW_OID_LOC_W-1:0] oid_rsp_location;
  wire oid_rsp_full;
  wire oid_loc_valid;
  wire oid_loc_ready;
  wire [`BW_HANDLE_W-1:0] oid_loc_handle;
  wire [`BW_OID_LOC_W-1:0] oid_loc_location;

  // Level table engine port
  wire lvl_init_done;
  wire lvl_req_valid;
  wire lvl_req_wanted;
  wire lvl_req_urgent;
  wire lvl_req_ready;
  wire [1:0] lvl_req_cmd;
  wire [`BW_INSTR_W-1:0] lvl_req_instrument;
  wire [`BW_TICK_W-1:0] lvl_req_tick;
  wire [`BW_LVL_LOC_W-1:0] lvl_req_location;
  wire [`BW_LVL_ENTRY_W-1:0] lvl_req_entry;
  wire lvl_req_create;
  wire lvl_req_price;
  wire lvl_rsp_valid;
  wire lvl_rsp_buy_found;
  wire [`BW_LVL_LOC_W-1:0] lvl_rsp_buy_location;
  wire [`BW_LVL_ENTRY_W-1:0] lvl_rsp_buy_entry;
  wire lvl_rsp_sell_found;
  wire [`BW_LVL_LOC_W-1:0] lvl_rsp_sell_location;
  wire [`BW_LVL_ENTRY_W-1:0] lvl_rsp_sell_entry;
  wire lvl_rsp_buy_io_found;
  wire [`BW_LVL_LOC_W-1:0] lvl_rsp_buy_io_location;
  wire [`BW_LVL_ENTRY_W-1:0] lvl_rsp_buy_io_entry;
  wire lvl_rsp_sell_io_found;
  wire [`BW_LVL_LOC_W-1:0] lvl_rsp_sell_io_location;
  wire [`BW_LVL_ENTRY_W-1:0] lvl_rsp_sell_io_entry;
  wire lvl_rsp_room;
  wire lvl_rsp_free_valid;
  wire [`BW_LVL_LOC_W-1:0] lvl_rsp_free_location;
  wire [`BW_LVL_ENTRY_W-1:0] lvl_rsp_read_entry;

  // Bitmap engine port
  wire bmp_init_done;
  wire bmp_req_valid;
  wire bmp_req_ready;
  wire bmp_req_set;
  wire [`BW_INSTR_W-1:0] bmp_req_instrument;
  wire bmp_req_side;
  wire bmp_req_io;
  wire [`BW_TICK_W-1:0] bmp_req_tick;

  // Totals engine port
  wire agg_init_done;
  wire agg_req_valid;
  wire agg_req_ready;
  wire agg_req_write;
  wire [`BW_INSTR_W-1:0] agg_req_instrument;
  wire agg_req_side;
  wire [`BW_AGG_ENTRY_W-1:0] agg_req_entry;
  wire agg_rsp_valid;
  wire [`BW_AGG_ENTRY_W-1:0] agg_rsp_entry;

  // Level counts of the table, corrected for changes the store still holds
  wire [15:0] table_levels_live;
  wire [3:0] table_stash_used;
  wire [3:0] levels_held_removed;
  wire [3:0] stash_held_removed;
  wire [2:0] levels_held_created;
  wire [2:0] stash_held_created;

  assign levels_live = table_levels_live - {12'd0, levels_held_removed} + {13'd0, levels_held_created};
  assign lvl_stash_used = table_stash_used - stash_held_removed + {1'd0, stash_held_created};

  // The store needs no clearing pass, so it is left out of init_done
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] free_handles;
  /* verilator lint_on UNUSEDSIGNAL */

  assign init_done = oid_init_done && lvl_init_done && bmp_init_done && agg_init_done;

  assign bmp_change_valid = bmp_req_valid && bmp_req_ready;
  assign bmp_change_instrument = bmp_req_instrument;
  assign bmp_change_side = bmp_req_side;
  assign bmp_change_io = bmp_req_io;
  assign bmp_change_tick = bmp_req_tick;
  assign bmp_change_set = bmp_req_set;

  // Tell the arbiter when an UNCROSS op has committed
  wire uncross_notice = commit_valid && (commit_data[`BW_COMMIT_CODE] == `BW_OP_UNCROSS);

  bw_eng_arb u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .enable(init_done),
      .s_rec_valid(s_rec_valid),
      .s_rec_ready(s_rec_ready),
      .s_rec_data(s_rec_data),
      .s_end_valid(s_uncross_valid),
      .s_end_ready(s_uncross_ready),
      .s_end_data(s_uncross_data),
      .end_waiting(end_waiting),
      .record_next(record_next),
      .s_unx_valid(s_unx_valid),
      .s_unx_ready(s_unx_ready),
      .s_unx_data(s_unx_data),
      .uncross_due(uncross_due),
      .uncross_notice(uncross_notice),
      .s_ind_valid(s_ind_valid),
      .s_ind_ready(s_ind_ready),
      .s_ind_data(s_ind_data),
      .m_op_valid(op_valid),
      .m_op_ready(op_ready),
      .m_op_data(op_data)
  );

  bw_ost #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_ORDERS(NUM_ORDERS),
      .ORDER_W(ORDER_W)
  ) u_ost (
      .clk(clk),
      .rst_n(rst_n),
      .enable(init_done),
      .s_op_valid(op_valid),
      .s_op_ready(op_ready),
      .s_op_data(op_data),
      .ahead_hint_valid(ahead_hint_valid),
      .ahead_hint_side(ahead_hint_side),
      .ahead_hint_instrument(ahead_hint_instrument),
      .ahead_hint_tick(ahead_hint_tick),
      .ahead_hint_io(ahead_hint_io),
      .ahead_hint_location(ahead_hint_location),
      .oid_req_valid(oid_req_valid),
      .oid_req_ready(oid_req_ready),
      .oid_req_cmd(oid_req_cmd),
      .oid_req_session(oid_req_session),
      .oid_req_coid(oid_req_coid),
      .oid_req_handle(oid_req_handle),
      .oid_req_location(oid_req_location),
      .oid_req_reserve(oid_req_reserve),
      .oid_rsp_valid(oid_rsp_valid),
      .oid_rsp_found(oid_rsp_found),
      .oid_rsp_handle(oid_rsp_handle),
      .oid_rsp_location(oid_rsp_location),
      .oid_rsp_full(oid_rsp_full),
      .oid_loc_valid(oid_loc_valid),
      .oid_loc_ready(oid_loc_ready),
      .oid_loc_handle(oid_loc_handle),
      .oid_loc_location(oid_loc_location),
      .lvl_req_valid(lvl_req_valid),
      .lvl_req_wanted(lvl_req_wanted),
      .lvl_req_urgent(lvl_req_urgent),
      .lvl_req_ready(lvl_req_ready),
      .lvl_req_cmd(lvl_req_cmd),
      .lvl_req_instrument(lvl_req_instrument),
      .lvl_req_tick(lvl_req_tick),
      .lvl_req_location(lvl_req_location),
      .lvl_req_entry(lvl_req_entry),
      .lvl_req_create(lvl_req_create),
      .lvl_req_price(lvl_req_price),
      .lvl_rsp_valid(lvl_rsp_valid),
      .lvl_rsp_buy_found(lvl_rsp_buy_found),
      .lvl_rsp_buy_location(lvl_rsp_buy_location),
      .lvl_rsp_buy_entry(lvl_rsp_buy_entry),
      .lvl_rsp_sell_found(lvl_rsp_sell_found),
      .lvl_rsp_sell_location(lvl_rsp_sell_location),
      .lvl_rsp_sell_entry(lvl_rsp_sell_entry),
      .lvl_rsp_buy_io_found(lvl_rsp_buy_io_found),
      .lvl_rsp_buy_io_location(lvl_rsp_buy_io_location),
      .lvl_rsp_buy_io_entry(lvl_rsp_buy_io_entry),
      .lvl_rsp_sell_io_found(lvl_rsp_sell_io_found),
      .lvl_rsp_sell_io_location(lvl_rsp_sell_io_location),
      .lvl_rsp_sell_io_entry(lvl_rsp_sell_io_entry),
      .lvl_rsp_room(lvl_rsp_room),
      .lvl_rsp_free_valid(lvl_rsp_free_valid),
      .lvl_rsp_free_location(lvl_rsp_free_location),
      .lvl_rsp_read_entry(lvl_rsp_read_entry),
      .bmp_req_valid(bmp_req_valid),
      .bmp_req_ready(bmp_req_ready),
      .bmp_req_set(bmp_req_set),
      .bmp_req_instrument(bmp_req_instrument),
      .bmp_req_side(bmp_req_side),
      .bmp_req_io(bmp_req_io),
      .bmp_req_tick(bmp_req_tick),
      .agg_req_valid(agg_req_valid),
      .agg_req_ready(agg_req_ready),
      .agg_req_write(agg_req_write),
      .agg_req_instrument(agg_req_instrument),
      .agg_req_side(agg_req_side),
      .agg_req_entry(agg_req_entry),
      .agg_rsp_valid(agg_rsp_valid),
      .agg_rsp_entry(agg_rsp_entry),
      .walk_buy_req_valid(ost_walk_buy_req_valid),
      .walk_buy_req_ready(ost_walk_buy_req_ready),
      .walk_buy_req_handle(ost_walk_buy_req_handle),
      .walk_buy_rsp_valid(ost_walk_buy_rsp_valid),
      .walk_buy_rsp_next_valid(ost_walk_buy_rsp_next_valid),
      .walk_buy_rsp_next(ost_walk_buy_rsp_next),
      .walk_buy_rsp_qty(ost_walk_buy_rsp_qty),
      .walk_buy_rsp_disp(ost_walk_buy_rsp_disp),
      .walk_buy_rsp_price(ost_walk_buy_rsp_price),
      .walk_buy_rsp_class(ost_walk_buy_rsp_class),
      .walk_sell_req_valid(ost_walk_sell_req_valid),
      .walk_sell_req_ready(ost_walk_sell_req_ready),
      .walk_sell_req_handle(ost_walk_sell_req_handle),
      .walk_sell_rsp_valid(ost_walk_sell_rsp_valid),
      .walk_sell_rsp_next_valid(ost_walk_sell_rsp_next_valid),
      .walk_sell_rsp_next(ost_walk_sell_rsp_next),
      .walk_sell_rsp_qty(ost_walk_sell_rsp_qty),
      .walk_sell_rsp_disp(ost_walk_sell_rsp_disp),
      .walk_sell_rsp_price(ost_walk_sell_rsp_price),
      .walk_sell_rsp_class(ost_walk_sell_rsp_class),
      .m_msg_valid(m_msg_valid),
      .m_msg_ready(m_msg_ready),
      .m_msg_data(m_msg_data),
      .commit_valid(commit_valid),
      .commit_data(commit_data),
      .ver_instrument(ver_instrument),
      .ver_version(ver_version),
      .ver_epoch(ver_epoch),
      .ind_published(ind_published),
      .ind_published_instrument(ind_published_instrument),
      .ind_dropped(ind_dropped),
      .ind_dropped_instrument(ind_dropped_instrument),
      .lvl_change_valid(lvl_change_valid),
      .lvl_change_instrument(lvl_change_instrument),
      .lvl_change_side(lvl_change_side),
      .lvl_change_io(lvl_change_io),
      .lvl_change_tick(lvl_change_tick),
      .lvl_change_found(lvl_change_found),
      .lvl_change_qty(lvl_change_qty),
      .ind_sync(ind_sync),
      .orders_live(orders_live),
      .free_handles(free_handles),
      .levels_held_removed(levels_held_removed),
      .stash_held_removed(stash_held_removed),
      .levels_held_created(levels_held_created),
      .stash_held_created(stash_held_created)
  );

  bw_oid #(
      .OID_BUCKETS (OID_BUCKETS),
      .OID_BUCKET_W(OID_BUCKET_W)
  ) u_oid (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(oid_init_done),
      .req_valid(oid_req_valid),
      .req_ready(oid_req_ready),
      .req_cmd(oid_req_cmd),
      .req_session(oid_req_session),
      .req_coid(oid_req_coid),
      .req_handle(oid_req_handle),
      .req_location(oid_req_location),
      .req_reserve(oid_req_reserve),
      .rsp_valid(oid_rsp_valid),
      .rsp_found(oid_rsp_found),
      .rsp_handle(oid_rsp_handle),
      .rsp_location(oid_rsp_location),
      .rsp_full(oid_rsp_full),
      .loc_valid(oid_loc_valid),
      .loc_ready(oid_loc_ready),
      .loc_handle(oid_loc_handle),
      .loc_location(oid_loc_location),
      .stash_used(oid_stash_used)
  );

  bw_lvl #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_LEVELS(NUM_LEVELS),
      .LVL_BUCKETS(LVL_BUCKETS),
      .LVL_BUCKET_W(LVL_BUCKET_W)
  ) u_lvl (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(lvl_init_done),
      .eng_req_valid(lvl_req_valid),
      .eng_req_wanted(lvl_req_wanted),
      .eng_req_urgent(lvl_req_urgent),
      .eng_req_ready(lvl_req_ready),
      .eng_req_cmd(lvl_req_cmd),
      .eng_req_instrument(lvl_req_instrument),
      .eng_req_tick(lvl_req_tick),
      .eng_req_location(lvl_req_location),
      .eng_req_entry(lvl_req_entry),
      .eng_req_create(lvl_req_create),
      .eng_req_price(lvl_req_price),
      .eng_rsp_valid(lvl_rsp_valid),
      .eng_rsp_buy_found(lvl_rsp_buy_found),
      .eng_rsp_buy_location(lvl_rsp_buy_location),
      .eng_rsp_buy_entry(lvl_rsp_buy_entry),
      .eng_rsp_sell_found(lvl_rsp_sell_found),
      .eng_rsp_sell_location(lvl_rsp_sell_location),
      .eng_rsp_sell_entry(lvl_rsp_sell_entry),
      .eng_rsp_buy_io_found(lvl_rsp_buy_io_found),
      .eng_rsp_buy_io_location(lvl_rsp_buy_io_location),
      .eng_rsp_buy_io_entry(lvl_rsp_buy_io_entry),
      .eng_rsp_sell_io_found(lvl_rsp_sell_io_found),
      .eng_rsp_sell_io_location(lvl_rsp_sell_io_location),
      .eng_rsp_sell_io_entry(lvl_rsp_sell_io_entry),
      .eng_rsp_room(lvl_rsp_room),
      .eng_rsp_free_valid(lvl_rsp_free_valid),
      .eng_rsp_free_location(lvl_rsp_free_location),
      .eng_rsp_read_entry(lvl_rsp_read_entry),
      .scan_req_valid(lvl_scan_req_valid),
      .scan_req_low(lvl_scan_req_low),
      .scan_req_ready(lvl_scan_req_ready),
      .scan_req_instrument(lvl_scan_req_instrument),
      .scan_req_tick(lvl_scan_req_tick),
      .scan_rsp_valid(lvl_scan_rsp_valid),
      .scan_rsp_buy_found(lvl_scan_rsp_buy_found),
      .scan_rsp_buy_qty(lvl_scan_rsp_buy_qty),
      .scan_rsp_buy_head(lvl_scan_rsp_buy_head),
      .scan_rsp_sell_found(lvl_scan_rsp_sell_found),
      .scan_rsp_sell_qty(lvl_scan_rsp_sell_qty),
      .scan_rsp_sell_head(lvl_scan_rsp_sell_head),
      .scan_rsp_buy_io_found(lvl_scan_rsp_buy_io_found),
      .scan_rsp_buy_io_qty(lvl_scan_rsp_buy_io_qty),
      .scan_rsp_sell_io_found(lvl_scan_rsp_sell_io_found),
      .scan_rsp_sell_io_qty(lvl_scan_rsp_sell_io_qty),
      .walk_buy_req_valid(lvl_walk_buy_req_valid),
      .walk_buy_req_low(lvl_walk_buy_req_low),
      .walk_buy_req_ready(lvl_walk_buy_req_ready),
      .walk_buy_req_instrument(lvl_walk_buy_req_instrument),
      .walk_buy_req_side(lvl_walk_buy_req_side),
      .walk_buy_req_tick(lvl_walk_buy_req_tick),
      .walk_buy_req_io(lvl_walk_buy_req_io),
      .walk_buy_rsp_valid(lvl_walk_buy_rsp_valid),
      .walk_buy_rsp_found(lvl_walk_buy_rsp_found),
      .walk_buy_rsp_location(lvl_walk_buy_rsp_location),
      .walk_buy_rsp_entry(lvl_walk_buy_rsp_entry),
      .walk_buy_rsp_sibling(lvl_walk_buy_rsp_sibling),
      .walk_sell_req_valid(lvl_walk_sell_req_valid),
      .walk_sell_req_low(lvl_walk_sell_req_low),
      .walk_sell_req_ready(lvl_walk_sell_req_ready),
      .walk_sell_req_instrument(lvl_walk_sell_req_instrument),
      .walk_sell_req_side(lvl_walk_sell_req_side),
      .walk_sell_req_tick(lvl_walk_sell_req_tick),
      .walk_sell_req_io(lvl_walk_sell_req_io),
      .walk_sell_rsp_valid(lvl_walk_sell_rsp_valid),
      .walk_sell_rsp_found(lvl_walk_sell_rsp_found),
      .walk_sell_rsp_location(lvl_walk_sell_rsp_location),
      .walk_sell_rsp_entry(lvl_walk_sell_rsp_entry),
      .walk_sell_rsp_sibling(lvl_walk_sell_rsp_sibling),
      .levels_live(table_levels_live),
      .stash_used(table_stash_used)
  );

  bw_bmp #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_bmp (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(bmp_init_done),
      .eng_req_valid(bmp_req_valid),
      .eng_req_ready(bmp_req_ready),
      .eng_req_set(bmp_req_set),
      .eng_req_instrument(bmp_req_instrument),
      .eng_req_side(bmp_req_side),
      .eng_req_io(bmp_req_io),
      .eng_req_tick(bmp_req_tick),
      .scan_sum_instrument(bmp_scan_sum_instrument),
      .scan_sum_buy(bmp_scan_sum_buy),
      .scan_sum_sell(bmp_scan_sum_sell),
      .scan_sum_buy_io(bmp_scan_sum_buy_io),
      .scan_sum_sell_io(bmp_scan_sum_sell_io),
      .scan_req_valid(bmp_scan_req_valid),
      .scan_req_low(bmp_scan_req_low),
      .scan_req_ready(bmp_scan_req_ready),
      .scan_req_instrument(bmp_scan_req_instrument),
      .scan_req_row(bmp_scan_req_row),
      .scan_rsp_valid(bmp_scan_rsp_valid),
      .scan_rsp_buy_word(bmp_scan_rsp_buy_word),
      .scan_rsp_sell_word(bmp_scan_rsp_sell_word),
      .scan_rsp_buy_io_word(bmp_scan_rsp_buy_io_word),
      .scan_rsp_sell_io_word(bmp_scan_rsp_sell_io_word),
      .walk_buy_req_valid(bmp_walk_buy_req_valid),
      .walk_buy_req_ready(bmp_walk_buy_req_ready),
      .walk_buy_req_instrument(bmp_walk_buy_req_instrument),
      .walk_buy_req_side(bmp_walk_buy_req_side),
      .walk_buy_req_io(bmp_walk_buy_req_io),
      .walk_buy_req_tick(bmp_walk_buy_req_tick),
      .walk_buy_req_down(bmp_walk_buy_req_down),
      .walk_buy_rsp_valid(bmp_walk_buy_rsp_valid),
      .walk_buy_rsp_found(bmp_walk_buy_rsp_found),
      .walk_buy_rsp_tick(bmp_walk_buy_rsp_tick),
      .walk_sell_req_valid(bmp_walk_sell_req_valid),
      .walk_sell_req_ready(bmp_walk_sell_req_ready),
      .walk_sell_req_instrument(bmp_walk_sell_req_instrument),
      .walk_sell_req_side(bmp_walk_sell_req_side),
      .walk_sell_req_io(bmp_walk_sell_req_io),
      .walk_sell_req_tick(bmp_walk_sell_req_tick),
      .walk_sell_req_down(bmp_walk_sell_req_down),
      .walk_sell_rsp_valid(bmp_walk_sell_rsp_valid),
      .walk_sell_rsp_found(bmp_walk_sell_rsp_found),
      .walk_sell_rsp_tick(bmp_walk_sell_rsp_tick)
  );

  bw_agg #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_agg (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(agg_init_done),
      .eng_req_valid(agg_req_valid),
      .eng_req_ready(agg_req_ready),
      .eng_req_write(agg_req_write),
      .eng_req_instrument(agg_req_instrument),
      .eng_req_side(agg_req_side),
      .eng_req_entry(agg_req_entry),
      .eng_rsp_valid(agg_rsp_valid),
      .eng_rsp_entry(agg_rsp_entry),
      .scan_req_valid(agg_scan_req_valid),
      .scan_req_instrument(agg_scan_req_instrument),
      .scan_rsp_valid(agg_scan_rsp_valid),
      .scan_rsp_buy_entry(agg_scan_rsp_buy_entry),
      .scan_rsp_sell_entry(agg_scan_rsp_sell_entry),
      .walk_buy_req_valid(agg_walk_buy_req_valid),
      .walk_buy_req_ready(agg_walk_buy_req_ready),
      .walk_buy_req_instrument(agg_walk_buy_req_instrument),
      .walk_buy_req_side(agg_walk_buy_req_side),
      .walk_buy_rsp_valid(agg_walk_buy_rsp_valid),
      .walk_buy_rsp_entry(agg_walk_buy_rsp_entry),
      .walk_sell_req_valid(agg_walk_sell_req_valid),
      .walk_sell_req_ready(agg_walk_sell_req_ready),
      .walk_sell_req_instrument(agg_walk_sell_req_instrument),
      .walk_sell_req_side(agg_walk_sell_req_side),
      .walk_sell_rsp_valid(agg_walk_sell_rsp_valid),
      .walk_sell_rsp_entry(agg_walk_sell_rsp_entry)
  );

endmodule
