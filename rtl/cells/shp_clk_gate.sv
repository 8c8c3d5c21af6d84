// Latch-based clock gate; maps to the library's integrated clock gate.
`include "shp_assert.svh"

module shp_clk_gate (
  input  logic clk_i,
  input  logic en_i,
  input  logic test_en_i,
  output logic clk_o
);

  logic en_latched;

  // The enable passes only while the clock is low, so the output never starts or ends mid-pulse.
  always_latch begin
    if (!clk_i) begin
      en_latched = en_i | test_en_i;
    end
  end

  assign clk_o = clk_i & en_latched;

`ifndef SYNTHESIS
  always_comb begin
    // Unknown values before power-on are not checked.
    GateLowWithClock_A: assert final ($isunknown({clk_i, clk_o}) || !clk_o || clk_i)
      else $error("%m: gated clock high while its source is low");
  end
`endif

endmodule
