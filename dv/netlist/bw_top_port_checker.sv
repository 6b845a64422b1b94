// Port protocol checks of the netlist

module bw_top_port_checker (
    input logic         clk,
    input logic         rst_n,
    input logic [127:0] m_axis_tdata,
    input logic [ 15:0] m_axis_tkeep,
    input logic         m_axis_tvalid,
    input logic         m_axis_tready,
    input logic         m_axis_tlast,
    input logic         s_apb_psel,
    input logic         s_apb_penable,
    input logic         s_apb_pwrite,
    input logic [ 11:0] s_apb_paddr,
    input logic [ 31:0] s_apb_pwdata,
    input logic [  3:0] s_apb_pstrb,
    input logic         s_apb_pready,
    input logic [ 31:0] s_apb_prdata,
    input logic         s_apb_pslverr
);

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

  // Check the APB slave
  bw_apb_checker #(
      .ADDR_W  (12),
      .DATA_W  (32),
      .MAX_WAIT(32)
  ) u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (s_apb_psel),
      .penable(s_apb_penable),
      .pwrite (s_apb_pwrite),
      .paddr  (s_apb_paddr),
      .pwdata (s_apb_pwdata),
      .pstrb  (s_apb_pstrb),
      .pready (s_apb_pready),
      .prdata (s_apb_prdata),
      .pslverr(s_apb_pslverr)
  );

endmodule

bind bw_top bw_top_port_checker u_port_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tkeep (m_axis_tkeep),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_pwdata (s_apb_pwdata),
    .s_apb_pstrb  (s_apb_pstrb),
    .s_apb_pready (s_apb_pready),
    .s_apb_prdata (s_apb_prdata),
    .s_apb_pslverr(s_apb_pslverr)
);
