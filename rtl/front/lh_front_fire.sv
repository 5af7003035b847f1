// Per-channel firing decision of one decimated block.
`include "lh_assert.svh"

module lh_front_fire
  import lh_pkg::*;
#(
    localparam int unsigned BlockCntW = 7
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        block_start_i,
    input  logic        [BlockCntW-1:0] block_count_i,
    input  logic        [    SidxW-1:0] now_i,
    input  logic        [      TsW-1:0] period_ts_i,
    input  lh_cfg_t                     cfg_i,
    input  logic        [     ThrW-1:0] thresh_i     [NumCh],
    input  logic        [ HoldoffW-1:0] holdoff_i    [NumCh],
    input  logic signed [  FirAccW-1:0] s_now_i      [NumCh],
    input  logic signed [  FirAccW-1:0] s_old_i      [NumCh],
    output logic                        fire_valid_o,
    output logic        [    NumCh-1:0] fire_o,
    output logic        [    SidxW-1:0] fire_sidx_o,           // 8m of the decided block
    output logic        [      TsW-1:0] fire_ts_o,             // timestamp of sample 8m
    output logic        [   CoincW-1:0] coinc_win_o,
    output logic        [      ChW-1:0] coinc_mult_o
);

  // Block m is decided when block m + 2 opens.
  localparam logic [SidxW-1:0] DecideLag = SidxW'(2 * Decim);
  localparam logic [BlockCntW-1:0] ArmCount = BlockCntW'(ArmBlock + 3);  // count is m + 3 here

  // TIMESTAMP HISTORY
  logic [TsW-1:0] ts_last_q;
  logic [TsW-1:0] ts_prev_q;

  always_ff @(posedge clk_i) begin
    if (block_start_i) begin
      ts_last_q <= period_ts_i;
      ts_prev_q <= ts_last_q;
    end
  end

  // COMPARE STAGE
  logic cmp_valid_q;
  logic armed_q;
  logic [NumCh-1:0] enable_q;
  logic [NumCh-1:0] above_q;
  logic [NumCh-1:0] below_q;
  logic [NumCh-1:0] clear_q;
  logic [SidxW-1:0] sidx_q;
  logic [TsW-1:0] ts_q;
  logic [CoincW-1:0] coinc_win_q;
  logic [ChW-1:0] coinc_mult_q;
  logic [HoldoffW-1:0] since_q[NumCh];  // blocks since the last firing, saturating
  logic signed [FirAccW-1:0] level[NumCh];
  logic unused_cfg;

  assign unused_cfg = ^{cfg_i.delay_min, cfg_i.delay_max};

  for (genvar c = 0; c < NumCh; c++) begin : g_level
    assign level[c] = {thresh_i[c], {ThrShift{1'b0}}};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_valid_q <= 1'b0;
      armed_q <= 1'b0;
      enable_q <= '0;
    end else begin
      cmp_valid_q <= block_start_i;
      if (block_start_i) begin
        armed_q  <= block_count_i >= ArmCount;
        enable_q <= cfg_i.run ? cfg_i.ch_en : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (block_start_i) begin
      for (int c = 0; c < NumCh; c++) begin
        above_q[c] <= s_now_i[c] >= level[c];
        below_q[c] <= s_old_i[c] < level[c];
        clear_q[c] <= since_q[c] >= holdoff_i[c];
      end
      sidx_q <= now_i - DecideLag;
      ts_q <= ts_prev_q;
      coinc_win_q <= cfg_i.coinc_win;
      coinc_mult_q <= cfg_i.coinc_mult;
    end
  end

  // FIRE STAGE
  logic [NumCh-1:0] fire;
  logic fire_valid_q;
  logic [NumCh-1:0] fire_q;

  assign fire = (armed_q && cmp_valid_q) ? (enable_q & above_q & below_q & clear_q) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fire_valid_q <= 1'b0;
      fire_q <= '0;
      for (int c = 0; c < NumCh; c++) begin
        since_q[c] <= '1;
      end
    end else begin
      fire_valid_q <= cmp_valid_q;
      fire_q <= fire;
      if (cmp_valid_q) begin
        for (int c = 0; c < NumCh; c++) begin
          if (fire[c]) begin
            since_q[c] <= HoldoffW'(1);
          end else if (since_q[c] != '1) begin
            since_q[c] <= since_q[c] + 1'b1;
          end
        end
      end
    end
  end

  assign fire_valid_o = fire_valid_q;
  assign fire_o = fire_q;
  assign fire_sidx_o = sidx_q;
  assign fire_ts_o = ts_q;
  assign coinc_win_o = coinc_win_q;
  assign coinc_mult_o = coinc_mult_q;

  // ASSERTIONS
  `LH_ASSERT(FireOnlyWhenValid, !fire_valid_q |-> fire_q == '0, clk_i, rst_ni)
  `LH_ASSERT(FireBlockAligned, cmp_valid_q |-> sidx_q[2:0] == '0, clk_i, rst_ni)

endmodule
