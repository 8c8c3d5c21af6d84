// Target figures of the PRCM measured with sys_clk at 450 MHz.

localparam real        TG_SYS_MHZ     = 450.0;
localparam int         TG_PU_BUDGET   = 48;
localparam int         TG_PD_BUDGET   = 32;
localparam int         TG_RAISE_EXTRA = 200;
localparam int         TG_THROTTLE    = 16;
localparam int         TG_DIVIDERS[5] = '{1, 2, 3, 7, 64};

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
  // Power-down from the setup cycle of PD_REQ_SET to the trickle enable fall, less the device
  // time of the Q-Channel and of any P-Channel handshake
  static task tg_power_down(int d, string label);
    longint  setup;
    longint  total;
    longint  quiesce;
    longint  p_time;

    power_steps::wait_exits_done(d, label);
    clear_log(d);
    if (d < NUM_CLUSTERS) u_pdev.clear_log(d);
    power_steps::pd_set(dom_vec_t'(1) << d);
    setup      = request_setup_cycle;
    power_steps::wait_pd_state(d, PD_OFF);
    void'(compare_log(d, model.power_down(d), {label, " power-down"}));
    model.power_down_done(d);
    check(event_cycle(d, EV_TRICKLE_OFF) > 0, $sformatf("%s power-down not seen at the pins", label));
    total   = event_cycle(d, EV_TRICKLE_OFF) - setup;
    quiesce = cycles_between(d, EV_QREQ_LO, EV_QACCEPT);
    p_time  = power_steps::tg_p_only_cycles(d, setup, quiesce);
    info($sformatf("%s power-down: %0d cycles, Q-Channel device %0d, P-Channel device %0d", label,
                   total, quiesce, p_time));
    figure({"power_down_", label}, total - quiesce - p_time, TG_PD_BUDGET);
  endtask

  // Power-up from the setup cycle of PD_REQ_CLR to NORMAL (one cycle before the QREQn rise),
  // less the chain acks and PWRGOOD_CNT
  static task tg_power_up(int d, string label);
    longint setup;
    longint total;
    longint acks;
    clear_log(d);
    if (d < NUM_CLUSTERS) u_pdev.clear_log(d);
    power_steps::pd_clr(dom_vec_t'(1) << d);
    setup = request_setup_cycle;
    power_steps::wait_pd_state(d, PD_NORMAL);
    tb_steps::wait_sys(4);
    void'(compare_log(d, model.power_up(d), {label, " power-up"}));
    model.power_up_done(d);
    check(event_cycle(d, EV_QREQ_HI) > 0, $sformatf("%s power-up not seen at the pins", label));
    total = event_cycle(d, EV_QREQ_HI) - 1 - setup;
    acks  = cycles_between(d, EV_TRICKLE_ON, EV_TRICKLE_ACK) + cycles_between(d, EV_MAIN_ON, EV_MAIN_ACK);
    info($sformatf("%s power-up: %0d cycles, chain acks %0d, PWRGOOD_CNT %0d", label, total, acks,
                   pwrgood_cnt_tb));
    figure({"power_up_", label}, total - acks - pwrgood_cnt_tb, TG_PU_BUDGET);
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

  // One domain down and up with its clocks on a source at each divider of the matrix
  static task tg_overhead(int d, string dname, clk_src_e kind, bit retention);
    clk_src_e src;
    string    label;
    tb_steps::set_watchdog(3_000_000);
    tg_boot_450();
    clock_steps::ck_write_ladder(RAIL_COMPUTE);
    clock_steps::ck_write_ladder(RAIL_NOC);
    clock_steps::ck_move_rail(RAIL_COMPUTE, 7, "COMPUTE to OPP 7");
    clock_steps::ck_set_rail_pll(RAIL_COMPUTE, 7);
    clock_steps::ck_move_rail(RAIL_NOC, 7, "NOC to OPP 7");
    clock_steps::ck_set_rail_pll(RAIL_NOC, 7);
    src = kind == SRC_PLL0 ? tg_own_pll(d) : kind;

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
      logic [31:0] value;
      label = $sformatf("%s_%s_div%0d%s", dname, tg_src_name(src), TG_DIVIDERS[i],
                        retention ? "_ret" : "");
      power_steps::domain_clocks(d, src, TG_DIVIDERS[i]);
      value = {8'(d), 8'(i), 16'hA5C3};
      check(u_ret.write_state(d, value, ~value), $sformatf("%s: domain state not writable", label));
      u_ret.clear_counts(d);

      tg_power_down(d, label);
      if (d < NUM_CLUSTERS) tg_check_p_down(d, retention, label);
      check(u_ret.saves[d] == (retention ? 1 : 0),
            $sformatf("%s: %0d save pulses", label, u_ret.saves[d]));
      if (retention) begin
        check(sram_pm[d] == SRAM_RET, $sformatf("%s: SRAM pins %0d in OFF", label, sram_pm[d]));
      end

      // nothing else pending when the power-up is timed
      tb_steps::wait_sys(600);
      tg_power_up(d, label);
      tg_check_contents(d, retention, value, label);
      // a domain left short of NORMAL would only repeat the failure at the next points
      if (event_cycle(d, EV_QREQ_HI) < 0) tb_steps::report();
      if (retention) begin
        check(u_ret.sram_valid[d] && u_ret.sram[d] === ~value,
              $sformatf("%s: SRAM contents lost across the retention cycle", label));
      end
      if (d < NUM_CLUSTERS) begin
        tg_check_p_up(d, label);
        check(pstate[d] == PST_ON && u_pdev.state[d] == PST_ON,
              $sformatf("%s: PSTATE 'h%0h, device state 'h%0h after power-up, expected ON", label,
                        pstate[d], u_pdev.state[d]));
      end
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
  // The clusters stall their quiesce so that the hot shutdown that follows the crit cannot stop
  // their clocks while the throttle is measured
  static task tg_crit_throttle(int opp, int div);
    string   name;
    realtime sample_time;
    realtime period;
    realtime worst;
    int      worst_clock;
    real     throttled;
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
    clock_steps::ck_trip(0, 'hA00, 'hB00, 'h20);
    period = 1000.0 / clock_steps::ck_expect(C_CL0_CORE, SRC_PLL0, div) * 1ns;
    for (int c = C_CL0_CORE; c < C_NOC; c++) begin
      ck_nominal_period[c] = period;
      ck_swallow_time[c]   = 0;
      ck_swallow_arm[c]    = 1'b1;
    end

    // The sampling edge is the first sys_clk edge that takes the crit code
    sample_time = clock_steps::ck_sensor_sample_time(0);
    clock_steps::ck_set_sensor(0, 'hB40);
    while (clock_steps::ck_sensor_sample_time(0) == sample_time || g_tsens[0].u_tsens.last_valid_code != 'hB40) begin
      @(posedge sys_clk);
    end
    sample_time = clock_steps::ck_sensor_sample_time(0);
    #(2us + 6 * period);
    worst       = 0;
    worst_clock = C_CL0_CORE;
    for (int c = C_CL0_CORE; c < C_NOC; c++) begin
      check(!ck_swallow_arm[c], $sformatf("%s: clock %0d never swallowed a pulse", name, c));
      if (!ck_swallow_arm[c] && ck_swallow_time[c] - sample_time > worst) begin
        worst       = ck_swallow_time[c] - sample_time;
        worst_clock = c;
      end
      ck_swallow_arm[c] = 1'b0;
    end
    info($sformatf("%s: latest first swallowed pulse on clock %0d, %0t after the sample", name,
                   worst_clock, worst));
    figure({name, "_cycles"}, longint'(worst / tg_sys_period() + 0.999), TG_THROTTLE);

    // One pulse in two is swallowed
    ck_therm.sample(0, 12'hB40);
    check(ck_therm.throttle(), "model does not throttle at crit");
    clock_steps::ck_check_compute_opp({name, ": rail under the crit cap"});
    clock_steps::ck_measure(C_CL0_CORE, 40 * period > CK_WINDOW ? 40 * period : CK_WINDOW, throttled);
    check(shp_ref_clock::close(throttled, clock_steps::ck_expect(C_CL0_CORE, SRC_PLL0, div) / 2.0, 0.03),
          $sformatf("%s: throttled CL0_CORE at %0.3f MHz, expected half of %0.3f", name, throttled,
                    clock_steps::ck_expect(C_CL0_CORE, SRC_PLL0, div)));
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
    default: known = 1'b0;
  endcase
endtask
