// System mode, wake, abort, hot-shutdown and P-Channel tests of the PRCM top level.
import shp_ref_modes::*;

localparam dom_vec_t MD_IDLE_SET  = dom_vec_t'((1 << 2) | (1 << 3) | (1 << D_DMA) | (1 << D_PERIPH));
localparam dom_vec_t MD_SLEEP_SET = dom_vec_t'((1 << 4) | (1 << 5) | (1 << (D_CL0_MEM + 4)) |
                                               (1 << (D_CL0_MEM + 5)) | (1 << D_L2));
// Off before every entry, so that the pre-entry targets are not ALL_ON
localparam dom_vec_t MD_PRE_OFF   = dom_vec_t'((1 << 6) | (1 << 7) | (1 << (D_CL0_MEM + 7)));

shp_mode_model       md_model;
logic [7:0]          md_pre_vcode[NUM_RAILS];
pll_cfg_t            md_pre_pll_cfg[NUM_PLLS];
logic [NUM_PLLS-1:0] md_pre_pll_en;

class md_steps;

  // SETUP
  // Boot at 450 MHz and start the mode model from the booted chip
  static task boot();
    tg_boot_450();
    md_model = new(model);
    md_model.booted();
    reg_write(REG_IRQ_STATUS, 32'h3FF);
  endtask

  // COMPUTE and NOC off their boot OPPs, some domains off, every domain's retention flops and
  // SRAM given a value of its own, and the mode registers written
  static task setup();
    logic [31:0] value;
    boot();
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
    md_model.down_mask(MD_PRE_OFF, 1'b0);
    wait_targets(DOM_ALL, model.target);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      value = {8'(d), 24'h5A_3C00 + 24'(d)};
      if (model.target[d]) begin
        check(u_ret.write_state(d, value, ~value), $sformatf("%s state not writable", dom_name(d)));
        md_model.write_state(d, value, ~value);
      end
    end
    reg_write(REG_IDLE_MASK, 32'(MD_IDLE_SET));
    reg_write(REG_SLEEP_MASK, 32'(MD_SLEEP_SET));
    reg_write(REG_WAKE_EN, 32'hF0F);
    md_model.idle_mask  = MD_IDLE_SET;
    md_model.sleep_mask = MD_SLEEP_SET;
    md_model.wake_en    = 4'hF;
    md_model.wake_cause = '0;
    reg_write(REG_IRQ_STATUS, 32'h3FF);
    md_model.irq = '0;
    for (int r = 0; r < NUM_RAILS; r++) md_pre_vcode[r] = vreg_code[r];
    for (int p = 0; p < NUM_PLLS; p++) md_pre_pll_cfg[p] = pll_cfg[p];
    md_pre_pll_en = pll_en;
  endtask

  // Pin logs, device logs, retention counts and the model's predictions start again
  static function void clear();
    clear_all_logs();
    for (int c = 0; c < NUM_CLUSTERS; c++) u_pdev.clear_log(c);
    for (int d = 0; d < NUM_DOMAINS; d++) u_ret.clear_counts(d);
    md_model.clear_events();
    md_model.clear_counts();
  endfunction

  // SYS_MODE
  static task write_mode(sys_mode_e value);
    bit accepted;
    accepted = md_model.sys_mode_write(value);
    if (accepted) reg_write(REG_SYS_MODE, 32'(value));
    else reg_write_err(REG_SYS_MODE, 32'(value));
  endtask

  // Poll SYS_STAT until no entry or exit runs and MODE reads the wanted mode
  static task wait_mode(sys_mode_e mode, string what, realtime limit = 100us);
    logic [31:0] word;
    realtime     deadline;
    deadline = $realtime + limit;
    do begin
      reg_read(REG_SYS_STAT, word);
      if (word[1:0] == mode && !word[4] && !word[5]) break;
      wait_sys(100);
    end while ($realtime < deadline);
    check(word[1:0] == mode && !word[4] && !word[5],
          $sformatf("%s: SYS_STAT 'h%08h, expected %s with no entry or exit", what, word, mode.name()));
  endtask

  // Poll SYS_STAT until the exit is seen running
  static task wait_exit(string what, realtime limit = 20us);
    logic [31:0] word;
    realtime     deadline;
    deadline = $realtime + limit;
    do begin
      reg_read(REG_SYS_STAT, word);
      if (word[5]) break;
    end while ($realtime < deadline);
    check(word[5] === 1'b1, $sformatf("%s: SYS_STAT 'h%08h, no exit seen", what, word));
  endtask

  // REGISTER CHECKS
  static task check_stat(string what);
    reg_read_check(REG_SYS_STAT, md_model.sys_stat(), md_model.sys_stat_mask());
    reg_read_check(REG_SYS_MODE, 32'(md_model.requested), 32'h3);
  endtask

  static task check_irq(string what);
    logic [31:0] word;
    reg_read(REG_IRQ_STATUS, word);
    check((word[9:0] & IRQ_DECIDED) == (md_model.irq & IRQ_DECIDED),
          $sformatf("%s: IRQ_STATUS 'h%03h, expected 'h%03h under 'h%03h", what, word[9:0],
                    md_model.irq, IRQ_DECIDED));
    reg_write(REG_IRQ_STATUS, 32'h3FF);
    md_model.irq = '0;
  endtask

  // WAKE_EN with WAKE_CAUSE, then the causes cleared
  static task check_wake(string what);
    logic [31:0] word;
    logic [31:0] expected;
    expected = md_model.wake_en_word();
    reg_read(REG_WAKE_EN, word);
    check(word[11:0] == expected[11:0],
          $sformatf("%s: WAKE_EN 'h%03h, expected 'h%03h", what, word[11:0], expected[11:0]));
    reg_write(REG_WAKE_EN, {20'd0, 4'hF, 4'd0, md_model.wake_en});
    md_model.wake_cause = '0;
    reg_read_check(REG_WAKE_EN, md_model.wake_en_word(), 32'hF0F);
  endtask

  // PD_TARGET and PD_STAT of every domain, PSTATE and the device states, SRAM pins
  static task check_domains(string what);
    logic [31:0] word[NUM_DOMAINS];
    bit          settled;
    realtime     deadline;
    reg_read_check(REG_PD_TARGET, 32'(model.target), 32'hFF_FFFF);
    deadline = $realtime + 100us;
    do begin
      settled = 1'b1;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        reg_read(pd_stat_addr(d), word[d]);
        if ((word[d] & 32'h10F) != md_model.pd_stat(d)) settled = 1'b0;
      end
      if (!settled) wait_sys(200);
    end while (!settled && $realtime < deadline);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      check((word[d] & 32'h10F) == md_model.pd_stat(d),
            $sformatf("%s: %s PD_STAT 'h%03h, expected 'h%03h", what, dom_name(d), word[d] & 32'h10F,
                      md_model.pd_stat(d)));
    end

    // NORMAL waits for neither the P-Channel exit nor the device, so both get a bounded time
    deadline = $realtime + 10us;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      while ((pstate[c] !== md_model.pin[c] || u_pdev.state[c] !== md_model.accepted[c]
              || preq[c] !== 1'b0) && $realtime < deadline) begin
        #(10ns);
      end
      check(pstate[c] === md_model.pin[c] && u_pdev.state[c] === md_model.accepted[c] && preq[c] === 1'b0,
            $sformatf("%s: CL%0d PSTATE 'h%0h PREQ %b device 'h%0h, expected PSTATE 'h%0h device 'h%0h:%s",
                      what, c, pstate[c], preq[c], u_pdev.state[c], md_model.pin[c],
                      md_model.accepted[c], u_pdev.log_string(c)));
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      check(sram_pm[d] === md_model.sram_pins[d],
            $sformatf("%s: %s SRAM pins %0d, expected %0d", what, dom_name(d), sram_pm[d],
                      md_model.sram_pins[d]));
    end
  endtask

  // Every domain's ordered pin events, P-Channel events included
  static task check_logs(string what);
    wait_sys(8);
    for (int d = 0; d < NUM_DOMAINS; d++) void'(shp_scoreboard::compare_full(d, md_model.events[d], what));
  endtask

  // Retention flops, SRAM and the save and restore pulses of every domain
  static function void check_retention(string what);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      check(u_ret.saves[d] == md_model.saves[d] && u_ret.restores[d] == md_model.restores[d],
            $sformatf("%s: %s saved %0d and restored %0d times, expected %0d and %0d", what,
                      dom_name(d), u_ret.saves[d], u_ret.restores[d], md_model.saves[d],
                      md_model.restores[d]));
      if (md_model.saves[d] != 0) begin
        check(u_ret.saved_value[d] === md_model.last_saved[d],
              $sformatf("%s: %s saved 'h%08h, expected 'h%08h", what, dom_name(d),
                        u_ret.saved_value[d], md_model.last_saved[d]));
      end
      if (md_model.restores[d] != 0) begin
        check(u_ret.restored_value[d] === md_model.last_restored[d],
              $sformatf("%s: %s restored 'h%08h, expected 'h%08h", what, dom_name(d),
                        u_ret.restored_value[d], md_model.last_restored[d]));
      end
      if (model.target[d]) begin
        check(u_ret.live[d] === md_model.live[d],
              $sformatf("%s: %s flops 'h%08h, expected 'h%08h", what, dom_name(d), u_ret.live[d],
                        md_model.live[d]));
      end
      if (md_model.sram_valid[d]) begin
        check(u_ret.sram_valid[d] && u_ret.sram[d] === md_model.sram[d],
              $sformatf("%s: %s SRAM 'h%08h (valid %0d), expected 'h%08h", what, dom_name(d),
                        u_ret.sram[d], u_ret.sram_valid[d], md_model.sram[d]));
      end
    end
  endfunction

  // Everything the model predicts once a mode step has settled
  static task check_all(string what);
    check_stat(what);
    check_irq(what);
    check_wake(what);
    check_domains(what);
    check_logs(what);
    check_retention(what);
  endtask

  // WAKE EVENTS
  static task wake(int source, dom_vec_t set);
    case (source)
      WAKE_PIN: begin
        wake_pin = 1'b0;
        wait_ref(3);
        wake_pin = 1'b1;
        wait_ref(4);
        wake_pin = 1'b0;
      end
      WAKE_HOST: begin
        host_wake = 1'b0;
        wait_ref(3);
        host_wake = 1'b1;
        wait_ref(4);
        host_wake = 1'b0;
      end
      WAKE_TIMER: reg_write(REG_AON_TIMER, 32'd3);
      default: begin
        // QACTIVE of the lowest domain of the set, and PACTIVE when it is a cluster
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

  static function void device_idle();
    for (int d = 0; d < NUM_DOMAINS; d++) qdev_qactive[d] = 1'b0;
    for (int c = 0; c < NUM_CLUSTERS; c++) u_pdev.pactive_value[c] = '0;
  endfunction

  // CLOCKS AND RAILS
  // COMPUTE clocks of the domains that are on run at the rail's rate, SYS at 450 MHz
  static task check_clocks(string what);
    real mhz[NUM_CLOCKS];
    real expected;
    ck_check_mhz(C_SYS, TG_SYS_MHZ, {what, ": SYS"}, 200ns);
    ck_measure_all(CK_WINDOW, mhz);
    for (int c = C_CL0_CORE; c < C_NOC; c++) begin
      if (!model.target[clk_domain(c)]) continue;
      expected = ck_expect(c, SRC_PLL0, 1);
      check(shp_ref_clock::close(mhz[c], expected, CK_TOLERANCE),
            $sformatf("%s: clock %0d at %0.3f MHz, expected %0.3f MHz", what, c, mhz[c], expected));
    end
  endtask

  // PLLs, locks, configurations and regulator codes as before the entry
  static function void check_rails_back(string what);
    check(pll_en === md_pre_pll_en && pll_lock === md_pre_pll_en,
          $sformatf("%s: PLL enables %b locks %b, expected %b", what, pll_en, pll_lock, md_pre_pll_en));
    for (int p = 0; p < NUM_PLLS; p++) begin
      if (md_pre_pll_en[p]) begin
        check(pll_cfg[p] == md_pre_pll_cfg[p], $sformatf("%s: PLL%0d configuration changed", what, p));
      end
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      check(vreg_code[r] == md_pre_vcode[r], $sformatf("%s: rail %0d code %0d, pre-entry %0d", what, r,
                                                       vreg_code[r], md_pre_vcode[r]));
    end
  endfunction

  // OFF EXIT ORDER
  // Each rail's regulator reaches its pre-entry code before its PLL is enabled again
  static realtime vreg_settled[NUM_RAILS];
  static realtime pll_enabled[NUM_PLLS];

  static task watch_rail(int r);
    vreg_settled[r] = -1.0;
    wait (vreg_req[r] === 1'b1 && vreg_code[r] == md_pre_vcode[r] && vreg_ack[r] === 1'b1);
    vreg_settled[r] = $realtime;
  endtask

  static task watch_pll(int p);
    pll_enabled[p] = -1.0;
    @(posedge pll_en[p]);
    pll_enabled[p] = $realtime;
  endtask

  static task watch_exit();
    for (int r = 0; r < NUM_RAILS; r++) begin
      fork
        automatic int rail = r;
        watch_rail(rail);
      join_none
    end
    for (int p = 0; p < NUM_PLLS; p++) begin
      fork
        automatic int pll = p;
        watch_pll(pll);
      join_none
    end
  endtask

  // Voltage before frequency on every rail; every domain ramps for ALL_ON before the
  // pre-entry power-downs, which start only once MGMT is out of reset
  static function void check_exit_order(dom_vec_t pre, string what);
    rail_e   rail;
    realtime mgmt_out;
    realtime first_down;
    realtime last_up;
    for (int p = 0; p < NUM_PLLS; p++) begin
      if (!md_pre_pll_en[p]) continue;
      rail = p < 2 ? RAIL_COMPUTE : (p == 2 ? RAIL_NOC : RAIL_SOC);
      check(vreg_settled[rail] >= 0 && pll_enabled[p] > vreg_settled[rail],
            $sformatf("%s: PLL%0d enabled at %0t, rail %0d at its pre-entry code at %0t", what, p,
                      pll_enabled[p], rail, vreg_settled[rail]));
    end
    mgmt_out   = event_time(D_MGMT, EV_RST_OFF);
    first_down = -1.0;
    last_up    = -1.0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      realtime up_time;
      up_time = event_time(d, EV_TRICKLE_ON);
      if (up_time > last_up) last_up = up_time;
      if (!pre[d]) begin
        for (int i = 0; i < event_log[d].size(); i++) begin
          if (event_log[d][i].kind == EV_QREQ_LO || event_log[d][i].kind == EV_PSTATE_OFF) begin
            if (first_down < 0 || event_log[d][i].time_ns < first_down) first_down = event_log[d][i].time_ns;
            break;
          end
        end
      end
    end
    // a domain that never got its token before the pre-entry targets came has nothing to show
    if (first_down >= 0 || started_outside() != '0) begin
      check(mgmt_out >= 0 && first_down > mgmt_out && first_down > last_up,
            $sformatf("%s: first pre-entry power-down at %0t, MGMT out of reset at %0t, last ramp start at %0t",
                      what, first_down, mgmt_out, last_up));
    end
  endfunction

  // PLLs off, rails at their OPP 0 codes, SYS parked on the reference
  static task check_parked(string what);
    check(pll_en === '0, $sformatf("%s: PLL enables %b", what, pll_en));
    check(vreg_code[RAIL_COMPUTE] == 8'd30 && vreg_code[RAIL_NOC] == 8'd30 && vreg_code[RAIL_SOC] == 8'd40,
          $sformatf("%s: regulator codes %0d %0d %0d, expected the OPP 0 codes", what, vreg_code[0],
                    vreg_code[1], vreg_code[2]));
    ck_check_mhz(C_SYS, shp_ref_clock::REF_MHZ, {what, ": SYS parked on REF"}, 400ns);
  endtask

  // Domains outside the set of the entry that moved a pin since the last clear
  static function dom_vec_t started_outside();
    dom_vec_t started;
    started = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      for (int i = 0; i < event_log[d].size(); i++) begin
        if (!md_model.set[d] && (ordered_kind(event_log[d][i].kind) || p_event(event_log[d][i].kind))) begin
          started[d] = 1'b1;
        end
      end
    end
    return started;
  endfunction

  // ABORTS
  // The step each domain of the entry had reached, taken from its pin log once the abort has
  // settled; the model predicts the rest of the log from it by the cancel rules
  static task abort(int unsigned why, int unsigned domain, string what, bit p_deny = 1'b0);
    reach_t   reach[NUM_DOMAINS];
    dom_vec_t started;
    bit       retention;
    wait_sys(40);
    started = started_outside();
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      retention = md_model.entered == MODE_SLEEP || model.ret_en[d];
      reach[d]  = md_model.measure_reach(d, retention);
    end
    md_model.abort(why, domain, reach, started, p_deny);
  endtask

  // Hot shutdown: poll until SYS_STAT reads HOT and OFF with every PLL off. MODE reads OFF from
  // HOT_PARK on, and a wake counts only once the park has ended, hence the wait after it.
  static task wait_hot_parked(output logic [31:0] word);
    realtime deadline;
    deadline = $realtime + 150us;
    do begin
      reg_read(REG_SYS_STAT, word);
      if (word[9] && word[1:0] == MODE_OFF && pll_en === '0) break;
      wait_sys(50);
    end while ($realtime < deadline);
    #(2us);
  endtask
endclass

// STEPS USED BY THE ROBUSTNESS TESTS
task automatic md_wait_mode(sys_mode_e mode, string what, realtime limit = 100us);
  md_steps::wait_mode(mode, what, limit);
endtask

task automatic md_wake(int source, dom_vec_t set);
  md_steps::wake(source, set);
endtask

// ONE MODE ENTERED AND LEFT
task automatic md_cycle(sys_mode_e mode, int source);
  string what;
  what = $sformatf("%s left by wake source %0d", mode.name(), source);
  set_watchdog(3_000_000);
  md_steps::setup();
  if (mode == MODE_OFF) begin
    reg_write(REG_RET_EN, 32'(1) << D_PERIPH);
    model.ret_en[D_PERIPH] = 1'b1;
  end
  md_steps::clear();

  // ENTRY
  // SLEEP and OFF entries take microseconds, long enough to read the entry state and to see a
  // second SYS_MODE write refused
  md_steps::write_mode(mode);
  if (mode != MODE_IDLE) begin
    md_steps::check_stat({what, ": during the entry"});
    md_steps::write_mode(MODE_ACTIVE);
  end
  md_steps::wait_mode(mode, {what, ": entry"});
  md_model.entry_done();
  md_steps::check_stat({what, ": entry"});
  md_steps::check_irq({what, ": entry"});
  md_steps::check_logs({what, ": entry"});
  md_steps::check_retention({what, ": entry"});
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    check(sram_pm[d] === md_model.sram_pins[d] || !md_model.set[d],
          $sformatf("%s: %s SRAM pins %0d in the mode", what, dom_name(d), sram_pm[d]));
  end
  md_steps::clear();

  // IN THE MODE
  case (mode)
    MODE_IDLE: begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (md_model.set[d]) check(qreqn[d] === 1'b0, $sformatf("%s: %s not quiesced", what, dom_name(d)));
        reg_read_check(pd_stat_addr(d), md_model.pd_stat(d), 32'h10F);
      end
      ck_check_stopped(C_CL0_CORE + 2, 400ns, {what, ": CL2 clock in IDLE"});
      ck_check_stopped(C_DMA, 400ns, {what, ": DMA clock in IDLE"});
      ck_check_mhz(C_CL0_CORE, ck_expect(C_CL0_CORE, SRC_PLL0, 1), {what, ": CL0 clock in IDLE"}, 400ns);

      // firmware power requests are refused while the mode is not ACTIVE
      reg_write(REG_PD_ERR, 32'hFF);
      reg_write(REG_PD_REQ_SET, 32'(1) << D_BOOTROM);
      reg_read_check(REG_PD_TARGET, 32'(model.target), 32'hFF_FFFF);
      reg_read_check(REG_PD_ERR, PD_ERR_STATE | (32'(REQ_FW) << 8), PD_ERR_FLAGS | PD_ERR_SRC);
      reg_write(REG_PD_ERR, 32'hFF);
      md_model.irq[IRQ_PD_ERR] = 1'b1;
    end
    MODE_SLEEP: begin
      for (int d = 0; d < NUM_DOMAINS; d++) reg_read_check(pd_stat_addr(d), md_model.pd_stat(d), 32'h10F);
    end
    default: begin
      for (int d = 0; d < NUM_DOMAINS; d++) reg_read_check(pd_stat_addr(d), md_model.pd_stat(d), 32'h10F);
      md_steps::check_parked({what, ": in OFF"});
    end
  endcase

  // A second mode is refused while one is entered
  md_steps::write_mode(mode == MODE_IDLE ? MODE_SLEEP : MODE_IDLE);

  // EXIT
  if (mode == MODE_OFF) md_steps::watch_exit();
  md_steps::wake(source, md_model.set);
  check(md_model.wake(source), $sformatf("%s: the model takes no exit", what));
  if (mode == MODE_OFF) begin
    // a wake during the exit only sets its WAKE_CAUSE bit
    md_steps::wait_exit({what, ": exit"});
    md_steps::check_stat({what, ": during the exit"});
    md_steps::write_mode(MODE_IDLE);
    md_steps::wake(source == WAKE_PIN ? WAKE_HOST : WAKE_PIN, '0);
    check(!md_model.wake(source == WAKE_PIN ? WAKE_HOST : WAKE_PIN),
          $sformatf("%s: the model takes a second exit", what));
  end
  md_steps::wait_mode(MODE_ACTIVE, {what, ": exit"});
  md_steps::device_idle();
  wait_sys(40);
  md_model.exit_done(md_steps::started_outside());
  md_steps::check_all({what, ": exit"});

  // ACTIVE written in ACTIVE is accepted and raises the SYS_MODE interrupt
  md_steps::write_mode(MODE_ACTIVE);
  md_steps::check_stat({what, ": ACTIVE written"});
  md_steps::check_irq({what, ": ACTIVE written"});
  if (mode == MODE_OFF) begin
    md_steps::check_rails_back(what);
    md_steps::check_exit_order(md_model.pre_target, what);
  end
  md_steps::check_clocks({what, ": after the exit"});
endtask

// IDLE ENTRY ABORTED
// DMA answers its quiesce late; a pin wake or its deny ends the entry while it waits
task automatic md_idle_entry_abort(bit deny);
  string   what;
  realtime deadline;
  what = deny ? "IDLE entry with a deny" : "wake during the IDLE entry";
  set_watchdog(3_000_000);
  md_steps::setup();
  md_steps::clear();
  if (deny) qdev_mode[D_DMA] = QDEV_DENY;
  else qdev_delay_cycles[D_DMA] = 200;
  md_steps::write_mode(MODE_IDLE);
  deadline = $realtime + 50us;
  while (qreqn[D_DMA] === 1'b1 && $realtime < deadline) @(posedge sys_clk);
  check(qreqn[D_DMA] === 1'b0, $sformatf("%s: DMA never asked to stop", what));
  if (!deny) begin
    md_steps::wake(WAKE_PIN, '0);
    md_model.wake_cause[WAKE_PIN] = 1'b1;
  end
  md_steps::wait_mode(MODE_ACTIVE, what);
  qdev_mode[D_DMA]         = QDEV_ACCEPT;
  qdev_delay_cycles[D_DMA] = 2;
  md_steps::abort(deny ? ABORT_DENY : ABORT_WAKE, D_DMA, what);
  md_steps::check_all(what);
  md_steps::check_clocks(what);
endtask

// DEVICE ACTIVITY IN SLEEP
// Every domain of the set is down once SLEEP is entered, so its clamped QACTIVE and PACTIVE
// cannot end the mode; a pin wake then does
task automatic md_sleep_device_in_sleep();
  string what;
  what = "device activity in SLEEP";
  set_watchdog(3_000_000);
  md_steps::setup();
  md_steps::clear();
  md_steps::write_mode(MODE_SLEEP);
  md_steps::wait_mode(MODE_SLEEP, {what, ": entry"});
  md_model.entry_done();
  md_steps::check_stat({what, ": entry"});
  md_steps::check_irq({what, ": entry"});
  md_steps::check_logs({what, ": entry"});
  md_steps::clear();

  // a host wake with its WAKE_EN bit clear is not counted
  reg_write(REG_WAKE_EN, 32'h00D);
  md_model.wake_en = 4'hD;
  md_steps::wake(WAKE_HOST, '0);
  check(!md_model.wake(WAKE_HOST), $sformatf("%s: the model takes a disabled wake", what));
  qdev_qactive[D_L2]      = 1'b1;
  u_pdev.pactive_value[4] = '1;
  wait_ref(400);
  md_steps::check_stat({what, ": devices active"});
  md_steps::check_wake({what, ": devices active"});

  md_steps::wake(WAKE_PIN, '0);
  check(md_model.wake(WAKE_PIN), $sformatf("%s: the model takes no exit", what));
  md_steps::wait_mode(MODE_ACTIVE, {what, ": exit"});
  md_steps::device_idle();
  md_model.exit_done();
  md_steps::check_all({what, ": exit"});
endtask

// SLEEP ENTRY ABORTED BY DEVICE ACTIVITY
// A device of the set keeps QACTIVE high as it accepts its quiesce, which aborts the entry
task automatic md_sleep_device_abort();
  string what;
  what = "SLEEP entry with device activity";
  set_watchdog(3_000_000);
  md_steps::setup();
  md_steps::clear();
  qdev_qactive[D_L2] = 1'b1;
  md_steps::write_mode(MODE_SLEEP);
  md_steps::wait_mode(MODE_ACTIVE, what);
  md_steps::device_idle();
  md_model.wake_cause[WAKE_DEVICE] = 1'b1;
  md_steps::abort(ABORT_WAKE, 0, what);
  md_steps::check_all(what);
  md_steps::check_clocks(what);
endtask

// OFF WITH APB TRAFFIC THROUGHOUT
task automatic md_cycle_traffic();
  int unsigned before_exit;
  string       what;
  what = "OFF under traffic";
  set_watchdog(1_000_000);
  md_steps::setup();
  md_steps::clear();
  rb_traffic_run  = 1'b1;
  rb_traffic_done = 0;
  fork
    rb_traffic();
  join_none
  md_steps::write_mode(MODE_OFF);
  md_steps::wait_mode(MODE_OFF, {what, ": entry"});
  md_model.entry_done();
  check(rb_traffic_done >= 4, $sformatf("%0d background transfers during the OFF entry", rb_traffic_done));
  before_exit = rb_traffic_done;
  md_steps::wake(WAKE_PIN, '0);
  check(md_model.wake(WAKE_PIN), $sformatf("%s: the model takes no exit", what));
  md_steps::wait_mode(MODE_ACTIVE, {what, ": exit"});
  md_model.exit_done(md_steps::started_outside());

  // The first firmware request after SYS_STAT reads ACTIVE is accepted
  pd_set(dom_vec_t'(1) << D_BOOTROM);
  md_model.down_mask(dom_vec_t'(1) << D_BOOTROM, 1'b0);
  check(rb_traffic_done >= before_exit + 4,
        $sformatf("%0d background transfers during the OFF exit", rb_traffic_done - before_exit));
  rb_traffic_run = 1'b0;
  wait_pd_state(D_BOOTROM, PD_OFF);
  pd_clr(dom_vec_t'(1) << D_BOOTROM);
  md_model.up_mask(dom_vec_t'(1) << D_BOOTROM);
  wait_sys(40);
  md_steps::check_all(what);
  md_steps::check_rails_back(what);
  md_steps::check_clocks(what);
endtask

// WAKE DURING THE OFF ENTRY
// point 0: after the first quiesce and before any POWEROFF; 1: at the first POWEROFF;
// 2: after the first domain is OFF, with others still going down. Domains already off hold
// QREQn low, so point 0 watches only the domains that were on.
task automatic md_off_entry_wake(int point);
  string    what;
  realtime  deadline;
  dom_vec_t pre;
  what = $sformatf("wake during the OFF entry at point %0d", point);
  set_watchdog(3_000_000);
  md_steps::setup();
  md_steps::clear();
  pre = model.target;
  md_steps::write_mode(MODE_OFF);
  deadline = $realtime + 100us;
  case (point)
    0: while ((qreqn & pre) === pre && $realtime < deadline) @(posedge sys_clk);
    1: while (sw_main_en === pre && $realtime < deadline) @(posedge sys_clk);
    default: while ((sw_trickle_en & pre) === pre && $realtime < deadline) @(posedge sys_clk);
  endcase
  check($realtime < deadline, $sformatf("%s: the entry never reached the point", what));
  if (point == 0) check(sw_main_en === pre, $sformatf("%s: a POWEROFF already ran", what));
  md_steps::wake(WAKE_PIN, '0);
  md_steps::wait_mode(MODE_ACTIVE, what);
  md_model.wake_cause[WAKE_PIN] = 1'b1;
  md_steps::abort(ABORT_WAKE, 0, what);
  md_steps::check_all(what);
  md_steps::check_clocks(what);
endtask

// DENY DURING THE OFF ENTRY
// The abort returns through the OFF exit path, as an aborted OFF entry must
task automatic test_md_off_deny();
  string what;
  what = "OFF entry with a deny";
  set_watchdog(3_000_000);
  md_steps::setup();
  reg_write(REG_PD_ERR, 32'hFF);
  md_steps::clear();
  qdev_mode[D_L2] = QDEV_DENY;
  md_steps::write_mode(MODE_OFF);
  md_steps::wait_mode(MODE_ACTIVE, what);
  md_steps::abort(ABORT_DENY, D_L2, what);
  reg_read_check(REG_PD_ERR, PD_ERR_DENY | (32'(REQ_MODE) << 8) | (32'(D_L2) << 16),
                 PD_ERR_DENY | PD_ERR_SRC | PD_ERR_DOMAIN);
  qdev_mode[D_L2] = QDEV_ACCEPT;
  md_steps::check_all(what);
  md_steps::check_clocks(what);
endtask

// OFF EXIT WITH BOOTROM OFF BEFORE THE ENTRY
// The exit powers BOOTROM up with every other domain, so MGMT boots from it, and the pre-entry
// target takes it down again only once MGMT is out of reset
task automatic test_md_off_bootrom_off();
  dom_vec_t    bootrom;
  verdict_e    verdict;
  logic [31:0] value;
  realtime     mgmt_out;
  realtime     rom_out;
  realtime     rom_down;
  string       what;
  what    = "OFF exit with BOOTROM off before the entry";
  bootrom = dom_vec_t'(1) << D_BOOTROM;
  set_watchdog(1_000_000);
  md_steps::boot();

  // BOOTROM off, every other domain on with a state of its own
  pd_request(1'b1, bootrom, verdict);
  check(verdict == VERDICT_ACCEPT, $sformatf("%s: BOOTROM power-down %s in the model", what, verdict.name()));
  md_model.down_mask(bootrom, 1'b0);
  wait_targets(DOM_ALL, model.target);
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    value = {8'(d), 24'h3C_5A00 + 24'(d)};
    if (model.target[d]) begin
      check(u_ret.write_state(d, value, ~value), $sformatf("%s state not writable", dom_name(d)));
      md_model.write_state(d, value, ~value);
    end
  end
  for (int r = 0; r < NUM_RAILS; r++) md_pre_vcode[r] = vreg_code[r];
  for (int p = 0; p < NUM_PLLS; p++) md_pre_pll_cfg[p] = pll_cfg[p];
  md_pre_pll_en = pll_en;
  md_steps::check_irq({what, ": BOOTROM off"});
  md_steps::check_domains({what, ": BOOTROM off"});
  reg_write(REG_PD_ERR, 32'hFF);
  md_steps::clear();

  // ENTRY
  md_steps::write_mode(MODE_OFF);
  md_steps::wait_mode(MODE_OFF, {what, ": entry"});
  md_model.entry_done();
  md_steps::check_stat({what, ": entry"});
  md_steps::check_irq({what, ": entry"});
  md_steps::check_logs({what, ": entry"});
  for (int d = 0; d < NUM_DOMAINS; d++) reg_read_check(pd_stat_addr(d), md_model.pd_stat(d), 32'h10F);
  md_steps::check_parked({what, ": in OFF"});
  md_steps::clear();

  // EXIT
  md_steps::watch_exit();
  md_steps::wake(WAKE_PIN, '0);
  check(md_model.wake(WAKE_PIN), $sformatf("%s: the model takes no exit", what));
  md_steps::wait_mode(MODE_ACTIVE, {what, ": exit"});
  wait_sys(40);
  md_model.exit_done(md_steps::started_outside());
  md_steps::check_all({what, ": exit"});
  reg_read_check(REG_PD_ERR, 32'h0, PD_ERR_FLAGS);

  // BOOTROM out of reset ahead of MGMT, and its power-down only after MGMT
  mgmt_out = event_time(D_MGMT, EV_RST_OFF);
  rom_out  = event_time(D_BOOTROM, EV_RST_OFF);
  rom_down = event_time(D_BOOTROM, EV_QREQ_LO);
  check(mgmt_out >= 0 && rom_out >= 0 && rom_out < mgmt_out,
        $sformatf("%s: BOOTROM out of reset at %0t, MGMT at %0t", what, rom_out, mgmt_out));
  check(rom_down > mgmt_out,
        $sformatf("%s: BOOTROM quiesced at %0t, MGMT out of reset at %0t", what, rom_down, mgmt_out));
  md_steps::check_rails_back(what);
  md_steps::check_exit_order(md_model.pre_target, what);
endtask

// DENY DURING THE SLEEP ENTRY
task automatic test_md_sleep_deny();
  logic [31:0] word;
  string       what;
  what = "SLEEP entry with a deny";
  set_watchdog(3_000_000);
  md_steps::setup();
  reg_write(REG_PD_ERR, 32'hFF);
  md_steps::clear();
  qdev_mode[D_L2] = QDEV_DENY;
  md_steps::write_mode(MODE_SLEEP);
  md_steps::wait_mode(MODE_ACTIVE, what);
  md_steps::abort(ABORT_DENY, D_L2, what);
  reg_read(REG_PD_ERR, word);
  check((word & PD_ERR_DENY) != 0 && word[9:8] == 2'(REQ_MODE) && word[20:16] == 5'(D_L2),
        $sformatf("PD_ERR 'h%08h, expected DENY SRC mode DOMAIN L2", word));
  qdev_mode[D_L2] = QDEV_ACCEPT;
  md_steps::check_all(what);
endtask

// A cluster of the set denies its move to retention: ABORT deny with the cluster, and PSTATE
// keeps the denied value because the request returns to the state the device holds
task automatic test_md_sleep_p_deny();
  logic [31:0] word;
  string       what;
  what = "SLEEP entry with a P-Channel deny";
  set_watchdog(3_000_000);
  md_steps::setup();
  reg_write(REG_PD_ERR, 32'hFF);
  md_steps::clear();
  u_pdev.mode[4] = u_pdev.PDEV_DENY;
  md_steps::write_mode(MODE_SLEEP);
  md_steps::wait_mode(MODE_ACTIVE, what);
  check(u_pdev.denies[4] == 1, $sformatf("%s: CL4 denied %0d times", what, u_pdev.denies[4]));
  md_steps::abort(ABORT_DENY, 4, what, 1'b1);
  reg_read(REG_PD_ERR, word);
  check((word & PD_ERR_DENY) != 0 && word[9:8] == 2'(REQ_MODE),
        $sformatf("%s: PD_ERR 'h%08h, expected DENY with SRC mode", what, word));
  u_pdev.mode[4] = u_pdev.PDEV_ACCEPT;
  md_steps::check_all(what);
endtask

// RETENTION ACROSS A POWER CYCLE
// CL3 and L2 save to retention, L2 with its SRAM off and CL5 without retention; each is
// powered down and up by firmware
task automatic test_md_ret_power_cycle();
  string    what;
  dom_vec_t mask;
  what = "power cycle with retention";
  set_watchdog(2_000_000);
  md_steps::setup();
  mask = dom_vec_t'((1 << 3) | (1 << 5) | (1 << (D_CL0_MEM + 3)) | (1 << D_L2));
  reg_write(REG_RET_EN, 32'((1 << 3) | (1 << D_L2)));
  reg_write(REG_SRAM_OFF, 32'(1 << D_L2));
  model.ret_en[3]    = 1'b1;
  model.ret_en[D_L2] = 1'b1;
  md_model.sram_off  = dom_vec_t'(1 << D_L2);
  md_steps::clear();
  pd_set(mask);
  md_model.down_mask(mask, 1'b0);
  wait_targets(mask, model.target);
  md_steps::check_domains({what, ": down"});
  md_steps::check_logs({what, ": down"});
  md_steps::check_retention({what, ": down"});
  md_steps::clear();
  pd_clr(mask);
  md_model.up_mask(mask);
  wait_targets(mask, model.target);
  md_steps::check_domains({what, ": up"});
  md_steps::check_logs({what, ": up"});
  md_steps::check_retention({what, ": up"});
  md_steps::check_irq(what);
endtask

// A SLEEP set whose removal leaves no valid power state: the scheduler refuses the entry
// request, PD_ERR.STATE from the mode source, ABORT refused and nothing moves
task automatic test_md_sleep_refused();
  string what;
  what = "SLEEP entry refused";
  set_watchdog(2_000_000);
  md_steps::setup();
  reg_write(REG_SLEEP_MASK, 32'(1 << D_MGMT));
  md_model.sleep_mask = dom_vec_t'(1 << D_MGMT);
  reg_write(REG_PD_ERR, 32'hFF);
  md_steps::clear();
  md_steps::write_mode(MODE_SLEEP);
  md_steps::wait_mode(MODE_ACTIVE, what);
  check(!model.row_ok(model.target & ~dom_vec_t'(1 << D_MGMT), 1'b0),
        $sformatf("%s: the model finds a valid row", what));
  md_steps::abort(ABORT_REFUSED, 0, what);
  reg_read_check(REG_PD_ERR, PD_ERR_STATE | (32'(REQ_MODE) << 8) | (32'd31 << 16),
                 PD_ERR_FLAGS | PD_ERR_SRC | PD_ERR_DOMAIN);
  md_steps::check_all(what);
endtask

// A software warm reset during a SLEEP entry aborts it (ABORT warm). L2 answers its quiesce
// late, which holds the entry in SLEEP_DOWN; the rest of the set is OFF by the time the warm
// reset starts, so its warm set is every domain on outside the set but HOST.
task automatic test_md_sleep_warm_abort();
  string    what;
  realtime  deadline;
  realtime  warm_start;
  reach_t   reach[NUM_DOMAINS];
  dom_vec_t others;
  what = "warm reset in the SLEEP entry";
  set_watchdog(3_000_000);
  md_steps::setup();
  md_steps::clear();
  qdev_delay_cycles[D_L2] = 4000;
  md_steps::write_mode(MODE_SLEEP);
  deadline = $realtime + 100us;
  while (qreqn[D_L2] === 1'b1 && $realtime < deadline) @(posedge sys_clk);
  check(qreqn[D_L2] === 1'b0, $sformatf("%s: the entry never quiesced L2", what));
  reg_write(REG_RST_REQ, 32'(RST_REQ_WARM));
  deadline = $realtime + 200us;
  while (rst_n[R_MGMT] === 1'b1 && $realtime < deadline) @(posedge sys_clk);
  warm_start = $realtime;
  while (rst_n[R_MGMT] !== 1'b1 && $realtime < deadline) @(posedge sys_clk);
  check(rst_n[R_MGMT] === 1'b1, $sformatf("%s: MGMT not reset and released within 200 us", what));
  qdev_delay_cycles[D_L2] = 2;
  md_steps::wait_mode(MODE_ACTIVE, what);

  // The stimulus point: the set but L2 down and L2 still waiting when the warm reset began
  others = md_model.set;
  others[D_L2] = 1'b0;
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    if (others[d]) begin
      check(event_time(d, EV_TRICKLE_OFF) >= 0 && event_time(d, EV_TRICKLE_OFF) < warm_start,
            $sformatf("%s: %s not OFF when the warm reset began", what, dom_name(d)));
    end
  end
  check(event_time(D_L2, EV_QACCEPT) < 0 || event_time(D_L2, EV_QACCEPT) > warm_start,
        $sformatf("%s: L2 accepted before the warm reset began", what));

  wait_sys(40);
  for (int d = 0; d < NUM_DOMAINS; d++) reach[d] = md_model.measure_reach(d, 1'b1);
  md_model.warm_reset(md_model.warm_set(md_model.pre_target & ~md_model.set), '0, CAUSE_SW);
  md_model.abort(ABORT_WARM, 0, reach, '0);
  reg_read_check(REG_RST_CAUSE, 32'(md_model.cause));
  md_steps::check_all(what);
endtask

// P-CHANNEL CASES
// A cluster that denies its move off twice or more: PD_ERR.DENY, retries after the backoff,
// then the move, the power-down and the power-up
task automatic test_lpi_p_deny();
  logic [31:0] word;
  string       what;
  what = "CL3 P-Channel deny";
  set_watchdog(1_000_000);
  md_steps::boot();
  reg_write(REG_DENY_BACKOFF, 32'd300);
  reg_write(REG_PD_ERR, 32'hFF);
  u_pdev.mode[3] = u_pdev.PDEV_DENY;
  md_steps::clear();
  pd_set(dom_vec_t'(1) << 3);
  while (!(u_pdev.denies[3] >= 2) && sys_cycles - request_setup_cycle < 20_000) @(posedge sys_clk);
  check(u_pdev.denies[3] >= 2, "P-Channel deny not retried after the backoff");
  reg_read(REG_PD_ERR, word);
  check((word & PD_ERR_DENY) != 0 && word[20:16] == 5'd3, $sformatf("PD_ERR 'h%08h after a P-Channel deny", word));
  check(iso_en[3] === 1'b0 && sw_main_en[3] === 1'b1, "CL3 left NORMAL after a P-Channel deny");
  md_model.irq[IRQ_PD_ERR] = 1'b1;

  // the device answers the handshake in flight with a deny or an accept, as its mode then says
  u_pdev.mode[3] = u_pdev.PDEV_ACCEPT;
  wait_pd_state(3, PD_OFF);
  for (int i = 0; i < u_pdev.denies[3]; i++) md_model.p_denied(3, PST_OFF);
  md_model.down(3, 1'b0);
  md_model.irq[IRQ_PD_DONE] = 1'b1;
  md_steps::check_logs({what, ": down"});
  md_steps::check_irq({what, ": down"});
  md_steps::clear();
  pd_clr(dom_vec_t'(1) << 3);
  md_model.up(3);
  md_model.irq[IRQ_PD_DONE] = 1'b1;
  wait_pd_state(3, PD_NORMAL);
  md_steps::check_domains({what, ": up"});
  md_steps::check_logs({what, ": up"});
  md_steps::check_irq({what, ": up"});
endtask

// PACTIVE of a cluster that has moved to retention in the SLEEP entry aborts the entry
task automatic test_lpi_p_pactive_wake();
  string what;
  what = "SLEEP entry with PACTIVE on CL4";
  set_watchdog(2_000_000);
  md_steps::setup();
  md_steps::clear();
  u_pdev.pactive_value[4] = 4'b1000;
  md_steps::write_mode(MODE_SLEEP);
  md_steps::wait_mode(MODE_ACTIVE, what);
  md_steps::device_idle();
  check(u_pdev.first_time(4, u_pdev.PEV_ACCEPT, PST_RET) >= 0,
        $sformatf("CL4 never moved to RET:%s", u_pdev.log_string(4)));
  md_model.wake_cause[WAKE_DEVICE] = 1'b1;
  md_steps::abort(ABORT_WAKE, 0, what);
  md_steps::check_all(what);
endtask

// A P-Channel that never answers: LPI_ERR and the interrupt, PREQ held, then the late answer
task automatic test_lpi_p_timeout();
  pd_state_e state;
  string     what;
  what = "CL3 P-Channel timeout";
  set_watchdog(1_000_000);
  md_steps::boot();
  reg_write(REG_LPI_TIMEOUT, 32'd3);
  reg_write(REG_LPI_ERR, 32'hFF_FFFF);
  ck_irq_only(IRQ_LPI_ERR);
  u_pdev.mode[3] = u_pdev.PDEV_STALL;
  md_steps::clear();
  pd_set(dom_vec_t'(1) << 3);
  ck_wait_irq(10us, "P-Channel timeout");
  reg_read_check(REG_LPI_ERR, 32'h8, 32'hFF_FFFF);
  check(preq[3] === 1'b1, "PREQ withdrawn after the timeout");
  read_pd_state(3, state);
  check(state != PD_OFF && iso_en[3] === 1'b0, "CL3 went down without a P-Channel accept");
  u_pdev.mode[3] = u_pdev.PDEV_ACCEPT;
  wait_pd_state(3, PD_OFF);
  md_model.down(3, 1'b0);
  md_model.irq[IRQ_PD_DONE] = 1'b1;
  md_model.irq[IRQ_LPI_ERR] = 1'b1;
  reg_read_check(REG_LPI_FORCED, 32'h0, 32'hFF);
  md_steps::check_logs(what);
  md_steps::check_irq(what);
  md_steps::check_domains(what);
endtask

// CRIT AND HOT SHUTDOWN
task automatic md_crit();
  ck_therm_setup();
  ck_trip(0, 'hA00, 'hB00, 'h20);
  ck_set_sensor(0, 'hB40);
endtask

task automatic md_wait_hot_off(string what, dom_vec_t stalled_p, dom_vec_t q_stopped = '0);
  logic [31:0] word;
  md_steps::wait_hot_parked(word);
  md_model.hot_shutdown(stalled_p, q_stopped);
  md_steps::check_stat({what, ": hot"});
  md_steps::check_domains({what, ": hot"});
  md_steps::check_logs({what, ": hot"});
  md_steps::check_parked({what, ": hot"});
  md_steps::clear();
endtask

// Cool-down and a wake end the hot shutdown with a cold boot logged as thermal
task automatic md_hot_exit(string what, bit wake_first);
  if (wake_first) begin
    md_steps::wake(WAKE_PIN, '0);
    void'(md_model.wake(WAKE_PIN));
    wait_ref(200);
    check(rst_n[R_MGMT] === 1'b0 && pll_en === '0, $sformatf("%s: the chip left the hot shutdown while hot", what));
    md_steps::check_stat({what, ": woken while hot"});
    ck_set_sensor(0, 'h900);
  end else begin
    ck_set_sensor(0, 'h900);
    wait_ref(200);
    check(rst_n[R_MGMT] === 1'b0, $sformatf("%s: the chip booted without a wake", what));
    md_steps::check_stat({what, ": cool"});
    md_steps::wake(WAKE_PIN, '0);
    void'(md_model.wake(WAKE_PIN));
  end
  wait_mgmt_released(30_000);
  if (rst_n[R_MGMT] !== 1'b1) report();
  wait_boot_done();
  md_model.thermal_boot();
  wait_targets(DOM_ALL, model.target);
  reg_read_check(REG_RST_CAUSE, 32'(md_model.cause));
  md_steps::check_all({what, ": cold boot"});
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b0;
  for (int c = 0; c < NUM_CLUSTERS; c++) u_pdev.allow_forced[c] = 1'b0;
endtask

task automatic test_md_hot_shutdown();
  set_watchdog(3_000_000);
  md_steps::setup();
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b1;
  md_steps::clear();
  md_crit();
  md_wait_hot_off("hot shutdown", '0);
  md_steps::write_mode(MODE_ACTIVE);
  md_hot_exit("hot shutdown", 1'b1);
endtask

task automatic test_md_crit_in_off_entry();
  realtime  deadline;
  dom_vec_t pre;
  set_watchdog(3_000_000);
  md_steps::setup();
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b1;
  md_steps::clear();
  pre = model.target;
  md_steps::write_mode(MODE_OFF);
  deadline = $realtime + 100us;
  while (sw_main_en === pre && $realtime < deadline) @(posedge sys_clk);
  md_crit();
  md_wait_hot_off("crit in the OFF entry", '0);
  md_hot_exit("crit in the OFF entry", 1'b0);
endtask

// A crit in IDLE: the clocks of the IDLE set restart and its domains go down forced from the
// channels that IDLE stopped, so QREQn does not move again
task automatic test_md_crit_in_idle();
  string what;
  what = "crit in IDLE";
  set_watchdog(3_000_000);
  md_steps::setup();
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b1;
  md_steps::clear();
  md_steps::write_mode(MODE_IDLE);
  md_steps::wait_mode(MODE_IDLE, what);
  md_model.entry_done();
  md_steps::check_logs({what, ": entry"});
  md_steps::check_irq({what, ": entry"});
  md_steps::clear();
  md_crit();
  md_wait_hot_off(what, '0, md_model.set);
  md_hot_exit(what, 1'b0);
endtask

// A forced P-Channel: the hot shutdown goes on past a cluster that never answers
task automatic test_lpi_p_forced_hot();
  set_watchdog(3_000_000);
  md_steps::setup();
  reg_write(REG_LPI_TIMEOUT, 32'd3);
  reg_write(REG_LPI_FORCED, 32'hFF_FFFF);
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b1;
  u_pdev.mode[2]         = u_pdev.PDEV_STALL;
  u_pdev.allow_forced[2] = 1'b1;
  md_steps::clear();
  md_crit();
  md_wait_hot_off("hot shutdown past a stalled P-Channel", dom_vec_t'(1) << 2);
  reg_read_check(REG_LPI_FORCED, 32'h4, 32'h4);
  u_pdev.mode[2] = u_pdev.PDEV_ACCEPT;
  md_hot_exit("hot shutdown past a stalled P-Channel", 1'b0);
endtask

// WARM RESET IN IDLE, BROWNOUT IN THE SLEEP ENTRY
// The warm reset ends IDLE through IDLE_RUN without a WAKE_CAUSE bit
task automatic test_md_wdog_in_idle();
  realtime  deadline;
  string    what;
  dom_vec_t idle_set;
  what     = "warm reset in IDLE";
  idle_set = dom_vec_t'((1 << D_MGMT) | (1 << D_DMA));
  set_watchdog(2_000_000);
  md_steps::setup();
  reg_write(REG_IDLE_MASK, 32'(idle_set));
  md_model.idle_mask = idle_set;
  md_steps::clear();
  md_steps::write_mode(MODE_IDLE);
  md_steps::wait_mode(MODE_IDLE, what);
  md_model.entry_done();
  md_steps::check_stat({what, ": entry"});
  md_steps::check_logs({what, ": entry"});
  ck_check_stopped(C_DMA, 300ns, "DMA clock in IDLE");
  md_steps::clear();
  wdog_req = 1'b1;
  wait_ref(4);
  wdog_req = 1'b0;
  deadline = $realtime + 200us;
  while (rst_n[R_MGMT] === 1'b1 && $realtime < deadline) @(posedge sys_clk);
  while (rst_n[R_MGMT] !== 1'b1 && $realtime < deadline) @(posedge sys_clk);
  check(rst_n[R_MGMT] === 1'b1 && event_time(D_MGMT, EV_RST_ON) >= 0,
        "warm reset in IDLE: MGMT not reset and released within 200 us");
  if (rst_n[R_MGMT] !== 1'b1) report();
  md_steps::wait_mode(MODE_ACTIVE, what);
  md_model.warm_reset(md_model.warm_set(model.target), md_model.set, CAUSE_WDOG);
  reg_read_check(REG_RST_CAUSE, 32'(md_model.cause));
  md_steps::check_all({what, ": after"});
  check(clk_live[D_MGMT] && clk_live[D_DMA], "MGMT or DMA clock not running after the warm reset");
  ck_check_mhz(C_DMA, ck_expect(C_DMA, SRC_RO, 1), "DMA clock after the warm reset", 400ns);
endtask

// A brownout resets the always-on window too, so the boot sees none of the entry
task automatic test_md_brownout_sleep_entry();
  realtime deadline;
  string   what;
  what = "brownout in the SLEEP entry";
  set_watchdog(3_000_000);
  md_steps::setup();
  md_steps::clear();
  md_steps::write_mode(MODE_SLEEP);
  deadline = $realtime + 100us;
  while (qreqn[4] === 1'b1 && $realtime < deadline) @(posedge sys_clk);
  check(qreqn[4] === 1'b0, "SLEEP entry never quiesced CL4");
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b1;
  for (int c = 0; c < NUM_CLUSTERS; c++) u_pdev.allow_forced[c] = 1'b1;
  mon_en   = 1'b0;
  brownout = 1'b1;
  wait_ref(20);
  brownout = 1'b0;
  md_steps::clear();
  mon_en   = 1'b1;
  model.reset_cold();
  md_model.reset_always_on();
  md_model.reset_cold();
  md_model.cause = CAUSE_BROWNOUT;
  wait_boot_done();
  md_model.boot('0);
  wait_targets(DOM_ALL, model.target);
  reg_read_check(REG_RST_CAUSE, 32'(md_model.cause));
  reg_read_check(REG_SLEEP_MASK, 32'(md_model.sleep_mask));
  md_steps::check_all(what);
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b0;
  for (int c = 0; c < NUM_CLUSTERS; c++) u_pdev.allow_forced[c] = 1'b0;
endtask

// DISPATCH
task automatic run_modes_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "mode_idle_wake_pin":            fork md_cycle(MODE_IDLE, WAKE_PIN); join
    "mode_idle_wake_host":           fork md_cycle(MODE_IDLE, WAKE_HOST); join
    "mode_idle_wake_timer":          fork md_cycle(MODE_IDLE, WAKE_TIMER); join
    "mode_idle_wake_device":         fork md_cycle(MODE_IDLE, WAKE_DEVICE); join
    "mode_sleep_wake_pin":           fork md_cycle(MODE_SLEEP, WAKE_PIN); join
    "mode_sleep_wake_host":          fork md_cycle(MODE_SLEEP, WAKE_HOST); join
    "mode_sleep_wake_timer":         fork md_cycle(MODE_SLEEP, WAKE_TIMER); join
    "mode_sleep_device_abort":       fork md_sleep_device_abort(); join
    "mode_idle_entry_wake":          fork md_idle_entry_abort(1'b0); join
    "mode_idle_deny":                fork md_idle_entry_abort(1'b1); join
    "mode_sleep_device_in_sleep":    fork md_sleep_device_in_sleep(); join
    "mode_off_wake_pin":             fork md_cycle(MODE_OFF, WAKE_PIN); join
    "mode_off_wake_host":            fork md_cycle(MODE_OFF, WAKE_HOST); join
    "mode_off_wake_timer":           fork md_cycle(MODE_OFF, WAKE_TIMER); join
    "mode_off_apb_traffic":          fork md_cycle_traffic(); join
    "mode_off_wake_before_poweroff": fork md_off_entry_wake(0); join
    "mode_off_wake_at_poweroff":     fork md_off_entry_wake(1); join
    "mode_off_wake_after_poweroff":  fork md_off_entry_wake(2); join
    "mode_sleep_deny":               fork test_md_sleep_deny(); join
    "mode_off_deny":                 fork test_md_off_deny(); join
    "mode_off_bootrom_off":          fork test_md_off_bootrom_off(); join
    "mode_sleep_p_deny":             fork test_md_sleep_p_deny(); join
    "mode_sleep_refused":            fork test_md_sleep_refused(); join
    "mode_sleep_warm_abort":         fork test_md_sleep_warm_abort(); join
    "mode_ret_power_cycle":          fork test_md_ret_power_cycle(); join
    "mode_hot_shutdown_boot":        fork test_md_hot_shutdown(); join
    "mode_crit_in_off_entry":        fork test_md_crit_in_off_entry(); join
    "mode_crit_in_idle":             fork test_md_crit_in_idle(); join
    "mode_wdog_in_idle":             fork test_md_wdog_in_idle(); join
    "mode_brownout_sleep_entry":     fork test_md_brownout_sleep_entry(); join
    "lpi_p_deny":                    fork test_lpi_p_deny(); join
    "lpi_p_pactive_wake":            fork test_lpi_p_pactive_wake(); join
    "lpi_p_timeout":                 fork test_lpi_p_timeout(); join
    "lpi_p_forced_hot":              fork test_lpi_p_forced_hot(); join
    default: known = 1'b0;
  endcase
endtask
