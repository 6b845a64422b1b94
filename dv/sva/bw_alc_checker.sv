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
    input logic                    busy
);

  logic                    op_fire;
  logic [             3:0] op_code;
  logic [     `BW_SUM_W:0] fill_wide;
  logic                    fence_notice;
  logic                    expect_fence_reg;
  logic                    fence_done_reg;
  logic                    trade_reg;
  logic [   `BW_SUM_W-1:0] volume_reg;
  logic [     `BW_SUM_W:0] buy_sum_reg;
  logic [     `BW_SUM_W:0] sell_sum_reg;
  logic                    extension_reg;
  logic                    export_ok_reg;
  logic                    first_pending_reg;
  logic [`BW_HANDLE_W-1:0] first_handle_reg;
  logic                    export_first;

  assign op_fire = m_op_valid && m_op_ready;
  assign op_code = m_op_data[`BW_OP_CODE];
  assign fill_wide = {{(`BW_SUM_W + 1 - `BW_QTY_W) {1'b0}}, m_op_data[`BW_OP_FILL_QTY]};
  assign fence_notice = commit_valid && (commit_data[`BW_COMMIT_CODE] == `BW_OP_FENCE);
  assign export_first = m_op_data[`BW_OP_FLAGS] & (8'd1 << `BW_EXPORT_FIRST);

  // Follow each job from its first op to its done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_fence_reg  <= 1'b0;
      fence_done_reg    <= 1'b0;
      trade_reg         <= 1'b0;
      volume_reg        <= '0;
      buy_sum_reg       <= '0;
      sell_sum_reg      <= '0;
      extension_reg     <= 1'b0;
      export_ok_reg     <= 1'b0;
      first_pending_reg <= 1'b0;
    end else begin
      if (fence_notice) fence_done_reg <= 1'b1;
      if (fence_notice && trade_reg) export_ok_reg <= 1'b1;
      if (op_fire && op_code == `BW_OP_EXPORT) begin
        first_pending_reg <= export_first;
        first_handle_reg  <= m_op_data[`BW_OP_HANDLE];
      end else if (op_fire) begin
        first_pending_reg <= 1'b0;
      end
      if (op_fire) begin
        case (op_code)
          `BW_OP_AUCTION: begin
            trade_reg    <= (m_op_data[`BW_OP_FLAGS] & 8'h5) == 8'h0;
            expect_fence_reg <= 1'b1;
            export_ok_reg <= (m_op_data[`BW_OP_FLAGS] & 8'h5) != 8'h0;
            volume_reg   <= m_op_data[`BW_OP_VOLUME];
            buy_sum_reg  <= '0;
            sell_sum_reg <= '0;
          end
          `BW_OP_PURGE:     expect_fence_reg <= 1'b1;
          `BW_OP_EXTENSION: extension_reg <= 1'b1;
          `BW_OP_FILL: begin
            if (m_op_data[`BW_OP_SIDE]) sell_sum_reg <= sell_sum_reg + fill_wide;
            else buy_sum_reg <= buy_sum_reg + fill_wide;
          end
          `BW_OP_FENCE:     fence_done_reg <= 1'b0;
          `BW_OP_DONE: begin
            expect_fence_reg <= 1'b0;
            trade_reg        <= 1'b0;
            fence_done_reg   <= 1'b0;
            extension_reg    <= 1'b0;
            export_ok_reg    <= 1'b0;
          end
          default:          ;
        endcase
      end
    end
  end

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
  assert property (@(posedge clk) disable iff (!rst_n) op_fire && op_code == `BW_OP_EXPORT |-> export_ok_reg)
  else $error("export op before the allocation's fence committed, or with no hand-off outcome");

  a_no_export_on_extension :
  assert property (@(posedge clk) disable iff (!rst_n) op_fire && op_code == `BW_OP_EXPORT |-> !extension_reg)
  else $error("export op after an extension notice");

  // Follow an iceberg's first export message with its second
  a_iceberg_pair :
  assert property (@(posedge clk) disable iff (!rst_n) op_fire && first_pending_reg |->
      op_code == `BW_OP_EXPORT && !export_first && m_op_data[`BW_OP_HANDLE] == first_handle_reg)
  else $error("iceberg's first export message not followed by its second");

  // Allocate exactly the volume on each side before the fence
  a_buy_volume :
  assert property (@(posedge clk) disable iff (!rst_n) op_fire && op_code == `BW_OP_FENCE && trade_reg |->
      buy_sum_reg == {1'b0, volume_reg})
  else $error("buy side allocated %0d of volume %0d", buy_sum_reg, volume_reg);

  a_sell_volume :
  assert property (@(posedge clk) disable iff (!rst_n) op_fire && op_code == `BW_OP_FENCE && trade_reg |->
      sell_sum_reg == {1'b0, volume_reg})
  else $error("sell side allocated %0d of volume %0d", sell_sum_reg, volume_reg);

  // Send done only once the fence has committed
  a_done_after_fence :
  assert property (@(posedge clk) disable iff (!rst_n) m_op_valid && op_code == `BW_OP_DONE &&
      (expect_fence_reg || m_op_data[`BW_OP_FLAGS] & (8'd1 << `BW_DONE_PURGE)) |-> fence_done_reg)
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

  // Stay busy while an op waits
  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) m_op_valid |-> busy)
  else $error("op waiting while not busy");

endmodule

bind bw_alc bw_alc_checker u_bw_alc_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .m_op_valid        (m_op_valid),
    .m_op_ready        (m_op_ready),
    .m_op_data         (m_op_data),
    .commit_valid      (commit_valid),
    .commit_data       (commit_data),
    .dec_valid         (dec_valid),
    .dec_ready         (dec_ready),
    .purge_push        (notice_close),
    .purge_fifo_ready  (purge_fifo_ready),
    .buy_op_valid      (buy_op_valid),
    .buy_purge         (u_buy.purge_reg),
    .buy_export        (u_buy.export_reg),
    .buy_op_through    (buy_op_through),
    .buy_op_fill_qty   (buy_op_fill_qty),
    .buy_op_order_qty  (buy_op_order_qty),
    .buy_op_push       (u_buy.op_push),
    .buy_op_fifo_ready (u_buy.op_fifo_ready),
    .buy_head_push     (u_buy.head_push),
    .buy_head_ready    (u_buy.head_ready),
    .buy_level_push    (u_buy.level_push),
    .buy_level_ready   (u_buy.level_ready),
    .sell_op_valid     (sell_op_valid),
    .sell_purge        (u_sell.purge_reg),
    .sell_export       (u_sell.export_reg),
    .sell_op_through   (sell_op_through),
    .sell_op_fill_qty  (sell_op_fill_qty),
    .sell_op_order_qty (sell_op_order_qty),
    .sell_op_push      (u_sell.op_push),
    .sell_op_fifo_ready(u_sell.op_fifo_ready),
    .sell_head_push    (u_sell.head_push),
    .sell_head_ready   (u_sell.head_ready),
    .sell_level_push   (u_sell.level_push),
    .sell_level_ready  (u_sell.level_ready),
    .busy              (busy)
);
