// Adaptive voltage scaling tests of the PRCM top level.

localparam int AV_CRIT_LATENCY = 8;
localparam int AV_RESET_CRIT   = 8;
localparam int AV_RESET_LO     = 16;
localparam int AV_RESET_HI     = 32;

// REGULATOR AND PLL EVENTS
// Every COMPUTE and NOC regulator request is kept with its code and the sys cycle it rose in
typedef struct {
  int     code;
  longint cycle;
  realtime time_ns;
} av_request_t;

av_request_t av_requests[NUM_AVS_RAILS][$];
longint      av_req_fall_cycle[NUM_AVS_RAILS];
realtime     av_spare_cfg_time;
bit          av_spare_cfg_arm = 1'b0;

for (genvar r = 0; r < NUM_AVS_RAILS; r++) begin : g_av_vreg
  always @(posedge vreg_req[r]) begin
    av_request_t entry;
    entry.code    = int'(vreg_code[r]);
    entry.cycle   = sys_cycles;
    entry.time_ns = $realtime;
    av_requests[r].push_back(entry);
  end
  always @(negedge vreg_req[r]) av_req_fall_cycle[r] = sys_cycles;
end

// The spare's enable marks a COMPUTE relock, as its configuration may be unchanged from last time
for (genvar p = 0; p < 2; p++) begin : g_av_pll
  always @(posedge pll_en[p]) begin
    if (av_spare_cfg_arm) begin
      av_spare_cfg_arm  = 1'b0;
      av_spare_cfg_time = $realtime;
    end
  end
end

// MONITOR ACK EDGES
longint  av_ack_cycle[NUM_CPMS];
realtime av_ack_time[NUM_CPMS];

for (genvar m = 0; m < NUM_CPMS; m++) begin : g_av_ack
  always @(posedge cpm_ack[m]) begin
    av_ack_cycle[m] = sys_cycles;
    av_ack_time[m]  = $realtime;
  end
end

typedef struct {
  int          trim;
  int          margin;
  logic [9:0]  live;
  bit          busy;
  bit          hold;
} av_stat_t;

// AVS STEPS
class avs_steps;
  // REGISTERS
  static function logic [31:0] av_ctrl_word(bit en, int period_us, int down_count, int step_up);
    return {5'd0, 3'(step_up), 4'd0, 4'(down_count), 8'(period_us), 7'd0, en};
  endfunction

  static task av_enable(int r, int period_us = 1, int down_count = 1, int step_up = 2);
    tb_steps::reg_write(REG_AVS_CTRL0 + APB_ADDR_W'(4 * r), av_ctrl_word(1'b1, period_us, down_count, step_up));
  endtask

  static task av_window(int r, int crit, int lo, int hi);
    tb_steps::reg_write(REG_AVS_WIN0 + APB_ADDR_W'(4 * r), {8'd0, 8'(hi), 8'(lo), 8'(crit)});
  endtask

  static task av_limit(int r, int max_down, int max_up);
    tb_steps::reg_write(REG_AVS_LIMIT0 + APB_ADDR_W'(4 * r), {19'd0, 5'(max_up), 3'd0, 5'(max_down)});
  endtask

  static task av_stat(int r, output av_stat_t stat);
    logic [31:0] word;
    tb_steps::reg_read(REG_AVS_STAT0 + APB_ADDR_W'(4 * r), word);
    stat.trim   = int'($signed(word[5:0]));
    stat.margin = int'(word[15:8]);
    stat.live   = word[25:16];
    stat.busy   = word[28];
    stat.hold   = word[29];
  endtask

  static task av_err(output logic [7:0] err);
    logic [31:0] word;
    tb_steps::reg_read(REG_AVS_ERR, word);
    err = word[7:0];
  endtask

  static task av_check_err(logic [7:0] expected, string what);
    logic [7:0] err;
    av_err(err);
    check(err == expected, $sformatf("%s: AVS_ERR 'h%02h, expected 'h%02h", what, err, expected));
  endtask

  // RESET TABLE
  static function int av_vcode(int opp);
    return 30 + 5 * opp;
  endfunction

  static function real av_mhz(int opp);
    return 100.0 + 50.0 * real'(opp);
  endfunction

  static function int av_clamp(int code);
    return code < 0 ? 0 : (code > 255 ? 255 : code);
  endfunction

  static function bit [NUM_CPMS-1:0] av_rail_monitors(int r);
    bit [NUM_CPMS-1:0] mask;
    for (int m = 0; m < NUM_CPMS; m++) mask[m] = int'(cpm_rail(m)) == r;
    return mask;
  endfunction

  // SILICON PREDICTION
  // Smallest margin over the live monitors of a rail at a trim, from the silicon model
  static function int av_margin(int r, int opp, int trim, bit [NUM_CPMS-1:0] live);
    int lowest;
    lowest = 256;
    for (int m = 0; m < NUM_CPMS; m++) begin
      if (live[m] && int'(cpm_rail(m)) == r) begin
        int code;
        code = int'(cpm_code_of(av_clamp(av_vcode(opp) + trim), av_mhz(opp), avs_offset[m], die_code));
        if (code < lowest) lowest = code;
      end
    end
    return lowest;
  endfunction

  // Least path slack over the rail's monitors at a trim, negative when the rail fails
  static function int av_slack(int r, int opp, int trim);
    int lowest;
    lowest = 1000;
    for (int m = 0; m < NUM_CPMS; m++) begin
      if (int'(cpm_rail(m)) == r) begin
        int slack;
        slack = path_slack_taps(av_clamp(av_vcode(opp) + trim), av_mhz(opp), avs_offset[m], die_code);
        if (slack < lowest) lowest = slack;
      end
    end
    return lowest;
  endfunction

  // Trim at which the loop comes to rest from a start trim, with the flags it raises on the way
  static function int av_predict(int r, int opp, int start, bit [NUM_CPMS-1:0] live, int crit,
                                 int lo, int hi, int step_up, int max_down, int max_up,
                                 output bit crit_seen, output bit ceiling);
    int trim;
    trim      = start;
    crit_seen = 1'b0;
    ceiling   = 1'b0;
    for (int i = 0; i < 64; i++) begin
      int margin;
      int next;
      margin = av_margin(r, opp, trim, live);
      if (margin < lo) begin
        if (margin < crit) begin
          crit_seen = 1'b1;
          next = (trim < 0 ? 0 : trim) + step_up;
        end else begin
          next = trim + step_up;
        end
        if (next > max_up) begin
          ceiling = 1'b1;
          next    = max_up;
        end
        if (next == trim) return trim;
        trim = next;
      end else if (margin > hi && trim > -max_down) begin
        trim--;
      end else begin
        return trim;
      end
    end
    return trim;
  endfunction

  // Poll AVS_STAT until the applied trim reads the wanted value, then check that it holds for a
  // few periods and that the regulator carries the trimmed code
  static task av_wait_trim(int r, int opp, int expected, realtime limit, string what,
                           int hold_periods = 3, int period_us = 1);
    av_stat_t stat;
    realtime  deadline;
    deadline = $realtime + limit;
    do begin
      av_stat(r, stat);
      if (stat.trim != expected) tb_steps::wait_sys(200);
    end while (stat.trim != expected && $realtime < deadline);
    check(stat.trim == expected, $sformatf("%s: rail %0d trim %0d after %0t, expected %0d", what, r,
                                           stat.trim, limit, expected));
    #(hold_periods * period_us * 1us);
    av_stat(r, stat);
    check(stat.trim == expected, $sformatf("%s: rail %0d trim moved to %0d, expected %0d to hold",
                                           what, r, stat.trim, expected));
    av_check_code(r, opp, expected, what);
  endtask

  static task av_check_code(int r, int opp, int trim, string what);
    realtime deadline;
    deadline = $realtime + 20us;
    while (vreg_req[r] !== 1'b0 && $realtime < deadline) @(posedge sys_clk);
    check(int'(vreg_code[r]) == av_clamp(av_vcode(opp) + trim) && int'(vreg_level[r]) == int'(vreg_code[r]),
          $sformatf("%s: rail %0d regulator code %0d at level %0d, expected OPP %0d code %0d trimmed by %0d",
                    what, r, vreg_code[r], vreg_level[r], opp, av_vcode(opp), trim));
  endtask

  // Wait until the loop has settled where the silicon model says and report it
  static task av_converge(int r, int opp, int start, int crit, int lo, int hi, int step_up, int max_down,
                          int max_up, realtime limit, string what, output int trim,
                          output bit crit_seen, output bit ceiling);
    string flags;
    trim = av_predict(r, opp, start, av_rail_monitors(r), crit, lo, hi, step_up, max_down, max_up,
                      crit_seen, ceiling);
    flags = "";
    if (crit_seen) flags = {flags, ", CRIT"};
    if (ceiling) flags = {flags, ", CEILING"};
    info($sformatf("%s: rail %0d at OPP %0d predicted to settle at trim %0d, margin %0d%s", what, r,
                   opp, trim, av_margin(r, opp, trim, av_rail_monitors(r)), flags));
    av_wait_trim(r, opp, trim, limit, what);
  endtask

  static task av_check_margin(int r, int opp, int trim, bit [NUM_CPMS-1:0] live, string what);
    av_stat_t stat;
    av_stat(r, stat);
    check(stat.margin == av_margin(r, opp, trim, live) && stat.live == live,
          $sformatf("%s: rail %0d MARGIN %0d LIVE 'h%03h, expected %0d 'h%03h", what, r, stat.margin,
                    stat.live, av_margin(r, opp, trim, live), live));
  endtask

  static function void av_offsets(int r, int taps);
    for (int m = 0; m < NUM_CPMS; m++) if (int'(cpm_rail(m)) == r) avs_set_offset(m, taps);
  endfunction

  static task av_settle_ns(int r, int value);
    case (r)
      0: g_vreg[0].u_vreg.set_settle_ns(value);
      1: g_vreg[1].u_vreg.set_settle_ns(value);
      default: g_vreg[2].u_vreg.set_settle_ns(value);
    endcase
  endtask

  // BOOT
  static task av_boot();
    clock_steps::ck_boot();
    model.reset_cold();
    void'(model.boot('0));
  endtask

  static task av_wait_posedge_req(int m, realtime limit, string what);
    realtime deadline;
    deadline = $realtime + limit;
    while (cpm_req[m] !== 1'b0 && $realtime < deadline) @(posedge sys_clk);
    while (cpm_req[m] !== 1'b1 && $realtime < deadline) @(posedge sys_clk);
    check(cpm_req[m] === 1'b1, $sformatf("%s: monitor %0d not requested within %0t", what, m, limit));
  endtask

  // Index of the first regulator request of a rail after a count of earlier ones, or -1
  static task av_wait_request(int r, int after, realtime limit, output int index);
    realtime deadline;
    deadline = $realtime + limit;
    while (av_requests[r].size() <= after && $realtime < deadline) @(posedge sys_clk);
    index = av_requests[r].size() > after ? after : -1;
  endtask

  // Ack edge of a monitor after a time, carrying the given code
  static task av_wait_crit_ack(int m, int code, realtime since, realtime limit);
    realtime deadline;
    deadline = $realtime + limit;
    while (!(av_ack_time[m] > since && cpm_ack[m] === 1'b1 && int'(cpm_code[m]) == code) && $realtime < deadline) begin
      @(posedge sys_clk);
    end
    check(av_ack_time[m] > since && int'(cpm_code[m]) == code,
          $sformatf("monitor %0d gave no answer with code %0d within %0t", m, code, limit));
  endtask

  static task av_wait_step_end(int r, realtime limit);
    realtime deadline;
    deadline = $realtime + limit;
    while (vreg_req[r] !== 1'b1 && vreg_ack[r] !== 1'b1 && $realtime < deadline) @(posedge sys_clk);
    while ((vreg_req[r] === 1'b1 || vreg_ack[r] === 1'b1) && $realtime < deadline) @(posedge sys_clk);
  endtask

  static function void av_report_slack();
    for (int r = 0; r < NUM_AVS_RAILS; r++) begin
      info($sformatf("rail %0d: least path slack seen by the voltage checker %0d taps", r, avs_worst_slack[r]));
    end
    check(avs_check_fires == 0, $sformatf("voltage checker fired %0d times", avs_check_fires));
  endfunction
endclass

// CONVERGENCE
// COMPUTE on fast parts settles inside the window, NOC on faster ones at -MAX_DOWN. A negative
// control at the end forces every COMPUTE monitor to a high code, so the loop walks the rail
// below what the silicon needs, and the checker must see it.
task automatic test_avs_converge();
  int       trim[NUM_AVS_RAILS];
  bit       crit_seen;
  bit       ceiling;
  av_stat_t stat;
  tb_steps::set_watchdog(400_000);
  avs_steps::av_boot();
  avs_steps::av_offsets(RAIL_COMPUTE, 12);
  avs_set_offset(4, 10);
  avs_steps::av_offsets(RAIL_NOC, 45);
  avs_set_offset(9, 50);
  avs_steps::av_limit(RAIL_NOC, 6, 8);
  avs_steps::av_enable(RAIL_COMPUTE, 1, 2, 2);
  avs_steps::av_enable(RAIL_NOC, 1, 1, 2);

  avs_steps::av_converge(RAIL_COMPUTE, 0, 0, AV_RESET_CRIT, AV_RESET_LO, AV_RESET_HI, 2, 8, 8, 40us,
                         "COMPUTE into the window", trim[0], crit_seen, ceiling);
  check(trim[0] < 0 && trim[0] > -8 && !crit_seen && !ceiling, "COMPUTE prediction is not inside the window");
  avs_steps::av_converge(RAIL_NOC, 0, 0, AV_RESET_CRIT, AV_RESET_LO, AV_RESET_HI, 2, 6, 8, 40us,
                         "NOC to -MAX_DOWN", trim[1], crit_seen, ceiling);
  check(trim[1] == -6, $sformatf("NOC prediction %0d is not -MAX_DOWN", trim[1]));
  avs_steps::av_check_margin(RAIL_COMPUTE, 0, trim[0], avs_steps::av_rail_monitors(RAIL_COMPUTE), "COMPUTE");
  avs_steps::av_check_margin(RAIL_NOC, 0, trim[1], avs_steps::av_rail_monitors(RAIL_NOC), "NOC");
  avs_steps::av_check_err(8'h00, "converged");
  avs_steps::av_stat(RAIL_NOC, stat);
  check(!stat.hold, "NOC loop reads HOLD at its floor");
  avs_steps::av_report_slack();

  // Negative control of the checker
  avs_check_count_only = 1'b1;
  for (int m = 0; m < NUM_CLUSTERS; m++) begin
    cpm_set_code(m, 200);
    avs_set_offset(m, 0);
  end
  avs_steps::av_wait_trim(RAIL_COMPUTE, 0, -8, 40us, "COMPUTE with every monitor forced high", 1);
  info($sformatf("negative control: the voltage checker fired %0d times, least COMPUTE slack %0d taps",
                 avs_check_fires, avs_worst_slack[0]));
  check(avs_check_fires > 0 && avs_worst_slack[0] < 0,
        "negative control: the voltage checker did not see the rail walked below the silicon's need");
  for (int m = 0; m < NUM_CLUSTERS; m++) cpm_release_code(m);
endtask

// AGED PART
// Slow parts need more than nominal. COMPUTE rises inside MAX_UP, NOC needs more than a MAX_UP
// of 1 and reports CEILING once.
task automatic test_avs_aged_ceiling();
  int          trim[NUM_AVS_RAILS];
  bit          crit_seen[NUM_AVS_RAILS];
  bit          ceiling[NUM_AVS_RAILS];
  logic [31:0] irq_status;
  tb_steps::set_watchdog(400_000);
  avs_steps::av_boot();
  avs_steps::av_offsets(RAIL_COMPUTE, -20);
  avs_set_offset(3, -22);
  avs_steps::av_offsets(RAIL_NOC, -20);
  avs_steps::av_limit(RAIL_NOC, 8, 1);
  tb_steps::reg_write(REG_IRQ_STATUS, '1);
  avs_steps::av_enable(RAIL_COMPUTE);
  avs_steps::av_enable(RAIL_NOC);

  avs_steps::av_converge(RAIL_COMPUTE, 0, 0, AV_RESET_CRIT, AV_RESET_LO, AV_RESET_HI, 2, 8, 8, 30us,
                         "aged COMPUTE", trim[0], crit_seen[0], ceiling[0]);
  avs_steps::av_converge(RAIL_NOC, 0, 0, AV_RESET_CRIT, AV_RESET_LO, AV_RESET_HI, 2, 8, 1, 30us,
                         "aged NOC at MAX_UP 1", trim[1], crit_seen[1], ceiling[1]);
  check(trim[0] > 0 && !ceiling[0] && !crit_seen[0], "COMPUTE prediction is not above nominal inside MAX_UP");
  check(trim[1] == 1 && ceiling[1] && !crit_seen[1], "NOC prediction does not reach the ceiling");
  avs_steps::av_check_err({4'b0010, 4'b0000}, "after the rise");
  tb_steps::reg_read(REG_IRQ_STATUS, irq_status);
  check(irq_status[IRQ_AVS], "AVS cause not set in IRQ_STATUS after CEILING");

  // CEILING is an event: once cleared it stays clear while the trim holds at MAX_UP
  tb_steps::reg_write(REG_AVS_ERR, 32'hFF);
  #(4us);
  avs_steps::av_check_err(8'h00, "after the clear");
  avs_steps::av_check_code(RAIL_NOC, 0, 1, "NOC at MAX_UP");
  avs_steps::av_report_slack();
endtask

// CRIT LATENCY
// With SYS at 450 MHz and monitor 5 hung, a CRIT answer of monitor 2 leads to the COMPUTE
// regulator request within 8 cycles of its ack edge, and within 8 cycles of the end of a
// regulator step that was running when it came. The running step is the clearing step of a
// power-up, which starts while the CRIT answer is still on its way.
task automatic test_avs_crit_latency();
  int          worst;
  int          after_step;
  int          index;
  int          first_request;
  av_stat_t    stat;
  logic [7:0]  err;
  tb_steps::set_watchdog(2_000_000);
  target_steps::tg_boot_450();
  power_steps::pd_set(dom_vec_t'(1) << (D_CL0 + 7));
  power_steps::wait_pd_state(D_CL0 + 7, PD_OFF);
  avs_steps::av_limit(RAIL_COMPUTE, 8, 15);
  avs_steps::av_enable(RAIL_COMPUTE);
  avs_steps::av_wait_trim(RAIL_COMPUTE, 0, -1, 20us, "COMPUTE before the CRIT answers", 2);
  cpm_hang(5, 1'b1);

  // CRIT during the clearing step of CL7's power-up
  avs_steps::av_settle_ns(RAIL_COMPUTE, 2000);
  cpm_set_delay(2, 60, 60);
  cpm_set_code(2, 3);
  avs_steps::av_wait_posedge_req(2, 10us, "CRIT during a step");
  first_request = av_requests[0].size();
  power_steps::pd_clr(dom_vec_t'(1) << (D_CL0 + 7));
  avs_steps::av_wait_request(RAIL_COMPUTE, first_request, 2us, index);
  check(index >= 0 && av_requests[0][index].code == avs_steps::av_vcode(0),
        $sformatf("no clearing step to code %0d at the power-up of CL7", avs_steps::av_vcode(0)));
  avs_steps::av_wait_request(RAIL_COMPUTE, first_request + 1, 8us, index);
  check(index >= 0, "no CRIT step after the clearing step");
  if (index >= 0) begin
    check(av_ack_time[2] > av_requests[0][first_request].time_ns && av_ack_time[2] < av_requests[0][index].time_ns,
          "the CRIT answer did not come while the clearing step ran");
    after_step = int'(av_requests[0][index].cycle - av_req_fall_cycle[0]);
    check(av_requests[0][index].code == avs_steps::av_vcode(0) + 2,
          $sformatf("CRIT step after the clearing step to code %0d, expected %0d", av_requests[0][index].code,
                    avs_steps::av_vcode(0) + 2));
    info($sformatf("CRIT after a running step: request %0d cycles after the step ended, ack %0d cycles before",
                   after_step, int'(av_requests[0][index].cycle - av_ack_cycle[2])));
    figure("avs_crit_after_running_step_cycles", after_step, AV_CRIT_LATENCY);
  end
  cpm_release_code(2);
  cpm_set_delay(2, 2, 6);
  power_steps::wait_pd_state(D_CL0 + 7, PD_NORMAL);
  model.power_up_done(D_CL0 + 7);
  avs_steps::av_settle_ns(RAIL_COMPUTE, 300);
  avs_steps::av_wait_step_end(RAIL_COMPUTE, 10us);

  // CRIT answers at a spread of ack phases, each with the hung monitor in the sample
  worst = 0;
  for (int i = 0; i < 4; i++) begin
    int expected;
    realtime forced;
    #(($urandom_range(0, 20)) * 1ns);
    forced = $realtime;
    cpm_set_code(2, i);
    avs_steps::av_wait_crit_ack(2, i, forced, 12us);
    cpm_release_code(2);
    avs_steps::av_stat(RAIL_COMPUTE, stat);
    expected = (stat.trim < 0 ? 0 : stat.trim) + 2;
    index = -1;
    for (int k = 0; k < 100 && index < 0; k++) begin
      tb_steps::wait_sys(1);
      for (int q = av_requests[0].size() - 1; q >= 0 && av_requests[0][q].time_ns > av_ack_time[2]; q--) index = q;
    end
    check(index >= 0, $sformatf("CRIT %0d: no COMPUTE regulator request", i));
    if (index >= 0) begin
      int latency;
      latency = int'(av_requests[0][index].cycle - av_ack_cycle[2]);
      check(av_requests[0][index].code == avs_steps::av_vcode(0) + expected,
            $sformatf("CRIT %0d: request to code %0d, expected %0d", i, av_requests[0][index].code,
                      avs_steps::av_vcode(0) + expected));
      info($sformatf("CRIT %0d: code %0d, regulator request %0d sys cycles after the ack edge", i, i, latency));
      if (latency > worst) worst = latency;
    end
    avs_steps::av_wait_step_end(RAIL_COMPUTE, 10us);
  end
  figure("avs_crit_to_regulator_request_cycles", worst, AV_CRIT_LATENCY);
  avs_steps::av_err(err);
  check(err[0] && err[2], $sformatf("AVS_ERR 'h%02h without COMPUTE CRIT and CPM_TIMEOUT", err));
  cpm_hang(5, 1'b0);
  avs_steps::av_report_slack();
endtask

// CRIT BESIDE A THERMAL CAP
// COMPUTE at OPP 5, and a warn on sensor 0 caps it at 3. Monitor 0 is held in the sample and let
// go at a set distance from the warn sample, so its CRIT answer lands before, beside or after
// the cap. A CRIT captured no later than the transition start must step first, at the old OPP.
// Whatever the order, the CRIT trim must reach the regulator and the voltage checker stays quiet.
task automatic test_avs_crit_therm_cap();
  int distances[3] = '{-12, -3, 8};
  tb_steps::set_watchdog(2_000_000);
  clock_steps::ck_therm_boot(5);
  model.reset_cold();
  void'(model.boot('0));
  clock_steps::ck_trip(0, 'h800, 'hF00, 'h40);
  tb_steps::reg_write(REG_THERM_MAP, 32'h00_0001);
  ck_therm.map[1] = '0;
  for (int s = 2; s < NUM_SENSORS; s++) ck_therm.map[s] = '0;
  avs_steps::av_offsets(RAIL_COMPUTE, 8);
  avs_steps::av_enable(RAIL_COMPUTE);
  avs_steps::av_wait_trim(RAIL_COMPUTE, 5, 0, 20us, "COMPUTE at OPP 5", 2);

  foreach (distances[i]) begin
    av_stat_t stat;
    realtime  sample_time;
    realtime  ack_time;
    realtime  crit_time;
    longint   ack_cycle;
    int       first_request;
    int       index;
    int       crit_index;
    int       expected;
    int       ack_to_sample;
    string    what;
    string    order;
    what = $sformatf("CRIT %0d cycles from the warn sample", distances[i]);

    // Monitor 0 held in the next sample with a CRIT code. The sample before it can still step
    // the trim, so the trim is read once the held sample has started.
    cpm_hang(0, 1'b1);
    cpm_set_delay(0, 0, 0);
    cpm_set_code(0, 2);
    avs_steps::av_wait_posedge_req(0, 10us, what);
    avs_steps::av_stat(RAIL_COMPUTE, stat);
    expected = (stat.trim < 0 ? 0 : stat.trim) + 2;
    first_request = av_requests[0].size();
    target_steps::tg_next_sample(sample_time);
    clock_steps::ck_set_sensor(0, 'h810);
    av_spare_cfg_arm  = 1'b1;
    av_spare_cfg_time = 0;
    fork
      begin
        tb_steps::wait_sys(64 + distances[i]);
        cpm_hang(0, 1'b0);
      end
      begin
        target_steps::tg_next_sample(sample_time);
        ack_to_sample = int'(sys_cycles);
      end
    join
    check(g_tsens[0].u_tsens.last_valid_code == 'h810, $sformatf("%s: warn code not sampled", what));
    avs_steps::av_wait_crit_ack(0, 2, sample_time - 1us, 2us);
    ack_time      = av_ack_time[0];
    ack_cycle     = av_ack_cycle[0];
    ack_to_sample = ack_to_sample - int'(ack_cycle);
    ck_therm.sample(0, 12'h810);

    // CRIT step and the lower, in either order
    ck_compute_req = 5;
    tb_steps::wait_sys(16);
    clock_steps::ck_check_compute_opp(what);
    cpm_release_code(0);
    crit_index = -1;
    crit_time  = 0;
    for (int k = first_request; k < av_requests[0].size(); k++) begin
      if (crit_index < 0 && av_requests[0][k].time_ns > ack_time
          && (av_requests[0][k].code == avs_steps::av_vcode(5) + expected
              || av_requests[0][k].code == avs_steps::av_vcode(3) + expected)) begin
        crit_index = k;
        crit_time  = av_requests[0][k].time_ns;
      end
    end
    if (crit_index < 0) begin
      avs_steps::av_wait_request(RAIL_COMPUTE, av_requests[0].size(), 12us, index);
      if (index >= 0 && av_requests[0][index].code == avs_steps::av_vcode(3) + expected) crit_index = index;
    end
    order = "after the lower";
    if (crit_index < 0) order = "missing";
    else if (crit_time != 0 && crit_time < av_spare_cfg_time) order = "ahead of the lower";
    info($sformatf("%s: ack %0d cycles before the sample, CRIT step %s, spare PLL enabled at %0t",
                   what, ack_to_sample, order, av_spare_cfg_time));
    check(crit_index >= 0, $sformatf("%s: the CRIT trim %0d never reached the regulator", what, expected));
    if (ack_to_sample >= 0) begin
      check(crit_time != 0 && av_spare_cfg_time != 0 && crit_time < av_spare_cfg_time
            && av_requests[0][crit_index].code == avs_steps::av_vcode(5) + expected,
            $sformatf("%s: a CRIT captured ahead of the cap did not step first at OPP 5", what));
      if (crit_index >= 0) figure($sformatf("avs_crit_beside_cap_%0d_cycles", i),
                                  av_requests[0][crit_index].cycle - ack_cycle, AV_CRIT_LATENCY);
    end

    // Cool down and back to OPP 5
    clock_steps::ck_sample(0, 'h200);
    clock_steps::ck_check_compute_opp({what, ", cap released"});
    avs_steps::av_wait_step_end(RAIL_COMPUTE, 10us);
  end
  avs_steps::av_report_slack();
endtask

// DOWN STEP, THEN A RAISE
// A narrow window trims COMPUTE at OPP 1 down to where the same trim would fail at OPP 7. The
// raise is written while the last down step settles on a slow regulator, so the transition must
// step to the nominal code of OPP 7 and never apply the down value at the new frequency.
task automatic test_avs_down_then_raise();
  int       trim;
  int       target;
  int       index;
  int       first_request;
  bit       crit_seen;
  bit       ceiling;
  av_stat_t stat;
  ck_opp_stat_t opp_stat;
  tb_steps::set_watchdog(2_000_000);
  avs_steps::av_boot();
  clock_steps::ck_move_rail(RAIL_COMPUTE, 1, "COMPUTE to OPP 1");
  avs_steps::av_settle_ns(RAIL_COMPUTE, 300);
  avs_steps::av_window(RAIL_COMPUTE, 4, 8, 14);
  target = avs_steps::av_predict(RAIL_COMPUTE, 1, 0, avs_steps::av_rail_monitors(RAIL_COMPUTE), 4, 8, 14, 2,
                                 8, 8, crit_seen, ceiling);
  check(target <= -2 && avs_steps::av_slack(RAIL_COMPUTE, 7, target) < 0,
        $sformatf("trim %0d at OPP 1 would not fail at OPP 7", target));
  avs_steps::av_enable(RAIL_COMPUTE, 1, 3, 2);
  avs_steps::av_wait_trim(RAIL_COMPUTE, 1, target + 1, 30us, "COMPUTE one step above its floor", 0);

  // The last down step runs slowly, and the raise is written inside it
  avs_steps::av_settle_ns(RAIL_COMPUTE, 3000);
  first_request = av_requests[0].size();
  avs_steps::av_wait_request(RAIL_COMPUTE, first_request, 10us, index);
  check(index >= 0 && av_requests[0][index].code == avs_steps::av_vcode(1) + target,
        $sformatf("no down step to trim %0d", target));
  tb_steps::wait_sys(20);
  check(vreg_req[0] === 1'b1 && vreg_ack[0] === 1'b0, "the down step is no longer running at the raise");
  // The raise may be preceded by the clearing step at OPP 1, and then steps to the nominal code
  clock_steps::ck_opp_request(RAIL_COMPUTE, 7);
  first_request = index + 1;
  clock_steps::ck_wait_rail(RAIL_COMPUTE, "raise after the down step", opp_stat);
  check(opp_stat.cur == 7, $sformatf("COMPUTE at OPP %0d after the raise", opp_stat.cur));
  index = -1;
  for (int k = first_request; k < av_requests[0].size(); k++) begin
    int code;
    code = av_requests[0][k].code;
    if (index < 0 && code != avs_steps::av_vcode(1)) index = k;
    check(code == avs_steps::av_vcode(1) && index < 0 || code >= avs_steps::av_vcode(7),
          $sformatf("regulator request to code %0d at %0t after the raise was written", code,
                    av_requests[0][k].time_ns));
  end
  check(index >= 0 && av_requests[0][index].code == avs_steps::av_vcode(7),
        $sformatf("raise stepped to code %0d, expected the nominal %0d of OPP 7",
                  index >= 0 ? av_requests[0][index].code : -1, avs_steps::av_vcode(7)));
  first_request = av_requests[0].size();

  // At OPP 7 the loop measures again and settles from 0
  avs_steps::av_settle_ns(RAIL_COMPUTE, 300);
  avs_steps::av_converge(RAIL_COMPUTE, 7, 0, 4, 8, 14, 2, 8, 8, 30us, "COMPUTE at OPP 7", trim, crit_seen,
                         ceiling);
  for (int k = first_request; k < av_requests[0].size(); k++) begin
    check(av_requests[0][k].code >= avs_steps::av_vcode(7) + trim,
          $sformatf("regulator request to code %0d at OPP 7 below the settled trim %0d", av_requests[0][k].code, trim));
  end
  avs_steps::av_check_err(8'h00, "down step then raise");
  avs_steps::av_report_slack();
endtask

// SLOW REGULATOR
// A 5 us regulator settle against a 1 us period with a window that wants four up steps of one.
// One step is outstanding at a time, so the trim climbs exactly four codes and stops there,
// with no wind-up to the ceiling and no CRIT.
task automatic test_avs_slow_regulator();
  int first_request;
  int trim;
  bit crit_seen;
  bit ceiling;
  tb_steps::set_watchdog(2_000_000);
  avs_steps::av_boot();
  avs_steps::av_settle_ns(RAIL_COMPUTE, 5000);
  avs_steps::av_window(RAIL_COMPUTE, 8, 50, 70);
  trim = avs_steps::av_predict(RAIL_COMPUTE, 0, 0, avs_steps::av_rail_monitors(RAIL_COMPUTE), 8, 50, 70, 1, 8, 8,
                               crit_seen, ceiling);
  check(trim == 4 && !crit_seen && !ceiling, $sformatf("window predicts trim %0d instead of four up steps", trim));
  first_request = av_requests[0].size();
  avs_steps::av_enable(RAIL_COMPUTE, 1, 1, 1);
  avs_steps::av_wait_trim(RAIL_COMPUTE, 0, trim, 60us, "COMPUTE behind a slow regulator", 6);
  check(av_requests[0].size() - first_request == trim,
        $sformatf("%0d regulator steps for a rise of %0d", av_requests[0].size() - first_request, trim));
  for (int k = first_request; k < av_requests[0].size(); k++) begin
    check(av_requests[0][k].code == avs_steps::av_vcode(0) + k - first_request + 1,
          $sformatf("step %0d to code %0d, expected one code above the last", k - first_request,
                    av_requests[0][k].code));
  end
  avs_steps::av_check_err(8'h00, "slow regulator");
  avs_steps::av_report_slack();
endtask

// TARGETS WITH AVS RUNNING
// CL3 down and up with its clocks on the pair at 450 MHz while COMPUTE runs trimmed below
// nominal. The clearing step settles inside the switch ramp and the count, so the budgets are
// those without AVS.
task automatic test_avs_tgt_power();
  longint   down;
  longint   up;
  longint   worst_down;
  longint   worst_up;
  av_stat_t stat_avs;
  int       trim;
  int       first_request;
  bit       crit_seen;
  bit       ceiling;
  bit       cleared;
  clk_src_e running;
  ck_opp_stat_t stat;
  int       d;
  int       clock;
  d = D_CL0 + 3;
  tb_steps::set_watchdog(3_000_000);
  target_steps::tg_boot_450();
  clock_steps::ck_write_ladder(RAIL_COMPUTE);
  clock_steps::ck_move_rail(RAIL_COMPUTE, 7, "COMPUTE to OPP 7");
  clock_steps::ck_set_rail_pll(RAIL_COMPUTE, 7);
  clock_steps::ck_opp_stat(RAIL_COMPUTE, stat);
  ck_env.compute_pll_sel = stat.active_pll;
  clock = 0;
  for (int c = NUM_CLOCKS - 1; c > 0; c--) if (clk_domain(c) == d) clock = c;
  running = shp_ref_clock::resolve_src(clock, SRC_PLL0, ck_env);
  power_steps::domain_clocks(d, SRC_PLL0, 1);
  avs_steps::av_settle_ns(RAIL_COMPUTE, 200);
  avs_steps::av_offsets(RAIL_COMPUTE, 30);
  avs_steps::av_enable(RAIL_COMPUTE);
  avs_steps::av_converge(RAIL_COMPUTE, 7, 0, AV_RESET_CRIT, AV_RESET_LO, AV_RESET_HI, 2, 8, 8, 30us,
                         "COMPUTE at OPP 7", trim, crit_seen, ceiling);
  check(trim < 0, "COMPUTE not trimmed below nominal for the power figures");

  worst_down = 0;
  worst_up   = 0;
  for (int i = 0; i < 2; i++) begin
    string label;
    label = $sformatf("cl3_pll_div1_avs_%0d", i);
    avs_steps::av_wait_trim(RAIL_COMPUTE, 7, trim, 30us, {label, ": COMPUTE before the power cycle"}, 0);
    tb_steps::wait_sys(i * 211);
    target_steps::tg_power_down(d, label, clock, 0, down);
    target_steps::tg_check_p_down(3, 1'b0, label);
    // The chains open 200 and 300 ns after their enables drop, and the power-up waits for both
    while (sw_trickle_ack[d] || sw_main_ack[d]) tb_steps::wait_sys(1);
    tb_steps::wait_sys(64);
    first_request = av_requests[0].size();
    avs_steps::av_stat(RAIL_COMPUTE, stat_avs);
    info($sformatf("%s: at the power-up, COMPUTE trim %0d, BUSY %0b, HOLD %0b, regulator request %0b ack %0b",
                   label, stat_avs.trim, stat_avs.busy, stat_avs.hold, vreg_req[0], vreg_ack[0]));
    target_steps::tg_power_up(d, label, running, 0, up);
    target_steps::tg_check_p_up(3, label);
    cleared = 1'b0;
    for (int k = first_request; k < av_requests[0].size(); k++) begin
      if (av_requests[0][k].code == avs_steps::av_vcode(7) && av_requests[0][k].time_ns < event_time(d, EV_RST_OFF)) begin
        cleared = 1'b1;
      end
      info($sformatf("%s: COMPUTE regulator request to code %0d, %0d cycles after the PD_REQ_CLR setup", label,
                     av_requests[0][k].code, av_requests[0][k].cycle - request_setup_cycle));
    end
    check(cleared, $sformatf("%s: CL3 released from reset without a clearing step ahead of it", label));
    info($sformatf("%s: CL3 trickle on %0d, main ack %0d, reset released %0d cycles after the PD_REQ_CLR setup",
                   label, event_cycle(d, EV_TRICKLE_ON) - request_setup_cycle,
                   event_cycle(d, EV_MAIN_ACK) - request_setup_cycle, event_cycle(d, EV_RST_OFF) - request_setup_cycle));
    if (down > worst_down) worst_down = down;
    if (up > worst_up) worst_up = up;
  end
  figure("avs_power_down_cl3_pll_div1", worst_down, TG_PD_BUDGET);
  figure("avs_power_up_cl3_pll_div1", worst_up, TG_PU_BUDGET);
  avs_steps::av_wait_trim(RAIL_COMPUTE, 7, trim, 30us, "COMPUTE after CL3's power-up");
  avs_steps::av_report_slack();
endtask

// Every domain but the required three down, then all on together with both rails trimmed
task automatic test_avs_tgt_all_on_waves();
  dom_vec_t    optional;
  int unsigned count;
  int          trim[NUM_AVS_RAILS];
  bit          crit_seen;
  bit          ceiling;
  tb_steps::set_watchdog(1_500_000);
  power_steps::boot();
  avs_steps::av_offsets(RAIL_COMPUTE, 15);
  avs_steps::av_offsets(RAIL_NOC, 15);
  avs_steps::av_enable(RAIL_COMPUTE);
  avs_steps::av_enable(RAIL_NOC);
  avs_steps::av_converge(RAIL_COMPUTE, 0, 0, AV_RESET_CRIT, AV_RESET_LO, AV_RESET_HI, 2, 8, 8, 60us,
                         "COMPUTE before the group", trim[0], crit_seen, ceiling);
  avs_steps::av_converge(RAIL_NOC, 0, 0, AV_RESET_CRIT, AV_RESET_LO, AV_RESET_HI, 2, 8, 8, 60us,
                         "NOC before the group", trim[1], crit_seen, ceiling);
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
  info($sformatf("%0d domains on together with AVS running: %0d waves, at most %0d ramping", count,
                 ramp_waves, max_ramping));
  check(ramp_starts == count, $sformatf("%0d ramps seen for %0d domains", ramp_starts, count));
  check(max_ramping <= RUSH_LIMIT_MAX, $sformatf("%0d domains ramping at once", max_ramping));
  figure("avs_all_on_ramp_waves", ramp_waves, model.ramp_waves(count));
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    if (optional[d]) void'(compare_log(d, model.power_up(d), "group power-up with AVS"));
  end
  check(rst_n === '1, "a domain was left in reset after the group power-up");
  avs_steps::av_wait_trim(RAIL_COMPUTE, 0, trim[0], 60us, "COMPUTE after the group");
  avs_steps::av_wait_trim(RAIL_NOC, 0, trim[1], 60us, "NOC after the group");
  avs_steps::av_report_slack();
endtask

// COMPUTE raise from OPP 2 to 6 with the rail trimmed below nominal and the clusters on the pair.
// The raise steps to the nominal code of OPP 6, and the figures are those of the raise without
// AVS, with no AVS step running when the request comes.
task automatic test_avs_tgt_compute_raise();
  ck_opp_stat_t stat;
  av_stat_t     avs;
  realtime      start;
  realtime      done_time;
  realtime      slow_period;
  realtime      worst_stop;
  int           spare;
  int           trim;
  int           index;
  int           first_request;
  bit           crit_seen;
  bit           ceiling;
  real          to_mhz;
  real          from_mhz;
  tb_steps::set_watchdog(2_000_000);
  target_steps::tg_boot_450();
  clock_steps::ck_write_ladder(RAIL_COMPUTE);
  clock_steps::ck_compute_on_pair(1);
  clock_steps::ck_move_rail(RAIL_COMPUTE, 2, "COMPUTE to OPP 2");
  clock_steps::ck_set_rail_pll(RAIL_COMPUTE, 2);
  clock_steps::ck_opp_stat(RAIL_COMPUTE, stat);
  ck_env.compute_pll_sel = stat.active_pll;
  avs_steps::av_offsets(RAIL_COMPUTE, 15);
  avs_steps::av_enable(RAIL_COMPUTE);
  avs_steps::av_converge(RAIL_COMPUTE, 2, 0, AV_RESET_CRIT, AV_RESET_LO, AV_RESET_HI, 2, 8, 8, 30us,
                         "COMPUTE at OPP 2", trim, crit_seen, ceiling);
  check(trim < 0, "COMPUTE not trimmed below nominal before the raise");

  from_mhz    = clock_steps::ck_rail_mhz(RAIL_COMPUTE, 2);
  to_mhz      = clock_steps::ck_rail_mhz(RAIL_COMPUTE, 6);
  slow_period = 1000.0 / from_mhz * 1ns;
  spare       = ck_env.compute_pll_sel ? 0 : 1;
  clock_steps::ck_irq_only(IRQ_DVFS_DONE);
  clock_steps::ck_arm_compute_move(to_mhz);
  avs_steps::av_wait_step_end(RAIL_COMPUTE, 5us);
  first_request = av_requests[0].size();
  clock_steps::ck_opp_request(RAIL_COMPUTE, 6);
  start = u_apb.last_setup_time;
  clock_steps::ck_wait_irq(CK_SETTLE_NS * 1ns + CK_LOCK_NS * 1ns + 20us, "raise with AVS");
  done_time = $realtime;
  clock_steps::ck_set_rail_pll(RAIL_COMPUTE, 6);
  ck_env.compute_pll_sel = !ck_env.compute_pll_sel;
  #(20 * slow_period);
  check(av_requests[0].size() > first_request && av_requests[0][first_request].code == avs_steps::av_vcode(6),
        $sformatf("raise stepped to code %0d, expected the nominal %0d",
                  av_requests[0].size() > first_request ? av_requests[0][first_request].code : -1, avs_steps::av_vcode(6)));
  check(ck_pll_en_time[spare] > ck_vreg_ack_time[RAIL_COMPUTE], "spare PLL enabled before the voltage settled");
  worst_stop = 0;
  for (int c = C_CL0_CORE; c < C_NOC; c++) begin
    realtime gap;
    check(!ck_move_arm[c] && ck_move_time[c] > ck_pll_lock_time[spare],
          $sformatf("clock %0d did not move after the new lock", c));
    gap = ck_max_gap[c] - slow_period;
    if (gap > worst_stop) worst_stop = gap;
    ck_gap_en[c] = 1'b0;
  end
  figure("avs_compute_raise_cycles_beyond_settle_lock",
         longint'((done_time - start - (CK_SETTLE_NS + CK_LOCK_NS) * 1ns) / target_steps::tg_sys_period() + 0.999),
         TG_RAISE_EXTRA);
  figure("avs_compute_raise_clock_stop_ps", longint'(worst_stop * 1000.0 / 1ns),
         longint'(4.0 * slow_period * 1000.0 / 1ns));
  clock_steps::ck_wait_rail(RAIL_COMPUTE, "raise with AVS", stat);
  check(stat.cur == 6, $sformatf("OPP_STAT cur %0d after the raise", stat.cur));
  clock_steps::ck_check_compute(1, "COMPUTE at OPP 6 with AVS");
  avs_steps::av_converge(RAIL_COMPUTE, 6, 0, AV_RESET_CRIT, AV_RESET_LO, AV_RESET_HI, 2, 8, 8, 30us,
                         "COMPUTE at OPP 6", trim, crit_seen, ceiling);
  avs_steps::av_report_slack();
endtask

// Crit sample to throttle at OPP 7 with COMPUTE trimmed, swept as the target test sweeps it
task automatic test_avs_tgt_crit_throttle();
  string   name;
  realtime period;
  realtime undivided;
  realtime worst_late;
  int      phases;
  int      min_wait;
  int      trim;
  bit      crit_seen;
  bit      ceiling;
  bit      covered[TG_THROTTLE+1];
  bit      complete;
  name = "avs_crit_throttle_450_opp7_div1";
  tb_steps::set_watchdog(2_000_000);
  clock_steps::ck_therm_boot(7);
  model.reset_cold();
  void'(model.boot('0));
  clock_steps::ck_move_rail(RAIL_SOC, 7, "SOC to OPP 7 for a 450 MHz SYS");
  clock_steps::ck_switch(C_SYS, SRC_PLL3, 1, "SYS onto PLL3");
  tb_steps::reg_write(REG_LPI_TIMEOUT, 32'hFFFF);
  for (int d = 0; d < NUM_CLUSTERS; d++) begin
    qdev_mode[D_CL0 + d]         = QDEV_STALL;
    qdev_allow_forced[D_CL0 + d] = 1'b1;
    u_pdev.mode[d]               = u_pdev.PDEV_STALL;
    u_pdev.allow_forced[d]       = 1'b1;
  end
  tb_steps::reg_write(REG_THERM_MAP, 32'hFF_FFF8);
  ck_therm.map[0] = '0;
  clock_steps::ck_trip(0, 'hA00, 'hB00, 'h20);
  avs_steps::av_offsets(RAIL_COMPUTE, 30);
  avs_steps::av_enable(RAIL_COMPUTE);
  avs_steps::av_converge(RAIL_COMPUTE, 7, 0, AV_RESET_CRIT, AV_RESET_LO, AV_RESET_HI, 2, 8, 8, 30us,
                         "COMPUTE at OPP 7", trim, crit_seen, ceiling);
  check(trim < 0, "COMPUTE not trimmed below nominal for the throttle figure");
  period    = 1000.0 / clock_steps::ck_expect(C_CL0_CORE, SRC_PLL0, 1) * 1ns;
  undivided = period;
  for (int b = 0; b <= TG_THROTTLE; b++) covered[b] = 1'b0;
  min_wait   = int'((2.0 * period + 4.0 * undivided) / target_steps::tg_sys_period()) + 12;
  worst_late = 0;
  phases     = 0;
  complete   = 1'b0;
  while (!complete && phases < TG_CRIT_PHASES) begin
    realtime late;
    realtime removed;
    realtime phase;
    target_steps::tg_crit_phase(period, undivided, min_wait, phases == 0, covered, late, removed, phase);
    phases++;
    if (late > worst_late) worst_late = late;
    complete = 1'b1;
    for (int b = 0; b <= TG_THROTTLE; b++) complete &= covered[b];
  end
  check(complete, $sformatf("%s: %0d crit phases left window cycles without a cluster edge", name, phases));
  figure({name, "_cycles"}, longint'($ceil(worst_late / target_steps::tg_sys_period())), TG_THROTTLE);
  avs_steps::av_report_slack();
endtask

// RANDOM MIX WITH AVS
// Both loops run with 1 and 2 us periods and random part speeds from the run's seed. The random
// test enables them again after every cold reset and checks the trimmed codes.
task automatic avs_random_enable();
  avs_steps::av_enable(RAIL_COMPUTE, 1, 1, 2);
  avs_steps::av_enable(RAIL_NOC, 2, 2, 1);
endtask

// The settled regulator code is the OPP's code with the applied trim. A trim step may end
// between the two reads, so a mismatch is read again after the step.
task automatic avs_random_code_check(int r, int vcode, string what);
  av_stat_t stat;
  bit       match;
  match = 1'b0;
  for (int i = 0; i < 4 && !match; i++) begin
    if (i != 0) avs_steps::av_wait_step_end(r, 5us);
    avs_steps::av_stat(r, stat);
    match = int'(vreg_level[r]) == avs_steps::av_clamp(vcode + stat.trim) && vreg_req[r] !== 1'b1;
  end
  check(match, $sformatf("random %s: rail %0d regulator at code %0d, model %0d with applied trim %0d", what, r,
                         vreg_level[r], vcode, stat.trim));
endtask

// DISPATCH
task automatic run_avs_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "avs_converge":           fork test_avs_converge(); join
    "avs_aged_ceiling":       fork test_avs_aged_ceiling(); join
    "avs_crit_latency":       fork test_avs_crit_latency(); join
    "avs_crit_therm_cap":     fork test_avs_crit_therm_cap(); join
    "avs_down_then_raise":    fork test_avs_down_then_raise(); join
    "avs_slow_regulator":     fork test_avs_slow_regulator(); join
    "avs_tgt_power":          fork test_avs_tgt_power(); join
    "avs_tgt_all_on_waves":   fork test_avs_tgt_all_on_waves(); join
    "avs_tgt_compute_raise":  fork test_avs_tgt_compute_raise(); join
    "avs_tgt_crit_throttle":  fork test_avs_tgt_crit_throttle(); join
    default: known = 1'b0;
  endcase
endtask
