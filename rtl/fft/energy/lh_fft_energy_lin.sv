// Linear check of the forward transform by one-point inverse transforms of the split output.
`include "lh_assert.svh"

module lh_fft_energy_lin
  import lh_pkg::*;
  import lh_cos_pkg::*;
#(
    parameter int unsigned RootW = 20
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     flush_i,
    input  logic                                     win_valid_i,
    input  lh_win_beat_t                             win_i,
    input  logic                                     xbin_valid_i,
    input  lh_xbin_t                                 xbin_i,
    input  logic         [2**PassIdW-1:0][RootW-1:0] root_i,        // floor(sqrt(Sx)) per pass id
    input  logic         [2**PassIdW-1:0]            root_ready_i,
    output logic                                     done_o,
    output logic         [   PassIdW-1:0]            id_o,
    output logic                                     fail_o
);

  localparam int unsigned NumIds = 2 ** PassIdW;
  localparam int unsigned NumOdd = 3;
  localparam int unsigned NumPoints = NumOdd + 1;
  localparam int unsigned PhaseW = $clog2(CosPoints);
  localparam int unsigned ProdW = XW + TwW;
  localparam int unsigned TermW = ProdW + 1;
  localparam int unsigned LoW = XW / 2;  // X is multiplied in two parts, X = Xhi 2^LoW + Xlo
  localparam int unsigned PartW = XW - LoW + TwW;
  localparam int unsigned SumW = 50;  // P_j
  localparam int unsigned ReSumW = 34;  // sum of w Re X, P_0 / 2^16
  localparam int unsigned AbsW = XW + 1;
  localparam int unsigned AbsSumW = 34;  // A
  localparam int unsigned CmpW = 72;
  localparam int unsigned ShiftW = 7;
  localparam int unsigned EdgeBin = FftN;

  // tolerance: 5 (r + 1) 2^(11 - E_X) + 2^(24 - E_X) + 2^25, reference x 2^(27 - E_X)
  localparam int signed ExpMin = -24;
  localparam int signed ExpMax = 8;
  localparam int unsigned Gain = 5;
  localparam int unsigned GainShift = 11;
  localparam int unsigned FloorShift = 24;
  localparam int unsigned BiasShift = 25;
  localparam int unsigned UnitShift = 27;

  typedef logic [PhaseW-1:0] phase_t;
  typedef logic signed [TwW-1:0] trig_t;

  // checkpoint 0 is n = 0, the others are odd
  localparam phase_t OddPoint[NumOdd] = '{11'd1, 11'd51, 11'd507};
  localparam phase_t Point[NumPoints] = '{11'd0, 11'd1, 11'd51, 11'd507};

  function automatic logic [AbsW-1:0] magnitude(input logic signed [XW-1:0] value);
    return value[XW-1] ? AbsW'(-$signed({value[XW-1], value})) : AbsW'(value);
  endfunction

  // WINDOW CAPTURE
  logic win_valid_q;
  logic [PassIdW-1:0] win_id_q;
  logic signed [DiffW-1:0] win_even_q, win_odd_q;
  logic [FftLogN-1:0] beat_q;
  logic [FftLogN-1:0] win_beat_q;
  logic [NumIds-1:0][NumPoints-1:0][DiffW-1:0] sample_tab_q;

  // Reset and flush share one clear task, because the asynchronous reset must stay a branch
  // of its own. Only the valid bits, the beat count and the first flag are cleared in this
  // module. The data registers and the sample table have no reset, because every value is
  // written by its pass before it is read.
  task automatic clear_window();
    win_valid_q <= 1'b0;
    beat_q      <= '0;
  endtask

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_window();
    end else if (flush_i) begin
      clear_window();
    end else begin
      win_valid_q <= win_valid_i;
      if (win_valid_i) beat_q <= win_i.last ? '0 : beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (win_valid_i) begin
      win_id_q   <= win_i.id;
      win_even_q <= win_i.x_even;
      win_odd_q  <= win_i.x_odd;
      win_beat_q <= beat_q;
    end

    if (win_valid_q) begin
      for (int j = 0; j < NumPoints; j++) begin
        if (win_beat_q == Point[j][PhaseW-1:1]) begin
          sample_tab_q[win_id_q][j] <= Point[j][0] ? win_odd_q : win_even_q;
        end
      end
    end
  end

  // STAGE 0 INPUT
  logic v0_q;
  logic last0_q;
  logic [PassIdW-1:0] id0_q;
  logic [BinW-1:0] bin0_q;
  logic signed [XW-1:0] re0_q, im0_q;
  logic signed [ExpW-1:0] exp0_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v0_q <= 1'b0;
    end else if (flush_i) begin
      v0_q <= 1'b0;
    end else begin
      v0_q <= xbin_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (xbin_valid_i) begin
      last0_q <= xbin_i.last;
      id0_q   <= xbin_i.id;
      bin0_q  <= xbin_i.bin;
      re0_q   <= xbin_i.re;
      im0_q   <= xbin_i.im;
      exp0_q  <= xbin_i.exp;
    end
  end

  // STAGE 1 PHASE
  // Each phase is k n_j mod 2048, a product with a constant.
  logic v1_q;
  logic last1_q;
  logic [PassIdW-1:0] id1_q;
  logic signed [XW-1:0] re1_q, im1_q;
  logic signed [ExpW-1:0] exp1_q;
  logic edge1_q;
  logic im_bad1_q;
  logic [AbsW:0] abs1_q;
  phase_t phase1_q[NumOdd];
  logic edge0;

  assign edge0 = (bin0_q == '0) || (bin0_q == BinW'(EdgeBin));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v1_q <= 1'b0;
    end else if (flush_i) begin
      v1_q <= 1'b0;
    end else begin
      v1_q <= v0_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v0_q) begin
      last1_q   <= last0_q;
      id1_q     <= id0_q;
      re1_q     <= re0_q;
      im1_q     <= im0_q;
      exp1_q    <= exp0_q;
      edge1_q   <= edge0;
      im_bad1_q <= edge0 && (im0_q != '0);
      abs1_q    <= (AbsW + 1)'(magnitude(re0_q)) + (AbsW + 1)'(magnitude(im0_q));
      for (int j = 0; j < NumOdd; j++) phase1_q[j] <= PhaseW'(bin0_q * OddPoint[j]);
    end
  end

  // STAGE 2 FOLD
  logic v2_q;
  logic last2_q;
  logic [PassIdW-1:0] id2_q;
  logic signed [XW-1:0] re2_q, im2_q;
  logic signed [ExpW-1:0] exp2_q;
  logic edge2_q;
  logic im_bad2_q;
  logic [AbsW:0] abs2_q;
  cos_fold_t cos_fold2_q[NumOdd];
  cos_fold_t sin_fold2_q[NumOdd];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v2_q <= 1'b0;
    end else if (flush_i) begin
      v2_q <= 1'b0;
    end else begin
      v2_q <= v1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v1_q) begin
      last2_q   <= last1_q;
      id2_q     <= id1_q;
      re2_q     <= re1_q;
      im2_q     <= im1_q;
      exp2_q    <= exp1_q;
      edge2_q   <= edge1_q;
      im_bad2_q <= im_bad1_q;
      abs2_q    <= abs1_q;
      for (int j = 0; j < NumOdd; j++) begin
        cos_fold2_q[j] <= cos_fold(phase1_q[j]);
        sin_fold2_q[j] <= cos_fold(phase1_q[j] - PhaseW'(CosQuarter));
      end
    end
  end

  // STAGE 3 TABLE LOOKUP
  logic v3_q;
  logic last3_q;
  logic [PassIdW-1:0] id3_q;
  logic signed [XW-1:0] re3_q, im3_q;
  logic signed [ExpW-1:0] exp3_q;
  logic edge3_q;
  logic im_bad3_q;
  logic [AbsW:0] abs3_q;
  trig_t cos3_q[NumOdd];
  trig_t sin3_q[NumOdd];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v3_q <= 1'b0;
    end else if (flush_i) begin
      v3_q <= 1'b0;
    end else begin
      v3_q <= v2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v2_q) begin
      last3_q   <= last2_q;
      id3_q     <= id2_q;
      re3_q     <= re2_q;
      im3_q     <= im2_q;
      exp3_q    <= exp2_q;
      edge3_q   <= edge2_q;
      im_bad3_q <= im_bad2_q;
      abs3_q    <= abs2_q;
      for (int j = 0; j < NumOdd; j++) begin
        cos3_q[j] <= cos_folded(cos_fold2_q[j]);
        sin3_q[j] <= cos_folded(sin_fold2_q[j]);
      end
    end
  end

  // STAGE 4 PRODUCTS
  logic v4_q;
  logic last4_q;
  logic [PassIdW-1:0] id4_q;
  logic signed [XW-1:0] re4_q;
  logic signed [ExpW-1:0] exp4_q;
  logic edge4_q;
  logic im_bad4_q;
  logic [AbsW:0] abs4_q;
  logic signed [PartW-1:0] prod_c_hi4_q[NumOdd];
  logic signed [PartW-1:0] prod_c_lo4_q[NumOdd];
  logic signed [PartW-1:0] prod_s_hi4_q[NumOdd];
  logic signed [PartW-1:0] prod_s_lo4_q[NumOdd];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v4_q <= 1'b0;
    end else if (flush_i) begin
      v4_q <= 1'b0;
    end else begin
      v4_q <= v3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v3_q) begin
      last4_q   <= last3_q;
      id4_q     <= id3_q;
      re4_q     <= re3_q;
      exp4_q    <= exp3_q;
      edge4_q   <= edge3_q;
      im_bad4_q <= im_bad3_q;
      abs4_q    <= abs3_q;
      for (int j = 0; j < NumOdd; j++) begin
        prod_c_hi4_q[j] <= $signed(re3_q[XW-1:LoW]) * cos3_q[j];
        prod_c_lo4_q[j] <= $signed({1'b0, re3_q[LoW-1:0]}) * cos3_q[j];
        prod_s_hi4_q[j] <= $signed(im3_q[XW-1:LoW]) * sin3_q[j];
        prod_s_lo4_q[j] <= $signed({1'b0, im3_q[LoW-1:0]}) * sin3_q[j];
      end
    end
  end

  // STAGE 5 DIFFERENCE
  logic v5_q;
  logic last5_q;
  logic [PassIdW-1:0] id5_q;
  logic signed [XW-1:0] re5_q;
  logic signed [ExpW-1:0] exp5_q;
  logic edge5_q;
  logic im_bad5_q;
  logic [AbsW:0] abs5_q;
  logic signed [TermW-1:0] term5_q[NumOdd];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v5_q <= 1'b0;
    end else if (flush_i) begin
      v5_q <= 1'b0;
    end else begin
      v5_q <= v4_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v4_q) begin
      last5_q   <= last4_q;
      id5_q     <= id4_q;
      re5_q     <= re4_q;
      exp5_q    <= exp4_q;
      edge5_q   <= edge4_q;
      im_bad5_q <= im_bad4_q;
      abs5_q    <= abs4_q;
      for (int j = 0; j < NumOdd; j++) begin
        term5_q[j] <= (TermW'(prod_c_hi4_q[j]) <<< LoW) + TermW'(prod_c_lo4_q[j]) -
            (TermW'(prod_s_hi4_q[j]) <<< LoW) - TermW'(prod_s_lo4_q[j]);
      end
    end
  end

  // STAGE 6 ACCUMULATE
  // Bins 0 and 1024 count once, every other bin twice.
  logic signed [SumW-1:0] sum_q[NumOdd];
  logic signed [ReSumW-1:0] re_sum_q;
  logic [AbsSumW-1:0] abs_sum_q;
  logic im_bad_q;
  logic signed [ExpW-1:0] exp_q;
  logic first_q;
  logic [PassIdW-1:0] frame_id_q;
  logic signed [SumW-1:0] sum_next[NumOdd];
  logic signed [ReSumW-1:0] re_sum_next;
  logic [AbsSumW-1:0] abs_sum_next;
  logic im_bad_next;
  logic signed [ExpW-1:0] exp_next;
  logic frame_done;

  always_comb begin
    for (int j = 0; j < NumOdd; j++) begin
      sum_next[j] = (first_q ? '0 : sum_q[j])
                  + (edge5_q ? SumW'(term5_q[j]) : (SumW'(term5_q[j]) <<< 1));
    end
    re_sum_next = (first_q ? '0 : re_sum_q) + (edge5_q ? ReSumW'(re5_q) : (ReSumW'(re5_q) <<< 1));
    abs_sum_next = (first_q ? '0 : abs_sum_q)
                 + (edge5_q ? AbsSumW'(abs5_q) : (AbsSumW'(abs5_q) << 1));
    im_bad_next = (!first_q && im_bad_q) || im_bad5_q;
    exp_next = first_q ? exp5_q : exp_q;
  end

  assign frame_done = v5_q && last5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
    end else if (flush_i) begin
      first_q <= 1'b1;
    end else if (v5_q) begin
      first_q <= last5_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v5_q) begin
      for (int j = 0; j < NumOdd; j++) sum_q[j] <= sum_next[j];
      re_sum_q   <= re_sum_next;
      abs_sum_q  <= abs_sum_next;
      im_bad_q   <= im_bad_next;
      exp_q      <= exp_next;
      frame_id_q <= id5_q;
    end
  end

  // COMPARE
  // Stage one takes the totals, stage two forms the tolerance and the references, stage three
  // the deviations and bounds, and stage four the verdict.
  logic c1_valid_q;
  logic [PassIdW-1:0] c1_id_q;
  logic signed [SumW-1:0] c1_sum_q[NumPoints];
  logic [AbsSumW-1:0] c1_abs_q;
  logic c1_bad_q;
  logic signed [ExpW-1:0] c1_exp_q;
  logic [RootW-1:0] c1_root_q;
  logic c1_ready_q;
  logic c2_valid_q;
  logic [PassIdW-1:0] c2_id_q;
  logic signed [SumW-1:0] c2_sum_q[NumPoints];
  logic signed [CmpW-1:0] c2_ref_q[NumPoints];
  logic [CmpW-1:0] c2_tol_q;
  logic [AbsSumW-1:0] c2_abs_q;
  logic c2_bad_q;
  logic c3_valid_q;
  logic [PassIdW-1:0] c3_id_q;
  logic [CmpW-1:0] c3_dev_q[NumPoints];
  logic [CmpW-1:0] c3_bound_q[NumPoints];
  logic c3_bad_q;
  logic done_q;
  logic [PassIdW-1:0] id_q;
  logic fail_q;

  logic c_range_ok;
  logic signed [ExpW-1:0] c_exp;
  logic [ShiftW-1:0] c_gain_shift;
  logic [ShiftW-1:0] c_floor_shift;
  logic [ShiftW-1:0] c_unit_shift;
  logic [CmpW-1:0] c_root_term;
  logic signed [CmpW-1:0] c_diff[NumPoints];
  logic [NumPoints-1:0] c_over;

  assign c_range_ok = (c1_exp_q >= ExpW'(ExpMin)) && (c1_exp_q <= ExpW'(ExpMax));
  assign c_exp = (c1_exp_q < ExpW'(ExpMin)) ? ExpW'(ExpMin)
               : (c1_exp_q > ExpW'(ExpMax)) ? ExpW'(ExpMax) : c1_exp_q;
  assign c_gain_shift = ShiftW'(ExpW'(GainShift) - c_exp);
  assign c_floor_shift = ShiftW'(ExpW'(FloorShift) - c_exp);
  assign c_unit_shift = ShiftW'(ExpW'(UnitShift) - c_exp);
  assign c_root_term = CmpW'(Gain) * (CmpW'(c1_root_q) + 1'b1);

  always_comb begin
    for (int j = 0; j < NumPoints; j++) begin
      c_diff[j] = CmpW'(c2_sum_q[j]) - c2_ref_q[j];
      c_over[j] = (c3_dev_q[j] > c3_bound_q[j]);
    end
  end

  task automatic clear_compare();
    c1_valid_q <= 1'b0;
    c2_valid_q <= 1'b0;
    c3_valid_q <= 1'b0;
    done_q     <= 1'b0;
  endtask

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_compare();
    end else if (flush_i) begin
      clear_compare();
    end else begin
      c1_valid_q <= frame_done;
      c2_valid_q <= c1_valid_q;
      c3_valid_q <= c2_valid_q;
      done_q     <= c3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_done) begin
      c1_id_q     <= id5_q;
      c1_sum_q[0] <= SumW'(re_sum_next) <<< TwFrac;
      for (int j = 0; j < NumOdd; j++) c1_sum_q[j+1] <= sum_next[j];
      c1_abs_q   <= abs_sum_next;
      c1_bad_q   <= im_bad_next;
      c1_exp_q   <= exp_next;
      c1_root_q  <= root_i[id5_q];
      c1_ready_q <= root_ready_i[id5_q];
    end

    if (c1_valid_q) begin
      c2_id_q <= c1_id_q;
      c2_tol_q <= (c_root_term << c_gain_shift) + (CmpW'(1) << c_floor_shift)
                + (CmpW'(1) << BiasShift);
      c2_abs_q <= c1_abs_q;
      c2_bad_q <= c1_bad_q || !c_range_ok || !c1_ready_q;
      for (int j = 0; j < NumPoints; j++) begin
        c2_sum_q[j] <= c1_sum_q[j];
        c2_ref_q[j] <= CmpW'($signed(sample_tab_q[c1_id_q][j])) <<< c_unit_shift;
      end
    end

    if (c2_valid_q) begin
      c3_id_q  <= c2_id_q;
      c3_bad_q <= c2_bad_q;
      for (int j = 0; j < NumPoints; j++) begin
        c3_dev_q[j]   <= (c_diff[j][CmpW-1] ? -c_diff[j] : c_diff[j]) << 1;
        // the table values for n = 0 are exact
        c3_bound_q[j] <= (c2_tol_q << 1) + ((j == 0) ? '0 : CmpW'(c2_abs_q));
      end
    end

    if (c3_valid_q) begin
      id_q   <= c3_id_q;
      fail_q <= c3_bad_q || (|c_over);
    end
  end

  assign done_o = done_q;
  assign id_o   = id_q;
  assign fail_o = fail_q;

  // ASSERTIONS
  `LH_ASSERT(IdSteady, v5_q && !first_q |-> id5_q == frame_id_q, clk_i, rst_ni)
  `LH_ASSERT(RootReady, c1_valid_q |-> c1_ready_q, clk_i, rst_ni)
  `LH_ASSERT_KNOWN(DoneKnown, done_o, clk_i, rst_ni)
  `LH_ASSERT_KNOWN(FailKnown, done_o ? fail_o : 1'b0, clk_i, rst_ni)
  `LH_COVER(LinearFail, done_o && fail_o, clk_i, rst_ni)

endmodule
