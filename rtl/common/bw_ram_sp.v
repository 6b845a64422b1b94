// Single-port RAM wrapper

module bw_ram_sp #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

`ifdef BW_SRAM_MACROS
  generate
    if (DEPTH * WIDTH > 4096) begin : g_macro
      bw_ram_sp_tiles #(
          .DEPTH (DEPTH),
          .WIDTH (WIDTH),
          .ADDR_W(ADDR_W)
      ) u_tiles (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end else begin : g_flops
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;
      always @(posedge clk) begin
        if (en && we) mem_reg[addr] <= wdata;
        if (en && !we) rdata_reg <= mem_reg[addr];
      end
      assign rdata = rdata_reg;
    end
  endgenerate
`else
  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  // Read data holds until the next read; a write leaves it unchanged
  always @(posedge clk) begin
    if (en && we) mem_reg[addr] <= wdata;
    if (en && !we) rdata_reg <= mem_reg[addr];
  end

  assign rdata = rdata_reg;
`endif

endmodule
