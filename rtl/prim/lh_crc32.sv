// CRC-32 (reflected 0xEDB88320) advanced by one data word, least significant bit first.
module lh_crc32 #(
    parameter int unsigned DataW = 32
) (
    input  logic [   31:0] crc_i,
    input  logic [DataW-1:0] data_i,
    output logic [   31:0] crc_o
);

  localparam logic [31:0] Poly = 32'hEDB8_8320;

  logic [31:0] state;

  // The bits enter in plain index order, because the word is taken as bytes, least significant
  // first, and a reflected CRC takes each byte from bit 0.
  always_comb begin
    state = crc_i;
    for (int i = 0; i < DataW; i++) begin
      state = (state[0] ^ data_i[i]) ? ((state >> 1) ^ Poly) : (state >> 1);
    end
    crc_o = state;
  end

endmodule
