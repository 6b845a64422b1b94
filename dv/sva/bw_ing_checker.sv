// Ingress checker

`include "bw_defs.vh"

module bw_ing_checker #(
    parameter integer TOK_W = 384,
    parameter integer OUT_DEPTH = 4,
    parameter integer STAMP_DEPTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             enable,
    input logic [     63:0] s_axis_tdata,
    input logic [      7:0] s_axis_tkeep,
    input logic             s_axis_tvalid,
    input logic             s_axis_tready,
    input logic             s_axis_tlast,
    input logic             s_axis_tuser,
    input logic             m_tok_valid,
    input logic             m_tok_ready,
    input logic [TOK_W-1:0] m_tok_data,
    input logic             stamp_front_valid,
    input logic             stamp_pop,
    input logic             out_push,
    input logic             out_push_ready,
    input logic             stamp_push_ready,
    input logic [      5:0] stamp_count,
    input logic [     15:0] quarantine,
    input logic             quarantine_set,
    input logic [     15:0] frame_count
);

  // Count frames in and tokens out
  int unsigned frames_in;
  int unsigned tokens_out;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frames_in  <= 0;
      tokens_out <= 0;
    end else begin
      if (s_axis_tvalid && s_axis_tready && s_axis_tlast) frames_in <= frames_in + 1;
      if (m_tok_valid && m_tok_ready) tokens_out <= tokens_out + 1;
    end
  end

  // Ingress stream rules
  a_axis_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid)
  else $error("ingress tvalid dropped before tready");

  a_axis_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid && !s_axis_tready |=> $stable(
      {s_axis_tdata, s_axis_tkeep, s_axis_tlast, s_axis_tuser}
  ))
  else $error("ingress beat changed before tready");

  a_ready_needs_enable :
  assert property (@(posedge clk) s_axis_tready |-> enable && rst_n)
  else $error("tready high without enable or in reset");

  // Token stream handshake
  a_tok_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tok_valid && !m_tok_ready |=> m_tok_valid && $stable(
      m_tok_data
  ))
  else $error("token changed or dropped before ready");

  a_tok_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_tok_valid |-> !$isunknown(m_tok_data))
  else $error("token carries unknown bits");

  // One token per frame
  a_one_token_per_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tokens_out <= frames_in) && (frames_in - tokens_out <= OUT_DEPTH))
  else $error("tokens %0d against frames %0d", tokens_out, frames_in);

  // Output queue and stamp queue never overflow
  a_out_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_push_ready)
  else $error("output queue overflow");

  a_stamp_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && s_axis_tready && s_axis_tlast |-> stamp_push_ready)
  else $error("frame accepted with the stamp queue full");

  a_stamp_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(stamp_count) <= STAMP_DEPTH && int'(stamp_count) >= frames_in - tokens_out)
  else
    $error(
        "stamp queue holds %0d stamps for %0d frames not yet sent",
        stamp_count,
        frames_in - tokens_out
    );

  a_stamp_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) stamp_pop |-> stamp_front_valid)
  else $error("stamp popped while empty");

  // Frame count, wrapping at 16 bits
  a_frame_count :
  assert property (@(posedge clk) disable iff (!rst_n) frame_count == frames_in[15:0])
  else $error("frame count %0d, frames in %0d", frame_count, frames_in[15:0]);

  // The order class travels only with an add or modify, and never as an IO market order
  wire [`BW_CLASS_W-1:0] tok_class = m_tok_data[`BW_TOK_CLASS];
  wire [ `BW_KIND_W-1:0] tok_kind = m_tok_data[`BW_TOK_KIND];

  a_class_add_modify :
  assert property (@(posedge clk) disable iff (!rst_n) m_tok_valid && tok_class != `BW_CLASS_REGULAR |->
      (tok_kind == `BW_KIND_ADD || tok_kind == `BW_KIND_MODIFY))
  else $error("class %0d in a token of kind %0d", tok_class, tok_kind);

  a_io_limit :
  assert property (@(posedge clk) disable iff (!rst_n) m_tok_valid && tok_class == `BW_CLASS_IO |->
      m_tok_data[`BW_TOK_OTYPE] == `BW_OTYPE_LIMIT)
  else $error("IO class in a market token");

  a_class_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_tok_valid |-> tok_class <= `BW_CLASS_IO)
  else $error("class %0d out of range", tok_class);

  // Quarantine flags
  a_quarantine_set :
  assert property (@(posedge clk) disable iff (!rst_n) quarantine_set |-> (quarantine != 16'd0))
  else $error("quarantine pulse with no session quarantined");

endmodule

bind bw_ing bw_ing_checker #(
    .TOK_W(`BW_TOK_W)
) u_bw_ing_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .enable           (enable),
    .s_axis_tdata     (s_axis_tdata),
    .s_axis_tkeep     (s_axis_tkeep),
    .s_axis_tvalid    (s_axis_tvalid),
    .s_axis_tready    (s_axis_tready),
    .s_axis_tlast     (s_axis_tlast),
    .s_axis_tuser     (s_axis_tuser),
    .m_tok_valid      (m_tok_valid),
    .m_tok_ready      (m_tok_ready),
    .m_tok_data       (m_tok_data),
    .stamp_front_valid(stamp_front_valid),
    .stamp_pop        (stamp_pop),
    .out_push         (check_valid_reg),
    .out_push_ready   (out_push_ready),
    .stamp_push_ready (stamp_push_ready),
    .stamp_count      (stamp_count),
    .quarantine       (quarantine),
    .quarantine_set   (quarantine_set),
    .frame_count      (frame_count)
);
