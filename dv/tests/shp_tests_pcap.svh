// Activity-based power capping tests of the PRCM top level, scored by the capping and droop models.

localparam logic [7:0] PC_ALL      = 8'hFF;
localparam int         PC_UNITS    = 8;      // activity units per passed CLn_CORE edge
localparam int         PC_THROTTLE = 16;     // crit sample to throttle, sys_clk cycles

// Resets the model cannot see at its pins
always @(negedge por_n) u_ref_pcap.power_on();

class pcap_steps;
  static int opp = 7;
  static int div = 1;
  static int period = 1;
  static int release_count = 2;
  static int hyst = 4;
  static int timeout = 20;
  static int energy[NUM_OPPS] = '{default: PCAP_ENERGY_RESET};

  // ACTIVITY MODELS BY INDEX
  static function void steady(int n, int units);
    case (n)
      0: g_act[0].u_act.steady(units);
      1: g_act[1].u_act.steady(units);
      2: g_act[2].u_act.steady(units);
      3: g_act[3].u_act.steady(units);
      4: g_act[4].u_act.steady(units);
      5: g_act[5].u_act.steady(units);
      6: g_act[6].u_act.steady(units);
      default: g_act[7].u_act.steady(units);
    endcase
  endfunction

  static function void ramp(int n, int from_units, int to_units, int edges_per_unit);
    case (n)
      0: g_act[0].u_act.ramp(from_units, to_units, edges_per_unit);
      1: g_act[1].u_act.ramp(from_units, to_units, edges_per_unit);
      2: g_act[2].u_act.ramp(from_units, to_units, edges_per_unit);
      3: g_act[3].u_act.ramp(from_units, to_units, edges_per_unit);
      4: g_act[4].u_act.ramp(from_units, to_units, edges_per_unit);
      5: g_act[5].u_act.ramp(from_units, to_units, edges_per_unit);
      6: g_act[6].u_act.ramp(from_units, to_units, edges_per_unit);
      default: g_act[7].u_act.ramp(from_units, to_units, edges_per_unit);
    endcase
  endfunction

  static function void burst(int n, int high, int on_edges, int low, int off_edges);
    case (n)
      0: g_act[0].u_act.burst(high, on_edges, low, off_edges);
      1: g_act[1].u_act.burst(high, on_edges, low, off_edges);
      2: g_act[2].u_act.burst(high, on_edges, low, off_edges);
      3: g_act[3].u_act.burst(high, on_edges, low, off_edges);
      4: g_act[4].u_act.burst(high, on_edges, low, off_edges);
      5: g_act[5].u_act.burst(high, on_edges, low, off_edges);
      6: g_act[6].u_act.burst(high, on_edges, low, off_edges);
      default: g_act[7].u_act.burst(high, on_edges, low, off_edges);
    endcase
  endfunction

  static function void hang(int n, bit on);
    case (n)
      0: g_act[0].u_act.set_hang(on);
      1: g_act[1].u_act.set_hang(on);
      2: g_act[2].u_act.set_hang(on);
      3: g_act[3].u_act.set_hang(on);
      4: g_act[4].u_act.set_hang(on);
      5: g_act[5].u_act.set_hang(on);
      6: g_act[6].u_act.set_hang(on);
      default: g_act[7].u_act.set_hang(on);
    endcase
  endfunction

  static function void delay(int n, int min_cycles, int max_cycles);
    case (n)
      0: g_act[0].u_act.set_delay(min_cycles, max_cycles);
      1: g_act[1].u_act.set_delay(min_cycles, max_cycles);
      2: g_act[2].u_act.set_delay(min_cycles, max_cycles);
      3: g_act[3].u_act.set_delay(min_cycles, max_cycles);
      4: g_act[4].u_act.set_delay(min_cycles, max_cycles);
      5: g_act[5].u_act.set_delay(min_cycles, max_cycles);
      6: g_act[6].u_act.set_delay(min_cycles, max_cycles);
      default: g_act[7].u_act.set_delay(min_cycles, max_cycles);
    endcase
  endfunction

  static function int answers(int n);
    case (n)
      0: return g_act[0].u_act.answers;
      1: return g_act[1].u_act.answers;
      2: return g_act[2].u_act.answers;
      3: return g_act[3].u_act.answers;
      4: return g_act[4].u_act.answers;
      5: return g_act[5].u_act.answers;
      6: return g_act[6].u_act.answers;
      default: return g_act[7].u_act.answers;
    endcase
  endfunction

  static function void steady_all(int units);
    for (int n = 0; n < NUM_CLUSTERS; n++) steady(n, units);
  endfunction

  // REGISTERS
  static function logic [31:0] ctrl_word(logic [7:0] en, int period_us, int count, int hyst_shift, int timeout_us);
    return {8'(timeout_us), 4'(hyst_shift), 4'(count), 8'(period_us), en};
  endfunction

  static task ctrl(logic [7:0] en);
    write(REG_PCAP_CTRL, ctrl_word(en, period, release_count, hyst, timeout));
  endtask

  static task budget(int n, longint unsigned value);
    write(REG_PCAP_BUDGET0 + APB_ADDR_W'(4 * n), 32'(value));
  endtask

  static task set_energy(int e, int value);
    write(REG_PCAP_ENERGY0 + APB_ADDR_W'(4 * e), 32'(value));
    energy[e] = value;
  endtask

  // A write checked against the model's verdict
  static task write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    bit refused;
    bit err;
    refused = u_ref_pcap.write_refused(addr, data);
    u_apb.write(addr, data, err);
    check(err == refused, $sformatf("pcap write 'h%03h = 'h%08h answered PSLVERR %0b, model %0b", addr, data, err,
                                    refused));
  endtask

  static task stat(int n, output int level, output int run, output bit busy);
    logic [31:0] data;
    tb_steps::reg_read(REG_PCAP_STAT0 + APB_ADDR_W'(4 * n), data);
    level = data[2:0];
    run   = data[7:4];
    busy  = data[8];
  endtask

  static task level_of(int n, output int level);
    int run;
    bit busy;
    stat(n, level, run, busy);
  endtask

  // Reads that the model scores
  static task read_all(string what);
    logic [31:0] data;
    int unsigned base;
    base = u_ref_pcap.reads_checked;
    tb_steps::reg_read(REG_PCAP_CTRL, data);
    tb_steps::reg_read(REG_PCAP_ERR, data);
    for (int n = 0; n < NUM_CLUSTERS; n++) begin
      tb_steps::reg_read(REG_PCAP_STAT0 + APB_ADDR_W'(4 * n), data);
      tb_steps::reg_read(REG_PCAP_EST0 + APB_ADDR_W'(4 * n), data);
    end
    tb_steps::reg_read(REG_IRQ_STATUS, data);
    check(u_ref_pcap.reads_checked > base, $sformatf("%s: the capping model scored no read", what));
  endtask

  // RATES
  // Activity units of one window at level 0, and the estimate at a level
  static function real slice_ns(int n);
    return droop_steps::slice_period(n) / 1ns;
  endfunction

  static function real window_units(int n, int units);
    return real'(units) * real'(period) * 1000.0 / slice_ns(n);
  endfunction

  // Level k keeps 8 - k edges of every 9 - k, and level 0 every edge
  static function real estimate_at(int n, int units, int level);
    if (level == 0) return window_units(n, units) * real'(energy[opp]);
    return window_units(n, units) * real'(energy[opp]) * real'(8 - level) / real'(9 - level);
  endfunction

  // A budget between the estimates of a level and the next lighter one, so that the loop needs
  // exactly that level
  static function longint unsigned budget_for(int n, int units, int level, real where = 0.5);
    real low;
    real high;
    if (level == 0) return longint'(estimate_at(n, units, 0) * 1.1);
    low  = estimate_at(n, units, level);
    high = estimate_at(n, units, level - 1);
    return longint'(low + where * (high - low));
  endfunction

  // BOOT
  // SYS at 450 MHz, COMPUTE at the OPP on the pair at the divider, droop enables clear, every
  // COMPUTE slice scored, the activity models steady and capping off
  static task boot(int opp_wanted = 7, int divider = 1, int units = PC_UNITS, int period_us = 1);
    opp    = opp_wanted;
    period = period_us;
    release_count = 2;
    hyst          = 4;
    timeout       = 20;
    foreach (energy[e]) energy[e] = PCAP_ENERGY_RESET;
    steady_all(units);
    droop_steps::boot(opp_wanted, divider, DROOP_HOLD_RESET, DROOP_STEP_RESET, 8'h00);
    div = divider;
    u_ref_pcap.start(opp_wanted);
  endtask

  // Levels of every cluster polled once a period for a number of periods
  static task poll_levels(int periods, ref int trace[NUM_CLUSTERS][$], input logic [7:0] which = PC_ALL);
    for (int p = 0; p < periods; p++) begin
      #(real'(period) * 1us);
      for (int n = 0; n < NUM_CLUSTERS; n++) begin
        int level;
        if (!which[n]) continue;
        level_of(n, level);
        trace[n].push_back(level);
      end
    end
  endtask

  static task wait_level(int n, int wanted, realtime limit, string what);
    int      level;
    realtime deadline;
    deadline = $realtime + limit;
    do begin
      #(real'(period) * 0.5us);
      level_of(n, level);
    end while (level != wanted && $realtime < deadline);
    check(level == wanted, $sformatf("%s: CL%0d at level %0d, expected %0d", what, n, level, wanted));
  endtask

  // Model and checker results at the end of a test
  static task finish(string what);
    read_all(what);
    droop_steps::read_all(what);
    check(u_ref_pcap.mismatches == 0, $sformatf("%s: %0d capping model mismatches", what, u_ref_pcap.mismatches));
    check(u_ref_droop.mismatches == 0, $sformatf("%s: %0d droop model mismatches", what, u_ref_droop.mismatches));
    check(droop_steps::total_fires() == 0, $sformatf("%s: the period checkers fired %0d times", what,
                                                     droop_steps::total_fires()));
    info($sformatf("%s: %0d windows judged, %0d only opened (first %0d, not NORMAL %0d, COMPUTE %0d, level %0d, EN %0d), %0d deeper, %0d lighter, %0d ceilings, %0d overruns, %0d timeouts",
                   what, u_ref_pcap.judged, u_ref_pcap.opened, u_ref_pcap.not_judged[0], u_ref_pcap.not_judged[1],
                   u_ref_pcap.not_judged[2], u_ref_pcap.not_judged[3], u_ref_pcap.not_judged[4], u_ref_pcap.decisions_deeper,
                   u_ref_pcap.decisions_lighter, u_ref_pcap.ceilings, u_ref_pcap.overruns, u_ref_pcap.timeouts));
  endtask

  // CLOSED LOOP
  // After a step to above budget at time step, every estimate of a window that starts (2 x
  // needed + 2) periods later is within budget, and the polled levels then take at most two
  // adjacent values
  static function void converged(string name, int n, realtime step, int needed, int trace[$],
                                 int trace_from, output int periods);
    realtime last_over;
    int      lo;
    int      hi;
    last_over = step;
    foreach (u_ref_pcap.history[n][i]) begin
      if (u_ref_pcap.history[n][i].rise > step && u_ref_pcap.history[n][i].estimate > u_ref_pcap.budget_of(n)) begin
        last_over = u_ref_pcap.history[n][i].rise;
      end
    end
    // every window from the end of the last one over budget is within it
    periods = int'($ceil((last_over - step) / (real'(period) * 1us)));
    lo = 8;
    hi = -1;
    for (int i = trace_from; i < trace.size(); i++) begin
      if (trace[i] < lo) lo = trace[i];
      if (trace[i] > hi) hi = trace[i];
    end
    check(hi >= 0 && hi - lo <= 1, $sformatf("%s: CL%0d moved between levels %0d and %0d at steady activity", name, n,
                                             lo, hi));
    check(lo <= needed + 1 && hi >= needed - 1 && hi <= needed + 1,
          $sformatf("%s: CL%0d settled on levels %0d to %0d, needed %0d", name, n, lo, hi, needed));
  endfunction
endclass

// CAPPING ENABLED AND UNDER BUDGET
// Every cluster busy at 8 units an edge and sampled, with the reset budgets above any estimate
task automatic pcap_idle_enable();
  info("capping enabled on every cluster, under budget");
  pcap_steps::steady_all(PC_UNITS);
  tb_steps::reg_write(REG_PCAP_CTRL, pcap_steps::ctrl_word(PC_ALL, 2, PCAP_RELEASE_RESET, PCAP_HYST_RESET,
                                                           PCAP_TIMEOUT_RESET));
endtask

// OVER-BUDGET STEP AND CONVERGENCE
// Each cluster needs a level of its own (0 to 7); the activity steps from a quarter to full
// rate and the loop must settle within (2 x levels needed + 2) periods
task automatic test_pcap_step_converge();
  int      trace[NUM_CLUSTERS][$];
  int      worst;
  realtime step;
  tb_steps::set_watchdog(4_000_000);
  pcap_steps::boot(7, 1);
  pcap_steps::steady_all(PC_UNITS / 4);
  for (int n = 0; n < NUM_CLUSTERS; n++) pcap_steps::budget(n, pcap_steps::budget_for(n, PC_UNITS, n));
  pcap_steps::ctrl(PC_ALL);
  #(3us);
  pcap_steps::read_all("under budget");
  step = $realtime;
  pcap_steps::steady_all(PC_UNITS);
  for (int n = 0; n < NUM_CLUSTERS; n++) u_ref_pcap.clear_history(n);
  pcap_steps::poll_levels(2 * 7 + 6, trace);
  worst = 0;
  for (int n = 0; n < NUM_CLUSTERS; n++) begin
    int periods;
    pcap_steps::converged("step", n, step, n, trace[n], 2 * n + 3, periods);
    info($sformatf("step: CL%0d needs level %0d, estimate within budget after %0d periods, levels %p", n, n, periods,
                   trace[n]));
    check(periods <= 2 * n + 2, $sformatf("step: CL%0d over budget for %0d periods, limit %0d", n, periods, 2 * n + 2));
    if (periods - (2 * n + 2) > worst) worst = periods - (2 * n + 2);
  end
  figure("pcap_converge_periods_over_limit", worst, 0);
  pcap_steps::finish("step");
endtask

// RELEASE AFTER THE WORKLOAD FALLS
// A cluster capped at level 3 whose activity falls to a third releases level by level to 0,
// each level after RELEASE_COUNT judged windows; DROOP_STAT reads no stretching under a cap
// alone, and no edge is removed once the level is 0
task automatic test_pcap_release();
  logic [31:0] data;
  int          trace[NUM_CLUSTERS][$];
  tb_steps::set_watchdog(4_000_000);
  pcap_steps::boot(7, 1);
  pcap_steps::release_count = 1;
  for (int n = 0; n < NUM_CLUSTERS; n++) pcap_steps::budget(n, pcap_steps::budget_for(n, PC_UNITS, 3));
  pcap_steps::ctrl(PC_ALL);
  pcap_steps::wait_level(0, 3, 12us, "capped");
  #(1us);
  tb_steps::reg_read(REG_DROOP_STAT, data);
  check(data[7:0] == 8'h00, $sformatf("DROOP_STAT 'h%08h reads stretching under a cap alone", data));
  droop_steps::read_all("capped");
  pcap_steps::steady_all(PC_UNITS / 3);
  pcap_steps::poll_levels(3 * (pcap_steps::release_count + 2) + 2, trace);
  for (int n = 0; n < NUM_CLUSTERS; n++) begin
    int ups;
    ups = 0;
    for (int i = 1; i < trace[n].size(); i++) begin
      if (trace[n][i] > trace[n][i - 1]) ups++;
      check(trace[n][i - 1] - trace[n][i] <= 1, $sformatf("release: CL%0d skipped a level (%p)", n, trace[n]));
    end
    check(ups == 0 && trace[n][trace[n].size() - 1] == 0,
          $sformatf("release: CL%0d levels %p, expected a release to 0", n, trace[n]));
  end
  u_ref_droop.clear_counts();
  #(2us);
  for (int s = 0; s < 2 * NUM_CLUSTERS; s++) begin
    check(u_ref_droop.removed_total[s] == 0, $sformatf("slice %0d: %0d edges removed at level 0", s,
                                                       u_ref_droop.removed_total[s]));
  end
  pcap_steps::finish("release");
endtask

// CL0_CORE LOST WHILE CAPPED
// CL0 capped at level 3 with its meter on: no failure while capped, then its PLL stops and the
// meter fails it over to the RO
task automatic test_pcap_lost_capped();
  logic [31:0]  data;
  ck_stat_t     stat;
  ck_opp_stat_t opp_stat;
  realtime      deadline;
  int           active;
  tb_steps::set_watchdog(4_000_000);
  pcap_steps::boot(7, 1);
  pcap_steps::budget(0, pcap_steps::budget_for(0, PC_UNITS, 3));
  pcap_steps::ctrl(8'h01);
  pcap_steps::wait_level(0, 3, 12us, "CL0 capped");
  clock_steps::ck_meter_setup(6, 100, 32'hFFFF_0000);
  tb_steps::reg_write(REG_CLKMON_EN, 32'd1 << 6);
  #(3us);
  tb_steps::reg_read(REG_CLK_FAIL, data);
  check(data == 0, $sformatf("CLK_FAIL 'h%04h while CL0 is capped", data));
  pcap_steps::finish("capped before the loss");

  clock_steps::ck_opp_stat(RAIL_COMPUTE, opp_stat);
  active = opp_stat.active_pll ? 1 : 0;
  droop_steps::disarm_all();
  u_ref_pcap.pause();
  clock_steps::ck_pll_stop(active, 1'b0);
  deadline = $realtime + 20us;
  do clock_steps::ck_clk_stat(C_CL0_CORE, stat);
  while (!(stat.failover && !stat.busy) && $realtime < deadline);
  check(stat.failover && stat.src == SRC_RO, $sformatf("CL0_CORE not failed over after its PLL stopped while capped: src %s failover %0b",
                                                       stat.src.name(), stat.failover));
  tb_steps::reg_read(REG_CLK_FAIL, data);
  check(data[6] == 1'b1, $sformatf("CLK_FAIL 'h%04h, expected the CL0_CORE meter", data));
endtask

// LEVEL KEPT THROUGH QUIESCE
// CL4 capped at level 5: a denied power-down, a cancelled power-down and a SLEEP entry aborted
// by a deny each return it to NORMAL at level 5
task automatic test_pcap_mode_kept();
  int level;
  tb_steps::set_watchdog(4_000_000);
  pcap_steps::boot(7, 1);
  pcap_steps::budget(4, pcap_steps::budget_for(4, PC_UNITS, 5));
  pcap_steps::ctrl(8'h10);
  pcap_steps::wait_level(4, 5, 16us, "CL4 capped");

  // deny
  tb_steps::reg_write(REG_DENY_BACKOFF, 32'd200);
  qdev_mode[D_CL0 + 4] = QDEV_DENY;
  power_steps::pd_set(dom_vec_t'(1) << (D_CL0 + 4));
  while (!(qdev_denies[D_CL0 + 4] >= 2)) @(posedge sys_clk);
  pcap_steps::level_of(4, level);
  check(level == 5, $sformatf("deny: CL4 at level %0d in its retries, expected 5", level));
  power_steps::pd_clr(dom_vec_t'(1) << (D_CL0 + 4));
  power_steps::wait_pd_state(D_CL0 + 4, PD_NORMAL);
  qdev_mode[D_CL0 + 4] = QDEV_ACCEPT;
  #(3us);
  pcap_steps::level_of(4, level);
  check(level == 5, $sformatf("deny: CL4 at level %0d back in NORMAL, expected 5", level));

  // cancelled power-down
  qdev_delay_cycles[D_CL0 + 4] = 300;
  power_steps::pd_set(dom_vec_t'(1) << (D_CL0 + 4));
  while (qreqn[D_CL0 + 4] !== 1'b0) @(posedge sys_clk);
  power_steps::pd_clr(dom_vec_t'(1) << (D_CL0 + 4));
  power_steps::wait_pd_state(D_CL0 + 4, PD_NORMAL);
  qdev_delay_cycles[D_CL0 + 4] = 2;
  check(iso_en[D_CL0 + 4] === 1'b0, "cancel: CL4 isolated");
  #(3us);
  pcap_steps::level_of(4, level);
  check(level == 5, $sformatf("cancel: CL4 at level %0d back in NORMAL, expected 5", level));

  // SLEEP entry aborted by a deny of CL4
  tb_steps::reg_write(REG_SLEEP_MASK, 32'(1) << (D_CL0 + 4));
  tb_steps::reg_write(REG_WAKE_EN, 32'h1);
  qdev_mode[D_CL0 + 4] = QDEV_DENY;
  tb_steps::reg_write(REG_SYS_MODE, 32'(MODE_SLEEP));
  md_wait_mode(MODE_ACTIVE, "SLEEP entry denied by CL4", 60us);
  qdev_mode[D_CL0 + 4] = QDEV_ACCEPT;
  power_steps::wait_pd_state(D_CL0 + 4, PD_NORMAL);
  #(3us);
  pcap_steps::level_of(4, level);
  check(level == 5, $sformatf("SLEEP abort: CL4 at level %0d back in NORMAL, expected 5", level));
  pcap_steps::finish("mode kept");
endtask

// SLOW CLUSTER WITH A SHORT PERIOD AND FIRST ANSWERS
// CL6 on REF/32 with a 2 us period: the handshake outlasts the period, every second tick is
// skipped with OVERRUN, and the level does not ratchet. EN set after a long busy time, IDLE
// exit and a deny return take no decision on their first answer.
task automatic test_pcap_slow_cluster();
  logic [31:0] data;
  int          level;
  tb_steps::set_watchdog(4_000_000);
  pcap_steps::boot(7, 1, PC_UNITS, 2);
  droop_steps::disarm_all();
  clock_steps::ck_switch(C_CL0_CORE + 6, SRC_REF, 32, "CL6_CORE onto REF/32");
  pcap_steps::delay(6, 2, 4);
  // the budget sits just above one period's activity, so a window of two periods is over it
  pcap_steps::budget(6, longint'(real'(PC_UNITS) * 2.0 * 100.0 / 32.0 * real'(PCAP_ENERGY_RESET) * 1.3));
  for (int n = 0; n < NUM_CLUSTERS; n++) if (n != 6) pcap_steps::budget(n, pcap_steps::budget_for(n, PC_UNITS, 0));
  pcap_steps::period = 2;
  pcap_steps::ctrl(8'h40);
  #(10us);
  pcap_steps::level_of(6, level);
  check(level == 0, $sformatf("slow cluster: CL6 ratcheted to level %0d on windows of two periods", level));
  tb_steps::reg_read(REG_PCAP_ERR, data);
  check(data[16 + 6] == 1'b1, $sformatf("slow cluster: PCAP_ERR 'h%06h without CL6 OVERRUN", data));
  pcap_steps::finish("slow cluster");
  pcap_steps::write(REG_PCAP_ERR, 32'hFF_FFFF);
  pcap_steps::ctrl(8'h00);
  pcap_steps::delay(6, 2, 6);
  clock_steps::ck_clk_cfg(C_CL0_CORE + 6, SRC_PLL0, 1);
  clock_steps::ck_wait_slice(C_CL0_CORE + 6, ck_env.compute_pll_sel ? SRC_PLL1 : SRC_PLL0, 1,
                             "CL6_CORE back onto the pair");
  pcap_steps::period = 1;

  // EN set after a long busy time: the count since the last window is over any budget, and is
  // not judged
  for (int n = 0; n < NUM_CLUSTERS; n++) pcap_steps::budget(n, pcap_steps::budget_for(n, PC_UNITS, 0));
  #(6us);
  pcap_steps::ctrl(PC_ALL);
  #(4us);
  for (int n = 0; n < NUM_CLUSTERS; n++) begin
    pcap_steps::level_of(n, level);
    check(level == 0, $sformatf("first answer after EN: CL%0d at level %0d", n, level));
  end

  // IDLE exit: the first window spans the stop and is not judged
  tb_steps::reg_write(REG_IDLE_MASK, 32'(1) << (D_CL0 + 2));
  tb_steps::reg_write(REG_WAKE_EN, 32'h1);
  tb_steps::reg_write(REG_SYS_MODE, 32'(MODE_IDLE));
  md_wait_mode(MODE_IDLE, "IDLE entry with CL2", 40us);
  #(2us);
  wake_pin = 1'b1;
  tb_steps::wait_ref(4);
  wake_pin = 1'b0;
  md_wait_mode(MODE_ACTIVE, "IDLE exit", 40us);
  #(3us);
  pcap_steps::level_of(2, level);
  check(level == 0, $sformatf("first answer after IDLE: CL2 at level %0d", level));

  // deny return: the quiesce stopped nothing, and the windows around it are not judged
  tb_steps::reg_write(REG_DENY_BACKOFF, 32'd200);
  qdev_mode[D_CL0 + 5] = QDEV_DENY;
  power_steps::pd_set(dom_vec_t'(1) << (D_CL0 + 5));
  while (!(qdev_denies[D_CL0 + 5] >= 2)) @(posedge sys_clk);
  power_steps::pd_clr(dom_vec_t'(1) << (D_CL0 + 5));
  power_steps::wait_pd_state(D_CL0 + 5, PD_NORMAL);
  qdev_mode[D_CL0 + 5] = QDEV_ACCEPT;
  #(3us);
  pcap_steps::level_of(5, level);
  check(level == 0, $sformatf("first answer after a deny: CL5 at level %0d", level));
  pcap_steps::finish("first answers");
endtask

// RANGE CHECK WHILE CAPPED
// CL7 capped at level 2 with its meter at tight limits passes; its PLL then runs 25 percent
// fast, and the meter of CL7_CORE alone fails it over
task automatic test_pcap_range_capped();
  logic [31:0]  data;
  ck_stat_t     stat;
  ck_opp_stat_t opp_stat;
  realtime      deadline;
  int           active;
  tb_steps::set_watchdog(4_000_000);
  pcap_steps::boot(7, 1);
  droop_meters_tight(200);
  tb_steps::reg_write(REG_CLKMON_EN, 32'd1 << 7);
  pcap_steps::budget(7, pcap_steps::budget_for(7, PC_UNITS, 2));
  pcap_steps::ctrl(8'h80);
  pcap_steps::wait_level(7, 2, 10us, "CL7 capped");
  #(8us);
  tb_steps::reg_read(REG_CLK_FAIL, data);
  check(data == 0, $sformatf("CLK_FAIL 'h%04h with CL7 capped at its rate", data));
  pcap_steps::finish("capped at rate");

  clock_steps::ck_opp_stat(RAIL_COMPUTE, opp_stat);
  active = opp_stat.active_pll ? 1 : 0;
  droop_steps::disarm_all();
  for (int s = 0; s < 2 * NUM_CLUSTERS; s++) period_check_en[s] = 1'b0;
  u_ref_pcap.pause();
  clock_steps::ck_pulse_limit_for(1.3 * 450.0);
  if (active == 1) g_pll[1].u_pll.speed = 1.25;
  else g_pll[0].u_pll.speed = 1.25;
  deadline = $realtime + 20us;
  do clock_steps::ck_clk_stat(C_CL0_CORE + 7, stat);
  while (!(stat.failover && !stat.busy) && $realtime < deadline);
  check(stat.failover && stat.src == SRC_RO, $sformatf("CL7_CORE at 1.25 times its rate while capped not failed over: src %s failover %0b",
                                                       stat.src.name(), stat.failover));
  tb_steps::reg_read(REG_CLK_FAIL, data);
  check(data[7] == 1'b1, $sformatf("CLK_FAIL 'h%04h, expected the CL7_CORE meter", data));
  g_pll[0].u_pll.speed = 1.0;
  g_pll[1].u_pll.speed = 1.0;
endtask

// BUDGETS BESIDE EACH LEVEL'S RATE
// Every cluster at 450/8 with HYST 6, two clusters for each of levels 1 to 4 with the budget
// just above the level's estimate or just below the lighter level's: each settles on one level
// or two adjacent ones, and a budget just below the lighter level holds exactly its level
task automatic test_pcap_budget_levels();
  int trace[NUM_CLUSTERS][$];
  tb_steps::set_watchdog(4_000_000);
  pcap_steps::boot(7, 8, PC_UNITS, 2);
  pcap_steps::hyst = 6;
  for (int n = 0; n < NUM_CLUSTERS; n++) begin
    int   level;
    real  where;
    level = 1 + n / 2;
    where = n % 2 == 0 ? 0.03 : 0.97;
    pcap_steps::budget(n, pcap_steps::budget_for(n, PC_UNITS, level, where));
  end
  pcap_steps::ctrl(PC_ALL);
  #(20us);
  pcap_steps::poll_levels(6, trace);
  for (int n = 0; n < NUM_CLUSTERS; n++) begin
    int lo;
    int hi;
    int level;
    level = 1 + n / 2;
    lo = 8;
    hi = -1;
    foreach (trace[n][i]) begin
      if (trace[n][i] < lo) lo = trace[n][i];
      if (trace[n][i] > hi) hi = trace[n][i];
    end
    info($sformatf("budget levels: CL%0d needs level %0d, levels %p", n, level, trace[n]));
    check(hi - lo <= 1 && lo >= level - 1 && hi <= level + 1,
          $sformatf("budget levels: CL%0d moved over levels %0d to %0d, needed %0d", n, lo, hi, level));

    // A jitter of one edge can take a budget 3 percent above the level one deeper, but a budget
    // 97 percent of the way up neither releases nor goes over, whatever the level
    if (n % 2 == 1) begin
      check(lo == level && hi == level,
            $sformatf("budget levels: CL%0d held levels %0d to %0d, needed %0d alone", n, lo, hi, level));
    end
  end
  pcap_steps::finish("budget levels");
endtask

// CAP WITH A DROOP
// Every cluster capped at level 3, a droop on each: the attack bound holds and the release ends
// at the cap level; the droop model scores both
task automatic test_pcap_droop();
  int      level;
  realtime worst;
  tb_steps::set_watchdog(4_000_000);
  pcap_steps::boot(7, 2);
  droop_steps::ctrl(DR_ALL, 1'b0, 8, 8);
  for (int n = 0; n < NUM_CLUSTERS; n++) pcap_steps::budget(n, pcap_steps::budget_for(n, PC_UNITS, 3));
  pcap_steps::ctrl(PC_ALL);
  for (int n = 0; n < NUM_CLUSTERS; n++) pcap_steps::wait_level(n, 3, 12us, "capped before the droop");
  u_ref_droop.clear_attack_figures();
  for (int k = 0; k < 3; k++) begin
    for (int n = 0; n < NUM_CLUSTERS; n++) droop_steps::level(n, 1'b1);
    #(80ns + real'(k) * 17ns);
    for (int n = 0; n < NUM_CLUSTERS; n++) droop_steps::level(n, 1'b0);
    #(droop_steps::release_time());
  end
  u_ref_droop.close_attacks();
  worst = -1.0e9;
  for (int s = 0; s < 2 * NUM_CLUSTERS; s++) begin
    check(u_ref_droop.attack_events(s) > 0, $sformatf("slice %0d: no attack scored", s));
    if (u_ref_droop.attack_worst_of(s) > worst) worst = u_ref_droop.attack_worst_of(s);
  end
  figure("pcap_droop_attack_div2_ps", longint'(worst * 1000.0 / 1ns),
         longint'(4.0 * u_ref_droop.undivided[0] * 1000.0 / 1ns) - 1);
  for (int n = 0; n < NUM_CLUSTERS; n++) begin
    pcap_steps::level_of(n, level);
    check(level >= 2 && level <= 4, $sformatf("droop: CL%0d at level %0d after the droops, expected near 3", n, level));
  end
  pcap_steps::finish("cap with droops");
endtask

// CAP WITH THE CRIT THROTTLE
// Capped clusters throttled by a crit, held in the hot shutdown's quiesce by stalling devices:
// the slices run the deepest level from 16 cycles after the sample over the cap level, which
// the quiesce keeps
task automatic test_pcap_throttle();
  realtime on_time;
  realtime sys_period;
  int      level;
  tb_steps::set_watchdog(4_000_000);
  pcap_steps::boot(7, 1);
  clock_steps::ck_therm_setup();
  tb_steps::reg_write(REG_LPI_TIMEOUT, 32'hFFFF);
  tb_steps::reg_write(REG_THERM_MAP, 32'hFF_FFF8);
  ck_therm.map[0] = '0;
  clock_steps::ck_trip(0, 'hA00, 'hB00, 'h20);
  sys_period = target_steps::tg_sys_period();
  for (int n = 0; n < NUM_CLUSTERS; n++) pcap_steps::budget(n, pcap_steps::budget_for(n, PC_UNITS, 2));
  pcap_steps::ctrl(PC_ALL);
  for (int n = 0; n < NUM_CLUSTERS; n++) pcap_steps::wait_level(n, 2, 10us, "capped before the crit");
  for (int d = 0; d < NUM_CLUSTERS; d++) begin
    qdev_mode[D_CL0 + d]         = QDEV_STALL;
    qdev_allow_forced[D_CL0 + d] = 1'b1;
    u_pdev.mode[d]               = u_pdev.PDEV_STALL;
    u_pdev.allow_forced[d]       = 1'b1;
  end
  for (int s = 0; s < 2 * NUM_CLUSTERS; s++) u_ref_droop.windows_checked[s] = 0;
  droop_steps::crit_on(on_time);
  u_ref_droop.throttle(on_time, on_time + real'(PC_THROTTLE) * sys_period, 1.0e15, 1.0e15);
  u_ref_pcap.throttle_on(on_time, on_time + real'(PC_THROTTLE) * sys_period);
  #(4us);
  for (int n = 0; n < NUM_CLUSTERS; n++) begin
    pcap_steps::level_of(n, level);
    check(level == 2, $sformatf("throttle: CL%0d at level %0d in the quiesce, expected 2", n, level));
  end
  for (int s = 0; s < 2 * NUM_CLUSTERS; s++) begin
    check(u_ref_droop.windows_checked[s] > 0, $sformatf("throttle: no deepest-level window scored on slice %0d", s));
  end
  pcap_steps::finish("throttle");
endtask

// COMPUTE RAISE AND LOWER WHILE CAPPED
// The window of each move is not judged, the estimate takes the new OPP's energy, and no
// cluster clock stops longer than 4 slow-clock periods across the switch
task automatic test_pcap_compute_move();
  realtime worst_stop;
  tb_steps::set_watchdog(4_000_000);
  pcap_steps::boot(6, 1);
  pcap_steps::set_energy(6, 16);
  pcap_steps::set_energy(7, 20);
  for (int n = 0; n < NUM_CLUSTERS; n++) pcap_steps::budget(n, pcap_steps::budget_for(n, PC_UNITS, 2));
  pcap_steps::ctrl(PC_ALL);
  for (int n = 0; n < NUM_CLUSTERS; n++) pcap_steps::wait_level(n, 2, 10us, "capped at OPP 6");
  worst_stop = 0;
  for (int r = 0; r < 2; r++) begin
    ck_opp_stat_t stat;
    int           to;
    to = r == 0 ? 7 : 6;
    droop_steps::disarm_all();
    for (int s = 0; s < 2 * NUM_CLUSTERS; s++) dr_switch_edges[s].delete();
    dr_switch_record = 1'b1;
    info($sformatf("compute move: COMPUTE to OPP %0d", to));
    u_ref_pcap.opp_moving(to);
    clock_steps::ck_opp_request(RAIL_COMPUTE, to);
    clock_steps::ck_wait_rail(RAIL_COMPUTE, "move while capped", stat);
    u_ref_pcap.opp_moved(to);
    pcap_steps::opp = to;
    dr_switch_record = 1'b0;
    clock_steps::ck_set_rail_pll(RAIL_COMPUTE, to);
    ck_env.compute_pll_sel = stat.active_pll;
    for (int s = 0; s < 2 * NUM_CLUSTERS; s++) begin
      for (int i = 1; i < dr_switch_edges[s].size(); i++) begin
        if (dr_switch_edges[s][i] - dr_switch_edges[s][i-1] - 2.5ns > worst_stop) begin
          worst_stop = dr_switch_edges[s][i] - dr_switch_edges[s][i-1] - 2.5ns;
        end
      end
    end
    droop_steps::arm_all();
    #(6us);
    pcap_steps::read_all($sformatf("after the move to OPP %0d", to));
  end
  check(u_ref_pcap.not_judged[2] > 0, "no window was left unjudged for a COMPUTE move");
  figure("pcap_compute_switch_clock_stop_ps", longint'(worst_stop * 1000.0 / 1ns), longint'(4.0 * 2.5 * 1000.0));
  pcap_steps::finish("compute move");
endtask

// THERMAL CAP WHILE CAPPED
// A warn lowers COMPUTE from OPP 7 to the cap; the estimate follows the lower OPP's energy and
// the level settles on what the new estimate needs
task automatic test_pcap_thermal_cap();
  ck_opp_stat_t stat;
  int           level;
  tb_steps::set_watchdog(4_000_000);
  pcap_steps::boot(7, 1);
  clock_steps::ck_therm_setup();
  for (int e = 0; e < NUM_OPPS; e++) pcap_steps::set_energy(e, e == 7 ? 24 : 8);
  for (int n = 0; n < NUM_CLUSTERS; n++) pcap_steps::budget(n, pcap_steps::budget_for(n, PC_UNITS, 5));
  pcap_steps::ctrl(PC_ALL);
  for (int n = 0; n < NUM_CLUSTERS; n++) pcap_steps::wait_level(n, 5, 14us, "capped at OPP 7");
  droop_steps::disarm_all();
  u_ref_pcap.opp_moving(3);
  clock_steps::ck_trip(2, 'h800, 'hF00, 'h40);
  clock_steps::ck_sample(2, 'h810);
  clock_steps::ck_wait_rail(RAIL_COMPUTE, "warn cap", stat);
  check(stat.cur == 3, $sformatf("thermal cap: COMPUTE at OPP %0d, expected the warn cap 3", stat.cur));
  u_ref_pcap.opp_moved(stat.cur);
  pcap_steps::opp = stat.cur;
  info($sformatf("thermal cap: COMPUTE at OPP %0d", stat.cur));
  clock_steps::ck_set_rail_pll(RAIL_COMPUTE, stat.cur);
  ck_env.compute_pll_sel = stat.active_pll;
  droop_steps::arm_all();
  #(10us);
  for (int n = 0; n < NUM_CLUSTERS; n++) begin
    pcap_steps::level_of(n, level);
    check(level < 5, $sformatf("thermal cap: CL%0d still at level %0d with a third of the energy", n, level));
  end
  pcap_steps::finish("thermal cap");
endtask

// AVS RUNNING
// Trim steps on COMPUTE beside the capping loop; the cap levels hold
task automatic test_pcap_avs();
  int level;
  tb_steps::set_watchdog(4_000_000);
  pcap_steps::boot(7, 1);
  for (int n = 0; n < NUM_CLUSTERS; n++) pcap_steps::budget(n, pcap_steps::budget_for(n, PC_UNITS, 3));
  pcap_steps::ctrl(PC_ALL);
  for (int m = 0; m < NUM_CPMS; m++) avs_set_offset(m, 20);
  avs_steps::av_enable(RAIL_COMPUTE, 1, 1, 2);
  #(24us);
  for (int n = 0; n < NUM_CLUSTERS; n++) begin
    pcap_steps::level_of(n, level);
    check(level >= 2 && level <= 4, $sformatf("AVS: CL%0d at level %0d, needed 3", n, level));
  end
  tb_steps::reg_write(REG_AVS_CTRL0 + APB_ADDR_W'(4 * RAIL_COMPUTE), avs_steps::av_ctrl_word(1'b0, 1, 1, 2));
  pcap_steps::finish("AVS");
endtask

// IDLE ENTRY AND EXIT
// CL1 and CL2 capped go into IDLE twice at different points of the period; the level is kept
// and the first answer after the exit takes no decision
task automatic test_pcap_idle();
  int level;
  tb_steps::set_watchdog(4_000_000);
  pcap_steps::boot(7, 1);
  for (int n = 0; n < NUM_CLUSTERS; n++) pcap_steps::budget(n, pcap_steps::budget_for(n, PC_UNITS, 4));
  pcap_steps::ctrl(PC_ALL);
  for (int n = 1; n < 3; n++) pcap_steps::wait_level(n, 4, 14us, "capped before IDLE");
  tb_steps::reg_write(REG_IDLE_MASK, (32'(1) << (D_CL0 + 1)) | (32'(1) << (D_CL0 + 2)));
  tb_steps::reg_write(REG_WAKE_EN, 32'h1);
  for (int k = 0; k < 2; k++) begin
    #(real'(k) * 0.3us);
    // the stopped slices leave the scoring, and the first edge after the restart must pass
    for (int n = 1; n < 3; n++) begin
      u_ref_droop.disarm_slice(n);
      u_ref_droop.disarm_slice(n + NUM_CLUSTERS);
    end
    tb_steps::reg_write(REG_SYS_MODE, 32'(MODE_IDLE));
    md_wait_mode(MODE_IDLE, "IDLE entry", 40us);
    #(2us);
    for (int n = 1; n < 3; n++) begin
      pcap_steps::level_of(n, level);
      check(level == 4, $sformatf("IDLE: CL%0d at level %0d while stopped", n, level));
    end
    wake_pin = 1'b1;
    tb_steps::wait_ref(4);
    wake_pin = 1'b0;
    while (qreqn[D_CL0 + 1] !== 1'b1 || qreqn[D_CL0 + 2] !== 1'b1) @(posedge sys_clk);
    for (int n = 1; n < 3; n++) begin
      droop_steps::arm(n, 1'b1);
      droop_steps::arm(n + NUM_CLUSTERS, 1'b1);
    end
    md_wait_mode(MODE_ACTIVE, "IDLE exit", 40us);
    #(2us);
    for (int n = 1; n < 3; n++) begin
      pcap_steps::level_of(n, level);
      check(level == 4, $sformatf("IDLE exit: CL%0d at level %0d, expected 4", n, level));
    end
  end
  pcap_steps::finish("IDLE");
endtask

// POWER CYCLE
// CL3 capped is powered down and up: level 0 from POWEROFF, samples resume once NORMAL, and
// the first answer opens a window only
task automatic test_pcap_power_cycle();
  int level;
  tb_steps::set_watchdog(4_000_000);
  pcap_steps::boot(7, 1);
  pcap_steps::budget(3, pcap_steps::budget_for(3, PC_UNITS, 4));
  pcap_steps::ctrl(8'h08);
  pcap_steps::wait_level(3, 4, 14us, "CL3 capped");
  u_ref_droop.disarm_slice(3);
  u_ref_droop.disarm_slice(3 + NUM_CLUSTERS);
  period_check_en[3] = 1'b0;
  period_check_en[3 + NUM_CLUSTERS] = 1'b0;
  power_steps::pd_set(dom_vec_t'(1) << (D_CL0 + 3));
  power_steps::wait_pd_state(D_CL0 + 3, PD_OFF);
  pcap_steps::level_of(3, level);
  check(level == 0, $sformatf("power cycle: CL3 at level %0d while OFF", level));
  #(3us);
  power_steps::pd_clr(dom_vec_t'(1) << (D_CL0 + 3));
  power_steps::wait_pd_state(D_CL0 + 3, PD_NORMAL);
  tb_steps::wait_sys(20);
  droop_steps::arm(3, 1'b1);
  droop_steps::arm(3 + NUM_CLUSTERS, 1'b1);
  pcap_steps::wait_level(3, 4, 16us, "capped again after the power-up");
  pcap_steps::finish("power cycle");
endtask

// FAULT
// CL3 capped is powered down, and its power-up faults on a main switch that never acks: no
// sample while in FAULT, level 0, and a retry brings the loop back
task automatic test_pcap_fault();
  int          level;
  logic [31:0] data;
  tb_steps::set_watchdog(4_000_000);
  pcap_steps::boot(7, 1);
  pcap_steps::budget(3, pcap_steps::budget_for(3, PC_UNITS, 4));
  pcap_steps::ctrl(8'h08);
  pcap_steps::wait_level(3, 4, 14us, "CL3 capped");
  u_ref_droop.disarm_slice(3);
  u_ref_droop.disarm_slice(3 + NUM_CLUSTERS);
  period_check_en[3] = 1'b0;
  period_check_en[3 + NUM_CLUSTERS] = 1'b0;
  tb_steps::reg_write(REG_SW_TIMEOUT, 32'd5);
  tb_steps::reg_write(REG_PD_REQ_SET, 32'(1) << (D_CL0 + 3));
  power_steps::wait_pd_state(D_CL0 + 3, PD_OFF);
  sw_main_no_ack[D_CL0 + 3] = 1'b1;
  tb_steps::reg_write(REG_PD_REQ_CLR, 32'(1) << (D_CL0 + 3));
  power_steps::wait_pd_state(D_CL0 + 3, PD_FAULT);
  pcap_steps::level_of(3, level);
  check(level == 0, $sformatf("fault: CL3 at level %0d in FAULT", level));
  check(act_req[3] === 1'b0, "fault: CL3 request up in FAULT");
  #(4us);
  check(act_req[3] === 1'b0, "fault: CL3 sampled in FAULT");
  sw_main_no_ack[D_CL0 + 3] = 1'b0;
  tb_steps::reg_write(REG_PD_ERR, 32'hFFFF_FFFF);
  tb_steps::reg_write(REG_PD_REQ_CLR, 32'(1) << (D_CL0 + 3));
  power_steps::wait_pd_state(D_CL0 + 3, PD_NORMAL);
  tb_steps::wait_sys(20);
  pcap_steps::wait_level(3, 4, 16us, "capped again after the retry");
  tb_steps::reg_read(REG_PCAP_ERR, data);
  pcap_steps::finish("fault");
endtask

// WARM RESET MID-SAMPLE
// Capping goes on through a warm reset with requests outstanding; the first access after the
// reset reads PCAP_CTRL unchanged
task automatic test_pcap_warm_reset();
  logic [31:0] data;
  bit          err;
  int          level;
  tb_steps::set_watchdog(4_000_000);
  pcap_steps::boot(7, 1);
  pcap_steps::delay(0, 200, 200);
  for (int n = 0; n < NUM_CLUSTERS; n++) pcap_steps::budget(n, pcap_steps::budget_for(n, PC_UNITS, 3));
  pcap_steps::ctrl(PC_ALL);
  for (int n = 1; n < NUM_CLUSTERS; n++) pcap_steps::wait_level(n, 3, 12us, "capped before the warm reset");
  droop_steps::disarm_all();
  while (act_req[0] !== 1'b1) @(posedge sys_clk);
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b1;
  tb_steps::reg_write(REG_RST_REQ, 32'(RST_REQ_WARM));
  wait (rst_n[R_MGMT] === 1'b0);
  wait (rst_n[R_MGMT] === 1'b1);
  u_apb.read_now(REG_PCAP_CTRL, data, err);
  check(!err && data == pcap_steps::ctrl_word(PC_ALL, pcap_steps::period, pcap_steps::release_count, pcap_steps::hyst,
                                               pcap_steps::timeout),
        $sformatf("first access after the warm reset: PCAP_CTRL 'h%08h, PSLVERR %0b", data, err));
  power_steps::wait_boot_done();
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b0;
  pcap_steps::delay(0, 2, 6);
  for (int n = 1; n < NUM_CLUSTERS; n++) begin
    pcap_steps::level_of(n, level);
    check(level >= 2 && level <= 4, $sformatf("warm reset: CL%0d at level %0d after the reset, expected near 3", n, level));
  end
  droop_steps::arm_all();
  #(6us);
  pcap_steps::finish("warm reset");
endtask

// COLD RESET
// Levels, registers and errors return to reset; the first access after the reset reads them
task automatic test_pcap_cold_reset();
  logic [31:0] data;
  bit          err;
  tb_steps::set_watchdog(4_000_000);
  pcap_steps::boot(7, 1);
  for (int n = 0; n < NUM_CLUSTERS; n++) pcap_steps::budget(n, pcap_steps::budget_for(n, PC_UNITS, 6));
  pcap_steps::ctrl(PC_ALL);
  #(10us);
  droop_steps::disarm_all();
  u_ref_droop.cold_reset();
  u_ref_pcap.cold_reset();
  model.reset_cold();
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b1;
  tb_steps::reg_write(REG_RST_REQ, 32'(RST_REQ_COLD));
  wait (rst_n[R_MGMT] === 1'b0);
  u_apb.read_now(REG_PCAP_CTRL, data, err);
  check(!err && data == PCAP_CTRL_RESET_WORD, $sformatf("first access after the cold reset: PCAP_CTRL 'h%08h, PSLVERR %0b", data, err));
  u_apb.read_now(REG_PCAP_STAT0, data, err);
  check(!err && data == 0, $sformatf("PCAP_STAT[0] 'h%08h after the cold reset", data));
  u_apb.read_now(REG_PCAP_BUDGET0, data, err);
  check(!err && data == 32'hFFFF_FFFF, $sformatf("PCAP_BUDGET[0] 'h%08h after the cold reset", data));
  u_apb.read_now(REG_PCAP_EST0, data, err);
  check(!err && data == 0, $sformatf("PCAP_EST[0] 'h%08h after the cold reset", data));
  power_steps::wait_boot_done();
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b0;
  tb_steps::reg_read(REG_PCAP_ERR, data);
  check(data == 0, $sformatf("PCAP_ERR 'h%08h after the cold reset", data));
  check(act_req === '0, $sformatf("act_req_o 'h%02h after the cold reset", act_req));
  u_ref_pcap.start(0);
  u_ref_droop.start(vreg_code[RAIL_COMPUTE]);
  for (int s = 0; s < 2 * NUM_CLUSTERS; s++) begin
    u_ref_droop.arm_slice(s, 1000.0 / ck_expect(C_CL0_CORE + s, SRC_RO, 1) * 1ns, 1);
  end
  #(3us);
  pcap_steps::finish("cold reset");
endtask

localparam logic [31:0] PCAP_CTRL_RESET_WORD = {PCAP_TIMEOUT_RESET, PCAP_HYST_RESET, PCAP_RELEASE_RESET,
                                                PCAP_PERIOD_RESET, 8'h00};

// TIMEOUT OF A HUNG CLUSTER
// CL5 never answers: TIMEOUT within a microsecond of its limit, OVERRUN at the ticks it blocks,
// the interrupt, and the loop back once the cluster answers
task automatic test_pcap_timeout();
  logic [31:0] data;
  tb_steps::set_watchdog(4_000_000);
  pcap_steps::boot(7, 1);
  pcap_steps::timeout = 4;
  pcap_steps::period  = 2;
  tb_steps::reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_PCAP);
  tb_steps::reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_PCAP);
  for (int n = 0; n < NUM_CLUSTERS; n++) pcap_steps::budget(n, pcap_steps::budget_for(n, PC_UNITS, 0));
  pcap_steps::ctrl(PC_ALL);
  #(5us);
  pcap_steps::hang(5, 1'b1);
  #(12us);
  tb_steps::reg_read(REG_PCAP_ERR, data);
  check(data[8 + 5] == 1'b1 && data[16 + 5] == 1'b1, $sformatf("hung CL5: PCAP_ERR 'h%06h, expected TIMEOUT and OVERRUN", data));
  check((data & ~(32'h01_0100 << 5)) == 0, $sformatf("hung CL5: PCAP_ERR 'h%06h has other bits", data));
  check(irq === 1'b1, "hung CL5: irq_o low with the PCAP cause enabled");
  pcap_steps::read_all("hung");
  pcap_steps::hang(5, 1'b0);
  #(4us);
  pcap_steps::write(REG_PCAP_ERR, 32'hFF_FFFF);
  tb_steps::reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_PCAP);
  #(6us);
  tb_steps::reg_read(REG_PCAP_ERR, data);
  check(data == 0, $sformatf("CL5 answering again: PCAP_ERR 'h%06h", data));
  check(irq === 1'b0, "irq_o high after the PCAP cause was cleared");
  pcap_steps::finish("timeout");
endtask

// CEILING
// A budget no level can meet: level 7, CEILING on every judged window after, and the interrupt
task automatic test_pcap_ceiling();
  logic [31:0] data;
  int          level;
  tb_steps::set_watchdog(4_000_000);
  pcap_steps::boot(7, 1);
  tb_steps::reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_PCAP);
  pcap_steps::budget(2, longint'(pcap_steps::estimate_at(2, PC_UNITS, 7) * 0.8));
  pcap_steps::budget(6, longint'(pcap_steps::estimate_at(6, PC_UNITS, 7) * 0.8));
  pcap_steps::ctrl(8'h44);
  pcap_steps::wait_level(2, 7, 24us, "CL2 to the deepest level");
  #(4us);
  tb_steps::reg_read(REG_PCAP_ERR, data);
  check(data[7:0] == 8'h44, $sformatf("ceiling: PCAP_ERR 'h%06h, expected CEILING of CL2 and CL6", data));
  check(irq === 1'b1, "ceiling: irq_o low with the PCAP cause enabled");
  pcap_steps::read_all("ceiling");

  // cleared, it sets again on the next judged window
  pcap_steps::write(REG_PCAP_ERR, 32'h44);
  #(4us);
  tb_steps::reg_read(REG_PCAP_ERR, data);
  check(data[7:0] == 8'h44, $sformatf("ceiling: PCAP_ERR 'h%06h after a clear, expected CEILING again", data));
  pcap_steps::level_of(6, level);
  check(level == 7, $sformatf("ceiling: CL6 at level %0d", level));
  pcap_steps::finish("ceiling");
endtask

// OVERRUN
// A cluster answering after more than a period overruns on every second tick, and the late
// answers are never judged
task automatic test_pcap_overrun();
  logic [31:0] data;
  int          level;
  tb_steps::set_watchdog(4_000_000);
  pcap_steps::boot(7, 1);
  pcap_steps::delay(1, 600, 600);
  for (int n = 0; n < NUM_CLUSTERS; n++) pcap_steps::budget(n, pcap_steps::budget_for(n, PC_UNITS, 0));
  pcap_steps::budget(1, longint'(pcap_steps::estimate_at(1, PC_UNITS, 0) * 1.3));
  pcap_steps::ctrl(8'h03);
  #(12us);
  tb_steps::reg_read(REG_PCAP_ERR, data);
  check(data[16 + 1] == 1'b1 && data[16] == 1'b0, $sformatf("overrun: PCAP_ERR 'h%06h, expected CL1 OVERRUN only", data));
  pcap_steps::level_of(1, level);
  check(level == 0, $sformatf("overrun: CL1 ratcheted to level %0d on late answers", level));
  pcap_steps::finish("overrun");
endtask

// EN CLEARED WHILE CAPPED
// The level goes one lighter every period until 0, seen on PCAP_STAT every quarter period
task automatic test_pcap_en_clear();
  int      level;
  int      last;
  realtime changed[$];
  tb_steps::set_watchdog(4_000_000);
  pcap_steps::boot(7, 1);
  pcap_steps::budget(0, pcap_steps::budget_for(0, PC_UNITS, 5));
  pcap_steps::ctrl(8'h01);
  pcap_steps::wait_level(0, 5, 16us, "CL0 capped at level 5");
  pcap_steps::ctrl(8'h00);
  last = 5;
  changed.push_back($realtime);
  for (int q = 0; q < 4 * 7; q++) begin
    #(real'(pcap_steps::period) * 0.25us);
    pcap_steps::level_of(0, level);
    if (level != last) begin
      check(last - level == 1, $sformatf("EN clear: CL0 from level %0d to %0d", last, level));
      changed.push_back($realtime);
      last = level;
    end
  end
  check(last == 0, $sformatf("EN clear: CL0 at level %0d after 7 periods", last));
  for (int i = 2; i < changed.size(); i++) begin
    realtime gap;
    gap = changed[i] - changed[i - 1];
    check(gap > (real'(pcap_steps::period) - 0.6) * 1us && gap < (real'(pcap_steps::period) + 0.6) * 1us,
          $sformatf("EN clear: level held %0.2f us, expected a period of %0d us", gap / 1us, pcap_steps::period));
  end
  pcap_steps::finish("EN clear");
endtask

// LOCK
// Under the lock every PCAP register but PCAP_ERR refuses writes; the cap goes on
task automatic test_pcap_lock();
  tb_steps::set_watchdog(2_000_000);
  pcap_steps::boot(7, 1);
  pcap_steps::budget(0, pcap_steps::budget_for(0, PC_UNITS, 2));
  pcap_steps::ctrl(8'h01);
  pcap_steps::wait_level(0, 2, 10us, "capped before the lock");
  tb_steps::reg_write(REG_LOCK, 32'(1) << LOCK_PCAP);
  tb_steps::reg_read_check(REG_LOCK, 32'(1) << LOCK_PCAP, 32'(1) << LOCK_PCAP);
  pcap_steps::write(REG_PCAP_CTRL, pcap_steps::ctrl_word(8'h00, 1, 2, 4, 20));
  pcap_steps::write(REG_PCAP_CTRL, pcap_steps::ctrl_word(8'h01, 1, 2, 4, 20));
  pcap_steps::write(REG_PCAP_BUDGET0, 32'hFFFF_FFFF);
  pcap_steps::write(REG_PCAP_ENERGY0 + 12'h1C, 32'h1);
  pcap_steps::write(REG_PCAP_ERR, 32'hFF_FFFF);
  pcap_steps::read_all("locked");
  pcap_steps::wait_level(0, 2, 4us, "still capped under the lock");
  pcap_steps::finish("lock");
endtask

// REGISTERS
// Reset values, read-back through the field masks, refused values and accesses
task automatic test_pcap_registers();
  logic [APB_ADDR_W-1:0] unmapped[6];
  bit                    err;
  logic [31:0]           data;
  tb_steps::set_watchdog(2_000_000);
  power_steps::boot();
  u_ref_pcap.start(0);
  tb_steps::reg_read_check(REG_PCAP_CTRL, PCAP_CTRL_RESET_WORD);
  tb_steps::reg_read_check(REG_PCAP_ERR, 32'h0);
  for (int i = 0; i < NUM_CLUSTERS; i++) begin
    tb_steps::reg_read_check(REG_PCAP_ENERGY0 + APB_ADDR_W'(4 * i), 32'(PCAP_ENERGY_RESET));
    tb_steps::reg_read_check(REG_PCAP_BUDGET0 + APB_ADDR_W'(4 * i), 32'hFFFF_FFFF);
    tb_steps::reg_read_check(REG_PCAP_STAT0 + APB_ADDR_W'(4 * i), 32'h0);
    tb_steps::reg_read_check(REG_PCAP_EST0 + APB_ADDR_W'(4 * i), 32'h0);
  end

  // read-back
  for (int i = 0; i < NUM_CLUSTERS; i++) begin
    pcap_steps::write(REG_PCAP_ENERGY0 + APB_ADDR_W'(4 * i), 32'hA5A5_A500 | i);
    pcap_steps::write(REG_PCAP_BUDGET0 + APB_ADDR_W'(4 * i), 32'h1234_5670 + i);
  end
  pcap_steps::write(REG_PCAP_CTRL, 32'hFFFF_FF00);
  pcap_steps::read_all("read-back");
  for (int i = 0; i < NUM_CLUSTERS; i++) begin
    tb_steps::reg_read(REG_PCAP_ENERGY0 + APB_ADDR_W'(4 * i), data);
    tb_steps::reg_read(REG_PCAP_BUDGET0 + APB_ADDR_W'(4 * i), data);
  end

  // refused values and accesses
  pcap_steps::write(REG_PCAP_CTRL, 32'hFFFF_00FF);
  pcap_steps::write(REG_PCAP_CTRL, 32'hFFF0_FFFF);
  pcap_steps::write(REG_PCAP_CTRL, 32'hFF0F_FFFF);
  pcap_steps::write(REG_PCAP_CTRL, 32'h00FF_FFFF);
  pcap_steps::write(REG_PCAP_STAT0, 32'h0);
  pcap_steps::write(REG_PCAP_EST0 + 12'h1C, 32'h0);
  pcap_steps::write(REG_PCAP_CTRL + 12'h1, 32'h0);
  unmapped = '{12'hB08, 12'hB1C, 12'hB10, 12'hBA0, 12'hBC0, 12'hBFC};
  foreach (unmapped[i]) begin
    pcap_steps::write(unmapped[i], 32'h1);
    tb_steps::reg_read_err(unmapped[i]);
  end
  u_apb.write_strb(REG_PCAP_BUDGET0, 32'h7, 4'h3, err);
  check(err, "a PCAP_BUDGET write with partial strobes was accepted");
  pcap_steps::read_all("refused");
  pcap_steps::write(REG_PCAP_CTRL, PCAP_CTRL_RESET_WORD);
  check(u_ref_pcap.writes_checked > 30, $sformatf("the model scored only %0d capping writes", u_ref_pcap.writes_checked));
  check(u_ref_pcap.mismatches == 0, $sformatf("%0d capping model mismatches", u_ref_pcap.mismatches));
endtask

// FIRST ACCESS AFTER POR AND AFTER A SOFTWARE COLD RESET
task automatic test_pcap_first_access();
  logic [31:0] data;
  bit          err;
  tb_steps::set_watchdog(400_000);
  otp_blank();
  model.reset_cold();
  mon_en = 1'b0;
  por_n  = 1'b0;
  tb_steps::wait_ref(20);
  mon_en = 1'b1;
  por_n  = 1'b1;
  u_apb.read_now(REG_PCAP_CTRL, data, err);
  check(!err && data == PCAP_CTRL_RESET_WORD, $sformatf("first access after POR: PCAP_CTRL 'h%08h, PSLVERR %0b", data, err));
  u_apb.read_now(REG_PCAP_BUDGET0 + 12'h1C, data, err);
  check(!err && data == 32'hFFFF_FFFF, $sformatf("second access after POR: PCAP_BUDGET[7] 'h%08h, PSLVERR %0b", data, err));
  u_apb.read_now(REG_PCAP_STAT0, data, err);
  check(!err && data == 0, $sformatf("third access after POR: PCAP_STAT[0] 'h%08h, PSLVERR %0b", data, err));
  check(act_req === '0, $sformatf("act_req_o 'h%02h after POR", act_req));
  power_steps::wait_boot_done();
  tb_steps::reg_write(REG_PCAP_ENERGY0 + 12'h8, 32'h33);
  tb_steps::reg_write(REG_PCAP_CTRL, pcap_steps::ctrl_word(8'h0F, 3, 5, 6, 7));
  tb_steps::reg_read_check(REG_PCAP_ENERGY0 + 12'h8, 32'h33);
  tb_steps::reg_read_check(REG_PCAP_CTRL, pcap_steps::ctrl_word(8'h0F, 3, 5, 6, 7));

  // the registers return to reset in a software cold reset
  power_steps::cold_reset_by_software();
  tb_steps::reg_read_check(REG_PCAP_CTRL, PCAP_CTRL_RESET_WORD);
  tb_steps::reg_read_check(REG_PCAP_ENERGY0 + 12'h8, 32'(PCAP_ENERGY_RESET));
  tb_steps::reg_read_check(REG_PCAP_ERR, 32'h0);
  check(act_req === '0, $sformatf("act_req_o 'h%02h after the software cold reset", act_req));
endtask

// NEGATIVE CONTROL
// EN clear and every estimate under budget remove no edge; a wrong estimate planted in the
// model is caught by its scoreboard. +PCAP_PERTURB plants it in any test.
task automatic test_pcap_negative_control();
  int unsigned removed;
  int unsigned caught;
  tb_steps::set_watchdog(3_000_000);
  pcap_steps::boot(7, 1);
  for (int n = 0; n < NUM_CLUSTERS; n++) pcap_steps::budget(n, pcap_steps::budget_for(n, PC_UNITS, 3));

  // EN clear over budget
  u_ref_droop.clear_counts();
  #(5us);
  removed = 0;
  for (int s = 0; s < 2 * NUM_CLUSTERS; s++) removed += u_ref_droop.removed_total[s];
  figure("pcap_removed_with_en_clear", removed, 0);

  // EN set and under budget
  for (int n = 0; n < NUM_CLUSTERS; n++) pcap_steps::budget(n, pcap_steps::budget_for(n, PC_UNITS, 0));
  pcap_steps::ctrl(PC_ALL);
  u_ref_droop.clear_counts();
  #(6us);
  removed = 0;
  for (int s = 0; s < 2 * NUM_CLUSTERS; s++) removed += u_ref_droop.removed_total[s];
  figure("pcap_removed_under_budget", removed, 0);
  pcap_steps::finish("negative control, clean part");

  // a planted estimate over the budget must show as mismatches of the capping model, which
  // then expects levels the slices never take, so the slices are left unscored
  droop_steps::disarm_all();
  u_ref_pcap.count_only = 1'b1;
  u_ref_pcap.perturb    = longint'(pcap_steps::budget_for(0, PC_UNITS, 0));
  caught = u_ref_pcap.mismatches;
  #(4us);
  pcap_steps::read_all("perturbed");
  caught = u_ref_pcap.mismatches - caught;
  info($sformatf("negative control: the scoreboard reported %0d mismatches on the planted estimate", caught));
  check(caught > 0, "negative control: a wrong estimate in the model went unnoticed");
endtask

// TARGET: OVER-BUDGET ANSWER TO THE DEEPER LEVEL AT THE SLICES
// Each judged window is over budget, so the level steps one deeper every second period from 0
// to 7. For each step the slices' edges are searched for the latest run of passed edges that
// only the lighter level allows; it must end by the first pattern decision after 16 sys_clk
// cycles plus 4 undivided periods from the ack edge.
task automatic test_pcap_target(int divider);
  realtime sys_period;
  realtime acks[$];
  realtime worst;
  realtime bound;
  int      period_us;
  string   name;
  name = $sformatf("pcap_target_div%0d", divider);
  tb_steps::set_watchdog(4_000_000);
  period_us = divider >= 16 ? 2 : 1;
  pcap_steps::boot(7, divider, PC_UNITS, period_us);
  // a slow cluster answers within two of its cycles, so the handshake fits the period
  if (divider >= 16) for (int n = 0; n < NUM_CLUSTERS; n++) pcap_steps::delay(n, 1, 2);
  sys_period = target_steps::tg_sys_period();
  for (int n = 0; n < NUM_CLUSTERS; n++) pcap_steps::budget(n, 1);
  for (int s = 0; s < 2 * NUM_CLUSTERS; s++) u_ref_droop.record(s, 1'b1);
  pcap_steps::ctrl(PC_ALL);
  pcap_steps::wait_level(0, 7, real'(2 * 8 + 4) * real'(period_us) * 1us, name);
  #(real'(period_us) * 2us);
  bound = real'(PC_THROTTLE) * sys_period;
  worst = -1.0e9;
  for (int s = 0; s < 2 * NUM_CLUSTERS; s++) begin
    int      n;
    realtime steps[$];
    n = s % NUM_CLUSTERS;
    // the ack edges of the deeper decisions, in order
    steps.delete();
    foreach (u_ref_pcap.history[n][i]) begin
      if (u_ref_pcap.history[n][i].estimate > 1 && u_ref_pcap.history[n][i].judged) steps.push_back(u_ref_pcap.history[n][i].at);
    end
    check(steps.size() >= 7, $sformatf("%s: slice %0d saw %0d deeper decisions, expected 7", name, s, steps.size()));
    for (int k = 0; k < steps.size() && k < 7; k++) begin
      realtime limit;
      realtime late;
      int      run_needed;
      int      run;
      realtime latest_end;
      // at level k + 1 no run of 8 - k passed edges may end after the new level's first
      // decision, less the 7 - k passes that the new pattern may start with
      run_needed = 8 - k;
      limit = steps[k] + bound + 4.0 * u_ref_droop.undivided[s];
      latest_end = -1.0;
      run = 0;
      for (int i = 0; i < u_ref_droop.rec_time[s].size(); i++) begin
        realtime t;
        t = u_ref_droop.rec_time[s][i];
        if (u_ref_droop.rec_removed[s][i]) run = 0;
        else run++;
        if (t > steps[k] && (k + 1 >= steps.size() || t < steps[k + 1]) && run >= run_needed) latest_end = t;
      end
      if (latest_end < 0) continue;
      late = latest_end - u_ref_droop.undivided[s] / 2.0 - real'(run_needed - 1) * u_ref_droop.period[s] - limit;
      if (late + bound > worst) worst = late + bound;
    end
    u_ref_droop.record(s, 1'b0);
  end
  info($sformatf("%s: latest lighter-level run ends %0.3f ns after the ack edge less 4 undivided periods, bound %0.3f ns",
                 name, worst / 1ns, bound / 1ns));
  figure({name, "_ps"}, longint'(worst * 1000.0 / 1ns), longint'(bound * 1000.0 / 1ns));
  pcap_steps::finish(name);
endtask

// RANDOM MIX WITH CAPPING
// Every cluster capped on steady, ramped and bursty activity through the random mix with droops;
// every COMPUTE entry has the same energy, so the estimate does not depend on the OPP
bit pcap_rn_run = 1'b0;

task automatic pcap_random_enable();
  u_ref_pcap.start(0);
  for (int e = 0; e < NUM_OPPS; e++) pcap_steps::set_energy(e, 16);
  // from about one unit an edge to eight at 450 MHz, so that levels are both taken and released
  for (int n = 0; n < NUM_CLUSTERS; n++) pcap_steps::budget(n, 32'd15_000 + 32'(n) * 32'd15_000);
  pcap_steps::period = 2;
  pcap_steps::timeout = 40;
  pcap_steps::ctrl(PC_ALL);
  pcap_rn_run = 1'b1;
endtask

task automatic pcap_random_reset(bit cold);
  if (cold) begin
    pcap_rn_run = 1'b0;
    u_ref_pcap.cold_reset();
    u_ref_pcap.pause();
  end
endtask

task automatic pcap_random_check(string what);
  pcap_steps::read_all({"random ", what});
  pcap_steps::write(REG_PCAP_ERR, 32'hFF_FFFF);
endtask

task automatic pcap_random_activity();
  forever begin
    int n;
    #($urandom_range(12000, 2000) * 1ns);
    n = $urandom_range(NUM_CLUSTERS - 1, 0);
    case ($urandom_range(2, 0))
      0: pcap_steps::steady(n, $urandom_range(16, 0));
      1: pcap_steps::ramp(n, $urandom_range(16, 0), $urandom_range(16, 0), $urandom_range(40, 1));
      default: pcap_steps::burst(n, $urandom_range(16, 4), $urandom_range(400, 20), $urandom_range(3, 0),
                                 $urandom_range(400, 20));
    endcase
  end
endtask

task automatic test_random_mix_pcap();
  rn_droop = 1'b1;
  rn_pcap  = 1'b1;
  fork
    droop_random_events();
    pcap_random_activity();
  join_none
  test_random_mix(1'b0, 1'b0);
  droop_random_stop();
  info($sformatf("random: %0d capping windows judged, %0d deeper and %0d lighter decisions, %0d capping register reads scored",
                 u_ref_pcap.judged, u_ref_pcap.decisions_deeper, u_ref_pcap.decisions_lighter, u_ref_pcap.reads_checked));
  check(u_ref_pcap.judged > 0, "random: no capping window judged");
  check(u_ref_pcap.mismatches == 0, $sformatf("random: %0d capping model mismatches", u_ref_pcap.mismatches));
endtask

// DISPATCH
task automatic run_pcap_test(input string name, output bit known);
  known = 1'b1;
  if ($value$plusargs("PCAP_PERTURB=%d", u_ref_pcap.perturb)) info("the capping model plants a wrong estimate");
  case (name)
    "pcap_step_converge":     fork test_pcap_step_converge(); join
    "pcap_release":           fork test_pcap_release(); join
    "pcap_lost_capped":       fork test_pcap_lost_capped(); join
    "pcap_mode_kept":         fork test_pcap_mode_kept(); join
    "pcap_slow_cluster":      fork test_pcap_slow_cluster(); join
    "pcap_range_capped":      fork test_pcap_range_capped(); join
    "pcap_budget_levels":     fork test_pcap_budget_levels(); join
    "pcap_droop":             fork test_pcap_droop(); join
    "pcap_throttle":          fork test_pcap_throttle(); join
    "pcap_compute_move":      fork test_pcap_compute_move(); join
    "pcap_thermal_cap":       fork test_pcap_thermal_cap(); join
    "pcap_avs":               fork test_pcap_avs(); join
    "pcap_idle":              fork test_pcap_idle(); join
    "pcap_power_cycle":       fork test_pcap_power_cycle(); join
    "pcap_fault":             fork test_pcap_fault(); join
    "pcap_warm_reset":        fork test_pcap_warm_reset(); join
    "pcap_cold_reset":        fork test_pcap_cold_reset(); join
    "pcap_timeout":           fork test_pcap_timeout(); join
    "pcap_ceiling":           fork test_pcap_ceiling(); join
    "pcap_overrun":           fork test_pcap_overrun(); join
    "pcap_en_clear":          fork test_pcap_en_clear(); join
    "pcap_lock":              fork test_pcap_lock(); join
    "pcap_registers":         fork test_pcap_registers(); join
    "pcap_first_access":      fork test_pcap_first_access(); join
    "pcap_negative_control":  fork test_pcap_negative_control(); join
    "pcap_target_div1":       fork test_pcap_target(1); join
    "pcap_target_div2":       fork test_pcap_target(2); join
    "pcap_target_div3":       fork test_pcap_target(3); join
    "pcap_target_div16":      fork test_pcap_target(16); join
    "pcap_target_div64":      fork test_pcap_target(64); join
    default: known = 1'b0;
  endcase
endtask
