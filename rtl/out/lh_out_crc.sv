// CRC-32 (reflected 0xEDB88320) advanced by one 32-bit word, least significant bit first.
module lh_out_crc (
    input  logic [31:0] crc_i,
    input  logic [31:0] data_i,
    output logic [31:0] crc_o
);

  localparam logic [31:0] Poly = 32'hEDB8_8320;

  // The word enters from bit 0 upwards, because its bytes go least significant first and a
  // reflected CRC takes each byte from bit 0.
  always_comb begin
    crc_o = crc_i ^ data_i;
    for (int i = 0; i < 32; i++) begin
      crc_o = crc_o[0] ? ((crc_o >> 1) ^ Poly) : (crc_o >> 1);
    end
  end

endmodule
