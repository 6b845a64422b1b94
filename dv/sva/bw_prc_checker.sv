// Price unit checker

`include "bw_defs.vh"

module bw_prc_checker #(
    parameter integer TOK_W = 384,
    parameter integer MAX_INSIDE = 16
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_tok_valid,
    input logic             s_tok_ready,
    input logic [TOK_W-1:0] s_tok_data,
    input logic             s_cmd_valid,
    input logic             s_cmd_ready,
    input logic [      6:0] s_cmd_instrument,
    input logic [      1:0] s_cmd_code,
    input logic [     15:0] s_cmd_frames,
    input logic [     15:0] records_taken,
    input logic             m_tok_valid,
    input logic             m_tok_ready,
    input logic [TOK_W-1:0] m_tok_data,
    input logic             take,
    input logic [      4:0] inside_count,
    input logic             tok_push_ready,
    input logic             res_push,
    input logic             res_push_ready,
    input logic [      4:0] tok_count,
    input logic [      4:0] res_count,
    input logic             conv_out_valid,
    input logic             band_valid,
    input logic             back_tick,
    input logic             back_lot,
    input logic             back_disp,
    input logic             fwd_out_valid,
    input logic             fwd_out_lot,
    input logic             back_out_valid,
    input logic             back_out_lot
);

  // A count that trails the records taken by up to half the range has been passed
  logic [15:0] records_ahead;
  logic records_past_count;
  assign records_ahead = s_cmd_frames - records_taken;
  assign records_past_count = records_ahead[15];

  // Count items in and tokens out
  int unsigned items_in;
  int unsigned tokens_out;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      items_in   <= 0;
      tokens_out <= 0;
    end else begin
      if (take) items_in <= items_in + 1;
      if (m_tok_valid && m_tok_ready) tokens_out <= tokens_out + 1;
    end
  end

  // Input handshakes
  a_tok_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_tok_valid && !s_tok_ready |=> s_tok_valid && $stable(
      s_tok_data
  ))
  else $error("record token changed or dropped before ready");

  a_cmd_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_cmd_valid && !s_cmd_ready |=> s_cmd_valid && $stable(
      {s_cmd_instrument, s_cmd_code, s_cmd_frames}
  ))
  else $error("command changed or dropped before ready");

  a_no_ready_in_reset :
  assert property (@(posedge clk) (s_tok_ready || s_cmd_ready) |-> rst_n)
  else $error("input ready during reset");

  a_one_item_per_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s_tok_valid && s_tok_ready && s_cmd_valid && s_cmd_ready))
  else $error("record and command taken in one cycle");

  // Merge a command exactly at its frame count
  a_cmd_at_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_cmd_valid && s_cmd_ready |-> records_taken == s_cmd_frames)
  else $error("command merged after %0d records, its count is %0d", records_taken, s_cmd_frames);

  a_record_before_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_tok_valid && s_tok_ready && s_cmd_valid |-> records_taken != s_cmd_frames)
  else $error("record taken past a waiting command's count %0d", s_cmd_frames);

  a_count_not_passed :
  assert property (@(posedge clk) disable iff (!rst_n) s_cmd_valid |-> !records_past_count)
  else
    $error("records taken %0d passed a waiting command's count %0d", records_taken, s_cmd_frames);

  // Output handshake
  a_tok_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tok_valid && !m_tok_ready |=> m_tok_valid && $stable(
      m_tok_data
  ))
  else $error("output token changed or dropped before ready");

  // A limit add or modify that passes leaves placed against the band, never as a market
  // order, so the IO placement check downstream can read its place
  wire out_record = m_tok_valid && !m_tok_data[`BW_TOK_IS_CMD] &&
      m_tok_data[`BW_TOK_REASON] == `BW_RSN_NONE &&
      (m_tok_data[`BW_TOK_KIND] == `BW_KIND_ADD || m_tok_data[`BW_TOK_KIND] == `BW_KIND_MODIFY);

  a_limit_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_record && m_tok_data[`BW_TOK_OTYPE] == `BW_OTYPE_LIMIT |->
      m_tok_data[`BW_TOK_PLACE] != `BW_PLACE_MARKET)
  else $error("limit order placed as a market order");

  a_off_band_tick :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_record && m_tok_data[`BW_TOK_PLACE] != `BW_PLACE_IN_BAND |-> m_tok_data[`BW_TOK_TICK] == 0)
  else $error("band index on an order placed off the band");

  // Rate and occupancy
  a_take_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) take |=> !take ##1 !take)
  else $error("items taken less than three cycles apart");

  a_inside_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(inside_count) <= MAX_INSIDE) && (int'(inside_count) == items_in - tokens_out))
  else $error("items inside %0d, counted %0d", inside_count, items_in - tokens_out);

  a_tok_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> tok_push_ready)
  else $error("token queue overflow");

  a_res_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) res_push |-> res_push_ready)
  else $error("result queue overflow");

  a_result_behind_token :
  assert property (@(posedge clk) disable iff (!rst_n) res_count <= tok_count)
  else $error("result without its token");

  // Conversion results arrive exactly at the band stage
  a_convert_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) conv_out_valid == band_valid)
  else $error("conversion result misaligned with the band stage");

  // Multiplier outputs arrive exactly where the back stage expects them
  a_fwd_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fwd_out_valid == (back_tick || back_lot || back_disp)) &&
      (!fwd_out_valid || (fwd_out_lot == (back_lot || back_disp))))
  else $error("forward product misaligned");

  a_back_sparse :
  assert property (@(posedge clk) disable iff (!rst_n)
      back_out_valid && !back_out_lot |=> !back_out_valid || back_out_lot)
  else $error("two tick products in consecutive cycles");

endmodule

bind bw_prc bw_prc_checker #(
    .TOK_W(`BW_TOK_W)
) u_bw_prc_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_tok_valid     (s_tok_valid),
    .s_tok_ready     (s_tok_ready),
    .s_tok_data      (s_tok_data),
    .s_cmd_valid     (s_cmd_valid),
    .s_cmd_ready     (s_cmd_ready),
    .s_cmd_instrument(s_cmd_instrument),
    .s_cmd_code      (s_cmd_code),
    .s_cmd_frames    (s_cmd_frames),
    .records_taken   (records_taken_reg),
    .m_tok_valid     (m_tok_valid),
    .m_tok_ready     (m_tok_ready),
    .m_tok_data      (m_tok_data),
    .take            (take),
    .inside_count    (inside_reg),
    .tok_push_ready  (tok_fifo_ready),
    .res_push        (valid_reg[LAST_STAGE]),
    .res_push_ready  (res_fifo_ready),
    .tok_count       (tok_fifo_count),
    .res_count       (res_fifo_count),
    .conv_out_valid  (conv_valid),
    .band_valid      (valid_reg[ST_BAND]),
    .back_tick       (u_convert.back_tick),
    .back_lot        (u_convert.back_lot),
    .back_disp       (u_convert.back_disp),
    .fwd_out_valid   (u_convert.fwd_out_valid),
    .fwd_out_lot     (u_convert.fwd_out_lot),
    .back_out_valid  (u_convert.back_out_valid),
    .back_out_lot    (u_convert.back_out_lot)
);
