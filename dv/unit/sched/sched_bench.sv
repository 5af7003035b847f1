// Behavioural ring, filter, store and record sink around one lh_sched.
`timescale 1ns / 1ps

module sched_bench
  import lh_pkg::*;
#(
    parameter lh_variant_e Variant = VariantC,
    parameter string Tag = "c"
) (
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned NumIds = 1 << PassIdW;
  localparam int unsigned FirstPeriodOffset = 2;  // first period opens this many cycles after reset

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT PORTS
  logic [SidxW-1:0] now;
  logic period_start;
  logic [NumCh-1:0] ch_en;
  logic evt_valid;
  lh_event_t evt;
  logic mark_valid;
  lh_mark_t mark;
  logic pass_valid;
  logic pass_ready;
  lh_pass_cmd_t pass;
  logic stat_valid;
  lh_pass_stat_t stat;
  logic res_valid;
  lh_of_result_t res;
  logic hold_req;
  logic [SetIdW-1:0] hold_set;
  logic hold_done;
  logic hold_ok;
  logic release_req;
  logic [SetIdW-1:0] release_set;
  logic [NumSets-1:0] degraded;
  logic lock_valid;
  logic [SidxW-1:0] lock_sidx;
  logic overrun;
  logic rec_valid;
  logic rec_ready;
  lh_rec_hdr_t rec_hdr;
  lh_ch_result_t rec_ch[NumCh];
  logic [SeqW-1:0] seq_next;
  logic queue_empty;
  logic [31:0] event_cycles;
  logic retry_pulse;
  logic check_fail_pulse;
  logic tmr_err;
  logic flush;
  logic wdog;

  lh_sched #(
      .Variant(Variant)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .now_i(now),
      .period_start_i(period_start),
      .ch_en_i(ch_en),
      .evt_valid_i(evt_valid),
      .evt_i(evt),
      .mark_valid_i(mark_valid),
      .mark_i(mark),
      .pass_valid_o(pass_valid),
      .pass_ready_i(pass_ready),
      .pass_o(pass),
      .stat_valid_i(stat_valid),
      .stat_i(stat),
      .res_valid_i(res_valid),
      .res_i(res),
      .flush_o(flush),
      .wdog_o(wdog),
      .hold_req_o(hold_req),
      .hold_set_o(hold_set),
      .hold_done_i(hold_done),
      .hold_ok_i(hold_ok),
      .release_o(release_req),
      .release_set_o(release_set),
      .degraded_i(degraded),
      .retry_o(retry_pulse),
      .check_fail_o(check_fail_pulse),
      .lock_valid_o(lock_valid),
      .lock_sidx_o(lock_sidx),
      .overrun_i(overrun),
      .rec_valid_o(rec_valid),
      .rec_ready_i(rec_ready),
      .rec_hdr_o(rec_hdr),
      .rec_ch_o(rec_ch),
      .seq_next_o(seq_next),
      .queue_empty_o(queue_empty),
      .event_cycles_o(event_cycles),
      .tmr_err_o(tmr_err)
  );

  // TESTBENCH STATE
  int log_fd;
  int stim_fd;
  longint cycle = 0;
  longint reset_end = 0;
  longint reset_until = 10;
  int period_cycles = 128;
  int ready_percent = 100;
  logic [NumSets-1:0] set_valid = '1;
  logic [NumSets-1:0] race_armed = '0;
  logic [NumSets-1:0] pulse_armed = '0;
  int pulse_delay[NumSets];
  int pulse_length[NumSets];
  longint pulse_from[NumSets];
  longint pulse_until[NumSets];
  logic [NumSets-1:0] degraded_base = '0;
  logic auto_overrun = 1'b0;
  logic overrun_next = 1'b0;
  int overrun_hold_set = -1;  // overrun in the cycle a hold of this set is answered
  logic overrun_on_move = 1'b0;  // overrun in the cycle the lock moves on
  int accept_min = 4;
  int accept_max = 40;
  int stat_min = 20;
  int stat_max = 200;
  int result_min = 20;
  int result_max = 400;
  int accept_wait = -1;
  int ring_gap = 0;  // least cycles between two passes taken by the ring
  longint last_take_at = 0;
  logic overrun_forbidden = 1'b0;
  longint last_stat_at = 0;
  longint last_result_at = 0;
  logic hold_pending = 1'b0;
  logic [SetIdW-1:0] hold_pending_set;
  longint end_cycle = 0;
  int errors = 0;
  logic finished = 1'b0;

  // record formatter, busy for a while after each event record
  int fmt_min = 0;
  int fmt_max = 0;
  int fmt_left = 0;

  // voted copy upsets
  int upset_register = -1;
  int upset_copy = 0;
  logic [SeqW-1:0] upset_value;
  logic [$bits(u_dut.u_queue.u_ptr.q_o)-1:0] upset_ptr;
  logic [$bits(u_dut.u_pass.u_disp.q_o)-1:0] upset_disp;
  logic upset_forced = 1'b0;

  // ring and filter work in flight, by pass id
  logic [NumIds-1:0] id_flight = '0;
  longint stat_at[NumIds];
  longint result_at[NumIds];
  int id_fail[NumIds];  // forced verdicts of the run, or -1 for random ones

  // Forced check verdicts by pass, keyed by T and channel. Bit 0 fails the result of the first
  // run, bit 1 that of the re-run, bits 2 and 3 the ring stat of either run.
  int fail_mask[longint];
  int fail_runs[longint];
  int stat_fail_percent = 2;
  int result_fail_percent = 3;
  logic overrun_on_fail = 1'b0;  // overrun in the cycle the next forced failing result counts
  logic overrun_after = 1'b0;
  logic offer_open = 1'b0;
  lh_pass_cmd_t offer;  // command of the open offer

  // Datapath faults for the watchdog. A freeze stops stats and results (bit 0) or takes (bit 1)
  // until the next flush, and bit 2 stops both once the next re-run is offered. A swap sends
  // the next result (1) or stat (2) with the id of the youngest pass in flight while an older
  // one waits, or loses the next stat (3).
  int freeze = 0;
  int swap = 0;
  int storm_left = 0;  // cycles left in which every cycle opens a period
  logic swap_overrun = 1'b0;  // overrun in the cycle the swapped result counts
  logic flush_seen = 1'b0;
  logic flush_drop = 1'b0;  // the ring drops its passes in the cycle after flush_o rises
  longint take_at[NumIds];
  longint now_offset = 0;  // added to the period count, to cross long pauses

  // record presentation
  logic presented = 1'b0;
  logic [SeqW-1:0] presented_seq;
  logic [SidxW:0] lock_seen = '1;
  logic [31:0] cycles_seen = '0;
  logic [SeqW-1:0] seq_seen = '0;
  logic [NumSets-1:0] degraded_seen = '0;

  // next stimulus line
  longint next_cycle;
  string next_cmd;
  longint arg[5];
  logic stim_done = 1'b0;

  task automatic read_stim();
    int n;
    n = $fscanf(
        stim_fd,
        "%d %s %d %d %d %d %d\n",
        next_cycle,
        next_cmd,
        arg[0],
        arg[1],
        arg[2],
        arg[3],
        arg[4]
    );
    if (n != 7) begin
      stim_done = 1'b1;
    end
  endtask

  // Pass id taken last among those in flight other than the given one, or -1.
  function automatic int youngest_other(int id);
    int found = -1;
    for (int i = 0; i < NumIds; i++) begin
      if (i != id && id_flight[i] && (found < 0 || take_at[i] > take_at[found])) begin
        found = i;
      end
    end
    return found;
  endfunction

  function automatic int rand_between(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom_range(32'(hi - lo), 0));
  endfunction

  // COPY FORCES
  // Register 0 is the arrival sequence counter, 1 the record sequence counter, 2 the queue
  // pointers and 3 the dispatcher state.
  task automatic force_copy(int register, int copy);
    upset_value = ~(register == 0 ? u_dut.u_admit.u_seq.q_o : u_dut.u_queue.u_out_seq.q_o);
    upset_ptr   = ~u_dut.u_queue.u_ptr.q_o;
    upset_disp  = ~u_dut.u_pass.u_disp.q_o;
    case ({
      register[1:0], copy[1:0]
    })
      4'b0000: force u_dut.u_admit.u_seq.g_copy[0].u_copy.copy_q = upset_value;
      4'b0001: force u_dut.u_admit.u_seq.g_copy[1].u_copy.copy_q = upset_value;
      4'b0010: force u_dut.u_admit.u_seq.g_copy[2].u_copy.copy_q = upset_value;
      4'b0100: force u_dut.u_queue.u_out_seq.g_copy[0].u_copy.copy_q = upset_value;
      4'b0101: force u_dut.u_queue.u_out_seq.g_copy[1].u_copy.copy_q = upset_value;
      4'b0110: force u_dut.u_queue.u_out_seq.g_copy[2].u_copy.copy_q = upset_value;
      4'b1000: force u_dut.u_queue.u_ptr.g_copy[0].u_copy.copy_q = upset_ptr;
      4'b1001: force u_dut.u_queue.u_ptr.g_copy[1].u_copy.copy_q = upset_ptr;
      4'b1010: force u_dut.u_queue.u_ptr.g_copy[2].u_copy.copy_q = upset_ptr;
      4'b1100: force u_dut.u_pass.u_disp.g_copy[0].u_copy.copy_q = upset_disp;
      4'b1101: force u_dut.u_pass.u_disp.g_copy[1].u_copy.copy_q = upset_disp;
      4'b1110: force u_dut.u_pass.u_disp.g_copy[2].u_copy.copy_q = upset_disp;
      default: begin
        $display("ERROR no voted copy %0d of register %0d", copy, register);
        errors++;
      end
    endcase
  endtask

  task automatic release_copy();
    release u_dut.u_admit.u_seq.g_copy[0].u_copy.copy_q;
    release u_dut.u_admit.u_seq.g_copy[1].u_copy.copy_q;
    release u_dut.u_admit.u_seq.g_copy[2].u_copy.copy_q;
    release u_dut.u_queue.u_out_seq.g_copy[0].u_copy.copy_q;
    release u_dut.u_queue.u_out_seq.g_copy[1].u_copy.copy_q;
    release u_dut.u_queue.u_out_seq.g_copy[2].u_copy.copy_q;
    release u_dut.u_queue.u_ptr.g_copy[0].u_copy.copy_q;
    release u_dut.u_queue.u_ptr.g_copy[1].u_copy.copy_q;
    release u_dut.u_queue.u_ptr.g_copy[2].u_copy.copy_q;
    release u_dut.u_pass.u_disp.g_copy[0].u_copy.copy_q;
    release u_dut.u_pass.u_disp.g_copy[1].u_copy.copy_q;
    release u_dut.u_pass.u_disp.g_copy[2].u_copy.copy_q;
  endtask

  // COMMANDS
  task automatic run_command();
    case (next_cmd)
      "evt": begin
        evt_valid = 1'b1;
        evt.t = SidxW'(arg[0]);
        evt.ts = TsW'(arg[1]);
        evt.fired = NumCh'(arg[2]);
        ch_en = NumCh'(arg[3]);
      end
      "mark": begin
        mark_valid = 1'b1;
        mark.sidx = SidxW'(arg[0]);
        mark.ch = ChW'(arg[1]);
      end
      "ready": ready_percent = int'(arg[0]);
      "setvalid": set_valid = NumSets'(arg[0]);
      "race": race_armed[arg[0]] = 1'b1;
      "degraded": degraded_base = NumSets'(arg[0]);
      "degpulse": begin
        pulse_armed[arg[0]]  = 1'b1;
        pulse_delay[arg[0]]  = int'(arg[1]);
        pulse_length[arg[0]] = int'(arg[2]);
      end
      "ovr": overrun = 1'b1;
      "ovrhold": overrun_hold_set = int'(arg[0]);
      "ovrmove": overrun_on_move = 1'b1;
      "autoovr": auto_overrun = arg[0][0];
      "period": period_cycles = int'(arg[0]);
      "ring": begin
        accept_min = int'(arg[0]);
        accept_max = int'(arg[1]);
        stat_min = int'(arg[2]);
        stat_max = int'(arg[3]);
        accept_wait = -1;
      end
      "filter": begin
        result_min = int'(arg[0]);
        result_max = int'(arg[1]);
      end
      "gap": ring_gap = int'(arg[0]);
      "noovr": overrun_forbidden = arg[0][0];
      "fail": fail_mask[longint'(arg[0])*16+arg[1]] = int'(arg[2]);
      "failrate": begin
        result_fail_percent = int'(arg[0]);
        stat_fail_percent   = int'(arg[1]);
      end
      "ovrfail": overrun_on_fail = 1'b1;
      "freeze": freeze = int'(arg[0]);
      "swap": begin
        swap = int'(arg[0]);
        swap_overrun = arg[1][0];
      end
      "skip": now_offset += arg[0];
      "storm": storm_left = int'(arg[0]);
      "fmt": begin
        fmt_min = int'(arg[0]);
        fmt_max = int'(arg[1]);
      end
      "upset": begin
        upset_register = int'(arg[0]);
        upset_copy = int'(arg[1]);
      end
      "rst": reset_until = cycle + arg[0];
      "drain": $fwrite(log_fd, "%0d DR\n", cycle);
      "end": end_cycle = cycle;
      default: begin
        $display("ERROR unknown stimulus command %s", next_cmd);
        errors++;
      end
    endcase
  endtask

  // DRIVE AND LOG
  // Inputs change on the falling edge and every transfer is logged with the cycle it completes in.
  initial begin
    done_o   = 1'b0;
    errors_o = 0;
    stim_fd  = $fopen({"stim_", Tag, ".txt"}, "r");
    log_fd   = $fopen({"sim_log_", Tag, ".txt"}, "w");
    if (stim_fd == 0 || log_fd == 0) begin
      $display("ERROR cannot open stim_%s.txt or sim_log_%s.txt", Tag, Tag);
      $fatal(1);
    end
    now = '0;
    period_start = 1'b0;
    ch_en = '1;
    evt_valid = 1'b0;
    evt = '0;
    mark_valid = 1'b0;
    mark = '0;
    pass_ready = 1'b0;
    stat_valid = 1'b0;
    stat = '0;
    res_valid = 1'b0;
    res = '0;
    hold_done = 1'b0;
    hold_ok = 1'b0;
    degraded = '0;
    overrun = 1'b0;
    rec_ready = 1'b0;
    for (int i = 0; i < NumSets; i++) begin
      pulse_from[i]  = 0;
      pulse_until[i] = 0;
    end
    read_stim();
  end

  always @(negedge clk) begin
    longint since;
    lh_ch_result_t channel;
    longint fail_key;
    int fail_run;

    if (!finished) begin

      // DEFAULTS
      period_start = 1'b0;
      evt_valid = 1'b0;
      mark_valid = 1'b0;
      overrun = 1'b0;
      stat_valid = 1'b0;
      res_valid = 1'b0;
      hold_done = 1'b0;
      hold_ok = 1'b0;
      pass_ready = 1'b0;
      rec_ready = 1'b0;

      while (!stim_done && next_cycle <= cycle) begin
        if (next_cycle < cycle) begin
          $display("ERROR stimulus line for cycle %0d is late", next_cycle);
          errors++;
        end
        run_command();
        read_stim();
      end

      // RESET
      if (cycle < reset_until) begin
        if (rst_n) begin
          $fwrite(log_fd, "%0d RST 0\n", cycle);
        end
        rst_n = 1'b0;
        evt_valid = 1'b0;
        mark_valid = 1'b0;
        overrun = 1'b0;
        now = '0;
        id_flight = '0;
        overrun_next = 1'b0;
        overrun_hold_set = -1;
        overrun_on_move = 1'b0;
        overrun_on_fail = 1'b0;
        overrun_after = 1'b0;
        freeze = 0;
        swap = 0;
        storm_left = 0;
        swap_overrun = 1'b0;
        flush_seen = 1'b0;
        flush_drop = 1'b0;
        now_offset = 0;
        offer_open = 1'b0;
        fail_runs.delete();
        hold_pending = 1'b0;
        accept_wait = -1;
        presented = 1'b0;
        fmt_left = 0;
        race_armed = '0;
        lock_seen = '1;
        cycles_seen = '0;
        seq_seen = '0;
        reset_end = reset_until;
      end else begin
        if (!rst_n) begin
          $fwrite(log_fd, "%0d RST 1\n", cycle);
        end
        rst_n = 1'b1;

        // PERIODS
        // A bus fault can open a period at every beat. The storm does so with now held.
        since = cycle - reset_end - FirstPeriodOffset;
        if (since >= 0 && (since % period_cycles) == 0) begin
          period_start = 1'b1;
          now = SidxW'(since / period_cycles + now_offset);
          $fwrite(log_fd, "%0d PS %0d\n", cycle, now);
        end else if (storm_left > 0) begin
          period_start = 1'b1;
          $fwrite(log_fd, "%0d PS %0d\n", cycle, now);
        end
        if (storm_left > 0) begin
          storm_left--;
        end

        // STORE HOLDS
        if (hold_pending) begin
          hold_done = 1'b1;
          hold_ok   = set_valid[hold_pending_set];
          if (int'(hold_pending_set) == overrun_hold_set) begin
            overrun_hold_set = -1;
            overrun = 1'b1;
          end
          // A pulse armed on a set degrades it for a while after its next hold is taken.
          if (hold_ok && pulse_armed[hold_pending_set]) begin
            pulse_armed[hold_pending_set] = 1'b0;
            pulse_from[hold_pending_set] = cycle + pulse_delay[hold_pending_set];
            pulse_until[hold_pending_set] = cycle + pulse_delay[hold_pending_set] +
              pulse_length[hold_pending_set];
          end
          $fwrite(log_fd, "%0d HD %0d %0d\n", cycle, hold_pending_set, hold_ok);
        end
        hold_pending = 1'b0;
        if (hold_req) begin
          // An armed race is a begin in the same cycle as the hold, so the begin wins.
          if (race_armed[hold_set]) begin
            race_armed[hold_set] = 1'b0;
            set_valid[hold_set]  = 1'b0;
          end
          hold_pending = 1'b1;
          hold_pending_set = hold_set;
          $fwrite(log_fd, "%0d HQ %0d\n", cycle, hold_set);
        end
        if (release_req) begin
          $fwrite(log_fd, "%0d RL %0d\n", cycle, release_set);
        end
        degraded = degraded_base;
        for (int i = 0; i < NumSets; i++) begin
          if (cycle >= pulse_from[i] && cycle < pulse_until[i]) begin
            degraded[i] = 1'b1;
          end
        end
        if (degraded != degraded_seen) begin
          degraded_seen = degraded;
          $fwrite(log_fd, "%0d DG %0d\n", cycle, degraded);
        end

        // FLUSH
        // The ring registers flush_o before it uses it, so the passes in flight are dropped one
        // cycle after flush_o rises, and stats and results due in the first cycle still come. The
        // ring's wait for an offer ends at once, because no pass is offered during the flush.
        if (wdog) begin
          $fwrite(log_fd, "%0d WD\n", cycle);
        end
        if (flush_drop) begin
          id_flight  = '0;
          flush_drop = 1'b0;
        end
        if (flush != flush_seen) begin
          flush_seen = flush;
          $fwrite(log_fd, "%0d FL %0d\n", cycle, flush);
          if (flush) begin
            flush_drop = 1'b1;
            offer_open = 1'b0;
            accept_wait = -1;
            freeze = 0;
            swap = 0;
          end
        end

        // RING ACCEPT
        // The scheduler withdraws an offer that reaches its read deadline, and the ring then forgets
        // its own wait.
        if (!pass_valid && offer_open) begin
          offer_open  = 1'b0;
          accept_wait = -1;
          $fwrite(log_fd, "%0d PW %0d %0d %0d\n", cycle, offer.id, offer.ch, offer.t);
        end
        if (pass_valid && (now - pass.t >= SidxW'(DeadlineLag))) begin
          $display("ERROR pass of T %0d offered in period %0d, after its window is overwritten",
                   pass.t, now);
          errors++;
        end
        if (pass_valid && !offer_open) begin
          offer_open = 1'b1;
          offer = pass;
          $fwrite(log_fd, "%0d PO %0d %0d %0d\n", cycle, pass.id, pass.ch, pass.t);
        end
        if (pass_valid && freeze[2] && fail_runs.exists(
                longint'(pass.t) * 16 + longint'(pass.ch)
            )) begin
          freeze = 3;
        end
        if (pass_valid) begin
          if (accept_wait < 0) begin
            accept_wait = rand_between(accept_min, accept_max);
            if (last_take_at + ring_gap > cycle + accept_wait) begin
              accept_wait = int'(last_take_at + ring_gap - cycle);
            end
          end
          if (accept_wait == 0 && !freeze[1]) begin
            pass_ready  = 1'b1;
            accept_wait = -1;
            if (id_flight[pass.id]) begin
              $display("ERROR pass id %0d reused while in flight", pass.id);
              errors++;
            end
            id_flight[pass.id] = 1'b1;
            take_at[pass.id] = cycle;
            offer_open = 1'b0;
            last_take_at = cycle;
            fail_key = longint'(pass.t) * 16 + longint'(pass.ch);
            fail_run = fail_runs.exists(fail_key) ? fail_runs[fail_key] : 0;
            fail_runs[fail_key] = fail_run + 1;
            id_fail[pass.id] = -1;
            if (fail_mask.exists(fail_key)) begin
              id_fail[pass.id] = ((fail_mask[fail_key] >> fail_run) & 1) |
                (((fail_mask[fail_key] >> (fail_run + 2)) & 1) << 1);
            end
            stat_at[pass.id] = cycle + rand_between(stat_min, stat_max);
            if (stat_at[pass.id] <= last_stat_at) stat_at[pass.id] = last_stat_at + 1;
            last_stat_at = stat_at[pass.id];
            result_at[pass.id] = stat_at[pass.id] + rand_between(result_min, result_max);
            if (result_at[pass.id] <= last_result_at) result_at[pass.id] = last_result_at + 1;
            last_result_at = result_at[pass.id];
            $fwrite(log_fd, "%0d PA %0d %0d %0d\n", cycle, pass.id, pass.ch, pass.t);
          end else if (accept_wait > 0) begin
            accept_wait--;
          end
        end

        // RING STAT AND FILTER RESULT
        // The scheduler registers both, so an overrun meant to meet a result in the scheduler
        // is raised one cycle after it.
        if (overrun_after) begin
          overrun = 1'b1;
          overrun_after = 1'b0;
        end
        for (int i = 0; i < NumIds; i++) begin
          if (id_flight[i] && stat_at[i] == cycle && !freeze[0] && swap == 3) begin
            swap = 0;
            $fwrite(log_fd, "%0d SL %0d\n", cycle, i);
          end else if (id_flight[i] && stat_at[i] == cycle && !freeze[0]) begin
            stat_valid = 1'b1;
            stat.id = PassIdW'(i);
            if (swap == 2 && youngest_other(i) >= 0) begin
              stat.id = PassIdW'(youngest_other(i));
              swap = 0;
              overrun_after = swap_overrun;
            end
            stat.baseline = SampleW'($urandom);
            stat.sat = ($urandom_range(7, 0) == 0);
            stat.uncorr = ($urandom_range(15, 0) == 0);
            if (id_fail[i] < 0) begin
              stat.check_fail = (int'($urandom_range(99, 0)) < stat_fail_percent);
            end else begin
              stat.check_fail = id_fail[i][1];
            end
            $fwrite(log_fd, "%0d ST %0d %0d %0d %0d %0d\n", cycle, stat.id, stat.baseline,
                    stat.sat, stat.uncorr, stat.check_fail);
          end
          if (id_flight[i] && result_at[i] == cycle && !freeze[0]) begin
            res_valid = 1'b1;
            res.id = PassIdW'(i);
            res.amp = $urandom;
            res.chi2 = $urandom;
            res.peak = DelayW11'($urandom);
            res.no_coef = ($urandom_range(31, 0) == 0);
            if (id_fail[i] < 0) begin
              res.check_fail = (int'($urandom_range(99, 0)) < result_fail_percent);
            end else begin
              res.check_fail = id_fail[i][0];
              if (res.check_fail && overrun_on_fail) begin
                overrun_on_fail = 1'b0;
                overrun_after   = 1'b1;
              end
            end
            if (swap == 1 && youngest_other(i) >= 0) begin
              res.id = PassIdW'(youngest_other(i));
              swap = 0;
              overrun_after = swap_overrun;
            end else begin
              id_flight[i] = 1'b0;
            end
            $fwrite(log_fd, "%0d RS %0d %0d %0d %0d %0d %0d\n", cycle, res.id, res.amp, res.chi2,
                    res.peak, res.no_coef, res.check_fail);
          end
        end

        // RING LOCK AND OVERRUN
        // The ring compares a write with the lock and raises overrun in the next cycle.
        if (overrun_next) begin
          overrun = 1'b1;
        end
        overrun_next = auto_overrun && lock_valid && period_start &&
          (now - lock_sidx >= SidxW'(4096));
        if ({lock_valid, lock_sidx} != lock_seen) begin
          if (overrun_on_move && lock_valid && lock_seen[SidxW]) begin
            overrun_on_move = 1'b0;
            overrun = 1'b1;
          end
          lock_seen = {lock_valid, lock_sidx};
          $fwrite(log_fd, "%0d LK %0d %0d\n", cycle, lock_valid, lock_sidx);
        end
        if (overrun) begin
          $fwrite(log_fd, "%0d OV\n", cycle);
          if (overrun_forbidden) begin
            $display("ERROR overrun in cycle %0d where every deadline must be met", cycle);
            errors++;
          end
        end

        // ARRIVALS
        if (evt_valid) begin
          $fwrite(log_fd, "%0d EV %0d %0d %0d %0d\n", cycle, evt.t, evt.ts, evt.fired, ch_en);
        end
        if (mark_valid) begin
          $fwrite(log_fd, "%0d MK %0d %0d\n", cycle, mark.sidx, mark.ch);
        end

        // RECORD SINK
        // The formatter takes no record while it still sends the last event record.
        rec_ready = (fmt_left == 0) && (int'($urandom_range(99, 0)) < ready_percent);
        if (fmt_left > 0) begin
          fmt_left--;
        end
        if (rec_valid && (!presented || presented_seq != rec_hdr.seq)) begin
          presented = 1'b1;
          presented_seq = rec_hdr.seq;
          $fwrite(log_fd, "%0d RP %0d\n", cycle, rec_hdr.seq);
        end
        if (rec_valid && rec_ready) begin
          $fwrite(log_fd, "%0d RH %0d %0d %0d %0d %0d %0d %0d %0d", cycle, rec_hdr.rtype,
                  rec_hdr.cls, rec_hdr.flags, rec_hdr.seq, rec_hdr.ts, rec_hdr.t, rec_hdr.fired,
                  rec_hdr.run_index);
          if (rec_hdr.rtype == RecEvent && fmt_max > 0) begin
            fmt_left = rand_between(fmt_min, fmt_max);
          end
          for (int c = 0; c < NumCh; c++) begin
            channel = rec_ch[c];
            $fwrite(log_fd, " %0d %0d %0d %0d %0d", channel.flags, channel.amp, channel.chi2,
                    channel.delay, channel.baseline);
          end
          $fwrite(log_fd, "\n");
        end

        // STATUS
        if (retry_pulse) begin
          $fwrite(log_fd, "%0d RT\n", cycle);
        end
        if (check_fail_pulse) begin
          $fwrite(log_fd, "%0d CF\n", cycle);
        end
        if (event_cycles != cycles_seen) begin
          cycles_seen = event_cycles;
          $fwrite(log_fd, "%0d EC %0d\n", cycle, event_cycles);
        end
        if (seq_next != seq_seen) begin
          seq_seen = seq_next;
          $fwrite(log_fd, "%0d SN %0d\n", cycle, seq_next);
        end

        // VOTED COPY UPSETS
        // A copy is forced to the inverse of the voted value for one cycle. The voter must keep
        // the value, and tmr_err must be seen in exactly the following cycle.
        if (tmr_err) begin
          $fwrite(log_fd, "%0d TE\n", cycle);
        end
        if (upset_forced) begin
          release_copy();
          upset_forced = 1'b0;
        end
        if (upset_register >= 0) begin
          force_copy(upset_register, upset_copy);
          $fwrite(log_fd, "%0d TF %0d %0d\n", cycle, upset_register, upset_copy);
          upset_register = -1;
          upset_forced   = 1'b1;
        end
      end

      if (end_cycle != 0 && cycle >= end_cycle) begin
        $fwrite(log_fd, "%0d END %0d %0d\n", cycle, queue_empty, errors);
        $fclose(log_fd);
        $display("sched_bench %s: finished at cycle %0d with %0d testbench errors", Tag, cycle,
                 errors);
        finished = 1'b1;
        errors_o = errors;
        done_o   = 1'b1;
      end
      cycle++;
    end
  end

endmodule
