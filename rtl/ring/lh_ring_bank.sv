// One channel ring: a 1024x64 RAM whose port is shared by the writer and the readers.
`include "lh_assert.svh"

module lh_ring_bank
  import lh_pkg::*;
#(
    parameter int unsigned NumReaders = 2
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  wr_valid_i,
    input  logic [ RingAddrW-1:0] wr_addr_i,
    input  logic [ RingCodeW-1:0] wr_code_i,
    input  logic [NumReaders-1:0] rd_req_i,
    input  logic [ RingAddrW-1:0] rd_addr_i [NumReaders],
    output logic [NumReaders-1:0] rd_gnt_o,
    output logic [ RingCodeW-1:0] rdata_o
);

  logic [RingAddrW-1:0] addr;

  // ARBITRATION
  // The writer always wins, then the readers in index order. A scrub reader joins as the last
  // index.
  always_comb begin
    rd_gnt_o = '0;
    addr = wr_addr_i;
    if (!wr_valid_i) begin
      for (int r = NumReaders - 1; r >= 0; r--) begin
        if (rd_req_i[r]) begin
          rd_gnt_o = '0;
          rd_gnt_o[r] = 1'b1;
          addr = rd_addr_i[r];
        end
      end
    end
  end

  lh_ram_1p #(
      .Depth(RingWords),
      .Width(RingCodeW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (wr_valid_i || (rd_req_i != '0)),
      .we_i   (wr_valid_i),
      .addr_i (addr),
      .wdata_i(wr_code_i),
      .wmask_i({RingCodeW{1'b1}}),
      .rdata_o(rdata_o)
  );

  `LH_ASSERT(BankOneGrant, $onehot0(rd_gnt_o), clk_i, rst_ni)
  `LH_ASSERT(BankGrantRequested, (rd_gnt_o & ~rd_req_i) == '0, clk_i, rst_ni)
  `LH_ASSERT(BankWriterFirst, wr_valid_i |-> (rd_gnt_o == '0), clk_i, rst_ni)
  `LH_COVER(BankWriteHoldsRead, wr_valid_i && (rd_req_i != '0), clk_i, rst_ni)

endmodule
