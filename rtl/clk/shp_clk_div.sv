// Slice divider 1..64 with the stop, run and throttle gate, all on the undivided clock.
`include "shp_assert.svh"

module shp_clk_div
  import shp_pkg::*;
#(
  parameter bit          Gateable    = 1'b1,
  parameter bit          Throttled   = 1'b0,
  parameter int unsigned TakeSamples = 7      // equal synchronizer samples before a value is taken
) (
  input  logic             clk_i,          // undivided
  input  logic             rst_ni,         // aon reset released in clk_i
  input  logic [DIV_W-1:0] div_i,          // sequencer clock, 1..64
  output logic [DIV_W-1:0] div_o,          // running value
  output logic [DIV_W-1:0] div_seen_o,     // value in the synchronizer, read back with div_o
  input  logic             stop_req_i,     // sys_clk
  input  logic             stop_arm_i,     // sys_clk
  input  logic             qacceptn_i,     // device
  input  logic             throttle_i,     // sys_clk
  output logic             gated_o,
  output logic             rst_safe_o,     // the next undivided edge raises no divided edge
  output logic             clk_o
);

  localparam int unsigned CntW = DIV_W - 1;
  localparam int unsigned StableMax = TakeSamples - 2;
  localparam int unsigned StableW = $clog2(StableMax + 1);

  logic [DIV_W-1:0] div_sync;
  logic [DIV_W-1:0] div_prev_q;
  logic [StableW-1:0] stable_q;
  logic             div_equal;
  logic             div_take;
  logic             take_q;
  logic [DIV_W-1:0] next_div;

  logic             stop;
  logic             throttle;

  logic [DIV_W-1:0] cur_div_d;
  logic [DIV_W-1:0] cur_div_q;
  logic [ CntW-1:0] cnt_d;
  logic [ CntW-1:0] cnt_q;
  logic [ CntW-1:0] last_d;
  logic [ CntW-1:0] last_q;
  logic [ CntW-1:0] fall_d;
  logic [ CntW-1:0] fall_q;
  logic             bypass_d;
  logic             bypass_q;
  logic             div_d;
  logic             div_q;
  logic             run_d;
  logic             run_q;
  logic             gated_q;
  logic             rst_safe_q;
  logic             gate_en_q;
  logic             phase_q;

  logic             reload;
  logic             fall;
  logic             rise_next;
  logic             swallow;

  logic             bypass_clk;
  logic             div_clk;

  // DIVIDER VALUE
  shp_sync_2ff #(
    .Width     (DIV_W),
    .ResetValue(DIV_W'(1))
  ) u_div_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (div_i),
    .q_o   (div_sync)
  );

  // A value is taken only after TakeSamples equal samples. The slice reads the synchronizer back
  // on sys_clk and cannot tell an old value from the same value written again, so a target that
  // moves away and back must not be taken after the slice has read the old value as settled.
  // Seven samples cover that read-back while the undivided clock runs at most 4/3 of sys_clk.
  assign div_equal = div_sync == div_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_prev_q <= DIV_W'(1);
      stable_q   <= StableW'(StableMax);
      take_q     <= 1'b0;
    end else begin
      div_prev_q <= div_sync;
      take_q     <= div_take;
      if (!div_equal) begin
        stable_q <= '0;
      end else if (stable_q != StableW'(StableMax)) begin
        stable_q <= stable_q + StableW'(1);
      end
    end
  end

  // The take is registered, one cycle after the last equal sample, and the value comes from the
  // sample register, to keep the synchronizer off the half-cycle path to the gate enable
  assign div_take = div_equal && (stable_q == StableW'(StableMax)) && (div_sync != '0)
                  && (div_sync <= DIV_W'(64));
  assign next_div = take_q ? div_prev_q : cur_div_q;

  // STOP AND THROTTLE
  if (Gateable) begin : g_stop
    logic [2:0] dom_sync;

    shp_sync_2ff #(
      .Width     (3),
      .ResetValue(3'b101)
    ) u_dom_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({stop_req_i, stop_arm_i, qacceptn_i}),
      .q_o   (dom_sync)
    );

    assign stop = dom_sync[2] | (dom_sync[1] & ~dom_sync[0]);
  end else begin : g_no_stop
    logic unused_dom;

    assign unused_dom = stop_req_i ^ stop_arm_i ^ qacceptn_i;
    assign stop       = 1'b0;
  end

  if (Throttled) begin : g_throttle
    shp_sync_2ff u_throttle_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (throttle_i),
      .q_o   (throttle)
    );
  end else begin : g_no_throttle
    logic unused_throttle;

    assign unused_throttle = throttle_i;
    assign throttle        = 1'b0;
  end

  // PERIOD POINTS
  assign reload    = bypass_q || (cnt_q == last_q);
  assign fall      = !bypass_q && (cnt_q == fall_q) && (cnt_q != last_q);
  assign rise_next = run_q && !stop && (bypass_q || (reload && next_div != DIV_W'(1)));

  // COUNTER
  always_comb begin
    cur_div_d = cur_div_q;
    cnt_d     = cnt_q;
    last_d    = last_q;
    fall_d    = fall_q;
    bypass_d  = bypass_q;
    div_d     = div_q;
    run_d     = run_q;

    if (stop) begin
      // End the divided period early, after at least one undivided period high, and park the
      // counter on its reload point. A stopped divider takes a new value at once.
      cur_div_d = next_div;
      last_d    = CntW'(next_div - 1);
      fall_d    = CntW'(next_div[DIV_W-1:1] - 1'b1);
      cnt_d     = CntW'(next_div - 1);
      bypass_d  = 1'b0;
      div_d     = 1'b0;
      run_d     = 1'b0;
    end else if (!run_q) begin
      // Restart: the period starts on the next edge.
      run_d = 1'b1;
    end else if (reload) begin
      cur_div_d = next_div;
      last_d    = CntW'(next_div - 1);
      fall_d    = CntW'(next_div[DIV_W-1:1] - 1'b1);
      if (next_div == DIV_W'(1)) begin
        bypass_d = 1'b1;
        div_d    = 1'b0;
        cnt_d    = '0;
      end else if (bypass_q) begin
        // Leave the bypass with one idle cycle so that its last pulse is whole.
        bypass_d = 1'b0;
        div_d    = 1'b0;
        cnt_d    = CntW'(next_div - 1);
      end else begin
        div_d = 1'b1;
        cnt_d = '0;
      end
    end else begin
      cnt_d = cnt_q + CntW'(1);
      if (fall) begin
        div_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_div_q <= DIV_W'(1);
      cnt_q     <= '0;
      last_q    <= '0;
      fall_q    <= '0;
      bypass_q  <= !Gateable;
      div_q     <= 1'b0;
      run_q     <= !Gateable;
    end else begin
      cur_div_q <= cur_div_d;
      cnt_q     <= cnt_d;
      last_q    <= last_d;
      fall_q    <= fall_d;
      bypass_q  <= bypass_d;
      div_q     <= div_d;
      run_q     <= run_d;
    end
  end

  // FLAGS
  // The slice reads gated from the edge after which no rising edge passes the gate, and running
  // from the edge that starts the first period. rst_safe is 0 in every cycle that may end with a
  // divided rising edge. It ignores a stop or a change to divide 1 still in the synchronizers,
  // which only cancel that edge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gated_q    <= Gateable;
      rst_safe_q <= 1'b1;
    end else begin
      gated_q    <= !run_d;
      rst_safe_q <= !(run_d && !bypass_d && (cnt_d == last_d));
    end
  end

  // The synchronized value is read back too, because a value that reached it just before the
  // undivided clock paused is taken once the clock resumes, even if the target has moved on.
  assign div_o      = cur_div_q;
  assign div_seen_o = div_sync;
  assign gated_o    = gated_q;
  assign rst_safe_o = rst_safe_q;

  // GATE ENABLE
  // The enable is a falling-edge flop, half an undivided period away from every divided edge, so
  // the gate latch never sees it move near a divided edge. It is set for each rising edge in the
  // cycle before it, from the stop and throttle seen in that cycle, so the first pulse after a
  // stop or throttle is already removed. A stop leaves the pattern on a passed pulse, so the first
  // pulse after a restart always passes, also under the throttle.
  assign swallow = throttle && !phase_q;

  always_ff @(negedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_en_q <= !Gateable;
      phase_q   <= 1'b0;
    end else if (stop) begin
      gate_en_q <= 1'b0;
      phase_q   <= 1'b1;
    end else if (rise_next) begin
      gate_en_q <= !swallow;
      phase_q   <= swallow;
    end
  end

  // OUTPUT
  shp_clk_gate u_bypass_gate (
    .clk_i    (clk_i),
    .en_i     (bypass_q),
    .test_en_i(1'b0),
    .clk_o    (bypass_clk)
  );

  shp_clk_or #(
    .Width(2)
  ) u_div_or (
    .clk_i({bypass_clk, div_q}),
    .clk_o(div_clk)
  );

  shp_clk_gate u_gate (
    .clk_i    (div_clk),
    .en_i     (gate_en_q),
    .test_en_i(1'b0),
    .clk_o    (clk_o)
  );

  // ASSERTIONS
  `SHP_ASSERT(TakesOnlyStable_A, $changed(cur_div_q) |-> $past(div_sync, TakeSamples) == cur_div_q,
              clk_i, rst_ni)
  `SHP_ASSERT(BypassNotWithDivided_A, !(bypass_q && div_q), clk_i, rst_ni)
  `SHP_ASSERT(CountInPeriod_A, bypass_q || (cnt_q <= last_q), clk_i, rst_ni)
  `SHP_ASSERT(GateClosedWhenStopped_A, !run_q |-> !gate_en_q, clk_i, rst_ni)
  `SHP_ASSERT(RunningInRange_A, (cur_div_q != '0) && (cur_div_q <= DIV_W'(64)), clk_i, rst_ni)
  `SHP_ASSERT(AlwaysOnNeverGated_A, Gateable || gate_en_q, clk_i, rst_ni)
  `SHP_ASSERT(GatedMeansClosed_A, gated_q |-> !gate_en_q, clk_i, rst_ni)
  `SHP_ASSERT(NoRiseWhenSafe_A, rst_safe_q |=> !$rose(div_q), clk_i, rst_ni)
  `SHP_ASSERT(SafeAtDivideOne_A, bypass_q |-> rst_safe_q, clk_i, rst_ni)
  `SHP_ASSERT_NEG(StopCloses_A, stop |=> !gate_en_q, clk_i, rst_ni)
  `SHP_ASSERT_NEG(OpenWhenFree_A, rise_next && !throttle |=> gate_en_q, clk_i, rst_ni)
  `SHP_ASSERT_NEG(ThrottleAlternates_A, rise_next && throttle |=> phase_q != $past(phase_q),
                  clk_i, rst_ni)

endmodule
