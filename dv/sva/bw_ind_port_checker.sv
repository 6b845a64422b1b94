// Order store port share checker

module bw_ind_port_checker #(
    parameter integer COUNT_W = 2,
    parameter integer DEPTH   = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               s_alc_req_valid,
    input logic               s_alc_req_ready,
    input logic               s_alc_rsp_valid,
    input logic               s_unx_req_valid,
    input logic               s_unx_req_ready,
    input logic               s_unx_rsp_valid,
    input logic               m_req_valid,
    input logic               m_req_ready,
    input logic               m_rsp_valid,
    input logic [COUNT_W-1:0] tag_count
);

  // Answers only for reads in flight
  a_rsp_has_tag :
  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_valid |-> tag_count != '0)
  else $error("order store answer with no read in flight");

  a_tag_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tag_count <= DEPTH)
  else $error("more reads in flight than tags");

  // Each answer goes to exactly one requester
  a_rsp_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rsp_valid |-> (s_alc_rsp_valid ^ s_unx_rsp_valid))
  else $error("order store answer not routed to exactly one requester");

  a_rsp_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_alc_rsp_valid || s_unx_rsp_valid) |-> m_rsp_valid)
  else $error("requester answered with no order store answer");

  // Allocation first, and a request is taken only when the port takes it
  a_alc_first :
  assert property (@(posedge clk) disable iff (!rst_n) s_alc_req_valid |-> !s_unx_req_ready)
  else $error("price read taken while allocation asks");

  a_take_fires :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((s_alc_req_valid && s_alc_req_ready) || (s_unx_req_valid && s_unx_req_ready)) |->
      (m_req_valid && m_req_ready))
  else $error("request taken without a port read");

  a_fire_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_req_valid && m_req_ready) |->
      ((s_alc_req_valid && s_alc_req_ready) || (s_unx_req_valid && s_unx_req_ready)))
  else $error("port read with no request taken");

endmodule

bind bw_ind_port bw_ind_port_checker #(
    .COUNT_W(COUNT_W),
    .DEPTH  (DEPTH)
) u_bw_ind_port_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_alc_req_valid(s_alc_req_valid),
    .s_alc_req_ready(s_alc_req_ready),
    .s_alc_rsp_valid(s_alc_rsp_valid),
    .s_unx_req_valid(s_unx_req_valid),
    .s_unx_req_ready(s_unx_req_ready),
    .s_unx_rsp_valid(s_unx_rsp_valid),
    .m_req_valid    (m_req_valid),
    .m_req_ready    (m_req_ready),
    .m_rsp_valid    (m_rsp_valid),
    .tag_count      (tag_count)
);
