// Scan extra volume of IO orders

`include "bw_defs.vh"

module bw_unx_extra (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 in_valid,
    input  wire                 in_enable,
    input  wire [`BW_SUM_W-1:0] in_volume,
    input  wire [`BW_SUM_W-1:0] in_abs_surplus,
    input  wire                 in_buy_surplus,
    input  wire                 in_sell_surplus,
    input  wire [`BW_SUM_W-1:0] in_extra,
    input  wire                 in_covered,
    input  wire [`BW_SUM_W/2:0] in_volume_lo,
    input  wire [`BW_SUM_W/2:0] in_abs_lo,
    output wire                 out_valid,
    output wire [`BW_SUM_W-1:0] out_extra,
    output wire [`BW_SUM_W-1:0] out_volume,
    output wire [`BW_SUM_W-1:0] out_abs_surplus,
    output wire                 out_sell_surplus,
    output wire                 out_io_side
);

  localparam integer SUM_W = `BW_SUM_W;
  localparam integer HALF = SUM_W / 2;

  reg valid_reg;
  reg [SUM_W-1:0] extra_reg;
  reg [SUM_W-1:0] volume_reg;
  reg [SUM_W-1:0] abs_reg;
  reg sell_reg;
  reg io_side_reg;

  // Finish the high halves; the low halves and their carry and borrow come with the candidate
  wire [ HALF-1:0] volume_hi =
      in_volume[SUM_W-1:HALF] + in_extra[SUM_W-1:HALF] + {{(HALF - 1) {1'b0}}, in_volume_lo[HALF]};
  wire [ HALF-1:0] abs_hi =
      in_abs_surplus[SUM_W-1:HALF] - in_extra[SUM_W-1:HALF] - {{(HALF - 1) {1'b0}}, in_abs_lo[HALF]};

  always @(posedge clk) begin
    if (!rst_n) valid_reg <= 1'b0;
    else valid_reg <= in_valid;
  end

  // Take the extra volume only where the regular orders trade inside the band
  always @(posedge clk) begin
    extra_reg   <= in_enable ? in_extra : {SUM_W{1'b0}};
    volume_reg  <= in_enable ? {volume_hi, in_volume_lo[HALF-1:0]} : in_volume;
    abs_reg     <= in_enable ? {abs_hi, in_abs_lo[HALF-1:0]} : in_abs_surplus;
    // The surplus is used up exactly when the IO side covers it
    sell_reg    <= in_sell_surplus && !(in_enable && in_covered);
    io_side_reg <= in_buy_surplus ? `BW_SIDE_SELL : `BW_SIDE_BUY;
  end

  assign out_valid        = valid_reg;
  assign out_extra        = extra_reg;
  assign out_volume       = volume_reg;
  assign out_abs_surplus  = abs_reg;
  assign out_sell_surplus = sell_reg;
  assign out_io_side      = io_side_reg;

endmodule
