// Power sequence controller of one switchable domain.
`include "shp_assert.svh"

module shp_pd_ctl
  import shp_pkg::*;
#(
    parameter logic HasRetention = 1'b1,
    parameter logic HasPChannel  = 1'b0
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  us_tick_i,
    input  logic                  target_on_i,
    input  logic                  token_i,
    input  logic                  children_off_i,
    input  logic                  parents_normal_i,
    input  logic                  hold_off_i,
    input  logic                  force_i,
    input  logic      [CNT_W-1:0] pwrgood_cnt_i,
    input  logic      [CNT_W-1:0] sw_timeout_us_i,
    input  logic      [CNT_W-1:0] deny_backoff_i,
    input  logic                  ret_en_i,
    input  logic                  sram_off_i,
    input  logic                  sw_trickle_ack_i,
    input  logic                  sw_main_ack_i,
    input  logic                  q_stopped_i,
    input  logic                  q_denied_i,
    input  logic                  q_running_i,
    input  logic                  clk_stopped_i,
    input  logic                  clk_running_i,
    input  logic                  rst_released_i,
    input  logic                  p_done_i,
    input  logic                  p_denied_i,
    input  logic                  trim_hold_i,
    input  logic                  trim_fault_i,
    output pd_state_e             state_o,
    output logic                  token_hold_o,
    output logic                  powering_up_o,
    output logic                  sw_trickle_en_o,
    output logic                  sw_main_en_o,
    output logic                  iso_en_o,
    output logic                  ret_save_o,
    output logic                  ret_restore_o,
    output sram_pm_e              sram_pm_o,
    output logic                  q_stop_req_o,
    output logic                  clk_stop_req_o,
    output logic                  clk_stop_arm_o,
    output logic                  soft_rst_hold_o,
    output pstate_e               p_req_state_o,
    output logic                  done_evt_o,
    output logic                  deny_evt_o,
    output logic                  timeout_evt_o
);

  localparam logic [CNT_W-1:0] RetPulseCycles = CNT_W'(2);

  // SWITCH ACK SYNCHRONIZERS
  logic trickle_ack;
  logic main_ack;

  shp_sync_2ff #(
      .Width     (2),
      .ResetValue(2'b00)
  ) u_ack_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({sw_main_ack_i, sw_trickle_ack_i}),
      .q_o   ({main_ack, trickle_ack})
  );

  // SEQUENCE STATE
  pd_state_e state_d, state_q;
  logic [CNT_W-1:0] count_d, count_q;  // power-good count, ack timer, backoff, pulse width
  logic good_d, good_q;  // power-good count expired
  logic drain_d, drain_q;  // token in hand, waiting for the chains to open
  logic timeout_d;
  logic backoff_d, backoff_q;  // deny backoff running
  logic live_d, live_q;  // a real power-down, not a cancelled power-up
  logic trim_unwind_d, trim_unwind_q;  // on the way to FAULT after a trim fault
  logic ret_d, ret_q;
  logic sram_off_d, sram_off_q;
  logic save_valid_d, save_valid_q;
  logic rerun_stop_d, rerun_stop_q;  // clocks gated again in WTGOOD for the release
  logic p_step_d, p_step_q;  // P-Channel move before the Q-Channel quiesce
  logic p_seen_q;  // P request unchanged for a cycle, answers are current
  logic p_denied_q;
  logic deny_return;
  logic restore_pending;

  // REGISTERED OUTPUTS
  logic trickle_en_d, trickle_en_q;
  logic main_en_d, main_en_q;
  logic iso_en_d, iso_en_q;
  logic ret_save_d, ret_save_q;
  logic ret_restore_d, ret_restore_q;
  sram_pm_e sram_pm_d, sram_pm_q;
  logic q_stop_req_d, q_stop_req_q;
  logic clk_stop_req_d, clk_stop_req_q;
  logic clk_stop_arm_d, clk_stop_arm_q;
  logic soft_rst_hold_d, soft_rst_hold_q;
  pstate_e p_req_d, p_req_q;
  logic token_hold_d, token_hold_q;
  logic powering_up_d, powering_up_q;
  logic done_evt_d, done_evt_q;
  logic deny_evt_d, deny_evt_q;
  logic timeout_evt_d, timeout_evt_q;

  logic count_last;
  logic ack_expired;
  logic start_up;
  logic start_down;
  logic cancel_up;
  logic leaving_ramp;
  logic p_ready;
  logic p_deny;

  // The channel answers are ignored in the first cycle after a new request,
  // where they may still describe the previous one.
  assign p_ready = !HasPChannel || (p_seen_q && p_done_i && p_req_q == PST_ON);
  assign p_deny = HasPChannel && p_seen_q && p_denied_i;

  assign restore_pending = HasRetention && save_valid_q;
  assign count_last = count_q <= CNT_W'(1);
  assign ack_expired = us_tick_i && count_last;
  assign start_up = target_on_i && token_i && !hold_off_i;
  // A forced power-down also starts from a channel that shp_lpi has already stopped by force.
  assign start_down = !target_on_i && children_off_i && (q_running_i || (force_i && q_stopped_i)) &&
                      clk_running_i && p_ready && (!backoff_q || force_i);
  assign cancel_up = !target_on_i || hold_off_i;

  // NEXT STATE
  always_comb begin
    state_d       = state_q;
    count_d       = count_q;
    good_d        = good_q;
    drain_d       = drain_q;
    timeout_d     = 1'b0;
    backoff_d     = backoff_q;
    live_d        = live_q;
    trim_unwind_d = trim_unwind_q;
    ret_d         = ret_q;
    sram_off_d    = sram_off_q;
    save_valid_d  = save_valid_q;
    rerun_stop_d  = rerun_stop_q;
    p_step_d      = p_step_q;
    deny_return   = 1'b0;
    deny_evt_d    = 1'b0;

    unique case (state_q)
      // A new ramp waits until both chains have opened, because a stale ack
      // would let the main stage close before the trickle stage has ramped.
      // The token is ignored in the first FAULT cycle, where the scheduler has
      // not yet taken back the token of the failed ramp.
      PD_OFF, PD_FAULT: begin
        if (state_q == PD_FAULT && cancel_up) begin
          state_d = PD_OFF;
          drain_d = 1'b0;
        end else if (start_up && !timeout_evt_q) begin
          if (!trickle_ack && !main_ack) begin
            state_d = PD_TRICKLE;
            count_d = sw_timeout_us_i;
            drain_d = 1'b0;
          end else if (!drain_q) begin
            drain_d = 1'b1;
            count_d = sw_timeout_us_i;
          end else if (ack_expired) begin
            state_d   = PD_FAULT;
            drain_d   = 1'b0;
            timeout_d = 1'b1;
          end else if (us_tick_i) begin
            count_d = count_q - CNT_W'(1);
          end
        end else begin
          drain_d = 1'b0;
        end
      end

      PD_TRICKLE: begin
        if (cancel_up) begin
          state_d = PD_POWEROFF;
        end else if (trickle_ack) begin
          state_d = PD_MAIN;
          count_d = sw_timeout_us_i;
        end else if (ack_expired) begin
          state_d   = PD_FAULT;
          timeout_d = 1'b1;
        end else if (us_tick_i) begin
          count_d = count_q - CNT_W'(1);
        end
      end

      PD_MAIN: begin
        if (cancel_up) begin
          state_d = PD_POWEROFF;
          // The power-good count runs from the first cycle the synchronized ack
          // reads 1, which is the cycle before WTGOOD.
        end else if (main_ack) begin
          state_d      = PD_WTGOOD;
          count_d      = (pwrgood_cnt_i == '0) ? '0 : pwrgood_cnt_i - CNT_W'(1);
          good_d       = 1'b0;
          rerun_stop_d = 1'b0;
        end else if (ack_expired) begin
          state_d   = PD_FAULT;
          timeout_d = 1'b1;
        end else if (us_tick_i) begin
          count_d = count_q - CNT_W'(1);
        end
      end

      // The clocks run under reset during the count and are then gated
      // again, so the resets leave on any slice edge instead of waiting for
      // one that raises no divided edge, and a restore needs no second stop.
      // Isolation and the reset hold then drop together, since the release
      // itself takes at least one slice clock edge. A cancel stops the clocks
      // before the switches open.
      PD_WTGOOD: begin
        if (clk_running_i) begin
          rerun_stop_d = 1'b1;
        end
        if (cancel_up) begin
          state_d = PD_CLK_STOP;
          live_d  = 1'b0;
        end else if (good_q || count_last) begin
          good_d = 1'b1;
          if (parents_normal_i && rerun_stop_q && clk_stopped_i) begin
            state_d = PD_RESET;
          end
        end else begin
          count_d = count_q - CNT_W'(1);
        end
      end

      // Reached only by an unwind of a power-down
      PD_ISO_OFF: begin
        if (clk_running_i) begin
          state_d = PD_RESET;
        end
      end

      // A negative trim on the domain's rail was measured without it, so a power-up waits for
      // the trim before the release. A trim step that times out meanwhile ends the power-up in
      // FAULT, and as the domain is still in reset the switches open without a quiesce. An unwind
      // never asserted the reset and already ran at that trim, so it leaves without the wait.
      PD_RESET: begin
        if (trim_hold_i && trim_fault_i && soft_rst_hold_q) begin
          state_d       = PD_CLK_STOP;
          live_d        = 1'b0;
          trim_unwind_d = 1'b1;
        end else if (rst_released_i && !soft_rst_hold_q && !(trim_hold_i && powering_up_q)) begin
          if (restore_pending) begin
            state_d = PD_RESTORE;
            count_d = RetPulseCycles;
          end else begin
            state_d = PD_NORMAL;
          end
        end
      end

      // The clock restart is requested at the end of the pulse, together with
      // the Q-Channel exit, and NORMAL does not wait for either to finish. A
      // power-down starts only once the clocks report running.
      PD_RESTORE: begin
        if (count_last) begin
          state_d      = PD_NORMAL;
          save_valid_d = 1'b0;
        end else begin
          count_d = count_q - CNT_W'(1);
        end
      end

      PD_NORMAL: begin
        if (target_on_i) begin
          backoff_d = 1'b0;
        end else if (backoff_q) begin
          if (count_last || force_i) begin
            backoff_d = 1'b0;
          end else begin
            count_d = count_q - CNT_W'(1);
          end
        end
        if (start_down) begin
          state_d    = PD_QUIESCE;
          backoff_d  = 1'b0;
          live_d     = 1'b1;
          ret_d      = ret_en_i && HasRetention;
          sram_off_d = sram_off_i;
          p_step_d   = HasPChannel;
        end
      end

      // A cluster first moves its P-Channel, then quiesces through the
      // Q-Channel. A deny of either returns to NORMAL. A forced deny stays
      // here because shp_lpi retries it by itself.
      PD_QUIESCE: begin
        if (p_step_q) begin
          deny_evt_d = p_deny && !p_denied_q;
          if (target_on_i) begin
            state_d = PD_NORMAL;
          end else if (p_deny && !force_i) begin
            state_d     = PD_NORMAL;
            deny_return = 1'b1;
            backoff_d   = 1'b1;
            count_d     = deny_backoff_i;
          end else if (p_seen_q && p_done_i) begin
            p_step_d = 1'b0;
          end
        end else begin
          deny_evt_d = q_denied_i;
          if (target_on_i) begin
            state_d = PD_NORMAL;
          end else if (q_denied_i && !force_i) begin
            state_d     = PD_NORMAL;
            deny_return = 1'b1;
            backoff_d   = 1'b1;
            count_d     = deny_backoff_i;
          end else if (q_stopped_i) begin
            state_d = PD_CLK_STOP;
          end
        end
      end

      PD_CLK_STOP: begin
        if (live_q && target_on_i) begin
          state_d = PD_ISO_OFF;
        end else if (clk_stopped_i) begin
          state_d = PD_ISO_EN;
        end
      end

      PD_ISO_EN: begin
        if (live_q && target_on_i) begin
          state_d = PD_ISO_OFF;
        end else begin
          state_d = PD_SAVE;
          count_d = (live_q && ret_q) ? RetPulseCycles : CNT_W'(1);
          if (live_q) begin
            save_valid_d = ret_q;
          end
        end
      end

      // The save pulse always runs its full width, so a target that turns on
      // here is taken only at the last cycle, and the save is then dropped.
      PD_SAVE: begin
        if (!count_last) begin
          count_d = count_q - CNT_W'(1);
        end else if (live_q && target_on_i) begin
          state_d      = PD_ISO_OFF;
          save_valid_d = 1'b0;
        end else begin
          state_d = PD_POWEROFF;
        end
      end

      PD_POWEROFF: begin
        state_d = trim_unwind_q ? PD_FAULT : PD_OFF;
      end

      default: begin
        state_d = PD_FAULT;
      end
    endcase

    if (state_d == PD_FAULT) begin
      save_valid_d  = 1'b0;
      trim_unwind_d = 1'b0;
    end
    if (state_d == PD_NORMAL) begin
      rerun_stop_d = 1'b0;
    end
    if (state_d != PD_QUIESCE) begin
      p_step_d = 1'b0;
    end
  end

  // OUTPUT DECODE
  // The isolation, reset hold and SRAM pins keep their value through the
  // cancel paths, so they are set and cleared at state entries only.
  always_comb begin
    trickle_en_d = !(state_d inside {PD_OFF, PD_FAULT});
    main_en_d    = !(state_d inside {PD_OFF, PD_FAULT, PD_TRICKLE, PD_POWEROFF});

    iso_en_d = iso_en_q;
    if (state_d inside {PD_ISO_OFF, PD_RESET}) begin
      iso_en_d = 1'b0;
    end else if (state_d inside {PD_ISO_EN, PD_POWEROFF, PD_OFF, PD_FAULT}) begin
      iso_en_d = 1'b1;
    end

    // A release that the trim held back also waits for the clocks to read gated, as at the entry
    soft_rst_hold_d = soft_rst_hold_q;
    if (state_d == PD_RESET && !trim_hold_i && clk_stopped_i) begin
      soft_rst_hold_d = 1'b0;
    end else if (state_d inside {PD_POWEROFF, PD_OFF, PD_FAULT}) begin
      soft_rst_hold_d = 1'b1;
    end

    // SRAM_OFF waits for POWEROFF, because a power-down unwound from SAVE returns to NORMAL
    // without a reset and must find its SRAM contents intact.
    sram_pm_d = sram_pm_q;
    if (state_d == PD_FAULT) begin
      sram_pm_d = SRAM_OFF;
    end else if (state_d inside {PD_ISO_OFF, PD_RESET}) begin
      sram_pm_d = SRAM_NORMAL;
    end else if (state_d == PD_SAVE && state_q != PD_SAVE && trim_unwind_d) begin
      sram_pm_d = SRAM_OFF;
    end else if (state_d == PD_SAVE && state_q != PD_SAVE && live_d && !sram_off_d) begin
      sram_pm_d = SRAM_RET;
    end else if (state_q == PD_SAVE && state_d == PD_POWEROFF && live_q && sram_off_q) begin
      sram_pm_d = SRAM_OFF;
    end

    unique case (state_d)
      PD_WTGOOD: clk_stop_req_d = rerun_stop_d;
      PD_ISO_OFF: clk_stop_req_d = HasRetention && save_valid_d;
      PD_RESET: clk_stop_req_d = rerun_stop_d || (HasRetention && save_valid_d);
      PD_NORMAL, PD_QUIESCE: clk_stop_req_d = 1'b0;
      default: clk_stop_req_d = 1'b1;
    endcase

    p_req_d = p_req_q;
    if (!HasPChannel) begin
      p_req_d = PST_ON;
    end else if (state_q == PD_NORMAL && state_d == PD_QUIESCE) begin
      p_req_d = ret_d ? PST_RET : PST_OFF;
    end else if (state_d inside {PD_NORMAL, PD_RESTORE}) begin
      p_req_d = PST_ON;
    end

    clk_stop_arm_d = (state_d == PD_QUIESCE && !p_step_d) || (state_d == PD_CLK_STOP && live_d);
    q_stop_req_d = !(state_d == PD_NORMAL || (state_d == PD_QUIESCE && p_step_d));
    ret_save_d = state_d == PD_SAVE && live_d && ret_d;
    ret_restore_d = state_d == PD_RESTORE;
    token_hold_d   = (state_d inside {PD_TRICKLE, PD_MAIN}) || (state_d == PD_WTGOOD && !good_d)
                     || (state_d inside {PD_OFF, PD_FAULT} && drain_d);

    leaving_ramp = state_q inside {PD_RESET, PD_TRICKLE, PD_MAIN, PD_WTGOOD};
    powering_up_d = powering_up_q;
    if (state_d == PD_TRICKLE) begin
      powering_up_d = 1'b1;
    end else if (state_d != state_q && leaving_ramp) begin
      powering_up_d = state_d inside {PD_MAIN, PD_WTGOOD, PD_ISO_OFF, PD_RESET};
    end

    done_evt_d    = state_d != state_q && (state_d inside {PD_NORMAL, PD_OFF}) && !deny_return;
    timeout_evt_d = timeout_d;
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= PD_OFF;
      count_q         <= '0;
      good_q          <= 1'b0;
      drain_q         <= 1'b0;
      backoff_q       <= 1'b0;
      live_q          <= 1'b0;
      trim_unwind_q   <= 1'b0;
      ret_q           <= 1'b0;
      sram_off_q      <= 1'b0;
      save_valid_q    <= 1'b0;
      rerun_stop_q    <= 1'b0;
      p_step_q        <= 1'b0;
      p_seen_q        <= 1'b0;
      p_denied_q      <= 1'b0;
      p_req_q         <= HasPChannel ? PST_OFF : PST_ON;
      trickle_en_q    <= 1'b0;
      main_en_q       <= 1'b0;
      iso_en_q        <= 1'b1;
      ret_save_q      <= 1'b0;
      ret_restore_q   <= 1'b0;
      sram_pm_q       <= SRAM_OFF;
      q_stop_req_q    <= 1'b1;
      clk_stop_req_q  <= 1'b1;
      clk_stop_arm_q  <= 1'b0;
      soft_rst_hold_q <= 1'b1;
      token_hold_q    <= 1'b0;
      powering_up_q   <= 1'b0;
      done_evt_q      <= 1'b0;
      deny_evt_q      <= 1'b0;
      timeout_evt_q   <= 1'b0;
    end else begin
      state_q         <= state_d;
      count_q         <= count_d;
      good_q          <= good_d;
      drain_q         <= drain_d;
      backoff_q       <= backoff_d;
      live_q          <= live_d;
      trim_unwind_q   <= trim_unwind_d;
      ret_q           <= ret_d;
      sram_off_q      <= sram_off_d;
      save_valid_q    <= save_valid_d;
      rerun_stop_q    <= rerun_stop_d;
      p_step_q        <= p_step_d;
      p_seen_q        <= p_req_d == p_req_q;
      p_denied_q      <= p_deny;
      p_req_q         <= p_req_d;
      trickle_en_q    <= trickle_en_d;
      main_en_q       <= main_en_d;
      iso_en_q        <= iso_en_d;
      ret_save_q      <= ret_save_d;
      ret_restore_q   <= ret_restore_d;
      sram_pm_q       <= sram_pm_d;
      q_stop_req_q    <= q_stop_req_d;
      clk_stop_req_q  <= clk_stop_req_d;
      clk_stop_arm_q  <= clk_stop_arm_d;
      soft_rst_hold_q <= soft_rst_hold_d;
      token_hold_q    <= token_hold_d;
      powering_up_q   <= powering_up_d;
      done_evt_q      <= done_evt_d;
      deny_evt_q      <= deny_evt_d;
      timeout_evt_q   <= timeout_evt_d;
    end
  end

  assign state_o         = state_q;
  assign token_hold_o    = token_hold_q;
  assign powering_up_o   = powering_up_q;
  assign sw_trickle_en_o = trickle_en_q;
  assign sw_main_en_o    = main_en_q;
  assign iso_en_o        = iso_en_q;
  assign ret_save_o      = ret_save_q;
  assign ret_restore_o   = ret_restore_q;
  assign sram_pm_o       = sram_pm_q;
  assign q_stop_req_o    = q_stop_req_q;
  assign clk_stop_req_o  = clk_stop_req_q;
  assign clk_stop_arm_o  = clk_stop_arm_q;
  assign soft_rst_hold_o = soft_rst_hold_q;
  assign p_req_state_o   = p_req_q;
  assign done_evt_o      = done_evt_q;
  assign deny_evt_o      = deny_evt_q;
  assign timeout_evt_o   = timeout_evt_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic ramp_state;
  logic switches_open;
  logic held_quiet;  // reset held, clocks and Q-Channel stopped
  logic trim_timed_out;  // a trim step timed out while the reset waits for the trim

  assign switches_open = !sw_trickle_en_o && !sw_main_en_o;
  assign held_quiet = soft_rst_hold_o && clk_stop_req_o && q_stop_req_o;
  assign trim_timed_out = state_o == PD_RESET && soft_rst_hold_o && trim_hold_i && trim_fault_i;

  assign ramp_state = (state_o inside {PD_TRICKLE, PD_MAIN}) || (state_o == PD_WTGOOD && !good_q)
                      || (state_o inside {PD_OFF, PD_FAULT} && drain_q);

  // Power good seen since the switches last closed
  logic power_good_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_good_q <= 1'b0;
    end else if (!sw_main_en_o) begin
      power_good_q <= 1'b0;
    end else if (state_o == PD_WTGOOD && (good_q || count_last)) begin
      power_good_q <= 1'b1;
    end
  end
`endif

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(MainNeedsTrickle_A, sw_main_en_o |-> sw_trickle_en_o, clk_i, rst_ni)
  `SHP_ASSERT(IsoOffNeedsPowerGood_A, !iso_en_o |-> power_good_q && sw_main_en_o, clk_i, rst_ni)
  `SHP_ASSERT(ResetReleaseNeedsPowerGood_A, !soft_rst_hold_o |-> power_good_q && sw_main_en_o,
              clk_i, rst_ni)
  `SHP_ASSERT(ResetReleaseAfterIsoAndClocks_A,
              $fell(soft_rst_hold_o) && powering_up_o |-> !iso_en_o && clk_stop_req_o && $past
              (clk_stopped_i), clk_i, rst_ni)
  `SHP_ASSERT(RestoreReleasedGated_A, $fell(soft_rst_hold_o) && restore_pending |-> clk_stop_req_o,
              clk_i, rst_ni)
  `SHP_ASSERT(NoReleaseOnTrim_A, $fell(soft_rst_hold_o) |-> !$past(trim_hold_i), clk_i, rst_ni)
  `SHP_ASSERT(ResetHeldOnTrim_A,
              $past(state_o == PD_RESET && powering_up_o && trim_hold_i && !trim_fault_i)
              |-> state_o == PD_RESET, clk_i, rst_ni)
  `SHP_ASSERT(UnwindResetReleased_A, state_o == PD_RESET && !powering_up_o |-> !soft_rst_hold_o,
              clk_i, rst_ni)
  `SHP_ASSERT(UnwindLeavesReset_A, $past(state_o == PD_RESET && !powering_up_o && rst_released_i)
                                   |-> state_o inside {PD_RESTORE, PD_NORMAL}, clk_i, rst_ni)
  `SHP_ASSERT(TrimHoldEndsOnTimeout_A, trim_timed_out |=> state_o == PD_CLK_STOP, clk_i, rst_ni)
  `SHP_ASSERT(TrimUnwindInReset_A, trim_unwind_q |-> held_quiet && !clk_stop_arm_o && !ret_save_o,
              clk_i, rst_ni)
  `SHP_ASSERT(FaultFromPoweroffOnTrim_A, state_o == PD_FAULT && $past(state_o == PD_POWEROFF)
                                         |-> $past(trim_unwind_q) && !timeout_evt_o, clk_i, rst_ni)
  `SHP_ASSERT(FaultParkedSafe_A, state_o == PD_FAULT |-> switches_open && iso_en_o && held_quiet,
              clk_i, rst_ni)
  `SHP_ASSERT(PChannelOnInNormal_A, state_o == PD_NORMAL |-> p_req_state_o == PST_ON, clk_i, rst_ni)

  `SHP_ASSERT(SwitchOffIsolatedAndStopped_A,
              $fell(sw_main_en_o) |-> iso_en_o && clk_stop_req_o && soft_rst_hold_o, clk_i, rst_ni)
  `SHP_ASSERT(IsolateAfterClockStop_A, $rose(iso_en_o) && sw_main_en_o |-> clk_stop_req_o, clk_i,
              rst_ni)
  `SHP_ASSERT(SaveWhileIsolated_A, ret_save_o |-> iso_en_o && clk_stop_req_o && sw_main_en_o,
              clk_i, rst_ni)
  `SHP_ASSERT(SramOffOnlyInReset_A, sram_pm_o == SRAM_OFF |-> soft_rst_hold_o, clk_i, rst_ni)
  `SHP_ASSERT(SavePulseTwoCycles_A, $fell(ret_save_o) |-> $past(ret_save_o, 2), clk_i, rst_ni)
  `SHP_ASSERT(SavePulseEnds_A, ret_save_o && $past(ret_save_o) |-> !$past(ret_save_o, 2), clk_i,
              rst_ni)
  `SHP_ASSERT(RestorePulseTwoCycles_A, $fell(ret_restore_o) |-> $past(ret_restore_o, 2), clk_i,
              rst_ni)
  `SHP_ASSERT(RestorePulseEnds_A,
              ret_restore_o && $past(ret_restore_o) |-> !$past(ret_restore_o, 2), clk_i, rst_ni)
  `SHP_ASSERT(RestoreWithClocksGated_A,
              ret_restore_o |-> !iso_en_o && !soft_rst_hold_o && clk_stop_req_o, clk_i, rst_ni)
  `SHP_ASSERT(DeviceRunsOnlyPowered_A, !q_stop_req_o |-> !iso_en_o && !soft_rst_hold_o, clk_i,
              rst_ni)
  `SHP_ASSERT(ClockStopAfterQuiesce_A, $rose(clk_stop_req_o) && $past(state_o == PD_QUIESCE)
                                       |-> $past(q_stopped_i), clk_i, rst_ni)
  `SHP_ASSERT(RampNeedsToken_A, $rose(token_hold_o) |-> $past(token_i && target_on_i), clk_i,
              rst_ni)
  `SHP_ASSERT(TimeoutEntersFault_A, timeout_evt_o |-> state_o == PD_FAULT, clk_i, rst_ni)
  `SHP_ASSERT(TokenHoldWhileRamping_A, token_hold_o == ramp_state, clk_i, rst_ni)
  `SHP_ASSERT(RampFromOpenChains_A, $rose(sw_trickle_en_o) |-> $past(!trickle_ack && !main_ack),
              clk_i, rst_ni)
  `SHP_ASSERT(DoneInFinalState_A, done_evt_o |-> state_o inside {PD_NORMAL, PD_OFF}, clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(StateKnown_A, state_o, clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(PinsKnown_A, {sw_trickle_en_o, sw_main_en_o, iso_en_o, ret_save_o,
                                  ret_restore_o, sram_pm_o}, clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(HandshakesKnown_A, {q_stop_req_o, clk_stop_req_o, clk_stop_arm_o,
                                        soft_rst_hold_o, token_hold_o, powering_up_o}, clk_i,
                    rst_ni)
  `SHP_COVER(DenyReturn_C, deny_evt_o && state_o == PD_NORMAL, clk_i, rst_ni)
  `SHP_COVER(Fault_C, timeout_evt_o, clk_i, rst_ni)
  `SHP_COVER(TrimFault_C, trim_unwind_q && state_o == PD_POWEROFF, clk_i, rst_ni)
  `SHP_COVER(Restore_C, ret_restore_o, clk_i, rst_ni)

  if (HasPChannel) begin : g_pch_assert
    `SHP_ASSERT(QuiesceAfterPChannel_A,
                $rose(q_stop_req_o) && state_o == PD_QUIESCE |-> $past(p_done_i) && $past(p_seen_q),
                clk_i, rst_ni)
    `SHP_ASSERT(PChannelOffBeforeQuiesce_A,
                q_stop_req_o && sw_main_en_o && !soft_rst_hold_o
                                            |-> p_req_state_o != PST_ON || state_o != PD_QUIESCE,
                clk_i, rst_ni)
    `SHP_COVER(PChannelDeny_C, p_deny && p_step_q, clk_i, rst_ni)
  end else begin : g_no_pch_assert
    `SHP_ASSERT(PChannelIdle_A, p_req_state_o == PST_ON, clk_i, rst_ni)
  end

endmodule
