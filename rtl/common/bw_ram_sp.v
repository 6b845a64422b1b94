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

  localparam integer SPAN = 1 << ADDR_W;

  // Arrays past 4,096 bits go to macros when the macro switch is set
`ifdef BW_SRAM_MACROS
  localparam integer USE_MACROS = (DEPTH * WIDTH > 4096) ? 1 : 0;
`else
  localparam integer USE_MACROS = 0;
`endif

  genvar word;
  generate
    if (USE_MACROS != 0) begin : g_macro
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

      // Write
      always @(posedge clk) begin
        if (en && we) mem_reg[addr] <= wdata;
      end

      // Read data holds until the next read; a write leaves it unchanged
      if (DEPTH < SPAN) begin : g_short
        // Read a depth short of the address span through a view of the whole
        // span whose words past the end repeat the last one. A read that
        // passes the end has no defined value, and another synthesis could
        // build it otherwise.
        wire [WIDTH-1:0] view[0:SPAN-1];
        for (word = 0; word < SPAN; word = word + 1) begin : g_word
          assign view[word] = mem_reg[(word<DEPTH)?word : DEPTH-1];
        end
        always @(posedge clk) begin
          if (en && !we) rdata_reg <= view[addr];
        end
      end else begin : g_whole
        always @(posedge clk) begin
          if (en && !we) rdata_reg <= mem_reg[addr];
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
