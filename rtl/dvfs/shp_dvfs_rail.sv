// One DVFS rail controller: OPP target, regulator handshake and PLL relock.
`include "shp_assert.svh"

module shp_dvfs_rail
  import shp_pkg::*;
  import shp_dvfs_pkg::*;
#(
    parameter rail_e Rail = RAIL_COMPUTE,
    localparam int unsigned NumPlls = (Rail == RAIL_COMPUTE) ? 2 : 1
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          us_tick_i,
    input  logic                                          opp_we_i,
    input  opp_idx_t                                      opp_req_i,
    input  opp_idx_t                                      cap_i,
    input  opp_entry_t  [  NUM_OPPS-1:0]                  table_i,
    input  logic        [     CNT_W-1:0]                  lock_timeout_us_i,
    input  logic        [     CNT_W-1:0]                  vreg_timeout_us_i,
    input  slice_stat_t [NUM_CLOCKS-1:0]                  slice_stat_i,
    input  dom_vec_t                                      powered_i,
    input  logic        [   NumPlls-1:0]                  pll_lock_i,
    input  logic                                          vreg_ack_i,
    input  logic                                          off_i,
    output logic                                          off_o,
    output rail_stat_t                                    stat_o,
    output logic                                          done_evt_o,
    output logic                                          err_evt_o,
    output dvfs_err_t                                     err_o,
    output clk_vec_t                                      park_o,
    output logic                                          pll_sel_o,
    output logic        [   NumPlls-1:0]                  pll_en_o,
    output pll_cfg_t    [   NumPlls-1:0]                  pll_cfg_o,
    output logic        [   NumPlls-1:0]                  pll_mask_o,
    output logic        [   NumPlls-1:0][METER_CNT_W-1:0] pll_lo_o,
    output logic        [   NumPlls-1:0][METER_CNT_W-1:0] pll_hi_o,
    output logic        [   VCODE_W-1:0]                  vreg_code_o,
    output logic                                          vreg_req_o,
    output logic        [   VCODE_W-1:0]                  low_code_o,
    input  trim_t                                         trim_i,
    output trim_rsp_t                                     trim_rsp_o
);

  localparam bit Pair = (Rail == RAIL_COMPUTE);
  localparam bit Trimmed = (Rail != RAIL_SOC);

  // Source of the rail's single PLL (NOC and SOC)
  localparam clk_src_e RailSrc = (Rail == RAIL_NOC) ? SRC_PLL2 : SRC_PLL3;

  function automatic clk_vec_t rail_mask();
    clk_vec_t m;
    for (int unsigned c = 0; c < NUM_CLOCKS; c++) m[c] = (CLK_RAIL[c] == Rail);
    return m;
  endfunction

  // Clocks whose rate must not change while their domain holds state
  function automatic clk_vec_t fixed_rate_mask();
    clk_vec_t m;
    m = '0;
    if (Rail == RAIL_NOC) m[C_MEMCTL_PHY] = 1'b1;
    if (Rail == RAIL_SOC) begin
      m[C_HOST_PIPE] = 1'b1;
      m[C_UART]      = 1'b1;
    end
    return m;
  endfunction

  localparam clk_vec_t RailMask = rail_mask();
  localparam clk_vec_t FixedMask = fixed_rate_mask();

  // System OFF phase of the controller
  typedef enum logic [1:0] {
    OffNone,
    OffEntry,
    OffExit
  } off_mode_e;

  // TARGET REGISTERS
  opp_idx_t opp_req_q;
  opp_idx_t cap_q;
  opp_idx_t eff_q;
  logic     request_q;

  // The request is delayed one cycle so that it meets the effective target it produced

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opp_req_q <= '0;
      cap_q     <= '1;
      eff_q     <= '0;
      request_q <= 1'b0;
    end else begin
      request_q <= opp_we_i | (cap_i != cap_q);
      if (opp_we_i) opp_req_q <= opp_req_i;
      cap_q <= cap_i;
      eff_q <= (opp_req_q < cap_q) ? opp_req_q : cap_q;
    end
  end

  // CONTROLLER STATE
  rail_state_e state_q;
  rail_state_e state_d;
  opp_idx_t cur_q;
  opp_idx_t dst_q;
  logic raise_q;
  logic need_v_q;
  logic need_f_q;
  logic in_place_q;  // relock the active PLL, nothing to switch
  logic had_pll_q;
  logic restoring_q;
  logic moved_q;
  logic aborting_q;
  logic refused_q;
  logic pending_q;
  logic hold_q;
  dvfs_err_t err_q;
  dvfs_err_t err_evt_q;
  logic done_pulse_q;
  logic err_pulse_q;
  logic [CNT_W-1:0] timer_q;
  off_mode_e off_mode_q;
  logic off_pll_q;  // a PLL ran on the rail when the OFF entry started
  logic booted_q;
  // Two state decodes are kept in flops of their own, because the busy status built from them
  // runs on into the AVS loop within the same cycle.
  logic idle_q;  // state_q is DvfsIdle
  logic trim_step_q;  // state_q is DvfsTrimCode or DvfsTrimReq

  // FROM THE PARTS
  logic [VCODE_W-1:0] step_code;
  trim_t applied;
  logic step_end;
  logic step_timeout;
  logic lock;
  logic lock_seen;
  logic lock_abort;
  logic settled;
  logic active_down;
  logic relock_needed;
  pll_cfg_t target_cfg;
  logic parked_all;
  logic returned_all;
  logic moved_off_old;
  logic fixed_on_pll;
  logic any_parked;
  logic entry_parked;

  // STEP DECISIONS
  logic start;
  logic refuse;
  logic vreg_expired;
  logic lock_expired;
  logic slices_late;
  logic off_exit;
  logic abort_need_v;
  trim_t wanted;
  logic trim_go;
  logic trim_step;
  logic trim_begin;
  logic step_begin;
  logic off_begin;
  logic move_back;
  logic restore;
  logic timer_restart;

  assign start = ~hold_q & ~off_i & ((eff_q != cur_q) | active_down);
  assign refuse = !Pair && relock_needed && fixed_on_pll;
  assign vreg_expired = timer_q >= vreg_timeout_us_i;
  assign lock_expired = timer_q >= lock_timeout_us_i;
  assign slices_late = timer_q >= SWITCH_TIMEOUT_US;
  assign off_exit = off_mode_q == OffExit;
  // After a failed relock in a raise the voltage goes back to the old code
  assign abort_need_v = raise_q & (dst_q != cur_q);

  // Trim steps run while the rail is idle, and an up trim goes ahead of a pending transition
  assign wanted = Trimmed ? trim_i : '0;
  assign trim_go = Trimmed & booted_q & (wanted != applied) & (~start | (wanted > applied));
  assign trim_step = trim_step_q;

  // An idle controller starting a trim step, a transition or the OFF entry. These are written
  // out rather than decoded from the next state, which would put the timeout compares of every
  // state in front of the step registers.
  assign trim_begin = idle_q & ~off_i & ~step_end & trim_go;
  assign step_begin = idle_q & ~off_i & ~step_end & ~trim_go & start;
  assign off_begin = idle_q & off_i;

  if (!Trimmed) begin : g_untrimmed
    logic unused_trim;
    assign unused_trim = ^trim_i;
  end

  // A COMPUTE move that times out goes back to the old PLL once, in the same state
  assign move_back = (state_q == DvfsMove) & ~moved_off_old & slices_late & ~restoring_q;

  // The rail takes back what ran before the transition
  assign restore = ((state_q == DvfsPark) & ~parked_all & slices_late)
                 | ((state_q == DvfsSwitch) & ~off_exit & lock_abort)
                 | move_back
                 | ((state_q == DvfsOff) & ~off_i);

  assign timer_restart = move_back
                       | ((state_d != state_q)
                          & (state_d inside {DvfsVregCode, DvfsPllCfg, DvfsPark, DvfsMove, DvfsReturn,
                                             DvfsOffPark}))
                       | trim_begin;

  // Step after the regulator in an OFF entry or exit
  function automatic rail_state_e off_after_vreg(logic vreg_settled);
    if (off_mode_q == OffEntry) return DvfsOff;
    if (!vreg_settled) return DvfsDone;
    if (off_pll_q) return DvfsPllCfg;
    if (entry_parked) return DvfsReturn;
    return DvfsDone;
  endfunction

  // Next step from the pending flags, voltage first on a raise
  function automatic rail_state_e next_step(logic v_first, logic need_v, logic need_f);
    if (v_first && need_v) return DvfsVregCode;
    if (need_f) return Pair ? DvfsPllCfg : DvfsPark;
    if (need_v) return DvfsVregCode;
    return DvfsDone;
  endfunction

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      // The cycle of a trim step end is skipped, so that the wanted trim has answered it
      DvfsIdle: begin
        if (off_i) begin
          state_d = DvfsOffPark;
        end else if (!step_end) begin
          if (trim_go) state_d = vreg_ack_i ? DvfsTrimCode : DvfsTrimReq;
          else if (start) state_d = DvfsStart;
        end
      end
      DvfsStart: begin
        state_d = refuse ? DvfsDone : next_step(raise_q, 1'b1, relock_needed);
      end
      DvfsVregCode: begin
        if (vreg_expired) state_d = (off_mode_q != OffNone) ? off_after_vreg(1'b0) : DvfsDone;
        else if (!vreg_ack_i) state_d = DvfsVregReq;
      end
      DvfsVregReq: begin
        if (off_mode_q != OffNone) begin
          if (vreg_ack_i) state_d = off_after_vreg(1'b1);
          else if (vreg_expired) state_d = off_after_vreg(1'b0);
        end else if (vreg_ack_i) begin
          state_d = next_step(raise_q, 1'b0, need_f_q);
        end else if (vreg_expired) begin
          state_d = DvfsDone;
        end
      end
      DvfsPark: begin
        if (parked_all) state_d = DvfsPllOff;
        else if (slices_late)
          state_d = had_pll_q ? DvfsReturn : next_step(1'b0, abort_need_v, 1'b0);
      end
      DvfsPllOff: begin
        state_d = DvfsPllCfg;
      end
      DvfsPllCfg: begin
        if (!lock) state_d = DvfsPllLock;
        else if (lock_expired) state_d = DvfsSwitch;
      end
      DvfsPllLock: begin
        if (lock) state_d = DvfsPllSettle;
        else if (lock_expired) state_d = DvfsSwitch;
      end
      DvfsPllSettle: begin
        if (!lock || settled) state_d = DvfsSwitch;
      end
      DvfsSwitch: begin
        if (off_exit) begin
          state_d = lock_abort ? DvfsDone : DvfsReturn;
        end else if (lock_abort) begin
          if (!Pair && had_pll_q && !restoring_q) state_d = DvfsPllCfg;
          else state_d = next_step(1'b0, aborting_q ? need_v_q : abort_need_v, 1'b0);
        end else if (!Pair || (in_place_q && any_parked)) begin
          // A pair left parked by a failed OFF exit returns its slices too
          state_d = DvfsReturn;
        end else if (!in_place_q) begin
          state_d = DvfsMove;
        end else begin
          state_d = next_step(raise_q, need_v_q, 1'b0);
        end
      end
      DvfsMove: begin
        if (moved_off_old || (slices_late && restoring_q)) state_d = DvfsOldOff;
      end
      DvfsOldOff: begin
        state_d = next_step(raise_q, need_v_q, 1'b0);
      end
      DvfsReturn: begin
        if (off_exit) begin
          if (returned_all || slices_late) state_d = DvfsDone;
        end else if (returned_all || (slices_late && (aborting_q || restoring_q))) begin
          state_d = next_step(raise_q, need_v_q, 1'b0);
        end else if (slices_late) begin
          state_d = DvfsDone;
        end
      end
      DvfsDone: begin
        state_d = DvfsIdle;
      end
      DvfsOffPark: begin
        if (parked_all || slices_late) state_d = DvfsOffPll;
      end
      DvfsOffPll: begin
        state_d = DvfsVregCode;
      end
      DvfsOff: begin
        if (!off_i) state_d = DvfsVregCode;
      end
      DvfsTrimCode: begin
        if (vreg_expired) state_d = DvfsIdle;
        else if (!vreg_ack_i) state_d = DvfsTrimReq;
      end
      DvfsTrimReq: begin
        if (vreg_ack_i || vreg_expired) state_d = DvfsIdle;
      end
      default: begin
        state_d = DvfsIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= DvfsIdle;
      cur_q        <= '0;
      dst_q        <= '0;
      raise_q      <= 1'b0;
      need_v_q     <= 1'b0;
      need_f_q     <= 1'b0;
      in_place_q   <= 1'b0;
      had_pll_q    <= 1'b0;
      restoring_q  <= 1'b0;
      moved_q      <= 1'b0;
      aborting_q   <= 1'b0;
      refused_q    <= 1'b0;
      pending_q    <= 1'b0;
      hold_q       <= 1'b0;
      err_q        <= '0;
      err_evt_q    <= '0;
      done_pulse_q <= 1'b0;
      err_pulse_q  <= 1'b0;
      timer_q      <= '0;
      off_mode_q   <= OffNone;
      off_pll_q    <= 1'b0;
      booted_q     <= 1'b0;
      idle_q       <= 1'b1;
      trim_step_q  <= 1'b0;
    end else begin
      state_q      <= state_d;
      idle_q       <= state_d == DvfsIdle;
      trim_step_q  <= state_d inside {DvfsTrimCode, DvfsTrimReq};
      done_pulse_q <= 1'b0;
      err_pulse_q  <= 1'b0;

      // Timeouts restart with each timed step
      if (timer_restart) begin
        timer_q <= '0;
      end else if (us_tick_i && timer_q != '1) begin
        timer_q <= timer_q + 1'b1;
      end

      // A request that arrives while busy is taken when the transition ends
      if (request_q) begin
        hold_q <= 1'b0;
        if (state_q != DvfsIdle) pending_q <= 1'b1;
      end

      unique case (state_q)
        DvfsIdle: begin
          if (off_begin || step_begin) begin
            restoring_q <= 1'b0;
            moved_q     <= 1'b0;
            aborting_q  <= 1'b0;
            refused_q   <= 1'b0;
            pending_q   <= 1'b0;
            err_evt_q   <= '0;
          end
          if (off_begin) begin
            // Keep what runs now, the exit puts it back
            dst_q      <= cur_q;
            raise_q    <= 1'b0;
            off_pll_q  <= ~active_down;
            in_place_q <= 1'b1;
            off_mode_q <= OffEntry;
          end else if (step_begin) begin
            dst_q      <= eff_q;
            raise_q    <= eff_q >= cur_q;
            had_pll_q  <= ~active_down;
            in_place_q <= active_down;
          end
        end

        DvfsStart: begin
          need_v_q <= 1'b1;
          need_f_q <= relock_needed;
          refused_q <= refuse;
          err_evt_q.refused <= refuse;
        end

        DvfsVregCode: begin
          if (vreg_expired) begin
            err_evt_q.vreg_timeout <= 1'b1;
            aborting_q             <= 1'b1;
          end
        end

        DvfsVregReq: begin
          if (vreg_ack_i) begin
            need_v_q <= 1'b0;
          end else if (vreg_expired) begin
            err_evt_q.vreg_timeout <= 1'b1;
            aborting_q             <= 1'b1;
          end
        end

        DvfsPark: begin
          if (!parked_all && slices_late) begin
            err_evt_q.switch_timeout <= 1'b1;
            aborting_q               <= 1'b1;
            raise_q                  <= 1'b0;
            need_f_q                 <= 1'b0;
            need_v_q                 <= abort_need_v;
          end
        end

        // An OFF exit makes no second attempt, so its slices stay on the reference
        DvfsSwitch: begin
          if (lock_abort) begin
            if (lock_seen) err_evt_q.lock_lost <= 1'b1;
            else err_evt_q.lock_timeout <= 1'b1;
            aborting_q <= 1'b1;
          end
          if (!off_exit && lock_abort) begin
            raise_q <= 1'b0;
            if (!aborting_q) need_v_q <= abort_need_v;
            if (!Pair && had_pll_q && !restoring_q) begin
              restoring_q <= 1'b1;
              need_f_q    <= 1'b1;
            end else begin
              need_f_q <= 1'b0;
            end
          end else if (!off_exit) begin
            need_f_q <= 1'b0;
            if (!restoring_q) moved_q <= 1'b1;
          end
        end

        DvfsMove: begin
          if (move_back) begin
            restoring_q              <= 1'b1;
            moved_q                  <= 1'b0;
            err_evt_q.switch_timeout <= 1'b1;
            aborting_q               <= 1'b1;
            raise_q                  <= 1'b0;
            need_v_q                 <= abort_need_v;
          end else if (!moved_off_old && slices_late) begin
            err_evt_q.switch_timeout <= 1'b1;
          end
        end

        DvfsReturn: begin
          if (!returned_all && slices_late) begin
            err_evt_q.switch_timeout <= 1'b1;
            aborting_q               <= 1'b1;
          end
        end

        DvfsOffPark: begin
          if (!parked_all && slices_late) begin
            err_evt_q.switch_timeout <= 1'b1;
            aborting_q               <= 1'b1;
          end
        end

        DvfsOff: begin
          if (!off_i) off_mode_q <= OffExit;
        end

        DvfsDone: begin
          booted_q <= 1'b1;
          if (off_mode_q != OffNone) begin
            off_mode_q <= OffNone;
            if (aborting_q) begin
              err_q       <= err_evt_q;
              err_pulse_q <= 1'b1;
              hold_q      <= ~pending_q & ~request_q;
            end
          end else if (!aborting_q && !refused_q) begin
            cur_q        <= dst_q;
            done_pulse_q <= 1'b1;
          end else begin
            if (moved_q) cur_q <= dst_q;
            err_q       <= err_evt_q;
            err_pulse_q <= 1'b1;
            hold_q      <= ~pending_q & ~request_q;
          end
        end

        default: ;
      endcase
    end
  end

  // REGULATOR STEP AND TRIM RECORD
  shp_dvfs_vreg u_vreg (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .state_i       (state_q),
      .table_i       (table_i),
      .eff_i         (eff_q),
      .cur_i         (cur_q),
      .vreg_ack_i    (vreg_ack_i),
      .expired_i     (vreg_expired),
      .off_entry_i   (off_mode_q == OffEntry),
      .wanted_i      (wanted),
      .trim_begin_i  (trim_begin),
      .step_begin_i  (step_begin),
      .off_begin_i   (off_begin),
      .restore_i     (restore),
      .vreg_code_o   (vreg_code_o),
      .vreg_req_o    (vreg_req_o),
      .step_code_o   (step_code),
      .applied_o     (applied),
      .step_end_o    (step_end),
      .step_timeout_o(step_timeout),
      .low_code_o    (low_code_o)
  );

  // PLL PAIR OR SINGLE PLL
  shp_dvfs_pll #(
      .Pair(Pair)
  ) u_pll (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .state_i        (state_q),
      .move_back_i    (move_back),
      .in_place_i     (in_place_q),
      .off_exit_i     (off_exit),
      .start_cfg_i    (table_i[eff_q].pll),
      .start_lo_i     (table_i[eff_q].mon_lo),
      .start_hi_i     (table_i[eff_q].mon_hi),
      .step_begin_i   (step_begin),
      .off_begin_i    (off_begin),
      .restore_i      (restore),
      .pll_lock_i     (pll_lock_i),
      .lock_o         (lock),
      .lock_seen_o    (lock_seen),
      .lock_abort_o   (lock_abort),
      .settled_o      (settled),
      .active_down_o  (active_down),
      .relock_needed_o(relock_needed),
      .target_cfg_o   (target_cfg),
      .pll_sel_o      (pll_sel_o),
      .pll_en_o       (pll_en_o),
      .pll_cfg_o      (pll_cfg_o),
      .pll_mask_o     (pll_mask_o),
      .pll_lo_o       (pll_lo_o),
      .pll_hi_o       (pll_hi_o)
  );

  // SLICE PARK AND RETURN
  shp_dvfs_slices #(
      .Pair     (Pair),
      .RailSrc  (RailSrc),
      .RailMask (RailMask),
      .FixedMask(FixedMask)
  ) u_slices (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .slice_stat_i   (slice_stat_i),
      .powered_i      (powered_i),
      .state_i        (state_q),
      .state_d_i      (state_d),
      .off_i          (off_i),
      .off_exit_i     (off_exit),
      .off_pll_i      (off_pll_q),
      .late_i         (slices_late),
      .had_pll_i      (had_pll_q),
      .lock_abort_i   (lock_abort),
      .sel_i          (pll_sel_o),
      .park_o         (park_o),
      .parked_all_o   (parked_all),
      .returned_all_o (returned_all),
      .moved_off_old_o(moved_off_old),
      .fixed_on_pll_o (fixed_on_pll),
      .any_parked_o   (any_parked),
      .entry_parked_o (entry_parked)
  );

  // OUTPUTS
  assign stat_o.cur          = cur_q;
  assign stat_o.target       = eff_q;
  assign stat_o.busy         = (~idle_q & ~trim_step) | start;
  assign stat_o.active_pll   = pll_sel_o;
  assign done_evt_o          = done_pulse_q;
  assign err_evt_o           = err_pulse_q;
  assign err_o               = err_q;
  assign off_o               = (state_q == DvfsOff) | off_exit;
  assign trim_rsp_o.applied  = applied;
  assign trim_rsp_o.step_end = step_end;
  assign trim_rsp_o.timeout  = step_timeout;
  assign trim_rsp_o.busy     = trim_step | trim_begin;

  // ASSERTIONS
`ifndef SYNTHESIS
  shp_dvfs_voltage_check #(
      .Pair(Pair)
  ) u_voltage_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .state_i     (state_q),
      .state_d_i   (state_d),
      .table_i     (table_i),
      .eff_i       (eff_q),
      .cur_i       (cur_q),
      .vreg_code_i (vreg_code_o),
      .vreg_req_i  (vreg_req_o),
      .vreg_ack_i  (vreg_ack_i),
      .step_code_i (step_code),
      .target_cfg_i(target_cfg),
      .pll_sel_i   (pll_sel_o),
      .pll_en_i    (pll_en_o),
      .pll_cfg_i   (pll_cfg_o),
      .lock_abort_i(lock_abort),
      .move_back_i (move_back),
      .raise_i     (raise_q),
      .restoring_i (restoring_q),
      .off_exit_i  (off_exit),
      .trim_begin_i(trim_begin),
      .trim_step_i (trim_step),
      .wanted_i    (wanted),
      .applied_i   (applied),
      .step_end_i  (step_end)
  );

  // The first transition after reset has ended
  logic boot_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_seen_q <= 1'b0;
    end else if (done_evt_o || err_evt_o) begin
      boot_seen_q <= 1'b1;
    end
  end
`endif

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(NoTrimBeforeBoot_A, $rose(trim_step) |-> boot_seen_q, clk_i, rst_ni)
  `SHP_ASSERT(RequestOnlyWhenBusy_A, vreg_req_o |-> stat_o.busy || trim_step, clk_i, rst_ni)
  `SHP_ASSERT(
      StateFlagsMatch_A,
      idle_q == (state_q == DvfsIdle) && trim_step_q == (state_q inside {DvfsTrimCode, DvfsTrimReq}),
      clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(StateKnown_A, state_q, clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(OutputsKnown_A, {pll_en_o, pll_cfg_o, vreg_req_o, vreg_code_o, park_o, pll_sel_o
                    }, clk_i, rst_ni)
  `SHP_COVER(Abort_C, err_evt_o && err_o != '0, clk_i, rst_ni)
  `SHP_COVER(Refused_C, err_evt_o && err_o.refused, clk_i, rst_ni)
  `SHP_COVER(Done_C, done_evt_o, clk_i, rst_ni)
  `SHP_COVER(SwitchTimeout_C, err_evt_o && err_o.switch_timeout, clk_i, rst_ni)
  `SHP_COVER(OffParked_C, off_o, clk_i, rst_ni)
  `SHP_ASSERT(NoStartInOff_A, off_i && state_q == DvfsIdle |=> state_q == DvfsOffPark, clk_i,
              rst_ni)

  if (!Trimmed) begin : g_untrimmed_assert
    `SHP_ASSERT(NoTrimStep_A, !trim_step && trim_rsp_o == '0, clk_i, rst_ni)
  end else begin : g_trim_cover
    `SHP_COVER(TrimBeforeTransition_C, trim_begin && start, clk_i, rst_ni)
  end

  if (Pair) begin : g_pair_assert
    `SHP_ASSERT(SpareOffWhenIdle_A, !stat_o.busy |-> !pll_en_o[~pll_sel_o], clk_i, rst_ni)
  end

endmodule
