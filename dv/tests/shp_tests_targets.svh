// Target figures of the PRCM measured with sys_clk at 450 MHz.

localparam real        TG_SYS_MHZ     = 450.0;
localparam int         TG_PU_BUDGET   = 48;
localparam int         TG_PD_BUDGET   = 32;
localparam int         TG_RAISE_EXTRA = 200;
localparam int         TG_THROTTLE    = 16;
localparam int         TG_DIVIDERS[5] = '{1, 2, 3, 7, 64};
localparam int         TG_CRIT_PHASES = 60;
localparam int         TG_PHASES_MAX  = 9;

// SOURCE EDGES
realtime tg_ref_rise;
realtime tg_ro_rise;
realtime tg_pll_rise[NUM_PLLS];

always @(posedge ref_clk) tg_ref_rise = $realtime;
always @(posedge ro_clk) tg_ro_rise = $realtime;
for (genvar p = 0; p < NUM_PLLS; p++) begin : g_tg_pll
  always @(posedge pll_clk[p]) tg_pll_rise[p] = $realtime;
end

// CLUSTER EDGES AFTER A CRIT SAMPLE
bit      tg_record_on;
realtime tg_edges[NUM_CLOCKS][$];

for (genvar c = C_CL0_CORE; c < C_NOC; c++) begin : g_tg_edge
  always @(posedge gen_clk[c]) if (tg_record_on) tg_edges[c].push_back($realtime);
end

// TARGET STEPS
class target_steps;
  // SYS AT 450 MHZ
  // Boot as the clock tests do, then the SOC rail to an OPP that supports a 450 MHz slice and SYS
  // onto PLL3, and the power model's view of the booted chip
  static task tg_boot_450();
    real seen;
    clock_steps::ck_boot();
    model.reset_cold();
    void'(model.boot('0));
    clock_steps::ck_move_rail(RAIL_SOC, 7, "SOC to OPP 7 for a 450 MHz SYS");
    clock_steps::ck_pulse_limit_for(TG_SYS_MHZ);
    clock_steps::ck_switch(C_SYS, SRC_PLL3, 1, "SYS onto PLL3");
    clock_steps::ck_measure(C_SYS, 200ns, seen);
    check(shp_ref_clock::close(seen, TG_SYS_MHZ, 0.01),
          $sformatf("sys_clk runs at %0.2f MHz, expected %0.0f MHz", seen, TG_SYS_MHZ));
  endtask

  static function realtime tg_sys_period();
    return 1000.0 / TG_SYS_MHZ * 1ns;
  endfunction

  // P-Channel order of a cluster: the move off (or to retention) is accepted before the
  // Q-Channel request, and the move on is accepted after the reset release and before NORMAL
  static function void tg_check_p_down(int c, bit retention, string what);
    realtime accepted;
    realtime quiesce;
    accepted = u_pdev.first_time(c, u_pdev.PEV_ACCEPT, retention ? PST_RET : PST_OFF);
    quiesce  = event_time(c, EV_QREQ_LO);
    check(accepted >= 0 && quiesce >= 0 && accepted < quiesce,
          $sformatf("%s: CL%0d P-Channel to %s accepted at %0t, Q-Channel request at %0t:%s", what,
                    c, retention ? "RET" : "OFF", accepted, quiesce, u_pdev.log_string(c)));
  endfunction

  // NORMAL waits for neither the clock restart nor the P-Channel exit, so the accept to ON is
  // awaited here for a bounded time
  static task tg_check_p_up(int c, string what);
    realtime requested;
    realtime accepted;
    realtime released;
    realtime deadline;
    deadline = $realtime + 10us;
    while (u_pdev.state[c] != PST_ON && $realtime < deadline) #(10ns);
    requested = u_pdev.event_time(c, u_pdev.PEV_REQ, PST_ON);
    accepted  = u_pdev.event_time(c, u_pdev.PEV_ACCEPT, PST_ON);
    released  = event_time(c, EV_RST_OFF);
    check(released >= 0 && requested > released && accepted > requested,
          $sformatf("%s: CL%0d P-Channel to ON requested at %0t and accepted at %0t, reset released at %0t:%s",
                    what, c, requested, accepted, released, u_pdev.log_string(c)));
  endtask

  // POWER OVERHEAD
  // The request's setup cycle is placed a number of sys_clk cycles after a rising edge of a
  // reference clock, so that the phase can be swept
  static function realtime tg_source_rise(clk_src_e src);
    case (src)
      SRC_REF:  return tg_ref_rise;
      SRC_RO:   return tg_ro_rise;
      SRC_PLL0: return tg_pll_rise[0];
      SRC_PLL1: return tg_pll_rise[1];
      SRC_PLL2: return tg_pll_rise[2];
      default:  return tg_pll_rise[3];
    endcase
  endfunction

  static task tg_align(int clock, clk_src_e src, int offset);
    realtime previous;
    previous = clock > 0 ? ck_last_rise[clock] : tg_source_rise(src);
    do @(posedge sys_clk); while ((clock > 0 ? ck_last_rise[clock] : tg_source_rise(src)) == previous);
    repeat (offset) @(posedge sys_clk);
  endtask

  // Power-down from the setup cycle of PD_REQ_SET to the trickle enable fall, less the device
  // time of the Q-Channel and of any P-Channel handshake; the request follows a rising edge of
  // the running domain clock by the given offset
  static task tg_power_down(int d, string label, int clock, int offset, output longint overhead);
    longint  setup;
    longint  total;
    longint  quiesce;
    longint  p_time;

    power_steps::wait_exits_done(d, label);
    clear_log(d);
    if (d < NUM_CLUSTERS) u_pdev.clear_log(d);
    tg_align(clock, SRC_REF, offset);
    power_steps::pd_set(dom_vec_t'(1) << d);
    setup      = request_setup_cycle;
    power_steps::wait_pd_state(d, PD_OFF);
    void'(compare_log(d, model.power_down(d), {label, " power-down"}));
    model.power_down_done(d);
    check(event_cycle(d, EV_TRICKLE_OFF) > 0, $sformatf("%s power-down not seen at the pins", label));
    total    = event_cycle(d, EV_TRICKLE_OFF) - setup;
    quiesce  = cycles_between(d, EV_QREQ_LO, EV_QACCEPT);
    p_time   = power_steps::tg_p_only_cycles(d, setup, quiesce);
    overhead = total - quiesce - p_time;
    info($sformatf("%s power-down: %0d cycles, Q-Channel device %0d, P-Channel device %0d, overhead %0d",
                   label, total, quiesce, p_time, overhead));
  endtask

  // Power-up from the setup cycle of PD_REQ_CLR to NORMAL (one cycle before the QREQn rise),
  // less the chain acks and PWRGOOD_CNT. The domain clock is gated while the domain is off, so
  // the request follows a rising edge of the undivided source by the given offset.
  static task tg_power_up(int d, string label, clk_src_e src, int offset, output longint overhead);
    longint setup;
    longint total;
    longint acks;
    clear_log(d);
    if (d < NUM_CLUSTERS) u_pdev.clear_log(d);
    tg_align(0, src, offset);
    power_steps::pd_clr(dom_vec_t'(1) << d);
    setup = request_setup_cycle;
    power_steps::wait_pd_state(d, PD_NORMAL);
    tb_steps::wait_sys(4);
    void'(compare_log(d, model.power_up(d), {label, " power-up"}));
    model.power_up_done(d);
    check(event_cycle(d, EV_QREQ_HI) > 0, $sformatf("%s power-up not seen at the pins", label));
    total    = event_cycle(d, EV_QREQ_HI) - 1 - setup;
    acks     = cycles_between(d, EV_TRICKLE_ON, EV_TRICKLE_ACK) + cycles_between(d, EV_MAIN_ON, EV_MAIN_ACK);
    overhead = total - acks - pwrgood_cnt_tb;
    info($sformatf("%s power-up: %0d cycles, chain acks %0d, PWRGOOD_CNT %0d, overhead %0d", label,
                   total, acks, pwrgood_cnt_tb, overhead));
  endtask

  static function string tg_src_name(clk_src_e src);
    case (src)
      SRC_RO:  return "ro";
      SRC_REF: return "ref";
      default: return "pll";
    endcase
  endfunction

  // The clock source a domain calls its own PLL
  static function clk_src_e tg_own_pll(int d);
    if (d == D_MEMCTL || d == D_NOC || d == D_L2 || d == D_DMA) return SRC_PLL2;
    if (d < D_NOC) return SRC_PLL0;
    return SRC_PLL3;
  endfunction

  // Retention contents of a domain after its power-up: the saved value with a save, else reset
  static task tg_check_contents(int d, bit saved, logic [31:0] value, string label);
    if (saved) begin
      check(u_ret.live[d] === value, $sformatf("%s: flops after restore 'h%08h, saved 'h%08h", label,
                                               u_ret.live[d], value));
      check(u_ret.restores[d] == 1, $sformatf("%s: %0d restore pulses", label, u_ret.restores[d]));
    end else begin
      check(u_ret.live[d] === u_ret.RESET_VALUE,
            $sformatf("%s: flops after power-up 'h%08h, expected the reset value", label, u_ret.live[d]));
      check(u_ret.restores[d] == 0, $sformatf("%s: restore pulse without a save", label));
    end
  endtask

  // Phases of a sweep over one divided period of the given length in sys_clk cycles: every
  // cycle of a short period, else nine offsets spread evenly
  static function int tg_phase_count(real period_cycles);
    int count;
    count = int'($ceil(period_cycles - 0.001));
    if (count < 1) count = 1;
    return count > TG_PHASES_MAX ? TG_PHASES_MAX : count;
  endfunction

  // One domain down and up with its clocks on a source at each divider of the matrix, the
  // request swept across the divided period at each divider; each point reports its worst
  static task tg_overhead(int d, string dname, clk_src_e kind, bit retention);
    clk_src_e src;
    clk_src_e running;
    string    label;
    int       clock;
    tb_steps::set_watchdog(3_000_000);
    tg_boot_450();
    src = kind == SRC_PLL0 ? tg_own_pll(d) : kind;

    // Only the rail of the swept PLL is raised, as a REF or RO sweep runs on no PLL
    if (src == SRC_PLL0) begin
      ck_opp_stat_t stat;
      clock_steps::ck_write_ladder(RAIL_COMPUTE);
      clock_steps::ck_move_rail(RAIL_COMPUTE, 7, "COMPUTE to OPP 7");
      clock_steps::ck_set_rail_pll(RAIL_COMPUTE, 7);
      clock_steps::ck_opp_stat(RAIL_COMPUTE, stat);
      ck_env.compute_pll_sel = stat.active_pll;
    end
    if (src == SRC_PLL2) begin
      clock_steps::ck_write_ladder(RAIL_NOC);
      clock_steps::ck_move_rail(RAIL_NOC, 7, "NOC to OPP 7");
      clock_steps::ck_set_rail_pll(RAIL_NOC, 7);
    end

    clock = 0;
    for (int c = NUM_CLOCKS - 1; c > 0; c--) if (clk_domain(c) == d) clock = c;
    // a COMPUTE slice's PLL0 is the pair's active PLL
    running = shp_ref_clock::resolve_src(clock, src, ck_env);

    // Short switch acks keep the sweep cheap; the figures exclude the ack times
    sw_trickle_delay_ns[d] = 20;
    sw_main_delay_ns[d]    = 20;

    // MEMCTL goes down only under clusters that are off, a cluster memory under its cluster
    if (d == D_MEMCTL) begin
      power_steps::pd_set(DOM_CLUSTERS);
      power_steps::wait_targets(DOM_CLUSTERS, model.target);
    end
    if (d >= D_CL0_MEM && d < D_NOC) begin
      power_steps::pd_set(dom_vec_t'(1) << (d - D_CL0_MEM));
      power_steps::wait_targets(DOM_CLUSTERS, model.target);
    end

    if (retention) begin
      tb_steps::reg_write(REG_RET_EN, 32'(1) << d);
      model.ret_en[d] = 1'b1;
    end

    foreach (TG_DIVIDERS[i]) begin
      real    period_cycles;
      int     phases;
      longint worst_down;
      longint worst_up;
      int     worst_down_offset;
      int     worst_up_offset;
      label = $sformatf("%s_%s_div%0d%s", dname, tg_src_name(src), TG_DIVIDERS[i],
                        retention ? "_ret" : "");
      power_steps::domain_clocks(d, src, TG_DIVIDERS[i]);
      period_cycles = 1000.0 / clock_steps::ck_expect(clock, src, TG_DIVIDERS[i]) * 1ns / tg_sys_period();
      phases        = tg_phase_count(period_cycles);
      worst_down    = -1;
      worst_up      = -1;
      worst_down_offset = 0;
      worst_up_offset   = 0;

      for (int j = 0; j < phases; j++) begin
        logic [31:0] value;
        longint      down;
        longint      up;
        int          offset;
        string       what;
        offset = int'($floor(j * period_cycles / phases));
        what   = $sformatf("%s phase %0d", label, offset);
        value  = {8'(d), 8'(i), 8'(j), 8'hC3};
        check(u_ret.write_state(d, value, ~value), $sformatf("%s: domain state not writable", what));
        u_ret.clear_counts(d);

        tg_power_down(d, what, clock, offset, down);
        if (d < NUM_CLUSTERS) tg_check_p_down(d, retention, what);
        check(u_ret.saves[d] == (retention ? 1 : 0),
              $sformatf("%s: %0d save pulses", what, u_ret.saves[d]));
        if (retention) begin
          check(sram_pm[d] == SRAM_RET, $sformatf("%s: SRAM pins %0d in OFF", what, sram_pm[d]));
        end

        // nothing else pending when the power-up is timed
        tb_steps::wait_sys(64);
        tg_power_up(d, what, running, offset, up);
        tg_check_contents(d, retention, value, what);
        // a domain left short of NORMAL would only repeat the failure at the next points
        if (event_cycle(d, EV_QREQ_HI) < 0) tb_steps::report();
        if (retention) begin
          check(u_ret.sram_valid[d] && u_ret.sram[d] === ~value,
                $sformatf("%s: SRAM contents lost across the retention cycle", what));
        end
        if (d < NUM_CLUSTERS) begin
          tg_check_p_up(d, what);
          check(pstate[d] == PST_ON && u_pdev.state[d] == PST_ON,
                $sformatf("%s: PSTATE 'h%0h, device state 'h%0h after power-up, expected ON", what,
                          pstate[d], u_pdev.state[d]));
        end
        if (down > worst_down) begin
          worst_down        = down;
          worst_down_offset = offset;
        end
        if (up > worst_up) begin
          worst_up        = up;
          worst_up_offset = offset;
        end
      end
      info($sformatf("%s: %0d phases over %0.1f cycles, worst power-down at offset %0d, worst power-up at offset %0d",
                     label, phases, period_cycles, worst_down_offset, worst_up_offset));
      figure({"power_down_", label}, worst_down, TG_PD_BUDGET);
      figure({"power_up_", label}, worst_up, TG_PU_BUDGET);
    end
  endtask

  // COMPUTE OPP RAISE
  // Raise from one OPP to another with SYS at 450 MHz and the cluster clocks on the pair at a
  // divider. The time is counted from the setup cycle of the OPP_REQ write to the DVFS_DONE
  // interrupt, and every cluster clock's longest stop is checked against 4 slow-clock periods.
  static task tg_compute_raise(int from, int to, int div, string name);
    ck_opp_stat_t stat;
    realtime      start;
    realtime      done_time;
    realtime      slow_period;
    realtime      worst_stop;
    int           worst_clock;
    int           spare;
    real          from_mhz;
    real          to_mhz;
    tb_steps::set_watchdog(2_000_000);
    tg_boot_450();
    clock_steps::ck_write_ladder(RAIL_COMPUTE);
    clock_steps::ck_compute_on_pair(div);
    if (from != 0) clock_steps::ck_move_rail(RAIL_COMPUTE, from, "COMPUTE to the starting OPP");
    clock_steps::ck_set_rail_pll(RAIL_COMPUTE, from);
    clock_steps::ck_opp_stat(RAIL_COMPUTE, stat);
    ck_env.compute_pll_sel = stat.active_pll;
    clock_steps::ck_check_compute(div, "COMPUTE at the starting OPP");

    from_mhz    = clock_steps::ck_rail_mhz(RAIL_COMPUTE, from) / real'(div);
    to_mhz      = clock_steps::ck_rail_mhz(RAIL_COMPUTE, to) / real'(div);
    slow_period = 1000.0 / (from_mhz < to_mhz ? from_mhz : to_mhz) * 1ns;
    spare       = ck_env.compute_pll_sel ? 0 : 1;
    clock_steps::ck_irq_only(IRQ_DVFS_DONE);
    clock_steps::ck_arm_compute_move(to_mhz);
    clock_steps::ck_opp_request(RAIL_COMPUTE, to);
    start = u_apb.last_setup_time;
    clock_steps::ck_wait_irq(CK_SETTLE_NS * 1ns + CK_LOCK_NS * 1ns + 20us, name);
    done_time = $realtime;
    clock_steps::ck_set_rail_pll(RAIL_COMPUTE, to);
    ck_env.compute_pll_sel = !ck_env.compute_pll_sel;
    #(20 * slow_period);

    check(ck_pll_lock_time[spare] > start, $sformatf("%s: the spare PLL did not lock", name));
    check(ck_vreg_ack_time[RAIL_COMPUTE] > start, $sformatf("%s: no regulator step", name));
    check(ck_pll_en_time[spare] > ck_vreg_ack_time[RAIL_COMPUTE],
          $sformatf("%s: spare PLL enabled before the voltage settled", name));
    worst_stop  = 0;
    worst_clock = C_CL0_CORE;
    for (int c = C_CL0_CORE; c < C_NOC; c++) begin
      realtime stop;
      check(!ck_move_arm[c] && ck_move_time[c] > ck_pll_lock_time[spare],
            $sformatf("%s: clock %0d did not move after the new lock", name, c));
      stop = ck_max_gap[c] - slow_period;
      check(stop <= 4.0 * slow_period,
            $sformatf("%s: clock %0d stopped for %0t, more than 4 periods of %0t", name, c, stop,
                      slow_period));
      if (stop > worst_stop) begin
        worst_stop  = stop;
        worst_clock = c;
      end
      ck_gap_en[c] = 1'b0;
    end
    info($sformatf("%s: longest stop %0t on clock %0d", name, worst_stop, worst_clock));
    figure({name, "_cycles_beyond_settle_lock"},
           longint'((done_time - start - (CK_SETTLE_NS + CK_LOCK_NS) * 1ns) / tg_sys_period() + 0.999),
           TG_RAISE_EXTRA);
    figure({name, "_clock_stop_ps"}, longint'(worst_stop * 1000.0 / 1ns),
           longint'(4.0 * slow_period * 1000.0 / 1ns));
    clock_steps::ck_wait_rail(RAIL_COMPUTE, name, stat);
    check(stat.cur == to, $sformatf("%s: OPP_STAT cur %0d", name, stat.cur));
    clock_steps::ck_check_compute(div, {name, ": COMPUTE at the new OPP"});
  endtask

  // CRIT SAMPLE TO THROTTLE
  // One crit sample on sensor 0 at a chosen phase against the cluster clocks. The sensor's
  // pacing is set so that its next sample lands where the first nominal cluster edges fill
  // window bins not yet seen, the crit is held until the pattern can be judged, and a cool
  // sample ends it. Returns the latest unthrottled edge and the first removed pulse after the
  // sample, and marks the cycles of the window that a nominal edge of any cluster clock fell in.
  static task tg_crit_phase(realtime period, realtime undivided, int min_wait, bit long_hold,
                            ref bit covered[TG_THROTTLE+1], output realtime late,
                            output realtime first_removed, output realtime phase);
    realtime sys_period;
    realtime sample_time;
    realtime crit_time;
    int      wait_cycles;
    int      hold_cycles;
    sys_period = tg_sys_period();

    // Next sample placed so that an edge falls in a cycle of the window not yet covered
    tg_next_sample(sample_time);
    wait_cycles = -1;
    for (int q = min_wait; q < min_wait + int'(period / sys_period) + 2 && wait_cycles < 0; q++) begin
      for (int c = C_CL0_CORE; c < C_NOC && wait_cycles < 0; c++) begin
        for (int b = 0; b <= TG_THROTTLE; b++) begin
          if (!covered[b] && tg_edge_in_bin(ck_last_rise[c], period, sample_time + q * sys_period, b)) begin
            wait_cycles = q;
            break;
          end
        end
      end
    end
    if (wait_cycles < 0) wait_cycles = min_wait;
    tg_sensor_period(wait_cycles);
    clock_steps::ck_set_sensor(0, 'hB40);
    for (int c = C_CL0_CORE; c < C_NOC; c++) begin
      tg_edges[c].delete();
      tg_edges[c].push_back(ck_last_rise[c]);
    end
    tg_record_on = 1'b1;

    // Crit sample
    tg_next_sample(crit_time);
    check(g_tsens[0].u_tsens.last_valid_code == 'hB40, "crit code not sampled at the chosen edge");
    ck_therm.sample(0, 12'hB40);
    check(ck_therm.throttle(), "model does not throttle at crit");
    for (int c = C_CL0_CORE; c < C_NOC; c++) begin
      for (int b = 0; b <= TG_THROTTLE; b++) begin
        if (tg_edge_in_bin(tg_edges[c][0], period, crit_time, b)) covered[b] = 1'b1;
      end
    end

    // The crit is held long enough for the first removed pulse and the kept one after it, and
    // for two throttled periods or more on the long hold
    hold_cycles = int'((2.0 * period + 3.0 * undivided) / sys_period) + TG_THROTTLE + 8;
    if (long_hold) hold_cycles += int'(4.0 * period / sys_period) + 1;
    tg_sensor_period(hold_cycles);
    clock_steps::ck_set_sensor(0, 'h200);
    tg_next_sample(sample_time);
    tg_record_on = 1'b0;
    ck_therm.sample(0, 12'h200);
    check(!ck_therm.throttle(), "model still throttles after the cool sample");

    // Edges up to the cool sample, as the throttle cannot fall before it
    late          = 0;
    first_removed = 0;
    phase         = 0;
    for (int c = C_CL0_CORE; c < C_NOC; c++) begin
      realtime removed;
      int      throttled_intervals;
      removed             = 0;
      throttled_intervals = 0;
      // from the last edge a period before the sample, when the last crit had long ended
      for (int i = 1; i < tg_edges[c].size(); i++) begin
        realtime interval;
        if (c == C_CL0_CORE && tg_edges[c][i-1] <= crit_time) phase = crit_time - tg_edges[c][i-1];
        if (tg_edges[c][i] <= crit_time - period) continue;
        interval = tg_edges[c][i] - tg_edges[c][i-1];
        if (removed == 0) begin
          if (interval < 1.5 * period) begin
            check(shp_ref_clock::close(interval, period, 0.02),
                  $sformatf("clock %0d: interval %0t before the throttle, period %0t", c, interval, period));
            if (tg_edges[c][i] - crit_time > late) late = tg_edges[c][i] - crit_time;
          end else begin
            removed = tg_edges[c][i-1] + period;
            check(removed > crit_time,
                  $sformatf("clock %0d: pulse at %0t removed before the crit sample at %0t", c, removed,
                            crit_time));
          end
        end else begin
          check(shp_ref_clock::close(interval, 2.0 * period, 0.02),
                $sformatf("clock %0d: interval %0t under the throttle at %0t, expected %0t", c, interval,
                          tg_edges[c][i], 2.0 * period));
          throttled_intervals++;
        end
      end
      check(removed != 0, $sformatf("clock %0d: no pulse removed %0t after the crit sample", c,
                                    sample_time - crit_time));
      check(!long_hold || throttled_intervals >= 2,
            $sformatf("clock %0d: %0d throttled periods seen", c, throttled_intervals));
      if (removed - crit_time > first_removed) first_removed = removed - crit_time;
    end
    check(late <= TG_THROTTLE * sys_period,
          $sformatf("an unthrottled cluster edge %0t after the crit sample at %0t, beyond %0d cycles",
                    late, crit_time, TG_THROTTLE));
  endtask

  // The sensor's next sample after the given number of sys_clk cycles. Called at a falling edge
  // just after a sample edge, where the model's count is 1.
  static task tg_sensor_period(int cycles);
    // written directly, because the model's setter also resets the count and Verilator
    // refuses that blocking write beside the model's own nonblocking one
    check(g_tsens[0].u_tsens.count < cycles,
          $sformatf("sensor count %0d not below its new interval %0d", g_tsens[0].u_tsens.count, cycles));
    g_tsens[0].u_tsens.period_cycles = cycles;
  endtask

  // Wait for the next sample edge of sensor 0 and stop at the falling edge after it
  static task tg_next_sample(output realtime sample_time);
    realtime previous;
    previous = clock_steps::ck_sensor_sample_time(0);
    do @(negedge sys_clk); while (clock_steps::ck_sensor_sample_time(0) == previous);
    sample_time = clock_steps::ck_sensor_sample_time(0);
  endtask

  // A nominal edge of a clock with the given last rise and period falls in bin b after the time
  static function bit tg_edge_in_bin(realtime last_rise, realtime period, realtime from, int b);
    realtime nominal;
    realtime low;
    low  = from + b * tg_sys_period();
    nominal = last_rise + $ceil((low - last_rise) / period) * period;
    return nominal >= low && nominal < low + tg_sys_period();
  endfunction

  // Throttle applied at one OPP and divider: crit samples swept across the divided period of
  // the cluster clocks after a single boot. The clusters stall their quiesce so that the hot
  // shutdown that follows the first crit cannot stop their clocks, and sensor 0 caps no rail
  // so that the OPP holds through the sweep.
  static task tg_crit_throttle(int opp, int div);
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
    name = $sformatf("crit_throttle_450_opp%0d_div%0d", opp, div);
    tb_steps::set_watchdog(2_000_000);
    clock_steps::ck_therm_boot(opp);
    model.reset_cold();
    void'(model.boot('0));
    clock_steps::ck_move_rail(RAIL_SOC, 7, "SOC to OPP 7 for a 450 MHz SYS");
    clock_steps::ck_switch(C_SYS, SRC_PLL3, 1, "SYS onto PLL3");
    clock_steps::ck_check_mhz(C_SYS, TG_SYS_MHZ, "sys_clk", 200ns);
    tb_steps::reg_write(REG_LPI_TIMEOUT, 32'hFFFF);
    if (div != 1) clock_steps::ck_compute_on_pair(div);
    for (int d = 0; d < NUM_CLUSTERS; d++) begin
      qdev_mode[D_CL0 + d]         = QDEV_STALL;
      qdev_allow_forced[D_CL0 + d] = 1'b1;
      u_pdev.mode[d]               = u_pdev.PDEV_STALL;
      u_pdev.allow_forced[d]       = 1'b1;
    end
    tb_steps::reg_write(REG_THERM_MAP, 32'hFF_FFF8);
    ck_therm.map[0] = '0;
    clock_steps::ck_trip(0, 'hA00, 'hB00, 'h20);
    period    = 1000.0 / clock_steps::ck_expect(C_CL0_CORE, SRC_PLL0, div) * 1ns;
    undivided = period / div;
    for (int c = C_CL0_CORE; c < C_NOC; c++) begin
      check(shp_ref_clock::close(1000.0 / clock_steps::ck_expect(c, SRC_PLL0, div) * 1ns, period, 0.001),
            $sformatf("%s: clock %0d not at the rate of CL0_CORE", name, c));
    end
    for (int b = 0; b <= TG_THROTTLE; b++) covered[b] = 1'b0;

    // PHASE SWEEP
    // After a cool sample the throttle falls within a few cycles and the pattern stops at the
    // next decision, so the next crit waits two divided periods and some undivided ones
    min_wait      = int'((2.0 * period + 4.0 * undivided) / tg_sys_period()) + 12;
    worst_late    = 0;
    worst_removed = 0;
    worst_phase   = 0;
    phases        = 0;
    complete      = 1'b0;
    while (!complete && phases < TG_CRIT_PHASES) begin
      realtime late;
      realtime removed;
      realtime phase;
      tg_crit_phase(period, undivided, min_wait, phases == 0, covered, late, removed, phase);
      phases++;
      if (late > worst_late) begin
        worst_late  = late;
        worst_phase = phase;
      end
      if (removed > worst_removed) worst_removed = removed;
      complete = 1'b1;
      for (int b = 0; b <= TG_THROTTLE; b++) complete &= covered[b];
    end
    check(complete, $sformatf("%s: %0d crit phases left window cycles without a cluster edge", name,
                              phases));
    info($sformatf("%s: %0d phases, latest unthrottled edge %0t after the sample (sample %0t after a CL0_CORE rise), latest first removed pulse %0t",
                   name, phases, worst_late, worst_phase, worst_removed));
    figure({name, "_cycles"}, longint'($ceil(worst_late / tg_sys_period())), TG_THROTTLE);
    $display("FIGURE crit_first_removed_450_opp%0d_div%0d_cycles %0d none", opp, div,
             longint'($ceil(worst_removed / tg_sys_period())));
  endtask
endclass

// TARGET STEPS BY THEIR MODULE NAMES
// The mode, robustness and random tests call these
task automatic tg_boot_450();
  target_steps::tg_boot_450();
endtask

function automatic void tg_check_p_down(int c, bit retention, string what);
  target_steps::tg_check_p_down(c, retention, what);
endfunction

task automatic tg_check_p_up(int c, string what);
  target_steps::tg_check_p_up(c, what);
endtask

// DISPATCH
task automatic run_targets_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "tgt_ovh_cl3_pll":           fork target_steps::tg_overhead(D_CL0 + 3, "cl3", SRC_PLL0, 1'b0); join
    "tgt_ovh_cl3_ref":           fork target_steps::tg_overhead(D_CL0 + 3, "cl3", SRC_REF, 1'b0); join
    "tgt_ovh_cl3_ro":            fork target_steps::tg_overhead(D_CL0 + 3, "cl3", SRC_RO, 1'b0); join
    "tgt_ovh_cl3_pll_ret":       fork target_steps::tg_overhead(D_CL0 + 3, "cl3", SRC_PLL0, 1'b1); join
    "tgt_ovh_cl3_ref_ret":       fork target_steps::tg_overhead(D_CL0 + 3, "cl3", SRC_REF, 1'b1); join
    "tgt_ovh_cl3_ro_ret":        fork target_steps::tg_overhead(D_CL0 + 3, "cl3", SRC_RO, 1'b1); join
    "tgt_ovh_cl3mem_pll":        fork target_steps::tg_overhead(D_CL0_MEM + 3, "cl3mem", SRC_PLL0, 1'b0); join
    "tgt_ovh_cl3mem_ref":        fork target_steps::tg_overhead(D_CL0_MEM + 3, "cl3mem", SRC_REF, 1'b0); join
    "tgt_ovh_cl3mem_ro":         fork target_steps::tg_overhead(D_CL0_MEM + 3, "cl3mem", SRC_RO, 1'b0); join
    "tgt_ovh_cl3mem_pll_ret":    fork target_steps::tg_overhead(D_CL0_MEM + 3, "cl3mem", SRC_PLL0, 1'b1); join
    "tgt_ovh_cl3mem_ref_ret":    fork target_steps::tg_overhead(D_CL0_MEM + 3, "cl3mem", SRC_REF, 1'b1); join
    "tgt_ovh_cl3mem_ro_ret":     fork target_steps::tg_overhead(D_CL0_MEM + 3, "cl3mem", SRC_RO, 1'b1); join
    "tgt_ovh_memctl_pll":        fork target_steps::tg_overhead(D_MEMCTL, "memctl", SRC_PLL0, 1'b0); join
    "tgt_ovh_memctl_ref":        fork target_steps::tg_overhead(D_MEMCTL, "memctl", SRC_REF, 1'b0); join
    "tgt_ovh_memctl_ro":         fork target_steps::tg_overhead(D_MEMCTL, "memctl", SRC_RO, 1'b0); join
    "tgt_ovh_memctl_pll_ret":    fork target_steps::tg_overhead(D_MEMCTL, "memctl", SRC_PLL0, 1'b1); join
    "tgt_ovh_memctl_ref_ret":    fork target_steps::tg_overhead(D_MEMCTL, "memctl", SRC_REF, 1'b1); join
    "tgt_ovh_memctl_ro_ret":     fork target_steps::tg_overhead(D_MEMCTL, "memctl", SRC_RO, 1'b1); join
    "tgt_compute_raise_450":     fork target_steps::tg_compute_raise(2, 6, 1, "compute_raise_450"); join
    "tgt_compute_raise_450_0_7": fork target_steps::tg_compute_raise(0, 7, 1, "compute_raise_450_opp0_to_7"); join
    "tgt_compute_raise_450_div3": fork target_steps::tg_compute_raise(2, 6, 3, "compute_raise_450_div3"); join
    "tgt_crit_opp0_div1":        fork target_steps::tg_crit_throttle(0, 1); join
    "tgt_crit_opp0_div2":        fork target_steps::tg_crit_throttle(0, 2); join
    "tgt_crit_opp0_div3":        fork target_steps::tg_crit_throttle(0, 3); join
    "tgt_crit_opp0_div7":        fork target_steps::tg_crit_throttle(0, 7); join
    "tgt_crit_opp0_div16":       fork target_steps::tg_crit_throttle(0, 16); join
    "tgt_crit_opp0_div64":       fork target_steps::tg_crit_throttle(0, 64); join
    "tgt_crit_opp7_div1":        fork target_steps::tg_crit_throttle(7, 1); join
    "tgt_crit_opp7_div2":        fork target_steps::tg_crit_throttle(7, 2); join
    "tgt_crit_opp7_div3":        fork target_steps::tg_crit_throttle(7, 3); join
    "tgt_crit_opp7_div7":        fork target_steps::tg_crit_throttle(7, 7); join
    "tgt_crit_opp7_div16":       fork target_steps::tg_crit_throttle(7, 16); join
    "tgt_crit_opp7_div64":       fork target_steps::tg_crit_throttle(7, 64); join
    default: run_meet_test(name, known);
  endcase
endtask
