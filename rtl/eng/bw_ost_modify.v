// Order store modify decisions

`include "bw_defs.vh"

module bw_ost_modify (
    input wire clk,

    // Current op
    input wire                    op_is_modify,
    input wire                    op_side,
    input wire                    op_otype,
    input wire [ `BW_CLASS_W-1:0] op_class,
    input wire [ `BW_PRICE_W-1:0] op_price,
    input wire [   `BW_QTY_W-1:0] op_qty,
    input wire [  `BW_TICK_W-1:0] op_tick,
    input wire [`BW_REASON_W-1:0] reject_reason,
    input wire [`BW_REASON_W-1:0] add_reason,
    input wire                    add_in_band,

    // Order as read
    input wire                   in_read,
    input wire                   order_side,
    input wire                   order_otype,
    input wire [`BW_CLASS_W-1:0] order_class,
    input wire [`BW_PRICE_W-1:0] order_price,
    input wire [  `BW_QTY_W-1:0] order_remaining,
    input wire [ `BW_TICK_W-1:0] order_tick,
    input wire                   rem_in_band,
    input wire                   rem_empty,

    // Unlinking half of a move
    input wire                       unlink_fire,
    input wire                       unlinked,
    input wire [`BW_LVL_ENTRY_W-1:0] rem_level_next,

    output wire                       change_now,
    output wire                       same_level_now,
    output wire                       keep,
    output wire                       same_level,
    output wire [      `BW_QTY_W-1:0] diff,
    output wire [`BW_LVL_ENTRY_W-1:0] level,
    output wire                       chain,
    output wire                       keeps,
    output wire                       from_probe,
    output wire [   `BW_REASON_W-1:0] reason,
    output wire                       ok,
    output wire                       keep_ok,
    output wire                       move_ok,
    output wire                       clears
);

  reg                       mod_keep_reg;
  reg                       mod_same_level_reg;
  reg [      `BW_QTY_W-1:0] mod_diff_reg;
  reg [`BW_LVL_ENTRY_W-1:0] mod_level_reg;

  // Check and decide as the order is read
  assign change_now = op_is_modify &&
      ((order_side != op_side) || (order_otype != op_otype) || (order_class != op_class));
  wire mod_same_price = (op_otype == `BW_OTYPE_MARKET) || (op_price == order_price);
  wire mod_keep_now = mod_same_price && (op_qty <= order_remaining);
  assign same_level_now = rem_in_band && add_in_band && (order_tick == op_tick);

  // Hold the decisions and the level the order left
  always @(posedge clk) begin
    if (in_read && op_is_modify) begin
      mod_keep_reg       <= mod_keep_now;
      mod_same_level_reg <= same_level_now;
      mod_diff_reg       <= order_remaining - op_qty;
    end
    if (unlink_fire) mod_level_reg <= rem_level_next;
  end

  assign keep = mod_keep_reg;
  assign same_level = mod_same_level_reg;
  assign diff = mod_diff_reg;
  assign level = mod_level_reg;

  // The second cycle of a move to the same level appends to the level it left
  assign chain = op_is_modify && mod_same_level_reg && unlinked;

  // A modify that keeps its place removes only the quantity it gives up
  assign keeps = op_is_modify && mod_keep_reg;

  // A modify that stays on its level finds that level in its probe
  assign from_probe = op_is_modify && mod_same_level_reg;

  // A modify is rejected by the checks on its order, else by a full level table
  assign reason = (reject_reason != `BW_RSN_NONE) ? reject_reason : add_reason;
  assign ok = op_is_modify && (reason == `BW_RSN_NONE);
  assign keep_ok = ok && mod_keep_reg;
  assign move_ok = ok && !mod_keep_reg;
  assign clears = rem_in_band && rem_empty && !mod_same_level_reg;

endmodule
