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
  logic [NumSrc-1:0] gate_en;
  logic [NumSrc-1:0] active;
  logic [NumSrc-1:0] leg_live;
  logic [NumSrc-1:0] gate_clk;

`ifndef SYNTHESIS
  // Nothing is checked before every leg has seen its reset fall to 0, because a random start
  // state can hold any mix of kill, clear and leg flops.
  bit                reset_seen;
  logic [NumSrc-1:0] leg_reset_seen;

  for (genvar s = 0; s < NumSrc; s++) begin : g_leg_reset_seen
    bit seen;

    initial seen = 1'b0;

    always @(negedge src_rst_ni[s]) begin
      if (src_rst_ni[s] === 1'b0) seen <= 1'b1;
    end

    assign leg_reset_seen[s] = seen;
  end

  assign reset_seen = &leg_reset_seen;
`endif

  // A leg counts as on from the cycle its enable rises until its latch has taken the drop. Both
  // flags also read 0 while the leg's source reset is asserted. That changes nothing in silicon,
  // where the reset clears both flops, but a simulation that starts that reset at 0 has no edge
  // to clear them until the source toggles, and a source that never toggles would then block
  // every other leg.
  assign up_o   = en & src_rst_ni;
  assign on_o   = (en | held) & src_rst_ni;
  assign active = on_o & ~kill_i;

  for (genvar s = 0; s < NumSrc; s++) begin : g_leg
    logic [NumSrc-1:0] others;
    // Synthesis lint reports held_q as a register that clocks logic reading registers of the
    // same edge. It changes on the falling edge of its source, while the gated clock is low,
    // and the mux output rises only on the next rising edge.
    logic              held_q;

    assign others = active & ~(NumSrc'(1) << s);

    // The request is qualified by the other legs before it is synchronized, which is the usual
    // cross-coupled form. Every term only falls while this leg waits, so the AND cannot pulse.
    assign sync_d[s] = req_i[s] & ~|others;

    // CLEAR
    // The clear drains the synchronizer at once, also when the source has stopped mid-request.
    shp_rst_comb #(
      .Width(2)
    ) u_leg_rst (
      .rst_ni({src_rst_ni[s], ~clear_i[s]}),
      .rst_no(leg_rst_n[s])
    );

    shp_sync_2ff u_sync (
      .clk_i (src_clk_i[s]),
      .rst_ni(leg_rst_n[s]),
      .d_i   (sync_d[s]),
      .q_o   (en[s])
    );

    // GATE ENABLE
    // The enable rises from the falling-edge copy, just after a falling edge. It falls with the
    // synchronizer output, so a clear reaches the latch at once. A source that stopped low then
    // has its gate closed before it can resume, and a leg that is released and requested again
    // opens only through its synchronizer, never from a copy left over from before the stop.
    always_ff @(negedge src_clk_i[s] or negedge src_rst_ni[s]) begin
      if (!src_rst_ni[s]) begin
        held_q <= 1'b0;
      end else begin
        held_q <= en[s];
      end
    end

    assign held[s]    = held_q;
    assign gate_en[s] = held_q & en[s];

`ifndef SYNTHESIS
    always @(held_q) begin
      GateEnableWhileLow_A :
      assert (!reset_seen || src_rst_ni[s] !== 1'b1 || src_clk_i[s] !== 1'b1)
      else $error("%m: gate enable changed while the source clock is high");
    end

    // A clear reaches the synchronizer and the gate enable without a timing relation to the
    // source, so it may only meet a leg that holds no request or whose source has stopped. Every
    // legal source toggles at least every 32 ns.
    realtime last_edge;

    initial last_edge = 0.0;

    always @(src_clk_i[s]) last_edge = $realtime;

    always @(posedge clear_i[s]) begin
      ClearOnlyStopped_A :
      assert (!reset_seen || src_rst_ni[s] !== 1'b1 || !(u_sync.meta_q || en[s] || held_q)
              || $realtime - last_edge >= 40ns)
      else $error("%m: clear of a leg whose source toggled %0.3f ns before",
                  $realtime - last_edge);
    end
`endif

    // KILL
    // Kill forces the leg's clock low, ending a high phase of a source that has stopped high.
    // The clock is also held low while the leg is in reset, so that the gate's latch opens and
    // takes the reset enable even on a source that never toggles.
    assign leg_live[s] = src_rst_ni[s] & ~kill_i[s];

    shp_clk_and u_kill (
      .clk_i(src_clk_i[s]),
      .en_i (leg_live[s]),
      .clk_o(gate_clk[s])
    );

  end

  // OUTPUT GATING
  shp_clk_mux_gate #(
    .NumSrc(NumSrc)
  ) u_gate (
    .clk_i    (gate_clk),
    .en_i     (gate_en),
    .test_en_i(1'b0),
    .rst_ni   (src_rst_ni),
    .clk_o    (clk_o)
  );

  // ASSERTIONS
  // The legs run on unrelated clocks, so these invariants are checked at the end of every time
  // step rather than on one clock.
`ifndef SYNTHESIS
  always_comb begin
    OneLegActive_A :
    assert final (!reset_seen || $isunknown({active, src_rst_ni}) || $onehot0(active)
                  || !(&src_rst_ni))
    else $error("%m: two mux legs on at once");
    KillOnlyCleared_A :
    assert final (!reset_seen || $isunknown({kill_i, clear_i}) || &(~kill_i | clear_i))
    else $error("%m: a leg killed without being cleared");
  end
`endif

endmodule
