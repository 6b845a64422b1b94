// RAM write taps for the book monitor

module bw_ram_sp_tap #(
    parameter integer DEPTH  = 1,
    parameter integer WIDTH  = 1,
    parameter integer ADDR_W = 1
) (
    input wire              clk,
    input wire              en,
    input wire              we,
    input wire [ADDR_W-1:0] addr,
    input wire [ WIDTH-1:0] wdata
);
  import "DPI-C" function int bw_tap_register(
    input string path,
    input int depth,
    input int width
  );
  import "DPI-C" function void bw_tap_write(
    input int id,
    input int address,
    input bit [1023:0] data
  );

  int id;

  // Register once, then report every write
  initial id = bw_tap_register($sformatf("%m"), DEPTH, WIDTH);

  always @(posedge clk) begin
    if (en && we) bw_tap_write(id, 32'(addr), 1024'(wdata));
  end
endmodule

module bw_ram_1r1w_tap #(
    parameter integer DEPTH  = 1,
    parameter integer WIDTH  = 1,
    parameter integer ADDR_W = 1
) (
    input wire              clk,
    input wire              wr_en,
    input wire [ADDR_W-1:0] wr_addr,
    input wire [ WIDTH-1:0] wr_data
);
  import "DPI-C" function int bw_tap_register(
    input string path,
    input int depth,
    input int width
  );
  import "DPI-C" function void bw_tap_write(
    input int id,
    input int address,
    input bit [1023:0] data
  );

  int id;

  // Register once, then report every write
  initial id = bw_tap_register($sformatf("%m"), DEPTH, WIDTH);

  always @(posedge clk) begin
    if (wr_en) bw_tap_write(id, 32'(wr_addr), 1024'(wr_data));
  end
endmodule

bind bw_ram_sp bw_ram_sp_tap #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_tap (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wdata(wdata)
);

bind bw_ram_1r1w bw_ram_1r1w_tap #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_tap (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data)
);
