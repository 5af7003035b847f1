// Assertion macros shared by every Linhares-PSD module.
`ifndef LH_ASSERT_SVH
`define LH_ASSERT_SVH

`ifndef SYNTHESIS
`ifndef LH_NO_ASSERT

// concurrent property, checked outside reset
`define LH_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");

// value must be known outside reset
`define LH_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s", `"name`");

// valid must hold and data stay stable until ready
`define LH_ASSERT_HANDSHAKE(name, valid, ready, data, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) \
    ((valid) && !(ready)) |=> ((valid) && $stable(data))) \
    else $error("%m: %s", `"name`");

// event must follow within a bound
`define LH_ASSERT_WITHIN(name, trig, evt, n, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) \
    (trig) |-> ##[0:n] (evt)) \
    else $error("%m: %s", `"name`");

`define LH_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else
`define LH_ASSERT(name, prop, clk, rst_n)
`define LH_ASSERT_KNOWN(name, sig, clk, rst_n)
`define LH_ASSERT_HANDSHAKE(name, valid, ready, data, clk, rst_n)
`define LH_ASSERT_WITHIN(name, trig, evt, n, clk, rst_n)
`define LH_COVER(name, prop, clk, rst_n)
`endif
`else
`define LH_ASSERT(name, prop, clk, rst_n)
`define LH_ASSERT_KNOWN(name, sig, clk, rst_n)
`define LH_ASSERT_HANDSHAKE(name, valid, ready, data, clk, rst_n)
`define LH_ASSERT_WITHIN(name, trig, evt, n, clk, rst_n)
`define LH_COVER(name, prop, clk, rst_n)
`endif

`endif
