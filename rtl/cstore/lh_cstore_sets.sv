// Set state of the store: valid, loading, degraded and hold counts, all triple-voted.
`include "lh_assert.svh"

module lh_cstore_sets
  import lh_pkg::*;
#(
    parameter lh_variant_e Variant = VariantC
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       hold_req_i,
    input  logic          [SetIdW-1:0] hold_set_i,
    output logic                       hold_done_o,
    output logic                       hold_ok_o,
    input  logic                       release_i,
    input  logic          [SetIdW-1:0] release_set_i,
    input  logic                       cls_hold_req_i,
    output logic                       cls_hold_done_o,
    output logic                       cls_hold_ok_o,
    input  logic                       cls_release_i,
    input  logic                       begin_i,
    input  logic          [SetIdW-1:0] begin_set_i,
    input  logic                       commit_done_i,
    input  logic                       commit_ok_i,
    input  logic                       commit_busy_d_i,
    input  logic                       degrade_i,
    input  logic          [SetIdW-1:0] degrade_set_i,
    input  logic                       scrub_start_i,
    input  logic          [SetIdW-1:0] scrub_start_set_i,
    input  logic                       scrub_verdict_i,
    input  logic          [SetIdW-1:0] scrub_verdict_set_i,
    input  logic                       scrub_match_i,
    output logic                       scrub_kept_o,
    output logic          [SetIdW-1:0] loading_set_o,
    output lh_cs_status_t              status_o,
    output logic                       mismatch_o
);

  localparam int unsigned HoldW = 3;  // passes of one channel in flight, at most 2^PassIdW
  localparam int unsigned LiveSets = (Variant == VariantR) ? ClassSet : NumSets;
  localparam int unsigned NumTmr = 9;
  localparam logic [NumSets-1:0] LiveMask = (Variant == VariantR) ? NumSets'({ClassSet{1'b1}}) : '1;

  logic [NumSets-1:0] valid_q;
  logic [NumSets-1:0] valid_d;
  logic [NumSets-1:0] loading_q;
  logic [NumSets-1:0] loading_d;
  logic [NumSets-1:0] degraded_q;
  logic [NumSets-1:0] degraded_d;
  logic [NumSets*HoldW-1:0] holds_q;
  logic [NumSets*HoldW-1:0] holds_d;
  logic [SetIdW-1:0] loading_set_q;
  logic [SetIdW-1:0] loading_set_d;
  logic [NumSets-1:0] unverified_q;
  logic [NumSets-1:0] unverified_d;
  logic [NumSets-1:0] changed_q;
  logic [NumSets-1:0] changed_d;
  logic scrub_discard;
  logic commit_fail_q;
  logic commit_fail_d;
  logic hold_ok;
  logic hold_done_q;
  logic hold_ok_q;
  logic cls_hold_ok;
  logic cls_hold_done_q;
  logic cls_hold_ok_q;
  logic begin_pending_d;
  lh_cs_status_t status_q;
  logic [NumTmr-1:0] tmr_mismatch;

  function automatic logic [HoldW-1:0] hold_count(input logic [NumSets*HoldW-1:0] holds,
                                                  input logic [SetIdW-1:0] set);
    return holds[set*HoldW+:HoldW];
  endfunction

  // TEST AND HOLD
  // A begin of the same set in this cycle wins and the hold fails.
  assign hold_ok = hold_req_i && (hold_set_i < SetIdW'(LiveSets)) && valid_q[hold_set_i] &&
      !loading_q[hold_set_i] && !(begin_i && begin_set_i == hold_set_i);

  // The classifier port holds set 12 only, under the same rule.
  assign cls_hold_ok = cls_hold_req_i && (LiveSets > ClassSet) && valid_q[ClassSet] &&
      !loading_q[ClassSet] && !(begin_i && begin_set_i == SetIdW'(ClassSet));

  // NEXT STATE
  always_comb begin
    valid_d = valid_q;
    loading_d = loading_q;
    degraded_d = degraded_q;
    holds_d = holds_q;
    loading_set_d = loading_set_q;
    commit_fail_d = commit_fail_q;
    unverified_d = unverified_q;
    changed_d = changed_q;

    for (int s = 0; s < NumSets; s++) begin
      logic [HoldW-1:0] count;
      count = holds_q[s*HoldW+:HoldW];
      if (hold_ok && hold_set_i == SetIdW'(s)) begin
        count = count + 1'b1;
      end
      if (release_i && release_set_i == SetIdW'(s)) begin
        count = count - 1'b1;
      end
      if (s == ClassSet && cls_hold_ok) begin
        count = count + 1'b1;
      end
      if (s == ClassSet && cls_release_i) begin
        count = count - 1'b1;
      end
      holds_d[s*HoldW+:HoldW] = count;
    end

    if (degrade_i && !loading_q[degrade_set_i]) begin
      degraded_d[degrade_set_i] = 1'b1;
    end

    // scrub verdict
    if (scrub_start_i) begin
      changed_d[scrub_start_set_i] = 1'b0;
    end
    if (scrub_verdict_i && !scrub_discard) begin
      if (scrub_match_i && unverified_q[scrub_verdict_set_i]) begin
        valid_d[scrub_verdict_set_i] = 1'b1;
      end
      if (!scrub_match_i) begin
        degraded_d[scrub_verdict_set_i] = 1'b1;
      end
      unverified_d[scrub_verdict_set_i] = 1'b0;
    end

    if (commit_done_i) begin
      valid_d[loading_set_q] = commit_ok_i;
      loading_d[loading_set_q] = 1'b0;
      changed_d[loading_set_q] = 1'b1;
      commit_fail_d = !commit_ok_i;
    end

    if (begin_i) begin
      valid_d[begin_set_i] = 1'b0;
      loading_d[begin_set_i] = 1'b1;
      degraded_d[begin_set_i] = 1'b0;
      unverified_d[begin_set_i] = 1'b0;
      changed_d[begin_set_i] = 1'b1;
      loading_set_d = begin_set_i;
      commit_fail_d = 1'b0;
    end
  end

  // A verdict counts only if no begin or commit of its set came after the walk's first word.
  assign scrub_discard   = changed_q[scrub_verdict_set_i] || loading_q[scrub_verdict_set_i];

  assign begin_pending_d = (loading_d != '0) && (hold_count(holds_d, loading_set_d) != '0);

  // VOTED STATE
  lh_tmr_reg #(
      .Width(NumSets)
  ) u_valid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(1'b1),
      .wdata_i(valid_d),
      .q_o(valid_q),
      .mismatch_o(tmr_mismatch[0])
  );

  lh_tmr_reg #(
      .Width(NumSets)
  ) u_loading (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(1'b1),
      .wdata_i(loading_d),
      .q_o(loading_q),
      .mismatch_o(tmr_mismatch[1])
  );

  lh_tmr_reg #(
      .Width(NumSets)
  ) u_degraded (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(1'b1),
      .wdata_i(degraded_d),
      .q_o(degraded_q),
      .mismatch_o(tmr_mismatch[2])
  );

  lh_tmr_reg #(
      .Width(NumSets * HoldW)
  ) u_holds (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(1'b1),
      .wdata_i(holds_d),
      .q_o(holds_q),
      .mismatch_o(tmr_mismatch[3])
  );

  lh_tmr_reg #(
      .Width(SetIdW)
  ) u_loading_set (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(1'b1),
      .wdata_i(loading_set_d),
      .q_o(loading_set_q),
      .mismatch_o(tmr_mismatch[4])
  );

  lh_tmr_reg #(
      .Width(1)
  ) u_commit_fail (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(1'b1),
      .wdata_i(commit_fail_d),
      .q_o(commit_fail_q),
      .mismatch_o(tmr_mismatch[5])
  );

  lh_tmr_reg #(
      .Width(NumSets),
      .ResetValue(LiveMask)
  ) u_unverified (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(1'b1),
      .wdata_i(unverified_d),
      .q_o(unverified_q),
      .mismatch_o(tmr_mismatch[7])
  );

  lh_tmr_reg #(
      .Width(NumSets)
  ) u_changed (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(1'b1),
      .wdata_i(changed_d),
      .q_o(changed_q),
      .mismatch_o(tmr_mismatch[8])
  );

  lh_tmr_reg #(
      .Width(4)
  ) u_hold_result (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(1'b1),
      .wdata_i({hold_req_i, hold_ok, cls_hold_req_i, cls_hold_ok}),
      .q_o({hold_done_q, hold_ok_q, cls_hold_done_q, cls_hold_ok_q}),
      .mismatch_o(tmr_mismatch[6])
  );

  // STATUS
  // The status register is loaded from the next state. A command is then visible in the cycle
  // after it takes effect, ahead of the next APB access phase.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q.begin_pending <= begin_pending_d;
      status_q.commit_busy <= commit_busy_d_i;
      status_q.commit_fail <= commit_fail_d;
      status_q.load_ready <= (loading_d != '0) && !begin_pending_d && !commit_busy_d_i;
      status_q.loading_any <= (loading_d != '0);
      status_q.loading_set <= loading_set_d;
      status_q.valid <= valid_d;
      status_q.loading <= loading_d;
      status_q.degraded <= degraded_d;
    end
  end

  assign status_o = status_q;
  assign hold_done_o = hold_done_q;
  assign hold_ok_o = hold_ok_q;
  assign cls_hold_done_o = cls_hold_done_q;
  assign cls_hold_ok_o = cls_hold_ok_q;
  assign loading_set_o = loading_set_q;
  assign mismatch_o = |tmr_mismatch;
  assign scrub_kept_o = scrub_verdict_i && !scrub_discard;

  // ASSERTIONS
  `LH_ASSERT(OneSetLoading, $onehot0(loading_q), clk_i, rst_ni)
  `LH_ASSERT(ValidNotLoading, (valid_q & loading_q) == '0, clk_i, rst_ni)
  `LH_ASSERT(NoSetBeyondVariant, (valid_q & ~LiveMask) == '0, clk_i, rst_ni)
  `LH_ASSERT(BeginOfLiveSet, begin_i |-> (begin_set_i < SetIdW'(LiveSets)), clk_i, rst_ni)
  `LH_ASSERT(BeginWhileNoOtherLoads, begin_i |-> (loading_q == '0 || loading_set_q == begin_set_i),
             clk_i, rst_ni)
  `LH_ASSERT(CommitOfLoadingSet, commit_done_i |-> loading_q[loading_set_q], clk_i, rst_ni)
  `LH_ASSERT(ReleaseOfHeldSet, release_i |-> (hold_count(holds_q, release_set_i) != '0), clk_i,
             rst_ni)
  `LH_ASSERT(ScrubOfLiveSet, scrub_verdict_i |-> (scrub_verdict_set_i < SetIdW'(LiveSets)), clk_i,
             rst_ni)
  `LH_ASSERT(HoldCountRange, hold_ok |-> (hold_count(holds_q, hold_set_i) != '1), clk_i, rst_ni)
  logic [HoldW-1:0] class_count;
  logic [  HoldW:0] class_count_next;
  assign class_count = holds_q[ClassSet*HoldW+:HoldW];
  assign class_count_next = (HoldW + 1)'(class_count) + (HoldW + 1)'(cls_hold_ok) +
      (HoldW + 1)'(hold_ok && hold_set_i == SetIdW'(ClassSet));

  `LH_ASSERT(ClassReleaseOfHeldSet, cls_release_i |-> (class_count != '0), clk_i, rst_ni)
  `LH_ASSERT(ClassHoldCountRange, class_count_next < (HoldW + 1)'(2 ** HoldW), clk_i, rst_ni)

endmodule
