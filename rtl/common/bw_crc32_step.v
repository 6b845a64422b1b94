// Reflected CRC-32 update over whole bytes

module bw_crc32_step #(
    parameter [31:0] POLY = 32'hEDB88320,
    parameter integer BYTES = 8
) (
    input  wire [       31:0] crc_in,
    input  wire [8*BYTES-1:0] data,
    output wire [       31:0] crc_out
);

  // Unroll the bitwise update; synthesis reduces it to an XOR network
  function [31:0] crc_update;
    input [31:0] crc;
    input [8*BYTES-1:0] bytes;
    integer i;
    reg [31:0] c;
    begin
      c = crc;
      for (i = 0; i < 8 * BYTES; i = i + 1) begin
        c = (c[0] ^ bytes[i]) ? ((c >> 1) ^ POLY) : (c >> 1);
      end
      crc_update = c;
    end
  endfunction

  assign crc_out = crc_update(crc_in, data);

endmodule
