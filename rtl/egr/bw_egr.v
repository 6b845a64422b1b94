// Egress sequencing and beat split

`include "bw_defs.vh"

module bw_egr (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 enable,
    input  wire                 s_msg_valid,
    output wire                 s_msg_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // The sequence field arrives zero and is replaced here
    input  wire [`BW_MSG_W-1:0] s_msg_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [        127:0] m_axis_tdata,
    output wire [         15:0] m_axis_tkeep,
    output wire                 m_axis_tvalid,
    input  wire                 m_axis_tready,
    output wire                 m_axis_tlast,
    output wire                 reject_valid,
    output wire [          7:0] reject_reason
);

  localparam integer BEAT_W = 128;
  localparam integer KEEP_W = 16;
  localparam integer SEQ_W = `BW_SEQ_W;
  localparam integer CHAN_W = `BW_CHANNEL_W;
  localparam integer FIFO_DEPTH = 4;
  localparam integer FIFO_COUNT_W = 3;
  localparam [SEQ_W-1:0] SEQ_FIRST = 32'd1;

  // Channel sequence counters
  reg [SEQ_W-1:0] chan_seq_reg[0:`BW_CHANNELS-1];

  wire [7:0] msg_channel = s_msg_data[`BW_MSG_CHANNEL];
  wire msg_channel_ok = (msg_channel < `BW_CHANNELS);
  wire [CHAN_W-1:0] msg_chan_index = msg_channel[CHAN_W-1:0];
  wire msg_push = s_msg_valid && s_msg_ready;

  wire [SEQ_W-1:0] msg_seq = msg_channel_ok ? chan_seq_reg[msg_chan_index] : {SEQ_W{1'b0}};
  reg [`BW_MSG_W-1:0] msg_filled;

  integer chan;

  // Number each message as it enters the FIFO
  always @(posedge clk) begin
    if (!rst_n) begin
      for (chan = 0; chan < `BW_CHANNELS; chan = chan + 1) begin
        chan_seq_reg[chan] <= SEQ_FIRST;
      end
    end else if (msg_push && msg_channel_ok) begin
      chan_seq_reg[msg_chan_index] <= chan_seq_reg[msg_chan_index] + 1'b1;
    end
  end

  // Fill the sequence field
  always @* begin
    msg_filled = s_msg_data;
    msg_filled[`BW_MSG_CHAN_SEQ] = msg_seq;
  end

  // Output FIFO
  wire                    fifo_valid;
  wire                    fifo_pop;
  wire [   `BW_MSG_W-1:0] fifo_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker only
  wire [FIFO_COUNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bw_fifo #(
      .WIDTH  (`BW_MSG_W),
      .DEPTH  (FIFO_DEPTH),
      .COUNT_W(FIFO_COUNT_W)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_msg_valid),
      .s_ready(s_msg_ready),
      .s_data (msg_filled),
      .m_valid(fifo_valid),
      .m_ready(fifo_pop),
      .m_data (fifo_data),
      .count  (fifo_count)
  );

  // Output beat registers
  reg               out_valid_reg;
  reg               out_second_reg;
  reg  [BEAT_W-1:0] out_data_reg;
  reg  [BEAT_W-1:0] out_upper_reg;
  reg               out_reject_reg;
  reg  [       7:0] out_reason_reg;
  reg               reject_valid_reg;
  reg  [       7:0] reject_reason_reg;

  wire              beat_moves = out_valid_reg && m_axis_tready;
  wire              message_ends = beat_moves && out_second_reg;
  wire              out_free = !out_valid_reg || message_ends;

  assign fifo_pop = fifo_valid && enable && out_free;

  // Track the beat and its valid flag
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg  <= 1'b0;
      out_second_reg <= 1'b0;
    end else if (fifo_pop) begin
      out_valid_reg  <= 1'b1;
      out_second_reg <= 1'b0;
    end else if (message_ends) begin
      out_valid_reg  <= 1'b0;
      out_second_reg <= 1'b0;
    end else if (beat_moves) begin
      out_second_reg <= 1'b1;
    end
  end

  // Load the message and shift to its upper half
  always @(posedge clk) begin
    if (fifo_pop) begin
      out_data_reg   <= fifo_data[BEAT_W-1:0];
      out_upper_reg  <= fifo_data[`BW_MSG_W-1:BEAT_W];
      out_reject_reg <= (fifo_data[`BW_MSG_TYPE] == `BW_MSG_REJECT);
      out_reason_reg <= fifo_data[`BW_MSG_CODE];
    end else if (beat_moves && !out_second_reg) begin
      out_data_reg <= out_upper_reg;
    end
  end

  // Report each reject as its last beat leaves
  always @(posedge clk) begin
    if (!rst_n) begin
      reject_valid_reg  <= 1'b0;
      reject_reason_reg <= `BW_RSN_NONE;
    end else begin
      reject_valid_reg  <= message_ends && out_reject_reg;
      reject_reason_reg <= out_reason_reg;
    end
  end

  assign m_axis_tdata  = out_data_reg;
  assign m_axis_tkeep  = {KEEP_W{1'b1}};
  assign m_axis_tvalid = out_valid_reg;
  assign m_axis_tlast  = out_second_reg;
  assign reject_valid  = reject_valid_reg;
  assign reject_reason = reject_reason_reg;

endmodule
