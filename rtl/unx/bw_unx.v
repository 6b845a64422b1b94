// Equilibrium scan

`include "bw_defs.vh"

module bw_unx #(
    parameter integer NUM_INSTRUMENTS = 128
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       commit_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The notice bus carries fields for other listeners
    input  wire [   `BW_COMMIT_W-1:0] commit_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       lvl_scan_req_valid,
    output wire                       lvl_scan_req_low,
    input  wire                       lvl_scan_req_ready,
    output wire [    `BW_INSTR_W-1:0] lvl_scan_req_instrument,
    output wire [     `BW_TICK_W-1:0] lvl_scan_req_tick,
    input  wire                       lvl_scan_rsp_valid,
    input  wire                       lvl_scan_rsp_buy_found,
    input  wire [      `BW_SUM_W-1:0] lvl_scan_rsp_buy_qty,
    input  wire [   `BW_HANDLE_W-1:0] lvl_scan_rsp_buy_head,
    input  wire                       lvl_scan_rsp_sell_found,
    input  wire [      `BW_SUM_W-1:0] lvl_scan_rsp_sell_qty,
    input  wire [   `BW_HANDLE_W-1:0] lvl_scan_rsp_sell_head,
    output wire [    `BW_INSTR_W-1:0] bmp_scan_sum_instrument,
    input  wire [  `BW_BAND_ROWS-1:0] bmp_scan_sum_buy,
    input  wire [  `BW_BAND_ROWS-1:0] bmp_scan_sum_sell,
    output wire                       bmp_scan_req_valid,
    output wire                       bmp_scan_req_low,
    input  wire                       bmp_scan_req_ready,
    output wire [    `BW_INSTR_W-1:0] bmp_scan_req_instrument,
    output wire [      `BW_ROW_W-1:0] bmp_scan_req_row,
    input  wire                       bmp_scan_rsp_valid,
    input  wire [  `BW_WORD_BITS-1:0] bmp_scan_rsp_buy_word,
    input  wire [  `BW_WORD_BITS-1:0] bmp_scan_rsp_sell_word,
    output wire                       agg_scan_req_valid,
    output wire [    `BW_INSTR_W-1:0] agg_scan_req_instrument,
    input  wire                       agg_scan_rsp_valid,
    input  wire [`BW_AGG_ENTRY_W-1:0] agg_scan_rsp_buy_entry,
    input  wire [`BW_AGG_ENTRY_W-1:0] agg_scan_rsp_sell_entry,
    output wire                       dec_valid,
    input  wire                       dec_ready,
    output wire [    `BW_INSTR_W-1:0] dec_instrument,
    output wire [                1:0] dec_outcome,
    output wire [     `BW_TICK_W-1:0] dec_tick,
    output wire [      `BW_SUM_W-1:0] dec_volume,
    output wire                       dec_use_ref,
    output wire [    `BW_PRICE_W-1:0] dec_ref_price,
    output wire [   `BW_HANDLE_W-1:0] dec_head,
    output wire [               63:0] dec_aux,
    output wire                       dec_beyond,
    output wire                       busy,
    input  wire                       lvl_change_valid,
    input  wire [    `BW_INSTR_W-1:0] lvl_change_instrument,
    input  wire                       lvl_change_side,
    input  wire [     `BW_TICK_W-1:0] lvl_change_tick,
    input  wire                       lvl_change_found,
    input  wire [      `BW_SUM_W-1:0] lvl_change_qty,
    input  wire                       bmp_change_valid,
    input  wire [    `BW_INSTR_W-1:0] bmp_change_instrument,
    input  wire                       bmp_change_side,
    input  wire [     `BW_TICK_W-1:0] bmp_change_tick,
    input  wire                       bmp_change_set,
    input  wire                       ind_sync,
    input  wire [ `BW_BOOK_VER_W-1:0] ver_version,
    output wire                       sync_req,
    output wire                       ver_keep,
    input  wire                       ind_job_valid,
    output wire                       ind_job_ready,
    input  wire [    `BW_INSTR_W-1:0] ind_job_instrument,
    output wire                       ind_res_valid,
    output wire                       ind_res_abandoned,
    output wire [    `BW_INSTR_W-1:0] ind_res_instrument,
    output wire [`BW_IND_FLAGS_W-1:0] ind_res_flags,
    output wire [    `BW_PRICE_W-1:0] ind_res_price,
    output wire [      `BW_SUM_W-1:0] ind_res_volume,
    output wire [      `BW_SUM_W-1:0] ind_res_imbalance,
    output wire                       price_req_valid,
    input  wire                       price_req_ready,
    output wire [   `BW_HANDLE_W-1:0] price_req_handle,
    input  wire                       price_rsp_valid,
    input  wire [    `BW_PRICE_W-1:0] price_rsp_price
);

  localparam integer SUM_W = `BW_SUM_W;
  localparam integer AUX_W = 64;
  localparam integer HALF = SUM_W / 2;
  localparam integer JOB_COUNT_W = $clog2(NUM_INSTRUMENTS + 1);
  localparam integer JOB_AUX_W = `BW_AUX_BREACH_HIGH;
  localparam integer JOB_W = JOB_AUX_W + `BW_PRICE_W;
  localparam integer FLAGS_W = `BW_IND_FLAGS_W;
  localparam integer BMP_LATENCY = 2;
  localparam integer LVL_LATENCY = 3;
  localparam integer FLUSH_W = 4;
  localparam integer RETRY_W = 3;
  localparam [FLUSH_W-1:0] FLUSH_CYCLES = 4'd12;
  localparam [RETRY_W-1:0] RETRY_MAX = 3'd7;
  localparam [`BW_TICK_W-1:0] REF_INDEX = `BW_REF_INDEX;
  localparam [`BW_TICK_W-1:0] TICK_MAX = {`BW_TICK_W{1'b1}};
  localparam [`BW_TICK_W-1:0] TICK_MIN = {`BW_TICK_W{1'b0}};
  localparam [3:0] STATE_IDLE = 4'd0;
  localparam [3:0] STATE_SCAN = 4'd1;
  localparam [3:0] STATE_DECIDE = 4'd2;
  localparam [3:0] STATE_OFFER = 4'd3;
  localparam [3:0] STATE_IND_WAIT = 4'd8;
  localparam [3:0] STATE_IND_SCAN = 4'd9;
  localparam [3:0] STATE_IND_LEVEL = 4'd10;
  localparam [3:0] STATE_IND_PRICE = 4'd11;
  localparam [3:0] STATE_IND_DONE = 4'd12;

  reg [3:0] state_reg;
  reg [`BW_INSTR_W-1:0] instrument_reg;
  reg agg_req_valid_reg;
  reg totals_lo_valid_reg;
  reg [HALF+1:0] buy_total_lo_reg;
  reg [HALF:0] sell_total_lo_reg;
  reg [HALF-1:0] buy_market_hi_reg;
  reg [HALF-1:0] buy_through_hi_reg;
  reg [HALF-1:0] buy_inband_hi_reg;
  reg [HALF-1:0] sell_market_hi_reg;
  reg [HALF-1:0] sell_through_hi_reg;
  reg [SUM_W-1:0] buy_const_reg;
  reg [SUM_W-1:0] sell_const_reg;
  reg dec_valid_reg;
  reg [1:0] dec_outcome_reg;
  reg [`BW_TICK_W-1:0] dec_tick_reg;
  reg [SUM_W-1:0] dec_volume_reg;
  reg dec_use_ref_reg;
  reg [`BW_HANDLE_W-1:0] dec_head_reg;
  reg [AUX_W-1:0] dec_aux_reg;
  reg dec_beyond_reg;

  // Indicative job state
  reg [`BW_INSTR_W-1:0] ind_instrument_reg;
  reg [FLUSH_W-1:0] flush_reg;
  reg [RETRY_W-1:0] retry_reg;
  reg [`BW_BOOK_VER_W-1:0] price_version_reg;
  reg [BMP_LATENCY-1:0] unx_bmp_tag_reg;
  reg [LVL_LATENCY-1:0] unx_lvl_tag_reg;
  reg [LVL_LATENCY-1:0] reread_tag_reg;
  reg reread_wait_reg;
  reg price_wait_reg;
  reg [`BW_HANDLE_W-1:0] price_handle_reg;
  reg [`BW_PRICE_W-1:0] price_reg;
  reg [`BW_TICK_W-1:0] win_tick_reg;
  reg [SUM_W-1:0] win_abs_reg;
  reg win_sell_reg;
  reg win_no_cross_reg;
  reg win_beyond_reg;
  reg [SUM_W-1:0] win_report_reg;
  reg [HALF:0] excess_lo_reg;
  reg [HALF:0] shortfall_lo_reg;
  reg [SUM_W-1:0] book_abs_reg;
  reg book_sell_reg;
  reg res_valid_reg;
  reg res_abandoned_reg;
  reg [FLAGS_W-1:0] res_flags_reg;
  reg [`BW_PRICE_W-1:0] res_price_reg;
  reg [SUM_W-1:0] res_volume_reg;
  reg [SUM_W-1:0] res_imbalance_reg;

  wire job_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker
  wire job_fifo_ready;
  wire [JOB_COUNT_W-1:0] job_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`BW_INSTR_W-1:0] job_instrument;
  wire [JOB_W-1:0] job_params;
  wire start;

  wire cand_valid;
  wire cand_cand;
  wire cand_last;
  wire [`BW_TICK_W-1:0] cand_tick;
  wire [`BW_INSTR_W-1:0] cand_sum_instrument;
  wire cand_bmp_req_valid;
  wire [`BW_INSTR_W-1:0] cand_bmp_req_instrument;
  wire [`BW_ROW_W-1:0] cand_bmp_req_row;
  wire cand_lvl_req_valid;
  wire [`BW_INSTR_W-1:0] cand_lvl_req_instrument;
  wire [`BW_TICK_W-1:0] cand_lvl_req_tick;
  wire eval_valid;
  wire eval_cand;
  wire eval_last;
  wire [`BW_TICK_W-1:0] eval_tick;
  wire [`BW_HANDLE_W-1:0] eval_head;
  wire [SUM_W-1:0] eval_volume;
  wire [SUM_W-1:0] eval_abs;
  wire eval_buy_surplus;
  wire eval_sell_surplus;
  wire pick_done;
  wire [`BW_TICK_W-1:0] pick_tick;
  wire [`BW_HANDLE_W-1:0] pick_head;
  wire [SUM_W-1:0] pick_volume;
  wire pick_buy_surplus;
  wire pick_sell_surplus;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker
  wire beyond_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire beyond_high_test;
  wire beyond_low_test;
  wire beyond_zero_high;
  wire beyond_zero_low;
  wire [SUM_W-1:0] total_demand;
  wire [SUM_W-1:0] total_supply;
  wire [SUM_W-1:0] pick_abs;

  // Indicative stream
  wire [`BW_INSTR_W-1:0] ind_sum_instrument;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker
  wire ind_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  wire ind_bmp_req_valid;
  wire [`BW_ROW_W-1:0] ind_bmp_req_row;
  wire ind_lvl_req_valid;
  wire [`BW_TICK_W-1:0] ind_lvl_req_tick;
  wire frontier_valid;
  wire view_read;
  wire [`BW_TICK_W-1:0] frontier_tick;
  wire [`BW_TICK_W-1:0] view_tick;
  wire view_buy_hit;
  wire view_buy_found;
  wire [SUM_W-1:0] view_buy_qty;
  wire view_sell_hit;
  wire view_sell_found;
  wire [SUM_W-1:0] view_sell_qty;
  wire [`BW_ROW_W-1:0] view_row;
  wire [`BW_WORD_BITS-1:0] view_row_buy_hit;
  wire [`BW_WORD_BITS-1:0] view_row_buy_found;
  wire [`BW_WORD_BITS-1:0] view_row_sell_hit;
  wire [`BW_WORD_BITS-1:0] view_row_sell_found;
  wire row_frontier_valid;
  wire [`BW_ROW_W-1:0] row_frontier;
  wire tok_valid;
  wire tok_cand;
  wire tok_last;
  wire [`BW_TICK_W-1:0] tok_tick;
  wire tok_buy_found;
  wire [SUM_W-1:0] tok_buy_qty;
  wire [`BW_HANDLE_W-1:0] tok_buy_head;
  wire tok_sell_found;
  wire [SUM_W-1:0] tok_sell_qty;
  wire [`BW_HANDLE_W-1:0] tok_sell_head;

  // Queue a job for each uncross notice
  wire notice_uncross = commit_valid && (commit_data[`BW_COMMIT_CODE] == `BW_OP_UNCROSS);
  wire [`BW_INSTR_W-1:0] notice_instrument = commit_data[`BW_COMMIT_INSTR];
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the fields below the breach bit travel with the job
  wire [AUX_W-1:0] notice_aux = commit_data[`BW_COMMIT_AUX];
  /* verilator lint_on UNUSEDSIGNAL */

  bw_fifo #(
      .WIDTH  (`BW_INSTR_W),
      .DEPTH  (NUM_INSTRUMENTS),
      .COUNT_W(JOB_COUNT_W)
  ) u_job_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(notice_uncross),
      .s_ready(job_fifo_ready),
      .s_data (notice_instrument),
      .m_valid(job_valid),
      .m_ready(start),
      .m_data (job_instrument),
      .count  (job_count)
  );

  // Classify the scan unit's work
  wire ind_state = state_reg[3];
  wire unx_state = (state_reg != STATE_IDLE) && !ind_state;

  // An uncross waiting or a phase change of the scanned instrument ends an indicative job
  wire notice_phase = commit_valid && (commit_data[`BW_COMMIT_INSTR] == ind_instrument_reg) &&
      ((commit_data[`BW_COMMIT_CODE] == `BW_OP_UNCROSS) || (commit_data[`BW_COMMIT_CODE] == `BW_OP_STATE));
  wire reread_back = reread_tag_reg[LVL_LATENCY-1];
  wire reread_found = lvl_scan_rsp_buy_found || lvl_scan_rsp_sell_found;
  wire price_back = (state_reg == STATE_IND_PRICE) && price_wait_reg && price_rsp_valid;
  // The price holds when no book change of the instrument committed since the level was read at a sync point
  wire price_kept = (ver_version == price_version_reg);
  wire retry_out = price_back && !price_kept && (retry_reg == RETRY_MAX);
  wire view_live = (state_reg == STATE_IND_SCAN);
  wire abandon = ind_state && (job_valid || notice_uncross || notice_phase || retry_out || ((state_reg == STATE_IND_LEVEL) && reread_back && !reread_found));

  // An uncross may start in the cycle after an abandon: the clear at its start lands after the last
  // stale token has updated the accumulators, and stale tokens further down are kept from the choice
  wire flush_active = (flush_reg != {FLUSH_W{1'b0}});
  assign start = (state_reg == STATE_IDLE) && job_valid && !notice_uncross;

  // Take an indicative job when nothing else waits, and start it at the engine's next settled point
  assign ind_job_ready = (state_reg == STATE_IDLE) && !job_valid && !notice_uncross && !flush_active;
  wire ind_accept = ind_job_valid && ind_job_ready;
  // Start in a settled cycle, from the second cycle of the job on, when the version port reads the
  // job's instrument: the tables then hold the book at the version read
  wire ind_start = (state_reg == STATE_IND_WAIT) && ind_sync && !abandon;

  // Keep each job's parameters by instrument; a notice takes the port, so a job start waits a cycle
  bw_ram_sp #(
      .DEPTH (NUM_INSTRUMENTS),
      .WIDTH (JOB_W),
      .ADDR_W(`BW_INSTR_W)
  ) u_job_params (
      .clk  (clk),
      .en   (notice_uncross || start),
      .we   (notice_uncross),
      .addr (notice_uncross ? notice_instrument : job_instrument),
      .wdata({commit_data[`BW_COMMIT_PRICE], notice_aux[JOB_AUX_W-1:0]}),
      .rdata(job_params)
  );

  wire [`BW_PRICE_W-1:0] job_price = job_params[JOB_W-1:JOB_AUX_W];
  wire [  JOB_AUX_W-1:0] job_aux = job_params[JOB_AUX_W-1:0];

  // Route the uncross scan's responses only to the uncross stream
  always @(posedge clk) begin
    if (!rst_n) begin
      unx_bmp_tag_reg <= {BMP_LATENCY{1'b0}};
      unx_lvl_tag_reg <= {LVL_LATENCY{1'b0}};
    end else begin
      unx_bmp_tag_reg <= {unx_bmp_tag_reg[BMP_LATENCY-2:0], cand_bmp_req_valid && !ind_state};
      unx_lvl_tag_reg <= {unx_lvl_tag_reg[LVL_LATENCY-2:0], cand_lvl_req_valid && !ind_state};
    end
  end

  wire unx_bmp_rsp_valid = bmp_scan_rsp_valid && unx_bmp_tag_reg[BMP_LATENCY-1];
  wire unx_lvl_rsp_valid = lvl_scan_rsp_valid && unx_lvl_tag_reg[LVL_LATENCY-1];

  bw_unx_cand u_cand (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .start                  (start),
      .start_instrument       (job_instrument),
      .bmp_scan_sum_instrument(cand_sum_instrument),
      .bmp_scan_sum_buy       (bmp_scan_sum_buy),
      .bmp_scan_sum_sell      (bmp_scan_sum_sell),
      .bmp_scan_req_valid     (cand_bmp_req_valid),
      .bmp_scan_req_instrument(cand_bmp_req_instrument),
      .bmp_scan_req_row       (cand_bmp_req_row),
      .bmp_scan_rsp_valid     (unx_bmp_rsp_valid),
      .bmp_scan_rsp_buy_word  (bmp_scan_rsp_buy_word),
      .bmp_scan_rsp_sell_word (bmp_scan_rsp_sell_word),
      .lvl_scan_req_valid     (cand_lvl_req_valid),
      .lvl_scan_req_instrument(cand_lvl_req_instrument),
      .lvl_scan_req_tick      (cand_lvl_req_tick),
      .token_valid            (cand_valid),
      .token_cand             (cand_cand),
      .token_last             (cand_last),
      .token_tick             (cand_tick)
  );

  // Indicative start view and candidate stream
  bw_unx_view u_view (
      .clk                  (clk),
      .rst_n                (rst_n),
      .clear                (ind_start),
      .active               (ind_start || view_live),
      .instrument           (ind_instrument_reg),
      .frontier_valid       (frontier_valid && !ind_start),
      .frontier_tick        (frontier_tick),
      .change_valid         (lvl_change_valid),
      .change_instrument    (lvl_change_instrument),
      .change_side          (lvl_change_side),
      .change_tick          (lvl_change_tick),
      .change_found         (lvl_change_found),
      .change_qty           (lvl_change_qty),
      .row_frontier_valid   (row_frontier_valid && !ind_start),
      .row_frontier         (row_frontier),
      .bit_change_valid     (bmp_change_valid),
      .bit_change_instrument(bmp_change_instrument),
      .bit_change_side      (bmp_change_side),
      .bit_change_tick      (bmp_change_tick),
      .bit_change_set       (bmp_change_set),
      .level_read           (view_read),
      .level_read_tick      (view_tick),
      .level_buy_hit        (view_buy_hit),
      .level_buy_found      (view_buy_found),
      .level_buy_qty        (view_buy_qty),
      .level_sell_hit       (view_sell_hit),
      .level_sell_found     (view_sell_found),
      .level_sell_qty       (view_sell_qty),
      .row                  (view_row),
      .row_buy_hit          (view_row_buy_hit),
      .row_buy_found        (view_row_buy_found),
      .row_sell_hit         (view_row_sell_hit),
      .row_sell_found       (view_row_sell_found)
  );

  bw_unx_ind u_ind (
      .clk                (clk),
      .rst_n              (rst_n),
      .start              (ind_start),
      .stop               (abandon),
      .start_instrument   (ind_instrument_reg),
      .instrument         (ind_sum_instrument),
      .busy               (ind_busy),
      .sum_buy            (bmp_scan_sum_buy),
      .sum_sell           (bmp_scan_sum_sell),
      .bmp_req_valid      (ind_bmp_req_valid),
      .bmp_req_ready      (bmp_scan_req_ready),
      .bmp_req_row        (ind_bmp_req_row),
      .bmp_rsp_buy_word   (bmp_scan_rsp_buy_word),
      .bmp_rsp_sell_word  (bmp_scan_rsp_sell_word),
      .lvl_req_valid      (ind_lvl_req_valid),
      .lvl_req_ready      (lvl_scan_req_ready),
      .lvl_req_tick       (ind_lvl_req_tick),
      .lvl_rsp_buy_found  (lvl_scan_rsp_buy_found),
      .lvl_rsp_buy_qty    (lvl_scan_rsp_buy_qty),
      .lvl_rsp_buy_head   (lvl_scan_rsp_buy_head),
      .lvl_rsp_sell_found (lvl_scan_rsp_sell_found),
      .lvl_rsp_sell_qty   (lvl_scan_rsp_sell_qty),
      .lvl_rsp_sell_head  (lvl_scan_rsp_sell_head),
      .frontier_valid     (frontier_valid),
      .frontier_tick      (frontier_tick),
      .view_read          (view_read),
      .view_tick          (view_tick),
      .view_buy_hit       (view_buy_hit),
      .view_buy_found     (view_buy_found),
      .view_buy_qty       (view_buy_qty),
      .view_sell_hit      (view_sell_hit),
      .view_sell_found    (view_sell_found),
      .view_sell_qty      (view_sell_qty),
      .view_row           (view_row),
      .view_row_buy_hit   (view_row_buy_hit),
      .view_row_buy_found (view_row_buy_found),
      .view_row_sell_hit  (view_row_sell_hit),
      .view_row_sell_found(view_row_sell_found),
      .row_frontier_valid (row_frontier_valid),
      .row_frontier       (row_frontier),
      .token_valid        (tok_valid),
      .token_cand         (tok_cand),
      .token_last         (tok_last),
      .token_tick         (tok_tick),
      .token_buy_found    (tok_buy_found),
      .token_buy_qty      (tok_buy_qty),
      .token_buy_head     (tok_buy_head),
      .token_sell_found   (tok_sell_found),
      .token_sell_qty     (tok_sell_qty),
      .token_sell_head    (tok_sell_head)
  );

  // Feed the shared sums from whichever stream owns the scan unit
  wire in_valid = ind_state ? (tok_valid && !abandon) : cand_valid;
  wire in_cand = ind_state ? tok_cand : cand_cand;
  wire in_last = ind_state ? tok_last : cand_last;
  wire [`BW_TICK_W-1:0] in_tick = ind_state ? tok_tick : cand_tick;
  wire in_buy_found = ind_state ? tok_buy_found : (unx_lvl_rsp_valid && lvl_scan_rsp_buy_found);
  wire [SUM_W-1:0] in_buy_qty = ind_state ? tok_buy_qty : lvl_scan_rsp_buy_qty;
  wire [`BW_HANDLE_W-1:0] in_buy_head = ind_state ? tok_buy_head : lvl_scan_rsp_buy_head;
  wire in_sell_found = ind_state ? tok_sell_found : (unx_lvl_rsp_valid && lvl_scan_rsp_sell_found);
  wire [SUM_W-1:0] in_sell_qty = ind_state ? tok_sell_qty : lvl_scan_rsp_sell_qty;
  wire [`BW_HANDLE_W-1:0] in_sell_head = ind_state ? tok_sell_head : lvl_scan_rsp_sell_head;
  wire sums_clear = start || ind_start;

  bw_unx_eval u_eval (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (sums_clear),
      .buy_const       (buy_const_reg),
      .sell_const      (sell_const_reg),
      .in_valid        (in_valid),
      .in_cand         (in_cand),
      .in_last         (in_last),
      .in_tick         (in_tick),
      .in_buy_found    (in_buy_found),
      .in_buy_qty      (in_buy_qty),
      .in_buy_head     (in_buy_head),
      .in_sell_found   (in_sell_found),
      .in_sell_qty     (in_sell_qty),
      .in_sell_head    (in_sell_head),
      .out_valid       (eval_valid),
      .out_cand        (eval_cand),
      .out_last        (eval_last),
      .out_tick        (eval_tick),
      .out_head        (eval_head),
      .out_volume      (eval_volume),
      .out_abs_surplus (eval_abs),
      .out_buy_surplus (eval_buy_surplus),
      .out_sell_surplus(eval_sell_surplus)
  );

  // Tokens of an abandoned indicative job drain out of the sums unseen
  bw_unx_pick u_pick (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (sums_clear),
      .in_valid         (eval_valid && !flush_active),
      .in_cand          (eval_cand),
      .in_last          (eval_last),
      .in_tick          (eval_tick),
      .in_head          (eval_head),
      .in_volume        (eval_volume),
      .in_abs_surplus   (eval_abs),
      .in_buy_surplus   (eval_buy_surplus),
      .in_sell_surplus  (eval_sell_surplus),
      .best_abs_surplus (pick_abs),
      .done             (pick_done),
      .done_tick        (pick_tick),
      .done_head        (pick_head),
      .done_volume      (pick_volume),
      .done_buy_surplus (pick_buy_surplus),
      .done_sell_surplus(pick_sell_surplus)
  );

  bw_unx_beyond u_beyond (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (sums_clear),
      .agg_valid     (agg_scan_rsp_valid),
      .agg_buy_entry (agg_scan_rsp_buy_entry),
      .agg_sell_entry(agg_scan_rsp_sell_entry),
      .ready         (beyond_ready),
      .high_test     (beyond_high_test),
      .low_test      (beyond_low_test),
      .zero_high     (beyond_zero_high),
      .zero_low      (beyond_zero_low),
      .demand        (total_demand),
      .supply        (total_supply)
  );

  // Read the side totals once per job; an indicative read goes with the job's acceptance
  always @(posedge clk) begin
    if (!rst_n) agg_req_valid_reg <= 1'b0;
    else agg_req_valid_reg <= start;
  end

  // Add the unconditional totals in two halves
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the total of each queue counts
  wire [`BW_AGG_Q_W-1:0] buy_market = agg_scan_rsp_buy_entry[`BW_AGG_MARKET];
  wire [`BW_AGG_Q_W-1:0] buy_through = agg_scan_rsp_buy_entry[`BW_AGG_THROUGH];
  wire [`BW_AGG_Q_W-1:0] sell_market = agg_scan_rsp_sell_entry[`BW_AGG_MARKET];
  wire [`BW_AGG_Q_W-1:0] sell_through = agg_scan_rsp_sell_entry[`BW_AGG_THROUGH];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      SUM_W-1:0] buy_inband = agg_scan_rsp_buy_entry[`BW_AGG_INBAND];
  wire [      SUM_W-1:0] buy_market_total = buy_market[`BW_AGG_Q_TOTAL];
  wire [      SUM_W-1:0] buy_through_total = buy_through[`BW_AGG_Q_TOTAL];
  wire [      SUM_W-1:0] sell_market_total = sell_market[`BW_AGG_Q_TOTAL];
  wire [      SUM_W-1:0] sell_through_total = sell_through[`BW_AGG_Q_TOTAL];

  always @(posedge clk) begin
    if (!rst_n) totals_lo_valid_reg <= 1'b0;
    else totals_lo_valid_reg <= agg_scan_rsp_valid;
  end

  always @(posedge clk) begin
    if (agg_scan_rsp_valid) begin
      buy_total_lo_reg <= {2'b00, buy_market_total[HALF-1:0]} + {2'b00, buy_through_total[HALF-1:0]} +
          {2'b00, buy_inband[HALF-1:0]};
      sell_total_lo_reg <= {1'b0, sell_market_total[HALF-1:0]} + {1'b0, sell_through_total[HALF-1:0]};
      buy_market_hi_reg <= buy_market_total[SUM_W-1:HALF];
      buy_through_hi_reg <= buy_through_total[SUM_W-1:HALF];
      buy_inband_hi_reg <= buy_inband[SUM_W-1:HALF];
      sell_market_hi_reg <= sell_market_total[SUM_W-1:HALF];
      sell_through_hi_reg <= sell_through_total[SUM_W-1:HALF];
    end
    if (totals_lo_valid_reg) begin
      buy_const_reg <= {
        buy_market_hi_reg + buy_through_hi_reg + buy_inband_hi_reg + {{(HALF - 2) {1'b0}}, buy_total_lo_reg[HALF+1:HALF]},
        buy_total_lo_reg[HALF-1:0]
      };
      sell_const_reg <= {
        sell_market_hi_reg + sell_through_hi_reg + {{(HALF - 1) {1'b0}}, sell_total_lo_reg[HALF]},
        sell_total_lo_reg[HALF-1:0]
      };
    end
  end

  // Form the whole book's imbalance for an indicative, D minus S, while the scan runs
  always @(posedge clk) begin
    excess_lo_reg <= {1'b0, total_demand[HALF-1:0]} - {1'b0, total_supply[HALF-1:0]};
    shortfall_lo_reg <= {1'b0, total_supply[HALF-1:0]} - {1'b0, total_demand[HALF-1:0]};
    book_sell_reg <= total_supply > total_demand;
    book_abs_reg <= book_sell_reg ?
        {total_supply[SUM_W-1:HALF] - total_demand[SUM_W-1:HALF] - {{(HALF - 1) {1'b0}}, shortfall_lo_reg[HALF]},
         shortfall_lo_reg[HALF-1:0]} :
        {total_demand[SUM_W-1:HALF] - total_supply[SUM_W-1:HALF] - {{(HALF - 1) {1'b0}}, excess_lo_reg[HALF]},
         excess_lo_reg[HALF-1:0]};
  end

  // Check the chosen price against the collar
  wire [`BW_TICK_W-1:0] collar_low = job_aux[`BW_AUX_COLLAR_LO];
  wire [`BW_TICK_W-1:0] collar_high = job_aux[`BW_AUX_COLLAR_HI];
  wire [7:0] ext_count = job_aux[`BW_AUX_EXT_COUNT];
  wire [7:0] ext_max = job_aux[`BW_AUX_EXT_MAX];
  wire [`BW_TICK_W-1:0] ext_step = job_aux[`BW_AUX_EXT_STEP];
  wire no_cross = (pick_volume == {SUM_W{1'b0}});
  wire beyond_high = (beyond_high_test && !no_cross && pick_buy_surplus) || beyond_zero_high;
  wire beyond_low = (beyond_low_test && !no_cross && pick_sell_surplus) || beyond_zero_low;
  wire beyond = beyond_high || beyond_low;
  wire breach_low = beyond ? beyond_low : (pick_tick < collar_low);
  wire breach_high = beyond ? beyond_high : (pick_tick > collar_high);
  wire [`BW_TICK_W-1:0] report_tick = beyond ? (beyond_high ? TICK_MAX : TICK_MIN) : pick_tick;
  wire [SUM_W-1:0] report_volume = beyond ? (beyond_high ? total_supply : total_demand) : pick_volume;
  wire may_extend = ext_count < ext_max;
  wire [`BW_TICK_W:0] widened_high = {1'b0, collar_high} + {1'b0, ext_step};
  wire [`BW_TICK_W-1:0] new_low = breach_low ? ((collar_low > ext_step) ? collar_low - ext_step : {`BW_TICK_W{1'b0}}) :
      collar_low;
  wire [`BW_TICK_W-1:0] new_high = breach_high ? (widened_high[`BW_TICK_W] ? TICK_MAX : widened_high[`BW_TICK_W-1:0]) :
      collar_high;

  reg [AUX_W-1:0] extend_aux;
  always @(*) begin
    extend_aux = {{(AUX_W - JOB_AUX_W) {1'b0}}, job_aux};
    extend_aux[`BW_AUX_COLLAR_LO] = new_low;
    extend_aux[`BW_AUX_COLLAR_HI] = new_high;
    extend_aux[`BW_AUX_EXT_COUNT] = ext_count + 8'd1;
    extend_aux[`BW_AUX_BREACH_HIGH] = breach_high;
    extend_aux[`BW_AUX_CAND_TICK] = report_tick;
    extend_aux[`BW_AUX_BEYOND] = beyond;
  end

  // Re-read the winning level at a sync point, at scan priority, for a live order whose price is the
  // level's price; its handle stays live while the instrument's version stands still
  wire reread_fire = (state_reg == STATE_IND_LEVEL) && !reread_wait_reg && ind_sync;
  wire price_fire = (state_reg == STATE_IND_PRICE) && !price_wait_reg && price_req_ready;

  always @(posedge clk) begin
    if (!rst_n || abandon) reread_tag_reg <= {LVL_LATENCY{1'b0}};
    else reread_tag_reg <= {reread_tag_reg[LVL_LATENCY-2:0], reread_fire};
  end

  // Run one job at a time and hold the decision until it is taken
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg          <= STATE_IDLE;
      instrument_reg     <= {`BW_INSTR_W{1'b0}};
      dec_valid_reg      <= 1'b0;
      dec_outcome_reg    <= `BW_OUT_NO_CROSS;
      dec_tick_reg       <= REF_INDEX;
      dec_volume_reg     <= {SUM_W{1'b0}};
      dec_use_ref_reg    <= 1'b0;
      dec_head_reg       <= {`BW_HANDLE_W{1'b0}};
      dec_aux_reg        <= {AUX_W{1'b0}};
      dec_beyond_reg     <= 1'b0;
      ind_instrument_reg <= {`BW_INSTR_W{1'b0}};
      flush_reg          <= {FLUSH_W{1'b0}};
      retry_reg          <= {RETRY_W{1'b0}};
      price_version_reg  <= {`BW_BOOK_VER_W{1'b0}};
      reread_wait_reg    <= 1'b0;
      price_wait_reg     <= 1'b0;
      res_valid_reg      <= 1'b0;
      res_abandoned_reg  <= 1'b0;
    end else begin
      res_valid_reg     <= 1'b0;
      res_abandoned_reg <= 1'b0;
      if (flush_active) flush_reg <= flush_reg - 1'b1;

      if (abandon) begin
        state_reg         <= STATE_IDLE;
        flush_reg         <= FLUSH_CYCLES;
        reread_wait_reg   <= 1'b0;
        price_wait_reg    <= 1'b0;
        res_valid_reg     <= 1'b1;
        res_abandoned_reg <= 1'b1;
      end else begin
        case (state_reg)
          STATE_IDLE: begin
            if (start) begin
              state_reg      <= STATE_SCAN;
              instrument_reg <= job_instrument;
            end else if (ind_accept) begin
              state_reg          <= STATE_IND_WAIT;
              ind_instrument_reg <= ind_job_instrument;
            end
          end
          STATE_IND_WAIT: begin
            if (ind_start) state_reg <= STATE_IND_SCAN;
          end
          STATE_SCAN: begin
            // A done pulse of an abandoned indicative job can still be on its way
            if (pick_done && !flush_active) state_reg <= STATE_DECIDE;
          end
          STATE_DECIDE: begin
            state_reg      <= STATE_OFFER;
            dec_valid_reg  <= 1'b1;
            dec_head_reg   <= pick_head;
            dec_aux_reg    <= {{(AUX_W - JOB_AUX_W) {1'b0}}, job_aux};
            dec_beyond_reg <= beyond;
            if (no_cross && !beyond) begin
              dec_outcome_reg <= `BW_OUT_NO_CROSS;
              dec_tick_reg    <= REF_INDEX;
              dec_volume_reg  <= {SUM_W{1'b0}};
              dec_use_ref_reg <= 1'b1;
            end else begin
              dec_tick_reg    <= report_tick;
              dec_volume_reg  <= report_volume;
              dec_use_ref_reg <= !beyond && (pick_tick == REF_INDEX);
              if (!(breach_low || breach_high)) dec_outcome_reg <= `BW_OUT_TRADE;
              else if (may_extend) begin
                dec_outcome_reg <= `BW_OUT_EXTEND;
                dec_aux_reg     <= extend_aux;
              end else dec_outcome_reg <= `BW_OUT_NO_TRADE;
            end
          end
          STATE_OFFER: begin
            if (dec_ready) begin
              state_reg     <= STATE_IDLE;
              dec_valid_reg <= 1'b0;
            end
          end
          STATE_IND_SCAN: begin
            if (pick_done) begin
              win_tick_reg     <= pick_tick;
              win_abs_reg      <= pick_abs;
              win_sell_reg     <= pick_sell_surplus;
              win_no_cross_reg <= no_cross;
              win_beyond_reg   <= beyond;
              win_report_reg   <= report_volume;
              // No price read beyond the band, at the reference or without a cross
              retry_reg        <= {RETRY_W{1'b0}};
              if (beyond || no_cross || (pick_tick == REF_INDEX)) state_reg <= STATE_IND_DONE;
              else state_reg <= STATE_IND_LEVEL;
            end
          end
          STATE_IND_LEVEL: begin
            if (reread_fire) begin
              reread_wait_reg   <= 1'b1;
              price_version_reg <= ver_version;
            end
            if (reread_back) begin
              reread_wait_reg <= 1'b0;
              state_reg <= STATE_IND_PRICE;
              price_handle_reg <= lvl_scan_rsp_buy_found ? lvl_scan_rsp_buy_head : lvl_scan_rsp_sell_head;
            end
          end
          STATE_IND_PRICE: begin
            if (price_fire) price_wait_reg <= 1'b1;
            // Read again at a new sync point when the instrument's book moved on meanwhile
            if (price_back) begin
              price_wait_reg <= 1'b0;
              price_reg      <= price_rsp_price;
              if (price_kept) begin
                state_reg <= STATE_IND_DONE;
              end else begin
                state_reg <= STATE_IND_LEVEL;
                retry_reg <= retry_reg + 1'b1;
              end
            end
          end
          default: begin
            state_reg     <= STATE_IDLE;
            res_valid_reg <= 1'b1;
          end
        endcase
      end
    end
  end

  // Build the indicative figures; beyond the band the price is 0 and the volume the far side's total,
  // and the imbalance still comes from the band
  wire use_ref = !win_beyond_reg && (win_no_cross_reg || (win_tick_reg == REF_INDEX));
  always @(posedge clk) begin
    if (state_reg == STATE_IND_DONE) begin
      res_flags_reg <= {FLAGS_W{1'b0}};
      res_flags_reg[`BW_IND_NO_CROSS] <= win_no_cross_reg && !win_beyond_reg;
      res_flags_reg[`BW_IND_REF_PRICE] <= use_ref;
      res_flags_reg[`BW_IND_BEYOND] <= win_beyond_reg;
      res_price_reg <= (use_ref || win_beyond_reg) ? {`BW_PRICE_W{1'b0}} : price_reg;
      res_volume_reg <= win_no_cross_reg && !win_beyond_reg ? {SUM_W{1'b0}} : win_report_reg;
      if (win_no_cross_reg) begin
        res_imbalance_reg           <= book_abs_reg;
        res_flags_reg[`BW_IND_SELL] <= book_sell_reg;
      end else begin
        res_imbalance_reg           <= win_abs_reg;
        res_flags_reg[`BW_IND_SELL] <= win_sell_reg;
      end
    end
  end

  // Share the scan ports; indicative reads ask at low priority except the totals read at the start
  assign lvl_scan_req_valid = ind_state ? (ind_lvl_req_valid || reread_fire) : cand_lvl_req_valid;
  assign lvl_scan_req_low = ind_state && !reread_fire;
  assign lvl_scan_req_instrument = ind_state ? ind_instrument_reg : cand_lvl_req_instrument;
  assign lvl_scan_req_tick       = (state_reg == STATE_IND_LEVEL) ? win_tick_reg :
      (ind_state ? ind_lvl_req_tick : cand_lvl_req_tick);
  assign bmp_scan_sum_instrument = (ind_state || ind_start) ? ind_sum_instrument : cand_sum_instrument;
  assign bmp_scan_req_valid = ind_state ? ind_bmp_req_valid : cand_bmp_req_valid;
  assign bmp_scan_req_low = ind_state;
  assign bmp_scan_req_instrument = ind_state ? ind_instrument_reg : cand_bmp_req_instrument;
  assign bmp_scan_req_row = ind_state ? ind_bmp_req_row : cand_bmp_req_row;
  assign agg_scan_req_valid = agg_req_valid_reg || ind_start;
  assign agg_scan_req_instrument = agg_req_valid_reg ? instrument_reg : ind_instrument_reg;
  assign price_req_valid = (state_reg == STATE_IND_PRICE) && !price_wait_reg;
  assign price_req_handle = price_handle_reg;
  assign sync_req = (state_reg == STATE_IND_LEVEL) && !reread_wait_reg;
  assign ver_keep = (state_reg == STATE_IND_LEVEL) || (state_reg == STATE_IND_PRICE);

  assign dec_valid = dec_valid_reg;
  assign dec_instrument = instrument_reg;
  assign dec_outcome = dec_outcome_reg;
  assign dec_tick = dec_tick_reg;
  assign dec_volume = dec_volume_reg;
  assign dec_use_ref = dec_use_ref_reg;
  assign dec_ref_price = job_price;
  assign dec_head = dec_head_reg;
  assign dec_aux = dec_aux_reg;
  assign dec_beyond = dec_beyond_reg;
  assign busy = job_valid || unx_state;
  assign ind_res_valid = res_valid_reg;
  assign ind_res_abandoned = res_abandoned_reg;
  assign ind_res_instrument = ind_instrument_reg;
  assign ind_res_flags = res_flags_reg;
  assign ind_res_price = res_price_reg;
  assign ind_res_volume = res_volume_reg;
  assign ind_res_imbalance = res_imbalance_reg;

endmodule
