// Assertion macros

`ifndef COR_ASSERT_SVH
`define COR_ASSERT_SVH

// Concurrent assertion on the rising clock, off during reset
`define COR_ASSERT(NAME, PROP, CLK = clk_i, RST_N = rst_ni) \
`ifndef SYNTHESIS \
  NAME: assert property (@(posedge CLK) disable iff (!(RST_N)) (PROP)) \
    else $error("%m: assertion %s failed", `"NAME`"); \
`endif

// Concurrent assertion that is also a cover point
`define COR_COVER(NAME, PROP, CLK = clk_i, RST_N = rst_ni) \
`ifndef SYNTHESIS \
  NAME: cover property (@(posedge CLK) disable iff (!(RST_N)) (PROP)); \
`endif

// A signal must never be unknown out of reset
`define COR_ASSERT_KNOWN(NAME, SIG, CLK = clk_i, RST_N = rst_ni) \
`ifndef SYNTHESIS \
  NAME: assert property (@(posedge CLK) disable iff (!(RST_N)) !$isunknown(SIG)) \
    else $error("%m: %s is unknown", `"SIG`"); \
`endif

// Elaboration-time parameter check
`define COR_STATIC_ASSERT(NAME, COND, MSG) \
  if (!(COND)) begin : NAME \
    $error(MSG); \
  end

`endif
