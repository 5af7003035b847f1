// Store array of 64-bit words in single-port banks, read data one cycle after the access.
`include "lh_assert.svh"

module lh_cstore_mem
  import lh_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               req_i,
    input  logic               we_i,
    input  logic [CsAddrW-1:0] addr_i,
    input  logic [CsCodeW-1:0] wdata_i,
    output logic [CsCodeW-1:0] rdata_o
);

  localparam int unsigned BankDepth = 2048;
  localparam int unsigned BankAddrW = $clog2(BankDepth);
  localparam int unsigned LastDepth = 1024;  // tail bank, words 12288 and up
  localparam int unsigned NumBanks = (CsWords + BankDepth - 1) / BankDepth;
  localparam int unsigned BankSelW = CsAddrW - BankAddrW;

  logic [BankSelW-1:0] bank;
  logic [BankSelW-1:0] bank_q;
  logic [ CsCodeW-1:0] bank_rdata[NumBanks];

  assign bank = addr_i[CsAddrW-1:BankAddrW];

  // BANKS
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    localparam int unsigned Depth = (b == NumBanks - 1) ? LastDepth : BankDepth;
    localparam int unsigned AddrW = $clog2(Depth);

    lh_ram_1p #(
        .Depth(Depth),
        .Width(CsCodeW)
    ) u_ram (
        .clk_i(clk_i),
        .req_i(req_i && bank == BankSelW'(b)),
        .we_i(we_i),
        .addr_i(addr_i[AddrW-1:0]),
        .wdata_i(wdata_i),
        .wmask_i('1),
        .rdata_o(bank_rdata[b])
    );
  end

  // READ SELECT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= '0;
    end else if (req_i && !we_i) begin
      bank_q <= bank;
    end
  end

  assign rdata_o = bank_rdata[bank_q];

  // ASSERTIONS
  `LH_ASSERT(AddrInStore, req_i |-> (addr_i < CsAddrW'(CsWords)), clk_i, rst_ni)

endmodule
