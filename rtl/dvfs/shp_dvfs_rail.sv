// One DVFS rail controller: OPP target, regulator handshake and PLL relock.
`include "shp_assert.svh"

module shp_dvfs_rail
  import shp_pkg::*;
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
    input  trim_t                                         trim_i,
    output trim_rsp_t                                     trim_rsp_o
);

  localparam bit Pair = (Rail == RAIL_COMPUTE);
  localparam bit Trimmed = (Rail != RAIL_SOC);
  localparam int unsigned SettleW = $clog2(shp_dvfs_pkg::LOCK_SETTLE_CYCLES + 1);
  localparam logic [SettleW-1:0] SettleLast = SettleW'(shp_dvfs_pkg::LOCK_SETTLE_CYCLES - 1);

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

  function automatic logic on_rail_pll(clk_src_e src);
    if (Pair) return (src == SRC_PLL0) | (src == SRC_PLL1);
    return src == RailSrc;
  endfunction

  // Code with a trim added, clamped to the regulator range
  function automatic logic [VCODE_W-1:0] trimmed_code(logic [VCODE_W-1:0] code, trim_t trim);
    logic signed [VCODE_W+1:0] sum;
    sum = $signed({2'b00, code}) + $signed({{(VCODE_W + 2 - TRIM_W) {trim[TRIM_W-1]}}, trim});
    if (sum < 0) return '0;
    if (sum > $signed({2'b00, {VCODE_W{1'b1}}})) return '1;
    return sum[VCODE_W-1:0];
  endfunction

  function automatic trim_t positive_part(trim_t trim);
    return trim[TRIM_W-1] ? '0 : trim;
  endfunction

  function automatic trim_t lower_trim(trim_t a, trim_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic logic [VCODE_W-1:0] lower_code(logic [VCODE_W-1:0] a, logic [VCODE_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  typedef enum logic [4:0] {
    DvfsIdle,
    DvfsStart,
    DvfsVregCode,
    DvfsVregReq,
    DvfsPark,
    DvfsPllOff,
    DvfsPllCfg,
    DvfsPllLock,
    DvfsPllSettle,
    DvfsSwitch,
    DvfsMove,
    DvfsOldOff,
    DvfsReturn,
    DvfsDone,
    DvfsOffPark,
    DvfsOffPll,
    DvfsOff,
    DvfsTrimCode,
    DvfsTrimReq
  } rail_state_e;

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

  // SLICE STATUS
  // Registered per-slice flags, so only the reductions sit in front of the state machine.
  logic     on_pll0_q;
  logic     on_pll1_q;
  logic     rail_busy_q;
  logic     fixed_on_pll_q;
  clk_vec_t candidate_q;
  clk_vec_t settled_q;
  clk_vec_t returned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      on_pll0_q      <= 1'b0;
      on_pll1_q      <= 1'b0;
      rail_busy_q    <= 1'b0;
      fixed_on_pll_q <= 1'b0;
      candidate_q    <= '0;
      settled_q      <= '0;
      returned_q     <= '0;
    end else begin
      on_pll0_q      <= 1'b0;
      on_pll1_q      <= 1'b0;
      rail_busy_q    <= 1'b0;
      fixed_on_pll_q <= 1'b0;
      for (int unsigned c = 0; c < NUM_CLOCKS; c++) begin
        if (RailMask[c]) begin
          if (slice_stat_i[c].src == SRC_PLL0) on_pll0_q <= 1'b1;
          if (slice_stat_i[c].src == SRC_PLL1) on_pll1_q <= 1'b1;
          if (slice_stat_i[c].busy) rail_busy_q <= 1'b1;
        end
        // A gated slice still counts, because IDLE gates it with the domain's state kept
        if (FixedMask[c] && slice_stat_i[c].src == RailSrc && powered_i[CLK_DOMAIN[c]]) begin
          fixed_on_pll_q <= 1'b1;
        end
        candidate_q[c] <= RailMask[c] & (on_rail_pll(slice_stat_i[c].src) | slice_stat_i[c].busy);
        settled_q[c] <= (slice_stat_i[c].parked | slice_stat_i[c].failover) & ~slice_stat_i[c].busy;
        returned_q[c] <= ~slice_stat_i[c].parked & ~slice_stat_i[c].busy;
      end
    end
  end

  // OFF PARK CODE
  // The parked slices run on the reference, so the rail parks at the code of the lowest entry
  // that runs at the reference rate or faster, or of the top entry if none does.
  logic [NUM_OPPS-1:0] ref_rate_q;
  logic [ VCODE_W-1:0] park_code_q;

  function automatic logic [VCODE_W-1:0] lowest_ref_code(logic [NUM_OPPS-1:0] ok);
    logic [VCODE_W-1:0] code;
    code = table_i[NUM_OPPS-1].vcode;
    for (int e = NUM_OPPS - 1; e >= 0; e--) begin
      if (ok[e]) code = table_i[e].vcode;
    end
    return code;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_rate_q  <= '0;
      park_code_q <= '0;
    end else begin
      for (int unsigned e = 0; e < NUM_OPPS; e++) begin
        ref_rate_q[e] <= table_i[e].pll.fbdiv >= 12'(table_i[e].pll.refdiv * table_i[e].pll.postdiv);
      end
      park_code_q <= lowest_ref_code(ref_rate_q);
    end
  end

  // CONTROLLER STATE
  rail_state_e state_q;
  rail_state_e state_d;
  opp_idx_t cur_q;
  opp_idx_t dst_q;
  opp_entry_t entry_q;  // target of the step in progress
  opp_entry_t old_entry_q;  // what ran before the transition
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
  logic sel_q;
  logic target_pll_q;
  logic [1:0] en_q;
  pll_cfg_t [1:0] cfg_q;
  logic [1:0] relocking_q;
  logic [1:0][METER_CNT_W-1:0] lo_q;
  logic [1:0][METER_CNT_W-1:0] hi_q;
  logic [VCODE_W-1:0] vcode_q;
  logic vreq_q;
  logic [CNT_W-1:0] timer_q;
  logic [SettleW-1:0] settle_q;
  clk_vec_t park_q;
  clk_vec_t park_set_q;
  off_mode_e off_mode_q;
  logic off_pll_q;  // a PLL ran on the rail when the OFF entry started
  clk_vec_t off_keep_q;  // parked before the OFF entry, left parked by the exit

  // TRIM STATE
  trim_t applied_q;  // trim in the code the regulator last settled to
  trim_t step_trim_q;  // trim carried by the code of the step in progress
  trim_t old_trim_q;  // trim of the code the rail returns to after an abort or an OFF exit
  logic [VCODE_W-1:0] trim_code_q;
  logic booted_q;
  logic step_end_q;
  logic step_timeout_q;

  // STEP DECISIONS
  logic active_pll;
  logic active_down;
  logic start;
  logic relock_needed;
  logic refuse;
  logic lock;
  logic vreg_expired;
  logic lock_expired;
  logic slices_late;
  logic off_exit;
  logic parked_all;
  logic returned_all;
  logic moved_off_old;
  opp_entry_t start_entry;
  logic abort_need_v;
  trim_t wanted;
  logic trim_go;
  logic trim_step;
  logic trim_begin;
  logic [VCODE_W-1:0] trim_start_code;
  logic [VCODE_W-1:0] old_code;

  assign active_pll = Pair ? sel_q : 1'b0;
  assign active_down = ~en_q[active_pll];
  assign start = ~hold_q & ~off_i & ((eff_q != cur_q) | active_down);
  assign start_entry = table_i[eff_q];
  assign relock_needed = active_down | (entry_q.pll != cfg_q[active_pll]);
  assign refuse = !Pair && relock_needed && fixed_on_pll_q;
  assign vreg_expired = timer_q >= vreg_timeout_us_i;
  assign lock_expired = timer_q >= lock_timeout_us_i;
  assign slices_late = timer_q >= shp_dvfs_pkg::SWITCH_TIMEOUT_US;
  assign off_exit = off_mode_q == OffExit;
  assign parked_all = &(~(park_set_q | candidate_q) | settled_q);
  assign returned_all = &(~park_set_q | returned_q);
  // After a failed relock in a raise the voltage goes back to the old code
  assign abort_need_v = raise_q & (dst_q != cur_q);
  assign moved_off_old = ~(sel_q ? on_pll0_q : on_pll1_q) & ~rail_busy_q;

  // Trim steps run while the rail is idle, and an up trim goes ahead of a pending transition
  assign wanted = Trimmed ? trim_i : '0;
  assign trim_go = Trimmed & booted_q & (wanted != applied_q) & (~start | (wanted > applied_q));
  assign trim_step = state_q inside {DvfsTrimCode, DvfsTrimReq};
  // Idle controller starting a trim step. It is written out rather than decoded from the next
  // state, which would put the timeout compares of every state in front of the step registers.
  assign trim_begin = (state_q == DvfsIdle) & ~off_i & ~step_end_q & trim_go;
  assign trim_start_code = trimmed_code(table_i[cur_q].vcode, wanted);

  // A negative trim was measured at the old clock only, so a step back or an OFF exit drops it
  assign old_code = applied_q[TRIM_W-1] ? table_i[cur_q].vcode : vcode_q;

  if (!Trimmed) begin : g_untrimmed
    logic unused_trim;
    assign unused_trim = ^trim_i;
  end

  if (Pair) begin : g_pair_lock
    assign lock = pll_lock_i[target_pll_q];
  end else begin : g_single_lock
    logic unused_pair;
    assign lock        = pll_lock_i[0];
    assign unused_pair = relocking_q[1];
  end

  // Outcome of the lock wait, decided in DvfsSwitch
  logic lock_good_q;
  logic lock_seen_q;
  logic lock_abort;
  logic move_back;
  logic timer_restart;

  assign lock_abort = ~lock_good_q | ~lock_seen_q;
  // A COMPUTE move that times out goes back to the old PLL once, in the same state
  assign move_back = (state_q == DvfsMove) & ~moved_off_old & slices_late & ~restoring_q;
  assign timer_restart = move_back
                       | ((state_d != state_q)
                          & (state_d inside {DvfsVregCode, DvfsPllCfg, DvfsPark, DvfsMove, DvfsReturn,
                                             DvfsOffPark}))
                       | trim_begin;

  // Step after the regulator in an OFF entry or exit
  function automatic rail_state_e off_after_vreg(logic settled);
    if (off_mode_q == OffEntry) return DvfsOff;
    if (!settled) return DvfsDone;
    if (off_pll_q) return DvfsPllCfg;
    if ((park_set_q & ~off_keep_q) != '0) return DvfsReturn;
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
        end else if (!step_end_q) begin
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
        if (!lock || settle_q == SettleLast) state_d = DvfsSwitch;
      end
      DvfsSwitch: begin
        if (off_exit) begin
          state_d = lock_abort ? DvfsDone : DvfsReturn;
        end else if (lock_abort) begin
          if (!Pair && had_pll_q && !restoring_q) state_d = DvfsPllCfg;
          else state_d = next_step(1'b0, aborting_q ? need_v_q : abort_need_v, 1'b0);
        end else if (!Pair || (in_place_q && park_set_q != '0)) begin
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

  function automatic logic pll_index();
    if (!Pair) return 1'b0;
    return in_place_q ? sel_q : ~sel_q;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= DvfsIdle;
      cur_q          <= '0;
      dst_q          <= '0;
      entry_q        <= '0;
      old_entry_q    <= '0;
      raise_q        <= 1'b0;
      need_v_q       <= 1'b0;
      need_f_q       <= 1'b0;
      in_place_q     <= 1'b0;
      had_pll_q      <= 1'b0;
      restoring_q    <= 1'b0;
      moved_q        <= 1'b0;
      aborting_q     <= 1'b0;
      refused_q      <= 1'b0;
      pending_q      <= 1'b0;
      hold_q         <= 1'b0;
      err_q          <= '0;
      err_evt_q      <= '0;
      done_pulse_q   <= 1'b0;
      err_pulse_q    <= 1'b0;
      sel_q          <= 1'b0;
      target_pll_q   <= 1'b0;
      en_q           <= '0;
      cfg_q          <= '0;
      relocking_q    <= '0;
      lo_q           <= '0;
      hi_q           <= '0;
      vcode_q        <= '0;
      vreq_q         <= 1'b0;
      timer_q        <= '0;
      settle_q       <= '0;
      park_q         <= '0;
      park_set_q     <= '0;
      off_mode_q     <= OffNone;
      off_pll_q      <= 1'b0;
      off_keep_q     <= '0;
      lock_good_q    <= 1'b0;
      lock_seen_q    <= 1'b0;
      applied_q      <= '0;
      step_trim_q    <= '0;
      old_trim_q     <= '0;
      trim_code_q    <= '0;
      booted_q       <= 1'b0;
      step_end_q     <= 1'b0;
      step_timeout_q <= 1'b0;
    end else begin
      state_q        <= state_d;
      done_pulse_q   <= 1'b0;
      err_pulse_q    <= 1'b0;
      step_end_q     <= 1'b0;
      step_timeout_q <= 1'b0;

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
          if (off_i) begin
            // Keep what runs now, the exit puts it back
            dst_q              <= cur_q;
            old_entry_q.vcode  <= old_code;
            old_trim_q         <= positive_part(applied_q);
            old_entry_q.pll    <= cfg_q[active_pll];
            old_entry_q.mon_lo <= lo_q[active_pll];
            old_entry_q.mon_hi <= hi_q[active_pll];
            raise_q            <= 1'b0;
            off_pll_q          <= ~active_down;
            off_keep_q         <= park_q;
            in_place_q         <= 1'b1;
            restoring_q        <= 1'b0;
            moved_q            <= 1'b0;
            aborting_q         <= 1'b0;
            refused_q          <= 1'b0;
            pending_q          <= 1'b0;
            err_evt_q          <= '0;
            off_mode_q         <= OffEntry;
          end else if (!step_end_q && trim_go) begin
            step_trim_q <= wanted;
            trim_code_q <= trim_start_code;
            if (!vreg_ack_i) vcode_q <= trim_start_code;
          end else if (!step_end_q && start) begin
            dst_q              <= eff_q;
            entry_q            <= start_entry;
            entry_q.vcode      <= trimmed_code(start_entry.vcode, positive_part(wanted));
            step_trim_q        <= positive_part(wanted);
            old_trim_q         <= positive_part(applied_q);
            old_entry_q.vcode  <= old_code;
            old_entry_q.pll    <= cfg_q[active_pll];
            old_entry_q.mon_lo <= lo_q[active_pll];
            old_entry_q.mon_hi <= hi_q[active_pll];
            raise_q            <= eff_q >= cur_q;
            had_pll_q          <= ~active_down;
            in_place_q         <= active_down;
            restoring_q        <= 1'b0;
            moved_q            <= 1'b0;
            aborting_q         <= 1'b0;
            refused_q          <= 1'b0;
            pending_q          <= 1'b0;
            err_evt_q          <= '0;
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
            if (off_mode_q != OffEntry) applied_q <= lower_trim(applied_q, step_trim_q);
          end else if (!vreg_ack_i) begin
            vcode_q <= entry_q.vcode;
          end
        end

        DvfsVregReq: begin
          // An OFF exit without a PLL returns only the slices that the entry itself parked
          if (off_exit && state_d == DvfsReturn) begin
            park_set_q <= park_set_q & ~off_keep_q;
            park_q     <= park_q & off_keep_q;
          end
          vreq_q <= 1'b1;
          if (vreg_ack_i) begin
            vreq_q   <= 1'b0;
            need_v_q <= 1'b0;
            if (off_mode_q != OffEntry) applied_q <= step_trim_q;
          end else if (vreg_expired) begin
            vreq_q                 <= 1'b0;
            err_evt_q.vreg_timeout <= 1'b1;
            aborting_q             <= 1'b1;
            if (off_mode_q != OffEntry) applied_q <= lower_trim(applied_q, step_trim_q);
          end
        end

        DvfsPark: begin
          if (parked_all || !slices_late) begin
            park_set_q <= park_set_q | candidate_q;
            park_q     <= park_set_q | candidate_q;
          end else begin
            // The PLL is untouched, so the abort only returns the slices, and only to a live PLL
            if (had_pll_q) park_q <= '0;
            err_evt_q.switch_timeout <= 1'b1;
            aborting_q               <= 1'b1;
            entry_q                  <= old_entry_q;
            step_trim_q              <= old_trim_q;
            raise_q                  <= 1'b0;
            need_f_q                 <= 1'b0;
            need_v_q                 <= abort_need_v;
          end
        end

        DvfsPllOff: begin
          en_q[0] <= 1'b0;
        end

        DvfsPllCfg: begin
          target_pll_q             <= Pair ? (in_place_q ? sel_q : ~sel_q) : 1'b0;
          cfg_q[pll_index()]       <= entry_q.pll;
          lo_q[pll_index()]        <= entry_q.mon_lo;
          hi_q[pll_index()]        <= entry_q.mon_hi;
          relocking_q[pll_index()] <= 1'b1;
          lock_seen_q              <= 1'b0;
          lock_good_q              <= 1'b0;
        end

        DvfsPllLock: begin
          en_q[target_pll_q] <= 1'b1;
          settle_q           <= '0;
          if (lock) lock_seen_q <= 1'b1;
        end

        DvfsPllSettle: begin
          settle_q    <= settle_q + 1'b1;
          lock_good_q <= lock;
        end

        DvfsSwitch: begin
          relocking_q[target_pll_q] <= 1'b0;
          if (off_exit) begin
            // No second attempt on the exit: the slices stay on the reference
            if (lock_abort) begin
              en_q[target_pll_q] <= 1'b0;
              if (lock_seen_q) err_evt_q.lock_lost <= 1'b1;
              else err_evt_q.lock_timeout <= 1'b1;
              aborting_q <= 1'b1;
            end else begin
              park_q <= '0;
            end
          end else if (lock_abort) begin
            // Abort: drop the new PLL and put back what ran before
            en_q[target_pll_q] <= 1'b0;
            if (lock_seen_q) err_evt_q.lock_lost <= 1'b1;
            else err_evt_q.lock_timeout <= 1'b1;
            aborting_q  <= 1'b1;
            entry_q     <= old_entry_q;
            step_trim_q <= old_trim_q;
            raise_q     <= 1'b0;
            if (!aborting_q) need_v_q <= abort_need_v;
            if (!Pair && had_pll_q && !restoring_q) begin
              restoring_q <= 1'b1;
              need_f_q    <= 1'b1;
            end else begin
              need_f_q <= 1'b0;
            end
          end else begin
            need_f_q <= 1'b0;
            if (!restoring_q) moved_q <= 1'b1;
            if (Pair && !in_place_q) sel_q <= ~sel_q;
            park_q <= '0;
          end
        end

        DvfsMove: begin
          if (move_back) begin
            sel_q                    <= ~sel_q;
            restoring_q              <= 1'b1;
            moved_q                  <= 1'b0;
            err_evt_q.switch_timeout <= 1'b1;
            aborting_q               <= 1'b1;
            entry_q                  <= old_entry_q;
            step_trim_q              <= old_trim_q;
            raise_q                  <= 1'b0;
            need_v_q                 <= abort_need_v;
          end else if (!moved_off_old && slices_late) begin
            err_evt_q.switch_timeout <= 1'b1;
          end
        end

        DvfsOldOff: begin
          en_q[~sel_q] <= 1'b0;
        end

        DvfsReturn: begin
          if (returned_all || slices_late) begin
            park_set_q <= (off_exit && !off_pll_q) ? off_keep_q : '0;
          end
          if (!returned_all && slices_late) begin
            err_evt_q.switch_timeout <= 1'b1;
            aborting_q               <= 1'b1;
          end
        end

        DvfsOffPark: begin
          park_set_q <= park_set_q | candidate_q;
          park_q     <= park_set_q | candidate_q;
          if (!parked_all && slices_late) begin
            err_evt_q.switch_timeout <= 1'b1;
            aborting_q               <= 1'b1;
          end
        end

        DvfsOffPll: begin
          en_q          <= '0;
          relocking_q   <= '0;
          entry_q.vcode <= park_code_q;
        end

        DvfsOff: begin
          if (!off_i) begin
            entry_q     <= old_entry_q;
            step_trim_q <= old_trim_q;
            off_mode_q  <= OffExit;
          end
        end

        DvfsTrimCode: begin
          if (vreg_expired) begin
            applied_q      <= lower_trim(applied_q, step_trim_q);
            step_end_q     <= 1'b1;
            step_timeout_q <= 1'b1;
          end else if (!vreg_ack_i) begin
            vcode_q <= trim_code_q;
          end
        end

        // A trim step that times out raises no DVFS error, the AVS loop reports it
        DvfsTrimReq: begin
          vreq_q <= 1'b1;
          if (vreg_ack_i) begin
            vreq_q     <= 1'b0;
            applied_q  <= step_trim_q;
            step_end_q <= 1'b1;
          end else if (vreg_expired) begin
            vreq_q         <= 1'b0;
            applied_q      <= lower_trim(applied_q, step_trim_q);
            step_end_q     <= 1'b1;
            step_timeout_q <= 1'b1;
          end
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

  // OUTPUTS
  assign stat_o.cur          = cur_q;
  assign stat_o.target       = eff_q;
  assign stat_o.busy         = ((state_q != DvfsIdle) & ~trim_step) | start;
  assign stat_o.active_pll   = sel_q;
  assign done_evt_o          = done_pulse_q;
  assign err_evt_o           = err_pulse_q;
  assign err_o               = err_q;
  assign park_o              = park_q;
  assign off_o               = (state_q == DvfsOff) | off_exit;
  assign pll_sel_o           = sel_q;
  assign vreg_code_o         = vcode_q;
  assign vreg_req_o          = vreq_q;
  assign trim_rsp_o.applied  = applied_q;
  assign trim_rsp_o.step_end = step_end_q;
  assign trim_rsp_o.timeout  = step_timeout_q;
  assign trim_rsp_o.busy     = trim_step | trim_begin;

  for (genvar p = 0; p < NumPlls; p++) begin : g_pll
    assign pll_en_o[p]   = en_q[p];
    assign pll_cfg_o[p]  = cfg_q[p];
    assign pll_mask_o[p] = ~en_q[p] | relocking_q[p];
    assign pll_lo_o[p]   = lo_q[p];
    assign pll_hi_o[p]   = hi_q[p];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Lowest code the regulator may be settling towards, and the untrimmed code the running clock
  // needs
  logic [VCODE_W-1:0] floor_code_q;
  logic [VCODE_W-1:0] run_code_q;
  logic               freq_switch;
  logic               trim_start;

  assign freq_switch = (state_q == DvfsSwitch) & ~lock_abort;
  assign trim_start  = trim_begin;

  // Untrimmed codes taken from the table and from the record itself, never from the step codes
  logic [VCODE_W-1:0] dst_base_q;  // entry the transition goes to
  logic [VCODE_W-1:0] old_run_code_q;  // clock that ran when the transition started
  logic [VCODE_W-1:0] off_run_code_q;  // clock that ran when the OFF entry started
  logic [VCODE_W-1:0] switch_base;

  assign switch_base = off_exit ? off_run_code_q : restoring_q ? old_run_code_q : dst_base_q;

  // Entries that share the running PLL configuration each give a code for the same clock, so a
  // transition to one of them may lower the voltage to its code without a relock
  logic same_clock;
  assign same_clock = pll_en_o[active_pll] && pll_cfg_o[active_pll] == entry_q.pll;

  // A negative trim that a trim step carries was measured by the monitors at the running clock,
  // so it lowers the need of that clock until the clock changes. A step up keeps the lower need
  // until it ends, because a timed-out step leaves the lower applied trim. A trim step also takes a lower
  // code that firmware wrote into the running entry, as a transition on the same clock does.
  trim_t               measured_trim_q;
  logic  [VCODE_W-1:0] need_code;

  assign need_code = trimmed_code(run_code_q, measured_trim_q);

  // A raise and an OFF exit need the new code before the clock, a lower only what either the old
  // or the new clock needs
  logic switch_covered;

  always_comb begin
    if (raise_q || off_exit) begin
      switch_covered = floor_code_q >= entry_q.vcode && floor_code_q >= switch_base;
    end else begin
      switch_covered = floor_code_q >= lower_code(switch_base, need_code);
    end
  end

  // Steps of the rail since the last trim step, and trim steps not yet answered
  logic after_step_q;
  logic trim_open_q;
  logic boot_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_code_q    <= '0;
      run_code_q      <= '0;
      dst_base_q      <= '0;
      old_run_code_q  <= '0;
      off_run_code_q  <= '0;
      measured_trim_q <= '0;
      after_step_q    <= 1'b0;
      trim_open_q     <= 1'b0;
      boot_seen_q     <= 1'b0;
    end else begin
      if (vreg_req_o && vreg_ack_i) floor_code_q <= vreg_code_o;
      else if (vreg_req_o && vreg_code_o < floor_code_q) floor_code_q <= vreg_code_o;

      if (state_q == DvfsIdle && state_d == DvfsStart) begin
        dst_base_q     <= table_i[eff_q].vcode;
        old_run_code_q <= run_code_q;
      end
      if (state_q == DvfsOffPll) off_run_code_q <= run_code_q;

      if (freq_switch) run_code_q <= switch_base;
      else if (move_back) run_code_q <= old_run_code_q;
      else if (state_q == DvfsOffPll) run_code_q <= '0;
      else if (state_q == DvfsStart && same_clock && dst_base_q < run_code_q)
        run_code_q <= dst_base_q;
      else if (trim_start && table_i[cur_q].vcode < run_code_q) run_code_q <= table_i[cur_q].vcode;

      if (freq_switch || move_back || state_q == DvfsOffPll) measured_trim_q <= '0;
      else if (trim_start && wanted[TRIM_W-1] && wanted < measured_trim_q) measured_trim_q <= wanted;
      else if (trim_rsp_o.step_end) measured_trim_q <= applied_q[TRIM_W-1] ? applied_q : '0;

      if (trim_start) after_step_q <= 1'b0;
      else if ($rose(vreg_req_o) && !trim_step) after_step_q <= 1'b1;

      if (trim_start) trim_open_q <= 1'b1;
      else if (trim_rsp_o.step_end) trim_open_q <= 1'b0;

      if (done_evt_o || err_evt_o) boot_seen_q <= 1'b1;
    end
  end
`endif

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(VregCodeHeld_A, vreg_req_o |-> $stable(vreg_code_o), clk_i, rst_ni)
  `SHP_ASSERT(VregCodeChangesIdle_A, $changed(vreg_code_o) |-> $past(!vreg_req_o && !vreg_ack_i),
              clk_i, rst_ni)
  `SHP_ASSERT(VregNeverBelowClock_A, $rose(vreg_req_o) |-> vreg_code_o >= need_code, clk_i, rst_ni)
  `SHP_ASSERT(ClockNeedsVoltage_A, freq_switch |-> switch_covered, clk_i, rst_ni)
  `SHP_ASSERT(NoNegativeTrimAfterStep_A, after_step_q |-> vreg_code_o >= run_code_q, clk_i, rst_ni)
  `SHP_ASSERT(RegulatorOneOwner_A,
              vreg_req_o && $past(vreg_req_o) |-> trim_step == $past(trim_step), clk_i, rst_ni)
  `SHP_ASSERT(TrimStepEndsFirst_A, state_q inside {DvfsStart, DvfsOffPark} && $past
                                   (state_q == DvfsIdle) |-> !trim_open_q && !$past(vreg_req_o),
              clk_i, rst_ni)
  `SHP_ASSERT(OneTrimStep_A, trim_start |-> !trim_open_q, clk_i, rst_ni)
  `SHP_ASSERT(StepEndAnswersStep_A, trim_rsp_o.step_end |-> trim_open_q, clk_i, rst_ni)
  `SHP_ASSERT(NoTrimBeforeBoot_A, $rose(trim_step) |-> boot_seen_q, clk_i, rst_ni)
  `SHP_ASSERT(Pll0CfgHeld_A, pll_en_o[0] |-> $stable(pll_cfg_o[0]), clk_i, rst_ni)
  `SHP_ASSERT(ParkOwnRail_A, (park_o & ~RailMask) == '0, clk_i, rst_ni)
  `SHP_ASSERT(RequestOnlyWhenBusy_A, vreg_req_o |-> stat_o.busy || trim_step, clk_i, rst_ni)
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
  `SHP_ASSERT(OffPllsDisabled_A, state_q == DvfsOff |-> pll_en_o == '0 && !vreg_req_o, clk_i,
              rst_ni)

  if (!Trimmed) begin : g_untrimmed_assert
    `SHP_ASSERT(NoTrimStep_A, !trim_step && trim_rsp_o == '0, clk_i, rst_ni)
  end else begin : g_trim_cover
    `SHP_COVER(TrimStep_C, trim_rsp_o.step_end && !trim_rsp_o.timeout, clk_i, rst_ni)
    `SHP_COVER(TrimTimeout_C, trim_rsp_o.step_end && trim_rsp_o.timeout, clk_i, rst_ni)
    `SHP_COVER(TrimBeforeTransition_C, trim_start && start, clk_i, rst_ni)
    `SHP_COVER(NegativeTrimCleared_C, $fell(applied_q[TRIM_W-1]) && $past(state_q == DvfsVregReq),
               clk_i, rst_ni)
  end

  if (Pair) begin : g_pair_assert
    `SHP_ASSERT(Pll1CfgHeld_A, pll_en_o[1] |-> $stable(pll_cfg_o[1]), clk_i, rst_ni)
    `SHP_ASSERT(FlipOntoLockedPll_A,
                $changed(pll_sel_o) |-> pll_en_o[pll_sel_o] && pll_lock_i[pll_sel_o], clk_i, rst_ni)
    `SHP_ASSERT(SpareOffWhenIdle_A, !stat_o.busy |-> !pll_en_o[~pll_sel_o], clk_i, rst_ni)
    `SHP_ASSERT(PairParksOnlyForOff_A,
                (park_o & ~$past(park_o)) != '0 |-> $past(state_q == DvfsOffPark), clk_i, rst_ni)
    `SHP_COVER(Flip_C, $changed(pll_sel_o), clk_i, rst_ni)
  end

endmodule
