// Ring buffers of the twelve channels, their scrub, the pass readers and the raw readout.
`include "lh_assert.svh"

module lh_ring
  import lh_pkg::*;
#(
    parameter int unsigned ScrubInterval = 32,       // cycles per scrub visit
    parameter lh_variant_e Variant       = VariantR  // -C has no raw readout
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               flush_i,
    input  logic                               smp_valid_i,
    input  lh_sample_t                         smp_i,
    input  logic            [       SidxW-1:0] now_i,
    input  logic                               pass_valid_i,
    output logic                               pass_ready_o,
    input  lh_pass_cmd_t                       pass_i,
    output logic                               win_valid_o,
    input  logic                               win_ready_i,
    output lh_win_beat_t                       win_o,
    output logic                               stat_valid_o,
    output lh_pass_stat_t                      stat_o,
    input  logic                               lock_valid_i,
    input  logic            [       SidxW-1:0] lock_sidx_i,
    output logic                               overrun_o,
    output logic                               cor_o,
    output logic                               unc_o,
    output logic                               log_valid_o,
    output lh_ring_log_t                       log_o,
    input  logic                               log_pop_i,
    output logic            [ RingLogCntW-1:0] log_count_o,
    output logic            [RingLogLostW-1:0] log_lost_o,
    input  logic                               raw_req_valid_i,
    output logic                               raw_req_ready_o,
    input  logic            [       SidxW-1:0] raw_req_t_i,
    output logic                               raw_valid_o,
    input  logic                               raw_ready_i,
    output lh_raw_beat_t                       raw_o,
    output lh_raw_trailer_t                    raw_trailer_o,
    output logic                               tmr_err_o
);

  localparam int unsigned NumReaders = 4;
  localparam int unsigned ReaderWin = 0;  // port priority after the writer
  localparam int unsigned ReaderPre = 1;
  localparam int unsigned ReaderScrub = 2;
  localparam int unsigned ReaderRaw = 3;  // after the scrub write-back too

  // WRITER
  logic [NumCh-1:0] wr_mask;
  logic [RingAddrW-1:0] wr_addr;
  logic [RingCodeW-1:0] wr_code[NumCh];

  // READERS
  logic [NumReaders-1:0] rd_req;
  logic [ChW-1:0] rd_ch[NumReaders];
  logic [RingAddrW-1:0] rd_addr[NumReaders];
  logic [NumReaders-1:0] rd_gnt;
  logic [NumReaders-1:0] bank_gnt[NumCh];
  logic [RingCodeW-1:0] rdata[NumCh];

  // SCRUB WRITE-BACK
  logic fix_valid;
  logic [ChW-1:0] fix_ch;
  logic [RingAddrW-1:0] fix_addr;
  logic [RingCodeW-1:0] fix_code;
  logic fix_gnt;
  logic [NumCh-1:0] bank_fix_gnt;
  logic fix_free;

  logic job_valid;
  logic job_ready;
  lh_pass_cmd_t job_cmd;
  logic [SampleW-1:0] job_baseline;
  logic [SampleW-1:0] job_check;
  logic job_par;
  logic pre_cor, pre_unc;
  logic win_cor, win_unc;
  logic scrub_cor, scrub_unc;
  logic raw_cor, raw_unc;
  logic [ChW-1:0] win_unc_ch, pre_unc_ch, scrub_unc_ch, raw_unc_ch;
  logic [RingAddrW-1:0] win_unc_word, pre_unc_word, scrub_unc_word, raw_unc_word;
  logic [NumReaders-1:0] log_report;
  lh_ring_log_t log_entry[NumReaders];
  logic win_tmr_err;
  logic raw_tmr_err;

  logic signed [SidxW-1:0] pass_age;  // periods since the trigger of the offered pass
  logic flush_q;
  logic smp_valid_q;
  lh_sample_t smp_q;

  // FLUSH
  // The scheduler's flush is registered once on entry and only this copy reaches the readers,
  // so both readers are flushed in the cycle after the one in which flush_i rises.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush_i;
    end
  end

  // SAMPLE INPUT
  // The sample bus is registered once on entry, so that the writer decode, the bank arbitration
  // and the scrub spans start at a flop, and every ring write moves one cycle later. The lock
  // inputs are not registered, so that the lock check sees the lock of the write cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      smp_valid_q <= 1'b0;
    end else begin
      smp_valid_q <= smp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (smp_valid_i) smp_q <= smp_i;
  end

  lh_ring_pack u_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .smp_valid_i (smp_valid_q),
      .smp_i       (smp_q),
      .lock_valid_i(lock_valid_i),
      .lock_sidx_i (lock_sidx_i),
      .wr_mask_o   (wr_mask),
      .wr_addr_o   (wr_addr),
      .wr_code_o   (wr_code),
      .overrun_o   (overrun_o)
  );

  // BANKS
  // Every bank has its own write data register, loaded by the writer or the scrub write-back. A
  // write-back still waits for a cycle in which no bank is written.
  assign fix_free = (wr_mask == '0);

  for (genvar c = 0; c < NumCh; c++) begin : g_bank
    logic [NumReaders-1:0] req;
    logic [ RingCodeW-1:0] wdata_q;

    for (genvar r = 0; r < NumReaders; r++) begin : g_req
      assign req[r] = rd_req[r] && (rd_ch[r] == ChW'(c));
    end

    always_ff @(posedge clk_i) begin
      if (wr_mask[c] || (fix_valid && (fix_ch == ChW'(c)))) begin
        wdata_q <= wr_mask[c] ? wr_code[c] : fix_code;
      end
    end

    lh_ring_bank #(
        .NumReaders  (NumReaders),
        .PriorReaders(ReaderRaw)
    ) u_bank (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .wr_valid_i (wr_mask[c]),
        .wr_addr_i  (wr_addr),
        .wdata_i    (wdata_q),
        .rd_req_i   (req),
        .rd_addr_i  (rd_addr),
        .rd_gnt_o   (bank_gnt[c]),
        .fix_valid_i(fix_valid && fix_free && (fix_ch == ChW'(c))),
        .fix_addr_i (fix_addr),
        .fix_gnt_o  (bank_fix_gnt[c]),
        .rdata_o    (rdata[c])
    );
  end

  always_comb begin
    for (int r = 0; r < NumReaders; r++) begin
      rd_gnt[r] = 1'b0;
      for (int c = 0; c < NumCh; c++) begin
        if (rd_ch[r] == ChW'(c)) rd_gnt[r] = bank_gnt[c][r];
      end
    end
    fix_gnt = 1'b0;
    for (int c = 0; c < NumCh; c++) begin
      if (fix_ch == ChW'(c)) fix_gnt = bank_fix_gnt[c];
    end
  end

  // BASELINE PRE-READ
  lh_ring_pre u_pre (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_q),
      .pass_valid_i  (pass_valid_i),
      .pass_ready_o  (pass_ready_o),
      .pass_i        (pass_i),
      .rd_req_o      (rd_req[ReaderPre]),
      .rd_ch_o       (rd_ch[ReaderPre]),
      .rd_addr_o     (rd_addr[ReaderPre]),
      .rd_gnt_i      (rd_gnt[ReaderPre]),
      .rdata_i       (rdata),
      .job_valid_o   (job_valid),
      .job_ready_i   (job_ready),
      .job_cmd_o     (job_cmd),
      .job_baseline_o(job_baseline),
      .job_check_o   (job_check),
      .job_par_o     (job_par),
      .cor_o         (pre_cor),
      .unc_o         (pre_unc),
      .unc_ch_o      (pre_unc_ch),
      .unc_word_o    (pre_unc_word)
  );

  // WINDOW STREAM
  lh_ring_win u_win (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_q),
      .job_valid_i   (job_valid),
      .job_ready_o   (job_ready),
      .job_cmd_i     (job_cmd),
      .job_baseline_i(job_baseline),
      .job_check_i   (job_check),
      .job_par_i     (job_par),
      .rd_req_o      (rd_req[ReaderWin]),
      .rd_ch_o       (rd_ch[ReaderWin]),
      .rd_addr_o     (rd_addr[ReaderWin]),
      .rd_gnt_i      (rd_gnt[ReaderWin]),
      .rdata_i       (rdata),
      .win_valid_o   (win_valid_o),
      .win_ready_i   (win_ready_i),
      .win_o         (win_o),
      .stat_valid_o  (stat_valid_o),
      .stat_o        (stat_o),
      .cor_o         (win_cor),
      .unc_o         (win_unc),
      .unc_ch_o      (win_unc_ch),
      .unc_word_o    (win_unc_word),
      .tmr_err_o     (win_tmr_err)
  );

  // BACKGROUND SCRUB
  lh_ring_scrub #(
      .Interval(ScrubInterval)
  ) u_scrub (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wr_mask_i  (wr_mask),
      .wr_addr_i  (wr_addr),
      .rd_req_o   (rd_req[ReaderScrub]),
      .rd_ch_o    (rd_ch[ReaderScrub]),
      .rd_addr_o  (rd_addr[ReaderScrub]),
      .rd_gnt_i   (rd_gnt[ReaderScrub]),
      .rdata_i    (rdata),
      .fix_valid_o(fix_valid),
      .fix_ch_o   (fix_ch),
      .fix_addr_o (fix_addr),
      .fix_code_o (fix_code),
      .fix_gnt_i  (fix_gnt),
      .cor_o      (scrub_cor),
      .unc_o      (scrub_unc),
      .unc_ch_o   (scrub_unc_ch),
      .unc_word_o (scrub_unc_word)
  );

  // RAW READOUT
  if (Variant == VariantR) begin : g_raw
    localparam int unsigned Lanes = 4;
    localparam int unsigned LaneIdxW = 2;
    localparam int unsigned RawAheadWords = 16;  // read and not yet sent, reads in flight included
    localparam int unsigned RawCreditW = $clog2(RawAheadWords + 1);
    localparam int unsigned RawPtrW = $clog2(RawAheadWords) + 1;  // with a wrap bit
    localparam int unsigned RawIndexW = $clog2(WinWords);
    localparam int unsigned RawWords = NumCh * WinWords;
    localparam int unsigned RawWordW = $clog2(RawWords);
    localparam int unsigned RawHalfW = 16;

    typedef struct packed {
      logic sat;
      logic [Lanes-1:0][SampleW-1:0] lane;
    } raw_word_t;

    typedef struct packed {
      logic [ChW-1:0] ch;
      logic [RingAddrW-1:0] word;
    } raw_tag_t;

    // sequencing state, triple-voted as one register
    typedef struct packed {
      logic ready;
      logic issuing;
      logic [ChW-1:0] ch;
      logic [RawIndexW-1:0] index;
      logic [RingAddrW-1:0] addr;
      logic [RingAddrW-1:0] first;
      logic sent;
      logic ret;
      logic code_valid;
      logic phase;
      logic [RawWordW-1:0] released;  // words whose second beat has left
      logic [RawPtrW-1:0] wr_ptr;
      logic [RawPtrW-1:0] rd_ptr;
      logic [RawCreditW-1:0] credit;
      logic active;
    } raw_seq_t;

    raw_seq_t seq, seq_d;
    logic seq_mismatch;
    logic [SidxW-1:0] raw_deadline_q;  // T + RawOverwriteLag
    logic raw_take;
    logic raw_grant;
    logic raw_issue_last;
    logic raw_release;
    logic raw_beat;
    logic [SidxW-1:0] raw_late_diff;
    logic raw_late;
    raw_tag_t raw_sent_tag_q, raw_ret_tag_q, raw_code_tag_q;
    logic [RingCodeW-1:0] raw_code_q;
    raw_word_t raw_dec_word;
    logic raw_dec_cor, raw_dec_unc;
    logic raw_unused_sat;
    logic [NumCh-1:0] raw_ovr_q;
    logic [NumCh-1:0] raw_unc_q;
    logic [Lanes-1:0][SampleW-1:0] raw_mem_q[RawAheadWords];
    logic [Lanes-1:0][SampleW-1:0] raw_head;
    logic [RawPtrW-1:0] raw_fifo_count;
    logic raw_fifo_out_valid;
    logic [RingAddrW-1:0] raw_req_first;
    logic [SampleW-1:0] raw_low, raw_high;  // samples of the beat

    // SEQUENCING
    // A readout holds the reader from its request to its last beat, and a reset drops it whole.
    // Words are read in record order, and a word stays in the credit until its second beat
    // leaves, so no word is read more than RawAheadWords words ahead of the output. Every
    // register that orders the readout is voted, so that a single upset cannot stop the record.
    assign raw_req_first = raw_req_t_i[RingAddrW+LaneIdxW-1:LaneIdxW] - RingAddrW'(PreWords);
    assign raw_take = raw_req_valid_i && seq.ready;
    assign raw_req_ready_o = seq.ready;
    assign raw_issue_last = (seq.index == RawIndexW'(WinWords - 1));
    assign raw_grant = rd_req[ReaderRaw] && rd_gnt[ReaderRaw];
    assign raw_fifo_count = seq.wr_ptr - seq.rd_ptr;
    assign raw_fifo_out_valid = (raw_fifo_count != '0);
    assign raw_valid_o = raw_fifo_out_valid;
    assign raw_beat = raw_valid_o && raw_ready_i;
    assign raw_release = raw_beat && seq.phase;
    assign raw_o.last = seq.phase && (seq.released == RawWordW'(RawWords - 1));

    always_comb begin
      seq_d = seq;

      if (raw_take) seq_d.active = 1'b1;
      else if (raw_beat && raw_o.last) seq_d.active = 1'b0;
      seq_d.ready = !seq_d.active;

      if (raw_take) begin
        seq_d.issuing  = 1'b1;
        seq_d.ch       = '0;
        seq_d.index    = '0;
        seq_d.addr     = raw_req_first;
        seq_d.first    = raw_req_first;
        seq_d.released = '0;
      end else if (raw_grant) begin
        seq_d.index = seq.index + 1'b1;
        if (raw_issue_last) begin
          seq_d.addr = seq.first;
          seq_d.ch   = seq.ch + 1'b1;
          if (seq.ch == ChW'(NumCh - 1)) seq_d.issuing = 1'b0;
        end else begin
          seq_d.addr = seq.addr + 1'b1;
        end
      end

      seq_d.sent = raw_grant;
      seq_d.ret = seq.sent;
      seq_d.code_valid = seq.ret;
      seq_d.credit = seq.credit + RawCreditW'(raw_grant) - RawCreditW'(raw_release);
      if (seq.code_valid) seq_d.wr_ptr = seq.wr_ptr + 1'b1;
      if (raw_release) begin
        seq_d.rd_ptr   = seq.rd_ptr + 1'b1;
        seq_d.released = seq.released + 1'b1;
      end
      if (raw_beat) seq_d.phase = !seq.phase;
    end

    lh_tmr_reg #(
        .Width($bits(raw_seq_t)),
        .ResetValue('0)
    ) u_seq (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .we_i      (1'b1),
        .wdata_i   (seq_d),
        .q_o       (seq),
        .mismatch_o(seq_mismatch)
    );

    assign raw_tmr_err = seq_mismatch;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        raw_deadline_q <= '0;
      end else if (raw_take) begin
        raw_deadline_q <= raw_req_t_i + SidxW'(RawOverwriteLag);
      end
    end

    assign rd_req[ReaderRaw] = seq.issuing && (seq.credit < RawCreditW'(RawAheadWords));
    assign rd_ch[ReaderRaw] = seq.ch;
    assign rd_addr[ReaderRaw] = seq.addr;

    // RAW OVERWRITE RULE
    // A read granted in or after period T + RawOverwriteLag marks its channel. The compare is
    // modulo 2^32, as for every sample index.
    assign raw_late_diff = now_i - raw_deadline_q;
    assign raw_late = !raw_late_diff[SidxW-1];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        raw_ovr_q <= '0;
      end else if (raw_take) begin
        raw_ovr_q <= '0;
      end else if (raw_grant && raw_late) begin
        raw_ovr_q[seq.ch] <= 1'b1;
      end
    end

    // RAW READ PIPELINE
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        raw_sent_tag_q <= '0;
        raw_ret_tag_q  <= '0;
        raw_code_tag_q <= '0;
        raw_code_q     <= '0;
      end else begin
        if (raw_grant) begin
          raw_sent_tag_q.ch   <= seq.ch;
          raw_sent_tag_q.word <= seq.addr;
        end
        if (seq.sent) raw_ret_tag_q <= raw_sent_tag_q;
        if (seq.ret) begin
          raw_code_tag_q <= raw_ret_tag_q;
          raw_code_q     <= rdata[raw_ret_tag_q.ch];
        end
      end
    end

    lh_ring_dec u_raw_dec (

        .clk_i(clk_i),

        .rst_ni(rst_ni),
        .code_i(raw_code_q),
        .data_o(raw_dec_word),
        .cor_o (raw_dec_cor),
        .unc_o (raw_dec_unc)
    );

    assign raw_unused_sat = raw_dec_word.sat;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        raw_cor      <= 1'b0;
        raw_unc      <= 1'b0;
        raw_unc_ch   <= '0;
        raw_unc_word <= '0;
        raw_unc_q    <= '0;
      end else begin
        raw_cor <= seq.code_valid && raw_dec_cor;
        raw_unc <= seq.code_valid && raw_dec_unc;
        if (seq.code_valid) begin
          raw_unc_ch   <= raw_code_tag_q.ch;
          raw_unc_word <= raw_code_tag_q.word;
        end
        if (raw_take) raw_unc_q <= '0;
        else if (seq.code_valid && raw_dec_unc) raw_unc_q[raw_code_tag_q.ch] <= 1'b1;
      end
    end

    // RAW READ-AHEAD BUFFER
    // The credit keeps the buffer from overflowing, so a push never checks for room.
    always_ff @(posedge clk_i) begin
      if (seq.code_valid) raw_mem_q[seq.wr_ptr[RawPtrW-2:0]] <= raw_dec_word.lane;
    end

    assign raw_head = raw_mem_q[seq.rd_ptr[RawPtrW-2:0]];

    // RAW BEATS
    // Lanes 0 and 1 of a word leave first, lanes 2 and 3 in the next beat.
    assign raw_low = seq.phase ? raw_head[2] : raw_head[0];
    assign raw_high = seq.phase ? raw_head[3] : raw_head[1];
    assign raw_o.data = {RawHalfW'($signed(raw_high)), RawHalfW'($signed(raw_low))};
    assign raw_trailer_o.ovr = raw_ovr_q;
    assign raw_trailer_o.unc = raw_unc_q;

    `LH_ASSERT_HANDSHAKE(RawReqHandshake, raw_req_valid_i, raw_req_ready_o, raw_req_t_i, clk_i,
                         rst_ni)
    `LH_ASSERT_HANDSHAKE(RawBeatHandshake, raw_valid_o, raw_ready_i, raw_o, clk_i, rst_ni)
    `LH_ASSERT(RawTrailerHeld,
               (raw_valid_o && raw_o.last && !raw_ready_i) |=> $stable(raw_trailer_o), clk_i,
               rst_ni)
    `LH_ASSERT(RawTakeIdle, raw_take |-> (!seq.active && (seq.credit == '0) && !raw_fifo_out_valid),
               clk_i, rst_ni)
    `LH_ASSERT(RawAheadBound, seq.credit <= RawCreditW'(RawAheadWords), clk_i, rst_ni)
    `LH_ASSERT(RawCreditExact,
               seq.credit == (RawCreditW'(seq.sent) + RawCreditW'(seq.ret) +
                                            RawCreditW'(seq.code_valid) + RawCreditW'(raw_fifo_count)),
               clk_i, rst_ni)
    `LH_ASSERT(RawFifoRoom, seq.code_valid |-> (raw_fifo_count < RawPtrW'(RawAheadWords)), clk_i,
               rst_ni)
    `LH_ASSERT(RawReadActive, rd_req[ReaderRaw] |-> seq.active, clk_i, rst_ni)
    `LH_ASSERT(RawBeatActive, raw_valid_o |-> seq.active, clk_i, rst_ni)
    `LH_ASSERT(RawChannelInRange, rd_req[ReaderRaw] |-> (rd_ch[ReaderRaw] < ChW'(NumCh)), clk_i,
               rst_ni)
    `LH_ASSERT(RawLastAfterIssue, (raw_valid_o && raw_o.last) |-> !seq.issuing, clk_i, rst_ni)
    `LH_ASSERT(RawReleasedInRange, seq.released <= RawWordW'(RawWords), clk_i, rst_ni)
    `LH_ASSERT_KNOWN(RawValidKnown, raw_valid_o, clk_i, rst_ni)
    `LH_ASSERT_KNOWN(RawReadyKnown, raw_req_ready_o, clk_i, rst_ni)
    `LH_ASSERT_KNOWN(RawTmrKnown, raw_tmr_err, clk_i, rst_ni)
    `LH_COVER(RawAheadFull, seq.issuing && (seq.credit == RawCreditW'(RawAheadWords)), clk_i,
              rst_ni)
    `LH_COVER(RawReadHeld, rd_req[ReaderRaw] && !rd_gnt[ReaderRaw], clk_i, rst_ni)
    `LH_COVER(RawLastHeld, raw_valid_o && raw_o.last && !raw_ready_i, clk_i, rst_ni)

  end else begin : g_no_raw
    logic unused_raw;
    assign unused_raw = ^{raw_req_valid_i, raw_req_t_i, raw_ready_i};
    assign raw_tmr_err = 1'b0;
    assign rd_req[ReaderRaw] = 1'b0;
    assign rd_ch[ReaderRaw] = '0;
    assign rd_addr[ReaderRaw] = '0;
    assign raw_req_ready_o = 1'b0;
    assign raw_valid_o = 1'b0;
    assign raw_o = '0;
    assign raw_trailer_o = '0;
    assign raw_cor = 1'b0;
    assign raw_unc = 1'b0;
    assign raw_unc_ch = '0;
    assign raw_unc_word = '0;
  end

  assign tmr_err_o = win_tmr_err || raw_tmr_err;

  // ERROR PULSES
  lh_ring_pulse #(
      .Sources(NumReaders)
  ) u_cor (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .hit_i  ({raw_cor, scrub_cor, pre_cor, win_cor}),
      .pulse_o(cor_o)
  );

  lh_ring_pulse #(
      .Sources(NumReaders)
  ) u_unc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .hit_i  ({raw_unc, scrub_unc, pre_unc, win_unc}),
      .pulse_o(unc_o)
  );

  // ERROR LOG
  always_comb begin
    log_report[ReaderWin] = win_unc;
    log_report[ReaderPre] = pre_unc;
    log_report[ReaderScrub] = scrub_unc;
    log_report[ReaderRaw] = raw_unc;
    log_entry[ReaderWin] = '{reader: RingLogWindow, ch: win_unc_ch, word: win_unc_word};
    log_entry[ReaderPre] = '{reader: RingLogBaseline, ch: pre_unc_ch, word: pre_unc_word};
    log_entry[ReaderScrub] = '{reader: RingLogScrub, ch: scrub_unc_ch, word: scrub_unc_word};
    log_entry[ReaderRaw] = '{reader: RingLogRaw, ch: raw_unc_ch, word: raw_unc_word};
  end

  lh_ring_log #(
      .Sources(NumReaders)
  ) u_log (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .report_i   (log_report),
      .entry_i    (log_entry),
      .log_valid_o(log_valid_o),
      .log_o      (log_o),
      .log_pop_i  (log_pop_i),
      .log_count_o(log_count_o),
      .log_lost_o (log_lost_o)
  );

  // A pass comes for a complete window that the writer has not yet reached.
  assign pass_age = now_i - pass_i.t;

  `LH_ASSERT(RingWindowComplete, pass_valid_i |-> (pass_age >= int'(WinLen - WinPre)), clk_i,
             rst_ni)
  `LH_ASSERT(RingWindowIntact, pass_valid_i |-> (pass_age < int'(DeadlineLag)), clk_i, rst_ni)
  `LH_ASSERT(RingFixAlone, fix_gnt |-> fix_free, clk_i, rst_ni)
  `LH_ASSERT(RingRawAfterPasses,
             rd_gnt[ReaderRaw] |-> !(rd_req[ReaderWin] && (rd_ch[ReaderWin] == rd_ch[ReaderRaw])),
             clk_i, rst_ni)
  `LH_ASSERT(RingPassChannel, pass_valid_i |-> (pass_i.ch < ChW'(NumCh)), clk_i, rst_ni)
  // The scheduler withdraws a command that has not been taken once its window is within PASS of
  // the read deadline, so the handshake rule holds only before that.
  `LH_ASSERT(
      RingPassHandshake,
      (pass_valid_i && !pass_ready_o && (pass_age < int'(DeadlineLag - PassPeriods))) |=> (pass_valid_i && $stable
      (pass_i)), clk_i, rst_ni)
  `LH_ASSERT_KNOWN(RingWinValidKnown, win_valid_o, clk_i, rst_ni)
  `LH_ASSERT_KNOWN(RingStatValidKnown, stat_valid_o, clk_i, rst_ni)

endmodule
