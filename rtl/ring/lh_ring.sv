// Ring buffers of the twelve channels with their scrub, and the readers of the passes.
`include "lh_assert.svh"

module lh_ring
  import lh_pkg::*;
#(
    parameter int unsigned ScrubInterval = 32  // cycles per scrub visit
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             smp_valid_i,
    input  lh_sample_t                       smp_i,
    input  logic          [       SidxW-1:0] now_i,
    input  logic                             pass_valid_i,
    output logic                             pass_ready_o,
    input  lh_pass_cmd_t                     pass_i,
    output logic                             win_valid_o,
    input  logic                             win_ready_i,
    output lh_win_beat_t                     win_o,
    output logic                             stat_valid_o,
    output lh_pass_stat_t                    stat_o,
    input  logic                             lock_valid_i,
    input  logic          [       SidxW-1:0] lock_sidx_i,
    output logic                             overrun_o,
    output logic                             cor_o,
    output logic                             unc_o,
    output logic                             log_valid_o,
    output lh_ring_log_t                     log_o,
    input  logic                             log_pop_i,
    output logic          [ RingLogCntW-1:0] log_count_o,
    output logic          [RingLogLostW-1:0] log_lost_o,
    input  logic                             raw_req_valid_i,
    output logic                             raw_req_ready_o,
    input  logic          [       SidxW-1:0] raw_req_t_i,
    output logic                             raw_valid_o,
    input  logic                             raw_ready_i,
    output lh_raw_beat_t                     raw_o,
    output lh_raw_trailer_t                  raw_trailer_o
);

  // RAW READOUT
  assign raw_req_ready_o = 1'b0;
  assign raw_valid_o = 1'b0;
  assign raw_o = '0;
  assign raw_trailer_o = '0;
  logic unused_raw;
  assign unused_raw = ^{raw_req_valid_i, raw_req_t_i, raw_ready_i};

  localparam int unsigned NumReaders = 3;
  localparam int unsigned ReaderWin = 0;  // port priority after the writer
  localparam int unsigned ReaderPre = 1;
  localparam int unsigned ReaderScrub = 2;

  // WRITER
  logic wr_valid;
  logic [ChW-1:0] wr_ch;
  logic [RingAddrW-1:0] wr_addr;
  logic [RingCodeW-1:0] wr_code;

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
  logic [RingCodeW-1:0] wdata;

  logic job_valid;
  logic job_ready;
  lh_pass_cmd_t job_cmd;
  logic [SampleW-1:0] job_baseline;
  logic [SampleW-1:0] job_check;
  logic pre_cor, pre_unc;
  logic win_cor, win_unc;
  logic scrub_cor, scrub_unc;
  logic [ChW-1:0] win_unc_ch, pre_unc_ch, scrub_unc_ch;
  logic [RingAddrW-1:0] win_unc_word, pre_unc_word, scrub_unc_word;
  logic [NumReaders-1:0] log_report;
  lh_ring_log_t log_entry[NumReaders];

  logic signed [SidxW-1:0] pass_age;  // periods since the trigger of the offered pass

  lh_ring_pack u_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .smp_valid_i (smp_valid_i),
      .smp_i       (smp_i),
      .lock_valid_i(lock_valid_i),
      .lock_sidx_i (lock_sidx_i),
      .wr_valid_o  (wr_valid),
      .wr_ch_o     (wr_ch),
      .wr_addr_o   (wr_addr),
      .wr_code_o   (wr_code),
      .overrun_o   (overrun_o)
  );

  // BANKS
  // The writer and the scrub write-back share one write data bus, so a write-back waits for a
  // cycle in which no bank is written.
  assign wdata = wr_valid ? wr_code : fix_code;

  for (genvar c = 0; c < NumCh; c++) begin : g_bank
    logic [NumReaders-1:0] req;

    for (genvar r = 0; r < NumReaders; r++) begin : g_req
      assign req[r] = rd_req[r] && (rd_ch[r] == ChW'(c));
    end

    lh_ring_bank #(
        .NumReaders(NumReaders)
    ) u_bank (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .wr_valid_i (wr_valid && (wr_ch == ChW'(c))),
        .wr_addr_i  (wr_addr),
        .wdata_i    (wdata),
        .rd_req_i   (req),
        .rd_addr_i  (rd_addr),
        .rd_gnt_o   (bank_gnt[c]),
        .fix_valid_i(fix_valid && !wr_valid && (fix_ch == ChW'(c))),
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
      .cor_o         (pre_cor),
      .unc_o         (pre_unc),
      .unc_ch_o      (pre_unc_ch),
      .unc_word_o    (pre_unc_word)
  );

  // WINDOW STREAM
  lh_ring_win u_win (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_valid_i   (job_valid),
      .job_ready_o   (job_ready),
      .job_cmd_i     (job_cmd),
      .job_baseline_i(job_baseline),
      .job_check_i   (job_check),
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
      .unc_word_o    (win_unc_word)
  );

  // BACKGROUND SCRUB
  lh_ring_scrub #(
      .Interval(ScrubInterval)
  ) u_scrub (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wr_valid_i (wr_valid),
      .wr_ch_i    (wr_ch),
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

  // ERROR PULSES
  lh_ring_pulse #(
      .Sources(3)
  ) u_cor (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .hit_i  ({scrub_cor, pre_cor, win_cor}),
      .pulse_o(cor_o)
  );

  lh_ring_pulse #(
      .Sources(3)
  ) u_unc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .hit_i  ({scrub_unc, pre_unc, win_unc}),
      .pulse_o(unc_o)
  );

  // ERROR LOG
  always_comb begin
    log_report[ReaderWin] = win_unc;
    log_report[ReaderPre] = pre_unc;
    log_report[ReaderScrub] = scrub_unc;
    log_entry[ReaderWin] = '{reader: RingLogWindow, ch: win_unc_ch, word: win_unc_word};
    log_entry[ReaderPre] = '{reader: RingLogBaseline, ch: pre_unc_ch, word: pre_unc_word};
    log_entry[ReaderScrub] = '{reader: RingLogScrub, ch: scrub_unc_ch, word: scrub_unc_word};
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
  `LH_ASSERT(RingFixAlone, fix_gnt |-> !wr_valid, clk_i, rst_ni)
  `LH_ASSERT(RingPassChannel, pass_valid_i |-> (pass_i.ch < ChW'(NumCh)), clk_i, rst_ni)
  // The scheduler withdraws a command that has not been taken once its window is within PASS of
  // the read deadline, so the handshake rule holds only before that.
  `LH_ASSERT(RingPassHandshake,
             (pass_valid_i && !pass_ready_o && (pass_age < int'(DeadlineLag - PassPeriods)))
                 |=> (pass_valid_i && $stable(pass_i)), clk_i, rst_ni)
  `LH_ASSERT_KNOWN(RingWinValidKnown, win_valid_o, clk_i, rst_ni)
  `LH_ASSERT_KNOWN(RingStatValidKnown, stat_valid_o, clk_i, rst_ni)

endmodule
