// Assertion macros shared by every nd_ module

`ifndef ND_ASSERT_SVH
`define ND_ASSERT_SVH

`ifndef SYNTHESIS

// Concurrent assertion, checked on every rising edge outside reset
`define ND_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Signal must never be X or Z outside reset
`define ND_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `ND_ASSERT(name, !$isunknown(sig), clk, rst_n)

// Valid must hold with stable data until ready
`define ND_ASSERT_HANDSHAKE(name, valid, ready, data, clk, rst_n) \
  `ND_ASSERT(name, ((valid) && !(ready)) |=> ((valid) && $stable(data)), clk, rst_n)

// Cover point
`define ND_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// Immediate check, usable inside always blocks
`define ND_CHECK(cond, msg) \
  if (!(cond)) $error("%m: %s", msg);

`else

`define ND_ASSERT(name, prop, clk, rst_n)
`define ND_ASSERT_KNOWN(name, sig, clk, rst_n)
`define ND_ASSERT_HANDSHAKE(name, valid, ready, data, clk, rst_n)
`define ND_COVER(name, prop, clk, rst_n)
`define ND_CHECK(cond, msg)

`endif

`endif
