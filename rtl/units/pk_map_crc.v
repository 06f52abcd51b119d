// CRC-32 of IEEE 802.3 advanced by one 64-bit beat, bits 7:0 first.
module pk_map_crc (
    input  wire [31:0] crc_in,
    input  wire [63:0] data,
    output wire [31:0] crc_out
);

  // The loop unrolls into a fixed XOR network of the reflected polynomial.
  function [31:0] crc_step64;
    input [31:0] crc;
    input [63:0] beat;
    integer i;
    reg [31:0] c;
    begin
      c = crc;
      for (i = 0; i < 64; i = i + 1) begin
        c = (c >> 1) ^ ((c[0] ^ beat[i]) ? 32'hEDB88320 : 32'h0);
      end
      crc_step64 = c;
    end
  endfunction

  assign crc_out = crc_step64(crc_in, data);

endmodule
