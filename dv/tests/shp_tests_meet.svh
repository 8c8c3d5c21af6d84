// Firmware power requests that meet a SYS_MODE write at the PRCM top level.

// BOOTROM is on before every entry and CL6 is off, so an accepted request would move either
localparam dom_vec_t MT_SET_MASK = dom_vec_t'(1) << D_BOOTROM;
localparam dom_vec_t MT_CLR_MASK = dom_vec_t'(1) << (D_CL0 + 6);
localparam int       MT_GAPS     = 5;

class meet_steps;

  // SETUP
  // The mode tests' setup with short switch acks and power-good count, which no figure here
  // depends on
  static task setup();
    md_steps::setup();
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      sw_trickle_delay_ns[d] = 20;
      sw_main_delay_ns[d]    = 20;
    end
    reg_write(REG_PWRGOOD_CNT, 32'd16);
  endtask

  // SYS_MODE WRITE AND FOLLOW-ON REQUEST
  // The SYS_MODE write starts after no idle cycle, and the PD_REQ_SET or PD_REQ_CLR write
  // follows its access phase after the given number of idle cycles. The model takes both in
  // that order; strobe is the SYS_MODE write's PSTRB, and any other than 4'hF is refused on
  // the bus before the mode FSM sees it.
  static task mode_then_request(sys_mode_e mode, logic [3:0] strobe, bit power_off, dom_vec_t mask,
                                int gap, string what);
    bit          accepted;
    bit          err;
    logic [31:0] unused;
    logic [31:0] word;
    logic [31:0] expected;
    int unsigned done;
    verdict_e    verdict;
    longint      access_end;

    reg_write(REG_PD_ERR, 32'h1F);
    accepted = strobe == 4'hF && md_model.sys_mode_write(mode);
    verdict  = md_model.fw_request(power_off, mask);

    u_apb.follow_gap   = gap;
    u_apb.follow_addr  = power_off ? REG_PD_REQ_SET : REG_PD_REQ_CLR;
    u_apb.follow_wdata = 32'(mask);
    u_apb.follow_armed = 1'b1;
    done = u_apb.follow_done;
    u_apb.transfer(1'b1, REG_SYS_MODE, 32'(mode), strobe, 0, unused, err);
    access_end = u_apb.last_setup_cycle + 1 + u_apb.last_wait_cycles;
    while (u_apb.follow_done == done) @(posedge sys_clk);
    check(err == !accepted, $sformatf("%s: SYS_MODE write of %s %s", what, mode.name(),
                                      err ? "refused" : "accepted"));
    check(u_apb.follow_setup_cycle - access_end == gap,
          $sformatf("%s: request setup %0d cycles after the SYS_MODE access phase, expected %0d", what,
                    u_apb.follow_setup_cycle - access_end, gap));
    check(!u_apb.follow_err, $sformatf("%s: PD_REQ write ended with PSLVERR", what));

    // PD_ERR: STATE with SRC firmware and DOMAIN 31 for a refusal, no flag for an acceptance
    reg_read(REG_PD_ERR, word);
    if (verdict == VERDICT_STATE) begin
      expected = PD_ERR_STATE | (32'(REQ_FW) << 8) | (32'd31 << 16);
      check((word & 32'h1F_031F) == expected,
            $sformatf("%s: PD_ERR 'h%08h, expected 'h%08h", what, word, expected));
    end else begin
      check((word & 32'h1F) == 32'h0, $sformatf("%s: PD_ERR 'h%08h after an accepted request", what, word));
    end
    reg_write(REG_PD_ERR, 32'h1F);
  endtask

  // One accepted entry with a request that follows it, the mode entered and left again by a
  // firmware write of ACTIVE, and a refused second mode written in the mode with a request
  // that follows it too
  static task entry_case(sys_mode_e mode, bit power_off, int gap);
    string what;
    what = $sformatf("%s with PD_REQ_%s after %0d idle cycles", mode.name(), power_off ? "SET" : "CLR",
                     gap);
    md_steps::clear();
    mode_then_request(mode, 4'hF, power_off, power_off ? MT_SET_MASK : MT_CLR_MASK, gap, what);
    md_steps::wait_mode(mode, {what, ": entry"});
    md_model.entry_done();
    md_steps::check_stat({what, ": entry"});
    md_steps::check_irq({what, ": entry"});
    md_steps::check_logs({what, ": entry"});
    md_steps::check_retention({what, ": entry"});
    md_steps::clear();

    mode_then_request(mode == MODE_IDLE ? MODE_SLEEP : MODE_IDLE, 4'hF, !power_off,
                      power_off ? MT_CLR_MASK : MT_SET_MASK, gap, {what, ", second mode"});

    md_steps::write_mode(MODE_ACTIVE);
    md_steps::wait_mode(MODE_ACTIVE, {what, ": exit"});
    md_steps::device_idle();
    wait_sys(40);
    md_model.exit_done(md_steps::started_outside());
    md_steps::check_all({what, ": exit"});
  endtask

  // A SYS_MODE write that starts no entry, then a request that is taken and a second one that
  // undoes it: ACTIVE written in ACTIVE, or IDLE written with a partial strobe and refused
  static task active_case(bit refused, bit power_off, int gap);
    string     what;
    sys_mode_e mode;
    dom_vec_t  mask;
    mode = refused ? MODE_IDLE : MODE_ACTIVE;
    mask = power_off ? MT_SET_MASK : MT_CLR_MASK;
    what = $sformatf("%s SYS_MODE %s with PD_REQ_%s after %0d idle cycles", refused ? "refused" : "accepted",
                     mode.name(), power_off ? "SET" : "CLR", gap);
    md_steps::clear();
    mode_then_request(mode, refused ? 4'h1 : 4'hF, power_off, mask, gap, what);
    wait_targets(DOM_ALL, model.target);
    md_steps::check_stat(what);
    md_steps::check_irq(what);
    md_steps::check_domains(what);
    md_steps::check_logs(what);

    md_steps::clear();
    mode_then_request(mode, refused ? 4'h1 : 4'hF, !power_off, mask, gap, {what, ", undone"});
    wait_targets(DOM_ALL, model.target);
    md_steps::check_stat({what, ", undone"});
    md_steps::check_irq({what, ", undone"});
    md_steps::check_domains({what, ", undone"});
    md_steps::check_logs({what, ", undone"});
  endtask
endclass

// TESTS
task automatic test_meet_entry(sys_mode_e mode);
  set_watchdog(4_000_000);
  meet_steps::setup();
  if (mode == MODE_OFF) begin
    reg_write(REG_RET_EN, 32'(1) << D_PERIPH);
    model.ret_en[D_PERIPH] = 1'b1;
  end
  for (int gap = 0; gap < MT_GAPS; gap++) begin
    meet_steps::entry_case(mode, 1'b1, gap);
    meet_steps::entry_case(mode, 1'b0, gap);
  end
endtask

task automatic test_meet_active(bit refused);
  set_watchdog(3_000_000);
  meet_steps::setup();
  for (int gap = 0; gap < MT_GAPS; gap++) begin
    meet_steps::active_case(refused, 1'b1, gap);
    meet_steps::active_case(refused, 1'b0, gap);
  end
endtask

// DISPATCH
task automatic run_meet_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "meet_idle":           test_meet_entry(MODE_IDLE);
    "meet_sleep":          test_meet_entry(MODE_SLEEP);
    "meet_off":            test_meet_entry(MODE_OFF);
    "meet_active":         test_meet_active(1'b0);
    "meet_refused":        test_meet_active(1'b1);
    default: known = 1'b0;
  endcase
endtask
