// Order store RAMs and walker ports

`include "bw_defs.vh"

module bw_ost_store #(
    parameter integer NUM_ORDERS = 32768,
    parameter integer ORDER_W    = 15
) (
    input wire clk,
    input wire rst_n,
    input wire enable,


    // Walkers
    input  wire                    walk_buy_req_valid,
    output wire                    walk_buy_req_ready,
    input  wire [`BW_HANDLE_W-1:0] walk_buy_req_handle,
    output wire                    walk_buy_rsp_valid,
    output wire                    walk_buy_rsp_next_valid,
    output wire [`BW_HANDLE_W-1:0] walk_buy_rsp_next,
    output wire [   `BW_QTY_W-1:0] walk_buy_rsp_qty,
    output wire [   `BW_QTY_W-1:0] walk_buy_rsp_disp,
    output wire [ `BW_PRICE_W-1:0] walk_buy_rsp_price,
    output wire [ `BW_CLASS_W-1:0] walk_buy_rsp_class,
    input  wire                    walk_sell_req_valid,
    output wire                    walk_sell_req_ready,
    input  wire [`BW_HANDLE_W-1:0] walk_sell_req_handle,
    output wire                    walk_sell_rsp_valid,
    output wire                    walk_sell_rsp_next_valid,
    output wire [`BW_HANDLE_W-1:0] walk_sell_rsp_next,
    output wire [   `BW_QTY_W-1:0] walk_sell_rsp_qty,
    output wire [   `BW_QTY_W-1:0] walk_sell_rsp_disp,
    output wire [ `BW_PRICE_W-1:0] walk_sell_rsp_price,
    output wire [ `BW_CLASS_W-1:0] walk_sell_rsp_class,
    input  wire                    walk_hold,
    output wire                    walk_busy,

    // Engine read of one order, fields valid from the next cycle; the previous
    // link is read on its own because a fill at the head of its queue needs none
    input  wire                     read,
    input  wire                     read_prev,
    input  wire [ `BW_HANDLE_W-1:0] read_handle,
    output wire [`BW_SESSION_W-1:0] order_session,
    output wire [   `BW_COID_W-1:0] order_coid,
    output wire [  `BW_INSTR_W-1:0] order_instr,
    output wire                     order_side,
    output wire                     order_otype,
    output wire [  `BW_PLACE_W-1:0] order_place,
    output wire [   `BW_TICK_W-1:0] order_tick,
    output wire [  `BW_PRICE_W-1:0] order_price,
    output wire [  `BW_CLASS_W-1:0] order_class,
    output wire [    `BW_QTY_W-1:0] order_remaining,
    output wire [    `BW_QTY_W-1:0] order_displayed,
    output wire                     order_next_valid,
    output wire [ `BW_HANDLE_W-1:0] order_next,
    output wire                     order_prev_valid,
    output wire [ `BW_HANDLE_W-1:0] order_prev,
    output wire [`BW_LVL_LOC_W-1:0] order_level_loc,
    output wire [`BW_OID_LOC_W-1:0] order_oid_loc,

    // Engine writes
    input wire                     add_write,
    input wire [ `BW_HANDLE_W-1:0] add_handle,
    input wire [`BW_SESSION_W-1:0] add_session,
    input wire [   `BW_COID_W-1:0] add_coid,
    input wire [  `BW_INSTR_W-1:0] add_instr,
    input wire                     add_side,
    input wire                     add_otype,
    input wire [  `BW_PLACE_W-1:0] add_place,
    input wire [   `BW_TICK_W-1:0] add_tick,
    input wire [  `BW_PRICE_W-1:0] add_price,
    input wire [  `BW_CLASS_W-1:0] add_class,
    input wire [`BW_LVL_LOC_W-1:0] add_level_loc,
    input wire                     qty_write,
    input wire [ `BW_HANDLE_W-1:0] qty_handle,
    input wire [    `BW_QTY_W-1:0] qty_remaining,
    input wire [    `BW_QTY_W-1:0] qty_displayed,
    input wire                     next_write,
    input wire [ `BW_HANDLE_W-1:0] next_handle,
    input wire                     next_link_valid,
    input wire [ `BW_HANDLE_W-1:0] next_link,
    input wire                     prev_write,
    input wire [ `BW_HANDLE_W-1:0] prev_handle,
    input wire                     prev_link_valid,
    input wire [ `BW_HANDLE_W-1:0] prev_link,
    // A previous-link write held behind a read goes to the RAM in the next cycle,
    // which no read of the previous links may use
    output wire                    prev_busy,

    // Deferred link of an old tail, written when the next link RAM is free
    input  wire                    tail_link_valid,
    output wire                    tail_link_done,
    input  wire [`BW_HANDLE_W-1:0] tail_link_handle,
    input  wire [`BW_HANDLE_W-1:0] tail_link_next,

    // Order-ID location notices
    input  wire                     oid_loc_valid,
    output wire                     oid_loc_ready,
    input  wire [ `BW_HANDLE_W-1:0] oid_loc_handle,
    input  wire [`BW_OID_LOC_W-1:0] oid_loc_location
);

  localparam integer STATIC_W = `BW_ORD_STATIC_W;
  localparam integer QTY_W = `BW_ORD_QTY_W;
  localparam integer LINK_W = `BW_ORD_LINK_W;

  // Walkers wait while a modify that moves its order is half written
  wire walk_open = enable && !walk_hold;
  wire walk_buy = walk_open && walk_buy_req_valid;
  wire walk_sell_only = walk_open && walk_sell_req_valid && !walk_buy_req_valid;
  wire [      ORDER_W-1:0] walk_addr = walk_buy_req_valid ? walk_buy_req_handle[ORDER_W-1:0] :
      walk_sell_req_handle[ORDER_W-1:0];
  wire [ORDER_W-1:0] read_addr = read_handle[ORDER_W-1:0];
  wire [ORDER_W-1:0] add_addr = add_handle[ORDER_W-1:0];
  wire [ORDER_W-1:0] qty_addr = qty_handle[ORDER_W-1:0];
  wire [ORDER_W-1:0] next_addr = next_handle[ORDER_W-1:0];
  wire [ORDER_W-1:0] prev_addr = prev_handle[ORDER_W-1:0];
  reg [STATIC_W-1:0] static_wdata;
  reg [QTY_W-1:0] qty_wdata;
  reg [LINK_W-1:0] next_wdata;
  reg [LINK_W-1:0] prev_wdata;
  reg [LINK_W-1:0] tail_wdata;

  // Pack the entries by the shared field layout
  always @(*) begin
    static_wdata                    = {STATIC_W{1'b0}};
    static_wdata[`BW_ORD_PRICE]     = add_price;
    static_wdata[`BW_ORD_TICK]      = add_tick;
    static_wdata[`BW_ORD_PLACE]     = add_place;
    static_wdata[`BW_ORD_OTYPE]     = add_otype;
    static_wdata[`BW_ORD_SIDE]      = add_side;
    static_wdata[`BW_ORD_INSTR]     = add_instr;
    static_wdata[`BW_ORD_COID]      = add_coid;
    static_wdata[`BW_ORD_SESSION]   = add_session;
    static_wdata[`BW_ORD_CLASS]     = add_class;
    qty_wdata                       = {QTY_W{1'b0}};
    qty_wdata[`BW_ORD_REMAINING]    = qty_remaining;
    qty_wdata[`BW_ORD_DISPLAYED]    = qty_displayed;
    next_wdata                      = {LINK_W{1'b0}};
    next_wdata[`BW_ORD_LINK_VALID]  = next_link_valid;
    next_wdata[`BW_ORD_LINK_HANDLE] = next_link;
    prev_wdata                      = {LINK_W{1'b0}};
    prev_wdata[`BW_ORD_LINK_VALID]  = prev_link_valid;
    prev_wdata[`BW_ORD_LINK_HANDLE] = prev_link;
    tail_wdata                      = {LINK_W{1'b0}};
    tail_wdata[`BW_ORD_LINK_VALID]  = 1'b1;
    tail_wdata[`BW_ORD_LINK_HANDLE] = tail_link_next;
  end
  wire tail_go = tail_link_valid && !next_write && !walk_busy && !read;
  wire [ORDER_W-1:0] tail_addr = tail_link_handle[ORDER_W-1:0];

  wire [STATIC_W-1:0] static_rdata;
  wire [QTY_W-1:0] qty_rdata;
  wire [LINK_W-1:0] next_rdata;
  wire [LINK_W-1:0] prev_rdata;
  wire [`BW_LVL_LOC_W-1:0] lloc_rdata;
  wire [`BW_OID_LOC_W-1:0] oloc_rdata;

  reg fresh_reg;
  reg prev_fresh_reg;
  reg [STATIC_W-1:0] static_reg;
  reg [QTY_W-1:0] qty_reg;
  reg [LINK_W-1:0] next_reg;
  reg [LINK_W-1:0] prev_reg;
  reg [`BW_LVL_LOC_W-1:0] lloc_reg;
  reg [`BW_OID_LOC_W-1:0] oloc_reg;
  reg walk_buy_rsp_reg;
  reg walk_sell_rsp_reg;

  assign walk_busy = walk_buy || walk_sell_only;

  // Static fields and level locations are written only by adds and moving
  // modifies, which wait for walkers
  bw_ram_sp #(
      .DEPTH (NUM_ORDERS),
      .WIDTH (STATIC_W),
      .ADDR_W(ORDER_W)
  ) u_static (
      .clk  (clk),
      .en   (walk_busy || read || add_write),
      .we   (!walk_busy && add_write),
      .addr (walk_busy ? walk_addr : (add_write ? add_addr : read_addr)),
      .wdata(static_wdata),
      .rdata(static_rdata)
  );

  bw_ram_sp #(
      .DEPTH (NUM_ORDERS),
      .WIDTH (`BW_LVL_LOC_W),
      .ADDR_W(ORDER_W)
  ) u_lloc (
      .clk  (clk),
      .en   (read || add_write),
      .we   (add_write),
      .addr (add_write ? add_addr : read_addr),
      .wdata(add_level_loc),
      .rdata(lloc_rdata)
  );

  // Quantity and link writes wait for walkers, and no read meets a write
  bw_ram_sp #(
      .DEPTH (NUM_ORDERS),
      .WIDTH (QTY_W),
      .ADDR_W(ORDER_W)
  ) u_qty (
      .clk  (clk),
      .en   (walk_busy || read || qty_write),
      .we   (!walk_busy && qty_write),
      .addr (walk_busy ? walk_addr : (qty_write ? qty_addr : read_addr)),
      .wdata(qty_wdata),
      .rdata(qty_rdata)
  );

  bw_ram_sp #(
      .DEPTH (NUM_ORDERS),
      .WIDTH (LINK_W),
      .ADDR_W(ORDER_W)
  ) u_next (
      .clk  (clk),
      .en   (walk_busy || read || next_write || tail_go),
      .we   (!walk_busy && (next_write || tail_go)),
      .addr (walk_busy ? walk_addr : (next_write ? next_addr : (tail_go ? tail_addr : read_addr))),
      .wdata(next_write ? next_wdata : tail_wdata),
      .rdata(next_rdata)
  );

  // Hold a previous-link write that meets a read, or the write held before it, for one
  // cycle. A read of the link being written takes the new link.
  reg prev_hold_reg;
  reg [ORDER_W-1:0] prev_hold_addr_reg;
  reg [LINK_W-1:0] prev_hold_data_reg;
  reg prev_pass_reg;
  reg [LINK_W-1:0] prev_pass_data_reg;
  wire prev_park = prev_write && (read_prev || prev_hold_reg);
  wire prev_direct = prev_write && !prev_park;
  wire prev_pass = read_prev && prev_write && (prev_addr == read_addr);

  always @(posedge clk) begin
    if (!rst_n) begin
      prev_hold_reg <= 1'b0;
      prev_pass_reg <= 1'b0;
    end else begin
      prev_hold_reg <= prev_park;
      prev_pass_reg <= prev_pass;
    end
  end

  always @(posedge clk) begin
    if (prev_park) begin
      prev_hold_addr_reg <= prev_addr;
      prev_hold_data_reg <= prev_wdata;
    end
    if (prev_pass) prev_pass_data_reg <= prev_wdata;
  end

  assign prev_busy = prev_hold_reg;

  bw_ram_sp #(
      .DEPTH (NUM_ORDERS),
      .WIDTH (LINK_W),
      .ADDR_W(ORDER_W)
  ) u_prev (
      .clk  (clk),
      .en   (read_prev || prev_write || prev_hold_reg),
      .we   (prev_hold_reg || prev_direct),
      .addr (prev_hold_reg ? prev_hold_addr_reg : (prev_direct ? prev_addr : read_addr)),
      .wdata(prev_hold_reg ? prev_hold_data_reg : prev_wdata),
      .rdata(prev_rdata)
  );

  // Order-ID locations follow the table's notices, which take the port first
  bw_ram_sp #(
      .DEPTH (NUM_ORDERS),
      .WIDTH (`BW_OID_LOC_W),
      .ADDR_W(ORDER_W)
  ) u_oloc (
      .clk  (clk),
      .en   (oid_loc_valid || read),
      .we   (oid_loc_valid),
      .addr (oid_loc_valid ? oid_loc_handle[ORDER_W-1:0] : read_addr),
      .wdata(oid_loc_location),
      .rdata(oloc_rdata)
  );

  assign oid_loc_ready = 1'b1;
  assign tail_link_done = tail_go;

  // Walkers read next link, quantities and price once the engine is out of
  // initialization; buy goes first
  assign walk_buy_req_ready = walk_open;
  assign walk_sell_req_ready = walk_open && !walk_buy_req_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_buy_rsp_reg  <= 1'b0;
      walk_sell_rsp_reg <= 1'b0;
    end else begin
      walk_buy_rsp_reg  <= walk_buy;
      walk_sell_rsp_reg <= walk_sell_only;
    end
  end

  assign walk_buy_rsp_valid = walk_buy_rsp_reg;
  assign walk_buy_rsp_next_valid = next_rdata[`BW_ORD_LINK_VALID];
  assign walk_buy_rsp_next = next_rdata[`BW_ORD_LINK_HANDLE];
  assign walk_buy_rsp_qty = qty_rdata[`BW_ORD_REMAINING];
  assign walk_buy_rsp_disp = qty_rdata[`BW_ORD_DISPLAYED];
  assign walk_buy_rsp_price = static_rdata[`BW_ORD_PRICE];
  assign walk_buy_rsp_class = static_rdata[`BW_ORD_CLASS];
  assign walk_sell_rsp_valid = walk_sell_rsp_reg;
  assign walk_sell_rsp_next_valid = next_rdata[`BW_ORD_LINK_VALID];
  assign walk_sell_rsp_next = next_rdata[`BW_ORD_LINK_HANDLE];
  assign walk_sell_rsp_qty = qty_rdata[`BW_ORD_REMAINING];
  assign walk_sell_rsp_disp = qty_rdata[`BW_ORD_DISPLAYED];
  assign walk_sell_rsp_price = static_rdata[`BW_ORD_PRICE];
  assign walk_sell_rsp_class = static_rdata[`BW_ORD_CLASS];

  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg      <= 1'b0;
      prev_fresh_reg <= 1'b0;
    end else begin
      fresh_reg      <= read;
      prev_fresh_reg <= read_prev;
    end
  end

  // Use the RAM outputs in the cycle they arrive, the latched copy after
  wire [LINK_W-1:0] prev_read_link = prev_pass_reg ? prev_pass_data_reg : prev_rdata;

  always @(posedge clk) begin
    if (fresh_reg) begin
      static_reg <= static_rdata;
      qty_reg    <= qty_rdata;
      next_reg   <= next_rdata;
      lloc_reg   <= lloc_rdata;
      oloc_reg   <= oloc_rdata;
    end
    if (prev_fresh_reg) prev_reg <= prev_read_link;
  end

  wire [STATIC_W-1:0] order_static = fresh_reg ? static_rdata : static_reg;
  wire [QTY_W-1:0] order_qty = fresh_reg ? qty_rdata : qty_reg;
  wire [LINK_W-1:0] order_next_link = fresh_reg ? next_rdata : next_reg;
  wire [LINK_W-1:0] order_prev_link = prev_fresh_reg ? prev_read_link : prev_reg;

  assign order_session = order_static[`BW_ORD_SESSION];
  assign order_coid = order_static[`BW_ORD_COID];
  assign order_instr = order_static[`BW_ORD_INSTR];
  assign order_side = order_static[`BW_ORD_SIDE];
  assign order_otype = order_static[`BW_ORD_OTYPE];
  assign order_place = order_static[`BW_ORD_PLACE];
  assign order_tick = order_static[`BW_ORD_TICK];
  assign order_price = order_static[`BW_ORD_PRICE];
  assign order_class = order_static[`BW_ORD_CLASS];
  assign order_remaining = order_qty[`BW_ORD_REMAINING];
  assign order_displayed = order_qty[`BW_ORD_DISPLAYED];
  assign order_next_valid = order_next_link[`BW_ORD_LINK_VALID];
  assign order_next = order_next_link[`BW_ORD_LINK_HANDLE];
  assign order_prev_valid = order_prev_link[`BW_ORD_LINK_VALID];
  assign order_prev = order_prev_link[`BW_ORD_LINK_HANDLE];
  assign order_level_loc = fresh_reg ? lloc_rdata : lloc_reg;
  assign order_oid_loc = fresh_reg ? oloc_rdata : oloc_reg;

endmodule
