// Merges error pulse sources into one pulse per cycle without losing any.
`include "lh_assert.svh"

module lh_ring_pulse #(
    parameter int unsigned Sources = 2,
    parameter int unsigned CountW  = 8
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [Sources-1:0] hit_i,
    output logic               pulse_o
);

  logic [CountW-1:0] pending_q;
  logic [  CountW:0] total;
  logic              pulse_q;

  always_comb begin
    total = (CountW + 1)'(pending_q);
    for (int s = 0; s < Sources; s++) total = total + (CountW + 1)'(hit_i[s]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      pulse_q   <= 1'b0;
    end else begin
      pulse_q   <= (total != '0);
      pending_q <= (total == '0) ? '0 : CountW'(total - 1'b1);
    end
  end

  assign pulse_o = pulse_q;

  `LH_ASSERT(PulseNoOverflow, total <= (CountW + 1)'(2 ** CountW), clk_i, rst_ni)

endmodule
