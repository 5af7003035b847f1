// Admission of triggers against the busy-until predictions, and the latest pulse register.
`include "lh_assert.svh"

module lh_sched_admit
  import lh_pkg::*;
#(
    parameter lh_variant_e Variant = VariantC,
    parameter int unsigned ChargeW = 9,
    parameter int unsigned WorkW   = 16
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic      [  SidxW-1:0] now_i,
    input  logic                    period_start_i,
    input  logic      [  NumCh-1:0] ch_en_i,
    input  logic                    evt_valid_i,
    input  lh_event_t               evt_i,
    input  logic                    mark_valid_i,
    input  lh_mark_t                mark_i,
    input  logic                    queue_free_i,     // an entry is left after the one in flight
    input  logic      [  WorkW-1:0] active_charge_i,  // unissued passes and re-runs in flight
    input  logic                    leave_valid_i,    // an event leaves the waiting set
    input  logic      [  WorkW-1:0] leave_charge_i,
    output logic                    admit_o,          // decision of this cycle
    output logic                    arr_valid_o,
    output logic                    arr_admit_o,
    output lh_event_t               arr_evt_o,
    output logic      [  NumCh-1:0] arr_ch_en_o,
    output logic      [ChargeW-1:0] arr_charge_o,
    output logic                    arr_pileup_o,
    output logic                    probe_valid_o,
    output logic      [  SidxW-1:0] probe_sidx_o,     // P + 512, for window compares
    output logic      [   SeqW-1:0] seq_next_o,
    output logic                    seq_mismatch_o
);

  // STAGE 0: ARRIVAL
  logic [ChW-1:0] enabled_count;
  logic [ChargeW-1:0] charge;

  assign enabled_count = ChW'($countones(ch_en_i));

  always_comb begin
    if (enabled_count == '0) begin
      charge = '0;
    end else begin
      charge = ChargeW'(FirstPassPeriods) + ChargeW'(enabled_count - 1'b1) * ChargeW'(PassPeriods);
    end
  end

  logic evt_q;
  lh_event_t evt_data_q;
  logic [NumCh-1:0] ch_en_q;
  logic [ChargeW-1:0] charge_q;
  logic [SidxW-1:0] start_min_q;  // T + StartLag
  logic [SidxW-1:0] limit_q;  // latest start that still meets the deadline with the reserve
  logic [SidxW-1:0] win_lo_q;  // T - 512
  logic mark_q;
  logic probe_q;  // evt_q or mark_q, kept apart for the queue's window compares
  logic [SidxW-1:0] mark_sidx_q;
  logic [SidxW-1:0] probe_high_q;  // P + 512 of the mark or trigger

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= 1'b0;
      mark_q <= 1'b0;
      probe_q <= 1'b0;
      evt_data_q <= '0;
      ch_en_q <= '0;
      charge_q <= '0;
      start_min_q <= '0;
      limit_q <= '0;
      win_lo_q <= '0;
      mark_sidx_q <= '0;
      probe_high_q <= '0;
    end else begin
      evt_q   <= evt_valid_i;
      mark_q  <= mark_valid_i;
      probe_q <= evt_valid_i || mark_valid_i;
      if (evt_valid_i) begin
        evt_data_q <= evt_i;
        ch_en_q <= ch_en_i;
        charge_q <= charge;
        start_min_q <= evt_i.t + SidxW'(StartLag);
        limit_q <= evt_i.t + SidxW'(DeadlineLag - RetryPeriods) - SidxW'(charge);
        win_lo_q <= evt_i.t - SidxW'(WinPre);
        probe_high_q <= evt_i.t + SidxW'(WinPre);
      end
      if (mark_valid_i) begin
        mark_sidx_q  <= mark_i.sidx;
        probe_high_q <= mark_i.sidx + SidxW'(WinPre);
      end
    end
  end

  // STAGE 0: PERIOD RAISE
  // The raise is computed here with and without the charge of the event decided in this cycle,
  // and the stage 1 picks one by that decision, so the add stays out of the compare cycle.
  logic [WorkW-1:0] pending_q;  // charges of admitted events not yet started
  logic [WorkW-1:0] work;
  logic raise_q;
  logic raise_with_q;
  logic [SidxW-1:0] raise_base_q;
  logic [SidxW-1:0] raise_with_evt_q;
  logic admitted_q;

  assign work = pending_q + active_charge_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raise_q <= 1'b0;
      raise_with_q <= 1'b0;
      raise_base_q <= '0;
      raise_with_evt_q <= '0;
    end else begin
      raise_q <= period_start_i;
      if (period_start_i) begin
        raise_with_q <= evt_q;
        raise_base_q <= now_i + SidxW'(work);
        raise_with_evt_q <= now_i + SidxW'(work) + SidxW'(charge_q);
      end
    end
  end

  // STAGE 1: DECISION
  // The decision is taken twice in parallel, once for each raise candidate (without and with
  // the charge of the decision before). The decision before then only picks one outcome, so it
  // stays off the subtractors and the compares.
  logic [SidxW-1:0] busy_q;  // B
  logic raise_with;
  logic [SidxW-1:0] raise_opt[2];
  logic [SidxW-1:0] diff_busy_raise[2];
  logic [SidxW-1:0] diff_raise_start[2];
  logic [SidxW-1:0] diff_raise_limit[2];
  logic [SidxW-1:0] raise_fin[2];
  logic [SidxW-1:0] busy_fin;
  logic [SidxW-1:0] start_min_fin;  // T + StartLag + C
  logic [SidxW-1:0] diff_busy_start;
  logic [SidxW-1:0] diff_busy_limit;
  logic [SidxW-1:0] diff_start_limit;
  logic [1:0] raise_hit;
  logic [1:0] base_after_start;
  logic [1:0] base_in_time;
  logic [SidxW-1:0] base[2];
  logic [SidxW-1:0] base_fin[2];
  logic [1:0] deadline_ok;
  logic [SidxW-1:0] finish[2];
  logic [1:0] raw_ok;
  logic [1:0] admit_opt;
  logic [SidxW-1:0] busy_next[2];
  logic admit;

  assign raise_opt[0] = raise_base_q;
  assign raise_opt[1] = raise_with_evt_q;
  assign busy_fin = busy_q + SidxW'(charge_q);
  assign start_min_fin = start_min_q + SidxW'(charge_q);
  assign diff_busy_start = busy_q - start_min_q;
  assign diff_busy_limit = busy_q - limit_q;
  assign diff_start_limit = start_min_q - limit_q;

  for (genvar r = 0; r < 2; r++) begin : g_raise
    assign diff_busy_raise[r] = busy_q - raise_opt[r];
    assign diff_raise_start[r] = raise_opt[r] - start_min_q;
    assign diff_raise_limit[r] = raise_opt[r] - limit_q;
    assign raise_fin[r] = raise_opt[r] + SidxW'(charge_q);
    assign raise_hit[r] = raise_q && diff_busy_raise[r][SidxW-1];

    always_comb begin
      if (raise_hit[r]) begin
        base[r] = raise_opt[r];
        base_fin[r] = raise_fin[r];
        base_after_start[r] = !diff_raise_start[r][SidxW-1];
        base_in_time[r] = diff_raise_limit[r][SidxW-1];
      end else begin
        base[r] = busy_q;
        base_fin[r] = busy_fin;
        base_after_start[r] = !diff_busy_start[SidxW-1];
        base_in_time[r] = diff_busy_limit[SidxW-1];
      end
      deadline_ok[r] = base_after_start[r] ? base_in_time[r] : diff_start_limit[SidxW-1];
      finish[r] = base_after_start[r] ? base_fin[r] : start_min_fin;
    end

    assign admit_opt[r] = evt_q && deadline_ok[r] && raw_ok[r] && queue_free_i;
    assign busy_next[r] = admit_opt[r] ? finish[r] : base[r];
  end

  assign raise_with = raise_with_q && admitted_q;
  assign admit = admit_opt[raise_with];

  logic [WorkW-1:0] pending_kept;
  logic [WorkW-1:0] pending_added;

  assign pending_kept  = pending_q - (leave_valid_i ? leave_charge_i : '0);
  assign pending_added = pending_kept + WorkW'(charge_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      admitted_q <= 1'b0;
      pending_q <= '0;
    end else begin
      admitted_q <= admit;
      busy_q <= busy_next[raise_with];
      pending_q <= admit ? pending_added : pending_kept;
    end
  end

  // RAW READOUT CHARGE
  if (Variant == VariantR) begin : g_raw
    localparam int unsigned TailPeriods = RetryPeriods + RawPeriods;

    logic [SidxW-1:0] raw_q;  // R
    logic [SidxW-1:0] raw_limit_q;  // latest start whose readout still ends in time
    logic [SidxW-1:0] raw_end_limit_q;  // T + 3584 - RAW
    logic [SidxW-1:0] retry_charge_q;  // C + RETRY
    logic [SidxW-1:0] tail_charge_q;  // C + RETRY + RAW
    logic [SidxW-1:0] start_min_tail_q;  // T + StartLag + C + RETRY + RAW

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        raw_limit_q <= '0;
        raw_end_limit_q <= '0;
        retry_charge_q <= '0;
        tail_charge_q <= '0;
        start_min_tail_q <= '0;
      end else if (evt_valid_i) begin
        raw_limit_q <= evt_i.t + SidxW'(DeadlineLag - TailPeriods) - SidxW'(charge);
        raw_end_limit_q <= evt_i.t + SidxW'(DeadlineLag - RawPeriods);
        retry_charge_q <= SidxW'(charge) + SidxW'(RetryPeriods);
        tail_charge_q <= SidxW'(charge) + SidxW'(TailPeriods);
        start_min_tail_q <= evt_i.t + SidxW'(StartLag + TailPeriods) + SidxW'(charge);
      end
    end

    // Every compare below is taken from registers in parallel, and the start only selects
    // among them, so the decision stays a single add deep.
    logic [SidxW-1:0] diff_raw_end;
    logic raw_in_time;  // R + RAW < T + 3584
    logic [SidxW-1:0] diff_busy_raw_limit;
    logic [SidxW-1:0] diff_raise_raw_limit[2];
    logic [SidxW-1:0] diff_start_raw_limit;
    logic [1:0] start_in_time;  // finish + RETRY + RAW < T + 3584
    logic [SidxW-1:0] tail_busy;
    logic [SidxW-1:0] tail_raise[2];
    logic [SidxW-1:0] tail_raise_end[2];
    logic [SidxW-1:0] tail_start;
    logic [1:0] tail_later;  // finish + RETRY >= R
    logic [SidxW-1:0] tail_end[2];
    logic [SidxW-1:0] raw_end[2];

    assign diff_raw_end = raw_q - raw_end_limit_q;
    assign raw_in_time = diff_raw_end[SidxW-1];

    assign diff_busy_raw_limit = busy_q - raw_limit_q;
    assign diff_start_raw_limit = start_min_q - raw_limit_q;

    assign tail_busy = busy_q + retry_charge_q - raw_q;
    assign tail_start = start_min_q + retry_charge_q - raw_q;

    for (genvar r = 0; r < 2; r++) begin : g_raw_raise
      assign diff_raise_raw_limit[r] = raise_opt[r] - raw_limit_q;
      assign tail_raise[r] = raise_opt[r] + retry_charge_q - raw_q;
      assign tail_raise_end[r] = raise_opt[r] + tail_charge_q;

      always_comb begin
        if (!base_after_start[r]) begin
          start_in_time[r] = diff_start_raw_limit[SidxW-1];
          tail_later[r] = !tail_start[SidxW-1];
          tail_end[r] = start_min_tail_q;
        end else if (raise_hit[r]) begin
          start_in_time[r] = diff_raise_raw_limit[r][SidxW-1];
          tail_later[r] = !tail_raise[r][SidxW-1];
          tail_end[r] = tail_raise_end[r];
        end else begin
          start_in_time[r] = diff_busy_raw_limit[SidxW-1];
          tail_later[r] = !tail_busy[SidxW-1];
          tail_end[r] = busy_q + tail_charge_q;
        end
        raw_end[r] = tail_later[r] ? tail_end[r] : raw_q + SidxW'(RawPeriods);
      end

      assign raw_ok[r] = tail_later[r] ? start_in_time[r] : raw_in_time;
    end

    // R is pulled up to now whenever it falls behind. This changes no decision, because
    // finish + RETRY is always later than now, but it keeps R within 2^31 periods of the
    // indices it is compared with after a long stretch without admissions.
    logic [SidxW-1:0] diff_raw_now;

    assign diff_raw_now = raw_q - now_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        raw_q <= '0;
      end else if (admit) begin
        raw_q <= raw_end[raise_with];
      end else if (diff_raw_now[SidxW-1]) begin
        raw_q <= now_i;
      end
    end
  end else begin : g_no_raw
    assign raw_ok = 2'b11;
  end

  // LATEST PULSE
  // Marks arrive roughly but not strictly in sample order, so the register keeps the latest
  // index rather than the last one received. It is dropped once far behind to avoid a false
  // match after the sample index wraps.
  localparam int unsigned StaleBit = 16;

  logic latest_valid_q;
  logic [SidxW-1:0] latest_q;
  logic [SidxW-1:0] probe_sidx;
  logic [SidxW-1:0] diff_probe_latest;
  logic [SidxW-1:0] diff_latest_win;
  logic [SidxW-1:0] latest_age;

  assign probe_sidx = evt_q ? evt_data_q.t : mark_sidx_q;
  assign diff_probe_latest = probe_sidx - latest_q;
  assign diff_latest_win = latest_q - win_lo_q;
  assign latest_age = now_i - latest_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latest_valid_q <= 1'b0;
      latest_q <= '0;
    end else begin
      if ((evt_q || mark_q) && (!latest_valid_q || !diff_probe_latest[SidxW-1])) begin
        latest_valid_q <= 1'b1;
        latest_q <= probe_sidx;
      end else if (!latest_age[SidxW-1] && (latest_age[SidxW-2:StaleBit] != '0)) begin
        latest_valid_q <= 1'b0;
      end
    end
  end

  // STAGE 2: TO QUEUE
  // The decision is registered before it reaches the queue entries, so the compare and the
  // entry write enables are in different cycles.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arr_valid_o  <= 1'b0;
      arr_admit_o  <= 1'b0;
      arr_evt_o    <= '0;
      arr_ch_en_o  <= '0;
      arr_charge_o <= '0;
      arr_pileup_o <= 1'b0;
    end else begin
      arr_valid_o <= evt_q;
      arr_admit_o <= admit;
      if (evt_q) begin
        arr_evt_o    <= evt_data_q;
        arr_ch_en_o  <= ch_en_q;
        arr_charge_o <= charge_q;
        arr_pileup_o <= latest_valid_q && (diff_latest_win < SidxW'(WinLen));
      end
    end
  end

  assign admit_o = admit;
  assign probe_valid_o = probe_q;
  assign probe_sidx_o = probe_high_q;

  // SEQUENCE COUNTER
  // The counter and its successor are loaded from the arrival register, and the output shows
  // the successor in the cycle after an arrival. A counter enabled by evt_valid_i itself
  // failed setup, because synthesis put the enable at the start of the carry chain.
  logic [SeqW-1:0] seq_q;
  logic [SeqW-1:0] seq_plus_q;  // seq_q + 1
  logic seq_count_mismatch;
  logic seq_plus_mismatch;
  logic mark_ch_unused;

  assign mark_ch_unused = ^mark_i.ch;

  lh_tmr_reg #(
      .Width(SeqW),
      .ResetValue('0)
  ) u_seq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(evt_q),
      .wdata_i(seq_plus_q),
      .q_o(seq_q),
      .mismatch_o(seq_count_mismatch)
  );

  lh_tmr_reg #(
      .Width(SeqW),
      .ResetValue(SeqW'(1))
  ) u_seq_plus (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(evt_q),
      .wdata_i(seq_plus_q + 1'b1),
      .q_o(seq_plus_q),
      .mismatch_o(seq_plus_mismatch)
  );

  assign seq_next_o = evt_q ? seq_plus_q : seq_q;
  assign seq_mismatch_o = seq_count_mismatch || seq_plus_mismatch;

  // ASSERTIONS
  `LH_ASSERT(AdmitEvtMarkApart, !(evt_valid_i && mark_valid_i), clk_i, rst_ni)
  `LH_ASSERT(AdmitPendingNoWrap,
             !(leave_valid_i && (leave_charge_i > pending_q + (admit ? WorkW'(charge_q) : '0))),
             clk_i, rst_ni)
  `LH_ASSERT_KNOWN(AdmitBusyKnown, busy_q, clk_i, rst_ni)
  `LH_ASSERT(AdmitSeqPlus, seq_plus_q == seq_q + 1'b1, clk_i, rst_ni)

endmodule
