// Sequential integer square root, one result bit per cycle.
`include "lh_assert.svh"

module lh_fft_energy_isqrt #(
    parameter int unsigned ValueW = 40,  // even
    parameter int unsigned TagW = 2,
    localparam int unsigned RootW = ValueW / 2
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    input  logic              start_i,
    input  logic [ValueW-1:0] value_i,
    input  logic [  TagW-1:0] tag_i,
    output logic              busy_o,
    output logic              done_o,  // one cycle, with root_o and tag_o
    output logic [ RootW-1:0] root_o,  // floor(sqrt(value_i))
    output logic [  TagW-1:0] tag_o
);

  localparam int unsigned CountW = $clog2(RootW + 1);
  localparam int unsigned RemW = RootW + 2;

  logic busy_q;
  logic done_q;
  logic [CountW-1:0] count_q;
  logic [ValueW-1:0] value_q;
  logic [RootW-1:0] rem_q;  // below 2^RootW before every step but the last
  logic [RootW-1:0] root_q;
  logic [TagW-1:0] tag_q;

  logic [RemW-1:0] rem_shifted;
  logic [RemW-1:0] trial;
  logic fits;

  // STEP
  assign rem_shifted = {rem_q, value_q[ValueW-1-:2]};
  assign trial = {root_q, 2'b01};
  assign fits = (rem_shifted >= trial);

  // The operands have no reset, because done_o marks the only cycle in which they are read.
  task automatic clear_step();
    busy_q  <= 1'b0;
    done_q  <= 1'b0;
    count_q <= '0;
  endtask

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_step();
    end else if (flush_i) begin
      clear_step();
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        busy_q  <= 1'b1;
        count_q <= CountW'(RootW);
      end else if (busy_q) begin
        count_q <= count_q - 1'b1;
        if (count_q == CountW'(1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      value_q <= value_i;
      rem_q   <= '0;
      root_q  <= '0;
      tag_q   <= tag_i;
    end else if (busy_q) begin
      value_q <= value_q << 2;
      rem_q   <= RootW'(fits ? rem_shifted - trial : rem_shifted);
      root_q  <= {root_q[RootW-2:0], fits};
    end
  end

  assign busy_o = busy_q;
  assign done_o = done_q;
  assign root_o = root_q;
  assign tag_o  = tag_q;

  `LH_ASSERT(StartWhenIdle, start_i |-> !busy_q, clk_i, rst_ni)
  `LH_ASSERT_KNOWN(DoneKnown, done_o, clk_i, rst_ni)

endmodule
