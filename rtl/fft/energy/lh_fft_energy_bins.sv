// Weighted energy of one spectrum stream in pair order, with its frame exponent.
`include "lh_assert.svh"

module lh_fft_energy_bins
  import lh_pkg::*;
#(
    parameter int unsigned PartW = XW,
    parameter int unsigned SumW  = 53
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      flush_i,
    input  logic                      valid_i,
    input  logic                      last_i,
    input  logic        [PassIdW-1:0] id_i,
    input  logic        [   BinW-1:0] bin_i,
    input  logic signed [  PartW-1:0] re_i,
    input  logic signed [  PartW-1:0] im_i,
    input  logic signed [   ExpW-1:0] exp_i,
    output logic                      done_o,    // one cycle, with the outputs below
    output logic        [PassIdW-1:0] id_o,
    output logic        [   SumW-1:0] sum_o,
    output logic signed [   ExpW-1:0] exp_o,     // exponent of the first bin
    output logic                      exp_bad_o  // a later bin had another exponent
);

  localparam int unsigned PowerW = 2 * PartW;
  localparam int unsigned LoW = PartW / 2;  // a part is split as hi 2^LoW + lo, lo unsigned
  localparam int unsigned HiProdW = 2 * PartW - LoW;
  localparam int unsigned LoProdW = PartW + LoW + 1;
  localparam int unsigned EdgeBin = FftN;

  logic in_valid_q;
  logic in_last_q;
  logic in_edge_q;
  logic [PassIdW-1:0] in_id_q;
  logic signed [PartW-1:0] in_re_q, in_im_q;
  logic signed [ExpW-1:0] in_exp_q;
  logic part_valid_q;
  logic part_last_q;
  logic part_edge_q;
  logic [PassIdW-1:0] part_id_q;
  logic signed [HiProdW-1:0] re_hi_q, im_hi_q;  // hi part times the whole part
  logic signed [LoProdW-1:0] re_lo_q, im_lo_q;
  logic signed [ExpW-1:0] part_exp_q;
  logic sq_valid_q;
  logic sq_last_q;
  logic [PassIdW-1:0] sq_id_q;
  logic [PowerW:0] sq_q;
  logic signed [ExpW-1:0] sq_exp_q;
  logic [SumW-1:0] acc_q;
  logic first_q;
  logic signed [ExpW-1:0] exp_q;
  logic exp_bad_q;
  logic [PassIdW-1:0] frame_id_q;

  logic [PowerW-1:0] power;
  logic [SumW-1:0] sum;
  logic signed [ExpW-1:0] frame_exp;
  logic frame_exp_bad;

  // SQUARES
  // Bins 0 and 1024 count once, every other bin twice. Each square is registered as two
  // partial products before the sum, to keep the multipliers short and in a cycle of their
  // own.
  // The sum is exact modulo 2^PowerW, and the power fits.
  assign power = (PowerW'(re_hi_q) <<< LoW) + PowerW'(re_lo_q) + (PowerW'(im_hi_q) <<< LoW) +
      PowerW'(im_lo_q);

  // SUM
  assign sum = (first_q ? '0 : acc_q) + SumW'(sq_q);
  assign frame_exp = first_q ? sq_exp_q : exp_q;
  assign frame_exp_bad = !first_q && (exp_bad_q || (sq_exp_q != exp_q));

  // Only the valid and first flags are cleared, and the data registers behind them have no
  // reset.
  task automatic clear_stages();
    in_valid_q   <= 1'b0;
    part_valid_q <= 1'b0;
    sq_valid_q   <= 1'b0;
    first_q      <= 1'b1;
  endtask

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_stages();
    end else if (flush_i) begin
      clear_stages();
    end else begin
      in_valid_q   <= valid_i;
      part_valid_q <= in_valid_q;
      sq_valid_q   <= part_valid_q;
      if (sq_valid_q) first_q <= sq_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      in_last_q <= last_i;
      in_edge_q <= (bin_i == '0) || (bin_i == BinW'(EdgeBin));
      in_id_q   <= id_i;
      in_re_q   <= re_i;
      in_im_q   <= im_i;
      in_exp_q  <= exp_i;
    end

    if (in_valid_q) begin
      part_last_q <= in_last_q;
      part_edge_q <= in_edge_q;
      part_id_q   <= in_id_q;
      re_hi_q     <= $signed(in_re_q[PartW-1:LoW]) * in_re_q;
      re_lo_q     <= $signed({1'b0, in_re_q[LoW-1:0]}) * in_re_q;
      im_hi_q     <= $signed(in_im_q[PartW-1:LoW]) * in_im_q;
      im_lo_q     <= $signed({1'b0, in_im_q[LoW-1:0]}) * in_im_q;
      part_exp_q  <= in_exp_q;
    end

    if (part_valid_q) begin
      sq_last_q <= part_last_q;
      sq_id_q   <= part_id_q;
      sq_q      <= part_edge_q ? (PowerW + 1)'(power) : {power, 1'b0};
      sq_exp_q  <= part_exp_q;
    end

    if (sq_valid_q) begin
      acc_q      <= sum;
      exp_q      <= frame_exp;
      exp_bad_q  <= frame_exp_bad;
      frame_id_q <= sq_id_q;
    end
  end

  assign done_o    = sq_valid_q && sq_last_q;
  assign id_o      = sq_id_q;
  assign sum_o     = sum;
  assign exp_o     = frame_exp;
  assign exp_bad_o = frame_exp_bad;

  `LH_ASSERT(IdSteady, sq_valid_q && !first_q |-> sq_id_q == frame_id_q, clk_i, rst_ni)
  `LH_ASSERT_KNOWN(DoneKnown, done_o, clk_i, rst_ni)

endmodule
