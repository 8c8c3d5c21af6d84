// Reference model of droop-triggered clock stretching, scored at the detector, regulator, APB and
// COMPUTE clock pins.
`timescale 1ns / 1ps

module shp_ref_droop_sb
  import shp_pkg::*;
  import shp_tb_pkg::*;
(
  input logic                                  sys_clk_i,
  input logic [NUM_CLUSTERS-1:0]               droop_i,
  input logic [NUM_CLUSTERS-1:0]               droop_en_i,
  input logic [NUM_CLUSTERS-1:0][VCODE_W-1:0]  droop_thresh_i,
  input logic                                  vreg_req_i,    // COMPUTE regulator port
  input logic [VCODE_W-1:0]                    vreg_code_i,
  input logic                                  vreg_ack_i,
  input logic [NUM_CLUSTERS-1:0]               iso_en_i,
  input logic [NUM_CLUSTERS-1:0]               normal_i,      // cluster NORMAL as far as the pins tell
  input logic [2*NUM_CLUSTERS-1:0]             slice_clk_i,   // CL0_CORE..CL7_CORE, CL0_MEM..CL7_MEM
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

  localparam int unsigned SLICES = 2 * NUM_CLUSTERS;
  localparam int          DEEPEST = 7;

  // Latencies the model allows, in sys_clk cycles (S) and undivided periods (U)
  localparam int          SYNC_MIN_U    = 1;    // pin edge to the slice decision, earliest
  localparam int          SYNC_MAX_U    = 4;    // pin fall to the slice decision, latest
  localparam int          CFG_BEFORE_S  = 3;    // a write takes effect before PREADY
  localparam int          CFG_AFTER_S   = 6;    // register to the slice synchronizers
  localparam int          CFG_AFTER_U   = 6;    // synchronizers and two equal samples
  localparam int          EVENT_S       = 8;    // detector edge to DROOP_CNT, latest
  localparam int          PIN_S         = 4;    // register or rail change to droop_en_o and droop_thresh_o
  localparam int          ACK_S         = 7;    // regulator ack to droop_thresh_o
  localparam int          NORMAL_S      = 8;    // pins ahead of or behind the controller state
  localparam int          STAT_S        = 6;    // flag synchronizers into sys_clk

  // REGISTER COPIES
  cl_vec_t                  en;
  bit                       evt_ie;
  int unsigned              hold;
  int unsigned              step;
  int unsigned              limit_us;
  int unsigned              margin[NUM_CLUSTERS];
  bit                       locked;
  bit                       irq_enable;
  realtime                  cfg_time;        // last write of HOLD, STEP or EN
  realtime                  margin_time[NUM_CLUSTERS];

  // EN as the slices see it: the value and the window of its last change
  cl_vec_t                  en_old;
  realtime                  en_change_lo[NUM_CLUSTERS];
  realtime                  en_change_hi[NUM_CLUSTERS];

  // EVENTS AND ERRORS
  int unsigned              count_lo[NUM_CLUSTERS];
  int unsigned              count_hi[NUM_CLUSTERS];
  realtime                  count_clear_time[NUM_CLUSTERS];
  int unsigned              events_seen[NUM_CLUSTERS];
  int unsigned              events_counted[NUM_CLUSTERS];
  cl_vec_t                  err_must;
  cl_vec_t                  err_may;
  bit                       irq_must;
  bit                       irq_may;
  realtime                  irq_clear_time;
  realtime                  level_change[NUM_CLUSTERS];
  realtime                  stuck_from[NUM_CLUSTERS];     // high and NORMAL since, or -1
  bit                       stuck_taken[NUM_CLUSTERS];    // the episode already set STUCK
  bit                       stuck_maybe[NUM_CLUSTERS];    // NORMAL unsure during the episode
  bit                       stuck_cleared[NUM_CLUSTERS];  // cleared while the set was unsure
  realtime                  normal_change[NUM_CLUSTERS];
  realtime                  reset_until;                  // unsure after an announced reset

  // Each detector rise is classed a few cycles later, once the pins around it have settled:
  // counted when the cluster was NORMAL the whole time, either when that is unsure
  typedef struct {
    realtime at;
    int      cluster;
  } rise_t;

  rise_t                    rises[$];
  int unsigned              pending_fifo[NUM_CLUSTERS];   // rises not classed yet
  realtime                  last_rise_time[NUM_CLUSTERS];
  realtime                  last_classed[NUM_CLUSTERS];
  realtime                  last_fall_time[NUM_CLUSTERS];
  realtime                  fall_times[NUM_CLUSTERS][$];
  realtime                  normal_since[NUM_CLUSTERS];
  int unsigned              hold_prev;
  int unsigned              step_prev;

  // The test may state a cluster's state where the pins cannot: -1 from the pins, 1 NORMAL,
  // 0 not NORMAL
  int                       hint_normal[NUM_CLUSTERS];

  // THRESHOLDS
  int unsigned              rail_code;
  logic [VCODE_W-1:0]       thresh_allowed[NUM_CLUSTERS][$];
  realtime                  thresh_unsure_until[NUM_CLUSTERS];
  realtime                  en_unsure_until[NUM_CLUSTERS];

  // RESULTS
  int unsigned              mismatches = 0;
  int unsigned              reads_checked = 0;
  int unsigned              writes_checked = 0;
  int unsigned              thresh_checked = 0;
  bit                       active = 1'b0;   // the droop tests start the model after their boot
  realtime                  sys_period = 2.222ns;
  realtime                  last_sys_edge = 0;

  function automatic void mismatch(string text);
    mismatches++;
    fail({"droop model: ", text});
  endfunction

  function automatic int unsigned cluster_of(int s);
    return s % NUM_CLUSTERS;
  endfunction

  function automatic int unsigned threshold(int n);
    return rail_code > margin[n] ? rail_code - margin[n] : 0;
  endfunction

  // RESET STATE
  function automatic void registers_reset();
    en       = '0;
    evt_ie   = 1'b0;
    hold     = DROOP_HOLD_RESET;
    step     = DROOP_STEP_RESET;
    limit_us = DROOP_LIMIT_US_RESET;
    locked   = 1'b0;
    irq_enable = 1'b0;
    err_must = '0;
    err_may  = '0;
    irq_must = 1'b0;
    irq_may  = 1'b0;
    irq_clear_time = $realtime;
    cfg_time = $realtime;
    for (int n = 0; n < NUM_CLUSTERS; n++) begin
      margin[n]          = DROOP_MARGIN_RESET;
      margin_time[n]     = $realtime;
      count_lo[n]        = 0;
      count_hi[n]        = 0;
      count_clear_time[n] = $realtime;
      stuck_taken[n]     = 1'b0;
      stuck_cleared[n]   = 1'b0;
      en_old[n]          = 1'b0;
      en_change_lo[n]    = -1.0;
      en_change_hi[n]    = -1.0;
    end
  endfunction

  // A cold reset returns the registers and shp_droop to reset. The slices keep their state and
  // release with EN clear, so their episodes end where the reset is seen.
  function automatic void cold_reset();
    for (int n = 0; n < NUM_CLUSTERS; n++) if (en[n]) en_cleared(n, $realtime - 1us, $realtime + 40us);
    registers_reset();
    rail_code   = 0;
    reset_until = $realtime + 80us;
    for (int n = 0; n < NUM_CLUSTERS; n++) begin
      thresh_unsure_until[n] = reset_until;
      en_unsure_until[n]     = reset_until;
      thresh_allowed[n].delete();
      stuck_from[n]          = -1.0;
    end
  endfunction

  // The test tells the model when the reset has ended and the boot is over
  function automatic void reset_done();
    reset_until = $realtime;
    for (int n = 0; n < NUM_CLUSTERS; n++) begin
      thresh_unsure_until[n] = $realtime + 20 * sys_period;
      en_unsure_until[n]     = $realtime + 20 * sys_period;
      thresh_allowed[n].delete();
    end
  endfunction

  function automatic void power_on();
    cold_reset();
  endfunction

  // A reset the model cannot follow: it stops scoring until resume, and the counts it keeps are
  // a lower bound from then on, until firmware clears them
  function automatic void pause();
    active = 1'b0;
  endfunction

  function automatic void resume();
    active = 1'b1;
    for (int n = 0; n < NUM_CLUSTERS; n++) count_hi[n] = 32'hFFFF;
    err_may = '1;
    irq_may = 1'b1;
    for (int n = 0; n < NUM_CLUSTERS; n++) begin
      thresh_unsure_until[n] = $realtime + 20 * sys_period;
      en_unsure_until[n]     = $realtime + 20 * sys_period;
    end
  endfunction

  // The droop tests start the model once the boot is over, with the rail code then in force
  function automatic void start(int unsigned code);
    active    = 1'b1;
    rail_code = code;
    reset_done();
  endfunction

  // ======================================================================================
  // SLICE MODEL
  // ======================================================================================

  // An episode is one stretch request of a cluster: a detector high with EN set. Times are at
  // the pins. The slices see the start within [may_start, must_start) and the end within
  // [fall_lo, fall_hi]; must_start is a pin time from which the D + 2 bound is counted.
  typedef struct {
    realtime rise;         // pin rise, or the EN write for an episode that EN started
    bit      by_pin;
    realtime may_start;
    realtime must_base;    // deepest from must_base + (D + 2) undivided periods
    bit      fallen;
    realtime fall_lo;
    realtime fall_hi;
    int      hold_min;
    int      hold_max;
    int      step_min;
    int      step_max;
    bit [1:0] done;        // released on the old grid of the CORE [0] and MEM [1] slice
  } episode_t;

  episode_t episodes[NUM_CLUSTERS][$];

  // Throttle windows the test declares: surely on in [sure_on, sure_off), maybe in [may_on, may_off)
  typedef struct {
    realtime may_on;
    realtime sure_on;
    realtime sure_off;
    realtime may_off;
  } throttle_t;

  throttle_t throttles[$];

  // Slot grid of an armed slice
  bit      armed[SLICES];
  realtime period[SLICES];
  int      divider[SLICES];
  realtime undivided[SLICES];
  realtime grid_start[SLICES];
  longint  last_slot[SLICES];
  realtime last_edge[SLICES];
  bit      grid_started[SLICES];
  realtime disarmed_at[SLICES];

  // Outcomes of the last slots, 1 for a removed edge, with their depth ranges
  localparam int HISTORY = 16;
  bit      removed_hist[SLICES][HISTORY];
  int      lo_hist[SLICES][HISTORY];
  int      hi_hist[SLICES][HISTORY];
  int      hist_count[SLICES];

  // Slot record for the release analysis and the figures, kept while recording
  bit      recording[SLICES];
  realtime rec_time[SLICES][$];
  bit      rec_removed[SLICES][$];

  // Attack figures: the latest passing pair after a pin rise, while the deepest level is due
  bit      attack_open[SLICES];
  realtime attack_rise[SLICES];
  realtime attack_latest[SLICES];   // first edge of the latest passing pair, from the rise
  realtime attack_worst[SLICES];
  int      attack_count[SLICES];
  bit      attack_cover[SLICES][64][8];   // phase in undivided periods, level at the rise
  bit      sub_cover[SLICES][64][4];      // and the quarter of the undivided period

  // Counters of the figures
  int unsigned slots_checked[SLICES];
  int unsigned removed_total[SLICES];
  int unsigned removed_idle[SLICES];     // removed while no droop, EN and throttle could act
  int unsigned windows_checked[SLICES];
  int unsigned first_pass_due[SLICES];

  function automatic void arm_slice(int s, realtime divided_period, int div, bit first_must_pass = 1'b0);
    retire_released(s);
    armed[s]        = 1'b1;
    period[s]       = divided_period;
    divider[s]      = div;
    undivided[s]    = divided_period / div;
    grid_started[s] = 1'b0;
    hist_count[s]   = 0;
    first_pass_due[s] = first_must_pass;
  endfunction

  // A new grid cannot place slots before it, so a release that surely ended on the old grid is
  // taken out of this slice's depth rather than replayed at the new divided period
  function automatic void retire_released(int s);
    int      n;
    int      half;
    realtime last_old;
    realtime ended;
    if (period[s] <= 0.0) return;
    n        = cluster_of(s);
    half     = s / NUM_CLUSTERS;
    last_old = armed[s] ? $realtime : disarmed_at[s];
    for (int i = 0; i < episodes[n].size(); i++) begin
      if (!episodes[n][i].fallen) continue;
      ended = episodes[n][i].fall_hi + real'(SYNC_MAX_U + 1) * undivided[s]
            + real'(episodes[n][i].hold_max + 6 * episodes[n][i].step_max + 3) * period[s];
      if (ended <= last_old) episodes[n][i].done[half] = 1'b1;
    end
  endfunction

  function automatic void disarm_slice(int s);
    if (armed[s]) disarmed_at[s] = $realtime;
    armed[s]        = 1'b0;
    grid_started[s] = 1'b0;
    attack_open[s]  = 1'b0;
  endfunction

  function automatic void record(int s, bit on);
    recording[s] = on;
    rec_time[s].delete();
    rec_removed[s].delete();
  endfunction

  function automatic void clear_attack_figures();
    for (int s = 0; s < SLICES; s++) begin
      attack_worst[s] = -1.0e9;
      attack_count[s] = 0;
      for (int p = 0; p < 64; p++) for (int l = 0; l < 8; l++) attack_cover[s][p][l] = 1'b0;
      for (int p = 0; p < 64; p++) for (int q = 0; q < 4; q++) sub_cover[s][p][q] = 1'b0;
    end
  endfunction

  function automatic void clear_counts();
    for (int s = 0; s < SLICES; s++) begin
      slots_checked[s]   = 0;
      removed_total[s]   = 0;
      removed_idle[s]    = 0;
      windows_checked[s] = 0;
    end
  endfunction

  function automatic void throttle(realtime may_on, realtime sure_on, realtime sure_off, realtime may_off);
    throttles.push_back('{may_on, sure_on, sure_off, may_off});
  endfunction

  // The end of the last declared throttle, once its cool sample is known
  function automatic void throttle_end(realtime sure_off, realtime may_off);
    if (throttles.size() == 0) return;
    throttles[throttles.size() - 1].sure_off = sure_off;
    throttles[throttles.size() - 1].may_off  = may_off;
  endfunction

  // First slot index at or after a time
  function automatic longint slot_at_or_after(int s, realtime t);
    return longint'($ceil((t - grid_start[s]) / period[s] - 1.0e-6));
  endfunction

  function automatic realtime slot_time(int s, longint j);
    return grid_start[s] + real'(j) * period[s];
  endfunction

  // First slot decided after a time: the decision is half an undivided period ahead of its edge
  function automatic longint slot_decided_after(int s, realtime t);
    return slot_at_or_after(s, t + undivided[s] / 2.0);
  endfunction

  function automatic int schedule_depth(longint j, longint first_light, int step_size);
    longint k;
    if (j < first_light) return DEEPEST;
    k = 1 + (j - first_light) / step_size;
    return k >= DEEPEST ? 0 : DEEPEST - int'(k);
  endfunction

  // Depth range of one episode at slot j
  function automatic void episode_depth(int s, episode_t e, longint j, output int lo, output int hi);
    realtime t;
    realtime must;
    t    = slot_time(s, j);
    must = e.must_base + real'(divider[s] + 2) * undivided[s];
    lo   = 0;
    hi   = 0;
    if (e.done[s / NUM_CLUSTERS]) return;
    if (t - undivided[s] / 2.0 > e.may_start) begin
      if (!e.fallen || t < e.fall_hi + real'(SYNC_MAX_U) * undivided[s]) hi = DEEPEST;
      else begin
        longint light;
        light = slot_decided_after(s, e.fall_hi + real'(SYNC_MAX_U) * undivided[s]) + e.hold_max + 1;
        hi    = schedule_depth(j, light, e.step_max);
      end
    end
    if (t >= must) begin
      if (!e.fallen) lo = DEEPEST;
      else begin
        longint light;
        light = slot_decided_after(s, e.fall_lo + real'(SYNC_MIN_U) * undivided[s]) + e.hold_min;
        lo    = schedule_depth(j, light, e.step_min);
      end
    end
  endfunction

  // Depth range of a slot: the deepest of the droop episodes, the throttle and the cap level
  function automatic void depth_range(int s, longint j, output int lo, output int hi);
    int clo;
    int chi;
    droop_range(s, j, lo, hi);
    cap_range(cluster_of(s), slot_time(s, j) - undivided[s] / 2.0, undivided[s], clo, chi);
    if (clo > lo) lo = clo;
    if (chi > hi) hi = chi;
  endfunction

  // CAP LEVEL
  // The capping model loads each cluster's level range and its transitions in flight
  int          cap_lo[NUM_CLUSTERS];
  int          cap_hi[NUM_CLUSTERS];
  cap_window_t cap_windows[NUM_CLUSTERS][$];

  function automatic void cap_load(int n, int lo, int hi, cap_window_t transitions[$]);
    cap_lo[n]      = lo;
    cap_hi[n]      = hi;
    cap_windows[n] = transitions;
  endfunction

  // Level range of a pattern decision at time t
  function automatic void cap_range(int n, realtime t, realtime undivided_period, output int lo, output int hi);
    lo = cap_lo[n];
    hi = cap_hi[n];
    foreach (cap_windows[n][i]) begin
      if (t >= cap_windows[n][i].may && t < cap_windows[n][i].must_slice + 4.0 * undivided_period) begin
        if (cap_windows[n][i].lo < lo) lo = cap_windows[n][i].lo;
        if (cap_windows[n][i].hi > hi) hi = cap_windows[n][i].hi;
      end
    end
  endfunction

  function automatic void droop_range(int s, longint j, output int lo, output int hi);
    int      elo;
    int      ehi;
    realtime t;
    int      n;
    n  = cluster_of(s);
    lo = 0;
    hi = 0;
    t  = slot_time(s, j);
    for (int i = 0; i < episodes[n].size(); i++) begin
      episode_depth(s, episodes[n][i], j, elo, ehi);
      if (elo > lo) lo = elo;
      if (ehi > hi) hi = ehi;
    end
    foreach (throttles[i]) begin
      if (t >= throttles[i].sure_on && t < throttles[i].sure_off) lo = DEEPEST;
      if (t >= throttles[i].may_on && t < throttles[i].may_off) hi = DEEPEST;
    end
  endfunction

  // Droop depth range at a time, for the stretching flag; -1 when the slice is not armed
  function automatic void depth_at_time(int s, realtime t, output int lo, output int hi);
    longint j;
    if (!armed[s] || !grid_started[s]) begin
      lo = -1;
      hi = -1;
      return;
    end
    j = slot_at_or_after(s, t);
    droop_range(s, j, lo, hi);
  endfunction

  function automatic int pattern_of(int depth);
    return 9 - depth;
  endfunction

  // One slot of an armed slice, in time order
  function automatic void slot(int s, longint j, bit removed);
    int lo;
    int hi;
    int position;
    depth_range(s, j, lo, hi);
    slots_checked[s]++;
    if (removed) removed_total[s]++;

    // never two removed in a row
    if (removed && hist_count[s] > 0 && removed_hist[s][(hist_count[s] - 1) % HISTORY]) begin
      mismatch($sformatf("slice %0d: two edges removed in a row at %0t", s, slot_time(s, j)));
    end

    // nothing removed without a droop, a throttle or a cap level
    if (removed && hi == 0) begin
      removed_idle[s]++;
      mismatch($sformatf("slice %0d: edge at %0t removed with no droop, EN, throttle or cap level", s, slot_time(s, j)));
    end

    if (first_pass_due[s] && hist_count[s] == 0 && removed) begin
      mismatch($sformatf("slice %0d: the first edge after the restart at %0t was removed", s, slot_time(s, j)));
    end

    position = hist_count[s] % HISTORY;
    removed_hist[s][position] = removed;
    lo_hist[s][position]      = lo;
    hi_hist[s][position]      = hi;
    hist_count[s]++;

    // a level that holds over a whole pattern removes exactly one edge of it
    if (lo == hi && lo > 0) begin
      int n_slots;
      int removals;
      bit stable;
      n_slots = pattern_of(lo);
      if (hist_count[s] >= n_slots) begin
        stable   = 1'b1;
        removals = 0;
        for (int k = 0; k < n_slots; k++) begin
          int q;
          q = (hist_count[s] - 1 - k) % HISTORY;
          if (lo_hist[s][q] != lo || hi_hist[s][q] != lo) stable = 1'b0;
          removals += removed_hist[s][q];
        end
        if (stable) begin
          windows_checked[s]++;
          if (removals != 1) begin
            mismatch($sformatf("slice %0d: %0d edges removed in the %0d slots up to %0t at level %0d (one of every %0d)",
                               s, removals, n_slots, slot_time(s, j), lo, n_slots));
          end
        end
      end
    end

    // attack: the latest pair of passing edges after the rise, until the deepest level ends
    if (attack_open[s]) begin
      realtime t;
      int      previous;
      t = slot_time(s, j);
      previous = (hist_count[s] - 2) % HISTORY;
      // pairs ahead of the bound, and any pair while the deepest level is due
      if (!removed && hist_count[s] >= 2 && !removed_hist[s][previous] && t > attack_rise[s]
          && (t - period[s] < attack_rise[s] + real'(divider[s] + 2) * undivided[s]
              || (lo == DEEPEST && lo_hist[s][previous] == DEEPEST))) begin
        if (t - period[s] - attack_rise[s] > attack_latest[s]) attack_latest[s] = t - period[s] - attack_rise[s];
      end
      if (t > attack_rise[s] + real'(divider[s] + 2) * undivided[s] + 2.0 * period[s] && lo < DEEPEST) begin
        close_attack(s);
      end
    end

    if (recording[s]) begin
      rec_time[s].push_back(slot_time(s, j));
      rec_removed[s].push_back(removed);
    end
  endfunction

  function automatic void close_attack(int s);
    attack_open[s] = 1'b0;
    attack_count[s]++;
    if (attack_latest[s] > attack_worst[s]) attack_worst[s] = attack_latest[s];
    if (attack_latest[s] >= real'(divider[s] + 2) * undivided[s]) begin
      mismatch($sformatf("slice %0d: two edges in a row passed %0.3f ns after the droop at %0t, bound %0.3f ns",
                         s, attack_latest[s] / 1ns, attack_rise[s], real'(divider[s] + 2) * undivided[s] / 1ns));
    end
  endfunction

  // A rising edge of a slice clock
  function automatic void slice_edge(int s);
    realtime now;
    longint  j;
    real     slots;
    now = $realtime;
    if (!armed[s]) return;
    if (!grid_started[s]) begin
      grid_start[s]   = now;
      grid_started[s] = 1'b1;
      last_slot[s]    = 0;
      last_edge[s]    = now;
      slot(s, 0, 1'b0);
      return;
    end
    slots = (now - last_edge[s]) / period[s];
    j     = longint'($floor(slots + 0.5));
    if (j < 1 || slots - real'(j) > 0.05 || real'(j) - slots > 0.05) begin
      mismatch($sformatf("slice %0d: edge at %0t is %0.3f divided periods after the last, off the grid", s,
                         now, slots));
      grid_start[s] = now;
      last_slot[s]  = 0;
      last_edge[s]  = now;
      hist_count[s] = 0;
      return;
    end
    // the grid follows the edges, so a slowly drifting model clock never leaves it
    grid_start[s] = now - real'(last_slot[s] + j) * period[s];
    for (longint k = 1; k < j; k++) slot(s, last_slot[s] + k, 1'b1);
    slot(s, last_slot[s] + j, 1'b0);
    last_slot[s] += j;
    last_edge[s]  = now;
  endfunction

  // ======================================================================================
  // EPISODES
  // ======================================================================================

  function automatic void start_episode(int n, realtime rise, bit by_pin, realtime may_start,
                                        realtime must_base);
    episode_t e;
    e.rise      = rise;
    e.by_pin    = by_pin;
    e.may_start = may_start;
    e.must_base = must_base;
    e.fallen    = 1'b0;
    e.fall_lo   = 0;
    e.fall_hi   = 0;
    e.hold_min  = hold;
    e.hold_max  = hold;
    e.step_min  = step;
    e.step_max  = step;
    e.done      = '0;
    e           = widened(e);

    // attack bookkeeping: phase and level of each slice at the rise
    for (int half = 0; half < 2; half++) begin
      int s;
      s = n + half * NUM_CLUSTERS;
      if (by_pin && armed[s] && grid_started[s]) begin
        longint  j;
        realtime last;
        int      lo;
        int      hi;
        int      phase;
        int      quarter;
        j    = longint'($floor((rise - grid_start[s]) / period[s]));
        last = slot_time(s, j);
        depth_range(s, j + 1, lo, hi);
        phase   = int'($floor((rise - last) / undivided[s]));
        quarter = int'($floor(4.0 * ((rise - last) / undivided[s] - real'(phase))));
        if (phase > 63) phase = 63;
        if (quarter > 3) quarter = 3;
        if (lo == hi) attack_cover[s][phase][lo] = 1'b1;
        sub_cover[s][phase][quarter] = 1'b1;
        if (attack_open[s]) close_attack(s);
        attack_open[s]   = 1'b1;
        attack_rise[s]   = rise;
        attack_latest[s] = -period[s];
      end
    end
    episodes[n].push_back(e);
  endfunction

  // A HOLD or STEP change may still be on its way to the slice
  function automatic realtime config_unsure_until();
    return cfg_time + real'(CFG_AFTER_S + CFG_BEFORE_S) * sys_period + 400ns;
  endfunction

  function automatic episode_t widened(episode_t e);
    episode_t w;
    w = e;
    if ($realtime < config_unsure_until()) begin
      if (int'(hold_prev) < w.hold_min) w.hold_min = hold_prev;
      if (int'(hold_prev) > w.hold_max) w.hold_max = hold_prev;
      if (int'(step_prev) < w.step_min) w.step_min = step_prev;
      if (int'(step_prev) > w.step_max) w.step_max = step_prev;
    end
    return w;
  endfunction

  function automatic void end_episode(int n, realtime fall_lo, realtime fall_hi);
    int last;
    last = episodes[n].size() - 1;
    if (last < 0 || episodes[n][last].fallen) return;
    episodes[n][last].fallen  = 1'b1;
    episodes[n][last].fall_lo = fall_lo;
    episodes[n][last].fall_hi = fall_hi;
    episodes[n][last]         = widened(episodes[n][last]);
  endfunction

  // A HOLD or STEP write while a release runs may apply to it
  function automatic void config_changed();
    for (int n = 0; n < NUM_CLUSTERS; n++) begin
      for (int i = 0; i < episodes[n].size(); i++) begin
        if (hold < episodes[n][i].hold_min) episodes[n][i].hold_min = hold;
        if (hold > episodes[n][i].hold_max) episodes[n][i].hold_max = hold;
        if (step < episodes[n][i].step_min) episodes[n][i].step_min = step;
        if (step > episodes[n][i].step_max) episodes[n][i].step_max = step;
      end
    end
  endfunction

  // An episode is over once every slice of its cluster has left its latest release
  function automatic void prune(int n);
    while (episodes[n].size() > 1) begin
      episode_t e;
      realtime  end_time;
      e = episodes[n][0];
      if (!e.fallen) break;
      end_time = e.fall_hi + 200.0 * sys_period
               + real'(e.hold_max + 7 * e.step_max + 4) * max_period(n);
      if ($realtime < end_time) break;
      void'(episodes[n].pop_front());
    end
  endfunction

  function automatic realtime max_period(int n);
    realtime longest;
    longest = 64.0 * 64ns;
    if (armed[n] && armed[n + NUM_CLUSTERS]) begin
      longest = period[n] > period[n + NUM_CLUSTERS] ? period[n] : period[n + NUM_CLUSTERS];
    end
    return longest;
  endfunction

  function automatic void en_cleared(int n, realtime lo, realtime hi);
    end_episode(n, lo, hi);
  endfunction

  function automatic bit en_surely(int n);
    return en[n] && $realtime > en_change_hi[n];
  endfunction

  // DETECTOR EDGES
  // An EN write still on its way makes the start unsure: the bound then counts from the end
  // of its window, and a droop that meets EN being cleared may stretch briefly or not at all.
  function automatic void droop_rise(int n);
    realtime now;
    now = $realtime;
    events_seen[n]++;
    level_change[n] = now;
    if (en_surely(n)) start_episode(n, now, 1'b1, now, now);
    else if (en[n]) start_episode(n, now, 1'b0, now, en_change_hi[n]);
    else if (now <= en_change_hi[n]) begin
      start_episode(n, now, 1'b0, now, 1.0e15);
      end_episode(n, en_change_lo[n], en_change_hi[n]);
    end
  endfunction

  // Time of the last detector fall before a time, or far back
  function automatic realtime fall_before(int n, realtime t);
    realtime found;
    found = -1.0e9;
    for (int i = 0; i < fall_times[n].size(); i++) if (fall_times[n][i] < t) found = fall_times[n][i];
    return found;
  endfunction

  function automatic void droop_fall(int n);
    fall_times[n].push_back($realtime);
    if (fall_times[n].size() > 16) void'(fall_times[n].pop_front());
    level_change[n] = $realtime;
    end_episode(n, $realtime, $realtime);
  endfunction

  // ======================================================================================
  // REGISTERS
  // ======================================================================================

  function automatic bit droop_address(logic [APB_ADDR_W-1:0] addr);
    return addr >= 12'hA00 && addr < 12'hB00;
  endfunction

  function automatic bit mapped(logic [APB_ADDR_W-1:0] addr);
    if (addr[1:0] != 2'b00) return 1'b0;
    if (addr == REG_DROOP_CTRL || addr == REG_DROOP_LIMIT || addr == REG_DROOP_STAT
        || addr == REG_DROOP_ERR) return 1'b1;
    if (addr >= REG_DROOP_MARGIN0 && addr < REG_DROOP_MARGIN0 + 4 * NUM_CLUSTERS) return 1'b1;
    if (addr >= REG_DROOP_CNT0 && addr < REG_DROOP_CNT0 + 4 * NUM_CLUSTERS) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [31:0] ctrl_word();
    return {8'(step), 8'(hold), 7'd0, evt_ie, 8'(en)};
  endfunction

  // Whether a write is refused with PSLVERR
  function automatic bit write_refused(logic [APB_ADDR_W-1:0] addr, logic [31:0] word);
    if (!mapped(addr)) return 1'b1;
    if (addr == REG_DROOP_STAT) return 1'b1;
    if (addr == REG_DROOP_CTRL) begin
      if (word[31:24] < DROOP_STEP_MIN) return 1'b1;
      if (locked && (word[31:24] != 8'(step) || word[23:16] != 8'(hold) || (word[7:0] & ~en) != 0)) return 1'b1;
      return 1'b0;
    end
    if (addr == REG_DROOP_LIMIT) return locked || word[15:0] == 0;
    if (addr >= REG_DROOP_MARGIN0 && addr < REG_DROOP_MARGIN0 + 4 * NUM_CLUSTERS) return locked;
    return 1'b0;
  endfunction

  function automatic void apply_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] word);
    realtime now;
    now = $realtime;
    if (addr == REG_LOCK && word[LOCK_DROOP]) locked = 1'b1;
    if (addr == REG_IRQ_ENABLE) irq_enable = word[IRQ_DROOP];
    if (addr == REG_IRQ_STATUS && word[IRQ_DROOP]) begin
      irq_must       = 1'b0;
      irq_may        = 1'b0;
      irq_clear_time = now;
    end
    if (!droop_address(addr)) return;
    if (addr == REG_DROOP_CTRL) begin
      cl_vec_t old;
      old = en;
      if (word[31:24] != 8'(step) || word[23:16] != 8'(hold)) begin
        hold_prev = hold;
        step_prev = step;
        hold      = word[23:16];
        step      = word[31:24];
        cfg_time  = now;
        config_changed();
      end
      evt_ie = word[8];
      en     = word[7:0];
      for (int n = 0; n < NUM_CLUSTERS; n++) begin
        if (old[n] != en[n]) begin
          realtime lo;
          realtime hi;
          lo = now - real'(CFG_BEFORE_S) * sys_period;
          hi = now + real'(CFG_AFTER_S) * sys_period + real'(CFG_AFTER_U) * slowest_undivided(n);
          en_old[n]       = old[n];
          en_change_lo[n] = lo;
          en_change_hi[n] = hi;
          en_unsure_until[n] = now + real'(PIN_S) * sys_period;
          if (!en[n]) en_cleared(n, lo, hi);
          else if (droop_i[n] === 1'b1) start_episode(n, now, 1'b0, lo, hi);
        end
      end
    end else if (addr == REG_DROOP_LIMIT) begin
      limit_us = word[15:0];
    end else if (addr == REG_DROOP_ERR) begin
      // A clear inside the window may come after the set, which then is not repeated
      for (int n = 0; n < NUM_CLUSTERS; n++) begin
        if (word[n] && err_may[n] && !err_must[n] && !stuck_taken[n] && stuck_from[n] >= 0) stuck_cleared[n] = 1'b1;
      end
      err_must &= ~word[7:0];
      err_may  &= ~word[7:0];
    end else if (addr >= REG_DROOP_MARGIN0 && addr < REG_DROOP_MARGIN0 + 4 * NUM_CLUSTERS) begin
      int n;
      n = (addr - REG_DROOP_MARGIN0) / 4;
      margin[n] = word[7:0];
      thresh_change(n, now + real'(PIN_S) * sys_period);
    end else if (addr >= REG_DROOP_CNT0 && addr < REG_DROOP_CNT0 + 4 * NUM_CLUSTERS) begin
      int n;
      n = (addr - REG_DROOP_CNT0) / 4;
      count_lo[n] = 0;
      // an event in the cycles around the clear may land on either side of it
      count_hi[n] = ($realtime - last_rise_time[n] < real'(EVENT_S + CFG_BEFORE_S) * sys_period) ? 1 : 0;
      count_clear_time[n] = now;
    end
  endfunction

  function automatic realtime slowest_undivided(int n);
    realtime longest;
    longest = 64ns;
    if (armed[n]) longest = undivided[n];
    if (armed[n + NUM_CLUSTERS] && undivided[n + NUM_CLUSTERS] > longest) longest = undivided[n + NUM_CLUSTERS];
    return longest;
  endfunction

  // Expected read value and the bits that must match
  function automatic void expected_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] value,
                                        output logic [31:0] mask, output bit range_check,
                                        output int unsigned lo, output int unsigned hi);
    realtime now;
    now         = $realtime;
    value       = '0;
    mask        = '1;
    range_check = 1'b0;
    lo          = 0;
    hi          = 0;
    if (addr == REG_DROOP_CTRL) value = ctrl_word();
    else if (addr == REG_DROOP_LIMIT) value = 32'(limit_us);
    else if (addr == REG_DROOP_ERR) begin
      value = 32'(err_must);
      mask  = ~32'(err_may & ~err_must);
      if (now < reset_until) mask = ~32'hFF;
    end else if (addr >= REG_DROOP_MARGIN0 && addr < REG_DROOP_MARGIN0 + 4 * NUM_CLUSTERS) begin
      value = 32'(margin[(addr - REG_DROOP_MARGIN0) / 4]);
    end else if (addr >= REG_DROOP_CNT0 && addr < REG_DROOP_CNT0 + 4 * NUM_CLUSTERS) begin
      int n;
      n = (addr - REG_DROOP_CNT0) / 4;
      range_check = 1'b1;
      lo = count_lo[n];
      hi = count_hi[n] + pending_events(n);
      if (hi > 32'hFFFF) hi = 32'hFFFF;
      mask = 32'hFFFF_0000;
    end else if (addr == REG_DROOP_STAT) begin
      for (int n = 0; n < NUM_CLUSTERS; n++) begin
        // LEVEL: the synchronized detector output
        if (now - level_change[n] > real'(STAT_S) * sys_period) value[8 + n] = droop_i[n] === 1'b1;
        else mask[8 + n] = 1'b0;
        stretching_expected(n, value[n], mask[n]);
      end
    end
  endfunction

  function automatic void stretching_expected(int n, output logic value, output logic known);
    int lo_a;
    int hi_a;
    int lo_b;
    int hi_b;
    realtime t;
    known = 1'b0;
    value = 1'b0;
    t     = $realtime - real'(STAT_S) * sys_period;
    depth_at_time(n, t, lo_a, hi_a);
    depth_at_time(n + NUM_CLUSTERS, t, lo_b, hi_b);
    if (lo_a < 0 || lo_b < 0) return;
    // the flag crosses in a window, so the depth must hold over it
    begin
      int lo_a2;
      int hi_a2;
      int lo_b2;
      int hi_b2;
      int clo;
      int chi;
      int clo2;
      int chi2;
      depth_at_time(n, $realtime, lo_a2, hi_a2);
      depth_at_time(n + NUM_CLUSTERS, $realtime, lo_b2, hi_b2);
      // the flag means a droop level deeper than the cap level the slice has taken
      cap_range(n, t, 10ns, clo, chi);
      cap_range(n, $realtime, 10ns, clo2, chi2);
      if (clo2 < clo) clo = clo2;
      if (chi2 > chi) chi = chi2;
      // the throttle is not a droop level, so the flag is not predicted while one may run
      if (throttle_near(t)) return;
      if ((lo_a > chi && lo_a2 > chi) || (lo_b > chi && lo_b2 > chi)) begin
        known = 1'b1;
        value = 1'b1;
      end else if (hi_a <= clo && hi_a2 <= clo && hi_b <= clo && hi_b2 <= clo && throttles.size() == 0) begin
        known = 1'b1;
        value = 1'b0;
      end
    end
  endfunction

  function automatic bit throttle_near(realtime t);
    foreach (throttles[i]) if (throttles[i].may_on <= $realtime && throttles[i].may_off >= t) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int unsigned pending_events(int n);
    return pending_fifo[n];
  endfunction

  // ======================================================================================
  // THRESHOLDS
  // ======================================================================================

  function automatic void thresh_change(int n, realtime settle_by);
    logic [VCODE_W-1:0] value;
    value = VCODE_W'(threshold(n));
    if (thresh_allowed[n].size() == 0 || thresh_allowed[n][$] != value) thresh_allowed[n].push_back(value);
    if (settle_by > thresh_unsure_until[n]) thresh_unsure_until[n] = settle_by;
  endfunction

  function automatic void rail_changed(int unsigned code, realtime settle_by);
    rail_code = code;
    for (int n = 0; n < NUM_CLUSTERS; n++) thresh_change(n, settle_by);
  endfunction

  function automatic void check_pins();
    realtime now;
    now = $realtime;
    for (int n = 0; n < NUM_CLUSTERS; n++) begin
      logic [VCODE_W-1:0] expected;
      expected = VCODE_W'(threshold(n));
      if (now >= thresh_unsure_until[n] && now >= reset_until) begin
        thresh_allowed[n] = '{expected};
        thresh_checked++;
        if (droop_thresh_i[n] !== expected) begin
          mismatch($sformatf("droop_thresh_o[%0d] = %0d, expected max(rail code %0d - margin %0d, 0) = %0d",
                             n, droop_thresh_i[n], rail_code, margin[n], expected));
          thresh_unsure_until[n] = now + 1us;
        end
      end else if (now >= reset_until) begin
        bit found;
        found = 1'b0;
        for (int i = 0; i < thresh_allowed[n].size(); i++) if (droop_thresh_i[n] === thresh_allowed[n][i]) found = 1'b1;
        if (droop_thresh_i[n] === expected) found = 1'b1;
        if (!found && thresh_allowed[n].size() > 0) begin
          mismatch($sformatf("droop_thresh_o[%0d] = %0d during a change, expected one of %p", n,
                             droop_thresh_i[n], thresh_allowed[n]));
          thresh_unsure_until[n] = now + 1us;
        end
      end
      if (now >= en_unsure_until[n] && now >= reset_until && droop_en_i[n] !== en[n]) begin
        mismatch($sformatf("droop_en_o[%0d] = %b, DROOP_CTRL.EN %b", n, droop_en_i[n], en[n]));
        en_unsure_until[n] = now + 1us;
      end
    end
  endfunction

  // ======================================================================================
  // EVENT COUNTS AND STUCK DETECTORS
  // ======================================================================================

  // Each detector rise is classed a few cycles later, once the pins around it have settled:
  // counted when the cluster was NORMAL the whole time, ignored when it was isolated, either
  // in between.
  function automatic void class_rises();
    while (rises.size() > 0 && $realtime - rises[0].at > real'(NORMAL_S + EVENT_S) * sys_period) begin
      rise_t r;
      int    n;
      bit    sure;
      bit    merged;
      r = rises.pop_front();
      n = r.cluster;
      pending_fifo[n]--;
      // two rises within a few cycles, or close behind the fall between them, may reach the
      // count as one
      merged = last_classed[n] >= 0 && (r.at - last_classed[n] < real'(STAT_S) * sys_period
                                        || r.at - fall_before(n, r.at) < 3.0 * sys_period);
      last_classed[n] = r.at;
      if (r.at < count_clear_time[n] || hint_normal[n] == 0 || $realtime < reset_until) continue;
      sure = hint_normal[n] == 1
          || (normal_i[n] === 1'b1 && normal_since[n] < r.at - real'(NORMAL_S) * sys_period);
      if (sure && !merged) begin
        if (count_lo[n] < 32'hFFFF) count_lo[n]++;
        if (count_hi[n] < 32'hFFFF) count_hi[n]++;
        events_counted[n]++;
        // an event that reached IRQ_STATUS before its clear leaves the bit clear
        if (evt_ie && r.at > irq_clear_time) irq_must = 1'b1;
        else if (evt_ie) irq_may = 1'b1;
      end else begin
        if (count_hi[n] < 32'hFFFF) count_hi[n]++;
        if (evt_ie) irq_may = 1'b1;
      end
    end
  endfunction

  function automatic void set_normal_hint(int n, int state);
    hint_normal[n] = state;
  endfunction

  function automatic void stuck_update();
    realtime now;
    now = $realtime;
    for (int n = 0; n < NUM_CLUSTERS; n++) begin
      bit normal_now;
      bit high;
      high = droop_i[n] === 1'b1;
      normal_now = hint_normal[n] == 1 || (hint_normal[n] == -1 && normal_i[n] === 1'b1);
      if (!high) begin
        stuck_from[n]    = -1.0;
        stuck_taken[n]   = 1'b0;
        stuck_maybe[n]   = 1'b0;
        stuck_cleared[n] = 1'b0;
        continue;
      end
      if (!normal_now) begin
        // the pins may read not NORMAL while the controller is (a warm reset), so the timer
        // may run on
        if (hint_normal[n] == -1) stuck_maybe[n] = 1'b1;
        stuck_from[n]    = -1.0;
        stuck_taken[n]   = 1'b0;
        stuck_cleared[n] = 1'b0;
        continue;
      end
      if (stuck_from[n] < 0) stuck_from[n] = now;
      if (!stuck_taken[n]) begin
        // the timer counts microsecond ticks, so it ends within a tick of the limit
        if (now - stuck_from[n] > real'(limit_us) * 1us - 1.2us || stuck_maybe[n]) begin
          err_may[n] = 1'b1;
          irq_may    = 1'b1;
        end
        if (now - stuck_from[n] > real'(limit_us) * 1us + 1.2us + real'(NORMAL_S) * sys_period) begin
          err_may[n]     = 1'b1;
          stuck_taken[n] = 1'b1;
          if (!stuck_cleared[n]) begin
            err_must[n] = 1'b1;
            irq_must    = 1'b1;
          end
        end
      end
    end
  endfunction

  // ======================================================================================
  // PIN WATCH
  // ======================================================================================

  logic                     vreg_req_q = 1'b0;
  logic                     vreg_ack_q = 1'b0;
  logic [VCODE_W-1:0]       vreg_code_q = '0;
  logic [NUM_CLUSTERS-1:0]  normal_q = '0;
  bit                       pending_code = 1'b0;
  int unsigned              step_code;
  bit                       transfer_open = 1'b0;
  logic [APB_ADDR_W-1:0]    transfer_addr;

  for (genvar n = 0; n < NUM_CLUSTERS; n++) begin : g_pin
    always @(posedge droop_i[n]) begin
      if (models_armed && active) begin
        droop_rise(n);
        rises.push_back('{$realtime, n});
        pending_fifo[n]++;
        last_rise_time[n] = $realtime;
      end
    end
    always @(negedge droop_i[n]) if (models_armed && active) droop_fall(n);
  end

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    always @(posedge slice_clk_i[s]) if (models_armed && active) slice_edge(s);
  end

  always @(posedge sys_clk_i) begin
    realtime now;
    now = $realtime;
    if (last_sys_edge > 0 && now - last_sys_edge < 100ns) sys_period = now - last_sys_edge;
    last_sys_edge = now;
    if (models_armed && active) begin
      // NORMAL as the pins tell
      for (int n = 0; n < NUM_CLUSTERS; n++) begin
        if (normal_i[n] !== normal_q[n]) begin
          normal_change[n] = now;
          if (normal_i[n] === 1'b1) normal_since[n] = now;
        end
      end
      normal_q <= normal_i;

      // A write takes effect two cycles ahead of its PREADY, so the pins it moves are unsure
      // from its setup on
      if (psel_i === 1'b1 && pwrite_i === 1'b1 && droop_address(paddr_i)) begin
        for (int n = 0; n < NUM_CLUSTERS; n++) begin
          en_unsure_until[n] = now + real'(PIN_S) * sys_period;
          if (thresh_unsure_until[n] < now + real'(PIN_S) * sys_period) begin
            thresh_unsure_until[n] = now + real'(PIN_S) * sys_period;
          end
        end
      end

      // the rail's lowest code: a step down counts from its request, a step up from its ack. The
      // code is driven a cycle ahead of the request, so a lower one is allowed from then.
      if (vreg_req_i !== 1'b1 && vreg_code_i != vreg_code_q && vreg_code_i < rail_code) begin
        for (int n = 0; n < NUM_CLUSTERS; n++) begin
          int unsigned ahead;
          ahead = int'(vreg_code_i) > int'(margin[n]) ? int'(vreg_code_i) - int'(margin[n]) : 0;
          thresh_allowed[n].push_back(VCODE_W'(ahead));
          if (thresh_unsure_until[n] < now + real'(PIN_S + 2) * sys_period) begin
            thresh_unsure_until[n] = now + real'(PIN_S + 2) * sys_period;
          end
        end
      end
      vreg_code_q <= vreg_code_i;
      if (vreg_req_i === 1'b1 && vreg_req_q !== 1'b1) begin
        step_code = vreg_code_i;
        if (vreg_code_i < rail_code) rail_changed(vreg_code_i, now + real'(PIN_S) * sys_period);
        else begin
          for (int n = 0; n < NUM_CLUSTERS; n++) thresh_change(n, thresh_unsure_until[n]);
        end
      end
      if (vreg_req_i === 1'b1 && vreg_ack_i === 1'b1 && vreg_ack_q !== 1'b1 && step_code > rail_code) begin
        rail_changed(step_code, now + real'(ACK_S) * sys_period);
      end
      vreg_req_q <= vreg_req_i;
      vreg_ack_q <= vreg_ack_i;

      // bus
      if (psel_i === 1'b1 && penable_i === 1'b1 && pready_i === 1'b1) begin
        if (pwrite_i === 1'b1) begin
          bit refused;
          refused = write_refused(paddr_i, pwdata_i) || pstrb_i !== 4'hF;
          if (droop_address(paddr_i)) begin
            writes_checked++;
            if (pslverr_i !== refused) begin
              mismatch($sformatf("write 'h%03h = 'h%08h answered PSLVERR %b, expected %b", paddr_i,
                                 pwdata_i, pslverr_i, refused));
            end
          end
          if (pslverr_i !== 1'b1) apply_write(paddr_i, pwdata_i);
        end else if (droop_address(paddr_i)) begin
          logic [31:0] value;
          logic [31:0] mask;
          bit          range_check;
          int unsigned lo;
          int unsigned hi;
          if (pslverr_i !== !mapped(paddr_i)) begin
            mismatch($sformatf("read 'h%03h answered PSLVERR %b, expected %b", paddr_i, pslverr_i, !mapped(paddr_i)));
          end else if (mapped(paddr_i) && now >= reset_until) begin
            expected_read(paddr_i, value, mask, range_check, lo, hi);
            reads_checked++;

            // a STUCK bit read set inside its window has been set, so the episode is taken
            if (paddr_i == REG_DROOP_ERR) begin
              for (int n = 0; n < NUM_CLUSTERS; n++) begin
                if (prdata_i[n] === 1'b1 && err_may[n] && !err_must[n] && !stuck_taken[n] && stuck_from[n] >= 0) begin
                  err_must[n]    = 1'b1;
                  stuck_taken[n] = 1'b1;
                end
              end
            end
            if ((prdata_i & mask) !== (value & mask)) begin
              mismatch($sformatf("read 'h%03h = 'h%08h, expected 'h%08h under mask 'h%08h", paddr_i,
                                 prdata_i, value, mask));
            end
            if (range_check && (prdata_i[15:0] < lo || prdata_i[15:0] > hi)) begin
              mismatch($sformatf("read 'h%03h = %0d, expected %0d to %0d events", paddr_i,
                                 prdata_i[15:0], lo, hi));
            end
          end else if (!mapped(paddr_i) && prdata_i !== '0) begin
            mismatch($sformatf("read of unmapped 'h%03h returned 'h%08h", paddr_i, prdata_i));
          end
        end else if (paddr_i == REG_IRQ_STATUS && now >= reset_until) begin
          if (irq_must && prdata_i[IRQ_DROOP] !== 1'b1) mismatch("IRQ_STATUS.DROOP clear after a droop event or error");
          if (!irq_may && !irq_must && prdata_i[IRQ_DROOP] !== 1'b0) mismatch("IRQ_STATUS.DROOP set with no droop event or error");
        end
      end

      class_rises();
      stuck_update();
      check_pins();
      for (int n = 0; n < NUM_CLUSTERS; n++) prune(n);
    end
  end

  // ======================================================================================
  // FIGURES AND QUERIES FOR THE TESTS
  // ======================================================================================

  function automatic realtime attack_worst_of(int s);
    return attack_worst[s];
  endfunction

  function automatic int attack_events(int s);
    return attack_count[s];
  endfunction

  function automatic void close_attacks();
    for (int s = 0; s < SLICES; s++) if (attack_open[s]) close_attack(s);
  endfunction

  function automatic int count_low(int n);
    return count_lo[n];
  endfunction

  function automatic int count_high(int n);
    return count_hi[n];
  endfunction

  function automatic bit err_expected(int n);
    return err_must[n];
  endfunction

  // Release analysis of a recorded slice: the hold and step that explain the removed edges.
  // Every window of one level's pattern that lies inside that level must hold exactly one
  // removed edge, the light part after the last level none, and no two removed edges touch.
  function automatic bit schedule_fits(int s, int from, int first_light, int step_size);
    int total;
    total = rec_removed[s].size();
    for (int i = from + 1; i < total; i++) begin
      if (rec_removed[s][i] && rec_removed[s][i - 1]) return 1'b0;
    end
    for (int i = from; i < total; i++) begin
      int depth;
      int n_slots;
      int removals;
      int end_of_level;
      depth = schedule_depth(i, first_light, step_size);
      if (depth == 0) begin
        if (rec_removed[s][i]) return 1'b0;
        continue;
      end
      n_slots = pattern_of(depth);
      if (i + n_slots > total) continue;
      end_of_level = depth == DEEPEST ? first_light : first_light + (DEEPEST - depth) * step_size;
      if (i + n_slots > end_of_level) continue;
      removals = 0;
      for (int k = 0; k < n_slots; k++) removals += rec_removed[s][i + k];
      if (removals != 1) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Searches hold offsets and step values around the programmed ones. Returns the step values
  // and the first light slot (counted from the fall) that fit, as ranges.
  function automatic void analyse_release(int s, realtime fall, int hold_set, int step_set,
                                          output int step_lo, output int step_hi,
                                          output int hold_lo, output int hold_hi);
    int from;
    int fall_slot;
    step_lo = -1;
    step_hi = -1;
    hold_lo = 1 << 30;
    hold_hi = -1;
    from = 0;
    while (from < rec_time[s].size() && rec_time[s][from] < fall) from++;
    fall_slot = from;
    for (int st = (step_set > 12 ? step_set - 8 : 4); st <= step_set + 8; st++) begin
      for (int h = hold_set - 4; h <= hold_set + 8 + 8 / divider[s]; h++) begin
        if (h < 0) continue;
        // a droop shorter than the synchronizer reaches the deepest level only after its fall
        if (schedule_fits(s, fall_slot + (4 + divider[s] - 1) / divider[s] + 1, fall_slot + h, st)) begin
          if (step_lo < 0) step_lo = st;
          step_hi = st;
          if (h < hold_lo) hold_lo = h;
          if (h > hold_hi) hold_hi = h;
        end
      end
    end
  endfunction

  function automatic int recorded_slots(int s);
    return rec_removed[s].size();
  endfunction

  // START STATE
  initial begin
    hold_prev   = DROOP_HOLD_RESET;
    step_prev   = DROOP_STEP_RESET;
    registers_reset();
    rail_code   = 0;
    reset_until = 0;
    for (int s = 0; s < SLICES; s++) begin
      armed[s]     = 1'b0;
      recording[s] = 1'b0;
      attack_open[s] = 1'b0;
    end
    clear_attack_figures();
    clear_counts();
    for (int n = 0; n < NUM_CLUSTERS; n++) begin
      cap_lo[n]              = 0;
      cap_hi[n]              = 0;
      hint_normal[n]         = -1;
      pending_fifo[n]        = 0;
      last_rise_time[n]      = -1.0;
      last_classed[n]        = -1.0;
      last_fall_time[n]      = -1.0;
      normal_since[n]        = 0;
      events_seen[n]         = 0;
      events_counted[n]      = 0;
      stuck_from[n]          = -1.0;
      stuck_maybe[n]         = 1'b0;
      stuck_cleared[n]       = 1'b0;
      level_change[n]        = 0;
      normal_change[n]       = 0;
      thresh_unsure_until[n] = 1ms;
      en_unsure_until[n]     = 1ms;
    end
  end

endmodule
