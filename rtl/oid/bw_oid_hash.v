// Order-ID key hashes

`include "bw_defs.vh"

module bw_oid_hash (
    input  wire [`BW_SESSION_W-1:0] session,
    input  wire [   `BW_COID_W-1:0] coid,
    output wire [    `BW_CRC_W-1:0] crc0,
    output wire [    `BW_CRC_W-1:0] crc1
);

  localparam integer KEY_BYTES = 9;
  localparam integer SESSION_PAD_W = 8 - `BW_SESSION_W;
  localparam [31:0] POLY_ZLIB = 32'hEDB88320;
  localparam [31:0] POLY_CASTAGNOLI = 32'h82F63B78;
  localparam [31:0] CRC_INIT = 32'hFFFFFFFF;
  localparam [31:0] CRC_FINAL_XOR = 32'hFFFFFFFF;

  wire [8*KEY_BYTES-1:0] key_bytes;
  wire [  `BW_CRC_W-1:0] raw0;
  wire [  `BW_CRC_W-1:0] raw1;

  // Place the session byte first, then the ID little-endian
  assign key_bytes = {coid, {SESSION_PAD_W{1'b0}}, session};

  bw_crc32_step #(
      .POLY (POLY_ZLIB),
      .BYTES(KEY_BYTES)
  ) u_crc0 (
      .crc_in (CRC_INIT),
      .data   (key_bytes),
      .crc_out(raw0)
  );

  bw_crc32_step #(
      .POLY (POLY_CASTAGNOLI),
      .BYTES(KEY_BYTES)
  ) u_crc1 (
      .crc_in (CRC_INIT),
      .data   (key_bytes),
      .crc_out(raw1)
  );

  assign crc0 = raw0 ^ CRC_FINAL_XOR;
  assign crc1 = raw1 ^ CRC_FINAL_XOR;

endmodule
