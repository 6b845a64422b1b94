// Allocation, purge, export and uncross op issue

`include "bw_defs.vh"

module bw_alc #(
    parameter integer NUM_INSTRUMENTS = 128
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       dec_valid,
    output wire                       dec_ready,
    input  wire [    `BW_INSTR_W-1:0] dec_instrument,
    input  wire [                1:0] dec_outcome,
    input  wire [     `BW_TICK_W-1:0] dec_tick,
    input  wire [      `BW_SUM_W-1:0] dec_volume,
    input  wire [      `BW_SUM_W-1:0] dec_extra,
    input  wire                       dec_io_side,
    input  wire                       dec_use_ref,
    input  wire [    `BW_PRICE_W-1:0] dec_ref_price,
    input  wire [   `BW_HANDLE_W-1:0] dec_head,
    input  wire [               63:0] dec_aux,
    input  wire                       dec_beyond,
    input  wire                       commit_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The notice bus carries fields for other listeners
    input  wire [   `BW_COMMIT_W-1:0] commit_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       m_op_valid,
    input  wire                       m_op_ready,
    output wire [       `BW_OP_W-1:0] m_op_data,
    output wire                       uncross_due,
    output wire                       ahead_hint_valid,
    output wire                       ahead_hint_side,
    output wire [    `BW_INSTR_W-1:0] ahead_hint_instrument,
    output wire [     `BW_TICK_W-1:0] ahead_hint_tick,
    output wire                       ahead_hint_io,
    output wire [  `BW_LVL_LOC_W-1:0] ahead_hint_location,
    output wire                       lvl_walk_buy_req_valid,
    output wire                       lvl_walk_buy_req_low,
    input  wire                       lvl_walk_buy_req_ready,
    output wire [    `BW_INSTR_W-1:0] lvl_walk_buy_req_instrument,
    output wire                       lvl_walk_buy_req_side,
    output wire [     `BW_TICK_W-1:0] lvl_walk_buy_req_tick,
    output wire                       lvl_walk_buy_req_io,
    input  wire                       lvl_walk_buy_rsp_valid,
    input  wire                       lvl_walk_buy_rsp_found,
    input  wire [  `BW_LVL_LOC_W-1:0] lvl_walk_buy_rsp_location,
    input  wire [`BW_LVL_ENTRY_W-1:0] lvl_walk_buy_rsp_entry,
    input  wire                       lvl_walk_buy_rsp_sibling,
    output wire                       bmp_walk_buy_req_valid,
    input  wire                       bmp_walk_buy_req_ready,
    output wire [    `BW_INSTR_W-1:0] bmp_walk_buy_req_instrument,
    output wire                       bmp_walk_buy_req_side,
    output wire [     `BW_TICK_W-1:0] bmp_walk_buy_req_tick,
    output wire                       bmp_walk_buy_req_down,
    output wire                       bmp_walk_buy_req_io,
    input  wire                       bmp_walk_buy_rsp_valid,
    input  wire                       bmp_walk_buy_rsp_found,
    input  wire [     `BW_TICK_W-1:0] bmp_walk_buy_rsp_tick,
    output wire                       agg_walk_buy_req_valid,
    input  wire                       agg_walk_buy_req_ready,
    output wire [    `BW_INSTR_W-1:0] agg_walk_buy_req_instrument,
    output wire                       agg_walk_buy_req_side,
    input  wire                       agg_walk_buy_rsp_valid,
    input  wire [`BW_AGG_ENTRY_W-1:0] agg_walk_buy_rsp_entry,
    output wire                       ost_walk_buy_req_valid,
    input  wire                       ost_walk_buy_req_ready,
    output wire [   `BW_HANDLE_W-1:0] ost_walk_buy_req_handle,
    input  wire                       ost_walk_buy_rsp_valid,
    input  wire                       ost_walk_buy_rsp_next_valid,
    input  wire [   `BW_HANDLE_W-1:0] ost_walk_buy_rsp_next,
    input  wire [      `BW_QTY_W-1:0] ost_walk_buy_rsp_qty,
    input  wire [      `BW_QTY_W-1:0] ost_walk_buy_rsp_disp,
    input  wire [    `BW_CLASS_W-1:0] ost_walk_buy_rsp_class,
    input  wire [    `BW_PRICE_W-1:0] ost_walk_buy_rsp_price,
    output wire                       lvl_walk_sell_req_valid,
    output wire                       lvl_walk_sell_req_low,
    input  wire                       lvl_walk_sell_req_ready,
    output wire [    `BW_INSTR_W-1:0] lvl_walk_sell_req_instrument,
    output wire                       lvl_walk_sell_req_side,
    output wire [     `BW_TICK_W-1:0] lvl_walk_sell_req_tick,
    output wire                       lvl_walk_sell_req_io,
    input  wire                       lvl_walk_sell_rsp_valid,
    input  wire                       lvl_walk_sell_rsp_found,
    input  wire [  `BW_LVL_LOC_W-1:0] lvl_walk_sell_rsp_location,
    input  wire [`BW_LVL_ENTRY_W-1:0] lvl_walk_sell_rsp_entry,
    input  wire                       lvl_walk_sell_rsp_sibling,
    output wire                       bmp_walk_sell_req_valid,
    input  wire                       bmp_walk_sell_req_ready,
    output wire [    `BW_INSTR_W-1:0] bmp_walk_sell_req_instrument,
    output wire                       bmp_walk_sell_req_side,
    output wire [     `BW_TICK_W-1:0] bmp_walk_sell_req_tick,
    output wire                       bmp_walk_sell_req_down,
    output wire                       bmp_walk_sell_req_io,
    input  wire                       bmp_walk_sell_rsp_valid,
    input  wire                       bmp_walk_sell_rsp_found,
    input  wire [     `BW_TICK_W-1:0] bmp_walk_sell_rsp_tick,
    output wire                       agg_walk_sell_req_valid,
    input  wire                       agg_walk_sell_req_ready,
    output wire [    `BW_INSTR_W-1:0] agg_walk_sell_req_instrument,
    output wire                       agg_walk_sell_req_side,
    input  wire                       agg_walk_sell_rsp_valid,
    input  wire [`BW_AGG_ENTRY_W-1:0] agg_walk_sell_rsp_entry,
    output wire                       ost_walk_sell_req_valid,
    input  wire                       ost_walk_sell_req_ready,
    output wire [   `BW_HANDLE_W-1:0] ost_walk_sell_req_handle,
    input  wire                       ost_walk_sell_rsp_valid,
    input  wire                       ost_walk_sell_rsp_next_valid,
    input  wire [   `BW_HANDLE_W-1:0] ost_walk_sell_rsp_next,
    input  wire [      `BW_QTY_W-1:0] ost_walk_sell_rsp_qty,
    input  wire [      `BW_QTY_W-1:0] ost_walk_sell_rsp_disp,
    input  wire [    `BW_CLASS_W-1:0] ost_walk_sell_rsp_class,
    /* verilator lint_off UNUSEDSIGNAL */
    // The price of a sell order is never read; the buy port reads the uncross price
    input  wire [    `BW_PRICE_W-1:0] ost_walk_sell_rsp_price,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       busy
);

  localparam integer OP_W = `BW_OP_W;
  localparam integer AUX_W = 64;
  localparam integer FLAGS_W = 8;
  localparam integer PURGE_COUNT_W = $clog2(NUM_INSTRUMENTS + 1);
  localparam integer OUT_DEPTH = 2;
  localparam integer OUT_COUNT_W = 2;
  localparam integer JOB_DEPTH = 16;
  localparam integer JOB_COUNT_W = 5;
  localparam integer JOB_W = `BW_INSTR_W + 2 + `BW_TICK_W + 2 * `BW_SUM_W + 1 + `BW_PRICE_W + AUX_W;
  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_WALK = 3'd1;
  localparam [2:0] STATE_FENCE = 3'd2;
  localparam [2:0] STATE_FENCE_WAIT = 3'd3;
  localparam [2:0] STATE_DONE = 3'd4;
  localparam [2:0] STATE_EXPORT = 3'd5;

  reg [2:0] state_reg;
  reg purge_reg;
  reg export_reg;
  reg first_sent_reg;
  reg [`BW_INSTR_W-1:0] instrument_reg;
  reg [1:0] outcome_reg;
  reg [`BW_TICK_W-1:0] tick_reg;
  reg [`BW_SUM_W-1:0] volume_reg;
  reg [`BW_SUM_W-1:0] extra_reg;
  reg io_side_reg;
  reg [`BW_PRICE_W-1:0] price_reg;
  reg [AUX_W-1:0] aux_reg;
  reg walk_start_reg;
  reg sell_turn_reg;
  reg [PURGE_COUNT_W-1:0] uncross_pending_reg;
  reg [OUT_COUNT_W-1:0] head_queued_reg;

  wire purge_valid;
  wire [`BW_INSTR_W-1:0] purge_instrument;
  wire purge_take;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker
  wire purge_fifo_ready;
  wire [PURGE_COUNT_W-1:0] purge_count;
  wire [OUT_COUNT_W-1:0] out_count;
  wire [JOB_COUNT_W-1:0] job_count;
  wire [`BW_QTY_W-1:0] buy_op_order_qty;
  wire [`BW_QTY_W-1:0] sell_op_order_qty;
  wire buy_op_through;
  wire sell_op_through;
  wire buy_op_io;
  wire sell_op_io;
  /* verilator lint_on UNUSEDSIGNAL */
  wire out_ready;
  wire out_push;
  reg [OP_W-1:0] out_data;

  wire head_idle;
  wire head_op_valid;
  wire head_send;
  wire [OP_W-1:0] head_op_data;
  wire job_room;
  wire job_push;
  wire [JOB_W-1:0] job_push_data;
  wire job_valid;
  wire job_take;
  wire [JOB_W-1:0] job_data;

  wire buy_active;
  wire buy_op_valid;
  wire buy_op_ready;
  wire [`BW_HANDLE_W-1:0] buy_op_handle;
  wire [`BW_QTY_W-1:0] buy_op_fill_qty;
  wire buy_op_iceberg;
  wire buy_op_sibling;
  wire buy_op_expire;
  wire [`BW_LVL_LOC_W-1:0] buy_op_level_location;
  wire [`BW_TICK_W-1:0] buy_op_level_tick;
  wire buy_op_level_ahead;
  wire buy_ost_req_valid;
  wire buy_ost_req_ready;
  wire [`BW_HANDLE_W-1:0] buy_ost_req_handle;
  wire buy_ost_rsp_valid;
  wire sell_active;
  wire sell_op_valid;
  wire sell_op_ready;
  wire [`BW_HANDLE_W-1:0] sell_op_handle;
  wire [`BW_QTY_W-1:0] sell_op_fill_qty;
  wire sell_op_iceberg;
  wire sell_op_sibling;
  wire sell_op_expire;
  wire [`BW_LVL_LOC_W-1:0] sell_op_level_location;
  wire [`BW_TICK_W-1:0] sell_op_level_tick;
  wire sell_op_level_ahead;

  // Watch the notices for closes and for the fence of the running job
  wire [`BW_OPCODE_W-1:0] notice_code = commit_data[`BW_COMMIT_CODE];
  wire [`BW_INSTR_W-1:0] notice_instrument = commit_data[`BW_COMMIT_INSTR];
  wire                       notice_close = commit_valid && (notice_code == `BW_OP_STATE) &&
      (commit_data[`BW_COMMIT_PHASE] == `BW_PHASE_CLOSING);
  wire                       notice_fence = commit_valid && (notice_code == `BW_OP_FENCE) &&
      (notice_instrument == instrument_reg);

  bw_fifo #(
      .WIDTH  (`BW_INSTR_W),
      .DEPTH  (NUM_INSTRUMENTS),
      .COUNT_W(PURGE_COUNT_W)
  ) u_purge_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(notice_close),
      .s_ready(purge_fifo_ready),
      .s_data (notice_instrument),
      .m_valid(purge_valid),
      .m_ready(purge_take),
      .m_data (purge_instrument),
      .count  (purge_count)
  );

  // Publish each decision as it comes and queue its job
  bw_alc_head #(
      .JOB_W(JOB_W)
  ) u_head (
      .clk              (clk),
      .rst_n            (rst_n),
      .dec_valid        (dec_valid),
      .dec_ready        (dec_ready),
      .dec_instrument   (dec_instrument),
      .dec_outcome      (dec_outcome),
      .dec_tick         (dec_tick),
      .dec_volume       (dec_volume),
      .dec_extra        (dec_extra),
      .dec_io_side      (dec_io_side),
      .dec_use_ref      (dec_use_ref),
      .dec_ref_price    (dec_ref_price),
      .dec_head         (dec_head),
      .dec_aux          (dec_aux),
      .dec_beyond       (dec_beyond),
      .job_room         (job_room),
      .job_push         (job_push),
      .job_data         (job_push_data),
      .op_valid         (head_op_valid),
      .op_ready         (head_send),
      .op_data          (head_op_data),
      .walker_req_valid (buy_ost_req_valid),
      .walker_req_ready (buy_ost_req_ready),
      .walker_req_handle(buy_ost_req_handle),
      .ost_req_ready    (ost_walk_buy_req_ready),
      .ost_req_valid    (ost_walk_buy_req_valid),
      .ost_req_handle   (ost_walk_buy_req_handle),
      .ost_rsp_valid    (ost_walk_buy_rsp_valid),
      .ost_rsp_price    (ost_walk_buy_rsp_price),
      .walker_rsp_valid (buy_ost_rsp_valid),
      .idle             (head_idle)
  );

  bw_fifo #(
      .WIDTH  (JOB_W),
      .DEPTH  (JOB_DEPTH),
      .COUNT_W(JOB_COUNT_W)
  ) u_job_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(job_push),
      .s_ready(job_room),
      .s_data (job_push_data),
      .m_valid(job_valid),
      .m_ready(job_take),
      .m_data (job_data),
      .count  (job_count)
  );

  // Take a queued job first, else a purge once no decision waits anywhere
  wire idle = (state_reg == STATE_IDLE);
  assign job_take   = idle && job_valid;
  assign purge_take = idle && !job_valid && head_idle && !dec_valid && purge_valid;

  wire [`BW_INSTR_W-1:0] job_instrument;
  wire [1:0] job_outcome;
  wire [`BW_TICK_W-1:0] job_tick;
  wire [`BW_SUM_W-1:0] job_volume;
  wire [`BW_SUM_W-1:0] job_extra;
  wire job_io_side;
  wire [`BW_PRICE_W-1:0] job_price;
  wire [AUX_W-1:0] job_aux;
  assign {job_instrument, job_outcome, job_tick, job_volume, job_extra, job_io_side, job_price, job_aux} = job_data;

  // Give the head op the op queue first, except between an iceberg's two export messages.
  // Hold the running job's ops from the decision's take to its auction op, so that the
  // engine grants at most the op already presented ahead of it. A purge and an export
  // finish the buy side first.
  assign head_send = head_op_valid && !first_sent_reg && out_ready;
  wire job_slot = out_ready && (head_idle || first_sent_reg);

  // Hold the running job's walker ops while an UNCROSS notice waits for its auction op, so
  // that the engine has drained them when the auction op arrives. Each notice leads to
  // exactly one head op. The hold lapses while the job queue is full, because the decision
  // then waits in the scan unit for this job to end.
  wire notice_uncross = commit_valid && (notice_code == `BW_OP_UNCROSS);
  wire uncross_waiting = (uncross_pending_reg != {PURGE_COUNT_W{1'b0}});
  wire walker_hold = uncross_waiting && job_room && !first_sent_reg;
  wire walker_slot = job_slot && !walker_hold;

  // Count auction and extension ops queued for the engine
  wire [`BW_OPCODE_W-1:0] out_code = m_op_data[`BW_OP_CODE];
  wire head_out = m_op_valid && m_op_ready &&
      ((out_code == `BW_OP_AUCTION) || (out_code == `BW_OP_EXTENSION));

  always @(posedge clk) begin
    if (!rst_n) head_queued_reg <= {OUT_COUNT_W{1'b0}};
    else if (head_send && !head_out) head_queued_reg <= head_queued_reg + 1'b1;
    else if (head_out && !head_send) head_queued_reg <= head_queued_reg - 1'b1;
  end

  assign uncross_due = (uncross_waiting && job_room) || (head_queued_reg != {OUT_COUNT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) uncross_pending_reg <= {PURGE_COUNT_W{1'b0}};
    else if (notice_uncross && !head_send) uncross_pending_reg <= uncross_pending_reg + 1'b1;
    else if (head_send && !notice_uncross && uncross_waiting)
      uncross_pending_reg <= uncross_pending_reg - 1'b1;
  end

  wire walk_phase = (state_reg == STATE_WALK);
  wire buy_side_first = purge_reg || export_reg;
  wire buy_turn = walk_phase && buy_op_valid && (buy_side_first || !sell_op_valid || !sell_turn_reg);
  wire sell_turn = walk_phase && sell_op_valid && !buy_turn && (!buy_side_first || !buy_active);

  // Send an iceberg's first export message and keep its walker op for the second
  wire turn_iceberg = sell_turn ? sell_op_iceberg : buy_op_iceberg;
  wire export_first = export_reg && (buy_turn || sell_turn) && turn_iceberg && !first_sent_reg;

  // Flag a walker op's sibling level, and the expiry of a CO or IO order
  wire turn_sibling = sell_turn ? sell_op_sibling : buy_op_sibling;
  wire turn_expire = export_reg && (sell_turn ? sell_op_expire : buy_op_expire);
  reg [FLAGS_W-1:0] walk_flags;
  always @(*) begin
    walk_flags = {FLAGS_W{1'b0}};
    walk_flags[`BW_EXPORT_FIRST] = export_first;
    walk_flags[`BW_EXPORT_EXPIRE] = turn_expire;
    walk_flags[`BW_WALK_SIBLING] = turn_sibling;
  end

  // Pass the order's level on with every walker op
  reg [AUX_W-1:0] walk_aux;
  always @(*) begin
    walk_aux = {AUX_W{1'b0}};
    walk_aux[`BW_AUX_LEVEL_LOC] = sell_turn ? sell_op_level_location : buy_op_level_location;
    walk_aux[`BW_AUX_LEVEL_TICK] = sell_turn ? sell_op_level_tick : buy_op_level_tick;
    walk_aux[`BW_AUX_LEVEL_IO] = sell_turn ? sell_op_io : buy_op_io;
    walk_aux[`BW_AUX_LEVEL_AHEAD] = sell_turn ? sell_op_level_ahead : buy_op_level_ahead;
  end

  // Name the waiting sell walker's first level of several orders while the buys go first, so
  // that the engine has read it ahead when the sells start. The sells have no op in the engine
  // yet, so this level is the next one their read-ahead entries must hold.
  reg hint_valid_reg;
  reg hint_io_reg;
  reg [`BW_TICK_W-1:0] hint_tick_reg;
  reg [`BW_LVL_LOC_W-1:0] hint_location_reg;
  wire sell_waits = walk_phase && buy_side_first && buy_active && sell_op_valid && sell_op_level_ahead;

  always @(posedge clk) begin
    if (!rst_n) hint_valid_reg <= 1'b0;
    else hint_valid_reg <= sell_waits;
  end

  always @(posedge clk) begin
    hint_io_reg       <= sell_op_io;
    hint_tick_reg     <= sell_op_level_tick;
    hint_location_reg <= sell_op_level_location;
  end

  assign ahead_hint_valid = hint_valid_reg;
  assign ahead_hint_side = `BW_SIDE_SELL;
  assign ahead_hint_instrument = instrument_reg;
  assign ahead_hint_tick = hint_tick_reg;
  assign ahead_hint_io = hint_io_reg;
  assign ahead_hint_location = hint_location_reg;

  wire fence_op = (state_reg == STATE_FENCE);
  wire done_op = (state_reg == STATE_DONE);
  assign out_push      = head_send || (job_slot && (fence_op || done_op)) || (walker_slot && (buy_turn || sell_turn));
  assign buy_op_ready = walker_slot && buy_turn;
  assign sell_op_ready = walker_slot && sell_turn;
  wire buy_op_pop = buy_op_ready && !export_first;
  wire sell_op_pop = sell_op_ready && !export_first;

  bw_fifo #(
      .WIDTH  (OP_W),
      .DEPTH  (OUT_DEPTH),
      .COUNT_W(OUT_COUNT_W)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(out_push),
      .s_ready(out_ready),
      .s_data (out_data),
      .m_valid(m_op_valid),
      .m_ready(m_op_ready),
      .m_data (m_op_data),
      .count  (out_count)
  );

  // Format the op of this cycle
  always @(*) begin
    out_data = {OP_W{1'b0}};
    out_data[`BW_OP_INSTR] = instrument_reg;
    if (head_send) begin
      out_data = head_op_data;
    end else if (fence_op) begin
      out_data[`BW_OP_CODE] = `BW_OP_FENCE;
    end else if (done_op) begin
      out_data[`BW_OP_CODE] = `BW_OP_DONE;
      if (purge_reg) out_data[`BW_OP_FLAGS] = {{(FLAGS_W - 1) {1'b0}}, 1'b1} << `BW_DONE_PURGE;
      else begin
        out_data[`BW_OP_AUX] = aux_reg;
        if (outcome_reg == `BW_OUT_EXTEND)
          out_data[`BW_OP_FLAGS] = {{(FLAGS_W - 1) {1'b0}}, 1'b1} << `BW_DONE_EXTEND;
      end
    end else if (export_reg) begin
      out_data[`BW_OP_CODE]   = `BW_OP_EXPORT;
      out_data[`BW_OP_SIDE]   = sell_turn;
      out_data[`BW_OP_HANDLE] = sell_turn ? sell_op_handle : buy_op_handle;
      out_data[`BW_OP_FLAGS]  = walk_flags;
      out_data[`BW_OP_AUX]    = walk_aux;
    end else begin
      out_data[`BW_OP_CODE]   = purge_reg ? `BW_OP_PURGE : `BW_OP_FILL;
      out_data[`BW_OP_SIDE]   = sell_turn;
      out_data[`BW_OP_HANDLE] = sell_turn ? sell_op_handle : buy_op_handle;
      out_data[`BW_OP_TICK]   = tick_reg;
      out_data[`BW_OP_PRICE]  = purge_reg ? {`BW_PRICE_W{1'b0}} : price_reg;
      out_data[`BW_OP_FLAGS]  = walk_flags;
      out_data[`BW_OP_AUX]    = walk_aux;
      if (!purge_reg) out_data[`BW_OP_FILL_QTY] = sell_turn ? sell_op_fill_qty : buy_op_fill_qty;
    end
  end

  // Run one job at a time
  wire walkers_idle = !buy_active && !sell_active && !walk_start_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= STATE_IDLE;
      purge_reg      <= 1'b0;
      export_reg     <= 1'b0;
      first_sent_reg <= 1'b0;
      instrument_reg <= {`BW_INSTR_W{1'b0}};
      outcome_reg    <= `BW_OUT_NO_CROSS;
      tick_reg       <= {`BW_TICK_W{1'b0}};
      volume_reg     <= {`BW_SUM_W{1'b0}};
      extra_reg      <= {`BW_SUM_W{1'b0}};
      io_side_reg    <= `BW_SIDE_BUY;
      price_reg      <= {`BW_PRICE_W{1'b0}};
      aux_reg        <= {AUX_W{1'b0}};
      walk_start_reg <= 1'b0;
      sell_turn_reg  <= 1'b0;
    end else begin
      walk_start_reg <= 1'b0;
      if (buy_op_ready) sell_turn_reg <= 1'b1;
      else if (sell_op_ready) sell_turn_reg <= 1'b0;
      if (export_first && walker_slot) first_sent_reg <= 1'b1;
      else if (buy_op_pop || sell_op_pop) first_sent_reg <= 1'b0;

      case (state_reg)
        STATE_IDLE: begin
          if (job_take) begin
            purge_reg      <= 1'b0;
            export_reg     <= 1'b0;
            instrument_reg <= job_instrument;
            outcome_reg    <= job_outcome;
            tick_reg       <= job_tick;
            volume_reg     <= job_volume;
            extra_reg      <= job_extra;
            io_side_reg    <= job_io_side;
            price_reg      <= job_price;
            aux_reg        <= job_aux;
            walk_start_reg <= (job_outcome == `BW_OUT_TRADE);
            if (job_outcome == `BW_OUT_TRADE) state_reg <= STATE_WALK;
            else if (job_outcome == `BW_OUT_EXTEND) state_reg <= STATE_DONE;
            else state_reg <= STATE_EXPORT;
          end else if (purge_take) begin
            purge_reg      <= 1'b1;
            export_reg     <= 1'b0;
            instrument_reg <= purge_instrument;
            tick_reg       <= {`BW_TICK_W{1'b0}};
            volume_reg     <= {`BW_SUM_W{1'b0}};
            extra_reg      <= {`BW_SUM_W{1'b0}};
            aux_reg        <= {AUX_W{1'b0}};
            walk_start_reg <= 1'b1;
            state_reg      <= STATE_WALK;
          end
        end
        STATE_WALK: begin
          if (walkers_idle) state_reg <= STATE_FENCE;
        end
        STATE_FENCE: begin
          if (job_slot) state_reg <= STATE_FENCE_WAIT;
        end
        STATE_FENCE_WAIT: begin
          if (notice_fence) state_reg <= (purge_reg || export_reg) ? STATE_DONE : STATE_EXPORT;
        end

        // Export the residual book once every fill has committed
        STATE_EXPORT: begin
          export_reg     <= 1'b1;
          walk_start_reg <= 1'b1;
          state_reg      <= STATE_WALK;
        end
        default: begin
          if (job_slot) state_reg <= STATE_IDLE;
        end
      endcase
    end
  end

  // Give the IO orders' volume to the side opposite the surplus, and V less that to its regular
  // orders
  wire fill_job = !purge_reg && !export_reg;
  wire [`BW_SUM_W-1:0] buy_extra = (fill_job && (io_side_reg == `BW_SIDE_BUY)) ? extra_reg : {`BW_SUM_W{1'b0}};
  wire [`BW_SUM_W-1:0] sell_extra = (fill_job && (io_side_reg == `BW_SIDE_SELL)) ? extra_reg : {`BW_SUM_W{1'b0}};

  bw_alc_walker #(
      .SIDE(`BW_SIDE_BUY)
  ) u_buy (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (walk_start_reg),
      .start_purge       (purge_reg),
      .start_export      (export_reg),
      .start_instrument  (instrument_reg),
      .start_tick        (tick_reg),
      .start_volume      (volume_reg),
      .start_extra       (buy_extra),
      .active            (buy_active),
      .op_valid          (buy_op_valid),
      .op_ready          (buy_op_pop),
      .op_handle         (buy_op_handle),
      .op_fill_qty       (buy_op_fill_qty),
      .op_order_qty      (buy_op_order_qty),
      .op_iceberg        (buy_op_iceberg),
      .op_through        (buy_op_through),
      .op_sibling        (buy_op_sibling),
      .op_expire         (buy_op_expire),
      .op_io             (buy_op_io),
      .op_level_location (buy_op_level_location),
      .op_level_tick     (buy_op_level_tick),
      .op_level_ahead    (buy_op_level_ahead),
      .lvl_req_valid     (lvl_walk_buy_req_valid),
      .lvl_req_low       (lvl_walk_buy_req_low),
      .lvl_req_ready     (lvl_walk_buy_req_ready),
      .lvl_req_instrument(lvl_walk_buy_req_instrument),
      .lvl_req_side      (lvl_walk_buy_req_side),
      .lvl_req_tick      (lvl_walk_buy_req_tick),
      .lvl_req_io        (lvl_walk_buy_req_io),
      .lvl_rsp_valid     (lvl_walk_buy_rsp_valid),
      .lvl_rsp_found     (lvl_walk_buy_rsp_found),
      .lvl_rsp_location  (lvl_walk_buy_rsp_location),
      .lvl_rsp_entry     (lvl_walk_buy_rsp_entry),
      .lvl_rsp_sibling   (lvl_walk_buy_rsp_sibling),
      .bmp_req_valid     (bmp_walk_buy_req_valid),
      .bmp_req_ready     (bmp_walk_buy_req_ready),
      .bmp_req_instrument(bmp_walk_buy_req_instrument),
      .bmp_req_side      (bmp_walk_buy_req_side),
      .bmp_req_tick      (bmp_walk_buy_req_tick),
      .bmp_req_down      (bmp_walk_buy_req_down),
      .bmp_req_io        (bmp_walk_buy_req_io),
      .bmp_rsp_valid     (bmp_walk_buy_rsp_valid),
      .bmp_rsp_found     (bmp_walk_buy_rsp_found),
      .bmp_rsp_tick      (bmp_walk_buy_rsp_tick),
      .agg_req_valid     (agg_walk_buy_req_valid),
      .agg_req_ready     (agg_walk_buy_req_ready),
      .agg_req_instrument(agg_walk_buy_req_instrument),
      .agg_req_side      (agg_walk_buy_req_side),
      .agg_rsp_valid     (agg_walk_buy_rsp_valid),
      .agg_rsp_entry     (agg_walk_buy_rsp_entry),
      .ost_req_valid     (buy_ost_req_valid),
      .ost_req_ready     (buy_ost_req_ready),
      .ost_req_handle    (buy_ost_req_handle),
      .ost_rsp_valid     (buy_ost_rsp_valid),
      .ost_rsp_next_valid(ost_walk_buy_rsp_next_valid),
      .ost_rsp_next      (ost_walk_buy_rsp_next),
      .ost_rsp_qty       (ost_walk_buy_rsp_qty),
      .ost_rsp_disp      (ost_walk_buy_rsp_disp),
      .ost_rsp_class     (ost_walk_buy_rsp_class)
  );

  bw_alc_walker #(
      .SIDE(`BW_SIDE_SELL)
  ) u_sell (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (walk_start_reg),
      .start_purge       (purge_reg),
      .start_export      (export_reg),
      .start_instrument  (instrument_reg),
      .start_tick        (tick_reg),
      .start_volume      (volume_reg),
      .start_extra       (sell_extra),
      .active            (sell_active),
      .op_valid          (sell_op_valid),
      .op_ready          (sell_op_pop),
      .op_handle         (sell_op_handle),
      .op_fill_qty       (sell_op_fill_qty),
      .op_order_qty      (sell_op_order_qty),
      .op_iceberg        (sell_op_iceberg),
      .op_through        (sell_op_through),
      .op_sibling        (sell_op_sibling),
      .op_expire         (sell_op_expire),
      .op_io             (sell_op_io),
      .op_level_location (sell_op_level_location),
      .op_level_tick     (sell_op_level_tick),
      .op_level_ahead    (sell_op_level_ahead),
      .lvl_req_valid     (lvl_walk_sell_req_valid),
      .lvl_req_low       (lvl_walk_sell_req_low),
      .lvl_req_ready     (lvl_walk_sell_req_ready),
      .lvl_req_instrument(lvl_walk_sell_req_instrument),
      .lvl_req_side      (lvl_walk_sell_req_side),
      .lvl_req_tick      (lvl_walk_sell_req_tick),
      .lvl_req_io        (lvl_walk_sell_req_io),
      .lvl_rsp_valid     (lvl_walk_sell_rsp_valid),
      .lvl_rsp_found     (lvl_walk_sell_rsp_found),
      .lvl_rsp_location  (lvl_walk_sell_rsp_location),
      .lvl_rsp_entry     (lvl_walk_sell_rsp_entry),
      .lvl_rsp_sibling   (lvl_walk_sell_rsp_sibling),
      .bmp_req_valid     (bmp_walk_sell_req_valid),
      .bmp_req_ready     (bmp_walk_sell_req_ready),
      .bmp_req_instrument(bmp_walk_sell_req_instrument),
      .bmp_req_side      (bmp_walk_sell_req_side),
      .bmp_req_tick      (bmp_walk_sell_req_tick),
      .bmp_req_down      (bmp_walk_sell_req_down),
      .bmp_req_io        (bmp_walk_sell_req_io),
      .bmp_rsp_valid     (bmp_walk_sell_rsp_valid),
      .bmp_rsp_found     (bmp_walk_sell_rsp_found),
      .bmp_rsp_tick      (bmp_walk_sell_rsp_tick),
      .agg_req_valid     (agg_walk_sell_req_valid),
      .agg_req_ready     (agg_walk_sell_req_ready),
      .agg_req_instrument(agg_walk_sell_req_instrument),
      .agg_req_side      (agg_walk_sell_req_side),
      .agg_rsp_valid     (agg_walk_sell_rsp_valid),
      .agg_rsp_entry     (agg_walk_sell_rsp_entry),
      .ost_req_valid     (ost_walk_sell_req_valid),
      .ost_req_ready     (ost_walk_sell_req_ready),
      .ost_req_handle    (ost_walk_sell_req_handle),
      .ost_rsp_valid     (ost_walk_sell_rsp_valid),
      .ost_rsp_next_valid(ost_walk_sell_rsp_next_valid),
      .ost_rsp_next      (ost_walk_sell_rsp_next),
      .ost_rsp_qty       (ost_walk_sell_rsp_qty),
      .ost_rsp_disp      (ost_walk_sell_rsp_disp),
      .ost_rsp_class     (ost_walk_sell_rsp_class)
  );

  assign busy = !idle || !head_idle || job_valid || purge_valid || m_op_valid;

endmodule
