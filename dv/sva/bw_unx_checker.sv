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
    input logic                    dec_use_ref,
    input logic [ `BW_PRICE_W-1:0] dec_ref_price,
    input logic [`BW_HANDLE_W-1:0] dec_head,
    input logic [            63:0] dec_aux,
    input logic                    dec_beyond,
    input logic                    deciding,
    input logic                    beyond_ready,
    input logic                    busy
);

  logic                  probed_reg;
  logic [`BW_TICK_W-1:0] last_tick_reg;

  // Remember the last probed tick of the scan
  always_ff @(posedge clk) begin
    if (!rst_n || start) probed_reg <= 1'b0;
    else if (lvl_scan_req_valid) probed_reg <= 1'b1;
    if (lvl_scan_req_valid) last_tick_reg <= lvl_scan_req_tick;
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
    .dec_use_ref       (dec_use_ref),
    .dec_ref_price     (dec_ref_price),
    .dec_head          (dec_head),
    .dec_aux           (dec_aux),
    .dec_beyond        (dec_beyond),
    .deciding          (deciding),
    .beyond_ready      (beyond_ready),
    .busy              (busy)
);
