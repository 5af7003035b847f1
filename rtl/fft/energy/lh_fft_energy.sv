// Energy and linear checks of the transform, one verdict per pass.
`include "lh_assert.svh"

module lh_fft_energy
  import lh_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              flush_i,
    input  logic                              win_valid_i,
    input  lh_win_beat_t                      win_i,
    input  logic                              xbin_valid_i,
    input  lh_xbin_t                          xbin_i,
    input  logic                              ybin_valid_i,
    input  lh_ybin_t                          ybin_i,
    input  logic                              ysmp_valid_i,
    input  lh_ysmp_t                          ysmp_i,
    input  logic         [2**(PassIdW+1)-1:0] fault_i,       // self-check faults by {inv, id}
    output logic                              chk_valid_o,
    output lh_fft_chk_t                       chk_o
);

  localparam int unsigned NumIds = 2 ** PassIdW;
  localparam int unsigned WinSqW = 2 * DiffW;  // x^2
  localparam int unsigned SxW = 40;  // sum of x^2
  localparam int unsigned SxRootW = SxW / 2;
  localparam int unsigned SumXW = 53;
  localparam int unsigned SumYW = 57;
  localparam int unsigned EinShift = 9;
  localparam int unsigned EinW = SumYW + EinShift;  // Ein in units of 4^E_Y
  localparam int unsigned EinRootW = EinW / 2;
  localparam int unsigned OSqW = 2 * FftW;  // |o|^2
  localparam int unsigned EoutW = 70;  // saturating, far above Ein plus tolerance
  localparam int unsigned CmpW = 72;
  localparam int unsigned FwdTolW = 49;
  localparam int unsigned InvTolW = 62;

  // forward tolerance: 80 (r + 1) 2^(E' + 12) + 2^(2 E' + 28), in units of 2^-12
  localparam int signed FwdFloor = -6;
  localparam int signed FwdExpMin = -24;
  localparam int signed FwdExpMax = 8;
  localparam int unsigned FwdGain = 80;
  localparam int unsigned FwdUnitShift = 12;
  localparam int unsigned FwdBiasShift = 28;

  // inverse tolerance: 1024 (r + 1) 2^d + 2^(24 + 2 d), in units of 4^E_Y
  localparam int unsigned InvGainShift = 10;
  localparam int unsigned InvBiasShift = 24;
  localparam int signed InvSpan = 17;


  typedef logic signed [ExpW:0] exp_wide_t;  // one bit more for differences

  // WINDOW ENERGY
  logic win_valid_q;
  logic win_last_q;
  logic [PassIdW-1:0] win_id_q;
  logic signed [DiffW-1:0] win_even_q, win_odd_q;
  logic sq_valid_q;
  logic sq_last_q;
  logic [PassIdW-1:0] sq_id_q;
  logic [WinSqW-1:0] win_even_sq_q, win_odd_sq_q;
  logic [SxW-1:0] sx_acc_q;
  logic sx_first_q;
  logic [SxW-1:0] sx_sum;
  logic sx_done;
  logic signed [WinSqW-1:0] even_sq, odd_sq;

  assign even_sq = win_even_q * win_even_q;
  assign odd_sq  = win_odd_q * win_odd_q;

  // Reset and flush share one clear task, because the asynchronous reset must stay a branch
  // of its own. Only the valid and first flags are cleared. The data registers behind them
  // have no reset, which keeps them off the reset and flush trees.
  task automatic clear_window();
    win_valid_q <= 1'b0;
    sq_valid_q  <= 1'b0;
    sx_first_q  <= 1'b1;
  endtask

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_window();
    end else if (flush_i) begin
      clear_window();
    end else begin
      win_valid_q <= win_valid_i;
      sq_valid_q  <= win_valid_q;
      if (sq_valid_q) sx_first_q <= sq_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (win_valid_i) begin
      win_last_q <= win_i.last;
      win_id_q   <= win_i.id;
      win_even_q <= win_i.x_even;
      win_odd_q  <= win_i.x_odd;
    end
    if (win_valid_q) begin
      sq_last_q <= win_last_q;
      sq_id_q <= win_id_q;
      win_even_sq_q <= $unsigned(even_sq);
      win_odd_sq_q <= $unsigned(odd_sq);
    end
    if (sq_valid_q) sx_acc_q <= sx_sum;
  end

  // The two squares are added in the accumulator, to keep the adder out of the square's cycle.
  assign sx_sum  = (sx_first_q ? '0 : sx_acc_q) + SxW'(win_even_sq_q) + SxW'(win_odd_sq_q);
  assign sx_done = sq_valid_q && sq_last_q;

  // WINDOW ROOT
  logic sx_root_done;
  logic [SxRootW-1:0] sx_root;
  logic [PassIdW-1:0] sx_root_id;
  logic sx_root_busy;
  logic [NumIds-1:0][SxW-1:0] sx_tab_q;
  logic [NumIds-1:0][SxRootW-1:0] sx_root_tab_q;
  logic [NumIds-1:0] sx_ready_q;

  lh_fft_energy_isqrt #(
      .ValueW(SxW),
      .TagW  (PassIdW)
  ) u_sx_root (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .start_i(sx_done),
      .value_i(sx_sum),
      .tag_i  (sq_id_q),
      .busy_o (sx_root_busy),
      .done_o (sx_root_done),
      .root_o (sx_root),
      .tag_o  (sx_root_id)
  );

  // XBIN ENERGY
  logic sumx_done;
  logic [PassIdW-1:0] sumx_id;
  logic [SumXW-1:0] sumx;
  logic signed [ExpW-1:0] ex;
  logic ex_bad;

  lh_fft_energy_bins #(
      .PartW(XW),
      .SumW (SumXW)
  ) u_sumx (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .flush_i  (flush_i),
      .valid_i  (xbin_valid_i),
      .last_i   (xbin_i.last),
      .id_i     (xbin_i.id),
      .bin_i    (xbin_i.bin),
      .re_i     (xbin_i.re),
      .im_i     (xbin_i.im),
      .exp_i    (xbin_i.exp),
      .done_o   (sumx_done),
      .id_o     (sumx_id),
      .sum_o    (sumx),
      .exp_o    (ex),
      .exp_bad_o(ex_bad)
  );

  // FORWARD COMPARE
  // Stage one forms the tolerance, stage two the bounds and stage three the verdict.
  logic fc1_valid_q;
  logic [PassIdW-1:0] fc1_id_q;
  logic [SumXW-1:0] fc1_sumx_q;
  logic [SxW-1:0] fc1_sx_q;
  logic [SxRootW-1:0] fc1_root_q;
  logic fc1_ready_q;
  logic signed [ExpW-1:0] fc1_exp_q;
  logic fc1_bad_q;
  logic fct_valid_q;  // tolerance stage
  logic [PassIdW-1:0] fct_id_q;
  logic fct_bad_q;
  logic [FwdTolW-1:0] fct_tol_q;
  logic [CmpW-1:0] fct_energy_q;
  logic [CmpW-1:0] fct_lhs_q;
  logic [5:0] fct_right_q;
  logic fc2_valid_q;
  logic [PassIdW-1:0] fc2_id_q;
  logic fc2_bad_q;
  logic signed [CmpW-1:0] fc2_lo_q, fc2_hi_q;
  logic [CmpW-1:0] fc2_quot_q;
  logic fc2_rem_q;
  logic fc3_valid_q;
  logic [PassIdW-1:0] fc3_id_q;
  logic fc3_fail_q;
  logic [NumIds-1:0] fwd_fail_q;
  logic [NumIds-1:0] fwd_ready_q;

  logic fc_start;
  logic fc_range_ok;
  logic signed [ExpW-1:0] fc_exp_clamped;
  logic signed [ExpW-1:0] fc_exp_tol;
  logic [5:0] fc_lin_shift;
  logic [5:0] fc_bias_shift;
  logic [5:0] fc_left;
  logic [5:0] fc_right;
  logic [SxRootW:0] fc_root1;
  logic [FwdTolW-1:0] fc_tol;
  logic [CmpW-1:0] fc_energy;
  logic [CmpW-1:0] fc_quot;
  logic fc_rem;
  logic fc_lower_ok, fc_upper_ok;

  assign fc_start = sumx_done;

  assign fc_range_ok = (fc1_exp_q >= ExpW'(FwdExpMin)) && (fc1_exp_q <= ExpW'(FwdExpMax));
  assign fc_exp_clamped = (fc1_exp_q < ExpW'(FwdExpMin)) ? ExpW'(FwdExpMin)
                        : (fc1_exp_q > ExpW'(FwdExpMax)) ? ExpW'(FwdExpMax) : fc1_exp_q;
  assign fc_exp_tol = (fc_exp_clamped < ExpW'(FwdFloor)) ? ExpW'(FwdFloor) : fc_exp_clamped;
  assign fc_lin_shift = 6'(fc_exp_tol + ExpW'(FwdUnitShift));
  assign fc_bias_shift = 6'(2 * fc_exp_tol + ExpW'(FwdBiasShift));
  // EX 2^12 = SX 2^(2 E_X + 1), so the side with the negative power is shifted instead
  assign fc_left = (fc_exp_clamped >= 0) ? 6'(2 * fc_exp_clamped + 1) : 6'd0;
  assign fc_right = (fc_exp_clamped < 0) ? 6'(-2 * fc_exp_clamped - 1) : 6'd0;
  assign fc_root1 = {1'b0, fc1_root_q} + 1'b1;
  assign fc_tol = ((FwdTolW'(fc_root1) * FwdTolW'(FwdGain)) << fc_lin_shift)
                + (FwdTolW'(1) << fc_bias_shift);
  assign fc_energy = CmpW'(fc1_sx_q) << FwdUnitShift;

  // lo 2^u <= lhs <= hi 2^u, compared as lo <= floor(lhs / 2^u) and ceil(lhs / 2^u) <= hi
  // The quotient is formed beside the bounds, so the last stage only compares.
  assign fc_quot = fct_lhs_q >> fct_right_q;
  assign fc_rem = |(fct_lhs_q & ~({CmpW{1'b1}} << fct_right_q));
  assign fc_lower_ok = (fc2_lo_q <= $signed(fc2_quot_q));
  assign fc_upper_ok = ($signed(fc2_quot_q + CmpW'(fc2_rem_q)) <= fc2_hi_q);

  task automatic clear_forward_compare();
    fc1_valid_q <= 1'b0;
    fct_valid_q <= 1'b0;
    fc2_valid_q <= 1'b0;
    fc3_valid_q <= 1'b0;
  endtask

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_forward_compare();
    end else if (flush_i) begin
      clear_forward_compare();
    end else begin
      fc1_valid_q <= fc_start;
      fct_valid_q <= fc1_valid_q;
      fc2_valid_q <= fct_valid_q;
      fc3_valid_q <= fc2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fc_start) begin
      // The tables are read here to keep their multiplexers off the tolerance path.
      fc1_id_q    <= sumx_id;
      fc1_sumx_q  <= sumx;
      fc1_sx_q    <= sx_tab_q[sumx_id];
      fc1_root_q  <= sx_root_tab_q[sumx_id];
      fc1_ready_q <= sx_ready_q[sumx_id];
      fc1_exp_q   <= ex;
      fc1_bad_q   <= ex_bad;
    end

    // The tolerance is registered before the bounds, to split the shifts from the adds.
    if (fc1_valid_q) begin
      fct_id_q     <= fc1_id_q;
      fct_bad_q    <= fc1_bad_q || !fc_range_ok || !fc1_ready_q;
      fct_tol_q    <= fc_tol;
      fct_energy_q <= fc_energy;
      fct_lhs_q    <= CmpW'(fc1_sumx_q) << fc_left;
      fct_right_q  <= fc_right;
    end

    if (fct_valid_q) begin
      fc2_id_q   <= fct_id_q;
      fc2_bad_q  <= fct_bad_q;
      fc2_lo_q   <= $signed(fct_energy_q) - $signed(CmpW'(fct_tol_q));
      fc2_hi_q   <= $signed(fct_energy_q) + $signed(CmpW'(fct_tol_q));
      fc2_quot_q <= fc_quot;
      fc2_rem_q  <= fc_rem;
    end

    if (fc2_valid_q) begin
      fc3_id_q   <= fc2_id_q;
      fc3_fail_q <= fc2_bad_q || !fc_lower_ok || !fc_upper_ok;
    end
  end

  // LINEAR CHECK
  logic lin_done;
  logic [PassIdW-1:0] lin_id;
  logic lin_fail;
  logic [NumIds-1:0] lin_fail_q;
  logic [NumIds-1:0] lin_ready_q;

  lh_fft_energy_lin #(
      .RootW(SxRootW)
  ) u_linear (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .win_valid_i (win_valid_i),
      .win_i       (win_i),
      .xbin_valid_i(xbin_valid_i),
      .xbin_i      (xbin_i),
      .root_i      (sx_root_tab_q),
      .root_ready_i(sx_ready_q),
      .done_o      (lin_done),
      .id_o        (lin_id),
      .fail_o      (lin_fail)
  );

  // YBIN ENERGY
  logic sy_done;
  logic [PassIdW-1:0] sumy_id;
  logic [SumYW-1:0] sumy;
  logic signed [ExpW-1:0] ey;
  logic ey_bad;

  lh_fft_energy_bins #(
      .PartW(YW),
      .SumW (SumYW)
  ) u_sumy (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .flush_i  (flush_i),
      .valid_i  (ybin_valid_i),
      .last_i   (ybin_i.last),
      .id_i     (ybin_i.id),
      .bin_i    (ybin_i.bin),
      .re_i     (ybin_i.re),
      .im_i     (ybin_i.im),
      .exp_i    (ybin_i.exp),
      .done_o   (sy_done),
      .id_o     (sumy_id),
      .sum_o    (sumy),
      .exp_o    (ey),
      .exp_bad_o(ey_bad)
  );

  // YBIN ROOT
  logic ein_root_done;
  logic [EinRootW-1:0] ein_root;
  logic [PassIdW-1:0] ein_root_id;
  logic ein_root_busy;
  logic [NumIds-1:0][SumYW-1:0] sy_tab_q;
  logic [NumIds-1:0][EinRootW-1:0] ein_root_tab_q;
  logic [NumIds-1:0][ExpW-1:0] ey_tab_q;
  logic [NumIds-1:0] ey_bad_tab_q;
  logic [NumIds-1:0] ein_ready_q;

  lh_fft_energy_isqrt #(
      .ValueW(EinW),
      .TagW  (PassIdW)
  ) u_ein_root (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .start_i(sy_done),
      .value_i({sumy, EinShift'(0)}),
      .tag_i  (sumy_id),
      .busy_o (ein_root_busy),
      .done_o (ein_root_done),
      .root_o (ein_root),
      .tag_o  (ein_root_id)
  );

  // OUTPUT ENERGY
  // Each output power is shifted to units of 4^E_Y and truncated, so the sum needs no
  // alignment at the end. A sample whose exponent exceeds E_Y + 17 fails the pass.
  logic os_valid_q;
  logic os_last_q;
  logic [PassIdW-1:0] os_id_q;
  logic signed [FftW-1:0] os_even_q, os_odd_q;
  logic signed [ExpW-1:0] os_exp_q;
  logic op_valid_q;
  logic op_last_q;
  logic [PassIdW-1:0] op_id_q;
  logic [OSqW-1:0] o_even_sq_q, o_odd_sq_q;
  exp_wide_t op_offset_q;
  logic signed [ExpW-1:0] op_exp_q;
  logic ot_valid_q;
  logic ot_last_q;
  logic [PassIdW-1:0] ot_id_q;
  logic [EoutW-1:0] o_term_q;
  logic ot_over_q;
  logic signed [ExpW-1:0] ot_exp_q;
  logic [EoutW-1:0] eout_acc_q;  // low bits of the exact sum
  logic eout_carry_q;  // the exact sum has passed 2^EoutW, so the saturated sum is all ones
  logic eout_first_q;
  logic eout_over_q;
  logic signed [ExpW-1:0] emax_q;
  logic [EoutW:0] eout_wide;
  logic eout_carry;
  logic eout_over;
  logic signed [ExpW-1:0] emax_next;
  logic [OSqW-1:0] o_power;
  exp_wide_t o_offset;
  logic [6:0] o_shift;
  logic [EoutW-1:0] o_term;
  logic o_over;
  logic signed [OSqW-1:0] o_even_sq, o_odd_sq;

  assign o_even_sq = os_even_q * os_even_q;
  assign o_odd_sq = os_odd_q * os_odd_q;
  // The squares are registered apart and added in front of the shift.
  assign o_power = o_even_sq_q + o_odd_sq_q;
  assign o_offset = exp_wide_t'(os_exp_q) - exp_wide_t'($signed(ey_tab_q[os_id_q]));
  assign o_over = (op_offset_q > exp_wide_t'(InvSpan));
  assign o_shift = 7'(op_offset_q[6:0]) << 1;
  always_comb begin
    if (o_over) begin
      o_term = '1;
    end else if (op_offset_q >= 0) begin
      o_term = EoutW'(o_power) << o_shift;
    end else if (op_offset_q < -exp_wide_t'(InvSpan + 1)) begin
      o_term = '0;
    end else begin
      o_term = EoutW'(o_power >> (7'd0 - o_shift));
    end
  end

  task automatic clear_output_energy();
    os_valid_q   <= 1'b0;
    op_valid_q   <= 1'b0;
    ot_valid_q   <= 1'b0;
    eout_first_q <= 1'b1;
  endtask

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_output_energy();
    end else if (flush_i) begin
      clear_output_energy();
    end else begin
      os_valid_q <= ysmp_valid_i;
      op_valid_q <= os_valid_q;
      ot_valid_q <= op_valid_q;
      if (ot_valid_q) eout_first_q <= ot_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ysmp_valid_i) begin
      os_last_q <= ysmp_i.last;
      os_id_q   <= ysmp_i.id;
      os_even_q <= ysmp_i.y_even;
      os_odd_q  <= ysmp_i.y_odd;
      os_exp_q  <= ysmp_i.exp;
    end

    if (os_valid_q) begin
      op_last_q   <= os_last_q;
      op_id_q     <= os_id_q;
      o_even_sq_q <= $unsigned(o_even_sq);
      o_odd_sq_q  <= $unsigned(o_odd_sq);
      op_offset_q <= o_offset;
      op_exp_q    <= os_exp_q;
    end

    if (op_valid_q) begin
      ot_last_q <= op_last_q;
      ot_id_q   <= op_id_q;
      o_term_q  <= o_term;
      ot_over_q <= o_over;
      ot_exp_q  <= op_exp_q;
    end

    if (ot_valid_q) begin
      eout_acc_q   <= eout_wide[EoutW-1:0];
      eout_carry_q <= eout_carry;
      eout_over_q  <= eout_over;
      emax_q       <= emax_next;
    end
  end

  // The sum saturates through a sticky carry, which keeps the clamp out of the accumulator loop
  // and gives the same result as clamping every step.
  assign eout_wide  = (eout_first_q ? '0 : {1'b0, eout_acc_q}) + {1'b0, o_term_q};
  assign eout_carry = (!eout_first_q && eout_carry_q) || eout_wide[EoutW];
  assign eout_over  = (!eout_first_q && eout_over_q) || ot_over_q;
  assign emax_next  = (eout_first_q || (ot_exp_q > emax_q)) ? ot_exp_q : emax_q;

  // SELF-CHECK FAULTS
  // A fault of a register inside the transform fails the forward or inverse verdict of its
  // pass. It is kept until that verdict leaves, because the id is not reused before.
  logic [NumIds-1:0] fwd_fault_q, inv_fault_q;
  logic [NumIds-1:0] verdict_clear;
  logic ic2_valid_q;
  logic [PassIdW-1:0] ic2_id_q;

  assign verdict_clear = ic2_valid_q ? (NumIds'(1) << ic2_id_q) : '0;

  task automatic clear_faults();
    fwd_fault_q <= '0;
    inv_fault_q <= '0;
  endtask

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_faults();
    end else if (flush_i) begin
      clear_faults();
    end else begin
      fwd_fault_q <= (fwd_fault_q & ~verdict_clear) | fault_i[NumIds-1:0];
      inv_fault_q <= (inv_fault_q & ~verdict_clear) | fault_i[2*NumIds-1:NumIds];
    end
  end

  // INVERSE COMPARE
  logic ic_start_q;  // the accumulators hold a frame's last sum
  logic [PassIdW-1:0] ic_id_q;
  logic ic1_valid_q;
  logic [PassIdW-1:0] ic1_id_q;
  logic [EoutW-1:0] ic1_eout_q;
  logic ic1_over_q;
  logic signed [ExpW-1:0] ic1_emax_q;
  logic signed [ExpW-1:0] ic1_ey_q;
  logic [EinRootW-1:0] ic1_root_q;
  logic [SumYW-1:0] ic1_sy_q;
  logic ic2_bad_q;
  logic ic2_fwd_fail_q;
  logic [CmpW-1:0] ic2_diff_q;
  logic [InvTolW-1:0] ic2_tol_q;
  logic chk_valid_q;
  lh_fft_chk_t chk_q;

  exp_wide_t ic_span;
  logic [4:0] ic_delta;
  logic [EinRootW:0] ic_root1;
  logic [InvTolW-1:0] ic_tol;
  logic [CmpW-1:0] ic_ein;
  logic [CmpW-1:0] ic_eout;
  logic ic_fwd_fail;


  // A forward verdict that is not ready counts as a failure.
  assign ic_fwd_fail = fwd_fail_q[ic1_id_q] || !fwd_ready_q[ic1_id_q] || lin_fail_q[ic1_id_q]
      || !lin_ready_q[ic1_id_q] || fwd_fault_q[ic1_id_q];

  assign ic_span = exp_wide_t'(ic1_emax_q) - exp_wide_t'(ic1_ey_q);
  assign ic_delta = (ic_span <= 0) ? 5'd0 : (ic_span > exp_wide_t'(InvSpan)) ? 5'(InvSpan) : 5'(ic_span);
  assign ic_root1 = {1'b0, ic1_root_q} + 1'b1;
  assign ic_tol = ((InvTolW'(ic_root1) << InvGainShift) << ic_delta)
                + (InvTolW'(1) << (6'(InvBiasShift) + 6'({ic_delta, 1'b0})));
  assign ic_ein = CmpW'({ic1_sy_q, EinShift'(0)});
  assign ic_eout = CmpW'(ic1_eout_q);

  task automatic clear_inverse_compare();
    ic_start_q  <= 1'b0;
    ic1_valid_q <= 1'b0;
    ic2_valid_q <= 1'b0;
    chk_valid_q <= 1'b0;
  endtask

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_inverse_compare();
    end else if (flush_i) begin
      clear_inverse_compare();
    end else begin
      ic_start_q  <= ot_valid_q && ot_last_q;
      ic1_valid_q <= ic_start_q;
      ic2_valid_q <= ic1_valid_q;
      chk_valid_q <= ic2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    ic_id_q <= ot_id_q;

    if (ic_start_q) begin
      // The tables are read here to keep their multiplexers off the tolerance path.
      ic1_id_q   <= ic_id_q;
      ic1_eout_q <= eout_carry_q ? '1 : eout_acc_q;
      ic1_over_q <= eout_over_q;
      ic1_emax_q <= emax_q;
      ic1_ey_q   <= ey_tab_q[ic_id_q];
      ic1_root_q <= ein_root_tab_q[ic_id_q];
      ic1_sy_q   <= sy_tab_q[ic_id_q];
    end

    if (ic1_valid_q) begin
      ic2_id_q <= ic1_id_q;
      ic2_bad_q      <= ic1_over_q || ey_bad_tab_q[ic1_id_q] || !ein_ready_q[ic1_id_q] ||
          inv_fault_q[ic1_id_q];
      ic2_fwd_fail_q <= ic_fwd_fail;
      ic2_diff_q <= (ic_eout >= ic_ein) ? ic_eout - ic_ein : ic_ein - ic_eout;
      ic2_tol_q <= ic_tol;
    end

    if (ic2_valid_q) begin
      chk_q <= '{
          id: ic2_id_q,
          fwd_fail: ic2_fwd_fail_q,
          inv_fail: ic2_bad_q || (ic2_diff_q > CmpW'(ic2_tol_q))
      };
    end
  end

  assign chk_valid_o = chk_valid_q;
  assign chk_o = chk_q;

  // PASS TABLES
  // Every entry is read with its ready bit, and a pass that finds the bit low fails, so only the
  // ready bits are cleared.
  task automatic clear_tables();
    sx_ready_q  <= '0;
    fwd_ready_q <= '0;
    lin_ready_q <= '0;
    ein_ready_q <= '0;
  endtask

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_tables();
    end else if (flush_i) begin
      clear_tables();
    end else begin
      if (sx_done) sx_ready_q[sq_id_q] <= 1'b0;
      if (sx_root_done) sx_ready_q[sx_root_id] <= 1'b1;
      if (fc3_valid_q) fwd_ready_q[fc3_id_q] <= 1'b1;
      if (lin_done) lin_ready_q[lin_id] <= 1'b1;
      if (sy_done) ein_ready_q[sumy_id] <= 1'b0;
      if (ein_root_done) ein_ready_q[ein_root_id] <= 1'b1;

      // a verdict frees its entries for the next pass with this id
      if (ic2_valid_q) begin
        fwd_ready_q[ic2_id_q] <= 1'b0;
        lin_ready_q[ic2_id_q] <= 1'b0;
        ein_ready_q[ic2_id_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sx_done) sx_tab_q[sq_id_q] <= sx_sum;
    if (sx_root_done) sx_root_tab_q[sx_root_id] <= sx_root;
    if (fc3_valid_q) fwd_fail_q[fc3_id_q] <= fc3_fail_q;
    if (lin_done) lin_fail_q[lin_id] <= lin_fail;
    if (sy_done) begin
      sy_tab_q[sumy_id]     <= sumy;
      ey_tab_q[sumy_id]     <= ey;
      ey_bad_tab_q[sumy_id] <= ey_bad;
    end
    if (ein_root_done) ein_root_tab_q[ein_root_id] <= ein_root;
  end

  // FRAME IDS
  // These registers serve the assertions only and are removed in synthesis.
  logic [PassIdW-1:0] win_frame_id_q, ysmp_frame_id_q;

  task automatic clear_frame_ids();
    win_frame_id_q  <= '0;
    ysmp_frame_id_q <= '0;
  endtask

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_frame_ids();
    end else if (flush_i) begin
      clear_frame_ids();
    end else begin
      if (sq_valid_q) win_frame_id_q <= sq_id_q;
      if (ot_valid_q) ysmp_frame_id_q <= ot_id_q;
    end
  end

  logic unused_fields;
  assign unused_fields = ^ysmp_i.idx;

  // ASSERTIONS
  `LH_ASSERT(SxRootFree, sx_done |-> !sx_root_busy, clk_i, rst_ni)
  `LH_ASSERT(EinRootFree, sy_done |-> !ein_root_busy, clk_i, rst_ni)
  `LH_ASSERT(SxReadyForCompare, fc1_valid_q |-> fc1_ready_q, clk_i, rst_ni)
  `LH_ASSERT(ForwardReadyForVerdict, ic1_valid_q |-> fwd_ready_q[ic1_id_q], clk_i, rst_ni)
  `LH_ASSERT(LinearReadyForVerdict, ic1_valid_q |-> lin_ready_q[ic1_id_q], clk_i, rst_ni)
  `LH_ASSERT(InverseReadyForVerdict, ic1_valid_q |-> ein_ready_q[ic1_id_q], clk_i, rst_ni)
  `LH_ASSERT(WinIdSteady, sq_valid_q && !sx_first_q |-> sq_id_q == win_frame_id_q, clk_i, rst_ni)
  `LH_ASSERT(YsmpIdSteady, ot_valid_q && !eout_first_q |-> ot_id_q == ysmp_frame_id_q, clk_i,
             rst_ni)
  `LH_ASSERT_WITHIN(VerdictInTime, ysmp_valid_i && ysmp_i.last, chk_valid_o, 8, clk_i,
                    rst_ni && !flush_i)
  `LH_ASSERT_KNOWN(ChkValidKnown, chk_valid_o, clk_i, rst_ni)
  `LH_ASSERT_KNOWN(ChkKnown, chk_valid_o ? chk_o : '0, clk_i, rst_ni)
  `LH_COVER(ForwardFail, chk_valid_o && chk_o.fwd_fail, clk_i, rst_ni)
  `LH_COVER(InverseFail, chk_valid_o && chk_o.inv_fail, clk_i, rst_ni)

endmodule
