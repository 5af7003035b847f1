// Systematic encoder of the (64,51) extended BCH coefficient code.
module lh_bch_enc
  import lh_pkg::*;
  import lh_bch_pkg::*;
(
    input  logic [PayloadW-1:0] data_i,
    output logic [ CsCodeW-1:0] code_o
);

  localparam int unsigned ParityBit = CsCodeW - 1;
  localparam check_matrix_t CheckMatrix = check_matrix();

  logic [CheckW-1:0] check;

  // CHECK BITS
  for (genvar i = 0; i < CheckW; i++) begin : g_check
    assign check[i] = ^(data_i & CheckMatrix[i]);
  end

  // WORD
  assign code_o[PayloadW-1:0] = data_i;
  assign code_o[ParityBit-1:PayloadW] = check;
  assign code_o[ParityBit] = ^{check, data_i};

endmodule
