// Pass dispatch with set holds, pass ids and retries, and per-event channel result assembly.
`include "lh_assert.svh"

module lh_sched_pass
  import lh_pkg::*;
#(
    parameter  int unsigned ChargeW  = 9,
    parameter  int unsigned WorkW    = 16,
    parameter  int unsigned NumSlots = 2,
    localparam int unsigned SlotW    = (NumSlots > 1) ? $clog2(NumSlots) : 1,
    localparam int unsigned NumIds   = 1 << PassIdW
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic          [   SidxW-1:0] now_i,
    // event start and overrun stop
    input  logic                         start_i,
    input  logic                         slot_clear_i,
    input  logic          [   SlotW-1:0] start_slot_i,
    input  logic          [   NumCh-1:0] start_ch_en_i,
    input  logic          [   SidxW-1:0] start_t_i,
    input  logic          [ ChargeW-1:0] start_charge_i,
    input  logic                         stop_i,
    input  logic          [   SlotW-1:0] stop_slot_i,
    output logic                         idle_o,
    output logic          [   WorkW-1:0] active_charge_o,
    // ring
    output logic                         pass_valid_o,
    input  logic                         pass_ready_i,
    output lh_pass_cmd_t                 pass_o,
    input  logic                         stat_valid_i,
    input  lh_pass_stat_t                stat_i,
    // filter
    input  logic                         res_valid_i,
    input  lh_of_result_t                res_i,
    // watchdog
    input  logic                         expire_i,
    input  logic                         flush_i,
    output logic                         rerun_fail_o,
    // coefficient store
    output logic                         hold_req_o,
    output logic          [  SetIdW-1:0] hold_set_o,
    input  logic                         hold_done_i,
    input  logic                         hold_ok_i,
    output logic                         release_o,
    output logic          [  SetIdW-1:0] release_set_o,
    input  logic          [ NumSets-1:0] degraded_i,
    // counters
    output logic                         retry_o,
    output logic                         check_fail_o,
    // results
    output logic          [NumSlots-1:0] slot_done_o,
    output lh_ch_result_t                slot_ch_o      [NumSlots][NumCh],
    output logic          [        31:0] event_cycles_o,
    output logic                         disp_mismatch_o
);

  typedef enum logic [2:0] {
    DispIdle,
    DispSelect,
    DispHold,
    DispPass,
    DispRetry
  } disp_state_e;

  // PASS IDS
  logic [NumIds-1:0] id_busy_q;
  logic [NumIds-1:0] id_held_q;
  logic [NumIds-1:0] id_discard_q;
  logic [NumIds-1:0] id_degraded_q;
  logic [NumIds-1:0] id_rerun_q;  // second run of the pass
  logic [NumIds-1:0] id_retry_q;  // re-run waiting for the dispatcher
  logic [NumIds-1:0] id_stat_fail_q;
  logic [NumIds-1:0] id_owed_q;  // release owed by a retry cancelled in an overrun
  logic [NumIds-1:0] id_behind_q;  // re-run withdrawn at an expiry, picked after the others
  logic [ChW-1:0] id_ch_q[NumIds];
  logic [SlotW-1:0] id_slot_q[NumIds];
  logic [SidxW-1:0] id_t_q[NumIds];
  logic [SetIdW-1:0] id_owed_set_q[NumIds];

  logic id_free;
  logic [PassIdW-1:0] free_id;

  always_comb begin
    id_free = 1'b0;
    free_id = '0;
    for (int i = NumIds - 1; i >= 0; i--) begin
      if (!id_busy_q[i]) begin
        id_free = 1'b1;
        free_id = PassIdW'(i);
      end
    end
  end

  // DISPATCHER
  disp_state_e state_q, state_d;
  logic [SlotW-1:0] slot_q;
  logic [SidxW-1:0] t_q;
  logic [NumCh-1:0] mask_q, mask_d;
  logic [ChW-1:0] ch_q;
  logic [PassIdW-1:0] id_q;
  logic first_q;
  logic stop_q;
  logic [WorkW-1:0] charge_q, charge_d;
  logic [PassIdW-1:0] retry_id_q;
  logic [ChW-1:0] retry_ch_q;
  logic [SidxW-1:0] retry_t_q;
  logic pass_late_q;  // event's passes may no longer be offered
  logic retry_late_q;  // picked re-run may no longer be offered
  logic park_q, park_d;  // pass held back by a flush, offered after the waiting re-runs

  logic [ChW-1:0] next_ch;
  logic [NumCh-1:0] ch_bit;
  logic stop_here;
  logic reserve;
  logic held;
  logic no_coef;
  logic abort;
  logic accept;
  logic resolve;
  logic [WorkW-1:0] resolve_charge;
  logic [NumIds-1:0] stop_id;
  logic [NumIds-1:0] pickable;
  logic pick;
  logic [PassIdW-1:0] pick_id;
  logic retry_accept;
  logic retry_cut;
  logic retry_back;
  logic retry_wait;
  logic pass_shown;
  logic [NumIds-1:0] pickable_front;
  logic select_cut;
  logic pass_cut;
  logic event_cut;
  logic start_go;
  logic [SidxW-1:0] start_late_diff;
  logic [SidxW-1:0] event_late_diff;
  logic [SidxW-1:0] retry_late_diff;
  logic [SidxW-1:0] id_late_diff[NumIds];
  logic [NumIds-1:0] id_late;
  logic event_active;
  logic ready;  // the ring takes an offer
  logic [PassIdW:0] retry_count;
  logic [PassIdW:0] rerun_count;

  // No pass is offered during a flush. An offer pending at the expiry stays in its state and is
  // shown again after the flush, behind the waiting re-runs.
  assign ready = pass_ready_i && !flush_i;

  always_comb begin
    next_ch = '0;
    for (int c = NumCh - 1; c >= 0; c--) begin
      if (mask_q[c]) begin
        next_ch = ChW'(c);
      end
    end
  end

  // RETRY PICK
  // A pending retry goes ahead of the next hold request and of the next event start. A retry
  // cancelled by an overrun in this cycle is not picked.
  always_comb begin
    for (int i = 0; i < NumIds; i++) begin
      stop_id[i] = stop_i && id_busy_q[i] && (id_slot_q[i] == stop_slot_i);
    end
    pickable_front = id_retry_q & ~id_behind_q & ~stop_id;
    pickable = (pickable_front != '0) ? pickable_front : (id_retry_q & ~stop_id);
    pick_id = '0;
    for (int i = NumIds - 1; i >= 0; i--) begin
      if (pickable[i]) begin
        pick_id = PassIdW'(i);
      end
    end
  end

  // A pass held back by a flush lets every waiting re-run go first, so the dispatcher also picks
  // while it holds one. A pass cut at the read deadline in this cycle is not left for a pick.
  assign retry_wait = (id_retry_q != '0);
  assign pick = ((state_q == DispIdle) || (state_q == DispSelect) ||
                 ((state_q == DispPass) && park_q && !pass_late_q)) && (pickable != '0);
  assign retry_accept = (state_q == DispRetry) && ready && !retry_late_q;

  // READ DEADLINE
  // A pass is offered only while now + PASS < T + 3584, judged on now of the previous cycle. The
  // ring can take a command up to a frame after it is offered, so an offer at the window's last
  // period could still be pending when the window starts to be overwritten.
  assign start_go = start_i && (state_q == DispIdle);

  // Every candidate time is compared in parallel, and the start or the retry pick only selects
  // a result, because both depend on overrun_i in the same cycle.
  assign start_late_diff = now_i - start_t_i - SidxW'(DeadlineLag - PassPeriods);
  assign event_late_diff = now_i - t_q - SidxW'(DeadlineLag - PassPeriods);
  assign retry_late_diff = now_i - retry_t_q - SidxW'(DeadlineLag - PassPeriods);

  for (genvar i = 0; i < NumIds; i++) begin : g_id_late
    assign id_late_diff[i] = now_i - id_t_q[i] - SidxW'(DeadlineLag - PassPeriods);
    assign id_late[i] = !id_late_diff[i][SidxW-1];
  end

  assign retry_cut  = (state_q == DispRetry) && retry_late_q;
  assign pass_cut   = (state_q == DispPass) && pass_late_q;

  // A re-run offered and not taken at an expiry waits again, behind the re-runs the expiry makes.
  assign retry_back = expire_i && (state_q == DispRetry) && !retry_accept && !retry_cut;

  always_comb begin
    retry_count = (PassIdW + 1)'(state_q == DispRetry);
    rerun_count = '0;
    for (int i = 0; i < NumIds; i++) begin
      retry_count = retry_count + (PassIdW + 1)'(id_retry_q[i]);
      rerun_count = rerun_count + (PassIdW + 1)'(id_busy_q[i] && id_rerun_q[i]);
    end
  end

  assign ch_bit = NumCh'(1) << ch_q;
  assign event_active = (state_q != DispIdle) && ((state_q != DispRetry) || (mask_q != '0));
  assign stop_here = stop_i && (stop_slot_i == slot_q) && event_active;
  assign select_cut = (state_q == DispSelect) && (mask_q != '0) && id_free && (id_retry_q == '0) &&
      pass_late_q;
  assign reserve = (state_q == DispSelect) && (mask_q != '0) && id_free && (id_retry_q == '0) &&
      !pass_late_q;
  assign event_cut = select_cut || pass_cut;
  assign held = (state_q == DispHold) && hold_done_i && hold_ok_i && !stop_q && !stop_here;
  assign no_coef = (state_q == DispHold) && hold_done_i && !hold_ok_i && !stop_q;
  assign abort = (state_q == DispHold) && hold_done_i && hold_ok_i && (stop_q || stop_here);
  assign pass_shown = (state_q == DispPass) && !flush_i && !pass_late_q && !(park_q && retry_wait);
  assign accept = pass_shown && pass_ready_i;
  assign resolve = no_coef || (accept && !stop_q);
  assign resolve_charge = first_q ? WorkW'(FirstPassPeriods) : WorkW'(PassPeriods);

  assign hold_req_o = reserve;
  assign hold_set_o = SetIdW'(next_ch);
  assign pass_valid_o = pass_shown || (!flush_i && (state_q == DispRetry) && !retry_late_q);
  assign pass_o = (state_q == DispRetry) ?
      '{id: retry_id_q, ch: retry_ch_q, t: retry_t_q} :
      '{id: id_q, ch: ch_q, t: t_q};
  assign idle_o = (state_q == DispIdle) && (id_retry_q == '0);
  // A re-run is charged from its failed first result until its own result, because it enters
  // behind the passes issued meanwhile and then takes a full pass latency.
  assign active_charge_o = charge_q + WorkW'(rerun_count) * WorkW'(RetryPeriods);

  always_comb begin
    state_d  = state_q;
    mask_d   = mask_q;
    charge_d = charge_q;
    unique case (state_q)
      DispIdle: begin
        if (pick) begin
          state_d = DispRetry;
        end else if (start_i) begin
          state_d  = (start_ch_en_i != '0) ? DispSelect : DispIdle;
          mask_d   = start_ch_en_i;
          charge_d = WorkW'(start_charge_i);
        end
      end
      DispSelect: begin
        if (pick) begin
          state_d = DispRetry;
        end else if (mask_q == '0) begin
          state_d = DispIdle;
        end else if (reserve) begin
          state_d = DispHold;
        end else if (select_cut) begin
          state_d = DispIdle;
        end
      end
      DispHold: begin
        if (hold_done_i) begin
          if (stop_q || (stop_here && hold_ok_i)) begin
            state_d = DispIdle;
          end else if (hold_ok_i) begin
            state_d = DispPass;
          end else begin
            mask_d  = mask_q & ~ch_bit;
            state_d = (mask_d == '0) ? DispIdle : DispSelect;
          end
        end
      end
      DispPass: begin
        if (pass_cut) begin
          state_d = DispIdle;
        end else if (pick) begin
          state_d = DispRetry;
        end else if (accept) begin
          mask_d  = mask_q & ~ch_bit;
          state_d = (stop_q || (mask_d == '0)) ? DispIdle : DispSelect;
        end
      end
      DispRetry: begin
        if (retry_cut || ready || retry_back) begin
          if (park_q) begin
            state_d = DispPass;
          end else begin
            state_d = (mask_q == '0) ? DispIdle : DispSelect;
          end
        end
      end
      default: state_d = DispIdle;
    endcase

    if (resolve) begin
      charge_d = charge_q - resolve_charge;
    end

    // A cut at the read deadline ends the event like an overrun, but passes already taken run on.
    // An overrun stops the event where it stands. A hold already asked for is answered and
    // given back, and a pass already offered stays valid until the ring takes it or the read
    // deadline withdraws it.
    if (event_cut || stop_here) begin
      mask_d   = '0;
      charge_d = '0;
      if (state_d == DispSelect) begin
        state_d = DispIdle;
      end
    end

    // PARKED PASS
    // A pass whose offer is pending at an expiry or due during the flush is parked. It stays
    // parked while re-runs go ahead of it and is released in the first cycle it is shown.
    park_d = park_q;
    if (pass_shown || ((state_d != DispPass) && (state_d != DispRetry))) begin
      park_d = 1'b0;
    end
    if ((expire_i || flush_i) && (state_d == DispPass)) begin
      park_d = 1'b1;
    end
  end

  // VOTED DISPATCHER STATE
  // An upset of the state, the channel mask or the park flag could skip a channel or issue one
  // twice, and the event would then never finish or finish wrong. All three are triple-voted.
  localparam int unsigned DispStateW = $bits(disp_state_e) + NumCh + 1;

  logic [$bits(disp_state_e)-1:0] state_bits;

  lh_tmr_reg #(
      .Width(DispStateW),
      .ResetValue({DispIdle, {NumCh{1'b0}}, 1'b0})
  ) u_disp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(1'b1),
      .wdata_i({state_d, mask_d, park_d}),
      .q_o({state_bits, mask_q, park_q}),
      .mismatch_o(disp_mismatch_o)
  );

  assign state_q = disp_state_e'(state_bits);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      t_q <= '0;
      ch_q <= '0;
      id_q <= '0;
      first_q <= 1'b0;
      stop_q <= 1'b0;
      charge_q <= '0;
      retry_id_q <= '0;
      retry_ch_q <= '0;
      retry_t_q <= '0;
      pass_late_q <= 1'b0;
      retry_late_q <= 1'b0;
    end else begin
      pass_late_q <= start_go ? !start_late_diff[SidxW-1] : !event_late_diff[SidxW-1];
      retry_late_q <= pick ? id_late[pick_id] : !retry_late_diff[SidxW-1];
      charge_q <= charge_d;
      if (start_go) begin
        slot_q  <= start_slot_i;
        t_q     <= start_t_i;
        first_q <= 1'b1;
        stop_q  <= 1'b0;
      end else begin
        if (resolve) begin
          first_q <= 1'b0;
        end
        if (stop_here) begin
          stop_q <= 1'b1;
        end
      end
      if (reserve) begin
        ch_q <= next_ch;
        id_q <= free_id;
      end
      if (pick) begin
        retry_id_q <= pick_id;
        retry_ch_q <= id_ch_q[pick_id];
        retry_t_q  <= id_t_q[pick_id];
      end
    end
  end

  // ID TABLE
  logic [NumCh-1:0] slot_en_q[NumSlots];
  logic [NumCh-1:0] slot_final_q[NumSlots];
  logic [NumCh-1:0] slot_cut_q[NumSlots];  // cleared to the overrun flag in this cycle
  lh_ch_result_t slot_res_q[NumSlots][NumCh];
  logic [NumIds-1:0] res_id_bit;
  logic [NumIds-1:0] stat_id_bit;
  logic res_known;
  logic res_apply;
  logic stat_apply;
  logic [ChW-1:0] res_ch;
  logic [SlotW-1:0] res_slot;
  logic res_degraded;  // degraded before the channel's own flag is added
  logic res_fail;
  logic res_live;
  logic retry_set;
  logic res_release;
  logic [NumIds-1:0] cancel;

  assign res_id_bit = res_valid_i ? (NumIds'(1) << res_i.id) : '0;
  assign stat_id_bit = stat_valid_i ? (NumIds'(1) << stat_i.id) : '0;
  assign res_ch = id_ch_q[res_i.id];
  assign res_slot = id_slot_q[res_i.id];

  // RESULT TARGETS
  // The slot cell and the state of every id are decoded from the table ahead of time, and the
  // result and status ids only pick among them. The ports then reach the slot registers through
  // an id decode and a short AND-OR instead of a lookup followed by a slot read.
  logic [NumIds-1:0] id_open;  // busy, not discarded, channel not yet final
  logic [NumCh-1:0] id_cell[NumIds][NumSlots];
  logic [NumCh-1:0] res_cell[NumSlots];
  logic [NumCh-1:0] stat_cell[NumSlots];

  always_comb begin
    for (int i = 0; i < NumIds; i++) begin
      for (int s = 0; s < NumSlots; s++) begin
        id_cell[i][s] = (id_slot_q[i] == SlotW'(s)) ? (NumCh'(1) << id_ch_q[i]) : '0;
      end
      id_open[i] = id_busy_q[i] && !id_discard_q[i] && !slot_final_q[id_slot_q[i]][id_ch_q[i]];
    end
    for (int s = 0; s < NumSlots; s++) begin
      res_cell[s]  = '0;
      stat_cell[s] = '0;
      for (int i = 0; i < NumIds; i++) begin
        if (res_id_bit[i]) begin
          res_cell[s] = res_cell[s] | id_cell[i][s];
        end
        if (stat_id_bit[i]) begin
          stat_cell[s] = stat_cell[s] | id_cell[i][s];
        end
      end
    end
  end

  // EXPIRY
  // Every pass taken and without a result fails at an expiry, including one taken in the expiry
  // cycle, because the flush drops it in the ring. A result in order in that cycle counts as it
  // is. A first run waits for its re-run, and a re-run or a pass of a discarded event is done,
  // its hold given back through the owed releases.
  logic [NumIds-1:0] id_flight_q;  // taken by the ring, no result yet
  logic [NumIds-1:0] take_bit;
  logic [NumIds-1:0] wd_fail;
  logic [NumIds-1:0] wd_open;
  logic [NumIds-1:0] wd_retry;
  logic [NumIds-1:0] wd_final;
  logic [NumIds-1:0] wd_drop;
  logic [NumCh-1:0] wd_retry_cell[NumSlots];
  logic [NumCh-1:0] wd_final_cell[NumSlots];
  logic [NumCh-1:0] wd_degraded_cell[NumSlots];
  logic [PassIdW:0] wd_open_count;

  always_comb begin
    take_bit = '0;
    if (accept) begin
      take_bit = NumIds'(1) << id_q;
    end else if (retry_accept) begin
      take_bit = NumIds'(1) << retry_id_q;
    end
  end

  assign wd_fail  = expire_i ? ((id_flight_q | take_bit) & ~res_id_bit) : '0;
  assign wd_open  = wd_fail & id_open;
  assign wd_retry = wd_open & ~id_rerun_q;
  assign wd_final = wd_open & id_rerun_q;
  assign wd_drop  = wd_fail & ~wd_retry;

  always_comb begin
    wd_open_count = '0;
    for (int i = 0; i < NumIds; i++) begin
      wd_open_count = wd_open_count + (PassIdW + 1)'(wd_open[i]);
    end
    for (int s = 0; s < NumSlots; s++) begin
      wd_retry_cell[s] = '0;
      wd_final_cell[s] = '0;
      wd_degraded_cell[s] = '0;
      for (int i = 0; i < NumIds; i++) begin
        if (wd_retry[i]) begin
          wd_retry_cell[s] = wd_retry_cell[s] | id_cell[i][s];
        end
        if (wd_final[i]) begin
          wd_final_cell[s] = wd_final_cell[s] | id_cell[i][s];
          if (id_degraded_q[i]) begin
            wd_degraded_cell[s] = wd_degraded_cell[s] | id_cell[i][s];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_flight_q <= '0;
    end else if (expire_i) begin
      id_flight_q <= '0;
    end else begin
      id_flight_q <= (id_flight_q | take_bit) & ~res_id_bit;
    end
  end

  assign res_known = |(res_id_bit & id_busy_q);
  assign res_degraded = |(res_id_bit & id_degraded_q);
  assign res_fail = res_i.check_fail || |(res_id_bit & id_stat_fail_q);

  // RETRY DECISION
  // A first run that failed keeps its id and its hold and waits for the dispatcher. An overrun
  // of its event in the same cycle cancels it at once, and the hold is given back later.
  assign res_live = |(res_id_bit & id_open);
  assign retry_set = res_fail && |(res_id_bit & id_open & ~id_rerun_q);
  assign res_release = res_known && !retry_set;

  // A re-run that fails again ends its channel and is also an expiry of the watchdog.
  assign rerun_fail_o = id_open[res_i.id] && id_rerun_q[res_i.id] &&
      (res_i.check_fail || id_stat_fail_q[res_i.id]);

  always_comb begin
    for (int i = 0; i < NumIds; i++) begin
      cancel[i] = (stop_id[i] && (id_retry_q[i] || wd_retry[i] ||
                                  (retry_set && (res_i.id == PassIdW'(i))) ||
                                  (retry_back && (retry_id_q == PassIdW'(i))))) ||
          (retry_cut && (retry_id_q == PassIdW'(i)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_busy_q <= '0;
      id_held_q <= '0;
      id_discard_q <= '0;
      id_degraded_q <= '0;
      id_rerun_q <= '0;
      id_retry_q <= '0;
      id_behind_q <= '0;
      id_stat_fail_q <= '0;
      for (int i = 0; i < NumIds; i++) begin
        id_ch_q[i]   <= '0;
        id_slot_q[i] <= '0;
        id_t_q[i]    <= '0;
      end
    end else begin
      for (int i = 0; i < NumIds; i++) begin
        if (reserve && (free_id == PassIdW'(i))) begin
          id_busy_q[i] <= 1'b1;
          id_held_q[i] <= 1'b0;
          id_discard_q[i] <= 1'b0;
          id_degraded_q[i] <= 1'b0;
          id_rerun_q[i] <= 1'b0;
          id_retry_q[i] <= 1'b0;
          id_behind_q[i] <= 1'b0;
          id_stat_fail_q[i] <= 1'b0;
          id_ch_q[i] <= next_ch;
          id_slot_q[i] <= slot_q;
          id_t_q[i] <= t_q;
        end else begin
          if ((no_coef || abort || pass_cut) && (id_q == PassIdW'(i))) begin
            id_busy_q[i] <= 1'b0;
          end
          if (retry_cut && (retry_id_q == PassIdW'(i))) begin
            id_busy_q[i] <= 1'b0;
          end
          if (res_id_bit[i]) begin
            id_busy_q[i] <= retry_set;
            id_stat_fail_q[i] <= 1'b0;
            if (retry_set) begin
              id_rerun_q[i] <= 1'b1;
              id_retry_q[i] <= 1'b1;
            end
          end
          if (stat_valid_i && (stat_i.id == PassIdW'(i)) && stat_i.check_fail) begin
            id_stat_fail_q[i] <= 1'b1;
          end
          if (wd_retry[i]) begin
            id_rerun_q[i] <= 1'b1;
            id_retry_q[i] <= 1'b1;
            id_stat_fail_q[i] <= 1'b0;
          end
          if (wd_drop[i]) begin
            id_busy_q[i] <= 1'b0;
            id_stat_fail_q[i] <= 1'b0;
          end
          if (pick && (pick_id == PassIdW'(i))) begin
            id_retry_q[i]  <= 1'b0;
            id_behind_q[i] <= 1'b0;
          end
          if (retry_back && (retry_id_q == PassIdW'(i))) begin
            id_retry_q[i]  <= 1'b1;
            id_behind_q[i] <= 1'b1;
          end
          if (cancel[i]) begin
            id_busy_q[i]   <= 1'b0;
            id_retry_q[i]  <= 1'b0;
            id_behind_q[i] <= 1'b0;
          end
          if (held && (id_q == PassIdW'(i))) begin
            id_held_q[i] <= 1'b1;
            id_degraded_q[i] <= degraded_i[id_ch_q[i]];
          end else if (id_held_q[i] && degraded_i[id_ch_q[i]]) begin
            id_degraded_q[i] <= 1'b1;
          end
          if (stop_i && id_busy_q[i] && (id_slot_q[i] == stop_slot_i)) begin
            id_discard_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  // RELEASE
  // A result, a hold given back after an overrun or a cut, cancelled retries and passes ended by
  // an expiry can meet in one cycle. The result's release goes first, then the hold, then the
  // owed ones in id order, one per cycle.
  logic give_back;
  logic abort_pend_q;
  logic [SetIdW-1:0] abort_set_q;
  logic release_q;
  logic [SetIdW-1:0] release_set_q;
  logic owed_any;
  logic [PassIdW-1:0] owed_id;
  logic owed_take;

  always_comb begin
    owed_any = (id_owed_q != '0);
    owed_id  = '0;
    for (int i = NumIds - 1; i >= 0; i--) begin
      if (id_owed_q[i]) begin
        owed_id = PassIdW'(i);
      end
    end
  end

  assign give_back = abort || pass_cut;
  assign owed_take = owed_any && !res_release && !give_back && !abort_pend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_pend_q <= 1'b0;
      abort_set_q <= '0;
      release_q <= 1'b0;
      release_set_q <= '0;
      id_owed_q <= '0;
      for (int i = 0; i < NumIds; i++) begin
        id_owed_set_q[i] <= '0;
      end
    end else begin
      release_q <= 1'b0;
      if (res_release) begin
        release_q <= 1'b1;
        release_set_q <= SetIdW'(res_ch);
        if (give_back) begin
          abort_pend_q <= 1'b1;
          abort_set_q  <= SetIdW'(ch_q);
        end
      end else if (give_back) begin
        release_q <= 1'b1;
        release_set_q <= SetIdW'(ch_q);
      end else if (abort_pend_q) begin
        release_q <= 1'b1;
        release_set_q <= abort_set_q;
        abort_pend_q <= 1'b0;
      end else if (owed_take) begin
        release_q <= 1'b1;
        release_set_q <= id_owed_set_q[owed_id];
      end
      for (int i = 0; i < NumIds; i++) begin
        if (cancel[i] || wd_drop[i]) begin
          id_owed_q[i] <= 1'b1;
          id_owed_set_q[i] <= SetIdW'(id_ch_q[i]);
        end else if (owed_take && (owed_id == PassIdW'(i))) begin
          id_owed_q[i] <= 1'b0;
        end
      end
    end
  end

  assign release_o = release_q;
  assign release_set_o = release_set_q;

  // COUNTER PULSES
  // An expiry can fail several passes in one cycle. Their pulses leave one per cycle.
  localparam int unsigned FailDueW = PassIdW + 2;

  logic retry_pulse_q;
  logic [FailDueW-1:0] fail_due_q;
  logic [FailDueW-1:0] fail_new;

  assign fail_new = FailDueW'(wd_open_count) + FailDueW'(res_live && res_fail);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_pulse_q <= 1'b0;
      fail_due_q <= '0;
    end else begin
      retry_pulse_q <= retry_accept;
      fail_due_q <= fail_due_q + fail_new - FailDueW'(fail_due_q != '0);
    end
  end

  assign retry_o = retry_pulse_q;
  assign check_fail_o = (fail_due_q != '0);

  // RESULT SLOTS
  assign res_apply = res_live && !retry_set;
  assign stat_apply = |(stat_id_bit & id_open);

  // Only the fields a result replaces are formed here. The cell keeps its own baseline and
  // status flags, so no slot is read on the way in.
  typedef struct packed {
    logic no_coef;
    logic check_fail;
    logic degraded;
    logic signed [AmpW-1:0] amp;
    logic [Chi2W-1:0] chi2;
    logic signed [DelayW-1:0] delay;
  } res_fields_t;

  res_fields_t res_value;

  always_comb begin
    res_value.no_coef = res_i.no_coef;
    res_value.check_fail = res_fail;
    res_value.degraded = res_degraded;
    if (res_i.no_coef) begin
      res_value.amp   = '0;
      res_value.chi2  = '0;
      res_value.delay = '0;
    end else begin
      res_value.amp   = res_i.amp;
      res_value.chi2  = res_i.chi2;
      res_value.delay = DelayW'(res_i.peak) - DelayW'(WinPre);
    end
  end

  // A channel cut by an overrun or a read deadline is made final at once but cleared in the
  // next cycle, and the slot output shows the overrun flag in between. The stop from the ring
  // then loads one flag per channel instead of the whole result.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSlots; s++) begin
        slot_en_q[s] <= '0;
        slot_final_q[s] <= '0;
        slot_cut_q[s] <= '0;
        for (int c = 0; c < NumCh; c++) begin
          slot_res_q[s][c] <= '0;
        end
      end
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (start_i && (start_slot_i == SlotW'(s))) begin
          slot_en_q[s] <= start_ch_en_i;
          slot_final_q[s] <= '0;
          slot_cut_q[s] <= '0;
        end else begin
          for (int c = 0; c < NumCh; c++) begin
            slot_cut_q[s][c] <= 1'b0;
            if (slot_cut_q[s][c]) begin
              slot_res_q[s][c] <= '0;
              slot_res_q[s][c].flags[ChFlagOverrun] <= 1'b1;
            end else if (no_coef && (slot_q == SlotW'(s)) && (ch_q == ChW'(c))) begin
              slot_final_q[s][c] <= 1'b1;
              slot_res_q[s][c].flags[ChFlagNoCoef] <= 1'b1;
            end else if (res_apply && res_cell[s][c]) begin
              slot_final_q[s][c] <= 1'b1;
              slot_res_q[s][c].flags[ChFlagNoCoef] <= res_value.no_coef;
              slot_res_q[s][c].flags[ChFlagCheckFail] <= res_value.check_fail;
              slot_res_q[s][c].flags[ChFlagDegraded] <= res_value.degraded || degraded_i[c];
              slot_res_q[s][c].amp <= res_value.amp;
              slot_res_q[s][c].chi2 <= res_value.chi2;
              slot_res_q[s][c].delay <= res_value.delay;
            end else if (wd_final_cell[s][c]) begin
              slot_final_q[s][c] <= 1'b1;
              slot_res_q[s][c].flags[ChFlagNoCoef] <= 1'b0;
              slot_res_q[s][c].flags[ChFlagCheckFail] <= 1'b1;
              slot_res_q[s][c].flags[ChFlagDegraded] <= wd_degraded_cell[s][c] || degraded_i[c];
              slot_res_q[s][c].flags[ChFlagSat] <= 1'b0;
              slot_res_q[s][c].flags[ChFlagUncorr] <= 1'b0;
              slot_res_q[s][c].amp <= '0;
              slot_res_q[s][c].chi2 <= '0;
              slot_res_q[s][c].delay <= '0;
              slot_res_q[s][c].baseline <= '0;
            end else begin
              // A cell cut here still takes the updates below, because the cut clears the
              // whole cell in the next cycle. The stop then stays off the field enables.
              if (((stop_i && (stop_slot_i == SlotW'(s)) && slot_en_q[s][c]) ||
                   (event_cut && (slot_q == SlotW'(s)) && mask_q[c]) ||
                   (retry_cut && (id_slot_q[retry_id_q] == SlotW'(s)) &&
                    (retry_ch_q == ChW'(c)))) && !slot_final_q[s][c]) begin
                slot_final_q[s][c] <= 1'b1;
                slot_cut_q[s][c]   <= 1'b1;
              end
              if (retry_set && res_cell[s][c]) begin
                slot_res_q[s][c].flags[ChFlagRetried] <= 1'b1;
              end else if (wd_retry_cell[s][c]) begin
                slot_res_q[s][c].flags[ChFlagRetried] <= 1'b1;
                slot_res_q[s][c].flags[ChFlagSat] <= 1'b0;
                slot_res_q[s][c].flags[ChFlagUncorr] <= 1'b0;
                slot_res_q[s][c].baseline <= '0;
              end else if (stat_apply && stat_cell[s][c]) begin
                slot_res_q[s][c].baseline <= stat_i.baseline;
                slot_res_q[s][c].flags[ChFlagSat] <= stat_i.sat;
                slot_res_q[s][c].flags[ChFlagUncorr] <= stat_i.uncorr;
              end
            end
          end
        end

        // The clear comes last and wins over the updates above. It also comes with every start.
        if (slot_clear_i && (start_slot_i == SlotW'(s))) begin
          for (int c = 0; c < NumCh; c++) begin
            slot_res_q[s][c] <= '0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      slot_done_o[s] = &(slot_final_q[s] | ~slot_en_q[s]);
      for (int c = 0; c < NumCh; c++) begin
        slot_ch_o[s][c] = slot_res_q[s][c];
        if (slot_cut_q[s][c]) begin
          slot_ch_o[s][c] = '0;
          slot_ch_o[s][c].flags[ChFlagOverrun] = 1'b1;
        end
      end
    end
  end

  // EVENT CYCLES
  logic [31:0] cycle_q;
  logic [31:0] stamp_q[NumSlots];
  logic [NumSlots-1:0] stamped_q;
  logic [NumSlots-1:0] done_prev_q;
  logic [NumSlots-1:0] done_rise;
  logic [31:0] event_cycles_q;

  assign done_rise = slot_done_o & ~done_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
      stamped_q <= '0;
      done_prev_q <= '1;
      event_cycles_q <= '0;
      for (int s = 0; s < NumSlots; s++) begin
        stamp_q[s] <= '0;
      end
    end else begin
      cycle_q <= cycle_q + 1'b1;
      done_prev_q <= slot_done_o;
      for (int s = 0; s < NumSlots; s++) begin
        if (start_i && (start_slot_i == SlotW'(s))) begin
          stamped_q[s] <= 1'b0;
        end else if (accept && (slot_q == SlotW'(s)) && !stamped_q[s]) begin
          stamped_q[s] <= 1'b1;
          stamp_q[s]   <= cycle_q + 1'b1;
        end
        if (done_rise[s] && stamped_q[s]) begin
          event_cycles_q <= cycle_q - stamp_q[s];
        end
      end
    end
  end

  assign event_cycles_o = event_cycles_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NumIds-1:0] id_stat_q;
  logic [SidxW-1:0] now_prev_q;
  logic [SidxW-1:0] start_period_q[NumSlots];
  logic [SidxW-1:0] last_done_period_q;
  logic [ChargeW-1:0] slot_charge_q[NumSlots];
  logic [SidxW-1:0] charge_base[NumSlots];
  logic [SidxW-1:0] base_diff[NumSlots];
  logic [WorkW-1:0] slot_retries_q[NumSlots];
  logic [NumSlots-1:0] slot_expired_q;  // an expiry met the event before it finished
  logic [NumIds-1:0] retry_id_bit;

  assign retry_id_bit = retry_set ? (NumIds'(1) << res_i.id) : '0;

  // The previous finish counts only when it lies shortly after the start, so that a pause of
  // 2^31 periods or more between two events does not wrap the compare.
  localparam int unsigned BaseSpan = 1 << 16;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      base_diff[s] = start_period_q[s] - last_done_period_q;
      charge_base[s] = (base_diff[s][SidxW-1] && (base_diff[s] > SidxW'(-BaseSpan))) ?
          last_done_period_q : start_period_q[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_stat_q <= '0;
      now_prev_q <= '0;
      last_done_period_q <= '0;
      slot_expired_q <= '0;
      for (int s = 0; s < NumSlots; s++) begin
        start_period_q[s] <= '0;
        slot_charge_q[s]  <= '0;
        slot_retries_q[s] <= '0;
      end
    end else begin
      id_stat_q  <= (id_stat_q | stat_id_bit) & ~(reserve ? (NumIds'(1) << free_id) : '0) &
          ~retry_id_bit & ~wd_fail;
      now_prev_q <= now_i;
      for (int s = 0; s < NumSlots; s++) begin
        if (start_i && (start_slot_i == SlotW'(s))) begin
          start_period_q[s] <= now_i;
          slot_charge_q[s]  <= start_charge_i;
          slot_retries_q[s] <= '0;
          slot_expired_q[s] <= 1'b0;
        end else if (expire_i && !slot_done_o[s]) begin
          slot_expired_q[s] <= 1'b1;
        end else if (retry_set && (res_slot == SlotW'(s))) begin
          slot_retries_q[s] <= slot_retries_q[s] + 1'b1;
        end
        if (done_rise[s] && stamped_q[s]) begin
          last_done_period_q <= now_prev_q;
        end
      end
    end
  end
`endif

  `LH_ASSERT(PassStartIdle, start_i |-> (state_q == DispIdle), clk_i, rst_ni)
  `LH_ASSERT(PassClearOnStart, start_i |-> slot_clear_i, clk_i, rst_ni)
  `LH_ASSERT(PassHoldAnswered, (state_q == DispHold) |-> hold_done_i, clk_i, rst_ni)
  `LH_ASSERT(PassNoStrayHoldDone, hold_done_i |-> (state_q == DispHold), clk_i, rst_ni)
  // An offer is held until taken, except where the read deadline withdraws it.
  `LH_ASSERT(PassHandshake, (pass_valid_o && !pass_ready_i) |=> (pass_valid_o ? $stable(pass_o)
                            : (pass_cut || retry_cut || flush_i)), clk_i, rst_ni)
  `LH_ASSERT(PassWindowIntact, pass_valid_o |-> ((now_i - pass_o.t) < SidxW'(DeadlineLag)), clk_i,
             rst_ni)
  `LH_ASSERT(
      PassStatKnownId,
      stat_valid_i |-> (id_busy_q[stat_i.id] && id_held_q[stat_i.id] && !id_stat_q[stat_i.id]),
      clk_i, rst_ni)
  `LH_ASSERT(PassResultAfterStat, res_valid_i |-> (id_busy_q[res_i.id] && id_stat_q[res_i.id]),
             clk_i, rst_ni)
  `LH_ASSERT(PassChargeNoWrap, resolve |-> (charge_q >= resolve_charge), clk_i, rst_ni)
  `LH_ASSERT(PassChargeEmpty, (state_q == DispIdle) |-> (charge_q == '0), clk_i, rst_ni)
  `LH_ASSERT(PassRetryOnce, retry_set |-> !id_rerun_q[res_i.id], clk_i, rst_ni)
  `LH_ASSERT(PassRetryKeepsHold, (id_retry_q != '0) |-> ((id_retry_q & ~id_held_q) == '0), clk_i,
             rst_ni)
  `LH_ASSERT(PassCancelNotOwed, (cancel & id_owed_q) == '0, clk_i, rst_ni)
  `LH_ASSERT(PassRetryFromIdle,
             pick |-> ((state_q == DispIdle) || (state_q == DispSelect) || (state_q == DispPass)),
             clk_i, rst_ni)
  `LH_ASSERT(PassParkedState, park_q |-> ((state_q == DispPass) || (state_q == DispRetry)), clk_i,
             rst_ni)
  `LH_ASSERT(PassBehindWaits, (id_behind_q & ~id_retry_q) == '0, clk_i, rst_ni)
  `LH_ASSERT(PassShownStays, (pass_shown && !pass_ready_i) |=> (pass_shown || pass_cut || flush_i),
             clk_i, rst_ni)
  `LH_COVER(PassRetryBetweenPasses, pick && (state_q == DispSelect) && (mask_q != '0), clk_i,
            rst_ni)
  `LH_COVER(PassRetryWhileIdle, pick && (state_q == DispIdle), clk_i, rst_ni)
  `LH_COVER(PassRetriesWaiting, retry_count > (PassIdW + 1)'(1), clk_i, rst_ni)
  `LH_COVER(PassRetryCancelled, cancel != '0, clk_i, rst_ni)
  `LH_COVER(PassCutBeforeHold, select_cut, clk_i, rst_ni)
  `LH_COVER(PassOfferWithdrawn, pass_cut && $past(pass_valid_o), clk_i, rst_ni)
  `LH_COVER(PassRetryCut, retry_cut, clk_i, rst_ni)
  `LH_ASSERT(PassFlightTaken, (id_flight_q & ~id_busy_q) == '0, clk_i, rst_ni)
  `LH_ASSERT(PassFlightNotWaiting, (id_flight_q & id_retry_q) == '0, clk_i, rst_ni)
  `LH_ASSERT(PassTakeNotInFlight, (take_bit & id_flight_q) == '0, clk_i, rst_ni)
  `LH_ASSERT(PassResultInFlight, res_valid_i |-> id_flight_q[res_i.id], clk_i, rst_ni)
  `LH_ASSERT(PassExpiryNotOwed, (wd_drop & id_owed_q) == '0, clk_i, rst_ni)
  `LH_ASSERT(PassNoTakeInFlush, flush_i |-> !accept && !retry_accept, clk_i, rst_ni)
  `LH_COVER(PassExpiryRetry, wd_retry != '0, clk_i, rst_ni)
  `LH_COVER(PassExpiryFinal, wd_final != '0, clk_i, rst_ni)
  `LH_COVER(PassExpiryTwoIds, wd_open_count > (PassIdW + 1)'(1), clk_i, rst_ni)
  `LH_COVER(PassExpiryOverrun, (wd_retry != '0) && stop_i, clk_i, rst_ni)
  `LH_COVER(PassParkedBehindRetry, pick && (state_q == DispPass), clk_i, rst_ni)
  `LH_COVER(PassRetryWithdrawn, retry_back, clk_i, rst_ni)
  `LH_COVER(PassSecondFailure, res_valid_i && rerun_fail_o, clk_i, rst_ni)
  for (genvar s = 0; s < NumSlots; s++) begin : g_charge_check
    // The last result must come by the end of period max(start, previous finish) + C, plus
    // one re-run charge for every retry of the event. An event met by an expiry is exempt,
    // because the stall before it is outside the pipeline's worst case.
    `LH_ASSERT(PassWithinCharge,
               (done_rise[s] && stamped_q[s] && !slot_expired_q[s]) |->
               ((now_prev_q - charge_base[s]) <=
                SidxW'(slot_charge_q[s]) + SidxW'(slot_retries_q[s]) * SidxW'(RetryPeriods)),
               clk_i, rst_ni)
  end

endmodule
