// Equilibrium scan checker

`include "bw_defs.vh"

module bw_unx_checker (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    notice_uncross,
    input logic                    job_fifo_ready,
    input logic                    row_fifo_push,
    input logic                    row_fifo_ready,
    input logic                    start,
    input logic                    token_valid,
    input logic                    token_cand,
    input logic                    lvl_scan_req_valid,
    input logic [  `BW_TICK_W-1:0] lvl_scan_req_tick,
    input logic                    lvl_scan_rsp_valid,
    input logic                    dec_valid,
    input logic                    dec_ready,
    input logic [ `BW_INSTR_W-1:0] dec_instrument,
    input logic [             1:0] dec_outcome,
    input logic [  `BW_TICK_W-1:0] dec_tick,
    input logic [   `BW_SUM_W-1:0] dec_volume,
    input logic [   `BW_SUM_W-1:0] dec_extra,
    input logic                    dec_use_ref,
    input logic [ `BW_PRICE_W-1:0] dec_ref_price,
    input logic [`BW_HANDLE_W-1:0] dec_head,
    input logic [            63:0] dec_aux,
    input logic                    dec_beyond,
    input logic                    deciding,
    input logic                    beyond_ready,
    input logic                    busy,
    input logic                    agg_scan_rsp_valid,
    input logic [   `BW_SUM_W-1:0] agg_buy_io,
    input logic [   `BW_SUM_W-1:0] agg_sell_io,
    input logic                    pick_done,
    input logic                    flush_active,
    input logic [   `BW_SUM_W-1:0] io_buy_sum,
    input logic [   `BW_SUM_W-1:0] io_sell_sum,
    input logic [   `BW_SUM_W-1:0] pick_volume,
    input logic [   `BW_SUM_W-1:0] pick_abs,
    input logic                    enable,
    input logic                    figures_valid,
    input logic [   `BW_SUM_W-1:0] figures_extra,
    input logic [   `BW_SUM_W-1:0] figures_volume,
    input logic [   `BW_SUM_W-1:0] figures_imbalance
);

  logic                  probed_reg;
  logic [`BW_TICK_W-1:0] last_tick_reg;
  logic [ `BW_SUM_W-1:0] buy_io_reg;
  logic [ `BW_SUM_W-1:0] sell_io_reg;
  logic                  enable_reg;
  logic [ `BW_SUM_W-1:0] volume_reg;
  logic [ `BW_SUM_W-1:0] abs_reg;

  // Remember the last probed tick of the scan
  always_ff @(posedge clk) begin
    if (!rst_n || start) probed_reg <= 1'b0;
    else if (lvl_scan_req_valid) probed_reg <= 1'b1;
    if (lvl_scan_req_valid) last_tick_reg <= lvl_scan_req_tick;
  end

  // Keep the IO totals the job read at its start, and the figures the extra volume starts from
  always_ff @(posedge clk) begin
    if (agg_scan_rsp_valid) begin
      buy_io_reg  <= agg_buy_io;
      sell_io_reg <= agg_sell_io;
    end
    if (pick_done) begin
      enable_reg <= enable;
      volume_reg <= pick_volume;
      abs_reg    <= pick_abs;
    end
  end

  // Hold the decision until it is taken
  a_dec_stable :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid && !dec_ready |=> dec_valid &&
      $stable(
      {dec_instrument, dec_outcome, dec_tick, dec_volume, dec_use_ref, dec_ref_price, dec_head, dec_aux, dec_beyond}
  ))
  else $error("decision changed before it was taken");

  // Report no volume on a book that does not cross
  a_no_cross_zero :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid && dec_outcome == `BW_OUT_NO_CROSS |->
      dec_volume == '0 && dec_tick == `BW_REF_INDEX && dec_use_ref)
  else $error("no-cross decision with volume or a tick other than the reference");

  // Report a crossing volume for every other outcome; a book with no supply or no demand breaches
  // beyond the band with none
  a_cross_volume :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid && dec_outcome != `BW_OUT_NO_CROSS && !dec_beyond |->
      dec_volume != '0)
  else $error("crossing decision without volume");

  // Never overflow the job queue
  a_job_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) notice_uncross |-> job_fifo_ready)
  else $error("uncross notice lost on a full job queue");

  // Never overflow the row queue
  a_row_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) row_fifo_push |-> row_fifo_ready)
  else $error("row word lost on a full row queue");

  // Probe each price once, in ascending order
  a_probe_ascending :
  assert property (@(posedge clk) disable iff (!rst_n) lvl_scan_req_valid && probed_reg |->
      lvl_scan_req_tick > last_tick_reg)
  else $error("probe not above the previous one");

  // Match every level response with a candidate token
  a_rsp_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) lvl_scan_rsp_valid == (token_valid && token_cand))
  else $error("level response out of step with the candidate tokens");

  // Stay busy while a decision is offered
  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |-> busy)
  else $error("decision offered while not busy");

  // Start a job only with the previous decision taken
  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !dec_valid)
  else $error("job started while a decision is offered");

  // Decide only once the beyond-band test of the job has its totals
  a_beyond_ready :
  assert property (@(posedge clk) disable iff (!rst_n) deciding |-> beyond_ready)
  else $error("decision taken before the beyond-band test was ready");

  // Report a breach beyond the band at a band edge, never as a trade
  a_beyond_report :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid && dec_beyond |->
      (dec_outcome == `BW_OUT_EXTEND || dec_outcome == `BW_OUT_NO_TRADE) && !dec_use_ref &&
      (dec_tick == '0 || dec_tick == '1))
  else $error("beyond-band decision with outcome %0d at index %0d", dec_outcome, dec_tick);

  // Visit every IO level of the book at the start: the running IO sums of a finished scan equal the
  // IO totals read with the other totals
  a_io_sums_whole :
  assert property (@(posedge clk) disable iff (!rst_n) pick_done && !flush_active |->
      io_buy_sum == buy_io_reg && io_sell_sum == sell_io_reg)
  else $error("IO sums %0d and %0d at the end of a scan, IO totals %0d and %0d", io_buy_sum, io_sell_sum,
              buy_io_reg, sell_io_reg);

  // Fill at most the surplus from the IO side, and only where the regular orders trade in the band
  a_extra_within_surplus :
  assert property (@(posedge clk) disable iff (!rst_n) figures_valid && !flush_active |->
      figures_extra <= abs_reg && (enable_reg || figures_extra == '0))
  else $error("extra volume %0d against a surplus of %0d", figures_extra, abs_reg);

  // Add the extra volume to v0 and take it from the surplus
  a_extra_sums :
  assert property (@(posedge clk) disable iff (!rst_n) figures_valid && !flush_active && enable_reg |->
      figures_volume == volume_reg + figures_extra && figures_imbalance == abs_reg - figures_extra)
  else $error("volume %0d and imbalance %0d from v0 %0d, surplus %0d and extra volume %0d", figures_volume,
              figures_imbalance, volume_reg, abs_reg, figures_extra);

  // Send an extra volume only with a trade, inside the traded volume
  a_extra_trade_only :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid && dec_outcome != `BW_OUT_TRADE |->
      dec_extra == '0)
  else $error("extra volume %0d with outcome %0d", dec_extra, dec_outcome);

  a_extra_in_volume :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid && dec_outcome == `BW_OUT_TRADE |->
      dec_volume > dec_extra)
  else $error("traded volume %0d not above the extra volume %0d", dec_volume, dec_extra);

  c_extra_trade :
  cover property (@(posedge clk) disable iff (!rst_n) dec_valid && dec_ready && dec_extra != '0);

endmodule

bind bw_unx bw_unx_checker u_bw_unx_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .notice_uncross    (notice_uncross),
    .job_fifo_ready    (job_fifo_ready),
    .row_fifo_push     (u_cand.bmp_scan_rsp_valid && u_cand.scanning_reg),
    .row_fifo_ready    (u_cand.row_fifo_ready),
    .start             (start),
    .token_valid       (cand_valid),
    .token_cand        (cand_cand),
    .lvl_scan_req_valid(cand_lvl_req_valid),
    .lvl_scan_req_tick (cand_lvl_req_tick),
    .lvl_scan_rsp_valid(unx_lvl_rsp_valid),
    .dec_valid         (dec_valid),
    .dec_ready         (dec_ready),
    .dec_instrument    (dec_instrument),
    .dec_outcome       (dec_outcome),
    .dec_tick          (dec_tick),
    .dec_volume        (dec_volume),
    .dec_extra         (dec_extra),
    .dec_use_ref       (dec_use_ref),
    .dec_ref_price     (dec_ref_price),
    .dec_head          (dec_head),
    .dec_aux           (dec_aux),
    .dec_beyond        (dec_beyond),
    .deciding          (deciding),
    .beyond_ready      (beyond_ready),
    .busy              (busy),
    .agg_scan_rsp_valid(agg_scan_rsp_valid),
    .agg_buy_io        (agg_scan_rsp_buy_entry[`BW_AGG_IO]),
    .agg_sell_io       (agg_scan_rsp_sell_entry[`BW_AGG_IO]),
    .pick_done         (pick_done),
    .flush_active      (flush_active),
    .io_buy_sum        ({u_eval.io_buy_acc_hi_reg, u_eval.io_buy_acc_lo_reg}),
    .io_sell_sum       ({u_eval.io_sell_acc_hi_reg, u_eval.io_sell_acc_lo_reg}),
    .pick_volume       (pick_volume),
    .pick_abs          (pick_abs),
    .enable            (!no_cross && !beyond),
    .figures_valid     (figures_valid),
    .figures_extra     (u_decide.extra),
    .figures_volume    (figures_volume),
    .figures_imbalance (figures_imbalance)
);
