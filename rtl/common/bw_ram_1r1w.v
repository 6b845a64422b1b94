// One-read one-write RAM wrapper

module bw_ram_1r1w #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 6
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

`ifdef BW_SRAM_MACROS
  generate
    if (DEPTH * WIDTH > 4096) begin : g_macro
      bw_ram_1r1w_tiles #(
          .DEPTH (DEPTH),
          .WIDTH (WIDTH),
          .ADDR_W(ADDR_W)
      ) u_tiles (
          .clk    (clk),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data)
      );
    end else begin : g_flops
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;
      always @(posedge clk) begin
        if (wr_en) mem_reg[wr_addr] <= wr_data;
        if (rd_en) rd_data_reg <= mem_reg[rd_addr];
      end
      assign rd_data = rd_data_reg;
    end
  endgenerate
`else
  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_reg;

  // Read of the address being written returns the old contents
  always @(posedge clk) begin
    if (wr_en) mem_reg[wr_addr] <= wr_data;
    if (rd_en) rd_data_reg <= mem_reg[rd_addr];
  end

  assign rd_data = rd_data_reg;
`endif

endmodule
