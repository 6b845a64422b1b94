// Book engine checker

`include "bw_defs.vh"

module bw_eng_checker #(
    parameter integer NUM_ORDERS = 32768,
    parameter integer NUM_LEVELS = 8192
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    init_done,
    input wire                    s_rec_valid,
    input wire                    s_rec_ready,
    input wire                    s_unx_valid,
    input wire                    s_unx_ready,
    input wire                    s_unx_light,
    input wire                    s_unx_uncross,
    input wire                    s_end_valid,
    input wire                    s_end_ready,
    input wire [`BW_OPCODE_W-1:0] s_end_code,
    input wire                    end_waiting,
    input wire                    record_next,
    input wire                    arb_grant_ok,
    input wire                    store_take,
    input wire [`BW_OPCODE_W-1:0] store_take_code,
    input wire [ `BW_INSTR_W-1:0] store_take_instr,
    input wire [  `BW_TIME_W-1:0] store_take_aux,
    input wire [`BW_OPCODE_W-1:0] store_commit_code,
    input wire [ `BW_INSTR_W-1:0] store_commit_instr,
    input wire [  `BW_TIME_W-1:0] store_commit_aux,
    input wire                    store_parked,
    input wire                    s_ind_valid,
    input wire                    s_ind_ready,
    input wire                    uncross_due,
    input wire                    m_msg_valid,
    input wire                    m_msg_ready,
    input wire [   `BW_MSG_W-1:0] m_msg_data,
    input wire                    commit_valid,
    input wire [`BW_OPCODE_W-1:0] commit_code,
    input wire [            15:0] orders_live,
    input wire [            15:0] free_handles,

    // Order store internals
    input wire                 ors_push,
    input wire                 ors_fifo_ready,
    input wire                 free_take,
    input wire                 free_give,
    input wire                 free_ready,
    input wire                 free_available,
    input wire                 lvl_rsp_valid,
    input wire                 lvl_wait,
    input wire                 agg_rsp_valid,
    input wire                 agg_wait,
    input wire                 fill_commit,
    input wire [`BW_QTY_W-1:0] fill_qty,
    input wire [`BW_QTY_W-1:0] order_remaining,

    // Level and bitmap write queues
    input wire       level_write_push,
    input wire       level_write_ready,
    input wire       bitmap_write_push,
    input wire       bitmap_write_ready,
    input wire [2:0] level_write_count,
    input wire [2:0] queue_removed,
    input wire [2:0] queue_created,
    input wire       notice_commit,
    input wire       writes_drained,
    input wire       alone_commit,
    input wire       alone_empties,
    input wire       alone_cached,

    // Modify, export and indicative
    input wire                   commit_fire,
    input wire                   unlink_fire,
    input wire                   unlinked,
    input wire                   walk_busy,
    input wire                   modify_commit,
    input wire                   modify_ok,
    input wire                   modify_keep,
    input wire                   modify_same_level,
    input wire [            2:0] modify_reason_class,
    input wire                   store_static_write,
    input wire                   store_qty_write,
    input wire                   store_next_write,
    input wire                   store_prev_write,
    input wire                   free_change,
    input wire                   cache_change,
    input wire [  `BW_QTY_W-1:0] modify_qty,
    input wire [  `BW_QTY_W-1:0] order_qty_before,
    input wire                   peek_commit,
    input wire                   indicative_commit,
    input wire                   indicative_match,
    input wire                   msg_push,
    input wire                   ind_dropped,
    input wire                   lvl_req_fire,
    input wire                   lvl_req_write,
    input wire                   lvl_change_valid,
    input wire                   sync_commit,
    input wire                   cache_dirty,
    input wire                   book_change,

    // Order classes and price levels
    input wire [15:0] levels_live,
    input wire        place_commit,
    input wire        place_io_level,
    input wire        place_io_order,
    input wire        place_new_level,
    input wire        place_new_price,
    input wire        io_accept,
    input wire        io_in_band,
    input wire        walk_cache_removal,
    input wire        walk_flag,
    input wire        cache_sibling,
    input wire        expire_commit,
    input wire        expire_first,
    input wire        expire_frees,

    // Level read ahead, the victim buffers and the held previous-link write
    input wire                     ahead_read,
    input wire [`BW_LVL_LOC_W-1:0] ahead_read_location,
    input wire [`BW_LVL_LOC_W-1:0] order_level_location,
    input wire                     ahead_op_side,
    input wire                     order_side,
    input wire                     ahead_take,
    input wire                     ahead_serve,
    input wire                     ahead_serve_take,
    input wire                     ahead_find_held,
    input wire                     ahead_find_live,
    input wire                     level_read_sent,
    input wire                     level_read_owed,
    input wire [              1:0] ahead_held_cached,
    input wire [              5:0] ahead_wait,
    input wire [              5:0] ahead_live,
    input wire [6*`BW_LVL_LOC_W-1:0] ahead_locations,
    input wire                     ahead_arriving,
    input wire [              2:0] ahead_arriving_index,
    input wire [              1:0] level_tags,
    input wire                     level_issue,
    input wire                     victim_load,
    input wire                     victim_side,
    input wire [              1:0] victim_busy,
    input wire                     capture_wait,
    input wire                     read_sent,
    input wire                     other_write_sent,
    input wire [`BW_LVL_LOC_W-1:0] write_location,
    input wire [`BW_LVL_LOC_W-1:0] victim_location_buy,
    input wire [`BW_LVL_LOC_W-1:0] victim_location_sell,
    input wire                     prev_read,
    input wire [ `BW_HANDLE_W-1:0] prev_read_handle,
    input wire [ `BW_HANDLE_W-1:0] prev_write_handle,
    input wire                     prev_write_valid,
    input wire [ `BW_HANDLE_W-1:0] prev_write_link,
    input wire                     prev_out_valid,
    input wire [ `BW_HANDLE_W-1:0] prev_out_link
);

  wire [`BW_OPCODE_W-1:0] notice_code = commit_code;

  // Every handle is either free or held by a live order
  a_handles_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) (32'(free_handles) + 32'(orders_live)) == NUM_ORDERS);

  // A message waiting for egress holds still
  a_msg_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_msg_valid && !m_msg_ready |=> m_msg_valid && $stable(
      m_msg_data
  ));

  // Notices only for the ops that carry one
  a_notice_codes :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |->
      (notice_code == `BW_OP_UNCROSS) || (notice_code == `BW_OP_STATE) ||
      (notice_code == `BW_OP_AUCTION) || (notice_code == `BW_OP_EXTENSION) ||
      (notice_code == `BW_OP_FENCE) || (notice_code == `BW_OP_DONE));

  // One grant per cycle, none before the tables are cleared
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s_rec_valid && s_rec_ready && s_unx_valid && s_unx_ready) &&
      !(s_end_valid && s_end_ready && ((s_rec_valid && s_rec_ready) || (s_unx_valid && s_unx_ready))));

  // The phase unit's own input carries only UNCROSS ops, and holds a waiting one still
  a_end_uncross_only :
  assert property (@(posedge clk) disable iff (!rst_n) s_end_valid |-> s_end_code == `BW_OP_UNCROSS);

  a_end_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_end_valid && !s_end_ready |=> s_end_valid && $stable(
      s_end_code
  ));

  // A waiting UNCROSS op goes ahead of every record op, and of every uncross op but a light one
  a_end_before_records :
  assert property (@(posedge clk) disable iff (!rst_n) s_end_valid |-> !(s_rec_valid && s_rec_ready));

  a_end_before_heavy :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_end_valid && s_unx_valid && s_unx_ready |-> s_unx_light);

  // A waiting record op sees at most seven uncross grants, leaving out a light op
  // granted ahead of a waiting UNCROSS op, and a waiting light op at most 31 record grants
  localparam integer RECORD_WAIT_MAX = 7;
  localparam integer LIGHT_WAIT_MAX = 31;
  integer record_waited;
  integer light_waited;

  always @(posedge clk) begin
    if (!rst_n || !s_rec_valid || s_rec_ready) record_waited <= 0;
    else if (s_unx_valid && s_unx_ready && !s_end_valid) record_waited <= record_waited + 1;
    if (!rst_n || !s_unx_valid || !s_unx_light || s_unx_ready) light_waited <= 0;
    else if (s_rec_valid && s_rec_ready) light_waited <= light_waited + 1;
  end

  a_record_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) record_waited <= RECORD_WAIT_MAX);

  a_light_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) light_waited <= LIGHT_WAIT_MAX);

  // A waiting light op sees at most 33 record and UNCROSS grants: 31 before it is owed
  // its turn, one UNCROSS op that then passes it, and one record op granted in the window
  // after seven uncross grants
  localparam integer LIGHT_OWED = 31;
  localparam integer LIGHT_TURN_MAX = 33;
  integer light_turns;

  always @(posedge clk) begin
    if (!rst_n || !s_unx_valid || !s_unx_light || s_unx_ready) light_turns <= 0;
    else light_turns <= light_turns + int'(s_end_valid && s_end_ready) + int'(s_rec_valid && s_rec_ready);
  end

  a_light_turn_bound :
  assert property (@(posedge clk) disable iff (!rst_n) light_turns <= LIGHT_TURN_MAX);

  // A light op granted ahead of a waiting UNCROSS op has let one pass after it was owed
  a_light_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_end_valid && s_unx_valid && s_unx_ready |-> light_turns > LIGHT_OWED);

  // A waiting UNCROSS op sees at most one light grant, that of a light op owed its turn
  // after another UNCROSS op passed it
  localparam integer UNCROSS_LIGHT_MAX = 1;
  integer uncross_light_waited;

  always @(posedge clk) begin
    if (!rst_n || !s_end_valid || s_end_ready) uncross_light_waited <= 0;
    else if (s_unx_valid && s_unx_ready && s_unx_light) uncross_light_waited <= uncross_light_waited + 1;
  end

  a_uncross_light_bound :
  assert property (@(posedge clk) disable iff (!rst_n) uncross_light_waited <= UNCROSS_LIGHT_MAX);

  // From the grant of an UNCROSS op until its notice, and while allocation says an
  // uncross is due, a record op goes only after seven uncross grants in a row, and no
  // indicative op enters. Seven UNCROSS ops can be open at once: the arbiter register,
  // the order store slot, next, current, and three notices queued behind a message
  // that egress holds.
  localparam int INSIDE_MAX = 7;
  integer uncross_inside;
  logic   uncross_notice;
  logic   uncross_hold;

  assign uncross_notice = commit_valid && (notice_code == `BW_OP_UNCROSS);
  assign uncross_hold   = uncross_due || (uncross_inside != 0);

  always @(posedge clk) begin
    if (!rst_n) uncross_inside <= 0;
    else
      uncross_inside <= uncross_inside + int'(s_end_valid && s_end_ready) +
          int'(s_unx_valid && s_unx_ready && s_unx_uncross) - int'(uncross_notice);
  end

  a_uncross_inside_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) uncross_inside >= 0 && uncross_inside <= INSIDE_MAX);

  a_notice_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) uncross_notice |-> uncross_inside != 0);

  a_hold_records :
  assert property (@(posedge clk) disable iff (!rst_n)
      uncross_hold && s_rec_valid && s_rec_ready |-> record_waited == RECORD_WAIT_MAX);

  a_hold_no_indicative :
  assert property (@(posedge clk) disable iff (!rst_n) uncross_hold |-> !(s_ind_valid && s_ind_ready));

  c_record_held_for_uncross :
  cover property (@(posedge clk) disable iff (!rst_n)
      uncross_hold && !uncross_due && s_rec_valid && !s_rec_ready);

  c_record_after_seven_in_hold :
  cover property (@(posedge clk) disable iff (!rst_n) uncross_hold && s_rec_valid && s_rec_ready);

  // An UNCROSS op passes other instruments' ops in the order store, never its own
  // instrument's. Each op taken commits once, so counts per instrument tell whether every
  // op taken ahead of the UNCROSS op has committed before it, and none taken after it.
  // Phase control sends one UNCROSS op per instrument at a time. A second one, as a unit
  // test can send, is not followed.
  localparam integer INSTR_SLOTS = 1 << `BW_INSTR_W;
  integer taken_ops[INSTR_SLOTS];
  integer done_ops[INSTR_SLOTS];
  integer ahead_ops[INSTR_SLOTS];
  logic [INSTR_SLOTS-1:0] uncross_waiting;
  wire store_commit = u_ost.u_ctrl.commit_fire;
  wire take_uncross = store_take && store_take_code == `BW_OP_UNCROSS;
  wire commit_uncross = store_commit && store_commit_code == `BW_OP_UNCROSS;
  wire take_followed = take_uncross && !uncross_waiting[store_take_instr];

  // An ACK, and a REJECT of an instrument number past the table, belong to no
  // instrument and may be passed
  function automatic logic no_instr(input logic [`BW_OPCODE_W-1:0] code, input logic [`BW_TIME_W-1:0] aux);
    return (code == `BW_OP_ACK) || ((code == `BW_OP_REJECT) && (aux[15:`BW_INSTR_W] != 0));
  endfunction
  wire take_own = store_take && !no_instr(store_take_code, store_take_aux);
  wire commit_own = store_commit && !no_instr(store_commit_code, store_commit_aux);

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < INSTR_SLOTS; i++) begin
        taken_ops[i] <= 0;
        done_ops[i]  <= 0;
        ahead_ops[i] <= 0;
      end
      uncross_waiting <= '0;
    end else begin
      if (take_own && !take_uncross) taken_ops[store_take_instr] <= taken_ops[store_take_instr] + 1;
      if (commit_own && !commit_uncross)
        done_ops[store_commit_instr] <= done_ops[store_commit_instr] + 1;
      if (take_followed) begin
        ahead_ops[store_take_instr] <= taken_ops[store_take_instr];
        uncross_waiting[store_take_instr] <= 1'b1;
      end
      if (commit_uncross) uncross_waiting[store_commit_instr] <= 1'b0;
    end
  end

  a_uncross_after_own_ops :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_uncross && uncross_waiting[store_commit_instr] |->
      done_ops[store_commit_instr] == ahead_ops[store_commit_instr]);

  a_own_ops_not_passed :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_own && !commit_uncross && uncross_waiting[store_commit_instr] |->
      done_ops[store_commit_instr] < ahead_ops[store_commit_instr]);

  c_uncross_parks_next :
  cover property (@(posedge clk) disable iff (!rst_n) store_parked);

  c_uncross_passes_record :
  cover property (@(posedge clk) disable iff (!rst_n) s_end_valid && s_end_ready && s_rec_valid);

  // A light op burst holds a record op back
  c_record_behind_burst :
  cover property (@(posedge clk) disable iff (!rst_n) record_waited >= 2);

  // While phase control flags a reached end that has not been sent, a waiting record op
  // goes ahead of a light op that is not owed its turn, and no light op is granted in a
  // cycle in which phase control may push a record op
  a_waiting_end_records_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_waiting && !uncross_hold && s_rec_valid && s_unx_valid && s_unx_light && s_unx_ready |->
      light_turns >= LIGHT_OWED);

  a_waiting_end_light_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_waiting && record_next && s_unx_valid && s_unx_light |-> !s_unx_ready);

  // A flagged end leaves at most three free grant slots in a row empty while a light op
  // waits and phase control pushes no record op
  localparam integer SLOTS_LEFT_MAX = 3;
  integer slots_left;
  wire slot_left = arb_grant_ok && s_unx_valid && s_unx_light && !s_unx_ready &&
      !(s_rec_valid && s_rec_ready) && !(s_end_valid && s_end_ready) && !(end_waiting && record_next);

  always @(posedge clk) begin
    if (!rst_n || !slot_left) slots_left <= 0;
    else slots_left <= slots_left + 1;
  end

  a_waiting_end_slots_left :
  assert property (@(posedge clk) disable iff (!rst_n) slots_left <= SLOTS_LEFT_MAX)
  else $error("%0d free grant slots in a row left empty for a flagged end", slots_left);

  // A free grant slot is never left empty while a record op waits for a flagged end,
  // unless the record op hint holds a light op that is owed its turn
  a_waiting_end_record_not_left :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_waiting && !uncross_hold && !record_next && s_rec_valid && arb_grant_ok |->
      s_rec_ready || (s_end_valid && s_end_ready) || (s_unx_valid && s_unx_ready));

  c_record_ahead_for_end :
  cover property (@(posedge clk) disable iff (!rst_n)
      end_waiting && !uncross_hold && s_rec_valid && s_rec_ready && s_unx_valid && s_unx_light);

  a_no_grant_in_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((s_rec_valid && s_rec_ready) || (s_unx_valid && s_unx_ready)) |-> init_done);

  // Nothing leaves while the tables are being cleared
  a_quiet_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !m_msg_valid && !commit_valid);

  // Lookup results always find room
  a_lookup_room :
  assert property (@(posedge clk) disable iff (!rst_n) ors_push |-> ors_fifo_ready);

  // Handles leave and return only when the free list can take it
  a_take_available :
  assert property (@(posedge clk) disable iff (!rst_n) free_take |-> free_available && free_ready);

  a_give_ready :
  assert property (@(posedge clk) disable iff (!rst_n) free_give |-> free_ready && !free_take);

  a_orders_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(orders_live) <= NUM_ORDERS);

  // Storage responses only answer a request of the current op
  a_level_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) lvl_rsp_valid |-> lvl_wait);

  a_totals_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) agg_rsp_valid |-> agg_wait);

  // A fill never exceeds what remains of its order
  a_fill_within_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_commit |-> (fill_qty != 0) && (fill_qty <= order_remaining));

  // Queued writes always find room, and a notice leaves none behind
  a_level_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) level_write_push |-> level_write_ready);

  a_bitmap_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) bitmap_write_push |-> bitmap_write_ready);

  a_held_counts_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(queue_removed) + 32'(queue_created)) <= 32'(level_write_count));

  a_notice_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) notice_commit |-> writes_drained);

  // A fill removing its level unread empties that level and bypasses a cached copy
  a_alone_empties_level :
  assert property (@(posedge clk) disable iff (!rst_n) alone_commit |-> alone_empties && !alone_cached);

  // A modify that keeps its place writes only the order's quantities, never its links
  a_modify_keep_links :
  assert property (@(posedge clk) disable iff (!rst_n)
      modify_commit && modify_ok && modify_keep |->
      !store_next_write && !store_prev_write && !store_static_write && store_qty_write);

  a_modify_keep_lowers :
  assert property (@(posedge clk) disable iff (!rst_n)
      modify_commit && modify_ok && modify_keep |-> modify_qty <= order_qty_before);

  // A rejected modify changes nothing
  a_modify_reject_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      modify_commit && !modify_ok |->
      !store_next_write && !store_prev_write && !store_static_write && !store_qty_write &&
      !level_write_push && !bitmap_write_push && !cache_change && !free_change);

  // Only a moving modify unlinks, and it places its order in the very next cycle
  // with the walkers held off in between
  a_unlink_is_move :
  assert property (@(posedge clk) disable iff (!rst_n)
      unlink_fire |-> modify_ok && !modify_keep && !commit_fire);

  a_place_follows_unlink :
  assert property (@(posedge clk) disable iff (!rst_n) unlink_fire |=> commit_fire && modify_commit);

  a_walkers_held :
  assert property (@(posedge clk) disable iff (!rst_n) unlinked |-> !walk_busy);

  // An iceberg's first export message changes nothing
  a_export_first_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      peek_commit |->
      !store_next_write && !store_prev_write && !store_static_write && !store_qty_write &&
      !level_write_push && !bitmap_write_push && !cache_change && !free_change);

  // An indicative gives a message exactly when its epoch matches, else a drop
  a_indicative_message :
  assert property (@(posedge clk) disable iff (!rst_n)
      indicative_commit && !sync_commit |->
      (msg_push == indicative_match) && (ind_dropped == !indicative_match));

  // A sync op commits with every change of the ops before it in the tables
  a_sync_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_commit |-> writes_drained && !cache_dirty && !msg_push && !ind_dropped);

  // The registered sync pulse still marks a book the tables hold
  a_sync_quiet_after :
  assert property (@(posedge clk) disable iff (!rst_n) sync_commit |=> !book_change && !unlink_fire);

  a_drop_only_indicative :
  assert property (@(posedge clk) disable iff (!rst_n) ind_dropped |-> indicative_commit);

  // Every level write is announced, and nothing else is
  a_level_notice :
  assert property (@(posedge clk) disable iff (!rst_n)
      lvl_change_valid == (lvl_req_fire && lvl_req_write));

  // Live price levels never exceed the limit
  a_price_levels_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(levels_live) <= NUM_LEVELS);

  // An order joins a level of its own class, and an IO order only an in-band one
  a_level_class :
  assert property (@(posedge clk) disable iff (!rst_n) place_commit |-> place_io_level == place_io_order);

  a_io_in_band :
  assert property (@(posedge clk) disable iff (!rst_n) io_accept |-> io_in_band);

  // A walker's sibling flag agrees with the engine's own view of a level it holds
  a_walk_sibling :
  assert property (@(posedge clk) disable iff (!rst_n) walk_cache_removal |-> walk_flag == cache_sibling);

  // An expiry is a single op that frees its order
  a_expire_frees :
  assert property (@(posedge clk) disable iff (!rst_n) expire_commit |-> !expire_first && expire_frees);

  // A fill that may take a level read ahead names the level its order sits on
  a_ahead_location :
  assert property (@(posedge clk) disable iff (!rst_n)
      ahead_read |-> (ahead_read_location == order_level_location) && (ahead_op_side == order_side));

  // A held read ahead never copies the level its side's cache holds
  a_ahead_not_cached :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_held_cached == 2'b00);

  // A read ahead answers the entry that sent it, and at most three level requests are in flight
  a_ahead_answer_owned :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_arriving |-> ahead_wait[ahead_arriving_index]);

  // No two read-ahead entries of a side want, await or hold the same level
  function automatic bit ahead_repeated(input bit [5:0] live, input bit [6*`BW_LVL_LOC_W-1:0] locations);
    ahead_repeated = 1'b0;
    for (int a = 0; a < 6; a++)
      for (int b = a + 1; b < 6; b++)
        if ((a / 3 == b / 3) && live[a] && live[b] &&
            (locations[a*`BW_LVL_LOC_W+:`BW_LVL_LOC_W] == locations[b*`BW_LVL_LOC_W+:`BW_LVL_LOC_W]))
          ahead_repeated = 1'b1;
  endfunction

  a_ahead_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !ahead_repeated(ahead_live, ahead_locations));

  // A level read that a live read-ahead entry serves sends no read of its own, and takes
  // only a held entry. The serve is still flagged in the cycle its entry is found
  // dropped, and the op then sends its read or keeps it to send.
  a_serve_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_serve && ahead_find_live |-> !level_read_sent);

  a_serve_lost_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      ahead_serve && !ahead_find_live |-> level_read_sent || level_read_owed);

  a_serve_takes_held :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_serve_take |-> ahead_serve && ahead_find_held);

  // Every previous link the engine reads is the one its ops last wrote to that handle,
  // whether it comes from the RAM or from the held write
  localparam integer LINK_W = `BW_HANDLE_W + 1;
  bit [LINK_W-1:0] prev_shadow[NUM_ORDERS];
  bit prev_shadow_known[NUM_ORDERS];
  bit prev_check_reg;
  bit [LINK_W-1:0] prev_expect_reg;
  wire [LINK_W-1:0] prev_written = {prev_write_valid, prev_write_link};

  always @(posedge clk) begin
    if (!rst_n) begin
      prev_check_reg <= 1'b0;
      for (int h = 0; h < NUM_ORDERS; h++) prev_shadow_known[h] = 1'b0;
    end else begin
      prev_check_reg <= 1'b0;
      if (prev_read && (int'(prev_read_handle) < NUM_ORDERS)) begin
        if (store_prev_write && (prev_write_handle == prev_read_handle)) begin
          prev_check_reg  <= 1'b1;
          prev_expect_reg <= prev_written;
        end else if (prev_shadow_known[prev_read_handle]) begin
          prev_check_reg  <= 1'b1;
          prev_expect_reg <= prev_shadow[prev_read_handle];
        end
      end
      if (store_prev_write && (int'(prev_write_handle) < NUM_ORDERS)) begin
        prev_shadow[prev_write_handle] = prev_written;
        prev_shadow_known[prev_write_handle] = 1'b1;
      end
    end
  end

  a_prev_read_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_check_reg |-> ({prev_out_valid, prev_out_link} == prev_expect_reg));

  a_level_tags_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) (level_tags == 2'd3) && level_issue |-> lvl_rsp_valid);

  // A side's victim buffer takes an entry only once its last one has been written back,
  // and a read that waits for the buffers is sent only after
  a_victim_free :
  assert property (@(posedge clk) disable iff (!rst_n) victim_load |-> !victim_busy[victim_side]);

  a_read_after_victim :
  assert property (@(posedge clk) disable iff (!rst_n) read_sent |-> !capture_wait && (victim_busy == 2'b00));

  // No other write reaches a level whose write-back still waits in a victim buffer
  a_victim_written_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      other_write_sent |-> (!victim_busy[0] || (write_location != victim_location_buy)) &&
      (!victim_busy[1] || (write_location != victim_location_sell)));

  a_take_without_wait :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_take && !ahead_serve |-> !capture_wait);

  c_ahead_taken :
  cover property (@(posedge clk) disable iff (!rst_n) ahead_take);

  c_ahead_replaces_dirty :
  cover property (@(posedge clk) disable iff (!rst_n) ahead_take && victim_load);

  c_read_waits_for_victim :
  cover property (@(posedge clk) disable iff (!rst_n) capture_wait);

  c_level_beside_other_class :
  cover property (@(posedge clk) disable iff (!rst_n) place_commit && place_new_level && !place_new_price);

  c_expire :
  cover property (@(posedge clk) disable iff (!rst_n) expire_commit);

  c_walk_removal_with_sibling :
  cover property (@(posedge clk) disable iff (!rst_n) walk_cache_removal && cache_sibling);

  c_modify_keep :
  cover property (@(posedge clk) disable iff (!rst_n) modify_commit && modify_ok && modify_keep);

  c_modify_move_same_level :
  cover property (@(posedge clk) disable iff (!rst_n)
      modify_commit && modify_ok && !modify_keep && modify_same_level);

  c_modify_move :
  cover property (@(posedge clk) disable iff (!rst_n)
      modify_commit && modify_ok && !modify_keep && !modify_same_level);

  c_modify_reject_change :
  cover property (@(posedge clk) disable iff (!rst_n) modify_commit && (modify_reason_class == 3'd1));

  c_modify_reject_level_full :
  cover property (@(posedge clk) disable iff (!rst_n) modify_commit && (modify_reason_class == 3'd2));

  c_export_first :
  cover property (@(posedge clk) disable iff (!rst_n) peek_commit);

  c_alone_removal :
  cover property (@(posedge clk) disable iff (!rst_n) alone_commit);

  c_notice_with_message :
  cover property (@(posedge clk) disable iff (!rst_n) commit_valid && m_msg_valid && m_msg_ready);

endmodule

bind bw_eng bw_eng_checker #(
    .NUM_ORDERS(NUM_ORDERS),
    .NUM_LEVELS(NUM_LEVELS)
) u_bw_eng_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .init_done         (init_done),
    .s_rec_valid       (s_rec_valid),
    .s_rec_ready       (s_rec_ready),
    .s_unx_valid       (s_unx_valid),
    .s_unx_ready       (s_unx_ready),
    .s_unx_light       (u_arb.unx_light),
    .s_unx_uncross     (u_arb.unx_code == `BW_OP_UNCROSS),
    .s_end_valid       (s_uncross_valid),
    .s_end_ready       (s_uncross_ready),
    .s_end_code        (s_uncross_data[`BW_OP_CODE]),
    .end_waiting       (end_waiting),
    .record_next       (record_next),
    .arb_grant_ok      (u_arb.grant_ok),
    .store_take        (op_valid && op_ready),
    .store_take_code   (op_data[`BW_OP_CODE]),
    .store_take_instr  (op_data[`BW_OP_INSTR]),
    .store_take_aux    (op_data[`BW_OP_AUX]),
    .store_commit_code (u_ost.u_ctrl.u_decide.op_code),
    .store_commit_instr(u_ost.u_ctrl.u_decide.op_instr),
    .store_commit_aux  (u_ost.u_ctrl.u_decide.op_reg[`BW_OP_AUX]),
    .store_parked      (u_ost.u_ctrl.u_decide.u_front.first_swap),
    .s_ind_valid       (s_ind_valid),
    .s_ind_ready       (s_ind_ready),
    .uncross_due       (uncross_due),
    .m_msg_valid       (m_msg_valid),
    .m_msg_ready       (m_msg_ready),
    .m_msg_data        (m_msg_data),
    .commit_valid      (commit_valid),
    .commit_code       (commit_data[`BW_COMMIT_CODE]),
    .orders_live       (orders_live),
    .free_handles      (free_handles),
    .ors_push          (u_ost.u_ctrl.u_decide.lookup_push),
    .ors_fifo_ready    (u_ost.u_ctrl.u_decide.lookup_room),
    .free_take         (u_ost.u_ctrl.u_apply.free_take),
    .free_give         (u_ost.u_ctrl.u_apply.free_give),
    .free_ready        (u_ost.u_ctrl.u_apply.free_ready),
    .free_available    (u_ost.u_ctrl.u_apply.free_available),
    .lvl_rsp_valid     (u_ost.lvl_rsp_valid),
    .lvl_wait          (u_ost.level_waiting),
    .agg_rsp_valid     (u_ost.agg_rsp_valid),
    .agg_wait          (u_ost.u_cache.totals_wait_reg),
    .fill_commit       (u_ost.u_ctrl.commit_fire && u_ost.u_ctrl.u_decide.op_is_fill && u_ost.u_ctrl.u_apply.remove_ok),
    .fill_qty          (u_ost.u_ctrl.u_decide.op_fill_qty),
    .order_remaining   (u_ost.order_remaining_now),
    .level_write_push  (u_ost.u_ctrl.u_apply.level_write_push),
    .level_write_ready (u_ost.u_ctrl.u_apply.level_write_ready),
    .bitmap_write_push (u_ost.u_ctrl.u_apply.bitmap_write_push),
    .bitmap_write_ready(u_ost.u_ctrl.u_apply.bitmap_side_ready[u_ost.u_ctrl.u_apply.u_writes.bitmap_push_side]),
    .level_write_count (u_ost.u_ctrl.u_apply.level_write_count),
    .queue_removed     (u_ost.queue_removed),
    .queue_created     (u_ost.queue_created),
    .notice_commit     (u_ost.u_ctrl.commit_fire && u_ost.op_is_notice),
    .writes_drained    (u_ost.u_ctrl.u_decide.writes_drained),
    .alone_commit      (u_ost.u_ctrl.commit_fire && u_ost.u_ctrl.u_apply.remove_ok && u_ost.u_ctrl.rem_alone),
    .alone_empties     (u_ost.u_ctrl.u_apply.remove_level_empty),
    .alone_cached      (u_ost.u_ctrl.u_decide.alone_cached),
    .commit_fire       (u_ost.u_ctrl.commit_fire),
    .unlink_fire       (u_ost.u_ctrl.unlink_fire),
    .unlinked          (u_ost.unlinked),
    .walk_busy         (u_ost.walk_any),
    .modify_commit     (u_ost.u_ctrl.commit_fire && u_ost.u_ctrl.op_is_modify),
    .modify_ok         (u_ost.u_ctrl.mod_ok),
    .modify_keep       (u_ost.u_ctrl.mod_keep),
    .modify_same_level (u_ost.u_ctrl.mod_same_level),
    .modify_reason_class(
        (u_ost.u_ctrl.mod_reason == `BW_RSN_MODIFY_CHANGE) ? 3'd1 :
        ((u_ost.u_ctrl.mod_reason == `BW_RSN_LEVEL_TABLE_FULL) ? 3'd2 : 3'd0)),
    .store_static_write(u_ost.static_write),
    .store_qty_write   (u_ost.qty_we),
    .store_next_write  (u_ost.next_we),
    .store_prev_write  (u_ost.prev_we),
    .free_change       (u_ost.u_ctrl.u_apply.free_take || u_ost.u_ctrl.u_apply.free_give),
    .cache_change      (u_ost.remove_to_cache || u_ost.remove_totals || u_ost.place_totals),
    .modify_qty        (u_ost.u_ctrl.op_qty),
    .order_qty_before  (u_ost.order_remaining_now),
    .peek_commit       (u_ost.u_ctrl.commit_fire && u_ost.u_ctrl.u_decide.op_is_peek),
    .indicative_commit (u_ost.u_ctrl.commit_fire && u_ost.u_ctrl.op_is_indicative),
    .indicative_match  (u_ost.u_ctrl.u_apply.epoch_match),
    .msg_push          (u_ost.u_ctrl.commit_fire && u_ost.u_ctrl.u_apply.msg_valid),
    .ind_dropped       (ind_dropped),
    .lvl_req_fire      (u_ost.lvl_req_valid && u_ost.lvl_req_ready),
    .lvl_req_write     (u_ost.lvl_req_cmd == `BW_LVLREQ_WRITE),
    .lvl_change_valid  (lvl_change_valid),
    .sync_commit       (u_ost.u_ctrl.commit_fire && u_ost.u_ctrl.op_is_sync),
    .cache_dirty       ((u_ost.u_cache.level_dirty_reg != 2'b00) || (u_ost.u_cache.totals_dirty_reg != 2'b00) ||
                        u_ost.u_cache.level_wb_todo_reg || u_ost.u_cache.totals_wb_todo_reg),
    .book_change       (u_ost.u_ctrl.u_apply.book_changed),
    .levels_live       (levels_live),
    .place_commit      (u_ost.u_ctrl.commit_fire && u_ost.u_ctrl.u_apply.places_level),
    .place_io_level    (u_ost.u_ctrl.add_level_entry[`BW_LVL_IO]),
    .place_io_order    (u_ost.u_ctrl.op_class == `BW_CLASS_IO),
    .place_new_level   (u_ost.u_ctrl.add_new_level),
    .place_new_price   (u_ost.u_ctrl.add_new_price),
    .io_accept         (u_ost.u_ctrl.commit_fire && (u_ost.u_ctrl.u_apply.add_ok || u_ost.u_ctrl.mod_move_ok) &&
                        (u_ost.u_ctrl.op_class == `BW_CLASS_IO)),
    .io_in_band        (u_ost.add_in_band),
    .walk_cache_removal(u_ost.u_cache.level_update && !u_ost.u_cache.level_update_entry[`BW_LVL_VALID] &&
                        u_ost.u_ctrl.u_decide.op_by_handle),
    .walk_flag         (u_ost.u_ctrl.u_decide.op_flags[`BW_WALK_SIBLING]),
    .cache_sibling     (u_ost.u_cache.order_sibling),
    .expire_commit     (u_ost.u_ctrl.commit_fire && u_ost.u_ctrl.u_decide.op_is_export &&
                        u_ost.u_ctrl.u_decide.op_flags[`BW_EXPORT_EXPIRE]),
    .expire_first      (u_ost.u_ctrl.u_decide.op_flags[`BW_EXPORT_FIRST]),
    .expire_frees      (u_ost.u_ctrl.u_apply.remove_ok && u_ost.u_ctrl.rem_complete),
    .ahead_read        (u_ost.level_ahead_read),
    .ahead_read_location(u_ost.op_level_location),
    .order_level_location(u_ost.order_level_location),
    .ahead_op_side     (u_ost.op_side),
    .order_side        (u_ost.order_side_now),
    .ahead_take        (u_ost.u_cache.ahead_take),
    .ahead_serve       (u_ost.u_cache.serve_reg),
    .ahead_serve_take  (u_ost.u_cache.serve_take),
    .ahead_find_held   (u_ost.u_cache.find_held),
    .ahead_find_live   (u_ost.u_cache.find_live),
    .level_read_sent   (u_ost.u_cache.level_fire && u_ost.u_cache.level_from_read),
    .level_read_owed   (u_ost.u_cache.level_read_todo_next),
    .ahead_held_cached (u_ost.u_cache.ahead_held_cached),
    .ahead_wait        (u_ost.u_cache.u_ahead.wait_reg),
    .ahead_live        (u_ost.u_cache.u_ahead.live),
    .ahead_locations   ({u_ost.u_cache.u_ahead.location_reg[5], u_ost.u_cache.u_ahead.location_reg[4],
                         u_ost.u_cache.u_ahead.location_reg[3], u_ost.u_cache.u_ahead.location_reg[2],
                         u_ost.u_cache.u_ahead.location_reg[1], u_ost.u_cache.u_ahead.location_reg[0]}),
    .ahead_arriving    (u_ost.u_cache.ahead_arriving),
    .ahead_arriving_index(u_ost.u_cache.ahead_arriving_index),
    .level_tags        (u_ost.u_cache.level_count_reg),
    .level_issue       (u_ost.u_cache.level_issue),
    .victim_load       (u_ost.u_cache.new_level_wb),
    .victim_side       (u_ost.u_cache.wb_side),
    .victim_busy       (u_ost.u_cache.level_wb_todo_reg),
    .capture_wait      (u_ost.u_cache.capture_wait_reg),
    .read_sent         (u_ost.u_cache.level_fire && u_ost.u_cache.level_from_read),
    .other_write_sent  (u_ost.u_cache.port_write && !u_ost.u_cache.level_from_wb),
    .write_location    (u_ost.lvl_req_location),
    .victim_location_buy(u_ost.u_cache.victim_level_location_reg[0]),
    .victim_location_sell(u_ost.u_cache.victim_level_location_reg[1]),
    .prev_read         (u_ost.prev_read),
    .prev_read_handle  (u_ost.read_handle_now),
    .prev_write_handle (u_ost.prev_handle),
    .prev_write_valid  (u_ost.prev_link_valid),
    .prev_write_link   (u_ost.prev_link),
    .prev_out_valid    (u_ost.order_prev_valid_now),
    .prev_out_link     (u_ost.order_prev_now)
);
