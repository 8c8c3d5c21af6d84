// Droop-triggered clock stretching tests of the PRCM top level, scored by the droop model.

localparam int         DR_LEVEL_ORDER[8] = '{0, 7, 6, 5, 4, 3, 2, 1};
localparam logic [7:0] DR_ALL           = 8'hFF;
localparam real        DR_DEPTH_MV      = 80.0;   // load step below the rail
localparam real        DR_FALL_NS       = 60.0;   // its fall, 1.33 mV/ns
localparam int         DR_THROTTLE      = 16;     // crit sample to throttle, sys_clk cycles

// Resets the model cannot see at its pins
always @(negedge por_n) u_ref_droop.power_on();

// Edge record of the COMPUTE clocks around a mux switch
bit      dr_switch_record = 1'b0;
realtime dr_switch_edges[2 * NUM_CLUSTERS][$];

for (genvar s = 0; s < 2 * NUM_CLUSTERS; s++) begin : g_dr_edge
  always @(posedge gen_clk[C_CL0_CORE + s]) if (dr_switch_record) dr_switch_edges[s].push_back($realtime);
end

class droop_steps;
  static int div = 1;
  static int hold = DROOP_HOLD_RESET;
  static int step = DROOP_STEP_RESET;

  // DETECTOR MODELS BY INDEX
  static function void level(int n, bit on);
    case (n)
      0: g_droop[0].u_droop.set_level(on);
      1: g_droop[1].u_droop.set_level(on);
      2: g_droop[2].u_droop.set_level(on);
      3: g_droop[3].u_droop.set_level(on);
      4: g_droop[4].u_droop.set_level(on);
      5: g_droop[5].u_droop.set_level(on);
      6: g_droop[6].u_droop.set_level(on);
      default: g_droop[7].u_droop.set_level(on);
    endcase
  endfunction

  static function void stick(int n, bit on);
    case (n)
      0: g_droop[0].u_droop.stick(on);
      1: g_droop[1].u_droop.stick(on);
      2: g_droop[2].u_droop.stick(on);
      3: g_droop[3].u_droop.stick(on);
      4: g_droop[4].u_droop.stick(on);
      5: g_droop[5].u_droop.stick(on);
      6: g_droop[6].u_droop.stick(on);
      default: g_droop[7].u_droop.stick(on);
    endcase
  endfunction

  static function void load(int n, real depth_mv, real fall_ns, real hold_ns, real rise_ns,
                            real ring_mv = 10.0, real ring_ns = 15.0, int rings = 2);
    case (n)
      0: g_droop[0].u_droop.load_step(depth_mv, fall_ns, hold_ns, rise_ns, ring_mv, ring_ns, rings);
      1: g_droop[1].u_droop.load_step(depth_mv, fall_ns, hold_ns, rise_ns, ring_mv, ring_ns, rings);
      2: g_droop[2].u_droop.load_step(depth_mv, fall_ns, hold_ns, rise_ns, ring_mv, ring_ns, rings);
      3: g_droop[3].u_droop.load_step(depth_mv, fall_ns, hold_ns, rise_ns, ring_mv, ring_ns, rings);
      4: g_droop[4].u_droop.load_step(depth_mv, fall_ns, hold_ns, rise_ns, ring_mv, ring_ns, rings);
      5: g_droop[5].u_droop.load_step(depth_mv, fall_ns, hold_ns, rise_ns, ring_mv, ring_ns, rings);
      6: g_droop[6].u_droop.load_step(depth_mv, fall_ns, hold_ns, rise_ns, ring_mv, ring_ns, rings);
      default: g_droop[7].u_droop.load_step(depth_mv, fall_ns, hold_ns, rise_ns, ring_mv, ring_ns, rings);
    endcase
  endfunction

  static function void skew(int n, real width_ns);
    case (n)
      0: g_droop[0].u_droop.skew_at_next_move(width_ns);
      1: g_droop[1].u_droop.skew_at_next_move(width_ns);
      2: g_droop[2].u_droop.skew_at_next_move(width_ns);
      3: g_droop[3].u_droop.skew_at_next_move(width_ns);
      4: g_droop[4].u_droop.skew_at_next_move(width_ns);
      5: g_droop[5].u_droop.skew_at_next_move(width_ns);
      6: g_droop[6].u_droop.skew_at_next_move(width_ns);
      default: g_droop[7].u_droop.skew_at_next_move(width_ns);
    endcase
  endfunction

  static function int skew_pulses(int n);
    case (n)
      0: return g_droop[0].u_droop.skew_pulses;
      1: return g_droop[1].u_droop.skew_pulses;
      2: return g_droop[2].u_droop.skew_pulses;
      3: return g_droop[3].u_droop.skew_pulses;
      4: return g_droop[4].u_droop.skew_pulses;
      5: return g_droop[5].u_droop.skew_pulses;
      6: return g_droop[6].u_droop.skew_pulses;
      default: return g_droop[7].u_droop.skew_pulses;
    endcase
  endfunction

  static function int rises(int n);
    case (n)
      0: return g_droop[0].u_droop.rises;
      1: return g_droop[1].u_droop.rises;
      2: return g_droop[2].u_droop.rises;
      3: return g_droop[3].u_droop.rises;
      4: return g_droop[4].u_droop.rises;
      5: return g_droop[5].u_droop.rises;
      6: return g_droop[6].u_droop.rises;
      default: return g_droop[7].u_droop.rises;
    endcase
  endfunction

  static function int period_fires(int s);
    case (s)
      0: return g_period[0].u_check.fires;
      1: return g_period[1].u_check.fires;
      2: return g_period[2].u_check.fires;
      3: return g_period[3].u_check.fires;
      4: return g_period[4].u_check.fires;
      5: return g_period[5].u_check.fires;
      6: return g_period[6].u_check.fires;
      7: return g_period[7].u_check.fires;
      8: return g_period[8].u_check.fires;
      9: return g_period[9].u_check.fires;
      10: return g_period[10].u_check.fires;
      11: return g_period[11].u_check.fires;
      12: return g_period[12].u_check.fires;
      13: return g_period[13].u_check.fires;
      14: return g_period[14].u_check.fires;
      default: return g_period[15].u_check.fires;
    endcase
  endfunction

  static function void period_count_only(bit on);
    g_period[0].u_check.count_only = on;
    g_period[1].u_check.count_only = on;
    g_period[2].u_check.count_only = on;
    g_period[3].u_check.count_only = on;
    g_period[4].u_check.count_only = on;
    g_period[5].u_check.count_only = on;
    g_period[6].u_check.count_only = on;
    g_period[7].u_check.count_only = on;
    g_period[8].u_check.count_only = on;
    g_period[9].u_check.count_only = on;
    g_period[10].u_check.count_only = on;
    g_period[11].u_check.count_only = on;
    g_period[12].u_check.count_only = on;
    g_period[13].u_check.count_only = on;
    g_period[14].u_check.count_only = on;
    g_period[15].u_check.count_only = on;
  endfunction

  static function int total_fires();
    int total;
    total = 0;
    for (int s = 0; s < 2 * NUM_CLUSTERS; s++) total += period_fires(s);
    return total;
  endfunction

  // REGISTERS
  static function logic [31:0] ctrl_word(logic [7:0] en, bit evt_ie, int hold_periods, int step_periods);
    return {8'(step_periods), 8'(hold_periods), 7'd0, evt_ie, en};
  endfunction

  static task ctrl(logic [7:0] en, bit evt_ie, int hold_periods, int step_periods);
    tb_steps::reg_write(REG_DROOP_CTRL, ctrl_word(en, evt_ie, hold_periods, step_periods));
    hold = hold_periods;
    step = step_periods;
  endtask

  // A write checked against the model's verdict
  static task write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    bit refused;
    bit err;
    refused = u_ref_droop.write_refused(addr, data);
    u_apb.write(addr, data, err);
    check(err == refused, $sformatf("droop write 'h%03h = 'h%08h answered PSLVERR %0b, model %0b", addr, data,
                                    err, refused));
  endtask

  // Reads that the model scores
  static task read_all(string what);
    logic [31:0] data;
    int unsigned base;
    base = u_ref_droop.reads_checked;
    tb_steps::reg_read(REG_DROOP_CTRL, data);
    tb_steps::reg_read(REG_DROOP_STAT, data);
    tb_steps::reg_read(REG_DROOP_ERR, data);
    for (int n = 0; n < NUM_CLUSTERS; n++) tb_steps::reg_read(REG_DROOP_CNT0 + APB_ADDR_W'(4 * n), data);
    check(u_ref_droop.reads_checked > base, $sformatf("%s: the model scored no read", what));
  endtask

  static task read_count(int n, output int unsigned count);
    logic [31:0] data;
    tb_steps::reg_read(REG_DROOP_CNT0 + APB_ADDR_W'(4 * n), data);
    count = data[15:0];
  endtask

  // SLICES
  static function realtime slice_period(int s);
    return 1000.0 / ck_expect(C_CL0_CORE + s, SRC_PLL0, div) * 1ns;
  endfunction

  static function void arm(int s, bit first_must_pass = 1'b0);
    u_ref_droop.arm_slice(s, slice_period(s), div, first_must_pass);
    period_check_en[s] = 1'b1;
  endfunction

  static function void arm_all();
    for (int s = 0; s < 2 * NUM_CLUSTERS; s++) arm(s);
  endfunction

  static function void disarm_all();
    for (int s = 0; s < 2 * NUM_CLUSTERS; s++) begin
      u_ref_droop.disarm_slice(s);
      period_check_en[s] = 1'b0;
    end
  endfunction

  // Full release of the present configuration, with room for the synchronizers
  static function realtime release_time();
    return real'(hold + 6 * step + 8) * slice_period(0) + 40ns;
  endfunction

  // BOOT
  // SYS at 450 MHz on PLL3, COMPUTE at the OPP on the pair at the divider, every detector
  // enabled, the model started and every COMPUTE slice armed
  static task boot(int opp, int divider, int hold_periods = DROOP_HOLD_RESET,
                   int step_periods = DROOP_STEP_RESET, logic [7:0] enable = DR_ALL,
                   int ladder_window = 0);
    ck_opp_stat_t stat;
    div = divider;
    target_steps::tg_boot_450();
    clock_steps::ck_write_ladder(RAIL_COMPUTE, ladder_window);
    if (opp != 0) clock_steps::ck_move_rail(RAIL_COMPUTE, opp, "COMPUTE to the test's OPP");
    clock_steps::ck_set_rail_pll(RAIL_COMPUTE, opp);
    clock_steps::ck_opp_stat(RAIL_COMPUTE, stat);
    ck_env.compute_pll_sel = stat.active_pll;
    clock_steps::ck_compute_on_pair(divider);
    u_ref_droop.start(vreg_code[RAIL_COMPUTE]);
    ctrl(enable, 1'b1, hold_periods, step_periods);
    tb_steps::wait_sys(20);
    arm_all();
  endtask

  static task set_divider(int divider);
    disarm_all();
    div = divider;
    clock_steps::ck_compute_on_pair(divider);
    tb_steps::wait_sys(20);
    arm_all();
  endtask

  // The next time at a phase of a slice's divided period, in undivided periods and a fraction
  static task wait_phase(int s, realtime earliest, int phase, real fraction);
    longint  j;
    realtime t;
    if (earliest < $realtime) earliest = $realtime;
    j = u_ref_droop.slot_at_or_after(s, earliest);
    t = u_ref_droop.slot_time(s, j) + (real'(phase) + fraction) * u_ref_droop.undivided[s];
    while (t < $realtime + 0.01ns) t += u_ref_droop.period[s];
    #(t - $realtime);
  endtask

  // Time after a droop's fall at which a release is in the middle of a level (0 for none)
  static function realtime level_delay(int s, int level_wanted);
    realtime t;
    t = u_ref_droop.period[s];
    if (level_wanted == 0) return real'(hold + 6 * step + 6) * t + 8.0 * u_ref_droop.undivided[s];
    if (level_wanted == 7) return real'(hold / 2) * t;
    return real'(hold + (6 - level_wanted) * step + step / 2 + 1) * t;
  endfunction

  // ATTACK SWEEP
  // Cluster n takes the phase points p with p mod 8 = n of its CORE slice. Below divide 64 each
  // point is met from every release level, at 64 each point from one level and every level at
  // eight points. The MEM slices run at a phase of their own, so a second pass aims at each
  // point of theirs from the deepest level.
  static task attack_cluster(int n, int divider, int quarters, bit mem);
    int      points[$];
    int      total;
    int      levels;
    int      s;
    realtime fall;
    bit      first;
    realtime length;
    s      = mem ? n + NUM_CLUSTERS : n;
    total  = divider >= 64 ? 64 : divider * quarters;
    levels = divider >= 64 || mem ? 1 : 8;
    for (int p = n; p < total; p += NUM_CLUSTERS) points.push_back(p);
    length = real'(divider + 2) * u_ref_droop.undivided[s] + 3.0 * u_ref_droop.period[s];
    fall   = $realtime;
    first  = 1'b1;
    foreach (points[i]) begin
      int phase;
      int quarter;
      phase   = points[i] / quarters;
      quarter = points[i] % quarters;
      for (int k = 0; k < levels; k++) begin
        int level_wanted;
        if (mem) level_wanted = 7;
        else level_wanted = divider >= 64 ? DR_LEVEL_ORDER[i % 8] : DR_LEVEL_ORDER[k];
        wait_phase(s, first ? $realtime : fall + level_delay(s, level_wanted), phase,
                   (real'(quarter) + 0.5) / real'(quarters));
        level(n, 1'b1);
        #(length);
        level(n, 1'b0);
        fall  = $realtime;
        first = 1'b0;
      end
    end
    #(level_delay(s, 0));
  endtask

  static task attack_divider(int divider, int quarters);
    realtime worst;
    realtime bound;
    int      missing;
    int      events;
    set_divider(divider);
    if (divider >= 16) ctrl(DR_ALL, 1'b1, 4, 8);
    else ctrl(DR_ALL, 1'b1, 8, 12);
    #(release_time());

    // A droop that rises while the model still allows the old HOLD and STEP has no single level,
    // so the sweep starts only once the new values are sure to be in force.
    if ($realtime < u_ref_droop.config_unsure_until()) #(u_ref_droop.config_unsure_until() - $realtime);
    u_ref_droop.clear_attack_figures();
    for (int pass = 0; pass < 2; pass++) begin
      for (int n = 0; n < NUM_CLUSTERS; n++) begin
        automatic int cluster = n;
        automatic bit mem = pass == 1;
        fork
          attack_cluster(cluster, divider, quarters, mem);
        join_none
      end
      wait fork;
    end
    u_ref_droop.close_attacks();

    // figure, and the phase and level points reached over the CORE and over the MEM slices
    worst   = -1.0e9;
    bound   = real'(divider + 2) * u_ref_droop.undivided[0];
    missing = 0;
    events  = 0;
    for (int s = 0; s < 2 * NUM_CLUSTERS; s++) begin
      if (u_ref_droop.attack_worst_of(s) > worst) worst = u_ref_droop.attack_worst_of(s);
      events += u_ref_droop.attack_events(s);
    end
    for (int half = 0; half < 2; half++) begin
      bit level_seen[8];
      foreach (level_seen[l]) level_seen[l] = 1'b0;
      for (int p = 0; p < divider; p++) begin
        bit any;
        any = 1'b0;
        for (int l = 0; l < 8; l++) begin
          bit hit;
          hit = 1'b0;
          for (int n = 0; n < NUM_CLUSTERS; n++) hit |= u_ref_droop.attack_cover[n + half * NUM_CLUSTERS][p][l];
          any |= hit;
          level_seen[l] |= hit;
          if (half == 0 && divider < 64 && !hit) missing++;
        end
        if (!any) missing++;
        if (divider < 16) begin
          for (int q = 0; q < quarters; q++) begin
            bit hit;
            hit = 1'b0;
            for (int n = 0; n < NUM_CLUSTERS; n++) hit |= u_ref_droop.sub_cover[n + half * NUM_CLUSTERS][p][q];
            if (!hit) missing++;
          end
        end
      end
      foreach (level_seen[l]) if (!level_seen[l]) missing++;
    end
    check(missing == 0, $sformatf("divide %0d: %0d phase and level points of the attack sweep not reached", divider,
                                  missing));
    info($sformatf("divide %0d: %0d attacks scored, latest passing pair %0.3f ns after a droop, bound %0.3f ns",
                   divider, events, worst / 1ns, bound / 1ns));
    figure($sformatf("droop_attack_div%0d_ps", divider), longint'(worst * 1000.0 / 1ns),
           longint'(bound * 1000.0 / 1ns) - 1);
  endtask

  // RELEASE
  // Every slice is recorded from a droop on every cluster through its release, and the hold
  // and step that explain its removed edges are searched
  static task release_run(string name, bit again);
    realtime fall;
    int      worst_step;
    int      worst_hold;
    int      resolution;
    int      sync_slots;
    for (int s = 0; s < 2 * NUM_CLUSTERS; s++) u_ref_droop.record(s, 1'b1);
    for (int n = 0; n < NUM_CLUSTERS; n++) level(n, 1'b1);
    #(real'(div + 8) * u_ref_droop.undivided[0] + 4.0 * u_ref_droop.period[0]);
    for (int n = 0; n < NUM_CLUSTERS; n++) level(n, 1'b0);
    fall = $realtime;
    if (again) begin
      // a droop at level 4 returns every slice to the deepest level, and its release is the one measured
      #(level_delay(0, 4));
      for (int n = 0; n < NUM_CLUSTERS; n++) level(n, 1'b1);
      #(real'(div + 8) * u_ref_droop.undivided[0]);
      for (int n = 0; n < NUM_CLUSTERS; n++) level(n, 1'b0);
      fall = $realtime;
    end
    #(release_time());
    worst_step = 0;
    worst_hold = 0;
    resolution = 0;
    // The fall reaches the release count through the catcher and two flops of the undivided
    // clock, up to four undivided periods, which the hold measured from the pin includes
    sync_slots = (4 + div - 1) / div;
    for (int s = 0; s < 2 * NUM_CLUSTERS; s++) begin
      int step_lo;
      int step_hi;
      int hold_lo;
      int hold_hi;
      int step_error;
      int hold_error;
      u_ref_droop.analyse_release(s, fall, hold, step, step_lo, step_hi, hold_lo, hold_hi);
      if (step_lo < 0) begin
        fail($sformatf("%s: slice %0d, no hold and step explain the release", name, s));
        continue;
      end
      step_error = (step >= step_lo && step <= step_hi) ? 0
                 : (step < step_lo ? step_lo - step : step - step_hi);
      hold_error = (hold_hi >= hold && hold_lo <= hold + sync_slots) ? 0
                 : (hold_lo > hold + sync_slots ? hold_lo - hold - sync_slots : hold - hold_hi);
      if (step_error > worst_step) worst_step = step_error;
      if (hold_error > worst_hold) worst_hold = hold_error;
      if (step_hi - step_lo > resolution) resolution = step_hi - step_lo;
      if (s == 0) begin
        info($sformatf("%s: CL0_CORE release fits STEP %0d to %0d and a first lighter slot %0d to %0d periods after the fall",
                       name, step_lo, step_hi, hold_lo, hold_hi));
      end
      u_ref_droop.record(s, 1'b0);
    end
    info($sformatf("%s: steps fit within %0d periods of each other", name, resolution));
    figure({name, "_step_error_periods"}, worst_step, 1);
    figure({name, "_hold_error_periods"}, worst_hold, 1);
  endtask

  // Droop model and period checker results at the end of a test
  static task finish(string what);
    read_all(what);
    check(u_ref_droop.mismatches == 0, $sformatf("%s: %0d droop model mismatches", what, u_ref_droop.mismatches));
    check(total_fires() == 0, $sformatf("%s: the period checkers fired %0d times", what, total_fires()));
  endtask

  // CRIT TO THROTTLE WITH DROOP ENABLED
  // The target list's sweep, with every detector enabled and idle
  static task crit_throttle(int opp, int divider);
    string   name;
    realtime period;
    realtime undivided;
    realtime worst_late;
    realtime worst_removed;
    realtime worst_phase;
    int      phases;
    int      min_wait;
    bit      covered[TG_THROTTLE+1];
    bit      complete;
    name = $sformatf("droop_crit_throttle_opp%0d_div%0d", opp, divider);
    clock_steps::ck_therm_boot(opp);
    model.reset_cold();
    void'(model.boot('0));
    clock_steps::ck_move_rail(RAIL_SOC, 7, "SOC to OPP 7 for a 450 MHz SYS");
    clock_steps::ck_switch(C_SYS, SRC_PLL3, 1, "SYS onto PLL3");
    clock_steps::ck_check_mhz(C_SYS, TG_SYS_MHZ, "sys_clk", 200ns);
    tb_steps::reg_write(REG_LPI_TIMEOUT, 32'hFFFF);
    div = divider;
    if (divider != 1) clock_steps::ck_compute_on_pair(divider);
    u_ref_droop.start(vreg_code[RAIL_COMPUTE]);
    ctrl(DR_ALL, 1'b1, DROOP_HOLD_RESET, DROOP_STEP_RESET);
    for (int d = 0; d < NUM_CLUSTERS; d++) begin
      qdev_mode[D_CL0 + d]         = QDEV_STALL;
      qdev_allow_forced[D_CL0 + d] = 1'b1;
      u_pdev.mode[d]               = u_pdev.PDEV_STALL;
      u_pdev.allow_forced[d]       = 1'b1;
    end
    tb_steps::reg_write(REG_THERM_MAP, 32'hFF_FFF8);
    ck_therm.map[0] = '0;
    clock_steps::ck_trip(0, 'hA00, 'hB00, 'h20);
    period    = 1000.0 / clock_steps::ck_expect(C_CL0_CORE, SRC_PLL0, divider) * 1ns;
    undivided = period / divider;
    for (int b = 0; b <= TG_THROTTLE; b++) covered[b] = 1'b0;
    min_wait      = int'((2.0 * period + 4.0 * undivided) / target_steps::tg_sys_period()) + 12;
    worst_late    = 0;
    worst_removed = 0;
    worst_phase   = 0;
    phases        = 0;
    complete      = 1'b0;
    while (!complete && phases < TG_CRIT_PHASES) begin
      realtime late;
      realtime removed;
      realtime phase;
      target_steps::tg_crit_phase(period, undivided, min_wait, phases == 0, covered, late, removed, phase);
      phases++;
      if (late > worst_late) begin
        worst_late  = late;
        worst_phase = phase;
      end
      if (removed > worst_removed) worst_removed = removed;
      complete = 1'b1;
      for (int b = 0; b <= TG_THROTTLE; b++) complete &= covered[b];
    end
    check(complete, $sformatf("%s: %0d crit phases left window cycles without a cluster edge", name, phases));
    check(droop_en === DR_ALL, $sformatf("%s: detectors not enabled (droop_en_o 'h%02h)", name, droop_en));
    info($sformatf("%s: %0d phases, latest unthrottled edge %0t after the sample", name, phases, worst_late));
    figure({name, "_cycles"}, longint'($ceil(worst_late / target_steps::tg_sys_period())), TG_THROTTLE);
  endtask

  // Crit on sensor 0 at the next sample and its throttle window for the model
  static task crit_on(output realtime sample_time);
    realtime previous;
    clock_steps::ck_set_sensor(0, 'hB40);
    previous = clock_steps::ck_sensor_sample_time(0);
    while (clock_steps::ck_sensor_sample_time(0) == previous || g_tsens[0].u_tsens.last_valid_code != 'hB40) begin
      @(posedge sys_clk);
    end
    sample_time = clock_steps::ck_sensor_sample_time(0);
  endtask

  static task crit_off(output realtime sample_time);
    realtime previous;
    clock_steps::ck_set_sensor(0, 'h200);
    previous = clock_steps::ck_sensor_sample_time(0);
    while (clock_steps::ck_sensor_sample_time(0) == previous || g_tsens[0].u_tsens.last_valid_code != 'h200) begin
      @(posedge sys_clk);
    end
    sample_time = clock_steps::ck_sensor_sample_time(0);
  endtask

  // COMPUTE OPP MOVE with the slices re-armed at the new rate
  static task move(int opp, string what);
    ck_opp_stat_t stat;
    disarm_all();
    clock_steps::ck_move_rail(RAIL_COMPUTE, opp, what);
    clock_steps::ck_set_rail_pll(RAIL_COMPUTE, opp);
    clock_steps::ck_opp_stat(RAIL_COMPUTE, stat);
    ck_env.compute_pll_sel = stat.active_pll;
    tb_steps::wait_sys(20);
    arm_all();
  endtask

  // A real droop on every cluster: seen, counted and stretched, and the paths hold
  static task real_droop(string what);
    int base[NUM_CLUSTERS];
    for (int n = 0; n < NUM_CLUSTERS; n++) begin
      base[n] = rises(n);
      load(n, DR_DEPTH_MV, DR_FALL_NS, 100.0, 40.0);
    end
    #(DR_FALL_NS * 1ns + 300ns);
    #(release_time());
    for (int n = 0; n < NUM_CLUSTERS; n++) begin
      check(rises(n) > base[n], $sformatf("%s: the detector of CL%0d did not see an 80 mV droop", what, n));
    end
  endtask
endclass

// ATTACK
task automatic test_droop_attack(int dividers[$]);
  tb_steps::set_watchdog(4_000_000);
  droop_steps::boot(7, dividers[0]);
  foreach (dividers[i]) droop_steps::attack_divider(dividers[i], dividers[i] < 16 ? 4 : 1);
  droop_steps::finish("attack");
endtask

// DROOPS SHORTER THAN AN UNDIVIDED PERIOD
// Pulses of 1 ns on every cluster at eight points of the undivided period at divide 1 and at
// every phase of divide 4, each caught, stretched and counted. CL0_CORE and CL7_CORE are
// metered with limits eight counts either side of the nominal count.
task automatic test_droop_short_pulse();
  int unsigned count;
  int          pulses;
  int          rises_before[NUM_CLUSTERS];
  logic [31:0] data;
  ck_opp_stat_t stat;
  tb_steps::set_watchdog(2_000_000);
  droop_steps::boot(7, 1, 8, 8, DR_ALL);
  pulses = 0;
  for (int n = 0; n < NUM_CLUSTERS; n++) rises_before[n] = droop_steps::rises(n);
  droop_meters_tight(200);
  for (int divider_index = 0; divider_index < 2; divider_index++) begin
    int points;
    int divider;
    divider = divider_index == 0 ? 1 : 4;
    if (divider != 1) droop_steps::set_divider(divider);
    points = divider == 1 ? 8 : 2 * divider;
    for (int p = 0; p < points; p++) begin
      for (int n = 0; n < NUM_CLUSTERS; n++) begin
        automatic int cluster = n;
        automatic int point = (p + n) % points;
        fork
          begin
            if (divider == 1) droop_steps::wait_phase(cluster, $realtime, 0, (real'(point) + 0.5) / 8.0);
            else droop_steps::wait_phase(cluster, $realtime, point / 2, (real'(point % 2) + 0.25) / 2.0);
            droop_steps::level(cluster, 1'b1);
            #1ns;
            droop_steps::level(cluster, 1'b0);
          end
        join_none
      end
      wait fork;
      pulses++;
      #(real'(droop_steps::hold + 4) * droop_steps::slice_period(0) + 100ns);
    end
    #(droop_steps::release_time());
  end
  for (int n = 0; n < NUM_CLUSTERS; n++) begin
    check(droop_steps::rises(n) - rises_before[n] == pulses,
          $sformatf("CL%0d: detector rose %0d times for %0d pulses", n, droop_steps::rises(n) - rises_before[n], pulses));
    droop_steps::read_count(n, count);
    check(count == pulses, $sformatf("CL%0d: %0d droops counted, %0d pulses", n, count, pulses));
  end
  #(2.0 * 2us);
  tb_steps::reg_read(REG_CLK_FAIL, data);
  check(data == 0, $sformatf("CLK_FAIL 'h%04h after droops in metered windows", data));
  droop_meters_alive(4);
  droop_steps::finish("short pulses");
endtask

// TIGHT METERS ON CL0_CORE AND CL7_CORE
// The limits come with the PLL's OPP entry, so the running entry is rewritten with limits of
// eight counts either side and the rail is relocked on it through a step down and back.
task automatic droop_meters_tight(int window);
  ck_opp_stat_t stat;
  int           nominal;
  logic [31:0]  limits;
  int           active;
  // a divided clock is judged as count times divider, so the limits allow the largest divider
  nominal = int'(450.0 * real'(window) / 100.0);
  limits  = {16'(nominal + 8), 16'(nominal - 8)};
  clock_steps::ck_opp_entry(RAIL_COMPUTE, 7, clock_steps::ck_ladder(7), limits[15:0], limits[31:16]);
  droop_steps::move(6, "COMPUTE down for the tight limits");
  droop_steps::move(7, "COMPUTE back up on the tight limits");
  clock_steps::ck_opp_stat(RAIL_COMPUTE, stat);
  active = stat.active_pll ? 2 : 1;
  clock_steps::ck_meter_setup(active, window, 32'hFFFF_0000);
  clock_steps::ck_meter_setup(6, window, 32'hFFFF_0000);
  clock_steps::ck_meter_setup(7, window, 32'hFFFF_0000);
  tb_steps::reg_write(REG_CLKMON_EN, (32'd1 << active) | (32'd1 << 6) | (32'd1 << 7));
  #(3.0 * real'(window) * 10ns);
endtask

// The meters run: an unmasked window of CL0_CORE reads its nominal count
task automatic droop_meters_alive(int divider);
  logic [31:0] data;
  int          nominal;
  nominal = 900 / divider;
  tb_steps::reg_read(REG_MON_COUNT0 + APB_ADDR_W'(16 * 6), data);
  check(int'(data[15:0]) >= nominal - 2 && int'(data[15:0]) <= nominal + 2 && !data[16],
        $sformatf("CL0_CORE meter reads 'h%08h, expected a count near %0d and no failure", data, nominal));
endtask

// TIGHT METERS AROUND LONGER DROOPS
// Droops of 20 ns to 3 us and load steps start at 16 points spread over the 2 us windows, on
// CL0 and CL7 with their meters at tight limits; no clock fails over
task automatic test_droop_meter_windows();
  logic [31:0] data;
  tb_steps::set_watchdog(3_000_000);
  droop_steps::boot(7, 1, 8, 8, DR_ALL);
  droop_meters_tight(200);
  for (int p = 0; p < 16; p++) begin
    realtime length;
    length = p % 4 == 0 ? 20ns : (p % 4 == 1 ? 300ns : (p % 4 == 2 ? 3us : 0ns));
    if (length == 0ns) begin
      droop_steps::load(0, DR_DEPTH_MV, DR_FALL_NS, 50.0, 40.0);
      droop_steps::load(7, DR_DEPTH_MV, DR_FALL_NS, 50.0, 40.0);
      #(200ns);
    end else begin
      droop_steps::level(0, 1'b1);
      droop_steps::level(7, 1'b1);
      #(length);
      droop_steps::level(0, 1'b0);
      droop_steps::level(7, 1'b0);
    end
    // 1.62 us and the length apart, so the starts walk through every part of a 2 us window
    #(1620ns);
  end
  #(droop_steps::release_time() + 6us);
  tb_steps::reg_read(REG_CLK_FAIL, data);
  check(data == 0, $sformatf("CLK_FAIL 'h%04h after droops in and around metered windows", data));
  droop_meters_alive(1);
  droop_steps::finish("meter windows");
endtask

// RELEASE LEVELS AND THEIR LENGTHS
task automatic test_droop_release();
  tb_steps::set_watchdog(3_000_000);
  droop_steps::boot(7, 1, 12, 20);
  droop_steps::release_run("droop_release_div1", 1'b0);
  droop_steps::release_run("droop_release_div1_again", 1'b1);
  droop_steps::set_divider(16);
  droop_steps::release_run("droop_release_div16", 1'b0);
  droop_steps::release_run("droop_release_div16_again", 1'b1);
  droop_steps::finish("release");
endtask

// CRIT TO THROTTLE WITH DROOP ENABLED, AND DROOPS WHILE THROTTLED
task automatic test_droop_throttle();
  realtime on_time;
  realtime off_time;
  realtime sys_period;
  tb_steps::set_watchdog(3_000_000);
  droop_steps::crit_throttle(7, 1);

  // Part two: the model scores the slices through a throttle that meets droops
  sys_period = target_steps::tg_sys_period();
  droop_steps::crit_off(off_time);
  #(2us);
  droop_steps::arm_all();
  #(200ns);

  // a throttle during a release, then a droop while throttled that outlasts the throttle
  for (int n = 0; n < NUM_CLUSTERS; n++) droop_steps::level(n, 1'b1);
  #(60ns);
  for (int n = 0; n < NUM_CLUSTERS; n++) droop_steps::level(n, 1'b0);
  #(droop_steps::level_delay(0, 4));
  droop_steps::crit_on(on_time);
  u_ref_droop.throttle(on_time, on_time + real'(DR_THROTTLE) * sys_period, 1.0e15, 1.0e15);
  #(300ns);
  for (int n = 0; n < NUM_CLUSTERS; n += 2) droop_steps::level(n, 1'b1);
  #(200ns);
  droop_steps::crit_off(off_time);
  u_ref_droop.throttle_end(off_time, off_time + real'(DR_THROTTLE) * sys_period + 4.0 * droop_steps::slice_period(0));
  #(300ns);
  for (int n = 0; n < NUM_CLUSTERS; n += 2) droop_steps::level(n, 1'b0);
  #(droop_steps::release_time());
  check(u_ref_droop.windows_checked[0] > 0, "no pattern window scored on CL0_CORE");
  droop_steps::finish("throttle");
endtask

// DROOP AT A STOP
// CL2 is stopped by IDLE while its detector is high, and the model scores the pattern after
// the restart. The first edge after QREQn rises is timed with and without the droop.
task automatic test_droop_stop();
  realtime latency[2];
  tb_steps::set_watchdog(3_000_000);
  droop_steps::boot(7, 4);
  tb_steps::reg_write(REG_IDLE_MASK, 32'(1) << (D_CL0 + 2));
  tb_steps::reg_write(REG_WAKE_EN, 32'h1);
  for (int pass = 0; pass < 2; pass++) begin
    realtime released;
    realtime deadline;
    int unsigned prior;
    u_ref_droop.set_normal_hint(2, 1);
    tb_steps::reg_write(REG_SYS_MODE, 32'(MODE_IDLE));
    deadline = $realtime + 20us;
    while (qreqn[D_CL0 + 2] !== 1'b0 && $realtime < deadline) @(posedge sys_clk);
    check(qreqn[D_CL0 + 2] === 1'b0, "CL2 not quiesced for IDLE");
    #(500ns);
    u_ref_droop.disarm_slice(2);
    u_ref_droop.disarm_slice(2 + NUM_CLUSTERS);
    prior = ck_rises[C_CL0_CORE + 2];
    #(200ns);
    check(ck_rises[C_CL0_CORE + 2] == prior, "CL2_CORE runs in IDLE");
    if (pass == 1) droop_steps::level(2, 1'b1);
    #(300ns);
    wake_pin = 1'b1;
    tb_steps::wait_ref(4);
    wake_pin = 1'b0;
    while (qreqn[D_CL0 + 2] !== 1'b1 && $realtime < deadline + 40us) @(posedge sys_clk);
    released = $realtime;
    u_ref_droop.arm_slice(2, droop_steps::slice_period(2), 4, 1'b1);
    u_ref_droop.arm_slice(2 + NUM_CLUSTERS, droop_steps::slice_period(2 + NUM_CLUSTERS), 4, 1'b1);
    prior = ck_rises[C_CL0_CORE + 2];
    wait (ck_rises[C_CL0_CORE + 2] != prior);
    latency[pass] = ck_last_rise[C_CL0_CORE + 2] - released;
    #(500ns);
    if (pass == 1) droop_steps::level(2, 1'b0);
    #(droop_steps::release_time());
    u_ref_droop.set_normal_hint(2, -1);
    power_steps::wait_pd_state(D_CL0 + 2, PD_NORMAL);
  end
  info($sformatf("CL2_CORE first edge %0.3f ns after QREQn rises without a droop, %0.3f ns with one",
                 latency[0] / 1ns, latency[1] / 1ns));
  check(u_ref_droop.windows_checked[2] > 0, "no pattern window scored on CL2_CORE after the restart");
  droop_steps::finish("stop");
endtask

// DROOP IN A COMPUTE MUX SWITCH
// Raises from 400 to 450 MHz and back at divide 1. The first raise finds where the gap falls
// after the spare PLL's lock; the others put a droop on each cluster at a point of the switch
// from 20 ns ahead of the gap to 10 ns after it.
task automatic test_droop_raise_switch();
  realtime gap_after_lock;
  realtime worst_stop;
  realtime slow_period;
  int      raises;
  tb_steps::set_watchdog(4_000_000);
  droop_steps::boot(6, 1);
  slow_period    = 2.5ns;
  worst_stop     = 0;
  gap_after_lock = -1.0;
  raises         = 5;
  for (int r = 0; r < 2 * raises; r++) begin
    ck_opp_stat_t stat;
    int           spare;
    int           to;
    realtime      lock_time;
    clock_steps::ck_opp_stat(RAIL_COMPUTE, stat);
    spare = stat.active_pll ? 0 : 1;
    to    = r % 2 == 0 ? 7 : 6;
    droop_steps::disarm_all();
    for (int s = 0; s < 2 * NUM_CLUSTERS; s++) dr_switch_edges[s].delete();
    dr_switch_record = 1'b1;
    clock_steps::ck_opp_request(RAIL_COMPUTE, to);
    while (pll_lock[spare] !== 1'b1) @(posedge sys_clk);
    lock_time = $realtime;
    if (gap_after_lock >= 0) begin
      for (int n = 0; n < NUM_CLUSTERS; n++) begin
        automatic int      cluster = n;
        automatic int      point = (n + NUM_CLUSTERS * (r % 2 == 0 ? r / 2 - 1 : r / 2)) % 32;
        automatic realtime offset = gap_after_lock - 20ns + real'(point) * 0.95ns;
        fork
          begin
            #(offset);
            droop_steps::level(cluster, 1'b1);
            #(40ns);
            droop_steps::level(cluster, 1'b0);
          end
        join_none
      end
    end
    clock_steps::ck_wait_rail(RAIL_COMPUTE, "raise with droops", stat);
    #(droop_steps::release_time());
    dr_switch_record = 1'b0;
    clock_steps::ck_set_rail_pll(RAIL_COMPUTE, to);
    ck_env.compute_pll_sel = stat.active_pll;

    // longest stop of every COMPUTE clock across the switch
    for (int s = 0; s < 2 * NUM_CLUSTERS; s++) begin
      realtime longest;
      realtime at;
      longest = 0;
      at      = 0;
      for (int i = 1; i < dr_switch_edges[s].size(); i++) begin
        if (dr_switch_edges[s][i] - dr_switch_edges[s][i-1] > longest) begin
          longest = dr_switch_edges[s][i] - dr_switch_edges[s][i-1];
          at      = dr_switch_edges[s][i-1];
        end
      end
      if (longest - slow_period > worst_stop) worst_stop = longest - slow_period;
      if (s == 0 && gap_after_lock < 0) gap_after_lock = at - lock_time;
    end
    droop_steps::arm_all();
  end
  info($sformatf("the switch gap starts %0.3f ns after the spare PLL locks", gap_after_lock / 1ns));
  figure("droop_compute_switch_clock_stop_ps", longint'(worst_stop * 1000.0 / 1ns),
         longint'(4.0 * slow_period * 1000.0 / 1ns));
  droop_steps::finish("raise switch");
endtask

// DROOP AFTER A FAILOVER
// CL0_CORE's meter fails it over to the RO with FAILOVER_DIV 4 because its OPP entry's limits
// can never be met; the slice then stretches on the RO as on the PLL.
task automatic test_droop_failover();
  ck_stat_t    stat;
  realtime     deadline;
  tb_steps::set_watchdog(3_000_000);
  droop_steps::boot(6, 2);
  clock_steps::ck_opp_entry(RAIL_COMPUTE, 7, clock_steps::ck_ladder(7), 16'd1, 16'd2);
  droop_steps::move(7, "COMPUTE onto the entry that fails its meter");

  // The failover switch lands when the meter decides, so CL0_CORE leaves the PLL grid before
  // the meter is enabled.
  u_ref_droop.disarm_slice(0);
  period_check_en[0] = 1'b0;
  clock_steps::ck_meter_setup(6, 100, 32'hFFFF_0000);
  tb_steps::reg_write(REG_CLKMON_EN, 32'd1 << 6);
  deadline = $realtime + 20us;
  do clock_steps::ck_clk_stat(C_CL0_CORE, stat);
  while (!(stat.failover && !stat.busy) && $realtime < deadline);
  check(stat.failover && stat.src == SRC_RO && stat.div == 4,
        $sformatf("CL0_CORE not failed over: src %s div %0d failover %0b", stat.src.name(), stat.div, stat.failover));
  tb_steps::wait_sys(20);
  u_ref_droop.arm_slice(0, 1000.0 / ck_expect(C_CL0_CORE, SRC_RO, 4) * 1ns, 4);
  for (int k = 0; k < 6; k++) begin
    droop_steps::level(0, 1'b1);
    #(100ns + real'(k) * 23ns);
    droop_steps::level(0, 1'b0);
    #(real'(DROOP_HOLD_RESET + 6 * DROOP_STEP_RESET + 10) * u_ref_droop.period[0]);
  end
  check(u_ref_droop.windows_checked[0] > 0, "no pattern window scored on the failed-over CL0_CORE");
  droop_steps::finish("failover");
endtask

// DROOPS THROUGH A CLUSTER POWER-DOWN AND POWER-UP
task automatic test_droop_power_cycle();
  int unsigned count;
  int unsigned base;
  logic [31:0] data;
  realtime     deadline;
  tb_steps::set_watchdog(3_000_000);
  droop_steps::boot(7, 2);
  droop_steps::write(REG_DROOP_LIMIT, 32'd3);

  // a droop while NORMAL, then one that meets the power-down request
  droop_steps::level(3, 1'b1);
  #(50ns);
  droop_steps::level(3, 1'b0);
  #(droop_steps::release_time());
  droop_steps::read_count(3, base);
  check(base == 1, $sformatf("CL3: %0d droops counted while NORMAL, 1 made", base));
  u_ref_droop.disarm_slice(3);
  u_ref_droop.disarm_slice(3 + NUM_CLUSTERS);
  period_check_en[3] = 1'b0;
  period_check_en[3 + NUM_CLUSTERS] = 1'b0;
  fork
    power_steps::pd_set(dom_vec_t'(1) << (D_CL0 + 3));
    begin
      while (preq[3] !== 1'b1) @(posedge sys_clk);
      droop_steps::level(3, 1'b1);
      #(40ns);
      droop_steps::level(3, 1'b0);
    end
  join
  power_steps::wait_pd_state(D_CL0 + 3, PD_OFF);

  // isolated: a stuck detector is clamped, so nothing counts and no error rises
  droop_steps::stick(3, 1'b1);
  #(5us);
  droop_steps::read_count(3, count);
  check(count == base, $sformatf("CL3: count %0d after droops outside NORMAL, expected %0d", count, base));
  tb_steps::reg_read(REG_DROOP_ERR, data);
  check(data[3] == 1'b0, "CL3: STUCK set while the cluster is off");

  // power-up with the detector still stuck: not counted before NORMAL, stuck once NORMAL
  u_ref_droop.set_normal_hint(3, 0);
  power_steps::pd_clr(dom_vec_t'(1) << (D_CL0 + 3));
  power_steps::wait_pd_state(D_CL0 + 3, PD_NORMAL);
  u_ref_droop.set_normal_hint(3, -1);
  droop_steps::read_count(3, count);
  check(count == base, $sformatf("CL3: count %0d after a power-up under a stuck detector, expected %0d", count,
                                   base));
  deadline = $realtime + 6us;
  do tb_steps::reg_read(REG_DROOP_ERR, data);
  while (!data[3] && $realtime < deadline);
  check(data[3] == 1'b1, "CL3: STUCK not set within the limit after NORMAL");
  droop_steps::stick(3, 1'b0);
  #(droop_steps::release_time());
  tb_steps::reg_write(REG_DROOP_ERR, 32'h8);
  droop_steps::arm(3);
  droop_steps::arm(3 + NUM_CLUSTERS);
  droop_steps::level(3, 1'b1);
  #(50ns);
  droop_steps::level(3, 1'b0);
  #(droop_steps::release_time());
  droop_steps::finish("power cycle");
endtask

// THRESHOLD ACROSS OPP STEPS, A WARN CAP AND AVS TRIMS
// No spurious droop on any of them, and a real droop seen at OPP 7 and OPP 0
task automatic test_droop_opp_threshold();
  int   spurious;
  logic [31:0] data;
  tb_steps::set_watchdog(4_000_000);
  droop_steps::boot(7, 1);
  droop_steps::real_droop("OPP 7");
  spurious = 0;
  for (int n = 0; n < NUM_CLUSTERS; n++) spurious -= droop_steps::rises(n);

  droop_steps::move(0, "COMPUTE down to OPP 0");
  droop_steps::move(7, "COMPUTE up to OPP 7");
  droop_steps::move(3, "COMPUTE down to OPP 3");
  droop_steps::move(5, "COMPUTE up to OPP 5");

  // a warn caps COMPUTE at OPP 3 and its cool sample lifts the cap
  clock_steps::ck_therm_setup();
  ck_compute_req = 5;
  clock_steps::ck_trip(0, 'hA00, 'hB00, 'h20);
  droop_steps::disarm_all();
  clock_steps::ck_sample(0, 'hA40);
  clock_steps::ck_check_compute_opp("warn cap with detectors enabled");
  clock_steps::ck_sample(0, 'h300);
  clock_steps::ck_check_compute_opp("cap lifted");
  droop_steps::arm_all();

  // AVS on fast parts steps COMPUTE down, and on slower ones back up
  for (int m = 0; m < NUM_CLUSTERS; m++) avs_set_offset(m, 30);
  tb_steps::reg_write(REG_AVS_LIMIT0, {19'd0, 5'd8, 3'd0, 5'd6});
  tb_steps::reg_write(REG_AVS_CTRL0, {5'd0, 3'd2, 4'd0, 4'd1, 8'd1, 7'd0, 1'b1});
  #(12us);
  tb_steps::reg_read(REG_AVS_STAT0, data);
  check($signed(data[5:0]) < 0, $sformatf("AVS did not trim COMPUTE down (AVS_STAT 'h%08h)", data));
  for (int m = 0; m < NUM_CLUSTERS; m++) avs_set_offset(m, 10);
  #(8us);
  tb_steps::reg_write(REG_AVS_CTRL0, {5'd0, 3'd2, 4'd0, 4'd1, 8'd1, 7'd0, 1'b0});
  #(3us);
  for (int n = 0; n < NUM_CLUSTERS; n++) spurious += droop_steps::rises(n);
  check(spurious == 0, $sformatf("%0d detector rises with no load step", spurious));
  for (int m = 0; m < NUM_CLUSTERS; m++) avs_set_offset(m, 0);

  droop_steps::move(0, "COMPUTE down to OPP 0");
  droop_steps::real_droop("OPP 0");
  droop_steps::finish("OPP threshold");
endtask

// DETECTOR PULSE AT A THRESHOLD MOVE
// The COMPUTE code rises at the regulator's ack of an OPP 6 to 7 raise, and every detector
// pulses once as its threshold bits skew. The slices still run on the old PLL then, so each
// pulse is scored as a droop on the old grid, and the raise must end with no meter failure.
task automatic test_droop_threshold_skew();
  localparam int Window = 200;
  int           meters[4] = '{1, 2, 6, 7};
  ck_opp_stat_t stat;
  ck_stat_t     clock_stat;
  logic [31:0]  data;
  int unsigned  count;
  int unsigned  base[NUM_CLUSTERS];
  int           rises_before[NUM_CLUSTERS];
  logic [7:0]   thresh_before[NUM_CLUSTERS];
  int unsigned  removed_before[2 * NUM_CLUSTERS];
  int unsigned  windows_before[2 * NUM_CLUSTERS];
  int           spare;
  int           moved;
  realtime      requested;
  realtime      deadline;
  realtime      worst;
  realtime      bound;
  tb_steps::set_watchdog(2_000_000);
  droop_steps::boot(6, 1, 8, 8, DR_ALL, Window);

  // Meters of the pair, CL0_CORE and CL7_CORE, on the limits of the OPP entries
  foreach (meters[i]) clock_steps::ck_meter_setup(meters[i], Window, 32'hFFFF_0000);
  tb_steps::reg_write(REG_CLK_FAIL, 32'h3FFF);
  tb_steps::reg_write(REG_DVFS_ERR, 32'hFFF);
  tb_steps::reg_write(REG_CLKMON_EN, 32'hC6);
  #(2 * Window * 10ns);

  // One pulse per detector at the next threshold move, 1 to 2.75 ns wide
  for (int n = 0; n < NUM_CLUSTERS; n++) begin
    droop_steps::read_count(n, base[n]);
    rises_before[n]  = droop_steps::rises(n);
    thresh_before[n] = droop_thresh[n];
    droop_steps::skew(n, 1.0 + 0.25 * real'(n));
  end
  for (int s = 0; s < 2 * NUM_CLUSTERS; s++) begin
    removed_before[s] = u_ref_droop.removed_total[s];
    windows_before[s] = u_ref_droop.windows_checked[s];
  end
  u_ref_droop.clear_attack_figures();
  clock_steps::ck_opp_stat(RAIL_COMPUTE, stat);
  spare = stat.active_pll ? 0 : 1;

  // RAISE
  clock_steps::ck_opp_request(RAIL_COMPUTE, 7);
  requested = $realtime;
  deadline  = $realtime + 5us;
  do begin
    @(posedge sys_clk);
    moved = 0;
    for (int n = 0; n < NUM_CLUSTERS; n++) moved += droop_steps::skew_pulses(n) > 0;
  end while (moved < NUM_CLUSTERS && $realtime < deadline);
  check(moved == NUM_CLUSTERS, $sformatf("%0d of %0d thresholds moved in the raise", moved, NUM_CLUSTERS));
  info($sformatf("thresholds moved %0.1f ns after the OPP request", (g_droop[0].u_droop.skew_move - requested) / 1ns));
  #(droop_steps::release_time());

  // The stretches are scored on the old grid, so the switch must not have started yet
  check(pll_lock[spare] !== 1'b1, "the spare PLL locked before the stretches were released");
  u_ref_droop.close_attacks();
  worst = -1.0e9;
  bound = 3.0 * u_ref_droop.undivided[0];
  for (int s = 0; s < 2 * NUM_CLUSTERS; s++) begin
    check(u_ref_droop.attack_events(s) > 0, $sformatf("slice %0d: no attack scored", s));
    check(u_ref_droop.removed_total[s] > removed_before[s], $sformatf("slice %0d: no edge removed", s));
    check(u_ref_droop.windows_checked[s] > windows_before[s], $sformatf("slice %0d: no pattern window scored", s));
    if (u_ref_droop.attack_worst_of(s) > worst) worst = u_ref_droop.attack_worst_of(s);
  end
  info($sformatf("CL0_CORE removed %0d edges after a 1 ns pulse", u_ref_droop.removed_total[0] - removed_before[0]));
  droop_steps::disarm_all();
  clock_steps::ck_wait_rail(RAIL_COMPUTE, "raise with threshold skew", stat);
  check(stat.cur == 7, $sformatf("COMPUTE at OPP %0d after the raise, expected 7", stat.cur));
  clock_steps::ck_set_rail_pll(RAIL_COMPUTE, 7);
  ck_env.compute_pll_sel = stat.active_pll;
  tb_steps::wait_sys(20);
  droop_steps::arm_all();

  // Counted once each while NORMAL, and seen only at the move
  for (int n = 0; n < NUM_CLUSTERS; n++) begin
    check(droop_thresh[n] > thresh_before[n], $sformatf("CL%0d: threshold %0d after the raise, %0d before", n,
                                                       droop_thresh[n], thresh_before[n]));
    check(droop_steps::rises(n) - rises_before[n] == 1,
          $sformatf("CL%0d: detector rose %0d times, one pulse made", n, droop_steps::rises(n) - rises_before[n]));
    droop_steps::read_count(n, count);
    check(count == base[n] + 1, $sformatf("CL%0d: DROOP_CNT %0d, expected %0d", n, count, base[n] + 1));
  end

  // No failover and no DVFS error once the masks of the switch are over
  #(3 * Window * 10ns);
  tb_steps::reg_read(REG_CLK_FAIL, data);
  check(data == 0, $sformatf("CLK_FAIL 'h%04h after a raise with threshold skew", data));
  tb_steps::reg_read(REG_DVFS_ERR, data);
  check(data[3:0] == 0, $sformatf("DVFS_ERR 'h%03h after a raise with threshold skew", data));
  for (int c = C_CL0_CORE; c < C_CL0_CORE + 2 * NUM_CLUSTERS; c++) begin
    clock_steps::ck_clk_stat(c, clock_stat);
    check(!clock_stat.failover, $sformatf("clock %0d failed over", c));
  end
  droop_meters_alive(1);
  figure("droop_threshold_skew_attack_ps", longint'(worst * 1000.0 / 1ns), longint'(bound * 1000.0 / 1ns) - 1);
  droop_steps::finish("threshold skew");
endtask

// STUCK AND CHATTERING DETECTORS
task automatic test_droop_stuck_chatter();
  logic [31:0] data;
  realtime     deadline;
  tb_steps::set_watchdog(3_000_000);
  droop_steps::boot(7, 2);
  droop_steps::write(REG_DROOP_LIMIT, 32'd3);
  tb_steps::reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_DROOP);
  tb_steps::reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_DROOP);

  // stuck: STUCK and the interrupt after the limit, stretching on, a clear holds while stuck
  droop_steps::stick(1, 1'b1);
  #(2.5us);
  tb_steps::reg_read(REG_DROOP_ERR, data);
  check(data[1] == 1'b0, "STUCK set before the limit");
  deadline = $realtime + 3us;
  do tb_steps::reg_read(REG_DROOP_ERR, data);
  while (!data[1] && $realtime < deadline);
  check(data[1] == 1'b1, "STUCK not set after the limit");
  tb_steps::wait_sys(8);
  check(irq === 1'b1, "no interrupt for STUCK");
  tb_steps::reg_read(REG_DROOP_STAT, data);
  check(data[1] && data[9], $sformatf("DROOP_STAT 'h%08h while stuck", data));
  tb_steps::reg_write(REG_DROOP_ERR, 32'h2);
  #(5us);
  tb_steps::reg_read(REG_DROOP_ERR, data);
  check(data[1] == 1'b0, "STUCK set again in the same high period");
  droop_steps::stick(1, 1'b0);
  #(droop_steps::release_time());

  // chatter: every edge counted at 16 ns spacing, the deepest level held through it
  fork
    g_droop[5].u_droop.chatter(6.0, 10.0, 40);
    g_droop[6].u_droop.chatter(2.0, 2.0, 40);
  join
  #(droop_steps::release_time());
  tb_steps::reg_read(REG_DROOP_CNT0 + 12'h14, data);
  check(data[15:0] == 40, $sformatf("CL5: %0d droops counted of 40", data[15:0]));
  tb_steps::reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_DROOP);
  droop_steps::finish("stuck and chatter");
endtask

// STUCK DETECTOR UNDER THE LOCK
task automatic test_droop_stuck_lock();
  logic [31:0] data;
  realtime     deadline;
  real         mhz;
  tb_steps::set_watchdog(3_000_000);
  droop_steps::boot(7, 1);
  droop_steps::write(REG_DROOP_LIMIT, 32'd2);
  tb_steps::reg_write(REG_LOCK, 32'(1) << LOCK_DROOP);
  droop_steps::stick(4, 1'b1);
  deadline = $realtime + 5us;
  do tb_steps::reg_read(REG_DROOP_ERR, data);
  while (!data[4] && $realtime < deadline);
  check(data[4] == 1'b1, "STUCK not set under the lock");
  ck_measure(C_CL0_CORE + 4, 500ns, mhz);
  check(shp_ref_clock::close(mhz, 225.0, 0.02), $sformatf("stuck CL4_CORE at %0.2f MHz, expected half rate", mhz));

  // refused under the lock
  droop_steps::write(REG_DROOP_LIMIT, 32'd9);
  droop_steps::write(REG_DROOP_MARGIN0 + 12'h10, 32'd4);
  droop_steps::write(REG_DROOP_CTRL, droop_steps::ctrl_word(DR_ALL, 1'b1, droop_steps::hold + 1, droop_steps::step));

  // allowed: clear EN of the stuck cluster, the error and the count
  droop_steps::write(REG_DROOP_CTRL, droop_steps::ctrl_word(DR_ALL & ~8'h10, 1'b1, droop_steps::hold, droop_steps::step));
  droop_steps::write(REG_DROOP_ERR, 32'h10);
  droop_steps::write(REG_DROOP_CNT0 + 12'h10, 32'h0);
  #(droop_steps::release_time());
  ck_measure(C_CL0_CORE + 4, 500ns, mhz);
  check(shp_ref_clock::close(mhz, 450.0, 0.002), $sformatf("CL4_CORE at %0.2f MHz once EN is clear", mhz));
  tb_steps::reg_read(REG_DROOP_ERR, data);
  check(data[4] == 1'b0, "STUCK back after its clear");

  // setting the bit again is refused
  droop_steps::write(REG_DROOP_CTRL, droop_steps::ctrl_word(DR_ALL, 1'b1, droop_steps::hold, droop_steps::step));
  tb_steps::reg_read(REG_DROOP_CTRL, data);
  check(data[4] == 1'b0, "EN set again under the lock");
  droop_steps::stick(4, 1'b0);
  droop_steps::finish("stuck under the lock");
endtask

// EN, HOLD, STEP AND MARGINS WRITTEN IN MID-STRETCH
task automatic test_droop_midstretch();
  tb_steps::set_watchdog(3_000_000);
  droop_steps::boot(7, 2, 16, 16);

  // EN cleared and set again while cluster 0 is held high; clusters 1 to 3 keep EN
  for (int n = 0; n < 4; n++) droop_steps::level(n, 1'b1);
  #(300ns);
  droop_steps::ctrl(DR_ALL & ~8'h01, 1'b1, 16, 16);
  #(droop_steps::release_time());
  droop_steps::ctrl(DR_ALL, 1'b1, 16, 16);
  #(300ns);
  for (int n = 0; n < 4; n++) droop_steps::level(n, 1'b0);

  // HOLD and STEP in the deepest level and in a lighter one
  #(4.0 * droop_steps::slice_period(0));
  droop_steps::ctrl(DR_ALL, 1'b1, 10, 24);
  #(droop_steps::level_delay(0, 5));
  droop_steps::ctrl(DR_ALL, 1'b1, 20, 9);
  #(droop_steps::release_time() + 3us);

  // margins moved in the middle of a load step
  for (int n = 4; n < NUM_CLUSTERS; n++) droop_steps::load(n, DR_DEPTH_MV, DR_FALL_NS, 300.0, 40.0);
  #(DR_FALL_NS * 1ns + 50ns);
  droop_steps::write(REG_DROOP_MARGIN0 + 12'h10, 32'd4);
  droop_steps::write(REG_DROOP_MARGIN0 + 12'h14, 32'd12);
  #(200ns);
  droop_steps::write(REG_DROOP_MARGIN0 + 12'h18, 32'd2);
  droop_steps::write(REG_DROOP_MARGIN0 + 12'h1C, 32'd0);
  #(droop_steps::release_time() + 1us);
  droop_steps::finish("mid-stretch writes");
endtask

// WARM AND COLD RESET IN MID-STRETCH
task automatic test_droop_reset_mid();
  logic [31:0] data;
  bit          err;
  tb_steps::set_watchdog(4_000_000);
  droop_steps::boot(7, 2);
  droop_steps::write(REG_DROOP_MARGIN0, 32'd6);

  // warm: the stretch, the counts and the registers go on; a read in the first cycle after
  for (int n = 0; n < 4; n++) droop_steps::level(n, 1'b1);
  #(200ns);
  for (int n = 0; n < NUM_CLUSTERS; n++) u_ref_droop.set_normal_hint(n, 1);
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b1;
  tb_steps::reg_write(REG_RST_REQ, 32'(RST_REQ_WARM));
  wait (rst_n[R_MGMT] === 1'b0);
  for (int n = 4; n < 6; n++) droop_steps::level(n, 1'b1);
  wait (rst_n[R_MGMT] === 1'b1);
  u_apb.read_now(REG_DROOP_CTRL, data, err);
  check(!err && data == droop_steps::ctrl_word(DR_ALL, 1'b1, droop_steps::hold, droop_steps::step),
        $sformatf("first access after the warm reset: DROOP_CTRL 'h%08h, PSLVERR %0b", data, err));
  power_steps::wait_boot_done();
  for (int n = 0; n < NUM_CLUSTERS; n++) u_ref_droop.set_normal_hint(n, -1);
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b0;
  for (int n = 0; n < 6; n++) droop_steps::level(n, 1'b0);
  #(droop_steps::release_time());
  droop_steps::read_all("after the warm reset");

  // cold: registers reset, EN clear; the read waits through the reset and completes first
  for (int n = 0; n < NUM_CLUSTERS; n++) droop_steps::level(n, 1'b1);
  #(200ns);
  droop_steps::disarm_all();
  u_ref_droop.cold_reset();
  model.reset_cold();
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b1;
  tb_steps::reg_write(REG_RST_REQ, 32'(RST_REQ_COLD));
  wait (rst_n[R_MGMT] === 1'b0);
  u_apb.read_now(REG_DROOP_CTRL, data, err);
  check(!err && data == droop_steps::ctrl_word('0, 1'b0, DROOP_HOLD_RESET, DROOP_STEP_RESET),
        $sformatf("first access after the cold reset: DROOP_CTRL 'h%08h, PSLVERR %0b", data, err));
  u_apb.read_now(REG_DROOP_CNT0, data, err);
  check(!err && data == 0, $sformatf("DROOP_CNT[0] 'h%08h after the cold reset", data));
  u_apb.read_now(REG_DROOP_MARGIN0, data, err);
  check(!err && data == 32'(DROOP_MARGIN_RESET), $sformatf("DROOP_MARGIN[0] 'h%08h after the cold reset", data));
  check(droop_en === '0, $sformatf("droop_en_o 'h%02h after the cold reset", droop_en));
  power_steps::wait_boot_done();
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b0;
  tb_steps::reg_read(REG_DROOP_ERR, data);
  check(data == 0, $sformatf("DROOP_ERR 'h%08h after the cold reset", data));
  u_ref_droop.start(vreg_code[RAIL_COMPUTE]);

  // with EN clear the held detectors remove nothing, on the boot clock of every slice
  for (int s = 0; s < 2 * NUM_CLUSTERS; s++) begin
    u_ref_droop.arm_slice(s, 1000.0 / ck_expect(C_CL0_CORE + s, SRC_RO, 1) * 1ns, 1);
  end
  #(2us);
  for (int n = 0; n < NUM_CLUSTERS; n++) droop_steps::level(n, 1'b0);
  droop_steps::read_all("after the cold reset");
  check(u_ref_droop.mismatches == 0, $sformatf("%0d droop model mismatches", u_ref_droop.mismatches));
endtask

// REGISTERS, LOCK AND PSLVERR
task automatic test_droop_registers();
  logic [31:0]           data;
  bit                    err;
  logic [APB_ADDR_W-1:0] unmapped[7];
  tb_steps::set_watchdog(2_000_000);
  power_steps::boot();
  u_ref_droop.start(vreg_code[RAIL_COMPUTE]);

  // reset values
  tb_steps::reg_read_check(REG_DROOP_CTRL, droop_steps::ctrl_word('0, 1'b0, DROOP_HOLD_RESET, DROOP_STEP_RESET));
  tb_steps::reg_read_check(REG_DROOP_LIMIT, 32'(DROOP_LIMIT_US_RESET));
  tb_steps::reg_read_check(REG_DROOP_ERR, 32'h0);
  for (int n = 0; n < NUM_CLUSTERS; n++) begin
    tb_steps::reg_read_check(REG_DROOP_MARGIN0 + APB_ADDR_W'(4 * n), 32'(DROOP_MARGIN_RESET));
    tb_steps::reg_read_check(REG_DROOP_CNT0 + APB_ADDR_W'(4 * n), 32'h0);
  end

  // read-back through the field masks
  droop_steps::write(REG_DROOP_CTRL, 32'hFFFF_FFFF);
  droop_steps::write(REG_DROOP_LIMIT, 32'hABCD_1234);
  for (int n = 0; n < NUM_CLUSTERS; n++) droop_steps::write(REG_DROOP_MARGIN0 + APB_ADDR_W'(4 * n), 32'h1234_5600 | n);
  droop_steps::read_all("read-back");
  for (int n = 0; n < NUM_CLUSTERS; n++) tb_steps::reg_read(REG_DROOP_MARGIN0 + APB_ADDR_W'(4 * n), data);

  // refused values and accesses
  for (int value = 0; value < 8; value++) droop_steps::write(REG_DROOP_CTRL, {8'(value), 8'd16, 8'd0, 8'hFF});
  droop_steps::write(REG_DROOP_LIMIT, 32'hFFFF_0000);
  droop_steps::write(REG_DROOP_STAT, 32'h0);
  droop_steps::write(REG_DROOP_CTRL + 12'h2, 32'h0);
  unmapped = '{12'hA10, 12'hA14, 12'hA18, 12'hA1C, 12'hA60, 12'hA7C, 12'hAFC};
  foreach (unmapped[i]) begin
    droop_steps::write(unmapped[i], 32'h1);
    tb_steps::reg_read_err(unmapped[i]);
  end
  u_apb.write_strb(REG_DROOP_LIMIT, 32'd7, 4'h3, err);
  check(err, "a DROOP_LIMIT write with partial strobes was accepted");
  tb_steps::reg_read_check(REG_DROOP_LIMIT, 32'h1234);

  // counts, their clear, the interrupt and DROOP_ERR
  droop_steps::ctrl(DR_ALL, 1'b1, 8, 8);
  tb_steps::reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_DROOP);
  tb_steps::reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_DROOP);
  for (int k = 0; k < 3; k++) begin
    for (int n = 0; n < NUM_CLUSTERS; n++) if (n <= k + 4) droop_steps::level(n, 1'b1);
    #(30ns);
    for (int n = 0; n < NUM_CLUSTERS; n++) droop_steps::level(n, 1'b0);
    #(200ns);
  end
  droop_steps::read_all("counted");
  tb_steps::reg_read(REG_IRQ_STATUS, data);
  check(data[IRQ_DROOP] == 1'b1, "no DROOP interrupt cause after counted events");
  check(irq === 1'b1, "irq_o low with the DROOP cause enabled");
  for (int n = 0; n < NUM_CLUSTERS; n += 2) droop_steps::write(REG_DROOP_CNT0 + APB_ADDR_W'(4 * n), 32'hFFFF);
  droop_steps::read_all("counts cleared");
  tb_steps::reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_DROOP);
  tb_steps::wait_sys(4);
  check(irq === 1'b0, "irq_o high after the DROOP cause was cleared");

  // a count write swept across a droop edge leaves 0 or 1, never more
  for (int offset = -6; offset <= 6; offset++) begin
    automatic int o = offset;
    fork
      begin
        tb_steps::wait_sys(6 + o);
        droop_steps::level(2, 1'b1);
        #(4ns);
        droop_steps::level(2, 1'b0);
      end
      droop_steps::write(REG_DROOP_CNT0 + 12'h8, 32'h0);
    join
    tb_steps::wait_sys(20);
    tb_steps::reg_read(REG_DROOP_CNT0 + 12'h8, data);
    check(data[15:0] <= 1, $sformatf("DROOP_CNT[2] %0d after a clear beside one droop", data[15:0]));
    droop_steps::write(REG_DROOP_CNT0 + 12'h8, 32'h0);
    tb_steps::wait_sys(20);
  end

  // lock group 5
  tb_steps::reg_write(REG_LOCK, 32'(1) << LOCK_DROOP);
  tb_steps::reg_read_check(REG_LOCK, 32'(1) << LOCK_DROOP, 32'(1) << LOCK_DROOP);
  droop_steps::write(REG_DROOP_LIMIT, 32'd40);
  droop_steps::write(REG_DROOP_MARGIN0, 32'd3);
  droop_steps::write(REG_DROOP_CTRL, droop_steps::ctrl_word(DR_ALL, 1'b1, 9, 8));
  droop_steps::write(REG_DROOP_CTRL, droop_steps::ctrl_word(DR_ALL, 1'b1, 8, 9));
  droop_steps::write(REG_DROOP_CTRL, droop_steps::ctrl_word(8'h0F, 1'b0, 8, 8));
  droop_steps::write(REG_DROOP_CTRL, droop_steps::ctrl_word(8'h1F, 1'b0, 8, 8));
  droop_steps::write(REG_DROOP_CTRL, droop_steps::ctrl_word(8'h07, 1'b1, 8, 8));
  droop_steps::write(REG_DROOP_ERR, 32'hFF);
  droop_steps::write(REG_DROOP_CNT0, 32'h0);
  droop_steps::read_all("locked");
  check(u_ref_droop.writes_checked > 40, $sformatf("the model scored only %0d droop writes", u_ref_droop.writes_checked));
  check(u_ref_droop.mismatches == 0, $sformatf("%0d droop model mismatches", u_ref_droop.mismatches));
endtask

// NEGATIVE CONTROL AND IDLE
// With EN clear a droop deeper than the paths' guard band must make the period checker fire,
// and forced detector highs must remove no edge. With EN set and no droop nothing is removed,
// and the same droops then pass the checker.
task automatic test_droop_negative_control();
  int unsigned removed;
  int          fired;
  tb_steps::set_watchdog(3_000_000);
  droop_steps::boot(7, 1, DROOP_HOLD_RESET, DROOP_STEP_RESET, 8'h00);
  u_ref_droop.clear_counts();
  droop_steps::period_count_only(1'b1);
  for (int n = 0; n < NUM_CLUSTERS; n++) droop_steps::load(n, DR_DEPTH_MV, DR_FALL_NS, 100.0, 40.0);
  #(DR_FALL_NS * 1ns + 300ns);
  fired = droop_steps::total_fires();
  for (int n = 0; n < NUM_CLUSTERS; n++) droop_steps::level(n, 1'b1);
  #(2us);
  for (int n = 0; n < NUM_CLUSTERS; n++) droop_steps::level(n, 1'b0);
  #(1us);
  removed = 0;
  for (int s = 0; s < 2 * NUM_CLUSTERS; s++) removed += u_ref_droop.removed_total[s];
  info($sformatf("negative control: the period checkers fired %0d times on droops with EN clear", fired));
  check(fired > 0, "the period checker did not fire on 80 mV droops with EN clear");
  figure("droop_removed_with_en_clear", removed, 0);

  // enabled and idle: nothing removed
  droop_steps::period_count_only(1'b0);
  droop_steps::ctrl(DR_ALL, 1'b1, DROOP_HOLD_RESET, DROOP_STEP_RESET);
  u_ref_droop.clear_counts();
  #(5us);
  removed = 0;
  for (int s = 0; s < 2 * NUM_CLUSTERS; s++) removed += u_ref_droop.removed_total[s];
  figure("droop_removed_idle", removed, 0);

  // the same droops with EN set do not fire it
  fired = droop_steps::total_fires();
  droop_steps::real_droop("EN set");
  check(droop_steps::total_fires() == fired, $sformatf("the period checker fired %0d times with EN set",
                                                      droop_steps::total_fires() - fired));
  check(u_ref_droop.mismatches == 0, $sformatf("%0d droop model mismatches", u_ref_droop.mismatches));
  droop_steps::read_all("negative control");
endtask

// DROOP EVENTS OF THE RANDOM MIX
// Pulses, level droops and load steps land on random clusters every 0.8 to 8 us, through power
// requests, OPP changes, clock changes and resets. The model scores the counts, errors,
// thresholds and enables; the slices move between sources and dividers, so it scores no edge.
bit          droop_rn_run = 1'b0;
int unsigned droop_rn_events = 0;

task automatic droop_random_enable();
  u_ref_droop.start(vreg_code[RAIL_COMPUTE]);
  droop_steps::ctrl(DR_ALL, 1'b0, 4, 8);
  droop_rn_run = 1'b1;
endtask

// Droops go on through a warm reset; a cold one stops them until the boot has enabled them again
task automatic droop_random_reset(bit cold);
  u_ref_droop.pause();
  if (cold) begin
    droop_rn_run = 1'b0;
    u_ref_droop.cold_reset();
  end
endtask

task automatic droop_random_events();
  forever begin
    int n;
    #($urandom_range(8000, 800) * 1ns);
    if (!droop_rn_run) continue;
    n = $urandom_range(NUM_CLUSTERS - 1, 0);
    case ($urandom_range(3, 0))
      0: begin
        droop_steps::level(n, 1'b1);
        #($urandom_range(3000, 500) * 1ps);
        droop_steps::level(n, 1'b0);
      end
      1: begin
        droop_steps::level(n, 1'b1);
        #($urandom_range(400, 5) * 1ns);
        droop_steps::level(n, 1'b0);
      end
      2: droop_steps::load(n, real'($urandom_range(100, 45)), real'($urandom_range(120, 40)),
                           real'($urandom_range(200, 20)), 40.0);
      default: begin
        for (int k = 0; k < 4; k++) begin
          droop_steps::level(n, 1'b1);
          #($urandom_range(20, 2) * 1ns);
          droop_steps::level(n, 1'b0);
          #($urandom_range(40, 10) * 1ns);
        end
      end
    endcase
    droop_rn_events++;
  end
endtask

// At a checkpoint: the droop registers against the model, then the counts start again from 0
task automatic droop_random_check(string what);
  droop_steps::read_all({"random ", what});
  for (int n = 0; n < NUM_CLUSTERS; n++) tb_steps::reg_write(REG_DROOP_CNT0 + APB_ADDR_W'(4 * n), 32'h0);
endtask

task automatic droop_random_stop();
  droop_rn_run = 1'b0;
  info($sformatf("random: %0d droop events, %0d droop register reads scored", droop_rn_events,
                 u_ref_droop.reads_checked));
  check(droop_rn_events > 0, "random: no droop event");
  check(u_ref_droop.mismatches == 0, $sformatf("random: %0d droop model mismatches", u_ref_droop.mismatches));
endtask

// DISPATCH
task automatic run_droop_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "droop_attack_low":        fork test_droop_attack('{1, 2, 3}); join
    "droop_attack_high":       fork test_droop_attack('{16, 64}); join
    "droop_short_pulse":       fork test_droop_short_pulse(); join
    "droop_meter_windows":     fork test_droop_meter_windows(); join
    "droop_release":           fork test_droop_release(); join
    "droop_throttle":          fork test_droop_throttle(); join
    "droop_stop":              fork test_droop_stop(); join
    "droop_raise_switch":      fork test_droop_raise_switch(); join
    "droop_failover":          fork test_droop_failover(); join
    "droop_power_cycle":       fork test_droop_power_cycle(); join
    "droop_opp_threshold":     fork test_droop_opp_threshold(); join
    "droop_threshold_skew":    fork test_droop_threshold_skew(); join
    "droop_stuck_chatter":     fork test_droop_stuck_chatter(); join
    "droop_stuck_lock":        fork test_droop_stuck_lock(); join
    "droop_midstretch":        fork test_droop_midstretch(); join
    "droop_reset_mid":         fork test_droop_reset_mid(); join
    "droop_registers":         fork test_droop_registers(); join
    "droop_negative_control":  fork test_droop_negative_control(); join
    default: known = 1'b0;
  endcase
endtask
