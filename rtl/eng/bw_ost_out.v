// Message queue, commit notices and indicative outcomes

`include "bw_defs.vh"

module bw_ost_out (
    input wire clk,
    input wire rst_n,

    // Outputs of the committing op
    input  wire                    push,
    output wire                    push_ready,
    input  wire                    push_msg_valid,
    input  wire [   `BW_MSG_W-1:0] push_msg,
    input  wire                    push_notice_valid,
    input  wire [`BW_COMMIT_W-1:0] push_notice,
    input  wire                    push_indicative,

    // An indicative op whose epoch is stale gives no message
    input wire                   drop,
    input wire [`BW_INSTR_W-1:0] drop_instrument,

    output wire                    m_msg_valid,
    input  wire                    m_msg_ready,
    output wire [   `BW_MSG_W-1:0] m_msg_data,
    output wire                    commit_valid,
    output wire [`BW_COMMIT_W-1:0] commit_data,

    output wire                   ind_published,
    output wire [`BW_INSTR_W-1:0] ind_published_instrument,
    output wire                   ind_dropped,
    output wire [`BW_INSTR_W-1:0] ind_dropped_instrument
);

  localparam integer MSG_DEPTH = 4;
  localparam integer MSG_COUNT_W = 3;
  localparam integer QUEUE_W = 3 + `BW_COMMIT_W + `BW_MSG_W;
  localparam integer INSTR_LSB = 32;

  wire queue_valid;
  wire [QUEUE_W-1:0] queue_data;
  wire has_indicative = queue_data[QUEUE_W-1];
  wire has_notice = queue_data[QUEUE_W-2];
  wire has_msg = queue_data[QUEUE_W-3];
  wire queue_pop = queue_valid && (!has_msg || m_msg_ready);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MSG_COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bw_fifo #(
      .WIDTH  (QUEUE_W),
      .DEPTH  (MSG_DEPTH),
      .COUNT_W(MSG_COUNT_W)
  ) u_msg_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push),
      .s_ready(push_ready),
      .s_data ({push_indicative, push_notice_valid, push_msg_valid, push_notice, push_msg}),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_data),
      .count  (queue_count)
  );

  assign m_msg_valid = queue_valid && has_msg;
  assign m_msg_data = queue_data[`BW_MSG_W-1:0];
  assign commit_valid = queue_valid && has_notice && (!has_msg || m_msg_ready);
  assign commit_data = queue_data[`BW_MSG_W+:`BW_COMMIT_W];

  // An indicative is published when its message is handed to egress
  assign ind_published = queue_pop && has_msg && has_indicative;
  assign ind_published_instrument = queue_data[INSTR_LSB+:`BW_INSTR_W];
  assign ind_dropped = drop;
  assign ind_dropped_instrument = drop_instrument;

endmodule
