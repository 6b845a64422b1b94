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
      reg [WIDTH-1:0] mem_reg     [0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      // Write
      always @(posedge clk) begin
        if (wr_en) mem_reg[wr_addr] <= wr_data;
      end

      // Read of the address being written returns the old contents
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
          if (rd_en) rd_data_reg <= view[rd_addr];
        end
      end else begin : g_whole
        always @(posedge clk) begin
          if (rd_en) rd_data_reg <= mem_reg[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
