// Per-channel packing of samples into ring words, and the lock check on every write.
`include "lh_assert.svh"

module lh_ring_pack
  import lh_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       smp_valid_i,
    input  lh_sample_t                 smp_i,
    input  logic                       lock_valid_i,
    input  logic       [    SidxW-1:0] lock_sidx_i,
    output logic                       wr_valid_o,
    output logic       [      ChW-1:0] wr_ch_o,
    output logic       [RingAddrW-1:0] wr_addr_o,
    output logic       [RingCodeW-1:0] wr_code_o,
    output logic                       overrun_o
);

  localparam int unsigned Lanes = 4;
  localparam int unsigned LaneIdxW = 2;
  localparam int unsigned RingSamples = RingWords * Lanes;
  localparam int unsigned RingSampleW = $clog2(RingSamples);

  logic [Lanes-2:0][SampleW-1:0] lane_q[NumCh];  // lane 3 goes straight to the word
  logic [NumCh-1:0] sat_q;
  logic [LaneIdxW-1:0] lane;
  logic beat;
  logic [Lanes-1:0][SampleW-1:0] word_lane;
  logic word_sat;
  logic [SidxW-1:0] lock_diff;
  logic overrun_q;

  assign lane = smp_i.sidx[LaneIdxW-1:0];
  assign beat = smp_valid_i && (smp_i.ch < ChW'(NumCh));

  // PACKING REGISTERS
  // Lanes without a beat keep their value. The saturation bit restarts on lane 0 and clears
  // once lane 3 is written, so a word that never gets its lane 3 leaks nothing into the next.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumCh; c++) lane_q[c] <= '0;
      sat_q <= '0;
    end else if (beat) begin
      if (lane != LaneIdxW'(Lanes - 1)) lane_q[smp_i.ch][lane] <= smp_i.sample;
      unique case (lane)
        2'd0: sat_q[smp_i.ch] <= smp_i.sat;
        2'd3: sat_q[smp_i.ch] <= 1'b0;
        default: sat_q[smp_i.ch] <= sat_q[smp_i.ch] | smp_i.sat;
      endcase
    end
  end

  // WORD WRITE
  always_comb begin
    word_lane = '0;
    word_sat  = smp_i.sat;
    if (smp_i.ch < ChW'(NumCh)) begin
      word_lane[Lanes-2:0] = lane_q[smp_i.ch];
      word_sat = sat_q[smp_i.ch] | smp_i.sat;
    end
    word_lane[Lanes-1] = smp_i.sample;
  end

  lh_ring_enc u_enc (
      .data_i({word_sat, word_lane}),
      .code_o(wr_code_o)
  );

  assign wr_valid_o = beat && (lane == LaneIdxW'(Lanes - 1));
  assign wr_ch_o = smp_i.ch;
  assign wr_addr_o = smp_i.sidx[RingSampleW-1:LaneIdxW];

  // LOCK CHECK
  assign lock_diff = smp_i.sidx - lock_sidx_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun_q <= 1'b0;
    end else begin
      overrun_q <= wr_valid_o && lock_valid_i && !lock_diff[SidxW-1] &&
          (lock_diff[SidxW-2:RingSampleW] != '0);
    end
  end

  assign overrun_o = overrun_q;

  `LH_ASSERT(PackChannelInRange, smp_valid_i |-> (smp_i.ch < ChW'(NumCh)), clk_i, rst_ni)
  `LH_ASSERT_KNOWN(PackWriteKnown, wr_valid_o, clk_i, rst_ni)

endmodule
