// Random traffic for the modules of the proofs, with their property modules bound in.
`timescale 1ns / 1ps

module tb_formal;
  import lh_pkg::*;

  localparam int unsigned Cycles = 200_000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // TALLIES
  int fifo_words;
  int scrub_at_bound;
  int records;
  int refused;
  int passes;
  int failed_results;
  int expiries;
  int stalls;
  int out_records;
  int out_overflows;
  int out_stalls;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      fifo_words <= fifo_words + 32'(g_fifo[3].out_valid && g_fifo[3].out_ready) +
          32'(g_fifo[4].out_valid && g_fifo[4].out_ready);
      scrub_at_bound <= scrub_at_bound + 32'(g_arb[0].starved) + 32'(g_arb[1].starved);
      records <= records + 32'(rec_valid && rec_ready);
      refused <= refused + 32'(rec_valid && rec_ready && (rec_hdr.flags == OvfRefused) &&
                               (rec_hdr.rtype == RecOverflow));
      passes <= passes + 32'(pass_valid && pass_ready);
      failed_results <= failed_results + 32'(res_valid && res.check_fail);
      expiries <= expiries + 32'(expire);
      stalls <= stalls + 32'(expire && !stat_valid && !res_valid);
      out_records <= out_records + 32'(axis_valid && axis_ready && axis_last);
      out_overflows <= out_overflows + 32'(out_rec_valid && out_rec_ready &&
                                            (out_hdr.rtype == RecOverflow));
      out_stalls <= out_stalls + 32'(axis_valid && !axis_ready);
    end
  end

  // RESET
  // A short reset now and then lands in the middle of traffic. None comes during a stall of the
  // pass pipe, so that the stall lasts until the watchdog expires.
  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      if (($urandom_range(4999) == 0) && (stall_left == 0)) begin
        rst_n <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
      end
    end
    $display("tb_formal: %0d cycles, %0d FIFO words, %0d scrubber slots at the bound, %0d records (%0d refused), %0d passes taken (%0d failed), %0d watchdog expiries (%0d stalls), %0d records sent on the stream (%0d overflow descriptors taken, %0d stalled beats)",
             Cycles, fifo_words, scrub_at_bound, records, refused, passes, failed_results,
             expiries, stalls, out_records, out_overflows, out_stalls);
    $finish;
  end

  // FIFOS
  for (genvar d = 3; d <= 4; d++) begin : g_fifo
    logic in_valid;
    logic in_ready;
    logic [7:0] in_data;
    logic out_valid;
    logic out_ready;
    logic [7:0] out_data;
    logic [2:0] count;
    logic clear;

    lh_fifo #(
        .Width(8),
        .Depth(d)
    ) u_fifo (
        .clk_i(clk),
        .rst_ni(rst_n),
        .clear_i(clear),
        .in_valid_i(in_valid),
        .in_ready_o(in_ready),
        .in_data_i(in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o(out_data),
        .count_o(count)
    );

    always_ff @(posedge clk) begin
      in_valid  <= $urandom_range(2) != 0;
      in_data   <= 8'($urandom);
      out_ready <= $urandom_range(2) == 0;
      clear     <= $urandom_range(999) == 0;
    end
  end

  // ARBITERS
  // The scrubber holds its request until granted, as in the store, and the others load the
  // port heavily so that the scrubber reaches its bound.
  for (genvar k = 0; k < 2; k++) begin : g_arb
    localparam int unsigned MaxWait = (k == 0) ? 8 : 4096;
    logic [4:0] req;
    logic [4:0] gnt;
    logic starved;

    lh_cstore_arb #(
        .NumReq (5),
        .MaxWait(MaxWait)
    ) u_arb (
        .clk_i(clk),
        .rst_ni(rst_n),
        .req_i(req),
        .gnt_o(gnt),
        .starved_o(starved)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req <= '0;
      end else begin
        for (int i = 0; i < 4; i++) req[i] <= $urandom_range(9) != 0;
        if (!req[4] || gnt[4]) req[4] <= $urandom_range(3) == 0;
      end
    end
  end

  // EVENT QUEUE
  logic [SidxW-1:0] queue_now;
  logic queue_period;
  logic decide_admit;
  logic decided;
  logic arr_valid;
  lh_event_t arr_evt;
  logic queue_free;
  logic queue_empty;
  logic disp_idle;
  logic [1:0] slot_done;
  lh_ch_result_t slot_ch[2][NumCh];
  logic probe_valid;
  logic [SidxW-1:0] probe_sidx;
  logic overrun;
  logic rec_valid;
  logic rec_ready;
  lh_rec_hdr_t rec_hdr;
  lh_ch_result_t rec_ch[NumCh];
  logic [SidxW-1:0] next_t;

  lh_sched_queue u_queue (
      .clk_i(clk),
      .rst_ni(rst_n),
      .now_i(queue_now),
      .period_start_i(queue_period),
      .decide_admit_i(decide_admit),
      .arr_valid_i(arr_valid),
      .arr_admit_i(decided),
      .arr_evt_i(arr_evt),
      .arr_ch_en_i(NumCh'($urandom)),
      .arr_charge_i(9'($urandom)),
      .arr_pileup_i(1'b0),
      .probe_valid_i(probe_valid),
      .probe_sidx_i(probe_sidx),
      .queue_free_o(queue_free),
      .queue_empty_o(queue_empty),
      .leave_valid_o(),
      .leave_charge_o(),
      .disp_idle_i(disp_idle),
      .start_o(),
      .start_slot_o(),
      .slot_clear_o(),
      .start_ch_en_o(),
      .start_t_o(),
      .start_charge_o(),
      .stop_o(),
      .stop_slot_o(),
      .slot_done_i(slot_done),
      .slot_ch_i(slot_ch),
      .lock_valid_o(),
      .lock_sidx_o(),
      .overrun_i(overrun),
      .rec_valid_o(rec_valid),
      .rec_ready_i(rec_ready),
      .rec_hdr_o(rec_hdr),
      .rec_ch_o(rec_ch),
      .seq_mismatch_o()
  );

  // Arrivals come in busy spells that fill the queue and quiet ones that drain it, so that
  // refusals also meet a queue holding one entry.
  logic busy;

  assign decide_admit = queue_free && ($urandom_range(busy ? 3 : 15) == 0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided <= 1'b0;
      arr_valid <= 1'b0;
      arr_evt <= '0;
      next_t <= '0;
    end else begin
      decided <= decide_admit;
      arr_valid <= decide_admit || ($urandom_range(busy ? 5 : 15) == 0);
      arr_evt <= '{t: next_t, ts: TsW'({$urandom, $urandom}), fired: NumCh'($urandom)};
      next_t <= next_t + SidxW'($urandom_range(40));
    end
  end

  always_ff @(posedge clk) begin
    if ($urandom_range(1999) == 0) busy <= !busy;
    queue_now <= next_t + SidxW'($urandom_range(4000)) - SidxW'(2000);
    queue_period <= $urandom_range(3) == 0;
    disp_idle <= $urandom_range(1) == 0;
    slot_done <= 2'($urandom);
    probe_valid <= $urandom_range(3) == 0;
    probe_sidx <= next_t - SidxW'($urandom_range(3000));
    overrun <= $urandom_range(99) == 0;
    rec_ready <= $urandom_range(2) != 0;
    for (int s = 0; s < 2; s++) begin
      for (int c = 0; c < NumCh; c++) slot_ch[s][c] <= '0;
    end
  end

  // DISPATCHER AND WATCHDOG
  // The ring and the filter are one in-order pipe. Every taken pass gets its stat and then
  // its result, some of them failed. Windows lie close enough to the read deadline that some
  // passes are cut. Now and then the pipe stalls for longer than the watchdog waits, or sends
  // a stat or result out of order, and an expiry drops every pass in it. Stray stats and
  // results still come during the flush.
  //
  // Periods pass at the sample rate during a stall, as in the block. At the faster rate used
  // elsewhere, the read deadline would withdraw a stuck offer before the watchdog expires.
  logic [SidxW-1:0] pass_now;
  logic pass_start;
  logic [SidxW-1:0] pass_start_t;
  logic pass_idle;
  logic pass_stop;
  logic pass_valid;
  logic pass_ready;
  lh_pass_cmd_t pass_cmd;
  logic stat_valid;
  lh_pass_stat_t stat;
  logic res_valid;
  lh_of_result_t res;
  logic stat_ok;
  logic res_ok;
  logic rerun_fail;
  logic expire;
  logic flushing;
  logic hold_req;
  logic hold_done;
  logic hold_ok;
  logic [SidxW-1:0] start_t_next;
  logic [SidxW-1:0] start_t_draw;
  lh_pass_cmd_t taken[$];
  int statted;
  int stall_left;

  lh_sched_pass u_pass (
      .clk_i(clk),
      .rst_ni(rst_n),
      .now_i(pass_now),
      .start_i(pass_start),
      .start_slot_i(1'($urandom)),
      .slot_clear_i(pass_start),
      .start_ch_en_i(NumCh'($urandom)),
      .start_t_i(pass_start_t),
      .start_charge_i(9'($urandom)),
      .stop_i(pass_stop),
      .stop_slot_i(1'($urandom)),
      .idle_o(pass_idle),
      .active_charge_o(),
      .pass_valid_o(pass_valid),
      .pass_ready_i(pass_ready),
      .pass_o(pass_cmd),
      .stat_valid_i(stat_ok),
      .stat_i(stat),
      .res_valid_i(res_ok),
      .res_i(res),
      .expire_i(expire),
      .flush_i(flushing),
      .rerun_fail_o(rerun_fail),
      .hold_req_o(hold_req),
      .hold_set_o(),
      .hold_done_i(hold_done),
      .hold_ok_i(hold_ok),
      .release_o(),
      .release_set_o(),
      .degraded_i('0),
      .retry_o(),
      .check_fail_o(),
      .slot_done_o(),
      .slot_ch_o(),
      .event_cycles_o(),
      .disp_mismatch_o()
  );

  lh_sched_watchdog u_watchdog (
      .clk_i(clk),
      .rst_ni(rst_n),
      .offered_i(pass_valid),
      .take_i(pass_valid && pass_ready),
      .take_id_i(pass_cmd.id),
      .stat_valid_i(stat_valid),
      .stat_id_i(stat.id),
      .res_valid_i(res_valid),
      .res_id_i(res.id),
      .rerun_fail_i(rerun_fail),
      .stat_ok_o(stat_ok),
      .res_ok_o(res_ok),
      .expire_o(expire),
      .flush_o(),
      .flushing_o(flushing),
      .wdog_o()
  );

  assign pass_start = pass_idle && ($urandom_range(49) == 0);
  assign pass_start_t = start_t_next;
  assign hold_ok = $urandom_range(9) != 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_now <= SidxW'(4000);
      start_t_next <= '0;
      hold_done <= 1'b0;
      pass_ready <= 1'b0;
      pass_stop <= 1'b0;
      stat_valid <= 1'b0;
      res_valid <= 1'b0;
      stall_left <= 0;
      taken.delete();
      statted = 0;
    end else begin
      if ($urandom_range((stall_left != 0) ? 127 : 3) == 0) pass_now <= pass_now + 1'b1;
      if (pass_start) begin
        start_t_draw = pass_now - SidxW'(StartLag) - SidxW'($urandom_range(2000));
        start_t_next <= (start_t_draw > start_t_next) ? start_t_draw : start_t_next + 1'b1;
      end
      hold_done <= hold_req;
      pass_ready <= (stall_left == 0) && ($urandom_range(3) == 0);
      pass_stop <= $urandom_range(999) == 0;
      stat_valid <= 1'b0;
      res_valid <= 1'b0;
      if (stall_left != 0) stall_left <= stall_left - 1;
      else if ((taken.size() != 0) && ($urandom_range(9999) == 0)) stall_left <= 9000;
      else if (pass_valid && ($urandom_range(999) == 0)) stall_left <= 9000;

      if (expire) begin
        taken.delete();
        statted = 0;
      end else if (pass_valid && pass_ready) begin
        taken.push_back(pass_cmd);
      end

      if (!flushing && !expire && (stall_left == 0)) begin
        if (statted < taken.size() && $urandom_range(19) == 0) begin
          stat_valid <= 1'b1;
          stat <= '0;
          stat.id <= taken[statted].id + PassIdW'($urandom_range(1999) == 0);
          stat.check_fail <= $urandom_range(9) == 0;
          statted++;
        end else if (statted > 0 && $urandom_range(19) == 0) begin
          res_valid <= 1'b1;
          res <= '0;
          res.id <= taken[0].id;
          res.check_fail <= $urandom_range(4) == 0;
          void'(taken.pop_front());
          statted--;
        end else if (statted < taken.size() && $urandom_range(9999) == 0) begin
          res_valid <= 1'b1;
          res <= '0;
          res.id <= taken[statted].id;
        end
      end else if (flushing && ($urandom_range(7) == 0)) begin
        stat_valid <= $urandom_range(1) == 0;
        res_valid <= $urandom_range(1) == 0;
        stat <= '0;
        stat.id <= PassIdW'($urandom);
        res <= '0;
        res.id <= PassIdW'($urandom);
      end
    end
  end

  // RECORD OUTPUT
  // Descriptors carry contiguous sequence numbers, a third of them overflows. The sink is
  // ready in most cycles, but now and then it stalls for up to 100 cycles, so the FIFO fills
  // and the formatter waits.
  logic out_rec_valid;
  logic out_rec_ready;
  lh_rec_hdr_t out_hdr;
  lh_ch_result_t out_ch[NumCh];
  logic [SeqW-1:0] out_seq;
  logic [31:0] axis_data;
  logic axis_valid;
  logic axis_ready;
  logic axis_last;
  int sink_hold;

  lh_out u_out (
      .clk_i(clk),
      .rst_ni(rst_n),
      .paddr_i('0),
      .psel_i(1'b0),
      .penable_i(1'b0),
      .pwrite_i(1'b0),
      .pwdata_i('0),
      .pstrb_i('0),
      .pprot_i('0),
      .prdata_o(),
      .pready_o(),
      .pslverr_o(),
      .m_axis_tdata_o(axis_data),
      .m_axis_tvalid_o(axis_valid),
      .m_axis_tready_i(axis_ready),
      .m_axis_tlast_o(axis_last),
      .irq_o(),
      .cfg_o(),
      .thresh_o(),
      .holdoff_o(),
      .fir_tap_o(),
      .rec_valid_i(out_rec_valid),
      .rec_ready_o(out_rec_ready),
      .rec_hdr_i(out_hdr),
      .rec_ch_i(out_ch),
      .cs_cmd_valid_o(),
      .cs_cmd_o(),
      .cs_wr_valid_o(),
      .cs_wr_ready_i(1'b1),
      .cs_wr_o(),
      .cs_status_i('0),
      .cs_load_done_i(1'b0),
      .cs_load_fail_i(1'b0),
      .armed_i(1'b0),
      .queue_empty_i(1'b1),
      .seq_next_i(out_seq),
      .event_cycles_i('0),
      .bus_err_i('0),
      .ring_cor_i(1'b0),
      .ring_unc_i(1'b0),
      .cs_cor_i(1'b0),
      .cs_unc_i(1'b0),
      .cs_log_valid_i(1'b0),
      .cs_log_i('0),
      .cs_log_pop_o(),
      .cs_log_count_i('0),
      .cs_log_lost_i('0),
      .ring_log_valid_i(1'b0),
      .ring_log_i('0),
      .ring_log_pop_o(),
      .ring_log_count_i('0),
      .ring_log_lost_i('0),
      .retry_i(1'b0),
      .check_fail_i(1'b0),
      .sched_tmr_i(1'b0),
      .cs_tmr_i(1'b0),
      .ring_tmr_i(1'b0),
      .wdog_i(1'b0),
      .cls_wdog_i(1'b0),
      .cls_enable_o(),
      .raw_req_valid_o(),
      .raw_req_ready_i(1'b0),
      .raw_req_t_o(),
      .raw_valid_i(1'b0),
      .raw_ready_o(),
      .raw_i('0),
      .raw_trailer_i('0)
  );

  function automatic lh_rec_hdr_t random_hdr(input logic [SeqW-1:0] seq);
    lh_rec_hdr_t hdr;
    hdr = '0;
    hdr.rtype = ($urandom_range(2) == 0) ? RecOverflow : RecEvent;
    hdr.cls = 4'($urandom);
    hdr.flags = 8'($urandom);
    hdr.seq = seq;
    hdr.ts = TsW'({$urandom, $urandom});
    hdr.t = SidxW'($urandom);
    hdr.fired = NumCh'($urandom);
    hdr.run_index = $urandom;
    return hdr;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_rec_valid <= 1'b0;
      out_hdr <= '0;
      out_seq <= '0;
    end else if (!out_rec_valid || out_rec_ready) begin
      out_rec_valid <= $urandom_range(3) != 0;
      out_hdr <= random_hdr(out_seq + SeqW'(out_rec_valid && out_rec_ready));
      out_seq <= out_seq + SeqW'(out_rec_valid && out_rec_ready);
      for (int c = 0; c < NumCh; c++) out_ch[c] <= lh_ch_result_t'({$urandom, $urandom, $urandom, $urandom});
    end
  end

  always_ff @(posedge clk) begin
    if (sink_hold != 0) begin
      sink_hold <= sink_hold - 1;
      axis_ready <= 1'b0;
    end else if ($urandom_range(299) == 0) begin
      sink_hold <= $urandom_range(100);
      axis_ready <= 1'b0;
    end else begin
      axis_ready <= $urandom_range(4) != 0;
    end
  end

endmodule
