// Rule, error, reset and register tests of adaptive voltage scaling at the PRCM top level.

localparam int unsigned AVR_PERIOD_US   = 1;
localparam int unsigned AVR_HIGH_CODE   = 60;   // above HI, a down decision
localparam int unsigned AVR_MID_CODE    = 24;   // between LO and HI, hold
localparam int unsigned AVR_LOW_CODE    = 12;   // below LO and above CRIT, an up decision
localparam int unsigned AVR_NOMINAL     = 30;   // VCODE of OPP 0 in the reset table
localparam logic [31:0] AVR_WIN_WORD    = 32'h0020_1008;  // CRIT 8, LO 16, HI 32

shp_ref_system::shp_system_model avr_model = new();

// PIN HISTORY
// Settled regulator codes of COMPUTE and NOC with their times, and the monitor request rises
typedef struct {
  realtime     at;
  int unsigned code;
} avr_settle_t;

avr_settle_t avr_settles[NUM_AVS_RAILS][$];
int unsigned avr_vreg_requests[NUM_AVS_RAILS] = '{default: 0};
int unsigned avr_req_rises[NUM_CPMS] = '{default: 0};
realtime     avr_last_rise[NUM_AVS_RAILS] = '{default: -1.0};

for (genvar r = 0; r < NUM_AVS_RAILS; r++) begin : g_avr_vreg
  always @(posedge vreg_ack[r]) begin
    if (vreg_req[r] === 1'b1) avr_settles[r].push_back('{$realtime, vreg_code[r]});
  end
  always @(posedge vreg_req[r]) avr_vreg_requests[r]++;
end

for (genvar m = 0; m < NUM_CPMS; m++) begin : g_avr_cpm
  always @(posedge cpm_req[m]) begin
    if (models_armed) begin
      avr_req_rises[m]++;
      avr_last_rise[cpm_rail(m)] = $realtime;
    end
  end
end

// Resets the scoreboard cannot see at its pins
always @(negedge por_n) u_ref_avs.power_on();
always @(posedge brownout) u_ref_avs.power_on();
always @(posedge wdog_req) if (u_ref_avs.wdog_cold()) u_ref_avs.cold_reset();
always @(posedge dbg_req) if (u_ref_avs.dbg_cold()) u_ref_avs.cold_reset();

class avs_rules_steps;

  // SETUP
  static task boot();
    u_ref_avs.cold_reset();
    avr_model.reset_cold();
    power_steps::boot();
    u_ref_avs.strict_mode(1'b1);
    avs_check_enable(1'b0);
    for (int r = 0; r < NUM_AVS_RAILS; r++) avr_settles[r].delete();
    foreach (avr_req_rises[m]) avr_req_rises[m] = 0;
  endtask

  static task write_avs(logic [APB_ADDR_W-1:0] addr, logic [31:0] word);
    if (avr_model.avs_write(addr, word)) tb_steps::reg_write(addr, word);
    else tb_steps::reg_write_err(addr, word);
  endtask

  static function logic [31:0] ctrl_word(bit enable, int unsigned period, int unsigned down_count,
                                         int unsigned step);
    return (32'(step) << 24) | (32'(down_count) << 16) | (32'(period) << 8) | 32'(enable);
  endfunction

  // One rail with a 1 us period, DOWN_COUNT 1, STEP_UP 2 and the given limits
  static task configure(int r, int unsigned max_down, int unsigned max_up = 8);
    write_avs(REG_AVS_WIN0 + APB_ADDR_W'(4 * r), AVR_WIN_WORD);
    write_avs(REG_AVS_LIMIT0 + APB_ADDR_W'(4 * r), (32'(max_up) << 8) | 32'(max_down));
    write_avs(REG_AVS_CTRL0 + APB_ADDR_W'(4 * r), ctrl_word(1'b1, AVR_PERIOD_US, 1, 2));
  endtask

  static task rail_codes(int r, int unsigned code);
    for (int m = 0; m < NUM_CPMS; m++) if (cpm_rail(m) == rail_e'(r)) cpm_set_code(m, code);
  endtask

  // STATUS
  static task read_stat(int r, output logic [31:0] word);
    tb_steps::reg_read(REG_AVS_STAT0 + APB_ADDR_W'(4 * r), word);
  endtask

  static function int trim_of(logic [31:0] word);
    return int'($signed(word[5:0]));
  endfunction

  static task wait_trim(int r, int wanted, string what, realtime limit = 40us);
    logic [31:0] word;
    realtime     deadline;
    deadline = $realtime + limit;
    do begin
      read_stat(r, word);
      if (trim_of(word) == wanted && !word[28]) break;
      tb_steps::wait_sys(60);
    end while ($realtime < deadline);
    check(trim_of(word) == wanted, $sformatf("%s: AVS_STAT[%0d] trim %0d, expected %0d", what, r,
                                             trim_of(word), wanted));
  endtask

  // AVS_ERR against the scoreboard: every bit it requires is set, no bit it rules out is
  static task check_err(string what);
    logic [31:0] word;
    tb_steps::reg_read(REG_AVS_ERR, word);
    check((word & u_ref_avs.err_expected()) == u_ref_avs.err_expected(),
          $sformatf("%s: AVS_ERR 'h%02h lacks 'h%02h", what, word, u_ref_avs.err_expected()));
    check((word & ~u_ref_avs.err_possible()) == 0,
          $sformatf("%s: AVS_ERR 'h%02h has bits outside 'h%02h", what, word, u_ref_avs.err_possible()));
  endtask

  static task check_err_exact(logic [31:0] expected, string what);
    tb_steps::reg_read_check(REG_AVS_ERR, expected);
  endtask

  // The scoreboard must have compared trimmed steps on the rail
  static function void check_scored(int r, string what);
    check(u_ref_avs.checked_steps(r) > 0, $sformatf("%s: the scoreboard checked no step on rail %0d", what, r));
    check(u_ref_avs.sample_count(r) > 0, $sformatf("%s: the scoreboard saw no sample on rail %0d", what, r));
  endfunction

  // Last settled code of a rail at or before a time, or -1
  static function int settled_before(int r, realtime at);
    int code;
    code = -1;
    foreach (avr_settles[r][i]) if (avr_settles[r][i].at <= at) code = avr_settles[r][i].code;
    return code;
  endfunction

  // First settle with a code of at least the floor after a time, or -1
  static function realtime settle_at_least(int r, realtime after, int unsigned floor);
    foreach (avr_settles[r][i]) begin
      if (avr_settles[r][i].at > after && avr_settles[r][i].code >= floor) return avr_settles[r][i].at;
    end
    return -1.0;
  endfunction

  // No monitor of the rail is requested for a while
  static task check_quiet(int r, realtime window, string what);
    int unsigned earlier[NUM_CPMS];
    earlier = avr_req_rises;
    #(window);
    for (int m = 0; m < NUM_CPMS; m++) begin
      if (cpm_rail(m) == rail_e'(r)) begin
        check(avr_req_rises[m] == earlier[m],
              $sformatf("%s: monitor %0d requested %0d times while the loop should rest", what, m,
                        avr_req_rises[m] - earlier[m]));
      end
    end
  endtask

  static task wait_request(int r, string what, realtime limit = 10us);
    realtime since;
    since = $realtime;
    while (avr_last_rise[r] < since && $realtime < since + limit) tb_steps::wait_sys(20);
    check(avr_last_rise[r] >= since, $sformatf("%s: no monitor of rail %0d requested within %0t", what, r, limit));
  endtask

  // Power one domain down, with the power model told
  static task domain_off(int d);
    power_steps::pd_set(dom_vec_t'(1) << d);
    power_steps::wait_pd_state(d, PD_OFF);
    model.power_down_done(d);
  endtask

  // Power-up of a domain on a trimmed rail: the clearing step settles before the reset release
  static task powerup_on_trimmed(int d, int r, string what);
    realtime start;
    realtime cleared;
    realtime released;
    u_ref_avs.hold_start(r);
    start = $realtime;
    clear_log(d);
    power_steps::pd_clr(dom_vec_t'(1) << d);
    power_steps::wait_pd_state(d, PD_NORMAL);
    model.power_up_done(d);
    released = event_time(d, EV_RST_OFF);
    cleared  = settle_at_least(r, start, AVR_NOMINAL);
    check(released > 0, $sformatf("%s: %s reset never released", what, dom_name(d)));
    check(cleared > 0 && cleared < released,
          $sformatf("%s: clearing step settled at %0t, %s reset released at %0t", what, cleared,
                    dom_name(d), released));
    check(settled_before(r, released) >= int'(AVR_NOMINAL),
          $sformatf("%s: code 'h%02h settled at the reset release, below nominal", what,
                    settled_before(r, released)));
    check(dom_rst_released[d], $sformatf("%s: %s held in reset", what, dom_name(d)));
    #(3us);
    u_ref_avs.hold_end(r);
  endtask

  // POWER REQUESTS AGAINST THE SYSTEM MODEL
  static task pd_request(bit power_off, dom_vec_t mask);
    verdict_e verdict;
    verdict = avr_model.pd_request(power_off, mask);
    check(verdict == VERDICT_ACCEPT, $sformatf("model refuses the request of 'h%06h", mask));
    tb_steps::reg_write(power_off ? REG_PD_REQ_SET : REG_PD_REQ_CLR, 32'(mask));
    tb_steps::reg_read_check(REG_PD_TARGET, 32'(avr_model.power.target), 32'hFF_FFFF);
  endtask

  static task check_pd_regs(dom_vec_t domains, string what);
    logic [31:0] word;
    tb_steps::reg_read_check(REG_PD_FAULT, 32'(avr_model.faulted), 32'hFF_FFFF);
    tb_steps::reg_read_check(REG_PD_DONE, 32'(avr_model.pd_done), 32'(domains));
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (domains[d]) begin
        tb_steps::reg_read_check(power_steps::pd_stat_addr(d),
                                 {23'd0, avr_model.power.target[d], 4'd0, 4'(avr_model.final_state(d))},
                                 32'h10F);
      end
    end
    tb_steps::reg_read(REG_PD_ERR, word);
    check((word & shp_ref_system::PD_ERR_FLAG_MASK) == avr_model.pd_err,
          $sformatf("%s: PD_ERR flags 'h%02h, model 'h%02h", what,
                    word & shp_ref_system::PD_ERR_FLAG_MASK, avr_model.pd_err));
    check(avr_model.pd_err_fields_fit(word),
          $sformatf("%s: PD_ERR 'h%08h, model events%s", what, word, avr_model.pd_err_expected()));
  endtask
endclass

// A1: a cluster powered up on a trimmed COMPUTE rail with a short period and DOWN_COUNT 1
task automatic test_avr_cluster_powerup();
  tb_steps::set_watchdog(200_000);
  avs_rules_steps::boot();
  avs_rules_steps::domain_off(3);
  avs_rules_steps::rail_codes(RAIL_COMPUTE, AVR_HIGH_CODE);
  avs_rules_steps::configure(RAIL_COMPUTE, 4);
  avs_rules_steps::wait_trim(RAIL_COMPUTE, -4, "COMPUTE trimmed down");
  avs_rules_steps::powerup_on_trimmed(3, RAIL_COMPUTE, "CL3 power-up");

  // the loop trims down again once CL3 has been sampled
  avs_rules_steps::wait_trim(RAIL_COMPUTE, -4, "COMPUTE trimmed down with CL3");
  avs_rules_steps::check_err_exact(32'h0, "CL3 power-up");
  avs_rules_steps::check_scored(RAIL_COMPUTE, "CL3 power-up");
endtask

// A2: L2 on a trimmed NOC rail and CL2_MEM on a trimmed COMPUTE rail, neither monitored
task automatic test_avr_unmonitored_powerup();
  tb_steps::set_watchdog(300_000);
  avs_rules_steps::boot();
  avs_rules_steps::domain_off(D_L2);
  avs_rules_steps::domain_off(2);
  avs_rules_steps::domain_off(D_CL0_MEM + 2);
  avs_rules_steps::rail_codes(RAIL_COMPUTE, AVR_HIGH_CODE);
  avs_rules_steps::rail_codes(RAIL_NOC, AVR_HIGH_CODE);
  avs_rules_steps::configure(RAIL_NOC, 5);
  avs_rules_steps::configure(RAIL_COMPUTE, 5);
  avs_rules_steps::wait_trim(RAIL_NOC, -5, "NOC trimmed down");
  avs_rules_steps::wait_trim(RAIL_COMPUTE, -5, "COMPUTE trimmed down");
  avs_rules_steps::powerup_on_trimmed(D_L2, RAIL_NOC, "L2 power-up");
  avs_rules_steps::powerup_on_trimmed(D_CL0_MEM + 2, RAIL_COMPUTE, "CL2_MEM power-up");
  avs_rules_steps::check_err_exact(32'h0, "unmonitored power-ups");
  avs_rules_steps::check_scored(RAIL_NOC, "L2 power-up");
  avs_rules_steps::check_scored(RAIL_COMPUTE, "CL2_MEM power-up");
endtask

// A2: every cluster off with the CLn_MEM domains on, so samples have no answer and clear
task automatic test_avr_no_live_clear();
  logic [31:0] word;
  tb_steps::set_watchdog(300_000);
  avs_rules_steps::boot();
  avs_rules_steps::rail_codes(RAIL_COMPUTE, AVR_HIGH_CODE);
  avs_rules_steps::configure(RAIL_COMPUTE, 3);
  avs_rules_steps::wait_trim(RAIL_COMPUTE, -3, "COMPUTE trimmed down");
  power_steps::pd_set(dom_vec_t'(8'hFF));
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    power_steps::wait_pd_state(c, PD_OFF);
    model.power_down_done(c);
  end
  avs_rules_steps::wait_trim(RAIL_COMPUTE, 0, "no live monitor");
  avs_rules_steps::read_stat(RAIL_COMPUTE, word);
  check(word[25:16] == 10'h0, $sformatf("AVS_STAT[0] LIVE 'h%03h with every cluster off", word[25:16]));
  avs_rules_steps::check_quiet(RAIL_COMPUTE, 3us, "every cluster off");
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    check(sw_main_ack[D_CL0_MEM + c] === 1'b1, $sformatf("CL%0d_MEM is off", c));
  end
  check(avs_rules_steps::settled_before(RAIL_COMPUTE, $realtime) == int'(AVR_NOMINAL),
        "COMPUTE code not back at nominal");
  avs_rules_steps::check_err_exact(32'h0, "no live monitor");
  avs_rules_steps::check_scored(RAIL_COMPUTE, "no live monitor");
endtask

// A hung monitor times out and a masked one is never requested
task automatic test_avr_cpm_timeout_mask();
  logic [31:0] word;
  tb_steps::set_watchdog(200_000);
  avs_rules_steps::boot();
  avs_rules_steps::rail_codes(RAIL_COMPUTE, AVR_MID_CODE);
  cpm_hang(2, 1'b1);
  avs_rules_steps::write_avs(REG_CPM_MASK, 32'h20);
  avs_rules_steps::write_avs(REG_CPM_TIMEOUT, 32'd2);
  avs_rules_steps::configure(RAIL_COMPUTE, 4);
  avs_rules_steps::wait_request(RAIL_COMPUTE, "timeout");
  #(6us);
  check(avr_req_rises[5] == 0, $sformatf("masked monitor 5 requested %0d times", avr_req_rises[5]));
  check(avr_req_rises[2] >= 2, $sformatf("hung monitor 2 requested %0d times", avr_req_rises[2]));
  check(avr_req_rises[0] >= 2, $sformatf("monitor 0 requested %0d times", avr_req_rises[0]));
  check(avr_req_rises[8] == 0 && avr_req_rises[9] == 0, "NOC monitors requested with NOC disabled");
  avs_rules_steps::read_stat(RAIL_COMPUTE, word);
  check(word[25:16] == 10'h0DF, $sformatf("AVS_STAT[0] LIVE 'h%03h, expected 'h0DF", word[25:16]));
  check(word[15:8] == 8'(AVR_MID_CODE), $sformatf("AVS_STAT[0] MARGIN %0d", word[15:8]));
  check(avs_rules_steps::trim_of(word) == 0, "COMPUTE trim moved on a hold");
  avr_model.avs_error(RAIL_COMPUTE, shp_ref_system::AVS_ERR_CPM_TIMEOUT);
  avs_rules_steps::check_err_exact(avr_model.avs_err, "hung monitor");
  avs_rules_steps::check_err("hung monitor");
  tb_steps::reg_read_check(REG_IRQ_STATUS, 32'(1) << IRQ_AVS, 32'(1) << IRQ_AVS);
  cpm_hang(2, 1'b0);
endtask

// A monitor whose domain powers down while it is requested is dropped without an error
task automatic test_avr_monitor_drop();
  realtime deadline;
  tb_steps::set_watchdog(200_000);
  avs_rules_steps::boot();
  avs_rules_steps::rail_codes(RAIL_COMPUTE, AVR_MID_CODE);
  cpm_hang(5, 1'b1);
  avs_rules_steps::write_avs(REG_CPM_TIMEOUT, 32'd40);
  avs_rules_steps::configure(RAIL_COMPUTE, 4);
  deadline = $realtime + 10us;
  while (cpm_req[5] !== 1'b1 && $realtime < deadline) @(posedge sys_clk);
  check(cpm_req[5] === 1'b1, "monitor 5 never requested");
  avs_rules_steps::domain_off(5);
  check(cpm_req[5] === 1'b0, "monitor 5 still requested with CL5 off");
  avs_rules_steps::wait_request(RAIL_COMPUTE, "after the drop");
  avs_rules_steps::wait_request(RAIL_COMPUTE, "after the drop");
  check(cpm_req[5] === 1'b0, "monitor 5 requested again with CL5 off");
  avs_rules_steps::check_err_exact(32'h0, "dropped monitor");
  tb_steps::reg_read_check(REG_IRQ_STATUS, 32'h0, 32'(1) << IRQ_AVS);
  check(u_ref_avs.sample_count(RAIL_COMPUTE) >= 2, "fewer than two COMPUTE samples scored");
  cpm_hang(5, 1'b0);
endtask

// A regulator timeout in a trim step stops the loop until AVS_CTRL is written
task automatic test_avr_vreg_timeout();
  logic [31:0] word;
  realtime deadline;
  tb_steps::set_watchdog(300_000);
  avs_rules_steps::boot();
  tb_steps::reg_write(REG_VREG_TIMEOUT, 32'd3);
  avs_rules_steps::rail_codes(RAIL_COMPUTE, AVR_LOW_CODE);
  g_vreg[0].u_vreg.set_no_ack(1'b1);
  avs_rules_steps::configure(RAIL_COMPUTE, 4, 2);
  deadline = $realtime + 20us;
  while (!u_ref_avs.loop_stopped(RAIL_COMPUTE) && $realtime < deadline) tb_steps::wait_sys(20);
  check(u_ref_avs.loop_stopped(RAIL_COMPUTE), "no trim step timed out");
  g_vreg[0].u_vreg.set_no_ack(1'b0);
  avs_rules_steps::check_quiet(RAIL_COMPUTE, 5us, "loop stopped");
  avr_model.avs_error(RAIL_COMPUTE, shp_ref_system::AVS_ERR_VREG_TIMEOUT);
  avs_rules_steps::check_err_exact(avr_model.avs_err, "regulator timeout");
  tb_steps::reg_read_check(REG_DVFS_ERR, 32'h0, 32'h4);
  avs_rules_steps::read_stat(RAIL_COMPUTE, word);
  check(word[29], $sformatf("AVS_STAT[0] 'h%08h without HOLD while stopped", word));
  check(avs_rules_steps::trim_of(word) == 0, "applied trim moved on a timed-out step");

  // an AVS_CTRL write restarts the loop and the step is tried again
  avs_rules_steps::write_avs(REG_AVS_CTRL0, avs_rules_steps::ctrl_word(1'b1, AVR_PERIOD_US, 1, 2));
  avs_rules_steps::wait_request(RAIL_COMPUTE, "restart");
  avs_rules_steps::wait_trim(RAIL_COMPUTE, 2, "restarted loop");
  avs_rules_steps::rail_codes(RAIL_COMPUTE, AVR_MID_CODE);
  #(3us);
  avs_rules_steps::wait_trim(RAIL_COMPUTE, 2, "restarted loop held");
  avs_rules_steps::check_scored(RAIL_COMPUTE, "regulator timeout");
  avs_rules_steps::check_err("regulator timeout");
endtask

// A failover of a COMPUTE slice clears the negative trim and holds the loop until cleared
task automatic test_avr_failover_hold();
  logic [31:0] word;
  realtime deadline;
  tb_steps::set_watchdog(300_000);
  avs_rules_steps::boot();
  avs_rules_steps::rail_codes(RAIL_COMPUTE, AVR_HIGH_CODE);
  avs_rules_steps::configure(RAIL_COMPUTE, 3);
  avs_rules_steps::wait_trim(RAIL_COMPUTE, -3, "COMPUTE trimmed down");

  // meter 6 watches CL0_CORE, and limits of 0 to 1 edge fail its first window
  tb_steps::reg_write(REG_MON_WINDOW0 + 12'(16 * 6), 32'd100);
  tb_steps::reg_write(REG_MON_LIMIT0 + 12'(16 * 6), 32'h0001_0000);
  u_ref_avs.freeze(RAIL_COMPUTE);
  tb_steps::reg_write(REG_CLKMON_EN, 32'h40);
  deadline = $realtime + 20us;
  do begin
    tb_steps::reg_read(REG_CLK_FAIL, word);
    if (word[6]) break;
    tb_steps::wait_sys(100);
  end while ($realtime < deadline);
  check(word[6], "CL0_CORE meter did not fail");
  avs_rules_steps::wait_trim(RAIL_COMPUTE, 0, "failover");
  avs_rules_steps::check_quiet(RAIL_COMPUTE, 4us, "failover held");
  avs_rules_steps::read_stat(RAIL_COMPUTE, word);
  check(word[29], $sformatf("AVS_STAT[0] 'h%08h without HOLD during the failover", word));

  // firmware clears the failover, and the loop trims down again
  tb_steps::reg_write(REG_CLKMON_EN, 32'h0);
  tb_steps::reg_write(REG_CLK_FAIL, 32'h40);
  avs_rules_steps::wait_request(RAIL_COMPUTE, "failover cleared");
  avs_rules_steps::wait_trim(RAIL_COMPUTE, -3, "after the failover");
  avs_rules_steps::check_err_exact(32'h0, "failover");
  avs_rules_steps::check_scored(RAIL_COMPUTE, "failover");
endtask

// System OFF entry and exit with a negative COMPUTE trim and a positive NOC trim
task automatic test_avr_sys_off();
  logic [31:0] word;
  realtime deadline;
  realtime entry;
  tb_steps::set_watchdog(600_000);
  avs_rules_steps::boot();
  avs_rules_steps::rail_codes(RAIL_COMPUTE, AVR_HIGH_CODE);
  avs_rules_steps::rail_codes(RAIL_NOC, AVR_LOW_CODE);
  avs_rules_steps::configure(RAIL_COMPUTE, 2);
  avs_rules_steps::configure(RAIL_NOC, 4, 2);
  avs_rules_steps::wait_trim(RAIL_COMPUTE, -2, "COMPUTE trimmed down");
  avs_rules_steps::wait_trim(RAIL_NOC, 2, "NOC trimmed up");
  avs_rules_steps::rail_codes(RAIL_NOC, AVR_MID_CODE);
  avs_rules_steps::check_err("before OFF");

  entry = $realtime;
  tb_steps::reg_write(REG_SYS_MODE, 32'(MODE_OFF));
  deadline = $realtime + 150us;
  do begin
    tb_steps::reg_read(REG_SYS_STAT, word);
    if (word[1:0] == MODE_OFF && !word[4] && !word[5]) break;
    tb_steps::wait_sys(100);
  end while ($realtime < deadline);
  check(word[1:0] == MODE_OFF && !word[4], $sformatf("SYS_STAT 'h%08h, OFF not reached", word));
  check(vreg_code[RAIL_NOC] == 8'(AVR_NOMINAL), $sformatf("NOC park code 'h%02h carries a trim", vreg_code[RAIL_NOC]));
  avs_rules_steps::check_quiet(RAIL_COMPUTE, 2us, "in OFF");

  // the wake pin ends OFF; the exit steps back to the applied trims, negative part cleared,
  // and powers every domain on, which holds both loops
  u_ref_avs.hold_start(RAIL_COMPUTE);
  u_ref_avs.hold_start(RAIL_NOC);
  wake_pin = 1'b1;
  tb_steps::wait_ref(4);
  wake_pin = 1'b0;
  deadline = $realtime + 150us;
  do begin
    tb_steps::reg_read(REG_SYS_STAT, word);
    if (word[1:0] == MODE_ACTIVE && !word[4] && !word[5]) break;
    tb_steps::wait_sys(100);
  end while ($realtime < deadline);
  check(word[1:0] == MODE_ACTIVE && !word[5], $sformatf("SYS_STAT 'h%08h, OFF not left", word));
  check(avs_rules_steps::settle_at_least(RAIL_NOC, entry, AVR_NOMINAL + 2) > 0, "NOC exit without its trim");
  avs_rules_steps::wait_request(RAIL_COMPUTE, "after OFF");
  #(3us);
  u_ref_avs.hold_end(RAIL_COMPUTE);
  u_ref_avs.hold_end(RAIL_NOC);
  avs_rules_steps::wait_trim(RAIL_COMPUTE, -2, "COMPUTE after OFF", 60us);
  avs_rules_steps::wait_trim(RAIL_NOC, 2, "NOC after OFF");
  avs_rules_steps::check_scored(RAIL_COMPUTE, "system OFF");
  avs_rules_steps::check_scored(RAIL_NOC, "system OFF");
  avs_rules_steps::check_err("system OFF");
endtask

// A hot shutdown with AVS on parks the rails untrimmed, and the cold boot after it clears AVS
task automatic test_avr_hot_shutdown();
  logic [31:0] word;
  realtime deadline;
  tb_steps::set_watchdog(800_000);
  avs_rules_steps::boot();
  avs_rules_steps::rail_codes(RAIL_NOC, AVR_LOW_CODE);
  avs_rules_steps::configure(RAIL_NOC, 4, 2);
  avs_rules_steps::wait_trim(RAIL_NOC, 2, "NOC trimmed up");
  avs_rules_steps::rail_codes(RAIL_NOC, AVR_MID_CODE);
  avs_rules_steps::check_err("before the hot shutdown");
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b1;
  for (int c = 0; c < NUM_CLUSTERS; c++) u_pdev.allow_forced[c] = 1'b1;
  u_ref_avs.off_entry();
  md_crit();
  deadline = $realtime + 150us;
  while (pll_en !== '0 && $realtime < deadline) tb_steps::wait_sys(100);
  check(pll_en === '0, "PLLs still enabled in the hot shutdown");
  #(2us);
  check(vreg_code[RAIL_NOC] == 8'(AVR_NOMINAL), $sformatf("NOC park code 'h%02h carries a trim", vreg_code[RAIL_NOC]));
  avs_rules_steps::check_quiet(RAIL_NOC, 2us, "hot shutdown");

  // cool-down and a wake cold-boot the chip with AVS at reset
  avr_model.reset_cold();
  model.reset_cold();
  ck_set_sensor(0, 'h900);
  tb_steps::wait_ref(200);
  wake_pin = 1'b1;
  u_ref_avs.cold_reset();
  tb_steps::wait_ref(4);
  wake_pin = 1'b0;
  tb_steps::wait_mgmt_released(30_000);
  power_steps::wait_boot_done();
  void'(model.boot('0));
  power_steps::wait_targets(DOM_ALL, model.target);
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b0;
  for (int c = 0; c < NUM_CLUSTERS; c++) u_pdev.allow_forced[c] = 1'b0;
  tb_steps::reg_read_check(REG_AVS_CTRL0 + 12'h4, shp_ref_system::avs_reg_reset(REG_AVS_CTRL0));
  avs_rules_steps::read_stat(RAIL_NOC, word);
  check(avs_rules_steps::trim_of(word) == 0, $sformatf("NOC trim %0d after the cold boot", avs_rules_steps::trim_of(word)));
  check(vreg_code[RAIL_NOC] == 8'(AVR_NOMINAL), $sformatf("NOC code 'h%02h after the cold boot", vreg_code[RAIL_NOC]));
  avs_rules_steps::check_quiet(RAIL_NOC, 3us, "after the cold boot");
  avs_rules_steps::check_err_exact(32'h0, "after the cold boot");
endtask

// A warm reset in the middle of a trim step leaves AVS running
task automatic test_avr_warm_mid_step();
  realtime deadline;
  tb_steps::set_watchdog(400_000);
  avs_rules_steps::boot();
  g_vreg[0].u_vreg.set_settle_ns(3000);
  avs_rules_steps::rail_codes(RAIL_COMPUTE, AVR_LOW_CODE);
  avs_rules_steps::configure(RAIL_COMPUTE, 4, 2);
  deadline = $realtime + 10us;
  while (vreg_req[RAIL_COMPUTE] !== 1'b1 && $realtime < deadline) @(posedge sys_clk);
  check(vreg_req[RAIL_COMPUTE] === 1'b1, "no trim step started");
  tb_steps::reg_write(REG_RST_REQ, 32'(RST_REQ_WARM));
  wait (rst_n[R_MGMT] === 1'b0);
  deadline = $realtime + 5us;
  while (vreg_req[RAIL_COMPUTE] === 1'b1 && vreg_ack[RAIL_COMPUTE] !== 1'b1 && $realtime < deadline) begin
    @(posedge sys_clk);
  end
  check(avr_settles[RAIL_COMPUTE].size() > 0 && avr_settles[RAIL_COMPUTE][0].code == AVR_NOMINAL + 2,
        "the trim step was withdrawn by the warm reset");
  power_steps::wait_boot_done();
  tb_steps::reg_read_check(REG_AVS_CTRL0, avs_rules_steps::ctrl_word(1'b1, AVR_PERIOD_US, 1, 2));
  tb_steps::reg_read_check(REG_AVS_WIN0, AVR_WIN_WORD);
  avs_rules_steps::wait_trim(RAIL_COMPUTE, 2, "after the warm reset");
  avs_rules_steps::rail_codes(RAIL_COMPUTE, AVR_MID_CODE);
  avs_rules_steps::wait_request(RAIL_COMPUTE, "after the warm reset");
  avs_rules_steps::check_err("warm reset");
  avs_rules_steps::check_scored(RAIL_COMPUTE, "warm reset");
  g_vreg[0].u_vreg.set_settle_ns(500);
endtask

// A cold reset returns trims and registers to reset
task automatic test_avr_cold_reset();
  logic [31:0] word;
  tb_steps::set_watchdog(400_000);
  avs_rules_steps::boot();
  avs_rules_steps::rail_codes(RAIL_COMPUTE, AVR_LOW_CODE);
  avs_rules_steps::rail_codes(RAIL_NOC, AVR_HIGH_CODE);
  avs_rules_steps::configure(RAIL_COMPUTE, 4, 2);
  avs_rules_steps::configure(RAIL_NOC, 2);
  avs_rules_steps::write_avs(REG_CPM_MASK, 32'h1);
  tb_steps::reg_write(REG_LOCK, 32'h10);
  avs_rules_steps::wait_trim(RAIL_COMPUTE, 2, "COMPUTE trimmed up");
  avs_rules_steps::rail_codes(RAIL_COMPUTE, AVR_MID_CODE);
  avs_rules_steps::wait_trim(RAIL_NOC, -2, "NOC trimmed down");
  avs_rules_steps::check_err("before the cold reset");
  avs_rules_steps::check_scored(RAIL_COMPUTE, "before the cold reset");

  u_ref_avs.cold_reset();
  avr_model.reset_cold();
  power_steps::cold_reset_by_software();
  for (int r = 0; r < NUM_AVS_RAILS; r++) begin
    avs_rules_steps::read_stat(r, word);
    check(avs_rules_steps::trim_of(word) == 0, $sformatf("rail %0d trim %0d after the cold reset", r,
                                                         avs_rules_steps::trim_of(word)));
    check(vreg_code[r] == 8'(AVR_NOMINAL), $sformatf("rail %0d code 'h%02h after the cold reset", r, vreg_code[r]));
    tb_steps::reg_read_check(REG_AVS_CTRL0 + APB_ADDR_W'(4 * r), avr_model.avs_read(REG_AVS_CTRL0));
    tb_steps::reg_read_check(REG_AVS_WIN0 + APB_ADDR_W'(4 * r), avr_model.avs_read(REG_AVS_WIN0));
    tb_steps::reg_read_check(REG_AVS_LIMIT0 + APB_ADDR_W'(4 * r), avr_model.avs_read(REG_AVS_LIMIT0));
  end
  tb_steps::reg_read_check(REG_CPM_MASK, 32'h0);
  tb_steps::reg_read_check(REG_LOCK, 32'h0);
  avs_rules_steps::check_err_exact(32'h0, "cold reset");
  fork
    avs_rules_steps::check_quiet(RAIL_COMPUTE, 3us, "COMPUTE after the cold reset");
    avs_rules_steps::check_quiet(RAIL_NOC, 3us, "NOC after the cold reset");
  join
endtask

// An AVS register read in the first cycle after the core reset ends
task automatic test_avr_first_access();
  logic [31:0] data;
  bit          err;
  tb_steps::set_watchdog(400_000);
  otp_blank();
  model.reset_cold();
  u_ref_avs.cold_reset();
  mon_en = 1'b0;
  por_n  = 1'b0;
  tb_steps::wait_ref(20);
  mon_en = 1'b1;
  por_n  = 1'b1;
  u_apb.read_now(REG_AVS_CTRL0, data, err);
  check(!err && data == shp_ref_system::avs_reg_reset(REG_AVS_CTRL0),
        $sformatf("first access AVS_CTRL[0]: err %0b data 'h%08h", err, data));
  u_apb.read_now(REG_AVS_WIN0 + 12'h4, data, err);
  check(!err && data == shp_ref_system::avs_reg_reset(REG_AVS_WIN0),
        $sformatf("second access AVS_WIN[1]: err %0b data 'h%08h", err, data));
  u_apb.read_now(REG_AVS_STAT0, data, err);
  check(!err && (data & 32'h13FF_FF3F) == 0, $sformatf("third access AVS_STAT[0]: err %0b data 'h%08h", err, data));
  power_steps::wait_boot_done();

  // and the registers after a software cold reset
  u_ref_avs.cold_reset();
  power_steps::cold_reset_by_software();
  tb_steps::reg_read_check(REG_AVS_ERR, 32'h0);
  tb_steps::reg_write(REG_CPM_TIMEOUT, 32'd9);
  tb_steps::reg_read_check(REG_CPM_TIMEOUT, 32'd9);
endtask

// Reset values, read-back, refused values, lock group 4, AVS_ERR clear and the AVS interrupt
task automatic test_avr_registers();
  logic [APB_ADDR_W-1:0] addresses[$];
  logic [31:0] word;
  realtime     deadline;
  tb_steps::set_watchdog(400_000);
  avs_rules_steps::boot();
  addresses = '{REG_AVS_CTRL0, REG_AVS_CTRL0 + 12'h4, REG_AVS_WIN0, REG_AVS_WIN0 + 12'h4,
                REG_AVS_LIMIT0, REG_AVS_LIMIT0 + 12'h4, REG_CPM_MASK, REG_CPM_TIMEOUT, REG_AVS_ERR};
  foreach (addresses[i]) tb_steps::reg_read_check(addresses[i], avr_model.avs_read(addresses[i]));
  // HOLD is left out: the boot's power-ups hold both loops until a sample has every monitor
  tb_steps::reg_read_check(REG_AVS_STAT0, 32'h0, 32'h13FF_FF3F);
  tb_steps::reg_read_check(REG_AVS_STAT0 + 12'h4, 32'h0, 32'h13FF_FF3F);
  tb_steps::reg_read_check(REG_IRQ_STATUS, 32'h0, 32'(1) << IRQ_AVS);

  // read-back through the field masks, with EN clear
  avs_rules_steps::write_avs(REG_AVS_CTRL0, 32'hFFFF_FFFE);
  avs_rules_steps::write_avs(REG_AVS_WIN0 + 12'h4, 32'hFFFE_7F01);
  avs_rules_steps::write_avs(REG_AVS_LIMIT0, 32'hFFFF_FFFF);
  avs_rules_steps::write_avs(REG_CPM_MASK, 32'hFFFF_FFFF);
  avs_rules_steps::write_avs(REG_CPM_TIMEOUT, 32'hFFFF_1234);
  foreach (addresses[i]) tb_steps::reg_read_check(addresses[i], avr_model.avs_read(addresses[i]));

  // refused values change nothing
  avs_rules_steps::write_avs(REG_AVS_CTRL0, avs_rules_steps::ctrl_word(1'b1, 0, 1, 1));
  avs_rules_steps::write_avs(REG_AVS_CTRL0, avs_rules_steps::ctrl_word(1'b1, 1, 0, 1));
  avs_rules_steps::write_avs(REG_AVS_CTRL0 + 12'h4, avs_rules_steps::ctrl_word(1'b1, 1, 1, 0));
  avs_rules_steps::write_avs(REG_AVS_WIN0, 32'h0020_1010);
  avs_rules_steps::write_avs(REG_AVS_WIN0, 32'h0010_1008);
  avs_rules_steps::write_avs(REG_AVS_WIN0 + 12'h4, 32'h0020_1018);
  avs_rules_steps::write_avs(REG_AVS_STAT0, 32'h0);
  foreach (addresses[i]) tb_steps::reg_read_check(addresses[i], avr_model.avs_read(addresses[i]));

  // IRQ_STATUS and IRQ_ENABLE are 13 bits wide
  tb_steps::reg_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
  tb_steps::reg_read_check(REG_IRQ_ENABLE, 32'h1FFF);
  tb_steps::reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_AVS);
  tb_steps::reg_write(REG_IRQ_STATUS, 32'hFFF);

  // two hung NOC monitors time out, AVS_ERR and the interrupt follow
  avs_rules_steps::write_avs(REG_AVS_CTRL0, avs_rules_steps::ctrl_word(1'b0, 1, 1, 1));
  avs_rules_steps::write_avs(REG_CPM_MASK, 32'h0);
  avs_rules_steps::write_avs(REG_CPM_TIMEOUT, 32'd2);
  avs_rules_steps::write_avs(REG_AVS_WIN0 + 12'h4, AVR_WIN_WORD);
  cpm_hang(8, 1'b1);
  cpm_hang(9, 1'b1);
  avs_rules_steps::write_avs(REG_AVS_CTRL0 + 12'h4, avs_rules_steps::ctrl_word(1'b1, 1, 1, 2));
  deadline = $realtime + 10us;
  while (irq !== 1'b1 && $realtime < deadline) tb_steps::wait_sys(10);
  check(irq === 1'b1, "irq_o not raised by the AVS cause");
  avr_model.avs_error(RAIL_NOC, shp_ref_system::AVS_ERR_CPM_TIMEOUT);
  tb_steps::reg_read_check(REG_IRQ_STATUS, 32'(1) << IRQ_AVS, 32'hFFF & ~32'h11);
  avs_rules_steps::check_err_exact(avr_model.avs_err, "NOC monitors hung");

  // mask both, then W1C: writing a zero bit keeps it, writing one clears it
  avs_rules_steps::write_avs(REG_CPM_MASK, 32'h300);
  #(3us);
  avs_rules_steps::write_avs(REG_AVS_ERR, 32'h0B);
  tb_steps::reg_read_check(REG_AVS_ERR, avr_model.avs_err);
  avs_rules_steps::write_avs(REG_AVS_ERR, 32'h40);
  tb_steps::reg_read_check(REG_AVS_ERR, 32'h0);
  tb_steps::reg_read_check(REG_IRQ_STATUS, 32'(1) << IRQ_AVS, 32'(1) << IRQ_AVS);
  check(irq === 1'b1, "irq_o fell when only AVS_ERR was cleared");
  tb_steps::reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_AVS);
  avr_model.clear_irq(NUM_IRQ'(1) << IRQ_AVS);
  tb_steps::wait_sys(4);
  check(irq === 1'b0, "irq_o still high after IRQ_STATUS was cleared");
  cpm_hang(8, 1'b0);
  cpm_hang(9, 1'b0);

  // lock group 4 refuses every AVS configuration write; AVS_ERR and other groups stay open
  tb_steps::reg_write(REG_LOCK, 32'h10);
  avr_model.lock[LOCK_AVS] = 1'b1;
  tb_steps::reg_read_check(REG_LOCK, 32'h10);
  avs_rules_steps::write_avs(REG_AVS_CTRL0, avs_rules_steps::ctrl_word(1'b1, 2, 2, 2));
  avs_rules_steps::write_avs(REG_AVS_WIN0, AVR_WIN_WORD);
  avs_rules_steps::write_avs(REG_AVS_LIMIT0 + 12'h4, 32'h0303);
  avs_rules_steps::write_avs(REG_CPM_MASK, 32'h0);
  avs_rules_steps::write_avs(REG_CPM_TIMEOUT, 32'd5);
  avs_rules_steps::write_avs(REG_AVS_ERR, 32'hFF);
  tb_steps::reg_write(REG_VREG_TIMEOUT, 32'd150);
  tb_steps::reg_read_check(REG_VREG_TIMEOUT, 32'd150);
  foreach (addresses[i]) tb_steps::reg_read_check(addresses[i], avr_model.avs_read(addresses[i]));
  u_ref_avs.cold_reset();
  avr_model.reset_cold();
  power_steps::cold_reset_by_software();
  tb_steps::reg_read_check(REG_LOCK, 32'h0);
  avs_rules_steps::write_avs(REG_AVS_CTRL0, avs_rules_steps::ctrl_word(1'b0, 2, 2, 2));
  tb_steps::reg_read_check(REG_AVS_CTRL0, avr_model.avs_read(REG_AVS_CTRL0));
endtask

// LOCK.AVS with a regulator timeout: only AVS_CTRL writes that keep its fields are taken
task automatic test_avr_lock_restart();
  logic [APB_ADDR_W-1:0] addresses[$];
  logic [31:0] ctrl;
  logic [31:0] word;
  realtime     deadline;
  tb_steps::set_watchdog(300_000);
  avs_rules_steps::boot();
  addresses = '{REG_AVS_CTRL0, REG_AVS_CTRL0 + 12'h4, REG_AVS_WIN0, REG_AVS_WIN0 + 12'h4,
                REG_AVS_LIMIT0, REG_AVS_LIMIT0 + 12'h4, REG_CPM_MASK, REG_CPM_TIMEOUT, REG_AVS_ERR};
  tb_steps::reg_write(REG_VREG_TIMEOUT, 32'd3);
  ctrl = avs_rules_steps::ctrl_word(1'b1, AVR_PERIOD_US, 1, 2);

  // the first up step dies in the regulator after the lock is set
  avs_rules_steps::rail_codes(RAIL_COMPUTE, AVR_LOW_CODE);
  g_vreg[0].u_vreg.fail_next_step(100);
  avs_rules_steps::configure(RAIL_COMPUTE, 4, 2);
  tb_steps::reg_write(REG_LOCK, 32'(1) << LOCK_AVS);
  avr_model.lock[LOCK_AVS] = 1'b1;
  check(g_vreg[0].u_vreg.fail_armed, "a COMPUTE step started before the lock was set");
  deadline = $realtime + 10us;
  while (vreg_req[RAIL_COMPUTE] !== 1'b1 && $realtime < deadline) @(posedge sys_clk);
  avs_rules_steps::rail_codes(RAIL_COMPUTE, AVR_MID_CODE);
  deadline = $realtime + 10us;
  while (!u_ref_avs.loop_stopped(RAIL_COMPUTE) && $realtime < deadline) tb_steps::wait_sys(20);
  check(u_ref_avs.loop_stopped(RAIL_COMPUTE), "no trim step timed out");
  check(g_vreg[0].u_vreg.failed_steps == 1 && g_vreg[0].u_vreg.failed_code == 8'(AVR_NOMINAL + 2),
        $sformatf("regulator died in %0d steps, code 'h%02h", g_vreg[0].u_vreg.failed_steps,
                  g_vreg[0].u_vreg.failed_code));
  g_vreg[0].u_vreg.set_no_ack(1'b0);
  avr_model.avs_error(RAIL_COMPUTE, shp_ref_system::AVS_ERR_VREG_TIMEOUT);
  avs_rules_steps::check_err_exact(avr_model.avs_err, "timeout under the lock");
  avs_rules_steps::read_stat(RAIL_COMPUTE, word);
  check(word[29] && avs_rules_steps::trim_of(word) == u_ref_avs.applied_trim(RAIL_COMPUTE),
        $sformatf("AVS_STAT[0] 'h%08h after the timeout, trim %0d expected with HOLD", word,
                  u_ref_avs.applied_trim(RAIL_COMPUTE)));

  // every write that changes a field, sets EN or reaches another AVS register is refused
  avs_rules_steps::write_avs(REG_AVS_CTRL0, avs_rules_steps::ctrl_word(1'b1, AVR_PERIOD_US + 1, 1, 2));
  avs_rules_steps::write_avs(REG_AVS_CTRL0, avs_rules_steps::ctrl_word(1'b1, AVR_PERIOD_US, 2, 2));
  avs_rules_steps::write_avs(REG_AVS_CTRL0, avs_rules_steps::ctrl_word(1'b1, AVR_PERIOD_US, 1, 3));
  avs_rules_steps::write_avs(REG_AVS_CTRL0, avs_rules_steps::ctrl_word(1'b0, AVR_PERIOD_US + 1, 1, 2));
  avs_rules_steps::write_avs(REG_AVS_CTRL0, avs_rules_steps::ctrl_word(1'b1, 0, 1, 2));
  avs_rules_steps::write_avs(REG_AVS_CTRL0 + 12'h4, avr_model.avs_read(REG_AVS_CTRL0 + 12'h4) | 32'h1);
  avs_rules_steps::write_avs(REG_AVS_WIN0, AVR_WIN_WORD);
  avs_rules_steps::write_avs(REG_AVS_WIN0 + 12'h4, 32'h0030_1408);
  avs_rules_steps::write_avs(REG_AVS_LIMIT0, avr_model.avs_read(REG_AVS_LIMIT0));
  avs_rules_steps::write_avs(REG_AVS_LIMIT0 + 12'h4, 32'h0303);
  avs_rules_steps::write_avs(REG_CPM_MASK, 32'h20);
  avs_rules_steps::write_avs(REG_CPM_TIMEOUT, 32'd9);
  foreach (addresses[i]) tb_steps::reg_read_check(addresses[i], avr_model.avs_read(addresses[i]));
  avs_rules_steps::check_quiet(RAIL_COMPUTE, 3us, "refused writes");

  // NOC rewritten with EN clear keeps its fields, so it is taken and the rail stays off
  avs_rules_steps::write_avs(REG_AVS_CTRL0 + 12'h4, avr_model.avs_read(REG_AVS_CTRL0 + 12'h4));
  tb_steps::reg_read_check(REG_AVS_CTRL0 + 12'h4, avr_model.avs_read(REG_AVS_CTRL0 + 12'h4));

  // the unchanged value with EN set restarts the stopped loop: a sample, then its step
  avs_rules_steps::rail_codes(RAIL_COMPUTE, AVR_LOW_CODE);
  avs_rules_steps::write_avs(REG_AVS_CTRL0, ctrl);
  avs_rules_steps::wait_request(RAIL_COMPUTE, "restart under the lock");
  deadline = $realtime + 10us;
  while (vreg_req[RAIL_COMPUTE] !== 1'b1 && $realtime < deadline) @(posedge sys_clk);
  check(vreg_req[RAIL_COMPUTE] === 1'b1, "no trim step after the restart");
  avs_rules_steps::rail_codes(RAIL_COMPUTE, AVR_MID_CODE);
  avs_rules_steps::wait_trim(RAIL_COMPUTE, 2, "restarted under the lock");
  check(!u_ref_avs.loop_stopped(RAIL_COMPUTE), "scoreboard still sees the loop stopped");

  // a rewrite whose unlisted bits differ keeps the fields, so it is taken
  avs_rules_steps::write_avs(REG_AVS_CTRL0, ctrl | 32'hF000_0000);
  tb_steps::reg_read_check(REG_AVS_CTRL0, ctrl);

  // AVS_ERR stays W1C under the lock
  avs_rules_steps::write_avs(REG_AVS_ERR, 32'(1) << shp_ref_system::AVS_ERR_VREG_TIMEOUT);
  avs_rules_steps::check_err_exact(avr_model.avs_err, "AVS_ERR cleared under the lock");

  // EN clear is taken and the loop stops at trim 0; setting it again is refused
  avs_rules_steps::write_avs(REG_AVS_CTRL0, ctrl & ~32'h1);
  avs_rules_steps::wait_trim(RAIL_COMPUTE, 0, "EN cleared under the lock");
  avs_rules_steps::check_quiet(RAIL_COMPUTE, 3us, "EN cleared");
  avs_rules_steps::write_avs(REG_AVS_CTRL0, ctrl);
  foreach (addresses[i]) tb_steps::reg_read_check(addresses[i], avr_model.avs_read(addresses[i]));
  avs_rules_steps::check_quiet(RAIL_COMPUTE, 2us, "EN set refused");
  check(avs_rules_steps::settled_before(RAIL_COMPUTE, $realtime) == int'(AVR_NOMINAL),
        "COMPUTE not back at nominal with EN clear");
  tb_steps::reg_read_check(REG_LOCK, 32'(1) << LOCK_AVS, 32'(1) << LOCK_AVS);
  avs_rules_steps::check_scored(RAIL_COMPUTE, "lock restart");
endtask

// A held reset release whose clearing step dies in the regulator faults the domain
task automatic test_avr_hold_vreg_fault();
  dom_vec_t    pair;
  event_list_t expected[2];
  int          domains[2];
  logic [31:0] word;
  realtime     start;
  realtime     released;
  realtime     deadline;
  int unsigned requests;
  int unsigned log_size[2];
  tb_steps::set_watchdog(400_000);
  avs_rules_steps::boot();
  void'(avr_model.boot('0));
  domains = '{3, 4};
  pair = dom_vec_t'((1 << 3) | (1 << 4));
  tb_steps::reg_write(REG_VREG_TIMEOUT, 32'd3);
  tb_steps::reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_PD_ERR);
  avs_rules_steps::pd_request(1'b1, pair);
  foreach (domains[i]) power_steps::wait_pd_state(domains[i], PD_OFF);
  tb_steps::reg_read_check(REG_IRQ_STATUS, 32'h0, 32'(1) << IRQ_PD_ERR);
  check(irq === 1'b0, "irq_o high before the trim fault");

  // COMPUTE converges to its lowest trim with both clusters off
  avs_rules_steps::rail_codes(RAIL_COMPUTE, AVR_HIGH_CODE);
  avs_rules_steps::configure(RAIL_COMPUTE, 4);
  avs_rules_steps::wait_trim(RAIL_COMPUTE, -4, "COMPUTE trimmed down");
  check(u_ref_avs.trim_sure(RAIL_COMPUTE) && u_ref_avs.applied_trim(RAIL_COMPUTE) == -4,
        "scoreboard does not hold an applied trim of -4");
  avr_model.avs_applied[RAIL_COMPUTE] = u_ref_avs.applied_trim(RAIL_COMPUTE);

  // both clusters powered up with a regulator that dies in the clearing step
  tb_steps::reg_write(REG_PD_DONE, 32'hFF_FFFF);
  avr_model.pd_done = '0;
  g_vreg[0].u_vreg.fail_next_step(100);
  avr_model.vreg_slow[RAIL_COMPUTE] = 1'b1;
  u_ref_avs.hold_start(RAIL_COMPUTE);
  foreach (domains[i]) clear_log(domains[i]);
  requests = avr_vreg_requests[RAIL_COMPUTE];
  avs_rules_steps::pd_request(1'b0, pair);
  foreach (domains[i]) expected[i] = avr_model.up_events(domains[i]);
  power_steps::wait_pd_state(3, PD_RESET);
  check(vreg_req[RAIL_COMPUTE] === 1'b1 && g_vreg[0].u_vreg.failed_steps == 1,
        "CL3 held without the clearing step running");
  check(!dom_rst_released[3] && iso_en[3] === 1'b0, "CL3 hold: reset released or isolated");
  power_steps::wait_pd_state(3, PD_FAULT);
  power_steps::wait_pd_state(4, PD_FAULT);
  u_ref_avs.hold_end(RAIL_COMPUTE);
  check(g_vreg[0].u_vreg.failed_code == 8'(AVR_NOMINAL),
        $sformatf("the step that died had code 'h%02h", g_vreg[0].u_vreg.failed_code));

  // safe without a quiesce
  tb_steps::wait_sys(20);
  foreach (domains[i]) begin
    int d;
    d = domains[i];
    check(iso_en[d] === 1'b1 && sw_trickle_en[d] === 1'b0 && sw_main_en[d] === 1'b0
          && !dom_rst_released[d], $sformatf("%s in FAULT: iso %b, trickle %b, main %b, reset released %b",
                                             dom_name(d), iso_en[d], sw_trickle_en[d], sw_main_en[d],
                                             dom_rst_released[d]));
    check(event_time(d, EV_QREQ_LO) < 0, $sformatf("%s quiesced on its way to FAULT", dom_name(d)));
    void'(compare_log(d, expected[i], "held power-up faulted"));
    log_size[i] = event_log[d].size();
  end
  avs_rules_steps::check_pd_regs(pair, "trim fault");

  // Both fault in one cycle and trim reports leave lowest index first, so the model's last
  // event, CL4's, is the one PD_ERR keeps
  tb_steps::reg_read_check(REG_PD_ERR,
                           (32'(avr_model.pd_err_log[$].domain) << 16) | (32'(avr_model.pd_err_log[$].src) << 8),
                           32'h1F_0300);
  tb_steps::reg_read_check(REG_IRQ_STATUS, 32'(1) << IRQ_PD_ERR, 32'(1) << IRQ_PD_ERR);
  check(irq === 1'b1, "irq_o not raised by the trim fault");

  // The hold ends in FAULT, so one more clearing step runs and the rail then rests at -4
  deadline = $realtime + 10us;
  while (vreg_req[RAIL_COMPUTE] === 1'b1 && $realtime < deadline) @(posedge sys_clk);
  #(4us);
  check(avr_vreg_requests[RAIL_COMPUTE] - requests == 2,
        $sformatf("%0d COMPUTE regulator requests with the regulator dead, expected 2",
                  avr_vreg_requests[RAIL_COMPUTE] - requests));
  foreach (domains[i]) begin
    check(event_log[domains[i]].size() == log_size[i],
          $sformatf("%s moved in FAULT: [%s ]", dom_name(domains[i]), log_string(domains[i])));
  end
  avs_rules_steps::read_stat(RAIL_COMPUTE, word);
  check(avs_rules_steps::trim_of(word) == u_ref_avs.applied_trim(RAIL_COMPUTE) && word[29],
        $sformatf("AVS_STAT[0] 'h%08h, trim %0d expected with HOLD", word,
                  u_ref_avs.applied_trim(RAIL_COMPUTE)));
  avr_model.avs_error(RAIL_COMPUTE, shp_ref_system::AVS_ERR_VREG_TIMEOUT);
  avs_rules_steps::check_err("trim fault");

  // with the regulator back, a retry reaches NORMAL behind a new clearing step
  g_vreg[0].u_vreg.set_no_ack(1'b0);
  avr_model.vreg_slow[RAIL_COMPUTE] = 1'b0;
  u_ref_avs.hold_start(RAIL_COMPUTE);
  clear_log(3);
  start = $realtime;
  avs_rules_steps::pd_request(1'b0, dom_vec_t'(1) << 3);
  expected[0] = avr_model.power.power_up(3);
  power_steps::wait_pd_state(3, PD_NORMAL);
  void'(compare_log(3, expected[0], "retry after the trim fault"));
  released = event_time(3, EV_RST_OFF);
  check(avs_rules_steps::settle_at_least(RAIL_COMPUTE, start, AVR_NOMINAL) > 0
        && avs_rules_steps::settle_at_least(RAIL_COMPUTE, start, AVR_NOMINAL) < released,
        $sformatf("CL3 released at %0t, clearing step settled at %0t", released,
                  avs_rules_steps::settle_at_least(RAIL_COMPUTE, start, AVR_NOMINAL)));
  check(avs_rules_steps::settled_before(RAIL_COMPUTE, released) >= int'(AVR_NOMINAL),
        $sformatf("CL3 released with code 'h%02h settled", avs_rules_steps::settled_before(RAIL_COMPUTE, released)));

  // a power-down request acknowledges the other fault to OFF without a pin
  clear_log(4);
  expected[1] = avr_model.down_events(4);
  avs_rules_steps::pd_request(1'b1, dom_vec_t'(1) << 4);
  power_steps::wait_pd_state(4, PD_OFF);
  void'(compare_log(4, expected[1], "faulted domain powered down"));
  avs_rules_steps::check_pd_regs(pair, "after the retry and the power-down");

  // PD_ERR.TRIM is W1C
  tb_steps::reg_write(REG_PD_ERR, shp_ref_system::PD_ERR_TRIM);
  avr_model.clear_pd_err(shp_ref_system::PD_ERR_TRIM);
  tb_steps::reg_read_check(REG_PD_ERR, 32'h0, shp_ref_system::PD_ERR_FLAG_MASK);
  u_ref_avs.hold_end(RAIL_COMPUTE);
endtask

// DISPATCH
task automatic run_avs_rules_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "avs_cluster_powerup":     fork test_avr_cluster_powerup(); join
    "avs_unmonitored_powerup": fork test_avr_unmonitored_powerup(); join
    "avs_no_live_clear":       fork test_avr_no_live_clear(); join
    "avs_cpm_timeout_mask":    fork test_avr_cpm_timeout_mask(); join
    "avs_monitor_drop":        fork test_avr_monitor_drop(); join
    "avs_vreg_timeout":        fork test_avr_vreg_timeout(); join
    "avs_failover_hold":       fork test_avr_failover_hold(); join
    "avs_sys_off":             fork test_avr_sys_off(); join
    "avs_hot_shutdown":        fork test_avr_hot_shutdown(); join
    "avs_warm_mid_step":       fork test_avr_warm_mid_step(); join
    "avs_cold_reset":          fork test_avr_cold_reset(); join
    "avs_first_access":        fork test_avr_first_access(); join
    "avs_registers":           fork test_avr_registers(); join
    "avs_lock_restart":        fork test_avr_lock_restart(); join
    "avs_hold_vreg_fault":     fork test_avr_hold_vreg_fault(); join
    default:                   known = 1'b0;
  endcase
endtask
