// Bitmap RAM access tap

module bw_bmp_ram_tap (
    input wire clk,
    input wire en,
    input wire we
);
  import "DPI-C" function void bw_bmp_ram_access(input int write);

  // Report every read and write
  always @(posedge clk) begin
    if (en) bw_bmp_ram_access(32'(we));
  end
endmodule

bind bw_ram_sp bw_bmp_ram_tap u_ram_tap (
    .clk(clk),
    .en (en),
    .we (we)
);
