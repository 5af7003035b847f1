// Behavioural two-port RAM with bit-flip access for the testbench.
module lh_ram_2p_model #(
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

  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
    if (rd_en_i) begin
      rdata_q <= mem_q[rd_addr_i];
    end
  end

  assign rd_data_o = rdata_q;

`ifndef SYNTHESIS
  // The macro leaves a read of the word written in the same cycle undefined, so callers avoid it.
  SameAddrRw :
  assert property (@(posedge clk_i) !(wr_en_i && rd_en_i && wr_addr_i == rd_addr_i))
  else $error("%m: read and write of one word in one cycle");

  // BIT FLIPS
  task automatic flip_bit(input int unsigned addr, input int unsigned bit_index);
    mem_q[AddrW'(addr)][bit_index] = ~mem_q[AddrW'(addr)][bit_index];
  endtask
`endif

endmodule
