`ifndef ABX_ASSERT_SVH
`define ABX_ASSERT_SVH

// every macro expands to a whole statement with its own semicolon, so a call
// site takes no semicolon. under SYNTHESIS they expand to nothing.
//
// the checks are off at time 0. verilator sees an edge of a clock whose start
// value is drawn at random and would check random state before any reset.
`ifndef SYNTHESIS

`define ABX_ASSERT(name, expr) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0) (expr)) \
    else $error("%m: %s", `"name`");

`define ABX_ASSERT_NEVER(name, expr) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0) !(expr)) \
    else $error("%m: %s", `"name`");

`define ABX_ASSERT_KNOWN(name, sig) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0) !$isunknown(sig)) \
    else $error("%m: %s", `"name`");

`define ABX_ASSERT_HANDSHAKE(name, valid, ready, data) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0) \
    ((valid) && !(ready)) |=> ((valid) && $stable(data))) \
    else $error("%m: %s", `"name`");

`define ABX_ASSERT_IMPLIES(name, a, b) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0) (a) |-> (b)) \
    else $error("%m: %s", `"name`");

`define ABX_COVER(name, expr) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni || $time == 0) (expr));

// for modules without a reset port, such as the RAM wrappers
`define ABX_ASSERT_NORESET(name, expr) \
  name: assert property (@(posedge clk_i) disable iff ($time == 0) (expr)) \
    else $error("%m: %s", `"name`");

`else

`define ABX_ASSERT(name, expr)
`define ABX_ASSERT_NEVER(name, expr)
`define ABX_ASSERT_KNOWN(name, sig)
`define ABX_ASSERT_HANDSHAKE(name, valid, ready, data)
`define ABX_ASSERT_IMPLIES(name, a, b)
`define ABX_COVER(name, expr)
`define ABX_ASSERT_NORESET(name, expr)

`endif

`endif
