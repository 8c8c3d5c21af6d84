// Reference model of activity-based power capping, scored at the activity, APB and cluster state pins.
`timescale 1ns / 1ps

module shp_ref_pcap_sb
  import shp_pkg::*;
  import shp_tb_pkg::*;
(
  input logic                                  sys_clk_i,
  input logic [NUM_CLUSTERS-1:0]               act_req_i,
  input logic [NUM_CLUSTERS-1:0]               act_ack_i,
  input logic [NUM_CLUSTERS-1:0][ACT_CNT_W-1:0] act_cnt_i,
  input logic [NUM_CLUSTERS-1:0]               normal_i,     // NORMAL with clocks and reset, as the pins tell
  input logic [NUM_CLUSTERS-1:0]               hard_off_i,   // isolated or a cluster reset asserted
  input logic [NUM_CLUSTERS-1:0]               iso_en_i,
  input logic [NUM_CLUSTERS-1:0]               main_en_i,    // main switch enable of each cluster
  input logic [NUM_CLUSTERS-1:0]               droop_i,
  input logic [NUM_CLUSTERS-1:0]               droop_en_i,
  input logic                                  vreg_req_i,   // COMPUTE regulator port
  input logic [1:0]                            pair_en_i,    // COMPUTE PLL pair enables
  input logic                                  psel_i,
  input logic                                  penable_i,
  input logic                                  pwrite_i,
  input logic [APB_ADDR_W-1:0]                 paddr_i,
  input logic [APB_DATA_W-1:0]                 pwdata_i,
  input logic [3:0]                            pstrb_i,
  input logic [APB_DATA_W-1:0]                 prdata_i,
  input logic                                  pready_i,
  input logic                                  pslverr_i
);

  localparam int DEEPEST = 7;
  localparam int MAX_CANDIDATES = 8;

  // Latencies the model allows, in sys_clk cycles
  localparam int CAPTURE_S = 3;    // ack edge to the captured count
  localparam int DECIDE_S  = 14;   // ack edge to PCAP_STAT, PCAP_EST and cap_level_o
  localparam int SLICE_S   = 16;   // ack edge to the slice synchronizers, then 4 undivided periods
  localparam int NORMAL_S  = 8;    // pins ahead of or behind the controller's view
  localparam int BUSY_S    = 4;    // handshake pins to PCAP_STAT.BUSY
  localparam int WRITE_S   = 4;    // a write takes effect around its PREADY
  localparam int STRETCH_S = 24;   // detector edge to the stretching flag in sys_clk
  localparam realtime TICK_TOL = 40ns;  // request edges around the microsecond grid
  localparam realtime STRETCH_TAIL = 12us;  // longest droop release the tests run
  localparam realtime US = 1us;

  // CONFIGURATION
  typedef struct {
    longint unsigned budget[NUM_CLUSTERS];
    int unsigned     energy[NUM_OPPS];
    int unsigned     hyst;
    int unsigned     release_count;
  } sample_cfg_t;

  cl_vec_t      en;
  int unsigned  period_us;
  int unsigned  timeout_us;
  sample_cfg_t  cfg;
  sample_cfg_t  cfg_prev;
  realtime      cfg_time;
  realtime      en_time[NUM_CLUSTERS];
  realtime      period_time;
  bit           locked;

  // One cluster's state as the model can know it. Where the pins leave a choice open (an event
  // at a window's edge, an OPP mid-change) every outcome is kept as a candidate, and a read
  // of PCAP_STAT keeps the candidates that it matches.
  typedef struct {
    int      level;
    int      run;          // -1 when unknown
    realtime changed;      // ack edge of the last level change
    bit      ramping;      // EN cleared: one lighter every period
    realtime ramp_start;
    int      ramp_from;
    int      ramp_lag;     // periods the step-down waits after a level change just before the clear
  } cand_t;

  cand_t        cands[NUM_CLUSTERS][$];
  bit           lost[NUM_CLUSTERS];        // too many outcomes: the level is not scored

  // Level transitions the pins may lag: from may on the old or new level, from must the new
  cap_window_t  windows[NUM_CLUSTERS][$];
  int unsigned  cap_version = 0;

  // HANDSHAKE AND TICK GRID
  typedef struct {
    int          cluster;
    realtime     open_rise;     // previous request edge of a continuous run, or -1
    realtime     rise;
    realtime     ack;
    logic [ACT_CNT_W-1:0] count;
    sample_cfg_t cfg_new;
    sample_cfg_t cfg_old;
    bit          cfg_unsure;
    bit          en_at_ack;
  } answer_t;

  answer_t      answers[$];
  realtime      last_rise[NUM_CLUSTERS];
  realtime      prev_rise[NUM_CLUSTERS];
  int           next_tick[NUM_CLUSTERS];
  bit           grid_valid[NUM_CLUSTERS];
  bit           open[NUM_CLUSTERS];         // request up or answer not yet withdrawn
  bit           acked[NUM_CLUSTERS];
  realtime      ack_rise_time[NUM_CLUSTERS];
  realtime      ack_fall_time[NUM_CLUSTERS];
  realtime      req_fall_time[NUM_CLUSTERS];
  realtime      pin_change[NUM_CLUSTERS];   // last edge of req or ack
  realtime      normal_since[NUM_CLUSTERS];
  realtime      break_time[NUM_CLUSTERS];   // last loss of NORMAL, or EN change
  realtime      timeout_run[NUM_CLUSTERS];  // NORMAL time with the request up and no answer
  realtime      last_iso_rise[NUM_CLUSTERS];
  realtime      last_answer[NUM_CLUSTERS];
  bit           timeout_taken[NUM_CLUSTERS];

  // Intervals that spoil or taint a window: [from, to], to < 0 while open
  typedef struct {
    realtime from;
    realtime to;
  } span_t;

  // The pins show a quiesce or P-Channel step before the controller leaves NORMAL and a clock
  // stop only after it, so only isolation and a reset are sure to spoil a window
  span_t        not_normal[NUM_CLUSTERS][$];
  span_t        hard_off[NUM_CLUSTERS][$];
  span_t        busy_sure[$];
  span_t        busy_may[$];
  span_t        throttle_sure[$];
  span_t        throttle_may[$];
  realtime      droop_rises[NUM_CLUSTERS][$];

  // OPP of the COMPUTE rail: the running one, and during a move the other one too
  int           opp_now;
  int           opp_other;

  // ERRORS, ESTIMATES AND INTERRUPT
  logic [23:0]  err_must;
  logic [23:0]  err_may;
  bit           irq_must;
  bit           irq_may;
  realtime      last_event = -1.0us;
  longint unsigned est_now[NUM_CLUSTERS][$];
  longint unsigned est_before[NUM_CLUSTERS][$];
  realtime      est_settle[NUM_CLUSTERS];
  bit           est_stale[NUM_CLUSTERS];    // an ignored answer may or may not have set it

  // Wrong estimates planted by the negative control, whose mismatches are then only counted
  longint       perturb = 0;
  bit           count_only = 1'b0;
  bit           trace = 1'b0;            // +PCAP_TRACE prints every answer

  // RESULTS
  int unsigned  mismatches = 0;
  int unsigned  reads_checked = 0;
  int unsigned  writes_checked = 0;
  int unsigned  judged = 0;
  int unsigned  opened = 0;
  int unsigned  decisions_deeper = 0;
  int unsigned  decisions_lighter = 0;
  int unsigned  ceilings = 0;
  int unsigned  overruns = 0;
  int unsigned  timeouts = 0;
  int unsigned  not_judged[5];   // first or off the grid, not NORMAL, COMPUTE busy, level changed, EN clear
  bit           active = 1'b0;
  realtime      sys_period = 2.222ns;
  realtime      last_sys_edge = 0;
  realtime      reset_until = 0;


  // Record of judged estimates per cluster for the closed-loop figures
  typedef struct {
    realtime         at;
    realtime         rise;
    longint unsigned estimate;
    int              level;      // level of the window, when the model knows it, else -1
    bit              judged;
  } sample_t;

  sample_t      history[NUM_CLUSTERS][$];

  function automatic void mismatch(string text);
    mismatches++;
    if (!count_only) fail({"pcap model: ", text});
    else if (mismatches <= 5) info({"pcap model (counted only): ", text});
  endfunction

  // An error event, sure or possible, and the interrupt cause it sets
  function automatic void error_event(int bit_index, bit sure);
    err_may[bit_index] = 1'b1;
    irq_may            = 1'b1;
    last_event         = $realtime;
    if (sure) begin
      err_must[bit_index] = 1'b1;
      irq_must            = 1'b1;
    end
  endfunction

  // ======================================================================================
  // RESET AND START
  // ======================================================================================

  function automatic void registers_reset();
    en         = '0;
    period_us  = PCAP_PERIOD_RESET;
    timeout_us = PCAP_TIMEOUT_RESET;
    cfg.hyst          = PCAP_HYST_RESET;
    cfg.release_count = PCAP_RELEASE_RESET;
    for (int e = 0; e < NUM_OPPS; e++) cfg.energy[e] = PCAP_ENERGY_RESET;
    for (int n = 0; n < NUM_CLUSTERS; n++) cfg.budget[n] = PCAP_BUDGET_RESET;
    cfg_prev    = cfg;
    cfg_time    = -1.0us;
    period_time = -1.0us;
    locked      = 1'b0;
    err_must    = '0;
    err_may     = '0;
    irq_must    = 1'b0;
    irq_may     = 1'b0;
    for (int n = 0; n < NUM_CLUSTERS; n++) en_time[n] = $realtime;
  endfunction

  function automatic void cluster_reset(int n);
    cand_t c;
    c.level      = 0;
    c.run        = 0;
    c.changed    = -1.0us;
    c.ramping    = 1'b0;
    c.ramp_start = 0;
    c.ramp_from  = 0;
    cands[n].delete();
    cands[n].push_back(c);
    lost[n]          = 1'b0;
    grid_valid[n]    = 1'b0;
    last_rise[n]     = -1.0;
    prev_rise[n]     = -1.0;
    timeout_run[n]   = 0;
    timeout_taken[n] = 1'b0;
    est_now[n]       = '{0};
    est_before[n]    = '{0};
    est_settle[n]    = 0;
    est_stale[n]     = 1'b0;
  endfunction

  // A cold reset clears every level and register. The slices take level 0 through their
  // synchronizers once the reset has passed.
  function automatic void cold_reset();
    realtime now;
    now = $realtime;
    for (int n = 0; n < NUM_CLUSTERS; n++) begin
      int hi;
      hi = level_hi(n);
      cluster_reset(n);
      windows[n].delete();
      if (hi > 0) windows[n].push_back('{now - 300ns, now + 80us, now + 80us, 0, hi});
      answers.delete();
    end
    registers_reset();
    reset_until = now + 80us;
    cap_version++;
  endfunction

  function automatic void power_on();
    cold_reset();
  endfunction

  // The tests start the model after their boot with the COMPUTE OPP then in force
  function automatic void start(int opp);
    active      = 1'b1;
    opp_now     = opp;
    opp_other   = opp;
    reset_until = $realtime;
    for (int n = 0; n < NUM_CLUSTERS; n++) begin
      normal_since[n] = normal_i[n] === 1'b1 ? $realtime - 1us : $realtime;
      break_time[n]   = $realtime;
    end
  endfunction

  // A reset whose effect the model does not follow: scoring stops until resume, which starts
  // from level 0 or any level below the deepest seen
  function automatic void pause();
    active = 1'b0;
  endfunction

  function automatic void resume(int opp);
    start(opp);
    err_may = '1;
    irq_may = 1'b1;
  endfunction

  // COMPUTE OPP moves the tests start and finish
  function automatic void opp_moving(int to);
    opp_other = to;
    busy_may.push_back('{$realtime - 20 * sys_period, -1.0});
  endfunction

  function automatic void opp_moved(int opp);
    opp_now   = opp;
    opp_other = opp;
    close_spans(busy_may, $realtime + 20 * sys_period);
  endfunction

  // Throttle windows the test declares
  function automatic void throttle_on(realtime may_on, realtime sure_on);
    throttle_may.push_back('{may_on, -1.0});
    throttle_sure.push_back('{sure_on, -1.0});
  endfunction

  function automatic void throttle_off(realtime sure_off, realtime may_off);
    close_spans(throttle_sure, sure_off);
    close_spans(throttle_may, may_off);
  endfunction

  function automatic void close_spans(ref span_t spans[$], input realtime at);
    for (int i = 0; i < spans.size(); i++) if (spans[i].to < 0) spans[i].to = at;
  endfunction

  // Whether a span meets the open interval (a, b)
  function automatic bit meets(span_t spans[$], realtime a, realtime b);
    foreach (spans[i]) begin
      realtime to;
      to = spans[i].to < 0 ? $realtime + 1ms : spans[i].to;
      if (spans[i].from < b && to > a) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ======================================================================================
  // LEVELS
  // ======================================================================================

  function automatic int level_lo(int n);
    int lo;
    lo = DEEPEST;
    foreach (cands[n][i]) if (cands[n][i].level < lo) lo = cands[n][i].level;
    return lost[n] ? 0 : lo;
  endfunction

  function automatic int level_hi(int n);
    int hi;
    hi = 0;
    foreach (cands[n][i]) if (cands[n][i].level > hi) hi = cands[n][i].level;
    return lost[n] ? DEEPEST : hi;
  endfunction

  // Level range of PCAP_STAT at a time
  function automatic void stat_range(int n, realtime t, output int lo, output int hi);
    lo = level_lo(n);
    hi = level_hi(n);
    foreach (windows[n][i]) begin
      if (t >= windows[n][i].may && t < windows[n][i].must_stat) begin
        if (windows[n][i].lo < lo) lo = windows[n][i].lo;
        if (windows[n][i].hi > hi) hi = windows[n][i].hi;
      end
    end
  endfunction

  // Level range of a slice's pattern decision at a time, with its undivided period
  function automatic void slice_range(int n, realtime t, realtime undivided, output int lo, output int hi);
    lo = level_lo(n);
    hi = level_hi(n);
    foreach (windows[n][i]) begin
      if (t >= windows[n][i].may && t < windows[n][i].must_slice + 4.0 * undivided) begin
        if (windows[n][i].lo < lo) lo = windows[n][i].lo;
        if (windows[n][i].hi > hi) hi = windows[n][i].hi;
      end
    end
  endfunction

  function automatic void add_window(int n, realtime may, realtime must_stat, realtime must_slice, int a, int b);
    cap_window_t w;
    w.may        = may;
    w.must_stat  = must_stat;
    w.must_slice = must_slice;
    w.lo         = a < b ? a : b;
    w.hi         = a < b ? b : a;
    windows[n].push_back(w);
    cap_version++;
  endfunction

  // Merges equal candidates and gives up on a cluster with too many
  function automatic void settle_candidates(int n);
    cand_t kept[$];
    foreach (cands[n][i]) begin
      bit same;
      same = 1'b0;
      foreach (kept[k]) begin
        if (kept[k].level == cands[n][i].level && kept[k].run == cands[n][i].run
            && kept[k].ramping == cands[n][i].ramping) begin
          same = 1'b1;
          if (cands[n][i].changed > kept[k].changed) kept[k].changed = cands[n][i].changed;
        end
      end
      if (!same) kept.push_back(cands[n][i]);
    end
    cands[n] = kept;
    if (cands[n].size() > MAX_CANDIDATES) begin
      lost[n] = 1'b1;
      info($sformatf("pcap model: CL%0d has more than %0d possible states, its level is no longer scored",
                     n, MAX_CANDIDATES));
    end
    cap_version++;
  endfunction

  // Level 0 everywhere: a power-down, a fault or the end of a ramp
  function automatic void drop_to_zero(int n, realtime may, realtime must);
    int hi;
    hi = level_hi(n);
    foreach (cands[n][i]) begin
      cands[n][i].level   = 0;
      cands[n][i].run     = 0;
      cands[n][i].ramping = 1'b0;
      cands[n][i].changed = $realtime;
    end
    lost[n] = 1'b0;
    if (hi > 0) add_window(n, may, must, must, 0, hi);
    settle_candidates(n);
  endfunction

  // ======================================================================================
  // DECISIONS
  // ======================================================================================

  // Level 0 removes no edge, so the release from level 1 scales by 8/7
  function automatic longint unsigned release_factor(int k);
    if (k == 1) return 8;
    return longint'((9 - k) * (9 - k));
  endfunction

  function automatic bit release_ok(longint unsigned estimate, longint unsigned budget, int hyst, int k);
    longint unsigned bound;
    longint unsigned lhs;
    longint unsigned rhs;
    bound = budget - (budget >> hyst);
    lhs   = estimate * release_factor(k);
    rhs   = bound * (release_factor(k) - 1);
    return lhs < rhs;
  endfunction

  // One outcome of a window for one candidate
  function automatic cand_t decide(cand_t c, int n, bit judge, bit tainted, sample_cfg_t setting,
                                   longint unsigned estimate, realtime ack, output bit ceiling,
                                   output bit changed);
    cand_t o;
    o       = c;
    ceiling = 1'b0;
    changed = 1'b0;
    if (!judge || c.ramping) return o;
    if (estimate > setting.budget[n]) begin
      if (c.level < DEEPEST) begin
        o.level   = c.level + 1;
        o.run     = 0;
        o.changed = ack;
        changed   = 1'b1;
      end else begin
        ceiling = 1'b1;
        o.run   = 0;
      end
    end else if (c.level == 0) begin
      o.run = 0;
    end else if (tainted || !release_ok(estimate, setting.budget[n], setting.hyst, c.level)) begin
      o.run = 0;
    end else if (c.run >= 0) begin
      o.run = c.run + 1;
      if (o.run >= int'(setting.release_count)) begin
        o.level   = c.level - 1;
        o.run     = 0;
        o.changed = ack;
        changed   = 1'b1;
      end
    end
    return o;
  endfunction

  // Whether the design judges a window: 0 no, 1 yes, 2 either
  function automatic int window_judged(answer_t a, int n, output int reason);
    realtime p;
    realtime r;
    realtime dn;
    realtime db;
    int      verdict;
    realtime c;
    p  = a.open_rise;
    r  = a.rise;
    c  = a.ack + real'(CAPTURE_S) * sys_period;
    dn = real'(NORMAL_S) * sys_period;
    db = 20.0 * sys_period;
    reason = 0;
    if (p < 0) return 0;
    if (r - p > real'(period_us) * US + TICK_TOL || r - p < real'(period_us) * US - TICK_TOL) return 0;
    // the window is judged on what happened up to the capture of its answer
    r = c;
    verdict = 1;
    if (meets(hard_off[n], p + dn, r - dn)) begin
      reason = 1;
      return 0;
    end
    if (meets(not_normal[n], p - dn, r + dn)) begin
      reason  = 1;
      verdict = 2;
    end
    if (meets(busy_sure, p + db, r - db)) begin
      reason = 2;
      return 0;
    end
    if (meets(busy_sure, p - db, r + db) || meets(busy_may, p - db, r + db)) verdict = 2;
    if (en_time[n] > p - dn && en_time[n] < r + dn) verdict = 2;
    if (period_time > p - dn && period_time < r + dn) verdict = 2;
    return verdict;
  endfunction

  // Whether the throttle ran or the stretching flag rose in a window: 0 no, 1 yes, 2 either
  function automatic int window_tainted(answer_t a, int n);
    realtime p;
    realtime r;
    realtime ds;
    int      verdict;
    p  = a.open_rise;
    r  = a.ack + real'(CAPTURE_S) * sys_period;
    ds = real'(STRETCH_S) * sys_period;
    verdict = 0;
    if (meets(throttle_may, p - ds, r + ds)) verdict = 2;
    if (meets(throttle_sure, p + ds, r - ds)) return 1;
    // a droop deeper than the cap raises the stretching flag until its release reaches the cap
    // level, which the model does not follow
    foreach (droop_rises[n][i]) begin
      realtime t;
      t = droop_rises[n][i];
      if (t > p + ds && t < r - ds && level_hi(n) < DEEPEST) return 1;
      if (t > p - STRETCH_TAIL && t < r + ds) verdict = 2;
    end
    return verdict;
  endfunction

  function automatic void process_answer(answer_t a);
    int              n;
    int              judged_verdict;
    int              taint_verdict;
    int              reason;
    bit              judged_all;
    bit              judged_any;
    longint unsigned estimates[$];
    cand_t           next[$];
    int              outcomes;
    int              ceiling_outcomes;
    int              deeper;
    int              lighter;
    sample_cfg_t     cfgs[$];
    int              hi_before;
    int              lo_before;
    n = a.cluster;
    last_answer[n] = a.ack;

    // estimates at the OPPs the capture may have seen
    cfgs.push_back(a.cfg_new);
    if (a.cfg_unsure) cfgs.push_back(a.cfg_old);
    foreach (cfgs[k]) begin
      longint unsigned e;
      e = longint'(a.count) * longint'(cfgs[k].energy[opp_now]);
      estimates.push_back(e);
      if (opp_other != opp_now) estimates.push_back(longint'(a.count) * longint'(cfgs[k].energy[opp_other]));
    end
    est_before[n] = est_now[n];
    est_now[n]    = estimates;
    if (perturb != 0) est_now[n][0] = longint'(est_now[n][0]) + perturb;
    est_settle[n] = a.ack + real'(DECIDE_S) * sys_period;
    est_stale[n]  = !a.en_at_ack;

    if (!a.en_at_ack) begin
      opened++;
      not_judged[4]++;
      return;
    end

    judged_verdict = window_judged(a, n, reason);
    taint_verdict  = window_tainted(a, n);
    judged_all     = judged_verdict == 1;
    judged_any     = judged_verdict != 0;

    hi_before = level_hi(n);
    lo_before = level_lo(n);
    outcomes = 0;
    ceiling_outcomes = 0;
    deeper  = 0;
    lighter = 0;
    foreach (cands[n][i]) begin
      cand_t c;
      int    verdict;
      c = cands[n][i];
      // a level change of this candidate up to the capture spoils the window
      verdict = judged_verdict;
      if (!(c.changed <= a.open_rise || c.changed >= a.ack)) begin
        verdict    = 0;
        judged_all = 1'b0;
        if (cands[n].size() == 1) begin
          judged_any = 1'b0;
          if (judged_verdict != 0) reason = 3;
        end
      end
      for (int j = 0; j < 2; j++) begin
        bit judge;
        judge = j == 1;
        if (judge && verdict == 0) continue;
        if (!judge && verdict == 1) continue;
        for (int t = 0; t < 2; t++) begin
          bit tainted;
          tainted = t == 1;
          if (tainted && taint_verdict == 0) continue;
          if (!tainted && taint_verdict == 1) continue;
          foreach (cfgs[k]) begin
            foreach (estimates[e]) begin
              cand_t o;
              bit    ceiling;
              bit    changed;
              longint unsigned estimate;
              estimate = estimates[e];
              if (perturb != 0 && e == 0) estimate = longint'(estimate) + perturb;
              o = decide(c, n, judge, tainted, cfgs[k], estimate, a.ack, ceiling, changed);
              outcomes++;
              if (ceiling) ceiling_outcomes++;
              if (changed && o.level > c.level) deeper++;
              if (changed && o.level < c.level) lighter++;
              next.push_back(o);
            end
          end
        end
      end
    end
    if (judged_any) judged++;
    else begin
      opened++;
      not_judged[reason]++;
    end
    if (next.size() == 0) begin
      // a candidate whose level changed in the window is certain not to be judged
      foreach (cands[n][i]) next.push_back(cands[n][i]);
    end
    cands[n] = next;
    settle_candidates(n);

    begin
      sample_t s;
      s.at       = a.ack;
      s.rise     = a.rise;
      s.estimate = estimates[0];
      s.level    = lo_before == hi_before && !lost[n] ? lo_before : -1;
      s.judged   = judged_all;
      history[n].push_back(s);
      if (history[n].size() > 400) void'(history[n].pop_front());
    end
    if (deeper > 0) decisions_deeper++;
    if (lighter > 0) decisions_lighter++;

    if (trace) begin
      info($sformatf("pcap model: CL%0d answer at %0t, count %0d, estimate %0d, budget %0d, judged %0d, tainted %0d, levels %0d..%0d to %0d..%0d",
                     n, a.ack, a.count, estimates[0], a.cfg_new.budget[n], judged_verdict, taint_verdict, lo_before,
                     hi_before, level_lo(n), level_hi(n)));
    end

    // the transition the pins may show from the ack edge on
    if (level_lo(n) != lo_before || level_hi(n) != hi_before || deeper > 0 || lighter > 0) begin
      int lo_after;
      int hi_after;
      lo_after = level_lo(n) < lo_before ? level_lo(n) : lo_before;
      hi_after = level_hi(n) > hi_before ? level_hi(n) : hi_before;
      add_window(n, a.ack - 300ns, a.ack + real'(DECIDE_S) * sys_period,
                 a.ack + real'(SLICE_S) * sys_period, lo_after, hi_after);
    end

    if (ceiling_outcomes > 0) begin
      ceilings++;
      error_event(n, ceiling_outcomes == outcomes);
    end
  endfunction

  // ======================================================================================
  // EN CLEARED: ONE LEVEL LIGHTER EVERY PERIOD
  // ======================================================================================

  function automatic void start_ramp(int n, realtime at);
    cand_t extra[$];
    foreach (cands[n][i]) begin
      bit recent;
      if (cands[n][i].level == 0 || cands[n][i].ramping) continue;

      // A level that changed after the tick before the clear skips the first tick. Within a
      // period of the clear the pins cannot tell which side of that tick it landed, so both
      // outcomes are kept.
      recent = (at - cands[n][i].changed) < real'(period_us) * US + TICK_TOL;
      cands[n][i].ramping    = 1'b1;
      cands[n][i].ramp_start = at;
      cands[n][i].ramp_from  = cands[n][i].level;
      cands[n][i].ramp_lag   = 0;
      if (recent) begin
        cand_t c;
        c = cands[n][i];
        c.ramp_lag = 1;
        extra.push_back(c);
      end
      for (int k = 1; k <= cands[n][i].ramp_from; k++) begin
        realtime may;
        realtime must;
        may  = at + real'(k - 1) * real'(period_us) * US - TICK_TOL;
        must = at + real'(k + (recent ? 1 : 0)) * real'(period_us) * US + TICK_TOL
             + real'(DECIDE_S) * sys_period;
        add_window(n, may, must, must, cands[n][i].ramp_from - k, cands[n][i].ramp_from - k + 1);
      end
    end
    foreach (extra[i]) cands[n].push_back(extra[i]);
    settle_candidates(n);
  endfunction

  // EN set again stops a ramp at the level it has reached, or the next one down
  function automatic void stop_ramp(int n, realtime at);
    cand_t extra[$];
    foreach (cands[n][i]) begin
      if (!cands[n][i].ramping) continue;
      cands[n][i].ramping = 1'b0;
      cands[n][i].run     = -1;
      if (cands[n][i].level > 0) begin
        cand_t c;
        c = cands[n][i];
        c.level--;
        extra.push_back(c);
      end
    end
    foreach (extra[i]) cands[n].push_back(extra[i]);
    for (int i = windows[n].size() - 1; i >= 0; i--) if (windows[n][i].may > at) windows[n].delete(i);
    settle_candidates(n);
  endfunction

  function automatic void ramp_step(int n);
    realtime now;
    bit      moved;
    now   = $realtime;
    moved = 1'b0;
    foreach (cands[n][i]) begin
      cand_t c;
      int    steps;
      c = cands[n][i];
      if (!c.ramping) continue;
      steps = int'($floor((now - c.ramp_start - TICK_TOL - real'(DECIDE_S) * sys_period) / (real'(period_us) * US)))
            - c.ramp_lag;
      if (steps > c.ramp_from) steps = c.ramp_from;
      if (steps > 0 && c.ramp_from - steps < c.level) begin
        cands[n][i].level   = c.ramp_from - steps;
        cands[n][i].run     = 0;
        cands[n][i].changed = now;
        moved = 1'b1;
      end
      if (cands[n][i].level == 0) cands[n][i].ramping = 1'b0;
    end
    if (moved) settle_candidates(n);
  endfunction

  // ======================================================================================
  // TICKS, OVERRUN AND TIMEOUT
  // ======================================================================================

  function automatic bit continuous(int n, realtime since);
    return en[n] && normal_i[n] === 1'b1 && break_time[n] < since - real'(NORMAL_S) * sys_period
        && period_time < since;
  endfunction

  function automatic void tick_check(int n);
    realtime now;
    realtime tick;
    realtime closed_at;
    now = $realtime;
    if (!grid_valid[n]) return;
    tick = last_rise[n] + real'(next_tick[n]) * real'(period_us) * US;
    if (now < tick + TICK_TOL) return;
    if (!continuous(n, last_rise[n]) || break_time[n] > tick - TICK_TOL - real'(NORMAL_S) * sys_period) begin
      grid_valid[n] = 1'b0;
      if (open[n] || act_ack_i[n] === 1'b1) error_event(16 + n, 1'b0);
      return;
    end
    closed_at = open[n] ? now + 1us : ack_fall_time[n] + real'(BUSY_S) * sys_period;
    if (closed_at < tick - TICK_TOL) begin
      mismatch($sformatf("CL%0d: no request at the tick %0.3f us after the last, with the handshake closed",
                         n, (tick - last_rise[n]) / 1us));
      grid_valid[n] = 1'b0;
      return;
    end
    if (closed_at > tick + TICK_TOL) begin
      overruns++;
      error_event(16 + n, 1'b1);
    end else error_event(16 + n, 1'b0);
    next_tick[n]++;
  endfunction

  function automatic void timeout_check(int n);
    realtime now;
    now = $realtime;
    if (!open[n] || acked[n] || timeout_taken[n]) return;
    if (normal_i[n] === 1'b1 && now - normal_since[n] > real'(NORMAL_S) * sys_period) timeout_run[n] += sys_period;
    if (now - last_rise[n] > real'(timeout_us) * US - 1.2us) error_event(8 + n, 1'b0);
    if (timeout_run[n] > real'(timeout_us) * US + 1.2us) begin
      timeouts++;
      timeout_taken[n] = 1'b1;
      error_event(8 + n, 1'b1);
    end
  endfunction

  // ======================================================================================
  // PINS
  // ======================================================================================

  function automatic void req_rise(int n);
    realtime now;
    now = $realtime;
    if (act_ack_i[n] === 1'b1) mismatch($sformatf("CL%0d: request raised while the ack is high", n));
    if (!en[n] && now - en_time[n] > real'(WRITE_S) * sys_period) mismatch($sformatf("CL%0d: request with EN clear", n));
    if (hard_off_i[n] === 1'b1) mismatch($sformatf("CL%0d: request while isolated or in reset", n));
    if (grid_valid[n] && continuous(n, last_rise[n])) begin
      realtime due;
      due = last_rise[n] + real'(next_tick[n]) * real'(period_us) * US;
      if (now > due + TICK_TOL || now < due - TICK_TOL) begin
        mismatch($sformatf("CL%0d: request %0.3f us after the last, off its %0d us tick grid", n,
                           (now - last_rise[n]) / 1us, period_us));
      end
    end
    prev_rise[n]     = last_rise[n];
    last_rise[n]     = now;
    next_tick[n]     = 1;
    grid_valid[n]    = 1'b1;
    open[n]          = 1'b1;
    acked[n]         = 1'b0;
    ack_fall_time[n] = -1.0;
    timeout_run[n]   = 0;
    timeout_taken[n] = 1'b0;
    pin_change[n]    = now;
  endfunction

  function automatic void ack_rise(int n);
    answer_t a;
    realtime now;
    now = $realtime;
    pin_change[n] = now;
    if (!open[n] || act_req_i[n] !== 1'b1) begin
      mismatch($sformatf("CL%0d: answer with no request up", n));
      return;
    end
    acked[n]         = 1'b1;
    ack_rise_time[n] = now;
    a.cluster    = n;
    a.rise       = last_rise[n];
    a.open_rise  = prev_rise[n];
    a.ack        = now;
    a.count      = act_cnt_i[n];
    a.cfg_new    = cfg;
    a.cfg_old    = cfg_prev;
    a.cfg_unsure = cfg_time > last_rise[n] - real'(WRITE_S) * sys_period;
    if (cfg_time > last_rise[n] + real'(WRITE_S) * sys_period) a.cfg_new = cfg_prev;
    a.en_at_ack  = en[n] || now - en_time[n] < real'(WRITE_S) * sys_period;
    answers.push_back(a);
  endfunction

  function automatic void answers_due();
    // An answer is decided in the cycle after its ack is seen, ahead of the design's level
    // register, so that the slices are never scored on a level the model has not yet taken
    while (answers.size() > 0 && $realtime > answers[0].ack + 0.5 * sys_period) begin
      process_answer(answers.pop_front());
    end
  endfunction

  // A cluster entering POWEROFF drops its level; the pins show isolation first and the switch
  // opening last
  function automatic void main_off(int n);
    if (level_hi(n) > 0 || lost[n]) begin
      drop_to_zero(n, last_iso_rise[n], $realtime + 20.0 * sys_period);
    end
  endfunction

  // ======================================================================================
  // REGISTERS
  // ======================================================================================

  function automatic bit pcap_address(logic [APB_ADDR_W-1:0] addr);
    return addr >= 12'hB00 && addr < 12'hC00;
  endfunction

  function automatic bit in_bank(logic [APB_ADDR_W-1:0] addr, logic [APB_ADDR_W-1:0] base);
    return addr >= base && addr < base + 4 * NUM_CLUSTERS;
  endfunction

  function automatic bit mapped(logic [APB_ADDR_W-1:0] addr);
    if (addr[1:0] != 2'b00) return 1'b0;
    if (addr == REG_PCAP_CTRL || addr == REG_PCAP_ERR) return 1'b1;
    return in_bank(addr, REG_PCAP_ENERGY0) || in_bank(addr, REG_PCAP_BUDGET0) || in_bank(addr, REG_PCAP_STAT0)
        || in_bank(addr, REG_PCAP_EST0);
  endfunction

  function automatic logic [31:0] ctrl_word();
    return {8'(timeout_us), 4'(cfg.hyst), 4'(cfg.release_count), 8'(period_us), 8'(en)};
  endfunction

  function automatic bit write_refused(logic [APB_ADDR_W-1:0] addr, logic [31:0] word);
    if (!mapped(addr)) return 1'b1;
    if (in_bank(addr, REG_PCAP_STAT0) || in_bank(addr, REG_PCAP_EST0)) return 1'b1;
    if (addr == REG_PCAP_ERR) return 1'b0;
    if (locked) return 1'b1;
    if (addr == REG_PCAP_CTRL) return word[15:8] == 0 || word[19:16] == 0 || word[23:20] == 0 || word[31:24] == 0;
    return 1'b0;
  endfunction

  function automatic void apply_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] word);
    realtime now;
    now = $realtime;
    if (addr == REG_LOCK && word[LOCK_PCAP]) locked = 1'b1;
    if (addr == REG_IRQ_STATUS && word[IRQ_PCAP]) begin
      // an event a few cycles old may reach IRQ_STATUS after the clear
      irq_must = 1'b0;
      irq_may  = now - last_event < 12.0 * sys_period;
    end
    if (!pcap_address(addr)) return;
    if (addr == REG_PCAP_CTRL) begin
      cl_vec_t old;
      old = en;
      if (word[15:8] != 8'(period_us)) period_time = now;
      period_us  = word[15:8];
      timeout_us = word[31:24];
      if (word[23:20] != 4'(cfg.hyst) || word[19:16] != 4'(cfg.release_count)) begin
        cfg_prev = cfg;
        cfg_time = now;
      end
      cfg.release_count = word[19:16];
      cfg.hyst          = word[23:20];
      en                = word[7:0];
      for (int n = 0; n < NUM_CLUSTERS; n++) begin
        if (old[n] == en[n]) continue;
        en_time[n]    = now;
        break_time[n] = now;
        if (!en[n]) start_ramp(n, now);
        else stop_ramp(n, now);
      end
    end else if (addr == REG_PCAP_ERR) begin
      err_must &= ~word[23:0];
      err_may  &= ~word[23:0];
    end else if (in_bank(addr, REG_PCAP_ENERGY0)) begin
      cfg_prev = cfg;
      cfg_time = now;
      cfg.energy[(addr - REG_PCAP_ENERGY0) / 4] = word[7:0];
    end else if (in_bank(addr, REG_PCAP_BUDGET0)) begin
      cfg_prev = cfg;
      cfg_time = now;
      cfg.budget[(addr - REG_PCAP_BUDGET0) / 4] = word;
    end
  endfunction

  function automatic bit est_matches(int n, logic [31:0] value);
    bit found;
    found = 1'b0;
    foreach (est_now[n][i]) if (value === 32'(est_now[n][i])) found = 1'b1;
    if ($realtime < est_settle[n] || est_stale[n]) begin
      foreach (est_before[n][i]) if (value === 32'(est_before[n][i])) found = 1'b1;
    end
    return found;
  endfunction

  // PCAP_STAT of a cluster: the level range, and the candidates that the value leaves
  function automatic void stat_read(int n, logic [31:0] value);
    realtime now;
    int      lo;
    int      hi;
    int      lo_early;
    int      hi_early;
    int      level;
    int      run;
    bit      changing;
    now   = $realtime;
    level = value[2:0];
    run   = value[7:4];
    stat_range(n, now, lo, hi);
    stat_range(n, now - 6.0 * sys_period, lo_early, hi_early);
    if (lo_early < lo) lo = lo_early;
    if (hi_early > hi) hi = hi_early;
    if (level < lo || level > hi) begin
      mismatch($sformatf("PCAP_STAT[%0d].LEVEL = %0d, expected %0d to %0d", n, level, lo, hi));
    end
    changing = lo != hi || now - last_answer[n] < real'(DECIDE_S + 6) * sys_period;
    foreach (answers[i]) if (answers[i].cluster == n) changing = 1'b1;

    // a settled read keeps the candidates it matches
    if (!changing && !lost[n]) begin
      cand_t kept[$];
      foreach (cands[n][i]) begin
        if (cands[n][i].level != level) continue;
        if (level > 0 && cands[n][i].run >= 0 && !cands[n][i].ramping
            && now - cands[n][i].changed > real'(DECIDE_S) * sys_period && cands[n][i].run != run) continue;
        kept.push_back(cands[n][i]);
      end
      if (kept.size() == 0) begin
        if (cands[n].size() == 1 && cands[n][0].run >= 0 && level > 0) begin
          mismatch($sformatf("PCAP_STAT[%0d].RUN = %0d, expected %0d at level %0d", n, run, cands[n][0].run, level));
        end else begin
          mismatch($sformatf("PCAP_STAT[%0d] = 'h%03h matches no outcome the model allows", n, value[11:0]));
        end
      end else if (kept.size() < cands[n].size()) begin
        cands[n] = kept;
        settle_candidates(n);
      end
    end

    // BUSY follows the handshake pins after their synchronizers
    if (now - pin_change[n] > real'(BUSY_S + 4) * sys_period) begin
      bit busy;
      busy = act_req_i[n] === 1'b1 || act_ack_i[n] === 1'b1;
      if (value[8] !== busy) mismatch($sformatf("PCAP_STAT[%0d].BUSY = %b, request %b, ack %b", n, value[8],
                                                act_req_i[n], act_ack_i[n]));
    end
  endfunction

  function automatic void read_checked(logic [APB_ADDR_W-1:0] addr, logic [31:0] value);
    realtime now;
    now = $realtime;
    reads_checked++;
    if (addr == REG_PCAP_CTRL) begin
      if (value !== ctrl_word()) mismatch($sformatf("PCAP_CTRL = 'h%08h, expected 'h%08h", value, ctrl_word()));
    end else if (addr == REG_PCAP_ERR) begin
      logic [31:0] mask;
      mask = ~{8'h00, err_may & ~err_must};
      if (now < reset_until) mask = 32'hFF00_0000;
      if ((value & mask) !== ({8'h00, err_must} & mask)) begin
        mismatch($sformatf("PCAP_ERR = 'h%06h, expected 'h%06h under mask 'h%06h", value, err_must, mask[23:0]));
      end
      // a bit read set inside its window has been set
      for (int b = 0; b < 24; b++) if (value[b] === 1'b1 && err_may[b]) err_must[b] = 1'b1;
    end else if (in_bank(addr, REG_PCAP_ENERGY0)) begin
      int e;
      e = (addr - REG_PCAP_ENERGY0) / 4;
      if (value !== 32'(cfg.energy[e])) mismatch($sformatf("PCAP_ENERGY[%0d] = 'h%08h, expected 'h%02h", e, value, cfg.energy[e]));
    end else if (in_bank(addr, REG_PCAP_BUDGET0)) begin
      int n;
      n = (addr - REG_PCAP_BUDGET0) / 4;
      if (value !== 32'(cfg.budget[n])) mismatch($sformatf("PCAP_BUDGET[%0d] = 'h%08h, expected 'h%08h", n, value, cfg.budget[n]));
    end else if (in_bank(addr, REG_PCAP_STAT0)) begin
      int n;
      n = (addr - REG_PCAP_STAT0) / 4;
      if (value[31:9] !== '0 || value[3] !== 1'b0) mismatch($sformatf("PCAP_STAT[%0d] = 'h%08h has reserved bits set", n, value));
      if (now >= reset_until) stat_read(n, value);
    end else if (in_bank(addr, REG_PCAP_EST0)) begin
      int n;
      n = (addr - REG_PCAP_EST0) / 4;
      if (now >= reset_until && !est_matches(n, value)) begin
        mismatch($sformatf("PCAP_EST[%0d] = 'h%08h, expected one of %p", n, value, est_now[n]));
      end
    end
  endfunction

  // ======================================================================================
  // PIN WATCH
  // ======================================================================================

  logic [NUM_CLUSTERS-1:0] req_q = '0;
  logic [NUM_CLUSTERS-1:0] ack_q = '0;
  logic [NUM_CLUSTERS-1:0] normal_q = '0;
  logic [NUM_CLUSTERS-1:0] main_q = '0;
  logic [NUM_CLUSTERS-1:0] iso_q = '0;
  logic [NUM_CLUSTERS-1:0] droop_q = '0;
  bit                      hard_q[NUM_CLUSTERS] = '{default: 1'b0};
  logic                    busy_q = 1'b0;
  logic                    vreg_q = 1'b0;

  for (genvar n = 0; n < NUM_CLUSTERS; n++) begin : g_drop
    always @(posedge droop_i[n]) begin
      if (models_armed && active && droop_en_i[n] === 1'b1) begin
        droop_rises[n].push_back($realtime);
        if (droop_rises[n].size() > 16) void'(droop_rises[n].pop_front());
      end
    end
  end

  always @(posedge sys_clk_i) begin
    realtime now;
    now = $realtime;
    if (last_sys_edge > 0 && now - last_sys_edge < 100ns) sys_period = now - last_sys_edge;
    last_sys_edge = now;
    if (models_armed && active) begin
      for (int n = 0; n < NUM_CLUSTERS; n++) begin
        // cluster state
        if (normal_i[n] !== normal_q[n]) begin
          if (normal_i[n] === 1'b1) begin
            normal_since[n] = now;
            close_one(n, now);
          end else begin
            not_normal[n].push_back('{now, -1.0});
            if (not_normal[n].size() > 16) void'(not_normal[n].pop_front());
          end
          break_time[n] = now;
        end
        if ((hard_off_i[n] === 1'b1) !== hard_q[n]) begin
          if (hard_off_i[n] === 1'b1) begin
            hard_off[n].push_back('{now, -1.0});
            if (hard_off[n].size() > 16) void'(hard_off[n].pop_front());
          end else close_spans(hard_off[n], now);
        end
        hard_q[n] = hard_off_i[n] === 1'b1;
        if (iso_en_i[n] === 1'b1 && iso_q[n] !== 1'b1) last_iso_rise[n] = now;
        if (main_en_i[n] !== 1'b1 && main_q[n] === 1'b1) main_off(n);

        // handshake
        if (act_req_i[n] === 1'b1 && req_q[n] !== 1'b1) req_rise(n);
        if (act_req_i[n] !== 1'b1 && req_q[n] === 1'b1) begin
          req_fall_time[n] = now;
          pin_change[n]    = now;
          if (!acked[n] && now >= reset_until) mismatch($sformatf("CL%0d: request withdrawn before its answer", n));
          if (now < reset_until) open[n] = 1'b0;
        end
        if (act_ack_i[n] === 1'b1 && ack_q[n] !== 1'b1) ack_rise(n);
        if (act_ack_i[n] !== 1'b1 && ack_q[n] === 1'b1) begin
          pin_change[n] = now;
          if (act_req_i[n] === 1'b1 && iso_en_i[n] !== 1'b1 && main_en_i[n] === 1'b1) begin
            mismatch($sformatf("CL%0d: ack fell with the request up", n));
          end
          ack_fall_time[n] = now;
          open[n] = 1'b0;
        end
        // a clamped ack closes the handshake on the cluster's side only
        if (iso_en_i[n] === 1'b1 && act_req_i[n] !== 1'b1 && open[n] && acked[n]) begin
          open[n] = 1'b0;
          ack_fall_time[n] = now;
        end
        tick_check(n);
        timeout_check(n);
        ramp_step(n);
      end
      req_q    <= act_req_i;
      ack_q    <= act_ack_i;
      normal_q <= normal_i;
      main_q   <= main_en_i;
      iso_q    <= iso_en_i;

      // COMPUTE transitions: both PLLs of the pair running is a move for sure, a regulator
      // step may be one
      if ((pair_en_i === 2'b11) !== busy_q) begin
        if (pair_en_i === 2'b11) busy_sure.push_back('{now, -1.0});
        else close_spans(busy_sure, now);
      end
      busy_q <= pair_en_i === 2'b11;
      if ((vreg_req_i === 1'b1) !== vreg_q) begin
        if (vreg_req_i === 1'b1) busy_may.push_back('{now - 20.0 * sys_period, -1.0});
        else close_spans(busy_may, now + 20.0 * sys_period);
      end
      vreg_q <= vreg_req_i === 1'b1;

      // bus
      if (psel_i === 1'b1 && penable_i === 1'b1 && pready_i === 1'b1) begin
        if (pwrite_i === 1'b1) begin
          bit refused;
          refused = write_refused(paddr_i, pwdata_i) || pstrb_i !== 4'hF;
          if (pcap_address(paddr_i)) begin
            writes_checked++;
            if (pslverr_i !== refused) begin
              mismatch($sformatf("write 'h%03h = 'h%08h answered PSLVERR %b, expected %b", paddr_i, pwdata_i,
                                 pslverr_i, refused));
            end
          end
          if (pslverr_i !== 1'b1) apply_write(paddr_i, pwdata_i);
        end else if (pcap_address(paddr_i)) begin
          if (pslverr_i !== !mapped(paddr_i)) begin
            mismatch($sformatf("read 'h%03h answered PSLVERR %b, expected %b", paddr_i, pslverr_i, !mapped(paddr_i)));
          end else if (mapped(paddr_i)) read_checked(paddr_i, prdata_i);
        end else if (paddr_i == REG_IRQ_STATUS && now >= reset_until) begin
          if (irq_must && prdata_i[IRQ_PCAP] !== 1'b1) mismatch("IRQ_STATUS.PCAP clear after a PCAP_ERR event");
          if (!irq_may && !irq_must && prdata_i[IRQ_PCAP] !== 1'b0) mismatch("IRQ_STATUS.PCAP set with no PCAP_ERR event");
        end
      end
      answers_due();
      prune();
    end else begin
      // the pins are followed while the model rests, so that it resumes on their present state
      for (int n = 0; n < NUM_CLUSTERS; n++) begin
        open[n]       = act_req_i[n] === 1'b1 || act_ack_i[n] === 1'b1;
        acked[n]      = act_ack_i[n] === 1'b1;
        grid_valid[n] = 1'b0;
        hard_q[n]     = hard_off_i[n] === 1'b1;
      end
      req_q    <= act_req_i;
      ack_q    <= act_ack_i;
      normal_q <= normal_i;
      main_q   <= main_en_i;
      iso_q    <= iso_en_i;
    end
  end

  function automatic void close_one(int n, realtime at);
    close_spans(not_normal[n], at);
  endfunction

  function automatic void prune();
    realtime now;
    now = $realtime;
    for (int n = 0; n < NUM_CLUSTERS; n++) begin
      for (int i = windows[n].size() - 1; i >= 0; i--) begin
        if (windows[n][i].must_slice + 2us < now && windows[n][i].must_stat + 2us < now) begin
          windows[n].delete(i);
          cap_version++;
        end
      end
    end
  endfunction

  // ======================================================================================
  // QUERIES FOR THE TESTS
  // ======================================================================================

  // The level when the model is sure of it, else -1
  function automatic int level_of(int n);
    int lo;
    int hi;
    stat_range(n, $realtime, lo, hi);
    return lo == hi ? lo : -1;
  endfunction

  function automatic longint unsigned budget_of(int n);
    return cfg.budget[n];
  endfunction

  function automatic bit err_expected(int bit_index);
    return err_must[bit_index];
  endfunction

  function automatic void clear_history(int n);
    history[n].delete();
  endfunction

  // START STATE
  initial begin
    trace = $test$plusargs("PCAP_TRACE");
    registers_reset();
    for (int n = 0; n < NUM_CLUSTERS; n++) begin
      cluster_reset(n);
      windows[n].delete();
      open[n]          = 1'b0;
      acked[n]         = 1'b0;
      ack_fall_time[n] = -1.0;
      ack_rise_time[n] = -1.0;
      req_fall_time[n] = -1.0;
      pin_change[n]    = 0;
      normal_since[n]  = 0;
      break_time[n]    = 0;
      last_iso_rise[n] = 0;
      last_answer[n]   = -1.0us;
    end
    foreach (not_judged[i]) not_judged[i] = 0;
    opp_now   = 0;
    opp_other = 0;
  end

endmodule
