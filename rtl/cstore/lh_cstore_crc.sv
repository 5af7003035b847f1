// CRC-32 (reflected 0xEDB88320) advanced by one 64-bit word, least significant bit first.
module lh_cstore_crc (
    input  logic [31:0] crc_i,
    input  logic [63:0] data_i,
    output logic [31:0] crc_o
);

  localparam logic [31:0] Poly = 32'hEDB8_8320;

  logic [31:0] state;

  // The bits enter in plain index order, because the word is taken as eight bytes, least
  // significant first, and a reflected CRC takes each byte from bit 0.
  always_comb begin
    state = crc_i;
    for (int i = 0; i < 64; i++) begin
      state = (state[0] ^ data_i[i]) ? ((state >> 1) ^ Poly) : (state >> 1);
    end
    crc_o = state;
  end

endmodule
