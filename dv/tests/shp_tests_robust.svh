// Clock-loss, reset-pulse, release-chain and error-report cases of the PRCM top level.

// System model of the robustness tests
shp_ref_system::shp_system_model rb_model = new();

localparam logic [31:0] RB_CLK_STAT_MASK = 32'hE_7F07;  // SRC, DIV, FAILOVER, PARKED, GATED
localparam int          RB_LATE_NS       = 9000;
localparam int          RB_SHORT_US      = 4;

// Background APB traffic
bit          rb_traffic_run;
int unsigned rb_traffic_done;
bit          rb_traffic_err;

// SHARED STEPS
class robust_steps;

  // Model of a fresh boot with an empty OTP list
  static function void boot_model();
    rb_model = new();
    rb_model.reset_cold();
    void'(rb_model.boot('0));
    rb_model.dvfs_done = '0;
    rb_model.clear_irq('1);
  endfunction

  // Start from clean flags and one interrupt cause
  static task clear_flags(int cause);
    reg_write(REG_PD_ERR, 32'h1F);
    reg_write(REG_DVFS_ERR, 32'hFFFF_FFFF);
    reg_write(REG_DVFS_DONE, 32'h7);
    reg_write(REG_LPI_ERR, 32'hFF_FFFF);
    reg_write(REG_LPI_FORCED, 32'hFF_FFFF);
    rb_model.clear_pd_err(32'h1F);
    rb_model.dvfs_err   = '0;
    rb_model.dvfs_done  = '0;
    rb_model.lpi_err    = '0;
    rb_model.lpi_forced = '0;
    rb_model.clear_irq('1);
    ck_irq_only(cause);
  endtask

  static task check_reg(logic [APB_ADDR_W-1:0] addr, logic [31:0] expected, logic [31:0] mask,
                        string what);
    logic [31:0] data;
    reg_read(addr, data);
    check((data & mask) === (expected & mask),
          $sformatf("%s: read 'h%03h = 'h%08h, model 'h%08h under mask 'h%08h", what, addr, data,
                    expected, mask));
  endtask

  // PD_ERR flags, and DOMAIN and SRC of the one event the model expects
  static task check_pd_err(string what);
    logic [31:0] data;
    reg_read(REG_PD_ERR, data);
    check((data & 32'h1F) == (rb_model.pd_err & 32'h1F),
          $sformatf("%s: PD_ERR flags 'h%0h, model 'h%0h", what, data & 32'h1F, rb_model.pd_err));
    check(rb_model.pd_err_fields_fit(data),
          $sformatf("%s: PD_ERR DOMAIN %0d SRC %0d, model events%s", what, data[20:16], data[9:8],
                    rb_model.pd_err_expected()));
  endtask

  // Rail status, error and done flags and the regulator code
  static task check_rail(int r, string what);
    ck_opp_stat_t stat;
    ck_wait_rail(r, what, stat, 100000);
    check(stat.cur == rb_model.opp_cur[r] && stat.target == rb_model.effective(r)
          && (r != RAIL_COMPUTE || stat.active_pll == rb_model.active_pll),
          $sformatf("%s: rail %0d at OPP %0d target %0d on PLL%0d, model OPP %0d target %0d PLL%0d",
                    what, r, stat.cur, stat.target, stat.active_pll, rb_model.opp_cur[r],
                    rb_model.effective(r), rb_model.active_pll));
    check_reg(REG_DVFS_ERR, rb_model.dvfs_err, 32'h7FFF, what);
    check_reg(REG_DVFS_DONE, 32'(rb_model.dvfs_done), 32'h7, what);
    if (rb_model.vcode_sure[r]) begin
      check(vreg_code(r) == rb_model.vcode[r],
            $sformatf("%s: rail %0d regulator at code %0d, model %0d", what, r, vreg_code(r),
                      rb_model.vcode[r]));
    end
  endtask

  static function logic [VCODE_W-1:0] vreg_code(int r);
    case (r)
      0: return g_vreg[0].u_vreg.applied_code;
      1: return g_vreg[1].u_vreg.applied_code;
      default: return g_vreg[2].u_vreg.applied_code;
    endcase
  endfunction

  // CLK_STAT at rest and the frequency of a slice, both from the model
  static task check_slice(int c, string what);
    ck_stat_t stat;
    realtime  deadline;
    deadline = $realtime + 20us;
    do begin
      clock_steps::ck_clk_stat(c, stat);
    end while (stat.busy && $realtime < deadline);
    info($sformatf("%s: model CLK_STAT[%0d] 'h%08h at %0.2f MHz", what, c, rb_model.clk_stat(c),
                   rb_model.clock_mhz(c, shp_ref_clock::src_mhz(SRC_RO, ck_env))));
    check_reg(REG_CLK_STAT0 + APB_ADDR_W'(4 * c), rb_model.clk_stat(c), RB_CLK_STAT_MASK, what);
    if (rb_model.gated(c)) ck_check_stopped(c, 2us, what);
    else ck_check_mhz(c, rb_model.clock_mhz(c, shp_ref_clock::src_mhz(SRC_RO, ck_env)), what);
  endtask

  static task clk_cfg(int c, clk_src_e src, int div, string what);
    check(rb_model.clk_cfg(c, clock_steps::ck_cfg_word(src, div)), $sformatf("%s: model refuses the setting", what));
    ck_switch(c, src, div, what);
  endtask

  static task opp_entry(int r, int e, shp_ref_clock::opp_t entry);
    clock_steps::ck_opp_entry(r, e, entry);
    rb_model.opp_entry_written(r, e, entry);
  endtask

  static task opp_request(int r, int opp);
    void'(rb_model.opp_request(r, 32'(opp)));
    ck_opp_request(r, opp);
  endtask

  static task set_late_lock(int p, int fbdiv, int ns);
    case (p)
      0: g_pll[0].u_pll.set_late_lock(fbdiv, ns);
      1: g_pll[1].u_pll.set_late_lock(fbdiv, ns);
      2: g_pll[2].u_pll.set_late_lock(fbdiv, ns);
      default: g_pll[3].u_pll.set_late_lock(fbdiv, ns);
    endcase
  endtask

  static task set_settle(int r, int ns);
    case (r)
      0: g_vreg[0].u_vreg.set_settle_ns(ns);
      1: g_vreg[1].u_vreg.set_settle_ns(ns);
      default: g_vreg[2].u_vreg.set_settle_ns(ns);
    endcase
  endtask

  // LPI_ERR, LPI_FORCED and the interrupt status against the model
  static task check_lpi(string what);
    check_reg(REG_LPI_ERR, 32'(rb_model.lpi_err), 32'hFF_FFFF, what);
    check_reg(REG_LPI_FORCED, 32'(rb_model.lpi_forced), 32'hFF_FFFF, what);
  endtask

  static task check_irq_status(string what);
    check_reg(REG_IRQ_STATUS, 32'(rb_model.irq_status), ~32'(rb_model.irq_unsure) & 32'h3FF, what);
  endtask

  // BACKGROUND APB TRAFFIC
  // Reads of ID and write-read pairs on DENY_BACKOFF, each checked, until stopped
  static task rb_traffic();
    logic [31:0] data;
    bit          err;
    logic [31:0] value;
    int unsigned n;
    n = 0;
    while (rb_traffic_run) begin
      u_apb.read(REG_ID, data, err);
      check(!err && data == PRCM_ID, $sformatf("background read of ID: err %0b data 'h%08h", err, data));
      value = 32'h100 + 32'(n % 256);
      u_apb.write(REG_DENY_BACKOFF, value, err);
      check(!err, "background write answered PSLVERR");
      u_apb.read(REG_DENY_BACKOFF, data, err);
      check(!err && data == value, $sformatf("background read-back 'h%08h, expected 'h%08h", data, value));
      n++;
      rb_traffic_done++;
      // leave the bus free for a few cycles, or the test's own accesses would starve
      wait_sys(3);
    end
  endtask

  // Wait in simulated time, not on sys_clk, for a few sys_clk edges
  static task rb_wait_sys_alive(realtime limit, output bit alive);
    int unsigned prior;
    realtime     deadline;
    prior    = ck_rises[C_SYS];
    deadline = $realtime + limit;
    while ($realtime < deadline && ck_rises[C_SYS] < prior + 4) #(5ns);
    alive = ck_rises[C_SYS] >= prior + 4;
  endtask

  // Stop a source under sys_clk: sys_clk must resume within the bound, the traffic that was in
  // flight must complete and the next transfers must complete too
  static task rb_sys_source_loss(string what, realtime bound, bit traffic);
    bit          alive;
    int unsigned started;
    alive = 1'b0;
    rb_wait_sys_alive(bound + 20us, alive);
    check(alive, $sformatf("%s: sys_clk did not resume within %0t", what, bound + 20us));
    ck_gap_en[C_SYS] = 1'b0;
    if (alive) begin
      info($sformatf("%s: longest sys_clk gap %0t", what, ck_max_gap[C_SYS]));
      figure({what, "_sys_gap_ns"}, longint'(ck_max_gap[C_SYS] / 1ns + 0.999), longint'(bound / 1ns));
    end
    if (!alive) begin
      // nothing more can run on a dead sys_clk
      report();
    end
    if (traffic) begin
      started = rb_traffic_done;
      wait_sys(400);
      check(rb_traffic_done >= started + 4,
            $sformatf("%s: %0d transfers completed after the resume", what, rb_traffic_done - started));
      rb_traffic_run = 1'b0;
      wait_sys(40);
    end
  endtask

  // Start the gap figure on sys_clk
  static task rb_arm_sys_gap();
    ck_max_gap[C_SYS] = 0;
    ck_gap_en[C_SYS]  = 1'b1;
  endtask

  // SYS SOURCE LOSS
  static function realtime rb_ro_period();
    return 1000.0 / shp_ref_clock::src_mhz(SRC_RO, ck_env) * 1ns;
  endfunction

  // SYS ends on the source the model names, with CLK_FAIL, CLK_STAT and the interrupt
  static task rb_check_sys_outcome(clk_src_e lost, string what);
    shp_ref_clock::sys_loss_t loss;
    loss = shp_ref_clock::sys_source_loss(lost, ck_env);
    check(rb_model.stat_src(C_SYS) == loss.resume,
          $sformatf("%s: model puts SYS on %s, the clock section on %s", what,
                    rb_model.stat_src(C_SYS).name(), loss.resume.name()));
    check_reg(REG_CLK_FAIL, 32'(rb_model.clk_fail), 32'h3FFF, what);
    check_irq_status(what);
    check_slice(C_SYS, what);
  endtask

  // SHORT RESET REQUESTS
  // A watchdog or debug request narrower than two reference cycles, at two widths and phases
  static task rb_short_request(bit debug, realtime width, realtime phase);
    realtime deadline;
    string   what;
    what = $sformatf("%s pulse of %0t", debug ? "debug" : "watchdog", width);
    @(posedge ref_clk);
    #(phase);
    if (debug) dbg_req = 1'b1;
    else wdog_req = 1'b1;
    #(width);
    dbg_req  = 1'b0;
    wdog_req = 1'b0;
    deadline = $realtime + 5us;
    while (rst_n[R_MGMT] === 1'b1 && $realtime < deadline) @(posedge sys_clk);
    check(rst_n[R_MGMT] === 1'b0, $sformatf("%s: no reset", what));
    if (rst_n[R_MGMT] === 1'b0) begin
      wait_mgmt_released();
      reg_read_check(REG_RST_CAUSE, 32'(debug ? CAUSE_DEBUG : CAUSE_WDOG));
      wait_targets(DOM_ALL, model.target);
    end
  endtask

  // METER WINDOW
  // Windows that could saturate the 16-bit count with a legal clock are refused at the
  // register; the longest accepted window still measures MGMT_CPU without saturating
  static task rb_window_write(int meter, logic [31:0] word);
    bit err;
    bit accepted;
    accepted = rb_model.mon_window_write(meter, word);
    u_apb.write(ck_meter_addr(meter, 0), word, err);
    check(err == !accepted, $sformatf("MON_WINDOW[%0d] = %0d answered PSLVERR %0d, model %s", meter,
                                      word, err, accepted ? "accepts" : "refuses"));
  endtask

  static task rb_limit_write(int meter, logic [31:0] word);
    bit err;
    bit accepted;
    accepted = rb_model.mon_limit_write(meter, word);
    u_apb.write(ck_meter_addr(meter, 4), word, err);
    check(err == !accepted, $sformatf("MON_LIMIT[%0d] = 'h%08h answered PSLVERR %0d, model %s", meter,
                                      word, err, accepted ? "accepts" : "refuses"));
  endtask

  static task rb_enable_meters(logic [31:0] word);
    void'(rb_model.clkmon_en_write(word));
    reg_write(REG_CLKMON_EN, word);
  endtask

  // Count of a meter against the model's, within one edge and the edges of one divider period
  static task rb_check_count(int meter, real mhz, string what);
    logic [31:0] word;
    int unsigned expected;
    int unsigned window;
    window   = shp_ref_clock::meter_window(rb_model.mon_window[meter]);
    expected = shp_ref_clock::meter_count(mhz, window);
    reg_read(REG_MON_COUNT0 + APB_ADDR_W'(16 * meter), word);
    if (expected == shp_ref_clock::METER_SATURATED) begin
      check(word[15:0] == 16'hFFFF, $sformatf("%s: meter %0d reads %0d, model saturated", what, meter,
                                              word[15:0]));
    end else begin
      check(int'(word[15:0]) >= int'(expected) - 2 && int'(word[15:0]) <= int'(expected) + 2,
            $sformatf("%s: meter %0d reads %0d, model %0d", what, meter, word[15:0], expected));
    end
  endtask

  // PLL LOCK TIMEOUT
  // Entries 5 to 7 of the rail get settings with FBDIV 12 or more, which the PLL models lock
  // later than PLL_LOCK_TIMEOUT; the reset settings lock in time, so the way back works
  static function shp_ref_clock::opp_t rb_late_entry(int e);
    shp_ref_clock::opp_t entry;
    entry.vcode       = VCODE_W'(30 + 5 * e + 5);
    entry.pll.refdiv  = 6'd2;
    entry.pll.fbdiv   = 12'(4 + 2 * e);
    entry.pll.postdiv = 3'd2;
    return entry;
  endfunction

  // One slice of each rail on the rail's PLL: a cluster core, L2 and MGMT_CPU
  static function int rb_rail_clock(int r);
    case (r)
      RAIL_COMPUTE: return C_CL0_CORE;
      RAIL_NOC:     return C_L2;
      default:      return C_MGMT_CPU;
    endcase
  endfunction

  static function clk_src_e rb_rail_src(int r);
    case (r)
      RAIL_COMPUTE: return SRC_PLL0;
      RAIL_NOC:     return SRC_PLL2;
      default:      return SRC_PLL3;
    endcase
  endfunction

  static task rb_rail_late_lock(int r, int fbdiv, int ns);
    if (r == RAIL_COMPUTE) begin
      set_late_lock(0, fbdiv, ns);
      set_late_lock(1, fbdiv, ns);
    end else begin
      set_late_lock(r + 1, fbdiv, ns);
    end
  endtask

  static task rb_rail_setup(int r);
    ck_boot();
    model.reset_cold();
    void'(model.boot('0));
    boot_model();
    ck_pulse_limit_for(450.0);
    clk_cfg(rb_rail_clock(r), rb_rail_src(r), 1, "slice onto its rail's PLL");
    clear_flags(IRQ_DVFS_ERR);
  endtask

  static task rb_rail_outcome(int r, string what);
    info($sformatf("%s: model OPP %0d, PLL%0d, no running PLL %0d, DVFS_ERR 'h%0h, DVFS_DONE 'h%0h", what,
                   rb_model.opp_cur[r], rb_model.active_pll, rb_model.no_pll[r], rb_model.dvfs_err,
                   rb_model.dvfs_done));
    ck_wait_irq(RB_SHORT_US * 1us + 60us, what);
    check_rail(r, what);
    check_irq_status(what);
    check_slice(rb_rail_clock(r), what);
  endtask

endclass

// Background traffic for the mode tests as well
task automatic rb_traffic();
  robust_steps::rb_traffic();
endtask

// SYS SOURCE LOSS
task automatic test_rob_pll3_stop_sys();
  localparam int Window = 2000;
  logic [31:0] word;
  realtime     bound;
  set_watchdog(2_000_000);
  tg_boot_450();
  robust_steps::boot_model();
  void'(rb_model.opp_request(RAIL_SOC, 32'd7));
  void'(rb_model.clk_cfg(C_SYS, clock_steps::ck_cfg_word(SRC_PLL3, 1)));
  robust_steps::clear_flags(IRQ_CLK_FAIL);
  reg_write(REG_CLK_FAIL, 32'h3FFF);
  ck_meter_setup(5, Window, 32'hFFFF_0000);
  void'(rb_model.mon_window_write(5, Window));
  void'(rb_model.mon_limit_write(5, 32'hFFFF_0000));
  reg_write(REG_CLKMON_EN, 32'h30);
  void'(rb_model.clkmon_en_write(32'h30));
  // Two judged windows, the fewest in which an out-of-range count can fail
  #((2 * Window + 100) * 10ns);
  check(irq === 1'b0, "CLK_FAIL raised while PLL3 runs");

  bound           = shp_ref_clock::sys_source_loss(SRC_PLL3, ck_env).bound;
  rb_traffic_run  = 1'b1;
  rb_traffic_done = 0;
  fork
    robust_steps::rb_traffic();
  join_none
  wait_sys(37);
  robust_steps::rb_arm_sys_gap();
  ck_pll_stop(3, 1'b0);
  ck_env.src_failed[SRC_PLL3] = 1'b1;
  robust_steps::rb_sys_source_loss("pll3_stop", bound, 1'b1);
  ck_wait_irq(3 * Window * 10ns, "PLL3 lost under SYS");
  rb_model.meter_failed(4);
  robust_steps::rb_check_sys_outcome(SRC_PLL3, "PLL3 lost under SYS");
  reg_read_check(REG_ID, PRCM_ID);
  ck_pll_resume(3);
endtask

// SYS on REF and the reference stops. Every wait here is in simulated time, because the
// testbench watchdog itself counts reference edges.
task automatic test_rob_ref_stop_sys();
  logic [31:0] word;
  realtime     bound;
  bit          alive;
  set_watchdog(2_000_000);
  ck_boot();
  model.reset_cold();
  void'(model.boot('0));
  robust_steps::boot_model();
  robust_steps::clk_cfg(C_SYS, SRC_REF, 1, "SYS parked on REF");
  robust_steps::clear_flags(IRQ_CLK_FAIL);
  reg_write(REG_CLK_FAIL, 32'h3FFF);

  bound = shp_ref_clock::sys_source_loss(SRC_REF, ck_env).bound;
  rb_traffic_run  = 1'b1;
  rb_traffic_done = 0;
  fork
    robust_steps::rb_traffic();
  join_none
  wait_sys(23);
  // stop REF in its low phase, so the force itself cuts no pulse
  @(negedge ref_clk);
  #(1ns);
  robust_steps::rb_arm_sys_gap();
  force ref_clk = 1'b0;
  ck_env.src_failed[SRC_REF] = 1'b1;
  robust_steps::rb_wait_sys_alive(bound + 20us, alive);
  check(alive, $sformatf("ref_stop: sys_clk did not resume within %0t", bound + 20us));
  ck_gap_en[C_SYS] = 1'b0;
  if (!alive) begin
    release ref_clk;
    report();
  end
  figure("ref_stop_sys_gap_ns", longint'(ck_max_gap[C_SYS] / 1ns + 0.999), longint'(bound / 1ns));
  wait_sys(400);
  check(rb_traffic_done >= 4, $sformatf("ref_stop: %0d transfers after the resume", rb_traffic_done));
  rb_traffic_run = 1'b0;
  wait_sys(40);
  ck_wait_irq(shp_ref_clock::ref_loss_detect(ck_env) + 1us, "ref_stop: REF lost");
  rb_model.ref_lost();
  robust_steps::rb_check_sys_outcome(SRC_REF, "reference lost under SYS");
  release ref_clk;
endtask

// The RO stops while SYS still runs its boot setting on it, in mid APB traffic
task automatic test_rob_ro_stop_boot();
  localparam int Window = 200;
  logic [31:0] word;
  realtime     bound;
  set_watchdog(2_000_000);
  ck_boot();
  model.reset_cold();
  void'(model.boot('0));
  robust_steps::boot_model();
  robust_steps::clear_flags(IRQ_CLK_FAIL);
  reg_write(REG_CLK_FAIL, 32'h3FFF);
  ck_meter_setup(0, Window, ck_limits(shp_ref_clock::src_mhz(SRC_RO, ck_env), Window));
  void'(rb_model.mon_window_write(0, Window));
  void'(rb_model.mon_limit_write(0, ck_limits(shp_ref_clock::src_mhz(SRC_RO, ck_env), Window)));
  reg_write(REG_CLKMON_EN, 32'h1);
  void'(rb_model.clkmon_en_write(32'h1));
  #(3 * Window * 10ns);
  check(irq === 1'b0, "CLK_FAIL raised while the RO runs");

  bound           = shp_ref_clock::sys_source_loss(SRC_RO, ck_env).bound;
  rb_traffic_run  = 1'b1;
  rb_traffic_done = 0;
  fork
    robust_steps::rb_traffic();
  join_none
  wait_sys(29);
  robust_steps::rb_arm_sys_gap();
  u_ro.stop(1'b0);
  ck_env.src_failed[SRC_RO] = 1'b1;
  robust_steps::rb_sys_source_loss("ro_stop", bound, 1'b1);
  ck_wait_irq(3 * Window * 10ns, "RO lost under SYS");
  rb_model.meter_failed(0);
  robust_steps::rb_check_sys_outcome(SRC_RO, "RO lost under SYS");
  robust_steps::check_slice(C_MGMT_CPU, "RO lost, MGMT_CPU");
  reg_read_check(REG_ID, PRCM_ID);
  u_ro.resume();
endtask

// SHORT RESET REQUESTS
task automatic test_rob_short_reset_request(bit debug);
  set_watchdog(1_000_000);
  boot();
  robust_steps::rb_short_request(debug, 15ns, 2ns);
  robust_steps::rb_short_request(debug, 4ns, 3ns);
  robust_steps::rb_short_request(debug, 12ns, 7ns);
endtask

// RELEASE CHAIN
// CL7 is taken off while the boot's group power-up still waits for its rush token
task automatic test_rob_chain_target_off();
  logic [31:0] data;
  bit          err;
  set_watchdog(1_000_000);
  for (int d = 0; d < NUM_DOMAINS; d++) sw_trickle_delay_ns[d] = 600;
  model.reset_cold();
  power_on_reset();
  do begin
    u_apb.read(REG_PD_TARGET, data, err);
  end while (data[NUM_DOMAINS-1:0] != DOM_ALL);
  void'(model.boot('0));
  check(sw_trickle_en[7] === 1'b0, "CL7 already ramping when the request was made");
  pd_set(dom_vec_t'(1) << 7);
  wait_mgmt_released(20_000);
  if (rst_n[R_MGMT] !== 1'b1) report();
  wait_targets(DOM_ALL, model.target);
  check(rst_n[R_CL0_FABRIC + 7] === 1'b0 && rst_n[R_CL0_CORE + 7] === 1'b0, "CL7 resets released");
  robust_steps::boot_model();
  void'(rb_model.pd_request(1'b1, dom_vec_t'(1) << 7));
  robust_steps::check_pd_err("CL7 skipped by the chain");
  pd_clr(dom_vec_t'(1) << 7);
  wait_pd_state(7, PD_NORMAL);
endtask

// A warm reset whose chain waits on L2, whose clock source has stopped: the wait times out,
// PD_ERR reports CHAIN with L2, and the rest of the chip comes out of reset
task automatic test_rob_chain_stall_timeout();
  logic [31:0] data;
  realtime     deadline;
  set_watchdog(2_000_000);
  ck_boot();
  model.reset_cold();
  void'(model.boot('0));
  ck_pulse_limit_for(ck_env.pll[2]);
  ck_switch(C_L2, SRC_PLL2, 1, "L2 onto PLL2");
  robust_steps::boot_model();
  reg_write(REG_LPI_TIMEOUT, 32'd5);
  robust_steps::clear_flags(IRQ_PD_ERR);
  qdev_allow_forced[D_L2] = 1'b1;
  ck_pll_stop(2, 1'b0);
  wait_sys(50);

  wdog_req = 1'b1;
  wait_ref(4);
  wdog_req = 1'b0;
  deadline = $realtime + 400us;
  while (rst_n[R_MGMT] === 1'b1 && $realtime < deadline) @(posedge sys_clk);
  check(rst_n[R_MGMT] === 1'b0, "warm reset never asserted MGMT");
  while (rst_n[R_MGMT] !== 1'b1 && $realtime < deadline) @(posedge sys_clk);
  check(rst_n[R_MGMT] === 1'b1, "MGMT not released: the chain stalled on L2");
  rb_model.chain_timeout(D_L2);
  robust_steps::check_pd_err("warm reset chain stalled on L2");
  check(irq === 1'b1, "no power error interrupt for the chain timeout");
  rb_model.lpi_timeout(D_L2);
  rb_model.lpi_force(D_L2);
  robust_steps::check_lpi("warm reset quiesce of L2 forced");
  ck_pll_resume(2);
  qdev_allow_forced[D_L2] = 1'b0;
endtask

// An OFF exit whose group power-up waits for L2, whose slice cannot return to a dead PLL2:
// the chain wait times out, PD_ERR reports CHAIN with L2, and MGMT is still released
task automatic test_rob_chain_wait_timeout();
  logic [31:0] data;
  realtime     deadline;
  set_watchdog(2_000_000);
  ck_boot();
  model.reset_cold();
  void'(model.boot('0));
  ck_pulse_limit_for(ck_env.pll[2]);
  ck_switch(C_L2, SRC_PLL2, 1, "L2 onto PLL2");
  reg_write(REG_WAKE_EN, 32'hF0F);
  reg_write(REG_SYS_MODE, 32'(MODE_OFF));
  md_wait_mode(MODE_OFF, "OFF before the chain timeout");
  robust_steps::boot_model();
  rb_model.mode_all_off();
  robust_steps::clear_flags(IRQ_PD_ERR);
  ck_pll_stop(2, 1'b0);
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b1;

  md_wake(MD_WAKE_PIN, '0);
  deadline = $realtime + 400us;
  while (rst_n[R_MGMT] !== 1'b1 && $realtime < deadline) @(posedge sys_clk);
  check(rst_n[R_MGMT] === 1'b1, "OFF exit: MGMT not released, the chain stalled on L2");
  wait_sys(20);
  rb_model.mode_all_on();
  rb_model.chain_timeout(D_L2);
  robust_steps::check_pd_err("OFF exit chain stalled on L2");
  check(irq === 1'b1, "no power error interrupt for the chain timeout");
  ck_pll_resume(2);
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b0;
endtask

// DVFS SLICE-REPORT TIMEOUT
// The spare PLL locks but its output dies, so the COMPUTE slices can never finish their move
task automatic test_rob_dvfs_switch_timeout();
  ck_opp_stat_t stat;
  logic [31:0]  word;
  realtime      deadline;
  int           spare;
  set_watchdog(2_000_000);
  ck_boot();
  model.reset_cold();
  void'(model.boot('0));
  ck_write_ladder(RAIL_COMPUTE);
  ck_pulse_limit_for(ck_rail_mhz(RAIL_COMPUTE, 7));
  ck_compute_on_pair(1);
  ck_move_rail(RAIL_COMPUTE, 2, "COMPUTE to OPP 2");
  ck_set_rail_pll(RAIL_COMPUTE, 2);
  ck_opp_stat(RAIL_COMPUTE, stat);
  ck_env.compute_pll_sel = stat.active_pll;
  spare = stat.active_pll ? 0 : 1;
  robust_steps::boot_model();
  void'(rb_model.opp_request(RAIL_COMPUTE, 32'd2));
  for (int c = C_CL0_CORE; c < C_NOC; c++) void'(rb_model.clk_cfg(c, clock_steps::ck_cfg_word(SRC_PLL0, 1)));
  robust_steps::clear_flags(IRQ_DVFS_ERR);

  rb_model.switch_slow[RAIL_COMPUTE] = 1'b1;
  robust_steps::opp_request(RAIL_COMPUTE, 5);
  deadline = $realtime + 50us;
  while (pll_lock[spare] !== 1'b1 && $realtime < deadline) @(posedge ref_clk);
  check(pll_lock[spare] === 1'b1, "spare PLL never locked");
  ck_pll_stop(spare, 1'b0);
  ck_wait_irq(40us, "slice-report timeout");
  ck_wait_rail(RAIL_COMPUTE, "after the abort", stat, 400000);
  robust_steps::check_rail(RAIL_COMPUTE, "COMPUTE move timed out");
  robust_steps::check_irq_status("COMPUTE move timed out");
  ck_check_compute(1, "COMPUTE back on the old PLL after the abort");
  ck_pll_resume(spare);
endtask

// METER WINDOW
task automatic test_rob_meter_window_too_long();
  real mhz;
  int  longest;
  int  window;
  set_watchdog(1_000_000);
  ck_boot();
  model.reset_cold();
  void'(model.boot('0));
  robust_steps::boot_model();
  for (int m = 0; m < NUM_METERS; m += 4) begin
    longest = shp_ref_clock::meter_window_max(m);
    robust_steps::rb_window_write(m, longest);
    robust_steps::rb_window_write(m, longest + 1);
    robust_steps::rb_window_write(m, 32'hFFFF);
    robust_steps::check_reg(ck_meter_addr(m, 0), longest, 32'hFFFF, "longest window kept");
  end
  robust_steps::rb_window_write(5, shp_ref_clock::meter_window_max(5));
  robust_steps::rb_window_write(5, shp_ref_clock::meter_window_max(5) + 1);
  robust_steps::rb_window_write(12, shp_ref_clock::meter_window_max(12) + 1);

  // MGMT_CPU runs on the RO, so its meter takes its own limits
  mhz     = rb_model.clock_mhz(C_MGMT_CPU, shp_ref_clock::src_mhz(SRC_RO, ck_env));
  longest = shp_ref_clock::meter_window_max(12);
  robust_steps::rb_window_write(12, longest);
  robust_steps::rb_limit_write(12, ck_limits(mhz, longest));
  robust_steps::clear_flags(IRQ_CLK_FAIL);
  reg_write(REG_CLK_FAIL, 32'h3FFF);
  robust_steps::rb_enable_meters(32'h1000);

  // Settings of an enabled meter are refused
  robust_steps::rb_window_write(12, 32'd1000);
  robust_steps::rb_limit_write(12, 32'hFFFF_0000);

  // The second window has ended and been judged 50 reference cycles after its end at the latest
  #((2 * longest + 3 + 50) * 10ns);
  robust_steps::rb_check_count(12, mhz, "MGMT_CPU over the longest window");
  check(rb_model.meter_verdict(12, mhz) == shp_ref_clock::METER_GOOD, "model: MGMT_CPU out of its limits");
  robust_steps::check_reg(REG_CLK_FAIL, 32'(rb_model.clk_fail), 32'h3FFF, "MGMT_CPU in range");
  robust_steps::rb_enable_meters(32'h0);

  // A legal window ten times longer than its limits expect is out of range. Ten times the
  // window floor is enough for that, and it fails within a few microseconds.
  window = 10 * shp_ref_clock::METER_WINDOW_FLOOR;
  robust_steps::rb_window_write(12, window);
  robust_steps::rb_limit_write(12, ck_limits(mhz, window / 10));
  robust_steps::rb_enable_meters(32'h1000);
  check(rb_model.meter_verdict(12, mhz) == shp_ref_clock::METER_OUT, "model: MGMT_CPU in range");
  ck_wait_irq((2 + shp_ref_clock::meter_windows_to_fail(shp_ref_clock::METER_OUT) + 1) * window * 10ns,
              "meter window ten times longer than its limits");
  rb_model.meter_failed(12);
  robust_steps::check_reg(REG_CLK_FAIL, 32'(rb_model.clk_fail), 32'h3FFF, "MGMT_CPU out of range");
  robust_steps::check_reg(REG_MON_COUNT0 + 16 * 12, 32'h1_0000, 32'h3_0000, "MGMT_CPU out of range");
  robust_steps::check_slice(C_MGMT_CPU, "MGMT_CPU failed over");
  robust_steps::rb_enable_meters(32'h0);
endtask

// A clock faster than any legal one saturates the count, which is out of range even under a
// HI limit of 0xFFFF. An RO trimmed to 2.4 GHz, far above its range, runs every slice at
// 600 MHz at the smallest legal boot divider of 4. The window is the shortest that this clock
// saturates with 5% to spare, since the run lasts about four windows.
task automatic test_rob_meter_saturated();
  real mhz;
  int  window;
  set_watchdog(2_000_000);
  ck_boot(4, shp_ref_clock::ro_trim_for(ck_untrimmed_ps, 2400.0));
  robust_steps::boot_model();
  mhz    = rb_model.clock_mhz(C_MGMT_CPU, shp_ref_clock::src_mhz(SRC_RO, ck_env));
  window = int'($ceil(1.05 * real'(shp_ref_clock::METER_SATURATED) * 100.0 / mhz));
  check(window <= shp_ref_clock::meter_window_max(12),
        $sformatf("a window of %0d to saturate MGMT_CPU at %0.1f MHz is not legal", window, mhz));
  info($sformatf("MGMT_CPU at %0.1f MHz over %0d reference cycles", mhz, window));
  robust_steps::rb_window_write(12, window);
  robust_steps::rb_limit_write(12, 32'hFFFF_0000);
  robust_steps::clear_flags(IRQ_CLK_FAIL);
  reg_write(REG_CLK_FAIL, 32'h3FFF);
  robust_steps::rb_enable_meters(32'h1000);
  check(rb_model.meter_verdict(12, mhz) == shp_ref_clock::METER_OUT, "model: saturated count in range");
  #(1.5 * window * 10ns);
  robust_steps::rb_check_count(12, mhz, "MGMT_CPU faster than the window allows");
  ck_wait_irq(3 * window * 10ns, "saturated count");
  rb_model.meter_failed(12);
  robust_steps::check_reg(REG_CLK_FAIL, 32'(rb_model.clk_fail), 32'h3FFF, "saturated count");
  robust_steps::check_slice(C_MGMT_CPU, "MGMT_CPU failed over from a saturated count");
  robust_steps::rb_enable_meters(32'h0);
  reg_write(REG_CLK_FAIL, 32'h1000);
  rb_model.clk_fail_clear(32'h1000);
  robust_steps::check_slice(C_MGMT_CPU, "MGMT_CPU back after the clear");
endtask

// PLL2 stops under its meter: lost in one window, every slice on PLL2 fails over to the RO
// with FAILOVER_DIV until the clear, then returns. The reset table's limits are for the reset
// window of 2000 reference cycles.
task automatic test_rob_meter_lost_failover();
  localparam int Window = 2000;
  logic [31:0] word;
  set_watchdog(2_000_000);
  ck_boot();
  robust_steps::boot_model();
  ck_pulse_limit_for(ck_env.pll[2]);
  robust_steps::clk_cfg(C_L2, SRC_PLL2, 1, "L2 onto PLL2");
  robust_steps::clk_cfg(C_NOC, SRC_PLL2, 2, "NOC onto PLL2");
  reg_write(REG_FAILOVER_DIV, 32'd3);
  void'(rb_model.failover_div_write(32'd3));
  robust_steps::clear_flags(IRQ_CLK_FAIL);
  reg_write(REG_CLK_FAIL, 32'h3FFF);
  robust_steps::rb_enable_meters(32'h8);
  // Two judged windows, the fewest in which an out-of-range count can fail
  #((2 * Window + 100) * 10ns);
  check(irq === 1'b0, "CLK_FAIL raised while PLL2 runs");
  robust_steps::check_reg(REG_CLK_FAIL, 32'(rb_model.clk_fail), 32'h3FFF, "PLL2 running");

  ck_pll_stop(2, 1'b0);
  check(rb_model.meter_verdict(3, 0.0) == shp_ref_clock::METER_LOST, "model: a stopped PLL is not lost");
  ck_wait_irq((2 + shp_ref_clock::meter_windows_to_fail(shp_ref_clock::METER_LOST)) * Window * 10ns + 1us,
              "PLL2 lost");
  rb_model.meter_failed(3);
  wait_sys(100);
  robust_steps::check_reg(REG_CLK_FAIL, 32'(rb_model.clk_fail), 32'h3FFF, "PLL2 lost");
  reg_read(REG_MON_COUNT0 + 16 * 3, word);
  check(word[17:16] == 2'b11 && word[15:0] == 0,
        $sformatf("MON_COUNT[3] 'h%08h, expected FAIL and LOST with a count of 0", word));
  robust_steps::check_irq_status("PLL2 lost");
  robust_steps::check_slice(C_L2, "L2 failed over");
  robust_steps::check_slice(C_NOC, "NOC failed over");

  // Held while the PLL runs again, over two windows of which the second is whole and judged
  // good, then released by the clear
  ck_pll_resume(2);
  #((2 * Window + 100) * 10ns);
  robust_steps::check_slice(C_L2, "L2 still failed over after the resume");
  robust_steps::rb_enable_meters(32'h0);
  reg_write(REG_CLK_FAIL, 32'h8);
  rb_model.clk_fail_clear(32'h8);
  robust_steps::check_reg(REG_CLK_FAIL, 32'(rb_model.clk_fail), 32'h3FFF, "after the clear");
  robust_steps::check_slice(C_L2, "L2 back on PLL2");
  robust_steps::check_slice(C_NOC, "NOC back on PLL2");
endtask

// PD_ERR SOURCE OF DOMAIN CONTROLLER EVENTS
// A switch timeout in the boot's power-up reports SRC boot; a deny of a firmware request then
// reports SRC firmware with its domain
task automatic test_rob_pd_err_src();
  logic [31:0] data;
  set_watchdog(1_000_000);
  sw_main_no_ack[D_PERIPH] = 1'b1;
  model.reset_cold();
  power_on_reset();
  wait_boot_done();
  void'(model.boot('0));
  rb_model = new();
  rb_model.fault_stage[D_PERIPH] = 2;
  void'(rb_model.boot('0));
  reg_write(REG_SW_TIMEOUT, 32'd5);
  wait_pd_state(D_PERIPH, PD_FAULT);
  robust_steps::check_pd_err("boot switch timeout of PERIPH");
  reg_write(REG_PD_ERR, PD_ERR_FLAGS);
  rb_model.clear_pd_err(PD_ERR_FLAGS);

  reg_write(REG_DENY_BACKOFF, 32'd200);
  qdev_mode[3] = QDEV_DENY;
  void'(rb_model.pd_request(1'b1, dom_vec_t'(1) << 3));
  pd_set(dom_vec_t'(1) << 3);
  while (!(qdev_denies[3] >= 1)) @(posedge sys_clk);
  wait_sys(20);
  rb_model.denied(3);
  robust_steps::check_pd_err("deny of a firmware request by CL3");
  qdev_mode[3] = QDEV_ACCEPT;
  wait_pd_state(3, PD_OFF);
  model.power_down_done(3);
  sw_main_no_ack[D_PERIPH] = 1'b0;
endtask

// A cluster powered up alone: its core reset leaves more than RST_STAGE_CYCLES after the fabric
task automatic test_rob_cluster_core_after_fabric();
  realtime fabric_time;
  realtime core_time;
  realtime period;
  set_watchdog(1_000_000);
  ck_boot();
  model.reset_cold();
  void'(model.boot('0));
  pd_set(dom_vec_t'(1) << 3);
  wait_pd_state(3, PD_OFF);
  model.power_down_done(3);
  fork
    begin
      @(posedge rst_n[R_CL0_FABRIC + 3]);
      fabric_time = $realtime;
    end
    begin
      @(posedge rst_n[R_CL0_CORE + 3]);
      core_time = $realtime;
    end
    pd_clr(dom_vec_t'(1) << 3);
  join
  wait_pd_state(3, PD_NORMAL);
  period = 1000.0 / ck_expect(C_SYS, SRC_RO, 1) * 1ns;
  info($sformatf("CL3 fabric reset released at %0t, core reset at %0t", fabric_time, core_time));
  check(core_time - fabric_time >= RST_STAGE_CYCLES_RESET * period * 0.99,
        $sformatf("CL3 core reset released %0t after the fabric, less than %0d sys_clk cycles",
                  core_time - fabric_time, RST_STAGE_CYCLES_RESET));
endtask

// PLL LOCK TIMEOUT
task automatic test_rob_lock_timeout(int r);
  ck_opp_stat_t stat;
  string        what;
  set_watchdog(2_000_000);
  robust_steps::rb_rail_setup(r);
  for (int e = 5; e < NUM_OPPS; e++) robust_steps::opp_entry(r, e, robust_steps::rb_late_entry(e));
  robust_steps::rb_rail_late_lock(r, 12, RB_LATE_NS);
  rb_model.lock_late_from[r] = 5;
  reg_write(REG_PLL_LOCK_TIMEOUT, RB_SHORT_US);

  what = $sformatf("rail %0d raise to a late entry", r);
  robust_steps::opp_request(r, 6);
  robust_steps::rb_rail_outcome(r, what);

  // The rail waits after the abort until a new request
  wait_sys(2000);
  robust_steps::check_rail(r, {what, ", still waiting"});

  what = $sformatf("rail %0d raise to a reset entry after the abort", r);
  robust_steps::clear_flags(IRQ_DVFS_DONE);
  robust_steps::opp_request(r, 3);
  robust_steps::rb_rail_outcome(r, what);
  robust_steps::rb_rail_late_lock(r, 0, 0);
endtask

// The relock back to the old setting fails too: the NOC slices stay parked on the reference
// until the next OPP_REQ write relocks the PLL
task automatic test_rob_noc_relock_back_fails();
  set_watchdog(2_000_000);
  robust_steps::rb_rail_setup(RAIL_NOC);
  robust_steps::clk_cfg(C_NOC, SRC_PLL2, 2, "NOC onto PLL2");
  robust_steps::rb_rail_late_lock(RAIL_NOC, 1, RB_LATE_NS);
  rb_model.lock_late_from[RAIL_NOC] = 0;
  reg_write(REG_PLL_LOCK_TIMEOUT, RB_SHORT_US);
  robust_steps::opp_request(RAIL_NOC, 4);
  robust_steps::rb_rail_outcome(RAIL_NOC, "NOC relock and relock back late");
  robust_steps::check_slice(C_NOC, "NOC parked on the reference");

  robust_steps::rb_rail_late_lock(RAIL_NOC, 0, 0);
  rb_model.lock_late_from[RAIL_NOC] = NUM_OPPS;
  robust_steps::clear_flags(IRQ_DVFS_DONE);
  robust_steps::opp_request(RAIL_NOC, 0);
  robust_steps::rb_rail_outcome(RAIL_NOC, "NOC relocked by a request for its own OPP");
  robust_steps::check_slice(C_NOC, "NOC back on PLL2");
endtask

// REGULATOR TIMEOUT
// A raise that times out keeps the old frequency; a lower that times out keeps the new one
task automatic test_rob_vreg_timeout();
  set_watchdog(2_000_000);
  robust_steps::rb_rail_setup(RAIL_NOC);
  reg_write(REG_VREG_TIMEOUT, RB_SHORT_US);

  robust_steps::set_settle(RAIL_NOC, RB_LATE_NS);
  rb_model.vreg_slow[RAIL_NOC] = 1'b1;
  robust_steps::opp_request(RAIL_NOC, 3);
  robust_steps::rb_rail_outcome(RAIL_NOC, "NOC raise with a late regulator");

  robust_steps::set_settle(RAIL_NOC, CK_SETTLE_NS);
  rb_model.vreg_slow[RAIL_NOC] = 1'b0;
  robust_steps::clear_flags(IRQ_DVFS_DONE);
  robust_steps::opp_request(RAIL_NOC, 5);
  robust_steps::rb_rail_outcome(RAIL_NOC, "NOC raise after the regulator recovered");

  robust_steps::set_settle(RAIL_NOC, RB_LATE_NS);
  rb_model.vreg_slow[RAIL_NOC] = 1'b1;
  robust_steps::clear_flags(IRQ_DVFS_ERR);
  robust_steps::opp_request(RAIL_NOC, 1);
  robust_steps::rb_rail_outcome(RAIL_NOC, "NOC lower with a late regulator");
  robust_steps::set_settle(RAIL_NOC, CK_SETTLE_NS);
endtask

// Q-CHANNEL TIMEOUT
// A device that does not answer within LPI_TIMEOUT raises LPI_ERR and the interrupt; the
// request stays up and the power-down completes once the device accepts
task automatic test_rob_lpi_timeout();
  realtime requested;
  realtime reported;
  realtime earliest;
  realtime latest;
  set_watchdog(2_000_000);
  ck_boot();
  model.reset_cold();
  void'(model.boot('0));
  robust_steps::boot_model();
  reg_write(REG_LPI_TIMEOUT, 32'd3);
  robust_steps::clear_flags(IRQ_LPI_ERR);
  rb_model.lpi_timeout_window(3, earliest, latest);

  qdev_mode[3] = QDEV_STALL;
  void'(rb_model.pd_request(1'b1, dom_vec_t'(1) << 3));
  rb_model.irq_unsure[IRQ_PD_DONE] = 1'b1;
  pd_set(dom_vec_t'(1) << 3);
  while (qreqn[3] !== 1'b0) @(posedge sys_clk);
  requested = $realtime;
  ck_wait_irq(latest + 2us, "Q-Channel timeout of CL3");
  reported = $realtime;
  check(reported - requested >= earliest,
        $sformatf("LPI_ERR after %0t, sooner than LPI_TIMEOUT - 1 us", reported - requested));
  rb_model.lpi_timeout(3);
  robust_steps::check_lpi("CL3 quiesce timed out");
  robust_steps::check_irq_status("CL3 quiesce timed out");

  // Still waiting: QREQn low, nothing isolated, the domain not yet off
  wait_sys(2000);
  check(qreqn[3] === 1'b0 && iso_en[3] === 1'b0, "CL3 request withdrawn or isolated after the timeout");
  robust_steps::check_lpi("CL3 still waiting");
  qdev_mode[3] = QDEV_ACCEPT;
  wait_pd_state(3, PD_OFF);
  model.power_down_done(3);
  rb_model.irq_unsure = '0;
  robust_steps::check_irq_status("CL3 off after a late accept");
  robust_steps::check_lpi("CL3 off after a late accept");
  robust_steps::check_pd_err("CL3 off after a late accept");
endtask

// A warm reset forces a quiesce that times out, and logs it as forced
task automatic test_rob_lpi_forced_warm();
  realtime deadline;
  set_watchdog(2_000_000);
  ck_boot();
  model.reset_cold();
  void'(model.boot('0));
  robust_steps::boot_model();
  reg_write(REG_LPI_TIMEOUT, 32'd3);
  robust_steps::clear_flags(IRQ_LPI_ERR);
  qdev_mode[D_L2]         = QDEV_STALL;
  qdev_allow_forced[D_L2] = 1'b1;
  u_apb.write(REG_RST_REQ, 32'(RST_REQ_WARM), rb_traffic_err);
  check(!rb_traffic_err, "RST_REQ warm refused");
  deadline = $realtime + 100us;
  while (rst_n[R_MGMT] === 1'b1 && $realtime < deadline) @(posedge sys_clk);
  check(rst_n[R_MGMT] === 1'b0, "warm reset never asserted with L2 stalled");
  while (rst_n[R_MGMT] !== 1'b1 && $realtime < deadline) @(posedge sys_clk);
  check(rst_n[R_MGMT] === 1'b1, "MGMT not released after the forced quiesce");
  qdev_mode[D_L2] = QDEV_ACCEPT;
  rb_model.lpi_timeout(D_L2);
  rb_model.lpi_force(D_L2);
  robust_steps::check_lpi("warm reset forced L2");
  robust_steps::check_reg(REG_RST_CAUSE, 32'(CAUSE_SW), 32'h7, "warm reset forced L2");
  wait_targets(DOM_ALL, rb_model.power.target);
  qdev_allow_forced[D_L2] = 1'b0;
endtask

// A hot shutdown forces a stalled quiesce and a device that denies for ever, both after
// LPI_TIMEOUT; the denies are reported with the hot-shutdown source
task automatic test_rob_lpi_forced_hot();
  logic [31:0] data;
  set_watchdog(3_000_000);
  md_steps::setup();
  robust_steps::boot_model();
  reg_write(REG_LPI_TIMEOUT, 32'd3);
  robust_steps::clear_flags(IRQ_LPI_ERR);
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b1;
  qdev_mode[D_L2]         = QDEV_STALL;
  qdev_mode[D_DMA]        = QDEV_DENY;
  qdev_deny_budget[D_DMA] = -1;
  md_crit();
  begin
    logic [31:0] word;
    md_steps::wait_hot_parked(word);
    check(word[9] && word[1:0] == MODE_OFF && pll_en === '0,
          $sformatf("hot shutdown past a stalled and a denying Q-Channel: SYS_STAT 'h%08h", word));
  end
  void'(rb_model.hot_shutdown());
  rb_model.lpi_timeout(D_L2);
  rb_model.lpi_force(D_L2);
  rb_model.lpi_timeout(D_DMA);
  rb_model.lpi_force(D_DMA);
  rb_model.denied(D_DMA);
  robust_steps::check_lpi("hot shutdown forced L2 and DMA");
  robust_steps::check_pd_err("hot shutdown forced L2 and DMA");
  reg_read(REG_PD_ERR, data);
  check(data[9:8] == 2'(REQ_HOT), $sformatf("PD_ERR SRC %0d after the forced deny, expected hot shutdown", data[9:8]));
  qdev_mode[D_L2]  = QDEV_ACCEPT;
  qdev_mode[D_DMA] = QDEV_ACCEPT;

  // The mode model takes over for the cool-down and the cold boot
  md_model.hot_shutdown('0);
  md_steps::clear();
  md_hot_exit("hot shutdown past a stalled and a denying Q-Channel", 1'b0);
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b0;
endtask

// DENY BACKOFF
// A denied quiesce is retried no sooner than DENY_BACKOFF cycles after the domain is back in
// NORMAL; PD_ERR reports the deny with its domain and the firmware source
task automatic test_rob_deny_backoff();
  localparam int Backoff = 600;
  longint unsigned denied_at;
  longint unsigned retried_at;
  set_watchdog(2_000_000);
  ck_boot();
  model.reset_cold();
  void'(model.boot('0));
  robust_steps::boot_model();
  reg_write(REG_DENY_BACKOFF, Backoff);
  robust_steps::clear_flags(IRQ_PD_ERR);
  qdev_mode[5]        = QDEV_DENY;
  qdev_deny_budget[5] = 1;
  void'(rb_model.pd_request(1'b1, dom_vec_t'(1) << 5));
  pd_set(dom_vec_t'(1) << 5);
  while (qdeny[5] !== 1'b1) @(posedge sys_clk);
  denied_at = sys_cycles;
  while (qreqn[5] !== 1'b1) @(posedge sys_clk);
  while (qreqn[5] !== 1'b0 && sys_cycles - denied_at < 4 * Backoff) @(posedge sys_clk);
  retried_at = sys_cycles;
  info($sformatf("CL5 quiesce retried %0d sys_clk cycles after the deny", retried_at - denied_at));
  check(qreqn[5] === 1'b0, "CL5 quiesce not retried");
  check(retried_at - denied_at >= Backoff,
        $sformatf("CL5 quiesce retried %0d cycles after the deny, DENY_BACKOFF is %0d",
                  retried_at - denied_at, Backoff));
  rb_model.denied(5);
  robust_steps::check_pd_err("CL5 deny");
  wait_pd_state(5, PD_OFF);
  model.power_down_done(5);
  robust_steps::check_irq_status("CL5 deny and power-down");
  robust_steps::check_reg(REG_PD_DONE, 32'(rb_model.pd_done), 32'hFF_FFFF, "CL5 deny and power-down");
  qdev_mode[5] = QDEV_ACCEPT;
endtask

// DISPATCH
task automatic run_robust_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "rob_pll3_stop_sys":             fork test_rob_pll3_stop_sys(); join
    "rob_ref_stop_sys":              fork test_rob_ref_stop_sys(); join
    "rob_ro_stop_boot":              fork test_rob_ro_stop_boot(); join
    "rob_wdog_short_pulse":          fork test_rob_short_reset_request(1'b0); join
    "rob_dbg_short_pulse":           fork test_rob_short_reset_request(1'b1); join
    "rob_chain_target_off":          fork test_rob_chain_target_off(); join
    "rob_chain_stall_timeout":       fork test_rob_chain_stall_timeout(); join
    "rob_chain_wait_timeout":        fork test_rob_chain_wait_timeout(); join
    "rob_dvfs_switch_timeout":       fork test_rob_dvfs_switch_timeout(); join
    "rob_meter_window_too_long":     fork test_rob_meter_window_too_long(); join
    "rob_pd_err_src":                fork test_rob_pd_err_src(); join
    "rob_cluster_core_after_fabric": fork test_rob_cluster_core_after_fabric(); join
    "rob_meter_saturated":           fork test_rob_meter_saturated(); join
    "rob_meter_lost_failover":       fork test_rob_meter_lost_failover(); join
    "rob_compute_lock_timeout":      fork test_rob_lock_timeout(RAIL_COMPUTE); join
    "rob_noc_lock_timeout":          fork test_rob_lock_timeout(RAIL_NOC); join
    "rob_soc_lock_timeout":          fork test_rob_lock_timeout(RAIL_SOC); join
    "rob_noc_relock_back_fails":     fork test_rob_noc_relock_back_fails(); join
    "rob_vreg_timeout":              fork test_rob_vreg_timeout(); join
    "rob_lpi_timeout":               fork test_rob_lpi_timeout(); join
    "rob_lpi_forced_warm":           fork test_rob_lpi_forced_warm(); join
    "rob_lpi_forced_hot":            fork test_rob_lpi_forced_hot(); join
    "rob_deny_backoff":              fork test_rob_deny_backoff(); join
    default: known = 1'b0;
  endcase
endtask
