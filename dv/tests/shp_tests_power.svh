// Register, power, dependency and reset tests of the PRCM.
import shp_ref_model::*;

shp_power_model model = new();

localparam logic [31:0] PD_ERR_DEP     = 32'h1;
localparam logic [31:0] PD_ERR_STATE   = 32'h2;
localparam logic [31:0] PD_ERR_DENY    = 32'h4;
localparam logic [31:0] PD_ERR_TIMEOUT = 32'h8;
localparam logic [31:0] PD_ERR_FLAGS   = 32'hF;
localparam logic [31:0] PD_ERR_SRC     = 32'h300;
localparam logic [31:0] PD_ERR_DOMAIN  = 32'h1F_0000;
localparam logic [31:0] SYS_STAT_BOOT_DONE = 32'h100;
localparam logic [31:0] OTP_STAT_DONE     = 32'h01;
localparam logic [31:0] OTP_STAT_BLANK    = 32'h20;
localparam logic [31:0] OTP_STAT_REJECTED = 32'h80;
localparam int unsigned POLL_LIMIT = 4000;

longint request_setup_cycle;   // setup cycle of the last PD_REQ write

// POWER STEPS
class power_steps;
  // READ HELPERS
  static function logic [31:0] pd_stat_addr(int d);
    return REG_PD_STAT0 + APB_ADDR_W'(4 * d);
  endfunction

  static task read_pd_state(int d, output pd_state_e state);
    logic [31:0] data;
    tb_steps::reg_read(pd_stat_addr(d), data);
    state = pd_state_e'(data[3:0]);
  endtask

  // Poll PD_STAT until the domain reads the wanted state
  static task wait_pd_state(int d, pd_state_e wanted, int unsigned polls = POLL_LIMIT);
    pd_state_e state;
    for (int unsigned i = 0; i < polls; i++) begin
      read_pd_state(d, state);
      if (state == wanted) break;
    end
    check(state == wanted, $sformatf("%s reads %s, expected %s", dom_name(d), state.name(),
                                     wanted.name()));
  endtask

  // Every domain of the mask reaches NORMAL or OFF as its target bit says
  static task wait_targets(dom_vec_t mask, dom_vec_t target);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (mask[d]) wait_pd_state(d, target[d] ? PD_NORMAL : PD_OFF);
    end
  endtask

  static task check_all_states();
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      tb_steps::reg_read_check(pd_stat_addr(d), {23'd0, model.target[d], 4'd0,
                                        model.target[d] ? 4'(PD_NORMAL) : 4'(PD_OFF)}, 32'h10F);
    end
  endtask

  static task wait_boot_done();
    logic [31:0] data;
    tb_steps::wait_mgmt_released();
    for (int unsigned i = 0; i < POLL_LIMIT; i++) begin
      tb_steps::reg_read(REG_SYS_STAT, data);
      if (data & SYS_STAT_BOOT_DONE) break;
    end
    check((data & SYS_STAT_BOOT_DONE) != 0, "SYS_STAT.BOOT_DONE never set");
  endtask

  // BOOT
  // Power-on reset with the OTP as set up by the caller, then the model's boot prediction
  static task boot(dom_vec_t otp_list = '0, bit count_ramps = 1'b0);
    verdict_e verdict;
    model.reset_cold();
    tb_steps::power_on_reset(20, count_ramps);
    wait_boot_done();
    verdict = model.boot(otp_list);
    wait_targets(DOM_ALL, model.target);
  endtask

  static task check_boot_logs(dom_vec_t otp_list);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      event_list_t expected;
      expected = model.boot_up(d);
      if (otp_list[d] && model.target[d] == 1'b0) begin
        event_list_t down;
        down = model.power_down(d);
        foreach (down[i]) expected.push_back(down[i]);
      end
      void'(compare_log(d, expected, "boot"));
    end
  endtask

  // REQUESTS
  // Write PD_REQ_SET or PD_REQ_CLR and compare the outcome with the model's verdict
  static task pd_request(bit power_off, dom_vec_t mask, output verdict_e verdict);
    logic [31:0] err;
    verdict = model.apply(power_off, mask);
    tb_steps::reg_write(power_off ? REG_PD_REQ_SET : REG_PD_REQ_CLR, 32'(mask));
    request_setup_cycle = u_apb.last_setup_cycle;
    tb_steps::reg_read_check(REG_PD_TARGET, 32'(model.target), 32'hFF_FFFF);
    tb_steps::reg_read(REG_PD_ERR, err);
    case (verdict)
      VERDICT_DEP: begin
        check((err & PD_ERR_DEP) != 0, $sformatf("PD_ERR 'h%08h without DEP", err));
        check((err & PD_ERR_SRC) == 0, $sformatf("PD_ERR 'h%08h SRC is not firmware", err));
      end
      VERDICT_STATE: begin
        check((err & PD_ERR_STATE) != 0, $sformatf("PD_ERR 'h%08h without STATE", err));
      end
      default: begin
        check((err & (PD_ERR_DEP | PD_ERR_STATE)) == 0,
              $sformatf("PD_ERR 'h%08h after an accepted request", err));
      end
    endcase
    // clear only what this request raised, so a deny or timeout that is already in stays visible
    if (err & (PD_ERR_DEP | PD_ERR_STATE)) tb_steps::reg_write(REG_PD_ERR, PD_ERR_DEP | PD_ERR_STATE);
  endtask

  static task pd_set(dom_vec_t mask);
    verdict_e verdict;
    pd_request(1'b1, mask, verdict);
  endtask

  static task pd_clr(dom_vec_t mask);
    verdict_e verdict;
    pd_request(1'b0, mask, verdict);
  endtask

  // Power one domain down and back up, comparing both event logs with the model
  static task cycle_domain(int d);
    clear_log(d);
    pd_set(dom_vec_t'(1) << d);
    wait_pd_state(d, PD_OFF);
    void'(compare_log(d, model.power_down(d), "power-down"));
    model.power_down_done(d);
    clear_log(d);
    pd_clr(dom_vec_t'(1) << d);
    wait_pd_state(d, PD_NORMAL);
    void'(compare_log(d, model.power_up(d), "power-up"));
    model.power_up_done(d);
  endtask

  // FAST CLOCKS
  // SOC rail to its top OPP (450 MHz on PLL3) and SYS onto it; COMPUTE likewise when asked
  static task raise_rail(rail_e rail);
    logic [31:0] data;
    tb_steps::reg_write(REG_OPP_REQ0 + APB_ADDR_W'(4 * rail), 32'd7);
    for (int unsigned i = 0; i < POLL_LIMIT; i++) begin
      tb_steps::reg_read(REG_OPP_STAT0 + APB_ADDR_W'(4 * rail), data);
      if (data[2:0] == 3'd7 && !data[8]) break;
    end
    check(data[2:0] == 3'd7 && !data[8], $sformatf("rail %0d did not reach OPP 7", rail));
  endtask

  // A COMPUTE slice that names PLL0 or PLL1 runs on whichever PLL of the pair is active
  static function bit source_matches(int c, clk_src_e wanted, logic [2:0] seen);
    if (clk_rail(c) == RAIL_COMPUTE && (wanted == SRC_PLL0 || wanted == SRC_PLL1)) begin
      return seen == SRC_PLL0 || seen == SRC_PLL1;
    end
    return seen == wanted;
  endfunction

  static task set_clock(int c, clk_src_e src, int unsigned div);
    logic [31:0] data;
    tb_steps::reg_write(REG_CLK_CFG0 + APB_ADDR_W'(4 * c), {17'd0, 7'(div), 5'd0, src});
    for (int unsigned i = 0; i < POLL_LIMIT; i++) begin
      tb_steps::reg_read(REG_CLK_STAT0 + APB_ADDR_W'(4 * c), data);
      if (source_matches(c, src, data[2:0]) && data[14:8] == 7'(div) && !data[16]) break;
    end
    check(source_matches(c, src, data[2:0]) && data[14:8] == 7'(div),
          $sformatf("clock %0d did not settle on source %0d divider %0d: CLK_STAT 'h%08h", c, src,
                    div, data));
  endtask

  static task sys_to_pll();
    raise_rail(RAIL_SOC);
    set_clock(C_SYS, SRC_PLL3, 1);
  endtask

  // Every clock of a domain onto one source and divider
  static task domain_clocks(int d, clk_src_e src, int unsigned div);
    for (int c = 1; c < NUM_CLOCKS; c++) begin
      if (clk_domain(c) == d) set_clock(c, src, div);
    end
  endtask

  // TARGET FIGURES
  static function void print_timeline(int d, longint setup);
    for (int i = 0; i < event_log[d].size(); i++) begin
      info($sformatf("%s %s at sys cycle %0d after the request setup", dom_name(d),
                     event_log[d][i].kind.name(), event_log[d][i].sys_cycle - setup));
    end
  endfunction

  // Power-up: setup cycle of PD_REQ_CLR to the first cycle PD_STAT reads NORMAL. NORMAL is
  // taken from the QREQn rise, which the Q-Channel flop makes one cycle after NORMAL.
  static task measure_power_up(int d, string label, bit timed);
    longint setup;
    longint total;
    longint acks;
    clear_log(d);
    pd_clr(dom_vec_t'(1) << d);
    setup = request_setup_cycle;
    wait_pd_state(d, PD_NORMAL);
    void'(compare_log(d, model.power_up(d), "power-up"));
    model.power_up_done(d);
    total = event_cycle(d, EV_QREQ_HI) - 1 - setup;
    acks  = cycles_between(d, EV_TRICKLE_ON, EV_TRICKLE_ACK) + cycles_between(d, EV_MAIN_ON, EV_MAIN_ACK);
    check(event_cycle(d, EV_QREQ_HI) > 0, $sformatf("%s power-up not seen at the pins", dom_name(d)));
    if (timed) begin
      print_timeline(d, setup);
      figure($sformatf("power_up_overhead_%s", label), total - acks - pwrgood_cnt_tb, 48);
    end
  endtask

  // P-CHANNEL TIME
  // Device time of every P-Channel handshake of a cluster since a point in time, in sys_clk
  // cycles from the PREQ rise to the fall of PACCEPT or PDENY that ends the handshake
  static function longint tg_p_device_cycles(int d, longint since);
    longint total;
    longint start;
    total = 0;
    start = -1;
    if (d >= NUM_CLUSTERS) return 0;
    for (int i = 0; i < u_pdev.log_q[d].size(); i++) begin
      if (u_pdev.log_q[d][i].sys_cycle < since) continue;
      case (u_pdev.log_q[d][i].kind)
        u_pdev.PEV_REQ: start = u_pdev.log_q[d][i].sys_cycle;
        u_pdev.PEV_END: begin
          if (start >= 0) total += u_pdev.log_q[d][i].sys_cycle - start;
          start = -1;
        end
        default: ;
      endcase
    end
    return total;
  endfunction

  // P-Channel device time of a power-down that the Q-Channel device time does not already hold:
  // the P handshake ends at the device after the Q-Channel request has started, so the overlap of
  // the two is counted once
  static function longint tg_p_only_cycles(int d, longint setup, longint quiesce);
    longint p_time;
    longint p_end;
    longint overlap;
    p_time = tg_p_device_cycles(d, setup);
    if (p_time == 0 || quiesce < 0) return p_time;
    p_end = -1;
    for (int i = 0; i < u_pdev.log_q[d].size(); i++) begin
      if (u_pdev.log_q[d][i].kind == u_pdev.PEV_END && u_pdev.log_q[d][i].sys_cycle >= setup) begin
        p_end = u_pdev.log_q[d][i].sys_cycle;
      end
    end
    overlap = p_end - event_cycle(d, EV_QREQ_LO);
    if (overlap > quiesce) overlap = quiesce;
    return overlap > 0 ? p_time - overlap : p_time;
  endfunction

  // Power-down: setup cycle of PD_REQ_SET to the first cycle PD_STAT reads OFF, which is the
  // cycle the trickle enable drops
  // Nothing else pending when a power-down is timed: NORMAL does not wait for the devices to
  // finish the Q-Channel and P-Channel exits of the power-up before, which run on their own,
  // possibly divided, clocks
  static task wait_exits_done(int d, string label);
    realtime deadline;
    deadline = $realtime + 20us;
    while (!(qreqn[d] === 1'b1 && qacceptn[d] === 1'b1 &&
             (d >= NUM_CLUSTERS || (preq[d % NUM_CLUSTERS] === 1'b0 && paccept[d % NUM_CLUSTERS] === 1'b0)))
           && $realtime < deadline) begin
      @(posedge sys_clk);
    end
    check($realtime < deadline, $sformatf("%s: the device handshakes of the power-up never ended", label));
  endtask

  static task measure_power_down(int d, string label, bit timed);
    longint setup;
    longint total;
    longint quiesce;
    if (timed) wait_exits_done(d, label);
    clear_log(d);
    if (d < NUM_CLUSTERS) u_pdev.clear_log(d);
    pd_set(dom_vec_t'(1) << d);
    setup = request_setup_cycle;
    wait_pd_state(d, PD_OFF);
    void'(compare_log(d, model.power_down(d), "power-down"));
    model.power_down_done(d);
    total   = event_cycle(d, EV_TRICKLE_OFF) - setup;
    // the cluster's P-Channel handshake is device time too
    quiesce = cycles_between(d, EV_QREQ_LO, EV_QACCEPT);
    quiesce += tg_p_only_cycles(d, setup, quiesce);
    check(event_cycle(d, EV_TRICKLE_OFF) > 0, $sformatf("%s power-down not seen at the pins", dom_name(d)));
    if (timed) begin
      print_timeline(d, setup);
      figure($sformatf("power_down_overhead_%s", label), total - quiesce, 32);
    end
  endtask

  // Fast SYS, then CL3 down and up once with its clocks on the given source; one direction timed
  static task overhead_run(clk_src_e src, int unsigned div, string label, bit time_up);
    domain_clocks(D_CL0 + 3, src, div);
    measure_power_down(D_CL0 + 3, label, !time_up);
    // nothing else pending: let the power-down settle before the power-up is timed
    tb_steps::wait_sys(2000);
    measure_power_up(D_CL0 + 3, label, time_up);
  endtask

  static task overhead_test(bit time_up, bit divided);
    tb_steps::set_watchdog(800_000);
    boot();
    sys_to_pll();
    raise_rail(RAIL_COMPUTE);
    if (divided) begin
      overhead_run(SRC_PLL0, 64, "pll_div64", time_up);
    end else begin
      overhead_run(SRC_PLL0, 1, "pll", time_up);
    end
    overhead_run(SRC_REF, 1, "ref", time_up);
  endtask

  // RUSH_LIMIT lowered while four domains ramp: no new grant until the count is below it
  static task test_pd_rush_lower();
    dom_vec_t group;
    tb_steps::set_watchdog(800_000);
    boot();
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      sw_trickle_delay_ns[d] = 2000;
    end
    group = DOM_CLUSTERS | DOM_CL_MEMS;
    pd_set(group);
    wait_targets(group, model.target);
    tb_steps::start_ramp_stats();
    ramp_check_en = 1'b1;
    pd_clr(group);
    wait (ramping_now == 4);
    tb_steps::reg_write(REG_RUSH_LIMIT, 32'h1);
    check(ramping_now >= 3, "lowered limit took ramps back");
    wait_targets(group, model.target);
    ramp_check_en = 1'b0;
    info($sformatf("16 domains with the limit lowered to 1: %0d waves", ramp_waves));
    check(ramp_starts == 16, $sformatf("%0d ramps", ramp_starts));
  endtask

  // RESETS
  static task cold_reset_by_software();
    bit err;
    model.reset_cold();
    for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b1;
    u_apb.write(REG_RST_REQ, 32'(RST_REQ_COLD), err);
    wait (rst_n[R_MGMT] === 1'b0);
    clear_all_logs();
    wait_boot_done();
    for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b0;
    void'(model.boot('0));
    wait_targets(DOM_ALL, model.target);
  endtask

  // After a reset ends: an APB access and a device access in the first cycle
  static task access_after_reset(rst_cause_e cause);
    logic [31:0] data;
    bit          err;
    u_apb.read_now(REG_RST_CAUSE, data, err);
    check(!err && data[2:0] == 3'(cause), $sformatf("RST_CAUSE 'h%0h, expected %s", data, cause.name()));
    check(qdev_first_access[D_PERIPH] >= 1, "no device cycle after the reset");
  endtask

  // Each reset source alone, in mid-traffic
  static task reset_source_test(rst_cause_e cause, bit warm);
    tb_steps::set_watchdog(800_000);
    boot();
    cycle_domain(D_PERIPH);
    if (!warm) for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b1;
    clear_all_logs();
    case (cause)
      CAUSE_POR: begin
        model.reset_cold();
        por_n = 1'b0;
        tb_steps::wait_ref(20);
        por_n = 1'b1;
      end
      CAUSE_BROWNOUT: begin
        model.reset_cold();
        brownout = 1'b1;
        tb_steps::wait_ref(20);
        brownout = 1'b0;
      end
      CAUSE_WDOG: begin
        wdog_req = 1'b1;
        tb_steps::wait_ref(4);
        wdog_req = 1'b0;
      end
      CAUSE_DEBUG: begin
        dbg_req = 1'b1;
        tb_steps::wait_ref(4);
        dbg_req = 1'b0;
      end
      default: begin
        bit err;
        u_apb.write(REG_RST_REQ, 32'(warm ? RST_REQ_WARM : RST_REQ_COLD), err);
        if (!warm) model.reset_cold();
      end
    endcase
    wait (rst_n[R_MGMT] === 1'b0);
    wait (rst_n[R_MGMT] === 1'b1);
    access_after_reset(cause);
    for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b0;
    if (!warm) void'(model.boot('0));
    wait_targets(DOM_ALL, model.target);
    if (warm) begin
      check(rst_n[R_HOST] === 1'b1, "HOST reset asserted by a warm reset");
      check(event_time(D_HOST, EV_RST_ON) < 0, "HOST reset moved during a warm reset");
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (d != D_HOST) begin
          check(event_time(d, EV_RST_ON) >= 0, $sformatf("%s reset not asserted by the warm reset",
                                                         dom_name(d)));
          check(event_time(d, EV_ISO_ON) < 0 && event_time(d, EV_MAIN_OFF) < 0,
                $sformatf("%s power moved in a warm reset", dom_name(d)));
        end
      end
    end
    cycle_domain(D_PERIPH);
  endtask
endclass

// POWER STEPS BY THEIR MODULE NAMES
// The mode, robustness and random tests call these
function automatic logic [31:0] pd_stat_addr(int d);
  return power_steps::pd_stat_addr(d);
endfunction

task automatic read_pd_state(int d, output pd_state_e state);
  power_steps::read_pd_state(d, state);
endtask

task automatic wait_pd_state(int d, pd_state_e wanted, int unsigned polls = POLL_LIMIT);
  power_steps::wait_pd_state(d, wanted, polls);
endtask

task automatic wait_targets(dom_vec_t mask, dom_vec_t target);
  power_steps::wait_targets(mask, target);
endtask

task automatic wait_boot_done();
  power_steps::wait_boot_done();
endtask

task automatic boot(dom_vec_t otp_list = '0, bit count_ramps = 1'b0);
  power_steps::boot(otp_list, count_ramps);
endtask

task automatic pd_request(bit power_off, dom_vec_t mask, output verdict_e verdict);
  power_steps::pd_request(power_off, mask, verdict);
endtask

task automatic pd_set(dom_vec_t mask);
  power_steps::pd_set(mask);
endtask

task automatic pd_clr(dom_vec_t mask);
  power_steps::pd_clr(mask);
endtask

// REGISTER TESTS
typedef struct {
  logic [APB_ADDR_W-1:0] addr;
  logic [31:0]           value;
  logic [31:0]           mask;
} reg_expect_t;

task automatic test_reg_reset_values();
  reg_expect_t table_entries[$];
  tb_steps::set_watchdog(400_000);
  otp_blank();
  power_steps::boot();
  table_entries = '{
    '{REG_ID, PRCM_ID, '1},
    '{REG_LOCK, 32'h0, '1},
    '{REG_IRQ_ENABLE, 32'h0, '1},
    '{REG_PD_TARGET, 32'hFF_FFFF, '1},
    '{REG_PD_ERR, 32'h0, '1},
    '{REG_PD_FAULT, 32'h0, '1},
    '{REG_RUSH_LIMIT, 32'h4, '1},
    '{REG_PWRGOOD_CNT, 32'h40, '1},
    '{REG_SW_TIMEOUT, 32'h32, '1},
    '{REG_DENY_BACKOFF, 32'h100, '1},
    '{REG_LPI_TIMEOUT, 32'h14, '1},
    '{REG_LPI_ERR, 32'h0, '1},
    '{REG_LPI_FORCED, 32'h0, '1},
    '{REG_RET_EN, 32'h0, '1},
    '{REG_SRAM_OFF, 32'h0, '1},
    '{REG_PD_DONE, 32'hFF_FFFF, '1},
    '{REG_PD_REQ_SET, 32'h0, '1},
    '{REG_PD_REQ_CLR, 32'h0, '1},
    '{REG_RST_REQ, 32'h0, '1},
    '{REG_RST_CAUSE, 32'(CAUSE_POR), '1},
    '{REG_RST_CFG, 32'h0, '1},
    '{REG_RST_STAGE_CYCLES, 32'h8, '1},
    '{REG_SYS_MODE, 32'h0, '1},
    '{REG_SYS_STAT, SYS_STAT_BOOT_DONE, '1},
    '{REG_IDLE_MASK, 32'h0, '1},
    '{REG_SLEEP_MASK, 32'h0, '1},
    '{REG_WAKE_EN, 32'h1, '1},
    '{REG_AON_TIMER, 32'h0, '1},
    '{REG_OTP_STAT, OTP_STAT_DONE | OTP_STAT_BLANK, '1},
    '{REG_OTP_PDLIST, 32'h0, '1},
    '{REG_RO_TRIM, 32'h80, '1},
    '{REG_RO_DIV, 32'(RO_DIV_DEFAULT), '1},
    '{REG_FAILOVER_DIV, 32'h4, '1},
    '{REG_CLK_FAIL, 32'h0, '1},
    '{REG_CLKMON_EN, 32'h0, '1},
    '{REG_OPP_REQ0, 32'h0, '1},
    '{REG_OPP_REQ0 + 12'h4, 32'h0, '1},
    '{REG_OPP_REQ0 + 12'h8, 32'h0, '1},
    '{REG_PLL_LOCK_TIMEOUT, 32'h64, '1},
    '{REG_VREG_TIMEOUT, 32'hC8, '1},
    '{REG_THERM_MAP, 32'hFF_FFFF, '1},
    '{REG_THERM_CAP, 32'h333, '1},
    '{REG_THERM_CFG, 32'h2, '1},
    '{REG_THERM_RANGE, 32'h0FFF_0000, '1},
    '{REG_THERM_STALE, 32'h3E8, '1}
  };
  // IRQ_STATUS carries the boot's PD_DONE and DVFS_DONE; every other cause is clear
  table_entries.push_back('{REG_IRQ_STATUS, 32'h0, ~(32'h1 | 32'h10)});
  for (int c = 0; c < NUM_CLOCKS; c++) begin
    table_entries.push_back('{REG_CLK_CFG0 + APB_ADDR_W'(4 * c), 32'h100, '1});
  end
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    table_entries.push_back('{power_steps::pd_stat_addr(d), 32'h108, '1});
  end
  for (int m = 0; m < NUM_METERS; m++) begin
    table_entries.push_back('{REG_MON_WINDOW0 + APB_ADDR_W'(16 * m), 32'h7D0, '1});
    table_entries.push_back('{REG_MON_LIMIT0 + APB_ADDR_W'(16 * m), 32'hFFFF_0000, '1});
  end
  // OPP reset table of the DVFS section: 50 MHz times fbdiv, limits 5 % about a 2000-cycle window
  for (int r = 0; r < NUM_RAILS; r++) begin
    for (int e = 0; e < NUM_OPPS; e++) begin
      logic [APB_ADDR_W-1:0] base;
      int unsigned fbdiv;
      int unsigned vcode;
      fbdiv = r == RAIL_SOC ? 9 : 2 + e;
      vcode = r == RAIL_SOC ? (e < 5 ? 40 + 5 * e : 65) : 30 + 5 * e;
      base  = REG_OPP_TABLE0 + APB_ADDR_W'(16'h80 * r + 16'h10 * e);
      table_entries.push_back('{base + OPP_ENTRY_VCODE, 32'(vcode), '1});
      table_entries.push_back('{base + OPP_ENTRY_PLL, 32'h0200_0001 | (32'(fbdiv) << 8), '1});
      table_entries.push_back('{base + OPP_ENTRY_LIMIT, (32'(1050 * fbdiv) << 16) | 32'(950 * fbdiv), '1});
    end
  end
  for (int s = 0; s < NUM_SENSORS; s++) begin
    table_entries.push_back('{REG_THERM_TRIP0 + APB_ADDR_W'(4 * s), 32'h40E0_0C00, '1});
  end
  foreach (table_entries[i]) begin
    tb_steps::reg_read_check(table_entries[i].addr, table_entries[i].value, table_entries[i].mask);
  end
endtask

// Read-back of RW registers with values that start nothing
task automatic test_reg_readback();
  reg_expect_t table_entries[$];
  tb_steps::set_watchdog(400_000);
  power_steps::boot();
  table_entries = '{
    '{REG_IRQ_ENABLE, 32'h2AA, 32'h3FF},
    '{REG_RUSH_LIMIT, 32'h3, 32'h7},
    '{REG_PWRGOOD_CNT, 32'hA5A5, 32'hFFFF},
    '{REG_SW_TIMEOUT, 32'h5A5A, 32'hFFFF},
    '{REG_DENY_BACKOFF, 32'h1234, 32'hFFFF},
    '{REG_LPI_TIMEOUT, 32'h4321, 32'hFFFF},
    '{REG_RET_EN, 32'hA5_5A5A, 32'hFF_FFFF},
    '{REG_SRAM_OFF, 32'h5A_A5A5, 32'hFF_FFFF},
    '{REG_RST_CFG, 32'h3, 32'h3},
    '{REG_RST_STAGE_CYCLES, 32'h5C, 32'hFF},
    '{REG_IDLE_MASK, 32'h00_00F0, 32'hFF_FFFF},
    '{REG_SLEEP_MASK, 32'h0F_0F0F, 32'hFF_FFFF},
    '{REG_WAKE_EN, 32'hA, 32'hF},
    '{REG_RO_TRIM, 32'h80, 32'hFF},
    '{REG_FAILOVER_DIV, 32'h11, 32'h7F},
    '{REG_CLK_CFG0 + 12'(4 * C_OBS), 32'h0201, 32'h7F07},
    '{REG_MON_WINDOW0 + 12'(16 * 12), 32'h1234, 32'hFFFF},
    '{REG_MON_LIMIT0 + 12'(16 * 12), 32'h8000_0010, 32'hFFFF_FFFF},
    '{REG_PLL_LOCK_TIMEOUT, 32'h77, 32'hFFFF},
    '{REG_VREG_TIMEOUT, 32'h99, 32'hFFFF},
    '{REG_OPP_TABLE0 + 12'h70, 32'h6F, 32'hFF},
    '{REG_THERM_TRIP0, 32'h40E8_0C80, 32'hFFFF_FFFF},
    '{REG_THERM_MAP, 32'h12_3456, 32'hFF_FFFF},
    '{REG_THERM_CAP, 32'h123, 32'h777},
    '{REG_THERM_CFG, 32'h1, 32'h3},
    '{REG_THERM_RANGE, 32'h0F00_0010, 32'h0FFF_0FFF},
    '{REG_THERM_STALE, 32'h500, 32'hFFFF}
  };
  foreach (table_entries[i]) begin
    tb_steps::reg_write(table_entries[i].addr, table_entries[i].value);
    tb_steps::reg_read_check(table_entries[i].addr, table_entries[i].value & table_entries[i].mask);
  end

  // read-modify-write keeps the bits outside its mask
  begin
    bit err;
    u_apb.rmw(REG_SLEEP_MASK, 32'h00_00FF, 32'h00_0033, err);
    check(!err, "read-modify-write answered PSLVERR");
    tb_steps::reg_read_check(REG_SLEEP_MASK, 32'h0F_0F33);
  end
endtask

task automatic test_reg_errors();
  logic [31:0] data;
  bit          err;
  tb_steps::set_watchdog(400_000);
  power_steps::boot();

  // unmapped and unaligned addresses
  u_apb.read(12'hFFC, data, err);
  check(err && data == 0, $sformatf("unmapped read: err %0b data 'h%08h", err, data));
  tb_steps::reg_read_err(12'h0F0);
  tb_steps::reg_read_err(REG_ID + 12'h1);
  tb_steps::reg_write_err(12'hFFC, 32'h1);

  // strobes other than 4'hF change nothing
  tb_steps::reg_write(REG_IRQ_ENABLE, 32'h0);
  u_apb.write_strb(REG_IRQ_ENABLE, 32'h3FF, 4'h1, err);
  check(err, "write with PSTRB 'h1 not refused");
  tb_steps::reg_read_check(REG_IRQ_ENABLE, 32'h0);

  // read-only registers and write-only reads
  tb_steps::reg_write_err(REG_ID, 32'h0);
  tb_steps::reg_write_err(REG_PD_TARGET, 32'h0);
  tb_steps::reg_write_err(REG_RST_CAUSE, 32'h0);
  tb_steps::reg_read_check(REG_PD_REQ_SET, 32'h0);
  tb_steps::reg_read_check(REG_ID, PRCM_ID);

  // refused values
  tb_steps::reg_write_err(REG_RUSH_LIMIT, 32'h5);
  tb_steps::reg_write_err(REG_RUSH_LIMIT, 32'h1_0004);
  tb_steps::reg_read_check(REG_RUSH_LIMIT, 32'h4);
  tb_steps::reg_write_err(REG_CLK_CFG0 + 12'(4 * C_OBS), 32'h0001);
  tb_steps::reg_write_err(REG_CLK_CFG0 + 12'(4 * C_OBS), {17'd0, 7'd65, 5'd0, SRC_REF});
  tb_steps::reg_write_err(REG_CLK_CFG0 + 12'(4 * C_CL0_CORE), {17'd0, 7'd1, 5'd0, SRC_PLL2});
  tb_steps::reg_write_err(REG_CLK_CFG0 + 12'(4 * C_NOC), {17'd0, 7'd1, 5'd0, SRC_PLL3});
  tb_steps::reg_read_check(REG_CLK_CFG0 + 12'(4 * C_CL0_CORE), 32'h100);
  tb_steps::reg_write_err(REG_FAILOVER_DIV, 32'h0);
  tb_steps::reg_write_err(REG_FAILOVER_DIV, 32'd65);
  tb_steps::reg_write_err(REG_RO_DIV, 32'd65);
  tb_steps::reg_write_err(REG_RO_DIV, 32'd0);
  tb_steps::reg_write_err(REG_OPP_REQ0, 32'h8);
  tb_steps::reg_write_err(REG_RST_REQ, 32'h3);
  tb_steps::reg_read_check(REG_RST_CAUSE, 32'(CAUSE_POR));
endtask

// Lock bits are set once and survive everything but a cold reset
task automatic test_reg_lock();
  tb_steps::set_watchdog(600_000);
  power_steps::boot();
  tb_steps::reg_write(REG_RST_STAGE_CYCLES, 32'h6);
  tb_steps::reg_write(REG_LOCK, 32'h8);
  tb_steps::reg_read_check(REG_LOCK, 32'h8);
  tb_steps::reg_write_err(REG_RST_STAGE_CYCLES, 32'h9);
  tb_steps::reg_write_err(REG_RST_CFG, 32'h1);
  tb_steps::reg_read_check(REG_RST_STAGE_CYCLES, 32'h6);
  tb_steps::reg_write(REG_LOCK, 32'h0);
  tb_steps::reg_read_check(REG_LOCK, 32'h8);
  tb_steps::reg_write(REG_LOCK, 32'h1);
  tb_steps::reg_read_check(REG_LOCK, 32'h9);
  tb_steps::reg_write_err(REG_FAILOVER_DIV, 32'h8);
  tb_steps::reg_write_err(REG_CLK_CFG0 + 12'(4 * C_OBS), 32'h0201);
  tb_steps::reg_read_check(REG_FAILOVER_DIV, 32'h4);
  tb_steps::reg_write(REG_PWRGOOD_CNT, 32'h50);

  // software cold reset clears LOCK; the always-on values stay
  power_steps::cold_reset_by_software();
  tb_steps::reg_read_check(REG_LOCK, 32'h0);
  tb_steps::reg_read_check(REG_RST_STAGE_CYCLES, 32'h6);
  tb_steps::reg_read_check(REG_PWRGOOD_CNT, 32'h40);
  tb_steps::reg_read_check(REG_RST_CAUSE, 32'(CAUSE_SW));
  tb_steps::reg_write(REG_RST_STAGE_CYCLES, 32'h8);
  tb_steps::reg_write(REG_FAILOVER_DIV, 32'h8);
  tb_steps::reg_read_check(REG_FAILOVER_DIV, 32'h8);
endtask

// A transfer started while the register block is in reset completes after the release
task automatic test_reg_access_in_reset();
  logic [31:0] data;
  bit          err;
  tb_steps::set_watchdog(400_000);
  power_steps::boot();
  model.reset_cold();
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b1;
  mon_en = 1'b0;
  por_n  = 1'b0;
  tb_steps::wait_ref(5);
  clear_all_logs();
  mon_en = 1'b1;
  fork
    begin
      por_n = 1'b0;
      tb_steps::wait_ref(30);
      por_n = 1'b1;
    end
    begin
      // sys_clk runs on the RO boot clock during POR, so the transfer starts inside it
      u_apb.read_now(REG_ID, data, err);
    end
  join
  check(!err && data == PRCM_ID, $sformatf("access across reset: err %0b data 'h%08h", err, data));
  check(u_apb.last_done_time > u_apb.last_setup_time, "access across reset finished at once");
  power_steps::wait_boot_done();
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b0;
endtask

// An access in the first sys cycle after the core reset ends reads the right value
task automatic test_reg_access_after_reset();
  logic [31:0] data;
  bit          err;
  tb_steps::set_watchdog(400_000);
  otp_blank();
  model.reset_cold();
  mon_en = 1'b0;
  por_n  = 1'b0;
  tb_steps::wait_ref(20);
  mon_en = 1'b1;
  por_n  = 1'b1;
  // Start the access in the first cycle the slave answers: PREADY low during reset holds it
  u_apb.read_now(REG_ID, data, err);
  check(!err && data == PRCM_ID, $sformatf("first access: err %0b data 'h%08h", err, data));
  u_apb.read_now(REG_RUSH_LIMIT, data, err);
  check(!err && data == 32'h4, $sformatf("second access: err %0b data 'h%08h", err, data));
  power_steps::wait_boot_done();
endtask

// BOOT TESTS
task automatic test_boot_blank();
  tb_steps::set_watchdog(400_000);
  otp_blank();
  tb_steps::start_ramp_stats();
  power_steps::boot('0, 1'b1);
  ramp_check_en = 1'b0;
  tb_steps::reg_read_check(REG_ID, PRCM_ID);
  tb_steps::reg_read_check(REG_OTP_STAT, OTP_STAT_DONE | OTP_STAT_BLANK);
  tb_steps::reg_read_check(REG_PD_TARGET, 32'hFF_FFFF);
  tb_steps::reg_read_check(REG_RO_TRIM, 32'(RO_TRIM_DEFAULT));
  tb_steps::reg_read_check(REG_RO_DIV, 32'(RO_DIV_DEFAULT));
  power_steps::check_all_states();
  power_steps::check_boot_logs('0);
  info($sformatf("boot ramp: %0d waves, at most %0d ramping", ramp_waves, max_ramping));
  check(ramp_starts == NUM_DOMAINS, $sformatf("%0d ramps seen at boot", ramp_starts));
  figure("boot_ramp_waves", ramp_waves, model.ramp_waves(NUM_DOMAINS));
  check(max_ramping <= RUSH_LIMIT_MAX, "more than 4 ramping at boot");
endtask

task automatic test_boot_otp_list();
  dom_vec_t list;
  tb_steps::set_watchdog(400_000);
  list = dom_vec_t'((1 << 7) | (1 << 6) | (1 << (D_CL0_MEM + 7)) | (1 << D_PERIPH));
  otp_program(8'h84, 7'd8, list);
  power_steps::boot(list);
  tb_steps::reg_read_check(REG_OTP_PDLIST, 32'(list));
  tb_steps::reg_read_check(REG_OTP_STAT, OTP_STAT_DONE, 32'hFF);
  tb_steps::reg_read_check(REG_PD_TARGET, 32'(DOM_ALL & ~list), 32'hFF_FFFF);
  tb_steps::reg_read_check(REG_RO_TRIM, 32'h84);
  tb_steps::reg_read_check(REG_RO_DIV, 32'h8);
  tb_steps::reg_read_check(REG_PD_ERR, 32'h0);
  power_steps::check_all_states();
  power_steps::check_boot_logs(list);
endtask

task automatic test_boot_otp_invalid();
  dom_vec_t list;
  tb_steps::set_watchdog(400_000);
  // MEMCTL off under running clusters fails the parent check
  list = dom_vec_t'(1 << D_MEMCTL);
  otp_program(8'h80, 7'd4, list);
  power_steps::boot(list);
  check(model.target == DOM_ALL, "model accepted an invalid boot list");
  tb_steps::reg_read_check(REG_PD_TARGET, 32'hFF_FFFF);
  tb_steps::reg_read_check(REG_PD_ERR, PD_ERR_DEP | (32'(REQ_BOOT) << 8), PD_ERR_DEP | PD_ERR_SRC);
  tb_steps::reg_read_check(REG_OTP_STAT, OTP_STAT_DONE | OTP_STAT_REJECTED, OTP_STAT_DONE | OTP_STAT_REJECTED);
  power_steps::check_all_states();
  power_steps::check_boot_logs('0);
endtask

// Word 0 read error and a word 1 that never answers: defaults, both recorded in OTP_STAT
task automatic test_boot_otp_errors();
  tb_steps::set_watchdog(400_000);
  otp_program(8'h90, 7'd8, dom_vec_t'(1 << 7));
  otp_read_err[OTP_WORD_CLOCK] = 1'b1;
  otp_no_ack[OTP_WORD_PDLIST]  = 1'b1;
  power_steps::boot('0);
  tb_steps::reg_read_check(REG_RO_TRIM, 32'(RO_TRIM_DEFAULT));
  tb_steps::reg_read_check(REG_RO_DIV, 32'(RO_DIV_DEFAULT));
  tb_steps::reg_read_check(REG_OTP_PDLIST, 32'h0);
  // DONE, CLOCK_ERR and LIST_TIMEOUT
  tb_steps::reg_read_check(REG_OTP_STAT, 32'h13, 32'hFF);
  tb_steps::reg_read_check(REG_PD_TARGET, 32'hFF_FFFF);
  check(otp_reads[OTP_WORD_PDLIST] == 1, "list word not requested once");
endtask

// POWER REQUESTS
task automatic test_pd_cl3_down_up();
  logic [31:0] data;
  tb_steps::set_watchdog(400_000);
  power_steps::boot();
  tb_steps::reg_write(REG_IRQ_ENABLE, 32'h1);
  tb_steps::reg_write(REG_PD_DONE, 32'hFF_FFFF);
  tb_steps::reg_write(REG_IRQ_STATUS, 32'h3FF);
  clear_log(3);
  power_steps::pd_set(dom_vec_t'(1) << 3);
  power_steps::wait_pd_state(3, PD_OFF);
  void'(compare_log(3, model.power_down(3), "power-down"));
  model.power_down_done(3);
  tb_steps::reg_read_check(REG_PD_DONE, 32'h8, 32'hFF_FFFF);
  tb_steps::reg_read_check(REG_IRQ_STATUS, 32'h1, 32'h1);
  check(irq === 1'b1, "irq_o low after PD_DONE with the enable set");
  tb_steps::reg_read_check(power_steps::pd_stat_addr(3), 32'(PD_OFF), 32'h10F);
  check(sw_main_en[3] === 1'b0 && sw_trickle_en[3] === 1'b0 && iso_en[3] === 1'b1,
        "CL3 pins not off");
  check(rst_n[R_CL0_FABRIC + 3] === 1'b0 && rst_n[R_CL0_CORE + 3] === 1'b0, "CL3 resets not asserted");

  tb_steps::reg_write(REG_PD_DONE, 32'hFF_FFFF);
  tb_steps::reg_write(REG_IRQ_STATUS, 32'h1);
  clear_log(3);
  power_steps::pd_clr(dom_vec_t'(1) << 3);
  power_steps::wait_pd_state(3, PD_NORMAL);
  void'(compare_log(3, model.power_up(3), "power-up"));
  model.power_up_done(3);
  data = longint'(cycles_between(3, EV_MAIN_ACK, EV_ISO_OFF));
  check(cycles_between(3, EV_MAIN_ACK, EV_ISO_OFF) >= pwrgood_cnt_tb,
        $sformatf("isolation released %0d cycles after the main ack, PWRGOOD_CNT %0d", data,
                  pwrgood_cnt_tb));
  tb_steps::reg_read_check(REG_PD_DONE, 32'h8, 32'hFF_FFFF);
  tb_steps::reg_read_check(power_steps::pd_stat_addr(3), 32'h100 | 32'(PD_NORMAL), 32'h10F);
endtask

task automatic test_pd_memctl_reject();
  tb_steps::set_watchdog(400_000);
  power_steps::boot();
  clear_all_logs();
  power_steps::pd_set(dom_vec_t'(1) << D_MEMCTL);
  check(model.target == DOM_ALL, "model accepted MEMCTL off under CL0");
  tb_steps::wait_sys(2000);
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    check(event_log[d].size() == 0, $sformatf("%s moved after a rejected request:%s", dom_name(d),
                                              log_string(d)));
  end
  power_steps::check_all_states();
endtask

// Same check with the error fields read before they are cleared
task automatic test_pd_err_fields();
  tb_steps::set_watchdog(400_000);
  power_steps::boot();
  tb_steps::reg_write(REG_PD_REQ_SET, 32'(1 << D_MEMCTL));
  tb_steps::reg_read_check(REG_PD_ERR, PD_ERR_DEP, PD_ERR_FLAGS | PD_ERR_SRC | PD_ERR_DOMAIN);
  tb_steps::reg_write(REG_PD_ERR, PD_ERR_FLAGS);
  tb_steps::reg_read_check(REG_PD_ERR, 32'h0, PD_ERR_FLAGS);
  // HOST off matches no row
  tb_steps::reg_write(REG_PD_REQ_SET, 32'(1 << D_HOST));
  tb_steps::reg_read_check(REG_PD_ERR, PD_ERR_STATE, PD_ERR_FLAGS | PD_ERR_SRC);
  tb_steps::reg_read_check(REG_PD_TARGET, 32'hFF_FFFF);
endtask

// Everything but the required set down, then all requested on together
task automatic test_pd_all_on_waves();
  dom_vec_t optional;
  int unsigned count;
  tb_steps::set_watchdog(800_000);
  power_steps::boot();
  optional = DOM_ALL & ~dom_vec_t'((1 << D_NOC) | (1 << D_HOST) | (1 << D_MGMT));
  power_steps::pd_set(optional);
  power_steps::wait_targets(optional, model.target);
  count = $countones(optional);
  clear_all_logs();
  tb_steps::start_ramp_stats();
  ramp_check_en = 1'b1;
  power_steps::pd_clr(optional);
  power_steps::wait_targets(optional, model.target);
  ramp_check_en = 1'b0;
  info($sformatf("%0d domains on together: %0d waves, at most %0d ramping", count, ramp_waves,
                 max_ramping));
  check(ramp_starts == count, $sformatf("%0d ramps seen for %0d domains", ramp_starts, count));
  figure("all_on_ramp_waves", ramp_waves, model.ramp_waves(count));
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    if (optional[d]) void'(compare_log(d, model.power_up(d), "group power-up"));
  end
endtask

// Cancel in QUIESCE returns to NORMAL; cancel after POWEROFF powers up in full
task automatic test_pd_cancel_before_poweroff();
  tb_steps::set_watchdog(400_000);
  power_steps::boot();
  qdev_delay_cycles[3] = 300;
  clear_log(3);
  power_steps::pd_set(dom_vec_t'(1) << 3);
  while (!(event_time(3, EV_QREQ_LO) >= 0)) @(posedge sys_clk);
  power_steps::pd_clr(dom_vec_t'(1) << 3);
  power_steps::wait_pd_state(3, PD_NORMAL);
  tb_steps::wait_sys(2000);
  check(event_time(3, EV_ISO_ON) < 0 && event_time(3, EV_MAIN_OFF) < 0,
        $sformatf("CL3 went on past the quiesce after the cancel:%s", log_string(3)));
  tb_steps::reg_read_check(power_steps::pd_stat_addr(3), 32'h100 | 32'(PD_NORMAL), 32'h10F);
endtask

task automatic test_pd_cancel_after_poweroff();
  event_list_t expected;
  tb_steps::set_watchdog(400_000);
  power_steps::boot();
  clear_log(3);
  power_steps::pd_set(dom_vec_t'(1) << 3);
  while (!(event_time(3, EV_MAIN_OFF) >= 0)) @(posedge sys_clk);
  power_steps::pd_clr(dom_vec_t'(1) << 3);
  power_steps::wait_pd_state(3, PD_NORMAL);
  expected = model.power_down(3);
  model.power_down_done(3);
  begin
    event_list_t up;
    up = model.power_up(3);
    foreach (up[i]) expected.push_back(up[i]);
  end
  model.power_up_done(3);
  void'(compare_log(3, expected, "cancel after POWEROFF"));
endtask

// A device that denies: PD_ERR.deny, back to NORMAL, retried after the backoff
task automatic test_pd_deny();
  logic [31:0] data;
  tb_steps::set_watchdog(400_000);
  power_steps::boot();
  tb_steps::reg_write(REG_DENY_BACKOFF, 32'd200);
  qdev_mode[3] = QDEV_DENY;
  power_steps::pd_set(dom_vec_t'(1) << 3);
  while (!(qdev_denies[3] >= 2)) @(posedge sys_clk);
  tb_steps::reg_read(REG_PD_ERR, data);
  check((data & PD_ERR_DENY) != 0 && data[20:16] == 5'd3,
        $sformatf("PD_ERR 'h%08h after a deny", data));
  tb_steps::reg_read_check(REG_PD_TARGET, 32'(model.target), 32'hFF_FFFF);
  check(iso_en[3] === 1'b0 && sw_main_en[3] === 1'b1, "CL3 left NORMAL after a deny");
  power_steps::pd_clr(dom_vec_t'(1) << 3);
  power_steps::wait_pd_state(3, PD_NORMAL);
  qdev_mode[3] = QDEV_ACCEPT;
  power_steps::cycle_domain(3);
endtask

// Trickle chain that never acks: FAULT, PD_ERR.timeout, switches open; PD_REQ_SET acknowledges
task automatic test_pd_switch_no_ack();
  logic [31:0] data;
  tb_steps::set_watchdog(600_000);
  power_steps::boot();
  tb_steps::reg_write(REG_SW_TIMEOUT, 32'd5);
  power_steps::pd_set(dom_vec_t'(1) << 3);
  power_steps::wait_pd_state(3, PD_OFF);
  model.power_down_done(3);
  sw_trickle_no_ack[3] = 1'b1;
  power_steps::pd_clr(dom_vec_t'(1) << 3);
  power_steps::wait_pd_state(3, PD_FAULT);
  tb_steps::reg_read(REG_PD_ERR, data);
  check((data & PD_ERR_TIMEOUT) != 0 && data[20:16] == 5'd3, $sformatf("PD_ERR 'h%08h", data));
  tb_steps::reg_read_check(REG_PD_FAULT, 32'h8, 32'hFF_FFFF);
  check(sw_trickle_en[3] === 1'b0 && sw_main_en[3] === 1'b0 && iso_en[3] === 1'b1,
        "switches not open in FAULT");
  power_steps::pd_set(dom_vec_t'(1) << 3);
  power_steps::wait_pd_state(3, PD_OFF);
  tb_steps::reg_read_check(REG_PD_FAULT, 32'h0, 32'hFF_FFFF);
  sw_trickle_no_ack[3] = 1'b0;
  power_steps::pd_clr(dom_vec_t'(1) << 3);
  power_steps::wait_pd_state(3, PD_NORMAL);
endtask

task automatic test_rst_warm_mid_transition();
  tb_steps::set_watchdog(800_000);
  power_steps::boot();
  qdev_delay_cycles[3] = 50;
  power_steps::pd_set(dom_vec_t'(1) << 3);
  while (!(event_time(3, EV_QREQ_LO) >= 0)) @(posedge sys_clk);
  wdog_req = 1'b1;
  tb_steps::wait_ref(4);
  wdog_req = 1'b0;
  wait (rst_n[R_MGMT] === 1'b0);
  wait (rst_n[R_MGMT] === 1'b1);
  power_steps::access_after_reset(CAUSE_WDOG);
  power_steps::wait_pd_state(3, PD_OFF);
  model.power_down_done(3);
  tb_steps::reg_read_check(REG_PD_TARGET, 32'(model.target), 32'hFF_FFFF);
  power_steps::pd_clr(dom_vec_t'(1) << 3);
  power_steps::wait_pd_state(3, PD_NORMAL);
endtask

// REVIEW FINDINGS
// 1: a deny on the child of a two-domain request keeps the target; a later request still passes
task automatic test_review_1_deny_in_pair();
  dom_vec_t pair;
  tb_steps::set_watchdog(800_000);
  power_steps::boot();
  tb_steps::reg_write(REG_DENY_BACKOFF, 32'd100);
  pair = dom_vec_t'((1 << 3) | (1 << (D_CL0_MEM + 3)));
  qdev_mode[3] = QDEV_DENY;
  power_steps::pd_set(pair);
  while (!(qdev_denies[3] >= 2)) @(posedge sys_clk);
  tb_steps::reg_read_check(REG_PD_TARGET, 32'(model.target), 32'hFF_FFFF);
  tb_steps::reg_read_check(power_steps::pd_stat_addr(D_CL0_MEM + 3), 32'(PD_NORMAL), 32'hF);
  power_steps::pd_set(dom_vec_t'(1) << 5);
  power_steps::wait_pd_state(5, PD_OFF);
  qdev_mode[3] = QDEV_ACCEPT;
  power_steps::wait_targets(pair, model.target);
endtask

// 2: watchdog warm reset with a device that never accepts is forced after LPI_TIMEOUT
task automatic test_review_2_wdog_hung_device();
  tb_steps::set_watchdog(1_200_000);
  power_steps::boot();
  tb_steps::reg_write(REG_LPI_TIMEOUT, 32'd5);
  qdev_mode[D_DMA]         = QDEV_STALL;
  qdev_allow_forced[D_DMA] = 1'b1;
  wdog_req = 1'b1;
  tb_steps::wait_ref(4);
  wdog_req = 1'b0;
  wait (rst_n[R_DMA] === 1'b0);
  wait (rst_n[R_MGMT] === 1'b1 && rst_n[R_DMA] === 1'b1);
  tb_steps::reg_read_check(REG_LPI_FORCED, 32'(1 << D_DMA), 32'(1 << D_DMA));
  tb_steps::reg_read_check(REG_RST_CAUSE, 32'(CAUSE_WDOG));
  qdev_mode[D_DMA] = QDEV_ACCEPT;
  qdev_allow_forced[D_DMA] = 1'b0;
  power_steps::wait_targets(DOM_ALL, model.target);
endtask

// 3: OTP list {BOOTROM} powers BOOTROM down only after MGMT is released
task automatic test_review_3_otp_bootrom();
  dom_vec_t list;
  tb_steps::set_watchdog(400_000);
  list = dom_vec_t'(1 << D_BOOTROM);
  otp_program(8'h80, 7'd4, list);
  power_steps::boot(list);
  check(event_time(D_BOOTROM, EV_ISO_ON) > event_time(D_MGMT, EV_RST_OFF),
        "BOOTROM powered down before MGMT was released");
  tb_steps::reg_read_check(REG_PD_TARGET, 32'(DOM_ALL & ~list), 32'hFF_FFFF);
  power_steps::check_boot_logs(list);
endtask

// 7: power-up overhead with the domain clocks on the PLL and on the reference
task automatic test_review_7_powerup_overhead();
  power_steps::overhead_test(1'b1, 1'b0);
endtask

// 8: power-down overhead, same two settings
task automatic test_review_8_powerdown_overhead();
  power_steps::overhead_test(1'b0, 1'b0);
endtask

// 11: lowering RUSH_LIMIT mid-ramp applies to new grants only
task automatic test_review_11_rush_lower();
  power_steps::test_pd_rush_lower();
endtask

// SECOND REVIEW
// 1: restore only after the reset release with clocks gated, never without a save
task automatic test_review2_1_retention();
  tb_steps::set_watchdog(600_000);
  power_steps::boot();
  check(event_time(D_PERIPH, EV_RESTORE) < 0, "restore pulse on the first power-up");
  tb_steps::reg_write(REG_RET_EN, 32'(1 << D_PERIPH));
  model.ret_en[D_PERIPH] = 1'b1;
  power_steps::cycle_domain(D_PERIPH);
  check(event_time(D_PERIPH, EV_RESTORE) > event_time(D_PERIPH, EV_RST_OFF),
        "restore before the reset release");
  tb_steps::reg_write(REG_RET_EN, 32'h0);
  model.ret_en[D_PERIPH] = 1'b0;
  power_steps::cycle_domain(D_PERIPH);
  check(event_time(D_PERIPH, EV_RESTORE) < 0, "restore after a power-down without a save");
endtask

// 3: CL3_MEM never acks at boot: CL3 held off with PD_ERR.dep, MGMT still released
task automatic test_review2_3_cl3mem_no_ack();
  logic [31:0] data;
  tb_steps::set_watchdog(800_000);
  sw_main_no_ack[D_CL0_MEM + 3] = 1'b1;
  model.reset_cold();
  tb_steps::power_on_reset();
  power_steps::wait_boot_done();
  power_steps::wait_pd_state(D_CL0_MEM + 3, PD_FAULT);
  power_steps::wait_pd_state(3, PD_OFF);
  tb_steps::reg_read(REG_PD_ERR, data);
  check((data & (PD_ERR_DEP | PD_ERR_TIMEOUT)) != 0, $sformatf("PD_ERR 'h%08h", data));
  check(rst_n[R_MGMT] === 1'b1, "MGMT not released");
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    if (d != 3 && d != D_CL0_MEM + 3) power_steps::wait_pd_state(d, PD_NORMAL);
  end
endtask

// 4: watchdog warm reset in IDLE with MGMT in IDLE_MASK restarts MGMT
task automatic test_review2_4_wdog_in_idle();
  tb_steps::set_watchdog(800_000);
  power_steps::boot();
  tb_steps::reg_write(REG_IDLE_MASK, 32'(1 << D_MGMT));
  tb_steps::reg_write(REG_SYS_MODE, 32'(MODE_IDLE));
  for (int i = 0; i < 20_000 && qreqn[D_MGMT] !== 1'b0; i++) @(posedge sys_clk);
  check(qreqn[D_MGMT] === 1'b0, "MGMT not quiesced in IDLE");
  tb_steps::wait_sys(200);
  clear_log(D_MGMT);
  wdog_req = 1'b1;
  tb_steps::wait_ref(4);
  wdog_req = 1'b0;
  wait (rst_n[R_MGMT] === 1'b0);
  wait (rst_n[R_MGMT] === 1'b1);
  check(event_time(D_MGMT, EV_CLK_ON) >= 0 || clk_live[D_MGMT], "MGMT clock did not restart");
  tb_steps::reg_read_check(REG_SYS_MODE, 32'(MODE_ACTIVE), 32'h3);
endtask

// 6: both overheads with the domain clock on a PLL divided by 64, and on the reference
task automatic test_review2_6_overhead_div64();
  power_steps::overhead_test(1'b1, 1'b1);
  power_steps::overhead_run(SRC_PLL0, 64, "pll_div64", 1'b0);
endtask

// DENIED PST_ON
// The cases run on CL5. +PON_DENIES=0 runs the first three with a device that accepts, as a
// control of their checks.
localparam int unsigned PON_CLUSTER  = 5;
localparam realtime     PON_LIMIT    = 10us;   // a step that has not ended by then has hung
localparam int unsigned PON_TIMEOUT  = 4;      // LPI_TIMEOUT of the long deny, microseconds

class pon_steps;
  static function int unsigned denies();
    int unsigned value;
    if (!$value$plusargs("PON_DENIES=%d", value)) value = 1;
    return value;
  endfunction

  // Boot with SYS at 450 MHz and every flag clear
  static task setup();
    power_steps::boot();
    power_steps::sys_to_pll();
    tb_steps::wait_sys(4);
    check(sys_period_ns > 2.2 && sys_period_ns < 2.25,
          $sformatf("SYS period %0.3f ns, expected 2.222 ns", sys_period_ns));
    tb_steps::reg_write(REG_IRQ_STATUS, 32'h1FFF);
    tb_steps::reg_write(REG_PD_DONE, 32'hFF_FFFF);
    tb_steps::reg_write(REG_LPI_ERR, 32'hFF_FFFF);
    tb_steps::reg_write(REG_LPI_FORCED, 32'hFF_FFFF);
    tb_steps::reg_write(REG_PD_ERR, PD_ERR_FLAGS);
  endtask

  static function void start();
    clear_all_logs();
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      u_pdev.clear_log(c);
      u_pdev.on_denies[c] = 0;
      p_on_clear(c);
    end
  endfunction

  // Poll PD_STAT for a state, with a limit in time so that a hang fails the step
  static task wait_state(int d, pd_state_e wanted, string what, realtime limit = PON_LIMIT);
    pd_state_e state;
    realtime   deadline;
    deadline = $realtime + limit;
    do begin
      power_steps::read_pd_state(d, state);
      if (state != wanted) tb_steps::wait_sys(20);
    end while (state != wanted && $realtime < deadline);
    check(state == wanted, $sformatf("%s: %s reads %s, expected %s within %0.0f ns", what,
                                     dom_name(d), state.name(), wanted.name(), limit));
  endtask

  static task wait_mode(sys_mode_e mode, string what);
    logic [31:0] word;
    realtime     deadline;
    deadline = $realtime + 100us;
    do begin
      tb_steps::reg_read(REG_SYS_STAT, word);
      if (word[1:0] == mode && !word[4] && !word[5]) break;
      tb_steps::wait_sys(100);
    end while ($realtime < deadline);
    check(word[1:0] == mode && !word[4] && !word[5],
          $sformatf("%s: SYS_STAT 'h%08h, expected %s with no entry or exit", what, word, mode.name()));
  endtask

  // The device has given its denies and dropped PDENY after the last one
  static task wait_denied(int c, int unsigned count, string what);
    realtime deadline;
    deadline = $realtime + 10us;
    while (!(u_pdev.on_denies[c] >= count && pdeny[c] === 1'b0) && $realtime < deadline) begin
      @(posedge sys_clk);
    end
    check(u_pdev.on_denies[c] >= count && pdeny[c] === 1'b0,
          $sformatf("%s: CL%0d device denied %0d PST_ON requests, expected %0d", what, c,
                    u_pdev.on_denies[c], count));
  endtask

  // The device has accepted PST_ON and the handshake has ended
  static task wait_device_on(int c, string what);
    realtime deadline;
    deadline = $realtime + 10us;
    while (!(u_pdev.state[c] == PST_ON && preq[c] === 1'b0 && paccept[c] === 1'b0)
           && $realtime < deadline) begin
      @(posedge sys_clk);
    end
    check(u_pdev.state[c] == PST_ON && preq[c] === 1'b0,
          $sformatf("%s: CL%0d device at 'h%0h with PSTATE 'h%0h and PREQ %b, expected PST_ON:%s",
                    what, c, u_pdev.state[c], pstate[c], preq[c], u_pdev.log_string(c)));
  endtask

  // Firmware power-down of a cluster to OFF with its PD_DONE bit
  static task firmware_down(int c, string what, ref event_list_t expected);
    event_list_t down;
    tb_steps::reg_write(REG_PD_DONE, 32'hFF_FFFF);
    power_steps::pd_set(dom_vec_t'(1) << c);
    down = model.power_down_full(c);
    foreach (down[i]) expected.push_back(down[i]);
    wait_state(c, PD_OFF, what);
    model.power_down_full_done(c);
    tb_steps::reg_read_check(REG_PD_DONE, 32'(1) << c, 32'hFF_FFFF);
    check(u_pdev.state[c] == model.p_accepted[c],
          $sformatf("%s: CL%0d device at 'h%0h, expected 'h%0h", what, c, u_pdev.state[c],
                    model.p_accepted[c]));
  endtask

  // Every denied PST_ON was asked again; none of them is an LPI error, a forced handshake or a
  // quiesce deny
  static task check_retries(int c, int unsigned count, string what);
    check(u_pdev.on_denies[c] == count, $sformatf("%s: CL%0d device denied %0d PST_ON requests, expected %0d",
                                                  what, c, u_pdev.on_denies[c], count));
    check(p_on_retries[c] == count, $sformatf("%s: CL%0d PST_ON asked again %0d times, expected %0d",
                                              what, c, p_on_retries[c], count));
    if (count != 0) info($sformatf("%s: CL%0d PST_ON asked again at most %0.1f ns after PDENY fell",
                                   what, c, p_on_retry_worst[c]));
    tb_steps::reg_read_check(REG_LPI_ERR, 32'h0, 32'(1) << c);
    tb_steps::reg_read_check(REG_LPI_FORCED, 32'h0, 32'(1) << c);
    tb_steps::reg_read_check(REG_PD_ERR, 32'h0, PD_ERR_DENY | PD_ERR_TIMEOUT);
  endtask
endclass

// PD_REQ_SET, PD_REQ_CLR, a denied PST_ON, NORMAL, then PD_REQ_SET again
task automatic test_lpi_p_on_deny_power_up();
  int unsigned c;
  int unsigned denies;
  event_list_t expected;
  event_list_t up;
  tb_steps::set_watchdog(600_000);
  c      = PON_CLUSTER;
  denies = pon_steps::denies();
  pon_steps::setup();
  pon_steps::start();

  pon_steps::firmware_down(c, "first power-down", expected);
  u_pdev.deny_on[c] = denies;
  power_steps::pd_clr(dom_vec_t'(1) << c);
  up = model.power_up_full(c, denies);
  foreach (up[i]) expected.push_back(up[i]);
  pon_steps::wait_state(c, PD_NORMAL, "power-up");
  model.power_up_done(c);
  pon_steps::wait_denied(c, denies, "power-up");
  tb_steps::reg_read_check(power_steps::pd_stat_addr(c), 32'h100 | 32'(PD_NORMAL), 32'h10F);

  pon_steps::firmware_down(c, "power-down after the denied PST_ON", expected);
  pon_steps::check_retries(c, denies, "power-up");
  tb_steps::wait_sys(8);
  void'(shp_scoreboard::compare_full(D_CL0 + c, expected, "PST_ON denied at power-up"));
endtask

// Software warm reset with every cluster NORMAL; CL5 denies its PST_ON after the release
task automatic test_lpi_p_on_deny_warm();
  int unsigned c;
  int unsigned denies;
  event_list_t expected[NUM_CLUSTERS];
  realtime     deadline;
  bit          err;
  tb_steps::set_watchdog(800_000);
  c      = PON_CLUSTER;
  denies = pon_steps::denies();
  pon_steps::setup();
  pon_steps::start();

  u_pdev.deny_on[c] = denies;
  for (int k = 0; k < NUM_CLUSTERS; k++) expected[k] = model.warm_reset(k, k == c ? denies : 0);
  u_apb.write(REG_RST_REQ, 32'(RST_REQ_WARM), err);
  check(!err, "warm reset request answered PSLVERR");
  deadline = $realtime + 50us;
  while (rst_n[R_MGMT] !== 1'b0 && $realtime < deadline) @(posedge ref_clk);
  check(rst_n[R_MGMT] === 1'b0, "MGMT reset not asserted by the warm reset");
  while (rst_n[R_MGMT] !== 1'b1 && $realtime < deadline) @(posedge ref_clk);
  check(rst_n[R_MGMT] === 1'b1, "MGMT reset not released after the warm reset");
  tb_steps::reg_read_check(REG_RST_CAUSE, 32'(CAUSE_SW));

  for (int k = 0; k < NUM_CLUSTERS; k++) pon_steps::wait_device_on(k, "warm reset");
  pon_steps::check_retries(c, denies, "warm reset");
  power_steps::check_all_states();

  pon_steps::firmware_down(c, "power-down after the warm reset", expected[c]);
  tb_steps::wait_sys(8);
  for (int k = 0; k < NUM_CLUSTERS; k++) begin
    void'(shp_scoreboard::compare_full(D_CL0 + k, expected[k], "warm reset"));
  end
endtask

// SLEEP with CL5 alone, left by the wake pin; CL5 denies its PST_ON after the restore
task automatic test_lpi_p_on_deny_sleep_exit();
  int unsigned c;
  int unsigned denies;
  event_list_t expected;
  event_list_t up;
  tb_steps::set_watchdog(800_000);
  c      = PON_CLUSTER;
  denies = pon_steps::denies();
  pon_steps::setup();
  tb_steps::reg_write(REG_SLEEP_MASK, 32'(1) << c);
  pon_steps::start();

  tb_steps::reg_write(REG_SYS_MODE, 32'(MODE_SLEEP));
  check(model.apply(1'b1, dom_vec_t'(1) << c) == VERDICT_ACCEPT, "model refused the SLEEP target");
  expected = model.power_down_full(c, 1'b1);
  pon_steps::wait_mode(MODE_SLEEP, "SLEEP entry");
  model.power_down_full_done(c, 1'b1);
  tb_steps::reg_read_check(power_steps::pd_stat_addr(c), 32'(PD_OFF), 32'h10F);

  u_pdev.deny_on[c] = denies;
  wake_pin = 1'b1;
  tb_steps::wait_ref(4);
  wake_pin = 1'b0;
  void'(model.apply(1'b0, dom_vec_t'(1) << c));
  up = model.power_up_full(c, denies);
  foreach (up[i]) expected.push_back(up[i]);
  pon_steps::wait_mode(MODE_ACTIVE, "SLEEP exit");
  pon_steps::wait_state(c, PD_NORMAL, "SLEEP exit");
  model.power_up_done(c);
  pon_steps::wait_denied(c, denies, "SLEEP exit");

  pon_steps::firmware_down(c, "power-down after the SLEEP exit", expected);
  pon_steps::check_retries(c, denies, "SLEEP exit");
  tb_steps::wait_sys(8);
  void'(shp_scoreboard::compare_full(D_CL0 + c, expected, "PST_ON denied at the SLEEP exit"));
endtask

// PST_ON denied for three LPI_TIMEOUT periods with a power-down asked meanwhile: one LPI_ERR,
// a retry every microsecond, the power-down held in NORMAL, and done once the device accepts
task automatic test_lpi_p_on_deny_timeout();
  int unsigned c;
  int unsigned denies;
  int unsigned late_irqs;
  event_list_t expected;
  event_list_t up;
  event_list_t down;
  realtime     first;
  realtime     raised;
  realtime     deadline;
  realtime     low;
  realtime     high;
  realtime     slack;
  tb_steps::set_watchdog(800_000);
  c = PON_CLUSTER;
  pon_steps::setup();
  tb_steps::reg_write(REG_LPI_TIMEOUT, 32'(PON_TIMEOUT));
  tb_steps::reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_LPI_ERR);
  pon_steps::start();

  pon_steps::firmware_down(c, "first power-down", expected);
  u_pdev.deny_on[c] = -1;
  power_steps::pd_clr(dom_vec_t'(1) << c);
  pon_steps::wait_state(c, PD_NORMAL, "power-up");
  model.power_up_done(c);
  deadline = $realtime + 5us;
  while (p_on_requests[c].size() == 0 && $realtime < deadline) @(posedge sys_clk);
  check(p_on_requests[c].size() != 0, "CL5 PST_ON never requested after the power-up");
  first = p_on_requests[c].size() != 0 ? p_on_requests[c][0] : $realtime;

  // power-down asked while the device keeps denying
  pon_steps::wait_denied(c, 2, "retries before the power-down request");
  tb_steps::reg_write(REG_PD_DONE, 32'hFF_FFFF);
  power_steps::pd_set(dom_vec_t'(1) << c);

  // one LPI_ERR for the whole wait
  slack = 16.0 * sys_period_ns;
  low   = lpi_timeout_earliest_ns(PON_TIMEOUT) - 4.0 * sys_period_ns;
  high  = lpi_timeout_latest_ns(PON_TIMEOUT) + slack;
  deadline = first + high + 1us;
  while (irq !== 1'b1 && $realtime < deadline) @(posedge sys_clk);
  raised = $realtime - first;
  check(irq === 1'b1 && raised >= low && raised <= high,
        $sformatf("LPI_ERR interrupt %0.1f ns after the first PST_ON request (irq %b), expected %0.1f to %0.1f ns",
                  raised, irq, low, high));
  tb_steps::reg_read_check(REG_LPI_ERR, 32'(1) << c, 32'hFF_FFFF);
  tb_steps::reg_write(REG_LPI_ERR, 32'(1) << c);
  tb_steps::reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_LPI_ERR);

  // the retries go on and the power-down waits for the accepted PST_ON
  late_irqs = 0;
  while ($realtime < first + 3.0 * lpi_timeout_latest_ns(PON_TIMEOUT)) begin
    @(posedge sys_clk);
    if (irq === 1'b1) late_irqs++;
  end
  check(late_irqs == 0, $sformatf("LPI_ERR raised again while the same PST_ON wait went on (%0d cycles)",
                                  late_irqs));
  tb_steps::reg_read_check(power_steps::pd_stat_addr(c), 32'(PD_NORMAL), 32'h10F);
  check(count_events(D_CL0 + c, EV_QREQ_LO) == 1, $sformatf("CL5 quiesced before its device accepted PST_ON:%s",
                                                            log_string(D_CL0 + c)));
  check(u_pdev.state[c] == PST_OFF, "CL5 device left PST_OFF while it denied");

  u_pdev.deny_on[c] = 0;
  pon_steps::wait_state(c, PD_OFF, "power-down once PST_ON is accepted");
  denies = u_pdev.on_denies[c];
  check(denies >= 3 * PON_TIMEOUT - 2, $sformatf("%0d PST_ON denies in %0d us of denying", denies,
                                                 3 * PON_TIMEOUT));
  up = model.power_up_full(c, denies);
  foreach (up[i]) expected.push_back(up[i]);
  down = model.power_down_full(c);
  foreach (down[i]) expected.push_back(down[i]);
  model.power_down_full_done(c);
  tb_steps::reg_read_check(REG_PD_DONE, 32'(1) << c, 32'hFF_FFFF);

  // a request every microsecond tick, from the second retry on
  for (int i = 2; i < p_on_requests[c].size(); i++) begin
    realtime gap;
    gap = p_on_requests[c][i] - p_on_requests[c][i - 1];
    check(gap >= P_ON_RETRY_NS - 8.0 * sys_period_ns && gap <= p_on_retry_bound_ns(sys_period_ns),
          $sformatf("CL5 PST_ON retry %0d came %0.1f ns after the one before", i, gap));
  end
  check(irq === 1'b0, "interrupt raised again after the device accepted");
  pon_steps::check_retries(c, denies, "long deny");
  tb_steps::wait_sys(8);
  void'(shp_scoreboard::compare_full(D_CL0 + c, expected, "PST_ON denied past LPI_TIMEOUT"));
endtask

// TARGET ON IN SAVE
// L2 with RET_EN, SYS and L2 on 450 MHz PLLs. PD_REQ_CLR follows PD_REQ_SET at every cycle of a
// window around the SAVE entry, so that the new target reaches the controller before SAVE, in
// each of its cycles and after it. Each outcome is held to the cancel rules.
task automatic test_pd_save_cancel_sweep();
  localparam int unsigned Domain = D_L2;
  dom_vec_t    mask;
  longint      save_at;
  longint      probe;
  longint      set_cycle;
  longint      clr_cycle;
  longint      landing;
  int unsigned runs_before;
  int unsigned runs_after;
  int unsigned follow_seen;
  bit          in_save[longint];
  bit          err;
  realtime     edge_time;
  realtime     l2_period;
  tb_steps::set_watchdog(800_000);
  mask = dom_vec_t'(1) << Domain;
  power_steps::boot();
  power_steps::sys_to_pll();
  power_steps::raise_rail(RAIL_NOC);
  power_steps::domain_clocks(Domain, SRC_PLL2, 1);
  @(posedge gen_clk[C_L2]);
  edge_time = $realtime;
  @(posedge gen_clk[C_L2]);
  l2_period = $realtime - edge_time;
  check(sys_period_ns > 2.2 && sys_period_ns < 2.25 && l2_period > 2.2 && l2_period < 2.25,
        $sformatf("SYS period %0.3f ns and L2 period %0.3f ns, expected 2.222 ns", sys_period_ns, l2_period));
  sw_trickle_delay_ns[Domain] = 20;
  sw_main_delay_ns[Domain]    = 20;
  tb_steps::reg_write(REG_RET_EN, 32'(mask));
  model.ret_en[Domain] = 1'b1;

  // a whole power cycle places the SAVE entry after the request
  clear_log(Domain);
  power_steps::pd_set(mask);
  pon_steps::wait_state(Domain, PD_OFF, "power-down");
  void'(compare_log(Domain, model.power_down(Domain), "power-down"));
  model.power_down_done(Domain);
  save_at = event_cycle(Domain, EV_SAVE) - request_setup_cycle;
  check(save_at > 18, $sformatf("SAVE entry %0d cycles after the request", save_at));
  clear_log(Domain);
  power_steps::pd_clr(mask);
  pon_steps::wait_state(Domain, PD_NORMAL, "power-up");
  void'(compare_log(Domain, model.power_up(Domain), "power-up with the restore"));
  model.power_up_done(Domain);

  // setup of a write that follows another at no gap, in cycles from the first one's setup
  follow_seen = u_apb.follow_done;
  u_apb.follow_addr  = REG_RET_EN;
  u_apb.follow_wdata = 32'(mask);
  u_apb.follow_gap   = 0;
  u_apb.follow_armed = 1'b1;
  u_apb.write(REG_RET_EN, 32'(mask), err);
  while (u_apb.follow_done == follow_seen) @(posedge sys_clk);
  probe = u_apb.follow_setup_cycle - u_apb.last_setup_cycle;

  runs_before = 0;
  runs_after  = 0;
  // a follow-on write cannot start sooner than the probe
  for (longint offset = save_at - 18 > probe ? save_at - 18 : probe; offset <= save_at - 3; offset++) begin
    shp_cancel_path path;
    string          what;
    string          side;
    power_steps::wait_exits_done(Domain, "sweep");
    tb_steps::wait_sys(16);
    clear_log(Domain);
    u_ret.clear_counts(Domain);

    check(model.apply(1'b1, mask) == VERDICT_ACCEPT && model.apply(1'b0, mask) == VERDICT_ACCEPT,
          "model refused the L2 requests");
    follow_seen = u_apb.follow_done;
    u_apb.follow_addr  = REG_PD_REQ_CLR;
    u_apb.follow_wdata = 32'(mask);
    u_apb.follow_gap   = 32'(offset - probe);
    u_apb.follow_armed = 1'b1;
    u_apb.write(REG_PD_REQ_SET, 32'(mask), err);
    set_cycle = u_apb.last_setup_cycle;
    while (u_apb.follow_done == follow_seen) @(posedge sys_clk);
    clr_cycle = u_apb.follow_setup_cycle;
    check(!err && !u_apb.follow_err, "PD_REQ_SET or PD_REQ_CLR answered PSLVERR");
    what = $sformatf("PD_REQ_CLR %0d cycles after PD_REQ_SET", clr_cycle - set_cycle);

    pon_steps::wait_state(Domain, PD_NORMAL, what);
    power_steps::wait_exits_done(Domain, what);
    tb_steps::wait_sys(8);

    if (event_cycle(Domain, EV_SAVE) >= 0 && event_cycle(Domain, EV_MAIN_OFF) < 0) begin
      // the target met SAVE: the save runs to its end, then the unwind without a restore
      landing = clr_cycle - event_cycle(Domain, EV_SAVE);
      in_save[landing] = 1'b1;
      info($sformatf("%s: target on in SAVE, request setup %0d cycles after the SAVE entry", what, landing));
      void'(compare_log(Domain, model.save_unwind(Domain), {what, ", target on in SAVE"}));
      model.save_unwind_done(Domain);
      check(cycles_between(Domain, EV_SAVE, EV_ISO_OFF) == RET_PULSE_CYCLES,
            $sformatf("%s: isolation released %0d cycles after the SAVE entry, expected %0d", what,
                      cycles_between(Domain, EV_SAVE, EV_ISO_OFF), RET_PULSE_CYCLES));
      check(ret_save_cycles[Domain] == RET_PULSE_CYCLES,
            $sformatf("%s: save pulse of %0d cycles", what, ret_save_cycles[Domain]));
      check(u_ret.saves[Domain] == 1 && u_ret.restores[Domain] == 0,
            $sformatf("%s: %0d saves and %0d restores, expected 1 and 0", what, u_ret.saves[Domain],
                      u_ret.restores[Domain]));
    end else begin
      // before SAVE an unwind without a save, after it a whole cycle with the restore
      path = new(1'b1, 1'b0, 1'b1, 1'b0, 0);
      path.overtake(1'b1);
      check(path.fits(seen_events(Domain)), $sformatf("%s: events [%s ] fit no path of %s", what,
                                                      log_string(Domain), path.describe()));
      if (event_cycle(Domain, EV_MAIN_OFF) >= 0) runs_after++;
      else runs_before++;
      side = event_cycle(Domain, EV_MAIN_OFF) >= 0 ? "after" : "before";
      info($sformatf("%s: target on %s SAVE", what, side));
      model.saved[Domain] = 1'b0;
    end
    check(sram_pm[Domain] === SRAM_NORMAL, $sformatf("%s: SRAM pins %0d", what, sram_pm[Domain]));
    tb_steps::reg_read_check(power_steps::pd_stat_addr(Domain), 32'h100 | 32'(PD_NORMAL), 32'h10F);
  end

  info($sformatf("sweep: %0d runs before SAVE, %0d in SAVE cycles, %0d after", runs_before, in_save.num(),
                 runs_after));
  check(in_save.num() == RET_PULSE_CYCLES, $sformatf("the sweep met %0d SAVE cycles, expected %0d",
                                                     in_save.num(), RET_PULSE_CYCLES));
  check(runs_before != 0 && runs_after != 0, "the sweep does not span SAVE");
endtask

// DISPATCH
// Each test runs in a fork of its own, so the C++ model gets one function per test rather
// than one function holding every test.
task automatic run_power_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "reg_reset_values":            fork test_reg_reset_values(); join
    "reg_readback":                fork test_reg_readback(); join
    "reg_errors":                  fork test_reg_errors(); join
    "reg_lock":                    fork test_reg_lock(); join
    "reg_access_in_reset":         fork test_reg_access_in_reset(); join
    "reg_access_after_reset":      fork test_reg_access_after_reset(); join
    "boot_blank":                  fork test_boot_blank(); join
    "boot_otp_list":               fork test_boot_otp_list(); join
    "boot_otp_invalid":            fork test_boot_otp_invalid(); join
    "boot_otp_errors":             fork test_boot_otp_errors(); join
    "pd_cl3_down_up":              fork test_pd_cl3_down_up(); join
    "pd_memctl_reject":            fork test_pd_memctl_reject(); join
    "pd_err_fields":               fork test_pd_err_fields(); join
    "pd_all_on_waves":             fork test_pd_all_on_waves(); join
    "pd_cancel_before_poweroff":   fork test_pd_cancel_before_poweroff(); join
    "pd_cancel_after_poweroff":    fork test_pd_cancel_after_poweroff(); join
    "pd_deny":                     fork test_pd_deny(); join
    "pd_switch_no_ack":            fork test_pd_switch_no_ack(); join
    "pd_rush_lower":               fork power_steps::test_pd_rush_lower(); join
    "rst_por":                     fork power_steps::reset_source_test(CAUSE_POR, 1'b0); join
    "rst_brownout":                fork power_steps::reset_source_test(CAUSE_BROWNOUT, 1'b0); join
    "rst_wdog":                    fork power_steps::reset_source_test(CAUSE_WDOG, 1'b1); join
    "rst_debug":                   fork power_steps::reset_source_test(CAUSE_DEBUG, 1'b1); join
    "rst_sw_cold":                 fork power_steps::reset_source_test(CAUSE_SW, 1'b0); join
    "rst_sw_warm":                 fork power_steps::reset_source_test(CAUSE_SW, 1'b1); join
    "rst_warm_mid_transition":     fork test_rst_warm_mid_transition(); join
    "review_1_deny_in_pair":       fork test_review_1_deny_in_pair(); join
    "review_2_wdog_hung_device":   fork test_review_2_wdog_hung_device(); join
    "review_3_otp_bootrom":        fork test_review_3_otp_bootrom(); join
    "review_7_powerup_overhead":   fork test_review_7_powerup_overhead(); join
    "review_8_powerdown_overhead":  fork test_review_8_powerdown_overhead(); join
    "review_11_rush_lower":        fork test_review_11_rush_lower(); join
    "review2_1_retention":         fork test_review2_1_retention(); join
    "review2_3_cl3mem_no_ack":     fork test_review2_3_cl3mem_no_ack(); join
    "review2_4_wdog_in_idle":      fork test_review2_4_wdog_in_idle(); join
    "review2_6_overhead_div64":    fork test_review2_6_overhead_div64(); join
    "lpi_p_on_deny_power_up":      fork test_lpi_p_on_deny_power_up(); join
    "lpi_p_on_deny_warm":          fork test_lpi_p_on_deny_warm(); join
    "lpi_p_on_deny_sleep_exit":    fork test_lpi_p_on_deny_sleep_exit(); join
    "lpi_p_on_deny_timeout":       fork test_lpi_p_on_deny_timeout(); join
    "pd_save_cancel_sweep":        fork test_pd_save_cancel_sweep(); join
    default: known = 1'b0;
  endcase
endtask
