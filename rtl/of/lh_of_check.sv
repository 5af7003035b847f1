// Result arithmetic on both operand copies, the linear and neighbour checks, and the pass verdict.
`include "lh_assert.svh"

module lh_of_check
  import lh_pkg::*;
  import lh_of_pkg::*;
#(
    parameter int unsigned VerdictDepth = 4  // one per pass id
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           flush_i,
    input  logic           refined_valid_i,
    output logic           refined_ready_o,
    input  lh_of_refined_t refined_i,
    input  lh_of_side_t    side_i,
    input  logic           fchk_valid_i,
    input  lh_fft_chk_t    fchk_i,
    output logic           res_valid_o,
    output lh_of_result_t  res_o
);

  localparam int unsigned EW = 12;  // signed exponent arithmetic
  localparam int unsigned ShiftW = 6;
  localparam int unsigned MaxLeft = 44;  // a nonzero yhat shifted further exceeds any S
  localparam int unsigned MaxBound = 61;  // beyond this the check passes
  localparam int unsigned MantW = FftW + 1;  // signed normalized yhat
  localparam int unsigned CmpW = 64;
  localparam int unsigned BoundW = 64;
  localparam int KeyBias = 2 ** (ExpW - 1) + FftW;
  localparam int YGuard = 3;  // E_Y + 7 - 4
  localparam int EmaxGuard = 1;  // emax + 5 - 4
  localparam int SumOffset = 25;  // S(nc) * 2^(E_Y - 25) is in yhat units
  localparam logic signed [EW-1:0] LeftLimit = EW'(MaxLeft);
  localparam logic signed [EW-1:0] BoundLimit = EW'(MaxBound);
  localparam logic signed [EW-1:0] RightLimit = -EW'(MantW);

  typedef enum logic [1:0] {
    Idle,
    Run,
    Verdict
  } state_e;

  state_e state_q;

  // RESULT ARITHMETIC
  // The second instance takes the second copies of the operands and the other peak search's
  // index.
  logic   start;
  logic first_ready, second_ready;
  logic first_valid, second_valid;
  lh_of_refined_t second_in;
  lh_of_result_t first_res, second_res;

  always_comb begin
    second_in = refined_i;
    second_in.ctx.ex = ~refined_i.ctx.dup.ex;
    second_in.ctx.hdr = ~refined_i.ctx.dup.hdr;
    second_in.ctx.sumx = refined_i.ctx.dup.sumx;
    second_in.nc = side_i.nc_dup;
  end

  assign start = (state_q == Idle) && refined_valid_i && first_ready && second_ready && !flush_i;

  lh_of_result u_result (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(flush_i),
      .refined_valid_i(start),
      .refined_ready_o(first_ready),
      .refined_i(refined_i),
      .res_valid_o(first_valid),
      .res_o(first_res)
  );

  lh_of_result #(
      .HoldOperands(1'b0)
  ) u_result_dup (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(flush_i),
      .refined_valid_i(start),
      .refined_ready_o(second_ready),
      .refined_i(second_in),
      .res_valid_o(second_valid),
      .res_o(second_res)
  );

  // VERDICTS OF THE TRANSFORM
  logic chk_valid;
  logic chk_pop;
  lh_fft_chk_t chk;
  logic chk_in_ready;

  lh_fifo #(
      .Width($bits(lh_fft_chk_t)),
      .Depth(VerdictDepth)
  ) u_verdicts (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(flush_i),
      .in_valid_i(fchk_valid_i && !flush_i),
      .in_ready_o(chk_in_ready),
      .in_data_i(fchk_i),
      .out_valid_o(chk_valid),
      .out_ready_i(chk_pop),
      .out_data_o(chk),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // SEQUENCE
  // Both instances take the same number of cycles on clean operands. An upset that delays one
  // of them holds the verdict until both are done.
  logic first_done_q, second_done_q;
  logic deliver;

  assign deliver = (state_q == Verdict) && chk_valid && !flush_i;
  assign chk_pop = deliver;
  assign refined_ready_o = deliver;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= Idle;
      first_done_q <= 1'b0;
      second_done_q <= 1'b0;
    end else if (flush_i) begin
      state_q <= Idle;
      first_done_q <= 1'b0;
      second_done_q <= 1'b0;
    end else begin
      unique case (state_q)
        Idle: begin
          if (start) state_q <= Run;
          first_done_q  <= 1'b0;
          second_done_q <= 1'b0;
        end
        Run: begin
          if (first_valid) first_done_q <= 1'b1;
          if (second_valid) second_done_q <= 1'b1;
          if ((first_done_q || first_valid) && (second_done_q || second_valid)) state_q <= Verdict;
        end
        Verdict: begin
          if (deliver) state_q <= Idle;
        end
        default: state_q <= Idle;
      endcase
    end
  end

  // LINEAR CHECK
  // The three stages run freely on the held refinement output and settle long before the
  // verdict is taken.
  logic signed [EW-1:0] e_y, emax, t_min, t_low, t;
  logic signed [EW-1:0] y_exp;
  logic [KeyW-2:0] key_abs;
  logic signed [MantW-1:0] mant;

  assign e_y = EW'(refined_i.ctx.ex) + EW'(refined_i.ctx.hdr.h_exp) + EW'(int'(YpShift));
  assign emax = EW'(side_i.peak.emax);
  assign t_min = (e_y + EW'(YGuard) < emax + EW'(EmaxGuard)) ? e_y + EW'(YGuard) :
      emax + EW'(EmaxGuard);
  assign t_low = e_y - EW'(SumOffset);
  assign t = (t_min > t_low) ? t_min : t_low;
  assign key_abs = (KeyW - 1)'(side_i.peak.key[KeyW-1] ? -side_i.peak.key : side_i.peak.key);
  assign y_exp = EW'({1'b0, key_abs[KeyW-2:FftW]}) - EW'(KeyBias);
  assign mant = side_i.peak.key[KeyW-1] ? -MantW'(key_abs[FftW-1:0]) : MantW'(key_abs[FftW-1:0]);

  logic [ShiftW-1:0] sum_shift_q;
  logic signed [EW-1:0] mant_shift_q;
  logic [ShiftW-1:0] bound_y_q;
  logic signed [EW-1:0] bound_emax_q;
  logic signed [SW-1:0] sum_q;
  logic signed [MantW-1:0] mant_q;
  logic signed [NeighbourW-1:0] neighbours_dup_q;
  logic signed [NeighbourW-1:0] neighbours_q;

  always_ff @(posedge clk_i) begin
    sum_shift_q <= ShiftW'(t - t_low);
    mant_shift_q <= y_exp - t;
    bound_y_q <= ShiftW'(e_y + EW'(YGuard + 4) - t);
    bound_emax_q <= emax + EW'(EmaxGuard + 4) - t;
    sum_q <= refined_i.sums[CandReach];
    mant_q <= mant;
    neighbours_dup_q <= refined_i.neighbours;
    neighbours_q <= NeighbourW'(signed'(refined_i.sums[0])) +
        NeighbourW'(signed'(refined_i.sums[1])) + NeighbourW'(signed'(refined_i.sums[3])) +
        NeighbourW'(signed'(refined_i.sums[4]));
  end

  // Shifts beyond the limits decide the compare by themselves, because |S| < 2^58 and a
  // nonzero normalized yhat is at least 2^17.
  logic signed [CmpW-1:0] u_q, v_q;
  logic [BoundW-1:0] bound_q;
  logic too_far_q;
  logic neighbour_fail_q;

  always_ff @(posedge clk_i) begin
    u_q <= CmpW'(sum_q >>> sum_shift_q);
    too_far_q <= (mant_shift_q > LeftLimit) && (mant_q != '0) && (bound_emax_q <= BoundLimit);
    if (mant_shift_q > LeftLimit) begin
      v_q <= '0;
    end else if (mant_shift_q >= 0) begin
      v_q <= CmpW'(mant_q) <<< mant_shift_q[ShiftW-1:0];
    end else if (mant_shift_q < RightLimit) begin
      v_q <= mant_q[MantW-1] ? '1 : '0;
    end else begin
      v_q <= CmpW'(mant_q >>> (-mant_shift_q));
    end
    if (bound_emax_q > BoundLimit) begin
      bound_q <= '1;
    end else begin
      bound_q <= (BoundW'(1) << bound_y_q) + ((bound_emax_q < 0) ? '0 :
          (BoundW'(1) << bound_emax_q[ShiftW-1:0]));
    end
    neighbour_fail_q <= (neighbours_dup_q != neighbours_q);
  end

  logic signed [CmpW-1:0] diff;
  logic [CmpW-1:0] diff_abs;
  logic linear_fail_q;

  assign diff = u_q - v_q;
  assign diff_abs = diff[CmpW-1] ? CmpW'(-diff) : CmpW'(diff);

  always_ff @(posedge clk_i) begin
    linear_fail_q <= too_far_q || (diff_abs > CmpW'(bound_q));
  end

  // VERDICT
  // The two results are compared as the first is loaded into the output register. Only an
  // upset of that register in the one cycle it holds the result goes unseen.
  logic runs_differ;
  logic fail;

  assign runs_differ = (first_res != second_res);
  assign fail = chk.fwd_fail || chk.inv_fail || (chk.id != first_res.id) || linear_fail_q ||
      neighbour_fail_q || runs_differ || side_i.mismatch || (side_i.peak.id != first_res.id) ||
      refined_i.perr || refined_i.ctx.fail;

  logic res_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
      res_o <= '0;
    end else if (flush_i) begin
      res_valid_q <= 1'b0;
      res_o <= '0;
    end else begin
      res_valid_q <= deliver;
      if (deliver) begin
        res_o <= first_res;
        res_o.check_fail <= fail;
      end
    end
  end

  // A result loaded in the cycle before a flush would otherwise leave in its first cycle.
  assign res_valid_o = res_valid_q && !flush_i;

  `LH_ASSERT(VerdictNoOverflow, (fchk_valid_i && !flush_i) |-> chk_in_ready, clk_i, rst_ni)
  `LH_ASSERT(VerdictInOrder, deliver |-> (chk.id == first_res.id), clk_i, rst_ni)
  `LH_ASSERT(RefinedHeldForCheck, (state_q != Idle && !flush_i) |-> refined_valid_i, clk_i, rst_ni)
  `LH_ASSERT(RefinedStable,
             (refined_valid_i && !refined_ready_o) |=> (flush_i || (refined_valid_i && $stable
             (refined_i))), clk_i, rst_ni)

endmodule
