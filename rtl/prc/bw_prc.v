// Price normalization

`include "bw_defs.vh"

module bw_prc #(
    parameter integer NUM_INSTRUMENTS = 128
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_tok_valid,
    output wire                       s_tok_ready,
    input  wire [      `BW_TOK_W-1:0] s_tok_data,
    input  wire                       s_cmd_valid,
    output wire                       s_cmd_ready,
    input  wire [                6:0] s_cmd_instrument,
    input  wire [                1:0] s_cmd_code,
    output wire                       m_tok_valid,
    input  wire                       m_tok_ready,
    output wire [      `BW_TOK_W-1:0] m_tok_data,
    input  wire [NUM_INSTRUMENTS-1:0] instr_closed,
    input  wire [                2:0] cfg_tier_count,
    input  wire [           4*64-1:0] cfg_tier_lower,
    input  wire [           4*32-1:0] cfg_tier_size,
    input  wire [           4*41-1:0] cfg_tier_recip,
    input  wire [           4*42-1:0] cfg_tier_base,
    input  wire [               31:0] cfg_lot_size,
    input  wire [               32:0] cfg_lot_recip,
    input  wire [               63:0] cfg_ref_price,
    input  wire [               63:0] cfg_max_price
);

  // Widths and tier table entry layout
  localparam integer TIERS = `BW_TIERS;
  localparam integer TIER_SEL_W = 2;
  localparam integer INSTR_RAW_W = 16;
  localparam integer CMD_RES_W = 2;
  localparam integer PRICE_W = `BW_PRICE_W;
  localparam integer HALF_W = PRICE_W / 2;
  localparam integer SIZE_W = `BW_TICK_SIZE_W;
  localparam integer RECIP_W = `BW_TICK_RECIP_W;
  localparam integer BASE_W = `BW_GTICK_W;
  localparam integer COUNT_W = 3;
  localparam integer QTY_W = `BW_QTY_W;
  localparam integer LOT_RECIP_W = `BW_LOT_RECIP_W;
  localparam integer OFFSET_W = `BW_OFFSET_W;
  localparam integer TICK_SHIFT = `BW_TICK_SHIFT;
  localparam integer LOT_SHIFT = `BW_LOT_SHIFT;
  localparam integer ADDR_W = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1;

  localparam integer E_LOWER = 0;
  localparam integer E_SIZE = E_LOWER + TIERS * PRICE_W;
  localparam integer E_RECIP = E_SIZE + TIERS * SIZE_W;
  localparam integer E_BASE = E_RECIP + TIERS * RECIP_W;
  localparam integer E_COUNT = E_BASE + TIERS * BASE_W;
  localparam integer E_LOT = E_COUNT + COUNT_W;
  localparam integer E_LOT_RECIP = E_LOT + QTY_W;
  localparam integer E_MAX = E_LOT_RECIP + LOT_RECIP_W;
  localparam integer ENTRY_W = E_MAX + PRICE_W;

  // Global ticks carry two spare bits so base plus offset never wraps
  localparam integer GT_W = BASE_W + 2;
  localparam integer GT_LO_W = GT_W / 2;
  localparam integer GT_HI_W = GT_W - GT_LO_W;
  localparam integer INDEX_W = GT_W + 1;
  localparam integer INDEX_LO_W = INDEX_W / 2;
  localparam integer INDEX_HI_W = INDEX_W - INDEX_LO_W;
  localparam [GT_W-1:0] REF_OFFSET = {{(GT_W - `BW_TICK_W) {1'b0}}, `BW_REF_INDEX};

  // Multipliers: forward by reciprocal, then back by tick or lot size
  localparam integer FWD_A_W = OFFSET_W;
  localparam integer FWD_B_W = RECIP_W;
  localparam integer FWD_P_W = FWD_A_W + FWD_B_W;
  localparam integer BACK_A_W = FWD_P_W - TICK_SHIFT;
  localparam integer BACK_B_W = SIZE_W;
  localparam integer BACK_P_W = BACK_A_W + BACK_B_W;
  localparam integer LOT_Q_W = QTY_W + LOT_RECIP_W - LOT_SHIFT;

  // Pipeline stages; each multiplier takes MUL_LATENCY cycles
  localparam integer MUL_LATENCY = 6;
  localparam integer ST_TIER = 2;
  localparam integer ST_SELECT = 4;
  localparam integer ST_OFFSET_HI = 5;
  localparam integer ST_TICK_FWD = 6;
  localparam integer ST_LOT_FWD = 7;
  localparam integer ST_TICK_BACK = ST_TICK_FWD + MUL_LATENCY;
  localparam integer ST_LOT_BACK = ST_LOT_FWD + MUL_LATENCY;
  localparam integer ST_GTICK = ST_TICK_BACK + 2;
  localparam integer ST_ON_TICK = ST_TICK_BACK + MUL_LATENCY + 1;
  localparam integer ST_LOT_OK = ST_LOT_BACK + MUL_LATENCY + 1;
  localparam integer ST_BAND = ST_LOT_OK;
  localparam integer ST_BAND_REG = ST_BAND + 2;
  localparam integer ST_INDEX_HI = ST_BAND_REG + 1;
  localparam integer ST_PLACE = ST_INDEX_HI + 1;
  localparam integer LAST_STAGE = ST_PLACE;

  // Operations
  localparam integer OP_W = 3;
  localparam [OP_W-1:0] OP_PASS = 3'd0;
  localparam [OP_W-1:0] OP_LIMIT = 3'd1;
  localparam [OP_W-1:0] OP_MARKET = 3'd2;
  localparam [OP_W-1:0] OP_OPEN = 3'd3;
  localparam [OP_W-1:0] OP_CONFIGURE = 3'd4;

  // Queues and credits
  localparam integer MAX_INSIDE = 16;
  localparam integer INSIDE_W = 5;
  localparam [INSIDE_W-1:0] INSIDE_LIMIT = MAX_INSIDE[INSIDE_W-1:0];
  localparam integer CMD_WAIT_W = 3;
  localparam [CMD_WAIT_W-1:0] CMD_WAIT_MAX = {CMD_WAIT_W{1'b1}};
  localparam integer TOK_HALF_W = `BW_TOK_W / 2;
  localparam integer R_CMD_RES = 0;
  localparam integer R_APPLY_CMD = R_CMD_RES + CMD_RES_W;
  localparam integer R_TICK = R_APPLY_CMD + 1;
  localparam integer R_PLACE = R_TICK + `BW_TICK_W;
  localparam integer R_REASON = R_PLACE + `BW_PLACE_W;
  localparam integer R_APPLY_REASON = R_REASON + `BW_REASON_W;
  localparam integer RESULT_W = R_APPLY_REASON + 1;

  // Input arbitration: one item every two cycles, records ahead of a command
  // unless the command has waited CMD_WAIT_MAX cycles
  reg busy_reg;
  reg [INSIDE_W-1:0] inside_reg;
  reg [CMD_WAIT_W-1:0] cmd_wait_reg;
  wire cmd_urgent = (cmd_wait_reg == CMD_WAIT_MAX);
  wire can_accept = rst_n && !busy_reg && (inside_reg < INSIDE_LIMIT);

  assign s_tok_ready = can_accept && !(s_cmd_valid && cmd_urgent);
  assign s_cmd_ready = can_accept && (!s_tok_valid || cmd_urgent);

  wire take_tok = s_tok_valid && s_tok_ready;
  wire take_cmd = s_cmd_valid && s_cmd_ready;
  wire take = take_tok || take_cmd;

  // Decode the item
  wire [`BW_KIND_W-1:0] tok_kind = s_tok_data[`BW_TOK_KIND];
  wire tok_checked = (s_tok_data[`BW_TOK_REASON] == `BW_RSN_NONE) && !s_tok_data[`BW_TOK_IS_CMD] &&
      ((tok_kind == `BW_KIND_ADD) || (tok_kind == `BW_KIND_MODIFY));
  reg [OP_W-1:0] take_op;
  always @* begin
    if (take_cmd) begin
      case (s_cmd_code)
        `BW_CMD_CONFIGURE: take_op = OP_CONFIGURE;
        `BW_CMD_OPEN: take_op = OP_OPEN;
        default: take_op = OP_PASS;
      endcase
    end else if (tok_checked) begin
      take_op = (s_tok_data[`BW_TOK_OTYPE] == `BW_OTYPE_LIMIT) ? OP_LIMIT : OP_MARKET;
    end else begin
      take_op = OP_PASS;
    end
  end

  wire [`BW_INSTR_W-1:0] take_instr = take_cmd ? s_cmd_instrument : s_tok_data[`BW_TOK_INSTR];
  wire [ADDR_W-1:0] take_addr = take_instr[ADDR_W-1:0];

  // Command token
  reg [`BW_TOK_W-1:0] cmd_token;
  always @* begin
    cmd_token = {`BW_TOK_W{1'b0}};
    cmd_token[`BW_TOK_IS_CMD] = 1'b1;
    cmd_token[`BW_TOK_CMD] = s_cmd_code;
    cmd_token[`BW_TOK_INSTR] = s_cmd_instrument;
    cmd_token[`BW_TOK_INSTR_RAW] = {{(INSTR_RAW_W - `BW_INSTR_W) {1'b0}}, s_cmd_instrument};
    cmd_token[`BW_TOK_CHANNEL] = `BW_CHAN_MARKET_DATA;
    if (s_cmd_code == `BW_CMD_OPEN) cmd_token[`BW_TOK_PRICE] = cfg_ref_price;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      cmd_wait_reg <= {CMD_WAIT_W{1'b0}};
    end else begin
      busy_reg <= take;
      if (take_cmd || !s_cmd_valid) cmd_wait_reg <= {CMD_WAIT_W{1'b0}};
      else if (!cmd_urgent) cmd_wait_reg <= cmd_wait_reg + 1'b1;
    end
  end

  // Stage valids and the control bundle. Items are at least two cycles
  // apart, so an item taken now reads the flag a configure wrote before it.
  reg [NUM_INSTRUMENTS-1:0] instr_configured_reg;
  reg [LAST_STAGE:0] valid_reg;
  reg [OP_W-1:0] op_reg[0:LAST_STAGE];
  reg [ADDR_W-1:0] addr_reg[0:LAST_STAGE];
  reg side_reg[0:LAST_STAGE];
  reg closed_reg[0:LAST_STAGE];
  reg configured_reg[0:LAST_STAGE];

  integer st;
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {(LAST_STAGE + 1) {1'b0}};
    end else begin
      valid_reg <= {valid_reg[LAST_STAGE-1:0], take};
    end
  end

  always @(posedge clk) begin
    op_reg[0] <= take_op;
    addr_reg[0] <= take_addr;
    side_reg[0] <= s_tok_data[`BW_TOK_SIDE];
    closed_reg[0] <= instr_closed[take_addr];
    configured_reg[0] <= instr_configured_reg[take_addr];
    for (st = 1; st <= LAST_STAGE; st = st + 1) begin
      op_reg[st] <= op_reg[st-1];
      addr_reg[st] <= addr_reg[st-1];
      side_reg[st] <= side_reg[st-1];
      closed_reg[st] <= closed_reg[st-1];
      configured_reg[st] <= configured_reg[st-1];
    end
  end

  // Price and quantity of the item
  reg [PRICE_W-1:0] price_reg[0:ST_OFFSET_HI];
  wire [QTY_W-1:0] qty_lot_fwd;
  wire [QTY_W-1:0] qty_lot_ok;
  always @(posedge clk) begin
    price_reg[0] <= (take_cmd && (s_cmd_code == `BW_CMD_OPEN)) ? cfg_ref_price :
        s_tok_data[`BW_TOK_PRICE];
    for (st = 1; st <= ST_OFFSET_HI; st = st + 1) begin
      price_reg[st] <= price_reg[st-1];
    end
  end

  bw_prc_delay #(
      .WIDTH (QTY_W),
      .STAGES(ST_LOT_FWD + 1)
  ) u_qty_to_lot_fwd (
      .clk     (clk),
      .in_data (s_tok_data[`BW_TOK_QTY]),
      .out_data(qty_lot_fwd)
  );

  bw_prc_delay #(
      .WIDTH (QTY_W),
      .STAGES(ST_LOT_OK - 1 - ST_LOT_FWD)
  ) u_qty_to_lot_ok (
      .clk     (clk),
      .in_data (qty_lot_fwd),
      .out_data(qty_lot_ok)
  );

  // Tier table: configure writes, every priced item reads
  wire stage0_configure = valid_reg[0] && (op_reg[0] == OP_CONFIGURE) && closed_reg[0];
  wire stage0_read = valid_reg[0] && ((op_reg[0] == OP_LIMIT) || (op_reg[0] == OP_MARKET) ||
      (op_reg[0] == OP_OPEN));

  wire [ENTRY_W-1:0] cfg_entry = {
    cfg_max_price,
    cfg_lot_recip,
    cfg_lot_size,
    cfg_tier_count,
    cfg_tier_base,
    cfg_tier_recip,
    cfg_tier_size,
    cfg_tier_lower
  };
  wire [ENTRY_W-1:0] tier_rdata;

  bw_ram_sp #(
      .DEPTH (NUM_INSTRUMENTS),
      .WIDTH (ENTRY_W),
      .ADDR_W(ADDR_W)
  ) u_tier_ram (
      .clk  (clk),
      .en   (stage0_configure || stage0_read),
      .we   (stage0_configure),
      .addr (addr_reg[0]),
      .wdata(cfg_entry),
      .rdata(tier_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      instr_configured_reg <= {NUM_INSTRUMENTS{1'b0}};
    end else if (stage0_configure) begin
      instr_configured_reg[addr_reg[0]] <= 1'b1;
    end
  end

  // Register the tier entry
  reg [ENTRY_W-1:0] tier_reg;
  always @(posedge clk) begin
    tier_reg <= tier_rdata;
  end

  wire [PRICE_W-1:0] tier_price = price_reg[ST_TIER];
  wire [HALF_W-1:0] price_hi = tier_price[PRICE_W-1:HALF_W];
  wire [HALF_W-1:0] price_lo = tier_price[HALF_W-1:0];
  wire [PRICE_W-1:0] max_price = tier_reg[E_MAX+:PRICE_W];
  wire [COUNT_W-1:0] tier_count = tier_reg[E_COUNT+:COUNT_W];

  // Compare the price with each bound in halves
  reg [TIERS-1:0] lower_hi_gt_reg;
  reg [TIERS-1:0] lower_hi_eq_reg;
  reg [TIERS-1:0] lower_lo_ge_reg;
  reg [TIERS-1:0] tier_enabled_reg;
  reg max_hi_lt_reg;
  reg max_hi_eq_reg;
  reg max_lo_lt_reg;
  reg negative_reg;
  reg [ENTRY_W-1:0] compare_tier_reg;

  integer t;
  always @(posedge clk) begin
    for (t = 0; t < TIERS; t = t + 1) begin
      lower_hi_gt_reg[t] <= $signed(price_hi) > $signed(tier_reg[E_LOWER+t*PRICE_W+HALF_W+:HALF_W]);
      lower_hi_eq_reg[t] <= price_hi == tier_reg[E_LOWER+t*PRICE_W+HALF_W+:HALF_W];
      lower_lo_ge_reg[t] <= price_lo >= tier_reg[E_LOWER+t*PRICE_W+:HALF_W];
      tier_enabled_reg[t] <= t < tier_count;
    end
    max_hi_lt_reg <= $signed(price_hi) < $signed(max_price[PRICE_W-1:HALF_W]);
    max_hi_eq_reg <= price_hi == max_price[PRICE_W-1:HALF_W];
    max_lo_lt_reg <= price_lo < max_price[HALF_W-1:0];
    negative_reg <= tier_price[PRICE_W-1];
    compare_tier_reg <= tier_reg;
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
  reg [QTY_W-1:0] lot_size_reg;
  reg [LOT_RECIP_W-1:0] lot_recip_reg;
  reg range_bad_reg;

  always @(posedge clk) begin
    lower_sel_reg <= compare_tier_reg[E_LOWER+tier_pick*PRICE_W+:PRICE_W];
    size_sel_reg  <= compare_tier_reg[E_SIZE+tier_pick*SIZE_W+:SIZE_W];
    recip_sel_reg <= compare_tier_reg[E_RECIP+tier_pick*RECIP_W+:RECIP_W];
    base_sel_reg  <= compare_tier_reg[E_BASE+tier_pick*BASE_W+:BASE_W];
    lot_size_reg  <= compare_tier_reg[E_LOT+:QTY_W];
    lot_recip_reg <= compare_tier_reg[E_LOT_RECIP+:LOT_RECIP_W];
    range_bad_reg <= negative_reg || !tier_reached[0] || !below_max;
  end

  // Offset from the tier's lower bound, low half first
  reg [HALF_W-1:0] offset_lo_reg;
  reg offset_borrow_reg;
  reg [HALF_W-1:0] lower_hi_reg;
  reg [GT_W-1:0] base_ext_reg;
  reg [GT_W-1:0] base_band_reg;
  wire [HALF_W:0] offset_lo_diff = {1'b0, price_reg[ST_SELECT][HALF_W-1:0]} -
      {1'b0, lower_sel_reg[HALF_W-1:0]};
  wire [GT_W-1:0] base_ext = {{(GT_W - BASE_W) {1'b0}}, base_sel_reg};

  always @(posedge clk) begin
    offset_lo_reg <= offset_lo_diff[HALF_W-1:0];
    offset_borrow_reg <= offset_lo_diff[HALF_W];
    lower_hi_reg <= lower_sel_reg[PRICE_W-1:HALF_W];
    base_ext_reg <= base_ext;
    base_band_reg <= base_ext - REF_OFFSET;
  end

  // High half of the offset; beyond 2^40 the price is out of range
  wire [HALF_W-1:0] offset_hi = price_reg[ST_OFFSET_HI][PRICE_W-1:HALF_W] - lower_hi_reg -
      {{(HALF_W - 1) {1'b0}}, offset_borrow_reg};
  reg [OFFSET_W-1:0] offset_reg;
  reg offset_big_reg;
  always @(posedge clk) begin
    offset_reg <= {offset_hi[OFFSET_W-HALF_W-1:0], offset_lo_reg};
    offset_big_reg <= (offset_hi[HALF_W-1:OFFSET_W-HALF_W] != 0);
  end

  // Align the range flag with the offset
  reg range_bad_mid_reg;
  reg range_bad_offset_reg;
  always @(posedge clk) begin
    range_bad_mid_reg <= range_bad_reg;
    range_bad_offset_reg <= range_bad_mid_reg;
  end

  // Carry selected fields down to the stages that use them
  wire [RECIP_W-1:0] recip_fwd;
  wire [SIZE_W-1:0] size_back;
  wire [QTY_W-1:0] lot_size_back;
  wire [LOT_RECIP_W-1:0] lot_recip_fwd;
  wire [GT_W-1:0] base_gtick;
  wire [GT_W-1:0] base_band_gtick;
  wire [OFFSET_W-1:0] offset_on_tick;
  wire range_bad_place;
  wire offset_big_place;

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
      .in_data (lot_size_reg),
      .out_data(lot_size_back)
  );

  bw_prc_delay #(
      .WIDTH (LOT_RECIP_W),
      .STAGES(ST_LOT_FWD - ST_SELECT)
  ) u_lot_recip_delay (
      .clk     (clk),
      .in_data (lot_recip_reg),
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
      .WIDTH (2),
      .STAGES(ST_PLACE - ST_TICK_FWD)
  ) u_range_delay (
      .clk     (clk),
      .in_data ({range_bad_offset_reg, offset_big_reg}),
      .out_data({range_bad_place, offset_big_place})
  );

  // Forward multiplier, shared by the tick and lot conversions
  wire fwd_tick = valid_reg[ST_TICK_FWD] &&
      ((op_reg[ST_TICK_FWD] == OP_LIMIT) || (op_reg[ST_TICK_FWD] == OP_OPEN));
  wire fwd_lot = valid_reg[ST_LOT_FWD] &&
      ((op_reg[ST_LOT_FWD] == OP_LIMIT) || (op_reg[ST_LOT_FWD] == OP_MARKET));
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
      .s_valid  (fwd_tick || fwd_lot),
      .s_a      (fwd_tick ? offset_reg : {{(FWD_A_W - QTY_W) {1'b0}}, qty_lot_fwd}),
      .s_b      (fwd_tick ? recip_fwd : {{(FWD_B_W - LOT_RECIP_W) {1'b0}}, lot_recip_fwd}),
      .s_tag    (fwd_lot),
      .m_valid  (fwd_out_valid),
      .m_product(fwd_product),
      .m_tag    (fwd_out_lot)
  );

  wire [BACK_A_W-1:0] tick_quotient = fwd_product[FWD_P_W-1:TICK_SHIFT];
  wire [LOT_Q_W-1:0] lot_quotient = fwd_product[LOT_SHIFT+:LOT_Q_W];
  wire back_tick = valid_reg[ST_TICK_BACK] &&
      ((op_reg[ST_TICK_BACK] == OP_LIMIT) || (op_reg[ST_TICK_BACK] == OP_OPEN));
  wire back_lot = valid_reg[ST_LOT_BACK] &&
      ((op_reg[ST_LOT_BACK] == OP_LIMIT) || (op_reg[ST_LOT_BACK] == OP_MARKET));

  // Back multiplier, checking the quotient exactly
  wire [BACK_P_W-1:0] back_product;

  bw_mul_pipe #(
      .A_W  (BACK_A_W),
      .B_W  (BACK_B_W),
      .P_W  (BACK_P_W),
      .TAG_W(1)
  ) u_mul_back (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (back_tick || back_lot),
      .s_a      (back_tick ? tick_quotient : {{(BACK_A_W - LOT_Q_W) {1'b0}}, lot_quotient}),
      .s_b      (back_tick ? size_back : lot_size_back),
      .s_tag    (back_lot),
      .m_valid  (back_out_valid),
      .m_product(back_product),
      .m_tag    (back_out_lot)
  );

  // Global tick, base plus quotient, in two halves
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

  wire [GT_W-1:0] gtick_index;
  wire [GT_W-1:0] gband_write;

  bw_prc_delay #(
      .WIDTH (GT_W),
      .STAGES(ST_BAND_REG - ST_GTICK)
  ) u_gtick_delay (
      .clk     (clk),
      .in_data (gtick_reg),
      .out_data(gtick_index)
  );

  bw_prc_delay #(
      .WIDTH (GT_W),
      .STAGES(ST_BAND - ST_GTICK)
  ) u_gband_delay (
      .clk     (clk),
      .in_data (gband_reg),
      .out_data(gband_write)
  );

  // Exact checks of the back products
  reg on_tick_reg;
  reg on_tick_late_reg;
  reg lot_ok_reg;
  always @(posedge clk) begin
    on_tick_reg <= (back_product == {{(BACK_P_W - OFFSET_W) {1'b0}}, offset_on_tick});
    on_tick_late_reg <= on_tick_reg;
    lot_ok_reg <= (back_product == {{(BACK_P_W - QTY_W) {1'b0}}, qty_lot_ok});
  end

  // Band bases: an open from closed writes, limit records read
  wire range_bad_band;
  wire offset_big_band;
  wire open_ok = configured_reg[ST_BAND] && !range_bad_band && !offset_big_band && on_tick_late_reg;
  wire band_write = valid_reg[ST_BAND] && (op_reg[ST_BAND] == OP_OPEN) && closed_reg[ST_BAND] &&
      open_ok;
  wire band_read = valid_reg[ST_BAND] && (op_reg[ST_BAND] == OP_LIMIT);
  wire [GT_W-1:0] band_rdata;

  bw_prc_delay #(
      .WIDTH (2),
      .STAGES(ST_BAND - ST_TICK_FWD)
  ) u_range_band_delay (
      .clk     (clk),
      .in_data ({range_bad_offset_reg, offset_big_reg}),
      .out_data({range_bad_band, offset_big_band})
  );

  bw_ram_sp #(
      .DEPTH (NUM_INSTRUMENTS),
      .WIDTH (GT_W),
      .ADDR_W(ADDR_W)
  ) u_band_ram (
      .clk  (clk),
      .en   (band_write || band_read),
      .we   (band_write),
      .addr (addr_reg[ST_BAND]),
      .wdata(gband_write),
      .rdata(band_rdata)
  );

  reg [GT_W-1:0] band_base_reg;
  always @(posedge clk) begin
    band_base_reg <= band_rdata;
  end

  // Band index, global tick minus band base, in two halves
  wire [INDEX_W-1:0] gtick_wide = {1'b0, gtick_index};
  wire [INDEX_W-1:0] base_wide = {band_base_reg[GT_W-1], band_base_reg};
  wire [INDEX_LO_W:0] index_lo_diff = {1'b0, gtick_wide[INDEX_LO_W-1:0]} -
      {1'b0, base_wide[INDEX_LO_W-1:0]};
  reg [INDEX_LO_W-1:0] index_lo_reg;
  reg index_borrow_reg;
  reg [INDEX_HI_W-1:0] gtick_hi_reg;
  reg [INDEX_HI_W-1:0] base_hi_index_reg;

  always @(posedge clk) begin
    index_lo_reg <= index_lo_diff[INDEX_LO_W-1:0];
    index_borrow_reg <= index_lo_diff[INDEX_LO_W];
    gtick_hi_reg <= gtick_wide[INDEX_W-1:INDEX_LO_W];
    base_hi_index_reg <= base_wide[INDEX_W-1:INDEX_LO_W];
  end

  reg [INDEX_W-1:0] index_reg;
  always @(posedge clk) begin
    index_reg <= {
      gtick_hi_reg - base_hi_index_reg - {{(INDEX_HI_W - 1) {1'b0}}, index_borrow_reg}, index_lo_reg
    };
  end

  // Lot and tick flags aligned to the last stage
  wire on_tick_place;
  wire lot_ok_place;

  bw_prc_delay #(
      .WIDTH (2),
      .STAGES(ST_PLACE - ST_BAND)
  ) u_flag_delay (
      .clk     (clk),
      .in_data ({on_tick_late_reg, lot_ok_reg}),
      .out_data({on_tick_place, lot_ok_place})
  );

  // Reason, place and command result
  wire index_below = index_reg[INDEX_W-1];
  wire index_inside = (index_reg[INDEX_W-1:`BW_TICK_W] == 0);
  wire [OP_W-1:0] place_op = op_reg[ST_PLACE];
  wire place_side = side_reg[ST_PLACE];
  wire place_configured = configured_reg[ST_PLACE];
  reg [RESULT_W-1:0] result;
  reg apply_reason;
  reg [`BW_REASON_W-1:0] result_reason;
  reg [`BW_PLACE_W-1:0] result_place;
  reg [`BW_TICK_W-1:0] result_tick;
  reg apply_cmd_res;
  reg [CMD_RES_W-1:0] result_cmd_res;

  always @* begin
    apply_reason = 1'b0;
    result_reason = `BW_RSN_NONE;
    result_place = `BW_PLACE_IN_BAND;
    result_tick = {`BW_TICK_W{1'b0}};
    apply_cmd_res = 1'b0;
    result_cmd_res = `BW_CMDRES_OK;
    case (place_op)
      OP_LIMIT: begin
        apply_reason = place_configured;
        if (range_bad_place || offset_big_place) begin
          result_reason = `BW_RSN_PRICE_RANGE;
        end else if (!on_tick_place) begin
          result_reason = `BW_RSN_OFF_TICK;
        end else if (!lot_ok_place) begin
          result_reason = `BW_RSN_LOT_SIZE;
        end else if (index_inside) begin
          result_place = `BW_PLACE_IN_BAND;
          result_tick  = index_reg[`BW_TICK_W-1:0];
        end else if (index_below == (place_side == `BW_SIDE_SELL)) begin
          result_place = `BW_PLACE_THROUGH;
        end else begin
          result_place = `BW_PLACE_OUTSIDE;
        end
      end
      OP_MARKET: begin
        apply_reason = place_configured;
        result_place = `BW_PLACE_MARKET;
        if (!lot_ok_place) result_reason = `BW_RSN_LOT_SIZE;
      end
      OP_OPEN: begin
        apply_cmd_res = closed_reg[ST_PLACE];
        if (!place_configured || range_bad_place || offset_big_place || !on_tick_place) begin
          result_cmd_res = `BW_CMDRES_BAD_CONFIG;
        end
      end
      default: begin
      end
    endcase
    if (result_reason != `BW_RSN_NONE) result_place = `BW_PLACE_IN_BAND;
    result = {
      apply_reason, result_reason, result_place, result_tick, apply_cmd_res, result_cmd_res
    };
  end

  // Tokens wait here while their results are computed
  wire tok_fifo_valid;
  wire [`BW_TOK_W-1:0] tok_fifo_data;
  wire res_fifo_valid;
  wire [RESULT_W-1:0] res_fifo_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Queue status is read only by the bound checker
  wire tok_fifo_ready;
  wire res_fifo_ready;
  wire [INSIDE_W-1:0] tok_fifo_count;
  wire [INSIDE_W-1:0] res_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire token_out = m_tok_valid && m_tok_ready;

  // Split the token queue in halves so neither is taken for a memory macro
  wire [`BW_TOK_W-1:0] tok_fifo_in = take_cmd ? cmd_token : s_tok_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // The upper half's status matches the lower half's
  wire tok_fifo_hi_ready;
  wire tok_fifo_hi_valid;
  wire [INSIDE_W-1:0] tok_fifo_hi_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bw_fifo #(
      .WIDTH  (TOK_HALF_W),
      .DEPTH  (MAX_INSIDE),
      .COUNT_W(INSIDE_W)
  ) u_tok_fifo_lo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(take),
      .s_ready(tok_fifo_ready),
      .s_data (tok_fifo_in[TOK_HALF_W-1:0]),
      .m_valid(tok_fifo_valid),
      .m_ready(token_out),
      .m_data (tok_fifo_data[TOK_HALF_W-1:0]),
      .count  (tok_fifo_count)
  );

  bw_fifo #(
      .WIDTH  (`BW_TOK_W - TOK_HALF_W),
      .DEPTH  (MAX_INSIDE),
      .COUNT_W(INSIDE_W)
  ) u_tok_fifo_hi (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(take),
      .s_ready(tok_fifo_hi_ready),
      .s_data (tok_fifo_in[`BW_TOK_W-1:TOK_HALF_W]),
      .m_valid(tok_fifo_hi_valid),
      .m_ready(token_out),
      .m_data (tok_fifo_data[`BW_TOK_W-1:TOK_HALF_W]),
      .count  (tok_fifo_hi_count)
  );

  bw_fifo #(
      .WIDTH  (RESULT_W),
      .DEPTH  (MAX_INSIDE),
      .COUNT_W(INSIDE_W)
  ) u_res_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(valid_reg[LAST_STAGE]),
      .s_ready(res_fifo_ready),
      .s_data (result),
      .m_valid(res_fifo_valid),
      .m_ready(token_out),
      .m_data (res_fifo_data),
      .count  (res_fifo_count)
  );

  // Merge a token with its result
  wire res_apply_reason = res_fifo_data[R_APPLY_REASON];
  wire [`BW_REASON_W-1:0] res_reason = res_fifo_data[R_REASON+:`BW_REASON_W];
  wire [`BW_PLACE_W-1:0] res_place = res_fifo_data[R_PLACE+:`BW_PLACE_W];
  wire [`BW_TICK_W-1:0] res_tick = res_fifo_data[R_TICK+:`BW_TICK_W];
  wire res_apply_cmd = res_fifo_data[R_APPLY_CMD];
  wire [CMD_RES_W-1:0] res_cmd_res = res_fifo_data[R_CMD_RES+:CMD_RES_W];
  reg [`BW_TOK_W-1:0] merged;
  always @* begin
    merged = tok_fifo_data;
    if (res_apply_reason) begin
      merged[`BW_TOK_REASON] = res_reason;
      merged[`BW_TOK_PLACE]  = res_place;
      merged[`BW_TOK_TICK]   = res_tick;
    end
    if (res_apply_cmd) merged[`BW_TOK_CMD_RES] = res_cmd_res;
  end

  assign m_tok_valid = tok_fifo_valid && res_fifo_valid;
  assign m_tok_data  = merged;

  // Count items inside
  always @(posedge clk) begin
    if (!rst_n) begin
      inside_reg <= {INSIDE_W{1'b0}};
    end else if (take && !token_out) begin
      inside_reg <= inside_reg + 1'b1;
    end else if (!take && token_out) begin
      inside_reg <= inside_reg - 1'b1;
    end
  end

endmodule
