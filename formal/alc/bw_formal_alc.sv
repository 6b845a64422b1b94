// Allocation proof harness

`include "bw_defs.vh"

module bw_formal_alc #(
    parameter integer ORDERS = 2,
    parameter integer IO_ORDERS = 2,
    parameter integer IO_LIVE = 1,
    parameter integer PERIOD = 2,
    parameter integer READ_PERIOD = 1,
    parameter integer BOUND = 96,
    parameter integer STEP_BOUND = 42,
    parameter integer FENCE_LAG = 2
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire [              ORDERS-1:0] book_live_buy,
    input  wire [              ORDERS-1:0] book_live_sell,
    input  wire [              ORDERS-1:0] book_market_buy,
    input  wire [              ORDERS-1:0] book_market_sell,
    input  wire [   ORDERS*`BW_TICK_W-1:0] book_tick_buy,
    input  wire [   ORDERS*`BW_TICK_W-1:0] book_tick_sell,
    input  wire [    ORDERS*`BW_QTY_W-1:0] book_qty_buy,
    input  wire [    ORDERS*`BW_QTY_W-1:0] book_qty_sell,
    input  wire [           IO_ORDERS-1:0] book_io_live_buy,
    input  wire [           IO_ORDERS-1:0] book_io_live_sell,
    input  wire [IO_ORDERS*`BW_TICK_W-1:0] book_io_tick_buy,
    input  wire [IO_ORDERS*`BW_TICK_W-1:0] book_io_tick_sell,
    input  wire [ IO_ORDERS*`BW_QTY_W-1:0] book_io_qty_buy,
    input  wire [ IO_ORDERS*`BW_QTY_W-1:0] book_io_qty_sell,
    input  wire [                     1:0] dec_pick_outcome,
    input  wire [          `BW_TICK_W-1:0] dec_pick_tick,
    input  wire                            dec_pick_use_ref,
    input  wire                            dec_pick_beyond,
    input  wire                            op_ready_in,
    input  wire [                     4:0] port_ready_in,
    output wire                            op_fire,
    output wire [                     3:0] op_code,
    output wire                            op_side,
    output wire [        `BW_HANDLE_W-1:0] op_handle,
    output wire [           `BW_QTY_W-1:0] op_fill_qty,
    output wire                            decision_taken,
    output wire                            done_seen,
    output wire [           `BW_SUM_W-1:0] volume,
    output wire [           `BW_SUM_W-1:0] extra,
    output wire                            io_side,
    output wire [           `BW_SUM_W-1:0] filled_buy,
    output wire [           `BW_SUM_W-1:0] filled_sell
);

  localparam integer QTY_W = `BW_QTY_W;
  localparam integer SUM_W = `BW_SUM_W;
  localparam integer TICK_W = `BW_TICK_W;
  localparam integer HANDLE_W = `BW_HANDLE_W;
  localparam integer SIDES = 2;
  localparam integer TIME_W = 7;
  localparam integer STALL_W = 3;
  localparam integer PORT_LVL = 0;
  localparam integer PORT_BMP = 1;
  localparam integer PORT_AGG = 2;
  localparam integer PORT_OST = 3;
  localparam integer PORT_OP = 4;
  localparam integer PORTS = 5;
  localparam integer Q_HEAD_LSB = 0;
  localparam integer Q_COUNT_LSB = 30;
  localparam integer Q_COUNT_W = 16;
  localparam [HANDLE_W-1:0] SELL_BASE = 4;
  localparam integer SLOTS = ORDERS + IO_ORDERS;
  localparam integer SLOT_W = (SLOTS > 2) ? 2 : 1;

  // The proof starts from this value, and the testbench drives reset itself
  /* verilator lint_off PROCASSINIT */
  reg first_reg = 1'b1;
  /* verilator lint_on PROCASSINIT */

  // Start the proof in reset
  always @(posedge clk) first_reg <= 1'b0;

  always @(*) begin
    if (first_reg) assume (!rst_n);
  end

  // Fix the book during reset: per side, up to ORDERS regular orders in the market queue or on a
  // level, then up to IO_ORDERS IO orders on IO levels
  reg [SLOTS-1:0] live_reg[0:SIDES-1];
  reg [SLOTS-1:0] market_reg[0:SIDES-1];
  reg [TICK_W-1:0] tick_reg[0:SIDES-1][0:SLOTS-1];
  reg [QTY_W-1:0] qty_reg[0:SIDES-1][0:SLOTS-1];
  wire [SLOTS-1:0] io_slot = {{IO_ORDERS{1'b1}}, {ORDERS{1'b0}}};
  reg [1:0] outcome_reg;
  reg [TICK_W-1:0] dec_tick_reg;
  reg use_ref_reg;
  reg beyond_reg;
  integer s;
  integer i;
  integer j;

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg[0]   <= {book_io_live_buy, book_live_buy};
      live_reg[1]   <= {book_io_live_sell, book_live_sell};
      market_reg[0] <= {{IO_ORDERS{1'b0}}, book_market_buy};
      market_reg[1] <= {{IO_ORDERS{1'b0}}, book_market_sell};
      for (i = 0; i < ORDERS; i = i + 1) begin
        tick_reg[0][i] <= book_tick_buy[i*TICK_W+:TICK_W];
        tick_reg[1][i] <= book_tick_sell[i*TICK_W+:TICK_W];
        qty_reg[0][i]  <= book_qty_buy[i*QTY_W+:QTY_W];
        qty_reg[1][i]  <= book_qty_sell[i*QTY_W+:QTY_W];
      end
      for (i = 0; i < IO_ORDERS; i = i + 1) begin
        tick_reg[0][ORDERS+i] <= book_io_tick_buy[i*TICK_W+:TICK_W];
        tick_reg[1][ORDERS+i] <= book_io_tick_sell[i*TICK_W+:TICK_W];
        qty_reg[0][ORDERS+i]  <= book_io_qty_buy[i*QTY_W+:QTY_W];
        qty_reg[1][ORDERS+i]  <= book_io_qty_sell[i*QTY_W+:QTY_W];
      end
      outcome_reg  <= dec_pick_outcome;
      dec_tick_reg <= dec_pick_tick;
      use_ref_reg  <= dec_pick_use_ref;
      beyond_reg   <= dec_pick_beyond;
    end
  end

  // A breach beyond the band ends in an extension or no trade
  wire beyond = beyond_reg && ((outcome_reg == `BW_OUT_EXTEND) || (outcome_reg == `BW_OUT_NO_TRADE));

  // Resting orders have a quantity, and IO orders rest only where the job allows them
  always @(*) begin
    if (rst_n) begin
      if (IO_LIVE == 0)
        assume ((live_reg[0] & io_slot) == {SLOTS{1'b0}} && (live_reg[1] & io_slot) == {SLOTS{1'b0}});
      for (s = 0; s < SIDES; s = s + 1) begin
        for (i = 0; i < SLOTS; i = i + 1) begin
          if (live_reg[s][i]) assume (qty_reg[s][i] != {QTY_W{1'b0}});
        end
      end
    end
  end

  // Sum what each side offers at the decision tick, buys at or above it and sells at or below it,
  // apart for regular and IO orders
  reg [SIDES-1:0] eligible[0:SLOTS-1];
  reg [SUM_W-1:0] offered[0:SIDES-1];
  reg [SUM_W-1:0] offered_io[0:SIDES-1];

  always @(*) begin
    for (s = 0; s < SIDES; s = s + 1) begin
      offered[s] = {SUM_W{1'b0}};
      offered_io[s] = {SUM_W{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        eligible[i][s] = live_reg[s][i] && (market_reg[s][i] ||
            ((s == 0) ? (tick_reg[s][i] >= dec_tick_reg) : (tick_reg[s][i] <= dec_tick_reg)));
        if (eligible[i][s] && !io_slot[i])
          offered[s] = offered[s] + {{(SUM_W - QTY_W) {1'b0}}, qty_reg[s][i]};
        if (eligible[i][s] && io_slot[i])
          offered_io[s] = offered_io[s] + {{(SUM_W - QTY_W) {1'b0}}, qty_reg[s][i]};
      end
    end
  end

  // Take v0 from the regular orders, and in a trade with v0 above zero the extra volume from the
  // IO orders opposite the surplus, up to the surplus
  wire [SUM_W-1:0] regular_volume = (offered[0] < offered[1]) ? offered[0] : offered[1];
  wire [SUM_W-1:0] surplus = (offered[0] > offered[1]) ? offered[0] - offered[1] : offered[1] - offered[0];
  assign io_side = (offered[0] > offered[1]) ? `BW_SIDE_SELL : `BW_SIDE_BUY;
  wire [SUM_W-1:0] io_offered = offered_io[io_side];
  wire io_trade = (outcome_reg == `BW_OUT_TRADE) && (regular_volume != {SUM_W{1'b0}});
  assign extra  = !io_trade ? {SUM_W{1'b0}} : ((surplus < io_offered) ? surplus : io_offered);
  assign volume = regular_volume + extra;

  // Stall the op port at most PERIOD - 1 cycles in a row, and each read port READ_PERIOD - 1
  reg  [STALL_W-1:0] stall_reg  [0:PORTS-1];
  wire [  PORTS-1:0] port_ready;
  wire [  PORTS-1:0] port_wait;
  genvar g;

  generate
    for (g = 0; g < PORTS; g = g + 1) begin : g_port
      localparam integer LIMIT = (g == PORT_OP) ? PERIOD : READ_PERIOD;
      wire requested = (g == PORT_OP) ? op_ready_in : port_ready_in[g];
      assign port_ready[g] = requested || (stall_reg[g] == LIMIT[STALL_W-1:0] - 1'b1);
      always @(posedge clk) begin
        if (!rst_n || !port_wait[g] || port_ready[g]) stall_reg[g] <= {STALL_W{1'b0}};
        else stall_reg[g] <= stall_reg[g] + 1'b1;
      end
    end
  endgenerate

  // Offer the decision right after reset until it is taken
  reg taken_reg;
  wire dec_ready;
  wire dec_valid = rst_n && !taken_reg;
  wire dec_fire = dec_valid && dec_ready;

  wire m_op_valid;
  // Only the code, side, handle and fill quantity of an op are checked
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BW_OP_W-1:0] m_op_data;
  /* verilator lint_on UNUSEDSIGNAL */
  reg commit_valid;
  reg [`BW_COMMIT_W-1:0] commit_data;

  // Walker port wires, buy then sell
  wire [SIDES-1:0] lvl_req_valid;
  wire [SIDES-1:0] bmp_req_valid;
  wire [SIDES-1:0] agg_req_valid;
  wire [SIDES-1:0] ost_req_valid;
  wire [TICK_W-1:0] lvl_req_tick[0:SIDES-1];
  wire [TICK_W-1:0] bmp_req_tick[0:SIDES-1];
  wire [SIDES-1:0] bmp_req_down;
  wire [SIDES-1:0] bmp_req_io;
  wire [SIDES-1:0] lvl_req_io;
  wire [HANDLE_W-1:0] ost_req_handle[0:SIDES-1];
  reg [SIDES-1:0] lvl_rsp_valid;
  reg [SIDES-1:0] lvl_rsp_found;
  reg [`BW_LVL_ENTRY_W-1:0] lvl_rsp_entry[0:SIDES-1];
  reg [SIDES-1:0] lvl_rsp_sibling;
  reg [SIDES-1:0] bmp_rsp_valid;
  reg [SIDES-1:0] bmp_rsp_found;
  reg [TICK_W-1:0] bmp_rsp_tick[0:SIDES-1];
  reg [SIDES-1:0] agg_rsp_valid;
  reg [`BW_AGG_ENTRY_W-1:0] agg_rsp_entry[0:SIDES-1];
  reg [SIDES-1:0] ost_rsp_valid;
  reg [SIDES-1:0] ost_rsp_next_valid;
  reg [HANDLE_W-1:0] ost_rsp_next[0:SIDES-1];
  reg [QTY_W-1:0] ost_rsp_qty[0:SIDES-1];
  reg [`BW_CLASS_W-1:0] ost_rsp_class[0:SIDES-1];

  assign port_wait[PORT_LVL] = |lvl_req_valid;
  assign port_wait[PORT_BMP] = |bmp_req_valid;
  assign port_wait[PORT_AGG] = |agg_req_valid;
  assign port_wait[PORT_OST] = |ost_req_valid;
  assign port_wait[PORT_OP]  = m_op_valid;

  /* verilator lint_off PINCONNECTEMPTY */
  bw_alc #(
      .NUM_INSTRUMENTS(2)
  ) u_alc (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .dec_valid                   (dec_valid),
      .dec_ready                   (dec_ready),
      .dec_instrument              ({`BW_INSTR_W{1'b0}}),
      .dec_outcome                 (outcome_reg),
      .dec_tick                    (dec_tick_reg),
      .dec_volume                  (volume),
      .dec_extra                   (extra),
      .dec_io_side                 (io_side),
      .dec_use_ref                 (use_ref_reg),
      .dec_ref_price               ({`BW_PRICE_W{1'b0}}),
      .dec_head                    ({HANDLE_W{1'b0}}),
      .dec_aux                     (64'd0),
      .dec_beyond                  (beyond),
      .commit_valid                (commit_valid),
      .commit_data                 (commit_data),
      .m_op_valid                  (m_op_valid),
      .m_op_ready                  (port_ready[PORT_OP]),
      .m_op_data                   (m_op_data),
      .ahead_hint_valid            (),
      .ahead_hint_side             (),
      .ahead_hint_instrument       (),
      .ahead_hint_tick             (),
      .ahead_hint_io               (),
      .ahead_hint_location         (),
      .lvl_walk_buy_req_valid      (lvl_req_valid[0]),
      .lvl_walk_buy_req_low        (),
      .lvl_walk_buy_req_ready      (port_ready[PORT_LVL]),
      .lvl_walk_buy_req_instrument (),
      .lvl_walk_buy_req_side       (),
      .lvl_walk_buy_req_tick       (lvl_req_tick[0]),
      .lvl_walk_buy_req_io         (lvl_req_io[0]),
      .lvl_walk_buy_rsp_valid      (lvl_rsp_valid[0]),
      .lvl_walk_buy_rsp_found      (lvl_rsp_found[0]),
      .lvl_walk_buy_rsp_location   ({`BW_LVL_LOC_W{1'b0}}),
      .lvl_walk_buy_rsp_entry      (lvl_rsp_entry[0]),
      .lvl_walk_buy_rsp_sibling    (lvl_rsp_sibling[0]),
      .bmp_walk_buy_req_valid      (bmp_req_valid[0]),
      .bmp_walk_buy_req_ready      (port_ready[PORT_BMP]),
      .bmp_walk_buy_req_instrument (),
      .bmp_walk_buy_req_side       (),
      .bmp_walk_buy_req_tick       (bmp_req_tick[0]),
      .bmp_walk_buy_req_down       (bmp_req_down[0]),
      .bmp_walk_buy_req_io         (bmp_req_io[0]),
      .bmp_walk_buy_rsp_valid      (bmp_rsp_valid[0]),
      .bmp_walk_buy_rsp_found      (bmp_rsp_found[0]),
      .bmp_walk_buy_rsp_tick       (bmp_rsp_tick[0]),
      .agg_walk_buy_req_valid      (agg_req_valid[0]),
      .agg_walk_buy_req_ready      (port_ready[PORT_AGG]),
      .agg_walk_buy_req_instrument (),
      .agg_walk_buy_req_side       (),
      .agg_walk_buy_rsp_valid      (agg_rsp_valid[0]),
      .agg_walk_buy_rsp_entry      (agg_rsp_entry[0]),
      .ost_walk_buy_req_valid      (ost_req_valid[0]),
      .ost_walk_buy_req_ready      (port_ready[PORT_OST]),
      .ost_walk_buy_req_handle     (ost_req_handle[0]),
      .ost_walk_buy_rsp_valid      (ost_rsp_valid[0]),
      .ost_walk_buy_rsp_next_valid (ost_rsp_next_valid[0]),
      .ost_walk_buy_rsp_next       (ost_rsp_next[0]),
      .ost_walk_buy_rsp_qty        (ost_rsp_qty[0]),
      .ost_walk_buy_rsp_disp       ({QTY_W{1'b0}}),
      .ost_walk_buy_rsp_class      (ost_rsp_class[0]),
      .ost_walk_buy_rsp_price      ({`BW_PRICE_W{1'b0}}),
      .lvl_walk_sell_req_valid     (lvl_req_valid[1]),
      .lvl_walk_sell_req_low       (),
      .lvl_walk_sell_req_ready     (port_ready[PORT_LVL]),
      .lvl_walk_sell_req_instrument(),
      .lvl_walk_sell_req_side      (),
      .lvl_walk_sell_req_tick      (lvl_req_tick[1]),
      .lvl_walk_sell_req_io        (lvl_req_io[1]),
      .lvl_walk_sell_rsp_valid     (lvl_rsp_valid[1]),
      .lvl_walk_sell_rsp_found     (lvl_rsp_found[1]),
      .lvl_walk_sell_rsp_location  ({`BW_LVL_LOC_W{1'b0}}),
      .lvl_walk_sell_rsp_entry     (lvl_rsp_entry[1]),
      .lvl_walk_sell_rsp_sibling   (lvl_rsp_sibling[1]),
      .bmp_walk_sell_req_valid     (bmp_req_valid[1]),
      .bmp_walk_sell_req_ready     (port_ready[PORT_BMP]),
      .bmp_walk_sell_req_instrument(),
      .bmp_walk_sell_req_side      (),
      .bmp_walk_sell_req_tick      (bmp_req_tick[1]),
      .bmp_walk_sell_req_down      (bmp_req_down[1]),
      .bmp_walk_sell_req_io        (bmp_req_io[1]),
      .bmp_walk_sell_rsp_valid     (bmp_rsp_valid[1]),
      .bmp_walk_sell_rsp_found     (bmp_rsp_found[1]),
      .bmp_walk_sell_rsp_tick      (bmp_rsp_tick[1]),
      .agg_walk_sell_req_valid     (agg_req_valid[1]),
      .agg_walk_sell_req_ready     (port_ready[PORT_AGG]),
      .agg_walk_sell_req_instrument(),
      .agg_walk_sell_req_side      (),
      .agg_walk_sell_rsp_valid     (agg_rsp_valid[1]),
      .agg_walk_sell_rsp_entry     (agg_rsp_entry[1]),
      .ost_walk_sell_req_valid     (ost_req_valid[1]),
      .ost_walk_sell_req_ready     (port_ready[PORT_OST]),
      .ost_walk_sell_req_handle    (ost_req_handle[1]),
      .ost_walk_sell_rsp_valid     (ost_rsp_valid[1]),
      .ost_walk_sell_rsp_next_valid(ost_rsp_next_valid[1]),
      .ost_walk_sell_rsp_next      (ost_rsp_next[1]),
      .ost_walk_sell_rsp_qty       (ost_rsp_qty[1]),
      .ost_walk_sell_rsp_disp      ({QTY_W{1'b0}}),
      .ost_walk_sell_rsp_class     (ost_rsp_class[1]),
      .ost_walk_sell_rsp_price     ({`BW_PRICE_W{1'b0}}),
      .busy                        ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Answer each accepted read one cycle later from the book
  reg [SIDES-1:0] bmp_hit;
  reg [TICK_W-1:0] bmp_hit_tick[0:SIDES-1];
  reg [SIDES-1:0] lvl_hit;
  reg [SIDES-1:0] lvl_sibling;
  reg [HANDLE_W-1:0] lvl_head[0:SIDES-1];
  reg [HANDLE_W-1:0] market_head[0:SIDES-1];
  reg [SIDES-1:0] link_valid;
  reg [HANDLE_W-1:0] link_next[0:SIDES-1];
  reg [QTY_W-1:0] read_qty[0:SIDES-1];
  reg [SIDES-1:0] read_io;
  reg [ORDERS-1:0] market_count[0:SIDES-1];
  reg [SUM_W-1:0] io_total[0:SIDES-1];
  reg [HANDLE_W-1:0] base;
  reg [HANDLE_W-1:0] index;
  reg [TICK_W-1:0] candidate;

  always @(*) begin
    for (s = 0; s < SIDES; s = s + 1) begin
      base = (s == 0) ? {HANDLE_W{1'b0}} : SELL_BASE;

      // Nearest level of the searched plane at or beyond the searched tick
      bmp_hit[s] = 1'b0;
      bmp_hit_tick[s] = {TICK_W{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        candidate = tick_reg[s][i];
        if (live_reg[s][i] && !market_reg[s][i] && (io_slot[i] == bmp_req_io[s]) &&
            (bmp_req_down[s] ? (candidate <= bmp_req_tick[s]) : (candidate >= bmp_req_tick[s])) &&
            (!bmp_hit[s] || (bmp_req_down[s] ? (candidate > bmp_hit_tick[s]) : (candidate < bmp_hit_tick[s])))) begin
          bmp_hit[s] = 1'b1;
          bmp_hit_tick[s] = candidate;
        end
      end

      // Oldest order of a level of the requested class, whether the other class has a level at that
      // tick, the oldest order of the market queue, and the IO total
      lvl_hit[s] = 1'b0;
      lvl_sibling[s] = 1'b0;
      lvl_head[s] = {HANDLE_W{1'b0}};
      market_head[s] = {HANDLE_W{1'b0}};
      market_count[s] = {ORDERS{1'b0}};
      io_total[s] = {SUM_W{1'b0}};
      for (i = SLOTS - 1; i >= 0; i = i - 1) begin
        if (live_reg[s][i] && !market_reg[s][i] && (tick_reg[s][i] == lvl_req_tick[s])) begin
          if (io_slot[i] == lvl_req_io[s]) begin
            lvl_hit[s]  = 1'b1;
            lvl_head[s] = base + i[HANDLE_W-1:0];
          end else begin
            lvl_sibling[s] = 1'b1;
          end
        end
        if (live_reg[s][i] && market_reg[s][i]) begin
          market_head[s]  = base + i[HANDLE_W-1:0];
          market_count[s] = market_count[s] + 1'b1;
        end
        if (live_reg[s][i] && io_slot[i])
          io_total[s] = io_total[s] + {{(SUM_W - QTY_W) {1'b0}}, qty_reg[s][i]};
      end

      // Next order in the same queue
      index = ost_req_handle[s] - base;
      link_valid[s] = 1'b0;
      link_next[s] = {HANDLE_W{1'b0}};
      read_qty[s] = {QTY_W{1'b0}};
      read_io[s] = 1'b0;
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (index == i[HANDLE_W-1:0]) begin
          read_qty[s] = qty_reg[s][i];
          read_io[s]  = io_slot[i];
        end
      end
      for (j = SLOTS - 1; j >= 0; j = j - 1) begin
        for (i = 0; i < SLOTS; i = i + 1) begin
          if ((index == i[HANDLE_W-1:0]) && (j > i) && live_reg[s][j] && (io_slot[j] == io_slot[i]) &&
              (market_reg[s][j] == market_reg[s][i]) &&
              (market_reg[s][i] || (tick_reg[s][j] == tick_reg[s][i]))) begin
            link_valid[s] = 1'b1;
            link_next[s]  = base + j[HANDLE_W-1:0];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < SIDES; s = s + 1) begin
      lvl_rsp_valid[s] <= rst_n && lvl_req_valid[s] && port_ready[PORT_LVL];
      bmp_rsp_valid[s] <= rst_n && bmp_req_valid[s] && port_ready[PORT_BMP];
      agg_rsp_valid[s] <= rst_n && agg_req_valid[s] && port_ready[PORT_AGG];
      ost_rsp_valid[s] <= rst_n && ost_req_valid[s] && port_ready[PORT_OST];
      lvl_rsp_found[s] <= lvl_hit[s];
      lvl_rsp_entry[s] <= {`BW_LVL_ENTRY_W{1'b0}};
      lvl_rsp_entry[s][`BW_LVL_HEAD] <= {{(15 - HANDLE_W) {1'b0}}, lvl_head[s]};
      lvl_rsp_entry[s][`BW_LVL_IO] <= lvl_req_io[s];
      lvl_rsp_sibling[s] <= lvl_sibling[s];
      bmp_rsp_found[s] <= bmp_hit[s];
      bmp_rsp_tick[s] <= bmp_hit_tick[s];
      agg_rsp_entry[s] <= {`BW_AGG_ENTRY_W{1'b0}};
      agg_rsp_entry[s][Q_HEAD_LSB+:HANDLE_W] <= market_head[s];
      agg_rsp_entry[s][Q_COUNT_LSB+:Q_COUNT_W] <= {{(Q_COUNT_W - ORDERS) {1'b0}}, market_count[s]};
      agg_rsp_entry[s][`BW_AGG_IO] <= {{(48 - SUM_W) {1'b0}}, io_total[s]};
      ost_rsp_next_valid[s] <= link_valid[s];
      ost_rsp_next[s] <= link_next[s];
      ost_rsp_qty[s] <= read_qty[s];
      ost_rsp_class[s] <= read_io[s] ? `BW_CLASS_IO : `BW_CLASS_REGULAR;
    end
  end

  // Decode the op stream
  assign op_fire = rst_n && m_op_valid && port_ready[PORT_OP];
  assign op_code = m_op_data[`BW_OP_CODE];
  assign op_side = m_op_data[`BW_OP_SIDE];
  assign op_handle = m_op_data[`BW_OP_HANDLE];
  assign op_fill_qty = m_op_data[`BW_OP_FILL_QTY];

  wire fill_fire = op_fire && (op_code == `BW_OP_FILL);
  wire fence_fire = op_fire && (op_code == `BW_OP_FENCE);
  wire done_fire = op_fire && (op_code == `BW_OP_DONE);
  wire export_fire = op_fire && (op_code == `BW_OP_EXPORT);
  wire [7:0] op_flags = m_op_data[`BW_OP_FLAGS];
  wire export_expire = op_flags[`BW_EXPORT_EXPIRE];
  wire [HANDLE_W-1:0] fill_base = op_side ? SELL_BASE : {HANDLE_W{1'b0}};
  wire [HANDLE_W-1:0] fill_index = op_handle - fill_base;
  wire [SLOT_W-1:0] fill_slot = fill_index[SLOT_W-1:0];
  wire fill_in_range = (fill_index < SLOTS[HANDLE_W-1:0]);
  wire fill_io = fill_in_range && io_slot[fill_slot];

  // Commit the fence a fixed time after it is sent
  reg [FENCE_LAG-1:0] fence_delay_reg;

  always @(posedge clk) begin
    if (!rst_n) fence_delay_reg <= {FENCE_LAG{1'b0}};
    else fence_delay_reg <= {fence_delay_reg[FENCE_LAG-2:0], fence_fire};
  end

  always @(*) begin
    commit_valid = fence_delay_reg[FENCE_LAG-1];
    commit_data = {`BW_COMMIT_W{1'b0}};
    commit_data[`BW_COMMIT_CODE] = `BW_OP_FENCE;
  end

  // Count fills, time and the ops seen
  reg [SUM_W-1:0] filled_reg[0:SIDES-1];
  reg [SUM_W-1:0] filled_io_reg[0:SIDES-1];
  reg [SLOTS-1:0] filled_order_reg[0:SIDES-1];
  reg [TIME_W-1:0] elapsed_reg;
  reg done_reg;
  reg head_seen_reg;
  reg fence_seen_reg;
  reg fence_commit_reg;
  reg step_done_reg;
  reg [SLOTS-1:0] exported_reg[0:SIDES-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      taken_reg        <= 1'b0;
      done_reg         <= 1'b0;
      head_seen_reg    <= 1'b0;
      fence_seen_reg   <= 1'b0;
      fence_commit_reg <= 1'b0;
      step_done_reg    <= 1'b0;
      elapsed_reg      <= {TIME_W{1'b0}};
      for (s = 0; s < SIDES; s = s + 1) begin
        filled_reg[s] <= {SUM_W{1'b0}};
        filled_io_reg[s] <= {SUM_W{1'b0}};
        filled_order_reg[s] <= {SLOTS{1'b0}};
        exported_reg[s] <= {SLOTS{1'b0}};
      end
    end else begin
      if (dec_fire) taken_reg <= 1'b1;
      if (taken_reg && !done_reg && (elapsed_reg != {TIME_W{1'b1}}))
        elapsed_reg <= elapsed_reg + 1'b1;
      if (done_fire) done_reg <= 1'b1;
      if (op_fire && ((op_code == `BW_OP_AUCTION) || (op_code == `BW_OP_EXTENSION)))
        head_seen_reg <= 1'b1;
      if (fence_fire) fence_seen_reg <= 1'b1;
      if (fence_fire || done_fire) step_done_reg <= 1'b1;
      if (commit_valid) fence_commit_reg <= 1'b1;
      if (export_fire && fill_in_range && !(m_op_data[`BW_OP_FLAGS] & (8'd1 << `BW_EXPORT_FIRST)))
        exported_reg[op_side][fill_slot] <= 1'b1;
      if (fill_fire) begin
        filled_reg[op_side] <= filled_reg[op_side] + {{(SUM_W - QTY_W) {1'b0}}, op_fill_qty};
        filled_order_reg[op_side][fill_slot] <= 1'b1;
        if (fill_io)
          filled_io_reg[op_side] <= filled_io_reg[op_side] + {{(SUM_W - QTY_W) {1'b0}}, op_fill_qty};
      end
    end
  end

  assign decision_taken = taken_reg;
  assign done_seen = done_reg;
  assign filled_buy = filled_reg[0];
  assign filled_sell = filled_reg[1];

  wire trade = (outcome_reg == `BW_OUT_TRADE);
  wire extend = (outcome_reg == `BW_OUT_EXTEND);

  // Fill only a resting order on the executable side of the price, once, within its quantity, and
  // an IO order only opposite the surplus
  always @(*) begin
    if (rst_n && fill_fire) begin
      assert (trade && head_seen_reg && !fence_seen_reg);
      assert (fill_in_range);
      if (fill_in_range) begin
        assert (eligible[fill_slot][op_side]);
        assert (!fill_io || (op_side == io_side));
        assert (!filled_order_reg[op_side][fill_slot]);
        assert (op_fill_qty != {QTY_W{1'b0}});
        assert (op_fill_qty <= qty_reg[op_side][fill_slot]);
      end
    end
  end

  // Fill exactly the volume on each side by the allocation's fence, the extra volume of it from IO
  // orders, and keep it to the done op
  always @(*) begin
    if (rst_n && fence_fire && trade && !fence_seen_reg) begin
      assert (filled_reg[0] == volume);
      assert (filled_reg[1] == volume);
      assert (filled_io_reg[io_side] == extra);
    end
    if (rst_n && done_fire) begin
      assert (head_seen_reg);
      assert (fence_seen_reg == !extend);
      if (trade) begin
        assert (filled_reg[0] == volume);
        assert (filled_reg[1] == volume);
      end
    end
  end

  // Export after a hand-off outcome only, in a trade once the allocation's fence has committed, and
  // each resting order once
  always @(*) begin
    if (rst_n && export_fire) begin
      assert (head_seen_reg && !extend);
      assert (!trade || fence_commit_reg);
      assert (fill_in_range);
      if (fill_in_range) begin
        assert (live_reg[op_side][fill_slot]);
        assert (!exported_reg[op_side][fill_slot]);
        assert (export_expire == io_slot[fill_slot]);
      end
    end
  end

  // Send the done op within the bound, and the first fence (the end of the fills in a trade, of the
  // export otherwise) or an extension's done op within the shorter bound
  always @(*) begin
    if (rst_n && !done_reg) assert (elapsed_reg < BOUND[TIME_W-1:0]);
    if (rst_n && !step_done_reg) assert (elapsed_reg < STEP_BOUND[TIME_W-1:0]);
  end

  // Reach a trade that fills two orders on each side, and one whose extra volume is filled
  always @(*) begin
    if (rst_n) cover (done_fire && trade && (&filled_order_reg[0]) && (&filled_order_reg[1]));
    if (rst_n) cover (done_fire && trade && (filled_io_reg[io_side] != {SUM_W{1'b0}}));
  end

`ifndef BW_PROOF
  // Concurrent twins of the properties above, run by the simulator
  wire fill_order_ok = fill_in_range && eligible[fill_slot][op_side] && !filled_order_reg[op_side][fill_slot] &&
      (op_fill_qty != {QTY_W{1'b0}}) && (op_fill_qty <= qty_reg[op_side][fill_slot]) &&
      (!fill_io || (op_side == io_side));
  wire fill_phase_ok = trade && head_seen_reg && !fence_seen_reg;
  wire done_order_ok = head_seen_reg && (fence_seen_reg == !extend);
  wire export_ok = head_seen_reg && !extend && (!trade || fence_commit_reg) && fill_in_range &&
      live_reg[op_side][fill_slot] && !exported_reg[op_side][fill_slot] && (export_expire == io_slot[fill_slot]);
  wire volume_met = !trade || ((filled_reg[0] == volume) && (filled_reg[1] == volume));
  wire extra_met = !trade || (filled_io_reg[io_side] == extra);

  assert property (@(posedge clk) disable iff (!rst_n) fill_fire |-> fill_phase_ok && fill_order_ok);
  assert property (@(posedge clk) disable iff (!rst_n) done_fire |-> done_order_ok && volume_met);
  assert property (@(posedge clk) disable iff (!rst_n) fence_fire && !fence_seen_reg |-> volume_met && extra_met);
  assert property (@(posedge clk) disable iff (!rst_n) export_fire |-> export_ok);
  assert property (@(posedge clk) disable iff (!rst_n) dec_fire |-> ##[1:BOUND] done_fire);
  assert property (@(posedge clk) disable iff (!rst_n) dec_fire |-> ##[1:STEP_BOUND] (fence_fire || done_fire));
  cover property (@(posedge clk) disable iff (!rst_n) done_fire && trade);
  cover property (@(posedge clk) disable iff (!rst_n) done_fire && trade && (filled_io_reg[io_side] != {SUM_W{1'b0}}));
`endif

endmodule
