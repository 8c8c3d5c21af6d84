// Formal harness of one two-source COMPUTE slice whose source clocks may stop and resume.
module shp_clk_pulse_fv
  import shp_pkg::*;
#(
  parameter int unsigned HalfA      = 2,  // shortest level of source 0 (RO leg), in steps
  parameter int unsigned HalfB      = 3,  // shortest level of source 1 (REF leg), in steps
  parameter int unsigned HalfS      = 1,  // shortest level of the sequencer clock, in steps
  parameter int unsigned ResetSteps = 2,
  parameter int unsigned WaitW      = 2   // the hold waits 3 sequencer cycles for an acknowledge
) (
  input logic       gclk,      // only clocks the monitor, which is moved onto the global clock
  input logic       clk_a,
  input logic       clk_b,
  input logic       clk_s,
  input logic       tgt_sel,
  input logic [1:0] div_sel,
  input logic       tag_sel,
  input logic [1:0] fail_sel,
  input logic       stop_req,
  input logic       throttle,
  input logic       droop,     // asynchronous, free at every step
  input logic       urgent,
  input logic       en_sel,
  input logic [1:0] hold_sel,
  input logic [1:0] step_sel,
  input logic [2:0] cap_sel
);

  localparam int unsigned NumSrc = 2;
  localparam int unsigned MinHalf = (HalfA < HalfB) ? HalfA : HalfB;
  localparam int unsigned CntW = 2;  // ages saturate at 3, enough for the longest half period

  // STEP COUNTER, RESET AND LEVEL AGES
  // Signal order: clk_a, clk_b, clk_s, mux_clk, out_clk. An age is the number of steps the
  // previous level had lasted when the signal last changed, counted up to now.
  logic                 rst_n;
  logic                 mux_clk;
  logic                 out_clk;
  logic [4:0]           last;
  logic [4:0][CntW-1:0] age;

  shp_clk_fv_monitor #(
    .Width     (CntW),
    .ResetSteps(ResetSteps),
    .NumSig    (5)
  ) u_monitor (
    .gclk_i(gclk),
    .sig_i ({out_clk, mux_clk, clk_s, clk_b, clk_a}),
    .rst_no(rst_n),
    .last_o(last),
    .age_o (age)
  );

  // ASSUMPTIONS
  // A source holds each level for at least its half period and may stay at a level for ever,
  // which is a stop, and resume later. The sources are low while the reset is asserted.
  always_comb begin
    assume (clk_a == last[0] || age[0] >= CntW'(HalfA));
    assume (clk_b == last[1] || age[1] >= CntW'(HalfB));
    assume (clk_s == last[2] || age[2] >= CntW'(HalfS));
    assume (rst_n || (!clk_a && !clk_b));
  end

  // SEQUENCER SIDE
  logic              sys_rst_n;
  logic [NumSrc-1:0] tgt_q;
  logic [ DIV_W-1:0] div_q;
  logic              tag_q;
  logic [NumSrc-1:0] fail_q;
  logic              urgent_q;
  logic              en_q;
  logic [       7:0] hold_q;
  logic [       7:0] step_q;
  logic [       2:0] cap_q;

  shp_rst_sync u_sys_rst (
    .clk_i (clk_s),
    .rst_ni(rst_n),
    .rst_no(sys_rst_n)
  );

  always_ff @(posedge clk_s or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      tgt_q    <= 2'b01;
      div_q    <= DIV_W'(1);
      tag_q    <= 1'b0;
      fail_q   <= '0;
      urgent_q <= 1'b0;
      en_q     <= 1'b0;
      hold_q   <= DROOP_HOLD_RESET;
      step_q   <= DROOP_STEP_RESET;
      cap_q    <= '0;
    end else begin
      tgt_q    <= tgt_sel ? 2'b10 : 2'b01;
      div_q    <= (div_sel == 2'd0) ? DIV_W'(1) : DIV_W'(div_sel);
      tag_q    <= tag_sel;
      fail_q   <= fail_sel;
      urgent_q <= urgent;
      en_q     <= en_sel;
      hold_q   <= {6'd0, hold_sel};
      step_q   <= {6'd2, step_sel};
      cap_q    <= cap_sel;
    end
  end

  // SLICE
  logic [NumSrc-1:0] src_clk;
  logic [NumSrc-1:0] src_rst_n;
  logic [NumSrc-1:0] up_raw;
  logic [NumSrc-1:0] on_raw;
  logic [NumSrc-1:0] up_sync;
  logic [NumSrc-1:0] on_sync;
  logic [NumSrc-1:0] req;
  logic [NumSrc-1:0] clear;
  logic [NumSrc-1:0] kill;
  logic              ref_start;
  logic              ro_start;
  logic [       2:0] ref_timer;
  logic [       2:0] ro_timer;
  logic [       2:0] ref_timer_sync;
  logic [       2:0] ro_timer_sync;
  logic              busy;

  assign src_clk = {clk_b, clk_a};

  for (genvar s = 0; s < NumSrc; s++) begin : g_src_rst
    shp_rst_sync u_rst (
      .clk_i (src_clk[s]),
      .rst_ni(rst_n),
      .rst_no(src_rst_n[s])
    );
  end

  shp_sync_2ff #(
    .Width(2 * NumSrc + 6)
  ) u_sync (
    .clk_i (clk_s),
    .rst_ni(sys_rst_n),
    .d_i   ({up_raw, on_raw, ro_timer, ref_timer}),
    .q_o   ({up_sync, on_sync, ro_timer_sync, ref_timer_sync})
  );

  shp_clk_timer #(
    .First (1),
    .Second(2)
  ) u_ref_timer (
    .clk_i    (clk_b),
    .rst_ni   (src_rst_n[1]),
    .start_i  (ref_start),
    .running_o(ref_timer[0]),
    .first_o  (ref_timer[1]),
    .second_o (ref_timer[2])
  );

  shp_clk_timer #(
    .First (1),
    .Second(2)
  ) u_ro_timer (
    .clk_i    (clk_a),
    .rst_ni   (src_rst_n[0]),
    .start_i  (ro_start),
    .running_o(ro_timer[0]),
    .first_o  (ro_timer[1]),
    .second_o (ro_timer[2])
  );

  logic [NumSrc-1:0] hold_tgt;
  logic              hush;
  logic              hush_ack;
  logic              hold_busy;

  shp_clk_switch_hold #(
    .NumSrc (NumSrc),
    .BootIdx(0),
    .WaitW  (WaitW)
  ) u_hold (
    .clk_i   (clk_s),
    .rst_ni  (sys_rst_n),
    .tgt_i   (tgt_q),
    .urgent_i(urgent_q),
    .busy_i  (busy),
    .tgt_o   (hold_tgt),
    .hush_o  (hush),
    .ack_i   (hush_ack),
    .busy_o  (hold_busy)
  );

  shp_clk_switch_ctl #(
    .NumSrc (NumSrc),
    .RefIdx (1),
    .BootIdx(0)
  ) u_ctl (
    .clk_i      (clk_s),
    .rst_ni     (sys_rst_n),
    .tgt_i      (hold_tgt),
    .up_i       (up_sync),
    .on_i       (on_sync),
    .src_fail_i (fail_q),
    .ref_timer_i(ref_timer_sync),
    .ro_timer_i (ro_timer_sync),
    .ref_start_o(ref_start),
    .ro_start_o (ro_start),
    .req_o      (req),
    .clear_o    (clear),
    .kill_o     (kill),
    .busy_o     (busy)
  );

  shp_clk_glitchfree_mux #(
    .NumSrc(NumSrc)
  ) u_mux (
    .src_clk_i (src_clk),
    .src_rst_ni(src_rst_n),
    .req_i     (req),
    .clear_i   (clear),
    .kill_i    (kill),
    .up_o      (up_raw),
    .on_o      (on_raw),
    .clk_o     (mux_clk)
  );

  logic             mux_rst_n;
  logic [DIV_W-1:0] div_run;
  logic             tag_run;
  logic             gated;
  logic             stretch;

  shp_rst_sync u_mux_rst (
    .clk_i (mux_clk),
    .rst_ni(rst_n),
    .rst_no(mux_rst_n)
  );

  shp_clk_div #(
    .Gateable (1'b1),
    .Throttled(1'b1)
  ) u_div (
    .clk_i       (mux_clk),
    .rst_ni      (mux_rst_n),
    .div_i       (div_q),
    .div_tag_i   (tag_q),
    .div_o       (div_run),
    .div_tag_o   (tag_run),
    .stop_req_i  (stop_req),
    .stop_arm_i  (1'b0),
    .qacceptn_i  (1'b1),
    .throttle_i  (throttle),
    .droop_i     (droop),
    .droop_en_i  (en_q),
    .droop_hold_i(hold_q),
    .droop_step_i(step_q),
    .cap_level_i (cap_q),
    .hush_i      (hush),
    .hush_ack_o  (hush_ack),
    .stretch_o   (stretch),
    .gated_o     (gated),
    .rst_safe_o  (),
    .clk_o       (out_clk)
  );

  // EDGE RECORD
  // The harness keeps its own record of the divider's decisions on the undivided clock: whether
  // the last decided edge was removed, whether none was decided since a stop, the edges passed
  // since the last removal, the level before the last edge, and how many edges the present level
  // still has to run, counted down from the length it was entered with.
  logic             decide;
  logic             remove;
  logic             throttle_seen;
  logic             attack;
  logic             quiet;
  logic [      2:0] level;
  logic [      2:0] cap;
  logic [      2:0] release_level;
  logic [      2:0] arm_level;
  logic [      2:0] passes_q;
  logic             removed_q;
  logic             restarted_q;
  logic [      2:0] level_prev_q;
  logic             attack_prev_q;
  logic [      7:0] left_q;
  logic             early_q;  // the level changed with edges still to run

  assign decide        = u_div.rise_next;
  assign remove        = u_div.swallow;
  assign throttle_seen = u_div.throttle;
  assign attack        = u_div.g_throttle.u_stretch.attack;
  assign quiet         = u_div.g_throttle.u_stretch.quiet_q;
  assign level         = u_div.g_throttle.u_stretch.level_q;
  assign cap           = u_div.g_throttle.u_stretch.cap_q;
  assign release_level = (level != '0 && u_div.g_throttle.u_stretch.count_q == '0) ? level - 1'b1
                       : level;
  assign arm_level     = (release_level > cap) ? release_level : cap;

  always_ff @(posedge mux_clk or negedge mux_rst_n) begin
    if (!mux_rst_n) begin
      removed_q     <= 1'b0;
      restarted_q   <= 1'b0;
      passes_q      <= 3'd1;
      level_prev_q  <= '0;
      attack_prev_q <= 1'b0;
      left_q        <= '0;
      early_q       <= 1'b0;
    end else begin
      if (u_div.stop) begin
        removed_q   <= 1'b0;
        restarted_q <= 1'b1;
        passes_q    <= '0;
      end else if (decide) begin
        removed_q   <= remove;
        restarted_q <= 1'b0;
        if (remove) begin
          passes_q <= '0;
        end else if (quiet) begin
          passes_q <= 3'd1;
        end else if (passes_q != 3'd7) begin
          passes_q <= passes_q + 1'b1;
        end
      end
      level_prev_q  <= level;
      attack_prev_q <= attack;
      early_q       <= left_q > {7'd0, decide};
      if (u_div.g_throttle.u_stretch.level_d != level || attack) begin
        left_q <= u_div.g_throttle.u_stretch.count_d;
      end else if (decide && left_q != '0) begin
        left_q <= left_q - 1'b1;
      end
    end
  end

  // SWITCH RECORD
  // A switch opens a window when the sequencer starts it, and the window closes at the first
  // edge that passes once the switch has ended, that is with the new leg up and no other on. A
  // switch that starts without the hold's hush acknowledged (a failover target, or one passed
  // after the hold's timeout) is marked, because the hold then has not waited for the divider.
  logic sw_q;
  logic sw_ack_q;
  logic forced_q;
  logic armed;

  assign armed = u_div.g_throttle.u_stretch.throttle_armed_q
               || u_div.g_throttle.u_stretch.droop_armed_q
               || u_div.g_throttle.u_stretch.level_armed_q;

  always_ff @(posedge clk_s or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      sw_q     <= 1'b0;
      forced_q <= 1'b0;
    end else if (u_ctl.start_switch || u_ctl.abort) begin
      sw_q     <= !sw_q;
      forced_q <= !u_hold.hushed;
    end
  end

  always_ff @(posedge mux_clk or negedge mux_rst_n) begin
    if (!mux_rst_n) begin
      sw_ack_q <= 1'b0;
    end else if (decide && !remove && !u_ctl.switching_q) begin
      sw_ack_q <= sw_q;
    end
  end

  // PROPERTIES
`ifdef PULSE
  // No level of the mux output or of the divided and gated output is shorter than the shorter
  // half period of the two sources.
  always_comb begin
    if (rst_n) begin
      MuxPulseWidth_A : assert (mux_clk == last[3] || age[3] >= CntW'(MinHalf));
      OutPulseWidth_A : assert (out_clk == last[4] || age[4] >= CntW'(MinHalf));
    end
  end
`endif

`ifdef STRETCH
  // The divider's own rules for removed edges and release levels
  always_comb begin
    if (rst_n && mux_rst_n) begin
      NoTwoRemoved_A : assert (!(decide && remove && removed_q));
      FirstAfterStopPasses_A : assert (!(decide && remove && restarted_q));
      RemoveOnlyStretched_A :
      assert (!(decide && remove && !throttle_seen && !attack && arm_level == '0));
      DeepestRemoves_A :
      assert (!(decide && !remove && (throttle_seen || attack) && !quiet && !removed_q
                && !restarted_q));
      NoRemovalQuiet_A : assert (!(decide && remove && quiet));
      AttackDeepest_A : assert (!(attack_prev_q && level != 3'd7));
      // A release level steps down by one after its count, and ends at 0 once it is no deeper
      // than the cap level, which was taken in the cycle before
      LighterByOne_A :
      assert (!(level < level_prev_q && level != level_prev_q - 1'b1
                && !(level == '0 && level_prev_q <= cap)));
      LighterAfterStep_A : assert (!(level < level_prev_q && early_q && level_prev_q > cap));
      // The pattern never runs lighter than the cap level taken: an edge after 8 - k passes is
      // removed
      CapNotLighter_A :
      assert (!(decide && !remove && !quiet && !restarted_q && cap != '0
                && {1'b0, passes_q} + {1'b0, cap} >= 4'd8));
      PassesMatch_A : assert (passes_q == u_div.g_throttle.u_stretch.pass_q);
      // The record's count and the divider's agree while a level runs. This holds by itself and
      // lets the solver prove the one above.
      LeftMatchesCount_A :
      assert (!(level != '0 && left_q != u_div.g_throttle.u_stretch.count_q));
    end
  end
`endif

`ifdef SWITCH
  // No edge is removed from the start of a switch until an edge has passed on the new source
  always_comb begin
    if (rst_n && mux_rst_n) begin
      NoRemovalInSwitch_A : assert (!(decide && remove && sw_q != sw_ack_q && !forced_q));
      // The divider arms nothing for the whole window, except after a stop, which lets the next
      // edge pass anyway. It arms nothing while the hold reads its hush acknowledged, and it then
      // sees the hush all along the handshake, which holds as long as the switch runs. These hold
      // by themselves and let the solver prove the one above.
      QuietInSwitch_A : assert (!(sw_q != sw_ack_q && !forced_q && !quiet && !restarted_q));
      QuietWhenHushed_A : assert (!(u_hold.hushed && !quiet));
      HushSeenWhenHushed_A :
      assert (!(u_hold.hushed && !(u_div.g_throttle.u_stretch.u_hush_sync.meta_q
                                   && u_div.g_throttle.u_stretch.hush
                                   && u_div.g_throttle.u_stretch.ack_q
                                   && u_hold.u_ack_sync.meta_q)));
      NothingArmedQuiet_A : assert (!((quiet || restarted_q) && armed));
      HushedWhileSwitching_A :
      assert (!(sw_q != sw_ack_q && !forced_q && u_ctl.switching_q && !u_hold.hushed));
    end
  end
`endif

  // COVERS
  // The depth must reach a completed switch to REF and a divided output.
  always_comb begin
    if (rst_n) begin
      SwitchedToRef_C : cover (req == 2'b10 && up_sync == 2'b10 && !busy && out_clk);
      KilledLeg_C : cover (kill != '0);
      DividedByThree_C : cover (div_run == DIV_W'(3) && out_clk);
      DroopRemoves_C : cover (decide && remove && attack && !throttle_seen);
      LighterLevelRemoves_C : cover (decide && remove && level == 3'd6 && !attack);
      RegularSwitchUnderDroop_C : cover (sw_q != sw_ack_q && !forced_q && attack && out_clk);
      CapRemoves_C : cover (decide && remove && cap == 3'd5 && level == '0 && !attack);
      ReleaseEndsAtCap_C : cover (level == '0 && level_prev_q != '0 && cap != '0);
    end
  end

  logic unused;
  assign unused = busy ^ gated ^ (|div_run) ^ tag_run ^ stretch ^ hold_busy;

endmodule
