// Random mixed traffic on the PRCM top level, checked against the system model.

shp_ref_system::shp_system_model rn_model = new();

// RUN SETTINGS
int unsigned rn_ops;              // operations in the run
bit          rn_crit;             // sensor ramps may reach crit
bit          rn_slow;             // some pin latencies run past their timeouts
int unsigned rn_overlap_percent;  // power requests that overtake the one before
int unsigned rn_check_every;
bit          rn_avs = 1'b0;       // both AVS loops run, enabled again after every cold boot
bit          rn_droop = 1'b0;     // droop events on the clusters, detectors enabled after every cold boot
bit          rn_pcap = 1'b0;      // capping on every cluster, enabled after every cold boot

// Expected ordered events of each domain since the last comparison
shp_ref_model::event_list_t rn_expected[NUM_DOMAINS];
dom_vec_t    rn_log_unsure;       // domains whose events the last reset made timing dependent
dom_vec_t    rn_moving;           // domains moved by the last power request
logic [TEMP_W-1:0] rn_code[NUM_SENSORS];
int unsigned rn_op_count[16];
int unsigned rn_checks_done;
int unsigned rn_denies;
dom_vec_t    rn_otp_list;         // boot power-down list in the OTP
int unsigned rn_overlaps;
bit          rn_last_power_off;

// Overtaken requests: a movement of a domain and the requests that overtook it, once or more,
// end on a path of the cancel rules, which takes the place of the movement's events
int unsigned rn_move_start[NUM_DOMAINS];   // index in rn_expected where the last movement began
int unsigned rn_move_budget[NUM_DOMAINS];  // denies the device gives in that movement
int unsigned rn_move_denied[NUM_DOMAINS];  // device denies counted when it began
int unsigned rn_alt_at[NUM_DOMAINS];
shp_ref_model::shp_cancel_path rn_path[NUM_DOMAINS];
bit          rn_path_after_deny[NUM_DOMAINS];
bit          rn_path_ok[NUM_DOMAINS];
bit          rn_paths_resolved;
int unsigned rn_overtaken_checked;
int unsigned rn_overtaken_once;
int unsigned rn_overtaken_twice;
int unsigned rn_overtaken_after_deny;
bit          rn_overtake_required;   // the run fails without each kind of overtake
int unsigned rn_power_percent;       // share of power requests among the operations
int unsigned rn_deny_percent;        // domains going down whose device denies first

// Late Q-Channel answers of the timeout seeds
dom_vec_t    rn_lpi_stalled;

// Metered source stops, late answers of the timeout seeds and the step watchdog
localparam int unsigned RN_METER_WINDOW_REF = 200;     // MON_WINDOW during a metered source stop
localparam int unsigned RN_METER_WINDOW_NS  = 2_000;
localparam int unsigned RN_SHORT_TIMEOUT_US = 4;
localparam int unsigned RN_LATE_NS          = 9000;
localparam int unsigned RN_STEER_WAIT_NS    = 10_000;  // pin wait of a steered overtake

int          rn_late_domain;
int unsigned rn_late_stage;
bit          rn_late_lock;
int unsigned rn_late_rail;
int unsigned rn_late_noc_from;   // NOC relocks to this entry and above lock late

localparam longint unsigned RN_STEP_SYS_CYCLES = 120_000;
localparam longint unsigned RN_STEP_REF_CYCLES = 40_000;

// LEVEL WAITS
// A level wait reached from a class method does not build in Verilator, so these poll on the
// reference clock, which runs through every reset
task automatic rn_wait_mgmt_reset(bit level);
  while (rst_n[R_MGMT] !== level) @(posedge ref_clk);
endtask

// The held quiesce is released LPI_TIMEOUT + 3 us after its request
task automatic rn_stall_release(int d, logic [31:0] limit);
  fork
    begin
      while (qreqn[d] !== 1'b0) @(posedge ref_clk);
      #((limit + 3) * 1us);
      qdev_mode[d]      = QDEV_ACCEPT;
      rn_lpi_stalled[d] = 1'b0;
    end
  join_none
endtask

// STEPS OF THE RANDOM TEST
class random_steps;

  // Each operation is printed, so a failing seed can be read back step by step
  static function void rn_trace(string text);
    $display("%t RANDOM: %s", $realtime, text);
  endfunction

  // PICKING
  static function int unsigned rn_pick(int unsigned low, int unsigned high);
    return $urandom_range(high, low);
  endfunction

  static function bit rn_chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // PIN MODEL LATENCIES
  // Inside the specification's limits: switch acks well under SW_TIMEOUT (50 us), PLL lock under
  // PLL_LOCK_TIMEOUT (100 us), regulator settle under VREG_TIMEOUT (200 us).
  static task rn_latencies();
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
  static task rn_boot();
    logic [RO_TRIM_W-1:0] trim;
    trim = shp_ref_clock::ro_trim_for(ck_untrimmed_ps, 1000.0);
    u_ro.set_untrimmed_ps(int'(ck_untrimmed_ps));
    otp_program(trim, RO_DIV_W'(4), rn_otp_list);
    ck_env         = shp_ref_clock::boot_env(ck_untrimmed_ps);
    ck_env.ro_trim = trim;
    ck_env.ro_div  = RO_DIV_W'(4);
    ck_pulse_limit_for(450.0);
    rn_model = new();
    power_on_reset();
    rn_after_cold_boot();
  endtask

  // Wait for the boot that follows any cold reset, then predict its outcome
  static task rn_after_cold_boot();
    realtime                 deadline;
    logic [31:0]             data;
    shp_ref_model::verdict_e verdict;
    wait_mgmt_released();
    deadline = $realtime + 60us;
    do begin
      reg_read(REG_SYS_STAT, data);
    end while (!data[8] && $realtime < deadline);
    check(data[8], "random: SYS_STAT.BOOT_DONE never set");
    verdict = rn_model.boot(rn_otp_list);
    rn_trace($sformatf("boot with OTP list 'h%06h, model %s", rn_otp_list, verdict.name()));
    for (int s = 0; s < NUM_SENSORS; s++) void'(rn_model.sensor_settled(s, rn_code[s]));
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      rn_path[d]       = null;
      rn_move_start[d] = 0;
      rn_expected[d]   = rn_model.up_events(d);
      if (!rn_model.power.target[d]) begin
        shp_ref_model::event_list_t events;
        events = rn_model.power.power_down(d);
        foreach (events[i]) rn_expected[d].push_back(events[i]);
      end
    end

    // The list's outcome: OTP_STAT, OTP_PDLIST and, when rejected, PD_ERR from the boot source
    rn_check_reg(REG_OTP_STAT, {24'd0, verdict != shp_ref_model::VERDICT_ACCEPT, 1'b0, 1'b0, 5'd1},
                 32'hFF, "boot");
    rn_check_reg(REG_OTP_PDLIST, 32'(rn_otp_list), 32'hFF_FFFF, "boot");
    if (verdict != shp_ref_model::VERDICT_ACCEPT) begin
      rn_check_reg(REG_PD_ERR, {11'd0, 5'(rn_model.error_domain(verdict, DOM_ALL & ~rn_otp_list)),
                                6'd0, 2'd1, 8'd0}, 32'h1F_0300, "boot list rejected");
    end
    rn_moving = '0;
    if (rn_avs) avs_random_enable();
    if (rn_droop) droop_random_enable();
    if (rn_pcap) pcap_random_enable();
    rn_settle("boot");
  endtask

  // SETTLING
  static function pd_state_e rn_final_state(int d);
    return rn_model.final_state(d);
  endfunction

  static task rn_wait_domains(string what);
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

  static task rn_wait_rail(int r, string what);
    logic [31:0] data;
    realtime     deadline;
    deadline = $realtime + 200us;
    do begin
      reg_read(REG_OPP_STAT0 + APB_ADDR_W'(4 * r), data);
    end while (data[8] && $realtime < deadline);
    check(!data[8], $sformatf("random %s: rail %0d still busy", what, r));
  endtask

  static task rn_wait_rails(string what);
    for (int r = 0; r < NUM_RAILS; r++) rn_wait_rail(r, what);
  endtask

  static task rn_wait_slice(int unsigned c, string what);
    logic [31:0] data;
    realtime     deadline;
    deadline = $realtime + 100us;
    do begin
      reg_read(REG_CLK_STAT0 + APB_ADDR_W'(4 * c), data);
    end while (data[16] && $realtime < deadline);
    check(!data[16], $sformatf("random %s: clock %0d still busy", what, c));
  endtask

  static task rn_wait_slices(string what);
    for (int c = 0; c < NUM_CLOCKS; c++) rn_wait_slice(c, what);
  endtask

  static task rn_settle(string what);
    rn_wait_domains(what);
    rn_devices_accept();
    rn_wait_rails(what);
    rn_wait_slices(what);
    rn_check_state(what);
  endtask

  // OVERTAKEN REQUESTS AND SHARED CHECKS
  // Ordered pin events of a domain's log
  static function shp_ref_model::event_list_t seen_events(int d);
    shp_ref_model::event_list_t seen;
    for (int i = 0; i < event_log[d].size(); i++) begin
      if (shp_ref_model::ordered_kind(event_log[d][i].kind)) seen.push_back(event_log[d][i].kind);
    end
    return seen;
  endfunction

  // The log of an overtaken domain is the prediction before the movement, a path of the cancel
  // rules, then the prediction of what followed once it had settled
  static function bit path_matches(int d);
    shp_ref_model::event_list_t seen;
    shp_ref_model::event_list_t middle;
    int unsigned                tail;
    seen = seen_events(d);
    tail = rn_expected[d].size() - rn_alt_at[d];
    if (seen.size() < rn_alt_at[d] + tail) return 1'b0;
    for (int i = 0; i < int'(rn_alt_at[d]); i++) if (seen[i] != rn_expected[d][i]) return 1'b0;
    for (int i = 0; i < int'(tail); i++) begin
      if (seen[seen.size() - tail + i] != rn_expected[d][rn_alt_at[d] + i]) return 1'b0;
    end
    for (int i = rn_alt_at[d]; i < int'(seen.size() - tail); i++) middle.push_back(seen[i]);
    return rn_path[d].fits(middle);
  endfunction

  // Paths are matched before the registers are read, because a request that overtook a
  // denying device may have come before some of the denies the model counted
  static function void resolve_paths();
    if (rn_paths_resolved) return;
    rn_paths_resolved = 1'b1;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      rn_path_ok[d] = 1'b0;
      if (rn_path[d] == null || rn_log_unsure[d]) continue;
      rn_path_ok[d] = path_matches(d);
      if (!rn_path_ok[d]) continue;
      if (rn_path[d].denies < rn_move_budget[d]) rn_model.withdraw_denies(d, rn_move_budget[d] - rn_path[d].denies);
      rn_overtaken_checked++;
      if (rn_path[d].overtakes() == 1) rn_overtaken_once++;
      else rn_overtaken_twice++;
      if (rn_path_after_deny[d]) rn_overtaken_after_deny++;
      rn_trace($sformatf("%s overtaken %0d times%s, path of the cancel rules: %s", dom_name(d),
                         rn_path[d].overtakes(), rn_path_after_deny[d] ? " after a deny" : "",
                         log_string(d)));
    end
  endfunction

  // Every domain's log against the model, then a fresh start for the next window
  static function void compare_logs(string what);
    resolve_paths();
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (rn_log_unsure[d]) begin
      end else if (rn_path[d] != null) begin
        check(rn_path_ok[d], $sformatf("%s: %s overtaken, %s: events [%s ] fit no path of the cancel rules",
                                       what, dom_name(d), rn_path[d].describe(), log_string(d)));
      end else begin
        void'(shp_ref_model::compare_log(d, rn_expected[d], what));
      end
      rn_expected[d].delete();
      rn_path[d]       = null;
      rn_move_start[d] = 0;
    end
    clear_all_logs();
    rn_log_unsure     = '0;
    rn_paths_resolved = 1'b0;
    // Every domain has settled before a comparison, so nothing is still moving
    rn_moving = '0;
  endfunction

  static function logic [VCODE_W-1:0] vreg_code(int r);
    case (r)
      0: return g_vreg[0].u_vreg.applied_code;
      1: return g_vreg[1].u_vreg.applied_code;
      default: return g_vreg[2].u_vreg.applied_code;
    endcase
  endfunction


  // PD_ERR DOMAIN and SRC come from one of the events since the last clear
  static task rn_check_pd_err_fields(string what);
    logic [31:0] data;
    reg_read(REG_PD_ERR, data);
    check(rn_model.pd_err_fields_fit(data),
          $sformatf("random %s: PD_ERR DOMAIN %0d SRC %0d, model events%s", what, data[20:16], data[9:8],
                    rn_model.pd_err_expected()));
  endtask

  // A device that holds its quiesce past LPI_TIMEOUT: LPI_ERR and the interrupt, the request
  // stays up and the power-down completes once the device accepts
  static task rn_stall_quiesce(int d);
    logic [31:0] limit;
    reg_read(REG_LPI_TIMEOUT, limit);
    qdev_mode[d] = QDEV_STALL;
    rn_lpi_stalled[d] = 1'b1;
    rn_model.lpi_timeout(d);
    rn_trace($sformatf("%s holds its quiesce past LPI_TIMEOUT of %0d us", dom_name(d), limit));
    rn_stall_release(d, limit);
  endtask

  // CHECK EVERY PREDICTED REGISTER AND LOG
  static task rn_check_reg(logic [APB_ADDR_W-1:0] addr, logic [31:0] expected, logic [31:0] mask,
                              string what);
    logic [31:0] data;
    reg_read(addr, data);
    check((data & mask) === (expected & mask),
          $sformatf("random %s: read 'h%03h = 'h%08h, model 'h%08h under mask 'h%08h", what, addr,
                    data, expected, mask));
  endtask

  static task rn_check_state(string what);
    logic [31:0] expected;
    logic [31:0] unsure;
    rn_checks_done++;
    rn_trace($sformatf("checkpoint %s", what));
    resolve_paths();
    rn_check_reg(REG_PD_TARGET, 32'(rn_model.power.target), 32'hFF_FFFF, what);
    rn_check_reg(REG_PD_FAULT, 32'(rn_model.faulted), 32'hFF_FFFF, what);
    rn_check_reg(REG_RST_CAUSE, 32'(rn_model.cause), 32'h7, what);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      expected = {23'd0, rn_model.power.target[d], 4'd0, 4'(rn_final_state(d))};
      rn_check_reg(REG_PD_STAT0 + APB_ADDR_W'(4 * d), expected, 32'h10F, what);
    end
    rn_check_reg(REG_PD_ERR, rn_model.pd_err, 32'hF, what);
    rn_check_pd_err_fields(what);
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
      rn_check_reg(REG_CLK_STAT0 + APB_ADDR_W'(4 * c), rn_model.clk_stat(c), 32'hF_7F07, what);
    end
    rn_check_reg(REG_CLK_FAIL, 32'(rn_model.clk_fail), 32'h3FFF, what);
    rn_check_reg(REG_LOCK, 32'(rn_model.lock), 32'hF, what);
    rn_check_reg(REG_FAILOVER_DIV, 32'(rn_model.failover_div), 32'h7F, what);
    rn_check_reg(REG_LPI_ERR, 32'(rn_model.lpi_err), 32'hFF_FFFF, what);
    rn_check_reg(REG_LPI_FORCED, 32'(rn_model.lpi_forced), 32'hFF_FFFF, what);
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (rn_model.vcode_sure[r] && rn_avs && r != RAIL_SOC) begin
        avs_random_code_check(r, rn_model.vcode[r], what);
      end else if (rn_model.vcode_sure[r]) begin
        check(vreg_code(r) == rn_model.vcode[r],
              $sformatf("random %s: rail %0d regulator at code %0d, model %0d", what, r,
                        vreg_code(r), rn_model.vcode[r]));
      end
    end
    rn_check_reg(REG_THERM_STAT, rn_model.therm_stat(), 32'hFF_FFFF, what);
    rn_check_reg(REG_IRQ_STATUS, 32'(rn_model.irq_status), ~32'(rn_model.irq_unsure) & 32'h3FF,
                 what);
    check(irq === 1'b0, $sformatf("random %s: irq_o high with IRQ_ENABLE clear", what));

    // Two running clocks at the model's frequency
    rn_check_clock(rn_pick(0, NUM_CLOCKS - 1), what);
    rn_check_clock(rn_pick(0, NUM_CLOCKS - 1), what);

    // Logs
    compare_logs($sformatf("random %s", what));

    // Clear every flag so that the next window starts from zero
    reg_write(REG_PD_ERR, 32'hF);
    reg_write(REG_PD_DONE, 32'hFF_FFFF);
    reg_write(REG_DVFS_ERR, 32'hFFF);
    reg_write(REG_DVFS_DONE, 32'h7);
    reg_write(REG_LPI_ERR, 32'hFF_FFFF);
    reg_write(REG_LPI_FORCED, 32'hFF_FFFF);
    reg_write(REG_IRQ_STATUS, 32'h3FF);
    rn_check_reg(REG_PD_ERR, 32'h0, 32'hF, {what, ", PD_ERR after its clear"});
    rn_check_reg(REG_DVFS_ERR, 32'h0, 32'hFFF, {what, ", DVFS_ERR after its clear"});
    rn_model.clear_pd_err(32'h1F);
    rn_model.lpi_err          = '0;
    rn_model.lpi_forced       = '0;
    rn_model.pd_done          = '0;
    rn_model.dvfs_err         = '0;
    rn_model.dvfs_done        = '0;
    rn_model.pd_done_unsure   = '0;
    rn_model.dvfs_done_unsure = '0;
    rn_model.clear_irq('1);
    if (rn_droop) droop_random_check(what);
    if (rn_pcap) pcap_random_check(what);
  endtask

  // A gated clock makes no edge; a running one is measured over at least eight periods
  static task rn_check_clock(int unsigned c, string what);
    real     expected;
    real     seen;
    realtime window;
    // droops and cap levels stretch the COMPUTE clocks at any time of their runs
    if ((rn_droop || rn_pcap) && clk_rail(c) == RAIL_COMPUTE && !rn_model.gated(c)) return;
    expected = rn_model.clock_mhz(c, shp_ref_clock::src_mhz(SRC_RO, ck_env));
    window   = 8.0 * 1000.0 / expected * 1ns;
    if (window < 1us) window = 1us;
    if (rn_model.gated(c)) begin
      ck_check_stopped(c, window, $sformatf("random %s", what));
    end else begin
      ck_measure(c, window, seen);
      check(shp_ref_clock::close(seen, expected, 0.01),
            $sformatf("random %s: clock %0d runs at %0.3f MHz, model %0.3f MHz (CLK_CFG src %s div %0d)",
                      what, c, seen, expected, rn_model.clk_src[c].name(), rn_model.clk_div[c]));
    end
  endtask

  // OPERATIONS
  // Masks lean on the clusters and their memories, so that most requests are valid
  static function dom_vec_t rn_mask();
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

  // Some requests overtake the one before (a quarter, most in random_overtake). A domain that
  // both move ends at its target; its PD_DONE depends on where the second request caught it,
  // and its events must follow one of the cancel rules' paths
  // A mask that the power rules accept, built one domain at a time
  static function dom_vec_t rn_valid_mask(bit power_off);
    dom_vec_t mask;
    dom_vec_t candidate;
    int unsigned d;
    mask = '0;
    for (int i = 0; i < 4; i++) begin
      d = rn_chance(80) ? rn_pick(0, 15) : rn_pick(16, 23);
      candidate = power_off ? rn_model.power.target & ~(mask | (dom_vec_t'(1) << d))
                            : rn_model.power.target | mask | (dom_vec_t'(1) << d);
      if (rn_model.power.judge(candidate) == shp_ref_model::VERDICT_ACCEPT) mask[d] = 1'b1;
    end
    return mask;
  endfunction

  // A settled request overtaken by its reverse, then part of it by a second reverse, so that
  // some domains are overtaken once and some twice
  static task rn_op_overtake_burst();
    bit       power_off;
    dom_vec_t part;
    dom_vec_t candidate;
    power_off = rn_chance(50);
    rn_power_request(rn_valid_mask(power_off), power_off);
    if (rn_moving == '0) return;
    rn_power_request(rn_moving, !power_off, 1'b1);
    part = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (!rn_moving[d] || !rn_chance(50)) continue;
      candidate = power_off ? rn_model.power.target & ~(part | (dom_vec_t'(1) << d))
                            : rn_model.power.target | part | (dom_vec_t'(1) << d);
      if (rn_model.power.judge(candidate) == shp_ref_model::VERDICT_ACCEPT) part[d] = 1'b1;
    end
    if (part != '0) rn_power_request(part, power_off, 1'b1);
  endtask

  // STEERED OVERTAKES
  // Kinds of overtake that neither the checked logs nor an open path of this window hold yet
  static function void rn_overtakes_missing(output bit once, output bit twice, output bit after_deny);
    once       = rn_overtaken_once == 0;
    twice      = rn_overtaken_twice == 0;
    after_deny = rn_overtaken_after_deny == 0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (rn_path[d] == null || rn_log_unsure[d]) continue;
      if (rn_path[d].overtakes() == 1) once = 1'b0;
      else twice = 1'b0;
      if (rn_path_after_deny[d]) after_deny = 1'b0;
    end
  endfunction

  // Domains that a request may move on their own, at rest at their pins and with no open path or
  // fault in this window
  static function dom_vec_t rn_steer_options(bit power_off);
    dom_vec_t options;
    dom_vec_t candidate;
    options = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (rn_path[d] != null || rn_log_unsure[d] || rn_model.faulted[d]) continue;
      if (rn_model.power.target[d] != power_off || !rn_pins_at_rest(d, power_off)) continue;
      candidate = rn_model.power.target ^ (dom_vec_t'(1) << d);
      if (rn_model.power.judge(candidate) == shp_ref_model::VERDICT_ACCEPT) options[d] = 1'b1;
    end
    return options;
  endfunction

  static function int rn_pick_domain(dom_vec_t options);
    int unsigned skip;
    skip = rn_pick(0, $countones(options) - 1);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (!options[d]) continue;
      if (skip == 0) return d;
      skip--;
    end
    return -1;
  endfunction

  // Ordered pin events of a domain logged in this window
  static function int unsigned rn_pin_count(int d);
    int unsigned count;
    count = 0;
    for (int i = 0; i < event_log[d].size(); i++) begin
      if (shp_ref_model::ordered_kind(event_log[d][i].kind)) count++;
    end
    return count;
  endfunction

  // An ordered pin event of one of the kinds given, at or past ordered index from
  static function bit rn_pin_seen(int d, int unsigned from, bit [31:0] kinds);
    int unsigned count;
    count = 0;
    for (int i = 0; i < event_log[d].size(); i++) begin
      if (!shp_ref_model::ordered_kind(event_log[d][i].kind)) continue;
      if (count >= from && kinds[event_log[d][i].kind]) return 1'b1;
      count++;
    end
    return 1'b0;
  endfunction

  // Domain at rest for a target, as its pins show it
  static function bit rn_pins_at_rest(int d, bit on);
    if (on) return qreqn[d] === 1'b1 && iso_en[d] === 1'b0 && sw_main_en[d] === 1'b1;
    return sw_trickle_en[d] === 1'b0 && sw_main_en[d] === 1'b0 && iso_en[d] === 1'b1;
  endfunction

  static task rn_wait_pins(int d, int unsigned from, bit [31:0] kinds, bit rest_ends, bit on,
                           string what);
    realtime deadline;
    deadline = $realtime + RN_STEER_WAIT_NS * 1ns;
    while (!rn_pin_seen(d, from, kinds) && !(rest_ends && rn_pins_at_rest(d, on))
           && $realtime < deadline) begin
      wait_ref(1);
    end
    rn_trace($sformatf("%s %s at its pins", dom_name(d),
                       $realtime < deadline ? what : "not seen in time,"));
  endtask

  // A burst aimed at the overtakes still missing. Each reverse waits for the watched domain's
  // pins: the first for its device's deny or the start of its move, the second for the turn.
  static task rn_op_overtake_steered(bit once, bit twice, bit after_deny);
    bit          power_off;
    dom_vec_t    options;
    dom_vec_t    mask;
    dom_vec_t    candidate;
    int          watched;
    int          other;
    int unsigned mark;
    bit [31:0]   kinds;

    power_off = after_deny || rn_chance(50);
    options   = rn_steer_options(power_off);
    if (options == '0) begin
      power_off = !power_off;
      options   = rn_steer_options(power_off);
    end
    if (options == '0) return;
    watched = rn_pick_domain(options);
    mask    = dom_vec_t'(1) << watched;

    // A second domain keeps out of the second reverse, so it ends overtaken once
    options[watched] = 1'b0;
    if (options != '0 && (once || rn_chance(50))) begin
      other     = rn_pick_domain(options);
      candidate = rn_model.power.target ^ (mask | (dom_vec_t'(1) << other));
      if (rn_model.power.judge(candidate) == shp_ref_model::VERDICT_ACCEPT) mask[other] = 1'b1;
    end
    rn_trace($sformatf("steered burst on %s, once %0d twice %0d after a deny %0d", dom_name(watched),
                       once, twice, after_deny));
    mark = rn_pin_count(watched);
    rn_power_request(mask, power_off, 1'b0, power_off && after_deny ? dom_vec_t'(1) << watched : '0);
    if (!rn_moving[watched]) return;

    // First reverse, once the device has denied (QREQn back high) or the move has begun
    kinds = '1;
    if (power_off && after_deny && rn_move_budget[watched] != 0) kinds = 32'(1) << EV_QREQ_HI;
    rn_wait_pins(watched, mark, kinds, 1'b0, 1'b0, kinds == '1 ? "on its way" : "denied");
    mark = rn_pin_count(watched);
    rn_power_request(rn_moving, !power_off, 1'b1);
    if (!twice && (mask == dom_vec_t'(1) << watched || rn_chance(50))) return;

    // Second reverse on the watched domain, once its pins follow the first. A move back to
    // NORMAL after a deny is already at rest, so rest ends the wait as well.
    if (power_off) kinds = (32'(1) << EV_QREQ_HI) | (32'(1) << EV_ISO_OFF) | (32'(1) << EV_TRICKLE_ON);
    else kinds = (32'(1) << EV_QREQ_LO) | (32'(1) << EV_MAIN_OFF) | (32'(1) << EV_TRICKLE_OFF);
    rn_wait_pins(watched, mark, kinds, 1'b1, power_off, "turned back");
    rn_power_request(dom_vec_t'(1) << watched, power_off, 1'b1);
  endtask

  static task rn_op_power();
    bit overlap;
    bit once;
    bit twice;
    bit after_deny;
    if (rn_overtake_required && !rn_slow && rn_chance(50)) begin
      rn_overtakes_missing(once, twice, after_deny);
      if (once || twice || after_deny) rn_op_overtake_steered(once, twice, after_deny);
      else rn_op_overtake_burst();
      return;
    end
    overlap = rn_chance(rn_overlap_percent) && !rn_slow;
    if (overlap && rn_moving != '0 && rn_chance(60)) begin
      rn_power_request(rn_moving, !rn_last_power_off, 1'b1);
    end else begin
      rn_power_request(rn_mask(), rn_chance(50), overlap);
    end
  endtask

  static task rn_devices_accept();
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      qdev_mode[d]        = QDEV_ACCEPT;
      qdev_deny_budget[d] = -1;
    end
  endtask

  static task rn_power_request(dom_vec_t mask, bit power_off, bit overlap = 1'b0,
                              dom_vec_t must_deny = '0);
    dom_vec_t               previous;
    dom_vec_t               candidate;
    dom_vec_t               rn_faulted_before;
    shp_ref_model::verdict_e verdict;
    logic [31:0]            err;
    bit                     path_was_on;
    bit                     path_was_off;
    bit                     path_ret;
    bit                     path_saved;

    // Otherwise the previous request ends first, so each domain moves at most once per request
    if (!overlap) begin
      rn_wait_domains("before a power request");
      rn_devices_accept();
      rn_moving = '0;
    end
    previous  = rn_model.power.target;
    candidate = power_off ? previous & ~mask : previous | mask;
    rn_faulted_before = rn_model.faulted;
    verdict   = rn_model.pd_request(power_off, mask);
    rn_trace($sformatf("%s 'h%06h, model %s, target 'h%06h", power_off ? "PD_REQ_SET" : "PD_REQ_CLR",
                       mask, verdict.name(), rn_model.power.target));
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      shp_ref_model::event_list_t events;
      if (overlap && rn_moving[d] && previous[d] != rn_model.power.target[d]) begin
        rn_model.pd_done_unsure[d] = 1'b1;
        rn_model.irq_unsure[IRQ_PD_DONE] = 1'b1;
        rn_overlaps++;
        if (rn_model.faulted[d] || rn_log_unsure[d]
            || (rn_path[d] != null && rn_expected[d].size() > rn_alt_at[d])) begin
          // A switch fault has no cancel path, and a second overtaken movement in one window
          // has no place for its path, so only the final state is predicted
          rn_log_unsure[d] = 1'b1;
        end else begin
          if (rn_path[d] == null) begin
            // The simulation model of Verilator hands a negated bit-select to a bit argument of
            // new() unmasked, so each flag goes through a variable of its own
            path_was_on  = previous[d];
            path_was_off = !previous[d];
            path_ret     = rn_model.power.ret_en[d];
            path_saved   = rn_model.power.saved[d];
            rn_path[d] = new(path_was_off, path_was_on, path_ret, path_saved, rn_move_budget[d]);
            rn_path_after_deny[d] = 1'b0;
            rn_alt_at[d] = rn_move_start[d];
            while (rn_expected[d].size() > rn_alt_at[d]) void'(rn_expected[d].pop_back());
          end
          rn_path[d].overtake(rn_model.power.target[d]);
          if (qdev_denies[d] > rn_move_denied[d]) rn_path_after_deny[d] = 1'b1;
          rn_moving[d] = 1'b1;
          continue;
        end
      end
      if (previous[d] != rn_model.power.target[d]
          || (previous[d] && rn_faulted_before[d] && !power_off && mask[d])) begin
        rn_move_start[d]  = rn_expected[d].size();
        rn_move_budget[d] = 0;
        rn_move_denied[d] = qdev_denies[d];
      end
      if (previous[d] && !rn_model.power.target[d]) begin
        // Some devices deny a few times before they accept
        if (!overlap && !rn_faulted_before[d] && (rn_chance(rn_deny_percent) || must_deny[d])) begin
          qdev_mode[d]        = QDEV_DENY;
          qdev_deny_budget[d] = rn_pick(1, 3);
          rn_move_budget[d]   = qdev_deny_budget[d];
          for (int i = 0; i < qdev_deny_budget[d]; i++) begin
            shp_ref_model::event_list_t denial;
            denial = rn_model.power.denied(d);
            foreach (denial[j]) rn_expected[d].push_back(denial[j]);
            rn_model.denied(d);
          end
          rn_denies += qdev_deny_budget[d];
        end
        events = rn_faulted_before[d] ? events : rn_model.power.power_down(d);
        if (!overlap && rn_slow && !rn_faulted_before[d] && qdev_mode[d] == QDEV_ACCEPT && rn_chance(20)) begin
          rn_stall_quiesce(d);
        end
        rn_moving[d] = 1'b1;
      end else if (rn_model.power.target[d] && (!previous[d] || (rn_faulted_before[d] && !power_off && mask[d]))) begin
        events = rn_model.up_events(d);
        rn_moving[d] = 1'b1;
      end
      foreach (events[i]) rn_expected[d].push_back(events[i]);
    end

    // Devices are set up before the write, because a quiesce starts a few cycles after it
    rn_last_power_off = power_off;
    reg_write(power_off ? REG_PD_REQ_SET : REG_PD_REQ_CLR, 32'(mask));
    rn_check_reg(REG_PD_TARGET, 32'(rn_model.power.target), 32'hFF_FFFF, "power request");
    reg_read(REG_PD_ERR, err);
    check((err & 32'h3) == (rn_model.pd_err & 32'h3),
          $sformatf("random %s of 'h%06h: PD_ERR 'h%08h, model flags 'h%0h",
                    power_off ? "PD_REQ_SET" : "PD_REQ_CLR", mask, err, rn_model.pd_err & 32'h3));
    if (verdict != shp_ref_model::VERDICT_ACCEPT) begin
      check(err[9:8] == 2'd0, $sformatf("random: rejected request with PD_ERR.SRC %0d", err[9:8]));
      check(err[20:16] == rn_model.error_domain(verdict, candidate),
            $sformatf("random: rejected request with PD_ERR.DOMAIN %0d, model %0d", err[20:16],
                      rn_model.error_domain(verdict, candidate)));
    end
    rn_op_count[0]++;
  endtask

  static task rn_op_opp();
    logic [31:0] word;
    if (rn_chance(85)) word = rn_pick(0, 7);
    else if (rn_chance(50)) word = rn_pick(8, 15);
    else word = (32'(rn_pick(1, 255)) << rn_pick(3, 24)) | rn_pick(0, 7);
    rn_opp_request(rn_pick(0, NUM_RAILS - 1), word);
  endtask

  static task rn_opp_request(int unsigned r, logic [31:0] word);
    bit          err;
    rn_wait_rail(r, "before OPP_REQ");
    if (r == RAIL_NOC) rn_wait_domains("before a NOC OPP_REQ");
    u_apb.write(REG_OPP_REQ0 + APB_ADDR_W'(4 * r), word, err);
    rn_trace($sformatf("OPP_REQ[%0d] = 'h%0h", r, word));
    check(err == !rn_model.opp_request(r, word),
          $sformatf("random: OPP_REQ[%0d] = 'h%08h answered PSLVERR %0d", r, word, err));
    rn_op_count[1]++;
  endtask

  static task rn_op_clock();
    int unsigned c;
    int unsigned src;
    int unsigned div;
    logic [31:0] word;
    bit          legal;
    bit          err;
    bit          strict;
    real         source_ns;
    real         narrowest;
    realtime     generic;
    c   = rn_pick(0, NUM_CLOCKS - 1);
    src = rn_chance(30) ? int'(rn_model.clk_src[c]) : rn_pick(0, 7);
    if (rn_chance(70)) div = rn_pick(1, 8);
    else if (rn_chance(70)) div = rn_pick(9, 64);
    else div = rn_chance(50) ? 0 : rn_pick(65, 127);

    // SYS stays fast enough for the bus: RO or PLL3 undivided or halved, or REF undivided
    if (c == C_SYS && shp_ref_system::clk_cfg_legal(c, {17'd0, 7'(div), 5'd0, 3'(src)})) begin
      if (src == SRC_REF) div = 1;
      else div = rn_pick(1, 2);
    end
    word = {17'd0, 7'(div), 5'd0, 3'(src)};
    legal = shp_ref_system::clk_cfg_legal(c, word) && !rn_model.locked(0);

    // The rail's PLL is selected only while the rail is idle
    if (legal && shp_ref_system::rail_pll_src(src)) begin
      rn_wait_rail(clk_rail(c), "before a PLL select");
    end
    // A divider change alone on a running slice: no phase may be shorter than the narrower of
    // the old and new divided phases, because the new value is taken at the end of a period
    strict = legal && c != C_SYS && src == rn_model.clk_src[c] && div != rn_model.clk_div[c]
             && !rn_model.gated(c) && !rn_clock_moving(c)
             && !(rn_model.therm.throttle() && clk_rail(c) == RAIL_COMPUTE);
    if (strict) begin
      // A switch still in flight may legally show half-period phases of its source
      rn_wait_slice(c, "before a divider change");
      source_ns  = 1000.0 / (rn_model.clock_mhz(c, shp_ref_clock::src_mhz(SRC_RO, ck_env))
                             * real'(rn_model.clk_div[c]));
      generic    = clk_min_pulse[c];
      narrowest  = rn_phase_ns(source_ns, rn_model.clk_div[c]);
      if (rn_phase_ns(source_ns, div) < narrowest) narrowest = rn_phase_ns(source_ns, div);
      clk_min_pulse[c] = narrowest * 0.98 * 1ns;
    end

    u_apb.write(REG_CLK_CFG0 + APB_ADDR_W'(4 * c), word, err);
    rn_trace($sformatf("CLK_CFG[%0d] = src %0d div %0d%s", c, src, div,
                       strict ? " (divider change checked)" : ""));
    check(err == !rn_model.clk_cfg(c, word),
          $sformatf("random: CLK_CFG[%0d] = 'h%08h answered PSLVERR %0d", c, word, err));

    if (strict) begin
      rn_wait_slice(c, "after a divider change");
      #(2.0 * source_ns * real'(div) * 1ns);
      clk_min_pulse[c] = generic;
      rn_op_count[9]++;
    end
    rn_op_count[2]++;
  endtask

  static function bit rn_clock_moving(int unsigned c);
    if (clk_domain(c) >= NUM_DOMAINS) return 1'b0;
    return rn_moving[clk_domain(c)];
  endfunction

  // Narrowest phase of a divided clock: half a source period undivided, else the shorter half
  static function real rn_phase_ns(real source_ns, int unsigned div);
    if (div <= 1) return source_ns / 2.0;
    return source_ns * real'(div / 2);
  endfunction

  // Ramp one sensor to a new code in steps of a few samples each
  static task rn_op_therm();
    int unsigned s;
    int          target;
    int          start;
    int          steps;
    int          warn;
    int          crit;
    int          hyst;
    opp_idx_t    caps_before[NUM_RAILS];
    s    = rn_pick(0, NUM_SENSORS - 1);
    warn = int'(rn_model.therm.trip[s].warn);
    crit = int'(rn_model.therm.trip[s].crit);
    hyst = int'(rn_model.therm.trip[s].hyst);

    // Codes stay clear of each threshold and its clear level by more than the filter floor
    if (rn_crit && !rn_model.hot && rn_chance(30) && crit + 16 < 'hFFF) begin
      target = rn_pick(crit + 16, crit + 128 < 'hFFF ? crit + 128 : 'hFFF);
    end else if (rn_chance(50) && crit - hyst - 16 > warn + 16) begin
      target = rn_pick(warn + 16, crit - hyst - 16);
    end else begin
      target = rn_pick(256, warn - hyst - 16);
    end

    // Caps and a hot shutdown land on settled rails and domains, so their outcome is exact
    rn_wait_rails("before a sensor ramp");
    rn_wait_domains("before a sensor ramp");
    rn_model.caps(caps_before);
    start = int'(rn_code[s]);
    steps = rn_pick(2, 6);
    for (int i = 1; i <= steps; i++) begin
      ck_set_sensor(s, start + (target - start) * i / steps);
      wait_sys(64 * rn_pick(1, 3));
    end
    rn_code[s] = TEMP_W'(target);
    rn_trace($sformatf("sensor %0d ramped from 'h%03h to 'h%03h in %0d steps", s, start, target, steps));
    wait_sys(64 * 32);
    rn_therm_outcome(s, caps_before);
    rn_op_count[3]++;
  endtask

  // Warn caps and a crit's hot shutdown, once the sensor has settled
  static task rn_therm_outcome(int unsigned s, opp_idx_t caps_before[NUM_RAILS]);
    dom_vec_t previous;
    bit       crit;

    // The cap moves at the sample, microseconds before a hot shutdown has powered anything down,
    // so a NOC relock it starts still meets MEMCTL_PHY running
    crit = rn_model.sensor_settled(s, rn_code[s]);
    rn_model.caps_changed(caps_before);
    if (crit) begin
      rn_trace($sformatf("sensor %0d in crit: hot shutdown", s));
      previous = rn_model.hot_shutdown();
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        shp_ref_model::event_list_t events;
        if (previous[d]) begin
          events = rn_model.power.power_down(d);
          foreach (events[i]) rn_expected[d].push_back(events[i]);
        end
      end
      rn_op_count[8]++;

      // The rails stay parked until the cold boot, so the shutdown is checked here and the next
      // operation is that boot
      rn_wait_domains("after a hot shutdown");
      rn_check_reg(REG_PD_TARGET, 32'h0, 32'hFF_FFFF, "hot shutdown");
      rn_check_reg(REG_RST_CAUSE, 32'(CAUSE_THERMAL), 32'h7, "hot shutdown");
      rn_check_reg(REG_SYS_STAT, 32'h200, 32'h200, "hot shutdown");
      rn_check_reg(REG_THERM_STAT, rn_model.therm_stat(), 32'hFF_FFFF, "hot shutdown");
      compare_logs("hot shutdown");
    end
  endtask

  // New trip points for one sensor. Every level stays clear of the held code by more than the
  // filter floor; without the crit set, crit stays above the code.
  static function bit rn_clear_of(int code, int level);
    return code > level + 24 || code < level - 24;
  endfunction

  static task rn_op_trip();
    int unsigned s;
    int          code;
    int          warn;
    int          crit;
    int          hyst;
    bit          found;
    logic [31:0] word;
    bit          err;
    opp_idx_t    caps_before[NUM_RAILS];
    s     = rn_pick(0, NUM_SENSORS - 1);
    code  = int'(rn_code[s]);
    found = 1'b0;
    for (int attempt = 0; attempt < 16 && !found; attempt++) begin
      warn  = rn_pick('h300, 'hD00);
      crit  = warn + rn_pick('h80, 'h300);
      hyst  = rn_pick('h10, 'h80);
      found = crit <= 'hFF0 && rn_clear_of(code, warn) && rn_clear_of(code, warn - hyst)
              && rn_clear_of(code, crit) && rn_clear_of(code, crit - hyst)
              && ((rn_crit && !rn_model.hot) || code < crit - hyst - 24);
    end
    if (!found) return;

    rn_wait_rails("before a trip change");
    rn_wait_domains("before a trip change");
    rn_model.caps(caps_before);
    word = {8'(hyst), 12'(crit), 12'(warn)};
    u_apb.write(REG_THERM_TRIP0 + APB_ADDR_W'(4 * s), word, err);
    rn_trace($sformatf("THERM_TRIP[%0d] = warn 'h%03h crit 'h%03h hyst 'h%02h, code 'h%03h", s, warn,
                       crit, hyst, code));
    check(err == rn_model.locked(2),
          $sformatf("random: THERM_TRIP[%0d] = 'h%08h answered PSLVERR %0d with LOCK 'h%0h", s, word,
                    err, rn_model.lock));
    if (err) return;
    rn_model.trip_written(s, word);
    wait_sys(64 * 4);
    rn_therm_outcome(s, caps_before);
    rn_op_count[7]++;
  endtask

  // Sensors back below every clear level, as before a reboot after a hot shutdown
  static task rn_cool_sensors();
    for (int s = 0; s < NUM_SENSORS; s++) begin
      if (rn_code[s] >= rn_model.therm.trip[s].warn - rn_model.therm.trip[s].hyst - 16) begin
        rn_code[s] = 12'h200;
        ck_set_sensor(s, 'h200);
      end
    end
    wait_sys(64 * 32);
    rn_trace("sensors cooled");
  endtask

  // Resets in mid-traffic, with an APB access in the first cycle the reset allows
  static task rn_op_reset();
    int unsigned kind;
    logic [31:0] data;
    bit          err;
    bit          cold;
    rst_cause_e  cause;
    kind = rn_pick(0, 4);
    cold = kind >= 3 || rn_model.hot;

    // A reset would force a held quiesce, so the held ones finish first
    while (rn_lpi_stalled != '0) wait_sys(64);

    // A hot shutdown ends in a cold boot: the thermal one once the sensors are cool and the wake
    // pin has risen, or a software cold reset or a brownout
    if (rn_model.hot) begin
      rn_cool_sensors();
      kind = rn_pick(3, 5);
    end
    for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b1;
    if (rn_droop) droop_random_reset(cold);
    if (rn_pcap) pcap_random_reset(cold);

    // A warm reset quiesces every NORMAL domain but HOST; one still moving may or may not be in
    if (!cold) begin
      rn_log_unsure |= rn_moving;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (d != D_HOST && rn_model.final_state(d) == PD_NORMAL && !rn_moving[d]) begin
          rn_expected[d].push_back(EV_QREQ_LO);
          rn_expected[d].push_back(EV_QACCEPT);
          rn_expected[d].push_back(EV_QREQ_HI);
        end
      end
    end

    rn_trace($sformatf("reset kind %0d (0 warm, 1 watchdog, 2 debug, 3 cold, 4 brownout, 5 wake after a hot shutdown)",
                       kind));
    case (kind)
      0: begin
        cause = CAUSE_SW;
        u_apb.write(REG_RST_REQ, 32'(RST_REQ_WARM), err);
        check(!err, "random: RST_REQ warm refused");
      end
      1: begin
        cause = CAUSE_WDOG;
        wdog_req = 1'b1;
        wait_ref(rn_pick(2, 6));
        wdog_req = 1'b0;
      end
      2: begin
        cause = CAUSE_DEBUG;
        dbg_req = 1'b1;
        wait_ref(rn_pick(2, 6));
        dbg_req = 1'b0;
      end
      3: begin
        cause = CAUSE_SW;
        u_apb.write(REG_RST_REQ, 32'(RST_REQ_COLD), err);
        check(!err, "random: RST_REQ cold refused");
      end
      4: begin
        cause = CAUSE_BROWNOUT;
        brownout = 1'b1;
        wait_ref(rn_pick(3, 20));
        brownout = 1'b0;
      end
      default: begin
        cause = CAUSE_THERMAL;
        wake_pin = 1'b1;
        wait_ref(rn_pick(2, 6));
        wake_pin = 1'b0;
      end
    endcase

    if (cold) begin
      // The read is issued while the core is held, so it completes in the first cycle allowed
      rn_wait_mgmt_reset(1'b0);
      wait_ref(2);
      clear_all_logs();
      u_apb.read_now(REG_ID, data, err);
      check(!err && data == shp_ref_system::ID_VALUE,
            $sformatf("random: first read after a cold reset 'h%08h err %0d", data, err));
      rn_model.reset_cold();
      rn_model.cause = cause;
      rush_limit_tb  = RUSH_LIMIT_MAX;
      if (rn_slow) rn_timeouts_off();
      rn_after_cold_boot();
      if (rn_slow) rn_timeouts_on();
    end else begin
      rn_wait_mgmt_reset(1'b0);
      rn_wait_mgmt_reset(1'b1);
      u_apb.read_now(REG_RST_CAUSE, data, err);
      check(!err && data[2:0] == 3'(cause),
            $sformatf("random: RST_CAUSE 'h%0h after a warm reset, expected %s", data, cause.name()));
      rn_model.cause = cause;
      if (rn_droop) u_ref_droop.resume();
    end
    for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b0;
    rn_op_count[4]++;
  endtask

  // A source stops and restarts; a slice on it may be moved away while it is stopped
  static task rn_op_source();
    int unsigned p;
    int unsigned moved;
    logic [31:0] word;
    bit          err;
    rn_wait_domains("before a source stop");
    rn_wait_rails("before a source stop");

    // The source under SYS stays up, because sys_clk cannot leave it on its own
    p = rn_pick(0, NUM_PLLS - 1);
    if (rn_model.clk_src[C_SYS] == SRC_PLL3 && p == 3) p = rn_pick(0, 2);
    if (p == 1 && !rn_model.active_pll) p = 0;
    if (p == 0 && rn_model.active_pll) p = 1;
    ck_pll_stop(p, rn_chance(50));
    rn_trace($sformatf("PLL%0d stopped", p));
    wait_sys(rn_pick(20, 400));

    if (rn_chance(70)) begin
      moved = NUM_CLOCKS;
      for (int c = 1; c < NUM_CLOCKS; c++) begin
        if (rn_model.stat_src(c) == clk_src_e'(SRC_PLL0 + p) && moved == NUM_CLOCKS) moved = c;
      end
      if (moved != NUM_CLOCKS) begin
        word = {17'd0, 7'(rn_pick(1, 4)), 5'd0, 3'(rn_chance(50) ? SRC_RO : SRC_REF)};
        u_apb.write(REG_CLK_CFG0 + APB_ADDR_W'(4 * moved), word, err);
        check(err == !rn_model.clk_cfg(moved, word),
              $sformatf("random: CLK_CFG[%0d] = 'h%08h off a stopped PLL%0d answered PSLVERR %0d",
                        moved, word, p, err));
        rn_wait_slices($sformatf("leaving stopped PLL%0d", p));
      end
    end
    wait_sys(rn_pick(20, 400));
    ck_pll_resume(p);
    rn_op_count[5]++;
  endtask

  // A PLL with its meter on stops for longer than two meter windows: every slice that runs on
  // it fails over to the RO with FAILOVER_DIV until firmware clears CLK_FAIL.

  static task rn_op_failover();
    int unsigned p;
    int unsigned meter;
    logic [15:0] window;
    if (rn_model.locked(0)) return;
    rn_wait_domains("before a metered source stop");
    rn_wait_rails("before a metered source stop");
    p = rn_model.active_pll ? 1 : 0;
    if (rn_chance(50)) p = rn_model.clk_src[C_SYS] == SRC_PLL3 ? 2 : rn_pick(2, 3);
    meter = 1 + p;

    // The window is not what is checked here, so the meter runs on a short one and gets its
    // own window back once it is off again. The reset limits flag only a lost clock.
    window = rn_model.mon_window[meter];
    reg_write(REG_MON_WINDOW0 + APB_ADDR_W'(16 * meter), RN_METER_WINDOW_REF);
    void'(rn_model.mon_window_write(meter, RN_METER_WINDOW_REF));
    reg_write(REG_CLKMON_EN, 32'(1) << meter);
    void'(rn_model.clkmon_en_write(32'(1) << meter));
    #(RN_METER_WINDOW_NS * 1ns);
    ck_pll_stop(p, rn_chance(50));
    rn_trace($sformatf("PLL%0d stopped under its meter", p));
    #(5 * RN_METER_WINDOW_NS / 2 * 1ns);
    ck_pll_resume(p);
    #(RN_METER_WINDOW_NS * 1ns);

    // Failure flag, interrupt and the slices held on the failover source
    rn_model.meter_failed(meter);
    rn_check_reg(REG_CLK_FAIL, 32'(rn_model.clk_fail), 32'h3FFF, "metered source stop");
    for (int c = 0; c < NUM_CLOCKS; c++) begin
      if (rn_model.failed_over(c)) begin
        rn_wait_slice(c, "failover");
        rn_check_reg(REG_CLK_STAT0 + APB_ADDR_W'(4 * c), rn_model.clk_stat(c), 32'hF_7F07, "failover");
      end
    end
    rn_check_clock(rn_pick(0, NUM_CLOCKS - 1), "failover");

    // Released by the clear, each slice goes back to its own setting
    reg_write(REG_CLK_FAIL, 32'(1) << meter);
    rn_model.clk_fail_clear(32'(1) << meter);
    rn_wait_slices("after the failover is cleared");
    reg_write(REG_CLKMON_EN, 32'h0);
    void'(rn_model.clkmon_en_write(32'h0));
    wait_ref(4);
    reg_write(REG_MON_WINDOW0 + APB_ADDR_W'(16 * meter), 32'(window));
    void'(rn_model.mon_window_write(meter, 32'(window)));
    rn_op_count[10]++;
  endtask

  // RUSH_LIMIT between 1 and 4 or refused, FAILOVER_DIV in or out of range, now and then a lock bit
  static task rn_op_rush();
    logic [31:0] word;
    bit          err;
    int unsigned pick;
    pick = rn_pick(0, 9);
    if (pick < 6) begin
      word = rn_chance(80) ? rn_pick(1, 4) : (rn_chance(50) ? rn_pick(5, 7) : 32'(rn_pick(1, 255)) << 8);
      u_apb.write(REG_RUSH_LIMIT, word, err);
      rn_trace($sformatf("RUSH_LIMIT = 'h%0h", word));
      check(err == (word > 4), $sformatf("random: RUSH_LIMIT = 'h%0h answered PSLVERR %0d", word, err));
      if (!err) rush_limit_tb = word;
    end else if (pick < 9) begin
      word = rn_chance(80) ? rn_pick(1, 64) : (rn_chance(50) ? 0 : rn_pick(65, 127));
      u_apb.write(REG_FAILOVER_DIV, word, err);
      rn_trace($sformatf("FAILOVER_DIV = %0d", word));
      check(err == !rn_model.failover_div_write(word),
            $sformatf("random: FAILOVER_DIV = %0d answered PSLVERR %0d", word, err));
    end else begin
      // Each group stays locked until the next cold reset
      word = 32'(1) << (rn_chance(50) ? 0 : 2);
      reg_write(REG_LOCK, word);
      rn_model.lock |= word[3:0];
      rn_trace($sformatf("LOCK = 'h%0h", word));
    end
    rn_op_count[6]++;
  endtask

  // TIMEOUT SETTINGS
  // Set after boot, so that the boot itself runs clean: short timeouts, then one cluster's
  // switch ack, the COMPUTE lock and one rail's regulator made later than their timeouts.
  static task rn_timeouts();
    rn_late_domain = rn_pick(0, NUM_CLUSTERS - 1);
    rn_late_stage  = rn_pick(1, 2);
    rn_late_lock   = rn_chance(50);
    rn_late_rail   = rn_pick(0, NUM_RAILS - 1);
    rn_late_noc_from = rn_pick(2, 7);
    g_pll[2].u_pll.set_late_lock(2 + rn_late_noc_from, RN_LATE_NS);
    // Only the closing ack is late, so the power-down and its wait for open chains run clean
    if (rn_late_stage == 1) sw_trickle_delay_ns[rn_late_domain] = RN_LATE_NS;
    else sw_main_delay_ns[rn_late_domain] = RN_LATE_NS;
    sw_open_delay_ns[rn_late_domain] = rn_pick(50, 1500);
    if (rn_late_lock) begin
      g_pll[0].u_pll.set_lock_ns(RN_LATE_NS);
      g_pll[1].u_pll.set_lock_ns(RN_LATE_NS);
    end
    case (rn_late_rail)
      0: g_vreg[0].u_vreg.set_settle_ns(RN_LATE_NS);
      1: g_vreg[1].u_vreg.set_settle_ns(RN_LATE_NS);
      default: g_vreg[2].u_vreg.set_settle_ns(RN_LATE_NS);
    endcase
    info($sformatf("random: late switch ack on %s stage %0d, COMPUTE lock late %0d, NOC lock late from OPP %0d, rail %0d regulator late",
                   dom_name(rn_late_domain), rn_late_stage, rn_late_lock, rn_late_noc_from, rn_late_rail));
    rn_timeouts_on();
  endtask

  // The timeout registers return to their reset values on a cold reset, and with them the
  // late answers fall back inside the limits
  static task rn_timeouts_on();
    reg_write(REG_SW_TIMEOUT, RN_SHORT_TIMEOUT_US);
    reg_write(REG_PLL_LOCK_TIMEOUT, RN_SHORT_TIMEOUT_US);
    reg_write(REG_VREG_TIMEOUT, RN_SHORT_TIMEOUT_US);
    rn_model.fault_stage[rn_late_domain]  = rn_late_stage;
    rn_model.lock_slow[RAIL_COMPUTE]      = rn_late_lock;
    rn_model.lock_late_from[RAIL_NOC]     = rn_late_noc_from;
    rn_model.vreg_slow[rn_late_rail]      = 1'b1;
  endtask

  static task rn_timeouts_off();
    for (int d = 0; d < NUM_DOMAINS; d++) rn_model.fault_stage[d] = 0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      rn_model.lock_slow[r]      = 1'b0;
      rn_model.vreg_slow[r]      = 1'b0;
      rn_model.lock_late_from[r] = NUM_OPPS;
    end
  endtask

endclass

// MAIN LOOP
// Every operation, and every checkpoint, ends within its own budget, so a hang fails quickly.
// The longest are a cold reset with its boot and a checkpoint (under 100 us each).

task automatic test_random_mix(bit crit, bit slow, int unsigned overlap_percent = 25,
                               int unsigned power_percent = 28, int unsigned deny_percent = 15,
                               bit overtake_required = 1'b0);
  int unsigned pick;
  rn_crit            = crit;
  rn_slow            = slow;
  rn_overlap_percent = overlap_percent;
  rn_power_percent   = power_percent;
  rn_deny_percent    = deny_percent;
  rn_overtake_required = overtake_required;
  if (!$value$plusargs("RN_OPS=%d", rn_ops)) rn_ops = 60;
  rn_check_every = 8;
  rn_checks_done = 0;
  rn_denies      = 0;
  rn_log_unsure  = '0;
  rn_moving      = '0;
  foreach (rn_op_count[i]) rn_op_count[i] = 0;
  for (int s = 0; s < NUM_SENSORS; s++) rn_code[s] = 12'h200;
  rn_overlaps = 0;
  rn_overtaken_checked    = 0;
  rn_overtaken_once       = 0;
  rn_overtaken_twice      = 0;
  rn_overtaken_after_deny = 0;
  rn_paths_resolved       = 1'b0;
  rn_lpi_stalled = '0;
  rn_otp_list = '0;
  if (random_steps::rn_chance(50)) rn_otp_list = random_steps::rn_mask();
  set_watchdog(RN_STEP_SYS_CYCLES, RN_STEP_REF_CYCLES);
  random_steps::rn_latencies();
  random_steps::rn_boot();
  ramp_check_en = 1'b1;
  if (slow) begin
    random_steps::rn_timeouts();

    // Each late answer is met at least once before the random mix
    random_steps::rn_power_request(dom_vec_t'(1) << rn_late_domain, 1'b1);
    random_steps::rn_power_request(dom_vec_t'(1) << rn_late_domain, 1'b0);
    random_steps::rn_opp_request(RAIL_COMPUTE, random_steps::rn_pick(1, 7));
    random_steps::rn_opp_request(RAIL_NOC, random_steps::rn_pick(rn_late_noc_from, 7));
    random_steps::rn_opp_request(rn_late_rail, random_steps::rn_pick(1, 7));
    random_steps::rn_settle("after the first timeouts");
  end

  for (int unsigned op = 0; op < rn_ops; op++) begin
    set_watchdog(RN_STEP_SYS_CYCLES, RN_STEP_REF_CYCLES);
    // Past the power share the other operations keep their proportions
    pick = random_steps::rn_pick(0, 99);
    if (pick >= rn_power_percent) pick = 28 + (pick - rn_power_percent) * 72 / (100 - rn_power_percent);
    else pick = 0;
    if (rn_model.hot) random_steps::rn_op_reset();
    else if (pick < 28) random_steps::rn_op_power();
    else if (pick < 45) random_steps::rn_op_opp();
    else if (pick < 75) random_steps::rn_op_clock();
    else if (pick < 83) random_steps::rn_op_therm();
    else if (pick < 87) random_steps::rn_op_trip();
    else if (pick < 89) random_steps::rn_op_source();
    else if (pick < 91) random_steps::rn_op_failover();
    else if (pick < 95) random_steps::rn_op_rush();
    else random_steps::rn_op_reset();
    if (op % rn_check_every == rn_check_every - 1 && !rn_model.hot) begin
      set_watchdog(RN_STEP_SYS_CYCLES, RN_STEP_REF_CYCLES);
      random_steps::rn_settle($sformatf("after op %0d", op));
    end
  end
  set_watchdog(RN_STEP_SYS_CYCLES, RN_STEP_REF_CYCLES);
  if (rn_model.hot) random_steps::rn_op_reset();

  // Overtakes that a reset or a later request took away are steered once more
  for (int attempt = 0; attempt < 3 && rn_overtake_required; attempt++) begin
    bit once;
    bit twice;
    bit after_deny;
    random_steps::rn_overtakes_missing(once, twice, after_deny);
    if (!(once || twice || after_deny)) break;
    set_watchdog(RN_STEP_SYS_CYCLES, RN_STEP_REF_CYCLES);
    random_steps::rn_op_overtake_steered(once, twice, after_deny);
  end
  random_steps::rn_settle("at the end");
  info($sformatf("random: %0d divider changes checked for a truncated period, %0d metered source stops",
                 rn_op_count[9], rn_op_count[10]));
  info($sformatf("random: %0d power, %0d OPP, %0d clock, %0d sensor ramp, %0d trip, %0d source stop, %0d rush, %0d reset operations, %0d hot shutdowns, %0d checkpoints",
                 rn_op_count[0], rn_op_count[1], rn_op_count[2], rn_op_count[3], rn_op_count[7],
                 rn_op_count[5], rn_op_count[6], rn_op_count[4], rn_op_count[8], rn_checks_done));
  info($sformatf("random: model saw %0d accepted and %0d rejected power requests, %0d overtaken domains (%0d logs checked on a cancel path), %0d denies, %0d switch faults, %0d OPP transitions, %0d aborts, %0d refusals",
                 rn_model.accepted, rn_model.rejected, rn_overlaps, rn_overtaken_checked, rn_denies,
                 rn_model.faults, rn_model.transitions, rn_model.aborts, rn_model.refusals));
  info($sformatf("random: overtaken once %0d, twice or more %0d, after a deny %0d, each on a path of the cancel rules",
                 rn_overtaken_once, rn_overtaken_twice, rn_overtaken_after_deny));
  if (rn_overtake_required) begin
    check(rn_overtaken_once > 0, "random: no domain overtaken once");
    check(rn_overtaken_twice > 0, "random: no domain overtaken twice");
    check(rn_overtaken_after_deny > 0, "random: no domain overtaken after a deny");
  end
endtask

// Both AVS loops running, the part speeds drawn from the seed
task automatic test_random_mix_avs();
  rn_avs = 1'b1;
  for (int m = 0; m < NUM_CPMS; m++) avs_set_offset(m, $urandom_range(25, 0));
  test_random_mix(1'b0, 1'b0);
endtask

// Droop events on every cluster beside the random mix, drawn by a process of their own
task automatic test_random_mix_droop();
  rn_droop = 1'b1;
  fork
    droop_random_events();
  join_none
  test_random_mix(1'b0, 1'b0);
  droop_random_stop();
endtask

// DISPATCH
task automatic run_random_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "random_mix":     fork test_random_mix(1'b0, 1'b0); join
    "random_mix_avs": fork test_random_mix_avs(); join
    "random_mix_droop": fork test_random_mix_droop(); join
    "random_mix_pcap": fork test_random_mix_pcap(); join
    "random_crit":    fork test_random_mix(1'b1, 1'b0); join
    "random_timeout": fork test_random_mix(1'b0, 1'b1); join
    "random_overtake": fork test_random_mix(1'b0, 1'b0, 70, 75, 60, 1'b1); join
    default: known = 1'b0;
  endcase
endtask
