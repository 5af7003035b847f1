// Datapath watchdog on the order and progress of passes taken by the ring, with its flush.
`include "lh_assert.svh"

module lh_sched_watchdog
  import lh_pkg::*;
#(
    localparam int unsigned NumIds = 1 << PassIdW,
    localparam int unsigned PtrW   = PassIdW + 1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               offered_i,     // a pass is offered to the ring
    input  logic               take_i,
    input  logic [PassIdW-1:0] take_id_i,
    input  logic               stat_valid_i,
    input  logic [PassIdW-1:0] stat_id_i,
    input  logic               res_valid_i,
    input  logic [PassIdW-1:0] res_id_i,
    input  logic               rerun_fail_i,  // the result fails a re-run whose channel waits
    output logic               stat_ok_o,     // stat of the oldest pass waiting for one
    output logic               res_ok_o,      // result of the oldest pass with its stat in
    output logic               expire_o,
    output logic               flush_o,
    output logic               flushing_o,    // the scheduler's own flush, one cycle longer
    output logic               wdog_o
);

  localparam int unsigned CountW = $clog2(WdCycles + 1);
  localparam int unsigned FlushW = $clog2(FlushCycles + 1);

  // TAKE ORDER
  // Every pass id is in flight at most once, so NumIds entries cannot overflow. The result
  // pointer only follows the stat pointer, so a result ahead of its own stat is out of order.
  logic [PassIdW-1:0] order_q[NumIds];
  logic [PtrW-1:0] wr_q;
  logic [PtrW-1:0] stat_rd_q;
  logic [PtrW-1:0] res_rd_q;
  logic stat_wait;
  logic res_wait;
  logic res_ready;
  logic stat_bad;
  logic res_bad;
  logic second_fail;
  logic progress;
  logic expire;
  logic flushing;

  assign stat_wait = (stat_rd_q != wr_q);
  assign res_wait = (res_rd_q != wr_q);
  assign res_ready = (res_rd_q != stat_rd_q);

  assign stat_ok_o = stat_valid_i && !flushing && stat_wait &&
      (order_q[stat_rd_q[PassIdW-1:0]] == stat_id_i);
  assign res_ok_o = res_valid_i && !flushing && res_ready &&
      (order_q[res_rd_q[PassIdW-1:0]] == res_id_i);
  assign stat_bad = stat_valid_i && !flushing && !stat_ok_o;
  assign res_bad = res_valid_i && !flushing && !res_ok_o;

  // SECOND FAILURE
  // A re-run that fails again may come from control state that only a flush clears, so it
  // expires after its own result has been applied.
  assign second_fail = res_ok_o && rerun_fail_i;

  // PROGRESS
  // Cycles are counted, not period starts, so a bus fault that opens a period at every beat
  // cannot shorten the wait. The count is compared from its register, so a stall expires in
  // the cycle after the count is complete. A take in that cycle then fails like any pass in
  // flight, and pass_ready_i stays off the expiry's fan-out.
  logic [CountW-1:0] count_q;
  logic watching;
  logic stalled;

  assign progress = take_i || stat_ok_o || res_ok_o;
  assign watching = res_wait || offered_i;
  assign stalled  = (count_q == CountW'(WdCycles));
  assign expire   = stat_bad || res_bad || second_fail || stalled;
  assign expire_o = expire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (expire || progress || !watching) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= '0;
      stat_rd_q <= '0;
      res_rd_q <= '0;
      for (int i = 0; i < NumIds; i++) begin
        order_q[i] <= '0;
      end
    end else if (expire) begin
      wr_q <= '0;
      stat_rd_q <= '0;
      res_rd_q <= '0;
    end else begin
      if (take_i) begin
        order_q[wr_q[PassIdW-1:0]] <= take_id_i;
        wr_q <= wr_q + 1'b1;
      end
      if (res_ok_o) begin
        res_rd_q <= res_rd_q + 1'b1;
      end
      if (stat_ok_o) begin
        stat_rd_q <= stat_rd_q + 1'b1;
      end
    end
  end

  // FLUSH
  // The datapath units register flush_o once more before they use it, so their flush runs one
  // cycle behind it. The scheduler therefore keeps its own flush one cycle longer, and offers no
  // pass and accepts no stat or result until every unit has left its flush.
  logic [FlushW-1:0] flush_left_q;
  logic flush_q;
  logic flushing_q;
  logic wdog_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_left_q <= '0;
      flush_q <= 1'b0;
      flushing_q <= 1'b0;
      wdog_q <= 1'b0;
    end else begin
      wdog_q <= expire;
      flush_q <= expire || (flush_left_q > FlushW'(1));
      flushing_q <= expire || flush_q;
      if (expire) begin
        flush_left_q <= FlushW'(FlushCycles);
      end else if (flush_left_q != '0) begin
        flush_left_q <= flush_left_q - 1'b1;
      end
    end
  end

  assign flushing = flushing_q;
  assign flush_o = flush_q;
  assign flushing_o = flushing_q;
  assign wdog_o = wdog_q;

  // ASSERTIONS
  logic [PtrW-1:0] flight_count;
  logic [PtrW-1:0] stat_lag;

  assign flight_count = wr_q - res_rd_q;
  assign stat_lag = stat_rd_q - res_rd_q;

  `LH_ASSERT(WdogFlightBound, flight_count <= PtrW'(NumIds), clk_i, rst_ni)
  `LH_ASSERT(WdogStatBehindWrite, stat_lag <= flight_count, clk_i, rst_ni)
  `LH_ASSERT(WdogResultHasStat, res_ok_o |-> (stat_lag != '0), clk_i, rst_ni)
  `LH_ASSERT(WdogCountBound, count_q <= CountW'(WdCycles), clk_i, rst_ni)
  `LH_ASSERT(WdogCountZeroInFlush, flushing |-> (count_q == '0), clk_i, rst_ni)
  `LH_ASSERT(WdogNoTakeInFlush, flushing |-> !take_i && !offered_i, clk_i, rst_ni)
  `LH_ASSERT(WdogNoExpiryInFlush, flushing |-> !expire, clk_i, rst_ni)
  `LH_ASSERT(WdogTakeFits, take_i |-> (flight_count < PtrW'(NumIds)) || expire, clk_i, rst_ni)
  `LH_ASSERT(WdogFlushFollows, expire |=> flush_o && flushing && wdog_o, clk_i, rst_ni)
  `LH_ASSERT(WdogFlushInside, flush_o |-> flushing, clk_i, rst_ni)
  `LH_ASSERT(WdogFlushTail, (flushing && !flush_o) |=> !flushing, clk_i, rst_ni)
  `LH_ASSERT(WdogPulseOnce, wdog_o |=> !wdog_o, clk_i, rst_ni)
  `LH_COVER(WdogOrderExpiry, stat_bad || res_bad, clk_i, rst_ni)
  `LH_COVER(WdogProgressExpiry, stalled, clk_i, rst_ni)
  `LH_COVER(WdogResultAheadOfStat, res_valid_i && !flushing && res_wait && !res_ready, clk_i,
            rst_ni)
  `LH_COVER(WdogSecondFailure, second_fail, clk_i, rst_ni)
  `LH_COVER(WdogCountClearedIdle, (count_q != '0) && !watching && !progress, clk_i, rst_ni)
  `LH_COVER(WdogExpiryWithOffer, expire && offered_i, clk_i, rst_ni)

endmodule
