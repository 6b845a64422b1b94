// Allocation, purge and export checker

`include "bw_defs.vh"

module bw_alc_checker (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    m_op_valid,
    input logic                    m_op_ready,
    input logic [    `BW_OP_W-1:0] m_op_data,
    input logic                    commit_valid,
    input logic [`BW_COMMIT_W-1:0] commit_data,
    input logic                    dec_valid,
    input logic                    dec_ready,
    input logic                    purge_push,
    input logic                    purge_fifo_ready,
    input logic                    buy_op_valid,
    input logic                    buy_purge,
    input logic                    buy_export,
    input logic                    buy_op_through,
    input logic [   `BW_QTY_W-1:0] buy_op_fill_qty,
    input logic [   `BW_QTY_W-1:0] buy_op_order_qty,
    input logic                    buy_op_push,
    input logic                    buy_op_fifo_ready,
    input logic                    buy_head_push,
    input logic                    buy_head_ready,
    input logic                    buy_level_push,
    input logic                    buy_level_ready,
    input logic                    sell_op_valid,
    input logic                    sell_purge,
    input logic                    sell_export,
    input logic                    sell_op_through,
    input logic [   `BW_QTY_W-1:0] sell_op_fill_qty,
    input logic [   `BW_QTY_W-1:0] sell_op_order_qty,
    input logic                    sell_op_push,
    input logic                    sell_op_fifo_ready,
    input logic                    sell_head_push,
    input logic                    sell_head_ready,
    input logic                    sell_level_push,
    input logic                    sell_level_ready,
    input logic [ `BW_INSTR_W-1:0] dec_instrument,
    input logic                    job_push,
    input logic                    job_room,
    input logic                    job_take,
    input logic                    purge_take,
    input logic                    purge_valid,
    input logic                    job_valid,
    input logic                    head_idle,
    input logic [ `BW_INSTR_W-1:0] job_instrument,
    input logic                    head_op_valid,
    input logic [ `BW_INSTR_W-1:0] head_instrument,
    input logic                    head_send,
    input logic                    first_sent,
    input logic                    buy_ost_req_valid,
    input logic                    buy_ost_req_ready,
    input logic                    buy_ost_rsp_valid,
    input logic                    walker_ost_req_fire,
    input logic                    walker_ost_rsp_valid,
    input logic                    price_req_fire,
    input logic                    price_rsp_take,
    input logic                    walker_hold,
    input logic                    walker_op_ready,
    input logic                    uncross_due,
    input logic                    busy,
    input logic [   `BW_SUM_W-1:0] dec_extra,
    input logic                    dec_io_side,
    input logic [  `BW_TICK_W-1:0] dec_tick,
    input logic                    walk_start,
    input logic                    fill_start,
    input logic                    buy_op_pop,
    input logic                    buy_op_io,
    input logic                    buy_op_sibling,
    input logic                    buy_order_valid,
    input logic                    buy_order_io,
    input logic [ `BW_CLASS_W-1:0] buy_order_class,
    input logic                    buy_io_pass,
    input logic                    buy_lvl_fire,
    input logic [  `BW_TICK_W-1:0] buy_lvl_tick,
    input logic                    buy_bmp_fire,
    input logic                    buy_bmp_io,
    input logic                    sell_op_pop,
    input logic                    sell_op_io,
    input logic                    sell_op_sibling,
    input logic                    sell_order_valid,
    input logic                    sell_order_io,
    input logic [ `BW_CLASS_W-1:0] sell_order_class,
    input logic                    sell_io_pass,
    input logic                    sell_lvl_fire,
    input logic [  `BW_TICK_W-1:0] sell_lvl_tick,
    input logic                    sell_bmp_fire,
    input logic                    sell_bmp_io,
    input logic                    buy_store_read,
    input logic                    sell_store_read,
    input logic                    ahead_hint_valid,
    input logic                    hint_sell_head,
    input logic                    sell_op_level_ahead
);

  localparam int TRACK = 32;
  localparam int TRACK_W = 5;
  localparam int READS = 8;
  localparam int READS_W = 3;
  localparam int STARTS = 4;
  localparam int STARTS_W = 2;

  logic                    op_fire;
  logic [             3:0] op_code;
  logic [     `BW_SUM_W:0] fill_wide;
  logic                    fence_notice;
  logic                    head_code;
  logic                    export_first;
  logic                    job_done;

  // Decided uncrosses by their head ops, oldest first: instrument, trade, hand-off, extension,
  // volume. The front entry is the job whose walks and done op come next.
  logic [ `BW_INSTR_W-1:0] track_instrument     [ TRACK];
  logic [             2:0] track_kind           [ TRACK];
  logic [   `BW_SUM_W-1:0] track_volume         [ TRACK];
  logic [     TRACK_W-1:0] head_ptr_reg;
  logic [     TRACK_W-1:0] done_ptr_reg;
  logic [     TRACK_W-1:0] start_ptr_reg;
  logic [       TRACK_W:0] decided_reg;
  logic [ `BW_INSTR_W-1:0] dec_track_reg        [ TRACK];
  logic [     TRACK_W-1:0] dec_wr_reg;
  logic [     TRACK_W-1:0] dec_rd_reg;
  logic [ `BW_INSTR_W-1:0] sent_track_reg       [ TRACK];
  logic [     TRACK_W-1:0] sent_wr_reg;
  logic                    front_valid;
  logic                    front_trade;
  logic                    front_handoff;
  logic                    front_extension;
  logic [   `BW_SUM_W-1:0] front_volume;

  // Buy order store reads in flight, tagged with their requester (1 for the price read)
  logic                    read_tag_reg         [ READS];
  logic [     READS_W-1:0] read_wr_reg;
  logic [     READS_W-1:0] read_rd_reg;
  logic [       READS_W:0] reads_reg;

  logic                    fence_done_reg;
  logic                    fills_committed_reg;
  logic [     `BW_SUM_W:0] buy_sum_reg;
  logic [     `BW_SUM_W:0] sell_sum_reg;
  logic                    start_purge_reg      [STARTS];
  logic [    STARTS_W-1:0] start_wr_reg;
  logic [    STARTS_W-1:0] start_rd_reg;
  logic [      STARTS_W:0] starts_reg;
  logic                    op_done;
  logic                    first_pending_reg;
  logic [`BW_HANDLE_W-1:0] first_handle_reg;

  // IO pass of each decision in decision order, and the running job's IO and regular fills per
  // side, counted as the walkers hand their ops over
  logic [   `BW_SUM_W-1:0] dec_extra_track      [ TRACK];
  logic                    dec_side_track       [ TRACK];
  logic [  `BW_TICK_W-1:0] dec_tick_track       [ TRACK];
  logic [     TRACK_W-1:0] run_ptr;
  logic [   `BW_SUM_W-1:0] run_extra;
  logic                    run_io_side;
  logic [  `BW_TICK_W-1:0] run_tick;
  logic                    buy_fill_walk;
  logic                    sell_fill_walk;
  logic                    buy_io_owner;
  logic                    sell_io_owner;
  logic [     `BW_SUM_W:0] buy_io_sum_reg;
  logic [     `BW_SUM_W:0] sell_io_sum_reg;
  logic                    buy_partial_reg;
  logic                    sell_partial_reg;
  logic                    buy_io_searched_reg;
  logic                    sell_io_searched_reg;
  logic                    buy_partial;
  logic                    sell_partial;

  assign op_fire = m_op_valid && m_op_ready;
  assign op_code = m_op_data[`BW_OP_CODE];
  assign fill_wide = {{(`BW_SUM_W + 1 - `BW_QTY_W) {1'b0}}, m_op_data[`BW_OP_FILL_QTY]};
  assign fence_notice = commit_valid && (commit_data[`BW_COMMIT_CODE] == `BW_OP_FENCE);
  assign export_first = m_op_data[`BW_OP_FLAGS] & (8'd1 << `BW_EXPORT_FIRST);
  assign head_code = (op_code == `BW_OP_AUCTION) || (op_code == `BW_OP_EXTENSION);
  assign job_done = op_fire && (op_code == `BW_OP_DONE) && !(m_op_data[`BW_OP_FLAGS] & (8'd1 << `BW_DONE_PURGE));
  assign op_done = op_fire && (op_code == `BW_OP_DONE);
  assign front_valid = (decided_reg != '0) && (starts_reg != '0) && !start_purge_reg[start_rd_reg];
  assign front_trade = front_valid && track_kind[done_ptr_reg][2];
  assign front_handoff = front_valid && track_kind[done_ptr_reg][1];
  assign front_extension = front_valid && track_kind[done_ptr_reg][0];
  assign front_volume = track_volume[done_ptr_reg];
  assign run_ptr = start_ptr_reg - 1'b1;
  assign run_extra = dec_extra_track[run_ptr];
  assign run_io_side = dec_side_track[run_ptr];
  assign run_tick = dec_tick_track[run_ptr];
  assign buy_fill_walk = !buy_purge && !buy_export;
  assign sell_fill_walk = !sell_purge && !sell_export;
  assign buy_io_owner = (run_extra != '0) && (run_io_side == `BW_SIDE_BUY);
  assign sell_io_owner = (run_extra != '0) && (run_io_side == `BW_SIDE_SELL);
  assign buy_partial = buy_op_pop && buy_fill_walk && (buy_op_fill_qty < buy_op_order_qty);
  assign sell_partial = sell_op_pop && sell_fill_walk && (sell_op_fill_qty < sell_op_order_qty);

  // Follow each decided uncross from its head op to its done op
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_ptr_reg  <= '0;
      done_ptr_reg  <= '0;
      start_ptr_reg <= '0;
      decided_reg   <= '0;
      dec_wr_reg    <= '0;
      dec_rd_reg    <= '0;
      sent_wr_reg   <= '0;
    end else begin
      if (dec_valid && dec_ready) begin
        dec_track_reg[dec_wr_reg] <= dec_instrument;
        dec_extra_track[dec_wr_reg] <= dec_extra;
        dec_side_track[dec_wr_reg] <= dec_io_side;
        dec_tick_track[dec_wr_reg] <= dec_tick;
        dec_wr_reg <= dec_wr_reg + 1'b1;
      end
      if (op_fire && head_code) begin
        track_instrument[head_ptr_reg] <= m_op_data[`BW_OP_INSTR];
        track_kind[head_ptr_reg] <= {
          (op_code == `BW_OP_AUCTION) && ((m_op_data[`BW_OP_FLAGS] & 8'h5) == 8'h0),
          (op_code == `BW_OP_AUCTION) && ((m_op_data[`BW_OP_FLAGS] & 8'h5) != 8'h0),
          op_code == `BW_OP_EXTENSION
        };
        track_volume[head_ptr_reg] <= m_op_data[`BW_OP_VOLUME];
        head_ptr_reg <= head_ptr_reg + 1'b1;
      end
      if (head_send) begin
        dec_rd_reg <= dec_rd_reg + 1'b1;
        sent_track_reg[sent_wr_reg] <= head_instrument;
        sent_wr_reg <= sent_wr_reg + 1'b1;
      end
      if (job_take) start_ptr_reg <= start_ptr_reg + 1'b1;
      if (job_done) done_ptr_reg <= done_ptr_reg + 1'b1;
      decided_reg <= decided_reg + (op_fire && head_code) - job_done;
    end
  end

  // Follow the running job's fences and fills
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence_done_reg      <= 1'b0;
      fills_committed_reg <= 1'b0;
      buy_sum_reg         <= '0;
      sell_sum_reg        <= '0;
      first_pending_reg   <= 1'b0;
    end else begin
      if (fence_notice) fence_done_reg <= 1'b1;
      if (fence_notice && front_trade) fills_committed_reg <= 1'b1;
      if (op_fire && op_code == `BW_OP_EXPORT) begin
        first_pending_reg <= export_first;
        first_handle_reg  <= m_op_data[`BW_OP_HANDLE];
      end else if (op_fire) begin
        first_pending_reg <= 1'b0;
      end
      if (op_fire) begin
        case (op_code)
          `BW_OP_FILL: begin
            if (m_op_data[`BW_OP_SIDE]) sell_sum_reg <= sell_sum_reg + fill_wide;
            else buy_sum_reg <= buy_sum_reg + fill_wide;
          end
          `BW_OP_FENCE: fence_done_reg <= 1'b0;
          `BW_OP_DONE: begin
            fence_done_reg      <= 1'b0;
            fills_committed_reg <= 1'b0;
            buy_sum_reg         <= '0;
            sell_sum_reg        <= '0;
          end
          default:      ;
        endcase
      end
    end
  end

  // Jobs and purges in the order they started; the oldest owns the ops up to its done op
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_wr_reg <= '0;
      start_rd_reg <= '0;
      starts_reg   <= '0;
    end else begin
      if (job_take || purge_take) begin
        start_purge_reg[start_wr_reg] <= purge_take;
        start_wr_reg <= start_wr_reg + 1'b1;
      end
      if (op_done) start_rd_reg <= start_rd_reg + 1'b1;
      starts_reg <= starts_reg + (job_take || purge_take) - op_done;
    end
  end

  // Sum the IO fills of the running job per side, note partial fills, and note an IO plane search
  // since the walker's start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buy_io_sum_reg       <= '0;
      sell_io_sum_reg      <= '0;
      buy_partial_reg      <= 1'b0;
      sell_partial_reg     <= 1'b0;
      buy_io_searched_reg  <= 1'b0;
      sell_io_searched_reg <= 1'b0;
    end else begin
      if (buy_op_pop && buy_fill_walk && buy_op_io)
        buy_io_sum_reg <= buy_io_sum_reg + {{(`BW_SUM_W + 1 - `BW_QTY_W) {1'b0}}, buy_op_fill_qty};
      if (sell_op_pop && sell_fill_walk && sell_op_io)
        sell_io_sum_reg <= sell_io_sum_reg + {{(`BW_SUM_W + 1 - `BW_QTY_W) {1'b0}}, sell_op_fill_qty};
      if (buy_partial) buy_partial_reg <= 1'b1;
      if (sell_partial) sell_partial_reg <= 1'b1;
      if (fill_start) begin
        buy_io_sum_reg   <= '0;
        sell_io_sum_reg  <= '0;
        buy_partial_reg  <= 1'b0;
        sell_partial_reg <= 1'b0;
      end
      if (walk_start) begin
        buy_io_searched_reg  <= 1'b0;
        sell_io_searched_reg <= 1'b0;
      end else begin
        if (buy_bmp_fire && buy_bmp_io) buy_io_searched_reg <= 1'b1;
        if (sell_bmp_fire && sell_bmp_io) sell_io_searched_reg <= 1'b1;
      end
    end
  end

  // Tag each buy order store read with its requester
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_wr_reg <= '0;
      read_rd_reg <= '0;
      reads_reg   <= '0;
    end else begin
      if (buy_ost_req_valid && buy_ost_req_ready) begin
        read_tag_reg[read_wr_reg] <= price_req_fire;
        read_wr_reg <= read_wr_reg + 1'b1;
      end
      if (buy_ost_rsp_valid) read_rd_reg <= read_rd_reg + 1'b1;
      reads_reg <= reads_reg + (buy_ost_req_valid && buy_ost_req_ready) - buy_ost_rsp_valid;
    end
  end

  // Queue no job beyond the queue's depth
  a_job_queue :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> job_room)
  else $error("decided uncross lost on a full job queue");

  // Send head ops in decision order, and start jobs in head op order
  a_head_order :
  assert property (@(posedge clk) disable iff (!rst_n) head_send |->
      dec_rd_reg != dec_wr_reg && dec_track_reg[dec_rd_reg] == head_instrument)
  else $error("head op out of decision order");

  a_job_order :
  assert property (@(posedge clk) disable iff (!rst_n) job_take |->
      start_ptr_reg != sent_wr_reg && sent_track_reg[start_ptr_reg] == job_instrument)
  else $error("job started out of head op order");

  // Read the price only with no walker read in flight, and route every response to its requester
  a_price_drained :
  assert property (@(posedge clk) disable iff (!rst_n) price_req_fire |-> reads_reg == '0 && buy_ost_req_ready)
  else $error("price read with %0d buy reads in flight", reads_reg);

  a_read_routed :
  assert property (@(posedge clk) disable iff (!rst_n) buy_ost_rsp_valid |->
      reads_reg != '0 && price_rsp_take == read_tag_reg[read_rd_reg] &&
      walker_ost_rsp_valid == !read_tag_reg[read_rd_reg])
  else $error("buy order store response routed to the wrong requester");

  a_walker_held :
  assert property (@(posedge clk) disable iff (!rst_n) walker_ost_req_fire |-> !price_req_fire)
  else $error("walker read and price read in one cycle");

  // Put no head op between an iceberg's two export messages
  a_head_not_in_pair :
  assert property (@(posedge clk) disable iff (!rst_n) head_send |-> !first_sent)
  else $error("head op between an iceberg's two export messages");

  // Hold each op steady until it is taken
  a_op_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_op_valid && !m_op_ready |=> m_op_valid && $stable(
      m_op_data
  ))
  else $error("op changed before it was taken");

  // Fill a non-zero quantity
  a_fill_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) m_op_valid && m_op_data[`BW_OP_CODE] == `BW_OP_FILL |->
      m_op_data[`BW_OP_FILL_QTY] != '0)
  else $error("fill of zero quantity");

  // Fill no order beyond its remaining quantity
  a_buy_fill_within_order :
  assert property (@(posedge clk) disable iff (!rst_n) buy_op_valid && !buy_purge |->
      buy_op_fill_qty <= buy_op_order_qty)
  else $error("buy fill above the order quantity");

  a_sell_fill_within_order :
  assert property (@(posedge clk) disable iff (!rst_n) sell_op_valid && !sell_purge |->
      sell_op_fill_qty <= sell_op_order_qty)
  else $error("sell fill above the order quantity");

  // Fill every through order completely in a trading auction
  a_buy_through_whole :
  assert property (@(posedge clk) disable iff (!rst_n) buy_op_valid && !buy_purge && !buy_export && buy_op_through |->
      buy_op_fill_qty == buy_op_order_qty)
  else $error("through buy filled %0d of %0d", buy_op_fill_qty, buy_op_order_qty);

  a_sell_through_whole :
  assert property (@(posedge clk) disable iff (!rst_n) sell_op_valid && !sell_purge && !sell_export &&
      sell_op_through |-> sell_op_fill_qty == sell_op_order_qty)
  else $error("through sell filled %0d of %0d", sell_op_fill_qty, sell_op_order_qty);

  // Export only after a hand-off outcome, and in a trade only once its fills have committed
  a_export_after_fills :
  assert property (@(posedge clk) disable iff (!rst_n) op_fire && op_code == `BW_OP_EXPORT |->
      front_handoff || (front_trade && fills_committed_reg))
  else $error("export op before the allocation's fence committed, or with no hand-off outcome");

  a_no_export_on_extension :
  assert property (@(posedge clk) disable iff (!rst_n) op_fire && op_code == `BW_OP_EXPORT |-> !front_extension)
  else $error("export op after an extension notice");

  // Follow an iceberg's first export message with its second
  a_iceberg_pair :
  assert property (@(posedge clk) disable iff (!rst_n) op_fire && first_pending_reg |->
      op_code == `BW_OP_EXPORT && !export_first && m_op_data[`BW_OP_HANDLE] == first_handle_reg)
  else $error("iceberg's first export message not followed by its second");

  // Allocate exactly the volume on each side before the fence
  a_buy_volume :
  assert property (@(posedge clk) disable iff (!rst_n) op_fire && op_code == `BW_OP_FENCE && front_trade |->
      buy_sum_reg == {1'b0, front_volume})
  else $error("buy side allocated %0d of volume %0d", buy_sum_reg, front_volume);

  a_sell_volume :
  assert property (@(posedge clk) disable iff (!rst_n) op_fire && op_code == `BW_OP_FENCE && front_trade |->
      sell_sum_reg == {1'b0, front_volume})
  else $error("sell side allocated %0d of volume %0d", sell_sum_reg, front_volume);

  // Send done only once the fence has committed
  a_done_after_fence :
  assert property (@(posedge clk) disable iff (!rst_n) op_fire && op_code == `BW_OP_DONE &&
      (!front_extension || m_op_data[`BW_OP_FLAGS] & (8'd1 << `BW_DONE_PURGE)) |-> fence_done_reg)
  else $error("done before the fence committed");

  // Lose no close notice and overflow no walker queue
  a_purge_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) purge_push |-> purge_fifo_ready)
  else $error("close notice lost on a full purge queue");

  a_walker_queues :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!buy_op_push || buy_op_fifo_ready) && (!buy_head_push || buy_head_ready) &&
      (!buy_level_push || buy_level_ready) && (!sell_op_push || sell_op_fifo_ready) &&
      (!sell_head_push || sell_head_ready) && (!sell_level_push || sell_level_ready))
  else $error("walker queue overflow");

  // Stay busy while an op, a decided uncross or a close waits
  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_op_valid || !head_idle || job_valid || purge_valid |-> busy)
  else $error("op, job or close waiting while not busy");

  // Start a purge only when no decided uncross waits for its allocation
  a_purge_after_decisions :
  assert property (@(posedge clk) disable iff (!rst_n) purge_take |-> head_idle && !job_valid && !dec_valid)
  else $error("purge started while a decided uncross waits");

  // Keep at most one buy order store read in flight, so a price read waits one read at most
  a_one_read_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) reads_reg <= 1)
  else $error("%0d buy order store reads in flight", reads_reg);

  // Fill and export only for the job at the front, and finish only a job that was published
  a_job_started :
  assert property (@(posedge clk) disable iff (!rst_n) op_fire && !head_code |-> starts_reg != '0)
  else $error("op with no job or purge started");

  a_start_depth :
  assert property (@(posedge clk) disable iff (!rst_n) (job_take || purge_take) |-> starts_reg < STARTS)
  else $error("checker start queue too shallow");

  a_job_published :
  assert property (@(posedge clk) disable iff (!rst_n) op_fire && (op_code == `BW_OP_FILL ||
      op_code == `BW_OP_EXPORT || job_done) |-> front_valid &&
      m_op_data[`BW_OP_INSTR] == track_instrument[done_ptr_reg])
  else $error("job op with no published decision at the front");

  // No walker op while an UNCROSS notice waits for its auction op
  a_walker_hold :
  assert property (@(posedge clk) disable iff (!rst_n) walker_hold |-> !walker_op_ready)
  else $error("walker op issued while an uncross waits for its auction op");

  // Fill IO orders only on the side opposite the surplus, and only when the auction gives them a
  // volume
  a_buy_io_owner :
  assert property (@(posedge clk) disable iff (!rst_n) buy_op_pop && buy_fill_walk && buy_op_io |-> buy_io_owner)
  else $error("IO buy filled on the surplus side or without extra volume");

  a_sell_io_owner :
  assert property (@(posedge clk) disable iff (!rst_n) sell_op_pop && sell_fill_walk && sell_op_io |->
      sell_io_owner)
  else $error("IO sell filled on the surplus side or without extra volume");

  a_surplus_no_io_search :
  assert property (@(posedge clk) disable iff (!rst_n)
      (buy_bmp_fire && buy_bmp_io && buy_fill_walk |-> buy_io_owner) and
      (sell_bmp_fire && sell_bmp_io && sell_fill_walk |-> sell_io_owner))
  else $error("IO plane searched in an allocation that gives that side no IO volume");

  // Fill exactly the extra volume from the IO orders
  a_io_volume :
  assert property (@(posedge clk) disable iff (!rst_n) op_fire && op_code == `BW_OP_FENCE && front_trade |->
      buy_io_sum_reg == (buy_io_owner ? {1'b0, run_extra} : '0) &&
      sell_io_sum_reg == (sell_io_owner ? {1'b0, run_extra} : '0))
  else
    $error(
        "IO fills %0d buy and %0d sell for extra volume %0d",
        buy_io_sum_reg,
        sell_io_sum_reg,
        run_extra
    );

  // Fill the IO side's regular orders completely before its IO orders, and at most one order a side
  // partially
  a_io_side_regular_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      (buy_op_pop && buy_fill_walk && !buy_op_io && buy_io_owner |-> buy_op_fill_qty == buy_op_order_qty) and
      (sell_op_pop && sell_fill_walk && !sell_op_io && sell_io_owner |-> sell_op_fill_qty == sell_op_order_qty))
  else $error("regular order filled partially on the side of the IO pass");

  a_io_after_regular :
  assert property (@(posedge clk) disable iff (!rst_n)
      (buy_order_valid && buy_fill_walk |-> buy_order_io == buy_io_pass) and
      (sell_order_valid && sell_fill_walk |-> sell_order_io == sell_io_pass))
  else $error("IO order allocated in the regular pass, or a regular one in the IO pass");

  a_one_partial :
  assert property (@(posedge clk) disable iff (!rst_n) !(buy_partial && buy_partial_reg) &&
      !(sell_partial && sell_partial_reg))
  else $error("second partial fill on one side");

  // Fill no order beyond the equilibrium, in either plane
  a_no_fill_beyond_p0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (buy_lvl_fire && buy_fill_walk |-> buy_lvl_tick >= run_tick) and
      (sell_lvl_fire && sell_fill_walk |-> sell_lvl_tick <= run_tick))
  else $error("level beyond the equilibrium read for allocation");

  // Keep the class of an order to the plane it was found in, and flag no sibling for an IO level
  a_class_plane :
  assert property (@(posedge clk) disable iff (!rst_n)
      (buy_order_valid |-> buy_order_io == (buy_order_class == `BW_CLASS_IO)) and
      (sell_order_valid |-> sell_order_io == (sell_order_class == `BW_CLASS_IO)))
  else $error("order class differs from the plane it was found in");

  a_io_no_sibling :
  assert property (@(posedge clk) disable iff (!rst_n) !(buy_op_pop && buy_op_io && buy_op_sibling) &&
      !(sell_op_pop && sell_op_io && sell_op_sibling))
  else $error("op of an IO level flagged with a sibling level");

  // Name only the waiting sell walker's first level of several orders, while no sell op of
  // the job has left, so that the read-ahead entries still fill in the order the sells reach
  // their levels
  logic sell_sent_reg;
  always_ff @(posedge clk) begin
    if (!rst_n || walk_start) sell_sent_reg <= 1'b0;
    else if (sell_op_pop) sell_sent_reg <= 1'b1;
  end

  a_hint_first_sell :
  assert property (@(posedge clk) disable iff (!rst_n)
      ahead_hint_valid |-> !sell_sent_reg && sell_op_valid && sell_op_level_ahead && hint_sell_head)
  else $error("read-ahead hint names a level other than the waiting sell walker's first");

  // Walk the regular plane before the IO plane in every job
  a_regular_plane_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (buy_bmp_fire && !buy_bmp_io |-> !buy_io_searched_reg) and
      (sell_bmp_fire && !sell_bmp_io |-> !sell_io_searched_reg))
  else $error("regular plane searched after the IO plane");

  // Expire an order in one message, and flag expiry and first messages on exports only
  a_expire_flags :
  assert property (@(posedge clk) disable iff (!rst_n) op_fire && (op_code == `BW_OP_FILL ||
      op_code == `BW_OP_PURGE || op_code == `BW_OP_EXPORT) |->
      !(m_op_data[`BW_OP_FLAGS] & (8'd1 << `BW_EXPORT_EXPIRE) && m_op_data[`BW_OP_FLAGS] & (8'd1 << `BW_EXPORT_FIRST)) &&
      (op_code == `BW_OP_EXPORT || !(m_op_data[`BW_OP_FLAGS] & ((8'd1 << `BW_EXPORT_EXPIRE) | (8'd1 << `BW_EXPORT_FIRST)))))
  else $error("expiry or first-message flag on the wrong op");

  // The engine is told an uncross is due from its notice, while the job queue has room,
  // until the engine takes its auction or extension op. Unit tests send decisions with
  // no notice, so a head op closes a notice only when one is open.
  localparam int DUE_W = 8;
  logic [DUE_W-1:0] notices_open_reg;
  logic [      1:0] results_queued_reg;
  logic             uncross_notice;
  logic             result_taken;

  assign uncross_notice = commit_valid && (commit_data[`BW_COMMIT_CODE] == `BW_OP_UNCROSS);
  assign result_taken   = op_fire && ((op_code == `BW_OP_AUCTION) || (op_code == `BW_OP_EXTENSION));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      notices_open_reg   <= '0;
      results_queued_reg <= '0;
    end else begin
      notices_open_reg <= notices_open_reg + DUE_W'(uncross_notice) -
          DUE_W'(head_send && ((notices_open_reg != '0) || uncross_notice));
      results_queued_reg <= results_queued_reg + 2'(head_send) - 2'(result_taken);
    end
  end

  a_due_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      uncross_due == (((notices_open_reg != '0) && job_room) || (results_queued_reg != '0)))
  else $error("uncross due flag does not follow the notices and queued results");

  a_result_queued_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) results_queued_reg <= 2'd2)
  else $error("more auction ops queued than the op queue holds");

  a_due_at_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_op_valid && ((op_code == `BW_OP_AUCTION) || (op_code == `BW_OP_EXTENSION)) |-> uncross_due)
  else $error("auction op presented to the engine without the due flag");

  // Leave the order store to the engine every other cycle during an export
  a_buy_export_read_paced :
  assert property (@(posedge clk) disable iff (!rst_n) buy_export && buy_store_read |=> !buy_store_read)
  else $error("exporting buy walker read the order store in two cycles in a row");

  a_sell_export_read_paced :
  assert property (@(posedge clk) disable iff (!rst_n) sell_export && sell_store_read |=> !sell_store_read)
  else $error("exporting sell walker read the order store in two cycles in a row");

  c_export_read_every_other :
  cover property (@(posedge clk) disable iff (!rst_n)
      sell_export && sell_store_read ##2 sell_store_read ##2 sell_store_read);

  c_due_with_result_queued :
  cover property (@(posedge clk) disable iff (!rst_n) uncross_due && (notices_open_reg == '0));

endmodule

bind bw_alc bw_alc_checker u_bw_alc_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .m_op_valid          (m_op_valid),
    .m_op_ready          (m_op_ready),
    .m_op_data           (m_op_data),
    .commit_valid        (commit_valid),
    .commit_data         (commit_data),
    .dec_valid           (dec_valid),
    .dec_ready           (dec_ready),
    .purge_push          (notice_close),
    .purge_fifo_ready    (purge_fifo_ready),
    .buy_op_valid        (buy_op_valid),
    .buy_purge           (u_buy.purge_reg),
    .buy_export          (u_buy.export_reg),
    .buy_op_through      (buy_op_through),
    .buy_op_fill_qty     (buy_op_fill_qty),
    .buy_op_order_qty    (buy_op_order_qty),
    .buy_op_push         (u_buy.op_push),
    .buy_op_fifo_ready   (u_buy.op_fifo_ready),
    .buy_head_push       (u_buy.head_push),
    .buy_head_ready      (u_buy.head_ready),
    .buy_level_push      (u_buy.level_push),
    .buy_level_ready     (u_buy.level_ready),
    .sell_op_valid       (sell_op_valid),
    .sell_purge          (u_sell.purge_reg),
    .sell_export         (u_sell.export_reg),
    .sell_op_through     (sell_op_through),
    .sell_op_fill_qty    (sell_op_fill_qty),
    .sell_op_order_qty   (sell_op_order_qty),
    .sell_op_push        (u_sell.op_push),
    .sell_op_fifo_ready  (u_sell.op_fifo_ready),
    .sell_head_push      (u_sell.head_push),
    .sell_head_ready     (u_sell.head_ready),
    .sell_level_push     (u_sell.level_push),
    .sell_level_ready    (u_sell.level_ready),
    .dec_instrument      (dec_instrument),
    .job_push            (job_push),
    .job_room            (job_room),
    .job_take            (job_take),
    .purge_take          (purge_take),
    .purge_valid         (purge_valid),
    .job_valid           (job_valid),
    .head_idle           (head_idle),
    .job_instrument      (job_instrument),
    .head_op_valid       (head_op_valid),
    .head_instrument     (head_op_data[`BW_OP_INSTR]),
    .head_send           (head_send),
    .first_sent          (first_sent_reg),
    .buy_ost_req_valid   (ost_walk_buy_req_valid),
    .buy_ost_req_ready   (ost_walk_buy_req_ready),
    .buy_ost_rsp_valid   (ost_walk_buy_rsp_valid),
    .walker_ost_req_fire (buy_ost_req_valid && buy_ost_req_ready),
    .walker_ost_rsp_valid(buy_ost_rsp_valid),
    .price_req_fire      (u_head.price_fire),
    .price_rsp_take      (u_head.price_take),
    .walker_hold         (walker_hold),
    .uncross_due         (uncross_due),
    .walker_op_ready     (buy_op_ready || sell_op_ready),
    .busy                (busy),
    .dec_extra           (dec_extra),
    .dec_io_side         (dec_io_side),
    .dec_tick            (dec_tick),
    .walk_start          (walk_start_reg),
    .fill_start          (walk_start_reg && fill_job),
    .buy_op_pop          (buy_op_pop),
    .buy_op_io           (buy_op_io),
    .buy_op_sibling      (buy_op_sibling),
    .buy_order_valid     (u_buy.order_use),
    .buy_order_io        (u_buy.order_io_reg),
    .buy_order_class     (u_buy.order_class_reg),
    .buy_io_pass         (u_buy.io_pass_reg),
    .buy_lvl_fire        (lvl_walk_buy_req_valid && lvl_walk_buy_req_ready),
    .buy_lvl_tick        (lvl_walk_buy_req_tick),
    .buy_bmp_fire        (bmp_walk_buy_req_valid && bmp_walk_buy_req_ready),
    .buy_bmp_io          (bmp_walk_buy_req_io),
    .sell_op_pop         (sell_op_pop),
    .sell_op_io          (sell_op_io),
    .sell_op_sibling     (sell_op_sibling),
    .sell_order_valid    (u_sell.order_use),
    .sell_order_io       (u_sell.order_io_reg),
    .sell_order_class    (u_sell.order_class_reg),
    .sell_io_pass        (u_sell.io_pass_reg),
    .sell_lvl_fire       (lvl_walk_sell_req_valid && lvl_walk_sell_req_ready),
    .sell_lvl_tick       (lvl_walk_sell_req_tick),
    .sell_bmp_fire       (bmp_walk_sell_req_valid && bmp_walk_sell_req_ready),
    .sell_bmp_io         (bmp_walk_sell_req_io),
    .buy_store_read      (u_buy.ost_fire),
    .sell_store_read     (u_sell.ost_fire),
    .ahead_hint_valid    (ahead_hint_valid),
    .hint_sell_head      (ahead_hint_location == sell_op_level_location),
    .sell_op_level_ahead (sell_op_level_ahead)
);
