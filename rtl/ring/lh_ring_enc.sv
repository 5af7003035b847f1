// Encoder of the (64,57) extended Hamming ring code.
module lh_ring_enc
  import lh_pkg::*;
(
    input  logic [RingDataW-1:0] data_i,
    output logic [RingCodeW-1:0] code_o
);

  localparam int unsigned CheckW = 6;

  typedef logic [CheckW-1:0] pos_t;

  // CODE CONSTRUCTION
  // Code bit 0 is the overall parity, check bit k sits at code bit 2^k, and data bit j at the
  // j-th remaining position counted upwards from 3. Encoder and decoder carry the same table.
  function automatic pos_t data_pos(input int unsigned j);
    int unsigned count;
    pos_t pos;
    count = 0;
    pos   = '0;
    for (int unsigned p = 3; p < RingCodeW; p++) begin
      if ((p & (p - 1)) != 0) begin
        if (count == j) pos = pos_t'(p);
        count++;
      end
    end
    return pos;
  endfunction

  // data bits covered by the check bit at code position weight
  function automatic logic [RingDataW-1:0] check_mask(input pos_t weight);
    logic [RingDataW-1:0] mask;
    mask = '0;
    for (int unsigned j = 0; j < RingDataW; j++) mask[j] = (data_pos(j) & weight) != '0;
    return mask;
  endfunction

  logic [CheckW-1:0] check;

  // CHECK BITS
  for (genvar k = 0; k < CheckW; k++) begin : g_check
    localparam logic [RingDataW-1:0] Mask = check_mask(pos_t'(2 ** k));
    assign check[k] = ^(data_i & Mask);
    assign code_o[2**k] = check[k];
  end

  // DATA BITS
  for (genvar j = 0; j < RingDataW; j++) begin : g_data
    localparam int unsigned Pos = int'(data_pos(j));
    assign code_o[Pos] = data_i[j];
  end

  // OVERALL PARITY
  assign code_o[0] = ^{data_i, check};

endmodule
