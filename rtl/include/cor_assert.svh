// Assertion macros

`ifndef COR_ASSERT_SVH
`define COR_ASSERT_SVH

// Concurrent assertion on the rising clock, off during reset
// Each check also stays off until its reset has been low at two edges in a row. A synchronized
// reset reaches its domain only three edges into a power-on reset, and before that it takes
// random values, so a check armed by one low edge could still see random flops through $past.
`define COR_ASSERT(NAME, PROP, CLK = clk_i, RST_N = rst_ni) \
`ifndef SYNTHESIS \
  bit [1:0] NAME``_armed; \
  initial NAME``_armed = 2'b00; \
  always @(posedge CLK) \
    NAME``_armed <= {NAME``_armed[1] | (NAME``_armed[0] & !(RST_N)), !(RST_N)}; \
  NAME: assert property (@(posedge CLK) disable iff (!(RST_N) || !NAME``_armed[1]) (PROP)) \
    else $error("%m: assertion %s failed", `"NAME`"); \
`endif

// Concurrent assertion with no reset, for checks that hold through reset and power-on
`define COR_ASSERT_NORESET(NAME, PROP, CLK = clk_i) \
`ifndef SYNTHESIS \
  NAME: assert property (@(posedge CLK) (PROP)) \
    else $error("%m: assertion %s failed", `"NAME`"); \
`endif

// Concurrent assertion that is also a cover point
`define COR_COVER(NAME, PROP, CLK = clk_i, RST_N = rst_ni) \
`ifndef SYNTHESIS \
  bit [1:0] NAME``_armed; \
  initial NAME``_armed = 2'b00; \
  always @(posedge CLK) \
    NAME``_armed <= {NAME``_armed[1] | (NAME``_armed[0] & !(RST_N)), !(RST_N)}; \
  NAME: cover property (@(posedge CLK) disable iff (!(RST_N) || !NAME``_armed[1]) (PROP)); \
`endif

// A signal must never be unknown out of reset
`define COR_ASSERT_KNOWN(NAME, SIG, CLK = clk_i, RST_N = rst_ni) \
`ifndef SYNTHESIS \
  bit [1:0] NAME``_armed; \
  initial NAME``_armed = 2'b00; \
  always @(posedge CLK) \
    NAME``_armed <= {NAME``_armed[1] | (NAME``_armed[0] & !(RST_N)), !(RST_N)}; \
  NAME: assert property (@(posedge CLK) disable iff (!(RST_N) || !NAME``_armed[1]) \
    !$isunknown(SIG)) \
    else $error("%m: %s is unknown", `"SIG`"); \
`endif

// Elaboration-time parameter check
`define COR_STATIC_ASSERT(NAME, COND, MSG) \
  if (!(COND)) begin : NAME \
    $error(MSG); \
  end

`endif
