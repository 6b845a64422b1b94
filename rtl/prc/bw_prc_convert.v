// Price-to-tick and lot conversion

`include "bw_defs.vh"

module bw_prc_convert #(
    parameter integer MUL_LATENCY = 6
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  in_valid,
    input  wire                                  in_tick,
    input  wire                                  in_lot,
    input  wire [               `BW_PRICE_W-1:0] in_price,
    input  wire [                 `BW_QTY_W-1:0] in_qty,
    input  wire [                 `BW_QTY_W-1:0] in_disp,
    input  wire [     `BW_TIERS*`BW_PRICE_W-1:0] in_lower,
    input  wire [ `BW_TIERS*`BW_TICK_SIZE_W-1:0] in_size,
    input  wire [`BW_TIERS*`BW_TICK_RECIP_W-1:0] in_recip,
    input  wire [     `BW_TIERS*`BW_GTICK_W-1:0] in_base,
    input  wire [                           2:0] in_count,
    input  wire [                 `BW_QTY_W-1:0] in_lot_size,
    input  wire [           `BW_LOT_RECIP_W-1:0] in_lot_recip,
    input  wire [               `BW_PRICE_W-1:0] in_max_price,
    output wire                                  out_valid,
    output wire                                  out_range_bad,
    output wire                                  out_on_tick,
    output wire                                  out_lot_ok,
    output wire [               `BW_GTICK_W+1:0] out_gtick,
    output wire [               `BW_GTICK_W+1:0] out_gband
);

  // Widths
  localparam integer TIERS = `BW_TIERS;
  localparam integer TIER_SEL_W = 2;
  localparam integer PRICE_W = `BW_PRICE_W;
  localparam integer HALF_W = PRICE_W / 2;
  localparam integer SIZE_W = `BW_TICK_SIZE_W;
  localparam integer RECIP_W = `BW_TICK_RECIP_W;
  localparam integer BASE_W = `BW_GTICK_W;
  localparam integer QTY_W = `BW_QTY_W;
  localparam integer LOT_RECIP_W = `BW_LOT_RECIP_W;
  localparam integer OFFSET_W = `BW_OFFSET_W;
  localparam integer TICK_SHIFT = `BW_TICK_SHIFT;
  localparam integer LOT_SHIFT = `BW_LOT_SHIFT;

  // Global ticks carry two spare bits so base plus offset never wraps
  localparam integer GT_W = BASE_W + 2;
  localparam integer GT_LO_W = GT_W / 2;
  localparam integer GT_HI_W = GT_W - GT_LO_W;
  localparam [GT_W-1:0] REF_OFFSET = {{(GT_W - `BW_TICK_W) {1'b0}}, `BW_REF_INDEX};

  // Multipliers: forward by reciprocal, then back by tick or lot size
  localparam integer FWD_A_W = OFFSET_W;
  localparam integer FWD_B_W = RECIP_W;
  localparam integer FWD_P_W = FWD_A_W + FWD_B_W;
  localparam integer BACK_A_W = FWD_P_W - TICK_SHIFT;
  localparam integer BACK_B_W = SIZE_W;
  localparam integer BACK_P_W = BACK_A_W + BACK_B_W;
  localparam integer LOT_Q_W = QTY_W + LOT_RECIP_W - LOT_SHIFT;

  // Stages, counted from the cycle the inputs are presented. Each item takes three passes
  // through each multiplier (tick, quantity, displayed quantity), so items come at least
  // three cycles apart.
  localparam integer ST_SELECT = 2;
  localparam integer ST_OFFSET_HI = 3;
  localparam integer ST_TICK_FWD = 4;
  localparam integer ST_LOT_FWD = 5;
  localparam integer ST_DISP_FWD = 6;
  localparam integer ST_TICK_BACK = ST_TICK_FWD + MUL_LATENCY;
  localparam integer ST_LOT_BACK = ST_LOT_FWD + MUL_LATENCY;
  localparam integer ST_DISP_BACK = ST_DISP_FWD + MUL_LATENCY;
  localparam integer ST_GTICK = ST_TICK_BACK + 2;
  localparam integer ST_ON_TICK = ST_TICK_BACK + MUL_LATENCY + 1;
  localparam integer ST_LOT_CHECK = ST_LOT_BACK + MUL_LATENCY;
  localparam integer ST_DISP_CHECK = ST_DISP_BACK + MUL_LATENCY;
  localparam integer ST_OUT = ST_DISP_CHECK + 1;

  // Stage flags
  reg [ST_OUT:1] valid_reg;
  reg [ST_TICK_BACK:1] tick_reg;
  reg [ST_DISP_BACK:1] lot_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {ST_OUT{1'b0}};
      tick_reg  <= {ST_TICK_BACK{1'b0}};
      lot_reg   <= {ST_DISP_BACK{1'b0}};
    end else begin
      valid_reg <= {valid_reg[ST_OUT-1:1], in_valid};
      tick_reg  <= {tick_reg[ST_TICK_BACK-1:1], in_valid && in_tick};
      lot_reg   <= {lot_reg[ST_DISP_BACK-1:1], in_valid && in_lot};
    end
  end

  assign out_valid = valid_reg[ST_OUT];

  // Price and quantity of the item
  reg [PRICE_W-1:0] price_reg[1:ST_OFFSET_HI];
  integer st;
  always @(posedge clk) begin
    price_reg[1] <= in_price;
    for (st = 2; st <= ST_OFFSET_HI; st = st + 1) begin
      price_reg[st] <= price_reg[st-1];
    end
  end

  wire [QTY_W-1:0] qty_lot_fwd;
  wire [QTY_W-1:0] qty_lot_ok;

  bw_prc_delay #(
      .WIDTH (QTY_W),
      .STAGES(ST_LOT_FWD)
  ) u_qty_to_lot_fwd (
      .clk     (clk),
      .in_data (in_qty),
      .out_data(qty_lot_fwd)
  );

  bw_prc_delay #(
      .WIDTH (QTY_W),
      .STAGES(ST_LOT_CHECK - ST_LOT_FWD)
  ) u_qty_to_lot_ok (
      .clk     (clk),
      .in_data (qty_lot_fwd),
      .out_data(qty_lot_ok)
  );

  wire [QTY_W-1:0] disp_fwd;
  wire [QTY_W-1:0] disp_ok;

  bw_prc_delay #(
      .WIDTH (QTY_W),
      .STAGES(ST_DISP_FWD)
  ) u_disp_to_fwd (
      .clk     (clk),
      .in_data (in_disp),
      .out_data(disp_fwd)
  );

  bw_prc_delay #(
      .WIDTH (QTY_W),
      .STAGES(ST_DISP_CHECK - ST_DISP_FWD)
  ) u_disp_to_ok (
      .clk     (clk),
      .in_data (disp_fwd),
      .out_data(disp_ok)
  );

  // Compare the price with each bound in halves
  wire [HALF_W-1:0] price_hi = in_price[PRICE_W-1:HALF_W];
  wire [HALF_W-1:0] price_lo = in_price[HALF_W-1:0];
  reg [TIERS-1:0] lower_hi_gt_reg;
  reg [TIERS-1:0] lower_hi_eq_reg;
  reg [TIERS-1:0] lower_lo_ge_reg;
  reg [TIERS-1:0] tier_enabled_reg;
  reg max_hi_lt_reg;
  reg max_hi_eq_reg;
  reg max_lo_lt_reg;
  reg negative_reg;
  reg [TIERS*PRICE_W-1:0] lower_reg;
  reg [TIERS*SIZE_W-1:0] size_reg;
  reg [TIERS*RECIP_W-1:0] recip_reg;
  reg [TIERS*BASE_W-1:0] base_reg;
  reg [QTY_W-1:0] lot_size_reg;
  reg [LOT_RECIP_W-1:0] lot_recip_reg;

  integer t;
  always @(posedge clk) begin
    for (t = 0; t < TIERS; t = t + 1) begin
      lower_hi_gt_reg[t]  <= $signed(price_hi) > $signed(in_lower[t*PRICE_W+HALF_W+:HALF_W]);
      lower_hi_eq_reg[t]  <= price_hi == in_lower[t*PRICE_W+HALF_W+:HALF_W];
      lower_lo_ge_reg[t]  <= price_lo >= in_lower[t*PRICE_W+:HALF_W];
      tier_enabled_reg[t] <= t < in_count;
    end
    max_hi_lt_reg <= $signed(price_hi) < $signed(in_max_price[PRICE_W-1:HALF_W]);
    max_hi_eq_reg <= price_hi == in_max_price[PRICE_W-1:HALF_W];
    max_lo_lt_reg <= price_lo < in_max_price[HALF_W-1:0];
    negative_reg <= in_price[PRICE_W-1];
    lower_reg <= in_lower;
    size_reg <= in_size;
    recip_reg <= in_recip;
    base_reg <= in_base;
    lot_size_reg <= in_lot_size;
    lot_recip_reg <= in_lot_recip;
  end

  // Pick the highest enabled tier whose lower bound the price reaches
  wire [TIERS-1:0] tier_reached = (lower_hi_gt_reg | (lower_hi_eq_reg & lower_lo_ge_reg)) &
      tier_enabled_reg;
  wire below_max = max_hi_lt_reg || (max_hi_eq_reg && max_lo_lt_reg);
  reg [TIER_SEL_W-1:0] tier_pick;
  always @* begin
    tier_pick = {TIER_SEL_W{1'b0}};
    for (t = 0; t < TIERS; t = t + 1) begin
      if (tier_reached[t]) tier_pick = t[TIER_SEL_W-1:0];
    end
  end

  reg [PRICE_W-1:0] lower_sel_reg;
  reg [SIZE_W-1:0] size_sel_reg;
  reg [RECIP_W-1:0] recip_sel_reg;
  reg [BASE_W-1:0] base_sel_reg;
  reg [QTY_W-1:0] lot_size_sel_reg;
  reg [LOT_RECIP_W-1:0] lot_recip_sel_reg;
  reg range_bad_reg;

  always @(posedge clk) begin
    lower_sel_reg <= lower_reg[tier_pick*PRICE_W+:PRICE_W];
    size_sel_reg <= size_reg[tier_pick*SIZE_W+:SIZE_W];
    recip_sel_reg <= recip_reg[tier_pick*RECIP_W+:RECIP_W];
    base_sel_reg <= base_reg[tier_pick*BASE_W+:BASE_W];
    lot_size_sel_reg <= lot_size_reg;
    lot_recip_sel_reg <= lot_recip_reg;
    range_bad_reg <= negative_reg || !tier_reached[0] || !below_max;
  end

  // Offset from the tier's lower bound, low half first
  reg [HALF_W-1:0] offset_lo_reg;
  reg offset_borrow_reg;
  reg [HALF_W-1:0] lower_hi_reg;
  reg [GT_W-1:0] base_ext_reg;
  reg [GT_W-1:0] base_band_reg;
  reg range_bad_mid_reg;
  wire [HALF_W:0] offset_lo_diff = {1'b0, price_reg[ST_SELECT][HALF_W-1:0]} -
      {1'b0, lower_sel_reg[HALF_W-1:0]};
  wire [GT_W-1:0] base_ext = {{(GT_W - BASE_W) {1'b0}}, base_sel_reg};

  always @(posedge clk) begin
    offset_lo_reg <= offset_lo_diff[HALF_W-1:0];
    offset_borrow_reg <= offset_lo_diff[HALF_W];
    lower_hi_reg <= lower_sel_reg[PRICE_W-1:HALF_W];
    base_ext_reg <= base_ext;
    base_band_reg <= base_ext - REF_OFFSET;
    range_bad_mid_reg <= range_bad_reg;
  end

  // High half of the offset; beyond 2^40 the price is out of range
  wire [HALF_W-1:0] offset_hi = price_reg[ST_OFFSET_HI][PRICE_W-1:HALF_W] - lower_hi_reg -
      {{(HALF_W - 1) {1'b0}}, offset_borrow_reg};
  reg [OFFSET_W-1:0] offset_reg;
  reg range_bad_offset_reg;
  always @(posedge clk) begin
    offset_reg <= {offset_hi[OFFSET_W-HALF_W-1:0], offset_lo_reg};
    range_bad_offset_reg <= range_bad_mid_reg || (offset_hi[HALF_W-1:OFFSET_W-HALF_W] != 0);
  end

  // Carry selected fields down to the stages that use them
  wire [RECIP_W-1:0] recip_fwd;
  wire [SIZE_W-1:0] size_back;
  wire [QTY_W-1:0] lot_size_back;
  wire [LOT_RECIP_W-1:0] lot_recip_fwd;
  wire [GT_W-1:0] base_gtick;
  wire [GT_W-1:0] base_band_gtick;
  wire [OFFSET_W-1:0] offset_on_tick;

  bw_prc_delay #(
      .WIDTH (RECIP_W),
      .STAGES(ST_TICK_FWD - ST_SELECT)
  ) u_recip_delay (
      .clk     (clk),
      .in_data (recip_sel_reg),
      .out_data(recip_fwd)
  );

  bw_prc_delay #(
      .WIDTH (SIZE_W),
      .STAGES(ST_TICK_BACK - ST_SELECT)
  ) u_size_delay (
      .clk     (clk),
      .in_data (size_sel_reg),
      .out_data(size_back)
  );

  bw_prc_delay #(
      .WIDTH (QTY_W),
      .STAGES(ST_LOT_BACK - ST_SELECT)
  ) u_lot_size_delay (
      .clk     (clk),
      .in_data (lot_size_sel_reg),
      .out_data(lot_size_back)
  );

  bw_prc_delay #(
      .WIDTH (LOT_RECIP_W),
      .STAGES(ST_LOT_FWD - ST_SELECT)
  ) u_lot_recip_delay (
      .clk     (clk),
      .in_data (lot_recip_sel_reg),
      .out_data(lot_recip_fwd)
  );

  bw_prc_delay #(
      .WIDTH (2 * GT_W),
      .STAGES(ST_TICK_BACK - ST_OFFSET_HI)
  ) u_base_delay (
      .clk     (clk),
      .in_data ({base_band_reg, base_ext_reg}),
      .out_data({base_band_gtick, base_gtick})
  );

  bw_prc_delay #(
      .WIDTH (OFFSET_W),
      .STAGES(ST_ON_TICK - 1 - ST_TICK_FWD)
  ) u_offset_delay (
      .clk     (clk),
      .in_data (offset_reg),
      .out_data(offset_on_tick)
  );

  bw_prc_delay #(
      .WIDTH (1),
      .STAGES(ST_OUT - ST_TICK_FWD)
  ) u_range_delay (
      .clk     (clk),
      .in_data (range_bad_offset_reg),
      .out_data(out_range_bad)
  );

  // Carry the lot fields one stage further for the displayed quantity
  reg [QTY_W-1:0] lot_size_disp_reg;
  reg [LOT_RECIP_W-1:0] lot_recip_disp_reg;
  always @(posedge clk) begin
    lot_size_disp_reg  <= lot_size_back;
    lot_recip_disp_reg <= lot_recip_fwd;
  end

  // Forward multiplier, shared by the tick and both lot conversions
  wire fwd_tick = tick_reg[ST_TICK_FWD];
  wire fwd_lot = lot_reg[ST_LOT_FWD];
  wire fwd_disp = lot_reg[ST_DISP_FWD];
  reg [FWD_A_W-1:0] fwd_a;
  reg [FWD_B_W-1:0] fwd_b;
  always @* begin
    if (fwd_tick) begin
      fwd_a = offset_reg;
      fwd_b = recip_fwd;
    end else if (fwd_lot) begin
      fwd_a = {{(FWD_A_W - QTY_W) {1'b0}}, qty_lot_fwd};
      fwd_b = {{(FWD_B_W - LOT_RECIP_W) {1'b0}}, lot_recip_fwd};
    end else begin
      fwd_a = {{(FWD_A_W - QTY_W) {1'b0}}, disp_fwd};
      fwd_b = {{(FWD_B_W - LOT_RECIP_W) {1'b0}}, lot_recip_disp_reg};
    end
  end
  /* verilator lint_off UNUSEDSIGNAL */
  // The lowest product bits fall below both shifts
  wire [FWD_P_W-1:0] fwd_product;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  // Multiplier valids and tags are read only by the bound checker
  wire fwd_out_valid;
  wire fwd_out_lot;
  wire back_out_valid;
  wire back_out_lot;
  /* verilator lint_on UNUSEDSIGNAL */

  bw_mul_pipe #(
      .A_W  (FWD_A_W),
      .B_W  (FWD_B_W),
      .P_W  (FWD_P_W),
      .TAG_W(1)
  ) u_mul_fwd (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (fwd_tick || fwd_lot || fwd_disp),
      .s_a      (fwd_a),
      .s_b      (fwd_b),
      .s_tag    (!fwd_tick),
      .m_valid  (fwd_out_valid),
      .m_product(fwd_product),
      .m_tag    (fwd_out_lot)
  );

  wire [BACK_A_W-1:0] tick_quotient = fwd_product[FWD_P_W-1:TICK_SHIFT];
  wire [LOT_Q_W-1:0] lot_quotient = fwd_product[LOT_SHIFT+:LOT_Q_W];
  wire back_tick = tick_reg[ST_TICK_BACK];
  wire back_lot = lot_reg[ST_LOT_BACK];
  wire back_disp = lot_reg[ST_DISP_BACK];
  wire [BACK_P_W-1:0] back_product;

  // Back multiplier, checking the quotient exactly
  bw_mul_pipe #(
      .A_W  (BACK_A_W),
      .B_W  (BACK_B_W),
      .P_W  (BACK_P_W),
      .TAG_W(1)
  ) u_mul_back (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (back_tick || back_lot || back_disp),
      .s_a      (back_tick ? tick_quotient : {{(BACK_A_W - LOT_Q_W) {1'b0}}, lot_quotient}),
      .s_b      (back_tick ? size_back : back_lot ? lot_size_back : lot_size_disp_reg),
      .s_tag    (!back_tick),
      .m_valid  (back_out_valid),
      .m_product(back_product),
      .m_tag    (back_out_lot)
  );

  // Global tick and new band base, base plus quotient, in two halves
  reg [GT_LO_W:0] gtick_lo_reg;
  reg [GT_LO_W:0] gband_lo_reg;
  reg [GT_HI_W-1:0] quotient_hi_reg;
  reg [GT_HI_W-1:0] base_hi_reg;
  reg [GT_HI_W-1:0] base_band_hi_reg;
  wire [GT_W-1:0] quotient_ext = {{(GT_W - BACK_A_W) {1'b0}}, tick_quotient};

  always @(posedge clk) begin
    gtick_lo_reg <= {1'b0, base_gtick[GT_LO_W-1:0]} + {1'b0, quotient_ext[GT_LO_W-1:0]};
    gband_lo_reg <= {1'b0, base_band_gtick[GT_LO_W-1:0]} + {1'b0, quotient_ext[GT_LO_W-1:0]};
    quotient_hi_reg <= quotient_ext[GT_W-1:GT_LO_W];
    base_hi_reg <= base_gtick[GT_W-1:GT_LO_W];
    base_band_hi_reg <= base_band_gtick[GT_W-1:GT_LO_W];
  end

  reg [GT_W-1:0] gtick_reg;
  reg [GT_W-1:0] gband_reg;
  always @(posedge clk) begin
    gtick_reg <= {
      base_hi_reg + quotient_hi_reg + {{(GT_HI_W - 1) {1'b0}}, gtick_lo_reg[GT_LO_W]},
      gtick_lo_reg[GT_LO_W-1:0]
    };
    gband_reg <= {
      base_band_hi_reg + quotient_hi_reg + {{(GT_HI_W - 1) {1'b0}}, gband_lo_reg[GT_LO_W]},
      gband_lo_reg[GT_LO_W-1:0]
    };
  end

  bw_prc_delay #(
      .WIDTH (2 * GT_W),
      .STAGES(ST_OUT - ST_GTICK)
  ) u_gtick_delay (
      .clk     (clk),
      .in_data ({gband_reg, gtick_reg}),
      .out_data({out_gband, out_gtick})
  );

  // Exact checks of the back products. Each compare runs every cycle and is kept from the
  // cycle its product arrives.
  reg on_tick_reg;
  reg lot_ok_reg;
  reg disp_ok_reg;
  always @(posedge clk) begin
    on_tick_reg <= (back_product == {{(BACK_P_W - OFFSET_W) {1'b0}}, offset_on_tick});
    lot_ok_reg  <= (back_product == {{(BACK_P_W - QTY_W) {1'b0}}, qty_lot_ok});
    disp_ok_reg <= (back_product == {{(BACK_P_W - QTY_W) {1'b0}}, disp_ok});
  end

  wire on_tick_out;
  wire lot_ok_out;

  bw_prc_delay #(
      .WIDTH (1),
      .STAGES(ST_OUT - ST_ON_TICK)
  ) u_on_tick_delay (
      .clk     (clk),
      .in_data (on_tick_reg),
      .out_data(on_tick_out)
  );

  bw_prc_delay #(
      .WIDTH (1),
      .STAGES(ST_OUT - ST_LOT_CHECK - 1)
  ) u_lot_ok_delay (
      .clk     (clk),
      .in_data (lot_ok_reg),
      .out_data(lot_ok_out)
  );

  assign out_on_tick = on_tick_out;
  assign out_lot_ok  = lot_ok_out && disp_ok_reg;

endmodule
