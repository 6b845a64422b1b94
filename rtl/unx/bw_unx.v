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
  localparam integer JOB_COUNT_W = $clog2(NUM_INSTRUMENTS + 1);
  localparam integer JOB_AUX_W = `BW_AUX_BREACH_HIGH;
  localparam integer JOB_W = JOB_AUX_W + `BW_PRICE_W;
  localparam integer BMP_LATENCY = 2;
  localparam integer LVL_LATENCY = 3;
  localparam [`BW_TICK_W-1:0] REF_INDEX = `BW_REF_INDEX;
  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_SCAN = 2'd1;
  localparam [1:0] STATE_DECIDE = 2'd2;
  localparam [1:0] STATE_OFFER = 2'd3;

  reg [1:0] state_reg;
  reg [`BW_INSTR_W-1:0] instrument_reg;
  reg agg_req_valid_reg;
  reg dec_valid_reg;
  reg [1:0] dec_outcome_reg;
  reg [`BW_TICK_W-1:0] dec_tick_reg;
  reg [SUM_W-1:0] dec_volume_reg;
  reg dec_use_ref_reg;
  reg [`BW_HANDLE_W-1:0] dec_head_reg;
  reg [AUX_W-1:0] dec_aux_reg;
  reg dec_beyond_reg;
  reg [BMP_LATENCY-1:0] unx_bmp_tag_reg;
  reg [LVL_LATENCY-1:0] unx_lvl_tag_reg;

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
  wire [SUM_W-1:0] buy_const;
  wire [SUM_W-1:0] sell_const;
  wire [SUM_W-1:0] book_abs;
  wire book_sell;
  wire no_cross;
  wire beyond;
  wire breach;
  wire may_extend;
  wire [`BW_TICK_W-1:0] report_tick;
  wire [SUM_W-1:0] report_volume;
  wire [AUX_W-1:0] extend_aux;

  // Indicative job and stream
  wire ind_state;
  wire ind_start;
  wire view_live;
  wire abandon;
  wire flush_active;
  wire [`BW_INSTR_W-1:0] ind_instrument;
  wire reread;
  wire reread_fire;
  wire [`BW_TICK_W-1:0] reread_tick;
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
  wire unx_state = (state_reg != STATE_IDLE);
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker
  wire deciding = (state_reg == STATE_DECIDE);
  /* verilator lint_on UNUSEDSIGNAL */

  // An uncross may start in the cycle after an abandon: the clear at its start lands after the last
  // stale token has updated the accumulators, and stale tokens further down are kept from the choice
  assign start = !unx_state && !ind_state && job_valid && !notice_uncross;

  bw_unx_ind_job u_ind_job (
      .clk               (clk),
      .rst_n             (rst_n),
      .commit_valid      (commit_valid),
      .commit_code       (commit_data[`BW_COMMIT_CODE]),
      .commit_instrument (commit_data[`BW_COMMIT_INSTR]),
      .uncross_waiting   (job_valid || notice_uncross),
      .unx_idle          (!unx_state),
      .ind_job_valid     (ind_job_valid),
      .ind_job_ready     (ind_job_ready),
      .ind_job_instrument(ind_job_instrument),
      .ind_sync          (ind_sync),
      .ver_version       (ver_version),
      .lvl_rsp_buy_found (lvl_scan_rsp_buy_found),
      .lvl_rsp_buy_head  (lvl_scan_rsp_buy_head),
      .lvl_rsp_sell_found(lvl_scan_rsp_sell_found),
      .lvl_rsp_sell_head (lvl_scan_rsp_sell_head),
      .pick_done         (pick_done),
      .pick_tick         (pick_tick),
      .pick_abs          (pick_abs),
      .pick_sell_surplus (pick_sell_surplus),
      .no_cross          (no_cross),
      .beyond            (beyond),
      .report_volume     (report_volume),
      .book_abs          (book_abs),
      .book_sell         (book_sell),
      .active            (ind_state),
      .scan_start        (ind_start),
      .scanning          (view_live),
      .abandon           (abandon),
      .flush_active      (flush_active),
      .instrument        (ind_instrument),
      .reread            (reread),
      .reread_fire       (reread_fire),
      .reread_tick       (reread_tick),
      .sync_req          (sync_req),
      .ver_keep          (ver_keep),
      .price_req_valid   (price_req_valid),
      .price_req_ready   (price_req_ready),
      .price_req_handle  (price_req_handle),
      .price_rsp_valid   (price_rsp_valid),
      .price_rsp_price   (price_rsp_price),
      .res_valid         (ind_res_valid),
      .res_abandoned     (ind_res_abandoned),
      .res_flags         (ind_res_flags),
      .res_price         (ind_res_price),
      .res_volume        (ind_res_volume),
      .res_imbalance     (ind_res_imbalance)
  );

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
      .instrument           (ind_instrument),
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
      .start_instrument   (ind_instrument),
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
      .buy_const       (buy_const),
      .sell_const      (sell_const),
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

  bw_unx_totals u_totals (
      .clk           (clk),
      .rst_n         (rst_n),
      .agg_valid     (agg_scan_rsp_valid),
      .agg_buy_entry (agg_scan_rsp_buy_entry),
      .agg_sell_entry(agg_scan_rsp_sell_entry),
      .demand        (total_demand),
      .supply        (total_supply),
      .buy_const     (buy_const),
      .sell_const    (sell_const),
      .book_abs      (book_abs),
      .book_sell     (book_sell)
  );

  bw_unx_collar u_collar (
      .job_aux          (job_aux),
      .pick_tick        (pick_tick),
      .pick_volume      (pick_volume),
      .pick_buy_surplus (pick_buy_surplus),
      .pick_sell_surplus(pick_sell_surplus),
      .beyond_high_test (beyond_high_test),
      .beyond_low_test  (beyond_low_test),
      .beyond_zero_high (beyond_zero_high),
      .beyond_zero_low  (beyond_zero_low),
      .total_demand     (total_demand),
      .total_supply     (total_supply),
      .no_cross         (no_cross),
      .beyond           (beyond),
      .breach           (breach),
      .may_extend       (may_extend),
      .report_tick      (report_tick),
      .report_volume    (report_volume),
      .extend_aux       (extend_aux)
  );

  // Read the side totals once per job; an indicative read goes with the job's acceptance
  always @(posedge clk) begin
    if (!rst_n) agg_req_valid_reg <= 1'b0;
    else agg_req_valid_reg <= start;
  end

  // Run one uncross job at a time and hold the decision until it is taken
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= STATE_IDLE;
      instrument_reg  <= {`BW_INSTR_W{1'b0}};
      dec_valid_reg   <= 1'b0;
      dec_outcome_reg <= `BW_OUT_NO_CROSS;
      dec_tick_reg    <= REF_INDEX;
      dec_volume_reg  <= {SUM_W{1'b0}};
      dec_use_ref_reg <= 1'b0;
      dec_head_reg    <= {`BW_HANDLE_W{1'b0}};
      dec_aux_reg     <= {AUX_W{1'b0}};
      dec_beyond_reg  <= 1'b0;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (start) begin
            state_reg      <= STATE_SCAN;
            instrument_reg <= job_instrument;
          end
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
            if (!breach) dec_outcome_reg <= `BW_OUT_TRADE;
            else if (may_extend) begin
              dec_outcome_reg <= `BW_OUT_EXTEND;
              dec_aux_reg     <= extend_aux;
            end else dec_outcome_reg <= `BW_OUT_NO_TRADE;
          end
        end
        default: begin
          if (dec_ready) begin
            state_reg     <= STATE_IDLE;
            dec_valid_reg <= 1'b0;
          end
        end
      endcase
    end
  end

  // Share the scan ports; indicative reads ask at low priority except the totals read at the start
  assign lvl_scan_req_valid = ind_state ? (ind_lvl_req_valid || reread_fire) : cand_lvl_req_valid;
  assign lvl_scan_req_low = ind_state && !reread_fire;
  assign lvl_scan_req_instrument = ind_state ? ind_instrument : cand_lvl_req_instrument;
  assign lvl_scan_req_tick = reread ? reread_tick : (ind_state ? ind_lvl_req_tick : cand_lvl_req_tick);
  assign bmp_scan_sum_instrument = (ind_state || ind_start) ? ind_sum_instrument : cand_sum_instrument;
  assign bmp_scan_req_valid = ind_state ? ind_bmp_req_valid : cand_bmp_req_valid;
  assign bmp_scan_req_low = ind_state;
  assign bmp_scan_req_instrument = ind_state ? ind_instrument : cand_bmp_req_instrument;
  assign bmp_scan_req_row = ind_state ? ind_bmp_req_row : cand_bmp_req_row;
  assign agg_scan_req_valid = agg_req_valid_reg || ind_start;
  assign agg_scan_req_instrument = agg_req_valid_reg ? instrument_reg : ind_instrument;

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
  assign ind_res_instrument = ind_instrument;

endmodule
