// One channel ring: a 1024x64 RAM whose port is shared by the writer, the readers and the scrub.
`include "lh_assert.svh"

module lh_ring_bank
  import lh_pkg::*;
#(
    parameter int unsigned NumReaders = 3
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  wr_valid_i,
    input  logic [ RingAddrW-1:0] wr_addr_i,
    input  logic [ RingCodeW-1:0] wdata_i,
    input  logic [NumReaders-1:0] rd_req_i,
    input  logic [ RingAddrW-1:0] rd_addr_i  [NumReaders],
    output logic [NumReaders-1:0] rd_gnt_o,
    input  logic                  fix_valid_i,
    input  logic [ RingAddrW-1:0] fix_addr_i,
    output logic                  fix_gnt_o,
    output logic [ RingCodeW-1:0] rdata_o
);

  logic [RingAddrW-1:0] port_addr;
  logic port_we;

  // ARBITRATION
  // The writer always wins, then the readers in index order, then the scrub write-back.
  always_comb begin
    rd_gnt_o  = '0;
    fix_gnt_o = 1'b0;
    port_addr = wr_addr_i;
    port_we   = wr_valid_i;
    if (!wr_valid_i) begin
      for (int r = NumReaders - 1; r >= 0; r--) begin
        if (rd_req_i[r]) begin
          rd_gnt_o = '0;
          rd_gnt_o[r] = 1'b1;
          port_addr = rd_addr_i[r];
        end
      end
      if ((rd_req_i == '0) && fix_valid_i) begin
        fix_gnt_o = 1'b1;
        port_addr = fix_addr_i;
        port_we   = 1'b1;
      end
    end
  end

  lh_ram_1p #(
      .Depth(RingWords),
      .Width(RingCodeW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (wr_valid_i || (rd_req_i != '0) || fix_valid_i),
      .we_i   (port_we),
      .addr_i (port_addr),
      .wdata_i(wdata_i),
      .wmask_i({RingCodeW{1'b1}}),
      .rdata_o(rdata_o)
  );

  `LH_ASSERT(BankOneGrant, $onehot0({rd_gnt_o, fix_gnt_o}), clk_i, rst_ni)
  `LH_ASSERT(BankGrantRequested, (rd_gnt_o & ~rd_req_i) == '0, clk_i, rst_ni)
  `LH_ASSERT(BankWriterFirst, wr_valid_i |-> ((rd_gnt_o == '0) && !fix_gnt_o), clk_i, rst_ni)
  `LH_ASSERT(BankFixLast, fix_gnt_o |-> (fix_valid_i && (rd_req_i == '0)), clk_i, rst_ni)
  `LH_COVER(BankWriteHoldsRead, wr_valid_i && (rd_req_i != '0), clk_i, rst_ni)
  `LH_COVER(BankReadHoldsFix, fix_valid_i && (rd_req_i != '0), clk_i, rst_ni)

endmodule
