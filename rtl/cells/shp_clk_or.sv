// Clock OR: merges clocks of which at most one is active at a time.
`include "shp_assert.svh"

module shp_clk_or #(
  parameter int unsigned Width = 2
) (
  input  logic [Width-1:0] clk_i,
  output logic             clk_o
);

  assign clk_o = |clk_i;

`ifndef SYNTHESIS
  // Two inputs high at once would merge pulses of different clocks. Time 0 holds the random
  // start state of a two-state run, before any reset.
  always_comb begin
    OneHighAtATime_A :
    assert final ($realtime == 0 || $isunknown(clk_i) || $onehot0(clk_i))
    else $error("%m: two clock inputs high at once");
  end
`endif

endmodule
