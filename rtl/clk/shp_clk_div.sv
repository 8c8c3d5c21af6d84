// Slice divider 1..64 with the stop, run, throttle, droop and cap gate, all on the undivided clock.
`include "shp_assert.svh"

module shp_clk_div
  import shp_pkg::*;
#(
  parameter bit Gateable  = 1'b1,
  parameter bit Throttled = 1'b0
) (
  input  logic                    clk_i,         // undivided
  input  logic                    rst_ni,        // aon reset released in clk_i
  input  logic [       DIV_W-1:0] div_i,         // sequencer clock, 1..64, held until echoed
  input  logic                    div_tag_i,     // sequencer clock, flips with each new value
  output logic [       DIV_W-1:0] div_o,         // running value
  output logic                    div_tag_o,     // tag taken with the running value
  input  logic                    stop_req_i,    // sys_clk
  input  logic                    stop_arm_i,    // sys_clk
  input  logic                    qacceptn_i,    // device
  input  logic                    throttle_i,    // sys_clk
  input  logic                    droop_i,       // asynchronous
  input  logic                    droop_en_i,    // sys_clk, static
  input  logic [DROOP_HOLD_W-1:0] droop_hold_i,  // sys_clk, static
  input  logic [DROOP_STEP_W-1:0] droop_step_i,  // sys_clk, static
  input  logic [PCAP_LEVEL_W-1:0] cap_level_i,   // sys_clk, quasi-static
  input  logic                    hush_i,        // sequencer clock, no removal once acknowledged
  output logic                    hush_ack_o,
  output logic                    stretch_o,     // a droop level deeper than the cap runs
  output logic                    gated_o,
  output logic                    rst_safe_o,    // the next undivided edge raises no divided edge
  output logic                    clk_o
);

  localparam int unsigned CntW = DIV_W - 1;

  logic [DIV_W-1:0] div_sync;
  logic             tag_sync;
  logic [DIV_W-1:0] div_prev_q;
  logic             tag_prev_q;
  logic             div_take;
  logic             take_q;
  logic [DIV_W-1:0] next_div;
  logic             next_tag;

  logic             stop;
  logic             throttle;
  logic             droop_seen;

  logic [DROOP_LEVEL_W-1:0] stretch_level;

  logic [DIV_W-1:0] cur_div_d;
  logic [DIV_W-1:0] cur_div_q;
  logic             cur_tag_d;
  logic             cur_tag_q;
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

  logic             reload;
  logic             fall;
  logic             rise_next;
  logic             swallow;

  logic             bypass_clk;
  logic             div_clk;

  // DIVIDER VALUE
  shp_sync_2ff #(
    .Width     (DIV_W + 1),
    .ResetValue({DIV_W'(1), 1'b0})
  ) u_div_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   ({div_i, div_tag_i}),
    .q_o   ({div_sync, tag_sync})
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_prev_q <= DIV_W'(1);
      tag_prev_q <= 1'b0;
      take_q     <= 1'b0;
    end else begin
      div_prev_q <= div_sync;
      tag_prev_q <= tag_sync;
      take_q     <= div_take;
    end
  end

  // The sequencer holds a value with its tag until the tag comes back, so two equal samples are
  // enough to pass over a sample that caught the bus half old and half new. The take is
  // registered and the value comes from the sample register, to keep the synchronizer off the
  // half-cycle path to the gate enable.
  assign div_take = (div_sync == div_prev_q) && (tag_sync == tag_prev_q) && (div_sync != '0)
                  && (div_sync <= DIV_W'(64));
  assign next_div = take_q ? div_prev_q : cur_div_q;
  assign next_tag = take_q ? tag_prev_q : cur_tag_q;

  // STOP, THROTTLE, DROOP AND CAP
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

    shp_clk_stretch u_stretch (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .droop_i   (droop_i),
      .en_i      (droop_en_i),
      .hold_i    (droop_hold_i),
      .step_i    (droop_step_i),
      .cap_i     (cap_level_i),
      .hush_i    (hush_i),
      .hush_ack_o(hush_ack_o),
      .throttle_i(throttle),
      .stop_i    (stop),
      .decide_i  (rise_next),
      .remove_o  (swallow),
      .droop_o   (droop_seen),
      .level_o   (stretch_level),
      .stretch_o (stretch_o)
    );
  end else begin : g_no_throttle
    logic unused_throttle;

    assign unused_throttle = ^{throttle_i, droop_i, droop_en_i, droop_hold_i, droop_step_i,
                               cap_level_i, hush_i};
    assign throttle        = 1'b0;
    assign droop_seen      = 1'b0;
    assign stretch_level   = '0;
    assign swallow         = 1'b0;
    assign hush_ack_o      = 1'b0;
    assign stretch_o       = 1'b0;
  end

  // PERIOD POINTS
  assign reload    = bypass_q || (cnt_q == last_q);
  assign fall      = !bypass_q && (cnt_q == fall_q) && (cnt_q != last_q);
  assign rise_next = run_q && !stop && (bypass_q || (reload && next_div != DIV_W'(1)));

  // COUNTER
  always_comb begin
    cur_div_d = cur_div_q;
    cur_tag_d = cur_tag_q;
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
      cur_tag_d = next_tag;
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
      cur_tag_d = next_tag;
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
      cur_tag_q <= 1'b0;
      cnt_q     <= '0;
      last_q    <= '0;
      fall_q    <= '0;
      bypass_q  <= !Gateable;
      div_q     <= 1'b0;
      run_q     <= !Gateable;
    end else begin
      cur_div_q <= cur_div_d;
      cur_tag_q <= cur_tag_d;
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

  // The value and its tag change together on the edge that starts the new value's first period.
  assign div_o      = cur_div_q;
  assign div_tag_o  = cur_tag_q;
  assign gated_o    = gated_q;
  assign rst_safe_o = rst_safe_q;

  // GATE ENABLE
  // The enable is a falling-edge flop, half an undivided period away from every divided edge, so
  // the gate latch never sees it move near a divided edge. It is set for each rising edge in the
  // cycle before it, from the stop and the removal decided in that cycle, so the first pulse
  // after a throttle or a caught droop is already removed. The pattern that decides removals
  // runs on the rising edge and restarts with a pass after a stop, so the first pulse after a
  // restart always passes.
  always_ff @(negedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_en_q <= !Gateable;
    end else if (stop) begin
      gate_en_q <= 1'b0;
    end else if (rise_next) begin
      gate_en_q <= !swallow;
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
    .clk_i ({bypass_clk, div_q}),
    .rst_ni({rst_ni, rst_ni}),
    .clk_o (div_clk)
  );

  shp_clk_gate u_gate (
    .clk_i    (div_clk),
    .en_i     (gate_en_q),
    .test_en_i(1'b0),
    .clk_o    (clk_o)
  );

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT_DOMAIN_NEG(clk_i, rst_ni)
  `SHP_ASSERT(TakesOnlyStable_A, $changed({cur_div_q, cur_tag_q}) |-> $past(
              {div_sync, tag_sync}, 2) == {cur_div_q, cur_tag_q} && $past(
              {div_sync, tag_sync}, 3) == {cur_div_q, cur_tag_q}, clk_i, rst_ni)
  `SHP_ASSERT(TakesAtPeriodEnd_A, $changed({cur_div_q, cur_tag_q}) |-> $past(stop) || $past(
              run_q && reload), clk_i, rst_ni)
  `SHP_ASSERT(BypassNotWithDivided_A, !(bypass_q && div_q), clk_i, rst_ni)
  `SHP_ASSERT(CountInPeriod_A, bypass_q || (cnt_q <= last_q), clk_i, rst_ni)
  `SHP_ASSERT(GateClosedWhenStopped_A, !run_q |-> !gate_en_q, clk_i, rst_ni)
  `SHP_ASSERT(RunningInRange_A, (cur_div_q != '0) && (cur_div_q <= DIV_W'(64)), clk_i, rst_ni)
  `SHP_ASSERT(AlwaysOnNeverGated_A, Gateable || gate_en_q, clk_i, rst_ni)
  `SHP_ASSERT(GatedMeansClosed_A, gated_q |-> !gate_en_q, clk_i, rst_ni)
  `SHP_ASSERT(NoRiseWhenSafe_A, rst_safe_q |=> !$rose(div_q), clk_i, rst_ni)
  `SHP_ASSERT(SafeAtDivideOne_A, bypass_q |-> rst_safe_q, clk_i, rst_ni)
  `SHP_ASSERT(DecideWhileLow_A, rise_next |-> !div_q, clk_i, rst_ni)
  `SHP_ASSERT(NoRemovalUnthrottled_A, Throttled || !swallow, clk_i, rst_ni)
  `SHP_ASSERT(NoStretchUnthrottled_A, Throttled || !(throttle || droop_seen
              || stretch_level != '0 || stretch_o || hush_ack_o), clk_i, rst_ni)
  `SHP_ASSERT(RemoveWhenStretched_A, rise_next && swallow |-> throttle || droop_seen
              || stretch_level != '0, clk_i, rst_ni)
  `SHP_ASSERT_NEG(StopCloses_A, stop |=> !gate_en_q, clk_i, rst_ni)
  `SHP_ASSERT_NEG(OpenWhenFree_A, rise_next && !swallow |=> gate_en_q, clk_i, rst_ni)
  `SHP_ASSERT_NEG(RemoveCloses_A, rise_next && swallow |=> !gate_en_q, clk_i, rst_ni)

endmodule
