// Glitch-free clock mux, one request synchronizer and latch gate per source.
`include "shp_assert.svh"

module shp_clk_glitchfree_mux #(
  parameter int unsigned NumSrc = 6
) (
  input  logic [NumSrc-1:0] src_clk_i,
  input  logic [NumSrc-1:0] src_rst_ni,  // aon reset released in each source clock
  input  logic [NumSrc-1:0] req_i,       // sequencer clock, at most one bit set
  input  logic [NumSrc-1:0] clear_i,     // sequencer clock
  input  logic [NumSrc-1:0] kill_i,      // sequencer clock
  output logic [NumSrc-1:0] up_o,        // synchronizer output, per source clock
  output logic [NumSrc-1:0] on_o,        // up or still held by the latch, per source clock
  output logic              clk_o
);

  logic [NumSrc-1:0] leg_rst_n;
  logic [NumSrc-1:0] sync_d;
  logic [NumSrc-1:0] en;
  logic [NumSrc-1:0] held;
  logic [NumSrc-1:0] active;
  logic [NumSrc-1:0] gate_clk;

  // A leg counts as on from the cycle its enable rises until its latch has taken the drop.
  assign up_o   = en;
  assign on_o   = en | held;
  assign active = on_o & ~kill_i;

  for (genvar s = 0; s < NumSrc; s++) begin : g_leg
    logic [NumSrc-1:0] others;
    logic              held_q;

    assign others = active & ~(NumSrc'(1) << s);

    // The request is qualified by the other legs before it is synchronized, which is the usual
    // cross-coupled form. Every term only falls while this leg waits, so the AND cannot pulse.
    assign sync_d[s] = req_i[s] & ~|others;

    // The clear drains the synchronizer at once, also when the source has stopped mid-request.
    assign leg_rst_n[s] = src_rst_ni[s] & ~clear_i[s];

    shp_sync_2ff u_sync (
      .clk_i (src_clk_i[s]),
      .rst_ni(leg_rst_n[s]),
      .d_i   (sync_d[s]),
      .q_o   (en[s])
    );

    // LATCH COPY
    always_ff @(negedge src_clk_i[s] or negedge src_rst_ni[s]) begin
      if (!src_rst_ni[s]) begin
        held_q <= 1'b0;
      end else begin
        held_q <= en[s];
      end
    end

    assign held[s] = held_q;

    // Kill forces the leg's clock low, ending a high phase of a source that has stopped high.
    assign gate_clk[s] = src_clk_i[s] & ~kill_i[s];

  end

  // OUTPUT GATING
  shp_clk_mux_gate #(
    .NumSrc(NumSrc)
  ) u_gate (
    .clk_i    (gate_clk),
    .en_i     (en),
    .test_en_i(1'b0),
    .clk_o    (clk_o)
  );

  // ASSERTIONS
  // The legs run on unrelated clocks, so these invariants are checked at the end of every time
  // step rather than on one clock.
`ifndef SYNTHESIS
  always_comb begin
    OneLegActive_A :
    assert final ($isunknown({active, src_rst_ni}) || $onehot0(active) || !(&src_rst_ni))
    else $error("%m: two mux legs on at once");
    KillOnlyCleared_A :
    assert final ($isunknown({kill_i, clear_i}) || &(~kill_i | clear_i))
    else $error("%m: a leg killed without being cleared");
  end
`endif

endmodule
