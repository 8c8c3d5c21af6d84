// Random mixed traffic on the PRCM top level, checked against the system model.

shp_ref_system::shp_system_model rn_model = new();

// RUN SETTINGS
int unsigned rn_ops;              // operations in the run
bit          rn_crit;             // sensor ramps may reach crit
bit          rn_slow;             // some pin latencies run past their timeouts
int unsigned rn_check_every;

// Expected ordered events of each domain since the last comparison
shp_ref_model::event_list_t rn_expected[NUM_DOMAINS];
bit          rn_log_valid;        // cleared by a reset whose events are not predicted
logic [TEMP_W-1:0] rn_code[NUM_SENSORS];
int unsigned rn_op_count[16];
int unsigned rn_checks_done;

// PICKING
function automatic int unsigned rn_pick(int unsigned low, int unsigned high);
  return $urandom_range(high, low);
endfunction

function automatic bit rn_chance(int unsigned percent);
  return $urandom_range(99, 0) < percent;
endfunction

// PIN MODEL LATENCIES
// Inside the specification's limits: switch acks well under SW_TIMEOUT (50 us), PLL lock under
// PLL_LOCK_TIMEOUT (100 us), regulator settle under VREG_TIMEOUT (200 us).
task automatic rn_latencies();
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    sw_trickle_delay_ns[d] = rn_pick(50, 1500);
    sw_main_delay_ns[d]    = rn_pick(50, 1500);
    qdev_delay_cycles[d]   = rn_pick(1, 8);
  end
  otp_delay_cycles = rn_pick(1, 6);
  g_pll[0].u_pll.set_lock_ns(rn_pick(300, 3000));
  g_pll[1].u_pll.set_lock_ns(rn_pick(300, 3000));
  g_pll[2].u_pll.set_lock_ns(rn_pick(300, 3000));
  g_pll[3].u_pll.set_lock_ns(rn_pick(300, 3000));
  g_vreg[0].u_vreg.set_settle_ns(rn_pick(100, 2000));
  g_vreg[1].u_vreg.set_settle_ns(rn_pick(100, 2000));
  g_vreg[2].u_vreg.set_settle_ns(rn_pick(100, 2000));
endtask

// BOOT
task automatic rn_boot();
  logic [RO_TRIM_W-1:0] trim;
  trim = shp_ref_clock::ro_trim_for(ck_untrimmed_ps, 1000.0);
  u_ro.set_untrimmed_ps(int'(ck_untrimmed_ps));
  otp_program(trim, RO_DIV_W'(4), '0);
  ck_env         = shp_ref_clock::boot_env(ck_untrimmed_ps);
  ck_env.ro_trim = trim;
  ck_env.ro_div  = RO_DIV_W'(4);
  ck_pulse_limit_for(450.0);
  rn_model = new();
  power_on_reset();
  rn_after_cold_boot();
endtask

// Wait for the boot that follows any cold reset, then predict its outcome
task automatic rn_after_cold_boot();
  realtime deadline;
  logic [31:0] data;
  wait_mgmt_released();
  deadline = $realtime + 60us;
  do begin
    reg_read(REG_SYS_STAT, data);
  end while (!data[8] && $realtime < deadline);
  check(data[8], "random: SYS_STAT.BOOT_DONE never set");
  rn_model.boot();
  for (int s = 0; s < NUM_SENSORS; s++) rn_model.sensor_settled(s, rn_code[s]);
  rn_model.caps_changed();
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    rn_expected[d] = rn_model.power.boot_up(d);
  end
  rn_log_valid = 1'b1;
  rn_settle("boot");
endtask

// SETTLING
function automatic pd_state_e rn_final_state(int d);
  return rn_model.power.target[d] ? PD_NORMAL : PD_OFF;
endfunction

task automatic rn_wait_domains(string what);
  logic [31:0] data;
  realtime     deadline;
  deadline = $realtime + 200us;
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    do begin
      reg_read(REG_PD_STAT0 + APB_ADDR_W'(4 * d), data);
    end while (data[3:0] != rn_final_state(d) && $realtime < deadline);
    check(data[3:0] == rn_final_state(d),
          $sformatf("random %s: %s in state %0d, expected %s", what, dom_name(d), data[3:0],
                    rn_final_state(d).name()));
  end
endtask

task automatic rn_wait_rail(int r, string what);
  logic [31:0] data;
  realtime     deadline;
  deadline = $realtime + 200us;
  do begin
    reg_read(REG_OPP_STAT0 + APB_ADDR_W'(4 * r), data);
  end while (data[8] && $realtime < deadline);
  check(!data[8], $sformatf("random %s: rail %0d still busy", what, r));
endtask

task automatic rn_wait_rails(string what);
  for (int r = 0; r < NUM_RAILS; r++) rn_wait_rail(r, what);
endtask

task automatic rn_wait_slices(string what);
  logic [31:0] data;
  realtime     deadline;
  deadline = $realtime + 100us;
  for (int c = 0; c < NUM_CLOCKS; c++) begin
    do begin
      reg_read(REG_CLK_STAT0 + APB_ADDR_W'(4 * c), data);
    end while (data[16] && $realtime < deadline);
    check(!data[16], $sformatf("random %s: clock %0d still busy", what, c));
  end
endtask

task automatic rn_settle(string what);
  rn_wait_domains(what);
  rn_wait_rails(what);
  rn_wait_slices(what);
  rn_check_state(what);
endtask

// CHECK EVERY PREDICTED REGISTER AND LOG
task automatic rn_check_reg(logic [APB_ADDR_W-1:0] addr, logic [31:0] expected, logic [31:0] mask,
                            string what);
  logic [31:0] data;
  reg_read(addr, data);
  check((data & mask) === (expected & mask),
        $sformatf("random %s: read 'h%03h = 'h%08h, model 'h%08h under mask 'h%08h", what, addr,
                  data, expected, mask));
endtask

task automatic rn_check_state(string what);
  logic [31:0] expected;
  logic [31:0] unsure;
  rn_checks_done++;
  rn_check_reg(REG_PD_TARGET, 32'(rn_model.power.target), 32'hFF_FFFF, what);
  rn_check_reg(REG_PD_FAULT, 32'h0, 32'hFF_FFFF, what);
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    expected = {23'd0, rn_model.power.target[d], 4'd0, 4'(rn_final_state(d))};
    rn_check_reg(REG_PD_STAT0 + APB_ADDR_W'(4 * d), expected, 32'h10F, what);
  end
  rn_check_reg(REG_PD_ERR, rn_model.pd_err, 32'hF, what);
  unsure = 32'(rn_model.pd_done_unsure);
  rn_check_reg(REG_PD_DONE, 32'(rn_model.pd_done), ~unsure & 32'hFF_FFFF, what);

  for (int r = 0; r < NUM_RAILS; r++) begin
    expected = {22'd0, (r == RAIL_COMPUTE) ? rn_model.active_pll : 1'b0, 1'b0, 1'b0,
                rn_model.effective(r), 1'b0, rn_model.opp_cur[r]};
    rn_check_reg(REG_OPP_STAT0 + APB_ADDR_W'(4 * r), expected, 32'h377, what);
  end
  rn_check_reg(REG_DVFS_ERR, rn_model.dvfs_err, 32'hFFF, what);
  unsure = 32'(rn_model.dvfs_done_unsure);
  rn_check_reg(REG_DVFS_DONE, 32'(rn_model.dvfs_done), ~unsure & 32'h7, what);

  for (int c = 0; c < NUM_CLOCKS; c++) begin
    expected = '0;
    expected[2:0]  = rn_model.stat_src(c);
    expected[14:8] = rn_model.clk_div[c];
    expected[19]   = rn_model.gated(c);
    rn_check_reg(REG_CLK_STAT0 + APB_ADDR_W'(4 * c), expected, 32'hF_7F07, what);
  end
  rn_check_reg(REG_CLK_FAIL, 32'h0, 32'h3FFF, what);
  rn_check_reg(REG_THERM_STAT, rn_model.therm_stat(), 32'hFF_FFFF, what);
  rn_check_reg(REG_IRQ_STATUS, 32'(rn_model.irq_status), ~32'(rn_model.irq_unsure) & 32'h3FF,
               what);

  // Logs
  if (rn_log_valid) begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      void'(shp_ref_model::compare_log(d, rn_expected[d], $sformatf("random %s", what)));
    end
  end
  for (int d = 0; d < NUM_DOMAINS; d++) rn_expected[d].delete();
  clear_all_logs();
  rn_log_valid = 1'b1;

  // Clear every flag so that the next window starts from zero
  reg_write(REG_PD_ERR, 32'hF);
  reg_write(REG_PD_DONE, 32'hFF_FFFF);
  reg_write(REG_DVFS_ERR, 32'hFFF);
  reg_write(REG_DVFS_DONE, 32'h7);
  reg_write(REG_LPI_ERR, 32'hFF_FFFF);
  reg_write(REG_LPI_FORCED, 32'hFF_FFFF);
  reg_write(REG_IRQ_STATUS, 32'h3FF);
  rn_model.pd_err           = '0;
  rn_model.pd_done          = '0;
  rn_model.dvfs_err         = '0;
  rn_model.dvfs_done        = '0;
  rn_model.pd_done_unsure   = '0;
  rn_model.dvfs_done_unsure = '0;
  rn_model.clear_irq('1);
endtask

// OPERATIONS
// Masks lean on the clusters and their memories, so that most requests are valid
function automatic dom_vec_t rn_mask();
  dom_vec_t mask;
  int unsigned bits;
  mask = '0;
  bits = rn_pick(1, 4);
  for (int i = 0; i < bits; i++) begin
    if (rn_chance(80)) mask[rn_pick(0, 15)] = 1'b1;
    else mask[rn_pick(16, 23)] = 1'b1;
  end
  return mask;
endfunction

task automatic rn_op_power();
  dom_vec_t               mask;
  dom_vec_t               previous;
  bit                     power_off;
  shp_ref_model::verdict_e verdict;
  logic [31:0]            err;

  // The previous request ends first, so each domain moves at most once per request
  rn_wait_domains("before a power request");
  mask      = rn_mask();
  power_off = rn_chance(50);
  previous  = rn_model.power.target;
  verdict   = rn_model.pd_request(power_off, mask);
  reg_write(power_off ? REG_PD_REQ_SET : REG_PD_REQ_CLR, 32'(mask));
  rn_check_reg(REG_PD_TARGET, 32'(rn_model.power.target), 32'hFF_FFFF, "power request");
  reg_read(REG_PD_ERR, err);
  check((err & 32'h3) == (rn_model.pd_err & 32'h3),
        $sformatf("random %s of 'h%06h: PD_ERR 'h%08h, model flags 'h%0h",
                  power_off ? "PD_REQ_SET" : "PD_REQ_CLR", mask, err, rn_model.pd_err & 32'h3));
  if (verdict != shp_ref_model::VERDICT_ACCEPT) begin
    check(err[9:8] == 2'd0, $sformatf("random: rejected request with PD_ERR.SRC %0d", err[9:8]));
  end
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    shp_ref_model::event_list_t events;
    if (previous[d] && !rn_model.power.target[d]) begin
      events = rn_model.power.power_down(d);
      foreach (events[i]) rn_expected[d].push_back(events[i]);
    end else if (!previous[d] && rn_model.power.target[d]) begin
      events = rn_model.power.power_up(d);
      foreach (events[i]) rn_expected[d].push_back(events[i]);
    end
  end
  rn_op_count[0]++;
endtask

task automatic rn_op_opp();
  int unsigned r;
  logic [31:0] word;
  bit          err;
  r = rn_pick(0, NUM_RAILS - 1);
  rn_wait_rail(r, "before OPP_REQ");
  if (r == RAIL_NOC) rn_wait_domains("before a NOC OPP_REQ");
  if (rn_chance(85)) word = rn_pick(0, 7);
  else if (rn_chance(50)) word = rn_pick(8, 15);
  else word = (32'(rn_pick(1, 255)) << rn_pick(3, 24)) | rn_pick(0, 7);
  u_apb.write(REG_OPP_REQ0 + APB_ADDR_W'(4 * r), word, err);
  check(err == !rn_model.opp_request(r, word),
        $sformatf("random: OPP_REQ[%0d] = 'h%08h answered PSLVERR %0d", r, word, err));
  rn_op_count[1]++;
endtask

task automatic rn_op_clock();
  int unsigned c;
  int unsigned src;
  int unsigned div;
  logic [31:0] word;
  bit          legal;
  bit          err;
  c   = rn_pick(0, NUM_CLOCKS - 1);
  src = rn_pick(0, 7);
  if (rn_chance(70)) div = rn_pick(1, 8);
  else if (rn_chance(70)) div = rn_pick(9, 64);
  else div = rn_chance(50) ? 0 : rn_pick(65, 127);

  // SYS stays fast enough for the bus: RO or PLL3 undivided or halved, or REF undivided
  if (c == C_SYS && shp_ref_system::clk_cfg_legal(c, {17'd0, 7'(div), 5'd0, 3'(src)})) begin
    if (src == SRC_REF) div = 1;
    else div = rn_pick(1, 2);
  end
  word = {17'd0, 7'(div), 5'd0, 3'(src)};
  legal = shp_ref_system::clk_cfg_legal(c, word);

  // The rail's PLL is selected only while the rail is idle
  if (legal && shp_ref_system::rail_pll_src(src)) begin
    rn_wait_rail(clk_rail(c), "before a PLL select");
  end
  u_apb.write(REG_CLK_CFG0 + APB_ADDR_W'(4 * c), word, err);
  check(err == !rn_model.clk_cfg(c, word),
        $sformatf("random: CLK_CFG[%0d] = 'h%08h answered PSLVERR %0d", c, word, err));
  rn_op_count[2]++;
endtask

// Ramp one sensor to a new code in steps of a few samples each
task automatic rn_op_therm();
  int unsigned s;
  int          target;
  int          start;
  int          steps;
  int          code;
  int          warn;
  int          crit;
  int          hyst;
  s    = rn_pick(0, NUM_SENSORS - 1);
  warn = int'(rn_model.therm.trip[s].warn);
  crit = int'(rn_model.therm.trip[s].crit);
  hyst = int'(rn_model.therm.trip[s].hyst);

  // Codes stay clear of each threshold and its clear level by more than the filter floor
  if (rn_chance(50)) target = rn_pick(warn + 16, (rn_crit ? crit + 64 : crit - 64));
  else target = rn_pick(256, warn - hyst - 16);
  if (!rn_crit && target >= crit - 32) target = crit - 64;

  rn_wait_rails("before a sensor ramp");
  start = int'(rn_code[s]);
  steps = rn_pick(2, 6);
  for (int i = 1; i <= steps; i++) begin
    code = start + (target - start) * i / steps;
    ck_set_sensor(s, code);
    wait_sys(64 * rn_pick(1, 3));
  end
  rn_code[s] = TEMP_W'(target);
  wait_sys(64 * 48);
  rn_model.sensor_settled(s, TEMP_W'(target));
  rn_model.caps_changed();
  rn_op_count[3]++;
endtask

// Resets in mid-traffic, with an APB access in the first cycle the reset allows
task automatic rn_op_reset();
  int unsigned kind;
  logic [31:0] data;
  bit          err;
  bit          cold;
  rst_cause_e  cause;
  kind = rn_pick(0, 4);
  cold = kind >= 3;
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b1;
  case (kind)
    0: begin
      cause = CAUSE_SW;
      u_apb.write(REG_RST_REQ, 32'(RST_REQ_WARM), err);
      check(!err, "random: RST_REQ warm refused");
    end
    1: begin
      cause = CAUSE_WDOG;
      wdog_req = 1'b1;
      wait_ref(4);
      wdog_req = 1'b0;
    end
    2: begin
      cause = CAUSE_DEBUG;
      dbg_req = 1'b1;
      wait_ref(4);
      dbg_req = 1'b0;
    end
    3: begin
      cause = CAUSE_SW;
      u_apb.write(REG_RST_REQ, 32'(RST_REQ_COLD), err);
      check(!err, "random: RST_REQ cold refused");
    end
    default: begin
      cause = CAUSE_BROWNOUT;
      brownout = 1'b1;
      wait_ref(rn_pick(3, 20));
      brownout = 1'b0;
    end
  endcase

  if (cold) begin
    // The read is issued while the core is held, so it completes in the first cycle allowed
    wait (rst_n[R_MGMT] === 1'b0);
    u_apb.read_now(REG_ID, data, err);
    check(!err && data == shp_ref_system::ID_VALUE,
          $sformatf("random: first read after a cold reset 'h%08h err %0d", data, err));
    rn_model.reset_cold();
    rn_model.cause = cause;
    clear_all_logs();
    rn_after_cold_boot();
  end else begin
    wait (rst_n[R_MGMT] === 1'b0);
    wait (rst_n[R_MGMT] === 1'b1);
    u_apb.read_now(REG_RST_CAUSE, data, err);
    check(!err && data[2:0] == 3'(cause),
          $sformatf("random: RST_CAUSE 'h%0h after a warm reset, expected %s", data, cause.name()));
    rn_model.cause = cause;

    // The forced quiesce of a warm reset is not predicted event by event
    rn_log_valid = 1'b0;
  end
  reg_read(REG_RST_CAUSE, data);
  check(data[2:0] == 3'(cause), $sformatf("random: RST_CAUSE %0d, expected %s", data[2:0],
                                          cause.name()));
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b0;
  rn_op_count[4]++;
endtask

// MAIN LOOP
task automatic test_random_mix(bit crit, bit slow);
  int unsigned pick;
  rn_crit = crit;
  rn_slow = slow;
  if (!$value$plusargs("RN_OPS=%d", rn_ops)) rn_ops = 40;
  rn_check_every = 8;
  rn_checks_done = 0;
  foreach (rn_op_count[i]) rn_op_count[i] = 0;
  for (int s = 0; s < NUM_SENSORS; s++) rn_code[s] = 12'h200;
  set_watchdog(longint'(rn_ops) * 200_000 + 2_000_000);
  rn_latencies();
  rn_boot();
  ramp_check_en = 1'b1;

  for (int unsigned op = 0; op < rn_ops; op++) begin
    pick = rn_pick(0, 99);
    if (pick < 30) rn_op_power();
    else if (pick < 50) rn_op_opp();
    else if (pick < 85) rn_op_clock();
    else if (pick < 95) rn_op_therm();
    else rn_op_reset();
    if (op % rn_check_every == rn_check_every - 1) rn_settle($sformatf("after op %0d", op));
  end
  rn_settle("at the end");
  info($sformatf("random: %0d power, %0d OPP, %0d clock, %0d sensor, %0d reset operations, %0d checkpoints",
                 rn_op_count[0], rn_op_count[1], rn_op_count[2], rn_op_count[3], rn_op_count[4],
                 rn_checks_done));
endtask

// DISPATCH
task automatic run_random_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "random_mix":     fork test_random_mix(1'b0, 1'b0); join
    "random_crit":    fork test_random_mix(1'b1, 1'b0); join
    "random_timeout": fork test_random_mix(1'b0, 1'b1); join
    default: known = 1'b0;
  endcase
endtask
