// Error log of the rings, a short FIFO of double errors that takes every reader's report at once.
`include "lh_assert.svh"

module lh_ring_log
  import lh_pkg::*;
#(
    parameter int unsigned Sources = 3
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic         [     Sources-1:0] report_i,              // lowest index is added first
    input  lh_ring_log_t                    entry_i    [Sources],
    output logic                            log_valid_o,
    output lh_ring_log_t                    log_o,
    input  logic                            log_pop_i,
    output logic         [ RingLogCntW-1:0] log_count_o,
    output logic         [RingLogLostW-1:0] log_lost_o
);

  localparam int unsigned PtrW = $clog2(RingLogDepth);
  localparam int unsigned SumW = RingLogLostW + 1;

  lh_ring_log_t mem_q[RingLogDepth];
  logic [PtrW-1:0] wr_ptr_q, rd_ptr_q;
  logic [RingLogCntW-1:0] count_q;
  logic [RingLogCntW-1:0] room;
  logic [Sources-1:0] accept;
  logic [RingLogCntW-1:0] rank[Sources];  // slot of an accepted report after the write pointer
  logic [RingLogCntW-1:0] pushed;
  logic [RingLogCntW-1:0] dropped;
  logic pop;
  logic [RingLogLostW-1:0] lost_q;
  logic [SumW-1:0] lost_sum;

  // The pointers wrap by overflow.
  if (2 ** PtrW != RingLogDepth) begin : g_depth_check
    $error("lh_ring_log: RingLogDepth must be a power of two");
  end

  // SLOTS
  // Room is taken before the pop of the same cycle, so a report that meets a full log is lost
  // even while an entry is read.
  assign room = RingLogCntW'(RingLogDepth) - count_q;

  always_comb begin
    pushed  = '0;
    dropped = '0;
    for (int s = 0; s < Sources; s++) begin
      rank[s]   = pushed;
      accept[s] = report_i[s] && (pushed < room);
      if (accept[s]) pushed = pushed + 1'b1;
      else if (report_i[s]) dropped = dropped + 1'b1;
    end
  end

  assign pop = log_pop_i && (count_q != '0);

  // ENTRIES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < RingLogDepth; k++) begin
        mem_q[k] <= lh_ring_log_t'('0);
      end
    end else begin
      for (int s = 0; s < Sources; s++) begin
        if (accept[s]) mem_q[wr_ptr_q+PtrW'(rank[s])] <= entry_i[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + PtrW'(pushed);
      rd_ptr_q <= rd_ptr_q + PtrW'(pop);
      count_q  <= count_q + pushed - RingLogCntW'(pop);
    end
  end

  assign log_valid_o = (count_q != '0);
  assign log_o = mem_q[rd_ptr_q];
  assign log_count_o = count_q;

  // LOST COUNT
  assign lost_sum = SumW'(lost_q) + SumW'(dropped);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= '0;
    end else if (lost_sum[SumW-1]) begin
      lost_q <= '1;
    end else begin
      lost_q <= lost_sum[RingLogLostW-1:0];
    end
  end

  assign log_lost_o = lost_q;

  // ASSERTIONS
  `LH_ASSERT(RingLogPopHeld, log_pop_i |-> log_valid_o, clk_i, rst_ni)
  `LH_ASSERT(RingLogCountBound, count_q <= RingLogCntW'(RingLogDepth), clk_i, rst_ni)
  `LH_ASSERT(RingLogNoOverfill, (count_q + pushed) <= RingLogCntW'(RingLogDepth), clk_i, rst_ni)
  `LH_ASSERT(RingLogLostSaturates, (lost_q == '1) |=> (lost_q == '1), clk_i, rst_ni)
  `LH_ASSERT(RingLogReportsAccounted, (pushed + dropped) == RingLogCntW'($countones(report_i)),
             clk_i, rst_ni)
  `LH_ASSERT_KNOWN(RingLogValidKnown, log_valid_o, clk_i, rst_ni)
  `LH_COVER(RingLogTwoReports, $countones(report_i) > 1, clk_i, rst_ni)
  `LH_COVER(RingLogFullReport, (room == '0) && (report_i != '0), clk_i, rst_ni)
  `LH_COVER(RingLogSplit, (pushed != '0) && (dropped != '0), clk_i, rst_ni)

endmodule
