// Clock, DVFS and thermal tests of the PRCM top level.

// EDGE MONITORS
// Every generated clock keeps its rise count and the figures the tests ask for: the longest
// interval between rises, the first period at a new rate and the first swallowed pulse.
int unsigned ck_rises[NUM_CLOCKS];
realtime     ck_last_rise[NUM_CLOCKS];
realtime     ck_max_gap[NUM_CLOCKS];
bit          ck_gap_en[NUM_CLOCKS];
bit          ck_arm[NUM_CLOCKS];
int unsigned ck_first_count[NUM_CLOCKS];
realtime     ck_first_time[NUM_CLOCKS];
bit          ck_move_arm[NUM_CLOCKS];
realtime     ck_move_period[NUM_CLOCKS];
realtime     ck_move_time[NUM_CLOCKS];
bit          ck_swallow_arm[NUM_CLOCKS];
realtime     ck_nominal_period[NUM_CLOCKS];
realtime     ck_swallow_time[NUM_CLOCKS];

for (genvar c = 0; c < NUM_CLOCKS; c++) begin : g_ck_edge
  always @(posedge gen_clk[c]) begin
    realtime interval;
    interval = $realtime - ck_last_rise[c];
    if (ck_rises[c] != 0) begin
      if (ck_gap_en[c] && interval > ck_max_gap[c]) ck_max_gap[c] = interval;
      if (ck_move_arm[c] && shp_ref_clock::close(interval, ck_move_period[c], 0.02)) begin
        ck_move_arm[c]  = 1'b0;
        ck_move_time[c] = ck_last_rise[c];
      end
      if (ck_swallow_arm[c] && interval > 1.5 * ck_nominal_period[c]) begin
        ck_swallow_arm[c]  = 1'b0;
        ck_swallow_time[c] = ck_last_rise[c] + ck_nominal_period[c];
      end
    end
    ck_rises[c]++;
    if (ck_arm[c]) begin
      ck_arm[c]           = 1'b0;
      ck_first_count[c]   = ck_rises[c];
      ck_first_time[c]    = $realtime;
    end
    ck_last_rise[c] = $realtime;
  end
end

// SOURCE EVENT TIMES
realtime ck_vreg_req_time[NUM_RAILS];
realtime ck_vreg_ack_time[NUM_RAILS];
realtime ck_pll_en_time[NUM_PLLS];
realtime ck_pll_lock_time[NUM_PLLS];
int      ck_pll_en_count[NUM_PLLS];

for (genvar r = 0; r < NUM_RAILS; r++) begin : g_ck_vreg_watch
  always @(posedge vreg_req[r]) ck_vreg_req_time[r] = $realtime;
  always @(posedge vreg_ack[r]) ck_vreg_ack_time[r] = $realtime;
end

for (genvar p = 0; p < NUM_PLLS; p++) begin : g_ck_pll_watch
  always @(posedge pll_en[p]) begin
    ck_pll_en_time[p] = $realtime;
    ck_pll_en_count[p]++;
  end
  always @(posedge pll_lock[p]) ck_pll_lock_time[p] = $realtime;
end

// MODEL STATE OF THE TEST
shp_ref_clock::clock_env_t ck_env;
shp_ref_clock::opp_t       ck_table[NUM_RAILS][NUM_OPPS];
real                       ck_untrimmed_ps = 700.0;
localparam int             CK_LOCK_NS   = 1000;
localparam int             CK_SETTLE_NS = 500;
localparam realtime        CK_WINDOW    = 1us;

// Edges are timed exactly, so a steady clock measures within a few parts in ten thousand
localparam real            CK_TOLERANCE = 0.002;

// CLOCK REGISTERS
typedef struct {
  clk_src_e         src;
  logic [DIV_W-1:0] div;
  bit               busy;
  bit               failover;
  bit               parked;
  bit               gated;
} ck_stat_t;

typedef struct {
  opp_idx_t cur;
  opp_idx_t target;
  bit       busy;
  bit       active_pll;
} ck_opp_stat_t;

// THERMAL MODEL AND REQUESTED OPP
shp_ref_clock::therm_model ck_therm;
int                        ck_compute_req;

// CLOCK STEPS
class clock_steps;
  // PIN MODEL ACCESS BY INDEX
  static task ck_pll_stop(int p, bit level);
    case (p)
      0: g_pll[0].u_pll.stop(level);
      1: g_pll[1].u_pll.stop(level);
      2: g_pll[2].u_pll.stop(level);
      default: g_pll[3].u_pll.stop(level);
    endcase
  endtask

  static task ck_pll_resume(int p);
    case (p)
      0: g_pll[0].u_pll.resume();
      1: g_pll[1].u_pll.resume();
      2: g_pll[2].u_pll.resume();
      default: g_pll[3].u_pll.resume();
    endcase
  endtask

  static task ck_pll_lose_lock(int p);
    case (p)
      0: g_pll[0].u_pll.lose_lock();
      1: g_pll[1].u_pll.lose_lock();
      2: g_pll[2].u_pll.lose_lock();
      default: g_pll[3].u_pll.lose_lock();
    endcase
  endtask

  static task ck_set_sensor(int s, int code);
    case (s)
      0: g_tsens[0].u_tsens.set_code(code);
      1: g_tsens[1].u_tsens.set_code(code);
      2: g_tsens[2].u_tsens.set_code(code);
      3: g_tsens[3].u_tsens.set_code(code);
      4: g_tsens[4].u_tsens.set_code(code);
      5: g_tsens[5].u_tsens.set_code(code);
      6: g_tsens[6].u_tsens.set_code(code);
      default: g_tsens[7].u_tsens.set_code(code);
    endcase
  endtask

  static function realtime ck_sensor_sample_time(int s);
    case (s)
      0: return g_tsens[0].u_tsens.last_valid_time;
      1: return g_tsens[1].u_tsens.last_valid_time;
      2: return g_tsens[2].u_tsens.last_valid_time;
      3: return g_tsens[3].u_tsens.last_valid_time;
      4: return g_tsens[4].u_tsens.last_valid_time;
      5: return g_tsens[5].u_tsens.last_valid_time;
      6: return g_tsens[6].u_tsens.last_valid_time;
      default: return g_tsens[7].u_tsens.last_valid_time;
    endcase
  endfunction

  // CHECKER LIMITS
  // Half the period of the fastest source in use, less 2 % for the 1 ps grid of the models
  static task ck_set_min_pulse(real fastest_mhz);
    for (int c = 0; c < NUM_CLOCKS; c++) begin
      clk_min_pulse[c] = shp_ref_clock::min_pulse_ns(fastest_mhz) * 0.98 * 1ns;
    end
  endtask

  // FREQUENCY MEASUREMENT
  static function real ck_result_mhz(int c);
    if (ck_arm[c] || ck_rises[c] - ck_first_count[c] < 2) return 0.0;
    return real'(ck_rises[c] - ck_first_count[c]) * 1000.0 / (ck_last_rise[c] - ck_first_time[c]);
  endfunction

  static task ck_measure(int c, realtime window, output real mhz);
    ck_arm[c] = 1'b1;
    #(window);
    mhz       = ck_result_mhz(c);
    ck_arm[c] = 1'b0;
  endtask

  static task ck_measure_all(realtime window, output real mhz[NUM_CLOCKS]);
    for (int c = 0; c < NUM_CLOCKS; c++) ck_arm[c] = 1'b1;
    #(window);
    for (int c = 0; c < NUM_CLOCKS; c++) begin
      mhz[c]    = ck_result_mhz(c);
      ck_arm[c] = 1'b0;
    end
  endtask

  static task ck_check_mhz(int c, real expected, string what, realtime window = CK_WINDOW);
    real seen;
    ck_measure(c, window, seen);
    check(shp_ref_clock::close(seen, expected, CK_TOLERANCE),
          $sformatf("%s: clock %0d runs at %0.3f MHz, expected %0.3f MHz", what, c, seen, expected));
  endtask

  static task ck_check_stopped(int c, realtime window, string what);
    int unsigned prior;
    prior = ck_rises[c];
    #(window);
    check(ck_rises[c] == prior,
          $sformatf("%s: clock %0d made %0d rises while it should be stopped", what, c,
                    ck_rises[c] - prior));
  endtask

  static task ck_check_stopped_range(int low_clock, int high_clock, realtime window,
                                        string what);
    int unsigned prior[NUM_CLOCKS];
    for (int c = low_clock; c <= high_clock; c++) prior[c] = ck_rises[c];
    #(window);
    for (int c = low_clock; c <= high_clock; c++) begin
      check(ck_rises[c] == prior[c],
            $sformatf("%s: clock %0d made %0d rises while it should be stopped", what, c,
                      ck_rises[c] - prior[c]));
    end
  endtask

  // Expected frequency of a slice from its setting and the model environment
  static function real ck_expect(int c, clk_src_e src, int div);
    return shp_ref_clock::slice_mhz(c, src, DIV_W'(div), ck_env);
  endfunction

  static function logic [31:0] ck_cfg_word(clk_src_e src, int div);
    logic [31:0] word;
    word        = '0;
    word[2:0]   = src;
    word[14:8]  = DIV_W'(div);
    return word;
  endfunction

  static task ck_clk_cfg(int c, clk_src_e src, int div);
    tb_steps::reg_write(REG_CLK_CFG0 + APB_ADDR_W'(4 * c), ck_cfg_word(src, div));
  endtask

  static task ck_clk_stat(int c, output ck_stat_t stat);
    logic [31:0] word;
    tb_steps::reg_read(REG_CLK_STAT0 + APB_ADDR_W'(4 * c), word);
    stat.src      = clk_src_e'(word[2:0]);
    stat.div      = word[14:8];
    stat.busy     = word[16];
    stat.failover = word[17];
    stat.parked   = word[18];
    stat.gated    = word[19];
  endtask

  // Poll CLK_STAT until the slice runs the setting with nothing in flight
  static task ck_wait_slice(int c, clk_src_e src, int div, string what,
                               int unsigned limit_ns = 20000);
    ck_stat_t stat;
    realtime  deadline;
    deadline = $realtime + limit_ns * 1ns;
    do begin
      ck_clk_stat(c, stat);
    end while ((stat.busy || stat.src != src || int'(stat.div) != div) && $realtime < deadline);
    check(!stat.busy && stat.src == src && int'(stat.div) == div,
          $sformatf("%s: CLK_STAT[%0d] src %s div %0d busy %0d, expected %s div %0d", what, c,
                    stat.src.name(), stat.div, stat.busy, src.name(), div));
  endtask

  // Switch a slice and wait until it runs the new setting
  static task ck_switch(int c, clk_src_e src, int div, string what);
    ck_clk_cfg(c, src, div);
    ck_wait_slice(c, src, div, what);
  endtask

  // DVFS REGISTERS
  static function logic [APB_ADDR_W-1:0] ck_opp_addr(int rail, int entry, int field);
    return REG_OPP_TABLE0 + APB_ADDR_W'('h80 * rail + 'h10 * entry + field);
  endfunction

  static task ck_opp_entry(int rail, int entry, shp_ref_clock::opp_t opp,
                              logic [15:0] lo = 16'h0000, logic [15:0] hi = 16'hFFFF);
    logic [31:0] word;
    ck_table[rail][entry] = opp;
    tb_steps::reg_write(ck_opp_addr(rail, entry, OPP_ENTRY_VCODE), 32'(opp.vcode));
    word        = '0;
    word[5:0]   = opp.pll.refdiv;
    word[19:8]  = opp.pll.fbdiv;
    word[26:24] = opp.pll.postdiv;
    tb_steps::reg_write(ck_opp_addr(rail, entry, OPP_ENTRY_PLL), word);
    tb_steps::reg_write(ck_opp_addr(rail, entry, OPP_ENTRY_LIMIT), {hi, lo});
  endtask

  // Ladder of 100 to 450 MHz in 50 MHz steps with a rising regulator code
  static function shp_ref_clock::opp_t ck_ladder(int entry);
    shp_ref_clock::opp_t opp;
    opp.vcode       = VCODE_W'(30 + 5 * entry);
    opp.pll.refdiv  = 6'd1;
    opp.pll.fbdiv   = 12'(2 + entry);
    opp.pll.postdiv = 3'd2;
    return opp;
  endfunction

  // Meter limits of a PLL entry for a window in reference cycles, 5 % and 64 counts of margin
  static function logic [31:0] ck_limits(real mhz, int window);
    real  nominal;
    int   lo;
    int   hi;
    nominal = mhz * real'(window) / 100.0;
    lo      = int'(nominal * 0.95) - 64;
    hi      = int'(nominal * 1.05) + 64;
    if (lo < 1) lo = 1;
    if (hi > 65535) hi = 65535;
    return {16'(hi), 16'(lo)};
  endfunction

  static task ck_write_ladder(int rail, int window = 0);
    logic [31:0] limits;
    for (int e = 0; e < NUM_OPPS; e++) begin
      limits = (window == 0) ? 32'hFFFF_0000 :
               ck_limits(shp_ref_clock::pll_mhz(ck_ladder(e).pll), window);
      ck_opp_entry(rail, e, ck_ladder(e), limits[15:0], limits[31:16]);
    end
  endtask

  static task ck_opp_stat(int rail, output ck_opp_stat_t stat);
    logic [31:0] word;
    tb_steps::reg_read(REG_OPP_STAT0 + APB_ADDR_W'(4 * rail), word);
    stat.cur        = word[2:0];
    stat.target     = word[6:4];
    stat.busy       = word[8];
    stat.active_pll = word[9];
  endtask

  static task ck_opp_request(int rail, int opp);
    tb_steps::reg_write(REG_OPP_REQ0 + APB_ADDR_W'(4 * rail), 32'(opp));
  endtask

  static task ck_wait_rail(int rail, string what, output ck_opp_stat_t stat,
                              input int unsigned limit_ns = 60000);
    realtime deadline;
    deadline = $realtime + limit_ns * 1ns;
    do begin
      ck_opp_stat(rail, stat);
    end while (stat.busy && $realtime < deadline);
    check(!stat.busy, $sformatf("%s: rail %0d still busy after %0d ns", what, rail, limit_ns));
  endtask

  static task ck_move_rail(int rail, int opp, string what);
    ck_opp_stat_t stat;
    ck_opp_request(rail, opp);
    tb_steps::wait_sys(8);
    ck_wait_rail(rail, what, stat);
    check(int'(stat.cur) == opp, $sformatf("%s: rail %0d at OPP %0d, expected %0d", what, rail,
                                           stat.cur, opp));
  endtask

  // COMPUTE slices that select the pair follow the rail's active PLL
  static function real ck_rail_mhz(int rail, int opp);
    return shp_ref_clock::pll_mhz(ck_table[rail][opp].pll);
  endfunction

  static task ck_set_rail_pll(int rail, int opp);
    real mhz;
    mhz = ck_rail_mhz(rail, opp);
    if (rail == RAIL_COMPUTE) begin
      ck_env.pll[0] = mhz;
      ck_env.pll[1] = mhz;
    end else if (rail == RAIL_NOC) begin
      ck_env.pll[2] = mhz;
    end else begin
      ck_env.pll[3] = mhz;
    end
  endtask

  // INTERRUPTS
  static task ck_irq_only(int cause);
    tb_steps::reg_write(REG_IRQ_STATUS, 32'h3FF);
    tb_steps::reg_write(REG_IRQ_ENABLE, 32'(1) << cause);
  endtask

  static task ck_wait_irq(realtime limit, string what);
    realtime deadline;
    deadline = $realtime + limit;
    while (irq !== 1'b1 && $realtime < deadline) @(posedge sys_clk);
    check(irq === 1'b1, $sformatf("%s: no interrupt within %0t", what, limit));
  endtask

  // METERS
  static function logic [APB_ADDR_W-1:0] ck_meter_addr(int meter, int field);
    return REG_MON_WINDOW0 + APB_ADDR_W'(16 * meter + field);
  endfunction

  static task ck_meter_setup(int meter, int window, logic [31:0] limits);
    tb_steps::reg_write(ck_meter_addr(meter, 0), 32'(window));
    tb_steps::reg_write(ck_meter_addr(meter, 4), limits);
  endtask

  // The reset table's limits assume a 2000-cycle window, so PLL2 is relocked with limits for a
  // 1 us window before its meter is used
  static task ck_noc_meter_ready();
    ck_write_ladder(RAIL_NOC, 100);
    ck_move_rail(RAIL_NOC, 1, "NOC to OPP 1 with 1 us meter limits");
    ck_set_rail_pll(RAIL_NOC, 1);
  endtask

  // BOOT
  // POR with a programmed OTP: trim for a 1 GHz RO, a boot divider and an empty power-down list.
  // Returns once MGMT is out of reset, every domain is powered and every rail is idle.
  static task ck_boot(int boot_div = 4, logic [RO_TRIM_W-1:0] trim = 8'h00,
                         bit wait_rails = 1'b1);
    ck_opp_stat_t stat;
    realtime      deadline;
    if (trim == 8'h00) trim = shp_ref_clock::ro_trim_for(ck_untrimmed_ps, 1000.0);
    u_ro.set_untrimmed_ps(int'(ck_untrimmed_ps));
    g_pll[0].u_pll.set_lock_ns(CK_LOCK_NS);
    g_pll[1].u_pll.set_lock_ns(CK_LOCK_NS);
    g_pll[2].u_pll.set_lock_ns(CK_LOCK_NS);
    g_pll[3].u_pll.set_lock_ns(CK_LOCK_NS);
    for (int r = 0; r < NUM_RAILS; r++) begin
      case (r)
        0: g_vreg[0].u_vreg.set_settle_ns(CK_SETTLE_NS);
        1: g_vreg[1].u_vreg.set_settle_ns(CK_SETTLE_NS);
        default: g_vreg[2].u_vreg.set_settle_ns(CK_SETTLE_NS);
      endcase
    end
    otp_program(trim, RO_DIV_W'(boot_div), '0);
    ck_env         = shp_ref_clock::boot_env(ck_untrimmed_ps);
    ck_env.ro_trim = trim;
    ck_env.ro_div  = RO_DIV_W'(boot_div);
    // Entry 0 of the reset table: 100 MHz on the COMPUTE pair and PLL2, 450 MHz on PLL3
    ck_env.pll[0]  = 100.0;
    ck_env.pll[1]  = 100.0;
    ck_env.pll[2]  = 100.0;
    ck_env.pll[3]  = 450.0;
    ck_set_min_pulse(shp_ref_clock::src_mhz(SRC_RO, ck_env));
    tb_steps::power_on_reset();
    tb_steps::wait_mgmt_released();

    deadline = $realtime + 40us;
    while ((iso_en !== '0 || rst_n !== '1) && $realtime < deadline) @(posedge sys_clk);
    check(iso_en === '0 && rst_n === '1, "boot: not every domain is up");

    if (wait_rails) begin
      for (int r = 0; r < NUM_RAILS; r++) ck_wait_rail(r, "boot", stat);
    end

    // With +DROOP_IDLE every detector is enabled and idle from here on
    if ($test$plusargs("DROOP_IDLE")) tb_steps::reg_write(REG_DROOP_CTRL, 32'h1010_00FF);

    // With +PCAP_IDLE every cluster is sampled every 2 us from here on, under the reset budget
    if ($test$plusargs("PCAP_IDLE")) pcap_idle_enable();
  endtask

  // Fastest source once PLLs up to a frequency are in use
  static task ck_pulse_limit_for(real pll_mhz);
    real fastest;
    fastest = shp_ref_clock::src_mhz(SRC_RO, ck_env);
    if (pll_mhz > fastest) fastest = pll_mhz;
    if (shp_ref_clock::REF_MHZ > fastest) fastest = shp_ref_clock::REF_MHZ;
    ck_set_min_pulse(fastest);
  endtask

  // LEAVING A STOPPED SOURCE
  static task ck_leave_stopped(bit level, bit resume_early);
    string what;
    what = $sformatf("NOC leaves PLL2 stopped %s%s", level ? "high" : "low",
                     resume_early ? ", resumed before the kill" : "");
    ck_switch(C_NOC, SRC_PLL2, 1, "NOC to PLL2/1");
    ck_pll_stop(2, level);
    #(100ns);
    check(gen_clk[C_NOC] === level, $sformatf("%s: NOC does not follow the stopped PLL", what));
    ck_clk_cfg(C_NOC, SRC_REF, 1);
    if (resume_early) begin
      #(450ns);
      ck_pll_resume(2);
    end
    ck_wait_slice(C_NOC, SRC_REF, 1, what);
    ck_check_mhz(C_NOC, ck_expect(C_NOC, SRC_REF, 1), what);
    ck_pll_resume(2);
    #(200ns);
  endtask

  // DVFS
  // Every COMPUTE slice onto the pair
  static task ck_compute_on_pair(int div);
    for (int c = C_CL0_CORE; c < C_NOC; c++) ck_clk_cfg(c, SRC_PLL0, div);
    for (int c = C_CL0_CORE; c < C_NOC; c++) ck_wait_slice(c, ck_env.compute_pll_sel ? SRC_PLL1 :
                                                           SRC_PLL0, div, "COMPUTE to the pair");
  endtask

  static task ck_check_compute(int div, string what);
    real mhz[NUM_CLOCKS];
    real expected;
    ck_measure_all(CK_WINDOW, mhz);
    for (int c = C_CL0_CORE; c < C_NOC; c++) begin
      expected = ck_expect(c, SRC_PLL0, div);
      check(shp_ref_clock::close(mhz[c], expected, CK_TOLERANCE),
            $sformatf("%s: clock %0d at %0.3f MHz, expected %0.3f MHz", what, c, mhz[c], expected));
    end
  endtask

  // Arm the move detector and the gap figure on every COMPUTE slice
  static task ck_arm_compute_move(real new_mhz);
    for (int c = C_CL0_CORE; c < C_NOC; c++) begin
      ck_move_period[c] = 1000.0 / new_mhz * 1ns;
      ck_move_time[c]   = 0;
      ck_move_arm[c]    = 1'b1;
      ck_max_gap[c]     = 0;
      ck_gap_en[c]      = 1'b1;
    end
  endtask

  // NOC relock with NOC on PLL2/3: parked on REF, relocked, moved back
  static task ck_noc_relock(int opp, string what);
    ck_stat_t stat;
    real      parked_mhz;
    realtime  deadline;
    bit       saw_parked;
    ck_irq_only(IRQ_DVFS_DONE);
    ck_opp_request(RAIL_NOC, opp);
    saw_parked = 1'b0;
    deadline   = $realtime + 20us;
    while (irq !== 1'b1 && $realtime < deadline) begin
      ck_clk_stat(C_NOC, stat);
      if (stat.parked) begin
        if (!saw_parked) begin
          ck_measure(C_NOC, 200ns, parked_mhz);
          if (stat.src == SRC_REF && !stat.busy) begin
            check(shp_ref_clock::close(parked_mhz, ck_expect(C_NOC, SRC_REF, 3), 0.02),
                  $sformatf("%s: parked NOC at %0.3f MHz", what, parked_mhz));
          end
        end
        saw_parked = 1'b1;
      end
    end
    check(irq === 1'b1, $sformatf("%s: no DVFS_DONE", what));
    check(saw_parked, $sformatf("%s: NOC never parked", what));
    ck_set_rail_pll(RAIL_NOC, opp);
    ck_wait_slice(C_NOC, SRC_PLL2, 3, what);
    ck_check_mhz(C_NOC, ck_expect(C_NOC, SRC_PLL2, 3), what);
  endtask

  // THERMAL
  static function logic [31:0] ck_trip_word(int warn, int crit, int hyst);
    return {8'(hyst), 12'(crit), 12'(warn)};
  endfunction

  static task ck_therm_setup(int filter_shift = 0);
    ck_therm = new();
    ck_therm.filter_shift = filter_shift;
    tb_steps::reg_write(REG_THERM_CFG, 32'(filter_shift));
  endtask

  static task ck_trip(int s, int warn, int crit, int hyst);
    ck_therm.trip[s].warn = TEMP_W'(warn);
    ck_therm.trip[s].crit = TEMP_W'(crit);
    ck_therm.trip[s].hyst = HYST_W'(hyst);
    tb_steps::reg_write(REG_THERM_TRIP0 + APB_ADDR_W'(4 * s), ck_trip_word(warn, crit, hyst));
  endtask

  // Present a code and wait until the sensor has delivered it twice
  static task ck_sample(int s, int code);
    realtime first;
    ck_set_sensor(s, code);
    first = ck_sensor_sample_time(s);
    while (ck_sensor_sample_time(s) == first) @(posedge sys_clk);
    first = ck_sensor_sample_time(s);
    while (ck_sensor_sample_time(s) == first) @(posedge sys_clk);
    ck_therm.sample(s, TEMP_W'(code));
    ck_therm.sample(s, TEMP_W'(code));
    tb_steps::wait_sys(8);
  endtask

  static task ck_check_therm(string what);
    logic [31:0] word;
    tb_steps::reg_read(REG_THERM_STAT, word);
    for (int s = 0; s < NUM_SENSORS; s++) begin
      check(word[s] == ck_therm.warn[s] && word[8 + s] == ck_therm.crit[s] &&
            word[16 + s] == (ck_therm.range_fault[s] || ck_therm.stale[s]),
            $sformatf("%s: sensor %0d warn %0d crit %0d fault %0d, model %0d %0d %0d", what, s,
                      word[s], word[8 + s], word[16 + s], ck_therm.warn[s], ck_therm.crit[s],
                      ck_therm.range_fault[s] || ck_therm.stale[s]));
    end
  endtask

  static task ck_check_compute_opp(string what);
    ck_opp_stat_t stat;
    opp_idx_t     expected;
    expected = shp_ref_clock::effective_opp(opp_idx_t'(ck_compute_req), ck_therm.cap(RAIL_COMPUTE));
    ck_wait_rail(RAIL_COMPUTE, what, stat);
    check(stat.target == expected && stat.cur == expected,
          $sformatf("%s: COMPUTE target %0d cur %0d, model %0d", what, stat.target, stat.cur,
                    expected));
    ck_set_rail_pll(RAIL_COMPUTE, int'(expected));
    ck_env.compute_pll_sel = stat.active_pll;
  endtask

  static task ck_therm_boot(int opp);
    ck_boot();
    ck_write_ladder(RAIL_COMPUTE);
    ck_pulse_limit_for(ck_rail_mhz(RAIL_COMPUTE, 7));
    ck_therm_setup();
    ck_compute_on_pair(1);
    ck_compute_req = opp;
    if (opp != 0) ck_move_rail(RAIL_COMPUTE, opp, "COMPUTE to the starting OPP");
    ck_set_rail_pll(RAIL_COMPUTE, opp);
    begin
      ck_opp_stat_t stat;
      ck_opp_stat(RAIL_COMPUTE, stat);
      ck_env.compute_pll_sel = stat.active_pll;
    end
  endtask

  // Crit on sensor 0 with the clusters stalled in their quiesce so that the throttle can be seen
  static task ck_crit_throttle(int opp, int div, string name);
    realtime sample_time;
    realtime sys_period;
    realtime worst;
    real     throttled;
    ck_therm_boot(opp);
    if (div != 1) ck_compute_on_pair(div);
    for (int d = 0; d < NUM_CLUSTERS; d++) begin
      qdev_mode[D_CL0 + d]         = QDEV_STALL;
      qdev_allow_forced[D_CL0 + d] = 1'b1;
    end
    ck_trip(0, 'hA00, 'hB00, 'h20);
    for (int c = C_CL0_CORE; c < C_NOC; c++) begin
      ck_nominal_period[c] = 1000.0 / ck_expect(c, SRC_PLL0, div) * 1ns;
      ck_swallow_time[c]   = 0;
      ck_swallow_arm[c]    = 1'b1;
    end
    // The sampling edge is the first one that takes the crit code
    sample_time = ck_sensor_sample_time(0);
    ck_set_sensor(0, 'hB40);
    while (ck_sensor_sample_time(0) == sample_time || g_tsens[0].u_tsens.last_valid_code != 'hB40) begin
      @(posedge sys_clk);
    end
    sample_time = ck_sensor_sample_time(0);
    sys_period  = 1000.0 / shp_ref_clock::src_mhz(SRC_RO, ck_env) * 1ns;
    #(2us);
    worst = 0;
    for (int c = C_CL0_CORE; c < C_NOC; c++) begin
      check(!ck_swallow_arm[c], $sformatf("%s: clock %0d never swallowed a pulse", name, c));
      if (!ck_swallow_arm[c] && ck_swallow_time[c] - sample_time > worst) begin
        worst = ck_swallow_time[c] - sample_time;
      end
      ck_swallow_arm[c] = 1'b0;
    end
    figure($sformatf("%s_cycles", name), longint'(worst / sys_period + 0.999), 16);

    // The crit sensor also caps the rail, so the throttle is measured at the capped OPP
    ck_therm.sample(0, 12'hB40);
    check(ck_therm.throttle() && ck_therm.hot_shutdown, "model does not throttle at crit");
    ck_check_compute_opp($sformatf("%s: rail under the crit cap", name));
    ck_measure(C_CL0_CORE, CK_WINDOW, throttled);
    check(shp_ref_clock::close(throttled, ck_expect(C_CL0_CORE, SRC_PLL0, div) / 2.0, 0.02),
          $sformatf("%s: throttled CL0_CORE at %0.3f MHz, expected half of %0.3f", name, throttled,
                    ck_expect(C_CL0_CORE, SRC_PLL0, div)));
  endtask
endclass

// CLOCK STEPS BY THEIR MODULE NAMES
// The mode, robustness and random tests call these
task automatic ck_pll_stop(int p, bit level);
  clock_steps::ck_pll_stop(p, level);
endtask

task automatic ck_pll_resume(int p);
  clock_steps::ck_pll_resume(p);
endtask

task automatic ck_set_sensor(int s, int code);
  clock_steps::ck_set_sensor(s, code);
endtask

task automatic ck_measure(int c, realtime window, output real mhz);
  clock_steps::ck_measure(c, window, mhz);
endtask

task automatic ck_measure_all(realtime window, output real mhz[NUM_CLOCKS]);
  clock_steps::ck_measure_all(window, mhz);
endtask

task automatic ck_check_mhz(int c, real expected, string what, realtime window = CK_WINDOW);
  clock_steps::ck_check_mhz(c, expected, what, window);
endtask

task automatic ck_check_stopped(int c, realtime window, string what);
  clock_steps::ck_check_stopped(c, window, what);
endtask

function automatic real ck_expect(int c, clk_src_e src, int div);
  return clock_steps::ck_expect(c, src, div);
endfunction

task automatic ck_switch(int c, clk_src_e src, int div, string what);
  clock_steps::ck_switch(c, src, div, what);
endtask

function automatic logic [31:0] ck_limits(real mhz, int window);
  return clock_steps::ck_limits(mhz, window);
endfunction

task automatic ck_write_ladder(int rail, int window = 0);
  clock_steps::ck_write_ladder(rail, window);
endtask

task automatic ck_opp_stat(int rail, output ck_opp_stat_t stat);
  clock_steps::ck_opp_stat(rail, stat);
endtask

task automatic ck_opp_request(int rail, int opp);
  clock_steps::ck_opp_request(rail, opp);
endtask

task automatic ck_wait_rail(int rail, string what, output ck_opp_stat_t stat, input int unsigned limit_ns = 60000);
  clock_steps::ck_wait_rail(rail, what, stat, limit_ns);
endtask

task automatic ck_move_rail(int rail, int opp, string what);
  clock_steps::ck_move_rail(rail, opp, what);
endtask

function automatic real ck_rail_mhz(int rail, int opp);
  return clock_steps::ck_rail_mhz(rail, opp);
endfunction

task automatic ck_set_rail_pll(int rail, int opp);
  clock_steps::ck_set_rail_pll(rail, opp);
endtask

task automatic ck_irq_only(int cause);
  clock_steps::ck_irq_only(cause);
endtask

task automatic ck_wait_irq(realtime limit, string what);
  clock_steps::ck_wait_irq(limit, what);
endtask

function automatic logic [APB_ADDR_W-1:0] ck_meter_addr(int meter, int field);
  return clock_steps::ck_meter_addr(meter, field);
endfunction

task automatic ck_meter_setup(int meter, int window, logic [31:0] limits);
  clock_steps::ck_meter_setup(meter, window, limits);
endtask

task automatic ck_boot(int boot_div = 4, logic [RO_TRIM_W-1:0] trim = 8'h00, bit wait_rails = 1'b1);
  clock_steps::ck_boot(boot_div, trim, wait_rails);
endtask

task automatic ck_pulse_limit_for(real pll_mhz);
  clock_steps::ck_pulse_limit_for(pll_mhz);
endtask

task automatic ck_compute_on_pair(int div);
  clock_steps::ck_compute_on_pair(div);
endtask

task automatic ck_check_compute(int div, string what);
  clock_steps::ck_check_compute(div, what);
endtask

task automatic ck_therm_setup(int filter_shift = 0);
  clock_steps::ck_therm_setup(filter_shift);
endtask

task automatic ck_trip(int s, int warn, int crit, int hyst);
  clock_steps::ck_trip(s, warn, crit, hyst);
endtask

// BOOT CLOCK
task automatic test_clock_boot_ro32();
  real         ro32_mhz;
  real         boot_mhz;
  real         seen;
  real         mhz[NUM_CLOCKS];
  int unsigned early_rises[NUM_CLOCKS];
  int unsigned por_rises[NUM_CLOCKS];
  ck_stat_t    stat;
  realtime     deadline;
  logic [7:0]  trim;

  trim = shp_ref_clock::ro_trim_for(ck_untrimmed_ps, 1000.0);
  otp_program(trim, 7'd4, '0);
  otp_delay_cycles = 20;
  ck_env         = shp_ref_clock::boot_env(ck_untrimmed_ps);
  ro32_mhz       = shp_ref_clock::src_mhz(SRC_RO, ck_env);
  ck_env.ro_trim = trim;
  ck_env.ro_div  = 7'd4;
  boot_mhz       = shp_ref_clock::src_mhz(SRC_RO, ck_env);
  clock_steps::ck_set_min_pulse(boot_mhz);
  info($sformatf("untrimmed RO/32 %0.3f MHz, trimmed RO/4 %0.3f MHz (trim 'h%02h)", ro32_mhz,
                 boot_mhz, trim));

  // POR: SYS and OBS at RO/32 until the OTP trim is applied
  fork
    tb_steps::power_on_reset();
  join_none
  @(posedge por_n);
  // Pulses from a random start before POR are not the design's
  for (int c = 0; c < NUM_CLOCKS; c++) por_rises[c] = ck_rises[c];
  #(200ns);
  ck_arm[C_SYS] = 1'b1;
  ck_arm[C_OBS] = 1'b1;
  deadline      = $realtime + 5us;
  while (ro_trim === RO_TRIM_DEFAULT && $realtime < deadline) @(ro_trim or posedge ref_clk);
  check(ro_trim === trim, $sformatf("OTP trim 'h%02h never reached the RO", trim));
  for (int c = 0; c < NUM_CLOCKS; c++) early_rises[c] = ck_rises[c] - por_rises[c];
  seen = clock_steps::ck_result_mhz(C_SYS);
  check(shp_ref_clock::close(seen, ro32_mhz, CK_TOLERANCE),
        $sformatf("SYS at boot runs at %0.3f MHz, expected RO/32 %0.3f MHz", seen, ro32_mhz));
  seen = clock_steps::ck_result_mhz(C_OBS);
  check(shp_ref_clock::close(seen, ro32_mhz, CK_TOLERANCE),
        $sformatf("OBS at boot runs at %0.3f MHz, expected RO/32 %0.3f MHz", seen, ro32_mhz));
  ck_arm[C_SYS] = 1'b0;
  ck_arm[C_OBS] = 1'b0;

  // Domain clocks stay gated until their domain powers up
  for (int c = 1; c < C_OBS; c++) begin
    check(early_rises[c] == 0, $sformatf("clock %0d ran %0d pulses before its domain powered up",
                                         c, early_rises[c]));
  end
  deadline = $realtime + 20us;
  // Every reset output is gated by the core reset, so the first one released shows it at the pins
  while ((rst_n === '0 || $isunknown(rst_n)) && $realtime < deadline) @(posedge ref_clk);
  check(rst_n !== '0 && !$isunknown(rst_n), "core reset never released");
  clock_steps::ck_clk_stat(C_CL0_CORE, stat);
  if (sw_trickle_en[D_CL0] === 1'b0) begin
    check(stat.gated, "CLK_STAT[CL0_CORE] not gated before CL0 powered up");
  end
  clock_steps::ck_clk_stat(C_SYS, stat);
  check(!stat.gated && stat.src == SRC_RO && stat.div == 1, "CLK_STAT[SYS] not RO/1 running");

  // After boot every generated clock runs the trimmed RO over the OTP divider
  tb_steps::wait_mgmt_released();
  deadline = $realtime + 40us;
  while (iso_en !== '0 && $realtime < deadline) @(posedge sys_clk);
  check(iso_en === '0, "boot: not every domain left isolation");
  clock_steps::ck_measure_all(CK_WINDOW, mhz);
  for (int c = 0; c < NUM_CLOCKS; c++) begin
    check(shp_ref_clock::close(mhz[c], boot_mhz, CK_TOLERANCE),
          $sformatf("after boot clock %0d runs at %0.3f MHz, expected %0.3f MHz", c, mhz[c],
                    boot_mhz));
  end
  for (int c = 1; c < C_OBS; c++) begin
    clock_steps::ck_clk_stat(c, stat);
    check(!stat.gated && stat.src == SRC_RO && stat.div == 1 && !stat.busy,
          $sformatf("after boot CLK_STAT[%0d] src %s div %0d gated %0d busy %0d", c,
                    stat.src.name(), stat.div, stat.gated, stat.busy));
  end
endtask

// SOURCE AND DIVIDER CHANGES
task automatic test_clock_noc_pll2_div3();
  logic [31:0] word;
  clock_steps::ck_boot();
  clock_steps::ck_pulse_limit_for(ck_env.pll[2]);
  clock_steps::ck_check_mhz(C_NOC, clock_steps::ck_expect(C_NOC, SRC_RO, 1), "NOC at boot");

  clock_steps::ck_switch(C_NOC, SRC_PLL2, 3, "NOC to PLL2/3");
  tb_steps::reg_read_check(REG_CLK_CFG0 + 4 * C_NOC, clock_steps::ck_cfg_word(SRC_PLL2, 3), 32'h0000_7F07);
  clock_steps::ck_check_mhz(C_NOC, clock_steps::ck_expect(C_NOC, SRC_PLL2, 3), "NOC on PLL2/3");
  clock_steps::ck_check_mhz(C_NOC_CFG, clock_steps::ck_expect(C_NOC_CFG, SRC_RO, 1), "NOC_CFG untouched");

  clock_steps::ck_switch(C_NOC, SRC_RO, 1, "NOC back to RO/1");
  clock_steps::ck_check_mhz(C_NOC, clock_steps::ck_expect(C_NOC, SRC_RO, 1), "NOC back on the boot source");
  check(qdev_traffic[D_NOC] > 0, "NOC device made no traffic");
endtask

task automatic test_clock_div_sequence();
  int          divs[5] = '{1, 3, 64, 2, 1};
  int unsigned traffic;
  clock_steps::ck_boot();
  clock_steps::ck_pulse_limit_for(ck_env.pll[2]);
  clock_steps::ck_switch(C_NOC, SRC_PLL2, 1, "NOC to PLL2/1");
  clock_steps::ck_switch(C_L2, SRC_PLL2, 1, "L2 to PLL2/1");
  traffic = qdev_traffic[D_L2];
  foreach (divs[i]) begin
    clock_steps::ck_switch(C_NOC, SRC_PLL2, divs[i], $sformatf("NOC divider %0d", divs[i]));
    clock_steps::ck_switch(C_L2, SRC_PLL2, divs[i], $sformatf("L2 divider %0d", divs[i]));
    clock_steps::ck_check_mhz(C_NOC, clock_steps::ck_expect(C_NOC, SRC_PLL2, divs[i]), $sformatf("NOC /%0d", divs[i]),
                 divs[i] > 8 ? 4us : CK_WINDOW);
    clock_steps::ck_check_mhz(C_L2, clock_steps::ck_expect(C_L2, SRC_PLL2, divs[i]), $sformatf("L2 /%0d", divs[i]),
                 divs[i] > 8 ? 4us : CK_WINDOW);
  end
  check(qdev_traffic[D_L2] > traffic, "no L2 traffic during the divider sequence");
endtask

task automatic test_clock_cross_rail_refused();
  real prior;
  clock_steps::ck_boot();
  clock_steps::ck_pulse_limit_for(ck_env.pll[2]);
  clock_steps::ck_switch(C_NOC, SRC_PLL2, 2, "NOC to PLL2/2");

  // A source of another rail, a divider of 0 and one of 65 are refused and nothing moves
  tb_steps::reg_write_err(REG_CLK_CFG0 + 4 * C_NOC, clock_steps::ck_cfg_word(SRC_PLL3, 2));
  tb_steps::reg_write_err(REG_CLK_CFG0 + 4 * C_NOC, clock_steps::ck_cfg_word(SRC_PLL0, 2));
  tb_steps::reg_write_err(REG_CLK_CFG0 + 4 * C_HOST, clock_steps::ck_cfg_word(SRC_PLL2, 1));
  tb_steps::reg_write_err(REG_CLK_CFG0 + 4 * C_DMA, clock_steps::ck_cfg_word(SRC_PLL1, 1));
  tb_steps::reg_write_err(REG_CLK_CFG0 + 4 * C_CL0_CORE, clock_steps::ck_cfg_word(SRC_PLL2, 1));
  tb_steps::reg_write_err(REG_CLK_CFG0 + 4 * C_SYS, clock_steps::ck_cfg_word(SRC_PLL0, 1));
  tb_steps::reg_write_err(REG_CLK_CFG0 + 4 * C_NOC, clock_steps::ck_cfg_word(SRC_REF, 0));
  tb_steps::reg_write_err(REG_CLK_CFG0 + 4 * C_NOC, clock_steps::ck_cfg_word(SRC_REF, 65));
  tb_steps::reg_write_err(REG_CLK_CFG0 + 4 * C_NOC, clock_steps::ck_cfg_word(clk_src_e'(3'd6), 1));

  tb_steps::reg_read_check(REG_CLK_CFG0 + 4 * C_NOC, clock_steps::ck_cfg_word(SRC_PLL2, 2), 32'h0000_7F07);
  tb_steps::reg_read_check(REG_CLK_CFG0 + 4 * C_HOST, clock_steps::ck_cfg_word(SRC_RO, 1), 32'h0000_7F07);
  tb_steps::reg_read_check(REG_CLK_CFG0 + 4 * C_DMA, clock_steps::ck_cfg_word(SRC_RO, 1), 32'h0000_7F07);
  clock_steps::ck_wait_slice(C_NOC, SRC_PLL2, 2, "NOC after refused writes");
  clock_steps::ck_wait_slice(C_HOST, SRC_RO, 1, "HOST after refused write");
  clock_steps::ck_check_mhz(C_NOC, clock_steps::ck_expect(C_NOC, SRC_PLL2, 2), "NOC after refused writes");
  clock_steps::ck_check_mhz(C_HOST, clock_steps::ck_expect(C_HOST, SRC_RO, 1), "HOST after refused write");
  clock_steps::ck_check_mhz(C_CL0_CORE, clock_steps::ck_expect(C_CL0_CORE, SRC_RO, 1), "CL0_CORE after refused write");

  // The legal selects of each rail are taken
  clock_steps::ck_switch(C_HOST, SRC_REF, 2, "HOST to REF/2");
  clock_steps::ck_clk_cfg(C_CL0_CORE, SRC_PLL1, 1);
  clock_steps::ck_wait_slice(C_CL0_CORE, shp_ref_clock::resolve_src(C_CL0_CORE, SRC_PLL1, ck_env), 1,
                "CL0_CORE to the compute pair");
  clock_steps::ck_check_mhz(C_CL0_CORE, clock_steps::ck_expect(C_CL0_CORE, SRC_PLL1, 1), "CL0_CORE on the active PLL");
endtask

task automatic test_clock_write_during_switch();
  ck_stat_t stat;
  clock_steps::ck_boot();
  clock_steps::ck_pulse_limit_for(ck_env.pll[2]);

  // The second write lands while the first switch is still in flight
  clock_steps::ck_clk_cfg(C_NOC, SRC_PLL2, 3);
  clock_steps::ck_clk_stat(C_NOC, stat);
  check(stat.busy || (stat.src == SRC_PLL2 && stat.div == 3), "NOC switch not seen in flight");
  clock_steps::ck_clk_cfg(C_NOC, SRC_REF, 2);
  clock_steps::ck_wait_slice(C_NOC, SRC_REF, 2, "NOC after two writes");
  clock_steps::ck_check_mhz(C_NOC, clock_steps::ck_expect(C_NOC, SRC_REF, 2), "NOC takes the newest write");

  // Three writes back to back on another slice
  clock_steps::ck_clk_cfg(C_MEMCTL, SRC_PLL2, 1);
  clock_steps::ck_clk_cfg(C_MEMCTL, SRC_REF, 5);
  clock_steps::ck_clk_cfg(C_MEMCTL, SRC_PLL2, 4);
  clock_steps::ck_wait_slice(C_MEMCTL, SRC_PLL2, 4, "MEMCTL after three writes");
  clock_steps::ck_check_mhz(C_MEMCTL, clock_steps::ck_expect(C_MEMCTL, SRC_PLL2, 4), "MEMCTL takes the newest write");
  tb_steps::reg_read_check(REG_CLK_CFG0 + 4 * C_MEMCTL, clock_steps::ck_cfg_word(SRC_PLL2, 4), 32'h0000_7F07);
endtask

// CLOCK STOP IN A POWER CYCLE
task automatic test_clock_stop_power_cycle();
  ck_stat_t    stat;
  realtime     deadline;
  realtime     iso_on_time;
  realtime     last_before;
  int unsigned rises;
  clock_steps::ck_boot();
  clock_steps::ck_pulse_limit_for(ck_env.pll[2]);
  clock_steps::ck_switch(C_DMA, SRC_PLL2, 2, "DMA to PLL2/2");
  clock_steps::ck_check_mhz(C_DMA, clock_steps::ck_expect(C_DMA, SRC_PLL2, 2), "DMA before the power cycle");

  // Power down: the clock stops before isolation and stays stopped while the domain is off
  tb_steps::reg_write(REG_PD_REQ_SET, 32'(1) << D_DMA);
  deadline = $realtime + 20us;
  while (iso_en[D_DMA] !== 1'b1 && $realtime < deadline) @(posedge sys_clk);
  iso_on_time = $realtime;
  last_before = ck_last_rise[C_DMA];
  check(iso_en[D_DMA] === 1'b1, "DMA never isolated");
  while (sw_main_en[D_DMA] !== 1'b0 && $realtime < deadline) @(posedge sys_clk);
  clock_steps::ck_clk_stat(C_DMA, stat);
  check(stat.gated, "CLK_STAT[DMA] not gated while DMA is off");
  clock_steps::ck_check_stopped_range(C_DMA, C_DMA_CFG, 2us, "DMA while off");
  check(last_before < iso_on_time, "DMA clock ran after isolation was enabled");

  // Power up: the clock runs again at its setting
  rises = ck_rises[C_DMA];
  tb_steps::reg_write(REG_PD_REQ_CLR, 32'(1) << D_DMA);
  deadline = $realtime + 20us;
  while ((iso_en[D_DMA] !== 1'b0 || rst_n[R_DMA] !== 1'b1) && $realtime < deadline) begin
    @(posedge sys_clk);
  end
  check(rst_n[R_DMA] === 1'b1, "DMA reset not released after power-up");
  check(ck_rises[C_DMA] > rises, "DMA clock did not restart before its reset release");
  clock_steps::ck_wait_slice(C_DMA, SRC_PLL2, 2, "DMA after the power cycle");
  clock_steps::ck_clk_stat(C_DMA, stat);
  check(!stat.gated, "CLK_STAT[DMA] still gated after power-up");
  clock_steps::ck_check_mhz(C_DMA, clock_steps::ck_expect(C_DMA, SRC_PLL2, 2), "DMA after the power cycle");
  clock_steps::ck_check_mhz(C_DMA_CFG, clock_steps::ck_expect(C_DMA_CFG, SRC_RO, 1), "DMA_CFG after the power cycle");
endtask

task automatic test_clock_mux_stopped_source();
  clock_steps::ck_boot();
  clock_steps::ck_pulse_limit_for(ck_env.pll[2]);
  clock_steps::ck_leave_stopped(1'b0, 1'b0);
  clock_steps::ck_leave_stopped(1'b1, 1'b0);
  clock_steps::ck_switch(C_NOC, SRC_PLL2, 1, "NOC back on the live PLL2");
  clock_steps::ck_check_mhz(C_NOC, clock_steps::ck_expect(C_NOC, SRC_PLL2, 1), "NOC back on PLL2");
endtask

// A PLL that stops and resumes while a slice leaves it, then one flagged lost that resumes
task automatic test_review_10_pll_pause_no_narrow_pulse();
  ck_stat_t stat;
  clock_steps::ck_boot();
  clock_steps::ck_pulse_limit_for(ck_env.pll[2]);
  clock_steps::ck_leave_stopped(1'b1, 1'b1);
  clock_steps::ck_leave_stopped(1'b0, 1'b1);

  // Meter on PLL2 with a 1 us window. PLL2 stops high, is flagged lost and resumes while NOC
  // is leaving it, before the kill timeout.
  clock_steps::ck_noc_meter_ready();
  clock_steps::ck_irq_only(IRQ_CLK_FAIL);
  clock_steps::ck_meter_setup(3, 100, 32'hFFFF_0000);
  tb_steps::reg_write(REG_CLKMON_EN, 32'(1) << 3);
  clock_steps::ck_switch(C_NOC, SRC_PLL2, 1, "NOC to PLL2 under its meter");
  #(3us);
  tb_steps::reg_read_check(REG_CLK_FAIL, 32'h0, 32'h1FFF);
  clock_steps::ck_pll_stop(2, 1'b1);
  clock_steps::ck_wait_irq(5us, "PLL2 pause");
  #(200ns);
  clock_steps::ck_pll_resume(2);
  tb_steps::reg_read_check(REG_CLK_FAIL, 32'(1) << 3, 32'h1FFF);
  clock_steps::ck_clk_stat(C_NOC, stat);
  check(stat.failover, "NOC not failed over after the PLL2 pause");
  ck_env.src_failed[SRC_PLL2] = 1'b1;
  clock_steps::ck_wait_slice(C_NOC, SRC_RO, int'(ck_env.failover_div), "NOC failed over");
  clock_steps::ck_check_mhz(C_NOC, clock_steps::ck_expect(C_NOC, SRC_PLL2, 1), "NOC on the failover source");

  // Clearing the failure returns NOC to PLL2
  tb_steps::reg_write(REG_CLK_FAIL, 32'(1) << 3);
  ck_env.src_failed[SRC_PLL2] = 1'b0;
  clock_steps::ck_wait_slice(C_NOC, SRC_PLL2, 1, "NOC after the clear");
  clock_steps::ck_check_mhz(C_NOC, clock_steps::ck_expect(C_NOC, SRC_PLL2, 1), "NOC back on PLL2");
endtask

// SOURCE LOSS
task automatic test_clock_pll_loss_failover();
  ck_stat_t stat;
  clock_steps::ck_boot();
  clock_steps::ck_pulse_limit_for(ck_env.pll[2]);
  clock_steps::ck_switch(C_NOC, SRC_PLL2, 1, "NOC to PLL2/1");
  clock_steps::ck_switch(C_L2, SRC_PLL2, 2, "L2 to PLL2/2");
  clock_steps::ck_switch(C_MEMCTL, SRC_REF, 1, "MEMCTL to REF");
  clock_steps::ck_noc_meter_ready();
  clock_steps::ck_irq_only(IRQ_CLK_FAIL);
  clock_steps::ck_meter_setup(3, 100, 32'hFFFF_0000);
  tb_steps::reg_write(REG_CLKMON_EN, 32'(1) << 3);
  #(3us);
  check(irq === 1'b0, "CLK_FAIL raised while PLL2 runs");

  clock_steps::ck_pll_lose_lock(2);
  clock_steps::ck_wait_irq(5us, "PLL2 lost");
  tb_steps::reg_read_check(REG_IRQ_STATUS, 32'(1) << IRQ_CLK_FAIL, 32'(1) << IRQ_CLK_FAIL);
  tb_steps::reg_read_check(REG_CLK_FAIL, 32'(1) << 3, 32'h1FFF);
  ck_env.src_failed[SRC_PLL2] = 1'b1;
  clock_steps::ck_wait_slice(C_NOC, SRC_RO, int'(ck_env.failover_div), "NOC failed over");
  clock_steps::ck_wait_slice(C_L2, SRC_RO, int'(ck_env.failover_div), "L2 failed over");
  clock_steps::ck_clk_stat(C_L2, stat);
  check(stat.failover, "CLK_STAT[L2] failover flag clear");
  clock_steps::ck_check_mhz(C_NOC, clock_steps::ck_expect(C_NOC, SRC_PLL2, 1), "NOC on the RO after the loss");
  clock_steps::ck_check_mhz(C_L2, clock_steps::ck_expect(C_L2, SRC_PLL2, 2), "L2 on the RO after the loss");
  clock_steps::ck_check_mhz(C_MEMCTL, clock_steps::ck_expect(C_MEMCTL, SRC_REF, 1), "MEMCTL untouched on REF");
endtask

task automatic test_clock_ro_loss_failover();
  ck_stat_t stat;
  clock_steps::ck_boot();
  clock_steps::ck_pulse_limit_for(ck_env.pll[2]);

  // SYS leaves the RO first, because nothing can fail SYS over once its own source stops
  clock_steps::ck_switch(C_SYS, SRC_REF, 1, "SYS to REF");
  clock_steps::ck_irq_only(IRQ_CLK_FAIL);
  clock_steps::ck_meter_setup(0, 100, 32'hFFFF_0000);
  tb_steps::reg_write(REG_CLKMON_EN, 32'h1);
  #(3us);
  check(irq === 1'b0, "CLK_FAIL raised while the RO runs");

  u_ro.stop(1'b0);
  clock_steps::ck_wait_irq(5us, "RO lost");
  tb_steps::reg_read_check(REG_CLK_FAIL, 32'h1, 32'h1FFF);
  ck_env.src_failed[SRC_RO] = 1'b1;
  clock_steps::ck_wait_slice(C_OBS, SRC_REF, int'(ck_env.failover_div), "OBS failed over to REF");
  clock_steps::ck_wait_slice(C_PERIPH, SRC_REF, int'(ck_env.failover_div), "PERIPH failed over to REF");
  clock_steps::ck_clk_stat(C_OBS, stat);
  check(stat.failover, "CLK_STAT[OBS] failover flag clear");
  clock_steps::ck_check_mhz(C_OBS, clock_steps::ck_expect(C_OBS, SRC_RO, 1), "OBS on REF after the RO loss");
  clock_steps::ck_check_mhz(C_NOC, clock_steps::ck_expect(C_NOC, SRC_RO, 1), "NOC on REF after the RO loss");
  clock_steps::ck_check_mhz(C_SYS, clock_steps::ck_expect(C_SYS, SRC_REF, 1), "SYS stays on REF");
  u_ro.resume();
endtask

// REF stops while DMA runs on it and SYS on the RO
task automatic test_clock_ref_loss_dma();
  ck_stat_t    stat;
  logic [31:0] word;
  realtime     deadline;
  clock_steps::ck_boot();
  clock_steps::ck_pulse_limit_for(ck_env.pll[2]);
  clock_steps::ck_switch(C_DMA, SRC_REF, 1, "DMA to REF");
  clock_steps::ck_irq_only(IRQ_CLK_FAIL);

  // The reference stops after a falling edge, so its last high phase is whole. Forced low at any
  // other time it would end a high phase early in the source itself, which DMA passes at divide 1.
  @(negedge ref_clk);
  force ref_clk = 1'b0;
  ck_env.src_failed[SRC_REF] = 1'b1;
  clock_steps::ck_wait_irq(20us, "REF lost");
  tb_steps::reg_read(REG_CLK_FAIL, word);
  check(word[13], $sformatf("CLK_FAIL 'h%08h has no REF-loss bit 13", word));
  clock_steps::ck_wait_slice(C_DMA, SRC_RO, int'(ck_env.failover_div), "DMA failed over to the RO");
  clock_steps::ck_clk_stat(C_DMA, stat);
  check(stat.failover, "CLK_STAT[DMA] failover flag clear");
  clock_steps::ck_check_mhz(C_DMA, clock_steps::ck_expect(C_DMA, SRC_REF, 1), "DMA on the RO after the REF loss");

  // A new setting away from REF completes while REF is still dead
  clock_steps::ck_clk_cfg(C_DMA, SRC_RO, 2);
  tb_steps::reg_write(REG_CLK_FAIL, 32'(1) << 13);
  clock_steps::ck_wait_slice(C_DMA, SRC_RO, 2, "DMA moved away from REF");
  clock_steps::ck_clk_stat(C_DMA, stat);
  check(!stat.failover, "CLK_STAT[DMA] still failed over on its own RO setting");
  clock_steps::ck_check_mhz(C_DMA, clock_steps::ck_expect(C_DMA, SRC_RO, 2), "DMA on RO/2");
  clock_steps::ck_check_mhz(C_SYS, clock_steps::ck_expect(C_SYS, SRC_RO, 1), "SYS on the RO through the REF loss");
  release ref_clk;
endtask

task automatic test_dvfs_compute_raise();
  ck_opp_stat_t stat;
  realtime      write_done;
  realtime      done_time;
  realtime      sys_period;
  realtime      budget_time;
  realtime      slow_period;
  realtime      worst_gap;
  realtime      first_move;
  realtime      last_move;
  longint       cycles;
  int           spare;
  clock_steps::ck_boot();
  clock_steps::ck_write_ladder(RAIL_COMPUTE);
  clock_steps::ck_pulse_limit_for(clock_steps::ck_rail_mhz(RAIL_COMPUTE, 7));
  clock_steps::ck_compute_on_pair(1);
  clock_steps::ck_move_rail(RAIL_COMPUTE, 2, "COMPUTE to OPP 2");
  clock_steps::ck_set_rail_pll(RAIL_COMPUTE, 2);
  clock_steps::ck_opp_stat(RAIL_COMPUTE, stat);
  ck_env.compute_pll_sel = stat.active_pll;
  clock_steps::ck_check_compute(1, "COMPUTE at OPP 2");

  // Raise to 6: voltage, then lock, then the move
  spare = ck_env.compute_pll_sel ? 0 : 1;
  clock_steps::ck_irq_only(IRQ_DVFS_DONE);
  clock_steps::ck_arm_compute_move(clock_steps::ck_rail_mhz(RAIL_COMPUTE, 6));
  sys_period = 1000.0 / shp_ref_clock::src_mhz(SRC_RO, ck_env) * 1ns;
  clock_steps::ck_opp_request(RAIL_COMPUTE, 6);
  write_done = $realtime;
  clock_steps::ck_wait_irq(CK_SETTLE_NS * 1ns + CK_LOCK_NS * 1ns + 20us, "COMPUTE raise to 6");
  done_time = $realtime;
  clock_steps::ck_set_rail_pll(RAIL_COMPUTE, 6);
  ck_env.compute_pll_sel = !ck_env.compute_pll_sel;
  #(200ns);

  check(ck_vreg_ack_time[RAIL_COMPUTE] > write_done, "no regulator acknowledge in the raise");
  check(g_vreg[0].u_vreg.applied_code == ck_table[RAIL_COMPUTE][6].vcode,
        $sformatf("regulator at code %0d, expected %0d", g_vreg[0].u_vreg.applied_code,
                  ck_table[RAIL_COMPUTE][6].vcode));
  check(ck_pll_en_time[spare] > ck_vreg_ack_time[RAIL_COMPUTE],
        "spare PLL enabled before the regulator acknowledged");
  check(ck_pll_lock_time[spare] > ck_vreg_ack_time[RAIL_COMPUTE], "lock before the voltage");
  first_move = 1.0e12;
  last_move  = 0;
  worst_gap  = 0;
  for (int c = C_CL0_CORE; c < C_NOC; c++) begin
    check(!ck_move_arm[c] && ck_move_time[c] > ck_pll_lock_time[spare],
          $sformatf("clock %0d did not move after the new lock", c));
    if (ck_move_time[c] < first_move) first_move = ck_move_time[c];
    if (ck_move_time[c] > last_move) last_move = ck_move_time[c];
    if (ck_max_gap[c] > worst_gap) worst_gap = ck_max_gap[c];
    ck_gap_en[c] = 1'b0;
  end

  // Budget: settle + lock + 200 sys cycles; gap: 4 periods of the slower clock
  cycles      = longint'((done_time - write_done) / sys_period);
  budget_time = (CK_SETTLE_NS + CK_LOCK_NS) * 1ns;
  figure("compute_raise_cycles_beyond_settle_lock",
         longint'((done_time - write_done - budget_time) / sys_period), 200);
  slow_period = 1000.0 / clock_steps::ck_rail_mhz(RAIL_COMPUTE, 2) * 1ns;
  figure("compute_raise_clock_stop_ps", longint'((worst_gap - slow_period) * 1000.0 / 1ns),
         longint'(4.0 * slow_period * 1000.0 / 1ns));
  info($sformatf("raise took %0d sys cycles, moves from %0t to %0t", cycles, first_move,
                 last_move));
  clock_steps::ck_wait_rail(RAIL_COMPUTE, "after the raise", stat);
  check(stat.cur == 6 && stat.active_pll == ck_env.compute_pll_sel,
        $sformatf("OPP_STAT cur %0d active PLL %0d", stat.cur, stat.active_pll));
  clock_steps::ck_check_compute(1, "COMPUTE at OPP 6");

  // Back down: frequency first, then the voltage
  spare = ck_env.compute_pll_sel ? 0 : 1;
  clock_steps::ck_irq_only(IRQ_DVFS_DONE);
  clock_steps::ck_arm_compute_move(clock_steps::ck_rail_mhz(RAIL_COMPUTE, 2));
  write_done = $realtime;
  clock_steps::ck_opp_request(RAIL_COMPUTE, 2);
  clock_steps::ck_wait_irq(CK_SETTLE_NS * 1ns + CK_LOCK_NS * 1ns + 20us, "COMPUTE lower to 2");
  clock_steps::ck_set_rail_pll(RAIL_COMPUTE, 2);
  ck_env.compute_pll_sel = !ck_env.compute_pll_sel;
  #(200ns);
  last_move = 0;
  for (int c = C_CL0_CORE; c < C_NOC; c++) begin
    check(!ck_move_arm[c], $sformatf("clock %0d did not move down", c));
    if (ck_move_time[c] > last_move) last_move = ck_move_time[c];
    ck_gap_en[c] = 1'b0;
  end
  check(ck_pll_lock_time[spare] > write_done, "no new lock in the lower");
  for (int c = C_CL0_CORE; c < C_NOC; c++) begin
    check(ck_move_time[c] > ck_pll_lock_time[spare],
          $sformatf("clock %0d moved down before the new lock", c));
  end
  check(ck_vreg_req_time[RAIL_COMPUTE] > last_move,
        "regulator request before every cluster clock moved down");
  check(g_vreg[0].u_vreg.applied_code == ck_table[RAIL_COMPUTE][2].vcode,
        "regulator not at the OPP 2 code after the lower");
  clock_steps::ck_check_compute(1, "COMPUTE back at OPP 2");
endtask

task automatic test_dvfs_noc_relock_memctl();
  ck_opp_stat_t stat;
  logic [31:0]  word;
  clock_steps::ck_boot();
  clock_steps::ck_write_ladder(RAIL_NOC);
  clock_steps::ck_pulse_limit_for(clock_steps::ck_rail_mhz(RAIL_NOC, 7));
  clock_steps::ck_switch(C_NOC, SRC_PLL2, 3, "NOC to PLL2/3");
  clock_steps::ck_noc_relock(5, "NOC relock to OPP 5");
  clock_steps::ck_opp_stat(RAIL_NOC, stat);
  check(stat.cur == 5, $sformatf("NOC at OPP %0d, expected 5", stat.cur));

  // MEMCTL_PHY on PLL2 refuses the relock, nothing changes
  clock_steps::ck_switch(C_MEMCTL_PHY, SRC_PLL2, 2, "MEMCTL_PHY to PLL2/2");
  clock_steps::ck_irq_only(IRQ_DVFS_ERR);
  tb_steps::reg_write(REG_DVFS_ERR, 32'hFFF);
  clock_steps::ck_opp_request(RAIL_NOC, 7);
  clock_steps::ck_wait_irq(10us, "refused NOC relock");
  tb_steps::reg_read(REG_DVFS_ERR, word);
  check(word[7:4] == 4'b1000, $sformatf("refused relock shows DVFS_ERR 'h%03h, expected NOC REFUSED only",
                                        word));
  clock_steps::ck_opp_stat(RAIL_NOC, stat);
  check(stat.cur == 5, $sformatf("refused relock moved NOC to OPP %0d", stat.cur));
  clock_steps::ck_check_mhz(C_MEMCTL_PHY, clock_steps::ck_expect(C_MEMCTL_PHY, SRC_PLL2, 2), "MEMCTL_PHY kept its rate");
  clock_steps::ck_check_mhz(C_NOC, clock_steps::ck_expect(C_NOC, SRC_PLL2, 3), "NOC kept its rate");

  // With MEMCTL powered down (clusters first) the relock is taken
  tb_steps::reg_write(REG_PD_REQ_SET, DOM_CLUSTERS | (32'(1) << D_MEMCTL));
  wait (sw_main_en[D_MEMCTL] === 1'b0);
  clock_steps::ck_noc_relock(7, "NOC relock to OPP 7 with MEMCTL off");
  clock_steps::ck_opp_stat(RAIL_NOC, stat);
  check(stat.cur == 7, $sformatf("NOC at OPP %0d, expected 7", stat.cur));
endtask

// CLK_CFG[NOC] = {PLL2, 3}, then OPP_REQ[NOC]; selects of other rails' PLLs are refused
task automatic test_review_5_noc_relock_parked();
  ck_opp_stat_t stat;
  clock_steps::ck_boot();
  clock_steps::ck_write_ladder(RAIL_NOC);
  clock_steps::ck_pulse_limit_for(clock_steps::ck_rail_mhz(RAIL_NOC, 7));
  tb_steps::reg_write_err(REG_CLK_CFG0 + 4 * C_HOST, clock_steps::ck_cfg_word(SRC_PLL2, 1));
  tb_steps::reg_write_err(REG_CLK_CFG0 + 4 * C_DMA, clock_steps::ck_cfg_word(SRC_PLL0, 1));
  clock_steps::ck_switch(C_NOC, SRC_PLL2, 3, "NOC to PLL2/3");
  clock_steps::ck_switch(C_DMA, SRC_PLL2, 1, "DMA to PLL2/1");
  clock_steps::ck_noc_relock(4, "NOC relock to OPP 4");
  clock_steps::ck_wait_slice(C_DMA, SRC_PLL2, 1, "DMA back on PLL2");
  clock_steps::ck_check_mhz(C_DMA, clock_steps::ck_expect(C_DMA, SRC_PLL2, 1), "DMA at the new NOC rate");
  clock_steps::ck_opp_stat(RAIL_NOC, stat);
  check(stat.cur == 4, $sformatf("NOC at OPP %0d, expected 4", stat.cur));
  clock_steps::ck_noc_relock(1, "NOC relock down to OPP 1");
  clock_steps::ck_check_mhz(C_DMA, clock_steps::ck_expect(C_DMA, SRC_PLL2, 1), "DMA at the lowered NOC rate");
endtask

task automatic test_dvfs_pll_lost_in_relock();
  ck_opp_stat_t stat;
  logic [31:0]  word;
  realtime      deadline;
  int           spare;
  clock_steps::ck_boot();
  clock_steps::ck_write_ladder(RAIL_COMPUTE);
  clock_steps::ck_pulse_limit_for(clock_steps::ck_rail_mhz(RAIL_COMPUTE, 7));
  clock_steps::ck_compute_on_pair(1);
  clock_steps::ck_opp_stat(RAIL_COMPUTE, stat);
  ck_env.compute_pll_sel = stat.active_pll;
  spare = stat.active_pll ? 0 : 1;

  // Lock comes, then drops inside the 16-cycle stability window
  clock_steps::ck_irq_only(IRQ_DVFS_ERR);
  tb_steps::reg_write(REG_DVFS_ERR, 32'hFFF);
  clock_steps::ck_opp_request(RAIL_COMPUTE, 3);
  deadline = $realtime + 20us;
  while (pll_lock[spare] !== 1'b1 && $realtime < deadline) #(1ns);
  check(pll_lock[spare] === 1'b1, "spare PLL never locked");
  #(5ns);
  clock_steps::ck_pll_lose_lock(spare);
  clock_steps::ck_wait_irq(20us, "lock lost in the relock");
  tb_steps::reg_read(REG_DVFS_ERR, word);
  check(word[1], $sformatf("DVFS_ERR 'h%03h has no COMPUTE LOCK_LOST", word));
  clock_steps::ck_wait_rail(RAIL_COMPUTE, "after the lost lock", stat);
  check(stat.cur == 0 && stat.active_pll == ck_env.compute_pll_sel,
        $sformatf("after the lost lock OPP %0d active PLL %0d", stat.cur, stat.active_pll));
  check(pll_en[spare] === 1'b0, "spare PLL left enabled after the abort");
  check(vreg_req[0] === 1'b0, "regulator request left open after the abort");
  clock_steps::ck_check_compute(1, "COMPUTE at the old OPP after the abort");
  check(g_vreg[0].u_vreg.applied_code == ck_table[RAIL_COMPUTE][0].vcode,
        $sformatf("regulator at code %0d after the abort", g_vreg[0].u_vreg.applied_code));
endtask

task automatic test_dvfs_vreg_no_ack();
  ck_opp_stat_t stat;
  logic [31:0]  word;
  int           en_count;
  clock_steps::ck_boot();
  clock_steps::ck_write_ladder(RAIL_COMPUTE);
  clock_steps::ck_pulse_limit_for(clock_steps::ck_rail_mhz(RAIL_COMPUTE, 7));
  clock_steps::ck_compute_on_pair(1);
  tb_steps::reg_write(REG_VREG_TIMEOUT, 32'd5);
  g_vreg[0].u_vreg.set_no_ack(1'b1);
  en_count = ck_pll_en_count[0] + ck_pll_en_count[1];
  clock_steps::ck_irq_only(IRQ_DVFS_ERR);
  tb_steps::reg_write(REG_DVFS_ERR, 32'hFFF);
  clock_steps::ck_opp_request(RAIL_COMPUTE, 3);
  clock_steps::ck_wait_irq(20us, "regulator timeout");
  tb_steps::reg_read(REG_DVFS_ERR, word);
  check(word[2], $sformatf("DVFS_ERR 'h%03h has no COMPUTE VREG_TIMEOUT", word));
  clock_steps::ck_wait_rail(RAIL_COMPUTE, "after the regulator timeout", stat);
  check(stat.cur == 0, $sformatf("rail moved to OPP %0d without a regulator ack", stat.cur));
  check(ck_pll_en_count[0] + ck_pll_en_count[1] == en_count, "PLL step ran without the voltage");
  check(vreg_req[0] === 1'b0, "regulator request left high after the timeout");
  clock_steps::ck_check_compute(1, "COMPUTE unchanged after the timeout");

  // The regulator answers again and a new request goes through
  g_vreg[0].u_vreg.set_no_ack(1'b0);
  clock_steps::ck_move_rail(RAIL_COMPUTE, 3, "COMPUTE to OPP 3 after the timeout");
  clock_steps::ck_set_rail_pll(RAIL_COMPUTE, 3);
  clock_steps::ck_check_compute(1, "COMPUTE at OPP 3");
endtask

task automatic test_dvfs_new_req_in_transition();
  ck_opp_stat_t stat;
  realtime      deadline;
  int           locks;
  clock_steps::ck_boot();
  clock_steps::ck_write_ladder(RAIL_COMPUTE);
  clock_steps::ck_pulse_limit_for(clock_steps::ck_rail_mhz(RAIL_COMPUTE, 7));
  clock_steps::ck_compute_on_pair(1);
  clock_steps::ck_opp_request(RAIL_COMPUTE, 3);
  deadline = $realtime + 5us;
  while (vreg_req[0] !== 1'b1 && $realtime < deadline) @(posedge sys_clk);
  check(vreg_req[0] === 1'b1, "the transition to 3 never started");
  clock_steps::ck_opp_request(RAIL_COMPUTE, 5);
  clock_steps::ck_opp_request(RAIL_COMPUTE, 1);
  clock_steps::ck_opp_stat(RAIL_COMPUTE, stat);
  check(stat.busy && stat.target == 1,
        $sformatf("OPP_STAT target %0d busy %0d during the transition", stat.target, stat.busy));
  #(2us);
  clock_steps::ck_wait_rail(RAIL_COMPUTE, "newest request", stat);
  check(stat.cur == 1, $sformatf("rail ended at OPP %0d, expected the newest request 1",
                                 stat.cur));
  clock_steps::ck_set_rail_pll(RAIL_COMPUTE, 1);
  ck_env.compute_pll_sel = stat.active_pll;
  check(g_vreg[0].u_vreg.applied_code == ck_table[RAIL_COMPUTE][1].vcode,
        "regulator not at the OPP 1 code");
  clock_steps::ck_check_compute(1, "COMPUTE at the newest OPP");
endtask

// SOC OPP changes leave HOST_PIPE, UART and MEMCTL_PHY at their rates
task automatic test_clock_soc_opp_fixed_rate();
  shp_ref_clock::opp_t opp;
  real                 prior[3];
  real                 seen;
  int                  clocks[3] = '{C_HOST_PIPE, C_UART, C_MEMCTL_PHY};
  clock_steps::ck_boot();
  for (int e = 0; e < NUM_OPPS; e++) begin
    opp.vcode       = VCODE_W'(40 + 5 * (e > 5 ? 5 : e));
    opp.pll.refdiv  = 6'd1;
    opp.pll.fbdiv   = 12'd9;
    opp.pll.postdiv = 3'd2;
    clock_steps::ck_opp_entry(RAIL_SOC, e, opp);
  end
  clock_steps::ck_pulse_limit_for(450.0);
  clock_steps::ck_move_rail(RAIL_SOC, 1, "SOC to OPP 1");
  clock_steps::ck_set_rail_pll(RAIL_SOC, 1);
  clock_steps::ck_switch(C_HOST_PIPE, SRC_PLL3, 3, "HOST_PIPE to PLL3/3");
  clock_steps::ck_switch(C_UART, SRC_PLL3, 9, "UART to PLL3/9");
  clock_steps::ck_switch(C_MEMCTL_PHY, SRC_PLL2, 1, "MEMCTL_PHY to PLL2/1");
  prior[0] = clock_steps::ck_expect(C_HOST_PIPE, SRC_PLL3, 3);
  prior[1] = clock_steps::ck_expect(C_UART, SRC_PLL3, 9);
  prior[2] = clock_steps::ck_expect(C_MEMCTL_PHY, SRC_PLL2, 1);
  foreach (clocks[i]) clock_steps::ck_check_mhz(clocks[i], prior[i], "fixed-rate clock before the SOC OPP");

  foreach (clocks[i]) begin
    ck_gap_en[clocks[i]]  = 1'b1;
    ck_max_gap[clocks[i]] = 0;
  end
  clock_steps::ck_move_rail(RAIL_SOC, 5, "SOC to OPP 5");
  clock_steps::ck_move_rail(RAIL_SOC, 2, "SOC to OPP 2");
  foreach (clocks[i]) begin
    clock_steps::ck_check_mhz(clocks[i], prior[i], "fixed-rate clock after the SOC OPP changes");
    check(ck_max_gap[clocks[i]] < 1.05 * 1000.0 / prior[i] * 1ns,
          $sformatf("clock %0d paused for %0t during the SOC OPP changes", clocks[i],
                    ck_max_gap[clocks[i]]));
    ck_gap_en[clocks[i]] = 1'b0;
  end
endtask

task automatic test_therm_warn_cap_hysteresis();
  clock_steps::ck_therm_boot(6);
  clock_steps::ck_trip(2, 'h800, 'hF00, 'h40);
  clock_steps::ck_sample(2, 'h600);
  clock_steps::ck_check_therm("below warn");
  clock_steps::ck_check_compute_opp("below warn");

  clock_steps::ck_sample(2, 'h810);
  clock_steps::ck_check_therm("over warn");
  check(ck_therm.cap(RAIL_COMPUTE) == 3, "model does not cap at warn");
  clock_steps::ck_check_compute_opp("capped by warn");
  clock_steps::ck_check_compute(1, "COMPUTE under the warn cap");

  clock_steps::ck_sample(2, 'h7D0);
  clock_steps::ck_check_therm("inside the hysteresis");
  clock_steps::ck_check_compute_opp("inside the hysteresis");

  clock_steps::ck_sample(2, 'h7B0);
  clock_steps::ck_check_therm("below warn minus hysteresis");
  clock_steps::ck_check_compute_opp("released");
  clock_steps::ck_check_compute(1, "COMPUTE after the release");
endtask

task automatic test_therm_fault_cap();
  clock_steps::ck_therm_boot(6);

  // A stale sensor caps the rail and the next sample releases it
  tb_steps::reg_write(REG_THERM_STALE, 32'd5);
  g_tsens[5].u_tsens.set_stale(1'b1);
  #(7us);
  ck_therm.set_stale(5, 1'b1);
  clock_steps::ck_check_therm("stale sensor");
  clock_steps::ck_check_compute_opp("capped by a stale sensor");
  g_tsens[5].u_tsens.set_stale(1'b0);
  clock_steps::ck_sample(5, 'h200);
  clock_steps::ck_check_therm("sensor reporting again");
  clock_steps::ck_check_compute_opp("stale cap released");

  // An out-of-range code caps the rail, an in-range one releases it
  ck_therm.range_lo = 12'h100;
  ck_therm.range_hi = 12'hE00;
  tb_steps::reg_write(REG_THERM_RANGE, 32'h0E00_0100);
  clock_steps::ck_sample(1, 'hF80);
  clock_steps::ck_check_therm("out of range");
  clock_steps::ck_check_compute_opp("capped by an out-of-range sensor");
  clock_steps::ck_sample(1, 'h300);
  clock_steps::ck_check_therm("back in range");
  clock_steps::ck_check_compute_opp("range cap released");
endtask

task automatic test_therm_crit_throttle_opp0();
  clock_steps::ck_crit_throttle(0, 1, "crit_throttle_opp0");
endtask

task automatic test_therm_crit_throttle_opp7();
  clock_steps::ck_crit_throttle(7, 1, "crit_throttle_opp7");
endtask

task automatic test_review_9_throttle_div16();
  clock_steps::ck_crit_throttle(7, 16, "crit_throttle_opp7_div16");
endtask

// Crit while DMA powers up: DMA ends in a safe state, then everything goes down
task automatic test_therm_crit_during_power_up();
  realtime  deadline;
  logic [31:0] word;
  clock_steps::ck_boot();
  clock_steps::ck_therm_setup();
  tb_steps::reg_write(REG_PD_REQ_SET, 32'(1) << D_DMA);
  deadline = $realtime + 20us;
  while (sw_trickle_en[D_DMA] !== 1'b0 && $realtime < deadline) @(posedge sys_clk);
  tb_steps::wait_sys(20);
  for (int d = 0; d < NUM_DOMAINS; d++) qdev_allow_forced[d] = 1'b1;
  tb_steps::reg_write(REG_PD_REQ_CLR, 32'(1) << D_DMA);
  while (sw_trickle_en[D_DMA] !== 1'b1 && $realtime < deadline) @(posedge sys_clk);
  check(sw_trickle_en[D_DMA] === 1'b1, "DMA power-up never started");
  clock_steps::ck_trip(0, 'hA00, 'hB00, 'h20);
  clock_steps::ck_set_sensor(0, 'hB40);

  // Every domain ends OFF (or FAULT) with its switches open and its outputs isolated
  deadline = $realtime + 150us;
  while ((sw_main_en !== '0 || sw_trickle_en !== '0) && $realtime < deadline) begin
    @(posedge sys_clk);
  end
  check(sw_main_en === '0 && sw_trickle_en === '0, "hot shutdown left switches closed");
  check(iso_en === '1, "hot shutdown left a domain without isolation");
  tb_steps::wait_sys(16);
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    tb_steps::reg_read(REG_PD_STAT0 + APB_ADDR_W'(4 * d), word);
    check(word[3:0] == PD_OFF || word[3:0] == PD_FAULT,
          $sformatf("%s in state %0d after the hot shutdown", dom_name(d), word[3:0]));
  end
  clock_steps::ck_check_stopped_range(C_CL0_CORE, C_OBS - 1, 1us, "after the hot shutdown");
endtask

// METERS THROUGH PLANNED CHANGES
task automatic test_review_6_meters_no_false_fail();
  localparam int Window = 200;
  logic [31:0]  word;
  real          ro_div_mhz;
  clock_steps::ck_boot();
  clock_steps::ck_write_ladder(RAIL_COMPUTE, Window);
  clock_steps::ck_write_ladder(RAIL_NOC, Window);
  clock_steps::ck_pulse_limit_for(clock_steps::ck_rail_mhz(RAIL_COMPUTE, 7));
  clock_steps::ck_compute_on_pair(1);
  clock_steps::ck_switch(C_NOC, SRC_PLL2, 1, "NOC to PLL2/1");

  // Relock once so that every PLL carries the limits of its entry
  clock_steps::ck_move_rail(RAIL_COMPUTE, 1, "COMPUTE to OPP 1");
  clock_steps::ck_move_rail(RAIL_NOC, 1, "NOC to OPP 1");
  clock_steps::ck_set_rail_pll(RAIL_COMPUTE, 1);
  clock_steps::ck_set_rail_pll(RAIL_NOC, 1);

  // Every meter on with a 2 us window; clocks on the RO and REF get their own limits
  ro_div_mhz = shp_ref_clock::src_mhz(SRC_RO, ck_env);
  for (int m = 0; m < NUM_METERS; m++) clock_steps::ck_meter_setup(m, Window, clock_steps::ck_limits(ro_div_mhz, Window));
  clock_steps::ck_irq_only(IRQ_CLK_FAIL);
  tb_steps::reg_write(REG_CLK_FAIL, 32'h3FFF);
  // PLL3 keeps the limits of its boot entry, which firmware cannot change without a relock
  tb_steps::reg_write(REG_CLKMON_EN, 32'h1FEF);
  #(4 * Window * 10ns);
  tb_steps::reg_read_check(REG_CLK_FAIL, 32'h0, 32'h1FFF);
  tb_steps::reg_read(REG_MON_COUNT0 + 16 * 5, word);
  check(shp_ref_clock::close(real'(word[15:0]), ro_div_mhz * Window / 100.0, 0.02),
        $sformatf("SYS meter counts %0d, expected about %0.0f", word[15:0],
                  ro_div_mhz * Window / 100.0));

  // Planned changes: COMPUTE raise, NOC relock, a slice switch, with every meter running
  clock_steps::ck_move_rail(RAIL_COMPUTE, 6, "COMPUTE to OPP 6 under the meters");
  clock_steps::ck_move_rail(RAIL_NOC, 5, "NOC to OPP 5 under the meters");
  clock_steps::ck_switch(C_L2, SRC_PLL2, 2, "L2 to PLL2/2 under its meter");
  #(4 * Window * 10ns);
  check(irq === 1'b0, "a planned change raised CLK_FAIL");
  tb_steps::reg_read_check(REG_CLK_FAIL, 32'h0, 32'h1FFF);
  clock_steps::ck_move_rail(RAIL_COMPUTE, 2, "COMPUTE to OPP 2 under the meters");
  clock_steps::ck_move_rail(RAIL_NOC, 0, "NOC to OPP 0 under the meters");
  #(4 * Window * 10ns);
  tb_steps::reg_read_check(REG_CLK_FAIL, 32'h0, 32'h1FFF);
  check(irq === 1'b0, "a planned lower raised CLK_FAIL");
endtask

// DISPATCH
// Each test runs in a fork of its own so that the two-state build keeps it a
// separate function.
task automatic run_clock_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "clock_boot_ro32":                    fork test_clock_boot_ro32(); join
    "clock_noc_pll2_div3":                fork test_clock_noc_pll2_div3(); join
    "clock_div_sequence":                 fork test_clock_div_sequence(); join
    "clock_cross_rail_refused":           fork test_clock_cross_rail_refused(); join
    "clock_write_during_switch":          fork test_clock_write_during_switch(); join
    "clock_stop_power_cycle":             fork test_clock_stop_power_cycle(); join
    "clock_mux_stopped_source":           fork test_clock_mux_stopped_source(); join
    "clock_pll_loss_failover":            fork test_clock_pll_loss_failover(); join
    "clock_ro_loss_failover":             fork test_clock_ro_loss_failover(); join
    "clock_ref_loss_dma":                 fork test_clock_ref_loss_dma(); join
    "clock_soc_opp_fixed_rate":           fork test_clock_soc_opp_fixed_rate(); join
    "dvfs_compute_raise":                 fork test_dvfs_compute_raise(); join
    "dvfs_noc_relock_memctl":             fork test_dvfs_noc_relock_memctl(); join
    "dvfs_pll_lost_in_relock":            fork test_dvfs_pll_lost_in_relock(); join
    "dvfs_vreg_no_ack":                   fork test_dvfs_vreg_no_ack(); join
    "dvfs_new_req_in_transition":         fork test_dvfs_new_req_in_transition(); join
    "therm_warn_cap_hysteresis":          fork test_therm_warn_cap_hysteresis(); join
    "therm_fault_cap":                    fork test_therm_fault_cap(); join
    "therm_crit_throttle_opp0":           fork test_therm_crit_throttle_opp0(); join
    "therm_crit_throttle_opp7":           fork test_therm_crit_throttle_opp7(); join
    "therm_crit_during_power_up":         fork test_therm_crit_during_power_up(); join
    "review_5_noc_relock_parked":         fork test_review_5_noc_relock_parked(); join
    "review_6_meters_no_false_fail":      fork test_review_6_meters_no_false_fail(); join
    "review_9_throttle_div16":            fork test_review_9_throttle_div16(); join
    "review_10_pll_pause_no_narrow_pulse": fork test_review_10_pll_pause_no_narrow_pulse(); join
    default: known = 1'b0;
  endcase
endtask
