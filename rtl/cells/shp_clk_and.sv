// Clock AND: a clock forced low by a level that is not timed to it.
`include "shp_assert.svh"

module shp_clk_and (
  input  logic clk_i,
  input  logic en_i,   // asynchronous to clk_i, may cut a pulse
  output logic clk_o
);

  assign clk_o = clk_i & en_i;

`ifndef SYNTHESIS
  always_comb begin
    LowWhenDisabled_A :
    assert final ($isunknown({en_i, clk_o}) || en_i || !clk_o)
    else $error("%m: clock passes while disabled");
  end
`endif

endmodule
