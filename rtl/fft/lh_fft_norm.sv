// Block-floating-point normalizer that holds each sub-block until its OR-peak is known.
`include "lh_assert.svh"

module lh_fft_norm
  import lh_pkg::*;
  import lh_fft_arith_pkg::*;
#(
    parameter int unsigned Len = 256,  // sub-block length
    parameter int unsigned InW = 21
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     flush_i,
    input  logic signed [   InW-1:0] in_re_i,
    input  logic signed [   InW-1:0] in_im_i,
    input  lh_fft_tag_t              in_tag_i,
    output logic signed [  FftW-1:0] out_re_o,
    output logic signed [  FftW-1:0] out_im_o,
    output lh_fft_tag_t              out_tag_o,
    output logic        [FaultW-1:0] fault_o
);

  localparam int unsigned PosW = (Len > 1) ? $clog2(Len) : 1;
  localparam int unsigned LineW = 2 * InW;

  typedef struct packed {
    logic signed [InW-1:0] re;
    logic signed [InW-1:0] im;
  } line_word_t;

  logic [PosW-1:0] pos;
  logic first;
  logic last;
  logic [HelpW-1:0] sample_peak;
  logic [HelpW-1:0] block_peak;
  logic [HelpW-1:0] acc_q;
  logic [HelpW-1:0] peak_q;
  logic signed [ShiftW-1:0] shift_q;
  line_word_t line_in;
  line_word_t line_out;
  lh_fft_tag_t line_tag;
  logic signed [InW-1:0] hold_re_q, hold_im_q;
  lh_fft_tag_t hold_tag_q;
  logic signed [FftW-1:0] out_re_q, out_im_q;
  lh_fft_tag_t out_tag_q;

  // PEAK
  if (Len > 1) begin : g_pos
    assign pos = in_tag_i.idx[PosW-1:0];
  end else begin : g_single
    assign pos = '0;
  end

  assign first = (pos == '0);
  assign last = (pos == PosW'(Len - 1));
  assign sample_peak = q_mag(HelpW'(in_re_i)) | q_mag(HelpW'(in_im_i));
  assign block_peak = first ? sample_peak : (acc_q | sample_peak);

  // Every sub-block starts its peak afresh at position 0, so the peaks have no reset. Until the
  // first block is complete the shift is that of an unknown peak, which only invalid samples
  // see.
  always_ff @(posedge clk_i) begin
    if (in_tag_i.valid) begin
      acc_q <= block_peak;
      if (last) peak_q <= block_peak;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q <= '0;
    end else if (flush_i) begin
      shift_q <= '0;
    end else begin
      shift_q <= norm_shift(peak_q);
    end
  end

  // HOLD
  // The first sample leaves the line in the cycle the block's shift is registered.
  assign line_in = '{re: in_re_i, im: in_im_i};

  lh_fft_delay #(
      .Depth(Len),
      .Width(LineW)
  ) u_line (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(flush_i),
      .in_i(line_in),
      .in_tag_i(in_tag_i),
      .out_o(line_out),
      .out_tag_o(line_tag),
      .fault_o(fault_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_tag_q <= '0;
      out_tag_q  <= '0;
    end else if (flush_i) begin
      hold_tag_q <= '0;
      out_tag_q  <= '0;
    end else begin
      hold_tag_q <= line_tag;
      out_tag_q <= hold_tag_q;
      out_tag_q.exp <= hold_tag_q.exp + ExpW'(shift_q);
    end
  end

  // SHIFT
  always_ff @(posedge clk_i) begin
    hold_re_q <= line_out.re;
    hold_im_q <= line_out.im;
    out_re_q  <= norm_apply(HelpW'(hold_re_q), shift_q);
    out_im_q  <= norm_apply(HelpW'(hold_im_q), shift_q);
  end

  assign out_re_o  = out_re_q;
  assign out_im_o  = out_im_q;
  assign out_tag_o = out_tag_q;

  // rounding up to 2^17 that the saturation catches
  localparam logic [HelpW-1:0] Overflow = HelpW'(1) << (FftW - 1);
  logic [HelpW-1:0] re_rounded, im_rounded;
  logic saturating;

  assign re_rounded = rhe_var(HelpW'(hold_re_q), shift_q[4:0]);
  assign im_rounded = rhe_var(HelpW'(hold_im_q), shift_q[4:0]);
  assign saturating = hold_tag_q.valid && shift_q > 0 &&
      (re_rounded == Overflow || im_rounded == Overflow);

  `LH_COVER(NormSaturates, saturating, clk_i, rst_ni)
  `LH_ASSERT(NormShiftRange, hold_tag_q.valid |-> (shift_q >= -16 && shift_q <= 9), clk_i, rst_ni)

endmodule
