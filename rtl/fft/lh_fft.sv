// Shared transform pipeline for the forward real transform and its inverse.
`include "lh_assert.svh"

module lh_fft
  import lh_pkg::*;
  import lh_fft_arith_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         flush_i,
    input  logic         win_valid_i,
    output logic         win_ready_o,
    input  lh_win_beat_t win_i,
    output logic         xbin_valid_o,
    input  logic         xbin_ready_i,
    output lh_xbin_t     xbin_o,
    input  logic         ybin_valid_i,
    output logic         ybin_ready_o,
    input  lh_ybin_t     ybin_i,
    output logic         ysmp_valid_o,
    output lh_ysmp_t     ysmp_o,
    output logic         chk_valid_o,
    output lh_fft_chk_t  chk_o
);

  localparam int unsigned NumPairs = 5;

  // FLUSH
  // The flush is registered once on entry, so the whole unit flushes one cycle after flush_i.
  // The port masks take a copy of that register, because the buffer tree of its thousands of
  // clears made them miss the cycle. The copy is held inverted so that synthesis does not
  // merge it back into flush_q.
  logic flush_q;
  logic live_n_q;  // low while the unit is flushed, for the port masks
  logic input_ready;
  logic split_valid;
  logic isplit_ready;
  logic pipe_valid;
  logic energy_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q  <= 1'b0;
      live_n_q <= 1'b1;
    end else begin
      flush_q  <= flush_i;
      live_n_q <= !flush_i;
    end
  end

  // PORT MASKS
  // The registers behind the ports clear only at the first edge of the flush, so every
  // handshake is masked in each flushed cycle. The incoming valid and ready are masked too, so
  // that a unit takes a beat exactly when its port does.
  assign win_ready_o  = input_ready && live_n_q;
  assign xbin_valid_o = split_valid && live_n_q;
  assign ybin_ready_o = isplit_ready && live_n_q;
  assign ysmp_valid_o = pipe_valid && live_n_q;
  assign chk_valid_o  = energy_valid && live_n_q;

  // INPUT
  logic inv_started;
  logic inv_full;
  logic inv_read;
  logic signed [FftW-1:0] inv_re, inv_im;
  lh_fft_tag_t inv_tag;
  logic split_written;
  logic split_release;
  logic signed [FftW-1:0] pipe_re, pipe_im;
  lh_fft_tag_t pipe_tag;
  logic signed [FftW-1:0] fwd_re, fwd_im;
  lh_fft_tag_t fwd_tag;
  logic [FaultW-1:0] input_fault;
  logic [FaultW-1:0] pipe_fault;
  logic [FaultW-1:0] fault_q;

  lh_fft_input u_input (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(flush_q),
      .win_valid_i(win_valid_i && live_n_q),
      .win_ready_o(input_ready),
      .win_i(win_i),
      .inv_started_i(inv_started),
      .inv_full_i(inv_full),
      .inv_read_o(inv_read),
      .inv_re_i(inv_re),
      .inv_im_i(inv_im),
      .inv_tag_i(inv_tag),
      .written_i(split_written),
      .release_i(split_release),
      .pipe_re_o(pipe_re),
      .pipe_im_o(pipe_im),
      .pipe_tag_o(pipe_tag),
      .fault_o(input_fault)
  );

  // PIPELINE
  lh_fft_pipe #(
      .NumPairs(NumPairs)
  ) u_pipe (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(flush_q),
      .in_re_i(pipe_re),
      .in_im_i(pipe_im),
      .in_tag_i(pipe_tag),
      .fwd_re_o(fwd_re),
      .fwd_im_o(fwd_im),
      .fwd_tag_o(fwd_tag),
      .ysmp_valid_o(pipe_valid),
      .ysmp_o(ysmp_o),
      .fault_o(pipe_fault)
  );

  // SELF-CHECK FAULTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= '0;
    end else if (flush_q) begin
      fault_q <= '0;
    end else begin
      fault_q <= input_fault | pipe_fault;
    end
  end

  // REORDER AND SPLIT
  lh_fft_split u_split (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(flush_q),
      .wr_re_i(fwd_re),
      .wr_im_i(fwd_im),
      .wr_tag_i(fwd_tag),
      .xbin_valid_o(split_valid),
      .xbin_ready_i(xbin_ready_i && live_n_q),
      .xbin_o(xbin_o),
      .written_o(split_written),
      .release_o(split_release)
  );

  // INVERSE SPLIT
  lh_fft_isplit u_isplit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(flush_q),
      .ybin_valid_i(ybin_valid_i && live_n_q),
      .ybin_ready_o(isplit_ready),
      .ybin_i(ybin_i),
      .started_o(inv_started),
      .full_o(inv_full),
      .read_i(inv_read),
      .out_re_o(inv_re),
      .out_im_o(inv_im),
      .out_tag_o(inv_tag)
  );

  // ENERGY CHECKS
  lh_fft_energy u_energy (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(flush_q),
      .win_valid_i(win_valid_i && win_ready_o),
      .win_i(win_i),
      .xbin_valid_i(xbin_valid_o && xbin_ready_i),
      .xbin_i(xbin_o),
      .ybin_valid_i(ybin_valid_i && ybin_ready_o),
      .ybin_i(ybin_i),
      .ysmp_valid_i(ysmp_valid_o),
      .ysmp_i(ysmp_o),
      .fault_i(fault_q),
      .chk_valid_o(energy_valid),
      .chk_o(chk_o)
  );

  `LH_ASSERT(XbinStable, (xbin_valid_o && !xbin_ready_i) |=> (flush_q || (xbin_valid_o && $stable
                         (xbin_o))), clk_i, rst_ni)
  `LH_ASSERT(
      FlushQuiet,
      flush_q |-> !(win_ready_o || ybin_ready_o || xbin_valid_o || ysmp_valid_o || chk_valid_o),
      clk_i, rst_ni)
  `LH_ASSERT(FlushCopies, live_n_q == !flush_q, clk_i, rst_ni)
  `LH_ASSERT_KNOWN(XbinValidKnown, xbin_valid_o, clk_i, rst_ni)
  `LH_ASSERT_KNOWN(YsmpValidKnown, ysmp_valid_o, clk_i, rst_ni)
  `LH_ASSERT_KNOWN(YsmpKnown, ysmp_valid_o ? ysmp_o : '0, clk_i, rst_ni)
  `LH_ASSERT_KNOWN(XbinKnown, xbin_valid_o ? xbin_o : '0, clk_i, rst_ni)

endmodule
