// Multiplier testbench top

module tb_bw_mul_pipe #(
    // Widths of the three instances in the design
    parameter integer FWD_A_W    = 40,
    parameter integer FWD_B_W    = 41,
    parameter integer FWD_P_W    = FWD_A_W + FWD_B_W,
    parameter integer BACK_A_W   = FWD_P_W - 40,
    parameter integer BACK_B_W   = 32,
    parameter integer BACK_P_W   = BACK_A_W + BACK_B_W,
    parameter integer DRAW_A_W   = 40,
    parameter integer DRAW_B_W   = 32,
    parameter integer DRAW_P_W   = DRAW_A_W + DRAW_B_W,
    parameter integer DRAW_TAG_W = 7
) (
    input  wire                  clk,
    input  wire                  rst_n,
    // Price conversion, forward
    input  wire                  fwd_s_valid,
    input  wire [   FWD_A_W-1:0] fwd_s_a,
    input  wire [   FWD_B_W-1:0] fwd_s_b,
    input  wire                  fwd_s_tag,
    output wire                  fwd_m_valid,
    output wire [   FWD_P_W-1:0] fwd_m_product,
    output wire                  fwd_m_tag,
    // Price conversion, back
    input  wire                  back_s_valid,
    input  wire [  BACK_A_W-1:0] back_s_a,
    input  wire [  BACK_B_W-1:0] back_s_b,
    input  wire                  back_s_tag,
    output wire                  back_m_valid,
    output wire [  BACK_P_W-1:0] back_m_product,
    output wire                  back_m_tag,
    // Random end draw
    input  wire                  draw_s_valid,
    input  wire [  DRAW_A_W-1:0] draw_s_a,
    input  wire [  DRAW_B_W-1:0] draw_s_b,
    input  wire [DRAW_TAG_W-1:0] draw_s_tag,
    output wire                  draw_m_valid,
    output wire [  DRAW_P_W-1:0] draw_m_product,
    output wire [DRAW_TAG_W-1:0] draw_m_tag
);

  bw_mul_pipe #(
      .A_W  (FWD_A_W),
      .B_W  (FWD_B_W),
      .P_W  (FWD_P_W),
      .TAG_W(1)
  ) u_fwd (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (fwd_s_valid),
      .s_a      (fwd_s_a),
      .s_b      (fwd_s_b),
      .s_tag    (fwd_s_tag),
      .m_valid  (fwd_m_valid),
      .m_product(fwd_m_product),
      .m_tag    (fwd_m_tag)
  );

  bw_mul_pipe #(
      .A_W  (BACK_A_W),
      .B_W  (BACK_B_W),
      .P_W  (BACK_P_W),
      .TAG_W(1)
  ) u_back (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (back_s_valid),
      .s_a      (back_s_a),
      .s_b      (back_s_b),
      .s_tag    (back_s_tag),
      .m_valid  (back_m_valid),
      .m_product(back_m_product),
      .m_tag    (back_m_tag)
  );

  bw_mul_pipe #(
      .A_W  (DRAW_A_W),
      .B_W  (DRAW_B_W),
      .P_W  (DRAW_P_W),
      .TAG_W(DRAW_TAG_W)
  ) u_draw (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (draw_s_valid),
      .s_a      (draw_s_a),
      .s_b      (draw_s_b),
      .s_tag    (draw_s_tag),
      .m_valid  (draw_m_valid),
      .m_product(draw_m_product),
      .m_tag    (draw_m_tag)
  );

endmodule
