// Ingress framing and validation

`include "bw_defs.vh"

module bw_ing #(
    parameter integer NUM_INSTRUMENTS = 128
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 enable,
    input  wire [         63:0] time_of_day,
    input  wire [         63:0] s_axis_tdata,
    input  wire [          7:0] s_axis_tkeep,
    input  wire                 s_axis_tvalid,
    output wire                 s_axis_tready,
    input  wire                 s_axis_tlast,
    input  wire                 s_axis_tuser,
    output wire                 m_tok_valid,
    input  wire                 m_tok_ready,
    output wire [`BW_TOK_W-1:0] m_tok_data,
    output wire                 stamp_front_valid,
    output wire [         63:0] stamp_front,
    input  wire                 stamp_pop,
    input  wire [         31:0] cfg_max_quantity,
    output wire [         15:0] quarantine,
    output wire                 quarantine_set,
    output wire [         15:0] frame_count
);

  localparam integer BYTE_W = 8;
  localparam integer BEAT_W = 64;
  localparam integer KEEP_W = 8;
  localparam integer BEATS = `BW_REC_BEATS;
  localparam integer BEAT_INDEX_W = 4;
  localparam integer LAST_BEAT = BEATS - 1;
  localparam [BEAT_INDEX_W-1:0] LAST_BEAT_INDEX = LAST_BEAT[BEAT_INDEX_W-1:0];
  localparam [BEAT_INDEX_W-1:0] OVERLONG_INDEX = BEATS[BEAT_INDEX_W-1:0];
  localparam integer SESSIONS = 16;
  localparam [7:0] SESSION_LIMIT = SESSIONS[7:0];
  localparam integer CRC_TAIL_BYTE = 56;
  localparam integer CRC_TAIL_W = 32;
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_COUNT_W = 3;
  localparam [OUT_COUNT_W-1:0] OUT_LIMIT = OUT_DEPTH[OUT_COUNT_W-1:0];
  localparam integer STAMP_DEPTH = 32;
  localparam integer STAMP_COUNT_W = 6;
  localparam [STAMP_COUNT_W-1:0] STAMP_LIMIT = STAMP_DEPTH[STAMP_COUNT_W-1:0];
  localparam [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam [31:0] CRC_FINAL_XOR = 32'hFFFF_FFFF;
  localparam [15:0] INSTR_LIMIT = NUM_INSTRUMENTS[15:0];
  localparam [7:0] KIND_ADD_RAW = 8'd1;
  localparam [7:0] KIND_CANCEL_RAW = 8'd2;
  localparam [7:0] KIND_MODIFY_RAW = 8'd3;
  localparam [7:0] KIND_RESYNC_RAW = 8'd4;
  localparam [7:0] FLAG_MAX = 8'd1;
  localparam [7:0] CLASS_MAX = {6'd0, `BW_CLASS_IO};
  localparam [7:0] CLASS_IO_RAW = {6'd0, `BW_CLASS_IO};
  localparam [7:0] OTYPE_LIMIT_RAW = 8'd0;
  localparam integer FRAME_COUNT_W = 16;

  // Beat acceptance, gated by reset and enable so nothing moves in reset
  reg  ready_reg;
  wire beat_accept = s_axis_tvalid && s_axis_tready;

  assign s_axis_tready = rst_n && enable && ready_reg;

  // Register the accepted beat, bytes with tkeep low read as zero
  reg beat_valid_reg;
  reg [BEAT_W-1:0] beat_data_reg;
  reg beat_keep_full_reg;
  reg beat_keep_byte1_reg;
  reg beat_last_reg;
  reg beat_user_reg;
  reg [63:0] beat_time_reg;

  wire [BEAT_W-1:0] keep_mask;
  genvar gb;
  generate
    for (gb = 0; gb < KEEP_W; gb = gb + 1) begin : g_keep
      assign keep_mask[gb*BYTE_W+:BYTE_W] = {BYTE_W{s_axis_tkeep[gb]}};
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg <= beat_accept;
    end
  end

  always @(posedge clk) begin
    if (beat_accept) begin
      beat_data_reg       <= s_axis_tdata & keep_mask;
      beat_keep_full_reg  <= &s_axis_tkeep;
      beat_keep_byte1_reg <= s_axis_tkeep[1];
      beat_last_reg       <= s_axis_tlast;
      beat_user_reg       <= s_axis_tuser;
      beat_time_reg       <= time_of_day;
    end
  end

  // Assemble beats into lanes and run the CRC over bytes 0 to 55
  reg [BEAT_INDEX_W-1:0] beat_index_reg;
  reg [BEAT_INDEX_W-1:0] beat_index_next;
  reg [BEAT_W-1:0] lane_reg[0:BEATS-1];
  reg [31:0] crc_reg;
  reg user_seen_reg;
  reg keep_bad_reg;
  reg byte1_present_reg;

  wire first_beat = (beat_index_reg == {BEAT_INDEX_W{1'b0}});
  wire [31:0] crc_start = first_beat ? CRC_INIT : crc_reg;
  wire [31:0] crc_after_beat;

  bw_crc32_step #(
      .BYTES(8)
  ) u_crc_beat (
      .crc_in (crc_start),
      .data   (beat_data_reg),
      .crc_out(crc_after_beat)
  );

  always @* begin
    beat_index_next = beat_index_reg;
    if (beat_valid_reg) begin
      if (beat_last_reg) begin
        beat_index_next = {BEAT_INDEX_W{1'b0}};
      end else if (beat_index_reg != OVERLONG_INDEX) begin
        beat_index_next = beat_index_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_index_reg <= {BEAT_INDEX_W{1'b0}};
    end else begin
      beat_index_reg <= beat_index_next;
    end
  end

  integer lane;
  always @(posedge clk) begin
    if (beat_valid_reg) begin
      for (lane = 0; lane < BEATS; lane = lane + 1) begin
        if (beat_index_reg == lane[BEAT_INDEX_W-1:0]) lane_reg[lane] <= beat_data_reg;
      end
      if (beat_index_reg < LAST_BEAT_INDEX) crc_reg <= crc_after_beat;
      user_seen_reg <= (first_beat ? 1'b0 : user_seen_reg) | beat_user_reg;
      keep_bad_reg  <= (first_beat ? 1'b0 : keep_bad_reg) | !beat_keep_full_reg;
      if (first_beat) byte1_present_reg <= beat_keep_byte1_reg;
    end
  end

  // Capture a finished frame, with lanes never received read as zero
  reg frame_valid_reg;
  reg [`BW_REC_BYTES*BYTE_W-1:0] frame_record_reg;
  reg [31:0] frame_crc_reg;
  reg frame_user_reg;
  reg frame_length_bad_reg;
  reg frame_byte1_present_reg;
  reg [63:0] frame_stamp_reg;

  wire frame_end = beat_valid_reg && beat_last_reg;
  reg [`BW_REC_BYTES*BYTE_W-1:0] frame_record_next;

  always @* begin
    for (lane = 0; lane < BEATS; lane = lane + 1) begin
      if (lane[BEAT_INDEX_W-1:0] < beat_index_reg) begin
        frame_record_next[lane*BEAT_W+:BEAT_W] = lane_reg[lane];
      end else if (lane[BEAT_INDEX_W-1:0] == beat_index_reg) begin
        frame_record_next[lane*BEAT_W+:BEAT_W] = beat_data_reg;
      end else begin
        frame_record_next[lane*BEAT_W+:BEAT_W] = {BEAT_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_valid_reg <= 1'b0;
    end else begin
      frame_valid_reg <= frame_end;
    end
  end

  always @(posedge clk) begin
    if (frame_end) begin
      frame_record_reg <= frame_record_next;
      frame_crc_reg <= crc_reg;
      frame_user_reg <= (first_beat ? 1'b0 : user_seen_reg) | beat_user_reg;
      frame_length_bad_reg <= (beat_index_reg != LAST_BEAT_INDEX) ||
          !beat_keep_full_reg || (!first_beat && keep_bad_reg);
      frame_byte1_present_reg <= first_beat ? beat_keep_byte1_reg : byte1_present_reg;
      frame_stamp_reg <= beat_time_reg;
    end
  end

  // Split the record into its fields
  wire [7:0] rec_kind = frame_record_reg[`BW_REC_KIND];
  wire [7:0] rec_session = frame_record_reg[`BW_REC_SESSION];
  wire [7:0] rec_side = frame_record_reg[`BW_REC_SIDE];
  wire [7:0] rec_otype = frame_record_reg[`BW_REC_OTYPE];
  wire [15:0] rec_instr = frame_record_reg[`BW_REC_INSTR];
  wire [7:0] rec_class = frame_record_reg[`BW_REC_CLASS];
  wire [`BW_SEQ_W-1:0] rec_seq = frame_record_reg[`BW_REC_SEQ];
  wire [`BW_QTY_W-1:0] rec_qty = frame_record_reg[`BW_REC_QTY];
  wire [`BW_QTY_W-1:0] rec_disp = frame_record_reg[`BW_REC_DISP];
  wire [31:0] rec_crc = frame_record_reg[`BW_REC_CRC];

  // Finish the CRC over bytes 56 to 59
  wire [31:0] crc_tail;
  bw_crc32_step #(
      .BYTES(4)
  ) u_crc_tail (
      .crc_in (frame_crc_reg),
      .data   (frame_record_reg[CRC_TAIL_BYTE*BYTE_W+:CRC_TAIL_W]),
      .crc_out(crc_tail)
  );

  wire crc_bad = ((crc_tail ^ CRC_FINAL_XOR) != rec_crc);
  wire session_range_bad = (rec_session >= SESSION_LIMIT);
  wire kind_add_modify = (rec_kind == KIND_ADD_RAW) || (rec_kind == KIND_MODIFY_RAW);
  wire kind_resync = (rec_kind == KIND_RESYNC_RAW);
  wire kind_bad = (rec_kind < KIND_ADD_RAW) || (rec_kind > KIND_RESYNC_RAW);
  wire reserved_bad = (frame_record_reg[`BW_REC_RSVD7] != 0) ||
      (frame_record_reg[`BW_REC_RSVD1] != 0) || (frame_record_reg[`BW_REC_RSVD2] != 0);

  // Check byte 6, the class of an add or modify and reserved in every other kind
  wire class_bad = kind_add_modify ? ((rec_class > CLASS_MAX) ||
      ((rec_class == CLASS_IO_RAW) && (rec_otype != OTYPE_LIMIT_RAW))) : (rec_class != 8'd0);
  wire field_bad = reserved_bad || class_bad || (kind_add_modify && ((rec_side > FLAG_MAX) ||
      (rec_otype > FLAG_MAX)));
  wire instr_bad = !kind_resync && (rec_instr >= INSTR_LIMIT);
  wire quantity_bad = kind_add_modify && ((rec_qty == {`BW_QTY_W{1'b0}}) ||
      (rec_qty > cfg_max_quantity) || (rec_disp > rec_qty));

  // Rank the framing checks, codes 1 to 5
  reg [`BW_REASON_W-1:0] framing_reason;
  always @* begin
    if (frame_user_reg) framing_reason = `BW_RSN_MAC_ERROR;
    else if (frame_length_bad_reg) framing_reason = `BW_RSN_FRAME_LENGTH;
    else if (crc_bad) framing_reason = `BW_RSN_CRC;
    else if (session_range_bad) framing_reason = `BW_RSN_SESSION_RANGE;
    else if (kind_bad) framing_reason = `BW_RSN_KIND;
    else framing_reason = `BW_RSN_NONE;
  end

  // Rank the field checks, codes 9 to 11
  reg [`BW_REASON_W-1:0] field_reason;
  always @* begin
    if (field_bad) field_reason = `BW_RSN_FIELD;
    else if (instr_bad) field_reason = `BW_RSN_INSTR_RANGE;
    else if (quantity_bad) field_reason = `BW_RSN_QUANTITY;
    else field_reason = `BW_RSN_NONE;
  end

  reg [`BW_KIND_W-1:0] kind_decoded;
  always @* begin
    case (rec_kind)
      KIND_ADD_RAW: kind_decoded = `BW_KIND_ADD;
      KIND_CANCEL_RAW: kind_decoded = `BW_KIND_CANCEL;
      KIND_MODIFY_RAW: kind_decoded = `BW_KIND_MODIFY;
      KIND_RESYNC_RAW: kind_decoded = `BW_KIND_RESYNC;
      default: kind_decoded = `BW_KIND_NONE;
    endcase
  end

  // Session table
  reg [`BW_SEQ_W-1:0] expected_reg[0:SESSIONS-1];
  reg [SESSIONS-1:0] quarantined_reg;
  reg quarantine_set_reg;

  reg session_write;
  reg [`BW_SEQ_W-1:0] session_write_expected;
  reg session_write_quarantined;

  // Read the session entry. Frames that reach the sequence check are at least
  // eight cycles apart, so this read never needs a forward from the write below.
  reg check_valid_reg;
  reg [`BW_REASON_W-1:0] check_framing_reason_reg;
  reg [`BW_REASON_W-1:0] check_field_reason_reg;
  reg check_resync_reg;
  reg [`BW_SESSION_W-1:0] check_session_reg;
  reg [`BW_SEQ_W-1:0] check_seq_reg;
  reg [`BW_SEQ_W-1:0] check_seq_next_reg;
  reg [`BW_SEQ_W-1:0] check_expected_reg;
  reg check_quarantined_reg;
  reg [`BW_TOK_W-1:0] check_token_reg;

  wire [`BW_SESSION_W-1:0] read_session = rec_session[`BW_SESSION_W-1:0];
  wire [`BW_CHANNEL_W-1:0] reply_channel = (frame_byte1_present_reg && !session_range_bad) ?
      {1'b0, read_session} : `BW_CHAN_MARKET_DATA;

  reg [`BW_TOK_W-1:0] token_fields;
  always @* begin
    token_fields = {`BW_TOK_W{1'b0}};
    token_fields[`BW_TOK_KIND] = kind_decoded;
    token_fields[`BW_TOK_CHANNEL] = reply_channel;
    token_fields[`BW_TOK_SESSION] = read_session;
    token_fields[`BW_TOK_SEQ] = rec_seq;
    token_fields[`BW_TOK_INSTR] = rec_instr[`BW_INSTR_W-1:0];
    token_fields[`BW_TOK_SIDE] = rec_side[0];
    token_fields[`BW_TOK_OTYPE] = rec_otype[0];
    token_fields[`BW_TOK_COID] = frame_record_reg[`BW_REC_COID];
    token_fields[`BW_TOK_PRICE] = frame_record_reg[`BW_REC_PRICE];
    token_fields[`BW_TOK_QTY] = rec_qty;
    token_fields[`BW_TOK_DISP] = rec_disp;
    token_fields[`BW_TOK_STAMP] = frame_stamp_reg;
    token_fields[`BW_TOK_INSTR_RAW] = rec_instr;
    token_fields[`BW_TOK_KIND_RAW] = rec_kind;
    token_fields[`BW_TOK_SIDE_RAW] = rec_side[0];
    token_fields[`BW_TOK_OTYPE_RAW] = rec_otype[0];
    if (kind_add_modify && !field_bad) token_fields[`BW_TOK_CLASS] = rec_class[`BW_CLASS_W-1:0];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      check_valid_reg <= 1'b0;
    end else begin
      check_valid_reg <= frame_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (frame_valid_reg) begin
      check_framing_reason_reg <= framing_reason;
      check_field_reason_reg <= field_reason;
      check_resync_reg <= kind_resync;
      check_session_reg <= read_session;
      check_seq_reg <= rec_seq;
      check_seq_next_reg <= rec_seq + 1'b1;
      check_expected_reg <= expected_reg[read_session];
      check_quarantined_reg <= quarantined_reg[read_session];
      check_token_reg <= token_fields;
    end
  end

  // Apply the sequence rules, codes 6 to 8
  wire seq_equal = (check_seq_reg == check_expected_reg);
  wire seq_above = (check_seq_reg > check_expected_reg);
  reg [`BW_REASON_W-1:0] check_reason;
  reg gap_found;

  always @* begin
    check_reason = check_framing_reason_reg;
    session_write = 1'b0;
    session_write_expected = check_expected_reg;
    session_write_quarantined = check_quarantined_reg;
    gap_found = 1'b0;
    if (check_valid_reg && (check_framing_reason_reg == `BW_RSN_NONE)) begin
      if (check_resync_reg) begin
        session_write = 1'b1;
        session_write_expected = check_seq_next_reg;
        session_write_quarantined = 1'b0;
        check_reason = check_field_reason_reg;
      end else if (check_quarantined_reg) begin
        check_reason = `BW_RSN_QUARANTINED;
      end else if (seq_above) begin
        session_write = 1'b1;
        session_write_quarantined = 1'b1;
        gap_found = 1'b1;
        check_reason = `BW_RSN_SEQ_GAP;
      end else if (!seq_equal) begin
        check_reason = `BW_RSN_SEQ_REPLAY;
      end else begin
        session_write = 1'b1;
        session_write_expected = check_seq_next_reg;
        check_reason = check_field_reason_reg;
      end
    end
  end

  integer session;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (session = 0; session < SESSIONS; session = session + 1) begin
        expected_reg[session] <= {{(`BW_SEQ_W - 1) {1'b0}}, 1'b1};
      end
      quarantined_reg <= {SESSIONS{1'b0}};
      quarantine_set_reg <= 1'b0;
    end else begin
      if (session_write) begin
        expected_reg[check_session_reg] <= session_write_expected;
        quarantined_reg[check_session_reg] <= session_write_quarantined;
      end
      quarantine_set_reg <= gap_found;
    end
  end

  assign quarantine = quarantined_reg;
  assign quarantine_set = quarantine_set_reg;

  // Complete the token
  reg [`BW_TOK_W-1:0] check_token;
  always @* begin
    check_token = check_token_reg;
    check_token[`BW_TOK_REASON] = check_reason;
  end

  // Output queue, sized so the pipeline above never stalls
  wire out_valid;
  wire [`BW_TOK_W-1:0] out_data;
  wire [STAMP_COUNT_W-1:0] stamp_count;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  wire out_push_ready;
  wire [OUT_COUNT_W-1:0] out_count;
  wire stamp_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign m_tok_valid = out_valid;
  assign m_tok_data  = out_data;
  wire token_sent = m_tok_valid && m_tok_ready;
  wire frame_accepted = beat_accept && s_axis_tlast;

  bw_fifo #(
      .WIDTH  (`BW_TOK_W),
      .DEPTH  (OUT_DEPTH),
      .COUNT_W(OUT_COUNT_W)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(check_valid_reg),
      .s_ready(out_push_ready),
      .s_data (check_token),
      .m_valid(out_valid),
      .m_ready(token_sent),
      .m_data (out_data),
      .count  (out_count)
  );

  // Stamps of frames whose last beat is in and whose token the phase unit has
  // not yet taken. A stamp enters when the last beat is accepted, so a record
  // still inside this unit already holds back its instrument's end.
  bw_fifo #(
      .WIDTH  (`BW_TIME_W),
      .DEPTH  (STAMP_DEPTH),
      .COUNT_W(STAMP_COUNT_W)
  ) u_stamp_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(frame_accepted),
      .s_ready(stamp_push_ready),
      .s_data (time_of_day),
      .m_valid(stamp_front_valid),
      .m_ready(stamp_pop),
      .m_data (stamp_front),
      .count  (stamp_count)
  );

  // Count frames whose last beat is in, wrapping. The register lags the
  // handshake by one cycle, so a last beat accepted in the cycle of a CMD write
  // is not yet counted and its record goes behind the command.
  reg [FRAME_COUNT_W-1:0] frame_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_count_reg <= {FRAME_COUNT_W{1'b0}};
    end else if (frame_accepted) begin
      frame_count_reg <= frame_count_reg + 1'b1;
    end
  end

  assign frame_count = frame_count_reg;

  // Count frames owed downstream, from the accepted tlast to the token handshake
  reg [  OUT_COUNT_W-1:0] owed_reg;
  reg [  OUT_COUNT_W-1:0] owed_next;
  reg [STAMP_COUNT_W-1:0] stamp_count_next;

  always @* begin
    owed_next = owed_reg;
    if (frame_accepted && !token_sent) owed_next = owed_reg + 1'b1;
    if (!frame_accepted && token_sent) owed_next = owed_reg - 1'b1;
    stamp_count_next = stamp_count;
    if (frame_accepted && !(stamp_pop && stamp_front_valid)) stamp_count_next = stamp_count + 1'b1;
    if (!frame_accepted && stamp_pop && stamp_front_valid) stamp_count_next = stamp_count - 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_reg  <= {OUT_COUNT_W{1'b0}};
      ready_reg <= 1'b1;
    end else begin
      owed_reg  <= owed_next;
      ready_reg <= (owed_next < OUT_LIMIT) && (stamp_count_next < STAMP_LIMIT);
    end
  end

endmodule
