// Book engine checker

`include "bw_defs.vh"

module bw_eng_checker #(
    parameter integer NUM_ORDERS = 32768
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    init_done,
    input wire                    s_rec_valid,
    input wire                    s_rec_ready,
    input wire                    s_unx_valid,
    input wire                    s_unx_ready,
    input wire                    m_msg_valid,
    input wire                    m_msg_ready,
    input wire [   `BW_MSG_W-1:0] m_msg_data,
    input wire                    commit_valid,
    input wire [`BW_COMMIT_W-1:0] commit_data,
    input wire [            15:0] orders_live,
    input wire [            15:0] free_handles
);

  wire [`BW_OPCODE_W-1:0] notice_code = commit_data[`BW_COMMIT_CODE];

  // Every handle is either free or held by a live order
  a_handles_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) (32'(free_handles) + 32'(orders_live)) == NUM_ORDERS);

  // A message waiting for egress holds still
  a_msg_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_msg_valid && !m_msg_ready |=> m_msg_valid && $stable(
      m_msg_data
  ));

  // Notices only for the ops that carry one
  a_notice_codes :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |->
      (notice_code == `BW_OP_UNCROSS) || (notice_code == `BW_OP_STATE) ||
      (notice_code == `BW_OP_AUCTION) || (notice_code == `BW_OP_EXTENSION) ||
      (notice_code == `BW_OP_FENCE) || (notice_code == `BW_OP_DONE));

  // One grant per cycle, none before the tables are cleared
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s_rec_valid && s_rec_ready && s_unx_valid && s_unx_ready));

  a_no_grant_in_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((s_rec_valid && s_rec_ready) || (s_unx_valid && s_unx_ready)) |-> init_done);

  // Nothing leaves while the tables are being cleared
  a_quiet_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !m_msg_valid && !commit_valid);

  c_notice_with_message :
  cover property (@(posedge clk) disable iff (!rst_n) commit_valid && m_msg_valid && m_msg_ready);

endmodule

bind bw_eng bw_eng_checker #(
    .NUM_ORDERS(NUM_ORDERS)
) u_bw_eng_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .init_done   (init_done),
    .s_rec_valid (s_rec_valid),
    .s_rec_ready (s_rec_ready),
    .s_unx_valid (s_unx_valid),
    .s_unx_ready (s_unx_ready),
    .m_msg_valid (m_msg_valid),
    .m_msg_ready (m_msg_ready),
    .m_msg_data  (m_msg_data),
    .commit_valid(commit_valid),
    .commit_data (commit_data),
    .orders_live (orders_live),
    .free_handles(free_handles)
);
