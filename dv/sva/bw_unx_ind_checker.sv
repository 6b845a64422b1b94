// Indicative job checker of the scan unit

`include "bw_defs.vh"

module bw_unx_ind_checker (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   ind_state,
    input logic                   unx_state,
    input logic                   job_valid,
    input logic                   notice_uncross,
    input logic                   start,
    input logic                   abandon,
    input logic                   flush_active,
    input logic                   view_live,
    input logic                   view_level_hit,
    input logic                   view_row_hit,
    input logic                   ind_sync,
    input logic                   ind_job_valid,
    input logic                   ind_job_ready,
    input logic                   ind_res_valid,
    input logic                   lvl_scan_req_valid,
    input logic                   lvl_scan_req_low,
    input logic                   bmp_scan_req_valid,
    input logic                   bmp_scan_req_low,
    input logic                   pick_in_valid,
    input logic                   frontier_valid,
    input logic [`BW_TICK_W-1:0] frontier_tick,
    input logic                   price_req_valid,
    input logic                   price_req_ready,
    input logic [`BW_HANDLE_W-1:0] price_req_handle
);

  // End an indicative job in the cycle an uncross asks for the scan unit
  a_preempt :
  assert property (@(posedge clk) disable iff (!rst_n) ind_state && (job_valid || notice_uncross) |-> abandon)
  else $error("indicative job kept the scan unit from an uncross");

  // Start a waiting uncross in the cycle after the scan unit frees
  a_uncross_start :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && !notice_uncross && !ind_state && !unx_state |->
      start)
  else $error("uncross job waits on an idle scan unit");

  // Take indicative jobs only on an idle scan unit with no uncross waiting
  a_job_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ind_job_valid && ind_job_ready |->
      !ind_state && !unx_state && !job_valid && !flush_active)
  else $error("indicative job taken while the scan unit is busy");

  // Ask at low priority only for indicative reads, and only during an indicative job
  a_low_level :
  assert property (@(posedge clk) disable iff (!rst_n) lvl_scan_req_valid && lvl_scan_req_low |-> ind_state)
  else $error("low-priority level read outside an indicative job");

  // Only the price's level read goes at scan priority, and only at a sync point
  a_high_level :
  assert property (@(posedge clk) disable iff (!rst_n) lvl_scan_req_valid && ind_state && !lvl_scan_req_low |->
      ind_sync)
  else $error("indicative level read at scan priority off a sync point");

  a_low_row :
  assert property (@(posedge clk) disable iff (!rst_n) bmp_scan_req_valid && ind_state |-> bmp_scan_req_low)
  else $error("indicative row read at scan priority");

  // Keep tokens of an abandoned job from the choice
  a_flush_gate :
  assert property (@(posedge clk) disable iff (!rst_n) flush_active |-> !pick_in_valid)
  else $error("token reached the choice during the flush");

  // Give one result per job, as a pulse
  a_result_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ind_res_valid |=> !ind_res_valid)
  else $error("indicative result longer than a cycle");

  // Move the level frontier only upwards within a job
  a_frontier :
  assert property (@(posedge clk) disable iff (!rst_n) ind_state && frontier_valid && $past(frontier_valid) &&
      $past(ind_state) |-> frontier_tick >= $past(frontier_tick))
  else $error("level frontier moved down");

  // Hold a price read until it is taken
  a_price_stable :
  assert property (@(posedge clk) disable iff (!rst_n) price_req_valid && !price_req_ready && !abandon |=>
      price_req_valid && $stable(price_req_handle))
  else $error("price read changed before it was taken");

  c_view_level :
  cover property (@(posedge clk) disable iff (!rst_n) view_live && view_level_hit);
  c_view_row :
  cover property (@(posedge clk) disable iff (!rst_n) view_live && view_row_hit);
  c_preempt :
  cover property (@(posedge clk) disable iff (!rst_n) ind_state && job_valid);

endmodule

bind bw_unx bw_unx_ind_checker u_bw_unx_ind_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .ind_state         (ind_state),
    .unx_state         (unx_state),
    .job_valid         (job_valid),
    .notice_uncross    (notice_uncross),
    .start             (start),
    .abandon           (abandon),
    .flush_active      (flush_active),
    .view_live         (view_live),
    .view_level_hit    (|view_hit),
    .view_row_hit      (|view_row_hit),
    .ind_sync          (ind_sync),
    .ind_job_valid     (ind_job_valid),
    .ind_job_ready     (ind_job_ready),
    .ind_res_valid     (ind_res_valid),
    .lvl_scan_req_valid(lvl_scan_req_valid),
    .lvl_scan_req_low  (lvl_scan_req_low),
    .bmp_scan_req_valid(bmp_scan_req_valid),
    .bmp_scan_req_low  (bmp_scan_req_low),
    .pick_in_valid     (u_pick.in_valid),
    .frontier_valid    (frontier_valid),
    .frontier_tick     (frontier_tick),
    .price_req_valid   (price_req_valid),
    .price_req_ready   (price_req_ready),
    .price_req_handle  (price_req_handle)
);
