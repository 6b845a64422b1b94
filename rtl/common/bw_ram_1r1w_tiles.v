// One-read one-write RAM built from ASAP7 register-file macros

module bw_ram_1r1w_tiles #(
    parameter integer DEPTH  = 128,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = 7
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

  localparam integer MACRO_DEPTH = 128;
  localparam integer MACRO_WIDTH = 64;
  localparam integer MACRO_AW = 7;
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer PAD_W = COLS * MACRO_WIDTH;
  localparam integer ROW_SPAN = 1 << ROW_W;

  // Widen the data to whole macros; a zero-width fill is not legal Verilog
  reg [PAD_W-1:0] wr_data_pad;
  always @(*) begin
    wr_data_pad = {PAD_W{1'b0}};
    wr_data_pad[WIDTH-1:0] = wr_data;
  end
  wire [PAD_W-1:0] row_rdata[0:ROWS-1];
  wire [PAD_W-1:0] row_view[0:ROW_SPAN-1];
  wire [ROW_W-1:0] rd_row;
  wire [ROW_W-1:0] wr_row;
  reg [ROW_W-1:0] rd_row_reg;

  generate
    if (ROWS > 1) begin : g_rows
      assign rd_row = rd_addr[ADDR_W-1:MACRO_AW];
      assign wr_row = wr_addr[ADDR_W-1:MACRO_AW];
    end else begin : g_one_row
      assign rd_row = {ROW_W{1'b0}};
      assign wr_row = {ROW_W{1'b0}};
    end
  endgenerate

  // Remember which row answers the read
  always @(posedge clk) begin
    if (rd_en) rd_row_reg <= rd_row;
  end

  genvar row;
  genvar col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      for (col = 0; col < COLS; col = col + 1) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (rd_en && (rd_row == row)),
            .raddr_in (rd_addr[MACRO_AW-1:0]),
            .rdata_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (wr_en && (wr_row == row)),
            .waddr_in (wr_addr[MACRO_AW-1:0]),
            .wdata_in (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end
    end
  endgenerate

  // Pick the answering row through a view of the whole row select span whose
  // rows past the last repeat it, so that no read passes the end
  generate
    for (row = 0; row < ROW_SPAN; row = row + 1) begin : g_view
      assign row_view[row] = row_rdata[(row<ROWS)?row : ROWS-1];
    end
  endgenerate

  assign rd_data = row_view[rd_row_reg][WIDTH-1:0];

endmodule
