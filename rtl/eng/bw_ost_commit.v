// Order store commit and writes

`include "bw_defs.vh"

module bw_ost_commit #(
    parameter integer LIVE_W = 16
) (
    input wire clk,
    input wire rst_n,

    // Current op
    input wire                    commit_state,
    input wire                    op_is_add,
    input wire                    op_is_remove,
    input wire                    op_is_sync,
    input wire                    op_side,
    input wire [   `BW_QTY_W-1:0] op_qty,
    input wire [   `BW_QTY_W-1:0] op_disp,
    input wire [`BW_HANDLE_W-1:0] op_handle,
    input wire [`BW_REASON_W-1:0] reject_reason,
    input wire                    unlinked,

    // Placing half
    input wire                    add_accept,
    input wire                    add_owes,
    input wire                    add_in_band,
    input wire                    add_new_level,
    input wire                    add_tail_valid,
    input wire [`BW_HANDLE_W-1:0] add_tail,
    input wire [`BW_HANDLE_W-1:0] place_handle,

    // Removing half
    input wire                    rem_complete,
    input wire                    rem_prev_valid,
    input wire                    rem_prev_ok,
    input wire                    rem_in_band,
    input wire                    rem_empty,
    input wire                    rem_alone,
    input wire [   `BW_QTY_W-1:0] rem_remaining_next,
    input wire                    order_side_now,
    input wire [   `BW_QTY_W-1:0] order_disp,
    input wire [`BW_HANDLE_W-1:0] order_prev_now,
    input wire                    order_next_valid_now,
    input wire [`BW_HANDLE_W-1:0] order_next_now,

    // Modify decisions
    input wire mod_ok,
    input wire mod_keep_ok,
    input wire mod_move_ok,
    input wire mod_same_level,
    input wire mod_clears,

    // Room at the ports a commit writes
    input wire       msg_queue_ready,
    input wire       oid_req_valid,
    input wire       oid_req_ready,
    input wire       walk_busy,
    input wire       free_ready,
    input wire       level_write_ready,
    input wire [1:0] bitmap_side_ready,
    input wire [1:0] bitmap_room_two,
    input wire       link_done,

    output wire add_ok,
    output wire remove_ok,
    output wire remove_level_empty,
    output wire remove_writes_links,
    output wire commit_fire,
    output wire unlink_fire,
    output wire oid_insert,
    output wire inserts_settled,

    // Store writes
    output reg                     static_write,
    output reg                     qty_we,
    output reg  [`BW_HANDLE_W-1:0] qty_handle,
    output reg  [   `BW_QTY_W-1:0] qty_remaining,
    output reg  [   `BW_QTY_W-1:0] qty_displayed,
    output reg                     next_we,
    output reg  [`BW_HANDLE_W-1:0] next_handle,
    output reg                     next_link_valid,
    output reg  [`BW_HANDLE_W-1:0] next_link,
    output reg                     prev_we,
    output reg  [`BW_HANDLE_W-1:0] prev_handle,
    output reg                     prev_link_valid,
    output reg  [`BW_HANDLE_W-1:0] prev_link,
    output wire                    link_pending,
    output wire [`BW_HANDLE_W-1:0] link_handle,
    output wire [`BW_HANDLE_W-1:0] link_next,

    // Free list, caches and write queues
    output reg               free_take,
    output reg               free_give,
    output wire              remove_to_cache,
    output wire              remove_totals,
    output wire              place_totals,
    output wire              places_level,
    output wire              level_write_push,
    output wire              bitmap_set_push,
    output wire              bitmap_write_push,
    output wire [LIVE_W-1:0] orders_live,
    output wire              ind_sync
);

  // Deferred link of the old tail
  reg link_pending_reg;
  reg [`BW_HANDLE_W-1:0] link_handle_reg;
  reg [`BW_HANDLE_W-1:0] link_next_reg;
  reg [LIVE_W-1:0] orders_live_reg;

  // Inserts whose location notices may still be on their way
  reg [1:0] insert_age_reg;

  // Register the sync pulse so the indicative unit never sits on the commit path
  reg ind_sync_reg;

  // Commit

  assign add_ok = op_is_add && add_accept;
  wire add_owed = op_is_add && add_owes;
  assign remove_ok = op_is_remove && (reject_reason == `BW_RSN_NONE);
  assign remove_level_empty = rem_in_band && rem_empty;

  // A move takes room for two bitmap writes of its side before it unlinks
  wire move_bitmap_ok = unlinked ? bitmap_side_ready[op_side] : bitmap_room_two[op_side];
  assign remove_writes_links = remove_ok && (!rem_complete || rem_prev_valid);
  wire commit_ok = msg_queue_ready &&
      (!add_owed || oid_req_ready) &&
      (!(add_ok || remove_writes_links || mod_ok) || !walk_busy) &&
      (!remove_ok || rem_prev_ok) &&
      (!(add_ok || remove_ok || mod_ok) || !link_pending_reg) &&
      (!(add_ok || remove_ok) || free_ready) &&
      (!((add_ok || mod_ok) && add_in_band) || level_write_ready) &&
      (!(add_ok && add_in_band) || bitmap_side_ready[op_side]) &&
      (!mod_move_ok || move_bitmap_ok) &&
      (!(remove_ok && remove_level_empty) || bitmap_side_ready[order_side_now]) &&
      (!(remove_ok && rem_alone) || level_write_ready);

  // A modify that moves its order unlinks it in one cycle and places it in the
  // next, with the walkers held off between the two
  assign unlink_fire = commit_state && commit_ok && mod_move_ok && !unlinked;
  assign commit_fire = commit_state && commit_ok && !(mod_move_ok && !unlinked);

  // Store writes of the committing op; a partly filled iceberg shows at most
  // what remains
  wire [`BW_QTY_W-1:0] disp_left = (order_disp < rem_remaining_next) ? order_disp : rem_remaining_next;
  always @(*) begin
    static_write    = commit_fire && (add_ok || mod_move_ok);
    qty_we          = 1'b0;
    qty_handle      = place_handle;
    qty_remaining   = op_qty;
    qty_displayed   = op_disp;
    next_we         = 1'b0;
    next_handle     = place_handle;
    next_link_valid = 1'b0;
    next_link       = {`BW_HANDLE_W{1'b0}};
    prev_we         = 1'b0;
    prev_handle     = place_handle;
    prev_link_valid = add_tail_valid;
    prev_link       = add_tail;
    if (commit_fire && (add_ok || mod_move_ok)) begin
      qty_we  = 1'b1;
      next_we = 1'b1;
      prev_we = 1'b1;
    end else if (commit_fire && mod_keep_ok) begin
      qty_we = 1'b1;
    end else if (unlink_fire || (commit_fire && remove_ok)) begin
      qty_we          = !rem_complete;
      qty_handle      = op_handle;
      qty_remaining   = rem_remaining_next;
      qty_displayed   = disp_left;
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

  // Order-ID writes: an add's insert or release, a removal's delete; only
  // removals delete and only adds insert, so the two never meet
  assign oid_insert = commit_fire && add_owed;

  // Committed changes to the caches
  assign remove_to_cache = (commit_fire && remove_ok && rem_in_band && !rem_alone) ||
      (unlink_fire && rem_in_band && !mod_same_level);
  assign remove_totals = (commit_fire && (remove_ok || mod_keep_ok)) || unlink_fire;
  assign place_totals = commit_fire && (add_ok || mod_move_ok);

  // Deferred link and live count

  always @(posedge clk) begin
    if (!rst_n) begin
      link_pending_reg <= 1'b0;
      orders_live_reg  <= {LIVE_W{1'b0}};
      insert_age_reg   <= 2'd0;
    end else begin
      if (commit_fire && (add_ok || mod_move_ok) && add_tail_valid) link_pending_reg <= 1'b1;
      else if (link_done) link_pending_reg <= 1'b0;

      if (commit_fire && add_ok) orders_live_reg <= orders_live_reg + 1'b1;
      else if (commit_fire && remove_ok && rem_complete) orders_live_reg <= orders_live_reg - 1'b1;

      if (oid_req_valid && oid_req_ready && oid_insert && add_accept) insert_age_reg <= 2'd3;
      else if (insert_age_reg != 2'd0) insert_age_reg <= insert_age_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (commit_fire && (add_ok || mod_move_ok)) begin
      link_handle_reg <= add_tail;
      link_next_reg   <= place_handle;
    end
  end

  assign link_pending = link_pending_reg;
  assign link_handle = link_handle_reg;
  assign link_next = link_next_reg;
  assign orders_live = orders_live_reg;
  assign inserts_settled = (insert_age_reg == 2'd0);

  // Level and bitmap write queue pushes
  assign places_level = (add_ok || mod_ok) && add_in_band;
  assign level_write_push = commit_fire && (places_level || (remove_ok && rem_alone));
  assign bitmap_set_push = commit_fire && (add_ok || mod_move_ok) && add_new_level;
  wire bitmap_clear_push = (commit_fire && remove_ok && remove_level_empty) || (unlink_fire && mod_clears);
  assign bitmap_write_push = bitmap_set_push || bitmap_clear_push;

  always @(posedge clk) begin
    if (!rst_n) ind_sync_reg <= 1'b0;
    else ind_sync_reg <= commit_fire && op_is_sync;
  end

  assign ind_sync = ind_sync_reg;

endmodule
