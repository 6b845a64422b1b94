// Order handle free list

`include "bw_defs.vh"

module bw_ost_free #(
    parameter integer NUM_ORDERS = 32768,
    parameter integer ORDER_W    = 15
) (
    input  wire                    clk,
    input  wire                    rst_n,
    output wire                    ready,
    output wire                    available,
    output wire [`BW_HANDLE_W-1:0] take_handle,
    input  wire                    take,
    input  wire                    give,
    input  wire [`BW_HANDLE_W-1:0] give_handle,
    output wire [            15:0] free_count
);

  localparam integer COUNT_W = ORDER_W + 1;
  localparam [COUNT_W-1:0] ALL_ORDERS = NUM_ORDERS[COUNT_W-1:0];

  // Never-used handles, then a stack of freed ones with its top in a register
  reg  [COUNT_W-1:0] fresh_reg;
  reg  [COUNT_W-1:0] depth_reg;
  reg                top_valid_reg;
  reg  [ORDER_W-1:0] top_reg;
  reg                refill_reg;

  wire [ORDER_W-1:0] stack_rdata;
  wire               stack_read;
  wire               stack_write;
  wire [ORDER_W-1:0] stack_addr;
  wire [COUNT_W-1:0] depth_below;
  wire [COUNT_W-1:0] free_total;

  assign depth_below = depth_reg - 1'b1;
  assign stack_read  = take && top_valid_reg && (depth_reg != {COUNT_W{1'b0}});
  assign stack_write = give && top_valid_reg;
  assign stack_addr  = stack_write ? depth_reg[ORDER_W-1:0] : depth_below[ORDER_W-1:0];

  bw_ram_sp #(
      .DEPTH (NUM_ORDERS),
      .WIDTH (ORDER_W),
      .ADDR_W(ORDER_W)
  ) u_stack (
      .clk  (clk),
      .en   (stack_read || stack_write),
      .we   (stack_write),
      .addr (stack_addr),
      .wdata(top_reg),
      .rdata(stack_rdata)
  );

  // Pop from the top register, refill it from the stack a cycle later
  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg     <= {COUNT_W{1'b0}};
      depth_reg     <= {COUNT_W{1'b0}};
      top_valid_reg <= 1'b0;
      refill_reg    <= 1'b0;
    end else begin
      refill_reg <= stack_read;
      if (refill_reg) begin
        top_valid_reg <= 1'b1;
      end else if (take) begin
        if (top_valid_reg) begin
          top_valid_reg <= 1'b0;
          if (stack_read) depth_reg <= depth_below;
        end else begin
          fresh_reg <= fresh_reg + 1'b1;
        end
      end else if (give) begin
        top_valid_reg <= 1'b1;
        if (stack_write) depth_reg <= depth_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (refill_reg) begin
      top_reg <= stack_rdata;
    end else if (give) begin
      top_reg <= give_handle[ORDER_W-1:0];
    end
  end

  assign ready = !refill_reg;
  assign available = top_valid_reg || (fresh_reg != ALL_ORDERS);
  assign take_handle = top_valid_reg ? {{(`BW_HANDLE_W - ORDER_W) {1'b0}}, top_reg} :
      {{(`BW_HANDLE_W - ORDER_W) {1'b0}}, fresh_reg[ORDER_W-1:0]};
  assign free_total = (ALL_ORDERS - fresh_reg) + depth_reg +
      {{(COUNT_W - 1) {1'b0}}, top_valid_reg || refill_reg};
  assign free_count = {{(16 - COUNT_W) {1'b0}}, free_total};

endmodule
