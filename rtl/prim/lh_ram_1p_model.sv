// Behavioural single-port RAM with bit-flip access for the testbench.
module lh_ram_1p_model #(
    parameter  int unsigned Depth = 1024,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic [Width-1:0] wmask_i,
    output logic [Width-1:0] rdata_o
);

  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      mem_q[addr_i] <= (mem_q[addr_i] & ~wmask_i) | (wdata_i & wmask_i);
    end
    if (req_i && !we_i) begin
      rdata_q <= mem_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;

`ifndef SYNTHESIS
  // BIT FLIPS
  task automatic flip_bit(input int unsigned addr, input int unsigned bit_index);
    mem_q[AddrW'(addr)][bit_index] = ~mem_q[AddrW'(addr)][bit_index];
  endtask

  function automatic logic [Width-1:0] peek(input int unsigned addr);
    return mem_q[AddrW'(addr)];
  endfunction
`endif

endmodule
