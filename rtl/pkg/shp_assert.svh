// Assertion macros shared by every PRCM module.
`ifndef SHP_ASSERT_SVH
`define SHP_ASSERT_SVH

`ifndef SYNTHESIS
// A reset that is still unknown before power-on counts as asserted.
`define SHP_ASSERT(NAME, PROP, CLK, RST_N) \
  NAME: assert property (@(posedge CLK) disable iff ((RST_N) !== 1'b1) (PROP)) \
    else $error("%m: assertion %s failed", `"NAME`");

`define SHP_ASSERT_NEG(NAME, PROP, CLK, RST_N) \
  NAME: assert property (@(negedge CLK) disable iff ((RST_N) !== 1'b1) (PROP)) \
    else $error("%m: assertion %s failed", `"NAME`");

`define SHP_ASSERT_KNOWN(NAME, SIG, CLK, RST_N) \
  `SHP_ASSERT(NAME, !$isunknown(SIG), CLK, RST_N)

`define SHP_COVER(NAME, PROP, CLK, RST_N) \
  NAME: cover property (@(posedge CLK) disable iff ((RST_N) !== 1'b1) (PROP));
`else
`define SHP_ASSERT(NAME, PROP, CLK, RST_N)
`define SHP_ASSERT_NEG(NAME, PROP, CLK, RST_N)
`define SHP_ASSERT_KNOWN(NAME, SIG, CLK, RST_N)
`define SHP_COVER(NAME, PROP, CLK, RST_N)
`endif

`endif
