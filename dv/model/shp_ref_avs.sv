// Scoreboard of the adaptive voltage scaling rules seen at the monitor, regulator and APB pins.
`timescale 1ns / 1ps

module shp_ref_avs_sb
  import shp_pkg::*;
  import shp_tb_pkg::*;
(
  input logic                                  sys_clk_i,
  input logic [NUM_CPMS-1:0]                   cpm_req_i,
  input logic [NUM_CPMS-1:0]                   cpm_ack_i,
  input logic [NUM_CPMS-1:0][CPM_CODE_W-1:0]   cpm_code_i,
  input logic [NUM_RAILS-1:0]                  vreg_req_i,
  input logic [NUM_RAILS-1:0][VCODE_W-1:0]     vreg_code_i,
  input logic [NUM_RAILS-1:0]                  vreg_ack_i,
  input logic                                  psel_i,
  input logic                                  penable_i,
  input logic                                  pwrite_i,
  input logic [APB_ADDR_W-1:0]                 paddr_i,
  input logic [APB_DATA_W-1:0]                 pwdata_i,
  input logic                                  pready_i,
  input logic                                  pslverr_i
);

  localparam int unsigned RAILS = NUM_AVS_RAILS;
  localparam int unsigned AVS_RESET_VCODE0 = 30;  // OPP 0 of the reset table

  // AVS_ERR bit of each cause within a rail's nibble
  localparam int unsigned ERR_CRIT         = 0;
  localparam int unsigned ERR_CEILING      = 1;
  localparam int unsigned ERR_CPM_TIMEOUT  = 2;
  localparam int unsigned ERR_VREG_TIMEOUT = 3;

  typedef enum int {
    STEP_NONE,
    STEP_BOOT,
    STEP_TRIM,
    STEP_TRANSITION,
    STEP_BACK,
    STEP_PARK,
    STEP_EXIT
  } step_kind_e;

  // REGISTER COPIES
  bit          en          [RAILS];
  int unsigned period_us   [RAILS];
  int unsigned down_count  [RAILS];
  int unsigned step_up     [RAILS];
  int unsigned crit_code   [RAILS];
  int unsigned lo_code     [RAILS];
  int unsigned hi_code     [RAILS];
  int unsigned max_down    [RAILS];
  int unsigned max_up      [RAILS];
  logic [NUM_CPMS-1:0] cpm_mask;
  int unsigned vcode_table [RAILS][NUM_OPPS];
  bit          reaches_ref [RAILS][NUM_OPPS];  // entry runs at the reference rate or faster
  int unsigned opp_req     [RAILS];

  // TRIM PREDICTION
  // The wanted and applied trims are intervals. They hold one value while every event that
  // moves them is seen at the pins, and widen over events that are not (a maybe-down during a
  // hold, a sample cut by a freeze). The next regulator step narrows them to the trims that
  // explain its code.
  int          want_lo     [RAILS];
  int          want_hi     [RAILS];
  int          applied_lo  [RAILS];
  int          applied_hi  [RAILS];
  int          run         [RAILS];  // samples above HI in a row
  bit          run_sure    [RAILS];
  bit          stopped     [RAILS];  // regulator timeout in a trim step
  bit          hold        [RAILS];  // power-up hold, declared by the test
  bit          boot_hold   [RAILS];  // domains powered up by the boot, held until sampled
  bit          freeze_maybe[RAILS];  // a freeze may cut the running sample
  bit          clear_pending[RAILS]; // a freeze or power-up clear not yet seen as a step
  realtime     last_request[RAILS];
  int unsigned cur         [RAILS];
  bit          cur_sure    [RAILS];
  bit          trans_pending[RAILS];
  bit          caps_possible;         // thermal caps may move a rail below OPP_REQ
  bit          off_pending [RAILS];
  bit          off_parked  [RAILS];
  int          entry_lo    [RAILS];  // applied trim when the OFF entry started
  int          entry_hi    [RAILS];
  bit          boot_pending[RAILS];
  bit          boot_strict;           // a cold reset was announced, so the boot step is checked
  bit          reset_wait  [RAILS];  // announced cold reset whose boot step is not yet seen
  bit          strict;                // the test announces every freeze, hold and reset
  logic [1:0]  rst_cfg;               // WDOG_COLD and DBG_COLD, kept over a cold reset

  // SAMPLE IN FLIGHT
  bit                  sampling   [RAILS];
  logic [NUM_CPMS-1:0] requested  [RAILS];
  logic [NUM_CPMS-1:0] answered   [RAILS];
  logic [NUM_CPMS-1:0] finished   [RAILS];
  int unsigned         sample_min [RAILS];
  bit                  crit_taken [RAILS];
  bit                  abandoned  [RAILS];
  int unsigned         sample_step_up   [RAILS];
  int unsigned         sample_down_count[RAILS];

  // STEP IN FLIGHT
  step_kind_e  step_kind   [RAILS];
  int unsigned step_code   [RAILS];
  int          step_lo     [RAILS];
  int          step_hi     [RAILS];
  int unsigned step_entry  [RAILS];
  bit          step_acked  [RAILS];
  int unsigned settled_code[RAILS];
  int unsigned back_cur    [RAILS];
  int          back_lo     [RAILS];
  int          back_hi     [RAILS];

  // ERRORS AND COUNTS
  logic [3:0]  err_must    [RAILS];
  logic [3:0]  err_may     [RAILS];
  int unsigned steps_checked[RAILS];
  int unsigned samples_seen[RAILS];
  int unsigned decisions   [RAILS];
  int unsigned mismatches;

  // QUERIES
  function automatic int wanted_trim(int r);
    return want_lo[r];
  endfunction

  function automatic int wanted_high(int r);
    return want_hi[r];
  endfunction

  function automatic bit trim_sure(int r);
    return want_lo[r] == want_hi[r] && applied_lo[r] == applied_hi[r];
  endfunction

  function automatic int applied_trim(int r);
    return applied_lo[r];
  endfunction

  // Bits of AVS_ERR that must read 1, and those that may
  function automatic logic [31:0] err_expected();
    logic [31:0] word;
    word = '0;
    for (int r = 0; r < RAILS; r++) word[4*r +: 4] = err_must[r];
    return word;
  endfunction

  function automatic logic [31:0] err_possible();
    logic [31:0] word;
    word = '0;
    for (int r = 0; r < RAILS; r++) word[4*r +: 4] = err_must[r] | err_may[r];
    return word;
  endfunction

  function automatic int unsigned checked_steps(int r);
    return steps_checked[r];
  endfunction

  function automatic int unsigned sample_count(int r);
    return samples_seen[r];
  endfunction

  function automatic int unsigned decision_count(int r);
    return decisions[r];
  endfunction

  function automatic bit loop_stopped(int r);
    return stopped[r];
  endfunction

  // EVENTS THE PINS DO NOT SHOW
  // A cold reset returns the registers, the tables and every trim to reset
  function automatic void cold_reset();
    en       = '{default: 1'b0};
    cpm_mask = '0;
    for (int r = 0; r < RAILS; r++) begin
      period_us[r]  = AVS_PERIOD_RESET;
      down_count[r] = AVS_DOWN_COUNT_RESET;
      step_up[r]    = AVS_STEP_UP_RESET;
      crit_code[r]  = AVS_CRIT_RESET;
      lo_code[r]    = AVS_LO_RESET;
      hi_code[r]    = AVS_HI_RESET;
      max_down[r]   = AVS_MAX_DOWN_RESET;
      max_up[r]     = AVS_MAX_UP_RESET;
      for (int e = 0; e < NUM_OPPS; e++) begin
        vcode_table[r][e] = AVS_RESET_VCODE0 + 5 * e;
        reaches_ref[r][e] = 1'b1;
      end
      opp_req[r]       = 0;
      want_lo[r]       = 0;
      want_hi[r]       = 0;
      applied_lo[r]    = 0;
      applied_hi[r]    = 0;
      run[r]           = 0;
      run_sure[r]      = 1'b1;
      stopped[r]       = 1'b0;
      hold[r]          = 1'b0;
      boot_hold[r]     = 1'b1;
      freeze_maybe[r]  = 1'b0;
      clear_pending[r] = 1'b0;
      last_request[r]  = $realtime;
      cur[r]           = 0;
      cur_sure[r]      = 1'b1;
      trans_pending[r] = 1'b0;
      off_pending[r]   = 1'b0;
      off_parked[r]    = 1'b0;
      entry_lo[r]      = 0;
      entry_hi[r]      = 0;
      boot_pending[r]  = 1'b1;
      reset_wait[r]    = 1'b1;
      sampling[r]      = 1'b0;
      requested[r]     = '0;
      answered[r]      = '0;
      finished[r]      = '0;
      step_kind[r]     = STEP_NONE;
      step_acked[r]    = 1'b0;
      settled_code[r]  = vcode_table[r][0];
      back_cur[r]      = 0;
      back_lo[r]       = 0;
      back_hi[r]       = 0;
      err_must[r]      = '0;
      err_may[r]       = '0;
    end
    caps_possible = 1'b0;
    boot_strict   = 1'b1;
  endfunction

  // Thermal caps, failovers, hot shutdowns and mode entries freeze the loop. The test announces
  // them a little ahead, so the clear is allowed from here on and taken when its step is seen.
  function automatic void freeze(int r);
    freeze_maybe[r]  = 1'b1;
    clear_pending[r] = 1'b1;
    run_sure[r]      = 1'b0;
  endfunction

  // Power-up of a domain with a clock on the rail: one clear, then no down decision
  function automatic void hold_start(int r);
    hold[r]          = 1'b1;
    clear_pending[r] = 1'b1;
    run_sure[r]      = 1'b0;
  endfunction

  function automatic void hold_end(int r);
    hold[r] = 1'b0;
  endfunction

  // System OFF entry or hot shutdown: the next step of each rail may be its park
  function automatic void off_entry();
    for (int r = 0; r < RAILS; r++) begin
      off_pending[r] = 1'b1;
      freeze(r);
    end
  endfunction

  // Without strict mode the scoreboard takes every freeze, power-up hold and clear that it
  // cannot see as possible: down decisions and samples cut short are maybes, and a clear is
  // accepted at any step. Up, CRIT, ceiling and every step code are still checked.
  function automatic void strict_mode(bit on);
    strict = on;
  endfunction

  // POR and brownout also clear RST_CFG
  function automatic void power_on();
    rst_cfg = '0;
    cold_reset();
  endfunction

  function automatic bit wdog_cold();
    return rst_cfg[0];
  endfunction

  function automatic bit dbg_cold();
    return rst_cfg[1];
  endfunction

  function automatic void allow_caps(bit on);
    caps_possible = on;
  endfunction

  initial begin
    mismatches = 0;
    for (int r = 0; r < RAILS; r++) begin
      steps_checked[r] = 0;
      samples_seen[r]  = 0;
      decisions[r]     = 0;
    end
    strict  = 1'b0;
    rst_cfg = '0;
    cold_reset();
    boot_strict = 1'b0;
  end

  // INTERVAL STEPS
  function automatic int lower_bound(int r);
    return -int'(max_down[r]);
  endfunction

  function automatic void clear_negative(int r);
    if (want_lo[r] < 0) want_lo[r] = 0;
    if (want_hi[r] < 0) want_hi[r] = 0;
  endfunction

  function automatic int clamp_code(int value);
    if (value < 0) return 0;
    if (value > 255) return 255;
    return value;
  endfunction

  function automatic void mismatch(int r, string message);
    mismatches++;
    fail($sformatf("AVS scoreboard rail %0d: %s", r, message));
  endfunction

  // Up and CRIT decisions, with the ceiling
  function automatic void take_up(int r, bit crit, int unsigned step, bit maybe);
    int lo;
    int hi;
    lo = want_lo[r];
    hi = want_hi[r];
    if (crit) begin
      if (lo < 0) lo = 0;
      if (hi < 0) hi = 0;
    end
    lo += int'(step);
    hi += int'(step);
    if (hi > int'(max_up[r])) err_may[r][ERR_CEILING] = 1'b1;
    if (lo > int'(max_up[r]) && !maybe) err_must[r][ERR_CEILING] = 1'b1;
    if (lo > int'(max_up[r])) lo = int'(max_up[r]);
    if (hi > int'(max_up[r])) hi = int'(max_up[r]);
    if (maybe) begin
      if (lo < want_lo[r]) want_lo[r] = lo;
      if (hi > want_hi[r]) want_hi[r] = hi;
    end else begin
      want_lo[r] = lo;
      want_hi[r] = hi;
    end
    if (crit) begin
      if (maybe) err_may[r][ERR_CRIT] = 1'b1;
      else err_must[r][ERR_CRIT] = 1'b1;
    end
    run[r] = 0;
    run_sure[r] = !maybe;
    decisions[r]++;
  endfunction

  function automatic void take_down(int r, bit maybe);
    int lo;
    int hi;
    lo = want_lo[r] - 1;
    hi = want_hi[r] - 1;
    if (lo < lower_bound(r)) lo = lower_bound(r);
    if (hi < lower_bound(r)) hi = lower_bound(r);
    want_lo[r] = lo;
    if (!maybe) want_hi[r] = hi;
    run[r] = 0;
    run_sure[r] = !maybe && want_lo[r] == want_hi[r] && lo != lower_bound(r);
    decisions[r]++;
  endfunction

  // SAMPLE END
  // The boot powers every domain up, so the loop is held until a sample has every monitor's
  // answer. That sample ends the hold but need not count towards the run above HI.
  function automatic void end_sample(int r);
    bit maybe;
    bit held;
    sampling[r] = 1'b0;
    maybe = freeze_maybe[r] || (!strict && (requested[r] & ~answered[r]) != '0);
    held  = hold[r] || boot_hold[r];
    if (!abandoned[r] && requested[r] != '0 && answered[r] == requested[r]) boot_hold[r] = 1'b0;
    if (abandoned[r]) return;
    if (crit_taken[r]) return;
    if (answered[r] == '0) begin
      if (want_lo[r] < 0 && !maybe) want_lo[r] = 0;
      if (want_hi[r] < 0) want_hi[r] = 0;
      run[r] = 0;
      run_sure[r] = !maybe;
      decisions[r]++;
      return;
    end
    if (sample_min[r] < lo_code[r]) begin
      take_up(r, 1'b0, sample_step_up[r], maybe);
    end else if (sample_min[r] > hi_code[r]) begin
      run[r]++;
      if (!run_sure[r] || held || maybe || !strict) begin
        take_down(r, 1'b1);
      end else if (run[r] >= int'(sample_down_count[r])) begin
        take_down(r, 1'b0);
      end
    end else begin
      run[r] = 0;
      run_sure[r] = !maybe;
    end
    if (maybe) clear_negative(r);
  endfunction

  // SAMPLE START
  function automatic void start_sample(int r, int unsigned m);
    samples_seen[r]++;
    check(en[r], $sformatf("AVS scoreboard rail %0d: monitor %0d requested with AVS_CTRL.EN clear", r, m));
    check(!stopped[r], $sformatf("AVS scoreboard rail %0d: monitor %0d requested after a regulator timeout stopped the loop", r, m));
    check(!off_parked[r], $sformatf("AVS scoreboard rail %0d: monitor %0d requested while the rail is parked", r, m));
    check(!(vreg_req_i[r] === 1'b1 && vreg_ack_i[r] !== 1'b1),
          $sformatf("AVS scoreboard rail %0d: sample started while a regulator step runs", r));
    if (clear_pending[r] && want_lo[r] >= 0) clear_pending[r] = 1'b0;
    last_request[r] = $realtime;
    if (trim_sure(r) && !clear_pending[r] && (strict || want_lo[r] > applied_lo[r])) begin
      check(want_lo[r] == applied_lo[r],
            $sformatf("AVS scoreboard rail %0d: sample started with wanted trim %0d not yet applied (%0d)",
                      r, want_lo[r], applied_lo[r]));
    end
    freeze_maybe[r]      = 1'b0;
    off_pending[r]       = 1'b0;
    sampling[r]          = 1'b1;
    requested[r]         = '0;
    answered[r]          = '0;
    finished[r]          = '0;
    sample_min[r]        = 255;
    crit_taken[r]        = 1'b0;
    abandoned[r]         = 1'b0;
    sample_step_up[r]    = step_up[r];
    sample_down_count[r] = down_count[r];
  endfunction

  // ANSWERS
  function automatic void answer(int r, int unsigned m, int unsigned code);
    answered[r][m] = 1'b1;
    if (code < sample_min[r]) sample_min[r] = code;
    if (abandoned[r] || crit_taken[r]) return;
    if (code < crit_code[r]) begin
      crit_taken[r] = 1'b1;
      take_up(r, 1'b1, sample_step_up[r], freeze_maybe[r]);
    end
  endfunction

  // REGULATOR STEPS
  // Trims in [lo, hi] whose code VCODE[entry] + trim, clamped, equals the code seen
  function automatic bit explain(int unsigned code, int unsigned base, int lo, int hi,
                                 bit positive_only, output int found_lo, output int found_hi);
    bit found;
    found = 1'b0;
    found_lo = 0;
    found_hi = 0;
    for (int t = lo; t <= hi; t++) begin
      int trim;
      trim = (positive_only && t < 0) ? 0 : t;
      if (clamp_code(int'(base) + trim) == int'(code)) begin
        if (!found) found_lo = trim;
        found_hi = trim;
        found = 1'b1;
      end
    end
    return found;
  endfunction

  function automatic int unsigned park_entry(int r);
    for (int e = 0; e < NUM_OPPS; e++) if (reaches_ref[r][e]) return e;
    return NUM_OPPS - 1;
  endfunction

  function automatic void step_start(int r, int unsigned code);
    int lo;
    int hi;
    bit matched;
    bit trim_due;
    matched = 1'b0;
    step_code[r]  = code;
    step_acked[r] = 1'b0;

    // boot transition after a cold reset: entry 0 without a trim
    // A cold reset is announced a little before it happens, so steps and samples of the old
    // state are let through until the boot step, entry 0 without a trim
    if (boot_pending[r] && code == vcode_table[r][0]) begin
      step_kind[r]  = STEP_BOOT;
      step_entry[r] = 0;
      reset_wait[r] = 1'b0;
      return;
    end
    if (reset_wait[r] && boot_strict) begin
      step_kind[r] = STEP_NONE;
      return;
    end

    // System OFF park and exit. A freeze clears a negative trim through a step of its own
    // before the park, and both can carry the same code.
    trim_due = want_lo[r] != applied_lo[r] || want_hi[r] != applied_hi[r]
            || (clear_pending[r] && applied_lo[r] < 0);
    if (off_pending[r] && !off_parked[r] && code == vcode_table[r][park_entry(r)]
        && !(trim_due && explain(code, vcode_table[r][cur[r]], want_lo[r], want_hi[r], 1'b1, lo, hi))) begin
      step_kind[r] = STEP_PARK;
      entry_lo[r]  = applied_lo[r];
      entry_hi[r]  = applied_hi[r];
      return;
    end
    if (off_parked[r] && explain(code, vcode_table[r][cur[r]], entry_lo[r], entry_hi[r], 1'b1, lo, hi)) begin
      step_kind[r] = STEP_EXIT;
      step_lo[r]   = lo;
      step_hi[r]   = hi;
      return;
    end

    // OPP transition: VCODE[b] + max(wanted, 0)
    if (trans_pending[r] || caps_possible || !strict) begin
      for (int pass = 0; pass < 2 && !matched; pass++) begin
        for (int b = 0; b < NUM_OPPS && !matched; b++) begin
          bit candidate;
          candidate = pass == 0 ? (b == int'(opp_req[r]) && b != int'(cur[r]))
                                : ((caps_possible || !strict) && b != int'(cur[r]) && b <= int'(opp_req[r]));
          if (candidate && explain(code, vcode_table[r][b], want_lo[r], want_hi[r], 1'b1, lo, hi)) begin
            matched       = 1'b1;
            step_kind[r]  = STEP_TRANSITION;
            step_entry[r] = b;
            step_lo[r]    = lo;
            step_hi[r]    = hi;
          end
        end
      end
      if (matched) begin
        back_cur[r]  = cur[r];
        back_lo[r]   = applied_lo[r];
        back_hi[r]   = applied_hi[r];
        want_lo[r]   = step_lo[r];
        want_hi[r]   = step_hi[r];
        if (sampling[r]) abandoned[r] = 1'b1;
        return;
      end
    end

    // trim step: VCODE[cur] + wanted
    if (explain(code, vcode_table[r][cur[r]], want_lo[r], want_hi[r], 1'b0, lo, hi)) begin
      step_kind[r] = STEP_TRIM;
      step_lo[r]   = lo;
      step_hi[r]   = hi;
      want_lo[r]   = lo;
      want_hi[r]   = hi;
      // Only a CRIT answer, a freeze or a power-up clear may start a step inside a sample
      check(!sampling[r] || abandoned[r] || crit_taken[r] || hold[r] || freeze_maybe[r],
            $sformatf("AVS scoreboard rail %0d: trim step to 'h%02h while a sample runs", r, code));
      return;
    end

    // A clear with no sample seen: a freeze or power-up the test announced, or a sample with no
    // live monitor, which raises no request at all
    if ((clear_pending[r] || !strict || $realtime - last_request[r] >= real'(period_us[r]) * 1us - 50ns)
        && explain(code, vcode_table[r][cur[r]], want_lo[r], want_hi[r], 1'b1, lo, hi)) begin
      step_kind[r]     = STEP_TRIM;
      step_lo[r]       = lo;
      step_hi[r]       = hi;
      want_lo[r]       = lo;
      want_hi[r]       = hi;
      clear_pending[r] = 1'b0;
      decisions[r]++;
      return;
    end

    // Step back of an aborted raise: the old entry with a negative applied trim dropped
    if (step_kind[r] == STEP_TRANSITION
        && explain(code, vcode_table[r][back_cur[r]], back_lo[r], back_hi[r], 1'b1, lo, hi)) begin
      step_kind[r] = STEP_BACK;
      step_lo[r]   = lo;
      step_hi[r]   = hi;
      return;
    end

    // A hot shutdown parks like OFF, and its cold boot starts from the park
    if (!strict && caps_possible && !off_parked[r] && code == vcode_table[r][park_entry(r)]) begin
      step_kind[r] = STEP_PARK;
      entry_lo[r]  = applied_lo[r];
      entry_hi[r]  = applied_hi[r];
      return;
    end
    if (!strict && off_parked[r] && code == AVS_RESET_VCODE0) begin
      cold_reset();
      step_kind[r]  = STEP_BOOT;
      step_entry[r] = 0;
      return;
    end

    step_kind[r] = STEP_NONE;
    if (!en[r] && want_lo[r] == 0 && want_hi[r] == 0 && applied_lo[r] == 0 && applied_hi[r] == 0) begin
      // AVS has stayed off: the DVFS tests own the codes of this rail
      return;
    end
    mismatch(r, $sformatf("regulator code 'h%02h explains no step: OPP %0d (VCODE 'h%02h, OPP_REQ %0d), wanted trim %0d..%0d, applied %0d..%0d",
                          code, cur[r], vcode_table[r][cur[r]], opp_req[r], want_lo[r], want_hi[r],
                          applied_lo[r], applied_hi[r]));
  endfunction

  function automatic void step_settled(int r);
    step_acked[r]   = 1'b1;
    settled_code[r] = step_code[r];
    case (step_kind[r])
      STEP_BOOT: begin
        boot_pending[r] = 1'b0;
        cur[r]          = 0;
      end
      STEP_TRIM, STEP_EXIT: begin
        applied_lo[r] = step_lo[r];
        applied_hi[r] = step_hi[r];
        if (step_kind[r] == STEP_EXIT) off_parked[r] = 1'b0;
        steps_checked[r]++;
      end
      STEP_TRANSITION: begin
        cur[r]        = step_entry[r];
        applied_lo[r] = step_lo[r];
        applied_hi[r] = step_hi[r];
        if (step_entry[r] == opp_req[r]) trans_pending[r] = 1'b0;
        steps_checked[r]++;
      end
      STEP_BACK: begin
        cur[r]        = back_cur[r];
        applied_lo[r] = step_lo[r];
        applied_hi[r] = step_hi[r];
        trans_pending[r] = 1'b0;
      end
      STEP_PARK: begin
        off_parked[r] = 1'b1;
        steps_checked[r]++;
      end
      default: ;
    endcase
    if (step_kind[r] != STEP_PARK) begin
      run[r] = 0;
      if (want_lo[r] == want_hi[r]) run_sure[r] = 1'b1;
    end
  endfunction

  // A request withdrawn without an acknowledge timed out
  function automatic void step_timed_out(int r);
    case (step_kind[r])
      STEP_TRIM: if (en[r]) begin
        int old_lo;
        int old_hi;
        old_lo = applied_lo[r];
        old_hi = applied_hi[r];
        applied_lo[r] = old_lo < step_lo[r] ? old_lo : step_lo[r];
        applied_hi[r] = old_hi < step_hi[r] ? old_hi : step_hi[r];
        want_lo[r]    = applied_lo[r];
        want_hi[r]    = applied_hi[r];
        if (hold[r] || clear_pending[r]) clear_negative(r);
        stopped[r]    = 1'b1;
        err_must[r][ERR_VREG_TIMEOUT] = 1'b1;
      end
      STEP_TRANSITION: begin
        // the voltage lies between the two codes, so either trim may count as applied
        if (step_entry[r] < cur[r]) cur[r] = step_entry[r];
        if (step_lo[r] < applied_lo[r]) applied_lo[r] = step_lo[r];
        if (step_hi[r] > applied_hi[r]) applied_hi[r] = step_hi[r];
        trans_pending[r] = 1'b0;
      end
      STEP_PARK: off_parked[r] = 1'b1;
      STEP_EXIT: off_parked[r] = 1'b0;
      default: ;
    endcase
  endfunction

  // APB WRITES
  function automatic void apb_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] word);
    int r;
    if (addr >= REG_AVS_CTRL0 && addr < REG_AVS_CTRL0 + 4 * RAILS && addr[1:0] == 2'b00) begin
      r = (addr - REG_AVS_CTRL0) / 4;
      period_us[r]  = word[15:8];
      down_count[r] = word[19:16];
      step_up[r]    = word[26:24];
      stopped[r]    = 1'b0;
      if (!word[0] && en[r]) begin
        want_lo[r] = 0;
        want_hi[r] = 0;
        if (sampling[r]) abandoned[r] = 1'b1;
      end
      en[r] = word[0];
    end else if (addr >= REG_AVS_WIN0 && addr < REG_AVS_WIN0 + 4 * RAILS && addr[1:0] == 2'b00) begin
      r = (addr - REG_AVS_WIN0) / 4;
      crit_code[r] = word[7:0];
      lo_code[r]   = word[15:8];
      hi_code[r]   = word[23:16];
    end else if (addr >= REG_AVS_LIMIT0 && addr < REG_AVS_LIMIT0 + 4 * RAILS && addr[1:0] == 2'b00) begin
      r = (addr - REG_AVS_LIMIT0) / 4;
      max_down[r] = word[4:0];
      max_up[r]   = word[12:8];
    end else if (addr == REG_CPM_MASK) begin
      cpm_mask = word[NUM_CPMS-1:0];
    end else if (addr == REG_AVS_ERR) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        err_must[rail] &= ~word[4*rail +: 4];
        err_may[rail]  &= ~word[4*rail +: 4];
      end
    end else if (addr >= REG_OPP_REQ0 && addr < REG_OPP_REQ0 + 4 * RAILS && addr[1:0] == 2'b00) begin
      r = (addr - REG_OPP_REQ0) / 4;
      opp_req[r] = word[2:0];
      if (opp_req[r] != cur[r]) begin
        trans_pending[r] = 1'b1;
        freeze_maybe[r]  = 1'b1;
      end
    end else if (addr >= REG_OPP_TABLE0 && addr < REG_OPP_TABLE0 + 12'h80 * RAILS) begin
      int unsigned offset;
      offset = addr - REG_OPP_TABLE0;
      r = offset / 12'h80;
      if (offset % 16 == OPP_ENTRY_VCODE) vcode_table[r][(offset % 12'h80) / 16] = word[7:0];
      if (offset % 16 == OPP_ENTRY_PLL) begin
        reaches_ref[r][(offset % 12'h80) / 16] = int'(word[19:8]) >= int'(word[5:0]) * int'(word[26:24]);
      end
    end else if (addr == REG_SYS_MODE) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        if (word[1:0] == MODE_OFF) off_pending[rail] = 1'b1;
        freeze(rail);
      end
    end else if (addr == REG_RST_REQ) begin
      if (word[1:0] == RST_REQ_COLD) cold_reset();
    end else if (addr == REG_RST_CFG) begin
      rst_cfg = word[1:0];
    end else if (addr >= REG_THERM_TRIP0 && addr < REG_THERM_TEMP0) begin
      caps_possible = 1'b1;
    end
  endfunction

  // PIN WATCH
  logic [NUM_CPMS-1:0]  cpm_req_q = '0;
  logic [NUM_CPMS-1:0]  cpm_ack_q = '0;
  logic [NUM_RAILS-1:0] vreg_req_q = '0;
  logic [NUM_RAILS-1:0] vreg_ack_q = '0;

  always @(posedge sys_clk_i) begin
    if (!models_armed) begin
      cpm_req_q  <= cpm_req_i;
      cpm_ack_q  <= cpm_ack_i;
      vreg_req_q <= vreg_req_i;
      vreg_ack_q <= vreg_ack_i;
    end else begin
    // accepted writes
    if (psel_i === 1'b1 && penable_i === 1'b1 && pready_i === 1'b1 && pwrite_i === 1'b1
        && pslverr_i === 1'b0) begin
      apb_write(paddr_i, pwdata_i);
    end

    // regulator steps of COMPUTE and NOC
    for (int r = 0; r < RAILS; r++) begin
      if (vreg_req_i[r] === 1'b1 && vreg_req_q[r] !== 1'b1) step_start(r, vreg_code_i[r]);
      if (vreg_req_i[r] === 1'b1 && vreg_ack_i[r] === 1'b1 && vreg_ack_q[r] !== 1'b1 && !step_acked[r]) begin
        step_settled(r);
      end
      if (vreg_req_i[r] !== 1'b1 && vreg_req_q[r] === 1'b1 && !step_acked[r]) step_timed_out(r);
      if (vreg_req_i[r] !== 1'b1 && vreg_req_q[r] === 1'b1 && step_kind[r] == STEP_PARK) off_pending[r] = 1'b0;
    end

    // monitor handshakes
    for (int m = 0; m < NUM_CPMS; m++) begin
      int r;
      r = int'(cpm_rail(m));
      if (reset_wait[r] && boot_strict) continue;
      if (cpm_req_i[m] === 1'b1 && cpm_req_q[m] !== 1'b1) begin
        check(cpm_mask[m] == 1'b0, $sformatf("AVS scoreboard: masked monitor %0d requested", m));
        check(cpm_ack_i[m] !== 1'b1, $sformatf("AVS scoreboard: monitor %0d requested while its ack is high", m));
        if (!sampling[r]) start_sample(r, m);
        requested[r][m] = 1'b1;
        finished[r][m]  = 1'b0;
      end
      if (sampling[r] && requested[r][m] && !answered[r][m] && cpm_req_i[m] === 1'b1
          && cpm_ack_i[m] === 1'b1) begin
        answer(r, m, cpm_code_i[m]);
      end
      if (cpm_req_i[m] !== 1'b1 && cpm_req_q[m] === 1'b1 && sampling[r] && requested[r][m]) begin
        finished[r][m] = 1'b1;
        if (!answered[r][m] && !abandoned[r]) err_may[r][ERR_CPM_TIMEOUT] = 1'b1;
        if ((finished[r] & requested[r]) == requested[r]) end_sample(r);
      end
    end

    cpm_req_q  <= cpm_req_i;
    cpm_ack_q  <= cpm_ack_i;
    vreg_req_q <= vreg_req_i;
    vreg_ack_q <= vreg_ack_i;
    end
  end

endmodule
