// Self-checking testbench of the clock monitor with behavioural sources and dividers.
`timescale 1ns / 1ps

module shp_clkmon_tb;

  import shp_pkg::*;
  import shp_unit_pkg::*;

  localparam int NumM = NUM_METERS;
  localparam int Window = 200;  // ref cycles
  localparam realtime WindowNs = 2000.0;
  localparam realtime Latency = 100.0;  // result crossing and pipeline

  // SOURCES
  logic ref_clk;
  logic sys_clk;
  logic ro_clk;
  logic [NUM_PLLS-1:0] pll_clk;
  bit ref_run = 1;
  bit ro_run = 1;
  bit [NUM_PLLS-1:0] pll_run = '1;
  realtime pll_half[NUM_PLLS] = '{1.25, 1.25, 1.5, 1.1111};

  initial begin
    ref_clk = 0;
    forever begin
      #5.0;
      if (ref_run) ref_clk = ~ref_clk;
    end
  end

  initial begin
    sys_clk = 0;
    forever #2.5 sys_clk = ~sys_clk;
  end

  initial begin
    ro_clk = 0;
    forever begin
      #2.0;
      if (ro_run) ro_clk = ~ro_clk;
    end
  end

  for (genvar k = 0; k < NUM_PLLS; k++) begin : g_pll
    initial begin
      pll_clk[k] = 0;
      #(0.37 * k);
      forever begin
        #(pll_half[k]);
        if (pll_run[k]) pll_clk[k] = ~pll_clk[k];
      end
    end
  end

  // GENERATED CLOCKS
  // Each monitored slice is a counter on its real source; the reported
  // source and divider can be set apart from the real ones. A cap pattern of
  // level k lets 8 - k divided edges pass and removes the next, decided while
  // the divided clock is low.
  clk_src_e                     real_src   [NUM_GEN_MON];
  int                           real_div   [NUM_GEN_MON];
  int                           real_cap   [NUM_GEN_MON];
  clk_vec_t                     gen_clk;
  bit                           gen_gate   [NUM_GEN_MON];
  slice_stat_t [NUM_CLOCKS-1:0] slice_stat;

  function automatic logic src_level(clk_src_e s);
    case (s)
      SRC_RO:   return ro_clk;
      SRC_REF:  return ref_clk;
      SRC_PLL0: return pll_clk[0];
      SRC_PLL1: return pll_clk[1];
      SRC_PLL2: return pll_clk[2];
      default:  return pll_clk[3];
    endcase
  endfunction

  for (genvar g = 0; g < NUM_GEN_MON; g++) begin : g_gen
    int   cnt = 0;
    int   passes = 0;
    logic src;
    logic div_out = 0;
    logic divided;
    logic pass = 1;
    always_comb src = src_level(real_src[g]);
    always @(posedge src) begin
      cnt = (cnt + 1 >= real_div[g]) ? 0 : cnt + 1;
      div_out <= (cnt < (real_div[g] + 1) / 2) && real_div[g] > 1;
    end
    assign divided = (real_div[g] == 1) ? src : div_out;
    always @(negedge divided) begin
      if (real_cap[g] != 0 && passes >= 8 - real_cap[g]) begin
        pass   = 1'b0;
        passes = 0;
      end else begin
        pass = 1'b1;
        if (passes < 7) passes++;
      end
    end
    assign gen_clk[MON_CLK[g]] = gen_gate[g] ? 1'b0 : divided & pass;
  end

  for (genvar c = 0; c < NUM_CLOCKS; c++) begin : g_unmon
    if (clk_meter(c) == 0) begin : g_tie
      assign gen_clk[c] = 1'b0;
    end
  end

  // DUT
  logic aon_rst_n;
  logic core_rst_n;
  mon_cfg_t cfg;
  mon_stat_t stat;
  clk_vec_t gen_mask;
  clk_vec_t droop_mask;
  cap_level_vec_t cap_level;
  logic [NUM_SRCS-1:0] src_mask;
  logic [NUM_PLLS-1:0][METER_CNT_W-1:0] pll_lo;
  logic [NUM_PLLS-1:0][METER_CNT_W-1:0] pll_hi;
  logic [NUM_SRCS-1:0] src_fail;
  clk_vec_t gen_fail;

  shp_clkmon u_dut (
      .ref_clk_i   (ref_clk),
      .aon_rst_ni  (aon_rst_n),
      .sys_clk_i   (sys_clk),
      .core_rst_ni (core_rst_n),
      .ro_div_clk_i(ro_clk),
      .pll_clk_i   (pll_clk),
      .gen_clk_i   (gen_clk),
      .cfg_i       (cfg),
      .stat_o      (stat),
      .slice_stat_i(slice_stat),
      .gen_mask_i  (gen_mask),
      .droop_mask_i(droop_mask),
      .cap_level_i (cap_level),
      .src_mask_i  (src_mask),
      .pll_lo_i    (pll_lo),
      .pll_hi_i    (pll_hi),
      .src_fail_o  (src_fail),
      .gen_fail_o  (gen_fail)
  );

  // EXPECTED COUNTS
  function automatic realtime src_period(clk_src_e s);
    case (s)
      SRC_RO:  return 4.0;
      SRC_REF: return 10.0;
      default: return 2.0 * pll_half[int'(s)-int'(SRC_PLL0)];
    endcase
  endfunction

  function automatic realtime meter_period(int m);
    if (m == 0) return 4.0;
    if (m < 5) return 2.0 * pll_half[m-1];
    return src_period(real_src[m-5]) * real_div[m-5];
  endfunction

  // Fail edges, seen once each
  int fail_evt_seen[NumM];
  realtime fail_rise_time[NumM];
  always @(posedge sys_clk) begin
    for (int m = 0; m < NumM; m++) begin
      if (stat.fail_evt[m]) begin
        fail_evt_seen[m]++;
        fail_rise_time[m] = $realtime;
      end
    end
  end

  task automatic clear_seen();
    for (int m = 0; m < NumM; m++) fail_evt_seen[m] = 0;
  endtask

  // SETUP
  task automatic set_slice(int g, clk_src_e s, int div);
    real_src[g] = s;
    real_div[g] = div;
    slice_stat[MON_CLK[g]].src = s;
    slice_stat[MON_CLK[g]].div = DIV_W'(div);
  endtask

  task automatic nominal_setup();
    // PLL limits around the nominal counts of a 200-cycle window
    pll_lo[0] = 760;
    pll_hi[0] = 840;  // 400 MHz
    pll_lo[1] = 760;
    pll_hi[1] = 840;
    pll_lo[2] = 630;
    pll_hi[2] = 700;  // 333 MHz
    pll_lo[3] = 860;
    pll_hi[3] = 940;  // 450 MHz
    set_slice(0, SRC_PLL3, 2);  // SYS
    set_slice(1, SRC_PLL0, 1);  // CL0_CORE
    set_slice(2, SRC_PLL1, 4);  // CL7_CORE
    set_slice(3, SRC_PLL2, 3);  // NOC
    set_slice(4, SRC_RO, 2);  // MEMCTL
    set_slice(5, SRC_REF, 1);  // L2
    set_slice(6, SRC_PLL3, 9);  // HOST
    set_slice(7, SRC_PLL3, 8);  // MGMT_CPU
    for (int m = 0; m < NumM; m++) begin
      cfg.meter[m].window = METER_CNT_W'(Window);
      cfg.meter[m].lo = 0;
      cfg.meter[m].hi = 16'hFFFF;
    end
    cfg.meter[0].lo  = 470;
    cfg.meter[0].hi  = 530;  // RO 250 MHz
    cfg.meter[9].lo  = 235;
    cfg.meter[9].hi  = 265;  // MEMCTL on RO / 2
    cfg.meter[10].lo = 195;
    cfg.meter[10].hi = 205;  // L2 on REF
  endtask

  task automatic restart();
    aon_rst_n = 0;
    core_rst_n = 0;
    cfg = '0;
    gen_mask = '0;
    droop_mask = '0;
    cap_level = '0;
    for (int g = 0; g < NUM_GEN_MON; g++) real_cap[g] = 0;
    src_mask = '0;
    ref_run = 1;
    ro_run = 1;
    pll_run = '1;
    pll_half = '{1.25, 1.25, 1.5, 1.1111};
    slice_stat = '0;
    nominal_setup();
    #100;
    aon_rst_n = 1;
    #50;
    @(posedge sys_clk);
    core_rst_n <= 1;
    repeat (5) @(posedge sys_clk);
    clear_seen();
  endtask

  task automatic enable_all();
    @(posedge sys_clk);
    cfg.enable <= '1;
  endtask

  task automatic clear_fail(logic [NumM-1:0] which);
    @(posedge sys_clk);
    cfg.fail_clr <= which;
    @(posedge sys_clk);
    cfg.fail_clr <= '0;
  endtask

  task automatic clear_ref_fail();
    @(posedge sys_clk);
    cfg.ref_fail_clr <= 1'b1;
    @(posedge sys_clk);
    cfg.ref_fail_clr <= 1'b0;
  endtask

  task automatic expect_no_fail(string what);
    check(stat.fail == '0, $sformatf("%s: no meter failed (fail %h)", what, stat.fail));
    check(src_fail == '0 && gen_fail == '0, $sformatf("%s: no failover", what));
  endtask

  // Wait for meter m to fail; check the time since t0 lies in [lo, hi] windows
  task automatic expect_fail(int m, realtime t0, real lo_windows, real hi_windows, bit lost,
                             string what);
    realtime limit;
    limit = t0 + hi_windows * WindowNs + Latency;
    while (!stat.fail[m] && $realtime < limit) @(posedge sys_clk);
    check(stat.fail[m], $sformatf("%s: meter %0d failed", what, m));
    if (stat.fail[m]) begin
      check($realtime - t0 >= lo_windows * WindowNs, $sformatf(
            "%s: meter %0d failed after %0t, not before %0.1f windows",
            what,
            m,
            $realtime - t0,
            lo_windows
            ));
      check(stat.lost[m] == lost, $sformatf("%s: meter %0d lost flag %0d", what, m, lost));
    end
  endtask

  // SCENARIOS
  task automatic test_nominal();
    restart();
    enable_all();
    #(10 * WindowNs);
    expect_no_fail("nominal");
    for (int m = 0; m < NumM; m++) begin
      real expected;
      expected = WindowNs / meter_period(m);
      check(real'(stat.count[m]) >= expected - 1.5 && real'(stat.count[m]) <= expected + 1.5,
            $sformatf("meter %0d count %0d, expected %0.1f", m, stat.count[m], expected));
    end
  endtask

  task automatic test_lost();
    realtime t0;
    restart();
    enable_all();
    #(3 * WindowNs);
    t0 = $realtime;
    pll_run[2] = 0;  // NOC runs on it and stops too
    expect_fail(3, t0, 0.9, 2.0, 1, "PLL2 stopped");
    expect_fail(8, t0, 0.9, 2.0, 1, "NOC stopped with PLL2");
    check(src_fail[SRC_PLL2] && gen_fail[C_NOC], "failover on PLL2 and NOC");
    #(3 * WindowNs);
    check(fail_evt_seen[3] == 1 && fail_evt_seen[8] == 1, "one fail event per meter");
    check((stat.fail & ~(13'h1 << 3 | 13'h1 << 8)) == '0, "no other meter failed");
    check(gen_fail == (clk_vec_t'(1) << C_NOC), "failover only on NOC");

    // clear while lost sets the bit again, clear after restart holds
    pll_run[2] = 1;
    #(2 * WindowNs);
    clear_fail(13'h1 << 3 | 13'h1 << 8);
    repeat (2) @(posedge sys_clk);
    check(!stat.fail[3] && !stat.lost[3] && !src_fail[SRC_PLL2], "clear drops the failure");
    #(6 * WindowNs);
    expect_no_fail("after restart and clear");
  endtask

  task automatic test_range();
    realtime t0;
    restart();
    enable_all();
    #(3 * WindowNs);

    // one window fast, then nominal: no failure
    @(posedge ref_clk);
    pll_half[1] = 0.9;
    #(0.5 * WindowNs);
    pll_half[1] = 1.25;
    #(6 * WindowNs);
    expect_no_fail("one fast window");

    // fast for good: fails after two windows out of range
    t0 = $realtime;
    pll_half[1] = 0.9;
    expect_fail(2, t0, 1.0, 3.0, 0, "PLL1 fast");
    expect_fail(7, t0, 1.0, 3.0, 0, "CL7_CORE on fast PLL1");

    // a divider reported wrong reads out of range through count times divider
    restart();
    enable_all();
    #(2 * WindowNs);
    t0 = $realtime;
    slice_stat[MON_CLK[6]].div = DIV_W'(7);
    expect_fail(11, t0, 1.0, 3.0, 0, "HOST with a wrong divider");
    check(gen_fail[C_HOST] && !src_fail[SRC_PLL3], "HOST fails over alone");

    // a clock reported on the reference runs at 90 MHz, below its own limits
    restart();
    enable_all();
    #(2 * WindowNs);
    t0 = $realtime;
    real_div[5] = 5;
    real_src[5] = SRC_PLL3;
    expect_fail(10, t0, 1.0, 3.0, 0, "L2 off its own limits");
    check(gen_fail[C_L2] && stat.fail == (13'h1 << 10), "L2 fails over alone");
  endtask

  task automatic test_mask();
    realtime t0;
    restart();
    enable_all();
    #(2 * WindowNs);

    // PLL3 relock: source mask, stopped for three windows, then back
    src_mask[SRC_PLL3] = 1;
    pll_run[3] = 0;
    #(3 * WindowNs);
    pll_run[3] = 1;
    #(100);
    src_mask[SRC_PLL3] = 0;
    #(6 * WindowNs);
    expect_no_fail("masked relock");

    // slice mask over a gated gap and a divider change on the same PLL
    gen_mask[C_NOC] = 1;
    gen_gate[3] = 1;
    #(3 * WindowNs);
    real_div[3] = 2;
    slice_stat[C_NOC].div = 7'd2;
    gen_gate[3] = 0;
    #(100);
    gen_mask[C_NOC] = 0;
    #(6 * WindowNs);
    check(!stat.fail[8], "slice mask hides a gated gap and a divider change");
    check(real'(stat.count[8]) >= 2000.0 / 6.0 - 1.5 && real'(stat.count[8]) <= 2000.0 / 6.0 + 1.5,
          $sformatf("NOC count %0d after the divider change", stat.count[8]));

    // mask drops while the clock is still stopped: lost only after the hold
    src_mask[SRC_PLL0] = 1;
    pll_run[0] = 0;
    #(2 * WindowNs);
    t0 = $realtime;
    src_mask[SRC_PLL0] = 0;
    expect_fail(1, t0, 3.0, 4.5, 1, "PLL0 still stopped after the mask");
  endtask

  // A droop mask keeps a stretched cluster clock from being judged, one clock bit at a time
  task automatic test_droop_mask();
    realtime t0;
    restart();
    enable_all();
    #(2 * WindowNs);

    // CL0_CORE and CL7_CORE at half rate under their own masks
    droop_mask[C_CL0_CORE]   = 1;
    droop_mask[C_CL0_CORE+7] = 1;
    real_div[1]              = 2;
    real_div[2]              = 8;
    #(3 * WindowNs);
    real_div[1] = 1;
    real_div[2] = 4;
    #(100);
    droop_mask = '0;
    #(6 * WindowNs);
    expect_no_fail("droop mask over half-rate CL0_CORE and CL7_CORE");

    // The mask of the cluster's memory clock leaves CL0_CORE judged
    droop_mask[C_CL0_MEM]   = 1;
    droop_mask[C_CL0_MEM+7] = 1;
    t0                      = $realtime;
    real_div[1]             = 2;
    expect_fail(6, t0, 1.0, 3.0, 0, "half-rate CL0_CORE under the CL0_MEM mask");
    check(gen_fail == (clk_vec_t'(1) << C_CL0_CORE) && stat.fail == (13'h1 << 6),
          "only CL0_CORE fails over");
  endtask

  task automatic test_disabled();
    restart();
    cfg.enable = '1;
    cfg.enable[4] = 0;
    #(2 * WindowNs);
    pll_run[3] = 0;
    pll_run[3] = 1;
    pll_run[3] = 0;
    #(4 * WindowNs);
    check(!stat.fail[4] && !src_fail[SRC_PLL3], "disabled PLL3 meter never fails");
    check(stat.fail[5] && stat.fail[11] && stat.fail[12], "clocks on PLL3 fail as lost");
  endtask

  task automatic test_ref_loss();
    realtime t0;
    realtime seen;
    restart();
    enable_all();
    #(3 * WindowNs);
    @(posedge ref_clk);
    t0 = $realtime;
    ref_run = 0;
    wait (src_fail[SRC_REF] == 1'b1 || $realtime > t0 + 10000.0);
    seen = $realtime - t0;
    $display("FIGURE clkmon_ref_loss_ns %0d 4800", int'(seen));
    check(src_fail[SRC_REF], "REF loss detected");
    check(seen >= 1024 * 4.0 - 330.0 && seen <= 1024 * 4.0 + 640.0 + 20.0, $sformatf(
          "REF loss after %0t", seen));
    #(2000);
    ref_run = 1;
    #(8 * WindowNs);
    check(src_fail[SRC_REF], "REF loss held after the reference returns");
    check(stat.fail == '0, "one long window after the stop fails no meter");
    check(stat.ref_fail, "REF loss reported in the status");
    clear_fail(13'h1);
    #(200);
    check(src_fail[SRC_REF], "a meter clear leaves the REF loss");
    clear_ref_fail();
    #(200);
    check(!src_fail[SRC_REF], "REF loss cleared");
    #(4 * WindowNs);
    check(!src_fail[SRC_REF], "REF loss stays clear with a live reference");
  endtask

  // A count above 16 bits saturates and reads out of range instead of wrapping
  task automatic test_saturation();
    realtime window_ns;
    realtime t0;
    real     expected;
    restart();
    pll_half[3] = 0.35;  // about 1.43 GHz, far above any legal source
    pll_lo[3] = 16'd0;
    pll_hi[3] = 16'hFFFF;
    cfg.meter[4].window = 16'd4000;
    window_ns = 40000.0;
    @(posedge sys_clk);
    cfg.enable <= 13'h1 << 4;
    #(4 * window_ns);
    expected = window_ns / 0.7;
    check(real'(stat.count[4]) >= expected - 1.5 && real'(stat.count[4]) <= expected + 1.5,
          $sformatf("saturation: 4000-cycle window counts %0d, expected %0.1f", stat.count[4],
                    expected));
    check(stat.fail == '0, "saturation: a count below the saturated value passes");

    @(posedge sys_clk);
    cfg.enable <= '0;
    #(500);
    cfg.meter[4].window = 16'd6000;
    window_ns = 60000.0;
    t0 = $realtime;
    @(posedge sys_clk);
    cfg.enable <= 13'h1 << 4;
    while (!stat.fail[4] && $realtime < t0 + 4 * window_ns) @(posedge sys_clk);
    check(stat.count[4] == 16'hFFFF, $sformatf("saturation: 6000-cycle window reads %h",
                                                stat.count[4]));
    check(stat.fail[4] && !stat.lost[4] && src_fail[SRC_PLL3],
          "saturation: saturated count fails as out of range with HI at 0xFFFF");
    check($realtime - t0 >= 1.9 * window_ns, "saturation: failure needs two windows");
  endtask

  task automatic test_core_reset();
    restart();
    enable_all();
    #(2 * WindowNs);
    pll_run[0] = 0;
    #(3 * WindowNs);
    check(stat.fail[1], "PLL0 lost before the reset");
    pll_run[0] = 1;
    #(2 * WindowNs);
    check(stat.fail[1], "PLL0 failure held after the clock returns");
    @(posedge sys_clk);
    core_rst_n <= 0;
    cfg.enable <= '0;
    @(posedge sys_clk);
    #0.1;
    check(stat.fail == '0 && src_fail[SRC_PLL0] == 0, "sys reset clears every failure");
    core_rst_n <= 1;
    @(posedge sys_clk);
    cfg.enable <= '1;
    #(6 * WindowNs);
    expect_no_fail("after sys reset");
  endtask

  // A core reset after an odd number of firmware clears leaves a new REF loss set, because the
  // flag is held until firmware clears it and lives on the always-on reset.
  task automatic test_ref_loss_core_reset();
    realtime t0;
    restart();
    for (int loss = 0; loss < 2; loss++) begin
      @(posedge ref_clk);
      t0 = $realtime;
      ref_run = 0;
      wait (src_fail[SRC_REF] == 1'b1 || $realtime > t0 + 10000.0);
      check(src_fail[SRC_REF], $sformatf("REF loss %0d detected", loss + 1));
      ref_run = 1;
      #(2000);
      if (loss == 0) begin
        clear_ref_fail();
        #(200);
        check(!src_fail[SRC_REF], "first REF loss cleared by firmware");
      end
    end
    @(posedge sys_clk);
    core_rst_n <= 0;
    repeat (4) @(posedge sys_clk);
    core_rst_n <= 1;
    #(2000);
    check(src_fail[SRC_REF], "REF loss held through a core reset");
    clear_ref_fail();
    #(200);
    check(!src_fail[SRC_REF], "REF loss cleared by firmware after the core reset");
  endtask

  // A capped cluster clock is judged against its pattern's rate: count x (9 - k) against the
  // limits x (8 - k). CL0_CORE runs PLL0 undivided and CL7_CORE PLL1 divided by 4.
  task automatic test_cap_range();
    realtime t0;
    restart();
    enable_all();
    #(2 * WindowNs);

    // Every level on both clocks, the clocks following the level at once
    for (int k = 1; k <= 8; k++) begin
      @(posedge sys_clk);
      cap_level[0] <= PCAP_LEVEL_W'(k % 8);
      cap_level[7] <= PCAP_LEVEL_W'(8 - k);
      real_cap[1] = k % 8;
      real_cap[2] = 8 - k;
      #(6 * WindowNs);
      check(stat.fail == '0, $sformatf("CL0_CORE at cap %0d, CL7_CORE at cap %0d: no failure",
                                       k % 8, 8 - k));
      check(stat.count[6] < 16'd800 || k == 8, $sformatf("CL0_CORE at cap %0d counts %0d", k % 8,
                                                          stat.count[6]));
    end

    // A pattern that lags its level by most of a window is masked
    for (int k = 1; k <= 7; k += 3) begin
      @(posedge sys_clk);
      cap_level[0] <= PCAP_LEVEL_W'(k);
      #(0.8 * WindowNs);
      real_cap[1] = k;
      #(5 * WindowNs);
      check(stat.fail == '0, $sformatf("CL0_CORE pattern lagging cap %0d: no failure", k));
      @(posedge sys_clk);
      cap_level[0] <= '0;
      #(0.8 * WindowNs);
      real_cap[1] = 0;
      #(5 * WindowNs);
      check(stat.fail == '0, "CL0_CORE pattern lagging the cap's end: no failure");
    end

    // A level the clock does not run is judged once two windows after the change have passed
    t0 = $realtime;
    @(posedge sys_clk);
    cap_level[0] <= PCAP_LEVEL_W'(7);
    expect_fail(6, t0, 3.0, 5.5, 0, "CL0_CORE reported at cap 7 while running uncapped");
    check(gen_fail == (clk_vec_t'(1) << C_CL0_CORE), "only CL0_CORE fails over");

    // A capped clock whose divider is upset to half its setting runs at twice the pattern's rate
    restart();
    enable_all();
    cap_level[7] = 3'd2;
    real_cap[2]  = 2;
    #(6 * WindowNs);
    expect_no_fail("CL7_CORE at cap 2");
    t0 = $realtime;
    real_div[2] = 2;
    expect_fail(7, t0, 1.0, 3.0, 0, "CL7_CORE at cap 2 with its divider upset to 2");
    check(gen_fail == (clk_vec_t'(1) << (C_CL0_CORE + 7)), "only CL7_CORE fails over");

    // A capped clock that stops is lost
    restart();
    enable_all();
    cap_level[0] = 3'd5;
    real_cap[1]  = 5;
    #(6 * WindowNs);
    expect_no_fail("CL0_CORE at cap 5");
    t0 = $realtime;
    gen_gate[1] = 1;
    expect_fail(6, t0, 0.9, 2.5, 1, "CL0_CORE stopped at cap 5");
    gen_gate[1] = 0;
  endtask

  initial begin
    run_on      = 1'b1;
    shown_limit = 30;
    for (int g = 0; g < NUM_GEN_MON; g++) begin
      real_src[g] = SRC_RO;
      real_div[g] = 1;
      gen_gate[g] = 0;
    end
    test_nominal();
    test_lost();
    test_range();
    test_mask();
    test_droop_mask();
    test_cap_range();
    test_disabled();
    test_ref_loss();
    test_core_reset();
    test_ref_loss_core_reset();
    test_saturation();
    report("shp_clkmon_tb");
    if (!passed()) $fatal(1);
    $finish;
  end

  initial begin
    #5ms;
    $display("TEST FAILED shp_clkmon_tb (watchdog)");
    $fatal(1);
  end

endmodule
