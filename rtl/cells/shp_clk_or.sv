// Clock OR: merges clocks of which at most one is active at a time.
`include "shp_assert.svh"

module shp_clk_or #(
  parameter int unsigned Width = 2
) (
  input  logic [Width-1:0] clk_i,
  input  logic [Width-1:0] rst_ni,  // reset of each input's driver, read by the check only
  output logic             clk_o
);

  assign clk_o = |clk_i;

`ifndef SYNTHESIS
  // CHECK START
  // The check starts once the driver of every input has seen its reset fall to 0, because the
  // flops and gates behind an input hold random start values until then.
  logic [Width-1:0] reset_seen;

  for (genvar i = 0; i < Width; i++) begin : g_reset_seen
    bit seen;

    initial seen = 1'b0;

    always @(negedge rst_ni[i]) begin
      if (rst_ni[i] === 1'b0) seen <= 1'b1;
    end

    assign reset_seen[i] = seen;
  end

  // Two inputs high at once would merge pulses of different clocks.
  always_comb begin
    OneHighAtATime_A :
    assert final (!(&reset_seen) || $isunknown(clk_i) || $onehot0(clk_i))
    else $error("%m: two clock inputs high at once");
  end
`endif

endmodule
