// Corner cases of the mode, domain controller and scheduler rules at the PRCM top level.

localparam int unsigned CR_SLOW_MAIN_NS = 5000;   // main stage ack held back past the cancel
localparam int unsigned CR_ISO_TRIES    = 16;
localparam int unsigned CR_QUIESCE_WAIT = 24;     // device cycles before the accept, PERIPH
localparam int unsigned CR_SW_TIMEOUT   = 3;      // microseconds
localparam int unsigned CR_HOLD_WINDOW  = 24;     // sys cycles searched each side of the first entry
localparam int unsigned CR_HOLD_STEPS   = 4;
localparam logic [31:0] CR_PD_ERR_ALL   = 32'h1F;
localparam logic [31:0] CR_PD_ERR_MASK  = 32'h1F_031F;

// Hold cases: the sys cycle of the last SYS_MODE interrupt rise, and the cases counted
longint      cr_irq_cycle = -1;
int unsigned cr_hold_entries = 0;
int unsigned cr_hold_late_events = 0;
int unsigned cr_hold_early_ends = 0;

class corner_steps;

  // BUS
  // A write that starts in the cycle after the call, with no idle cycle
  static task write_now(logic [APB_ADDR_W-1:0] addr, logic [31:0] data, output bit err);
    logic [31:0] unused;
    u_apb.transfer(1'b1, addr, data, 4'hF, 0, unused, err);
  endtask

  static task write_now_ok(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    bit err;
    write_now(addr, data, err);
    check(!err, $sformatf("write 'h%03h = 'h%08h answered PSLVERR", addr, data));
  endtask

  static function longint access_end();
    return u_apb.last_setup_cycle + 1 + u_apb.last_wait_cycles;
  endfunction

  // Poll SYS_STAT until ABORT reads a cause
  static task wait_abort(string what, output logic [31:0] word);
    realtime deadline;
    deadline = $realtime + 20us;
    do begin
      reg_read(REG_SYS_STAT, word);
      if (word[14:12] != 3'd0) break;
    end while ($realtime < deadline);
    check(word[14:12] == 3'(ABORT_WARM),
          $sformatf("%s: SYS_STAT 'h%08h, expected ABORT warm while the entry waits", what, word));
  endtask

  // A warm reset has asserted and released the reset of a domain
  static task wait_domain_reset(int d, string what);
    realtime deadline;
    deadline = $realtime + 100us;
    while (event_time(d, EV_RST_ON) < 0 && $realtime < deadline) @(posedge sys_clk);
    while (!dom_rst_released[d] && $realtime < deadline) @(posedge sys_clk);
    check(event_time(d, EV_RST_ON) >= 0 && dom_rst_released[d],
          $sformatf("%s: %s not reset and released within 100 us", what, dom_name(d)));
  endtask

  // WARM RESET IN AN ENTRY
  // DMA holds its quiesce, so the IDLE entry waits in IDLE_QUIESCE when the warm reset comes.
  // The entry had moved no pin of the set but QREQn and QACCEPT, which are also the warm
  // quiesce's, so the abort adds nothing and the warm reset predicts every channel.
  static task warm_in_idle_entry();
    string       what;
    realtime     deadline;
    logic [31:0] word;
    reach_t      reach[NUM_DOMAINS];
    dom_vec_t    members;
    what = "warm reset in the IDLE entry";
    md_steps::clear();
    qdev_mode[D_DMA] = QDEV_STALL;
    md_steps::write_mode(MODE_IDLE);
    deadline = $realtime + 50us;
    while (qreqn[D_DMA] === 1'b1 && $realtime < deadline) @(posedge sys_clk);
    check(qreqn[D_DMA] === 1'b0, $sformatf("%s: the entry never asked DMA to stop", what));

    reg_read(REG_SYS_STAT, word);
    check(word[4] && word[3:2] == 2'(MODE_IDLE) && word[1:0] == 2'(MODE_ACTIVE),
          $sformatf("%s: SYS_STAT 'h%08h before the warm reset, expected the IDLE entry", what, word));
    members = md_model.warm_set(model.target);
    reg_write(REG_RST_REQ, 32'(RST_REQ_WARM));
    wait_abort(what, word);
    check(event_time(D_DMA, EV_QACCEPT) < 0, $sformatf("%s: DMA accepted before the abort", what));
    qdev_mode[D_DMA] = QDEV_ACCEPT;
    wait_domain_reset(D_MGMT, what);
    md_steps::wait_mode(MODE_ACTIVE, what);
    wait_sys(40);

    foreach (reach[d]) reach[d] = '{main_steps: 0, p_steps: 0};
    md_model.abort(ABORT_WARM, 0, reach, '0);
    md_model.warm_reset(members, '0, CAUSE_SW);
    reg_read_check(REG_RST_CAUSE, 32'(md_model.cause));
    md_steps::check_all(what);
  endtask

  // DMA holds its quiesce in the OFF entry, so every other domain goes OFF and NOC, its
  // parent, stays NORMAL. The warm set is then NOC alone. NOC never starts its power-down,
  // because DMA never reaches OFF, so its channel moves for the warm reset only.
  static task warm_in_off_entry();
    string       what;
    realtime     deadline;
    logic [31:0] word;
    reach_t      reach[NUM_DOMAINS];
    dom_vec_t    pre;
    dom_vec_t    held;
    dom_vec_t    members;
    dom_vec_t    started;
    what = "warm reset in the OFF entry";
    md_steps::clear();
    pre  = model.target;
    held = dom_vec_t'((1 << D_DMA) | (1 << D_NOC));
    qdev_mode[D_DMA] = QDEV_STALL;
    md_steps::write_mode(MODE_OFF);
    deadline = $realtime + 100us;
    while ((sw_trickle_en & pre & ~held) !== '0 && $realtime < deadline) @(posedge sys_clk);
    check((sw_trickle_en & pre & ~held) === '0,
          $sformatf("%s: trickle enables %h, expected all off but DMA and NOC", what, sw_trickle_en));
    check(qreqn[D_DMA] === 1'b0 && event_time(D_DMA, EV_QACCEPT) < 0,
          $sformatf("%s: DMA not waiting on its quiesce", what));
    check(event_log[D_NOC].size() == 0, $sformatf("%s: NOC moved:%s", what, log_string(D_NOC)));

    reg_read(REG_SYS_STAT, word);
    check(word[4] && word[3:2] == 2'(MODE_OFF),
          $sformatf("%s: SYS_STAT 'h%08h before the warm reset, expected the OFF entry", what, word));
    members = md_model.warm_set(dom_vec_t'(1) << D_NOC);
    reg_write(REG_RST_REQ, 32'(RST_REQ_WARM));
    wait_abort(what, word);
    check(event_time(D_DMA, EV_QACCEPT) < 0, $sformatf("%s: DMA accepted before the abort", what));
    qdev_mode[D_DMA] = QDEV_ACCEPT;
    wait_domain_reset(D_NOC, what);
    md_steps::wait_mode(MODE_ACTIVE, what);
    wait_sys(40);

    started = md_steps::started_outside();
    foreach (reach[d]) reach[d] = md_model.measure_reach(d, model.ret_en[d]);
    reach[D_NOC] = '{main_steps: 0, p_steps: 0};
    md_model.warm_reset(members, '0, CAUSE_SW);
    md_model.abort(ABORT_WARM, 0, reach, started);
    reg_read_check(REG_RST_CAUSE, 32'(md_model.cause));
    md_steps::check_all(what);
  endtask

  // CANCEL PATHS
  // A power-up overtaken before ISO_OFF opens its switches and ends in OFF: the events of the
  // power-up up to the last one reached, then the main and trickle enables fall. The mode
  // model has no such path, so it is built here from the cancel rules.
  static function void cancelled_up(int d, pin_event_e last);
    event_list_t plan;
    bit          main_on;
    plan    = model.power_up(d);
    main_on = 1'b0;
    foreach (plan[i]) begin
      md_model.add(d, plan[i]);
      if (plan[i] == EV_MAIN_ON) main_on = 1'b1;
      if (plan[i] == last) break;
    end
    if (main_on) md_model.add(d, EV_MAIN_OFF);
    md_model.add(d, EV_TRICKLE_OFF);
    md_model.irq[IRQ_PD_DONE] = 1'b1;
  endfunction

  // Retention save by a power-down, then a power-up cancelled while the main stage waits for
  // its ack, then a whole power-up that restores the save the cancel kept
  static task cancel_in_main(int d);
    string    what;
    dom_vec_t mask;
    realtime  deadline;
    what = $sformatf("%s power-up cancelled in MAIN", dom_name(d));
    mask = dom_vec_t'(1) << d;
    md_steps::clear();
    power_steps::pd_set(mask);
    md_model.down_mask(mask, 1'b0);
    power_steps::wait_pd_state(d, PD_OFF);
    md_steps::check_logs({what, ": power-down"});
    md_steps::check_retention({what, ": power-down"});
    md_steps::check_irq({what, ": power-down"});

    md_steps::clear();
    sw_main_delay_ns[d] = CR_SLOW_MAIN_NS;
    power_steps::pd_clr(mask);
    deadline = $realtime + 20us;
    while (sw_main_en[d] !== 1'b1 && $realtime < deadline) @(posedge sys_clk);
    check(sw_main_en[d] === 1'b1 && sw_main_ack[d] === 1'b0,
          $sformatf("%s: main enable %b ack %b, expected the main stage waiting", what, sw_main_en[d],
                    sw_main_ack[d]));
    power_steps::pd_set(mask);
    power_steps::wait_pd_state(d, PD_OFF);
    wait_sys(8);
    cancelled_up(d, EV_MAIN_ON);
    md_steps::check_logs(what);
    check(event_time(d, EV_RST_OFF) < 0 && event_time(d, EV_CLK_ON) < 0,
          $sformatf("%s: reset released or clock run in a cancelled ramp", what));
    md_steps::check_domains(what);
    md_steps::check_retention(what);
    md_steps::check_irq(what);

    // The main ack of the withdrawn enable never comes, and the next power-up restores
    sw_main_delay_ns[d] = 300;
    md_steps::clear();
    power_steps::pd_clr(mask);
    md_model.up_mask(mask);
    power_steps::wait_pd_state(d, PD_NORMAL);
    wait_sys(40);
    md_steps::check_logs({what, ": power-up"});
    md_steps::check_domains({what, ": power-up"});
    md_steps::check_retention({what, ": power-up"});
    md_steps::check_irq({what, ": power-up"});
  endtask

  // One power-down of a domain with retention from a write that starts at once, returning
  // the sys cycles from its QREQn fall to the isolation rise
  static task timed_power_down(int d, string what, output longint quiesce_to_iso);
    dom_vec_t mask;
    mask = dom_vec_t'(1) << d;
    md_steps::clear();
    write_now_ok(REG_PD_REQ_SET, 32'(mask));
    void'(model.apply(1'b1, mask));
    md_model.down_mask(mask, 1'b0);
    power_steps::wait_pd_state(d, PD_OFF);
    wait_sys(8);
    quiesce_to_iso = event_cycle(d, EV_ISO_ON) - event_cycle(d, EV_QREQ_LO);
    md_steps::check_logs(what);
    md_steps::check_retention(what);
  endtask

  // One power-up from a write that starts at once, returning the sys cycles from its setup
  // cycle to the trickle enable
  static task timed_power_up(int d, string what, output longint request_to_trickle);
    dom_vec_t mask;
    mask = dom_vec_t'(1) << d;
    // the chain acks of the power-down must have fallen, or the power-up waits for them
    while (sw_trickle_ack[d] !== 1'b0 || sw_main_ack[d] !== 1'b0) @(posedge sys_clk);
    wait_sys(8);
    md_steps::clear();
    write_now_ok(REG_PD_REQ_CLR, 32'(mask));
    request_to_trickle = -u_apb.last_setup_cycle;
    void'(model.apply(1'b0, mask));
    md_model.up_mask(mask);
    power_steps::wait_pd_state(d, PD_NORMAL);
    wait_sys(40);
    request_to_trickle += event_cycle(d, EV_TRICKLE_ON);
    md_steps::check_logs(what);
    md_steps::check_retention(what);
  endtask

  // A power-down overtaken in the one cycle of ISO_EN unwinds through ISO_OFF with no save,
  // so isolation is high for exactly one cycle. The cancel is placed from a calibration run
  // and moved a cycle at a time: a cancel that left no isolation pulse came too early, one
  // with a save or a switch-off too late. Every try is checked against the model's cancel path.
  static task cancel_in_iso_en(int d);
    string       what;
    dom_vec_t    mask;
    realtime     deadline;
    longint      quiesce_to_iso;
    longint      request_to_trickle;
    longint      iso_on;
    longint      iso_off;
    int          delay;
    bit          hit;
    reach_t      reach;
    mask = dom_vec_t'(1) << d;
    qdev_delay_cycles[d] = CR_QUIESCE_WAIT;
    timed_power_down(d, $sformatf("%s timed power-down", dom_name(d)), quiesce_to_iso);
    timed_power_up(d, $sformatf("%s timed power-up", dom_name(d)), request_to_trickle);
    info($sformatf("%s: QREQn to isolation %0d cycles, request setup to trickle enable %0d cycles",
                   dom_name(d), quiesce_to_iso, request_to_trickle));

    // The bus starts a write one cycle after the call, and the controller sees the target one
    // cycle before the edge that leaves ISO_EN
    delay = int'(quiesce_to_iso - request_to_trickle) - 1;
    hit   = 1'b0;
    for (int attempt = 0; attempt < CR_ISO_TRIES && !hit; attempt++) begin
      what = $sformatf("%s power-down cancelled %0d cycles after QREQn", dom_name(d), delay);
      md_steps::clear();
      write_now_ok(REG_PD_REQ_SET, 32'(mask));
      void'(model.apply(1'b1, mask));
      deadline = $realtime + 10us;
      while (event_time(d, EV_QREQ_LO) < 0 && $realtime < deadline) @(posedge sys_clk);
      check(event_time(d, EV_QREQ_LO) >= 0, $sformatf("%s: no quiesce", what));
      repeat (delay > 0 ? delay : 0) @(posedge sys_clk);
      write_now_ok(REG_PD_REQ_CLR, 32'(mask));
      void'(model.apply(1'b0, mask));
      power_steps::wait_pd_state(d, PD_NORMAL);
      wait_sys(40);

      reach = md_model.measure_reach(d, 1'b1);
      md_model.cancelled_down(d, 1'b1, reach);
      md_steps::check_logs(what);
      md_steps::check_retention(what);
      md_steps::check_irq(what);

      iso_on  = event_cycle(d, EV_ISO_ON);
      iso_off = event_cycle(d, EV_ISO_OFF);
      if (iso_on < 0) begin
        delay++;
      end else if (event_time(d, EV_SAVE) >= 0 || event_time(d, EV_MAIN_OFF) >= 0) begin
        delay--;
      end else begin
        check(iso_off - iso_on == 1,
              $sformatf("%s: isolation held %0d cycles without a save", what, iso_off - iso_on));
        hit = iso_off - iso_on == 1;
        info($sformatf("%s: unwound from ISO_EN", what));
      end
    end
    check(hit, $sformatf("%s: no cancel met ISO_EN in %0d tries", dom_name(d), CR_ISO_TRIES));
    md_steps::check_domains({dom_name(d), " after the ISO_EN cancels"});
    qdev_delay_cycles[d] = 2;
  endtask

  // REFUSED REQUESTS
  // A firmware request that the hot shutdown or the busy mode FSM refuses: PD_ERR STATE with
  // SRC firmware and DOMAIN 31, the PD_ERR interrupt, and no target changes
  static task refused_request(bit power_off, dom_vec_t mask, dom_vec_t target, string what);
    logic [31:0] word;
    reg_write(REG_PD_ERR, CR_PD_ERR_ALL);
    reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_PD_ERR);
    reg_write(power_off ? REG_PD_REQ_SET : REG_PD_REQ_CLR, 32'(mask));
    reg_read_check(REG_PD_TARGET, 32'(target), 32'hFF_FFFF);
    reg_read(REG_PD_ERR, word);
    check((word & CR_PD_ERR_MASK) == (PD_ERR_STATE | (32'(REQ_FW) << 8) | (32'd31 << 16)),
          $sformatf("%s: PD_ERR 'h%08h, expected STATE with SRC firmware and DOMAIN 31", what, word));
    reg_read(REG_IRQ_STATUS, word);
    check(word[IRQ_PD_ERR], $sformatf("%s: IRQ_STATUS 'h%03h without PD_ERR", what, word[9:0]));
    reg_write(REG_PD_ERR, CR_PD_ERR_ALL);
    reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_PD_ERR);
  endtask

  // SYS_MODE HOLD
  // From IDLE, an exit written by firmware, then after the given delay either an entry to IDLE
  // or ACTIVE and then that entry. Each SYS_MODE write starts at once, and the entry carries a
  // PD_REQ_CLR of NOC in its first cycle after the access. NOC is on, so the request changes
  // nothing when taken and only PD_ERR tells a refusal. Near the end of the exit either outcome
  // of a refused entry's request is allowed; once the entry is accepted the request must be
  // refused.
  static task hold_case(bit active_first, int unsigned delay, output bit accepted);
    string       what;
    bit          err;
    bit          entry_err;
    logic [31:0] word;
    longint      exit_end;
    longint      entry_end;
    longint      irq_seen;
    int unsigned done;
    what = $sformatf("IDLE exit, %0d cycles, %sIDLE with PD_REQ_CLR at once", delay,
                     active_first ? "ACTIVE, " : "");
    reg_write(REG_PD_ERR, CR_PD_ERR_ALL);
    reg_write(REG_IRQ_STATUS, 32'h3FF);
    cr_irq_cycle = -1;
    check(md_model.sys_mode_write(MODE_ACTIVE), $sformatf("%s: the model refuses the exit", what));
    write_now(REG_SYS_MODE, 32'(MODE_ACTIVE), err);
    check(!err, $sformatf("%s: exit written in IDLE refused", what));
    exit_end = access_end();
    repeat (delay) @(posedge sys_clk);

    if (active_first) begin
      write_now(REG_SYS_MODE, 32'(MODE_ACTIVE), err);
      if (!err) begin
        if (md_model.exit_busy) md_model.exit_done();
        void'(md_model.sys_mode_write(MODE_ACTIVE));
      end
    end

    u_apb.follow_gap   = 0;
    u_apb.follow_addr  = REG_PD_REQ_CLR;
    u_apb.follow_wdata = 32'(1) << D_NOC;
    u_apb.follow_armed = 1'b1;
    done = u_apb.follow_done;
    write_now(REG_SYS_MODE, 32'(MODE_IDLE), entry_err);
    entry_end = access_end();
    while (u_apb.follow_done == done) @(posedge sys_clk);
    repeat (12) @(posedge sys_clk);
    irq_seen = cr_irq_cycle;
    reg_read(REG_PD_ERR, word);
    reg_read_check(REG_PD_TARGET, 32'(model.target), 32'hFF_FFFF);
    accepted = !entry_err;

    if (accepted) begin
      cr_hold_entries++;
      if (md_model.exit_busy) md_model.exit_done();
      check(md_model.sys_mode_write(MODE_IDLE), $sformatf("%s: the model refuses the entry", what));
      // irq_o rises three cycles after the event reaches the registers, and the entry's
      // acknowledge reaches them two cycles before PREADY
      if (irq_seen >= 0 && irq_seen - 3 >= entry_end - 2) cr_hold_late_events++;
      info($sformatf("%s: entry PREADY %0d cycles after the exit's, exit event at the registers %0d cycles after the entry acknowledge, request setup %0d cycles after PREADY, PD_ERR 'h%08h",
                     what, entry_end - exit_end, irq_seen < 0 ? 0 : (irq_seen - 3) - (entry_end - 2),
                     u_apb.follow_setup_cycle - entry_end, word));
      if ((word & CR_PD_ERR_MASK) != (PD_ERR_STATE | (32'(REQ_FW) << 8) | (32'd31 << 16))) begin
        cr_hold_early_ends++;
        fail($sformatf("%s: PD_REQ_CLR taken after the accepted entry (PD_ERR 'h%08h)", what, word));
      end
    end
    wait_settled(accepted ? MODE_IDLE : MODE_ACTIVE, what);
    if (!accepted) begin
      if (md_model.exit_busy) md_model.exit_done();
      md_steps::write_mode(MODE_IDLE);
      wait_settled(MODE_IDLE, what);
    end
    md_model.entry_done();
  endtask

  // SYS_STAT polled more often than the mode tests do, since these modes move no domain
  static task wait_settled(sys_mode_e mode, string what);
    logic [31:0] word;
    realtime     deadline;
    deadline = $realtime + 20us;
    do begin
      reg_read(REG_SYS_STAT, word);
      if (word[1:0] == mode && !word[4] && !word[5]) break;
      wait_sys(8);
    end while ($realtime < deadline);
    check(word[1:0] == mode && !word[4] && !word[5],
          $sformatf("%s: SYS_STAT 'h%08h, expected %s with no entry or exit", what, word, mode.name()));
  endtask

  // The delay after the exit write at which an entry is first accepted, found by halving the
  // range; every probe is a hold case of its own
  static task hold_boundary(bit active_first, int unsigned low, int unsigned high,
                            output int unsigned boundary);
    bit          accepted;
    int unsigned middle;
    while (high - low > 1) begin
      middle = (low + high) / 2;
      hold_case(active_first, middle, accepted);
      if (accepted) high = middle;
      else low = middle;
    end
    boundary = high;
  endtask

  // Number of sys cycles from the exit write's PREADY to the first accepted entry write, when
  // entries are written back to back without a request after them
  static task exit_length(output int unsigned cycles);
    bit     err;
    longint exit_end;
    check(md_model.sys_mode_write(MODE_ACTIVE), "exit length: the model refuses the exit");
    write_now(REG_SYS_MODE, 32'(MODE_ACTIVE), err);
    exit_end = access_end();
    do write_now(REG_SYS_MODE, 32'(MODE_IDLE), err); while (err && sys_cycles - exit_end < 20_000);
    check(!err, "exit length: no entry accepted within 20,000 cycles of the exit");
    cycles = int'(u_apb.last_setup_cycle - exit_end);
    md_model.exit_done();
    void'(md_model.sys_mode_write(MODE_IDLE));
    wait_settled(MODE_IDLE, "exit length: entry");
    md_model.entry_done();
  endtask
endclass

// TESTS
task automatic test_corner_warm_entry();
  logic [31:0] value;
  set_watchdog(3_000_000);
  md_steps::boot();
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    value = {8'(d), 24'h3C_5A00 + 24'(d)};
    check(u_ret.write_state(d, value, ~value), $sformatf("%s state not writable", dom_name(d)));
    md_model.write_state(d, value, ~value);
  end
  reg_write(REG_IDLE_MASK, 32'(MD_IDLE_SET));
  reg_write(REG_WAKE_EN, 32'hF0F);
  reg_write(REG_LPI_TIMEOUT, 32'd200);
  md_model.idle_mask = MD_IDLE_SET;
  md_model.wake_en   = 4'hF;
  corner_steps::warm_in_idle_entry();
  corner_steps::warm_in_off_entry();
endtask

task automatic test_corner_cancel();
  logic [31:0] value;
  set_watchdog(2_000_000);
  md_steps::boot();
  power_steps::domain_clocks(D_PERIPH, SRC_PLL3, 1);
  reg_write(REG_RET_EN, 32'(1) << D_PERIPH);
  model.ret_en[D_PERIPH] = 1'b1;
  value = 32'h5A3C_0017;
  check(u_ret.write_state(D_PERIPH, value, ~value), "PERIPH state not writable");
  md_model.write_state(D_PERIPH, value, ~value);
  corner_steps::cancel_in_main(D_PERIPH);
  corner_steps::cancel_in_iso_en(D_PERIPH);
endtask

// CL3_MEM's main stage never acks while CL3 waits in WTGOOD for it: CL3_MEM faults, CL3 is
// held off and returns to OFF with its target still on, and PD_ERR keeps the held-off report
// after the timeout. A retry of CL3_MEM then brings both up.
task automatic test_corner_held_off();
  string       what;
  dom_vec_t    pair;
  dom_vec_t    child;
  dom_vec_t    parent;
  logic [31:0] word;
  realtime     deadline;
  event_list_t plan;
  what   = "CL3_MEM fault under a waiting CL3";
  child  = dom_vec_t'(1) << 3;
  parent = dom_vec_t'(1) << (D_CL0_MEM + 3);
  pair   = child | parent;
  set_watchdog(2_000_000);
  md_steps::boot();
  reg_write(REG_SW_TIMEOUT, CR_SW_TIMEOUT);
  md_steps::clear();
  power_steps::pd_set(pair);
  md_model.down_mask(pair, 1'b0);
  power_steps::wait_targets(pair, model.target);
  md_steps::check_logs({what, ": power-down"});
  md_steps::check_irq({what, ": power-down"});

  // FAULT
  while ((sw_trickle_ack & pair) !== '0 || (sw_main_ack & pair) !== '0) @(posedge sys_clk);
  md_steps::clear();
  reg_write(REG_PD_ERR, CR_PD_ERR_ALL);
  reg_write(REG_PD_DONE, 32'hFF_FFFF);
  sw_main_no_ack[D_CL0_MEM + 3] = 1'b1;
  power_steps::pd_clr(pair);
  deadline = $realtime + 20us;
  while (event_time(3, EV_MAIN_ACK) < 0 && $realtime < deadline) @(posedge sys_clk);
  check(sw_main_ack[3] === 1'b1 && sw_main_en[D_CL0_MEM + 3] === 1'b1 && sw_main_ack[D_CL0_MEM + 3] === 1'b0,
        $sformatf("%s: CL3 not ramped beside its waiting parent; CL3:%s; CL3_MEM:%s", what, log_string(3),
                  log_string(D_CL0_MEM + 3)));
  power_steps::wait_pd_state(D_CL0_MEM + 3, PD_FAULT);
  power_steps::wait_pd_state(3, PD_OFF);
  wait_sys(40);

  rb_model.fault_stage[D_CL0_MEM + 3] = 2;
  plan = rb_model.up_events(D_CL0_MEM + 3);
  rb_model.fault_stage[D_CL0_MEM + 3] = 0;
  foreach (plan[i]) md_model.add(D_CL0_MEM + 3, plan[i]);
  corner_steps::cancelled_up(3, EV_MAIN_ACK);
  md_steps::check_logs(what);
  check(event_time(3, EV_RST_OFF) < 0, $sformatf("%s: CL3 reset released while held off", what));
  check(sw_trickle_en[3] === 1'b0 && sw_main_en[3] === 1'b0 && iso_en[3] === 1'b1,
        $sformatf("%s: CL3 switches or isolation not at OFF", what));
  reg_read_check(REG_PD_TARGET, 32'(model.target), 32'hFF_FFFF);
  reg_read_check(power_steps::pd_stat_addr(3), 32'h100 | 32'(PD_OFF), 32'h10F);
  reg_read_check(power_steps::pd_stat_addr(D_CL0_MEM + 3), 32'h100 | 32'(PD_FAULT), 32'h10F);
  reg_read_check(REG_PD_FAULT, 32'(parent), 32'hFF_FFFF);
  reg_read_check(REG_PD_DONE, 32'(child), 32'(pair));
  reg_read(REG_PD_ERR, word);
  check((word & CR_PD_ERR_MASK) == (PD_ERR_DEP | PD_ERR_TIMEOUT | (32'(REQ_FW) << 8) | (32'd3 << 16)),
        $sformatf("%s: PD_ERR 'h%08h, expected DEP and TIMEOUT with the held-off report last (SRC firmware, DOMAIN 3)",
                  what, word));
  md_model.irq[IRQ_PD_ERR] = 1'b1;
  md_steps::check_irq(what);

  // One report only
  reg_write(REG_PD_ERR, CR_PD_ERR_ALL);
  wait_sys(2000);
  reg_read_check(REG_PD_ERR, 32'h0, CR_PD_ERR_ALL);

  // RETRY
  md_steps::clear();
  sw_main_no_ack[D_CL0_MEM + 3] = 1'b0;
  power_steps::pd_clr(parent);
  md_model.up_mask(pair);
  power_steps::wait_targets(pair, model.target);
  wait_sys(40);
  md_steps::check_logs({what, ": retry"});
  md_steps::check_domains({what, ": retry"});
  md_steps::check_irq({what, ": retry"});
  reg_read_check(REG_PD_FAULT, 32'h0, 32'hFF_FFFF);
  reg_read_check(REG_PD_ERR, 32'h0, CR_PD_ERR_ALL);
endtask

// MEMCTL's main stage never acks while CL2 and CL3 wait in WTGOOD for it: both are held off
// and reported once each, lowest index first, so PD_ERR ends with CL3. A retry of MEMCTL then
// brings all three up.
task automatic test_corner_held_off_shared();
  string       what;
  dom_vec_t    down;
  dom_vec_t    held;
  dom_vec_t    parent;
  logic [31:0] word;
  realtime     deadline;
  event_list_t plan;
  what   = "MEMCTL fault under waiting CL2 and CL3";
  parent = dom_vec_t'(1) << D_MEMCTL;
  held   = dom_vec_t'((1 << 2) | (1 << 3));
  down   = dom_vec_t'(8'hFF) | parent;
  set_watchdog(2_000_000);
  md_steps::boot();
  reg_write(REG_SW_TIMEOUT, CR_SW_TIMEOUT);
  md_steps::clear();
  power_steps::pd_set(down);
  md_model.down_mask(down, 1'b0);
  power_steps::wait_targets(down, model.target);
  md_steps::check_logs({what, ": power-down"});
  md_steps::check_irq({what, ": power-down"});

  // FAULT
  while ((sw_trickle_ack & down) !== '0 || (sw_main_ack & down) !== '0) @(posedge sys_clk);
  md_steps::clear();
  reg_write(REG_PD_ERR, CR_PD_ERR_ALL);
  reg_write(REG_PD_DONE, 32'hFF_FFFF);
  sw_main_no_ack[D_MEMCTL] = 1'b1;
  power_steps::pd_clr(held | parent);
  deadline = $realtime + 20us;
  while ((event_time(2, EV_MAIN_ACK) < 0 || event_time(3, EV_MAIN_ACK) < 0) && $realtime < deadline) begin
    @(posedge sys_clk);
  end
  check(event_time(2, EV_MAIN_ACK) >= 0 && event_time(3, EV_MAIN_ACK) >= 0
        && sw_main_en[D_MEMCTL] === 1'b1 && sw_main_ack[D_MEMCTL] === 1'b0,
        $sformatf("%s: CL2 and CL3 not ramped beside their waiting parent; CL2:%s; CL3:%s; MEMCTL:%s", what,
                  log_string(2), log_string(3), log_string(D_MEMCTL)));
  power_steps::wait_pd_state(D_MEMCTL, PD_FAULT);
  power_steps::wait_pd_state(2, PD_OFF);
  power_steps::wait_pd_state(3, PD_OFF);
  wait_sys(40);

  rb_model.fault_stage[D_MEMCTL] = 2;
  plan = rb_model.up_events(D_MEMCTL);
  rb_model.fault_stage[D_MEMCTL] = 0;
  foreach (plan[i]) md_model.add(D_MEMCTL, plan[i]);
  corner_steps::cancelled_up(2, EV_MAIN_ACK);
  corner_steps::cancelled_up(3, EV_MAIN_ACK);
  md_steps::check_logs(what);
  reg_read_check(REG_PD_TARGET, 32'(model.target), 32'hFF_FFFF);
  reg_read_check(power_steps::pd_stat_addr(2), 32'h100 | 32'(PD_OFF), 32'h10F);
  reg_read_check(power_steps::pd_stat_addr(3), 32'h100 | 32'(PD_OFF), 32'h10F);
  reg_read_check(power_steps::pd_stat_addr(D_MEMCTL), 32'h100 | 32'(PD_FAULT), 32'h10F);
  reg_read_check(REG_PD_FAULT, 32'(parent), 32'hFF_FFFF);
  reg_read_check(REG_PD_DONE, 32'(held), 32'(held | parent));
  reg_read(REG_PD_ERR, word);
  check((word & CR_PD_ERR_MASK) == (PD_ERR_DEP | PD_ERR_TIMEOUT | (32'(REQ_FW) << 8) | (32'd3 << 16)),
        $sformatf("%s: PD_ERR 'h%08h, expected DEP and TIMEOUT with the report of CL3 last (SRC firmware, DOMAIN 3)",
                  what, word));
  md_model.irq[IRQ_PD_ERR] = 1'b1;
  md_steps::check_irq(what);
  reg_write(REG_PD_ERR, CR_PD_ERR_ALL);
  wait_sys(2000);
  reg_read_check(REG_PD_ERR, 32'h0, CR_PD_ERR_ALL);

  // RETRY
  md_steps::clear();
  sw_main_no_ack[D_MEMCTL] = 1'b0;
  power_steps::pd_clr(parent);
  md_model.up_mask(held | parent);
  power_steps::wait_targets(held | parent, model.target);
  wait_sys(40);
  md_steps::check_logs({what, ": retry"});
  md_steps::check_domains({what, ": retry"});
  md_steps::check_irq({what, ": retry"});
  reg_read_check(REG_PD_FAULT, 32'h0, 32'hFF_FFFF);
  reg_read_check(REG_PD_ERR, 32'h0, CR_PD_ERR_ALL);
endtask

// Firmware power requests in each phase of a hot shutdown: while the domains go down, in
// HOT_OFF while the sensor is hot, and after it has cooled with no wake yet. Each is refused
// and nothing moves. The cold boot that ends the hot path is left to the mode tests.
task automatic test_corner_hot_requests();
  string   what;
  realtime deadline;
  what = "requests in a hot shutdown";
  set_watchdog(3_000_000);
  md_steps::boot();
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b1;
  md_steps::clear();
  md_crit();
  deadline = $realtime + 20us;
  while (qreqn === '1 && $realtime < deadline) @(posedge sys_clk);
  check(qreqn !== '1, $sformatf("%s: no domain started down", what));
  corner_steps::refused_request(1'b0, DOM_ALL, '0, {what, ": PD_REQ_CLR while going down"});
  corner_steps::refused_request(1'b1, dom_vec_t'(1) << D_BOOTROM, '0,
                                {what, ": PD_REQ_SET while going down"});
  md_wait_hot_off(what, '0);

  corner_steps::refused_request(1'b0, dom_vec_t'(1) << D_NOC, '0, {what, ": PD_REQ_CLR in HOT_OFF"});
  corner_steps::refused_request(1'b1, DOM_ALL, '0, {what, ": PD_REQ_SET in HOT_OFF"});
  ck_set_sensor(0, 'h900);
  wait_ref(200);
  check(rst_n[R_MGMT] === 1'b0, $sformatf("%s: the chip booted without a wake", what));
  corner_steps::refused_request(1'b0, DOM_ALL, '0, {what, ": PD_REQ_CLR cooled"});
  corner_steps::refused_request(1'b1, dom_vec_t'(1) << D_BOOTROM, '0, {what, ": PD_REQ_SET cooled"});
  wait_sys(40);
  md_steps::check_logs({what, ": refused requests"});
  md_steps::check_stat({what, ": refused requests"});
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b0;
endtask

// An exit from IDLE followed by an entry at every offset across the end of the exit, with and
// without an ACTIVE write between them, so that the exit's SYS_MODE event and that of ACTIVE
// written in ACTIVE come just before or after the entry's acknowledge. Each family first finds
// the delay of its first accepted entry, then steps a cycle at a time past it.
task automatic test_corner_mode_hold();
  int unsigned exit_cycles;
  int unsigned boundary;
  bit          accepted;
  set_watchdog(3_000_000);
  md_steps::boot();
  reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_SYS_MODE);
  fork
    forever begin
      @(posedge irq);
      cr_irq_cycle = sys_cycles;
    end
  join_none
  md_steps::write_mode(MODE_IDLE);
  corner_steps::wait_settled(MODE_IDLE, "mode hold: first entry");
  md_model.entry_done();
  corner_steps::exit_length(exit_cycles);
  info($sformatf("mode hold: the first entry written after the exit starts %0d cycles after it",
                 exit_cycles));

  // The first accepted entry of the run above comes within one window access of the exit's end
  for (int family = 0; family < 2; family++) begin
    corner_steps::hold_boundary(family == 1, exit_cycles > CR_HOLD_WINDOW ? exit_cycles - CR_HOLD_WINDOW : 0,
                                exit_cycles + CR_HOLD_WINDOW, boundary);
    for (int unsigned delay = boundary; delay < boundary + CR_HOLD_STEPS; delay++) begin
      corner_steps::hold_case(family == 1, delay, accepted);
    end
  end
  info($sformatf("mode hold: %0d entries accepted, %0d with the exit's SYS_MODE event after their acknowledge, %0d requests taken",
                 cr_hold_entries, cr_hold_late_events, cr_hold_early_ends));
  check(cr_hold_entries > 0, "mode hold: no entry accepted");
  md_steps::write_mode(MODE_ACTIVE);
  corner_steps::wait_settled(MODE_ACTIVE, "mode hold: last exit");
  md_model.exit_done();
  md_steps::check_stat("mode hold: last exit");
  reg_read_check(REG_PD_TARGET, 32'(model.target), 32'hFF_FFFF);
endtask

// HOT SHUTDOWN AFTER AN OFF CYCLE
// The OFF exit relocks PLL3 at the SOC entry it returns to. The warning of the trip then lowers
// SOC to an entry with the same PLL configuration, which is a regulator step alone.
task automatic test_corner_hot_after_off();
  string what;
  what = "hot shutdown after an OFF cycle";
  md_cycle(MODE_OFF, WAKE_PIN);
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b1;
  md_steps::clear();
  md_crit();
  md_wait_hot_off(what, '0);
  md_steps::write_mode(MODE_ACTIVE);
  md_hot_exit(what, 1'b1);
endtask

// DISPATCH
task automatic run_corner_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "corner_warm_entry":   fork test_corner_warm_entry(); join
    "corner_cancel":       fork test_corner_cancel(); join
    "corner_held_off":     fork test_corner_held_off(); join
    "corner_held_off_shared": fork test_corner_held_off_shared(); join
    "corner_hot_requests": fork test_corner_hot_requests(); join
    "corner_mode_hold":    fork test_corner_mode_hold(); join
    "corner_hot_after_off": fork test_corner_hot_after_off(); join
    default: known = 1'b0;
  endcase
endtask
