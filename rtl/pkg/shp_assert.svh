// Assertion macros shared by every PRCM module.
`ifndef SHP_ASSERT_SVH
`define SHP_ASSERT_SVH

`ifndef SYNTHESIS
// A check starts once its reset has been asserted, because the state before the first reset is
// a random power-up value that nothing specifies. The check waits for the reset to fall to 0 or
// for a clock edge that finds it at 0, and then for two more edges, so that neither its sampled
// values nor its $past values can come from before the reset. An unknown reset clears nothing,
// so it does not count here, but it disables the check.
//
// Every check of a module on the same clock edge and reset shares one flag and one process, which
// SHP_ASSERT_DOMAIN (or SHP_ASSERT_DOMAIN_NEG for falling-edge checks) declares once in the module
// ahead of the checks. The clock and reset must be plain names, because the flag is named after
// them.
`define SHP_RESET_SEEN(FLAG, EDGE, RST_N) \
  bit FLAG = 1'b0; \
  initial begin \
    do @(EDGE or negedge (RST_N)); while ((RST_N) !== 1'b0); \
    repeat (2) @(EDGE); \
    FLAG = 1'b1; \
  end

`define SHP_ASSERT_DOMAIN(CLK, RST_N) \
  `SHP_RESET_SEEN(CLK``_``RST_N``_reset_seen, posedge CLK, RST_N)

`define SHP_ASSERT_DOMAIN_NEG(CLK, RST_N) \
  `SHP_RESET_SEEN(CLK``_``RST_N``_reset_seen_neg, negedge CLK, RST_N)

`define SHP_ASSERT(NAME, PROP, CLK, RST_N) \
  NAME: assert property (@(posedge CLK) \
    disable iff (!CLK``_``RST_N``_reset_seen || (RST_N) !== 1'b1) \
    (PROP)) else $error("%m: assertion %s failed", `"NAME`");

`define SHP_ASSERT_NEG(NAME, PROP, CLK, RST_N) \
  NAME: assert property (@(negedge CLK) \
    disable iff (!CLK``_``RST_N``_reset_seen_neg || (RST_N) !== 1'b1) \
    (PROP)) else $error("%m: assertion %s failed", `"NAME`");

`define SHP_ASSERT_KNOWN(NAME, SIG, CLK, RST_N) \
  `SHP_ASSERT(NAME, !$isunknown(SIG), CLK, RST_N)

`define SHP_COVER(NAME, PROP, CLK, RST_N) \
  NAME: cover property (@(posedge CLK) \
    disable iff (!CLK``_``RST_N``_reset_seen || (RST_N) !== 1'b1) \
    (PROP));
`else
`define SHP_ASSERT_DOMAIN(CLK, RST_N)
`define SHP_ASSERT_DOMAIN_NEG(CLK, RST_N)
`define SHP_ASSERT(NAME, PROP, CLK, RST_N)
`define SHP_ASSERT_NEG(NAME, PROP, CLK, RST_N)
`define SHP_ASSERT_KNOWN(NAME, SIG, CLK, RST_N)
`define SHP_COVER(NAME, PROP, CLK, RST_N)
`endif

`endif
