// Five stage pairs of the radix-2^2 pipeline and the routing of their output.
`include "lh_assert.svh"

module lh_fft_pipe
  import lh_pkg::*;
  import lh_fft_arith_pkg::*;
#(
    parameter int unsigned NumPairs = 5
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     flush_i,
    input  logic signed [  FftW-1:0] in_re_i,
    input  logic signed [  FftW-1:0] in_im_i,
    input  lh_fft_tag_t              in_tag_i,
    output logic signed [  FftW-1:0] fwd_re_o,      // towards the reorder buffer
    output logic signed [  FftW-1:0] fwd_im_o,
    output lh_fft_tag_t              fwd_tag_o,
    output logic                     ysmp_valid_o,
    output lh_ysmp_t                 ysmp_o,
    output logic        [FaultW-1:0] fault_o
);

  logic signed [FftW-1:0] stage_re[NumPairs+1];
  logic signed [FftW-1:0] stage_im[NumPairs+1];
  lh_fft_tag_t stage_tag[NumPairs+1];
  logic [NumPairs-1:0][FaultW-1:0] pair_fault;

  assign stage_re[0]  = in_re_i;
  assign stage_im[0]  = in_im_i;
  assign stage_tag[0] = in_tag_i;

  // STAGE PAIRS
  for (genvar s = 0; s < NumPairs; s++) begin : g_pair
    lh_fft_pair #(
        .Stage(s + 1)
    ) u_pair (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .flush_i(flush_i),
        .in_re_i(stage_re[s]),
        .in_im_i(stage_im[s]),
        .in_tag_i(stage_tag[s]),
        .out_re_o(stage_re[s+1]),
        .out_im_o(stage_im[s+1]),
        .out_tag_o(stage_tag[s+1]),
        .fault_o(pair_fault[s])
    );
  end

  always_comb begin
    fault_o = '0;
    for (int s = 0; s < NumPairs; s++) fault_o |= pair_fault[s];
  end

  // FORWARD OUTPUT
  lh_fft_tag_t out_tag;

  assign out_tag   = stage_tag[NumPairs];
  assign fwd_re_o  = stage_re[NumPairs];
  assign fwd_im_o  = stage_im[NumPairs];
  assign fwd_tag_o = out_tag;

  // INVERSE OUTPUT
  // The inverse input was swapped, so the imaginary part carries the even sample.
  logic ysmp_valid_q;
  lh_ysmp_t ysmp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ysmp_valid_q <= 1'b0;
      ysmp_q <= '0;
    end else if (flush_i) begin
      ysmp_valid_q <= 1'b0;
      ysmp_q <= '0;
    end else begin
      ysmp_valid_q <= out_tag.valid && out_tag.inv;
      ysmp_q <= '{
          id: out_tag.id,
          last: (out_tag.idx == FftLogN'(FftN - 1)),
          idx: bitrev10(out_tag.idx),
          y_even: stage_im[NumPairs],
          y_odd: stage_re[NumPairs],
          exp: out_tag.exp
      };
    end
  end

  assign ysmp_valid_o = ysmp_valid_q;
  assign ysmp_o = ysmp_q;

  `LH_ASSERT_KNOWN(PipeValidKnown, out_tag.valid, clk_i, rst_ni)

endmodule
