// CRC-32 of zlib advanced by one 64-bit word per call.
module flm_crc32_64
  import flm_pkg::*;
#(
  localparam int unsigned CrcW = 32
) (
  input  logic [  CrcW-1:0] crc_i,
  input  logic [DATA_W-1:0] data_i,
  output logic [  CrcW-1:0] crc_o
);

  // Reflected polynomial, so bit 0 of byte 0 enters first and the word is taken
  // little-endian. The running value is kept without the final inversion.
  localparam logic [CrcW-1:0] Poly = 32'hEDB8_8320;

  // BIT-SERIAL UNROLL
  always_comb begin
    crc_o = crc_i;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      crc_o = (crc_o >> 1) ^ (Poly & {CrcW{crc_o[0] ^ data_i[i]}});
    end
  end

endmodule
