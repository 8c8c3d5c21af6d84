// Clock-loss, reset-pulse, release-chain and error-report cases of the PRCM top level.

localparam logic [31:0] PD_ERR_CHAIN  = 32'h10;
localparam int unsigned RB_DVFS_SWITCH_TIMEOUT_BIT = 12;

// BACKGROUND APB TRAFFIC
// Reads of ID and write-read pairs on DENY_BACKOFF, each checked, until stopped
bit          rb_traffic_run;
int unsigned rb_traffic_done;

task automatic rb_traffic();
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
task automatic rb_wait_sys_alive(realtime limit, output bit alive);
  int unsigned prior;
  realtime     deadline;
  prior    = ck_rises[C_SYS];
  deadline = $realtime + limit;
  while ($realtime < deadline && ck_rises[C_SYS] < prior + 4) #(5ns);
  alive = ck_rises[C_SYS] >= prior + 4;
endtask

// Stop a source under sys_clk: sys_clk must resume within the bound, the traffic that was in
// flight must complete and the next transfers must complete too
task automatic rb_sys_source_loss(string what, realtime bound, bit traffic);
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
task automatic rb_arm_sys_gap();
  ck_max_gap[C_SYS] = 0;
  ck_gap_en[C_SYS]  = 1'b1;
endtask

// SYS SOURCE LOSS
// Bounds of the clock generator section, from the source stop to the first SYS edge on the
// live source, with T_ro the period of the pre-divided RO
function automatic realtime rb_ro_period();
  return 1000.0 / shp_ref_clock::src_mhz(SRC_RO, ck_env) * 1ns;
endfunction

task automatic test_rob_pll3_stop_sys();
  localparam int Window = 2000;
  logic [31:0] word;
  realtime     bound;
  set_watchdog(2_000_000);
  tg_boot_450();
  ck_irq_only(IRQ_CLK_FAIL);
  reg_write(REG_CLK_FAIL, 32'h3FFF);
  ck_meter_setup(5, Window, 32'hFFFF_0000);
  reg_write(REG_CLKMON_EN, 32'h30);
  #(3 * Window * 10ns);
  check(irq === 1'b0, "CLK_FAIL raised while PLL3 runs");

  bound           = 112 * 10ns + 4 * rb_ro_period();
  rb_traffic_run  = 1'b1;
  rb_traffic_done = 0;
  fork
    rb_traffic();
  join_none
  wait_sys(37);
  rb_arm_sys_gap();
  ck_pll_stop(3, 1'b0);
  ck_env.src_failed[SRC_PLL3] = 1'b1;
  rb_sys_source_loss("pll3_stop", bound, 1'b1);
  ck_wait_irq(3 * Window * 10ns, "PLL3 lost under SYS");
  reg_read(REG_CLK_FAIL, word);
  check(word[4], $sformatf("CLK_FAIL 'h%08h without the PLL3 meter bit", word));
  reg_read_check(REG_IRQ_STATUS, 32'(1) << IRQ_CLK_FAIL, 32'(1) << IRQ_CLK_FAIL);
  ck_check_mhz(C_SYS, ck_expect(C_SYS, SRC_PLL3, 1), "SYS on the failover source", 400ns);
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
  ck_switch(C_SYS, SRC_REF, 1, "SYS parked on REF");
  ck_irq_only(IRQ_CLK_FAIL);
  reg_write(REG_CLK_FAIL, 32'h3FFF);

  bound = 400 * rb_ro_period();
  rb_traffic_run  = 1'b1;
  rb_traffic_done = 0;
  fork
    rb_traffic();
  join_none
  wait_sys(23);
  // stop REF in its low phase, so the force itself cuts no pulse
  @(negedge ref_clk);
  #(1ns);
  rb_arm_sys_gap();
  force ref_clk = 1'b0;
  ck_env.src_failed[SRC_REF] = 1'b1;
  rb_wait_sys_alive(bound + 20us, alive);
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
  ck_wait_irq(1100 * rb_ro_period() + 1us, "ref_stop: REF lost");
  reg_read(REG_CLK_FAIL, word);
  check(word[13], $sformatf("CLK_FAIL 'h%08h without the REF-loss bit", word));
  ck_check_mhz(C_SYS, ck_expect(C_SYS, SRC_REF, 1), "SYS failed over to the RO", 400ns);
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
  ck_irq_only(IRQ_CLK_FAIL);
  reg_write(REG_CLK_FAIL, 32'h3FFF);
  ck_meter_setup(0, Window, ck_limits(shp_ref_clock::src_mhz(SRC_RO, ck_env), Window));
  reg_write(REG_CLKMON_EN, 32'h1);
  #(3 * Window * 10ns);
  check(irq === 1'b0, "CLK_FAIL raised while the RO runs");

  bound           = 116 * 10ns;
  rb_traffic_run  = 1'b1;
  rb_traffic_done = 0;
  fork
    rb_traffic();
  join_none
  wait_sys(29);
  rb_arm_sys_gap();
  u_ro.stop(1'b0);
  ck_env.src_failed[SRC_RO] = 1'b1;
  rb_sys_source_loss("ro_stop", bound, 1'b1);
  ck_wait_irq(3 * Window * 10ns, "RO lost under SYS");
  reg_read(REG_CLK_FAIL, word);
  check(word[0], $sformatf("CLK_FAIL 'h%08h without the RO meter bit", word));
  ck_check_mhz(C_SYS, ck_expect(C_SYS, SRC_RO, 1), "SYS failed over to REF", 400ns);
  reg_read_check(REG_ID, PRCM_ID);
  u_ro.resume();
endtask

// SHORT RESET REQUESTS
// A watchdog or debug request narrower than two reference cycles, at two widths and phases
task automatic rb_short_request(bit debug, realtime width, realtime phase);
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

task automatic test_rob_short_reset_request(bit debug);
  set_watchdog(1_000_000);
  boot();
  rb_short_request(debug, 15ns, 2ns);
  rb_short_request(debug, 4ns, 3ns);
  rb_short_request(debug, 12ns, 7ns);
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
  reg_read(REG_PD_ERR, data);
  check((data & PD_ERR_CHAIN) == 0, $sformatf("PD_ERR 'h%08h reports a chain error", data));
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
  reg_write(REG_LPI_TIMEOUT, 32'd5);
  reg_write(REG_PD_ERR, 32'hFF);
  ck_irq_only(IRQ_PD_ERR);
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
  reg_read(REG_PD_ERR, data);
  check((data & PD_ERR_CHAIN) != 0 && data[20:16] == 5'(D_L2),
        $sformatf("PD_ERR 'h%08h, expected CHAIN with DOMAIN L2", data));
  check(irq === 1'b1, "no power error interrupt for the chain timeout");
  reg_read_check(REG_LPI_FORCED, 32'(1) << D_L2, 32'(1) << D_L2);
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
  reg_write(REG_PD_ERR, 32'hFF);
  ck_irq_only(IRQ_PD_ERR);
  ck_pll_stop(2, 1'b0);
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b1;

  md_wake(MD_WAKE_PIN, '0);
  deadline = $realtime + 400us;
  while (rst_n[R_MGMT] !== 1'b1 && $realtime < deadline) @(posedge sys_clk);
  check(rst_n[R_MGMT] === 1'b1, "OFF exit: MGMT not released, the chain stalled on L2");
  wait_sys(20);
  reg_read(REG_PD_ERR, data);
  check((data & PD_ERR_CHAIN) != 0 && data[20:16] == 5'(D_L2),
        $sformatf("PD_ERR 'h%08h, expected CHAIN with DOMAIN L2", data));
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
  reg_write(REG_DVFS_ERR, 32'hFFFF_FFFF);
  ck_irq_only(IRQ_DVFS_ERR);

  ck_opp_request(RAIL_COMPUTE, 5);
  deadline = $realtime + 50us;
  while (pll_lock[spare] !== 1'b1 && $realtime < deadline) @(posedge ref_clk);
  check(pll_lock[spare] === 1'b1, "spare PLL never locked");
  ck_pll_stop(spare, 1'b0);
  ck_wait_irq(40us, "slice-report timeout");
  reg_read(REG_DVFS_ERR, word);
  check(word[RB_DVFS_SWITCH_TIMEOUT_BIT], $sformatf("DVFS_ERR 'h%08h without SWITCH_TIMEOUT of COMPUTE", word));
  ck_wait_rail(RAIL_COMPUTE, "after the abort", stat, 400000);
  check(stat.cur == 2 && stat.active_pll == ck_env.compute_pll_sel,
        $sformatf("after the abort COMPUTE at OPP %0d on PLL%0d, expected OPP 2 on PLL%0d",
                  stat.cur, stat.active_pll, ck_env.compute_pll_sel));
  check(g_vreg[0].u_vreg.applied_code == ck_table[RAIL_COMPUTE][2].vcode,
        $sformatf("regulator at code %0d after the abort, expected the OPP 2 code %0d",
                  g_vreg[0].u_vreg.applied_code, ck_table[RAIL_COMPUTE][2].vcode));
  ck_check_compute(1, "COMPUTE back on the old PLL after the abort");
  ck_pll_resume(spare);
endtask

// METER WINDOW
// Windows that could saturate the 16-bit count with a legal clock are refused at the
// register; the longest accepted window still measures a 250 MHz SYS without saturating
task automatic test_rob_meter_window_too_long();
  logic [31:0] word;
  real         expected;
  set_watchdog(1_000_000);
  ck_boot();
  model.reset_cold();
  void'(model.boot('0));
  reg_write(ck_meter_addr(0, 0), 32'd4368);
  reg_write_err(ck_meter_addr(0, 0), 32'd4369);
  reg_read_check(ck_meter_addr(0, 0), 32'd4368);
  reg_write(ck_meter_addr(5, 0), 32'd14562);
  reg_write_err(ck_meter_addr(5, 0), 32'd14563);
  reg_write_err(ck_meter_addr(5, 0), 32'hFFFF);
  reg_read_check(ck_meter_addr(5, 0), 32'd14562);
  reg_write_err(ck_meter_addr(12, 0), 32'd14563);

  // MGMT_CPU runs on the RO, so its meter takes its own limits
  expected = ck_expect(C_MGMT_CPU, SRC_RO, 1) * 14562.0 / 100.0;
  ck_meter_setup(12, 14562, {16'(int'(expected * 1.02)), 16'(int'(expected * 0.98))});
  ck_irq_only(IRQ_CLK_FAIL);
  reg_write(REG_CLK_FAIL, 32'h3FFF);
  reg_write(REG_CLKMON_EN, 32'h1000);
  #(2.5 * 14562 * 10ns);
  reg_read(REG_MON_COUNT0 + 16 * 12, word);
  check(word[15:0] != 16'hFFFF && shp_ref_clock::close(real'(word[15:0]), expected, 0.01),
        $sformatf("MGMT_CPU meter over the longest window reads %0d, expected about %0.0f", word[15:0],
                  expected));
  reg_read_check(REG_CLK_FAIL, 32'h0, 32'h3FFF);
  reg_write(REG_CLKMON_EN, 32'h0);

  // A legal window ten times longer than its limits expect is out of range
  reg_write(ck_meter_addr(12, 0), 32'd1456);
  reg_write(ck_meter_addr(12, 4), {16'(int'(expected / 100.0 * 1.02)), 16'(int'(expected / 100.0 * 0.98))});
  reg_write(REG_CLKMON_EN, 32'h1000);
  ck_wait_irq(4 * 1456 * 10ns, "meter window ten times longer than its limits");
  reg_read_check(REG_CLK_FAIL, 32'h1000, 32'h3FFF);
  reg_write(REG_CLKMON_EN, 32'h0);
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
  reg_write(REG_SW_TIMEOUT, 32'd5);
  wait_pd_state(D_PERIPH, PD_FAULT);
  reg_read(REG_PD_ERR, data);
  check((data & PD_ERR_TIMEOUT) != 0 && data[9:8] == 2'(REQ_BOOT) && data[20:16] == 5'(D_PERIPH),
        $sformatf("PD_ERR 'h%08h after the boot switch timeout, expected TIMEOUT SRC boot DOMAIN PERIPH", data));
  reg_write(REG_PD_ERR, PD_ERR_FLAGS);

  reg_write(REG_DENY_BACKOFF, 32'd200);
  qdev_mode[3] = QDEV_DENY;
  pd_set(dom_vec_t'(1) << 3);
  while (!(qdev_denies[3] >= 1)) @(posedge sys_clk);
  wait_sys(20);
  reg_read(REG_PD_ERR, data);
  check((data & PD_ERR_DENY) != 0 && data[9:8] == 2'(REQ_FW) && data[20:16] == 5'd3,
        $sformatf("PD_ERR 'h%08h after a deny of a firmware request, expected DENY SRC firmware DOMAIN CL3", data));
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
    default: known = 1'b0;
  endcase
endtask
