// Level bucket hash

`include "bw_defs.vh"

module bw_lvl_hash #(
    parameter integer BUCKET_W = 12
) (
    input  wire [`BW_INSTR_W-1:0] instrument,
    input  wire [ `BW_TICK_W-1:0] tick,
    output wire [   BUCKET_W-1:0] bucket0,
    output wire [   BUCKET_W-1:0] bucket1
);

  localparam integer KEY_BYTES = 3;
  localparam integer KEY_W = 8 * KEY_BYTES;
  localparam [31:0] CRC_INIT = 32'hFFFFFFFF;
  localparam [31:0] CRC_FINAL_XOR = 32'hFFFFFFFF;
  localparam [31:0] POLY_IEEE = 32'hEDB88320;
  localparam [31:0] POLY_CASTAGNOLI = 32'h82F63B78;

  wire [KEY_W-1:0] key_bytes;
  wire [     31:0] crc_ieee;
  wire [     31:0] crc_castagnoli;
  // Only the low bits of each CRC form the bucket
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     31:0] hash0;
  wire [     31:0] hash1;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pack instrument byte, then the tick as two little-endian bytes
  assign key_bytes = {
    {(KEY_W - 8 - `BW_TICK_W) {1'b0}}, tick, {(8 - `BW_INSTR_W) {1'b0}}, instrument
  };

  bw_crc32_step #(
      .POLY (POLY_IEEE),
      .BYTES(KEY_BYTES)
  ) u_crc_ieee (
      .crc_in (CRC_INIT),
      .data   (key_bytes),
      .crc_out(crc_ieee)
  );

  bw_crc32_step #(
      .POLY (POLY_CASTAGNOLI),
      .BYTES(KEY_BYTES)
  ) u_crc_castagnoli (
      .crc_in (CRC_INIT),
      .data   (key_bytes),
      .crc_out(crc_castagnoli)
  );

  assign hash0   = crc_ieee ^ CRC_FINAL_XOR;
  assign hash1   = crc_castagnoli ^ CRC_FINAL_XOR;
  assign bucket0 = hash0[BUCKET_W-1:0];
  assign bucket1 = hash1[BUCKET_W-1:0];

endmodule
