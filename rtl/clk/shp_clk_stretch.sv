// Droop stretch state of a COMPUTE slice divider: caught droop, release levels and edge pattern.
`include "shp_assert.svh"

module shp_clk_stretch
  import shp_pkg::*;
(
  input  logic                     clk_i,       // undivided
  input  logic                     rst_ni,      // aon reset released in clk_i
  input  logic                     droop_i,     // asynchronous
  input  logic                     en_i,        // sys_clk, static
  input  logic [ DROOP_HOLD_W-1:0] hold_i,      // sys_clk, static
  input  logic [ DROOP_STEP_W-1:0] step_i,      // sys_clk, static
  input  logic [ PCAP_LEVEL_W-1:0] cap_i,       // sys_clk, quasi-static
  input  logic                     hush_i,      // sequencer clock
  output logic                     hush_ack_o,
  input  logic                     throttle_i,  // synchronized
  input  logic                     stop_i,
  input  logic                     decide_i,    // a divided rising edge is decided now
  output logic                     remove_o,    // that edge is removed
  output logic                     droop_o,     // caught droop, synchronized
  output logic [DROOP_LEVEL_W-1:0] level_o,     // deeper of the release and cap levels
  output logic                     stretch_o     // release level deeper than the cap level
);

  localparam int unsigned CfgW = 1 + DROOP_HOLD_W + DROOP_STEP_W;
  localparam int unsigned PassW = DROOP_LEVEL_W;

  localparam logic [CfgW-1:0] CfgReset = {1'b0, DROOP_HOLD_RESET, DROOP_STEP_RESET};
  localparam logic [DROOP_LEVEL_W-1:0] Deepest = '1;
  localparam logic [PassW-1:0] PassMax = '1;
  localparam logic [DROOP_LEVEL_W:0] RemoveAt = 1 << DROOP_LEVEL_W;  // passes plus level

  // CONFIGURATION
  logic [        CfgW-1:0] cfg_sync;
  logic [        CfgW-1:0] cfg_prev_q;
  logic [        CfgW-1:0] cfg_d;
  logic [        CfgW-1:0] cfg_q;
  logic                    en_d;
  logic                    en_q;
  logic [DROOP_HOLD_W-1:0] hold_q;
  logic [DROOP_STEP_W-1:0] step_q;
  logic [DROOP_STEP_W-1:0] step_len;

  shp_sync_2ff #(
    .Width     (CfgW),
    .ResetValue(CfgReset)
  ) u_cfg_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   ({en_i, hold_i, step_i}),
    .q_o   (cfg_sync)
  );

  // The register block holds the setting, so two equal samples pass over a sample that caught
  // the bus half old and half new.
  assign cfg_d = (cfg_sync == cfg_prev_q) ? cfg_sync : cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_prev_q <= CfgReset;
      cfg_q      <= CfgReset;
    end else begin
      cfg_prev_q <= cfg_sync;
      cfg_q      <= cfg_d;
    end
  end

  assign en_d                   = cfg_d[CfgW-1];
  assign {en_q, hold_q, step_q} = cfg_q;

  // A STEP below the register block's minimum acts as the minimum, so every level removes.
  assign step_len = (step_q < DROOP_STEP_MIN) ? DROOP_STEP_MIN : step_q;

  // CAP LEVEL
  // The power-capping unit holds a level for a microsecond at least, so two equal samples pass
  // over a sample that caught it half old and half new. The take reaches the armed flags in the
  // cycle it is made, so the fourth undivided edge after the first stage takes a new level is
  // the first divided edge decided under it.
  logic [PCAP_LEVEL_W-1:0] cap_sync;
  logic [PCAP_LEVEL_W-1:0] cap_prev_q;
  logic [PCAP_LEVEL_W-1:0] cap_d;
  logic [PCAP_LEVEL_W-1:0] cap_q;

  shp_sync_2ff #(
    .Width(PCAP_LEVEL_W)
  ) u_cap_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (cap_i),
    .q_o   (cap_sync)
  );

  assign cap_d = (cap_sync == cap_prev_q) ? cap_sync : cap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_prev_q <= '0;
      cap_q      <= '0;
    end else begin
      cap_prev_q <= cap_sync;
      cap_q      <= cap_d;
    end
  end

  // CAUGHT DROOP
  logic droop;
  logic attack;

  shp_pulse_catch u_catch (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .req_i (droop_i),
    .seen_o(droop)
  );

  assign attack = droop && en_q;

  // SWITCH HUSH
  // The acknowledge rises with the first pattern state that arms no removal, so the sequencer
  // starts the switch only once no edge can be removed.
  logic hush;
  logic quiet_d;
  logic quiet_q;
  logic ack_q;

  shp_sync_2ff u_hush_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (hush_i),
    .q_o   (hush)
  );

  assign quiet_d = hush || (quiet_q && !decide_i && !stop_i);

  // RELEASE LEVEL
  // count_q is the number of divided edges still to run at level_q. Only a HOLD of 0 leaves a
  // count of 0, and then the next edge already runs one level lighter. The release ends at the
  // cap level: once level_q is no deeper than the cap it drops to 0 and the cap alone sets the
  // pattern, so a later, lighter cap never brings a droop level back.
  logic [DROOP_LEVEL_W-1:0] level_d;
  logic [DROOP_LEVEL_W-1:0] level_q;
  logic [ DROOP_STEP_W-1:0] count_d;
  logic [ DROOP_STEP_W-1:0] count_q;
  logic [DROOP_LEVEL_W-1:0] release_arm;
  logic [DROOP_LEVEL_W-1:0] arm_level_d;

  always_comb begin
    level_d = level_q;
    count_d = count_q;
    if (attack) begin
      level_d = Deepest;
      count_d = DROOP_STEP_W'(hold_q);
    end else if (level_q <= DROOP_LEVEL_W'(cap_d)) begin
      level_d = '0;
    end else if (level_q != '0 && count_q == '0) begin
      level_d = level_q - 1'b1;
      count_d = decide_i ? step_len - 1'b1 : step_len;
    end else if (level_q != '0 && decide_i) begin
      if (count_q == DROOP_STEP_W'(1)) begin
        level_d = level_q - 1'b1;
        count_d = step_len;
      end else begin
        count_d = count_q - 1'b1;
      end
    end
  end

  assign release_arm = (level_d != '0 && count_d == '0) ? level_d - 1'b1 : level_d;
  assign arm_level_d = (release_arm > DROOP_LEVEL_W'(cap_d)) ? release_arm
                     : DROOP_LEVEL_W'(cap_d);

  // EDGE PATTERN
  // pass_q counts the edges passed since the last removal. Level k removes an edge once 8 - k
  // have passed, so the deepest level removes every other one. A stop and a switch both restart
  // the pattern with a pass.
  logic [      PassW-1:0] pass_d;
  logic [      PassW-1:0] pass_q;
  logic [DROOP_LEVEL_W:0] due;
  logic                   throttle_armed_q;
  logic                   droop_armed_q;
  logic                   level_armed_q;

  always_comb begin
    pass_d = pass_q;
    if (stop_i) begin
      pass_d = '0;
    end else if (decide_i) begin
      if (remove_o) begin
        pass_d = '0;
      end else if (quiet_q) begin
        pass_d = PassW'(1);
      end else if (pass_q != PassMax) begin
        pass_d = pass_q + 1'b1;
      end
    end
  end

  assign due = {1'b0, pass_d} + {1'b0, arm_level_d};

  // REMOVAL
  // Every term is a register, one of them the caught droop's synchronizer, so the deepest level
  // acts from the first cycle the droop is seen and the path to the falling-edge gate enable is
  // one gate deep.
  assign remove_o = (throttle_i && throttle_armed_q) || (droop && droop_armed_q) || level_armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q          <= 1'b0;
      ack_q            <= 1'b0;
      level_q          <= '0;
      count_q          <= '0;
      pass_q           <= PassW'(1);
      throttle_armed_q <= 1'b1;
      droop_armed_q    <= 1'b0;
      level_armed_q    <= 1'b0;
    end else begin
      quiet_q          <= quiet_d;
      ack_q            <= hush;
      level_q          <= level_d;
      count_q          <= count_d;
      pass_q           <= pass_d;
      throttle_armed_q <= !quiet_d && pass_d != '0;
      droop_armed_q    <= !quiet_d && pass_d != '0 && en_d;
      level_armed_q    <= !quiet_d && arm_level_d != '0 && due >= RemoveAt;
    end
  end

  // OUTPUTS
  logic stretch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stretch_q <= 1'b0;
    end else begin
      stretch_q <= level_d > DROOP_LEVEL_W'(cap_d);
    end
  end

  assign hush_ack_o = ack_q;
  assign droop_o    = droop;
  assign level_o    = (level_q > DROOP_LEVEL_W'(cap_q)) ? level_q : DROOP_LEVEL_W'(cap_q);
  assign stretch_o  = stretch_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Own record of the decided edges: whether the last one was removed, whether none has been
  // decided since a stop, the passes since the last removal, the edges decided at the present
  // level and the length that level was entered with.
  logic                     removed_q;
  logic                     restarted_q;
  logic [        PassW-1:0] passes_q;
  logic [ DROOP_STEP_W-1:0] run_q;
  logic [ DROOP_STEP_W-1:0] len_q;
  logic [DROOP_LEVEL_W-1:0] release_level;
  logic [DROOP_LEVEL_W-1:0] arm_level;

  assign release_level = (level_q != '0 && count_q == '0) ? level_q - 1'b1 : level_q;
  assign arm_level     = (release_level > DROOP_LEVEL_W'(cap_q)) ? release_level
                       : DROOP_LEVEL_W'(cap_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      removed_q   <= 1'b0;
      restarted_q <= 1'b0;
      passes_q    <= PassW'(1);
    end else if (stop_i) begin
      removed_q   <= 1'b0;
      restarted_q <= 1'b1;
      passes_q    <= '0;
    end else if (decide_i) begin
      removed_q   <= remove_o;
      restarted_q <= 1'b0;
      if (remove_o) begin
        passes_q <= '0;
      end else if (quiet_q) begin
        passes_q <= PassW'(1);
      end else if (passes_q != PassMax) begin
        passes_q <= passes_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
      len_q <= '0;
    end else if (level_d != level_q || attack) begin
      run_q <= '0;
      len_q <= count_d;
    end else if (decide_i && run_q != '1) begin
      run_q <= run_q + 1'b1;
    end
  end
`endif

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)

  // EDGE PATTERN
  `SHP_ASSERT(NoTwoRemoved_A, decide_i && remove_o |-> !removed_q, clk_i, rst_ni)
  `SHP_ASSERT(FirstAfterStopPasses_A, decide_i && restarted_q |-> !remove_o, clk_i, rst_ni)
  `SHP_ASSERT(NoRemovalInSwitch_A, decide_i && quiet_q |-> !remove_o, clk_i, rst_ni)
  `SHP_ASSERT(RemoveOnlyStretched_A, decide_i && remove_o |-> throttle_i || attack
              || arm_level != '0, clk_i, rst_ni)
  `SHP_ASSERT(DeepestRemoves_A, decide_i && (throttle_i || attack) && !quiet_q && !removed_q
              && !restarted_q |-> remove_o, clk_i, rst_ni)
  `SHP_ASSERT(ThrottleAlternates_A, decide_i && throttle_i && !quiet_q && !restarted_q
              |-> remove_o != removed_q, clk_i, rst_ni)
  `SHP_ASSERT(LevelNotEarly_A, decide_i && remove_o && !throttle_i && !attack
              |-> {1'b0, passes_q} + {1'b0, arm_level} >= RemoveAt, clk_i, rst_ni)
  `SHP_ASSERT(LevelNotLate_A, decide_i && arm_level != '0 && !quiet_q && !restarted_q
              && {1'b0, passes_q} + {1'b0, arm_level} >= RemoveAt |-> remove_o, clk_i, rst_ni)
  `SHP_ASSERT(AckMeansQuiet_A, ack_q |-> quiet_q, clk_i, rst_ni)
  `SHP_ASSERT(CapNotLighter_A, decide_i && cap_q != '0 && !quiet_q && !restarted_q
              && {1'b0, passes_q} + {1'b0, DROOP_LEVEL_W'(cap_q)} >= RemoveAt |-> remove_o,
              clk_i, rst_ni)

  // RELEASE LEVEL
  `SHP_ASSERT(AttackDeepest_A, attack |=> level_q == Deepest, clk_i, rst_ni)
  `SHP_ASSERT(DeeperOnlyByAttack_A, level_q > $past(level_q) |-> $past(attack), clk_i, rst_ni)
  `SHP_ASSERT(LighterByOne_A, level_q < $past(level_q) |-> level_q == $past(level_q) - 1'b1
              || (level_q == '0 && $past(level_q) <= DROOP_LEVEL_W'(cap_q)), clk_i, rst_ni)
  `SHP_ASSERT(LighterAfterStep_A, level_q < $past(level_q) && $past(level_q) > DROOP_LEVEL_W'(cap_q)
              |-> $past({1'b0, run_q} + decide_i) >= $past({1'b0, len_q}), clk_i, rst_ni)
  `SHP_ASSERT(StepAtLeastMinimum_A, step_len >= DROOP_STEP_MIN, clk_i, rst_ni)
  `SHP_ASSERT(StretchFlag_A, stretch_q == (level_q > DROOP_LEVEL_W'(cap_q)), clk_i, rst_ni)
  `SHP_ASSERT(CapTakesTwoSamples_A, $changed(cap_q) |-> $past(cap_sync) == cap_q
              && $past(cap_sync, 2) == cap_q, clk_i, rst_ni)

endmodule
