// Decimation by eight, one running sum per channel.
`include "lh_assert.svh"

module lh_front_decim
  import lh_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   smp_valid_i,
    input  lh_sample_t             smp_i,
    input  logic                   block_start_i,
    output logic                   dec_valid_o,
    output logic signed [DecW-1:0] dec_o        [NumCh]
);

  logic signed [DecW-1:0] sum_q[NumCh];
  logic signed [DecW-1:0] dec_q[NumCh];
  logic signed [DecW-1:0] sample_ext;
  logic signed [DecW-1:0] sum_next;
  logic dec_valid_q;
  logic unused_smp;

  assign unused_smp = ^{smp_i.sidx, smp_i.sat};

  assign sample_ext = {{(DecW - SampleW) {smp_i.sample[SampleW-1]}}, smp_i.sample};
  assign sum_next   = sum_q[smp_i.ch] + sample_ext;

  // RUNNING SUMS
  // The channel-0 beat that opens a block is the first beat of that block, so it starts the new
  // sum of channel 0 while every other sum restarts from zero. The sums are reset so that the
  // block closed by the first channel-0 beat after reset holds zeros.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumCh; c++) begin
        sum_q[c] <= '0;
      end
      dec_valid_q <= 1'b0;
    end else begin
      dec_valid_q <= block_start_i;
      if (block_start_i) begin
        for (int c = 0; c < NumCh; c++) begin
          sum_q[c] <= '0;
        end
        sum_q[0] <= sample_ext;
      end else if (smp_valid_i) begin
        sum_q[smp_i.ch] <= sum_next;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (block_start_i) begin
      for (int c = 0; c < NumCh; c++) begin
        dec_q[c] <= sum_q[c];
      end
    end
  end

  assign dec_valid_o = dec_valid_q;
  assign dec_o = dec_q;

  // ASSERTIONS
  `LH_ASSERT(BlockStartIsChannel0, block_start_i |-> smp_valid_i && smp_i.ch == '0, clk_i, rst_ni)

endmodule
