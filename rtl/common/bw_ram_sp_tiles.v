// Single-port RAM built from ASAP7 macros

module bw_ram_sp_tiles #(
    parameter integer DEPTH  = 2048,
    parameter integer WIDTH  = 39,
    parameter integer ADDR_W = 11
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // Macro shape by depth
  localparam integer MACRO_DEPTH = (DEPTH > 256) ? 2048 : (DEPTH > 64) ? 256 : 64;
  localparam integer MACRO_WIDTH = (DEPTH > 256) ? 39 : 256;
  localparam integer MACRO_AW = $clog2(MACRO_DEPTH);
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer PAD_W = COLS * MACRO_WIDTH;
  localparam integer ROW_SPAN = 1 << ROW_W;

  // Widen the data to whole macros; a zero-width fill is not legal Verilog
  reg [PAD_W-1:0] wdata_pad;
  always @(*) begin
    wdata_pad = {PAD_W{1'b0}};
    wdata_pad[WIDTH-1:0] = wdata;
  end
  wire [PAD_W-1:0] row_rdata[0:ROWS-1];
  wire [PAD_W-1:0] row_view[0:ROW_SPAN-1];
  localparam integer PAD_AW = (ADDR_W > MACRO_AW) ? ADDR_W : MACRO_AW;

  // Widen a short address to the macro's
  reg [PAD_AW-1:0] addr_pad;
  always @(*) begin
    addr_pad = {PAD_AW{1'b0}};
    addr_pad[ADDR_W-1:0] = addr;
  end
  wire [MACRO_AW-1:0] macro_addr;
  assign macro_addr = addr_pad[MACRO_AW-1:0];
  wire [ROW_W-1:0] row_sel;
  reg  [ROW_W-1:0] row_sel_reg;

  generate
    if (ROWS > 1) begin : g_row_sel
      assign row_sel = addr_pad[PAD_AW-1:MACRO_AW];
    end else begin : g_one_row
      assign row_sel = {ROW_W{1'b0}};
    end
  endgenerate

  // Remember which row answers the read
  always @(posedge clk) begin
    if (en && !we) row_sel_reg <= row_sel;
  end

  genvar row;
  genvar col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire row_en = en && (row_sel == row);
      for (col = 0; col < COLS; col = col + 1) begin : g_col
        if (MACRO_DEPTH == 2048) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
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

  assign rdata = row_view[row_sel_reg][WIDTH-1:0];

endmodule
