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
    input  wire [               15:0] s_cmd_frames,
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
  localparam integer INSTR_RAW_W = 16;
  localparam integer CMD_RES_W = 2;
  localparam integer PRICE_W = `BW_PRICE_W;
  localparam integer SIZE_W = `BW_TICK_SIZE_W;
  localparam integer RECIP_W = `BW_TICK_RECIP_W;
  localparam integer BASE_W = `BW_GTICK_W;
  localparam integer COUNT_W = 3;
  localparam integer QTY_W = `BW_QTY_W;
  localparam integer LOT_RECIP_W = `BW_LOT_RECIP_W;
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

  // Global ticks carry two spare bits, as in the converter
  localparam integer GT_W = BASE_W + 2;
  localparam integer INDEX_W = GT_W + 1;
  localparam integer INDEX_LO_W = INDEX_W / 2;
  localparam integer INDEX_HI_W = INDEX_W - INDEX_LO_W;

  // Pipeline stages; the converter passes each item through two multipliers in turn
  localparam integer MUL_LATENCY = 6;
  localparam integer CONVERT_LATENCY = 2 * MUL_LATENCY + 7;
  localparam integer ST_TIER = 2;
  localparam integer ST_BAND = ST_TIER + CONVERT_LATENCY;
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
  localparam integer FRAME_COUNT_W = 16;
  localparam integer TOK_HALF_W = `BW_TOK_W / 2;
  localparam integer R_CMD_RES = 0;
  localparam integer R_APPLY_CMD = R_CMD_RES + CMD_RES_W;
  localparam integer R_TICK = R_APPLY_CMD + 1;
  localparam integer R_PLACE = R_TICK + `BW_TICK_W;
  localparam integer R_REASON = R_PLACE + `BW_PLACE_W;
  localparam integer R_APPLY_REASON = R_REASON + `BW_REASON_W;
  localparam integer RESULT_W = R_APPLY_REASON + 1;

  // Input arbitration: one item every three cycles, the multipliers' rate. A command goes in
  // once the records taken equal its frame count, and records wait behind it from then on.
  reg busy_reg;
  reg busy_late_reg;
  reg [INSIDE_W-1:0] inside_reg;
  reg [FRAME_COUNT_W-1:0] records_taken_reg;
  reg cmd_match_reg;
  reg cmd_seen_reg;
  wire can_accept = rst_n && !busy_reg && !busy_late_reg && (inside_reg < INSIDE_LIMIT);

  // The count compare is registered. The cycle after any take is a busy cycle, so
  // the compare is current again by the next free cycle. A command that has just
  // appeared holds records off for one cycle until its compare is ready.
  wire cmd_due = cmd_seen_reg && cmd_match_reg;
  wire cmd_blocks = s_cmd_valid && (!cmd_seen_reg || cmd_match_reg);

  assign s_tok_ready = can_accept && !cmd_blocks;
  assign s_cmd_ready = can_accept && cmd_due;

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
      busy_late_reg <= 1'b0;
      records_taken_reg <= {FRAME_COUNT_W{1'b0}};
      cmd_match_reg <= 1'b0;
      cmd_seen_reg <= 1'b0;
    end else begin
      busy_reg <= take;
      busy_late_reg <= busy_reg;
      if (take_tok) records_taken_reg <= records_taken_reg + 1'b1;
      cmd_match_reg <= (records_taken_reg == s_cmd_frames);
      cmd_seen_reg  <= s_cmd_valid && !take;
    end
  end

  // Stage valids and the control bundle. Items are at least three cycles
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

  // Price and quantity of the item, carried to the tier stage
  reg [PRICE_W-1:0] price_reg[0:ST_TIER];
  reg [  QTY_W-1:0] qty_reg  [0:ST_TIER];
  reg [  QTY_W-1:0] disp_reg [0:ST_TIER];
  always @(posedge clk) begin
    price_reg[0] <= (take_cmd && (s_cmd_code == `BW_CMD_OPEN)) ? cfg_ref_price :
        s_tok_data[`BW_TOK_PRICE];
    qty_reg[0] <= s_tok_data[`BW_TOK_QTY];
    disp_reg[0] <= s_tok_data[`BW_TOK_DISP];
    for (st = 1; st <= ST_TIER; st = st + 1) begin
      price_reg[st] <= price_reg[st-1];
      qty_reg[st]   <= qty_reg[st-1];
      disp_reg[st]  <= disp_reg[st-1];
    end
  end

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

  // Convert the price and check the lot
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  wire conv_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire range_bad_band;
  wire on_tick_band;
  wire lot_ok_band;
  wire [GT_W-1:0] gtick_band;
  wire [GT_W-1:0] gband_write;

  bw_prc_convert #(
      .MUL_LATENCY(MUL_LATENCY)
  ) u_convert (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (valid_reg[ST_TIER]),
      .in_tick      ((op_reg[ST_TIER] == OP_LIMIT) || (op_reg[ST_TIER] == OP_OPEN)),
      .in_lot       ((op_reg[ST_TIER] == OP_LIMIT) || (op_reg[ST_TIER] == OP_MARKET)),
      .in_price     (price_reg[ST_TIER]),
      .in_qty       (qty_reg[ST_TIER]),
      .in_disp      (disp_reg[ST_TIER]),
      .in_lower     (tier_reg[E_LOWER+:TIERS*PRICE_W]),
      .in_size      (tier_reg[E_SIZE+:TIERS*SIZE_W]),
      .in_recip     (tier_reg[E_RECIP+:TIERS*RECIP_W]),
      .in_base      (tier_reg[E_BASE+:TIERS*BASE_W]),
      .in_count     (tier_reg[E_COUNT+:COUNT_W]),
      .in_lot_size  (tier_reg[E_LOT+:QTY_W]),
      .in_lot_recip (tier_reg[E_LOT_RECIP+:LOT_RECIP_W]),
      .in_max_price (tier_reg[E_MAX+:PRICE_W]),
      .out_valid    (conv_valid),
      .out_range_bad(range_bad_band),
      .out_on_tick  (on_tick_band),
      .out_lot_ok   (lot_ok_band),
      .out_gtick    (gtick_band),
      .out_gband    (gband_write)
  );

  wire [GT_W-1:0] gtick_index;

  bw_prc_delay #(
      .WIDTH (GT_W),
      .STAGES(ST_BAND_REG - ST_BAND)
  ) u_gtick_delay (
      .clk     (clk),
      .in_data (gtick_band),
      .out_data(gtick_index)
  );

  // Band bases: an open from closed writes, limit records read
  wire open_ok = configured_reg[ST_BAND] && !range_bad_band && on_tick_band;
  wire band_write = valid_reg[ST_BAND] && (op_reg[ST_BAND] == OP_OPEN) && closed_reg[ST_BAND] &&
      open_ok;
  wire band_read = valid_reg[ST_BAND] && (op_reg[ST_BAND] == OP_LIMIT);
  wire [GT_W-1:0] band_rdata;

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

  // Conversion flags aligned to the last stage
  wire range_bad_place;
  wire on_tick_place;
  wire lot_ok_place;

  bw_prc_delay #(
      .WIDTH (3),
      .STAGES(ST_PLACE - ST_BAND)
  ) u_flag_delay (
      .clk     (clk),
      .in_data ({range_bad_band, on_tick_band, lot_ok_band}),
      .out_data({range_bad_place, on_tick_place, lot_ok_place})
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
      // An instrument not configured since reset has cleared tables, with no tier
      OP_LIMIT: begin
        apply_reason = 1'b1;
        if (!place_configured || range_bad_place) begin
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
        if (!place_configured || range_bad_place || !on_tick_place) begin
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
