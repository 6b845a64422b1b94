// Handle free list proof harness

`include "bw_defs.vh"

module bw_formal_free #(
    parameter integer NUM_ORDERS = 32768,
    parameter integer ORDER_W    = 15
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    take_request,
    input  wire                    give_request,
    input  wire [     ORDER_W-1:0] give_pick,
    output wire                    take,
    output wire                    give,
    output wire [`BW_HANDLE_W-1:0] take_handle,
    output wire [`BW_HANDLE_W-1:0] give_handle,
    output wire                    ready,
    output wire                    available,
    output wire [            15:0] free_count
);

  localparam integer COUNT_W = ORDER_W + 1;
  localparam [COUNT_W-1:0] ALL_ORDERS = NUM_ORDERS[COUNT_W-1:0];

  // The proof starts from this value, and the testbench drives reset itself
  /* verilator lint_off PROCASSINIT */
  reg first_reg = 1'b1;
  /* verilator lint_on PROCASSINIT */

  // Start the proof in reset
  always @(posedge clk) first_reg <= 1'b0;

  always @(*) begin
    if (first_reg) assume (!rst_n);
  end

  bw_ost_free #(
      .NUM_ORDERS(NUM_ORDERS),
      .ORDER_W   (ORDER_W)
  ) u_free (
      .clk        (clk),
      .rst_n      (rst_n),
      .ready      (ready),
      .available  (available),
      .take_handle(take_handle),
      .take       (take),
      .give       (give),
      .give_handle(give_handle),
      .free_count (free_count)
  );

  // Handles the requester holds
  reg [NUM_ORDERS-1:0] live_reg;
  integer h;

  // Follow the order store's rules: take only what is offered, give back only a live handle
  assign take = rst_n && take_request && ready && available;
  assign give = rst_n && give_request && !take && ready && live_reg[give_pick];
  assign give_handle = {{(`BW_HANDLE_W - ORDER_W) {1'b0}}, give_pick};

  always @(posedge clk) begin
    if (!rst_n) begin
      for (h = 0; h < NUM_ORDERS; h = h + 1) live_reg[h] <= 1'b0;
    end else begin
      if (take) live_reg[take_handle[ORDER_W-1:0]] <= 1'b1;
      if (give) live_reg[give_pick] <= 1'b0;
    end
  end

  // Count the live handles and find a lone free one
  reg [COUNT_W-1:0] live_count;
  reg [ORDER_W-1:0] lone_free;
  integer i;

  always @(*) begin
    live_count = {COUNT_W{1'b0}};
    lone_free  = {ORDER_W{1'b0}};
    for (i = 0; i < NUM_ORDERS; i = i + 1) begin
      live_count = live_count + {{(COUNT_W - 1) {1'b0}}, live_reg[i]};
      if (!live_reg[i]) lone_free = i[ORDER_W-1:0];
    end
  end

  wire [31:0] take_wide = {{(32 - `BW_HANDLE_W) {1'b0}}, take_handle};
  wire handle_in_range = (take_wide < NUM_ORDERS);
  wire free_matches = ({{(16 - COUNT_W) {1'b0}}, live_count} + free_count) ==
      {{(16 - COUNT_W) {1'b0}}, ALL_ORDERS};
  wire one_free = (live_count == ALL_ORDERS - 1'b1);
  wire all_live = (live_count == ALL_ORDERS);

  // Hand out no handle twice while it is live
  always @(*) begin
    if (rst_n && take) begin
      assert (handle_in_range);
      assert (!live_reg[take_handle[ORDER_W-1:0]]);
    end
  end

  // Keep free plus live equal to the size
  always @(*) begin
    if (rst_n && !first_reg) assert (free_matches);
  end

  // Offer a handle whenever one is free
  always @(*) begin
    if (rst_n && ready) assert (available == !all_live);
  end

  // Give the last freed handle back
  always @(*) begin
    if (rst_n && ready && one_free)
      assert (take_handle == {{(`BW_HANDLE_W - ORDER_W) {1'b0}}, lone_free});
  end

  // Reach an empty list and a refill from the stack
  always @(*) begin
    if (rst_n) begin
      cover (all_live);
      cover (one_free && ready && take_request);
    end
  end

`ifndef BW_PROOF
  // Concurrent twins of the properties above, run by the simulator
  wire take_live = live_reg[take_handle[ORDER_W-1:0]];
  wire lone_match = (take_handle[ORDER_W-1:0] == lone_free);

  assert property (@(posedge clk) disable iff (!rst_n) take |-> handle_in_range && !take_live);
  assert property (@(posedge clk) disable iff (!rst_n) !first_reg |-> free_matches);
  assert property (@(posedge clk) disable iff (!rst_n) ready |-> (available == !all_live));
  assert property (@(posedge clk) disable iff (!rst_n) ready && one_free |-> lone_match);
  cover property (@(posedge clk) disable iff (!rst_n) all_live);
`endif

endmodule
