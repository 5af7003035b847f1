// Two-port RAM with one write port and one read port, one-cycle read.
module lh_ram_2p #(
    parameter  int unsigned Depth = 1024,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [Width-1:0] wr_data_i,
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o
);

`ifdef LH_SRAM_MACROS
  // Every user is sized for macros, so no size falls back to an addressed flop array.
  lh_sram_2p_tiles #(
      .Depth(Depth),
      .Width(Width)
  ) u_tiles (
      .clk_i(clk_i),
      .wr_en_i(wr_en_i),
      .wr_addr_i(wr_addr_i),
      .wr_data_i(wr_data_i),
      .rd_en_i(rd_en_i),
      .rd_addr_i(rd_addr_i),
      .rd_data_o(rd_data_o)
  );
`else
  lh_ram_2p_model #(
      .Depth(Depth),
      .Width(Width)
  ) u_model (
      .clk_i(clk_i),
      .wr_en_i(wr_en_i),
      .wr_addr_i(wr_addr_i),
      .wr_data_i(wr_data_i),
      .rd_en_i(rd_en_i),
      .rd_addr_i(rd_addr_i),
      .rd_data_o(rd_data_o)
  );
`endif

endmodule
