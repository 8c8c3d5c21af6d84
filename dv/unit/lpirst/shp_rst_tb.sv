// Self-checking testbench of the reset unit.
`timescale 1ns / 1ps

module shp_rst_tb;
  import shp_pkg::*;
  import shp_unit_pkg::*;

  // CLOCKS
  localparam realtime SysPeriod = 2.2;
  localparam realtime RefPeriod = 10.0;

  logic     ref_clk;
  logic     sys_clk;
  clk_vec_t gen_clk;

  initial begin
    ref_clk = 1'b0;
    forever #(RefPeriod / 2) ref_clk = ~ref_clk;
  end

  initial begin
    sys_clk = 1'b0;
    forever #(SysPeriod / 2) sys_clk = ~sys_clk;
  end

  // Most domain clocks run near the sys_clk rate, PERIPH runs on the reference.
  function automatic realtime gen_period(input int c);
    if (c >= C_PERIPH && c <= C_GPIO) return RefPeriod;
    if (c == C_MGMT_CPU) return 3.0;
    return 2.4;
  endfunction

  for (genvar c = 0; c < NUM_CLOCKS; c++) begin : g_clk
    initial begin
      gen_clk[c] = 1'b0;
      #(0.13 * c);
      forever #(gen_period(c) / 2) gen_clk[c] = ~gen_clk[c];
    end
  end

  // SLICE DIVIDERS
  // gen_clk is the undivided slice clock. Each slice counts its divider on
  // it; the divided clock rises at the edge that takes the count from
  // div-1 to 0, and rst_safe is 0 in the cycle that ends with that edge.
  int       div_n    [NUM_CLOCKS];
  int       div_count[NUM_CLOCKS];
  clk_vec_t rst_safe;
  clk_vec_t div_clk;

  for (genvar c = 0; c < NUM_CLOCKS; c++) begin : g_div
    initial begin
      div_count[c] = 0;
      rst_safe[c]  = 1'b1;
      div_clk[c]   = 1'b0;
    end

    always @(posedge gen_clk[c]) begin
      int next;
      next = (div_count[c] + 1 >= div_n[c]) ? 0 : div_count[c] + 1;
      div_count[c] <= next;
      div_clk[c]   <= (div_n[c] <= 1) ? 1'b0 : (next == 0);
      rst_safe[c]  <= (div_n[c] <= 1) || !(((next + 1 >= div_n[c]) ? 0 : next + 1) == 0);
    end
  end

  // DUT
  logic                         por_n;
  logic                         brownout;
  logic                         wdog_req;
  logic                         dbg_req;
  logic                         therm_rst;
  logic                         therm_boot;
  logic                         chain_err_evt;
  logic       [  DOM_IDX_W-1:0] chain_err_dom;
  rst_req_e                     sw_req;
  logic                         sw_valid;
  logic                         wdog_cold;
  logic                         dbg_cold;
  logic       [            7:0] stage_cycles;
  logic                         boot_release;
  logic                         ro_reloaded;
  logic                         clk_boot_done;
  dom_vec_t                     soft_hold;
  dom_vec_t                     powering_up;
  dom_vec_t                     ramping;
  pd_state_e  [NUM_DOMAINS-1:0] pd_state;
  dom_vec_t                     clk_running;
  dom_vec_t                     quiesce_req;
  logic                         quiesce_done;
  logic                         aon_por_n;
  logic                         aon_rst_n;
  logic                         core_rst_n;
  rst_vec_t                     rst_n_out;
  dom_vec_t                     released;
  dom_vec_t                     asserted;
  rst_cause_e                   cause;
  logic                         cold_rst;
  logic                         warm_rst;
  logic                         mgmt_released;

  shp_rst u_dut (
      .ref_clk_i          (ref_clk),
      .sys_clk_i          (sys_clk),
      .slice_clk_i        (gen_clk),
      .rst_safe_i         (rst_safe),
      .por_ni             (por_n),
      .brownout_i         (brownout),
      .wdog_req_i         (wdog_req),
      .dbg_req_i          (dbg_req),
      .therm_rst_i        (therm_rst),
      .therm_boot_req_i   (therm_boot),
      .sw_rst_req_i       (sw_req),
      .sw_rst_req_valid_i (sw_valid),
      .wdog_cold_i        (wdog_cold),
      .dbg_cold_i         (dbg_cold),
      .stage_cycles_i     (stage_cycles),
      .boot_release_i     (boot_release),
      .ro_div_reloaded_i  (ro_reloaded),
      .clk_boot_done_i    (clk_boot_done),
      .target_i           (target),
      .soft_rst_hold_i    (soft_hold),
      .powering_up_i      (powering_up),
      .ramping_i          (ramping),
      .pd_state_i         (pd_state),
      .clk_running_i      (clk_running),
      .warm_quiesce_req_o (quiesce_req),
      .warm_quiesce_done_i(quiesce_done),
      .aon_por_no         (aon_por_n),
      .aon_rst_no         (aon_rst_n),
      .core_rst_no        (core_rst_n),
      .rst_no             (rst_n_out),
      .rst_released_o     (released),
      .rst_asserted_o     (asserted),
      .rst_cause_o        (cause),
      .cold_rst_o         (cold_rst),
      .warm_rst_o         (warm_rst),
      .mgmt_released_o    (mgmt_released),
      .chain_err_evt_o    (chain_err_evt),
      .chain_err_dom_o    (chain_err_dom)
  );

  // DOMAIN MODEL
  // A behavioral stand-in for the domain controllers: ramp, wait for the
  // parents to be NORMAL, drop the soft-reset hold, wait for the release.
  localparam int DomOff = 0;
  localparam int DomUp = 1;
  localparam int DomReset = 2;
  localparam int DomNormal = 3;
  localparam int DomFault = 4;

  int       dom_st       [NUM_DOMAINS];
  int       ramp_left    [NUM_DOMAINS];
  int       ramp_len     [NUM_DOMAINS];
  dom_vec_t target;
  dom_vec_t fault_inject;
  dom_vec_t stuck;  // target on, but the domain never starts its ramp
  dom_vec_t normal_vec;
  dom_vec_t fault_vec;

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      normal_vec[d]  = dom_st[d] == DomNormal;
      fault_vec[d]   = dom_st[d] == DomFault;
      powering_up[d] = (dom_st[d] == DomUp) || (dom_st[d] == DomReset);
      ramping[d]     = (dom_st[d] == DomUp) && (ramp_left[d] > 0);
      soft_hold[d]   = !((dom_st[d] == DomReset) || (dom_st[d] == DomNormal));
      case (dom_st[d])
        DomOff:    pd_state[d] = PD_OFF;
        DomUp:     pd_state[d] = PD_WTGOOD;
        DomReset:  pd_state[d] = PD_RESET;
        DomNormal: pd_state[d] = PD_NORMAL;
        default:   pd_state[d] = PD_FAULT;
      endcase
    end
  end

  always @(posedge sys_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int d = 0; d < NUM_DOMAINS; d++) dom_st[d] <= DomOff;
    end else begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        case (dom_st[d])
          DomOff: begin
            if (target[d] && !stuck[d] && ((DOM_PARENTS[d] & fault_vec) == '0)) begin
              dom_st[d]    <= DomUp;
              ramp_left[d] <= ramp_len[d];
            end
          end
          DomUp: begin
            if ((DOM_PARENTS[d] & fault_vec) != '0 || !target[d]) begin
              dom_st[d] <= DomOff;
            end else if (ramp_left[d] > 0) begin
              ramp_left[d] <= ramp_left[d] - 1;
            end else if (fault_inject[d]) begin
              dom_st[d] <= DomFault;
            end else if ((DOM_PARENTS[d] & ~normal_vec) == '0) begin
              dom_st[d] <= DomReset;
            end
          end
          DomReset: begin
            if (released[d]) dom_st[d] <= DomNormal;
          end
          DomNormal: begin
            if (!target[d]) dom_st[d] <= DomOff;
          end
          default: begin
          end
        endcase
      end
    end
  end

  // Q-Channel stand-in: every requested domain stops 12 cycles after the request.
  int quiesce_age;

  always @(posedge sys_clk) begin
    if (quiesce_req == '0) quiesce_age <= 0;
    else if (quiesce_age < 1000) quiesce_age <= quiesce_age + 1;
  end

  assign quiesce_done = (quiesce_req == '0) || (quiesce_age >= 12);

  // RELEASE LOG
  realtime rise_time [NUM_RESETS];
  realtime fall_time [NUM_RESETS];
  int      fall_count[NUM_RESETS];

  for (genvar r = 0; r < NUM_RESETS; r++) begin : g_log
    always @(rst_n_out[r]) begin
      if (rst_n_out[r] === 1'b1) begin
        rise_time[r] = $realtime;
        if (div_n[RST_CLOCK[r]] > 1) begin
          check(div_count[RST_CLOCK[r]] != 0, $sformatf(
                "reset %0d released on a rising edge of its divided clock", r));
        end
      end
      if (rst_n_out[r] === 1'b0) begin
        fall_time[r] = $realtime;
        fall_count[r]++;
      end
    end
  end

  int core_falls;
  int warm_rises;
  int cold_rises;

  always @(negedge core_rst_n) core_falls++;
  always @(posedge warm_rst) warm_rises++;
  always @(posedge cold_rst) cold_rises++;

  int ref_edges;
  int brownout_logged_edge;

  always @(posedge ref_clk) ref_edges++;
  always @(cause) if (cause == CAUSE_BROWNOUT) brownout_logged_edge = ref_edges;

  // HELPERS
  task automatic ref_cycles(input int n);
    repeat (n) @(posedge ref_clk);
    #1;
  endtask

  task automatic sys_cycles(input int n);
    repeat (n) @(posedge sys_clk);
    #0.3;
  endtask

  task automatic clear_log();
    for (int r = 0; r < NUM_RESETS; r++) begin
      rise_time[r]  = 0.0;
      fall_count[r] = 0;
    end
  endtask

  // Every released reset of stage s rose before every one of stage s+1, with at
  // least the stage extender between them.
  task automatic check_stage_order(input rst_vec_t expect_released, input string tag);
    realtime last_of [NUM_STAGES];
    realtime first_of[NUM_STAGES];
    for (int s = 0; s < NUM_STAGES; s++) begin
      last_of[s]  = 0.0;
      first_of[s] = 1.0e12;
    end
    for (int r = 0; r < NUM_RESETS; r++) begin
      check(rst_n_out[r] == expect_released[r], $sformatf(
            "%s: reset %0d released %0b, expected %0b", tag, r, rst_n_out[r], expect_released[r]));
      if (expect_released[r] && rise_time[r] > 0.0) begin
        if (rise_time[r] > last_of[RST_STAGE[r]]) last_of[RST_STAGE[r]] = rise_time[r];
        if (rise_time[r] < first_of[RST_STAGE[r]]) first_of[RST_STAGE[r]] = rise_time[r];
      end
    end
    for (int s = 0; s + 1 < NUM_STAGES; s++) begin
      for (int t = s + 1; t < NUM_STAGES; t++) begin
        if (last_of[s] > 0.0 && first_of[t] < 1.0e12) begin
          check(
              first_of[t] - last_of[s] >= stage_cycles * SysPeriod, $sformatf(
              "%s: stage %0d released %0.1f ns after stage %0d", tag, t, first_of[t] - last_of[s], s
              ));
        end
      end
    end
  endtask

  task automatic wait_all_settled(input int limit);
    int n;
    n = 0;
    while (n < limit && (warm_rst || (powering_up != '0))) begin
      sys_cycles(1);
      n++;
    end
    sys_cycles(200);
  endtask

  // A 20 ns watchdog pulse, configured warm, runs one warm reset with cause watchdog
  task automatic watchdog_warm(input string tag);
    int rises;
    rises     = warm_rises;
    wdog_cold = 1'b0;
    @(negedge ref_clk);
    wdog_req = 1'b1;
    #20.0;
    wdog_req = 1'b0;
    wait (warm_rst === 1'b1);
    wait (warm_rst === 1'b0);
    sys_cycles(20);
    check(warm_rises == rises + 1 && cause == CAUSE_WDOG, $sformatf(
          "%s: watchdog warm reset first, cause %s", tag, cause.name()));
  endtask

  // A brownout pulse that starts phase ns after a ref_clk rising edge
  task automatic pulse_brownout(input realtime phase, input realtime width);
    @(posedge ref_clk);
    #(phase);
    brownout = 1'b1;
    #(width);
    brownout = 1'b0;
  endtask

  // Back to every domain up after a reset that cleared the core
  task automatic boot_again();
    wait (core_rst_n === 1'b1);
    wait_all_settled(20000);
  endtask

  task automatic pulse_sw(input rst_req_e kind);
    @(negedge ref_clk);
    sw_req   = kind;
    sw_valid = 1'b1;
    @(negedge ref_clk);
    sw_valid = 1'b0;
  endtask

  // CHAIN ERROR LOG
  localparam int ChainTimeoutCycles = 16384;

  int      chain_errs;
  int      last_chain_dom;
  realtime last_ramp_end;

  always @(posedge sys_clk) begin
    if (chain_err_evt === 1'b1) begin
      chain_errs++;
      last_chain_dom = chain_err_dom;
    end
    if (ramping != '0) last_ramp_end = $realtime;
  end

  // TESTS
  realtime  short_pulse [4] = '{0.3, 0.6, 1.5, 4.0};
  realtime  brown_phase [6] = '{0.5, 0.5, 1.0, 1.5, 2.0, 2.0};
  realtime  brown_width [6] = '{2.0, 6.0, 4.0, 3.0, 2.0, 6.0};
  bit       aon_fell;
  int       edge_mark;
  int       cluster_divs[5] = '{1, 2, 3, 7, 64};
  rst_vec_t all_but_cl3;
  rst_vec_t expect_rel;
  realtime  t0;
  int       n;

  initial begin
    errors        = 0;
    checks        = 0;
    core_falls    = 0;
    warm_rises    = 0;
    cold_rises    = 0;
    ref_edges     = 0;
    por_n         = 1'b0;
    brownout      = 1'b0;
    wdog_req      = 1'b0;
    dbg_req       = 1'b0;
    therm_rst     = 1'b0;
    therm_boot    = 1'b0;
    stuck         = '0;
    chain_errs    = 0;
    last_chain_dom = -1;
    for (int c = 0; c < NUM_CLOCKS; c++) div_n[c] = 1;
    sw_req        = RST_REQ_NONE;
    sw_valid      = 1'b0;
    wdog_cold     = 1'b0;
    dbg_cold      = 1'b0;
    stage_cycles  = 8'd8;
    boot_release  = 1'b0;
    ro_reloaded   = 1'b0;
    clk_boot_done = 1'b0;
    clk_running   = '1;
    target        = '0;
    fault_inject  = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      ramp_len[d] = 5 + ((d * 37) % 50);
      dom_st[d]   = DomOff;
    end
    clear_log();

    // POR and the first extender
    $display("TEST POR and the first extender");
    ref_cycles(5);
    check(!aon_por_n && !aon_rst_n && !core_rst_n && rst_n_out == '0,
          "everything in reset under POR");
    @(negedge ref_clk);
    por_n = 1'b1;
    ref_cycles(3);
    check(aon_por_n && aon_rst_n, "aon resets released two ref edges after POR");
    check(cause == CAUSE_POR, "cause POR after POR");
    ref_cycles(20);
    check(!core_rst_n, "core held until boot release");
    @(negedge ref_clk);
    ro_reloaded = 1'b1;
    boot_release = 1'b1;
    t0 = $realtime;
    wait (core_rst_n === 1'b1);
    check($realtime - t0 >= 8 * RefPeriod && $realtime - t0 <= 10 * RefPeriod, $sformatf(
          "core released %0.1f ns after boot release", $realtime - t0));
    check(rst_n_out == '0, "no domain reset released before power-up");

    // Boot: group power-up with CL3_MEM failing its ramp
    $display("TEST Boot with CL3_MEM failing its ramp");
    fault_inject[D_CL0_MEM+3] = 1'b1;
    sys_cycles(10);
    target = '1;
    wait_all_settled(20000);
    all_but_cl3 = '1;
    all_but_cl3[R_CL0_FABRIC + 3] = 1'b0;
    all_but_cl3[R_CL0_CORE + 3]   = 1'b0;
    all_but_cl3[R_CL0_MEM + 3]    = 1'b0;
    check_stage_order(all_but_cl3, "boot");
    check(rise_time[R_MGMT] >= rise_time[R_HOST] && rise_time[R_MGMT] >= rise_time[R_CL0_CORE],
          "MGMT released last");
    check(mgmt_released, "mgmt_released_o after boot");
    check(!released[3] && asserted[3], "CL3 held off under its faulted memory");
    check(released[D_NOC] && !asserted[D_NOC], "NOC released");

    // Single domain: PERIPH down then up again, clock on the reference
    $display("TEST Single domain on the reference");
    target[D_PERIPH] = 1'b0;
    wait (dom_st[D_PERIPH] == DomOff);
    @(posedge sys_clk);
    #0.5;
    check(rst_n_out[R_PERIPH] == 1'b0,
          "PERIPH reset asserts one sys edge after the hold, without its clock");
    check(asserted[D_PERIPH], "rst_asserted_o for PERIPH");
    sys_cycles(20);
    target[D_PERIPH] = 1'b1;
    wait (dom_st[D_PERIPH] == DomReset);
    t0 = $realtime;
    wait (released[D_PERIPH] === 1'b1);
    check($realtime - t0 <= 4 * SysPeriod + 2 * RefPeriod + 1.0, $sformatf(
          "PERIPH single release took %0.1f ns", $realtime - t0));

    // Single domain on a fast clock
    $display("TEST Single domain on a fast clock");
    target[D_DMA] = 1'b0;
    wait (dom_st[D_DMA] == DomOff);
    sys_cycles(20);
    target[D_DMA] = 1'b1;
    wait (dom_st[D_DMA] == DomReset);
    t0 = $realtime;
    wait (released[D_DMA] === 1'b1);
    check($realtime - t0 <= 4 * SysPeriod + 2 * 2.4 + 1.0, $sformatf(
          "DMA single release took %0.1f ns", $realtime - t0));
    sys_cycles(50);

    // Software warm reset
    $display("TEST Software warm reset");
    clear_log();
    core_falls = 0;
    pulse_sw(RST_REQ_WARM);
    wait (warm_rst === 1'b1);
    sys_cycles(2);
    check(quiesce_req == (normal_vec & ~dom_vec_t'(1 << D_HOST)),
          "warm quiesce asks every NORMAL domain but HOST");
    wait (warm_rst === 1'b0);
    sys_cycles(100);
    check(core_falls == 0 && !cold_rst, "warm reset leaves core_rst_n and the clocks alone");
    check(fall_count[R_HOST] == 0 && rst_n_out[R_HOST], "HOST reset untouched by a warm reset");
    for (int r = 0; r < NUM_RESETS; r++) begin
      if (all_but_cl3[r] && r != R_HOST) begin
        check(fall_count[r] == 1, $sformatf("reset %0d asserted once by the warm reset", r));
      end
    end
    expect_rel = all_but_cl3;
    check_stage_order(expect_rel, "warm");
    check(rst_n_out[R_HOST], "HOST still released");
    check(cause == CAUSE_SW, "cause software after RST_REQ warm");

    // Warm by debug, a software warm during it merges
    $display("TEST Warm by debug, a software warm during it merges");
    dbg_req = 1'b1;
    wait (warm_rst === 1'b1);
    ref_cycles(2);
    pulse_sw(RST_REQ_WARM);
    n = warm_rises;
    wait (warm_rst === 1'b0);
    ref_cycles(50);
    check(warm_rises == n, "software warm merged into the running debug warm reset");
    check(cause == CAUSE_DEBUG, "cause stays debug");
    dbg_req = 1'b0;
    sys_cycles(100);

    // Thermal: cause only
    $display("TEST Thermal: cause only");
    @(negedge sys_clk);
    therm_rst = 1'b1;
    @(negedge sys_clk);
    therm_rst = 1'b0;
    ref_cycles(10);
    check(cause == CAUSE_THERMAL, "cause thermal");
    check(core_rst_n && !warm_rst && !cold_rst && rst_n_out[R_MGMT], "thermal asserts no reset");

    // Short watchdog and debug pulses are caught
    $display("TEST Short watchdog and debug pulses are caught");
    foreach (short_pulse[i]) begin
      n = warm_rises;
      @(negedge ref_clk);
      #(2.0 + i * 1.7);
      if (i % 2 == 0) wdog_req = 1'b1;
      else dbg_req = 1'b1;
      #(short_pulse[i]);
      wdog_req = 1'b0;
      dbg_req  = 1'b0;
      ref_cycles(8);
      check(warm_rises == n + 1, $sformatf("%0.1f ns %s pulse taken as a warm reset",
                                           short_pulse[i], (i % 2 == 0) ? "watchdog" : "debug"));
      check(cause == ((i % 2 == 0) ? CAUSE_WDOG : CAUSE_DEBUG), "cause of the short pulse");
      wait (warm_rst === 1'b0);
      sys_cycles(100);
    end

    // A watchdog level held high counts once
    $display("TEST A watchdog level held high counts once");
    n = warm_rises;
    @(negedge ref_clk);
    wdog_req = 1'b1;
    wait (warm_rst === 1'b1);
    wait (warm_rst === 1'b0);
    ref_cycles(100);
    check(warm_rises == n + 1, "a held watchdog level counts once");
    wdog_req = 1'b0;
    ref_cycles(10);

    // Cluster alone on a divided clock: fabric, then the core a stage later
    $display("TEST Cluster alone on a divided clock");
    foreach (cluster_divs[i]) begin
      div_n[C_CL0_CORE+2] = cluster_divs[i];
      target[2] = 1'b0;
      wait (dom_st[2] == DomOff);
      sys_cycles(20);
      target[2] = 1'b1;
      wait (dom_st[2] == DomReset);
      t0 = $realtime;
      wait (released[2] === 1'b1);
      check(rise_time[R_CL0_CORE+2] - rise_time[R_CL0_FABRIC+2] >= stage_cycles * SysPeriod,
            $sformatf("div %0d: CL2 core %0.1f ns after its fabric", cluster_divs[i],
                      rise_time[R_CL0_CORE+2] - rise_time[R_CL0_FABRIC+2]));
      check(rise_time[R_CL0_FABRIC+2] - t0 <= 3 * SysPeriod + 4 * gen_period(C_CL0_CORE+2),
            $sformatf("div %0d: CL2 fabric released %0.1f ns after the hold dropped",
                      cluster_divs[i], rise_time[R_CL0_FABRIC+2] - t0));
      $display("FIGURE rst_cluster_alone_div%0d fabric %0.1f ns core %0.1f ns released %0.1f ns",
               cluster_divs[i], rise_time[R_CL0_FABRIC+2] - t0, rise_time[R_CL0_CORE+2] - t0,
               $realtime - t0);
      sys_cycles(20);
    end
    div_n[C_CL0_CORE+2] = 1;

    // Watchdog warm and software cold in the same ref cycle: cold, cause watchdog
    $display("TEST Watchdog warm and software cold together");
    @(negedge ref_clk);
    wdog_req = 1'b1;
    @(negedge ref_clk);
    @(negedge ref_clk);
    sw_req   = RST_REQ_COLD;
    sw_valid = 1'b1;
    @(negedge ref_clk);
    sw_valid = 1'b0;
    ref_cycles(2);
    check(cold_rst, "cold reset runs when a cold and a warm request meet");
    check(!warm_rst, "no warm reset when a cold one wins");
    check(cause == CAUSE_WDOG, "cause watchdog by priority over software");

    // Cold reset without clk_boot_done: bounded wait, then core reset
    $display("TEST Cold reset without clk_boot_done");
    t0 = $realtime;
    wait (core_rst_n === 1'b0);
    check($realtime - t0 >= 250 * RefPeriod && $realtime - t0 <= 262 * RefPeriod, $sformatf(
          "core reset %0.1f ns after cold start without clk_boot_done", $realtime - t0));
    #1;
    check(rst_n_out == '0, "every domain reset asserted with the core reset");
    check(cold_rst, "cold_rst_o held while the core is reset");
    t0 = $realtime;
    wait (cold_rst === 1'b0);
    check($realtime - t0 >= 7.5 * RefPeriod && $realtime - t0 <= 9.5 * RefPeriod, $sformatf(
          "cold_rst_o drops 8 ref cycles after the core reset (%0.1f ns)", $realtime - t0));
    wait (core_rst_n === 1'b1);
    check(cause == CAUSE_WDOG, $sformatf("cause survives the cold reset (%s)", cause.name()));
    wdog_req = 1'b0;

    // Watchdog configured cold with clk_boot_done
    $display("TEST Watchdog configured cold with clk_boot_done");
    wait_all_settled(20000);
    check(mgmt_released, "MGMT released again after the cold reset");
    wdog_cold = 1'b1;
    @(negedge ref_clk);
    wdog_req = 1'b1;
    wait (cold_rst === 1'b1);
    t0 = $realtime;
    ref_cycles(4);
    clk_boot_done = 1'b1;
    wait (core_rst_n === 1'b0);
    check($realtime - t0 <= 10 * RefPeriod, "core reset soon after clk_boot_done");
    clk_boot_done = 1'b0;
    wdog_req = 1'b0;
    wait (core_rst_n === 1'b1);
    check(cause == CAUSE_WDOG, "cause watchdog for a cold watchdog");
    wait_all_settled(20000);

    // Brownout
    $display("TEST Brownout");
    @(negedge ref_clk);
    brownout = 1'b1;
    #1;
    check(!aon_rst_n && aon_por_n, "brownout asserts aon_rst_n only");
    ref_cycles(5);
    check(!core_rst_n && rst_n_out == '0, "brownout resets the core and every domain");
    brownout = 1'b0;
    t0 = $realtime;
    ref_cycles(5);
    check(cause == CAUSE_BROWNOUT, "cause brownout survives");
    wait (core_rst_n === 1'b1);
    check($realtime - t0 <= 14 * RefPeriod, $sformatf(
          "core released %0.1f ns after the brownout ended", $realtime - t0));
    wait_all_settled(20000);

    // Brownout pulses that fall between two ref_clk edges, after a watchdog reset
    $display("TEST Short brownout after a watchdog reset");
    foreach (brown_phase[i]) begin
      watchdog_warm($sformatf("%0.1f ns brownout", brown_width[i]));
      n = core_falls;
      @(posedge ref_clk);
      #(brown_phase[i]);
      edge_mark = ref_edges;
      brownout  = 1'b1;
      #(brown_width[i] / 2.0);
      aon_fell = !aon_rst_n && aon_por_n;
      #(brown_width[i] / 2.0);
      brownout = 1'b0;
      check(ref_edges == edge_mark, "brownout pulse falls before the next ref_clk edge");
      check(aon_fell, $sformatf("%0.1f ns brownout at +%0.1f ns asserts aon_rst_n only",
                                brown_width[i], brown_phase[i]));
      wait (aon_rst_n === 1'b1);
      ref_cycles(1);
      check(cause == CAUSE_BROWNOUT, $sformatf(
            "%0.1f ns brownout at +%0.1f ns: cause %s one ref cycle after aon_rst_n releases",
            brown_width[i], brown_phase[i], cause.name()));
      check(brownout_logged_edge - edge_mark == 3, $sformatf(
            "%0.1f ns brownout logged at ref edge %0d after its rise, expected 3", brown_width[i],
            brownout_logged_edge - edge_mark));
      wait (core_rst_n === 1'b1);
      check(core_falls == n + 1, "the short brownout reset the core");
      check(cause == CAUSE_BROWNOUT, $sformatf("%0.1f ns brownout: cause %s at the core release",
                                               brown_width[i], cause.name()));
      boot_again();
    end

    // A long brownout after a watchdog reset
    $display("TEST Long brownout after a watchdog reset");
    watchdog_warm("long brownout");
    @(posedge ref_clk);
    #1.0;
    edge_mark = ref_edges;
    brownout  = 1'b1;
    #300.0;
    brownout = 1'b0;
    check(brownout_logged_edge - edge_mark == 3, $sformatf(
          "long brownout logged at ref edge %0d after its rise, expected 3",
          brownout_logged_edge - edge_mark));
    wait (aon_rst_n === 1'b1);
    ref_cycles(1);
    check(cause == CAUSE_BROWNOUT, $sformatf("long brownout: cause %s", cause.name()));
    boot_again();
    check(cause == CAUSE_BROWNOUT, "long brownout: cause survives the boot");

    // A short brownout while the watchdog pulse is still being synchronized
    $display("TEST Short brownout during a watchdog request");
    watchdog_warm("brownout during a watchdog");
    n = warm_rises;
    @(negedge ref_clk);
    wdog_req = 1'b1;
    pulse_brownout(2.0, 3.0);
    #10.0;
    wdog_req = 1'b0;
    wait (core_rst_n === 1'b1);
    check(cause == CAUSE_BROWNOUT, $sformatf("brownout during a watchdog: cause %s", cause.name()));
    check(warm_rises == n, "the watchdog request cut by the brownout runs no warm reset");
    boot_again();

    // A short brownout while the watchdog's warm reset runs
    $display("TEST Short brownout during a watchdog warm reset");
    @(negedge ref_clk);
    wdog_req = 1'b1;
    #20.0;
    wdog_req = 1'b0;
    wait (warm_rst === 1'b1);
    check(cause == CAUSE_WDOG, "cause watchdog while its warm reset runs");
    pulse_brownout(1.0, 4.0);
    wait (core_rst_n === 1'b1);
    check(cause == CAUSE_BROWNOUT, $sformatf("brownout in a warm reset: cause %s", cause.name()));
    boot_again();
    check(!warm_rst && cause == CAUSE_BROWNOUT, "no warm reset left over after the brownout");

    // Brownouts inside a POR leave the cause POR
    $display("TEST Brownout during POR");
    watchdog_warm("brownout inside POR");
    @(negedge ref_clk);
    por_n = 1'b0;
    ref_cycles(2);
    pulse_brownout(1.0, 3.0);
    ref_cycles(3);
    pulse_brownout(1.5, 100.0);
    ref_cycles(3);
    @(negedge ref_clk);
    por_n = 1'b1;
    wait (aon_por_n === 1'b1);
    ref_cycles(3);
    check(aon_rst_n && cause == CAUSE_POR, $sformatf("brownouts inside POR: cause %s",
                                                     cause.name()));
    boot_again();
    check(cause == CAUSE_POR, "cause POR after the boot");

    // A brownout that ends just before the POR releases aon_por_n is part of the POR
    $display("TEST Brownout ending with the POR");
    watchdog_warm("brownout ending with POR");
    @(negedge ref_clk);
    por_n = 1'b0;
    ref_cycles(2);
    brownout = 1'b1;
    ref_cycles(2);
    @(negedge ref_clk);
    por_n = 1'b1;
    @(posedge ref_clk);
    #8.0;
    check(!aon_por_n, "aon_por_n still asserted when the brownout ends");
    brownout = 1'b0;
    wait (aon_rst_n === 1'b1);
    ref_cycles(3);
    check(cause == CAUSE_POR, $sformatf("brownout ending before aon_por_n: cause %s",
                                        cause.name()));
    boot_again();

    // A brownout still high when aon_por_n releases holds the always-on reset by itself
    $display("TEST Brownout outlasting the POR");
    for (int i = 0; i < 2; i++) begin
      watchdog_warm("brownout outlasting POR");
      @(negedge ref_clk);
      por_n = 1'b0;
      ref_cycles(2);
      brownout = 1'b1;
      ref_cycles(2);
      @(negedge ref_clk);
      por_n = 1'b1;
      wait (aon_por_n === 1'b1);
      if (i == 0) #1.0;
      else ref_cycles(20);
      brownout = 1'b0;
      check(!aon_rst_n, "aon_rst_n still held by the brownout");
      wait (aon_rst_n === 1'b1);
      ref_cycles(1);
      check(cause == CAUSE_BROWNOUT, $sformatf("brownout %s after aon_por_n: cause %s",
                                               (i == 0) ? "1 ns" : "20 cycles", cause.name()));
      boot_again();
    end

    // Cold boot after a cooled hot shutdown: a cold reset with cause thermal
    $display("TEST Thermal cold boot");
    stuck[D_DMA]       = 1'b1;
    ramp_len[D_PERIPH] = 300;
    n = cold_rises;
    @(negedge ref_clk);
    therm_boot = 1'b1;
    @(negedge ref_clk);
    therm_boot = 1'b0;
    ref_cycles(2);
    check(cold_rises == n + 1 && cold_rst, "thermal boot request starts a cold reset");
    check(cause == CAUSE_THERMAL, "cause thermal after the thermal boot request");
    wait (core_rst_n === 1'b0);
    wait (core_rst_n === 1'b1);
    check(cause == CAUSE_THERMAL, "cause thermal survives the cold reset");

    // Group power-up with PERIPH turned off mid-ramp and DMA that never
    $display("TEST Group power-up with a domain turned off and one stuck");
    // starts: PERIPH is skipped, the wait for DMA times out with an error
    // and the chain goes on to MGMT.
    chain_errs = 0;
    wait (dom_st[D_PERIPH] == DomUp);
    target[D_PERIPH] = 1'b0;
    wait (dom_st[D_PERIPH] == DomOff);
    t0 = $realtime;
    n = 0;
    while (rst_n_out[R_MGMT] !== 1'b1 && n < 4 * ChainTimeoutCycles) begin
      sys_cycles(1);
      n++;
    end
    check(rst_n_out[R_MGMT] === 1'b1, $sformatf(
          "MGMT released past a stuck DMA (powering up %h, stage %0d)", powering_up,
          u_dut.u_chain.stage_q));
    check(chain_errs == 1 && last_chain_dom == D_DMA, $sformatf(
          "one chain error for DMA (%0d errors, domain %0d)", chain_errs, last_chain_dom));
    check($realtime - last_ramp_end >= ChainTimeoutCycles * SysPeriod,
          $sformatf("chain waited %0.1f ns after the last ramp", $realtime - last_ramp_end));
    check(!rst_n_out[R_DMA] && !rst_n_out[R_PERIPH], "DMA and PERIPH stay in reset");
    stuck[D_DMA] = 1'b0;
    wait (released[D_DMA] === 1'b1);
    check(rise_time[R_DMA] > rise_time[R_MGMT], "DMA released by its own extender afterwards");
    check(chain_errs == 1, "no second chain error");

    report("shp_rst_tb");
    $finish;
  end

  initial begin
    #5ms;
    $display("TEST FAILED shp_rst_tb (watchdog)");
    $finish;
  end

endmodule
