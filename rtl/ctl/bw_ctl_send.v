// Phase control op output

`include "bw_defs.vh"

module bw_ctl_send #(
    parameter integer DEPTH   = 4,
    parameter integer COUNT_W = 3
) (
    input wire clk,
    input wire rst_n,

    // Event at the execute stage
    input  wire                b_fire_event,
    input  wire                b_may_fire,
    input  wire                push_valid,
    input  wire [`BW_OP_W-1:0] push_data,
    output wire                exec_ready,
    output wire                op_room,

    // Ops in order, and UNCROSS ops ahead of other instruments' ops
    output wire                m_op_valid,
    input  wire                m_op_ready,
    output wire [`BW_OP_W-1:0] m_op_data,
    output wire                m_uncross_valid,
    input  wire                m_uncross_ready,
    output wire [`BW_OP_W-1:0] m_uncross_data,
    input  wire                time_reached,
    output wire                end_waiting,
    output wire [ COUNT_W-1:0] count
);

  localparam [COUNT_W-1:0] ROOM_MAX = DEPTH[COUNT_W-1:0] - 2'd2;

  reg                 lane_valid_reg;
  reg  [`BW_OP_W-1:0] lane_data_reg;
  reg                 end_waiting_reg;

  wire                fifo_ready;
  wire                lane_behind;

  wire                push_uncross = push_data[`BW_OP_CODE] == `BW_OP_UNCROSS;
  wire                lane_free = !lane_valid_reg;

  // A fired end needs only the lane. A record may fire its end instead of leaving, so it
  // waits for both.
  assign exec_ready = b_fire_event ? lane_free : (fifo_ready && (lane_free || !b_may_fire));

  // Take a new event only while the FIFO can take its op, so that an end never waits
  // behind a record stalled at the execute stage
  assign op_room = (count <= ROOM_MAX);

  // Queue ops in order
  bw_op_fifo #(
      .DEPTH  (DEPTH),
      .COUNT_W(COUNT_W)
  ) u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_valid    (push_valid && !push_uncross),
      .s_ready    (fifo_ready),
      .s_data     (push_data),
      .m_valid    (m_op_valid),
      .m_ready    (m_op_ready),
      .m_data     (m_op_data),
      .count      (count),
      .mark       (push_valid && push_uncross),
      .match_instr(lane_data_reg[`BW_OP_INSTR]),
      .match      (lane_behind)
  );

  // Hold an UNCROSS op in its lane until every op of its instrument queued ahead of it
  // has left. Ops queued behind it stay behind, because the lane goes first.
  always @(posedge clk) begin
    if (!rst_n) begin
      lane_valid_reg <= 1'b0;
    end else if (push_valid && push_uncross) begin
      lane_valid_reg <= 1'b1;
    end else if (m_uncross_valid && m_uncross_ready) begin
      lane_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (push_valid && push_uncross) lane_data_reg <= push_data;
  end

  assign m_uncross_valid = lane_valid_reg && !lane_behind;
  assign m_uncross_data  = lane_data_reg;

  // Flag an end reached whose UNCROSS op has not left the lane. The engine then lets
  // the ops queued here pass its light ops, because the end waits for them. A fired end
  // leaves the time compare in the cycle that its UNCROSS op enters the lane.
  always @(posedge clk) begin
    if (!rst_n) end_waiting_reg <= 1'b0;
    else end_waiting_reg <= time_reached || lane_valid_reg;
  end

  assign end_waiting = end_waiting_reg;

endmodule
