// Allocation walker proof for mutant M95

`include "bw_defs.vh"

module bw_mutant_m95 (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       start,
    input wire                       start_purge,
    input wire                       start_export,
    input wire [    `BW_INSTR_W-1:0] start_instrument,
    input wire [     `BW_TICK_W-1:0] start_tick,
    input wire [      `BW_SUM_W-1:0] start_volume,
    input wire [      `BW_SUM_W-1:0] start_extra,
    input wire                       op_ready,
    input wire                       lvl_req_ready,
    input wire                       lvl_rsp_valid,
    input wire                       lvl_rsp_found,
    input wire [  `BW_LVL_LOC_W-1:0] lvl_rsp_location,
    input wire [`BW_LVL_ENTRY_W-1:0] lvl_rsp_entry,
    input wire                       lvl_rsp_sibling,
    input wire                       bmp_req_ready,
    input wire                       bmp_rsp_valid,
    input wire                       bmp_rsp_found,
    input wire [     `BW_TICK_W-1:0] bmp_rsp_tick,
    input wire                       agg_req_ready,
    input wire                       agg_rsp_valid,
    input wire [`BW_AGG_ENTRY_W-1:0] agg_rsp_entry,
    input wire                       ost_req_ready,
    input wire                       ost_rsp_valid,
    input wire                       ost_rsp_next_valid,
    input wire [   `BW_HANDLE_W-1:0] ost_rsp_next,
    input wire [      `BW_QTY_W-1:0] ost_rsp_qty,
    input wire [      `BW_QTY_W-1:0] ost_rsp_disp,
    input wire [    `BW_CLASS_W-1:0] ost_rsp_class
);

  // The proof starts in reset
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  always @(*) begin
    if (first_reg) assume (!rst_n);
  end

  wire                     gate_active;
  wire                     gate_op_valid;
  wire [ `BW_HANDLE_W-1:0] gate_op_handle;
  wire [    `BW_QTY_W-1:0] gate_op_fill_qty;
  wire [    `BW_QTY_W-1:0] gate_op_order_qty;
  wire                     gate_op_iceberg;
  wire                     gate_op_through;
  wire                     gate_op_sibling;
  wire                     gate_op_expire;
  wire                     gate_op_io;
  wire [`BW_LVL_LOC_W-1:0] gate_op_level_location;
  wire [   `BW_TICK_W-1:0] gate_op_level_tick;
  wire                     gate_op_level_ahead;
  wire                     gate_lvl_req_valid;
  wire                     gate_lvl_req_low;
  wire [  `BW_INSTR_W-1:0] gate_lvl_req_instrument;
  wire                     gate_lvl_req_side;
  wire [   `BW_TICK_W-1:0] gate_lvl_req_tick;
  wire                     gate_lvl_req_io;
  wire                     gate_bmp_req_valid;
  wire [  `BW_INSTR_W-1:0] gate_bmp_req_instrument;
  wire                     gate_bmp_req_side;
  wire [   `BW_TICK_W-1:0] gate_bmp_req_tick;
  wire                     gate_bmp_req_down;
  wire                     gate_bmp_req_io;
  wire                     gate_agg_req_valid;
  wire [  `BW_INSTR_W-1:0] gate_agg_req_instrument;
  wire                     gate_agg_req_side;
  wire                     gate_ost_req_valid;
  wire [ `BW_HANDLE_W-1:0] gate_ost_req_handle;

  // Both copies load lookup_open_reg in every cycle after reset but a job start, and hold it
  // in a start, so the two differ only until the first such cycle
  reg                      fresh_reg;

  always @(posedge clk) begin
    if (!rst_n) fresh_reg <= 1'b1;
    else if (!start) fresh_reg <= 1'b0;
  end

  bw_alc_walker_gate u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .start_purge(start_purge),
      .start_export(start_export),
      .start_instrument(start_instrument),
      .start_tick(start_tick),
      .start_volume(start_volume),
      .start_extra(start_extra),
      .op_ready(op_ready),
      .lvl_req_ready(lvl_req_ready),
      .lvl_rsp_valid(lvl_rsp_valid),
      .lvl_rsp_found(lvl_rsp_found),
      .lvl_rsp_location(lvl_rsp_location),
      .lvl_rsp_entry(lvl_rsp_entry),
      .lvl_rsp_sibling(lvl_rsp_sibling),
      .bmp_req_ready(bmp_req_ready),
      .bmp_rsp_valid(bmp_rsp_valid),
      .bmp_rsp_found(bmp_rsp_found),
      .bmp_rsp_tick(bmp_rsp_tick),
      .agg_req_ready(agg_req_ready),
      .agg_rsp_valid(agg_rsp_valid),
      .agg_rsp_entry(agg_rsp_entry),
      .ost_req_ready(ost_req_ready),
      .ost_rsp_valid(ost_rsp_valid),
      .ost_rsp_next_valid(ost_rsp_next_valid),
      .ost_rsp_next(ost_rsp_next),
      .ost_rsp_qty(ost_rsp_qty),
      .ost_rsp_disp(ost_rsp_disp),
      .ost_rsp_class(ost_rsp_class),
      .active(gate_active),
      .op_valid(gate_op_valid),
      .op_handle(gate_op_handle),
      .op_fill_qty(gate_op_fill_qty),
      .op_order_qty(gate_op_order_qty),
      .op_iceberg(gate_op_iceberg),
      .op_through(gate_op_through),
      .op_sibling(gate_op_sibling),
      .op_expire(gate_op_expire),
      .op_io(gate_op_io),
      .op_level_location(gate_op_level_location),
      .op_level_tick(gate_op_level_tick),
      .op_level_ahead(gate_op_level_ahead),
      .lvl_req_valid(gate_lvl_req_valid),
      .lvl_req_low(gate_lvl_req_low),
      .lvl_req_instrument(gate_lvl_req_instrument),
      .lvl_req_side(gate_lvl_req_side),
      .lvl_req_tick(gate_lvl_req_tick),
      .lvl_req_io(gate_lvl_req_io),
      .bmp_req_valid(gate_bmp_req_valid),
      .bmp_req_instrument(gate_bmp_req_instrument),
      .bmp_req_side(gate_bmp_req_side),
      .bmp_req_tick(gate_bmp_req_tick),
      .bmp_req_down(gate_bmp_req_down),
      .bmp_req_io(gate_bmp_req_io),
      .agg_req_valid(gate_agg_req_valid),
      .agg_req_instrument(gate_agg_req_instrument),
      .agg_req_side(gate_agg_req_side),
      .ost_req_valid(gate_ost_req_valid),
      .ost_req_handle(gate_ost_req_handle)
  );

  // Keep the level request low while the copies may differ. The register is read only
  // in the level request and its fire, so every other register and output of the two
  // copies then stays equal.
  always @(*) begin
    if (rst_n && !first_reg && fresh_reg) assert (!gate_lvl_req_valid);
  end

endmodule
