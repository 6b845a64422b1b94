// Phase control random end draw

`include "bw_defs.vh"

module bw_ctl_draw #(
    parameter integer NUM_INSTRUMENTS = 128
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  start_valid,
    input  wire [               `BW_INSTR_W-1:0] start_instr,
    input  wire [              `BW_WINDOW_W-1:0] start_window,
    input  wire [                `BW_LFSR_W-1:0] start_lfsr,
    input  wire [NUM_INSTRUMENTS*`BW_TIME_W-1:0] end_flat,
    output wire                                  end_we,
    output wire [               `BW_INSTR_W-1:0] end_instr,
    output wire [                `BW_TIME_W-1:0] end_value,
    output wire                                  done_valid,
    input  wire                                  done_ready,
    output wire [               `BW_INSTR_W-1:0] done_instr
);

  localparam integer PRODUCT_W = `BW_WINDOW_W + `BW_LFSR_W;
  localparam integer HALF_W = `BW_TIME_W / 2;
  localparam integer OFFSET_HI_W = `BW_WINDOW_W - HALF_W;
  localparam integer IDX_W = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1;
  localparam integer COUNT_W = IDX_W + 1;

  // Multiply the window by the LFSR at full width
  wire                   product_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The low half of the product falls below the shift
  wire [  PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`BW_INSTR_W-1:0] product_instr;

  bw_mul_pipe #(
      .A_W  (`BW_WINDOW_W),
      .B_W  (`BW_LFSR_W),
      .P_W  (PRODUCT_W),
      .TAG_W(`BW_INSTR_W)
  ) u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (start_valid),
      .s_a      (start_window),
      .s_b      (start_lfsr),
      .s_tag    (start_instr),
      .m_valid  (product_valid),
      .m_product(product),
      .m_tag    (product_instr)
  );

  // Add the offset to the scheduled end, low half first. Nothing else writes the end of an
  // instrument whose draw is pending, so the end is read here rather than at the start.
  /* verilator lint_off UNUSEDSIGNAL */
  // A smaller build reads only the low instrument bits
  wire [ `BW_INSTR_W-1:0] product_index_full = product_instr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       IDX_W-1:0] product_index = product_index_full[IDX_W-1:0];
  wire [  `BW_TIME_W-1:0] scheduled_end = end_flat[product_index*`BW_TIME_W+:`BW_TIME_W];
  wire [`BW_WINDOW_W-1:0] offset = product[PRODUCT_W-1:`BW_LFSR_W];
  wire [        HALF_W:0] sum_lo = {1'b0, scheduled_end[HALF_W-1:0]} + {1'b0, offset[HALF_W-1:0]};

  reg                     add_valid_reg;
  reg  [ `BW_INSTR_W-1:0] add_instr_reg;
  reg  [        HALF_W:0] add_lo_reg;
  reg  [      HALF_W-1:0] add_end_hi_reg;
  reg  [ OFFSET_HI_W-1:0] add_offset_hi_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      add_valid_reg <= 1'b0;
    end else begin
      add_valid_reg <= product_valid;
    end
  end

  always @(posedge clk) begin
    add_instr_reg     <= product_instr;
    add_lo_reg        <= sum_lo;
    add_end_hi_reg    <= scheduled_end[`BW_TIME_W-1:HALF_W];
    add_offset_hi_reg <= offset[`BW_WINDOW_W-1:HALF_W];
  end

  assign end_we = add_valid_reg;
  assign end_instr = add_instr_reg;
  assign end_value = {
    add_end_hi_reg + {{(HALF_W - OFFSET_HI_W) {1'b0}}, add_offset_hi_reg} +
        {{(HALF_W - 1) {1'b0}}, add_lo_reg[HALF_W]},
    add_lo_reg[HALF_W-1:0]
  };

  // Queue finished draws for the phase machine. Each instrument has at most one draw pending,
  // so the queue never fills.
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  wire               done_push_ready;
  wire [COUNT_W-1:0] done_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bw_fifo #(
      .WIDTH  (`BW_INSTR_W),
      .DEPTH  (NUM_INSTRUMENTS),
      .COUNT_W(COUNT_W)
  ) u_done (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(add_valid_reg),
      .s_ready(done_push_ready),
      .s_data (add_instr_reg),
      .m_valid(done_valid),
      .m_ready(done_ready),
      .m_data (done_instr),
      .count  (done_count)
  );

endmodule
