// Flush, progress bound and order reset properties of the datapath watchdog, from its ports.
module lh_sched_watchdog_props
  import lh_pkg::*;
#(
    parameter  int unsigned NumIds = 1 << PassIdW,
    localparam int unsigned CountW = $clog2(WdCycles + 1),
    localparam int unsigned PtrW   = PassIdW + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic offered_i,
    input logic take_i,
    input logic stat_valid_i,
    input logic res_valid_i,
    input logic stat_ok_o,
    input logic res_ok_o,
    input logic expire_o,
    input logic flush_o,
    input logic flushing_o,
    input logic wdog_o,
    // state tied to the harness
    input logic [CountW-1:0] count_q,
    input logic [PtrW-1:0] wr_q,
    input logic [PtrW-1:0] res_rd_q
);

  localparam int unsigned IdleW = $clog2(WdCycles + 2);
  localparam int unsigned SinceW = $clog2(FlushCycles + 3);

  logic progress;
  logic watching;

  // PASSES IN FLIGHT
  // Taken and without an accepted result since the last expiry, which fails them all.
  logic [PassIdW:0] flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flight_q <= '0;
    else if (expire_o) flight_q <= '0;
    else flight_q <= flight_q + (PassIdW + 1)'(take_i) - (PassIdW + 1)'(res_ok_o);
  end

  // CYCLES WITHOUT PROGRESS
  logic [IdleW-1:0] idle_q;

  assign progress = take_i || stat_ok_o || res_ok_o;
  assign watching = (flight_q != '0) || offered_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) idle_q <= '0;
    else if (expire_o || progress || !watching) idle_q <= '0;
    else if (idle_q <= IdleW'(WdCycles)) idle_q <= idle_q + 1'b1;
  end

  // CYCLES SINCE THE LAST EXPIRY
  // Saturates one past the scheduler's flush, which lasts one cycle longer than flush_o. A take
  // clears the mark of an empty order.
  logic [SinceW-1:0] since_q;
  logic empty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= '0;
      empty_q <= 1'b0;
    end else if (expire_o) begin
      since_q <= SinceW'(1);
      empty_q <= 1'b1;
    end else begin
      if ((since_q != '0) && (since_q <= SinceW'(FlushCycles + 1))) since_q <= since_q + 1'b1;
      if (take_i) empty_q <= 1'b0;
    end
  end

  logic in_flush;
  logic in_flushing;
  logic after_flush;

  assign in_flush = (since_q != '0) && (since_q <= SinceW'(FlushCycles));
  assign in_flushing = (since_q != '0) && (since_q <= SinceW'(FlushCycles + 1));
  assign after_flush = empty_q && !in_flushing;

  // PROPERTIES
`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
    if (rst_ni) begin
      assume (!take_i || offered_i);
      assume (!offered_i || !flushing_o);
      assume (!take_i || (flight_q < (PassIdW + 1)'(NumIds)));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
`ifdef WDOG_FLUSH
      assert (flush_o == in_flush);
      assert (flushing_o == in_flushing);
      assert (wdog_o == (since_q == SinceW'(1)));
`endif
`ifdef WDOG_EMPTY
      assert (!after_flush || (!stat_ok_o && !res_ok_o &&
                               (expire_o || (!stat_valid_i && !res_valid_i))));
`endif
`ifdef WDOG_STALL
      assert ((idle_q < IdleW'(WdCycles)) || expire_o);
      assert (!expire_o || (idle_q == IdleW'(WdCycles)) || stat_valid_i || res_valid_i);
`endif
`ifdef WDOG_INDUCTION
      assert (IdleW'(count_q) == idle_q);
      assert ((wr_q - res_rd_q) == PtrW'(flight_q));
`endif
`ifdef WDOG_QUIET
      assert (!flushing_o || (!expire_o && !stat_ok_o && !res_ok_o));
      assert (!flushing_o || (count_q == '0));
`endif
    end
  end
`else
  WdogTakeOffered: assume property (@(posedge clk_i) disable iff (!rst_ni)
      take_i |-> offered_i);
  WdogNoOfferInFlush: assume property (@(posedge clk_i) disable iff (!rst_ni)
      flushing_o |-> !offered_i);
  WdogIdsLeft: assume property (@(posedge clk_i) disable iff (!rst_ni)
      take_i |-> flight_q < (PassIdW + 1)'(NumIds));
  WdogFlushLength: assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_o == in_flush);
  WdogFlushingLength: assert property (@(posedge clk_i) disable iff (!rst_ni)
      flushing_o == in_flushing);
  WdogPulse: assert property (@(posedge clk_i) disable iff (!rst_ni)
      wdog_o == (since_q == SinceW'(1)));
  WdogEmptyAfterFlush: assert property (@(posedge clk_i) disable iff (!rst_ni)
      after_flush && (stat_valid_i || res_valid_i) |-> expire_o && !stat_ok_o && !res_ok_o);
  WdogStallBound: assert property (@(posedge clk_i) disable iff (!rst_ni)
      idle_q >= IdleW'(WdCycles) |-> expire_o);
  WdogStallNotEarly: assert property (@(posedge clk_i) disable iff (!rst_ni)
      expire_o && !stat_valid_i && !res_valid_i |-> idle_q == IdleW'(WdCycles));
  WdogQuietInFlush: assert property (@(posedge clk_i) disable iff (!rst_ni)
      flushing_o |-> !expire_o && !stat_ok_o && !res_ok_o);
  WdogCountHeldInFlush: assert property (@(posedge clk_i) disable iff (!rst_ni)
      flushing_o |-> count_q == '0);
  WdogCountTied: assert property (@(posedge clk_i) disable iff (!rst_ni)
      IdleW'(count_q) == idle_q);
  WdogFlightTied: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (wr_q - res_rd_q) == PtrW'(flight_q));
`endif

endmodule
