// Indicative scheduler checker

`include "bw_defs.vh"

module bw_ind_checker #(
    parameter integer NUM_INSTRUMENTS = 128,
    parameter integer INDEX_W = 7
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [                2:0] phase_reg,
    input logic [        INDEX_W-1:0] job_reg,
    input logic                       job_valid,
    input logic                       job_ready,
    input logic [    `BW_INSTR_W-1:0] job_instrument,
    input logic [NUM_INSTRUMENTS-1:0] due,
    input logic                       started_reg,
    input logic                       sync_owed_reg,
    input logic                       ind_sync,
    input logic                       res_valid,
    input logic                       m_op_valid,
    input logic                       m_op_ready,
    input logic [       `BW_OP_W-1:0] m_op_data,
    input logic                       ind_published,
    input logic [    `BW_INSTR_W-1:0] ind_published_instrument,
    input logic                       ind_dropped,
    input logic [    `BW_INSTR_W-1:0] ind_dropped_instrument,
    input logic                       publish,
    input logic [NUM_INSTRUMENTS-1:0] time_ok_reg,
    input logic [    `BW_INSTR_W-1:0] ver_instrument,
    input logic                       ind_published_pulse,
    input logic                       ind_abandoned_pulse,
    input logic                       abandoned,
    input logic [                3:0] sweep_valid_reg
);

  localparam logic [2:0] PHASE_IDLE = 3'd0;
  localparam logic [2:0] PHASE_SYNC = 3'd1;
  localparam logic [2:0] PHASE_SCAN = 3'd2;
  localparam logic [2:0] PHASE_ISSUE = 3'd5;
  localparam logic [2:0] PHASE_WAIT = 3'd6;

  wire [7:0] op_flags = m_op_data[`BW_OP_FLAGS];

  wire [`BW_INSTR_W-1:0] op_instr = m_op_data[`BW_OP_INSTR];

  // Hold an op until the arbiter takes it
  a_op_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_op_valid && !m_op_ready |=> m_op_valid && $stable(
      m_op_data
  ))
  else $error("indicative op changed before it was taken");

  // Send only indicative ops, for the job's instrument
  a_op_code :
  assert property (@(posedge clk) disable iff (!rst_n) m_op_valid |->
      m_op_data[`BW_OP_CODE] == `BW_OP_INDICATIVE && op_instr == job_reg)
  else $error("op of another code or instrument");

  // Send an indicative only after a finished scan
  a_op_phase :
  assert property (@(posedge clk) disable iff (!rst_n) m_op_valid && !op_flags[`BW_IND_SYNC] |->
      phase_reg == PHASE_ISSUE)
  else $error("indicative op outside the issue phase");

  // Keep at most one sync op in flight
  a_sync_single :
  assert property (@(posedge clk) disable iff (!rst_n) m_op_valid && op_flags[`BW_IND_SYNC] |-> !sync_owed_reg)
  else $error("second sync op sent while one is in flight");

  // See a sync pulse only for a sync op sent
  a_sync_owed :
  assert property (@(posedge clk) disable iff (!rst_n) ind_sync |-> sync_owed_reg)
  else $error("sync point without a sync op");

  // Offer only due instruments, one job at a time
  a_offer_due :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |->
      due[job_instrument] && phase_reg == PHASE_IDLE && !sync_owed_reg)
  else $error("job offered for an instrument that is not due, or while busy");

  // Take a result only for the job in progress
  a_result_job :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |->
      phase_reg == PHASE_SYNC || phase_reg == PHASE_SCAN)
  else $error("scan result with no job");

  // See a publication or a drop only for the op in flight, of its instrument
  a_outcome_wait :
  assert property (@(posedge clk) disable iff (!rst_n) ind_published || ind_dropped |-> phase_reg == PHASE_WAIT)
  else $error("indicative outcome with no op in flight");

  a_outcome_instrument :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ind_published && ind_published_instrument == job_reg) ||
      (ind_dropped && ind_dropped_instrument == job_reg) || !(ind_published || ind_dropped))
  else $error("indicative outcome for another instrument");

  // Read the job's version until its scan starts
  a_version_port :
  assert property (@(posedge clk) disable iff (!rst_n) (phase_reg == PHASE_SYNC) || (phase_reg == PHASE_SCAN && !started_reg) |->
      ver_instrument == job_reg)
  else $error("version port moved away from the job");

  // Close the interval at a publication
  a_interval_closed :
  assert property (@(posedge clk) disable iff (!rst_n) publish |=> !time_ok_reg[$past(job_reg)])
  else $error("instrument stays open for publication after publishing");

  // Count every publication and abandon once
  a_published_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ind_published_pulse == $past(publish))
  else $error("published pulse out of step");

  a_abandoned_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ind_abandoned_pulse == $past(abandoned))
  else $error("abandoned pulse out of step");

  // Leave reset with no job, no op and no sweep result on its way
  a_reset_clean :
  assert property (@(posedge clk) $rose(rst_n) |->
      phase_reg == PHASE_IDLE && !m_op_valid && sweep_valid_reg == '0)
  else $error("indicative state not cleared by reset");

  // See every phase reached
  c_publish :
  cover property (@(posedge clk) disable iff (!rst_n) publish);
  c_abandon :
  cover property (@(posedge clk) disable iff (!rst_n) abandoned);
  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) ind_dropped);

endmodule

bind bw_ind bw_ind_checker #(
    .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
    .INDEX_W        (INDEX_W)
) u_bw_ind_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .phase_reg               (phase_reg),
    .job_reg                 (job_reg),
    .job_valid               (job_valid),
    .job_ready               (job_ready),
    .job_instrument          (job_instrument),
    .due                     (due),
    .started_reg             (started_reg),
    .sync_owed_reg           (sync_owed_reg),
    .ind_sync                (ind_sync),
    .res_valid               (res_valid),
    .m_op_valid              (m_op_valid),
    .m_op_ready              (m_op_ready),
    .m_op_data               (m_op_data),
    .ind_published           (ind_published),
    .ind_published_instrument(ind_published_instrument),
    .ind_dropped             (ind_dropped),
    .ind_dropped_instrument  (ind_dropped_instrument),
    .publish                 (publish),
    .time_ok_reg             (time_ok_reg),
    .ver_instrument          (ver_instrument),
    .ind_published_pulse     (ind_published_pulse),
    .ind_abandoned_pulse     (ind_abandoned_pulse),
    .abandoned               (abandoned),
    .sweep_valid_reg         (sweep_valid_reg)
);
