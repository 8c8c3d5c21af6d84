// Output gating of a glitch-free clock mux: one gated leg per source, then an OR.
`include "shp_assert.svh"

module shp_clk_mux_gate #(
  parameter int unsigned NumSrc = 6
) (
  input  logic [NumSrc-1:0] clk_i,
  input  logic [NumSrc-1:0] en_i,  // each in its own source clock
  input  logic              test_en_i,
  input  logic [NumSrc-1:0] rst_ni,  // reset of each leg's enable, read by the checks only
  output logic              clk_o
);

  logic [NumSrc-1:0] leg;

  for (genvar s = 0; s < NumSrc; s++) begin : g_leg
    shp_clk_gate u_gate (
      .clk_i     (clk_i[s]),
      .en_i      (en_i[s]),
      .test_en_i (1'b0),
      .clk_o     (leg[s])
    );
  end

  shp_clk_or #(
    .Width(NumSrc)
  ) u_or (
    .clk_i (leg),
    .rst_ni(rst_ni),
    .clk_o (clk_o)
  );

`ifndef SYNTHESIS
  // CHECK START
  // The check starts once every leg has seen its reset fall to 0, because the enables and the
  // gate latches hold random start values until then.
  logic [NumSrc-1:0] reset_seen;

  for (genvar s = 0; s < NumSrc; s++) begin : g_reset_seen
    bit seen;

    initial seen = 1'b0;

    always @(negedge rst_ni[s]) begin
      if (rst_ni[s] === 1'b0) seen <= 1'b1;
    end

    assign reset_seen[s] = seen;
  end

  // Two legs high at once would merge pulses of different sources.
  always_comb begin
    OneLegAtATime_A: assert final (!(&reset_seen) || $isunknown(leg) || $onehot0(leg))
      else $error("%m: two mux legs active");
  end
`endif

  // Test mode is not used on this mux; the input is kept for a scan wrapper.
  logic unused_test_en;
  assign unused_test_en = test_en_i;

endmodule
