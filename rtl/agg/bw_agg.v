// Queues and side totals

`include "bw_defs.vh"

module bw_agg #(
    parameter integer NUM_INSTRUMENTS = 128
) (
    input  wire                       clk,
    input  wire                       rst_n,
    output wire                       init_done,
    input  wire                       eng_req_valid,
    output wire                       eng_req_ready,
    input  wire                       eng_req_write,
    input  wire [    `BW_INSTR_W-1:0] eng_req_instrument,
    input  wire                       eng_req_side,
    input  wire [`BW_AGG_ENTRY_W-1:0] eng_req_entry,
    output wire                       eng_rsp_valid,
    output wire [`BW_AGG_ENTRY_W-1:0] eng_rsp_entry,
    input  wire                       scan_req_valid,
    input  wire [    `BW_INSTR_W-1:0] scan_req_instrument,
    output wire                       scan_rsp_valid,
    output wire [`BW_AGG_ENTRY_W-1:0] scan_rsp_buy_entry,
    output wire [`BW_AGG_ENTRY_W-1:0] scan_rsp_sell_entry,
    input  wire                       walk_buy_req_valid,
    output wire                       walk_buy_req_ready,
    input  wire [    `BW_INSTR_W-1:0] walk_buy_req_instrument,
    input  wire                       walk_buy_req_side,
    output wire                       walk_buy_rsp_valid,
    output wire [`BW_AGG_ENTRY_W-1:0] walk_buy_rsp_entry,
    input  wire                       walk_sell_req_valid,
    output wire                       walk_sell_req_ready,
    input  wire [    `BW_INSTR_W-1:0] walk_sell_req_instrument,
    input  wire                       walk_sell_req_side,
    output wire                       walk_sell_rsp_valid,
    output wire [`BW_AGG_ENTRY_W-1:0] walk_sell_rsp_entry
);

  localparam integer ENTRY_W = `BW_AGG_ENTRY_W;
  localparam integer INDEX_W = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1;
  localparam integer LAST_INDEX = NUM_INSTRUMENTS - 1;
  localparam integer NUM_SIDES = 2;

  // Write every entry to zero after reset
  reg init_done_reg;
  reg [INDEX_W-1:0] init_index_reg;
  wire init_busy = !init_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg  <= 1'b0;
      init_index_reg <= {INDEX_W{1'b0}};
    end else if (init_busy) begin
      init_index_reg <= init_index_reg + 1'b1;
      if (init_index_reg == LAST_INDEX[INDEX_W-1:0]) init_done_reg <= 1'b1;
    end
  end

  assign init_done = init_done_reg;

  // Grant each side RAM to the scan, the buy walker, the sell walker, then the engine
  wire scan_fire = init_done_reg && scan_req_valid;
  wire walk_buy_takes_sell = walk_buy_req_valid && walk_buy_req_side;
  wire walk_buy_takes_buy = walk_buy_req_valid && !walk_buy_req_side;

  assign walk_buy_req_ready = init_done_reg && !scan_req_valid;
  assign walk_sell_req_ready = init_done_reg && !scan_req_valid &&
                               !(walk_buy_req_valid && (walk_buy_req_side == walk_sell_req_side));

  wire walk_buy_fire = walk_buy_req_valid && walk_buy_req_ready;
  wire walk_sell_fire = walk_sell_req_valid && walk_sell_req_ready;
  wire [NUM_SIDES-1:0] walk_busy_side = {
    walk_buy_takes_sell || (walk_sell_req_valid && walk_sell_req_side),
    walk_buy_takes_buy || (walk_sell_req_valid && !walk_sell_req_side)
  };

  assign eng_req_ready = init_done_reg && !scan_req_valid && !walk_busy_side[eng_req_side];

  wire eng_fire = eng_req_valid && eng_req_ready;
  wire eng_read = eng_fire && (eng_req_write == `BW_AGGREQ_READ);
  wire eng_write = eng_fire && (eng_req_write == `BW_AGGREQ_WRITE);

  // Side RAMs
  wire [ENTRY_W-1:0] ram_rdata[0:NUM_SIDES-1];

  genvar g;
  generate
    for (g = 0; g < NUM_SIDES; g = g + 1) begin : g_side
      wire walk_buy_here = walk_buy_fire && (walk_buy_req_side == g[0]);
      wire walk_sell_here = walk_sell_fire && (walk_sell_req_side == g[0]);
      wire eng_here = eng_fire && (eng_req_side == g[0]);
      wire ram_en = init_busy || scan_fire || walk_buy_here || walk_sell_here || eng_here;
      wire ram_we = init_busy || (eng_write && (eng_req_side == g[0]));
      reg [INDEX_W-1:0] ram_addr;

      always @* begin
        if (init_busy) ram_addr = init_index_reg;
        else if (scan_fire) ram_addr = scan_req_instrument[INDEX_W-1:0];
        else if (walk_buy_here) ram_addr = walk_buy_req_instrument[INDEX_W-1:0];
        else if (walk_sell_here) ram_addr = walk_sell_req_instrument[INDEX_W-1:0];
        else ram_addr = eng_req_instrument[INDEX_W-1:0];
      end

      bw_ram_sp #(
          .DEPTH (NUM_INSTRUMENTS),
          .WIDTH (ENTRY_W),
          .ADDR_W(INDEX_W)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en),
          .we   (ram_we),
          .addr (ram_addr),
          .wdata(init_busy ? {ENTRY_W{1'b0}} : eng_req_entry),
          .rdata(ram_rdata[g])
      );
    end
  endgenerate

  // Tag the reads for the cycle their data arrives
  reg scan_data_reg;
  reg walk_buy_data_reg;
  reg walk_sell_data_reg;
  reg eng_data_reg;
  reg walk_buy_side_reg;
  reg walk_sell_side_reg;
  reg eng_side_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_data_reg      <= 1'b0;
      walk_buy_data_reg  <= 1'b0;
      walk_sell_data_reg <= 1'b0;
      eng_data_reg       <= 1'b0;
    end else begin
      scan_data_reg      <= scan_fire;
      walk_buy_data_reg  <= walk_buy_fire;
      walk_sell_data_reg <= walk_sell_fire;
      eng_data_reg       <= eng_read;
    end
  end

  always @(posedge clk) begin
    if (walk_buy_fire) walk_buy_side_reg <= walk_buy_req_side;
    if (walk_sell_fire) walk_sell_side_reg <= walk_sell_req_side;
    if (eng_read) eng_side_reg <= eng_req_side;
  end

  // Registered responses
  reg scan_rsp_valid_reg;
  reg walk_buy_rsp_valid_reg;
  reg walk_sell_rsp_valid_reg;
  reg eng_rsp_valid_reg;
  reg [ENTRY_W-1:0] scan_rsp_buy_reg;
  reg [ENTRY_W-1:0] scan_rsp_sell_reg;
  reg [ENTRY_W-1:0] walk_buy_rsp_reg;
  reg [ENTRY_W-1:0] walk_sell_rsp_reg;
  reg [ENTRY_W-1:0] eng_rsp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_rsp_valid_reg      <= 1'b0;
      walk_buy_rsp_valid_reg  <= 1'b0;
      walk_sell_rsp_valid_reg <= 1'b0;
      eng_rsp_valid_reg       <= 1'b0;
    end else begin
      scan_rsp_valid_reg      <= scan_data_reg;
      walk_buy_rsp_valid_reg  <= walk_buy_data_reg;
      walk_sell_rsp_valid_reg <= walk_sell_data_reg;
      eng_rsp_valid_reg       <= eng_data_reg;
    end
  end

  always @(posedge clk) begin
    if (scan_data_reg) begin
      scan_rsp_buy_reg  <= ram_rdata[`BW_SIDE_BUY];
      scan_rsp_sell_reg <= ram_rdata[`BW_SIDE_SELL];
    end
    if (walk_buy_data_reg) walk_buy_rsp_reg <= ram_rdata[walk_buy_side_reg];
    if (walk_sell_data_reg) walk_sell_rsp_reg <= ram_rdata[walk_sell_side_reg];
    if (eng_data_reg) eng_rsp_reg <= ram_rdata[eng_side_reg];
  end

  assign scan_rsp_valid      = scan_rsp_valid_reg;
  assign scan_rsp_buy_entry  = scan_rsp_buy_reg;
  assign scan_rsp_sell_entry = scan_rsp_sell_reg;
  assign walk_buy_rsp_valid  = walk_buy_rsp_valid_reg;
  assign walk_buy_rsp_entry  = walk_buy_rsp_reg;
  assign walk_sell_rsp_valid = walk_sell_rsp_valid_reg;
  assign walk_sell_rsp_entry = walk_sell_rsp_reg;
  assign eng_rsp_valid       = eng_rsp_valid_reg;
  assign eng_rsp_entry       = eng_rsp_reg;

endmodule
