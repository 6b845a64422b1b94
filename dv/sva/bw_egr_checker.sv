// Egress checker

`include "bw_defs.vh"

module bw_egr_checker (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 enable,
    input logic                 s_msg_valid,
    input logic                 s_msg_ready,
    input logic [`BW_MSG_W-1:0] s_msg_data,
    input logic [        127:0] m_axis_tdata,
    input logic [         15:0] m_axis_tkeep,
    input logic                 m_axis_tvalid,
    input logic                 m_axis_tready,
    input logic                 m_axis_tlast,
    input logic                 reject_valid,
    input logic [          7:0] reject_reason,
    input logic [          2:0] fifo_count,
    input logic                 fifo_push
);

  localparam logic [2:0] FIFO_DEPTH = 3'd4;

  logic second_beat_reg;

  // Track the beat position of the stream
  always_ff @(posedge clk) begin
    if (!rst_n) second_beat_reg <= 1'b0;
    else if (m_axis_tvalid && m_axis_tready) second_beat_reg <= !second_beat_reg;
  end

  // Check the egress stream
  bw_axis_checker #(
      .DATA_W       (128),
      .KEEP_W       (16),
      .USER_W       (1),
      .DESIGN_SOURCE(1'b1)
  ) u_axis (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready),
      .tdata (m_axis_tdata),
      .tkeep (m_axis_tkeep),
      .tlast (m_axis_tlast),
      .tuser (1'b0)
  );

  // Put tlast on every second beat
  a_tlast_second :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> m_axis_tlast == second_beat_reg)
  else $error("tlast not on the second beat");

  // Keep every byte
  a_tkeep_ones :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> &m_axis_tkeep)
  else $error("tkeep not all ones");

  // Start no message before enable
  a_valid_enable :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(m_axis_tvalid) |-> $past(enable))
  else $error("tvalid rose without enable");

  // Never overfill the output FIFO
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= FIFO_DEPTH)
  else $error("output FIFO count above its depth");

  a_fifo_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count == FIFO_DEPTH |-> !fifo_push)
  else $error("push into a full output FIFO");

  // Hold an offered message until taken
  a_msg_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_msg_valid && !s_msg_ready |=> s_msg_valid && $stable(
      s_msg_data
  ))
  else $error("message changed before it was taken");

  // Accept only known channels
  a_channel_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_msg_valid |-> s_msg_data[`BW_MSG_CHANNEL] < `BW_CHANNELS)
  else $error("message for an unknown channel");

  // Count only real reject reasons
  a_reject_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      reject_valid |-> reject_reason >= `BW_RSN_MAC_ERROR && reject_reason <= `BW_RSN_IO_PLACE)
  else $error("reject pulse with an unknown reason");

endmodule

bind bw_egr bw_egr_checker u_bw_egr_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .enable       (enable),
    .s_msg_valid  (s_msg_valid),
    .s_msg_ready  (s_msg_ready),
    .s_msg_data   (s_msg_data),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tkeep (m_axis_tkeep),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast),
    .reject_valid (reject_valid),
    .reject_reason(reject_reason),
    .fifo_count   (fifo_count),
    .fifo_push    (in_moves)
);
