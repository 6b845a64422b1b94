// Removal of quantity from an order, its queue and its side's totals

`include "bw_defs.vh"

module bw_ost_remove (
    input  wire                       is_fill,
    input  wire [      `BW_QTY_W-1:0] fill_qty,
    input  wire                       otype,
    input  wire [    `BW_PLACE_W-1:0] place,
    input  wire                       io,
    input  wire [      `BW_QTY_W-1:0] remaining,
    input  wire                       next_valid,
    input  wire [   `BW_HANDLE_W-1:0] next,
    input  wire                       prev_valid,
    input  wire [   `BW_HANDLE_W-1:0] prev,
    input  wire [`BW_LVL_ENTRY_W-1:0] level,
    input  wire [`BW_AGG_ENTRY_W-1:0] totals,
    output wire                       in_band,
    output wire [      `BW_QTY_W-1:0] amount,
    output wire                       complete,
    output wire [      `BW_QTY_W-1:0] remaining_next,
    output wire                       queue_empty,
    output wire [   `BW_HANDLE_W-1:0] head,
    output reg  [`BW_LVL_ENTRY_W-1:0] level_next,
    output wire [`BW_AGG_ENTRY_W-1:0] totals_next
);

  localparam integer COUNT_W = 16;
  localparam integer LVL_KEY_W = 20;
  localparam [`BW_SUM_W-`BW_QTY_W-1:0] SUM_PAD = {(`BW_SUM_W - `BW_QTY_W) {1'b0}};

  wire [`BW_AGG_Q_W-1:0] queue;
  wire [`BW_HANDLE_W-1:0] new_head;
  wire [`BW_HANDLE_W-1:0] new_tail;
  wire [COUNT_W-1:0] new_count;
  wire [`BW_SUM_W-1:0] new_total;
  wire [`BW_SUM_W-1:0] inband_total;
  wire [`BW_SUM_W-1:0] inband_now;

  bw_ost_queue u_queue (
      .totals     (totals),
      .otype      (otype),
      .place      (place),
      .io         (io),
      .queue_in   ({new_total, new_count, new_tail, new_head}),
      .inband_in  (inband_total),
      .inband     (inband_now),
      .in_band    (in_band),
      .queue      (queue),
      .totals_next(totals_next)
  );

  // A fill takes its quantity, a cancel or purge all that remains
  assign amount = is_fill ? fill_qty : remaining;
  assign complete = !is_fill || (remaining == fill_qty);
  assign remaining_next = remaining - amount;

  // Unlink a completed order from the queue ends
  wire [`BW_HANDLE_W-1:0] old_head = in_band ? level[`BW_LVL_HEAD] : queue[`BW_AGG_Q_HEAD];
  wire [`BW_HANDLE_W-1:0] old_tail = in_band ? level[`BW_LVL_TAIL] : queue[`BW_AGG_Q_TAIL];
  wire [COUNT_W-1:0] old_count = in_band ? level[`BW_LVL_COUNT] : queue[`BW_AGG_Q_COUNT];
  wire [`BW_SUM_W-1:0] old_total = in_band ? level[`BW_LVL_QTY] : queue[`BW_AGG_Q_TOTAL];

  assign head = old_head;
  assign new_count = old_count - {{(COUNT_W - 1) {1'b0}}, complete};
  assign new_total = old_total - {SUM_PAD, amount};
  assign queue_empty = (new_count == {COUNT_W{1'b0}});
  assign new_head = queue_empty ? {`BW_HANDLE_W{1'b0}} : ((complete && !prev_valid) ? next : old_head);
  assign new_tail = queue_empty ? {`BW_HANDLE_W{1'b0}} : ((complete && !next_valid) ? prev : old_tail);
  assign inband_total = inband_now - (in_band ? {SUM_PAD, amount} : {`BW_SUM_W{1'b0}});

  // An emptied level keeps its key with the valid bit clear
  always @(*) begin
    level_next = {`BW_LVL_ENTRY_W{1'b0}};
    level_next[LVL_KEY_W-1:0] = level[LVL_KEY_W-1:0];
    level_next[`BW_LVL_IO] = level[`BW_LVL_IO];
    if (queue_empty) begin
      level_next[`BW_LVL_VALID] = 1'b0;
    end else begin
      level_next[`BW_LVL_QTY]   = new_total;
      level_next[`BW_LVL_COUNT] = new_count;
      level_next[`BW_LVL_HEAD]  = new_head;
      level_next[`BW_LVL_TAIL]  = new_tail;
    end
  end

endmodule
