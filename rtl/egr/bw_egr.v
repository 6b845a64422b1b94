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
  localparam integer FIFO_DEPTH = 4;
  localparam integer FIFO_COUNT_W = 3;
  localparam [SEQ_W-1:0] SEQ_FIRST = 32'd1;

  // Input register, so numbering starts from flops
  reg in_valid_reg;
  reg [`BW_MSG_W-1:0] in_data_reg;
  wire fifo_ready;
  wire in_moves = in_valid_reg && fifo_ready;

  assign s_msg_ready = !in_valid_reg || fifo_ready;

  always @(posedge clk) begin
    if (!rst_n) in_valid_reg <= 1'b0;
    else if (s_msg_ready) in_valid_reg <= s_msg_valid;
  end

  always @(posedge clk) begin
    if (s_msg_valid && s_msg_ready) in_data_reg <= s_msg_data;
  end

  // Channel sequence counters
  reg [SEQ_W-1:0] chan_seq_reg[0:`BW_CHANNELS-1];
  reg [`BW_CHANNELS-1:0] chan_hit;
  reg [SEQ_W-1:0] msg_seq;
  reg [`BW_MSG_W-1:0] msg_filled;

  wire [7:0] msg_channel = in_data_reg[`BW_MSG_CHANNEL];

  integer chan;

  // Decode the channel and pick its next number
  always @* begin
    msg_seq = {SEQ_W{1'b0}};
    for (chan = 0; chan < `BW_CHANNELS; chan = chan + 1) begin
      chan_hit[chan] = (msg_channel == chan[7:0]);
      if (chan_hit[chan]) msg_seq = chan_seq_reg[chan];
    end
  end

  // Number each message as it enters the FIFO
  always @(posedge clk) begin
    if (!rst_n) begin
      for (chan = 0; chan < `BW_CHANNELS; chan = chan + 1) begin
        chan_seq_reg[chan] <= SEQ_FIRST;
      end
    end else if (in_moves) begin
      for (chan = 0; chan < `BW_CHANNELS; chan = chan + 1) begin
        if (chan_hit[chan]) chan_seq_reg[chan] <= chan_seq_reg[chan] + 1'b1;
      end
    end
  end

  // Fill the sequence field
  always @* begin
    msg_filled = in_data_reg;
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
      .s_valid(in_valid_reg),
      .s_ready(fifo_ready),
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
  // Gate valid with the reset so that no beat moves at an edge that resets the block
  assign m_axis_tvalid = out_valid_reg && rst_n;
  assign m_axis_tlast  = out_second_reg;
  assign reject_valid  = reject_valid_reg;
  assign reject_reason = reject_reason_reg;

endmodule
