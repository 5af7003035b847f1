// APB4 register file with triple-voted configuration and event counters.
`include "lh_assert.svh"

module lh_out_regs
  import lh_pkg::*;
#(
    parameter lh_variant_e Variant = VariantC
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic          [    ApbAddrW-1:0] paddr_i,
    input  logic                             psel_i,
    input  logic                             penable_i,
    input  logic                             pwrite_i,
    input  logic          [            31:0] pwdata_i,
    input  logic          [             3:0] pstrb_i,
    output logic          [            31:0] prdata_o,
    output logic                             pready_o,
    output logic                             pslverr_o,
    output logic                             irq_o,
    output lh_cfg_t                          cfg_o,
    output logic          [        ThrW-1:0] thresh_o        [  NumCh],
    output logic          [    HoldoffW-1:0] holdoff_o       [  NumCh],
    output logic          [     FirTapW-1:0] fir_tap_o       [FirTaps],
    output logic                             cs_cmd_valid_o,
    output lh_cs_cmd_t                       cs_cmd_o,
    output logic                             cs_wr_valid_o,
    input  logic                             cs_wr_ready_i,
    output lh_cs_wr_t                        cs_wr_o,
    input  lh_cs_status_t                    cs_status_i,
    input  logic                             cs_load_done_i,
    input  logic                             cs_load_fail_i,
    input  logic                             armed_i,
    input  logic                             queue_empty_i,
    input  logic                             output_idle_i,
    input  logic          [        SeqW-1:0] seq_next_i,
    input  logic          [            31:0] event_cycles_i,
    input  logic          [         ChW-1:0] bus_err_i,
    input  logic                             ring_cor_i,
    input  logic                             ring_unc_i,
    input  logic                             cs_cor_i,
    input  logic                             cs_unc_i,
    input  logic                             cs_log_valid_i,
    input  lh_cs_log_t                       cs_log_i,
    output logic                             cs_log_pop_o,
    input  logic          [   CsLogCntW-1:0] cs_log_count_i,
    input  logic          [  CsLogLostW-1:0] cs_log_lost_i,
    input  logic                             ring_log_valid_i,
    input  lh_ring_log_t                     ring_log_i,
    output logic                             ring_log_pop_o,
    input  logic          [ RingLogCntW-1:0] ring_log_count_i,
    input  logic          [RingLogLostW-1:0] ring_log_lost_i,
    input  logic                             retry_i,
    input  logic                             check_fail_i,
    input  logic                             event_sent_i,
    input  logic                             overflow_sent_i
);

  localparam int unsigned IrqW = 4;
  localparam int unsigned CntW = 32;
  localparam int unsigned TapIdxW = $clog2(FirTaps);
  localparam int unsigned NumTmr = 11 + 2 * NumCh + FirTaps;

  // irq causes
  localparam int unsigned IrqEventSent = 0;
  localparam int unsigned IrqOverflowSent = 1;
  localparam int unsigned IrqLoadDone = 2;
  localparam int unsigned IrqLoadFail = 3;

  // counters, in map order from CNT_EVENTS
  typedef enum logic [3:0] {
    CntEvents,
    CntOverflow,
    CntBusErr,
    CntTmr,
    CntRingCor,
    CntRingUnc,
    CntCsCor,
    CntCsUnc,
    CntRetry,
    CntCheckFail
  } cnt_e;
  localparam int unsigned NumCnt = 10;

  logic [ApbAddrW-1:0] addr;
  logic access;
  logic write_access;
  logic read_access;
  logic write_fire;
  logic mapped;
  logic writable;
  logic cmd_illegal;
  logic wdata_hi_illegal;
  logic [SetWordW-1:0] loading_crc_word;
  logic strobe_partial;
  logic access_err;
  logic [31:0] rdata;

  logic thresh_hit;
  logic holdoff_hit;
  logic tap_hit;
  logic [ChW-1:0] ch_index;
  logic [TapIdxW-1:0] tap_index;

  // voted registers
  logic ctrl_run;
  logic [NumCh-1:0] ch_en;
  logic [CoincW-1:0] coinc_win;
  logic [ChW-1:0] coinc_mult;
  logic [DelayW11-1:0] delay_min;
  logic [DelayW11-1:0] delay_max;
  logic [IrqW-1:0] irq_status;
  logic [IrqW-1:0] irq_mask;
  logic [IrqW-1:0] irq_status_d;
  logic irq_status_we;
  logic [ThrW-1:0] thresh[NumCh];
  logic [HoldoffW-1:0] holdoff[NumCh];
  logic [FirTapW-1:0] fir_tap[FirTaps];
  logic [SetWordW-1:0] cs_addr;
  logic [SetWordW-1:0] cs_addr_d;
  logic cs_addr_we;
  logic [31:0] cs_wdata_lo;
  logic [31:0] cs_crc;
  logic [NumTmr-1:0] tmr_mismatch;

  logic [CntW-1:0] cnt_q[NumCnt];
  logic [CntW-1:0] cnt_inc[NumCnt];

  lh_cs_op_e cmd_op;
  logic [SetIdW-1:0] cmd_set;
  logic cmd_valid_q;
  lh_cs_op_e cmd_op_q;
  logic [SetIdW-1:0] cmd_set_q;

  // DECODE
  assign addr = {paddr_i[ApbAddrW-1:2], 2'b00};
  assign access = psel_i && penable_i;
  assign write_access = access && pwrite_i;
  assign read_access = access && !pwrite_i;

  assign thresh_hit = (addr[ApbAddrW-1:6] == RegThreshBase[ApbAddrW-1:6]) &&
      (addr[5:2] < ChW'(NumCh));
  assign holdoff_hit = (addr[ApbAddrW-1:6] == RegHoldoffBase[ApbAddrW-1:6]) &&
      (addr[5:2] < ChW'(NumCh));
  assign tap_hit = (addr[ApbAddrW-1:8] == RegFirTapBase[ApbAddrW-1:8]);
  assign ch_index = addr[5:2];
  assign tap_index = addr[7:2];

  // READ MUX
  always_comb begin
    mapped = 1'b1;
    writable = 1'b1;
    rdata = '0;
    case (addr)
      RegId: begin
        writable = 1'b0;
        rdata = IdValue;
      end
      RegConfig: begin
        writable = 1'b0;
        rdata[0] = (Variant == VariantR);
        rdata[15:8] = 8'(NumCh);
      end
      RegCtrl: rdata[0] = ctrl_run;
      RegChEn: rdata[NumCh-1:0] = ch_en;
      RegCoinc: begin
        rdata[3:0]  = coinc_win;
        rdata[11:8] = coinc_mult;
      end
      RegDelayWin: begin
        rdata[10:0]  = delay_min;
        rdata[26:16] = delay_max;
      end
      RegStatus: begin
        writable   = 1'b0;
        rdata[2:0] = {output_idle_i, queue_empty_i, armed_i};
      end
      RegIrqStatus: rdata[IrqW-1:0] = irq_status;
      RegIrqMask: rdata[IrqW-1:0] = irq_mask;
      RegSeqNext: begin
        writable = 1'b0;
        rdata = seq_next_i;
      end
      RegEventCycles: begin
        writable = 1'b0;
        rdata = event_cycles_i;
      end
      RegCntEvents, RegCntOverflow, RegCntBusErr, RegCntTmr, RegCntRingCor, RegCntRingUnc,
          RegCntCsCor, RegCntCsUnc, RegCntRetry, RegCntCheckFail: begin
        writable = 1'b0;
        rdata = cnt_q[addr[5:2]];
      end
      RegCsCmd, RegCsWdataHi: rdata = '0;
      RegCsAddr: rdata[SetWordW-1:0] = cs_addr;
      RegCsWdataLo: rdata = cs_wdata_lo;
      RegCsCrc: rdata = cs_crc;
      RegCsStatus: begin
        writable   = 1'b0;
        rdata[0]   = cs_status_i.begin_pending;
        rdata[1]   = cs_status_i.commit_busy;
        rdata[2]   = cs_status_i.commit_fail;
        rdata[3]   = cs_status_i.load_ready;
        rdata[7:4] = cs_status_i.loading_set;
      end
      RegSetValid: begin
        writable = 1'b0;
        rdata[NumSets-1:0] = cs_status_i.valid;
      end
      RegSetLoading: begin
        writable = 1'b0;
        rdata[NumSets-1:0] = cs_status_i.loading;
      end
      RegSetDegraded: begin
        writable = 1'b0;
        rdata[NumSets-1:0] = cs_status_i.degraded;
      end
      RegErrLogData: begin
        writable = 1'b0;
        if (cs_log_valid_i) begin
          rdata[31] = 1'b1;
          rdata[29:28] = cs_log_i.kind;
          rdata[19:16] = cs_log_i.set;
          rdata[10:0] = cs_log_i.word;
        end
      end
      RegErrLogStatus: begin
        writable = 1'b0;
        rdata[3:0] = cs_log_count_i;
        rdata[31:16] = cs_log_lost_i;
      end
      RegRingLogData: begin
        writable = 1'b0;
        if (ring_log_valid_i) begin
          rdata[31] = 1'b1;
          rdata[29:28] = ring_log_i.reader;
          rdata[19:16] = ring_log_i.ch;
          rdata[9:0] = ring_log_i.word;
        end
      end
      RegRingLogStatus: begin
        writable = 1'b0;
        rdata[3:0] = ring_log_count_i;
        rdata[31:16] = ring_log_lost_i;
      end
      default: begin
        if (thresh_hit) begin
          rdata = thresh[ch_index];
        end else if (holdoff_hit) begin
          rdata[HoldoffW-1:0] = holdoff[ch_index];
        end else if (tap_hit) begin
          rdata[FirTapW-1:0] = fir_tap[tap_index];
        end else begin
          mapped   = 1'b0;
          writable = 1'b0;
        end
      end
    endcase
  end

  // STORE COMMAND CHECKS
  assign cmd_op  = lh_cs_op_e'(pwdata_i[9:8]);
  assign cmd_set = pwdata_i[SetIdW-1:0];

  always_comb begin
    cmd_illegal = 1'b0;
    if (cmd_set > SetIdW'(ClassSet)) begin
      cmd_illegal = 1'b1;
    end else if (Variant == VariantR && cmd_set == SetIdW'(ClassSet)) begin
      cmd_illegal = 1'b1;
    end
    case (cmd_op)
      CsOpBegin: begin
        if (cs_status_i.commit_busy) begin
          cmd_illegal = 1'b1;
        end
        if (cs_status_i.loading_any && cs_status_i.loading_set != cmd_set) begin
          cmd_illegal = 1'b1;
        end
      end
      CsOpCommit: begin
        if (!cs_status_i.loading_any || cs_status_i.begin_pending || cs_status_i.commit_busy) begin
          cmd_illegal = 1'b1;
        end
        if (cs_status_i.loading_set != cmd_set) begin
          cmd_illegal = 1'b1;
        end
      end
      default: cmd_illegal = 1'b1;
    endcase
  end

  // A word write is also refused during the commit read-back, because it would change the set
  // under its CRC.
  assign loading_crc_word = set_crc_word(cs_status_i.loading_set);
  assign wdata_hi_illegal = !cs_status_i.loading_any || cs_status_i.begin_pending ||
      cs_status_i.commit_busy || (cs_addr >= loading_crc_word);

  // RESPONSE
  assign strobe_partial = (pstrb_i != 4'hF);

  always_comb begin
    access_err = !mapped;
    if (pwrite_i) begin
      if (!writable || strobe_partial) begin
        access_err = 1'b1;
      end
      if (addr == RegCsCmd && cmd_illegal) begin
        access_err = 1'b1;
      end
      if (addr == RegCsWdataHi && wdata_hi_illegal) begin
        access_err = 1'b1;
      end
    end
  end

  // The synchronized reset gates pready_o directly. A registered copy would hold an access phase
  // in the first cycle after reset for one more cycle.
  assign cs_wr_valid_o = rst_ni && write_access && (addr == RegCsWdataHi) && !access_err;
  assign pready_o = rst_ni && !(cs_wr_valid_o && !cs_wr_ready_i);
  assign pslverr_o = access && pready_o && access_err;
  assign prdata_o = (read_access && pready_o && mapped) ? rdata : '0;
  assign write_fire = write_access && pready_o && !access_err;

  // ERROR LOGS
  assign cs_log_pop_o = read_access && pready_o && (addr == RegErrLogData) && cs_log_valid_i;
  assign ring_log_pop_o = read_access && pready_o && (addr == RegRingLogData) && ring_log_valid_i;

  assign cs_wr_o.word = cs_addr;
  assign cs_wr_o.payload = {pwdata_i[PayloadW-33:0], cs_wdata_lo};

  // CONFIGURATION
  lh_tmr_reg #(
      .Width(1),
      .ResetValue(1'b0)
  ) u_ctrl (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(write_fire && addr == RegCtrl),
      .wdata_i(pwdata_i[0]),
      .q_o(ctrl_run),
      .mismatch_o(tmr_mismatch[0])
  );

  lh_tmr_reg #(
      .Width(NumCh),
      .ResetValue({NumCh{1'b1}})
  ) u_ch_en (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(write_fire && addr == RegChEn),
      .wdata_i(pwdata_i[NumCh-1:0]),
      .q_o(ch_en),
      .mismatch_o(tmr_mismatch[1])
  );

  lh_tmr_reg #(
      .Width(CoincW),
      .ResetValue(CoincW'(2))
  ) u_coinc_win (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(write_fire && addr == RegCoinc),
      .wdata_i(pwdata_i[3:0]),
      .q_o(coinc_win),
      .mismatch_o(tmr_mismatch[2])
  );

  lh_tmr_reg #(
      .Width(ChW),
      .ResetValue(ChW'(1))
  ) u_coinc_mult (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(write_fire && addr == RegCoinc),
      .wdata_i(pwdata_i[11:8]),
      .q_o(coinc_mult),
      .mismatch_o(tmr_mismatch[3])
  );

  lh_tmr_reg #(
      .Width(DelayW11),
      .ResetValue('0)
  ) u_delay_min (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(write_fire && addr == RegDelayWin),
      .wdata_i(pwdata_i[10:0]),
      .q_o(delay_min),
      .mismatch_o(tmr_mismatch[4])
  );

  lh_tmr_reg #(
      .Width(DelayW11),
      .ResetValue(DelayW11'(11'h7FF))
  ) u_delay_max (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(write_fire && addr == RegDelayWin),
      .wdata_i(pwdata_i[26:16]),
      .q_o(delay_max),
      .mismatch_o(tmr_mismatch[5])
  );

  lh_tmr_reg #(
      .Width(IrqW),
      .ResetValue('0)
  ) u_irq_mask (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(write_fire && addr == RegIrqMask),
      .wdata_i(pwdata_i[IrqW-1:0]),
      .q_o(irq_mask),
      .mismatch_o(tmr_mismatch[6])
  );

  for (genvar c = 0; c < NumCh; c++) begin : g_ch
    lh_tmr_reg #(
        .Width(ThrW),
        .ResetValue(ThrW'(32'h7FFF_FFFF))
    ) u_thresh (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .we_i(write_fire && thresh_hit && ch_index == ChW'(c)),
        .wdata_i(pwdata_i[ThrW-1:0]),
        .q_o(thresh[c]),
        .mismatch_o(tmr_mismatch[7+c])
    );

    lh_tmr_reg #(
        .Width(HoldoffW),
        .ResetValue(HoldoffW'(16))
    ) u_holdoff (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .we_i(write_fire && holdoff_hit && ch_index == ChW'(c)),
        .wdata_i(pwdata_i[HoldoffW-1:0]),
        .q_o(holdoff[c]),
        .mismatch_o(tmr_mismatch[7+NumCh+c])
    );
  end

  for (genvar k = 0; k < FirTaps; k++) begin : g_tap
    lh_tmr_reg #(
        .Width(FirTapW),
        .ResetValue('0)
    ) u_tap (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .we_i(write_fire && tap_hit && tap_index == TapIdxW'(k)),
        .wdata_i(pwdata_i[FirTapW-1:0]),
        .q_o(fir_tap[k]),
        .mismatch_o(tmr_mismatch[7+2*NumCh+k])
    );
  end

  // STORE LOAD REGISTERS
  always_comb begin
    cs_addr_we = 1'b0;
    cs_addr_d  = pwdata_i[SetWordW-1:0];
    if (write_fire && addr == RegCsAddr) begin
      cs_addr_we = 1'b1;
    end else if (write_fire && addr == RegCsWdataHi) begin
      cs_addr_we = 1'b1;
      cs_addr_d  = cs_addr + 1'b1;
    end
  end

  lh_tmr_reg #(
      .Width(SetWordW),
      .ResetValue('0)
  ) u_cs_addr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(cs_addr_we),
      .wdata_i(cs_addr_d),
      .q_o(cs_addr),
      .mismatch_o(tmr_mismatch[7+2*NumCh+FirTaps])
  );

  lh_tmr_reg #(
      .Width(32),
      .ResetValue('0)
  ) u_cs_wdata_lo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(write_fire && addr == RegCsWdataLo),
      .wdata_i(pwdata_i),
      .q_o(cs_wdata_lo),
      .mismatch_o(tmr_mismatch[8+2*NumCh+FirTaps])
  );

  lh_tmr_reg #(
      .Width(32),
      .ResetValue('0)
  ) u_cs_crc (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(write_fire && addr == RegCsCrc),
      .wdata_i(pwdata_i),
      .q_o(cs_crc),
      .mismatch_o(tmr_mismatch[9+2*NumCh+FirTaps])
  );

  // STORE COMMAND
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_op_q <= CsOpNone;
      cmd_set_q <= '0;
    end else begin
      cmd_valid_q <= write_fire && addr == RegCsCmd;
      if (write_fire && addr == RegCsCmd) begin
        cmd_op_q  <= cmd_op;
        cmd_set_q <= cmd_set;
      end
    end
  end

  assign cs_cmd_valid_o = cmd_valid_q;
  assign cs_cmd_o.op = cmd_op_q;
  assign cs_cmd_o.set = cmd_set_q;
  assign cs_cmd_o.crc = cs_crc;

  // INTERRUPT
  // A cause that arrives with a write-one-to-clear of its own bit stays set to avoid losing it.
  always_comb begin
    irq_status_d = irq_status;
    if (write_fire && addr == RegIrqStatus) begin
      irq_status_d = irq_status & ~pwdata_i[IrqW-1:0];
    end
    irq_status_d[IrqEventSent] |= event_sent_i;
    irq_status_d[IrqOverflowSent] |= overflow_sent_i;
    irq_status_d[IrqLoadDone] |= cs_load_done_i;
    irq_status_d[IrqLoadFail] |= cs_load_fail_i;
  end

  assign irq_status_we = (irq_status_d != irq_status);

  lh_tmr_reg #(
      .Width(IrqW),
      .ResetValue('0)
  ) u_irq_status (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(irq_status_we),
      .wdata_i(irq_status_d),
      .q_o(irq_status),
      .mismatch_o(tmr_mismatch[10+2*NumCh+FirTaps])
  );

  assign irq_o = |(irq_status & irq_mask);

  // COUNTERS
  always_comb begin
    for (int i = 0; i < NumCnt; i++) begin
      cnt_inc[i] = '0;
    end
    cnt_inc[CntEvents] = CntW'(event_sent_i);
    cnt_inc[CntOverflow] = CntW'(overflow_sent_i);
    cnt_inc[CntBusErr] = CntW'(bus_err_i);
    cnt_inc[CntTmr] = CntW'(|tmr_mismatch);
    cnt_inc[CntRingCor] = CntW'(ring_cor_i);
    cnt_inc[CntRingUnc] = CntW'(ring_unc_i);
    cnt_inc[CntCsCor] = CntW'(cs_cor_i);
    cnt_inc[CntCsUnc] = CntW'(cs_unc_i);
    cnt_inc[CntRetry] = CntW'(retry_i);
    cnt_inc[CntCheckFail] = CntW'(check_fail_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumCnt; i++) begin
        cnt_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NumCnt; i++) begin
        cnt_q[i] <= cnt_q[i] + cnt_inc[i];
      end
    end
  end

  // Byte lanes within a word are not decoded.
  logic unused_paddr;
  assign unused_paddr = ^paddr_i[1:0];

  // OUTPUTS
  assign cfg_o.run = ctrl_run;
  assign cfg_o.ch_en = ch_en;
  assign cfg_o.coinc_win = coinc_win;
  assign cfg_o.coinc_mult = coinc_mult;
  assign cfg_o.delay_min = delay_min;
  assign cfg_o.delay_max = delay_max;
  assign thresh_o = thresh;
  assign holdoff_o = holdoff;
  assign fir_tap_o = fir_tap;

  // ASSERTIONS
  `LH_ASSERT(CsWrHandshake, (cs_wr_valid_o && !cs_wr_ready_i) |=> (cs_wr_valid_o && $stable
                            (cs_wr_o)), clk_i, rst_ni)
  `LH_ASSERT(ErrOnlyWithReady, pslverr_o |-> pready_o, clk_i, rst_ni)
  `LH_ASSERT(WaitOnlyForStore, (access && !pready_o) |-> (cs_wr_valid_o && !cs_wr_ready_i), clk_i,
             rst_ni)
  `LH_ASSERT(CmdOneCycle, cs_cmd_valid_o |=> !cs_cmd_valid_o, clk_i, rst_ni)
  `LH_ASSERT_KNOWN(PreadyKnown, pready_o, clk_i, rst_ni)

endmodule
