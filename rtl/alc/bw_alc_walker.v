// Allocation, purge and export walker for one side

`include "bw_defs.vh"

module bw_alc_walker #(
    parameter SIDE = `BW_SIDE_BUY
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       start,
    input  wire                       start_purge,
    input  wire                       start_export,
    input  wire [    `BW_INSTR_W-1:0] start_instrument,
    input  wire [     `BW_TICK_W-1:0] start_tick,
    input  wire [      `BW_SUM_W-1:0] start_volume,
    input  wire [      `BW_SUM_W-1:0] start_extra,
    output wire                       active,
    output wire                       op_valid,
    input  wire                       op_ready,
    output wire [   `BW_HANDLE_W-1:0] op_handle,
    output wire [      `BW_QTY_W-1:0] op_fill_qty,
    output wire [      `BW_QTY_W-1:0] op_order_qty,
    output wire                       op_iceberg,
    output wire                       op_through,
    output wire                       op_sibling,
    output wire                       op_expire,
    output wire                       op_io,
    output wire [  `BW_LVL_LOC_W-1:0] op_level_location,
    output wire [     `BW_TICK_W-1:0] op_level_tick,
    output wire                       op_level_ahead,
    output wire                       lvl_req_valid,
    output wire                       lvl_req_low,
    input  wire                       lvl_req_ready,
    output wire [    `BW_INSTR_W-1:0] lvl_req_instrument,
    output wire                       lvl_req_side,
    output wire [     `BW_TICK_W-1:0] lvl_req_tick,
    output wire                       lvl_req_io,
    input  wire                       lvl_rsp_valid,
    input  wire                       lvl_rsp_found,
    input  wire [  `BW_LVL_LOC_W-1:0] lvl_rsp_location,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the key, count and head of a level serve the walk
    input  wire [`BW_LVL_ENTRY_W-1:0] lvl_rsp_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       lvl_rsp_sibling,
    output wire                       bmp_req_valid,
    input  wire                       bmp_req_ready,
    output wire [    `BW_INSTR_W-1:0] bmp_req_instrument,
    output wire                       bmp_req_side,
    output wire [     `BW_TICK_W-1:0] bmp_req_tick,
    output wire                       bmp_req_down,
    output wire                       bmp_req_io,
    input  wire                       bmp_rsp_valid,
    input  wire                       bmp_rsp_found,
    input  wire [     `BW_TICK_W-1:0] bmp_rsp_tick,
    output wire                       agg_req_valid,
    input  wire                       agg_req_ready,
    output wire [    `BW_INSTR_W-1:0] agg_req_instrument,
    output wire                       agg_req_side,
    input  wire                       agg_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Tails, queue totals and the in-band total are not needed to walk
    input  wire [`BW_AGG_ENTRY_W-1:0] agg_rsp_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       ost_req_valid,
    input  wire                       ost_req_ready,
    output wire [   `BW_HANDLE_W-1:0] ost_req_handle,
    input  wire                       ost_rsp_valid,
    input  wire                       ost_rsp_next_valid,
    input  wire [   `BW_HANDLE_W-1:0] ost_rsp_next,
    input  wire [      `BW_QTY_W-1:0] ost_rsp_qty,
    input  wire [      `BW_QTY_W-1:0] ost_rsp_disp,
    input  wire [    `BW_CLASS_W-1:0] ost_rsp_class
);

  localparam integer SUM_W = `BW_SUM_W;
  localparam integer QTY_W = `BW_QTY_W;
  localparam integer HANDLE_W = `BW_HANDLE_W;
  localparam integer TICK_W = `BW_TICK_W;
  // Eight heads queued or looked up cover the loop from a level lookup to the order read, and
  // eight levels found ahead of the lookups cover a slow search, such as the restart in the IO
  // plane, so that the lookups never leave the level table idle in an export
  localparam integer HEAD_DEPTH = 8;
  localparam integer HEAD_COUNT_W = 4;
  // A lookup gives way to the engine while this many heads are queued or looked up, which
  // covers the lookup's latency at one message every 2 cycles
  localparam integer LOW_HEADS = 3;
  localparam integer FILL_LEVELS = 4;
  localparam integer LEVEL_DEPTH = 8;
  localparam integer LEVEL_COUNT_W = 4;
  localparam integer OP_DEPTH = 4;
  localparam integer OP_COUNT_W = 3;
  localparam integer WHERE_W = `BW_LVL_LOC_W + TICK_W + 1;
  localparam integer HEAD_ENTRY_W = HANDLE_W + 3 + WHERE_W;
  localparam integer LEVEL_ENTRY_W = TICK_W + 1;
  localparam integer OP_ENTRY_W = HANDLE_W + 2 * QTY_W + 6 + WHERE_W;
  localparam [15:0] ONE_ORDER = 16'd1;
  localparam integer AGG_QUEUES = 3;
  localparam [TICK_W-1:0] TICK_MAX = {TICK_W{1'b1}};
  localparam [TICK_W-1:0] TICK_MIN = {TICK_W{1'b0}};
  localparam integer MARKET_LSB = 0;
  localparam integer THROUGH_LSB = `BW_AGG_Q_W;
  localparam integer OUTSIDE_LSB = 2 * `BW_AGG_Q_W;
  localparam integer Q_COUNT_LSB = 30;
  localparam integer Q_COUNT_W = 16;
  localparam integer CREDIT_W = 4;
  localparam integer RESERVE_W = 5;

  // Job
  reg active_reg;
  reg purge_reg;
  reg export_reg;
  reg [`BW_INSTR_W-1:0] instrument_reg;
  reg [TICK_W-1:0] bound_reg;
  reg [SUM_W-1:0] left_reg;
  reg stop_reg;

  // IO plane walk after the regular one, and the IO orders' volume in an allocation
  reg io_walk_reg;
  reg io_pass_reg;
  reg [SUM_W-1:0] extra_reg;

  // Queue heads from the side totals
  reg agg_req_reg;
  reg agg_wait_reg;
  reg [AGG_QUEUES-1:0] fixed_valid_reg;
  reg [HANDLE_W-1:0] fixed_head_reg[0:AGG_QUEUES-1];
  reg fixed_done_reg;

  // Level finder
  reg search_more_reg;
  reg [TICK_W-1:0] search_tick_reg;
  reg plane_reg;
  reg bmp_req_reg;
  reg bmp_wait_reg;
  reg [CREDIT_W-1:0] find_credit_reg;
  reg [CREDIT_W-1:0] lvl_wait_reg;
  reg lookup_open_reg;
  reg lookup_low_reg;

  // Order chase
  reg chase_wait_reg;
  reg read_last_reg;
  reg [HANDLE_W-1:0] chase_handle_reg;
  reg chase_through_reg;
  reg chase_sibling_reg;
  reg chase_io_reg;
  reg [WHERE_W-1:0] chase_where_reg;
  reg pending_valid_reg;
  reg [HANDLE_W-1:0] pending_handle_reg;
  reg order_valid_reg;
  reg [HANDLE_W-1:0] order_handle_reg;
  reg [QTY_W-1:0] order_qty_reg;
  reg [QTY_W-1:0] order_disp_reg;
  reg order_through_reg;
  reg order_sibling_reg;
  reg order_io_reg;
  reg [`BW_CLASS_W-1:0] order_class_reg;
  reg [WHERE_W-1:0] order_where_reg;

  wire head_valid;
  wire [HANDLE_W-1:0] head_data;
  wire head_through;
  wire head_sibling;
  wire head_io;
  wire [WHERE_W-1:0] head_where;
  wire head_ready;
  wire [HEAD_COUNT_W-1:0] head_count;
  wire head_push;
  wire [HANDLE_W-1:0] head_push_data;
  wire head_push_through;
  wire head_push_sibling;
  wire head_push_io;
  wire [WHERE_W-1:0] head_push_where;
  wire head_pop;
  wire level_valid;
  wire [TICK_W-1:0] level_tick;
  wire level_io;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker; credits keep these FIFOs from filling
  wire level_ready;
  wire [LEVEL_COUNT_W-1:0] level_count;
  wire op_fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire level_push;
  wire level_pop;
  wire [OP_COUNT_W-1:0] op_count;
  wire [QTY_W-1:0] queued_left;
  wire queued_covers;
  wire op_push;
  wire [OP_ENTRY_W-1:0] op_data;
  wire op_fifo_valid;

  wire fill_mode = !purge_reg && !export_reg;
  wire down = !purge_reg && (SIDE == `BW_SIDE_BUY);
  wire [TICK_W-1:0] search_end = down ? TICK_MIN : TICK_MAX;
  wire [TICK_W-1:0] search_first = (!start_purge && (SIDE == `BW_SIDE_BUY)) ? TICK_MAX : TICK_MIN;
  wire [TICK_W-1:0] search_restart = down ? TICK_MAX : TICK_MIN;

  // Read the queue heads once per job
  wire agg_fire = agg_req_reg && agg_req_ready;

  // Push the market, through and outside heads ahead of the levels; an export keeps the outside
  // queue for last
  wire [AGG_QUEUES-1:0] fixed_early = fixed_valid_reg & {!export_reg, 2'b11};
  wire [AGG_QUEUES-1:0] fixed_first = fixed_early & ~(fixed_early << 1) & ~(fixed_early << 2);
  wire                     fixed_push = !fixed_done_reg && !agg_wait_reg && !agg_req_reg && (fixed_early != 0) &&
      head_ready;
  wire [     HANDLE_W-1:0] fixed_data = fixed_first[0] ? fixed_head_reg[0] :
      (fixed_first[1] ? fixed_head_reg[1] : fixed_head_reg[2]);

  // Search the bitmap for the next level while credits remain, straight from a response when possible
  wire [RESERVE_W-1:0] looked_up = {{(RESERVE_W - HEAD_COUNT_W) {1'b0}}, head_count} +
      {{(RESERVE_W - CREDIT_W) {1'b0}}, lvl_wait_reg};
  wire [RESERVE_W-1:0] head_reserved = looked_up + {{(RESERVE_W - CREDIT_W) {1'b0}}, find_credit_reg};
  // Keep an allocation, and a walk whose op queue is full, to the shallower window of levels
  // found, looked up and queued together. In an allocation the two walkers take turns and a
  // deeper window only delays the first fills, and a walk whose ops wait, as the sell side's do
  // while the buys export, would only take the level and bitmap ports from the side that is
  // moving.
  wire ops_full = op_count == OP_DEPTH[OP_COUNT_W-1:0];
  wire narrow = fill_mode || ops_full;
  wire level_room = narrow ? (head_reserved < FILL_LEVELS[RESERVE_W-1:0]) :
      (find_credit_reg < LEVEL_DEPTH[CREDIT_W-1:0]);
  wire bmp_take = bmp_rsp_valid && bmp_wait_reg;
  wire                     bmp_in_bound = bmp_rsp_found &&
      (down ? (bmp_rsp_tick >= bound_reg) : (bmp_rsp_tick <= bound_reg));
  wire bmp_more = bmp_in_bound && (bmp_rsp_tick != search_end) && (bmp_rsp_tick != bound_reg);
  wire                     bmp_issue = active_reg && fixed_done_reg && !stop_reg && level_room && search_more_reg &&
      !bmp_req_reg && !bmp_wait_reg;

  // Turn to the IO plane's best price once the regular plane is done, while the regular orders
  // found are still being read
  wire planes_left = io_walk_reg && !plane_reg;
  wire plane_switch = planes_left && !stop_reg && bmp_take && !bmp_more;
  wire bmp_direct = active_reg && !stop_reg && level_room && bmp_take && (bmp_more || plane_switch);
  wire [TICK_W-1:0] bmp_next_tick = down ? bmp_rsp_tick - 1'b1 : bmp_rsp_tick + 1'b1;
  wire [TICK_W-1:0] bmp_step_tick = plane_switch ? search_restart : bmp_next_tick;
  wire bmp_fire = bmp_req_valid && bmp_req_ready;
  assign level_push = bmp_take && bmp_in_bound && !stop_reg;

  // Read each level found for its head order
  wire level_drop = level_valid && stop_reg;
  wire lvl_fire = level_valid && !stop_reg && lookup_open_reg && lvl_req_ready;
  wire lvl_take = lvl_rsp_valid && (lvl_wait_reg != {CREDIT_W{1'b0}});
  wire lvl_push = lvl_take && lvl_rsp_found && !stop_reg;
  wire lvl_rsp_io = lvl_rsp_entry[`BW_LVL_IO];
  assign level_pop = lvl_fire || level_drop;

  // Push the outside head of an export once every level head is queued
  wire levels_done = fixed_done_reg && !search_more_reg && !planes_left && !bmp_req_reg && !bmp_wait_reg &&
      !level_valid && (lvl_wait_reg == {CREDIT_W{1'b0}});
  wire outside_push = active_reg && export_reg && fixed_valid_reg[2] && levels_done && head_ready;

  assign head_push = fixed_push || lvl_push || outside_push;
  assign head_push_data = fixed_push ? fixed_data : (outside_push ? fixed_head_reg[2] : lvl_rsp_entry[`BW_LVL_HEAD]);
  assign head_push_through = fixed_push && fixed_first[1];

  // Flag a regular level's sibling as the lookup found it, because IO levels do not change before
  // the walk reaches them. Every walk reaches an IO level only after the regular orders at its tick
  // have left, so an IO level's ops carry no sibling.
  assign head_push_sibling = lvl_push && !lvl_rsp_io && lvl_rsp_sibling;
  assign head_push_io = lvl_push && lvl_rsp_io;

  // Tell the engine where a level of several orders sits, so that it reads the level ahead of
  // the first fill there
  wire lvl_rsp_deep = lvl_rsp_entry[`BW_LVL_COUNT] > ONE_ORDER;
  assign head_push_where = lvl_push ? {lvl_rsp_location, lvl_rsp_entry[`BW_LVL_TICK], lvl_rsp_deep} :
      {WHERE_W{1'b0}};

  // A level leaves the finder's credit count once it is looked up or dropped
  wire [1:0] credit_release = {1'b0, bmp_take && !level_push} + {1'b0, lvl_fire} + {1'b0, level_drop};

  // Chase the next links, issuing the next read in the cycle a response arrives
  wire chase_take = ost_rsp_valid && chase_wait_reg;
  wire [     OP_COUNT_W:0] op_reserved = {1'b0, op_count} + {{OP_COUNT_W{1'b0}}, order_valid_reg} +
      {{OP_COUNT_W{1'b0}}, chase_take};
  wire op_credit = op_reserved < OP_DEPTH[OP_COUNT_W:0];

  // Read the order store at most every other cycle in an export, because the engine reads each
  // exported order once more on the same port. An export message needs at most one walker read,
  // and a burst of refills at the turn to the other side would hold the engine's reads back.
  wire read_open = !(export_reg && read_last_reg);
  wire chase_go = active_reg && !stop_reg && op_credit && read_open;
  wire link_more = chase_take && ost_rsp_next_valid && !stop_reg;
  wire from_link = chase_go && link_more;
  wire from_pending = chase_go && pending_valid_reg;
  wire                     from_head = chase_go && head_valid && !pending_valid_reg &&
      (chase_take ? !ost_rsp_next_valid : !chase_wait_reg);
  wire ost_fire = ost_req_valid && ost_req_ready;
  assign head_pop = (from_head && ost_req_ready) || (head_valid && stop_reg);

  // Allocate the remaining volume to the order just read. The subtract closes a one-cycle loop
  // and stays one expression, because synthesis builds a faster adder from it than from
  // hand-split carry-select pieces.
  wire [SUM_W:0] left_after = {1'b0, left_reg} - {{(SUM_W + 1 - QTY_W) {1'b0}}, order_qty_reg};
  wire order_covers = left_after[SUM_W] || (left_after[SUM_W-1:0] == {SUM_W{1'b0}});
  wire order_use = order_valid_reg && !stop_reg;
  wire order_expire = export_reg && (order_class_reg != `BW_CLASS_REGULAR);
  wire                     order_iceberg = export_reg && !order_expire && (order_disp_reg != {QTY_W{1'b0}}) &&
      (order_disp_reg < order_qty_reg);
  assign op_push = order_use && (!fill_mode || (order_qty_reg != {QTY_W{1'b0}}));
  assign op_data = {
    order_handle_reg,
    order_qty_reg,
    left_reg[QTY_W-1:0],
    fill_mode && order_covers,
    order_iceberg,
    order_through_reg,
    order_sibling_reg,
    order_expire,
    order_io_reg,
    order_where_reg
  };

  // The regular orders of the IO pass's side total exactly its regular volume, so the order
  // that covers it hands the walk over to the IO orders
  wire io_refill = io_walk_reg && !io_pass_reg;
  wire [SUM_W-1:0] left_refill = io_refill ? extra_reg : {SUM_W{1'b0}};

  // Finish once nothing is left to read and every op has left
  wire reads_idle = !agg_req_reg && !agg_wait_reg && !bmp_req_reg && !bmp_wait_reg &&
      (lvl_wait_reg == {CREDIT_W{1'b0}}) && !level_valid && !chase_wait_reg && !pending_valid_reg &&
      !order_valid_reg;
  wire                     exhausted = fixed_done_reg && !search_more_reg && !planes_left && !head_valid &&
      (fixed_valid_reg == {AGG_QUEUES{1'b0}});
  wire finish = active_reg && reads_idle && (stop_reg || exhausted) && !op_fifo_valid;

  bw_fifo #(
      .WIDTH  (HEAD_ENTRY_W),
      .DEPTH  (HEAD_DEPTH),
      .COUNT_W(HEAD_COUNT_W)
  ) u_head_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(head_push),
      .s_ready(head_ready),
      .s_data({
        head_push_data, head_push_through, head_push_sibling, head_push_io, head_push_where
      }),
      .m_valid(head_valid),
      .m_ready(head_pop),
      .m_data({head_data, head_through, head_sibling, head_io, head_where}),
      .count(head_count)
  );

  bw_fifo #(
      .WIDTH  (LEVEL_ENTRY_W),
      .DEPTH  (LEVEL_DEPTH),
      .COUNT_W(LEVEL_COUNT_W)
  ) u_level_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(level_push),
      .s_ready(level_ready),
      .s_data ({bmp_rsp_tick, plane_reg}),
      .m_valid(level_valid),
      .m_ready(level_pop),
      .m_data ({level_tick, level_io}),
      .count  (level_count)
  );

  bw_fifo #(
      .WIDTH  (OP_ENTRY_W),
      .DEPTH  (OP_DEPTH),
      .COUNT_W(OP_COUNT_W)
  ) u_op_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(op_push),
      .s_ready(op_fifo_ready),
      .s_data(op_data),
      .m_valid(op_fifo_valid),
      .m_ready(op_ready),
      .m_data({
        op_handle,
        op_order_qty,
        queued_left,
        queued_covers,
        op_iceberg,
        op_through,
        op_sibling,
        op_expire,
        op_io,
        op_level_location,
        op_level_tick,
        op_level_ahead
      }),
      .count(op_count)
  );

  // Job and side totals
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg      <= 1'b0;
      purge_reg       <= 1'b0;
      export_reg      <= 1'b0;
      instrument_reg  <= {`BW_INSTR_W{1'b0}};
      bound_reg       <= {TICK_W{1'b0}};
      left_reg        <= {SUM_W{1'b0}};
      stop_reg        <= 1'b0;
      io_walk_reg     <= 1'b0;
      io_pass_reg     <= 1'b0;
      extra_reg       <= {SUM_W{1'b0}};
      agg_req_reg     <= 1'b0;
      agg_wait_reg    <= 1'b0;
      fixed_valid_reg <= {AGG_QUEUES{1'b0}};
      fixed_done_reg  <= 1'b0;
    end else if (start) begin
      active_reg      <= 1'b1;
      purge_reg       <= start_purge;
      export_reg      <= start_export;
      instrument_reg  <= start_instrument;
      bound_reg       <= start_purge ? TICK_MAX : (start_export ? ~search_first : start_tick);
      left_reg        <= start_volume - start_extra;
      stop_reg        <= !start_purge && !start_export && (start_volume == {SUM_W{1'b0}});
      io_walk_reg     <= !start_purge && !start_export && (start_extra != {SUM_W{1'b0}});
      io_pass_reg     <= 1'b0;
      extra_reg       <= start_extra;
      agg_req_reg     <= 1'b1;
      agg_wait_reg    <= 1'b0;
      fixed_valid_reg <= {AGG_QUEUES{1'b0}};
      fixed_done_reg  <= 1'b0;
    end else begin
      if (agg_fire) begin
        agg_req_reg  <= 1'b0;
        agg_wait_reg <= 1'b1;
      end
      if (agg_rsp_valid && agg_wait_reg) begin
        agg_wait_reg <= 1'b0;
        fixed_valid_reg[0] <= agg_rsp_entry[MARKET_LSB+Q_COUNT_LSB+:Q_COUNT_W] != {Q_COUNT_W{1'b0}};
        fixed_valid_reg[1] <= agg_rsp_entry[THROUGH_LSB+Q_COUNT_LSB+:Q_COUNT_W] != {Q_COUNT_W{1'b0}};
        if (purge_reg || export_reg) io_walk_reg <= agg_rsp_entry[`BW_AGG_IO] != {SUM_W{1'b0}};
        fixed_valid_reg[2] <= (purge_reg || export_reg) &&
            (agg_rsp_entry[OUTSIDE_LSB+Q_COUNT_LSB+:Q_COUNT_W] != {Q_COUNT_W{1'b0}});
      end
      if (fixed_push) fixed_valid_reg <= fixed_valid_reg & ~fixed_first;
      if (outside_push) fixed_valid_reg[2] <= 1'b0;
      if (!fixed_done_reg && !agg_req_reg && !agg_wait_reg && active_reg &&
          ((fixed_early == {AGG_QUEUES{1'b0}}) || (fixed_push && ((fixed_early & ~fixed_first) == 0))))
        fixed_done_reg <= 1'b1;

      if (op_push && fill_mode) begin
        left_reg <= order_covers ? left_refill : left_after[SUM_W-1:0];
        if (order_covers && io_refill) io_pass_reg <= 1'b1;
        if (order_covers && !io_refill) stop_reg <= 1'b1;
      end
      if (finish) active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (agg_rsp_valid && agg_wait_reg) begin
      fixed_head_reg[0] <= agg_rsp_entry[MARKET_LSB+:HANDLE_W];
      fixed_head_reg[1] <= agg_rsp_entry[THROUGH_LSB+:HANDLE_W];
      fixed_head_reg[2] <= agg_rsp_entry[OUTSIDE_LSB+:HANDLE_W];
    end
  end

  // Level finder
  always @(posedge clk) begin
    if (!rst_n) begin
      search_more_reg  <= 1'b0;
      search_tick_reg  <= {TICK_W{1'b0}};
      plane_reg        <= 1'b0;
      bmp_req_reg      <= 1'b0;
      bmp_wait_reg     <= 1'b0;
      find_credit_reg  <= {CREDIT_W{1'b0}};
      lvl_wait_reg     <= {CREDIT_W{1'b0}};
      lookup_open_reg  <= 1'b0;
      lookup_low_reg   <= 1'b0;
    end else if (start) begin
      search_more_reg  <= 1'b1;
      search_tick_reg  <= search_first;
      plane_reg        <= 1'b0;
      find_credit_reg  <= {CREDIT_W{1'b0}};
    end else begin
      if ((bmp_issue || bmp_direct) && !bmp_fire) bmp_req_reg <= 1'b1;
      else if (bmp_fire) bmp_req_reg <= 1'b0;
      if (bmp_fire) bmp_wait_reg <= 1'b1;
      else if (bmp_take) bmp_wait_reg <= 1'b0;
      if (bmp_take) begin
        search_more_reg <= bmp_more || plane_switch;
        search_tick_reg <= bmp_step_tick;
      end
      if (plane_switch) plane_reg <= 1'b1;
      if (stop_reg) search_more_reg <= 1'b0;

      find_credit_reg <= find_credit_reg + {{(CREDIT_W - 1) {1'b0}}, bmp_issue || bmp_direct} -
          {{(CREDIT_W - 2) {1'b0}}, credit_release};

      // Open the lookups one short of a full head queue and rank them low above the
      // threshold. Both flags see the counts of the cycle before, so each allows for the
      // lookup that this cycle may add.
      lookup_open_reg <= looked_up < HEAD_DEPTH[RESERVE_W-1:0] - 1'b1;
      lookup_low_reg  <= looked_up >= LOW_HEADS[RESERVE_W-1:0];

      case ({
        lvl_fire, lvl_take
      })
        2'b10:   lvl_wait_reg <= lvl_wait_reg + 1'b1;
        2'b01:   lvl_wait_reg <= lvl_wait_reg - 1'b1;
        default: lvl_wait_reg <= lvl_wait_reg;
      endcase
    end
  end

  // Order chase
  always @(posedge clk) begin
    if (!rst_n || start) begin
      chase_wait_reg    <= 1'b0;
      pending_valid_reg <= 1'b0;
      order_valid_reg   <= 1'b0;
      read_last_reg     <= 1'b0;
    end else begin
      read_last_reg <= ost_fire;
      if (ost_fire) chase_wait_reg <= 1'b1;
      else if (chase_take) chase_wait_reg <= 1'b0;

      // Keep a link that could not be read at once
      if (ost_fire || stop_reg) pending_valid_reg <= 1'b0;
      else if (link_more) pending_valid_reg <= 1'b1;
      if (link_more && !ost_fire) pending_handle_reg <= ost_rsp_next;

      order_valid_reg <= chase_take && !stop_reg;
    end
  end

  always @(posedge clk) begin
    if (ost_fire) begin
      chase_handle_reg  <= ost_req_handle;
      chase_through_reg <= from_head ? head_through : chase_through_reg;
      chase_sibling_reg <= from_head ? head_sibling : chase_sibling_reg;
      chase_io_reg      <= from_head ? head_io : chase_io_reg;
      chase_where_reg   <= from_head ? head_where : chase_where_reg;
    end
    if (chase_take) begin
      order_handle_reg  <= chase_handle_reg;
      order_qty_reg     <= ost_rsp_qty;
      order_disp_reg    <= ost_rsp_disp;
      order_through_reg <= chase_through_reg;
      order_sibling_reg <= chase_sibling_reg;
      order_io_reg      <= chase_io_reg;
      order_class_reg   <= ost_rsp_class;
      order_where_reg   <= chase_where_reg;
    end
  end

  // Take the smaller of order and remaining volume after the queue, off the subtract path
  assign op_fill_qty = queued_covers ? queued_left : op_order_qty;
  assign active = active_reg;
  assign op_valid = op_fifo_valid;
  assign lvl_req_valid = level_valid && !stop_reg && lookup_open_reg;
  assign lvl_req_low = lookup_low_reg;
  assign lvl_req_instrument = instrument_reg;
  assign lvl_req_side = SIDE;
  assign lvl_req_tick = level_tick;
  assign lvl_req_io = level_io;
  assign bmp_req_valid = bmp_req_reg || bmp_direct;
  assign bmp_req_instrument = instrument_reg;
  assign bmp_req_side = SIDE;
  assign bmp_req_tick = bmp_req_reg ? search_tick_reg : bmp_step_tick;
  assign bmp_req_down = down;
  assign bmp_req_io = plane_reg || (!bmp_req_reg && plane_switch);
  assign agg_req_valid = agg_req_reg;
  assign agg_req_instrument = instrument_reg;
  assign agg_req_side = SIDE;
  assign ost_req_valid = from_link || from_pending || from_head;
  assign ost_req_handle     = from_link ? ost_rsp_next : (from_pending ? pending_handle_reg : head_data);

endmodule
