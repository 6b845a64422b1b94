// Book engine checker

`include "bw_defs.vh"

module bw_eng_checker #(
    parameter integer NUM_ORDERS = 32768
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    init_done,
    input wire                    s_rec_valid,
    input wire                    s_rec_ready,
    input wire                    s_unx_valid,
    input wire                    s_unx_ready,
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
    input wire       alone_cached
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
      !(s_rec_valid && s_rec_ready && s_unx_valid && s_unx_ready));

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

  c_alone_removal :
  cover property (@(posedge clk) disable iff (!rst_n) alone_commit);

  c_notice_with_message :
  cover property (@(posedge clk) disable iff (!rst_n) commit_valid && m_msg_valid && m_msg_ready);

endmodule

bind bw_eng bw_eng_checker #(
    .NUM_ORDERS(NUM_ORDERS)
) u_bw_eng_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .init_done         (init_done),
    .s_rec_valid       (s_rec_valid),
    .s_rec_ready       (s_rec_ready),
    .s_unx_valid       (s_unx_valid),
    .s_unx_ready       (s_unx_ready),
    .m_msg_valid       (m_msg_valid),
    .m_msg_ready       (m_msg_ready),
    .m_msg_data        (m_msg_data),
    .commit_valid      (commit_valid),
    .commit_code       (commit_data[`BW_COMMIT_CODE]),
    .orders_live       (orders_live),
    .free_handles      (free_handles),
    .ors_push          (u_ost.lookup_push),
    .ors_fifo_ready    (u_ost.lookup_room),
    .free_take         (u_ost.free_take),
    .free_give         (u_ost.free_give),
    .free_ready        (u_ost.free_ready),
    .free_available    (u_ost.free_available),
    .lvl_rsp_valid     (u_ost.lvl_rsp_valid),
    .lvl_wait          (u_ost.level_count_reg != 2'd0),
    .agg_rsp_valid     (u_ost.agg_rsp_valid),
    .agg_wait          (u_ost.totals_wait_reg),
    .fill_commit       (u_ost.commit_fire && u_ost.op_is_fill && u_ost.remove_ok),
    .fill_qty          (u_ost.op_fill_qty),
    .order_remaining   (u_ost.order_remaining_now),
    .level_write_push  (u_ost.level_write_push),
    .level_write_ready (u_ost.level_write_ready),
    .bitmap_write_push (u_ost.bitmap_write_push),
    .bitmap_write_ready(u_ost.bitmap_side_ready[u_ost.u_writes.bitmap_push_side]),
    .level_write_count (u_ost.level_write_count),
    .queue_removed     (u_ost.queue_removed),
    .queue_created     (u_ost.queue_created),
    .notice_commit     (u_ost.commit_fire && u_ost.op_is_notice),
    .writes_drained    (u_ost.writes_drained),
    .alone_commit      (u_ost.commit_fire && u_ost.remove_ok && u_ost.rem_alone),
    .alone_empties     (u_ost.remove_level_empty),
    .alone_cached      (u_ost.alone_cached)
);
