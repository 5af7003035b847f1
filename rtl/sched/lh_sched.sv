// Scheduler and event builder of Linhares-PSD.
`include "lh_assert.svh"

module lh_sched
  import lh_pkg::*;
#(
    parameter lh_variant_e Variant = VariantC
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic          [  SidxW-1:0] now_i,
    input  logic                        period_start_i,
    input  logic          [  NumCh-1:0] ch_en_i,
    input  logic                        evt_valid_i,
    input  lh_event_t                   evt_i,
    input  logic                        mark_valid_i,
    input  lh_mark_t                    mark_i,
    output logic                        pass_valid_o,
    input  logic                        pass_ready_i,
    output lh_pass_cmd_t                pass_o,
    input  logic                        stat_valid_i,
    input  lh_pass_stat_t               stat_i,
    input  logic                        res_valid_i,
    input  lh_of_result_t               res_i,
    output logic                        flush_o,
    output logic                        wdog_o,
    output logic                        hold_req_o,
    output logic          [ SetIdW-1:0] hold_set_o,
    input  logic                        hold_done_i,
    input  logic                        hold_ok_i,
    output logic                        release_o,
    output logic          [ SetIdW-1:0] release_set_o,
    input  logic          [NumSets-1:0] degraded_i,
    output logic                        retry_o,
    output logic                        check_fail_o,
    output logic                        lock_valid_o,
    output logic          [  SidxW-1:0] lock_sidx_o,
    input  logic                        overrun_i,
    output logic                        rec_valid_o,
    input  logic                        rec_ready_i,
    output lh_rec_hdr_t                 rec_hdr_o,
    output lh_ch_result_t               rec_ch_o      [NumCh],
    output logic          [   SeqW-1:0] seq_next_o,
    output logic                        queue_empty_o,
    output logic          [       31:0] event_cycles_o,
    output logic                        tmr_err_o
);

  localparam int unsigned ChargeW = 9;  // FirstPassPeriods + 11 * PassPeriods
  localparam int unsigned WorkW = 16;  // charges of 16 queued events
  localparam int unsigned NumSlots = 2;  // events with results in assembly or waiting
  localparam int unsigned SlotW = $clog2(NumSlots);

  // ADMISSION TO QUEUE
  logic decide_admit;
  logic arr_valid;
  logic arr_admit;
  lh_event_t arr_evt;
  logic [NumCh-1:0] arr_ch_en;
  logic [ChargeW-1:0] arr_charge;
  logic arr_pileup;
  logic probe_valid;
  logic [SidxW-1:0] probe_sidx;
  logic queue_free;
  logic leave_valid;
  logic [WorkW-1:0] leave_charge;
  logic admit_seq_mismatch;
  logic queue_seq_mismatch;
  logic queue_ptr_mismatch;
  logic disp_mismatch;

  // QUEUE TO DISPATCH
  logic disp_idle;
  logic [WorkW-1:0] active_charge;
  logic start;
  logic [SlotW-1:0] start_slot;
  logic slot_clear;
  logic [NumCh-1:0] start_ch_en;
  logic [SidxW-1:0] start_t;
  logic [ChargeW-1:0] start_charge;
  logic stop;
  logic [SlotW-1:0] stop_slot;
  logic [NumSlots-1:0] slot_done;
  lh_ch_result_t slot_ch[NumSlots][NumCh];

  // INPUT REGISTERS
  // Stats and results are registered where they enter, because a result fans out to every cell
  // of both result slots. Every rule of the scheduler counts them from this register.
  logic stat_valid_q;
  lh_pass_stat_t stat_q;
  logic res_valid_q;
  lh_of_result_t res_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_valid_q <= 1'b0;
      stat_q <= '0;
      res_valid_q <= 1'b0;
      res_q <= '0;
    end else begin
      stat_valid_q <= stat_valid_i;
      res_valid_q  <= res_valid_i;
      if (stat_valid_i) begin
        stat_q <= stat_i;
      end
      if (res_valid_i) begin
        res_q <= res_i;
      end
    end
  end

  // WATCHDOG
  logic stat_ok;
  logic res_ok;
  logic rerun_fail;
  logic expire;
  logic flushing;

  lh_sched_watchdog u_watchdog (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .offered_i(pass_valid_o),
      .take_i(pass_valid_o && pass_ready_i),
      .take_id_i(pass_o.id),
      .stat_valid_i(stat_valid_q),
      .stat_id_i(stat_q.id),
      .res_valid_i(res_valid_q),
      .res_id_i(res_q.id),
      .rerun_fail_i(rerun_fail),
      .stat_ok_o(stat_ok),
      .res_ok_o(res_ok),
      .expire_o(expire),
      .flush_o(flush_o),
      .flushing_o(flushing),
      .wdog_o(wdog_o)
  );

  lh_sched_admit #(
      .Variant(Variant),
      .ChargeW(ChargeW),
      .WorkW  (WorkW)
  ) u_admit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .now_i(now_i),
      .period_start_i(period_start_i),
      .ch_en_i(ch_en_i),
      .evt_valid_i(evt_valid_i),
      .evt_i(evt_i),
      .mark_valid_i(mark_valid_i),
      .mark_i(mark_i),
      .queue_free_i(queue_free),
      .active_charge_i(active_charge),
      .leave_valid_i(leave_valid),
      .leave_charge_i(leave_charge),
      .admit_o(decide_admit),
      .arr_valid_o(arr_valid),
      .arr_admit_o(arr_admit),
      .arr_evt_o(arr_evt),
      .arr_ch_en_o(arr_ch_en),
      .arr_charge_o(arr_charge),
      .arr_pileup_o(arr_pileup),
      .probe_valid_o(probe_valid),
      .probe_sidx_o(probe_sidx),
      .seq_next_o(seq_next_o),
      .seq_mismatch_o(admit_seq_mismatch)
  );

  lh_sched_queue #(
      .ChargeW (ChargeW),
      .WorkW   (WorkW),
      .NumSlots(NumSlots)
  ) u_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .now_i(now_i),
      .period_start_i(period_start_i),
      .decide_admit_i(decide_admit),
      .arr_valid_i(arr_valid),
      .arr_admit_i(arr_admit),
      .arr_evt_i(arr_evt),
      .arr_ch_en_i(arr_ch_en),
      .arr_charge_i(arr_charge),
      .arr_pileup_i(arr_pileup),
      .probe_valid_i(probe_valid),
      .probe_sidx_i(probe_sidx),
      .queue_free_o(queue_free),
      .queue_empty_o(queue_empty_o),
      .leave_valid_o(leave_valid),
      .leave_charge_o(leave_charge),
      .disp_idle_i(disp_idle),
      .start_o(start),
      .start_slot_o(start_slot),
      .slot_clear_o(slot_clear),
      .start_ch_en_o(start_ch_en),
      .start_t_o(start_t),
      .start_charge_o(start_charge),
      .stop_o(stop),
      .stop_slot_o(stop_slot),
      .slot_done_i(slot_done),
      .slot_ch_i(slot_ch),
      .lock_valid_o(lock_valid_o),
      .lock_sidx_o(lock_sidx_o),
      .overrun_i(overrun_i),
      .rec_valid_o(rec_valid_o),
      .rec_ready_i(rec_ready_i),
      .rec_hdr_o(rec_hdr_o),
      .rec_ch_o(rec_ch_o),
      .seq_mismatch_o(queue_seq_mismatch),
      .ptr_mismatch_o(queue_ptr_mismatch)
  );

  lh_sched_pass #(
      .ChargeW (ChargeW),
      .WorkW   (WorkW),
      .NumSlots(NumSlots)
  ) u_pass (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .now_i(now_i),
      .start_i(start),
      .start_slot_i(start_slot),
      .slot_clear_i(slot_clear),
      .start_ch_en_i(start_ch_en),
      .start_t_i(start_t),
      .start_charge_i(start_charge),
      .stop_i(stop),
      .stop_slot_i(stop_slot),
      .idle_o(disp_idle),
      .active_charge_o(active_charge),
      .pass_valid_o(pass_valid_o),
      .pass_ready_i(pass_ready_i),
      .pass_o(pass_o),
      .stat_valid_i(stat_ok),
      .stat_i(stat_q),
      .res_valid_i(res_ok),
      .res_i(res_q),
      .expire_i(expire),
      .flush_i(flushing),
      .rerun_fail_o(rerun_fail),
      .hold_req_o(hold_req_o),
      .hold_set_o(hold_set_o),
      .hold_done_i(hold_done_i),
      .hold_ok_i(hold_ok_i),
      .release_o(release_o),
      .release_set_o(release_set_o),
      .degraded_i(degraded_i),
      .retry_o(retry_o),
      .check_fail_o(check_fail_o),
      .slot_done_o(slot_done),
      .slot_ch_o(slot_ch),
      .event_cycles_o(event_cycles_o),
      .disp_mismatch_o(disp_mismatch)
  );

  // VOTED COPIES
  assign tmr_err_o = admit_seq_mismatch || queue_seq_mismatch || queue_ptr_mismatch ||
      disp_mismatch;

  // ASSERTIONS
  `LH_ASSERT_KNOWN(SchedPassValidKnown, pass_valid_o, clk_i, rst_ni)
  `LH_ASSERT_KNOWN(SchedHoldReqKnown, hold_req_o, clk_i, rst_ni)
  `LH_ASSERT_KNOWN(SchedFlushKnown, {flush_o, wdog_o}, clk_i, rst_ni)
  `LH_ASSERT(SchedOneArrival, !(evt_valid_i && mark_valid_i), clk_i, rst_ni)

endmodule
