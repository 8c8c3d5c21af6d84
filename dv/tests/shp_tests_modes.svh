// System mode, wake, abort, hot-shutdown and P-Channel tests of the PRCM top level.

localparam int unsigned MD_WAKE_PIN    = 0;
localparam int unsigned MD_WAKE_HOST   = 1;
localparam int unsigned MD_WAKE_TIMER  = 2;
localparam int unsigned MD_WAKE_DEVICE = 3;

localparam int unsigned MD_ABORT_NONE    = 0;
localparam int unsigned MD_ABORT_WAKE    = 1;
localparam int unsigned MD_ABORT_DENY    = 2;
localparam int unsigned MD_ABORT_REFUSED = 3;
localparam int unsigned MD_ABORT_WARM    = 4;

localparam dom_vec_t MD_IDLE_SET  = dom_vec_t'((1 << 2) | (1 << 3) | (1 << D_DMA) | (1 << D_PERIPH));
localparam dom_vec_t MD_SLEEP_SET = dom_vec_t'((1 << 4) | (1 << 5) | (1 << (D_CL0_MEM + 4)) |
                                               (1 << (D_CL0_MEM + 5)) | (1 << D_L2));
// Off before every entry, so that the pre-entry targets are not ALL_ON
localparam dom_vec_t MD_PRE_OFF   = dom_vec_t'((1 << 6) | (1 << 7) | (1 << (D_CL0_MEM + 7)));

typedef struct {
  sys_mode_e mode;
  sys_mode_e requested;
  bit        entry;
  bit        exit_busy;
  bit        boot_done;
  bit        hot;
  int        abort_cause;
  int        abort_domain;
} md_stat_t;

dom_vec_t    md_pre_target;
logic [31:0] md_value[NUM_DOMAINS];
logic [7:0]  md_pre_vcode[NUM_RAILS];
pll_cfg_t    md_pre_pll_cfg[NUM_PLLS];
logic [NUM_PLLS-1:0] md_pre_pll_en;

// STATUS
task automatic md_stat(output md_stat_t stat);
  logic [31:0] word;
  reg_read(REG_SYS_STAT, word);
  stat.mode         = sys_mode_e'(word[1:0]);
  stat.requested    = sys_mode_e'(word[3:2]);
  stat.entry        = word[4];
  stat.exit_busy    = word[5];
  stat.boot_done    = word[8];
  stat.hot          = word[9];
  stat.abort_cause  = int'(word[14:12]);
  stat.abort_domain = int'(word[20:16]);
endtask

// Poll SYS_STAT until the mode is in effect with no entry or exit running
task automatic md_wait_mode(sys_mode_e mode, string what, realtime limit = 100us);
  md_stat_t stat;
  realtime  deadline;
  deadline = $realtime + limit;
  do begin
    md_stat(stat);
    if (stat.mode == mode && !stat.entry && !stat.exit_busy) break;
    wait_sys(100);
  end while ($realtime < deadline);
  check(stat.mode == mode && !stat.entry && !stat.exit_busy,
        $sformatf("%s: SYS_STAT mode %s entry %0d exit %0d, expected %s settled", what,
                  stat.mode.name(), stat.entry, stat.exit_busy, mode.name()));
endtask

// SETUP
// SYS at 450 MHz, COMPUTE and NOC off their boot OPPs, some domains off, every domain's
// retention flops and SRAM given a value of its own
task automatic md_setup();
  tg_boot_450();
  ck_write_ladder(RAIL_COMPUTE);
  ck_write_ladder(RAIL_NOC);
  ck_compute_on_pair(1);
  ck_move_rail(RAIL_COMPUTE, 5, "COMPUTE to OPP 5");
  ck_set_rail_pll(RAIL_COMPUTE, 5);
  begin
    ck_opp_stat_t stat;
    ck_opp_stat(RAIL_COMPUTE, stat);
    ck_env.compute_pll_sel = stat.active_pll;
  end
  ck_move_rail(RAIL_NOC, 3, "NOC to OPP 3");
  ck_set_rail_pll(RAIL_NOC, 3);
  ck_switch(C_NOC, SRC_PLL2, 1, "NOC onto PLL2");
  pd_set(MD_PRE_OFF);
  wait_targets(DOM_ALL, model.target);
  md_pre_target = model.target;
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    md_value[d] = {8'(d), 24'h5A_3C00 + 24'(d)};
    if (model.target[d]) begin
      check(u_ret.write_state(d, md_value[d], ~md_value[d]),
            $sformatf("%s state not writable", dom_name(d)));
    end
  end
  reg_write(REG_IDLE_MASK, 32'(MD_IDLE_SET));
  reg_write(REG_SLEEP_MASK, 32'(MD_SLEEP_SET));
  reg_write(REG_WAKE_EN, 32'hF0F);
  reg_write(REG_IRQ_STATUS, 32'h3FF);
  for (int r = 0; r < NUM_RAILS; r++) md_pre_vcode[r] = vreg_code[r];
  for (int p = 0; p < NUM_PLLS; p++) md_pre_pll_cfg[p] = pll_cfg[p];
  md_pre_pll_en = pll_en;
endtask

// COMPUTE clocks of the domains that are on run at the rail's rate
task automatic md_check_compute(string what);
  real mhz[NUM_CLOCKS];
  real expected;
  ck_measure_all(CK_WINDOW, mhz);
  for (int c = C_CL0_CORE; c < C_NOC; c++) begin
    if (!md_pre_target[clk_domain(c)]) continue;
    expected = ck_expect(c, SRC_PLL0, 1);
    check(shp_ref_clock::close(mhz[c], expected, CK_TOLERANCE),
          $sformatf("%s: clock %0d at %0.3f MHz, expected %0.3f MHz", what, c, mhz[c], expected));
  end
endtask

// WAKE EVENTS
task automatic md_wake(int source, dom_vec_t set);
  case (source)
    MD_WAKE_PIN: begin
      wake_pin = 1'b0;
      wait_ref(3);
      wake_pin = 1'b1;
      wait_ref(4);
      wake_pin = 1'b0;
    end
    MD_WAKE_HOST: begin
      host_wake = 1'b0;
      wait_ref(3);
      host_wake = 1'b1;
      wait_ref(4);
      host_wake = 1'b0;
    end
    MD_WAKE_TIMER: reg_write(REG_AON_TIMER, 32'd3);
    default: begin
      // QACTIVE of the lowest domain of the set, or PACTIVE when it is a cluster
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (set[d]) begin
          qdev_qactive[d] = 1'b1;
          if (d < NUM_CLUSTERS) u_pdev.pactive_value[d] = '1;
          break;
        end
      end
    end
  endcase
endtask

task automatic md_device_idle();
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_qactive[d] = 1'b0;
  for (int c = 0; c < NUM_CLUSTERS; c++) u_pdev.pactive_value[c] = '0;
endtask

// CHECKS AFTER AN EXIT
task automatic md_check_wake_cause(int source, string what);
  logic [31:0] word;
  reg_read(REG_WAKE_EN, word);
  check(word[8 + source], $sformatf("%s: WAKE_EN 'h%08h without WAKE_CAUSE bit %0d", what, word,
                                    source));
  reg_write(REG_WAKE_EN, 32'hF0F);
  reg_read_check(REG_WAKE_EN, 32'h00F, 32'hF0F);
endtask

task automatic md_check_targets(string what);
  pd_state_e state[NUM_DOMAINS];
  bit        settled;
  realtime   deadline;
  reg_read_check(REG_PD_TARGET, 32'(md_pre_target), 32'hFF_FFFF);
  deadline = $realtime + 100us;
  do begin
    settled = 1'b1;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      read_pd_state(d, state[d]);
      if (state[d] != (md_pre_target[d] ? PD_NORMAL : PD_OFF)) settled = 1'b0;
    end
    if (!settled) wait_sys(200);
  end while (!settled && $realtime < deadline);
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    check(state[d] == (md_pre_target[d] ? PD_NORMAL : PD_OFF),
          $sformatf("%s: %s reads %s, pre-entry target %0d", what, dom_name(d), state[d].name(),
                    md_pre_target[d]));
  end
  // the P-Channel exit may still be in flight when NORMAL is read
  deadline = $realtime + 10us;
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    while (md_pre_target[c] && u_pdev.state[c] != PST_ON && $realtime < deadline) #(10ns);
  end
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (md_pre_target[c]) begin
      check(pstate[c] == PST_ON && u_pdev.state[c] == PST_ON,
            $sformatf("%s: CL%0d PSTATE 'h%0h, device state 'h%0h, expected ON", what, c,
                      pstate[c], u_pdev.state[c]));
    end
  end
endtask

function automatic void md_append(ref event_list_t list, input event_list_t more);
  foreach (more[i]) list.push_back(more[i]);
endfunction

// Event log of a domain through an aborted entry. How far its power-down got decides the
// rest by the cancel rules: before isolation it returns through the Q-Channel exit, after
// isolation and before POWEROFF it unwinds through ISO_OFF, after POWEROFF it powers up in
// full. A domain off before the entry powers up and down again when the OFF exit path runs.
function automatic void md_check_abort_log(int d, bit pre_on, bit off_path, string what,
                                          bit retention = 1'b0);
  event_list_t down;
  bit          prior;
  event_list_t expected;
  event_list_t seen;
  int          reached;
  for (int i = 0; i < event_log[d].size(); i++) begin
    if (ordered_kind(event_log[d][i].kind)) seen.push_back(event_log[d][i].kind);
  end
  if (!pre_on) begin
    // a domain still waiting for its token when the pre-entry targets return never starts
    if (off_path && seen.size() != 0) begin
      md_append(expected, model.power_up(d));
      md_append(expected, model.power_down(d));
    end
    void'(compare_log(d, expected, what));
    return;
  end
  prior           = model.ret_en[d];
  model.ret_en[d] = prior | retention;
  down            = model.power_down(d);
  model.ret_en[d] = prior;
  reached         = 0;
  while (reached < down.size() && reached < seen.size() && seen[reached] == down[reached]) reached++;
  for (int i = 0; i < reached; i++) expected.push_back(down[i]);
  if (reached == 0) begin
    // never left NORMAL
  end else if (reached <= 2) begin
    expected.push_back(EV_QREQ_HI);
  end else if (reached < down.size() - 1) begin
    expected.push_back(EV_ISO_OFF);
    expected.push_back(EV_QREQ_HI);
  end else begin
    model.saved[d] = model.ret_en[d] | retention;
    md_append(expected, model.power_up(d));
    model.power_up_done(d);
  end
  void'(compare_log(d, expected, what));
  if (d < NUM_CLUSTERS && u_pdev.first_time(d, u_pdev.PEV_ACCEPT) >= 0) begin
    check(u_pdev.state[d] == PST_ON, $sformatf("%s: CL%0d device left in state 'h%0h:%s", what, d,
                                               u_pdev.state[d], u_pdev.log_string(d)));
  end
endfunction

// ONE MODE ENTERED AND LEFT
task automatic md_cycle(sys_mode_e mode, int source);
  string       what;
  md_stat_t    stat;
  dom_vec_t    set;
  what = $sformatf("%s left by wake source %0d", mode.name(), source);
  set_watchdog(3_000_000);
  md_setup();
  case (mode)
    MODE_IDLE:  set = MD_IDLE_SET & md_pre_target;
    MODE_SLEEP: set = MD_SLEEP_SET & md_pre_target;
    default:    set = md_pre_target;
  endcase
  if (mode == MODE_OFF) begin
    reg_write(REG_RET_EN, 32'(1) << D_PERIPH);
    model.ret_en[D_PERIPH] = 1'b1;
  end
  for (int d = 0; d < NUM_DOMAINS; d++) u_ret.clear_counts(d);
  clear_all_logs();
  for (int c = 0; c < NUM_CLUSTERS; c++) u_pdev.clear_log(c);
  if (mode == MODE_OFF) for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b0;

  // ENTRY
  reg_write(REG_SYS_MODE, 32'(mode));
  md_wait_mode(mode, {what, ": entry"});
  md_stat(stat);
  check(stat.abort_cause == MD_ABORT_NONE, $sformatf("%s: entry aborted with %0d", what, stat.abort_cause));
  reg_read_check(REG_IRQ_STATUS, 32'(1) << IRQ_SYS_MODE, 32'(1) << IRQ_SYS_MODE);
  reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_SYS_MODE);

  // IN THE MODE
  case (mode)
    MODE_IDLE: begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (set[d]) begin
          check(qreqn[d] === 1'b0, $sformatf("%s: %s not quiesced", what, dom_name(d)));
          wait_pd_state(d, PD_NORMAL, 1);
        end
      end
      ck_check_stopped(C_CL0_CORE + 2, 400ns, {what, ": CL2 clock in IDLE"});
      ck_check_stopped(C_DMA, 400ns, {what, ": DMA clock in IDLE"});
      ck_check_mhz(C_CL0_CORE, ck_expect(C_CL0_CORE, SRC_PLL0, 1), {what, ": CL0 clock in IDLE"}, 400ns);

      // firmware power requests are refused while the mode is not ACTIVE
      reg_write(REG_PD_ERR, 32'hFF);
      reg_write(REG_PD_REQ_SET, 32'(1) << D_BOOTROM);
      reg_read_check(REG_PD_TARGET, 32'(md_pre_target), 32'hFF_FFFF);
      reg_read_check(REG_PD_ERR, PD_ERR_STATE | (32'(REQ_FW) << 8), PD_ERR_FLAGS | PD_ERR_SRC);
      reg_write(REG_PD_ERR, 32'hFF);
    end
    MODE_SLEEP: begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (set[d]) begin
          wait_pd_state(d, PD_OFF, 1);
          check(sram_pm[d] == SRAM_RET, $sformatf("%s: %s SRAM pins %0d", what, dom_name(d), sram_pm[d]));
          check(u_ret.saves[d] == 1, $sformatf("%s: %s saved %0d times", what, dom_name(d), u_ret.saves[d]));
        end else begin
          wait_pd_state(d, md_pre_target[d] ? PD_NORMAL : PD_OFF, 1);
        end
      end
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (set[c]) check(u_pdev.event_time(c, u_pdev.PEV_ACCEPT, PST_RET) >= 0,
                          $sformatf("%s: CL%0d never moved to RET before SLEEP:%s", what, c,
                                    u_pdev.log_string(c)));
      end
    end
    default: begin
      for (int d = 0; d < NUM_DOMAINS; d++) wait_pd_state(d, PD_OFF, 1);
      check(pll_en === '0, $sformatf("%s: PLL enables %b in OFF", what, pll_en));
      check(vreg_code[RAIL_COMPUTE] == 8'd30 && vreg_code[RAIL_NOC] == 8'd30 && vreg_code[RAIL_SOC] == 8'd40,
            $sformatf("%s: regulator codes %0d %0d %0d in OFF, expected the OPP 0 codes", what,
                      vreg_code[0], vreg_code[1], vreg_code[2]));
      ck_check_mhz(C_SYS, 100.0, {what, ": SYS parked on REF"}, 400ns);
    end
  endcase

  // EXIT
  md_wake(source, set);
  md_wait_mode(MODE_ACTIVE, {what, ": exit"});
  md_device_idle();
  md_stat(stat);
  check(stat.abort_cause == MD_ABORT_NONE, $sformatf("%s: ABORT %0d after the exit", what, stat.abort_cause));
  reg_read_check(REG_IRQ_STATUS, 32'(1) << IRQ_SYS_MODE, 32'(1) << IRQ_SYS_MODE);
  md_check_wake_cause(source, what);
  md_check_targets(what);

  // EVENT LOGS
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    event_list_t expected;
    expected.delete();
    case (mode)
      MODE_IDLE: begin
        if (set[d]) begin
          expected.push_back(EV_QREQ_LO);
          expected.push_back(EV_QACCEPT);
          expected.push_back(EV_QREQ_HI);
        end
      end
      MODE_SLEEP: begin
        if (set[d]) begin
          bit prior;
          prior = model.ret_en[d];
          model.ret_en[d] = 1'b1;
          md_append(expected, model.power_down(d));
          model.power_down_done(d);
          model.ret_en[d] = prior;
          md_append(expected, model.power_up(d));
          model.power_up_done(d);
        end
      end
      default: begin
        if (md_pre_target[d]) begin
          md_append(expected, model.power_down(d));
          model.power_down_done(d);
          md_append(expected, model.power_up(d));
          model.power_up_done(d);
        end else begin
          md_append(expected, model.power_up(d));
          model.power_up_done(d);
          md_append(expected, model.power_down(d));
          model.power_down_done(d);
        end
      end
    endcase
    void'(compare_log(d, expected, what));
  end

  // P-CHANNELS AND RETENTION
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (mode != MODE_IDLE && set[c] && md_pre_target[c]) begin
      tg_check_p_down(c, mode == MODE_SLEEP, what);
      tg_check_p_up(c, what);
    end
  end
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    if (!md_pre_target[d]) continue;
    if (mode == MODE_SLEEP && set[d] || mode == MODE_IDLE || mode == MODE_OFF && d == D_PERIPH
        || mode != MODE_OFF && !set[d]) begin
      check(u_ret.live[d] === md_value[d], $sformatf("%s: %s flops 'h%08h after the exit, expected 'h%08h",
                                                     what, dom_name(d), u_ret.live[d], md_value[d]));
    end else begin
      check(u_ret.live[d] === u_ret.RESET_VALUE,
            $sformatf("%s: %s flops 'h%08h after a power cycle without retention", what,
                      dom_name(d), u_ret.live[d]));
    end
    if (mode == MODE_SLEEP && set[d]) begin
      check(u_ret.sram_valid[d] && u_ret.sram[d] === ~md_value[d],
            $sformatf("%s: %s SRAM contents lost in SLEEP", what, dom_name(d)));
    end
  end

  // CLOCKS AND RAILS BACK
  if (mode == MODE_OFF) begin
    check(pll_en === md_pre_pll_en && pll_lock === md_pre_pll_en,
          $sformatf("%s: PLL enables %b locks %b, expected %b", what, pll_en, pll_lock, md_pre_pll_en));
    for (int p = 0; p < NUM_PLLS; p++) begin
      if (md_pre_pll_en[p]) check(pll_cfg[p] == md_pre_pll_cfg[p], $sformatf("%s: PLL%0d configuration changed", what, p));
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      check(vreg_code[r] == md_pre_vcode[r], $sformatf("%s: rail %0d code %0d, pre-entry %0d", what, r,
                                                       vreg_code[r], md_pre_vcode[r]));
    end
  end
  ck_check_mhz(C_SYS, TG_SYS_MHZ, {what, ": SYS after the exit"}, 200ns);
  md_check_compute({what, ": COMPUTE after the exit"});
endtask

// DEVICE ACTIVITY DURING A SLEEP ENTRY
// A device of the set keeps QACTIVE high as it accepts its quiesce, which aborts the entry
task automatic md_sleep_device_abort();
  md_stat_t    stat;
  set_watchdog(3_000_000);
  md_setup();
  clear_all_logs();
  for (int c = 0; c < NUM_CLUSTERS; c++) u_pdev.clear_log(c);
  qdev_qactive[D_L2] = 1'b1;
  reg_write(REG_SYS_MODE, 32'(MODE_SLEEP));
  md_wait_mode(MODE_ACTIVE, "SLEEP entry with device activity");
  md_device_idle();
  md_stat(stat);
  check(stat.abort_cause == MD_ABORT_WAKE, $sformatf("SLEEP entry with device activity: ABORT %0d", stat.abort_cause));
  md_check_wake_cause(MD_WAKE_DEVICE, "SLEEP entry with device activity");
  md_check_targets("SLEEP entry with device activity");
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    md_check_abort_log(d, md_pre_target[d] && MD_SLEEP_SET[d], 1'b0, "SLEEP entry with device activity",
                       1'b1);
  end
  md_check_compute("COMPUTE after the aborted SLEEP");
endtask

// OFF WITH APB TRAFFIC THROUGHOUT
task automatic md_cycle_traffic();
  int unsigned before_exit;
  set_watchdog(1_000_000);
  md_setup();
  rb_traffic_run  = 1'b1;
  rb_traffic_done = 0;
  fork
    rb_traffic();
  join_none
  reg_write(REG_SYS_MODE, 32'(MODE_OFF));
  md_wait_mode(MODE_OFF, "OFF entry under traffic");
  check(rb_traffic_done >= 4, $sformatf("%0d background transfers during the OFF entry", rb_traffic_done));
  before_exit = rb_traffic_done;
  md_wake(MD_WAKE_PIN, '0);
  md_wait_mode(MODE_ACTIVE, "OFF exit under traffic");
  check(rb_traffic_done >= before_exit + 4,
        $sformatf("%0d background transfers during the OFF exit", rb_traffic_done - before_exit));
  rb_traffic_run = 1'b0;
  wait_sys(40);
  md_check_targets("OFF left under traffic");
  ck_check_mhz(C_SYS, TG_SYS_MHZ, "SYS after the OFF exit under traffic", 200ns);
  check(pll_en === md_pre_pll_en, $sformatf("PLL enables %b after the OFF exit, expected %b", pll_en, md_pre_pll_en));
endtask

// WAKE DURING THE OFF ENTRY
// point 0: after the first quiesce and before any POWEROFF; 1: at the first POWEROFF;
// 2: after the first domain is OFF, with others still going down
task automatic md_off_entry_wake(int point);
  string    what;
  md_stat_t stat;
  realtime  deadline;
  what = $sformatf("wake during the OFF entry at point %0d", point);
  set_watchdog(3_000_000);
  md_setup();
  clear_all_logs();
  for (int c = 0; c < NUM_CLUSTERS; c++) u_pdev.clear_log(c);
  reg_write(REG_SYS_MODE, 32'(MODE_OFF));
  deadline = $realtime + 100us;
  case (point)
    0: while (qreqn === '1 && $realtime < deadline) @(posedge sys_clk);
    1: while (sw_main_en === (md_pre_target & DOM_ALL) && $realtime < deadline) @(posedge sys_clk);
    default: begin
      while ((sw_trickle_en & md_pre_target) === md_pre_target && $realtime < deadline) @(posedge sys_clk);
    end
  endcase
  check($realtime < deadline, $sformatf("%s: the entry never reached the point", what));
  if (point == 0) check(sw_main_en === md_pre_target, $sformatf("%s: a POWEROFF already ran", what));
  md_wake(MD_WAKE_PIN, '0);
  md_wait_mode(MODE_ACTIVE, what);
  md_stat(stat);
  check(stat.abort_cause == MD_ABORT_WAKE, $sformatf("%s: ABORT %0d, expected wake", what, stat.abort_cause));
  md_check_wake_cause(MD_WAKE_PIN, what);
  md_check_targets(what);
  for (int d = 0; d < NUM_DOMAINS; d++) md_check_abort_log(d, md_pre_target[d], 1'b1, what);
  ck_check_mhz(C_SYS, TG_SYS_MHZ, {what, ": SYS"}, 200ns);
endtask

// DENY DURING THE SLEEP ENTRY
task automatic test_md_sleep_deny();
  md_stat_t    stat;
  logic [31:0] word;
  set_watchdog(3_000_000);
  md_setup();
  reg_write(REG_PD_ERR, 32'hFF);
  clear_all_logs();
  for (int c = 0; c < NUM_CLUSTERS; c++) u_pdev.clear_log(c);
  qdev_mode[D_L2] = QDEV_DENY;
  reg_write(REG_SYS_MODE, 32'(MODE_SLEEP));
  md_wait_mode(MODE_ACTIVE, "SLEEP entry with a deny");
  md_stat(stat);
  check(stat.abort_cause == MD_ABORT_DENY && stat.abort_domain == D_L2,
        $sformatf("SLEEP entry with a deny: ABORT %0d domain %0d, expected deny by L2", stat.abort_cause,
                  stat.abort_domain));
  reg_read(REG_PD_ERR, word);
  check((word & PD_ERR_DENY) != 0 && word[9:8] == 2'(REQ_MODE) && word[20:16] == 5'(D_L2),
        $sformatf("PD_ERR 'h%08h, expected DENY SRC mode DOMAIN L2", word));
  qdev_mode[D_L2] = QDEV_ACCEPT;
  md_check_targets("SLEEP entry with a deny");
  check(u_ret.live[D_L2] === md_value[D_L2], "L2 state lost by the aborted SLEEP entry");
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    md_check_abort_log(d, md_pre_target[d] && MD_SLEEP_SET[d], 1'b0, "SLEEP entry with a deny", 1'b1);
  end
endtask

// P-CHANNEL CASES
task automatic test_lpi_p_deny();
  logic [31:0] word;
  set_watchdog(1_000_000);
  tg_boot_450();
  check(pstate[3] == PST_ON && u_pdev.state[3] == PST_ON, $sformatf("CL3 PSTATE 'h%0h after boot", pstate[3]));
  reg_write(REG_DENY_BACKOFF, 32'd300);
  reg_write(REG_PD_ERR, 32'hFF);
  u_pdev.mode[3] = u_pdev.PDEV_DENY;
  clear_log(3);
  u_pdev.clear_log(3);
  pd_set(dom_vec_t'(1) << 3);
  while (!(u_pdev.denies[3] >= 2) && sys_cycles - request_setup_cycle < 20_000) @(posedge sys_clk);
  check(u_pdev.denies[3] >= 2, "P-Channel deny not retried after the backoff");
  reg_read(REG_PD_ERR, word);
  check((word & PD_ERR_DENY) != 0 && word[20:16] == 5'd3, $sformatf("PD_ERR 'h%08h after a P-Channel deny", word));
  check(iso_en[3] === 1'b0 && sw_main_en[3] === 1'b1, "CL3 left NORMAL after a P-Channel deny");
  check(event_time(3, EV_QREQ_LO) < 0, "Q-Channel requested although the P-Channel denied");
  u_pdev.mode[3] = u_pdev.PDEV_ACCEPT;
  wait_pd_state(3, PD_OFF);
  model.power_down_done(3);
  tg_check_p_down(3, 1'b0, "CL3 down after the denies");
  clear_log(3);
  u_pdev.clear_log(3);
  pd_clr(dom_vec_t'(1) << 3);
  wait_pd_state(3, PD_NORMAL);
  wait_sys(8);
  tg_check_p_up(3, "CL3 up after the denies");
endtask

// PACTIVE of a cluster that has moved to retention in the SLEEP entry aborts the entry
task automatic test_lpi_p_pactive_wake();
  md_stat_t stat;
  set_watchdog(2_000_000);
  md_setup();
  clear_all_logs();
  for (int c = 0; c < NUM_CLUSTERS; c++) u_pdev.clear_log(c);
  u_pdev.pactive_value[4] = 4'b1000;
  reg_write(REG_SYS_MODE, 32'(MODE_SLEEP));
  md_wait_mode(MODE_ACTIVE, "SLEEP entry with PACTIVE on CL4");
  md_device_idle();
  md_stat(stat);
  check(stat.abort_cause == MD_ABORT_WAKE, $sformatf("SLEEP entry with PACTIVE: ABORT %0d", stat.abort_cause));
  check(u_pdev.first_time(4, u_pdev.PEV_ACCEPT, PST_RET) >= 0,
        $sformatf("CL4 never moved to RET:%s", u_pdev.log_string(4)));
  md_check_wake_cause(MD_WAKE_DEVICE, "SLEEP entry with PACTIVE");
  md_check_targets("SLEEP entry with PACTIVE");
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    md_check_abort_log(d, md_pre_target[d] && MD_SLEEP_SET[d], 1'b0, "SLEEP entry with PACTIVE", 1'b1);
  end
endtask

// A P-Channel that never answers: LPI_ERR and the interrupt, PREQ held, then the late answer
task automatic test_lpi_p_timeout();
  pd_state_e state;
  set_watchdog(1_000_000);
  tg_boot_450();
  reg_write(REG_LPI_TIMEOUT, 32'd3);
  reg_write(REG_LPI_ERR, 32'hFF_FFFF);
  ck_irq_only(IRQ_LPI_ERR);
  u_pdev.mode[3] = u_pdev.PDEV_STALL;
  pd_set(dom_vec_t'(1) << 3);
  ck_wait_irq(10us, "P-Channel timeout");
  reg_read_check(REG_LPI_ERR, 32'h8, 32'hFF_FFFF);
  check(preq[3] === 1'b1, "PREQ withdrawn after the timeout");
  read_pd_state(3, state);
  check(state != PD_OFF && iso_en[3] === 1'b0, "CL3 went down without a P-Channel accept");
  u_pdev.mode[3] = u_pdev.PDEV_ACCEPT;
  wait_pd_state(3, PD_OFF);
  model.power_down_done(3);
  reg_read_check(REG_LPI_FORCED, 32'h0, 32'hFF);
endtask

// CRIT AND HOT SHUTDOWN
task automatic md_crit();
  ck_therm_setup();
  ck_trip(0, 'hA00, 'hB00, 'h20);
  ck_set_sensor(0, 'hB40);
endtask

task automatic md_wait_hot_off(string what);
  md_stat_t stat;
  realtime  deadline;
  deadline = $realtime + 150us;
  do begin
    md_stat(stat);
    if (stat.hot && stat.mode == MODE_OFF && pll_en === '0) break;
    wait_sys(50);
  end while ($realtime < deadline);
  check(stat.hot && stat.mode == MODE_OFF, $sformatf("%s: SYS_STAT hot %0d mode %s", what, stat.hot, stat.mode.name()));
  // MODE reads OFF from HOT_PARK on, and a wake counts only once the park has ended
  #(2us);
  check(pll_en === '0, $sformatf("%s: PLL enables %b in the hot shutdown", what, pll_en));
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    logic [31:0] word;
    reg_read(pd_stat_addr(d), word);
    check(word[3:0] == PD_OFF || word[3:0] == PD_FAULT, $sformatf("%s: %s in state %0d", what, dom_name(d), word[3:0]));
  end
endtask

// Cool-down and a wake end the hot shutdown with a cold boot logged as thermal
task automatic md_hot_exit(string what, bit wake_first);
  if (wake_first) begin
    md_wake(MD_WAKE_PIN, '0);
    wait_ref(200);
    check(rst_n[R_MGMT] === 1'b0 && pll_en === '0, $sformatf("%s: the chip left the hot shutdown while hot", what));
    ck_set_sensor(0, 'h900);
  end else begin
    ck_set_sensor(0, 'h900);
    wait_ref(200);
    check(rst_n[R_MGMT] === 1'b0, $sformatf("%s: the chip booted without a wake", what));
    md_wake(MD_WAKE_PIN, '0);
  end
  model.reset_cold();
  wait_mgmt_released(30_000);
  if (rst_n[R_MGMT] !== 1'b1) begin
    logic [31:0] word;
    md_stat_t    stat;
    md_stat(stat);
    reg_read(REG_WAKE_EN, word);
    info($sformatf("%s: no boot, SYS_STAT mode %s hot %0d, WAKE_EN 'h%03h", what, stat.mode.name(),
                   stat.hot, word[11:0]));
    reg_read(REG_THERM_STAT, word);
    info($sformatf("%s: THERM_STAT 'h%06h", what, word[23:0]));
    reg_read(REG_DVFS_ERR, word);
    info($sformatf("%s: DVFS_ERR 'h%04h, PLL enables %b, regulator codes %0d %0d %0d", what, word[15:0],
                   pll_en, vreg_code[0], vreg_code[1], vreg_code[2]));
    report();
  end
  wait_boot_done();
  void'(model.boot('0));
  wait_targets(DOM_ALL, model.target);
  reg_read_check(REG_RST_CAUSE, 32'(CAUSE_THERMAL));
  begin
    md_stat_t stat;
    md_stat(stat);
    check(!stat.hot && stat.mode == MODE_ACTIVE, $sformatf("%s: SYS_STAT hot %0d mode %s after the boot", what,
                                                           stat.hot, stat.mode.name()));
  end
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b0;
  for (int c = 0; c < NUM_CLUSTERS; c++) u_pdev.allow_forced[c] = 1'b0;
endtask

task automatic test_md_hot_shutdown();
  set_watchdog(3_000_000);
  md_setup();
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b1;
  md_crit();
  md_wait_hot_off("hot shutdown");
  reg_write_err(REG_SYS_MODE, 32'(MODE_ACTIVE));
  md_hot_exit("hot shutdown", 1'b1);
endtask

task automatic test_md_crit_in_off_entry();
  realtime deadline;
  set_watchdog(3_000_000);
  md_setup();
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b1;
  reg_write(REG_SYS_MODE, 32'(MODE_OFF));
  deadline = $realtime + 100us;
  while (sw_main_en === md_pre_target && $realtime < deadline) @(posedge sys_clk);
  md_crit();
  md_wait_hot_off("crit in the OFF entry");
  md_hot_exit("crit in the OFF entry", 1'b0);
endtask

// A forced P-Channel: the hot shutdown goes on past a cluster that never answers
task automatic test_lpi_p_forced_hot();
  set_watchdog(3_000_000);
  md_setup();
  reg_write(REG_LPI_TIMEOUT, 32'd3);
  reg_write(REG_LPI_FORCED, 32'hFF_FFFF);
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b1;
  u_pdev.mode[2]         = u_pdev.PDEV_STALL;
  u_pdev.allow_forced[2] = 1'b1;
  md_crit();
  md_wait_hot_off("hot shutdown past a stalled P-Channel");
  reg_read_check(REG_LPI_FORCED, 32'h4, 32'h4);
  u_pdev.mode[2] = u_pdev.PDEV_ACCEPT;
  md_hot_exit("hot shutdown past a stalled P-Channel", 1'b0);
endtask

// WARM RESET IN IDLE, BROWNOUT IN THE SLEEP ENTRY
task automatic test_md_wdog_in_idle();
  realtime deadline;
  set_watchdog(2_000_000);
  md_setup();
  reg_write(REG_IDLE_MASK, 32'((1 << D_MGMT) | (1 << D_DMA)));
  reg_write(REG_SYS_MODE, 32'(MODE_IDLE));
  md_wait_mode(MODE_IDLE, "IDLE with MGMT and DMA");
  ck_check_stopped(C_DMA, 300ns, "DMA clock in IDLE");
  clear_all_logs();
  wdog_req = 1'b1;
  wait_ref(4);
  wdog_req = 1'b0;
  deadline = $realtime + 200us;
  while (rst_n[R_MGMT] === 1'b1 && $realtime < deadline) @(posedge sys_clk);
  while (rst_n[R_MGMT] !== 1'b1 && $realtime < deadline) @(posedge sys_clk);
  check(rst_n[R_MGMT] === 1'b1 && event_time(D_MGMT, EV_RST_ON) >= 0,
        "warm reset in IDLE: MGMT not reset and released within 200 us");
  if (rst_n[R_MGMT] !== 1'b1) report();
  reg_read_check(REG_RST_CAUSE, 32'(CAUSE_WDOG));
  md_wait_mode(MODE_ACTIVE, "warm reset in IDLE");
  reg_read_check(REG_SYS_MODE, 32'(MODE_ACTIVE), 32'h3);
  check(clk_live[D_MGMT] && clk_live[D_DMA], "MGMT or DMA clock not running after the warm reset");
  ck_check_mhz(C_DMA, ck_expect(C_DMA, SRC_RO, 1), "DMA clock after the warm reset", 400ns);
  md_check_targets("warm reset in IDLE");
endtask

task automatic test_md_brownout_sleep_entry();
  realtime deadline;
  md_stat_t stat;
  set_watchdog(3_000_000);
  md_setup();
  reg_write(REG_SYS_MODE, 32'(MODE_SLEEP));
  deadline = $realtime + 100us;
  while (qreqn[4] === 1'b1 && $realtime < deadline) @(posedge sys_clk);
  check(qreqn[4] === 1'b0, "SLEEP entry never quiesced CL4");
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b1;
  for (int c = 0; c < NUM_CLUSTERS; c++) u_pdev.allow_forced[c] = 1'b1;
  model.reset_cold();
  mon_en   = 1'b0;
  brownout = 1'b1;
  wait_ref(20);
  brownout = 1'b0;
  mon_en   = 1'b1;
  for (int d = 0; d < NUM_DOMAINS; d++) u_ret.clear_counts(d);
  wait_boot_done();
  void'(model.boot('0));
  wait_targets(DOM_ALL, model.target);
  reg_read_check(REG_RST_CAUSE, 32'(CAUSE_BROWNOUT));
  md_stat(stat);
  check(stat.mode == MODE_ACTIVE && !stat.entry && !stat.exit_busy && stat.abort_cause == 0,
        $sformatf("after the brownout SYS_STAT mode %s entry %0d exit %0d abort %0d", stat.mode.name(),
                  stat.entry, stat.exit_busy, stat.abort_cause));
  reg_read_check(REG_SYS_MODE, 32'(MODE_ACTIVE), 32'h3);
  reg_read_check(REG_SLEEP_MASK, 32'h0);
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    check(u_ret.restores[d] == 0, $sformatf("%s restored after a brownout boot", dom_name(d)));
  end
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b0;
  for (int c = 0; c < NUM_CLUSTERS; c++) u_pdev.allow_forced[c] = 1'b0;
endtask

// DISPATCH
task automatic run_modes_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "mode_idle_wake_pin":          fork md_cycle(MODE_IDLE, MD_WAKE_PIN); join
    "mode_idle_wake_host":         fork md_cycle(MODE_IDLE, MD_WAKE_HOST); join
    "mode_idle_wake_timer":        fork md_cycle(MODE_IDLE, MD_WAKE_TIMER); join
    "mode_idle_wake_device":       fork md_cycle(MODE_IDLE, MD_WAKE_DEVICE); join
    "mode_sleep_wake_pin":         fork md_cycle(MODE_SLEEP, MD_WAKE_PIN); join
    "mode_sleep_wake_host":        fork md_cycle(MODE_SLEEP, MD_WAKE_HOST); join
    "mode_sleep_wake_timer":       fork md_cycle(MODE_SLEEP, MD_WAKE_TIMER); join
    "mode_sleep_device_abort":     fork md_sleep_device_abort(); join
    "mode_off_wake_pin":           fork md_cycle(MODE_OFF, MD_WAKE_PIN); join
    "mode_off_wake_host":          fork md_cycle(MODE_OFF, MD_WAKE_HOST); join
    "mode_off_wake_timer":         fork md_cycle(MODE_OFF, MD_WAKE_TIMER); join
    "mode_off_apb_traffic":        fork md_cycle_traffic(); join
    "mode_off_wake_before_poweroff": fork md_off_entry_wake(0); join
    "mode_off_wake_at_poweroff":   fork md_off_entry_wake(1); join
    "mode_off_wake_after_poweroff": fork md_off_entry_wake(2); join
    "mode_sleep_deny":             fork test_md_sleep_deny(); join
    "mode_hot_shutdown_boot":      fork test_md_hot_shutdown(); join
    "mode_crit_in_off_entry":      fork test_md_crit_in_off_entry(); join
    "mode_wdog_in_idle":           fork test_md_wdog_in_idle(); join
    "mode_brownout_sleep_entry":   fork test_md_brownout_sleep_entry(); join
    "lpi_p_deny":                  fork test_lpi_p_deny(); join
    "lpi_p_pactive_wake":          fork test_lpi_p_pactive_wake(); join
    "lpi_p_timeout":               fork test_lpi_p_timeout(); join
    "lpi_p_forced_hot":            fork test_lpi_p_forced_hot(); join
    default: known = 1'b0;
  endcase
endtask
