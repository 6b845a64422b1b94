// Bitmap change tap for the book monitor

module bw_bmp_tap (
    input wire        clk,
    input wire        rst_n,
    input wire        eng_req_valid,
    input wire        eng_req_ready,
    input wire        eng_req_set,
    input wire [ 6:0] eng_req_instrument,
    input wire        eng_req_side,
    input wire        eng_req_io,
    input wire [10:0] eng_req_tick
);
  import "DPI-C" function void bw_tap_bitmap(
    input int instrument,
    input int side,
    input int io,
    input int tick,
    input int set
  );

  // Report every change the engine hands to the bitmap; a row the unit still
  // holds for write-back is rebuilt from these
  always @(posedge clk) begin
    if (rst_n && eng_req_valid && eng_req_ready)
      bw_tap_bitmap(32'(eng_req_instrument), 32'(eng_req_side), 32'(eng_req_io), 32'(eng_req_tick),
                    32'(eng_req_set));
  end
endmodule

bind bw_bmp bw_bmp_tap u_bitmap_tap (
    .clk               (clk),
    .rst_n             (rst_n),
    .eng_req_valid     (eng_req_valid),
    .eng_req_ready     (eng_req_ready),
    .eng_req_set       (eng_req_set),
    .eng_req_instrument(eng_req_instrument),
    .eng_req_side      (eng_req_side),
    .eng_req_io        (eng_req_io),
    .eng_req_tick      (eng_req_tick)
);
