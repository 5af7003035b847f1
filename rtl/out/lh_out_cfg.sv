// Triple-voted configuration registers behind the APB register file.
`include "lh_assert.svh"

module lh_out_cfg
  import lh_pkg::*;
#(
    parameter lh_variant_e Variant = VariantC,
    parameter int unsigned IrqW = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic        [        31:0] wdata_i,
    input  logic                       ctrl_we_i,
    input  logic                       ch_en_we_i,
    input  logic                       coinc_we_i,
    input  logic                       delay_win_we_i,
    input  logic                       irq_mask_we_i,
    input  logic        [   NumCh-1:0] thresh_we_i,
    input  logic        [   NumCh-1:0] holdoff_we_i,
    input  logic        [ FirTaps-1:0] tap_we_i,
    input  logic                       class_ctrl_we_i,
    input  logic                       raw_sel_we_i,
    input  logic                       raw_amp_min_we_i,
    input  logic                       raw_chi2_max_we_i,
    output lh_cfg_t                    cfg_o,
    output logic        [    IrqW-1:0] irq_mask_o,
    output logic        [    ThrW-1:0] thresh_o         [  NumCh],
    output logic        [HoldoffW-1:0] holdoff_o        [  NumCh],
    output logic        [ FirTapW-1:0] fir_tap_o        [FirTaps],
    output logic                       cls_enable_o,
    output lh_raw_sel_t                raw_sel_o,
    output logic                       mismatch_o
);

  localparam int unsigned RawSelW = 18;  // CH_MASK, MIN_CH, NO_PILEUP, ENABLE
  localparam logic [RawSelW-1:0] RawSelReset = {{NumCh{1'b1}}, 4'd0, 1'b0, 1'b0};

  // voted register slots for the mismatch vector
  localparam int unsigned TmrCtrl = 0;
  localparam int unsigned TmrChEn = 1;
  localparam int unsigned TmrCoincWin = 2;
  localparam int unsigned TmrCoincMult = 3;
  localparam int unsigned TmrDelayMin = 4;
  localparam int unsigned TmrDelayMax = 5;
  localparam int unsigned TmrIrqMask = 6;
  localparam int unsigned TmrThresh = 7;
  localparam int unsigned TmrHoldoff = TmrThresh + NumCh;
  localparam int unsigned TmrTap = TmrHoldoff + NumCh;
  localparam int unsigned TmrClassCtrl = TmrTap + FirTaps;
  localparam int unsigned TmrRawSel = TmrClassCtrl + 1;
  localparam int unsigned TmrRawAmpMin = TmrClassCtrl + 2;
  localparam int unsigned TmrRawChi2Max = TmrClassCtrl + 3;
  localparam int unsigned NumTmr = TmrClassCtrl + 4;

  logic ctrl_run;
  logic [NumCh-1:0] ch_en;
  logic [CoincW-1:0] coinc_win;
  logic [ChW-1:0] coinc_mult;
  logic [DelayW11-1:0] delay_min;
  logic [DelayW11-1:0] delay_max;
  logic [IrqW-1:0] irq_mask;
  logic [ThrW-1:0] thresh[NumCh];
  logic [HoldoffW-1:0] holdoff[NumCh];
  logic [FirTapW-1:0] fir_tap[FirTaps];
  logic class_enable;
  logic [RawSelW-1:0] raw_sel;
  logic [AmpW-1:0] raw_amp_min;
  logic [Chi2W-1:0] raw_chi2_max;
  logic [NumTmr-1:0] tmr_mismatch;

  // CONFIGURATION
  lh_tmr_reg #(
      .Width(1),
      .ResetValue(1'b0)
  ) u_ctrl (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(ctrl_we_i),
      .wdata_i(wdata_i[0]),
      .q_o(ctrl_run),
      .mismatch_o(tmr_mismatch[TmrCtrl])
  );

  lh_tmr_reg #(
      .Width(NumCh),
      .ResetValue({NumCh{1'b1}})
  ) u_ch_en (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(ch_en_we_i),
      .wdata_i(wdata_i[NumCh-1:0]),
      .q_o(ch_en),
      .mismatch_o(tmr_mismatch[TmrChEn])
  );

  lh_tmr_reg #(
      .Width(CoincW),
      .ResetValue(CoincW'(2))
  ) u_coinc_win (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(coinc_we_i),
      .wdata_i(wdata_i[3:0]),
      .q_o(coinc_win),
      .mismatch_o(tmr_mismatch[TmrCoincWin])
  );

  lh_tmr_reg #(
      .Width(ChW),
      .ResetValue(ChW'(1))
  ) u_coinc_mult (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(coinc_we_i),
      .wdata_i(wdata_i[11:8]),
      .q_o(coinc_mult),
      .mismatch_o(tmr_mismatch[TmrCoincMult])
  );

  lh_tmr_reg #(
      .Width(DelayW11),
      .ResetValue('0)
  ) u_delay_min (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(delay_win_we_i),
      .wdata_i(wdata_i[10:0]),
      .q_o(delay_min),
      .mismatch_o(tmr_mismatch[TmrDelayMin])
  );

  lh_tmr_reg #(
      .Width(DelayW11),
      .ResetValue(DelayW11'(11'h7FF))
  ) u_delay_max (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(delay_win_we_i),
      .wdata_i(wdata_i[26:16]),
      .q_o(delay_max),
      .mismatch_o(tmr_mismatch[TmrDelayMax])
  );

  lh_tmr_reg #(
      .Width(IrqW),
      .ResetValue('0)
  ) u_irq_mask (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(irq_mask_we_i),
      .wdata_i(wdata_i[IrqW-1:0]),
      .q_o(irq_mask),
      .mismatch_o(tmr_mismatch[TmrIrqMask])
  );

  for (genvar c = 0; c < NumCh; c++) begin : g_ch
    lh_tmr_reg #(
        .Width(ThrW),
        .ResetValue(ThrW'(32'h7FFF_FFFF))
    ) u_thresh (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .we_i(thresh_we_i[c]),
        .wdata_i(wdata_i[ThrW-1:0]),
        .q_o(thresh[c]),
        .mismatch_o(tmr_mismatch[TmrThresh+c])
    );

    lh_tmr_reg #(
        .Width(HoldoffW),
        .ResetValue(HoldoffW'(16))
    ) u_holdoff (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .we_i(holdoff_we_i[c]),
        .wdata_i(wdata_i[HoldoffW-1:0]),
        .q_o(holdoff[c]),
        .mismatch_o(tmr_mismatch[TmrHoldoff+c])
    );
  end

  for (genvar k = 0; k < FirTaps; k++) begin : g_tap
    lh_tmr_reg #(
        .Width(FirTapW),
        .ResetValue('0)
    ) u_tap (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .we_i(tap_we_i[k]),
        .wdata_i(wdata_i[FirTapW-1:0]),
        .q_o(fir_tap[k]),
        .mismatch_o(tmr_mismatch[TmrTap+k])
    );
  end

  // VARIANT REGISTERS
  if (Variant == VariantC) begin : g_class_ctrl
    lh_tmr_reg #(
        .Width(1),
        .ResetValue(1'b1)
    ) u_class_ctrl (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .we_i(class_ctrl_we_i),
        .wdata_i(wdata_i[0]),
        .q_o(class_enable),
        .mismatch_o(tmr_mismatch[TmrClassCtrl])
    );

    assign raw_sel = RawSelReset;
    assign raw_amp_min = '0;
    assign raw_chi2_max = '1;
    assign tmr_mismatch[TmrRawChi2Max:TmrRawSel] = '0;

    logic unused_raw_we;
    assign unused_raw_we = raw_sel_we_i ^ raw_amp_min_we_i ^ raw_chi2_max_we_i;
  end else begin : g_raw_sel
    lh_tmr_reg #(
        .Width(RawSelW),
        .ResetValue(RawSelReset)
    ) u_raw_sel (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .we_i(raw_sel_we_i),
        .wdata_i({wdata_i[27:16], wdata_i[11:8], wdata_i[1:0]}),
        .q_o(raw_sel),
        .mismatch_o(tmr_mismatch[TmrRawSel])
    );

    lh_tmr_reg #(
        .Width(AmpW),
        .ResetValue('0)
    ) u_raw_amp_min (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .we_i(raw_amp_min_we_i),
        .wdata_i(wdata_i),
        .q_o(raw_amp_min),
        .mismatch_o(tmr_mismatch[TmrRawAmpMin])
    );

    lh_tmr_reg #(
        .Width(Chi2W),
        .ResetValue('1)
    ) u_raw_chi2_max (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .we_i(raw_chi2_max_we_i),
        .wdata_i(wdata_i),
        .q_o(raw_chi2_max),
        .mismatch_o(tmr_mismatch[TmrRawChi2Max])
    );

    assign class_enable = 1'b0;
    assign tmr_mismatch[TmrClassCtrl] = 1'b0;

    logic unused_class_we;
    assign unused_class_we = class_ctrl_we_i;
  end

  // OUTPUTS
  assign cfg_o.run = ctrl_run;
  assign cfg_o.ch_en = ch_en;
  assign cfg_o.coinc_win = coinc_win;
  assign cfg_o.coinc_mult = coinc_mult;
  assign cfg_o.delay_min = delay_min;
  assign cfg_o.delay_max = delay_max;
  assign irq_mask_o = irq_mask;
  assign thresh_o = thresh;
  assign holdoff_o = holdoff;
  assign fir_tap_o = fir_tap;
  assign cls_enable_o = class_enable;
  assign raw_sel_o.enable = raw_sel[0];
  assign raw_sel_o.no_pileup = raw_sel[1];
  assign raw_sel_o.min_ch = raw_sel[5:2];
  assign raw_sel_o.ch_mask = raw_sel[RawSelW-1:6];
  assign raw_sel_o.amp_min = raw_amp_min;
  assign raw_sel_o.chi2_max = raw_chi2_max;
  assign mismatch_o = |tmr_mismatch;

  // ASSERTIONS
  `LH_ASSERT(OneWriteAtATime, $onehot0({ctrl_we_i, ch_en_we_i, coinc_we_i, delay_win_we_i,
                                        irq_mask_we_i, thresh_we_i, holdoff_we_i, tap_we_i,
                                        class_ctrl_we_i, raw_sel_we_i, raw_amp_min_we_i,
                                        raw_chi2_max_we_i}), clk_i, rst_ni)
  `LH_ASSERT_KNOWN(CfgKnown, cfg_o, clk_i, rst_ni)

endmodule
