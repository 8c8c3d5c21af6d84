// Self-checking unit testbench of the clock generator.
`timescale 1ns / 1ps

module shp_clkgen_tb;
  import shp_pkg::*;
  import shp_unit_pkg::*;

  localparam int unsigned NumOut = NUM_CLOCKS + 1;  // generated clocks and the RO pre-divider
  localparam int unsigned RoOut = NUM_CLOCKS;

  // SOURCE CLOCKS
  // A stopped source finishes its current phase and then holds the stop level.
  realtime                ro_half;
  realtime                pll_half       [NUM_PLLS];
  bit                     ro_stop;
  bit                     ref_stop;
  bit                     ref_stop_level;
  bit      [NUM_PLLS-1:0] pll_stop;
  bit      [NUM_PLLS-1:0] pll_stop_level;

  logic                   ro_clk;
  logic                   ref_clk;
  logic    [NUM_PLLS-1:0] pll_clk;

  initial begin
    ro_half = 0.5;
    ro_clk  = 1'b0;
    forever begin
      #(ro_half);
      if (!ro_stop || ro_clk != 1'b0) ro_clk = ~ro_clk;
    end
  end

  initial begin
    ref_clk = 1'b0;
    forever begin
      #5.0;
      if (!ref_stop || ref_clk != ref_stop_level) ref_clk = ~ref_clk;
    end
  end

  for (genvar p = 0; p < NUM_PLLS; p++) begin : g_pll
    initial begin
      pll_clk[p] = 1'b0;
      #(0.1 * p);
      forever begin
        #(pll_half[p]);
        if (!pll_stop[p] || pll_clk[p] != pll_stop_level[p]) pll_clk[p] = ~pll_clk[p];
      end
    end
  end

  initial begin
    pll_half[0] = 1.25;  // 400 MHz
    pll_half[1] = 1.5;  // 333 MHz
    pll_half[2] = 1.111;  // 450 MHz
    pll_half[3] = 2.0;  // 250 MHz
  end

  // DUT
  logic                         aon_rst_n;
  logic                         core_rst_n;
  logic        [  RO_DIV_W-1:0] ro_div;
  logic                         ro_div_reloaded;
  logic                         ro_div_clk;
  logic                         cold_rst;
  logic                         clk_boot_done;
  clk_cfg_t                     cfg;
  slice_stat_t [NUM_CLOCKS-1:0] slice_stat;
  logic        [  NUM_SRCS-1:0] src_fail;
  clk_vec_t                     gen_fail;
  clk_vec_t                     park;
  logic                         pll_sel;
  logic                         throttle;
  cl_vec_t                      droop;
  droop_slice_cfg_t             droop_cfg;
  cap_level_vec_t               cap_level;
  cl_vec_t                      stretch;
  dom_vec_t                     stop_req;
  dom_vec_t                     stop_arm;
  dom_vec_t                     qacceptn;
  dom_vec_t                     clk_stopped;
  dom_vec_t                     clk_running;
  clk_vec_t                     mon_mask;
  clk_vec_t                     gen_clk;
  clk_vec_t                     slice_clk;
  clk_vec_t                     rst_safe;
  logic                         sys_clk;

  assign sys_clk = gen_clk[C_SYS];

  shp_clkgen u_dut (
    .ro_clk_i         (ro_clk),
    .ref_clk_i        (ref_clk),
    .pll_clk_i        (pll_clk),
    .aon_rst_ni       (aon_rst_n),
    .sys_clk_i        (sys_clk),
    .core_rst_ni      (core_rst_n),
    .ro_div_i         (ro_div),
    .ro_div_reloaded_o(ro_div_reloaded),
    .ro_div_clk_o     (ro_div_clk),
    .cold_rst_i       (cold_rst),
    .clk_boot_done_o  (clk_boot_done),
    .cfg_i            (cfg),
    .slice_stat_o     (slice_stat),
    .src_fail_i       (src_fail),
    .gen_fail_i       (gen_fail),
    .park_i           (park),
    .compute_pll_sel_i(pll_sel),
    .throttle_i       (throttle),
    .droop_i          (droop),
    .droop_cfg_i      (droop_cfg),
    .cap_level_i      (cap_level),
    .stretch_o        (stretch),
    .clk_stop_req_i   (stop_req),
    .clk_stop_arm_i   (stop_arm),
    .dev_qacceptn_i   (qacceptn),
    .clk_stopped_o    (clk_stopped),
    .clk_running_o    (clk_running),
    .mon_mask_o       (mon_mask),
    .slice_clk_o      (slice_clk),
    .rst_safe_o       (rst_safe),
    .gen_clk_o        (gen_clk)
  );

  // PULSE CHECKER AND EDGE FIGURES ON EVERY OUTPUT
  realtime min_pulse;
  bit      pulse_check_en;
  int      pulse_violations;
  int      rises            [NumOut];
  realtime last_rise        [NumOut];
  realtime last_fall        [NumOut];
  realtime last_period      [NumOut];
  realtime last_high        [NumOut];
  realtime max_low          [NumOut];

  for (genvar c = 0; c < NumOut; c++) begin : g_check
    logic clk;

    if (c < NUM_CLOCKS) begin : g_gen
      assign clk = gen_clk[c];
    end else begin : g_ro
      assign clk = ro_div_clk;
    end

    always @(clk) begin
      if (pulse_check_en) begin
        if ($isunknown(clk)) begin
          pulse_violations++;
          $error("output %0d is unknown", c);
        end else if ($realtime - (clk ? last_fall[c] : last_rise[c]) < min_pulse) begin
          pulse_violations++;
          $error("output %0d: %s phase of %0.3f ns, below %0.3f ns", c, clk ? "low" : "high",
                 $realtime - (clk ? last_fall[c] : last_rise[c]), min_pulse);
        end
      end
      if (clk === 1'b1) begin
        if ($realtime - last_fall[c] > max_low[c]) max_low[c] = $realtime - last_fall[c];
        last_period[c] = $realtime - last_rise[c];
        last_rise[c]   = $realtime;
        rises[c]++;
      end else if (clk === 1'b0) begin
        last_high[c] = $realtime - last_rise[c];
        last_fall[c] = $realtime;
      end
    end
  end

  // CONCURRENT PULSE-WIDTH ASSERTIONS
  // The property of the formal pulse-width harness on every generated clock and every slice's
  // undivided clock. The edge times are nonblocking, so each assertion sees the time of the
  // previous opposite edge.
  for (genvar c = 0; c < NUM_CLOCKS; c++) begin : g_pulse_sva
    realtime gen_rise_q;
    realtime gen_fall_q;
    realtime mux_rise_q;
    realtime mux_fall_q;

    initial begin
      gen_rise_q = 0.0;
      gen_fall_q = 0.0;
      mux_rise_q = 0.0;
      mux_fall_q = 0.0;
    end

    always @(posedge gen_clk[c]) gen_rise_q <= $realtime;
    always @(negedge gen_clk[c]) gen_fall_q <= $realtime;
    always @(posedge slice_clk[c]) mux_rise_q <= $realtime;
    always @(negedge slice_clk[c]) mux_fall_q <= $realtime;

    GenHigh_A :
    assert property (@(negedge gen_clk[c]) disable iff (!pulse_check_en)
                     $realtime - gen_rise_q >= min_pulse)
    else $error("clock %0d high for %0.3f ns", c, $realtime - gen_rise_q);

    GenLow_A :
    assert property (@(posedge gen_clk[c]) disable iff (!pulse_check_en)
                     $realtime - gen_fall_q >= min_pulse)
    else $error("clock %0d low for %0.3f ns", c, $realtime - gen_fall_q);

    MuxHigh_A :
    assert property (@(negedge slice_clk[c]) disable iff (!pulse_check_en)
                     $realtime - mux_rise_q >= min_pulse)
    else $error("undivided clock %0d high for %0.3f ns", c, $realtime - mux_rise_q);

    MuxLow_A :
    assert property (@(posedge slice_clk[c]) disable iff (!pulse_check_en)
                     $realtime - mux_fall_q >= min_pulse)
    else $error("undivided clock %0d low for %0.3f ns", c, $realtime - mux_fall_q);
  end

  // REFERENCE MODEL OF THE SLICE SETTINGS
  clk_src_e             model_src    [NUM_CLOCKS];
  logic     [DIV_W-1:0] model_div    [NUM_CLOCKS];
  logic     [DIV_W-1:0] failover_div;

  function automatic realtime src_period(clk_src_e s);
    case (s)
      SRC_RO:  return 2.0 * ro_half * real'(ro_div);
      SRC_REF: return 10.0;
      default: return 2.0 * pll_half[int'(s)-int'(SRC_PLL0)];
    endcase
  endfunction

  // The priority table of the specification: failover, cold reset, park, setting.
  function automatic clk_src_e expect_src(int c, output bit fo, output bit pk,
                                          output logic [DIV_W-1:0] div);
    clk_src_e base;
    base = model_src[c];
    if (clk_rail(c) == RAIL_COMPUTE && (base == SRC_PLL0 || base == SRC_PLL1)) begin
      base = pll_sel ? SRC_PLL1 : SRC_PLL0;
    end
    pk = park[c] && !cold_rst;
    if (pk) base = SRC_REF;
    fo  = src_fail[base] || gen_fail[c];
    div = model_div[c];
    if (fo) begin
      pk  = 1'b0;
      div = failover_div;
      return src_fail[SRC_RO] ? SRC_REF : SRC_RO;
    end
    return base;
  endfunction

  // STIMULUS HELPERS
  task automatic sys_cycles(input int n);
    repeat (n) @(posedge sys_clk);
  endtask

  task automatic write_cfg(input int c, input clk_src_e s, input int div);
    @(posedge sys_clk);
    cfg.cfg_we  <= 1'b1;
    cfg.cfg_idx <= CLK_IDX_W'(c);
    cfg.cfg_src <= s;
    cfg.cfg_div <= DIV_W'(div);
    if (!cold_rst) begin
      model_src[c] = s;
      model_div[c] = DIV_W'(div);
    end
    @(posedge sys_clk);
    cfg.cfg_we <= 1'b0;
  endtask

  task automatic wait_idle(input int c, input realtime limit, input string what);
    realtime t0;
    t0 = $realtime;
    sys_cycles(4);
    while (slice_stat[c].busy && $realtime - t0 < limit) sys_cycles(1);
    check(!slice_stat[c].busy, $sformatf("%s: slice %0d idle within %0.0f ns", what, c, limit));
  endtask

  task automatic clear_figures();
    for (int c = 0; c < NumOut; c++) begin
      rises[c]   = 0;
      max_low[c] = 0.0;
    end
  endtask

  // Status and waveform of one slice against the model
  task automatic check_slice(input int c, input string what);
    clk_src_e             s;
    bit                   fo;
    bit                   pk;
    logic     [DIV_W-1:0] div;
    realtime              period;
    realtime              high;
    s = expect_src(c, fo, pk, div);
    check(slice_stat[c].src == s && slice_stat[c].div == div, $sformatf(
          "%s: slice %0d status %s/%0d, expected %s/%0d",
          what,
          c,
          slice_stat[c].src.name(),
          slice_stat[c].div,
          s.name(),
          div
          ));
    check(
      slice_stat[c].failover == fo && slice_stat[c].parked == pk, $sformatf(
      "%s: slice %0d failover %0b parked %0b", what, c, slice_stat[c].failover, slice_stat[c].parked
      ));
    if (slice_stat[c].gated || slice_stat[c].busy) return;
    period = src_period(s) * real'(div);
    high = (div == 1) ? src_period(s) / 2.0 : src_period(s) * real'(div / 2);
    rises[c] = 0;
    wait (rises[c] >= 3);
    check(last_period[c] > period * 0.99 && last_period[c] < period * 1.01, $sformatf(
          "%s: slice %0d period %0.3f ns, expected %0.3f", what, c, last_period[c], period));
    check(last_high[c] > high * 0.99 && last_high[c] < high * 1.01, $sformatf(
          "%s: slice %0d high %0.3f ns, expected %0.3f", what, c, last_high[c], high));
  endtask

  task automatic settle_all(input realtime limit);
    realtime t0;
    bit      busy;
    t0 = $realtime;
    do begin
      sys_cycles(8);
      busy = 1'b0;
      for (int c = 0; c < NUM_CLOCKS; c++) busy |= slice_stat[c].busy;
    end while (busy && $realtime - t0 < limit);
    check(!busy, "every slice idle");
  endtask

  function automatic clk_src_e legal_src(int c, int pick);
    clk_src_e s;
    s = clk_src_e'(pick % NUM_SRCS);
    while (!rail_owns_src(clk_rail(c), s)) s = clk_src_e'((int'(s) + 1) % NUM_SRCS);
    return s;
  endfunction

  // TESTS
  task automatic test_boot();
    check(ro_div_reloaded === 1'b1, "boot: pre-divider reports the boot divider");
    check(clk_stopped === '1 && clk_running === '0, "boot: every domain clock gated");
    for (int c = 0; c < NUM_CLOCKS; c++) check_slice(c, "boot");
    rises[RoOut] = 0;
    wait (rises[RoOut] >= 3);
    check(last_period[RoOut] > 31.9 && last_period[RoOut] < 32.1, "boot: RO/32");
    clear_figures();
    #200;
    for (int c = 0; c < NUM_CLOCKS; c++) begin
      if (clk_domain(c) != D_AON) check(rises[c] == 0, $sformatf("boot: clock %0d gated", c));
    end
  endtask

  task automatic test_prediv();
    int values[4] = '{4, 5, 8, 4};
    foreach (values[i]) begin
      @(posedge ref_clk);
      ro_div <= RO_DIV_W'(values[i]);
      repeat (3) @(posedge ref_clk);
      check(ro_div_reloaded === 1'b0, $sformatf("prediv %0d: reloaded drops", values[i]));
      repeat (20) @(posedge ref_clk);
      check(ro_div_reloaded === 1'b1, $sformatf("prediv %0d: reloaded rises", values[i]));
      rises[RoOut] = 0;
      wait (rises[RoOut] >= 3);
      check(
        last_period[RoOut] > real'(values[i]) * 0.99
            && last_period[RoOut] < real'(values[i]) * 1.01,
        $sformatf("prediv %0d: period %0.3f", values[i], last_period[RoOut]));
      check(
        last_high[RoOut] > real'(values[i] / 2) * 0.99
            && last_high[RoOut] < real'(values[i] / 2) * 1.01,
        $sformatf("prediv %0d: high %0.3f", values[i], last_high[RoOut]));
    end

    // A divider below 4 is refused and the running one stays
    @(posedge ref_clk);
    ro_div <= RO_DIV_W'(1);
    repeat (23) @(posedge ref_clk);
    check(ro_div_reloaded === 1'b0, "prediv 1: reloaded stays low");
    rises[RoOut] = 0;
    wait (rises[RoOut] >= 3);
    check(last_period[RoOut] > 3.96 && last_period[RoOut] < 4.04,
          $sformatf("prediv 1: period %0.3f, not the running 4", last_period[RoOut]));
    @(posedge ref_clk);
    ro_div <= RO_DIV_W'(4);
    repeat (3) @(posedge ref_clk);
    check(ro_div_reloaded === 1'b1, "prediv 1: reloaded back at 4");
  endtask

  task automatic test_run_domains();
    realtime t0;
    @(posedge sys_clk);
    stop_req <= '0;
    t0 = $realtime;
    wait (clk_running === '1);
    check($realtime - t0 < 200.0, $sformatf(
          "run: every domain running after %0.1f ns", $realtime - t0));
    check(clk_stopped === '0, "run: no domain reports stopped");
    for (int c = 0; c < NUM_CLOCKS; c++) check_slice(c, "run");
  endtask

  task automatic test_switch();
    // Source and divider together, then the gap onto a faster and a slower source
    write_cfg(C_NOC, SRC_PLL2, 3);
    wait_idle(C_NOC, 500.0, "switch");
    check_slice(C_NOC, "switch PLL2/3");
    write_cfg(C_DMA, SRC_RO, 1);
    wait_idle(C_DMA, 500.0, "switch");
    clear_figures();
    write_cfg(C_DMA, SRC_PLL2, 1);
    wait_idle(C_DMA, 500.0, "switch");
    check(max_low[C_DMA] <= 4.0 * src_period(SRC_PLL2) + 2.0, $sformatf(
          "switch RO to PLL2: gap %0.3f ns", max_low[C_DMA]));
    clear_figures();
    write_cfg(C_DMA, SRC_REF, 1);
    wait_idle(C_DMA, 500.0, "switch");
    check(max_low[C_DMA] <= 4.0 * 10.0 + 5.0, $sformatf(
          "switch PLL2 to REF: gap %0.3f ns", max_low[C_DMA]));
    check_slice(C_DMA, "switch REF/1");

    // Odd and large dividers
    write_cfg(C_HOST, SRC_PLL3, 5);
    write_cfg(C_MGMT_CPU, SRC_PLL3, 64);
    write_cfg(C_UART, SRC_REF, 7);
    write_cfg(C_L2, SRC_PLL2, 2);
    wait_idle(C_MGMT_CPU, 2000.0, "divider");
    check_slice(C_HOST, "divider 5");
    check_slice(C_MGMT_CPU, "divider 64");
    check_slice(C_UART, "divider 7");
    check_slice(C_L2, "divider 2");

    // A second write during the switch becomes the new target
    write_cfg(C_PERIPH, SRC_PLL3, 2);
    write_cfg(C_PERIPH, SRC_REF, 3);
    wait_idle(C_PERIPH, 1000.0, "write during switch");
    check_slice(C_PERIPH, "write during switch");

    // The compute pair follows the active PLL
    write_cfg(C_CL0_CORE, SRC_PLL0, 1);
    write_cfg(C_CL0_CORE + 1, SRC_PLL1, 2);
    write_cfg(C_CL0_MEM, SRC_PLL0, 4);
    wait_idle(C_CL0_MEM, 1000.0, "pair");
    check_slice(C_CL0_CORE, "pair on PLL0");
    check_slice(C_CL0_CORE + 1, "pair on PLL0");
    @(posedge sys_clk);
    pll_sel <= 1'b1;
    sys_cycles(4);
    wait_idle(C_CL0_CORE, 1000.0, "pair move");
    wait_idle(C_CL0_MEM, 1000.0, "pair move");
    check_slice(C_CL0_CORE, "pair on PLL1");
    check_slice(C_CL0_MEM, "pair on PLL1");
  endtask

  // DIVIDER TARGET THAT MOVES AWAY AND BACK
  // NOC runs on PLL2 at 450 MHz while sys_clk runs on the reference or on RO/32. Its divider
  // target moves to another value for one to three sys_clk cycles and then back. From the first
  // cycle the status reads idle for the returned target, every NOC period must be the target's.
  bit      change_check_en;
  int      change_errors;
  realtime change_period;
  realtime change_last_rise;

  always @(posedge gen_clk[C_NOC]) begin
    if (change_check_en && ($realtime - change_last_rise < change_period - 0.01
                            || $realtime - change_last_rise > change_period + 0.01)) begin
      change_errors++;
    end
    change_last_rise = $realtime;
  end

  task automatic change_back_on(input clk_src_e sys_src, input string what);
    int      pairs    [4][2] = '{'{1, 64}, '{2, 33}, '{3, 16}, '{2, 5}};
    int      base;
    int      other;
    int      cases;
    int      failures;
    realtime t0;
    write_cfg(C_SYS, sys_src, 1);
    wait_idle(C_SYS, 2000.0, what);
    cases    = 0;
    failures = 0;
    foreach (pairs[p]) begin
      base  = pairs[p][0];
      other = pairs[p][1];
      write_cfg(C_NOC, SRC_PLL2, base);
      wait_idle(C_NOC, 2000.0, what);
      for (int cycles = 1; cycles <= 3; cycles++) begin
        for (int phase = 0; phase < 8; phase++) begin
          @(posedge gen_clk[C_NOC]);
          #(0.05 + real'(phase) * src_period(SRC_PLL2) * real'(base) / 8.0);
          @(posedge sys_clk);
          cfg.cfg_we  <= 1'b1;
          cfg.cfg_idx <= CLK_IDX_W'(C_NOC);
          cfg.cfg_src <= SRC_PLL2;
          cfg.cfg_div <= DIV_W'(other);
          sys_cycles(cycles);
          cfg.cfg_div <= DIV_W'(base);
          @(posedge sys_clk);
          cfg.cfg_we <= 1'b0;

          // The status reflects the returned target two sys_clk cycles after the write is taken
          sys_cycles(2);
          t0 = $realtime;
          while (slice_stat[C_NOC].busy && $realtime - t0 < 2000.0) sys_cycles(1);
          check(!slice_stat[C_NOC].busy, $sformatf("%s: NOC idle after the change back", what));
          change_errors   = 0;
          change_period   = src_period(SRC_PLL2) * real'(base);
          change_check_en = 1'b1;
          #(src_period(SRC_PLL2) * real'(2 * other + 4 * base + 16));
          change_check_en = 1'b0;
          cases++;
          if (change_errors != 0) begin
            failures++;
            $error("%s: divide %0d to %0d for %0d sys_clk cycles and back, phase %0d: %0d periods off divide %0d after idle",
                   what, base, other, cycles, phase, change_errors, base);
          end
        end
      end
    end
    check(failures == 0, $sformatf("%s: %0d of %0d changes back ran another divider after idle",
                                   what, failures, cases));
  endtask

  task automatic set_ro_div(input int n);
    @(posedge ref_clk);
    ro_div <= RO_DIV_W'(n);
    repeat (3) @(posedge ref_clk);
    wait (ro_div_reloaded === 1'b1);
    repeat (4) @(posedge ref_clk);
  endtask

  task automatic test_change_back();
    logic [RO_DIV_W-1:0] ro_div_before;
    ro_div_before = ro_div;
    set_ro_div(32);
    change_back_on(SRC_RO, "change back, sys_clk on RO/32");
    change_back_on(SRC_REF, "change back, sys_clk on REF");
    write_cfg(C_SYS, SRC_RO, 1);
    wait_idle(C_SYS, 2000.0, "change back, sys_clk returned to RO");
    set_ro_div(int'(ro_div_before));
    write_cfg(C_NOC, SRC_PLL2, 3);
    wait_idle(C_NOC, 2000.0, "change back, NOC returned to PLL2/3");
    check_slice(C_NOC, "change back done");
  endtask

  task automatic test_park_failover();
    @(posedge sys_clk);
    park[C_NOC] <= 1'b1;
    sys_cycles(2);
    sys_cycles(1);
    check(mon_mask[C_NOC], "park: monitor masked");
    wait_idle(C_NOC, 1000.0, "park");
    check_slice(C_NOC, "parked");
    @(posedge sys_clk);
    park[C_NOC] <= 1'b0;
    // parked and busy must never both read 0 while the slice is still on REF
    @(posedge sys_clk);
    repeat (6) begin
      @(posedge sys_clk);
      check(slice_stat[C_NOC].parked || slice_stat[C_NOC].busy || slice_stat[C_NOC].src != SRC_REF,
            "unpark: parked or busy until it leaves");
    end
    wait_idle(C_NOC, 1000.0, "unpark");
    check_slice(C_NOC, "unparked");

    // Failover of every slice on a failed PLL, and of a failed generated clock
    failover_div = 7'd4;
    cfg.failover_div = failover_div;
    @(posedge sys_clk);
    src_fail[SRC_PLL2] <= 1'b1;
    gen_fail[C_HOST]   <= 1'b1;
    sys_cycles(4);
    wait_idle(C_NOC, 1000.0, "failover");
    wait_idle(C_L2, 1000.0, "failover");
    wait_idle(C_HOST, 1000.0, "failover");
    check_slice(C_NOC, "failover");
    check_slice(C_L2, "failover");
    check_slice(C_HOST, "failover of the clock itself");
    @(posedge sys_clk);
    src_fail[SRC_PLL2] <= 1'b0;
    gen_fail[C_HOST]   <= 1'b0;
    sys_cycles(4);
    wait_idle(C_NOC, 1000.0, "failover clear");
    wait_idle(C_HOST, 1000.0, "failover clear");
    check_slice(C_NOC, "failover clear");
    check_slice(C_HOST, "failover clear");
  endtask

  task automatic test_dead_source();
    realtime t0;

    // PLL2 stops high under NOC, no loss flag: both timeouts, the kill ends the long high phase
    write_cfg(C_NOC, SRC_PLL2, 1);
    wait_idle(C_NOC, 500.0, "dead high setup");
    pll_stop_level[2] = 1'b1;
    pll_stop[2]       = 1'b1;
    #50;
    t0 = $realtime;
    write_cfg(C_NOC, SRC_REF, 2);
    wait_idle(C_NOC, 2000.0, "dead high");
    check($realtime - t0 > 640.0, $sformatf(
          "dead high: left after %0.0f ns, not before the kill", $realtime - t0));
    check_slice(C_NOC, "left a source stuck high");
    pll_stop[2] = 1'b0;
    #200;
    write_cfg(C_NOC, SRC_PLL2, 1);
    wait_idle(C_NOC, 1000.0, "resumed source");
    check_slice(C_NOC, "back on the resumed source");

    // PLL3 stops low under HOST with the loss flag
    write_cfg(C_HOST, SRC_PLL3, 1);
    wait_idle(C_HOST, 500.0, "dead low setup");
    pll_stop_level[3] = 1'b0;
    pll_stop[3]       = 1'b1;
    #50;
    @(posedge sys_clk);
    src_fail[SRC_PLL3] <= 1'b1;
    t0 = $realtime;
    sys_cycles(2);
    wait_idle(C_HOST, 2000.0, "dead low");
    check_slice(C_HOST, "failover from a source stuck low");
    // MGMT_CPU ran divided by 64 and finishes that period on the RO before it takes the
    // failover divider, so it settles later than HOST.
    wait_idle(C_MGMT_CPU, 2000.0, "dead low");
    check_slice(C_MGMT_CPU, "failover of another slice on the same source");
    pll_stop[3] = 1'b0;
    #200;
    @(posedge sys_clk);
    src_fail[SRC_PLL3] <= 1'b0;
    sys_cycles(2);
    wait_idle(C_HOST, 1000.0, "dead low clear");
    check_slice(C_HOST, "dead low clear");

    // A switch onto a stopped source is abandoned for the next target
    write_cfg(C_HOST, SRC_RO, 1);
    wait_idle(C_HOST, 500.0, "abandon setup");
    pll_stop_level[3] = 1'b0;
    pll_stop[3]       = 1'b1;
    #50;
    write_cfg(C_HOST, SRC_PLL3, 1);
    sys_cycles(20);
    check(slice_stat[C_HOST].busy && mon_mask[C_HOST], "abandon: busy while the source is stopped");
    write_cfg(C_HOST, SRC_REF, 1);
    wait_idle(C_HOST, 1000.0, "abandon");
    check_slice(C_HOST, "abandoned switch");
    write_cfg(C_HOST, SRC_PLL3, 2);
    sys_cycles(10);
    write_cfg(C_HOST, SRC_REF, 1);
    wait_idle(C_HOST, 1000.0, "abandon again");
    check_slice(C_HOST, "abandoned twice");
    pll_stop[3] = 1'b0;
    #100;

    // REF stops under MEMCTL: the REF leg is timed on the pre-divided RO
    write_cfg(C_MEMCTL, SRC_REF, 2);
    wait_idle(C_MEMCTL, 500.0, "REF loss setup");
    ref_stop_level = 1'b1;
    ref_stop       = 1'b1;
    #100;
    src_fail[SRC_REF] = 1'b1;
    t0 = $realtime;
    sys_cycles(8);
    wait_idle(C_MEMCTL, 6000.0, "REF loss");
    check_slice(C_MEMCTL, "failover from a stopped REF");
    ref_stop = 1'b0;
    #200;
    src_fail[SRC_REF] = 1'b0;
    sys_cycles(8);
    wait_idle(C_MEMCTL, 2000.0, "REF back");
    check_slice(C_MEMCTL, "back on REF");
  endtask

  task automatic test_stop_run();
    realtime t0;
    int      count_before;

    // NOC domain: NOC on PLL2/1 and NOC_CFG on REF/3
    write_cfg(C_NOC_CFG, SRC_REF, 3);
    wait_idle(C_NOC_CFG, 500.0, "stop setup");
    // The stop request passes one sys_clk register before the slices, so the
    // slice latencies count from the edge that takes it
    @(posedge sys_clk);
    stop_req[D_NOC] <= 1'b1;
    @(posedge sys_clk);
    t0 = $realtime;
    wait (clk_stopped[D_NOC] === 1'b1);
    check($realtime - t0 < 4.0 * 10.0 * 3.0 + 40.0, $sformatf(
          "stop: NOC stopped after %0.1f ns", $realtime - t0));
    check(last_rise[C_NOC_CFG] - t0 < 3.0 * 10.0 + 0.1 && last_rise[C_NOC] - t0 < 3.0 * 2.3,
          "stop: the last pulse starts within three undivided periods");
    check(!clk_running[D_NOC] && slice_stat[C_NOC].gated && mon_mask[C_NOC], "stop: flags");
    count_before = rises[C_NOC] + rises[C_NOC_CFG];
    #300;
    check(rises[C_NOC] + rises[C_NOC_CFG] == count_before, "stop: no pulse while gated");
    @(posedge sys_clk);
    stop_req[D_NOC] <= 1'b0;
    @(posedge sys_clk);
    t0 = $realtime;
    // The first period after the restart is a whole one
    @(negedge gen_clk[C_NOC_CFG]);
    check(last_high[C_NOC_CFG] > 9.9 && last_high[C_NOC_CFG] < 10.1, $sformatf(
          "run: first pulse after restart %0.3f ns high", last_high[C_NOC_CFG]));
    @(negedge gen_clk[C_NOC_CFG]);
    check(last_period[C_NOC_CFG] > 29.9 && last_period[C_NOC_CFG] < 30.1, $sformatf(
          "run: first period after restart %0.3f ns", last_period[C_NOC_CFG]));
    wait (clk_running[D_NOC] === 1'b1);
    check($realtime - t0 < 4.0 * 10.0 * 3.0 + 40.0, $sformatf(
          "run: NOC running after %0.1f ns", $realtime - t0));
    check_slice(C_NOC_CFG, "run after stop");

    // Quiesce arm with the device's accept gates without clk_stop_req
    @(posedge sys_clk);
    stop_arm[D_DMA] <= 1'b1;
    #100;
    check(clk_running[D_DMA] === 1'b1, "arm: still running before the accept");
    qacceptn[D_DMA] <= 1'b0;
    wait (clk_stopped[D_DMA] === 1'b1);
    check(slice_stat[C_DMA].gated && slice_stat[C_DMA_CFG].gated, "arm: gated on the accept");
    stop_arm[D_DMA] <= 1'b0;
    qacceptn[D_DMA] <= 1'b1;
    wait (clk_running[D_DMA] === 1'b1);
    check(1'b1, "arm: running again");
  endtask

  task automatic test_throttle();
    int free_count;
    int slow_count;
    write_cfg(C_CL0_CORE + 2, SRC_PLL0, 2);
    wait_idle(C_CL0_CORE + 2, 500.0, "throttle setup");
    clear_figures();
    #400;
    free_count = rises[C_CL0_CORE+2];
    @(posedge sys_clk);
    throttle <= 1'b1;
    #100;
    clear_figures();
    #400;
    slow_count = rises[C_CL0_CORE+2];
    check(slow_count >= free_count / 2 - 1 && slow_count <= free_count / 2 + 1, $sformatf(
          "throttle: %0d pulses against %0d", slow_count, free_count));
    check(rises[C_NOC] > free_count / 2, "throttle: NOC not throttled");
    check(rises[C_CL0_CORE] > 0 && !slice_stat[C_CL0_CORE].gated, "throttle: no gated flag");
    @(posedge sys_clk);
    throttle <= 1'b0;
    #100;
    clear_figures();
    #400;
    check(rises[C_CL0_CORE+2] >= free_count - 1, "throttle: full rate after release");
  endtask

  task automatic test_cold_reset();
    realtime t0;
    @(posedge ref_clk);
    cold_rst <= 1'b1;
    t0 = $realtime;
    sys_cycles(6);
    write_cfg(C_NOC, SRC_PLL2, 3);  // ignored during the cold reset
    wait (clk_boot_done === 1'b1);
    check($realtime - t0 < 2560.0, $sformatf("cold: boot setting after %0.0f ns", $realtime - t0));
    for (int c = 0; c < NUM_CLOCKS; c++) begin
      model_src[c] = SRC_RO;
      model_div[c] = DIV_W'(1);
      check(slice_stat[c].src == SRC_RO && slice_stat[c].div == 1 && !slice_stat[c].busy, $sformatf(
            "cold: slice %0d on RO/1", c));
    end
    @(posedge ref_clk);
    cold_rst <= 1'b0;
    repeat (10) @(posedge ref_clk);
    check(clk_boot_done === 1'b0, "cold: done drops with the cold reset");
    for (int c = 0; c < NUM_CLOCKS; c++) check_slice(c, "after cold");
  endtask

  task automatic test_core_reset();
    // A reset of the status side alone clears the flags, which come back as they were
    write_cfg(C_NOC, SRC_PLL2, 2);
    wait_idle(C_NOC, 500.0, "core reset setup");
    @(posedge sys_clk);
    core_rst_n <= 1'b0;
    sys_cycles(3);
    check(slice_stat[C_NOC].src == SRC_RO, "core reset: status at its reset value");
    core_rst_n <= 1'b1;
    sys_cycles(3);
    check_slice(C_NOC, "core reset");
  endtask

  task automatic test_random(input int rounds);
    $display("first draw %0d", $urandom_range(1000));
    for (int r = 0; r < rounds; r++) begin
      int c;
      int action;
      c      = $urandom_range(NUM_CLOCKS - 1);
      action = $urandom_range(9);
      case (action)
        0, 1, 2, 3: write_cfg(c, legal_src(c, $urandom), $urandom_range(1, 6));
        4: begin
          @(posedge sys_clk);
          park[c] <= ~park[c];
        end
        5: begin
          @(posedge sys_clk);
          src_fail[SRC_PLL0+$urandom_range(3)] <= $urandom_range(1);
        end
        6: begin
          @(posedge sys_clk);
          pll_sel <= ~pll_sel;
        end
        7: begin
          @(posedge sys_clk);
          throttle <= ~throttle;
        end
        8: begin
          @(posedge sys_clk);
          stop_req[$urandom_range(NUM_DOMAINS-1)] <= $urandom_range(1);
        end
        default: begin
          @(posedge sys_clk);
          gen_fail[c] <= ~gen_fail[c];
        end
      endcase
      #($urandom_range(150));
    end
    @(posedge sys_clk);
    park     <= '0;
    src_fail <= '0;
    gen_fail <= '0;
    throttle <= 1'b0;
    stop_req <= '0;
    settle_all(5000.0);
    wait (clk_running === '1);
    for (int c = 0; c < NUM_CLOCKS; c++) check_slice(c, "random");
  endtask

  // SYS LEAVES A STOPPED SOURCE
  // Time of the first SYS rise, or -1 when none comes within the limit
  realtime sys_rise_time;

  task automatic sys_first_rise(input realtime limit);
    sys_rise_time = -1.0;
    fork : wait_rise
      begin
        @(posedge gen_clk[C_SYS]);
        sys_rise_time = $realtime;
      end
      #(limit);
    join_any
    disable wait_rise;
  endtask

  task automatic check_sys_resumed(input realtime t0, input realtime bound, input clk_src_e s,
                                   input string what);
    realtime t_rise;
    realtime period;
    sys_first_rise(bound + 5000.0);
    t_rise = sys_rise_time;
    $display("%s: SYS resumes %0.1f ns after the stop", what, t_rise - t0);
    check(t_rise >= 0.0 && t_rise - t0 <= bound, $sformatf(
          "%s: SYS resumes after %0.1f ns, bound %0.1f ns", what, t_rise - t0, bound));
    if (t_rise < 0.0) return;
    // The status was frozen with sys_clk and needs a few cycles to catch up
    sys_cycles(8);
    wait_idle(C_SYS, 20000.0, what);
    check(slice_stat[C_SYS].src == s && slice_stat[C_SYS].failover
          && slice_stat[C_SYS].div == failover_div, $sformatf(
          "%s: SYS status %s/%0d failover %0b, expected %s/%0d failover 1", what,
          slice_stat[C_SYS].src.name(), slice_stat[C_SYS].div, slice_stat[C_SYS].failover,
          s.name(), failover_div));
    period = src_period(s) * real'(failover_div);
    rises[C_SYS] = 0;
    wait (rises[C_SYS] >= 3);
    check(last_period[C_SYS] > period * 0.99 && last_period[C_SYS] < period * 1.01, $sformatf(
          "%s: SYS period %0.3f ns, expected %0.3f", what, last_period[C_SYS], period));
  endtask

  task automatic test_sys_loss();
    realtime t0;
    realtime ro_div_period;

    // At the boot divider, as at power-on
    @(posedge ref_clk);
    ro_div <= RO_DIV_BOOT;
    wait (ro_div_reloaded === 1'b1);
    repeat (4) @(posedge ref_clk);
    ro_div_period = src_period(SRC_RO);
    failover_div  = cfg.failover_div;

    // PLL3 stops high under SYS with no loss flag
    write_cfg(C_SYS, SRC_PLL3, 1);
    wait_idle(C_SYS, 2000.0, "SYS on PLL3");
    check_slice(C_SYS, "SYS on PLL3");
    pll_stop_level[3] = 1'b1;
    pll_stop[3]       = 1'b1;
    t0                = $realtime;
    check_sys_resumed(t0, 112.0 * 10.0 + 4.0 * ro_div_period, SRC_RO, "PLL3 lost under SYS");
    pll_stop[3] = 1'b0;
    #200;
    write_cfg(C_SYS, SRC_PLL3, 1);
    wait_idle(C_SYS, 2000.0, "SYS back on PLL3");
    check_slice(C_SYS, "SYS back on PLL3 after a new write");

    // REF stops low while SYS is parked on it: the sequencer clock itself moves to the RO
    @(posedge sys_clk);
    park[C_SYS] <= 1'b1;
    sys_cycles(4);
    wait_idle(C_SYS, 2000.0, "SYS parked");
    check_slice(C_SYS, "SYS parked on REF");
    ref_stop_level = 1'b0;
    ref_stop       = 1'b1;
    t0             = $realtime;
    check_sys_resumed(t0, 400.0 * ro_div_period, SRC_RO, "REF lost under parked SYS");
    ref_stop = 1'b0;
    #2000;
    @(posedge sys_clk);
    park[C_SYS] <= 1'b0;
    sys_cycles(4);
    wait_idle(C_SYS, 5000.0, "SYS unparked");
    check_slice(C_SYS, "SYS unparked after the reference returns");

    // The RO stops low while SYS runs its boot setting on it
    write_cfg(C_SYS, SRC_RO, 1);
    wait_idle(C_SYS, 2000.0, "SYS on RO");
    check_slice(C_SYS, "SYS at its boot setting");
    ro_stop = 1'b1;
    t0      = $realtime;
    check_sys_resumed(t0, 112.0 * 10.0 + 4.0 * 10.0, SRC_REF, "RO lost under SYS");
    ro_stop = 1'b0;
    #500;
    write_cfg(C_SYS, SRC_RO, 1);
    wait_idle(C_SYS, 5000.0, "SYS back on RO");
    check_slice(C_SYS, "SYS back on the RO after a new write");
  endtask

  function automatic void announce(input string name);
    $display("%0.1f ns: %s", $realtime, name);
    $fflush();
  endfunction

  // RESET RELEASE ON THE UNDIVIDED CLOCK
  // A model of a domain reset output: two flops on the slice's undivided clock, released only on an
  // edge where rst_safe was 1. The release time is checked against the generated clock's rises.
  clk_vec_t model_rst_n;
  clk_vec_t model_meta_q;
  clk_vec_t model_out_q;
  realtime  model_release [NUM_CLOCKS];
  realtime  model_gen_rise[NUM_CLOCKS];
  bit       model_on_rise [NUM_CLOCKS];
  int       model_rises   [NUM_CLOCKS];

  for (genvar c = 0; c < NUM_CLOCKS; c++) begin : g_release_model
    always_ff @(posedge slice_clk[c] or negedge model_rst_n[c]) begin
      if (!model_rst_n[c]) begin
        model_meta_q[c] <= 1'b0;
        model_out_q[c]  <= 1'b0;
      end else begin
        model_meta_q[c] <= 1'b1;
        if (rst_safe[c]) model_out_q[c] <= model_meta_q[c];
      end
    end

    always @(posedge gen_clk[c]) begin
      model_rises[c]++;
      model_gen_rise[c] = $realtime;
    end

    // The generated clock's rise of the same time step is seen 1 ps later.
    always @(posedge model_out_q[c]) begin
      model_release[c] = $realtime;
      #0.001;
      model_on_rise[c] = model_gen_rise[c] == model_release[c];
    end
  end

  // The order of a power-up that restores retention: the clocks run under reset during the
  // power-good count and stop again, the reset is released and the restore runs with the clocks
  // gated, then the clocks restart once.
  task automatic test_retention_order();
    int      clocks[3] = '{C_MEMCTL, C_MEMCTL_PHY, C_MEMCTL_CFG};
    clk_src_e sources[3] = '{SRC_PLL2, SRC_PLL2, SRC_REF};
    int      dividers[3][3] = '{'{1, 7, 64}, '{2, 3, 1}, '{64, 1, 3}};
    int      count_before[3];
    realtime t0;
    realtime limit;

    foreach (dividers[round]) begin
      foreach (clocks[i]) write_cfg(clocks[i], sources[i], dividers[round][i]);
      foreach (clocks[i]) wait_idle(clocks[i], 2000.0, "retention order setup");

      // Domain off: clocks gated, resets held
      @(posedge sys_clk);
      stop_req[D_MEMCTL] <= 1'b1;
      wait (clk_stopped[D_MEMCTL] === 1'b1);
      foreach (clocks[i]) model_rst_n[clocks[i]] = 1'b0;

      // Clock run under reset, stopped again as soon as it reads running
      foreach (clocks[i]) count_before[i] = model_rises[clocks[i]];
      @(posedge sys_clk);
      stop_req[D_MEMCTL] <= 1'b0;
      wait (clk_running[D_MEMCTL] === 1'b1);
      @(posedge sys_clk);
      stop_req[D_MEMCTL] <= 1'b1;
      wait (clk_stopped[D_MEMCTL] === 1'b1);
      foreach (clocks[i]) begin
        check(model_rises[clocks[i]] > count_before[i], $sformatf(
              "retention order: clock %0d/%0d gave no pulse under reset", clocks[i],
              dividers[round][i]));
      end

      // Release with the clocks gated: a few undivided periods, no pulse
      #100;
      foreach (clocks[i]) count_before[i] = model_rises[clocks[i]];
      t0 = $realtime;
      foreach (clocks[i]) model_rst_n[clocks[i]] = 1'b1;
      foreach (clocks[i]) begin
        limit = 3.0 * src_period(sources[i]) + 0.1;
        for (int wait_ns = 0; wait_ns < 1000 && model_out_q[clocks[i]] !== 1'b1; wait_ns++) #1;
        #0.01;
        check(model_out_q[clocks[i]] === 1'b1 && model_release[clocks[i]] - t0 <= limit, $sformatf(
              "retention order: clock %0d/%0d released %0.3f ns after the request, limit %0.3f",
              clocks[i], dividers[round][i], model_release[clocks[i]] - t0, limit));
      end
      #200;
      foreach (clocks[i]) begin
        check(model_rises[clocks[i]] == count_before[i], $sformatf(
              "retention order: clock %0d pulsed while gated", clocks[i]));
      end

      // One restart
      @(posedge sys_clk);
      stop_req[D_MEMCTL] <= 1'b0;
      wait (clk_running[D_MEMCTL] === 1'b1);
      foreach (clocks[i]) check_slice(clocks[i], "retention order restart");
    end

    // Release with the clocks running never lands on a divided rising edge
    foreach (dividers[round]) begin
      foreach (clocks[i]) write_cfg(clocks[i], sources[i], dividers[round][i]);
      foreach (clocks[i]) wait_idle(clocks[i], 2000.0, "running release setup");
      repeat (6) begin
        foreach (clocks[i]) model_rst_n[clocks[i]] = 1'b0;
        #($urandom_range(50) + 0.37);
        foreach (clocks[i]) model_rst_n[clocks[i]] = 1'b1;
        #(5.0 * 10.0);
        foreach (clocks[i]) begin
          if (dividers[round][i] > 1) begin
            check(model_out_q[clocks[i]] === 1'b1 && !model_on_rise[clocks[i]],
                  $sformatf("running release of clock %0d/%0d at %0.3f ns", clocks[i],
                            dividers[round][i], model_release[clocks[i]]));
          end
        end
      end
    end
  endtask

  // ABANDONED SWITCH AT EVERY PHASE
  // A switch to a stopped PLL3 with a new divider, abandoned for REF/1 after a varying delay. The
  // divider value can reach the divider's synchronizer just before the undivided clock pauses,
  // and the slice must stay busy until that value has run and been replaced.
  task automatic test_abandon_phases();
    // sys_clk must not run on the PLL that is stopped here
    write_cfg(C_SYS, SRC_RO, 1);
    wait_idle(C_SYS, 1000.0, "abandon phases setup");
    write_cfg(C_HOST, SRC_REF, 1);
    wait_idle(C_HOST, 1000.0, "abandon phases setup");
    pll_stop_level[3] = 1'b0;
    pll_stop[3]       = 1'b1;
    #50;
    for (int step = 0; step < 24; step++) begin
      #(0.7 * real'(step % 7));
      write_cfg(C_HOST, SRC_PLL3, 2 + step % 3);
      sys_cycles(step);
      write_cfg(C_HOST, SRC_REF, 1);
      wait_idle(C_HOST, 2000.0, $sformatf("abandon phase %0d", step));
      check_slice(C_HOST, $sformatf("abandon phase %0d", step));
    end
    pll_stop[3] = 1'b0;
    #100;
  endtask

  // STOPPED SOURCE RESUMING AT THE KILL
  // PLL3 stops low under HOST, which then switches to REF, so the PLL3 leg lingers, is cleared at
  // the first timeout and killed at the second. PLL3 resumes at phases that put its first rising
  // edge up to 2.25 ns before the kill. That pulse must pass whole or not at all, on the
  // undivided and on the generated clock. The kill is timed from the timer flag that starts it,
  // which reaches the sequencer on the third sys_clk edge.
  localparam int unsigned ResumeClock = C_HOST;

  bit      resume_watch_en;
  int      resume_narrow;
  realtime resume_gen_rise;
  realtime resume_mux_rise;

  always @(posedge gen_clk[ResumeClock]) resume_gen_rise = $realtime;
  always @(posedge slice_clk[ResumeClock]) resume_mux_rise = $realtime;

  always @(negedge gen_clk[ResumeClock]) begin
    if (resume_watch_en && $realtime - resume_gen_rise < 2.0 - 0.02) begin
      resume_narrow++;
      $error("resume at the kill: clock %0d high for %0.3f ns", ResumeClock,
             $realtime - resume_gen_rise);
    end
  end

  always @(negedge slice_clk[ResumeClock]) begin
    if (resume_watch_en && $realtime - resume_mux_rise < 2.0 - 0.02) begin
      resume_narrow++;
      $error("resume at the kill: undivided clock %0d high for %0.3f ns", ResumeClock,
             $realtime - resume_mux_rise);
    end
  end

  task automatic test_kill_resume();
    realtime sys_period;
    write_cfg(C_SYS, SRC_RO, 1);
    wait_idle(C_SYS, 1000.0, "kill resume setup");
    sys_period    = src_period(SRC_RO);
    resume_narrow = 0;
    for (int step = 0; step < 9; step++) begin
      write_cfg(ResumeClock, SRC_PLL3, 1);
      wait_idle(ResumeClock, 2000.0, "kill resume setup");
      pll_stop_level[3] = 1'b0;
      pll_stop[3]       = 1'b1;
      #20;
      resume_watch_en = 1'b1;
      write_cfg(ResumeClock, SRC_REF, 1);
      @(posedge u_dut.g_slice[ResumeClock].u_slice.u_ref_timer.second_q);
      repeat (2) @(posedge sys_clk);
      #(sys_period - 0.25 - 0.25 * real'(step));
      pll_stop[3] = 1'b0;
      wait_idle(ResumeClock, 2000.0, $sformatf("kill resume step %0d", step));
      check_slice(ResumeClock, $sformatf("kill resume step %0d", step));
      resume_watch_en = 1'b0;
    end
    check(resume_narrow == 0, $sformatf("resume at the kill: %0d narrow pulses", resume_narrow));
  endtask

  // SWITCH TO A LIVE SOURCE ABANDONED AT EVERY PHASE
  // HOST switches from REF to the running PLL3 and is sent back to REF after 0 to 39 sys_clk
  // cycles, which spans the REF drain and the PLL3 synchronizer. The PLL3 leg must come up and drain through its synchronizer, never be cleared.
  int live_clears;

  always @(posedge u_dut.g_slice[C_HOST].u_slice.u_ctl.clear_q[SRC_PLL3]) live_clears++;

  task automatic test_live_abandon();
    // sys_clk at 450 MHz on PLL3, so that the second write can land between the REF leg reading
    // off and the PLL3 leg reading up
    pll_half[3] = 1.111;
    write_cfg(C_SYS, SRC_PLL3, 1);
    wait_idle(C_SYS, 2000.0, "live abandon setup");
    write_cfg(C_HOST, SRC_REF, 1);
    wait_idle(C_HOST, 1000.0, "live abandon setup");
    live_clears = 0;
    for (int step = 0; step < 40; step++) begin
      #(0.37 * real'(step % 5));
      write_cfg(C_HOST, SRC_PLL3, 1 + step % 3);
      sys_cycles(step);
      write_cfg(C_HOST, SRC_REF, 1);
      wait_idle(C_HOST, 2000.0, $sformatf("live abandon %0d", step));
      check_slice(C_HOST, $sformatf("live abandon %0d", step));
    end
    check(live_clears == 0, $sformatf("live abandon: the PLL3 leg was cleared %0d times",
                                      live_clears));
  endtask

  // THROTTLE APPLIED WITHIN 16 SYS_CLK CYCLES OF THE CRIT SAMPLE
  // The crit sample is taken two sys_clk cycles before throttle_i rises, the later of the two
  // figures the specification gives. From 16 cycles after it, every rising edge of every COMPUTE
  // clock must follow the throttled pattern: it comes exactly two divided periods after the
  // rise before it, whenever that one came.
  localparam int unsigned SampleToThrottle = 2;
  localparam int unsigned ThrottleLimit = 16;

  bit      throttle_watch_en;
  realtime throttle_deadline;
  realtime throttle_period     [NUM_CLOCKS];
  realtime throttle_prev_rise  [NUM_CLOCKS];
  int      throttle_late_rises [NUM_CLOCKS];
  int      throttle_escapes    [NUM_CLOCKS];

  for (genvar c = C_CL0_CORE; c < C_NOC; c++) begin : g_throttle_watch
    always @(posedge gen_clk[c]) begin
      if (throttle_watch_en && $realtime > throttle_deadline) begin
        throttle_late_rises[c]++;
        if ($realtime - throttle_prev_rise[c] < 2.0 * throttle_period[c] - 0.01
            || $realtime - throttle_prev_rise[c] > 2.0 * throttle_period[c] + 0.01) begin
          throttle_escapes[c]++;
          $error("clock %0d: rise at %0.3f ns, %0.3f ns after the one before, deadline %0.3f ns",
                 c, $realtime, $realtime - throttle_prev_rise[c], throttle_deadline);
        end
      end
      throttle_prev_rise[c] = $realtime;
    end
  end

  task automatic test_throttle_applied();
    int      dividers[6] = '{1, 2, 3, 7, 16, 64};
    realtime halves[2] = '{1.111, 5.0};  // COMPUTE PLL at 450 MHz and at 100 MHz
    string   names[2] = '{"450 MHz", "100 MHz"};
    realtime sys_period;
    realtime divided;
    realtime sys_edge;
    int      escapes;
    int      thin;
    int      cases;

    // sys_clk at 450 MHz on PLL3, every COMPUTE clock on PLL0
    @(posedge sys_clk);
    throttle <= 1'b0;
    pll_half[3] = 1.111;
    write_cfg(C_SYS, SRC_PLL3, 1);
    wait_idle(C_SYS, 2000.0, "throttle applied setup");
    @(posedge sys_clk);
    pll_sel <= 1'b0;
    sys_period = src_period(SRC_PLL3);
    cases      = 0;
    escapes    = 0;
    thin       = 0;
    foreach (halves[h]) begin
      pll_half[0] = halves[h];
      foreach (dividers[d]) begin
        for (int c = C_CL0_CORE; c < C_NOC; c++) write_cfg(c, SRC_PLL0, dividers[d]);
        for (int c = C_CL0_CORE; c < C_NOC; c++) begin
          wait_idle(c, 5000.0, "throttle applied setup");
          check(!slice_stat[c].gated, $sformatf("throttle applied: clock %0d runs", c));
          throttle_period[c] = src_period(SRC_PLL0) * real'(dividers[d]);
        end
        divided = src_period(SRC_PLL0) * real'(dividers[d]);
        // Eight crit phases across the divided period of CL0's core clock, each at a sys_clk edge
        for (int phase = 0; phase < 8; phase++) begin
          #(4.0 * divided);
          @(posedge gen_clk[C_CL0_CORE]);
          #((real'(phase) + 0.37) * divided / 8.0);
          @(posedge sys_clk);
          sys_edge = $realtime;
          throttle <= 1'b1;
          throttle_deadline = sys_edge + real'(ThrottleLimit - SampleToThrottle) * sys_period;
          for (int c = C_CL0_CORE; c < C_NOC; c++) begin
            throttle_late_rises[c] = 0;
            throttle_escapes[c]    = 0;
          end
          throttle_watch_en = 1'b1;
          #(throttle_deadline - $realtime + 6.0 * divided + 1.0);
          throttle_watch_en = 1'b0;
          for (int c = C_CL0_CORE; c < C_NOC; c++) begin
            escapes += throttle_escapes[c];
            if (throttle_late_rises[c] < 2) thin++;
          end
          cases++;
          @(posedge sys_clk);
          throttle <= 1'b0;
        end
      end
      check(escapes == 0 && thin == 0, $sformatf(
            "throttle applied at %s: %0d rises escaped the pattern, %0d clock cases with under two rises",
            names[h], escapes, thin));
      $display("FIGURE throttle_applied_%0s_escapes %0d 0", h == 0 ? "450mhz" : "100mhz", escapes);
      escapes = 0;
      thin    = 0;
    end
    check(cases == 2 * 6 * 8, $sformatf("throttle applied: %0d cases", cases));
    pll_half[0] = 1.25;
    pll_half[3] = 2.0;
    #(4.0 * 64.0 * 10.0);
  endtask

  // DROOP STRETCHING
  // The reference model follows every COMPUTE clock edge by edge while a droop case runs. Its
  // inputs are the ports, and from inside the slice the divider's reset, gated flag, running
  // divider and stretching flag and the switch hold's hush, which the ports do not show at the
  // undivided clock.
  localparam int unsigned WatchCore = C_CL0_CORE + 2;  // CL2_CORE
  localparam int unsigned WatchMem = C_CL0_MEM + 2;  // CL2_MEM
  localparam int unsigned WatchCluster = 2;

  bit model_check;
  bit model_record;
  int model_level  [NUM_CLOCKS];
  int model_cap    [NUM_CLOCKS];
  bit model_stretch[NUM_CLOCKS];
  bit model_seen   [NUM_CLOCKS];
  int model_passes [NUM_CLOCKS];
  int model_errors [NUM_CLOCKS];
  int model_decided[NUM_CLOCKS];

  // The stop request and arm reach the slices through one sys_clk register
  dom_vec_t stop_req_reg;
  dom_vec_t stop_arm_reg;

  always @(posedge sys_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      stop_req_reg <= '1;
      stop_arm_reg <= '0;
    end else begin
      stop_req_reg <= stop_req;
      stop_arm_reg <= stop_arm;
    end
  end

  for (genvar c = C_CL0_CORE; c < C_NOC; c++) begin : g_model
    localparam int unsigned Cluster = (c < C_CL0_MEM) ? c - C_CL0_CORE : c - C_CL0_MEM;
    localparam int unsigned Dom = 32'(CLK_DOMAIN[c]);

    logic stop_raw;

    assign stop_raw = stop_req_reg[Dom] | (stop_arm_reg[Dom] & ~qacceptn[Dom]);

    shp_stretch_model u_model (
      .clk_i     (slice_clk[c]),
      .rst_ni    (u_dut.g_slice[c].u_slice.mux_rst_n),
      .out_i     (gen_clk[c]),
      .rst_safe_i(rst_safe[c]),
      .gated_i   (u_dut.g_slice[c].u_slice.div_gated),
      .div_i     (u_dut.g_slice[c].u_slice.div_run),
      .droop_i   (droop[Cluster]),
      .en_i      (droop_cfg.en[Cluster]),
      .hold_i    (droop_cfg.hold),
      .step_i    (droop_cfg.step),
      .cap_i     (cap_level[Cluster]),
      .throttle_i(throttle),
      .stop_i    (stop_raw),
      .hush_i    (u_dut.g_slice[c].u_slice.hush),
      .stretch_i (u_dut.g_slice[c].u_slice.stretch_run),
      .check_i   (model_check),
      .record_i  (model_record && (c == WatchCore || c == WatchMem)),
      .level_o   (model_level[c]),
      .cap_o     (model_cap[c]),
      .stretch_o (model_stretch[c]),
      .seen_o    (model_seen[c]),
      .passes_o  (model_passes[c]),
      .errors_o  (model_errors[c]),
      .decided_o (model_decided[c])
    );
  end

  int model_errors_seen;


  task automatic model_verdict(input string what);
    int total;
    int decided;
    total   = 0;
    decided = 0;
    for (int c = C_CL0_CORE; c < C_NOC; c++) begin
      total += model_errors[c];
      decided += model_decided[c];
    end
    check(total == model_errors_seen && decided > 0, $sformatf(
          "%s: %0d COMPUTE edges or flags differ from the model", what, total - model_errors_seen));
    model_errors_seen = total;
  endtask

  // STRETCH FLAGS
  // stretch_o[n] is the OR of the stretching flags of CLn_CORE and CLn_MEM through a synchronizer
  // and a register, so it must agree with the models once their OR has held for five cycles.
  int stretch_errors;
  int flag_held[NUM_CLUSTERS];
  bit flag_last[NUM_CLUSTERS];

  always @(posedge sys_clk) begin
    for (int n = 0; n < NUM_CLUSTERS; n++) begin
      bit flag;
      flag         = model_stretch[C_CL0_CORE+n] || model_stretch[C_CL0_MEM+n];
      flag_held[n] = (flag == flag_last[n]) ? flag_held[n] + 1 : 0;
      flag_last[n] = flag;
      if (model_check && flag_held[n] >= 5 && stretch[n] !== flag) begin
        stretch_errors++;
        $error("stretch_o[%0d] is %0b while both slices have read %0b for %0d cycles", n,
               stretch[n], flag, flag_held[n]);
      end
    end
  end

  // CLOCK GAPS
  // Longest low phase of each COMPUTE clock while the gap watch runs
  bit      gap_watch;
  realtime gap_longest[NUM_CLOCKS];

  for (genvar c = C_CL0_CORE; c < C_NOC; c++) begin : g_gap
    always @(posedge gen_clk[c]) begin
      if (gap_watch && $realtime - last_fall[c] > gap_longest[c]) begin
        gap_longest[c] = $realtime - last_fall[c];
      end
    end
  end

  task automatic set_droop_cfg(input cl_vec_t en, input int hold, input int step);
    @(posedge sys_clk);
    droop_cfg <= '{en: en, hold: DROOP_HOLD_W'(hold), step: DROOP_STEP_W'(step)};
    sys_cycles(8);
  endtask

  task automatic compute_dividers(input int core_div, input int mem_div);
    for (int c = C_CL0_CORE; c < C_CL0_MEM; c++) write_cfg(c, SRC_PLL0, core_div);
    for (int c = C_CL0_MEM; c < C_NOC; c++) write_cfg(c, SRC_PLL0, mem_div);
    for (int c = C_CL0_CORE; c < C_NOC; c++) wait_idle(c, 5000.0, "droop setup");
  endtask

  // A release level counts once the caught droop is gone, an idle slice once 7 edges have passed
  task automatic wait_level(input int c, input int level, input bit idle, input string what);
    realtime t0;
    bit      reached;
    t0 = $realtime;
    do begin
      @(negedge slice_clk[c]);
      reached = model_level[c] == level && (level == 0 || !model_seen[c])
              && (!idle || model_passes[c] == 7);
    end while (!reached && $realtime - t0 < 40000.0);
    check(reached, $sformatf("%s: clock %0d reached level %0d", what, c, level));
  endtask

  // Edges of a watched clock that pass two in a row with the first at or after from_t and the
  // second by to_t
  function automatic int pass_pairs(input bit mem, input realtime from_t, input realtime to_t);
    int pairs;
    pairs = 0;
    if (mem) begin
      for (int i = 1; i < g_model[WatchMem].u_model.edge_time.size(); i++) begin
        if (g_model[WatchMem].u_model.edge_passed[i-1] && g_model[WatchMem].u_model.edge_passed[i]
            && g_model[WatchMem].u_model.edge_time[i-1] >= from_t
            && g_model[WatchMem].u_model.edge_time[i] <= to_t) begin
          pairs++;
        end
      end
    end else begin
      for (int i = 1; i < g_model[WatchCore].u_model.edge_time.size(); i++) begin
        if (g_model[WatchCore].u_model.edge_passed[i-1]
            && g_model[WatchCore].u_model.edge_passed[i]
            && g_model[WatchCore].u_model.edge_time[i-1] >= from_t
            && g_model[WatchCore].u_model.edge_time[i] <= to_t) begin
          pairs++;
        end
      end
    end
    return pairs;
  endfunction

  function automatic int removed_in(input bit mem, input realtime from_t, input realtime to_t);
    int removed;
    removed = 0;
    if (mem) begin
      foreach (g_model[WatchMem].u_model.edge_time[i]) begin
        if (g_model[WatchMem].u_model.edge_time[i] >= from_t
            && g_model[WatchMem].u_model.edge_time[i] <= to_t
            && !g_model[WatchMem].u_model.edge_passed[i]) begin
          removed++;
        end
      end
    end else begin
      foreach (g_model[WatchCore].u_model.edge_time[i]) begin
        if (g_model[WatchCore].u_model.edge_time[i] >= from_t
            && g_model[WatchCore].u_model.edge_time[i] <= to_t
            && !g_model[WatchCore].u_model.edge_passed[i]) begin
          removed++;
        end
      end
    end
    return removed;
  endfunction

  task automatic clear_watch();
    g_model[WatchCore].u_model.clear_results();
    g_model[WatchMem].u_model.clear_results();
  endtask

  // ATTACK
  // CL2's droop at every undivided cycle of CL2_CORE's divided period up to divide 3, and at four
  // phases at 16 and 64, from no stretch, from the hold of the deepest level and from level 3
  // (at 64 from the last two only). Both CL2 clocks must let no two edges in a row pass from
  // D + 2 undivided periods after the droop until it falls, and no other cluster may lose an
  // edge. The divider testbench covers every phase and level.
  task automatic test_droop_attack();
    int      core_divs[5] = '{1, 2, 3, 16, 64};
    int      mem_divs[5] = '{3, 1, 2, 1, 16};
    int      levels[3] = '{0, 7, 3};
    realtime period;
    realtime t0;
    realtime t1;
    int      bad;
    int      cases;
    bad   = 0;
    cases = 0;
    set_droop_cfg('1, 2, 8);
    foreach (core_divs[d]) begin
      int n;
      int m;
      int stride;
      n      = core_divs[d];
      m      = mem_divs[d];
      stride = (n >= 16) ? n / 4 : 1;
      compute_dividers(n, m);
      period = src_period(SRC_PLL0);
      model_check  = 1'b1;
      model_record = 1'b1;
      foreach (levels[l]) begin
        if (n == 64 && levels[l] == 0) continue;
        for (int phase = 0; phase < n || phase < 3; phase += stride) begin
          int widest;
          widest = (n > m) ? n : m;
          if (levels[l] == 0) begin
            wait_level(WatchCore, 0, 1'b1, "droop attack");
            wait_level(WatchMem, 0, 1'b1, "droop attack");
          end else begin
            if (model_level[WatchCore] < levels[l] || model_seen[WatchCore]) begin
              @(posedge gen_clk[WatchCore]);
              #(0.29 * period);
              droop[WatchCluster] = 1'b1;
              #(real'(2 * widest + 3) * period);
              droop[WatchCluster] = 1'b0;
            end
            wait_level(WatchCore, levels[l], 1'b0, "droop attack");
          end
          @(posedge gen_clk[WatchCore]);
          #((real'(phase % n) + 0.13 + 0.1 * real'(phase % 7)) * period);
          clear_watch();
          droop[WatchCluster] = 1'b1;
          t0 = $realtime;
          #(real'(3 * widest + 6) * period);
          droop[WatchCluster] = 1'b0;
          t1 = $realtime;
          #(4.0 * period);
          if (pass_pairs(1'b0, t0 + real'(n + 2) * period, t1) != 0
              || pass_pairs(1'b1, t0 + real'(m + 2) * period, t1) != 0) begin
            bad++;
            $error("droop attack, CL2 at dividers %0d and %0d, level %0d, phase %0d: two edges passed",
                   n, m, levels[l], phase);
          end
          cases++;
        end
      end
      model_record = 1'b0;
      wait_level(WatchCore, 0, 1'b1, "droop attack");
      wait_level(WatchMem, 0, 1'b1, "droop attack");
      model_verdict($sformatf("droop attack at dividers %0d and %0d", n, m));
      model_check = 1'b0;
    end
    check(bad == 0, $sformatf("droop attack: %0d of %0d cases let two edges pass", bad, cases));
  endtask

  // SHORT DROOPS, RELEASE AND THE CLUSTER FLAG
  task automatic test_droop_release();
    int      dividers[2] = '{1, 16};
    realtime period;
    realtime t0;
    realtime t1;
    realtime rise;
    int      missed;
    missed = 0;
    set_droop_cfg('1, 4, 9);
    foreach (dividers[d]) begin
      compute_dividers(dividers[d], dividers[d]);
      period      = src_period(SRC_PLL0);
      model_check = 1'b1;

      // Droops shorter than an undivided period on every cluster at once, at eight phases
      for (int phase = 0; phase < 8; phase++) begin
        wait_level(WatchCore, 0, 1'b1, "short droop");
        @(posedge gen_clk[WatchCore]);
        #((0.11 + 0.12 * real'(phase)) * period);
        model_record = 1'b1;
        clear_watch();
        t0 = $realtime;
        droop = '1;
        #(0.4 * period);
        droop = '0;
        #(real'(6 * dividers[d]) * period);
        if (removed_in(1'b0, t0, $realtime) == 0 || removed_in(1'b1, t0, $realtime) == 0) missed++;
        model_record = 1'b0;
      end

      // One release on CL2 with the cluster flag timed in sys_clk cycles
      wait_level(WatchCore, 0, 1'b1, "release");
      wait_level(WatchMem, 0, 1'b1, "release");
      wait (stretch[WatchCluster] === 1'b0);
      @(posedge sys_clk);
      #(0.3);
      droop[WatchCluster] = 1'b1;
      t0 = $realtime;
      wait (stretch[WatchCluster] === 1'b1);
      rise = $realtime - t0;
      #(real'(4 * dividers[d]) * period);
      droop[WatchCluster] = 1'b0;
      t1 = $realtime;
      wait (stretch[WatchCluster] === 1'b0);
      check(rise <= 3.0 * period + 5.0 * src_period(SRC_PLL3) + 0.1, $sformatf(
            "release at divider %0d: cluster flag rose %0.3f ns after the droop", dividers[d], rise));
      $display("FIGURE droop_flag_rise_div%0d_ns %0.3f -", dividers[d], rise);
      $display("FIGURE droop_release_div%0d_ns %0.3f -", dividers[d], $realtime - t1);
      wait_level(WatchCore, 0, 1'b1, "release");
      model_verdict($sformatf("short droops and release at divider %0d", dividers[d]));
      model_check = 1'b0;
    end
    check(missed == 0, $sformatf("short droops: %0d not stretched on CL2", missed));
  endtask

  // THROTTLE, STOP, EN, HOLD AND STEP
  task automatic test_droop_mix();
    realtime period;
    int      count;
    compute_dividers(2, 3);
    period = src_period(SRC_PLL0);
    set_droop_cfg('1, 3, 8);
    model_check = 1'b1;

    // Throttle on all clusters with droops on half of them, dropped in the release
    @(posedge sys_clk);
    throttle <= 1'b1;
    #(20.0 * period + 0.37);
    droop = 8'h55;
    #(30.0 * period);
    droop = '0;
    #(10.0 * period);
    @(posedge sys_clk);
    throttle <= 1'b0;
    wait_level(WatchCore, 0, 1'b1, "throttle mix");

    // A droop while the cluster's clocks are stopped, and a stop in the middle of a release
    @(posedge sys_clk);
    stop_req[D_CL0+WatchCluster] <= 1'b1;
    stop_req[D_CL0_MEM+WatchCluster] <= 1'b1;
    wait (clk_stopped[D_CL0+WatchCluster] === 1'b1 && clk_stopped[D_CL0_MEM+WatchCluster] === 1'b1);
    #(0.41 * period);
    droop[WatchCluster] = 1'b1;
    #(0.5 * period);
    droop[WatchCluster] = 1'b0;
    #(10.0 * period);
    @(posedge sys_clk);
    stop_req[D_CL0+WatchCluster] <= 1'b0;
    stop_req[D_CL0_MEM+WatchCluster] <= 1'b0;
    wait_level(WatchCore, 4, 1'b0, "stop in a release");
    @(posedge sys_clk);
    stop_req[D_CL0+WatchCluster] <= 1'b1;
    #(40.0 * period);
    @(posedge sys_clk);
    stop_req[D_CL0+WatchCluster] <= 1'b0;
    wait_level(WatchCore, 0, 1'b1, "stop in a release");

    // EN of CL2 cleared in a droop that stays high: the stretch releases and the rate comes back
    droop[WatchCluster] = 1'b1;
    #(30.0 * period);
    set_droop_cfg(8'hFB, 3, 8);
    wait_level(WatchCore, 0, 1'b1, "EN cleared");
    wait_level(WatchMem, 0, 1'b1, "EN cleared");
    clear_figures();
    #(200.0 * period);
    count = rises[WatchCore];
    check(count >= 99 && count <= 101 && stretch[WatchCluster] === 1'b0, $sformatf(
          "EN cleared: CL2_CORE gave %0d of 100 edges with the droop high", count));
    droop[WatchCluster] = 1'b0;

    // HOLD and STEP written in the middle of a stretch
    set_droop_cfg('1, 3, 8);
    droop = '1;
    #(12.0 * period);
    @(posedge sys_clk);
    droop_cfg.hold <= DROOP_HOLD_W'(10);
    #(12.0 * period);
    droop = '0;
    wait_level(WatchCore, 5, 1'b0, "STEP written");
    @(posedge sys_clk);
    droop_cfg.step <= DROOP_STEP_W'(11);
    wait_level(WatchCore, 0, 1'b1, "STEP written");
    model_verdict("droop with throttle, stop, EN, HOLD and STEP");
    model_check = 1'b0;
    set_droop_cfg('1, 3, 8);
  endtask

  // DROOP IN A PAIR MOVE
  // Every COMPUTE clock at divide 1 moves between a 400 MHz and a 450 MHz PLL while droops land at
  // every point of the switch. No clock may stay low longer than four periods of the slower PLL,
  // and the model, which sees the slice's hush, must agree on every edge.
  task automatic test_droop_switch();
    realtime slow;
    realtime offset;
    realtime worst;
    int      cases;
    int      over;
    pll_half[0] = 1.25;
    pll_half[1] = 1.111;
    slow        = 2.5;
    pll_half[3] = 1.111;
    write_cfg(C_SYS, SRC_PLL3, 1);
    wait_idle(C_SYS, 2000.0, "droop switch setup");
    compute_dividers(1, 1);
    set_droop_cfg('1, 2, 8);
    model_check = 1'b1;
    worst = 0.0;
    cases = 0;
    over  = 0;
    for (int step = 0; step < 48; step++) begin
      offset = -12.0 + 1.13 * real'(step);
      for (int c = C_CL0_CORE; c < C_NOC; c++) gap_longest[c] = 0.0;
      @(posedge sys_clk);
      gap_watch = 1'b1;
      if (offset < 0.0) begin
        droop = (step % 3 == 0) ? 8'hFF : 8'h0F;
        #(-offset);
        @(posedge sys_clk);
        pll_sel <= ~pll_sel;
      end else begin
        pll_sel <= ~pll_sel;
        #(offset + 0.05);
        droop = (step % 3 == 0) ? 8'hFF : 8'hF0;
      end
      if (step % 2 == 1) begin
        #(0.7);
        droop = '0;
      end
      #(60.0);
      droop = '0;
      for (int c = C_CL0_CORE; c < C_NOC; c++) wait_idle(c, 2000.0, "droop switch");
      #(20.0);
      gap_watch = 1'b0;
      for (int c = C_CL0_CORE; c < C_NOC; c++) begin
        if (gap_longest[c] > worst) worst = gap_longest[c];
        if (gap_longest[c] > 4.0 * slow + 0.01) over++;
      end
      cases++;
      wait_level(WatchCore, 0, 1'b0, "droop switch");
    end
    check(over == 0 && cases == 48, $sformatf(
          "droop in a pair move: %0d clock gaps over 4 slow periods in %0d moves, longest %0.3f ns",
          over, cases, worst));
    $display("FIGURE droop_switch_gap_ns %0.3f %0.3f", worst, 4.0 * slow);
    model_verdict("droop in a pair move");
    model_check = 1'b0;
    pll_half[0] = 1.25;
    pll_half[1] = 1.5;
    pll_half[3] = 2.0;
    #(200.0);
  endtask

  // POWER CAPPING
  // A cap level k removes one divided edge of every 9 - k on both clocks of its cluster. The
  // models check every COMPUTE edge, and each case adds the rates, gaps, latency and flags of the
  // specification.
  bit cap_flag_watch;
  int cap_flag_errors;

  always @(posedge sys_clk) begin
    if (cap_flag_watch && stretch !== '0) begin
      cap_flag_errors++;
      if (cap_flag_errors <= 10) $error("stretch_o %b under a cap alone", stretch);
    end
  end

  task automatic set_caps(input cap_level_vec_t levels);
    @(posedge sys_clk);
    cap_level <= levels;
  endtask

  function automatic cap_level_vec_t rotated_caps(input int shift);
    cap_level_vec_t levels;
    for (int n = 0; n < NUM_CLUSTERS; n++) levels[n] = PCAP_LEVEL_W'((n + shift) % 8);
    return levels;
  endfunction

  // Removals of a watched clock from from_t to to_t: their count, the shortest and longest
  // distance in edges from one to the next, and removals right after a removal
  task automatic watch_gaps(input bit mem, input realtime from_t, input realtime to_t,
                            output int removals, output int shortest, output int longest,
                            output int doubles);
    realtime times [$];
    bit      passed[$];
    int      last;
    if (mem) begin
      times  = g_model[WatchMem].u_model.edge_time;
      passed = g_model[WatchMem].u_model.edge_passed;
    end else begin
      times  = g_model[WatchCore].u_model.edge_time;
      passed = g_model[WatchCore].u_model.edge_passed;
    end
    removals = 0;
    shortest = 1000;
    longest  = 0;
    doubles  = 0;
    last     = -1;
    foreach (times[i]) begin
      if (times[i] < from_t || times[i] > to_t || passed[i]) continue;
      removals++;
      if (last >= 0) begin
        if (i - last < shortest) shortest = i - last;
        if (i - last > longest) longest = i - last;
      end
      if (i > 0 && !passed[i-1]) doubles++;
      last = i;
    end
  endtask

  // EVERY LEVEL
  // Every cluster runs another level, rotated between rounds, so each level runs at each pair of
  // dividers. Each COMPUTE clock must give (8 - k) / (9 - k) of its edges within two, CL2's
  // removals must be exactly 9 - k edges apart, and no stretching flag may rise.
  task automatic test_cap_levels();
    int      core_divs[5] = '{1, 2, 3, 16, 64};
    int      mem_divs[5] = '{3, 1, 2, 1, 16};
    realtime period;
    realtime window;
    realtime t0;
    int      bad;
    bad = 0;
    set_droop_cfg('1, 3, 8);
    period = src_period(SRC_PLL0);
    foreach (core_divs[d]) begin
      int n;
      int m;
      int widest;
      n      = core_divs[d];
      m      = mem_divs[d];
      widest = (n > m) ? n : m;
      compute_dividers(n, m);
      model_check = 1'b1;
      for (int r = 0; r < ((widest >= 16) ? 2 : 8); r++) begin
        cap_level_vec_t levels;
        levels = rotated_caps(r * 3 + d);
        set_caps(levels);
        #(real'(8 + 18 * widest) * period);
        clear_watch();
        clear_figures();
        model_record   = 1'b1;
        cap_flag_watch = 1'b1;
        t0             = $realtime;
        window         = real'(72 * widest) * period;
        #(window);
        model_record   = 1'b0;
        cap_flag_watch = 1'b0;
        for (int c = C_CL0_CORE; c < C_NOC; c++) begin
          int  k;
          int  div;
          real edges;
          real expected;
          k        = int'(levels[(c < C_CL0_MEM) ? c - C_CL0_CORE : c - C_CL0_MEM]);
          div      = (c < C_CL0_MEM) ? n : m;
          edges    = window / (real'(div) * period);
          expected = (k == 0) ? edges : edges * real'(8 - k) / real'(9 - k);
          if (real'(rises[c]) < expected - 2.0 || real'(rises[c]) > expected + 2.0) begin
            bad++;
            $error("cap %0d on clock %0d at divider %0d: %0d rises, expected %0.1f", k, c, div,
                   rises[c], expected);
          end
        end
        for (int w = 0; w < 2; w++) begin
          int removals;
          int shortest;
          int longest;
          int doubles;
          int k;
          k = int'(levels[WatchCluster]);
          watch_gaps(w == 1, t0, $realtime, removals, shortest, longest, doubles);
          if ((k == 0 && removals != 0) || (k != 0 && (removals < 3 || shortest != 9 - k
                                                       || longest != 9 - k || doubles != 0))) begin
            bad++;
            $error("cap %0d on CL2_%s at dividers %0d and %0d: %0d removals, gaps %0d to %0d", k,
                   w == 1 ? "MEM" : "CORE", n, m, removals, shortest, longest);
          end
        end
      end
      model_verdict($sformatf("cap levels at dividers %0d and %0d", n, m));
      model_check = 1'b0;
    end
    check(bad == 0 && cap_flag_errors == 0, $sformatf(
          "cap levels: %0d rates or patterns wrong, %0d flag errors", bad, cap_flag_errors));
    set_caps('0);
  endtask

  // LATENCY
  // CL2's level changes on a sys_clk edge S. The first divided edge of each CL2 clock at or after
  // E1 + 4 undivided periods, E1 being the first undivided edge of that slice after S, runs the
  // new level, and every edge before it the old one. From none to 7 that edge is removed.
  task automatic test_cap_latency();
    int      core_divs[2] = '{1, 3};
    int      mem_divs[2] = '{3, 1};
    realtime period;
    realtime worst[2];
    int      bad;
    bad = 0;
    set_droop_cfg('0, 3, 8);
    period = src_period(SRC_PLL0);
    foreach (core_divs[d]) begin
      compute_dividers(core_divs[d], mem_divs[d]);
      model_check = 1'b1;
      worst = '{0.0, 0.0};
      for (int phase = 0; phase < 12; phase++) begin
        realtime sys_edge;
        realtime first_edge[2];
        cap_level_vec_t levels;
        levels = '0;
        set_caps(levels);
        #(real'(16 + 8 * 3) * period + 0.37 * real'(phase));
        clear_watch();
        model_record = 1'b1;
        levels[WatchCluster] = 3'd7;
        @(posedge sys_clk);
        sys_edge = $realtime;
        cap_level <= levels;
        fork
          begin
            #(0.001);
            @(posedge slice_clk[WatchCore]);
            first_edge[0] = $realtime;
          end
          begin
            #(0.001);
            @(posedge slice_clk[WatchMem]);
            first_edge[1] = $realtime;
          end
        join
        #(real'(8 + 3 * 3) * period);
        model_record = 1'b0;
        for (int w = 0; w < 2; w++) begin
          realtime times [$];
          bit      passed[$];
          realtime due;
          realtime first_removed;
          bit      early;
          if (w == 1) begin
            times  = g_model[WatchMem].u_model.edge_time;
            passed = g_model[WatchMem].u_model.edge_passed;
          end else begin
            times  = g_model[WatchCore].u_model.edge_time;
            passed = g_model[WatchCore].u_model.edge_passed;
          end
          due           = first_edge[w] + 4.0 * period - 0.01;
          first_removed = -1.0;
          early         = 1'b0;
          foreach (times[i]) begin
            if (times[i] <= sys_edge) continue;
            if (times[i] < due && !passed[i]) early = 1'b1;
            if (times[i] >= due && first_removed < 0.0) begin
              first_removed = passed[i] ? 0.0 : times[i];
            end
          end
          if (early || first_removed <= 0.0) begin
            bad++;
            $error("cap change on CL2_%s at dividers %0d and %0d, phase %0d: %s",
                   w == 1 ? "MEM" : "CORE", core_divs[d], mem_divs[d], phase,
                   early ? "removal before E1 + 4 periods" : "first edge from E1 + 4 not removed");
          end else if ((first_removed - first_edge[w]) / period > worst[w]) begin
            worst[w] = (first_removed - first_edge[w]) / period;
          end
        end
      end
      $display("FIGURE cap_change_core_div%0d_periods %0.2f %0d", core_divs[d], worst[0],
               core_divs[d] + 3);
      $display("FIGURE cap_change_mem_div%0d_periods %0.2f %0d", mem_divs[d], worst[1],
               mem_divs[d] + 3);
      model_verdict($sformatf("cap change at dividers %0d and %0d", core_divs[d], mem_divs[d]));
      model_check = 1'b0;
    end
    check(bad == 0, $sformatf("cap change latency: %0d cases wrong", bad));
    set_caps('0);
  endtask

  // CAP AND DROOP
  // Under a cap the attack bound holds on both CL2 clocks, the cluster flag rises with the droop
  // and falls once the release has reached the cap, which then holds its own pattern. At cap 7
  // the droop changes no edge and the flag stays low. Every other cluster keeps its pattern.
  task automatic test_cap_droop();
    int      core_divs[2] = '{1, 16};
    int      mem_divs[2] = '{3, 1};
    int      caps[3] = '{2, 5, 7};
    realtime period;
    int      bad;
    bad = 0;
    set_droop_cfg('1, 3, 8);
    period = src_period(SRC_PLL0);
    foreach (core_divs[d]) begin
      int n;
      int m;
      int widest;
      n      = core_divs[d];
      m      = mem_divs[d];
      widest = (n > m) ? n : m;
      compute_dividers(n, m);
      model_check = 1'b1;
      foreach (caps[c]) begin
        cap_level_vec_t levels;
        realtime        t0;
        realtime        t1;
        bit             rose;
        int             removals;
        int             shortest;
        int             longest;
        int             doubles;
        levels = rotated_caps(d + c);
        levels[WatchCluster] = PCAP_LEVEL_W'(caps[c]);
        set_caps(levels);
        #(real'(8 + 18 * widest) * period);
        wait_level(WatchCore, 0, 1'b0, "cap and droop");
        clear_watch();
        model_record = 1'b1;
        @(posedge gen_clk[WatchCore]);
        #(0.41 * period);
        droop[WatchCluster] = 1'b1;
        t0   = $realtime;
        rose = 1'b0;
        fork
          begin
            #(real'(3 * widest + 6) * period);
          end
          begin
            wait (stretch[WatchCluster] === 1'b1);
            rose = 1'b1;
          end
        join_any
        disable fork;
        droop[WatchCluster] = 1'b0;
        t1 = $realtime;
        if (pass_pairs(1'b0, t0 + real'(n + 2) * period, t1) != 0
            || pass_pairs(1'b1, t0 + real'(m + 2) * period, t1) != 0) begin
          bad++;
          $error("cap %0d and droop at dividers %0d and %0d: two edges passed", caps[c], n, m);
        end
        if (caps[c] == 7) begin
          #(real'((3 + 6 * 8 + 8) * widest) * period);
          if (rose || stretch[WatchCluster] !== 1'b0) begin
            bad++;
            $error("cap 7 and droop at dividers %0d and %0d: cluster flag rose", n, m);
          end
        end else begin
          if (!rose) wait (stretch[WatchCluster] === 1'b1);
          wait (stretch[WatchCluster] === 1'b0);
          #(real'(4 * (9 - caps[c]) * widest) * period);
        end
        model_record = 1'b0;
        for (int w = 0; w < 2; w++) begin
          watch_gaps(w == 1, $realtime - real'(3 * (9 - caps[c]) * widest) * period, $realtime,
                     removals, shortest, longest, doubles);
          if (removals < 2 || shortest != 9 - caps[c] || longest != 9 - caps[c]) begin
            bad++;
            $error("cap %0d after a droop on CL2_%s at dividers %0d and %0d: gaps %0d to %0d",
                   caps[c], w == 1 ? "MEM" : "CORE", n, m, shortest, longest);
          end
          watch_gaps(w == 1, 0.0, $realtime, removals, shortest, longest, doubles);
          if (doubles != 0) begin
            bad++;
            $error("cap %0d and droop on CL2_%s: two removals in a row", caps[c],
                   w == 1 ? "MEM" : "CORE");
          end
        end
      end
      model_verdict($sformatf("cap and droop at dividers %0d and %0d", n, m));
      model_check = 1'b0;
    end
    check(bad == 0, $sformatf("cap and droop: %0d cases wrong", bad));
    set_caps('0);
  endtask

  // CAP AND THROTTLE
  // The throttle removes every other edge of every COMPUTE clock whatever its cap, and each
  // cluster's pattern comes back when it drops.
  task automatic test_cap_throttle();
    realtime period;
    realtime t0;
    int      removals;
    int      shortest;
    int      longest;
    int      doubles;
    int      bad;
    bad = 0;
    compute_dividers(2, 3);
    set_droop_cfg('1, 3, 8);
    period = src_period(SRC_PLL0);
    model_check = 1'b1;
    for (int r = 0; r < 3; r++) begin
      cap_level_vec_t levels;
      levels = rotated_caps(3 * r + 1);
      set_caps(levels);
      #(real'(8 + 18 * 3) * period);
      clear_watch();
      model_record = 1'b1;
      @(posedge sys_clk);
      throttle <= 1'b1;
      #(real'(8 + 4 * 3) * period);
      t0 = $realtime;
      #(real'(12 * 3) * period);
      for (int w = 0; w < 2; w++) begin
        watch_gaps(w == 1, t0, $realtime, removals, shortest, longest, doubles);
        if (removals < 5 || shortest != 2 || longest != 2) begin
          bad++;
          $error("throttle under cap %0d on CL2_%s: gaps %0d to %0d", levels[WatchCluster],
                 w == 1 ? "MEM" : "CORE", shortest, longest);
        end
      end
      @(posedge sys_clk);
      throttle <= 1'b0;
      #(real'(8 + 9 * 3) * period);
      t0 = $realtime;
      #(real'(4 * 9 * 3) * period);
      model_record = 1'b0;
      for (int w = 0; w < 2; w++) begin
        int k;
        k = int'(levels[WatchCluster]);
        watch_gaps(w == 1, t0, $realtime, removals, shortest, longest, doubles);
        if ((k == 0 && removals != 0)
            || (k != 0 && (removals < 2 || shortest != 9 - k || longest != 9 - k))) begin
          bad++;
          $error("cap %0d after the throttle on CL2_%s: gaps %0d to %0d", k,
                 w == 1 ? "MEM" : "CORE", shortest, longest);
        end
        watch_gaps(w == 1, 0.0, $realtime, removals, shortest, longest, doubles);
        if (doubles != 0) bad++;
      end
    end
    model_verdict("cap and throttle");
    model_check = 1'b0;
    check(bad == 0, $sformatf("cap and throttle: %0d cases wrong", bad));
    set_caps('0);
  endtask

  // CAP IN A PAIR MOVE
  // Every COMPUTE clock at divide 1 under a cap moves between a 400 MHz and a 450 MHz PLL at
  // phases that step through the cap pattern. No clock may stay low longer than four periods of
  // the slower PLL, and the models, which see each slice's hush, must agree on every edge.
  task automatic test_cap_switch();
    realtime slow;
    realtime worst;
    int      cases;
    int      over;
    pll_half[0] = 1.25;
    pll_half[1] = 1.111;
    slow        = 2.5;
    pll_half[3] = 1.111;
    write_cfg(C_SYS, SRC_PLL3, 1);
    wait_idle(C_SYS, 2000.0, "cap switch setup");
    compute_dividers(1, 1);
    set_droop_cfg('1, 2, 8);
    model_check = 1'b1;
    worst = 0.0;
    cases = 0;
    over  = 0;
    for (int step = 0; step < 24; step++) begin
      set_caps(rotated_caps(step));
      #(20.0 + 0.53 * real'(step));
      for (int c = C_CL0_CORE; c < C_NOC; c++) gap_longest[c] = 0.0;
      @(posedge sys_clk);
      gap_watch = 1'b1;
      pll_sel <= ~pll_sel;
      #(40.0);
      for (int c = C_CL0_CORE; c < C_NOC; c++) wait_idle(c, 2000.0, "cap switch");
      #(20.0);
      gap_watch = 1'b0;
      for (int c = C_CL0_CORE; c < C_NOC; c++) begin
        if (gap_longest[c] > worst) worst = gap_longest[c];
        if (gap_longest[c] > 4.0 * slow + 0.01) over++;
      end
      cases++;
    end
    check(over == 0 && cases == 24, $sformatf(
          "cap in a pair move: %0d clock gaps over 4 slow periods in %0d moves, longest %0.3f ns",
          over, cases, worst));
    $display("FIGURE cap_switch_gap_ns %0.3f %0.3f", worst, 4.0 * slow);
    model_verdict("cap in a pair move");
    model_check = 1'b0;
    set_caps('0);
    pll_half[0] = 1.25;
    pll_half[1] = 1.5;
    pll_half[3] = 2.0;
    #(200.0);
  endtask

  // SEQUENCE
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    errors           = 0;
    checks           = 0;
    pulse_violations = 0;
    pulse_check_en   = 1'b0;
    min_pulse        = 1.111 - 0.02;
    ro_stop          = 1'b0;
    ref_stop         = 1'b0;
    ref_stop_level   = 1'b0;
    pll_stop         = '0;
    pll_stop_level   = '0;
    resume_watch_en  = 1'b0;
    // The resets fall just after time 0, before the first clock edge, so every asynchronous
    // reset sees an edge also when the design starts from random two-state values.
    aon_rst_n        = 1'b1;
    core_rst_n       = 1'b1;
    ro_div           = RO_DIV_BOOT;
    cold_rst         = 1'b0;
    cfg              = '0;
    failover_div     = FAILOVER_DIV_RESET;
    cfg.failover_div = failover_div;
    src_fail         = '0;
    gen_fail         = '0;
    park             = '0;
    pll_sel          = 1'b0;
    throttle         = 1'b0;
    droop            = '0;
    droop_cfg        = '{en: '0, hold: DROOP_HOLD_RESET, step: DROOP_STEP_RESET};
    cap_level        = '0;
    cap_flag_watch   = 1'b0;
    cap_flag_errors  = 0;
    model_check      = 1'b0;
    model_record     = 1'b0;
    model_errors_seen = 0;
    stretch_errors   = 0;
    gap_watch        = 1'b0;
    foreach (flag_held[n]) begin
      flag_held[n] = 0;
      flag_last[n] = 1'b0;
    end
    stop_req         = '1;
    stop_arm         = '0;
    qacceptn         = '1;
    for (int c = 0; c < NUM_CLOCKS; c++) begin
      model_src[c] = SRC_RO;
      model_div[c] = DIV_W'(1);
    end
    for (int c = 0; c < NumOut; c++) begin
      last_rise[c] = 0.0;
      last_fall[c] = 0.0;
    end
    model_rst_n = '1;
    for (int c = 0; c < NUM_CLOCKS; c++) begin
      model_release[c]  = 0.0;
      model_gen_rise[c] = 0.0;
      model_on_rise[c]  = 1'b0;
      model_rises[c]    = 0;
    end
    clear_figures();
    #0.01;
    aon_rst_n  = 1'b0;
    core_rst_n = 1'b0;
    #0.99;

    // Outputs while both resets are asserted
    #49;
    check(ro_div_reloaded === 1'b0, "reset: reloaded low while the always-on reset is asserted");
    for (int c = 0; c < NUM_CLOCKS; c++) begin
      check(slice_stat[c].src == SRC_RO && slice_stat[c].div == DIV_W'(1) && !slice_stat[c].busy
            && !slice_stat[c].failover && !slice_stat[c].parked,
            $sformatf("reset: slice %0d status reads the boot setting", c));
    end
    #50;
    aon_rst_n = 1'b1;
    #200;
    pulse_check_en = 1'b1;
    sys_cycles(4);
    core_rst_n = 1'b1;
    sys_cycles(8);

    announce("boot");
    test_boot();
    // The RO runs undivided for one step of the pre-divider test
    min_pulse = 0.49;
    announce("prediv");
    test_prediv();
    min_pulse = 1.111 - 0.02;
    announce("run_domains");
    test_run_domains();
    announce("switch");
    test_switch();
    announce("change_back");
    test_change_back();
    announce("park_failover");
    test_park_failover();
    announce("dead_source");
    test_dead_source();
    announce("stop_run");
    test_stop_run();
    announce("throttle");
    test_throttle();
    announce("cold_reset");
    test_cold_reset();
    announce("core_reset");
    test_core_reset();
    announce("random");
    test_random(400);
    announce("sys_loss");
    test_sys_loss();
    announce("retention_order");
    test_retention_order();
    announce("abandon_phases");
    test_abandon_phases();
    announce("kill_resume");
    test_kill_resume();
    announce("live_abandon");
    test_live_abandon();
    announce("throttle_applied");
    test_throttle_applied();
    announce("droop_attack");
    test_droop_attack();
    announce("droop_release");
    test_droop_release();
    announce("droop_mix");
    test_droop_mix();
    announce("droop_switch");
    test_droop_switch();
    announce("cap_levels");
    test_cap_levels();
    announce("cap_latency");
    test_cap_latency();
    announce("cap_droop");
    test_cap_droop();
    announce("cap_throttle");
    test_cap_throttle();
    announce("cap_switch");
    test_cap_switch();
    check(stretch_errors == 0, $sformatf("%0d cluster stretching flag errors", stretch_errors));

    check(pulse_violations == 0, $sformatf("%0d pulse-width violations", pulse_violations));
    report("clkgen");
    $finish;
  end

  // WATCHDOG
  initial begin
    #900us;
    $error("watchdog: the test did not finish");
    $display("TEST FAILED clkgen (watchdog)");
    $finish;
  end

endmodule
