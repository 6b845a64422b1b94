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
    input  wire                       lvl_scan_rsp_buy_io_found,
    input  wire [      `BW_SUM_W-1:0] lvl_scan_rsp_buy_io_qty,
    input  wire                       lvl_scan_rsp_sell_io_found,
    input  wire [      `BW_SUM_W-1:0] lvl_scan_rsp_sell_io_qty,
    output wire [    `BW_INSTR_W-1:0] bmp_scan_sum_instrument,
    input  wire [  `BW_BAND_ROWS-1:0] bmp_scan_sum_buy,
    input  wire [  `BW_BAND_ROWS-1:0] bmp_scan_sum_sell,
    input  wire [  `BW_BAND_ROWS-1:0] bmp_scan_sum_buy_io,
    input  wire [  `BW_BAND_ROWS-1:0] bmp_scan_sum_sell_io,
    output wire                       bmp_scan_req_valid,
    output wire                       bmp_scan_req_low,
    input  wire                       bmp_scan_req_ready,
    output wire [    `BW_INSTR_W-1:0] bmp_scan_req_instrument,
    output wire [      `BW_ROW_W-1:0] bmp_scan_req_row,
    input  wire                       bmp_scan_rsp_valid,
    input  wire [  `BW_WORD_BITS-1:0] bmp_scan_rsp_buy_word,
    input  wire [  `BW_WORD_BITS-1:0] bmp_scan_rsp_sell_word,
    input  wire [  `BW_WORD_BITS-1:0] bmp_scan_rsp_buy_io_word,
    input  wire [  `BW_WORD_BITS-1:0] bmp_scan_rsp_sell_io_word,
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
    output wire [      `BW_SUM_W-1:0] dec_extra,
    output wire                       dec_io_side,
    output wire                       dec_use_ref,
    output wire [    `BW_PRICE_W-1:0] dec_ref_price,
    output wire [   `BW_HANDLE_W-1:0] dec_head,
    output wire [               63:0] dec_aux,
    output wire                       dec_beyond,
    output wire                       busy,
    input  wire                       lvl_change_valid,
    input  wire [    `BW_INSTR_W-1:0] lvl_change_instrument,
    input  wire                       lvl_change_side,
    input  wire                       lvl_change_io,
    input  wire [     `BW_TICK_W-1:0] lvl_change_tick,
    input  wire                       lvl_change_found,
    input  wire [      `BW_SUM_W-1:0] lvl_change_qty,
    input  wire                       bmp_change_valid,
    input  wire [    `BW_INSTR_W-1:0] bmp_change_instrument,
    input  wire                       bmp_change_side,
    input  wire                       bmp_change_io,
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
  localparam integer PLANES = `BW_BMP_PLANES;
  localparam [`BW_TICK_W-1:0] REF_INDEX = `BW_REF_INDEX;

  reg agg_req_valid_reg;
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
  wire [SUM_W-1:0] pick_extra;
  wire pick_covered;
  wire [SUM_W/2:0] pick_volume_lo;
  wire [SUM_W/2:0] pick_abs_lo;
  wire [SUM_W-1:0] eval_extra;
  wire eval_covered;
  wire [SUM_W-1:0] io_buy_total;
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
  wire figures_valid;
  wire [SUM_W-1:0] figures_volume;
  wire [SUM_W-1:0] figures_imbalance;
  wire figures_sell;
  wire unx_state;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker
  wire deciding;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`BW_INSTR_W-1:0] instrument;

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
  wire [PLANES-1:0] view_hit;
  wire [PLANES-1:0] view_found;
  wire [PLANES*SUM_W-1:0] view_qty;
  wire [`BW_ROW_W-1:0] view_row;
  wire [PLANES*`BW_WORD_BITS-1:0] view_row_hit;
  wire [PLANES*`BW_WORD_BITS-1:0] view_row_found;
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
  wire tok_buy_io_found;
  wire [SUM_W-1:0] tok_buy_io_qty;
  wire tok_sell_io_found;
  wire [SUM_W-1:0] tok_sell_io_qty;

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
      .figures_valid     (figures_valid),
      .pick_tick         (pick_tick),
      .no_cross          (no_cross),
      .beyond            (beyond),
      .figures_volume    (figures_volume),
      .figures_imbalance (figures_imbalance),
      .figures_sell      (figures_sell),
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
      .clk                      (clk),
      .rst_n                    (rst_n),
      .start                    (start),
      .start_instrument         (job_instrument),
      .bmp_scan_sum_instrument  (cand_sum_instrument),
      .bmp_scan_sum_buy         (bmp_scan_sum_buy),
      .bmp_scan_sum_sell        (bmp_scan_sum_sell),
      .bmp_scan_sum_buy_io      (bmp_scan_sum_buy_io),
      .bmp_scan_sum_sell_io     (bmp_scan_sum_sell_io),
      .bmp_scan_req_valid       (cand_bmp_req_valid),
      .bmp_scan_req_instrument  (cand_bmp_req_instrument),
      .bmp_scan_req_row         (cand_bmp_req_row),
      .bmp_scan_rsp_valid       (unx_bmp_rsp_valid),
      .bmp_scan_rsp_buy_word    (bmp_scan_rsp_buy_word),
      .bmp_scan_rsp_sell_word   (bmp_scan_rsp_sell_word),
      .bmp_scan_rsp_buy_io_word (bmp_scan_rsp_buy_io_word),
      .bmp_scan_rsp_sell_io_word(bmp_scan_rsp_sell_io_word),
      .lvl_scan_req_valid       (cand_lvl_req_valid),
      .lvl_scan_req_instrument  (cand_lvl_req_instrument),
      .lvl_scan_req_tick        (cand_lvl_req_tick),
      .token_valid              (cand_valid),
      .token_cand               (cand_cand),
      .token_last               (cand_last),
      .token_tick               (cand_tick)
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
      .change_io            (lvl_change_io),
      .change_tick          (lvl_change_tick),
      .change_found         (lvl_change_found),
      .change_qty           (lvl_change_qty),
      .row_frontier_valid   (row_frontier_valid && !ind_start),
      .row_frontier         (row_frontier),
      .bit_change_valid     (bmp_change_valid),
      .bit_change_instrument(bmp_change_instrument),
      .bit_change_side      (bmp_change_side),
      .bit_change_io        (bmp_change_io),
      .bit_change_tick      (bmp_change_tick),
      .bit_change_set       (bmp_change_set),
      .level_read           (view_read),
      .level_read_tick      (view_tick),
      .level_hit            (view_hit),
      .level_found          (view_found),
      .level_qty            (view_qty),
      .row                  (view_row),
      .row_hit              (view_row_hit),
      .row_found            (view_row_found)
  );

  bw_unx_ind u_ind (
      .clk                  (clk),
      .rst_n                (rst_n),
      .start                (ind_start),
      .stop                 (abandon),
      .start_instrument     (ind_instrument),
      .instrument           (ind_sum_instrument),
      .busy                 (ind_busy),
      .sum_buy              (bmp_scan_sum_buy),
      .sum_sell             (bmp_scan_sum_sell),
      .sum_buy_io           (bmp_scan_sum_buy_io),
      .sum_sell_io          (bmp_scan_sum_sell_io),
      .bmp_req_valid        (ind_bmp_req_valid),
      .bmp_req_ready        (bmp_scan_req_ready),
      .bmp_req_row          (ind_bmp_req_row),
      .bmp_rsp_buy_word     (bmp_scan_rsp_buy_word),
      .bmp_rsp_sell_word    (bmp_scan_rsp_sell_word),
      .bmp_rsp_buy_io_word  (bmp_scan_rsp_buy_io_word),
      .bmp_rsp_sell_io_word (bmp_scan_rsp_sell_io_word),
      .lvl_req_valid        (ind_lvl_req_valid),
      .lvl_req_ready        (lvl_scan_req_ready),
      .lvl_req_tick         (ind_lvl_req_tick),
      .lvl_rsp_buy_found    (lvl_scan_rsp_buy_found),
      .lvl_rsp_buy_qty      (lvl_scan_rsp_buy_qty),
      .lvl_rsp_buy_head     (lvl_scan_rsp_buy_head),
      .lvl_rsp_sell_found   (lvl_scan_rsp_sell_found),
      .lvl_rsp_sell_qty     (lvl_scan_rsp_sell_qty),
      .lvl_rsp_sell_head    (lvl_scan_rsp_sell_head),
      .lvl_rsp_buy_io_found (lvl_scan_rsp_buy_io_found),
      .lvl_rsp_buy_io_qty   (lvl_scan_rsp_buy_io_qty),
      .lvl_rsp_sell_io_found(lvl_scan_rsp_sell_io_found),
      .lvl_rsp_sell_io_qty  (lvl_scan_rsp_sell_io_qty),
      .frontier_valid       (frontier_valid),
      .frontier_tick        (frontier_tick),
      .view_read            (view_read),
      .view_tick            (view_tick),
      .view_hit             (view_hit),
      .view_found           (view_found),
      .view_qty             (view_qty),
      .view_row             (view_row),
      .view_row_hit         (view_row_hit),
      .view_row_found       (view_row_found),
      .row_frontier_valid   (row_frontier_valid),
      .row_frontier         (row_frontier),
      .token_valid          (tok_valid),
      .token_cand           (tok_cand),
      .token_last           (tok_last),
      .token_tick           (tok_tick),
      .token_buy_found      (tok_buy_found),
      .token_buy_qty        (tok_buy_qty),
      .token_buy_head       (tok_buy_head),
      .token_sell_found     (tok_sell_found),
      .token_sell_qty       (tok_sell_qty),
      .token_sell_head      (tok_sell_head),
      .token_buy_io_found   (tok_buy_io_found),
      .token_buy_io_qty     (tok_buy_io_qty),
      .token_sell_io_found  (tok_sell_io_found),
      .token_sell_io_qty    (tok_sell_io_qty)
  );

  // Feed the shared sums from whichever stream owns the scan unit. A band index read by the uncross
  // stream is a candidate only with a regular level on either side, or at the reference.
  wire unx_cand = cand_cand &&
      (lvl_scan_rsp_buy_found || lvl_scan_rsp_sell_found || (cand_tick == REF_INDEX));
  wire in_valid = ind_state ? (tok_valid && !abandon) : cand_valid;
  wire in_cand = ind_state ? tok_cand : unx_cand;
  wire in_last = ind_state ? tok_last : cand_last;
  wire [`BW_TICK_W-1:0] in_tick = ind_state ? tok_tick : cand_tick;
  wire in_buy_found = ind_state ? tok_buy_found : (unx_lvl_rsp_valid && lvl_scan_rsp_buy_found);
  wire [SUM_W-1:0] in_buy_qty = ind_state ? tok_buy_qty : lvl_scan_rsp_buy_qty;
  wire [`BW_HANDLE_W-1:0] in_buy_head = ind_state ? tok_buy_head : lvl_scan_rsp_buy_head;
  wire in_sell_found = ind_state ? tok_sell_found : (unx_lvl_rsp_valid && lvl_scan_rsp_sell_found);
  wire [SUM_W-1:0] in_sell_qty = ind_state ? tok_sell_qty : lvl_scan_rsp_sell_qty;
  wire [`BW_HANDLE_W-1:0] in_sell_head = ind_state ? tok_sell_head : lvl_scan_rsp_sell_head;
  wire in_buy_io_found = ind_state ? tok_buy_io_found : (unx_lvl_rsp_valid && lvl_scan_rsp_buy_io_found);
  wire [SUM_W-1:0] in_buy_io_qty = ind_state ? tok_buy_io_qty : lvl_scan_rsp_buy_io_qty;
  wire in_sell_io_found = ind_state ? tok_sell_io_found : (unx_lvl_rsp_valid && lvl_scan_rsp_sell_io_found);
  wire [SUM_W-1:0] in_sell_io_qty = ind_state ? tok_sell_io_qty : lvl_scan_rsp_sell_io_qty;
  wire sums_clear = start || ind_start;

  bw_unx_eval u_eval (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (sums_clear),
      .buy_const       (buy_const),
      .sell_const      (sell_const),
      .io_buy_total    (io_buy_total),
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
      .in_buy_io_found (in_buy_io_found),
      .in_buy_io_qty   (in_buy_io_qty),
      .in_sell_io_found(in_sell_io_found),
      .in_sell_io_qty  (in_sell_io_qty),
      .out_valid       (eval_valid),
      .out_cand        (eval_cand),
      .out_last        (eval_last),
      .out_tick        (eval_tick),
      .out_head        (eval_head),
      .out_volume      (eval_volume),
      .out_abs_surplus (eval_abs),
      .out_buy_surplus (eval_buy_surplus),
      .out_sell_surplus(eval_sell_surplus),
      .out_extra       (eval_extra),
      .out_covered     (eval_covered)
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
      .in_extra         (eval_extra),
      .in_covered       (eval_covered),
      .best_abs_surplus (pick_abs),
      .done             (pick_done),
      .done_tick        (pick_tick),
      .done_head        (pick_head),
      .done_volume      (pick_volume),
      .done_buy_surplus (pick_buy_surplus),
      .done_sell_surplus(pick_sell_surplus),
      .done_extra       (pick_extra),
      .done_covered     (pick_covered),
      .done_volume_lo   (pick_volume_lo),
      .done_abs_lo      (pick_abs_lo)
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
      .io_buy_total  (io_buy_total),
      .book_abs      (book_abs),
      .book_sell     (book_sell)
  );

  // Read the side totals once per job; an indicative read goes with the job's acceptance
  always @(posedge clk) begin
    if (!rst_n) agg_req_valid_reg <= 1'b0;
    else agg_req_valid_reg <= start;
  end

  bw_unx_decide u_decide (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (start),
      .start_instrument (job_instrument),
      .job_aux          (job_aux),
      .flush_active     (flush_active),
      .pick_done        (pick_done),
      .pick_tick        (pick_tick),
      .pick_head        (pick_head),
      .pick_volume      (pick_volume),
      .pick_abs         (pick_abs),
      .pick_buy_surplus (pick_buy_surplus),
      .pick_sell_surplus(pick_sell_surplus),
      .pick_extra       (pick_extra),
      .pick_covered     (pick_covered),
      .pick_volume_lo   (pick_volume_lo),
      .pick_abs_lo      (pick_abs_lo),
      .beyond_high_test (beyond_high_test),
      .beyond_low_test  (beyond_low_test),
      .beyond_zero_high (beyond_zero_high),
      .beyond_zero_low  (beyond_zero_low),
      .total_demand     (total_demand),
      .total_supply     (total_supply),
      .active           (unx_state),
      .deciding         (deciding),
      .instrument       (instrument),
      .no_cross         (no_cross),
      .beyond           (beyond),
      .figures_valid    (figures_valid),
      .figures_volume   (figures_volume),
      .figures_imbalance(figures_imbalance),
      .figures_sell     (figures_sell),
      .dec_valid        (dec_valid),
      .dec_ready        (dec_ready),
      .dec_outcome      (dec_outcome),
      .dec_tick         (dec_tick),
      .dec_volume       (dec_volume),
      .dec_extra        (dec_extra),
      .dec_io_side      (dec_io_side),
      .dec_use_ref      (dec_use_ref),
      .dec_head         (dec_head),
      .dec_aux          (dec_aux),
      .dec_beyond       (dec_beyond)
  );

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
  assign agg_scan_req_instrument = agg_req_valid_reg ? instrument : ind_instrument;

  assign dec_instrument = instrument;
  assign dec_ref_price = job_price;
  assign busy = job_valid || unx_state;
  assign ind_res_instrument = ind_instrument;

endmodule
