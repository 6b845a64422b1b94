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
    output wire [ `BW_PRICE_W-1:0] walk_buy_rsp_price,
    input  wire                    walk_sell_req_valid,
    output wire                    walk_sell_req_ready,
    input  wire [`BW_HANDLE_W-1:0] walk_sell_req_handle,
    output wire                    walk_sell_rsp_valid,
    output wire                    walk_sell_rsp_next_valid,
    output wire [`BW_HANDLE_W-1:0] walk_sell_rsp_next,
    output wire [   `BW_QTY_W-1:0] walk_sell_rsp_qty,
    output wire [ `BW_PRICE_W-1:0] walk_sell_rsp_price,

    // Messages and commit notices
    output wire                    m_msg_valid,
    input  wire                    m_msg_ready,
    output wire [   `BW_MSG_W-1:0] m_msg_data,
    output wire                    commit_valid,
    output wire [`BW_COMMIT_W-1:0] commit_data,

    output wire [15:0] orders_live,
    output wire [15:0] free_handles
);

  // Sequencer states
  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_ISSUE = 3'd1;
  localparam [2:0] S_ORD = 3'd2;
  localparam [2:0] S_WAIT = 3'd3;
  localparam [2:0] S_COMMIT = 3'd4;

  // Queue and FIFO sizes
  localparam integer OP_COUNT_W = 2;
  localparam integer MSG_DEPTH = 4;
  localparam integer MSG_COUNT_W = 3;
  localparam integer MSGQ_W = 2 + `BW_COMMIT_W + `BW_MSG_W;
  localparam integer ORS_W = 2 + `BW_HANDLE_W + `BW_OID_LOC_W;
  localparam integer ORS_COUNT_W = 2;
  localparam integer LIVE_W = 16;
  localparam [LIVE_W-1:0] ALL_ORDERS = NUM_ORDERS[LIVE_W-1:0];

  // Op queue and key stage

  wire                  opq_valid;
  wire [  `BW_OP_W-1:0] opq_data;
  wire                  opq_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy is not needed, the FIFO ready is enough
  wire [OP_COUNT_W-1:0] opq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bw_fifo #(
      .WIDTH  (`BW_OP_W),
      .DEPTH  (2),
      .COUNT_W(OP_COUNT_W)
  ) u_opq (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_op_valid),
      .s_ready(s_op_ready),
      .s_data (s_op_data),
      .m_valid(opq_valid),
      .m_ready(opq_pop),
      .m_data (opq_data),
      .count  (opq_count)
  );

  reg nx_valid_reg;
  reg [`BW_OP_W-1:0] nx_op_reg;
  reg nx_key_done_reg;
  wire [`BW_OPCODE_W-1:0] nx_code = nx_op_reg[`BW_OP_CODE];
  wire [`BW_HANDLE_W-1:0] nx_handle = nx_op_reg[`BW_OP_HANDLE];
  wire nx_needs_key = (nx_code == `BW_OP_ADD) || (nx_code == `BW_OP_CANCEL);

  // Sequencer registers

  reg [2:0] state_reg;
  reg [`BW_OP_W-1:0] cur_op_reg;
  reg seq_oid_pend_reg;
  reg [`BW_REASON_W-1:0] rej_reason_reg;

  // Lookup result of the current op
  reg co_have_reg;
  reg co_found_reg;
  reg co_full_reg;
  reg [`BW_HANDLE_W-1:0] co_handle_reg;
  reg [`BW_OID_LOC_W-1:0] co_loc_reg;

  // Requests still to send
  reg t_lvl_wb_reg;
  reg t_lvl_rd_reg;
  reg t_lvl_pr_reg;
  reg t_agg_wb_reg;
  reg t_agg_rd_reg;
  reg t_oid_del_reg;
  reg w_side_reg;
  reg [`BW_INSTR_W-1:0] w_instr_reg;
  reg [`BW_LVL_LOC_W-1:0] w_loc_reg;
  reg [`BW_OID_LOC_W-1:0] del_loc_reg;
  reg lvl_wait_reg;
  reg lvl_wait_probe_reg;
  reg agg_wait_reg;

  // Probe result
  reg pr_buy_found_reg;
  reg [`BW_LVL_LOC_W-1:0] pr_buy_loc_reg;
  reg [`BW_LVL_ENTRY_W-1:0] pr_buy_entry_reg;
  reg pr_sell_found_reg;
  reg [`BW_LVL_LOC_W-1:0] pr_sell_loc_reg;
  reg [`BW_LVL_ENTRY_W-1:0] pr_sell_entry_reg;
  reg pr_free_valid_reg;
  reg [`BW_LVL_LOC_W-1:0] pr_free_loc_reg;

  // Level and totals cache, one entry per side
  reg [1:0] lc_valid_reg;
  reg [1:0] lc_dirty_reg;
  reg [`BW_LVL_LOC_W-1:0] lc_loc_reg[0:1];
  reg [`BW_LVL_ENTRY_W-1:0] lc_entry_reg[0:1];
  reg [1:0] ac_valid_reg;
  reg [1:0] ac_dirty_reg;
  reg [`BW_INSTR_W-1:0] ac_instr_reg[0:1];
  reg [`BW_AGG_ENTRY_W-1:0] ac_entry_reg[0:1];

  // Replaced cache entries waiting for their write-back
  reg [`BW_LVL_LOC_W-1:0] vl_loc_reg;
  reg [`BW_LVL_ENTRY_W-1:0] vl_entry_reg;
  reg [`BW_INSTR_W-1:0] va_instr_reg;
  reg va_side_reg;
  reg [`BW_AGG_ENTRY_W-1:0] va_entry_reg;

  // Deferred link of the old tail, and queued level and bitmap writes
  reg link_pending_reg;
  reg [`BW_HANDLE_W-1:0] link_addr_reg;
  reg [`BW_HANDLE_W-1:0] link_data_reg;
  reg lq_valid_reg;
  reg [`BW_LVL_LOC_W-1:0] lq_loc_reg;
  reg [`BW_LVL_ENTRY_W-1:0] lq_entry_reg;
  reg lq_create_reg;
  reg bq_valid_reg;
  reg bq_set_reg;
  reg [`BW_INSTR_W-1:0] bq_instr_reg;
  reg bq_side_reg;
  reg [`BW_TICK_W-1:0] bq_tick_reg;
  reg [LIVE_W-1:0] orders_live_reg;

  // The previous link of the current order has been read
  reg prev_known_reg;

  // Inserts whose location notices may still be on their way
  reg [1:0] insert_age_reg;


  // Current op fields

  wire [`BW_OPCODE_W-1:0] c_code = cur_op_reg[`BW_OP_CODE];
  wire [`BW_INSTR_W-1:0] c_instr = cur_op_reg[`BW_OP_INSTR];
  wire [`BW_SESSION_W-1:0] c_session = cur_op_reg[`BW_OP_SESSION];
  wire c_side = cur_op_reg[`BW_OP_SIDE];
  wire c_otype = cur_op_reg[`BW_OP_OTYPE];
  wire [`BW_PLACE_W-1:0] c_place = cur_op_reg[`BW_OP_PLACE];
  wire [`BW_TICK_W-1:0] c_tick = cur_op_reg[`BW_OP_TICK];
  wire [`BW_COID_W-1:0] c_coid = cur_op_reg[`BW_OP_COID];
  wire [`BW_PRICE_W-1:0] c_price = cur_op_reg[`BW_OP_PRICE];
  wire [`BW_QTY_W-1:0] c_qty = cur_op_reg[`BW_OP_QTY];
  wire [`BW_QTY_W-1:0] c_disp = cur_op_reg[`BW_OP_DISP];
  wire [`BW_HANDLE_W-1:0] c_handle = cur_op_reg[`BW_OP_HANDLE];
  wire [`BW_QTY_W-1:0] c_fill_qty = cur_op_reg[`BW_OP_FILL_QTY];

  wire c_is_add = (c_code == `BW_OP_ADD);
  wire c_is_cancel = (c_code == `BW_OP_CANCEL);
  wire c_is_fill = (c_code == `BW_OP_FILL);
  wire c_is_purge = (c_code == `BW_OP_PURGE);
  wire c_is_remove = c_is_cancel || c_is_fill || c_is_purge;
  wire c_is_notice = (c_code == `BW_OP_UNCROSS) || (c_code == `BW_OP_STATE) ||
      (c_code == `BW_OP_AUCTION) || (c_code == `BW_OP_EXTENSION) ||
      (c_code == `BW_OP_FENCE) || (c_code == `BW_OP_DONE);
  wire c_is_simple = !c_is_add && !c_is_remove;

  // Order store

  wire walk_any;
  wire ord_read;
  wire prev_read;
  wire wait_done;
  wire chain_read;
  wire [`BW_HANDLE_W-1:0] ord_handle;
  wire [`BW_SESSION_W-1:0] o_session;
  wire [`BW_COID_W-1:0] o_coid;
  wire [`BW_INSTR_W-1:0] o_instr;
  wire o_side;
  wire o_otype;
  wire [`BW_PLACE_W-1:0] o_place;
  wire [`BW_TICK_W-1:0] o_tick;
  wire [`BW_PRICE_W-1:0] o_price;
  wire [`BW_QTY_W-1:0] o_rem;
  wire [`BW_QTY_W-1:0] o_disp;
  wire o_next_valid;
  wire [`BW_HANDLE_W-1:0] o_next_handle;
  wire o_prev_valid;
  wire [`BW_HANDLE_W-1:0] o_prev_handle;
  wire [`BW_LVL_LOC_W-1:0] o_lloc;
  wire [`BW_OID_LOC_W-1:0] o_oloc;
  reg st_we;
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
  wire [`BW_LVL_LOC_W-1:0] a_lvl_loc;
  wire a_inband;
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
      .walk_buy_rsp_price      (walk_buy_rsp_price),
      .walk_sell_req_valid     (walk_sell_req_valid),
      .walk_sell_req_ready     (walk_sell_req_ready),
      .walk_sell_req_handle    (walk_sell_req_handle),
      .walk_sell_rsp_valid     (walk_sell_rsp_valid),
      .walk_sell_rsp_next_valid(walk_sell_rsp_next_valid),
      .walk_sell_rsp_next      (walk_sell_rsp_next),
      .walk_sell_rsp_qty       (walk_sell_rsp_qty),
      .walk_sell_rsp_price     (walk_sell_rsp_price),
      .walk_busy               (walk_any),
      .read                    (ord_read),
      .read_prev               (prev_read),
      .read_handle             (ord_handle),
      .order_session           (o_session),
      .order_coid              (o_coid),
      .order_instr             (o_instr),
      .order_side              (o_side),
      .order_otype             (o_otype),
      .order_place             (o_place),
      .order_tick              (o_tick),
      .order_price             (o_price),
      .order_remaining         (o_rem),
      .order_displayed         (o_disp),
      .order_next_valid        (o_next_valid),
      .order_next              (o_next_handle),
      .order_prev_valid        (o_prev_valid),
      .order_prev              (o_prev_handle),
      .order_level_loc         (o_lloc),
      .order_oid_loc           (o_oloc),
      .add_write               (st_we),
      .add_handle              (free_handle),
      .add_session             (c_session),
      .add_coid                (c_coid),
      .add_instr               (c_instr),
      .add_side                (c_side),
      .add_otype               (c_otype),
      .add_place               (c_place),
      .add_tick                (c_tick),
      .add_price               (c_price),
      .add_level_loc           (a_inband ? a_lvl_loc : {`BW_LVL_LOC_W{1'b0}}),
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
      .tail_link_handle        (link_addr_reg),
      .tail_link_next          (link_data_reg),
      .oid_loc_valid           (oid_loc_valid),
      .oid_loc_ready           (oid_loc_ready),
      .oid_loc_handle          (oid_loc_handle),
      .oid_loc_location        (oid_loc_location)
  );

  // Lookup results, taken live or from a two-entry FIFO

  wire                   ors_fifo_valid;
  wire [      ORS_W-1:0] ors_fifo_data;
  // The checker holds the FIFO never full on a push
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   ors_fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ORS_COUNT_W-1:0] ors_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   ors_take;
  wire                   ors_eff_valid = ors_fifo_valid || oid_rsp_valid;
  wire [      ORS_W-1:0] ors_live = {oid_rsp_found, oid_rsp_full, oid_rsp_handle, oid_rsp_location};
  wire [      ORS_W-1:0] ors_eff = ors_fifo_valid ? ors_fifo_data : ors_live;
  wire                   ors_push = oid_rsp_valid && !(ors_take && !ors_fifo_valid);

  bw_fifo #(
      .WIDTH  (ORS_W),
      .DEPTH  (2),
      .COUNT_W(ORS_COUNT_W)
  ) u_ors (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(ors_push),
      .s_ready(ors_fifo_ready),
      .s_data (ors_live),
      .m_valid(ors_fifo_valid),
      .m_ready(ors_take && ors_fifo_valid),
      .m_data (ors_fifo_data),
      .count  (ors_count)
  );

  wire e_found = co_have_reg ? co_found_reg : ors_eff[ORS_W-1];
  wire [`BW_HANDLE_W-1:0] e_handle = co_have_reg ? co_handle_reg :
      ors_eff[`BW_OID_LOC_W+:`BW_HANDLE_W];
  wire e_have = co_have_reg || ors_eff_valid;

  // The current add or cancel takes the oldest result
  assign ors_take = !co_have_reg && ors_eff_valid && (c_is_add || c_is_cancel) &&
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
      .give_handle(c_is_cancel ? co_handle_reg : c_handle),
      .free_count (free_handles)
  );

  // Add: decide and build the new entries

  // Responses are used in the cycle they arrive, the captured copy after
  wire probe_now = lvl_rsp_valid && lvl_wait_probe_reg;
  wire read_now = lvl_rsp_valid && !lvl_wait_probe_reg;
  wire co_found = co_have_reg ? co_found_reg : ors_eff[ORS_W-1];
  wire co_full = co_have_reg ? co_full_reg : ors_eff[ORS_W-2];
  wire [`BW_AGG_ENTRY_W-1:0] a_agg = (agg_rsp_valid && (w_side_reg == c_side)) ? agg_rsp_entry :
      ac_entry_reg[c_side];
  wire [`BW_REASON_W-1:0] a_reason;
  wire a_owed;
  wire a_new_level;
  wire [`BW_LVL_ENTRY_W-1:0] a_lvl_entry;
  wire a_old_tail_valid;
  wire [`BW_HANDLE_W-1:0] aq_tail;
  wire [`BW_AGG_ENTRY_W-1:0] a_agg_next;

  bw_ost_add u_add (
      .instr         (c_instr),
      .side          (c_side),
      .otype         (c_otype),
      .place         (c_place),
      .tick          (c_tick),
      .qty           (c_qty),
      .handle        (free_handle),
      .key_found     (co_found),
      .key_full      (co_full),
      .store_full    (orders_live_reg == ALL_ORDERS),
      .buy_found     (probe_now ? lvl_rsp_buy_found : pr_buy_found_reg),
      .buy_location  (probe_now ? lvl_rsp_buy_location : pr_buy_loc_reg),
      .buy_entry     (probe_now ? lvl_rsp_buy_entry : pr_buy_entry_reg),
      .sell_found    (probe_now ? lvl_rsp_sell_found : pr_sell_found_reg),
      .sell_location (probe_now ? lvl_rsp_sell_location : pr_sell_loc_reg),
      .sell_entry    (probe_now ? lvl_rsp_sell_entry : pr_sell_entry_reg),
      .free_valid    (probe_now ? lvl_rsp_free_valid : pr_free_valid_reg),
      .free_location (probe_now ? lvl_rsp_free_location : pr_free_loc_reg),
      .totals        (a_agg),
      .reason        (a_reason),
      .owed          (a_owed),
      .in_band       (a_inband),
      .new_level     (a_new_level),
      .level_location(a_lvl_loc),
      .level_entry   (a_lvl_entry),
      .tail_valid    (a_old_tail_valid),
      .tail          (aq_tail),
      .totals_next   (a_agg_next)
  );

  wire a_accept = (a_reason == `BW_RSN_NONE);

  // Cancel, fill and purge: remove quantity from the order and its queue

  wire [`BW_LVL_ENTRY_W-1:0] r_lvl = (read_now && (w_side_reg == o_side)) ? lvl_rsp_read_entry :
      lc_entry_reg[o_side];
  wire [`BW_AGG_ENTRY_W-1:0] r_agg = (agg_rsp_valid && (w_side_reg == o_side)) ? agg_rsp_entry :
      ac_entry_reg[o_side];
  wire r_inband;
  wire [`BW_QTY_W-1:0] r_amount;
  wire r_complete;
  wire [`BW_QTY_W-1:0] r_new_rem;
  wire r_empty;
  wire [`BW_HANDLE_W-1:0] r_head;
  wire r_prev_valid;
  wire [`BW_LVL_ENTRY_W-1:0] r_new_lvl;
  wire [`BW_AGG_ENTRY_W-1:0] r_agg_next;

  bw_ost_remove u_remove (
      .is_fill       (c_is_fill),
      .fill_qty      (c_fill_qty),
      .otype         (o_otype),
      .place         (o_place),
      .remaining     (o_rem),
      .next_valid    (o_next_valid),
      .next          (o_next_handle),
      .prev_valid    (r_prev_valid),
      .prev          (o_prev_handle),
      .level         (r_lvl),
      .totals        (r_agg),
      .in_band       (r_inband),
      .amount        (r_amount),
      .complete      (r_complete),
      .remaining_next(r_new_rem),
      .queue_empty   (r_empty),
      .head          (r_head),
      .level_next    (r_new_lvl),
      .totals_next   (r_agg_next)
  );

  // Cache hits for the order just read
  wire r_lvl_hit = !r_inband || (lc_valid_reg[o_side] && (lc_loc_reg[o_side] == o_lloc));
  wire r_agg_hit = ac_valid_reg[o_side] && (ac_instr_reg[o_side] == o_instr);
  wire r_needs_delete = r_complete;
  wire r_instr_bad = c_is_cancel && (o_instr != c_instr);

  // Add needs its side's totals entry
  wire a_agg_hit = ac_valid_reg[c_side] && (ac_instr_reg[c_side] == c_instr);

  // Per-state decisions

  // An add flushes a cached level only when it is removed or is the add's own
  // price, because only those change what its probe returns
  reg [1:0] lc_drop;
  integer side;
  always @(*) begin
    for (side = 0; side < 2; side = side + 1) begin
      lc_drop[side] = !lc_entry_reg[side][`BW_LVL_VALID] ||
          ((lc_entry_reg[side][`BW_LVL_INSTR] == c_instr) && (lc_entry_reg[side][`BW_LVL_TICK] == c_tick));
    end
  end
  wire [1:0] flush_lvl_mask = c_is_notice ? lc_dirty_reg :
      ((c_is_add && a_inband) ? (lc_dirty_reg & lc_drop) : 2'b00);
  wire flush_lvl = (flush_lvl_mask != 2'b00);
  wire flush_agg = c_is_notice && (ac_dirty_reg != 2'b00);
  wire in_issue = (state_reg == S_ISSUE);
  wire in_ord = (state_reg == S_ORD);
  wire issue_go = in_issue && !flush_lvl && !flush_agg;

  // Store reads wait for walkers, location notices, the deferred link and
  // inserts whose notices are still arriving
  wire oid_settled = (insert_age_reg == 2'd0) && oid_req_ready && !oid_loc_valid;
  wire ord_port_ok = !walk_any && !oid_loc_valid && !link_pending_reg;
  wire ord_read_cancel = issue_go && c_is_cancel && e_have && e_found && ord_port_ok;
  wire ord_read_fill = issue_go && (c_is_fill || c_is_purge) && ord_port_ok && oid_settled;
  assign ord_read   = ord_read_cancel || ord_read_fill || chain_read;

  assign ord_handle = chain_read ? nx_handle : (c_is_cancel ? e_handle : c_handle);

  // New requests raised this cycle
  wire n_lvl_pr = issue_go && c_is_add && a_inband;
  wire n_agg_add = issue_go && c_is_add && !a_agg_hit;
  wire ord_ok = in_ord && !r_instr_bad;
  wire n_lvl_rd = ord_ok && !r_lvl_hit;
  wire n_lvl_wb = n_lvl_rd && lc_valid_reg[o_side] && lc_dirty_reg[o_side];
  wire n_agg_rd = (ord_ok && !r_agg_hit) || n_agg_add;
  wire n_agg_wb = n_agg_rd && (ord_ok ? (ac_valid_reg[o_side] && ac_dirty_reg[o_side]) :
      (ac_valid_reg[c_side] && ac_dirty_reg[c_side]));
  wire n_oid_del = ord_ok && r_needs_delete;

  wire e_lvl_wb = t_lvl_wb_reg || n_lvl_wb;
  wire e_lvl_rd = t_lvl_rd_reg || n_lvl_rd;
  wire e_lvl_pr = t_lvl_pr_reg || n_lvl_pr;
  wire e_agg_wb = t_agg_wb_reg || n_agg_wb;
  wire e_agg_rd = t_agg_rd_reg || n_agg_rd;
  wire e_oid_del = t_oid_del_reg || n_oid_del;
  wire e_side = in_ord ? o_side : (in_issue ? c_side : w_side_reg);
  wire [`BW_INSTR_W-1:0] e_instr = in_ord ? o_instr : (in_issue ? c_instr : w_instr_reg);
  wire [`BW_LVL_LOC_W-1:0] e_loc = in_ord ? o_lloc : w_loc_reg;
  wire [`BW_OID_LOC_W-1:0] e_del_loc = in_ord ? (c_is_cancel ? co_loc_reg : o_oloc) : del_loc_reg;

  // A chained fill skips the previous link, which it needs only when the order
  // is not at the head of its queue; it is read then before the commit
  wire [`BW_HANDLE_W-1:0] r_handle = c_is_cancel ? co_handle_reg : c_handle;
  wire r_is_head = (r_handle == r_head);
  wire r_prev_ok = prev_known_reg || r_is_head;
  assign r_prev_valid = prev_known_reg && o_prev_valid;
  wire head_ready = (in_ord && ord_ok && !n_lvl_rd && !n_agg_rd) ||
      ((state_reg == S_WAIT) && wait_done) || (state_reg == S_COMMIT);
  wire prev_go = c_is_remove && (rej_reason_reg == `BW_RSN_NONE) && !prev_known_reg && head_ready &&
      !r_is_head;
  assign prev_read = ord_read_cancel || ord_read_fill || prev_go;

  // Level port: queued write, flush, write-back, read, probe

  wire flush_lvl_side = !flush_lvl_mask[0];
  wire lvl_src_q = lq_valid_reg;
  wire lvl_src_fl = !lvl_src_q && in_issue && flush_lvl;
  wire lvl_src_rd = !lvl_src_q && !lvl_src_fl && e_lvl_rd;
  wire lvl_src_wb = !lvl_src_q && !lvl_src_fl && !e_lvl_rd && e_lvl_wb;
  wire lvl_src_pr = !lvl_src_q && !lvl_src_fl && !e_lvl_rd && !e_lvl_wb && e_lvl_pr;
  assign lvl_req_valid = lvl_src_q || lvl_src_fl || lvl_src_wb || lvl_src_rd || lvl_src_pr;
  wire lvl_fire = lvl_req_valid && lvl_req_ready;

  always @(*) begin
    lvl_req_cmd        = `BW_LVLREQ_WRITE;
    lvl_req_instrument = c_instr;
    lvl_req_tick       = c_tick;
    lvl_req_location   = lq_loc_reg;
    lvl_req_entry      = lq_entry_reg;
    lvl_req_create     = 1'b0;
    if (lvl_src_q) begin
      lvl_req_create = lq_create_reg;
    end else if (lvl_src_fl) begin
      lvl_req_location = lc_loc_reg[flush_lvl_side];
      lvl_req_entry    = lc_entry_reg[flush_lvl_side];
    end else if (lvl_src_wb) begin
      lvl_req_location = vl_loc_reg;
      lvl_req_entry    = vl_entry_reg;
    end else if (lvl_src_rd) begin
      lvl_req_cmd      = `BW_LVLREQ_READ;
      lvl_req_location = e_loc;
    end else if (lvl_src_pr) begin
      lvl_req_cmd = `BW_LVLREQ_PROBE;
    end
  end

  // Totals port: flush, write-back, read

  wire flush_agg_side = !ac_dirty_reg[0];
  wire agg_src_fl = in_issue && flush_agg;
  wire agg_src_rd = !agg_src_fl && e_agg_rd;
  wire agg_src_wb = !agg_src_fl && !e_agg_rd && e_agg_wb;
  assign agg_req_valid = agg_src_fl || agg_src_wb || agg_src_rd;
  wire agg_fire = agg_req_valid && agg_req_ready;

  always @(*) begin
    agg_req_write      = `BW_AGGREQ_WRITE;
    agg_req_instrument = ac_instr_reg[flush_agg_side];
    agg_req_side       = flush_agg_side;
    agg_req_entry      = ac_entry_reg[flush_agg_side];
    if (agg_src_wb) begin
      agg_req_instrument = va_instr_reg;
      agg_req_side       = va_side_reg;
      agg_req_entry      = va_entry_reg;
    end else if (agg_src_rd) begin
      agg_req_write      = `BW_AGGREQ_READ;
      agg_req_instrument = e_instr;
      agg_req_side       = e_side;
    end
  end

  // Bitmap port from its queue register

  assign bmp_req_valid = bq_valid_reg;
  assign bmp_req_set = bq_set_reg;
  assign bmp_req_instrument = bq_instr_reg;
  assign bmp_req_side = bq_side_reg;
  assign bmp_req_tick = bq_tick_reg;
  wire bq_free = !bq_valid_reg || bmp_req_ready;
  wire lq_free = !lq_valid_reg || lvl_req_ready;

  // Commit

  wire msgq_ready;
  wire add_ok = c_is_add && a_accept;
  wire add_owed = c_is_add && a_owed;
  wire rem_ok = c_is_remove && (rej_reason_reg == `BW_RSN_NONE);
  wire rem_level_empty = r_inband && r_empty;
  wire simple_go = issue_go && c_is_simple;
  wire fast_go = ord_ok && !n_lvl_rd && !n_agg_rd && (!n_oid_del || oid_req_ready);

  wire commit_state = (state_reg == S_COMMIT) || simple_go || fast_go ||
      ((state_reg == S_WAIT) && wait_done);
  wire msg_valid;
  wire [`BW_MSG_W-1:0] msg_data;
  wire notice_valid;
  wire [`BW_COMMIT_W-1:0] notice_data;

  wire rem_writes_links = rem_ok && (!r_complete || r_prev_valid);
  wire commit_ok = msgq_ready &&
      (!add_owed || oid_req_ready) &&
      (!(add_ok || rem_writes_links) || !walk_any) &&
      (!rem_ok || r_prev_ok) &&
      (!(add_ok || rem_ok) || (!link_pending_reg && free_ready)) &&
      (!(add_ok && a_inband) || (lq_free && bq_free)) &&
      (!(rem_ok && rem_level_empty) || bq_free);
  wire commit_fire = commit_state && commit_ok;

  // A fill committing from the read cycle reads the next fill's order at once
  wire nx_is_fill = nx_valid_reg && ((nx_code == `BW_OP_FILL) || (nx_code == `BW_OP_PURGE));
  assign chain_read = in_ord && commit_fire && nx_is_fill && !rem_writes_links && ord_port_ok &&
      oid_settled;

  bw_ost_msg u_msg (
      .op           (cur_op_reg),
      .reason       (c_is_add ? a_reason : rej_reason_reg),
      .order_session(o_session),
      .order_coid   (o_coid),
      .order_instr  (o_instr),
      .order_side   (o_side),
      .order_otype  (o_otype),
      .order_price  (o_price),
      .amount       (r_amount),
      .complete     (r_complete),
      .msg_valid    (msg_valid),
      .msg          (msg_data),
      .notice_valid (notice_valid),
      .notice       (notice_data)
  );

  // Store writes of the committing op
  always @(*) begin
    st_we           = commit_fire && add_ok;
    qty_we          = 1'b0;
    qty_handle      = free_handle;
    qty_remaining   = c_qty;
    qty_displayed   = c_disp;
    next_we         = 1'b0;
    next_handle     = free_handle;
    next_link_valid = 1'b0;
    next_link       = {`BW_HANDLE_W{1'b0}};
    prev_we         = 1'b0;
    prev_handle     = free_handle;
    prev_link_valid = a_old_tail_valid;
    prev_link       = aq_tail;
    if (commit_fire && add_ok) begin
      qty_we  = 1'b1;
      next_we = 1'b1;
      prev_we = 1'b1;
    end else if (commit_fire && rem_ok) begin
      qty_we          = !r_complete;
      qty_handle      = c_handle;
      qty_remaining   = r_new_rem;
      qty_displayed   = o_disp;
      next_we         = r_complete && r_prev_valid;
      next_handle     = o_prev_handle;
      next_link_valid = o_next_valid;
      next_link       = o_next_handle;
      prev_we         = r_complete && o_next_valid;
      prev_handle     = o_next_handle;
      prev_link_valid = r_prev_valid;
      prev_link       = o_prev_handle;
    end
    free_take = commit_fire && add_ok;
    free_give = commit_fire && rem_ok && r_complete;
  end

  // Order-ID port: the sequencer's write, else the next op's lookup

  wire oid_src_ins = commit_fire && add_owed;
  // Only removals delete and only adds insert, so the two never meet
  wire oid_src_del = e_oid_del;
  // A cancel's lookup may pass the delete of the cancel ahead of it when the keys
  // differ, because a delete never moves another key
  wire key_other = (nx_op_reg[`BW_OP_SESSION] != c_session) || (nx_op_reg[`BW_OP_COID] != c_coid);
  wire key_hoist = (nx_code == `BW_OP_CANCEL) && c_is_cancel && (state_reg != S_IDLE) && key_other;
  wire key_issue = nx_valid_reg && nx_needs_key && !nx_key_done_reg &&
      (!seq_oid_pend_reg || key_hoist) && !oid_src_ins && !oid_src_del;
  assign oid_req_valid = oid_src_ins || oid_src_del || key_issue;
  wire oid_fire = oid_req_valid && oid_req_ready;
  wire key_fire = key_issue && oid_req_ready;
  wire del_fire = oid_src_del && oid_req_ready;

  always @(*) begin
    oid_req_cmd      = `BW_OIDREQ_LOOKUP;
    oid_req_session  = nx_op_reg[`BW_OP_SESSION];
    oid_req_coid     = nx_op_reg[`BW_OP_COID];
    oid_req_handle   = free_handle;
    oid_req_location = e_del_loc;
    oid_req_reserve  = (nx_code == `BW_OP_ADD);
    if (oid_src_ins) begin
      oid_req_cmd     = a_accept ? `BW_OIDREQ_INSERT : `BW_OIDREQ_RELEASE;
      oid_req_session = c_session;
      oid_req_coid    = c_coid;
      oid_req_reserve = 1'b0;
    end else if (oid_src_del) begin
      oid_req_cmd     = `BW_OIDREQ_DELETE;
      oid_req_reserve = 1'b0;
    end
  end

  // Loading the next op

  wire nx_ready_for_seq = nx_valid_reg && (!nx_needs_key || nx_key_done_reg || key_fire);
  wire seq_free = (state_reg == S_IDLE) || commit_fire;
  wire seq_load = seq_free && nx_ready_for_seq;
  wire nx_free = !nx_valid_reg || seq_load;
  assign opq_pop = opq_valid && nx_free;
  wire [`BW_OPCODE_W-1:0] load_code = nx_op_reg[`BW_OP_CODE];
  wire load_needs_oid = (load_code == `BW_OP_ADD) || (load_code == `BW_OP_CANCEL) ||
      (load_code == `BW_OP_FILL) || (load_code == `BW_OP_PURGE);

  always @(posedge clk) begin
    if (!rst_n) begin
      nx_valid_reg    <= 1'b0;
      nx_key_done_reg <= 1'b0;
    end else begin
      if (opq_pop) begin
        nx_valid_reg    <= 1'b1;
        nx_key_done_reg <= 1'b0;
      end else if (seq_load) begin
        nx_valid_reg    <= 1'b0;
        nx_key_done_reg <= 1'b0;
      end else if (key_fire) begin
        nx_key_done_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (opq_pop) nx_op_reg <= opq_data;
  end

  // Sequencer state

  wire lvl_rsp_probe = lvl_rsp_valid && lvl_wait_probe_reg;
  wire lvl_rsp_read = lvl_rsp_valid && !lvl_wait_probe_reg;
  wire t_lvl_wb_next = e_lvl_wb && !(lvl_src_wb && lvl_req_ready);
  wire t_lvl_rd_next = e_lvl_rd && !(lvl_src_rd && lvl_req_ready);
  wire t_lvl_pr_next = e_lvl_pr && !(lvl_src_pr && lvl_req_ready);
  wire t_agg_wb_next = e_agg_wb && !(agg_src_wb && agg_req_ready);
  wire t_agg_rd_next = e_agg_rd && !(agg_src_rd && agg_req_ready);
  wire t_oid_del_next = e_oid_del && !del_fire;
  wire lvl_wait_next = (lvl_wait_reg && !lvl_rsp_valid) || (lvl_fire && (lvl_src_rd || lvl_src_pr));
  wire agg_wait_next = (agg_wait_reg && !agg_rsp_valid) || (agg_fire && agg_src_rd);
  wire co_have_next = co_have_reg || ors_take;
  assign wait_done = !t_lvl_wb_next && !t_lvl_rd_next && !t_lvl_pr_next && !t_agg_wb_next &&
      !t_agg_rd_next && !t_oid_del_next && !lvl_wait_next && !agg_wait_next &&
      (!c_is_add || co_have_next);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= S_IDLE;
      prev_known_reg   <= 1'b0;
      seq_oid_pend_reg <= 1'b0;
      rej_reason_reg   <= `BW_RSN_NONE;
      co_have_reg      <= 1'b0;
      t_lvl_wb_reg     <= 1'b0;
      t_lvl_rd_reg     <= 1'b0;
      t_lvl_pr_reg     <= 1'b0;
      t_agg_wb_reg     <= 1'b0;
      t_agg_rd_reg     <= 1'b0;
      t_oid_del_reg    <= 1'b0;
      lvl_wait_reg     <= 1'b0;
      agg_wait_reg     <= 1'b0;
    end else begin
      t_lvl_wb_reg  <= t_lvl_wb_next;
      t_lvl_rd_reg  <= t_lvl_rd_next;
      t_lvl_pr_reg  <= t_lvl_pr_next;
      t_agg_wb_reg  <= t_agg_wb_next;
      t_agg_rd_reg  <= t_agg_rd_next;
      t_oid_del_reg <= t_oid_del_next;
      lvl_wait_reg  <= lvl_wait_next;
      agg_wait_reg  <= agg_wait_next;
      if (ors_take) co_have_reg <= 1'b1;
      if (del_fire || (in_ord && !n_oid_del)) seq_oid_pend_reg <= 1'b0;
      if (oid_src_ins && oid_req_ready) seq_oid_pend_reg <= 1'b0;

      case (state_reg)
        S_ISSUE: begin
          if (issue_go) begin
            if (c_is_add) begin
              state_reg <= S_WAIT;
            end else if (c_is_cancel) begin
              if (e_have && !e_found) begin
                state_reg        <= S_COMMIT;
                rej_reason_reg   <= `BW_RSN_UNKNOWN_ID;
                seq_oid_pend_reg <= 1'b0;
              end else if (ord_read) begin
                state_reg <= S_ORD;
              end
            end else if (c_is_fill || c_is_purge) begin
              if (ord_read) state_reg <= S_ORD;
            end
          end
        end
        S_ORD: begin
          if (r_instr_bad) begin
            state_reg        <= S_COMMIT;
            rej_reason_reg   <= `BW_RSN_UNKNOWN_ID;
            seq_oid_pend_reg <= 1'b0;
          end else if (!commit_fire) begin
            state_reg <= wait_done ? S_COMMIT : S_WAIT;
          end
        end
        S_WAIT: begin
          if (wait_done) state_reg <= S_COMMIT;
        end
        default: ;
      endcase

      if (commit_fire) seq_oid_pend_reg <= 1'b0;
      if (ord_read_cancel || ord_read_fill || prev_go) prev_known_reg <= 1'b1;
      if (seq_load) begin
        prev_known_reg   <= 1'b0;
        state_reg        <= chain_read ? S_ORD : S_ISSUE;
        seq_oid_pend_reg <= load_needs_oid;
        rej_reason_reg   <= `BW_RSN_NONE;
        co_have_reg      <= 1'b0;
      end else if (commit_fire) begin
        state_reg <= S_IDLE;
      end
    end
  end

  always @(posedge clk) begin
    if (seq_load) cur_op_reg <= nx_op_reg;
  end

  // Capture the lookup result for the current op
  always @(posedge clk) begin
    if (ors_take) begin
      co_found_reg  <= ors_eff[ORS_W-1];
      co_full_reg   <= ors_eff[ORS_W-2];
      co_handle_reg <= ors_eff[`BW_OID_LOC_W+:`BW_HANDLE_W];
      co_loc_reg    <= ors_eff[`BW_OID_LOC_W-1:0];
    end
  end

  // Remember where the pending requests point
  always @(posedge clk) begin
    if (in_ord) begin
      w_side_reg  <= o_side;
      w_instr_reg <= o_instr;
      w_loc_reg   <= o_lloc;
      del_loc_reg <= c_is_cancel ? co_loc_reg : o_oloc;
    end else if (issue_go && c_is_add) begin
      w_side_reg  <= c_side;
      w_instr_reg <= c_instr;
    end
    if (lvl_fire && (lvl_src_rd || lvl_src_pr)) lvl_wait_probe_reg <= lvl_src_pr;
  end

  // Probe results
  always @(posedge clk) begin
    if (lvl_rsp_probe) begin
      pr_buy_found_reg  <= lvl_rsp_buy_found;
      pr_buy_loc_reg    <= lvl_rsp_buy_location;
      pr_buy_entry_reg  <= lvl_rsp_buy_entry;
      pr_sell_found_reg <= lvl_rsp_sell_found;
      pr_sell_loc_reg   <= lvl_rsp_sell_location;
      pr_sell_entry_reg <= lvl_rsp_sell_entry;
      pr_free_valid_reg <= lvl_rsp_free_valid;
      pr_free_loc_reg   <= lvl_rsp_free_location;
    end
  end

  // Caches

  wire cache_side = o_side;

  always @(posedge clk) begin
    if (!rst_n) begin
      lc_valid_reg <= 2'b00;
      lc_dirty_reg <= 2'b00;
      ac_valid_reg <= 2'b00;
      ac_dirty_reg <= 2'b00;
    end else begin
      // Write-backs leave the entry clean
      if (lvl_fire && lvl_src_fl) lc_dirty_reg[flush_lvl_side] <= 1'b0;
      if (agg_fire && agg_src_fl) ac_dirty_reg[flush_agg_side] <= 1'b0;

      // A replaced entry moves to the victim buffer until written back
      if (n_lvl_wb) lc_dirty_reg[o_side] <= 1'b0;
      if (n_agg_wb) ac_dirty_reg[e_side] <= 1'b0;

      // Reads fill the entry of their side
      if (lvl_rsp_read) lc_valid_reg[w_side_reg] <= 1'b1;
      if (agg_rsp_valid) ac_valid_reg[w_side_reg] <= 1'b1;

      // Flushed entries are dropped
      if (issue_go && c_is_notice) begin
        lc_valid_reg <= 2'b00;
        ac_valid_reg <= 2'b00;
      end else if (issue_go && c_is_add && a_inband) begin
        lc_valid_reg <= lc_valid_reg & ~lc_drop;
      end

      // Committed changes stay in the cache until written back
      if (commit_fire && add_ok) ac_dirty_reg[c_side] <= 1'b1;
      if (commit_fire && rem_ok) begin
        ac_dirty_reg[cache_side] <= 1'b1;
        if (r_inband) lc_dirty_reg[cache_side] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (n_lvl_wb) begin
      vl_loc_reg   <= lc_loc_reg[o_side];
      vl_entry_reg <= lc_entry_reg[o_side];
    end
    if (n_agg_wb) begin
      va_instr_reg <= ac_instr_reg[e_side];
      va_side_reg  <= e_side;
      va_entry_reg <= ac_entry_reg[e_side];
    end
    if (lvl_rsp_read) begin
      lc_entry_reg[w_side_reg] <= lvl_rsp_read_entry;
      lc_loc_reg[w_side_reg]   <= w_loc_reg;
    end
    if (agg_rsp_valid) begin
      ac_entry_reg[w_side_reg] <= agg_rsp_entry;
      ac_instr_reg[w_side_reg] <= w_instr_reg;
    end
    if (commit_fire && add_ok) begin
      ac_entry_reg[c_side] <= a_agg_next;
    end
    if (commit_fire && rem_ok) begin
      ac_entry_reg[cache_side] <= r_agg_next;
      if (r_inband) lc_entry_reg[cache_side] <= r_new_lvl;
    end
  end

  // Deferred link, level write queue, bitmap queue, live count

  always @(posedge clk) begin
    if (!rst_n) begin
      link_pending_reg <= 1'b0;
      lq_valid_reg     <= 1'b0;
      bq_valid_reg     <= 1'b0;
      orders_live_reg  <= {LIVE_W{1'b0}};
      insert_age_reg   <= 2'd0;
    end else begin
      if (commit_fire && add_ok && a_old_tail_valid) link_pending_reg <= 1'b1;
      else if (link_done) link_pending_reg <= 1'b0;

      if (commit_fire && add_ok && a_inband) lq_valid_reg <= 1'b1;
      else if (lvl_req_ready) lq_valid_reg <= 1'b0;

      if (commit_fire && ((add_ok && a_new_level) || (rem_ok && rem_level_empty)))
        bq_valid_reg <= 1'b1;
      else if (bmp_req_ready) bq_valid_reg <= 1'b0;

      if (commit_fire && add_ok) orders_live_reg <= orders_live_reg + 1'b1;
      else if (commit_fire && rem_ok && r_complete) orders_live_reg <= orders_live_reg - 1'b1;

      if (oid_fire && oid_src_ins && a_accept) insert_age_reg <= 2'd3;
      else if (insert_age_reg != 2'd0) insert_age_reg <= insert_age_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (commit_fire && add_ok) begin
      link_addr_reg <= aq_tail;
      link_data_reg <= free_handle;
    end
    if (commit_fire && add_ok && a_inband) begin
      lq_loc_reg    <= a_lvl_loc;
      lq_entry_reg  <= a_lvl_entry;
      lq_create_reg <= a_new_level;
    end
    if (commit_fire && ((add_ok && a_new_level) || (rem_ok && rem_level_empty))) begin
      bq_set_reg   <= add_ok;
      bq_instr_reg <= add_ok ? c_instr : o_instr;
      bq_side_reg  <= add_ok ? c_side : o_side;
      bq_tick_reg  <= add_ok ? c_tick : o_tick;
    end
  end

  assign orders_live = orders_live_reg;

  // Message queue

  wire                   msgq_valid;
  wire [     MSGQ_W-1:0] msgq_data;
  wire                   msgq_has_msg = msgq_data[MSGQ_W-2];
  wire                   msgq_has_notice = msgq_data[MSGQ_W-1];
  wire                   msgq_pop = msgq_valid && (!msgq_has_msg || m_msg_ready);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MSG_COUNT_W-1:0] msgq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bw_fifo #(
      .WIDTH  (MSGQ_W),
      .DEPTH  (MSG_DEPTH),
      .COUNT_W(MSG_COUNT_W)
  ) u_msgq (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(commit_fire && (msg_valid || notice_valid)),
      .s_ready(msgq_ready),
      .s_data ({notice_valid, msg_valid, notice_data, msg_data}),
      .m_valid(msgq_valid),
      .m_ready(msgq_pop),
      .m_data (msgq_data),
      .count  (msgq_count)
  );

  assign m_msg_valid  = msgq_valid && msgq_has_msg;
  assign m_msg_data   = msgq_data[`BW_MSG_W-1:0];
  assign commit_valid = msgq_valid && msgq_has_notice && (!msgq_has_msg || m_msg_ready);
  assign commit_data  = msgq_data[`BW_MSG_W+:`BW_COMMIT_W];

endmodule
