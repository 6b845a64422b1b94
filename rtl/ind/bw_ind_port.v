// Order store walker port share

`include "bw_defs.vh"

module bw_ind_port (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    s_alc_req_valid,
    output wire                    s_alc_req_ready,
    input  wire [`BW_HANDLE_W-1:0] s_alc_req_handle,
    output wire                    s_alc_rsp_valid,
    input  wire                    s_unx_req_valid,
    output wire                    s_unx_req_ready,
    input  wire [`BW_HANDLE_W-1:0] s_unx_req_handle,
    output wire                    s_unx_rsp_valid,
    output wire                    m_req_valid,
    input  wire                    m_req_ready,
    output wire [`BW_HANDLE_W-1:0] m_req_handle,
    input  wire                    m_rsp_valid
);

  localparam integer DEPTH = 2;
  localparam integer COUNT_W = 2;

  wire tag_ready;
  wire tag_valid;
  wire tag_unx;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker
  wire [COUNT_W-1:0] tag_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Allocation keeps the port; a price read takes a cycle allocation leaves free
  wire alc_turn = s_alc_req_valid;
  wire fire = m_req_valid && m_req_ready;

  // Remember who asked, since answers come back in order
  bw_fifo #(
      .WIDTH  (1),
      .DEPTH  (DEPTH),
      .COUNT_W(COUNT_W)
  ) u_tags (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fire),
      .s_ready(tag_ready),
      .s_data (!alc_turn),
      .m_valid(tag_valid),
      .m_ready(m_rsp_valid),
      .m_data (tag_unx),
      .count  (tag_count)
  );

  assign m_req_valid     = tag_ready && (s_alc_req_valid || s_unx_req_valid);
  assign m_req_handle    = alc_turn ? s_alc_req_handle : s_unx_req_handle;
  assign s_alc_req_ready = tag_ready && m_req_ready;
  assign s_unx_req_ready = tag_ready && m_req_ready && !alc_turn;
  assign s_alc_rsp_valid = m_rsp_valid && tag_valid && !tag_unx;
  assign s_unx_rsp_valid = m_rsp_valid && tag_valid && tag_unx;

endmodule
