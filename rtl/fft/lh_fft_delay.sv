// Free-running delay line, in flops when small and in a two-port RAM otherwise.
`include "lh_assert.svh"

module lh_fft_delay #(
    parameter int unsigned Depth   = 4,
    parameter int unsigned Width   = 8,
    parameter int unsigned RamBits = 2048  // lines above this size go to a RAM
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] in_i,
    output logic [Width-1:0] out_o
);

  localparam int unsigned CountW = $clog2(Depth + 1);

  // Words read before the line has been filled once after reset are forced to zero, so their
  // valid tag bits are low whatever the RAM or the flops held.
  logic [CountW-1:0] fill_q;
  logic primed;
  logic [Width-1:0] line_out;

  assign primed = (fill_q == CountW'(Depth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
    end else if (!primed) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  if (Depth * Width > RamBits) begin : g_ram
    localparam int unsigned AddrW = $clog2(Depth);
    logic [AddrW-1:0] ptr_q;
    logic [AddrW-1:0] rd_addr;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ptr_q <= '0;
      end else begin
        ptr_q <= ptr_q + 1'b1;
      end
    end

    assign rd_addr = ptr_q + 1'b1;

    lh_ram_2p #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk_i(clk_i),
        .wr_en_i(1'b1),
        .wr_addr_i(ptr_q),
        .wr_data_i(in_i),
        .rd_en_i(1'b1),
        .rd_addr_i(rd_addr),
        .rd_data_o(line_out)
    );

    `LH_ASSERT(DelayPow2, (1 << AddrW) == Depth, clk_i, rst_ni)
  end else begin : g_flops
    logic [Width-1:0] line_q[Depth];

    always_ff @(posedge clk_i) begin
      line_q[0] <= in_i;
      for (int unsigned i = 1; i < Depth; i++) begin
        line_q[i] <= line_q[i-1];
      end
    end

    assign line_out = line_q[Depth-1];
  end

  assign out_o = primed ? line_out : '0;

endmodule
