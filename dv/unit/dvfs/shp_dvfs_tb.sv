// Self-checking unit testbench of shp_dvfs with PLL, regulator and clock generator stand-ins.
`timescale 1ns / 1ps

module shp_dvfs_tb;

  import shp_pkg::*;
  import shp_unit_pkg::*;

  localparam int NumC = NUM_CLOCKS;
  localparam int Compute = 0;
  localparam int Noc = 1;
  localparam int Soc = 2;

  longint cycle;

  // CLOCK, RESET, MICROSECOND TICK
  logic clk;
  logic rst_n;
  logic us_tick;
  int   tick_count;

  initial begin
    clk = 1'b0;
    forever #1.111 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (tick_count == 449) begin
      tick_count <= 0;
      us_tick    <= 1'b1;
    end else begin
      tick_count <= tick_count + 1;
      us_tick    <= 1'b0;
    end
  end

  // SPECIFICATION TABLES
  // Entries as listed in the DVFS section of the interface specification.
  function automatic int spec_freq(int rail, int opp);
    if (rail == Soc) return 450;
    return 100 + 50 * opp;
  endfunction

  function automatic int spec_vcode(int rail, int opp);
    if (rail == Soc) return 40 + 5 * ((opp > 5) ? 5 : opp);
    return 30 + 5 * opp;
  endfunction

  function automatic opp_entry_t spec_entry(int rail, int opp);
    opp_entry_t e;
    int f;
    f = spec_freq(rail, opp);
    e.vcode = 8'(spec_vcode(rail, opp));
    e.pll.refdiv = 6'd1;
    e.pll.postdiv = 3'd2;
    e.pll.fbdiv = 12'(f / 50);
    e.mon_lo = 16'(f * 20 * 95 / 100);
    e.mon_hi = 16'(f * 20 * 105 / 100);
    return e;
  endfunction

  // Highest COMPUTE or NOC frequency a code supports
  function automatic int code_fmax(int code);
    return 100 + 10 * (code - 30);
  endfunction

  function automatic int cfg_freq(pll_cfg_t c);
    if (c.refdiv == 0 || c.postdiv == 0) return 0;
    return 100 * int'(c.fbdiv) / int'(c.refdiv) / int'(c.postdiv);
  endfunction

  // DUT
  dvfs_cfg_t                                    cfg;
  dvfs_stat_t                                   stat;
  logic        [NUM_RAILS-1:0][      OPP_W-1:0] cap;
  slice_stat_t [     NumC-1:0]                  slice_stat;
  pd_state_e   [NUM_DOMAINS-1:0]                 pd_state;
  clk_vec_t                                     park;
  logic                                         pll_sel;
  logic        [ NUM_SRCS-1:0]                  src_mask;
  logic        [ NUM_PLLS-1:0][METER_CNT_W-1:0] pll_lo;
  logic        [ NUM_PLLS-1:0][METER_CNT_W-1:0] pll_hi;
  logic                                         aon_park;
  logic                                         aon_parked;
  logic        [ NUM_PLLS-1:0]                  pll_en;
  pll_cfg_t    [ NUM_PLLS-1:0]                  pll_cfg;
  logic        [ NUM_PLLS-1:0]                  pll_lock;
  logic        [NUM_RAILS-1:0][    VCODE_W-1:0] vreg_code;
  logic        [NUM_RAILS-1:0]                  vreg_req;
  logic        [NUM_RAILS-1:0]                  vreg_ack;
  trim_t       [NUM_AVS_RAILS-1:0]              trim;
  trim_rsp_t   [NUM_AVS_RAILS-1:0]              trim_rsp;
  logic        [  VCODE_W-1:0]                  compute_code;

  shp_dvfs u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .us_tick_i        (us_tick),
      .cfg_i            (cfg),
      .stat_o           (stat),
      .therm_cap_i      (cap),
      .slice_stat_i     (slice_stat),
      .pd_state_i       (pd_state),
      .park_o           (park),
      .compute_pll_sel_o(pll_sel),
      .src_mask_o       (src_mask),
      .pll_lo_o         (pll_lo),
      .pll_hi_o         (pll_hi),
      .aon_park_i       (aon_park),
      .aon_parked_o     (aon_parked),
      .pll_en_o         (pll_en),
      .pll_cfg_o        (pll_cfg),
      .pll_lock_i       (pll_lock),
      .vreg_code_o      (vreg_code),
      .vreg_req_o       (vreg_req),
      .vreg_ack_i       (vreg_ack),
      .trim_i           (trim),
      .trim_rsp_o       (trim_rsp),
      .compute_code_o   (compute_code)
  );

  // PLL STAND-IN
  int lock_cycles[NUM_PLLS];
  int lock_count[NUM_PLLS];
  bit never_lock[NUM_PLLS];
  int fail_fbdiv[NUM_PLLS];  // this fbdiv never locks
  int drop_after[NUM_PLLS];  // lock drops this many cycles after it rose, 0 never
  int lock_high[NUM_PLLS];
  bit dead[NUM_PLLS];
  longint en_rise_at[NUM_PLLS];
  longint en_fall_at[NUM_PLLS];
  pll_cfg_t cfg_at_en[NUM_PLLS];
  logic [NUM_PLLS-1:0] pll_en_q;

  always @(posedge clk) begin
    pll_en_q <= pll_en;
    for (int p = 0; p < NUM_PLLS; p++) begin
      if (pll_en[p] && pll_en_q[p]) begin
        if (failed(pll_cfg[p] == cfg_at_en[p])) begin
          fail($sformatf("PLL%0d configuration changed while enabled", p));
        end
      end
      if (pll_en[p] && !pll_en_q[p]) begin
        en_rise_at[p] = cycle;
        cfg_at_en[p]  = pll_cfg[p];
      end
      if (!pll_en[p] && pll_en_q[p]) en_fall_at[p] = cycle;
      if (!pll_en[p]) begin
        pll_lock[p]   <= 1'b0;
        lock_count[p] <= 0;
        lock_high[p]  <= 0;
        dead[p]       <= 1'b0;
      end else if (pll_lock[p]) begin
        lock_high[p] <= lock_high[p] + 1;
        if (drop_after[p] != 0 && lock_high[p] + 1 >= drop_after[p]) begin
          pll_lock[p] <= 1'b0;
          dead[p]     <= 1'b1;
        end
      end else if (!dead[p] && !never_lock[p] && int'(pll_cfg[p].fbdiv) != fail_fbdiv[p]) begin
        lock_count[p] <= lock_count[p] + 1;
        if (lock_count[p] + 1 >= lock_cycles[p]) pll_lock[p] <= 1'b1;
      end
    end
  end

  // REGULATOR STAND-IN
  // floor_code is the lowest code the output may be at, counted from the request on a lower.
  int                                  settle_cycles[NUM_RAILS];
  bit                                  no_ack       [NUM_RAILS];
  int                                  vreg_count   [NUM_RAILS];
  int                                  floor_code   [NUM_RAILS];
  int                                  requests     [NUM_RAILS];
  longint                              ack_at       [NUM_RAILS];
  longint                              req_at       [NUM_RAILS];
  int                                  last_code    [NUM_RAILS];
  int                                  req_codes    [NUM_RAILS][$];
  longint                              req_cycles   [NUM_RAILS][$];
  logic   [NUM_RAILS-1:0]              vreg_req_q;
  logic   [NUM_RAILS-1:0][VCODE_W-1:0] vreg_code_q;

  always @(posedge clk) begin
    vreg_req_q  <= vreg_req;
    vreg_code_q <= vreg_code;
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (vreg_req[r] && vreg_req_q[r]) begin
        if (failed(vreg_code[r] == vreg_code_q[r])) begin
          fail($sformatf("rail %0d code changed with request high", r));
        end
      end
      if (vreg_req[r] && !vreg_req_q[r]) begin
        if (failed(!vreg_ack[r])) begin
          fail($sformatf("rail %0d request raised before the acknowledge fell", r));
        end
        requests[r]++;
        req_codes[r].push_back(int'(vreg_code[r]));
        req_cycles[r].push_back(cycle);
        req_at[r]    = cycle;
        last_code[r] = int'(vreg_code[r]);
        if (int'(vreg_code[r]) < floor_code[r]) floor_code[r] = int'(vreg_code[r]);
      end
      if (!vreg_req[r]) begin
        vreg_count[r] <= 0;
        vreg_ack[r]   <= 1'b0;
      end else if (!vreg_ack[r] && !no_ack[r]) begin
        vreg_count[r] <= vreg_count[r] + 1;
        if (vreg_count[r] + 1 >= settle_cycles[r]) begin
          vreg_ack[r] <= 1'b1;
          ack_at[r]     = cycle;
          floor_code[r] = int'(vreg_code[r]);
        end
      end
    end
  end

  // LOWEST COMPUTE CODE
  // Expected from the rule alone, seen at the ports: a step to a lower code takes it in the cycle
  // its request rises, a step to a higher code in the cycle its request falls after the ack, and a
  // step that times out leaves it. The stand-in holds its ack until the request falls and never
  // acks a step that times out, so the ack in the cycle the request falls tells the two apart.
  int expect_code;
  int code_falls;
  int code_rises;

  always @(posedge clk) begin
    if (!rst_n) begin
      expect_code = 0;
    end else begin
      if (vreg_req[Compute] && !vreg_req_q[Compute] && int'(vreg_code[Compute]) < expect_code) begin
        expect_code = int'(vreg_code[Compute]);
        code_falls++;
      end
      if (!vreg_req[Compute] && vreg_req_q[Compute] && vreg_ack[Compute]) begin
        if (int'(vreg_code_q[Compute]) > expect_code) code_rises++;
        expect_code = int'(vreg_code_q[Compute]);
      end
      if (failed(int'(compute_code) == expect_code)) begin
        fail($sformatf("COMPUTE code %0d, expected %0d", compute_code, expect_code));
      end
    end
  end

  // CLOCK GENERATOR STAND-IN
  // Each slice switches in a few cycles and reports parked until it has left the reference.
  clk_src_e sel_src   [NumC];
  clk_src_e cur_src   [NumC];
  clk_src_e pend_src  [NumC];
  int       busy_count[NumC];
  bit       gated     [NumC];
  bit       parked_st [NumC];
  bit       stuck     [NumC];  // reports busy and never moves
  longint   flip_at;
  logic     pll_sel_q;

  function automatic clk_src_e wanted_src(int c);
    if (park[c]) return SRC_REF;
    if (CLK_RAIL[c] == RAIL_COMPUTE && (sel_src[c] == SRC_PLL0 || sel_src[c] == SRC_PLL1)) begin
      return pll_sel ? SRC_PLL1 : SRC_PLL0;
    end
    return sel_src[c];
  endfunction

  always @(posedge clk) begin
    pll_sel_q <= pll_sel;
    if (pll_sel != pll_sel_q) flip_at = cycle;
    for (int c = 0; c < NumC; c++) begin
      if (stuck[c]) begin
        slice_stat[c].busy <= 1'b1;
        continue;
      end
      if (busy_count[c] > 0) begin
        if (busy_count[c] == 1) begin
          cur_src[c]   = pend_src[c];
          parked_st[c] = park[c] && pend_src[c] == SRC_REF;
        end
        busy_count[c]--;
      end else if (wanted_src(c) != cur_src[c]) begin
        pend_src[c]   = wanted_src(c);
        busy_count[c] = 3 + $urandom_range(0, 8);
      end
      slice_stat[c].src      <= cur_src[c];
      slice_stat[c].div      <= 7'd1;
      slice_stat[c].busy     <= busy_count[c] > 0;
      slice_stat[c].failover <= 1'b0;
      slice_stat[c].parked   <= parked_st[c];
      slice_stat[c].gated    <= gated[c];
    end
  end

  function automatic clk_vec_t rail_clocks(int rail);
    clk_vec_t v;
    for (int c = 0; c < NumC; c++) v[c] = int'(CLK_RAIL[c]) == rail;
    return v;
  endfunction

  // CONTINUOUS CHECKS
  // A slice may run only on a live PLL, and never faster than its rail's voltage allows.
  bit allow_dead_pll;
  bit off_test;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NumC; c++) begin
        int p;
        if (cur_src[c] >= SRC_PLL0 && busy_count[c] == 0) begin
          p = int'(cur_src[c]) - int'(SRC_PLL0);
          if (!allow_dead_pll) begin
            if (failed(pll_en[p] && pll_lock[p])) begin
              fail($sformatf("slice %0d runs on PLL%0d which is not locked", c, p));
            end
          end
          if (CLK_RAIL[c] != RAIL_SOC) begin
            if (failed(cfg_freq(pll_cfg[p]) <= code_fmax(floor_code[CLK_RAIL[c]]))) begin
              fail($sformatf("slice %0d at %0d MHz above the rail voltage (code %0d)", c,
                             cfg_freq(pll_cfg[p]), floor_code[CLK_RAIL[c]]));
            end
          end
        end
        if (park[c] && !off_test) begin
          if (failed(CLK_RAIL[c] != RAIL_COMPUTE)) fail($sformatf("COMPUTE slice %0d parked", c));
        end
      end
      check(src_mask[SRC_RO] == 1'b0 && src_mask[SRC_REF] == 1'b0, "RO or REF meter masked");
      for (int p = 0; p < NUM_PLLS; p++) begin
        if (!pll_en[p] && failed(src_mask[SRC_PLL0+p])) begin
          fail($sformatf("PLL%0d disabled but its meter unmasked", p));
        end
      end
      if (!off_test) check(aon_parked == 1'b0, "system OFF parking reported");
      // From the end of the OFF entry, a PLL stays masked until its rail's slices leave the park
      if (off_test && aon_parked) begin
        for (int p = 0; p < NUM_PLLS; p++) begin
          if (aon_park || (park & rail_clocks(p == 3 ? Soc : (p == 2 ? Noc : Compute))) != '0) begin
            if (failed(src_mask[SRC_PLL0+p])) fail($sformatf("PLL%0d meter unmasked in OFF", p));
          end
        end
      end
    end
  end

  // EVENT COUNTERS
  int done_count[NUM_RAILS];
  int err_count[NUM_RAILS];
  dvfs_err_t last_err[NUM_RAILS];
  longint done_at[NUM_RAILS];

  always @(posedge clk) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (stat.done_evt[r]) begin
        done_count[r]++;
        done_at[r] = cycle;
      end
      if (stat.err_evt[r]) begin
        err_count[r]++;
        last_err[r] = stat.err[r];
      end
    end
  end

  // TRIM RESPONSES
  int    step_ends    [NUM_AVS_RAILS];
  int    step_timeouts[NUM_AVS_RAILS];
  int    end_applied  [NUM_AVS_RAILS][$];
  int    done_applied [NUM_AVS_RAILS];

  always @(posedge clk) begin
    for (int r = 0; r < NUM_AVS_RAILS; r++) begin
      if (trim_rsp[r].step_end) begin
        step_ends[r]++;
        if (trim_rsp[r].timeout) step_timeouts[r]++;
        end_applied[r].push_back(int'(trim_rsp[r].applied));
      end
      if (stat.done_evt[r]) done_applied[r] = int'(trim_rsp[r].applied);
      if (failed(!(trim_rsp[r].timeout && !trim_rsp[r].step_end))) begin
        fail($sformatf("rail %0d trim timeout without a step end", r));
      end
    end
  end

  // After a timed-out trim step the AVS unit takes the applied trim as its wanted trim, in time
  // for the cycle after the step end
  bit avs_follow;

  always @(negedge clk) begin
    for (int r = 0; r < NUM_AVS_RAILS; r++) begin
      if (avs_follow && trim_rsp[r].step_end && trim_rsp[r].timeout) trim[r] = trim_rsp[r].applied;
    end
  end

  // OFF EPISODE RECORD
  longint   park_rise_at  [NUM_RAILS];
  longint   park_fall_at  [NUM_RAILS];
  longint   exit_ack_at   [NUM_RAILS];
  int       exit_code     [NUM_RAILS];
  longint   exit_en_at    [ NUM_PLLS];
  longint   parked_fall_at;
  clk_vec_t park_prev;
  logic     aon_park_q;
  logic     aon_parked_q;

  always @(posedge clk) begin
    park_prev    <= park;
    aon_park_q   <= aon_park;
    aon_parked_q <= aon_parked;
    for (int r = 0; r < NUM_RAILS; r++) begin
      if ((park & rail_clocks(r)) != '0 && (park_prev & rail_clocks(r)) == '0) park_rise_at[r] = cycle;
      if ((park & rail_clocks(r)) == '0 && (park_prev & rail_clocks(r)) != '0) park_fall_at[r] = cycle;
    end
    if (aon_park && !aon_park_q) begin
      for (int r = 0; r < NUM_RAILS; r++) exit_ack_at[r] = 0;
      for (int p = 0; p < NUM_PLLS; p++) exit_en_at[p] = 0;
    end
    if (!aon_park && aon_parked) begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        if (vreg_ack[r] && exit_ack_at[r] == 0) begin
          exit_ack_at[r] = cycle;
          exit_code[r]   = int'(vreg_code[r]);
        end
      end
      for (int p = 0; p < NUM_PLLS; p++) begin
        if (pll_en[p] && !pll_en_q[p] && exit_en_at[p] == 0) exit_en_at[p] = cycle;
      end
    end
    if (!aon_parked && aon_parked_q) parked_fall_at = cycle;
  end

  // HELPERS
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic write_opp(input int rail, input int opp);
    @(negedge clk);
    cfg.opp_we[rail]  = 1'b1;
    cfg.opp_req[rail] = OPP_W'(opp);
    @(negedge clk);
    cfg.opp_we = '0;
  endtask

  task automatic wait_idle(input int rail, input int limit);
    int n;
    n = 0;
    wait_cycles(6);
    while (stat.rail[rail].busy && n < limit) begin
      @(posedge clk);
      n++;
    end
    check(!stat.rail[rail].busy, $sformatf("rail %0d still busy after %0d cycles", rail, limit));
    wait_cycles(3);
  endtask

  task automatic clear_counts();
    for (int r = 0; r < NUM_RAILS; r++) begin
      done_count[r] = 0;
      err_count[r]  = 0;
      requests[r]   = 0;
      req_codes[r].delete();
      req_cycles[r].delete();
    end
    for (int r = 0; r < NUM_AVS_RAILS; r++) begin
      step_ends[r]     = 0;
      step_timeouts[r] = 0;
      end_applied[r].delete();
    end
  endtask

  task automatic place_slices();
    for (int c = 0; c < NumC; c++) begin
      if (CLK_RAIL[c] == RAIL_COMPUTE) sel_src[c] = SRC_PLL0;
      else if (CLK_RAIL[c] == RAIL_NOC) sel_src[c] = SRC_PLL2;
      else sel_src[c] = SRC_PLL3;
    end
    sel_src[C_OBS] = SRC_RO;
    sel_src[C_UART] = SRC_RO;
    gated[C_MEMCTL_PHY] = 1'b1;
    wait_cycles(30);
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(3);
    for (int c = 0; c < NumC; c++) begin
      sel_src[c]    = SRC_RO;
      cur_src[c]    = SRC_RO;
      busy_count[c] = 0;
      parked_st[c]  = 1'b0;
      gated[c]      = 1'b0;
    end
    for (int r = 0; r < NUM_RAILS; r++) floor_code[r] = 0;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // TESTS
  task automatic test_boot();
    clear_counts();
    do_reset();
    for (int r = 0; r < NUM_RAILS; r++) wait_idle(r, 20000);
    for (int r = 0; r < NUM_RAILS; r++) begin
      check(done_count[r] == 1 && err_count[r] == 0, $sformatf("boot: rail %0d one DVFS_DONE", r));
      check(requests[r] == 1, $sformatf("boot: rail %0d one regulator request", r));
      check(last_code[r] == spec_vcode(r, 0), $sformatf("boot: rail %0d code", r));
      check(stat.rail[r].cur == 0, $sformatf("boot: rail %0d at OPP 0", r));
    end
    check(pll_en == 4'b1101, "boot: PLL0, PLL2, PLL3 enabled, PLL1 spare");
    check(pll_sel == 1'b0 && stat.rail[Compute].active_pll == 1'b0, "boot: compute on PLL0");
    check(pll_cfg[0] == spec_entry(Compute, 0).pll, "boot: PLL0 configuration");
    check(pll_cfg[2] == spec_entry(Noc, 0).pll, "boot: PLL2 configuration");
    check(pll_cfg[3] == spec_entry(Soc, 0).pll, "boot: PLL3 configuration");
    check(pll_lo[0] == spec_entry(Compute, 0).mon_lo && pll_hi[0] == spec_entry(Compute, 0).mon_hi,
          "boot: PLL0 limits");
    check(pll_lo[3] == 16'd8550 && pll_hi[3] == 16'd9450, "boot: PLL3 limits");
    check(src_mask[SRC_PLL1] && !src_mask[SRC_PLL0] && !src_mask[SRC_PLL2] && !src_mask[SRC_PLL3],
          "boot: only the spare meter masked");
    for (int r = 0; r < NUM_RAILS; r++) begin
      check(en_rise_at[r==Compute?0 : r+1] > ack_at[r], $sformatf(
            "boot: rail %0d voltage before PLL", r));
    end
  endtask

  task automatic test_compute_raise();
    longint start;
    longint budget;
    clear_counts();
    place_slices();
    start = cycle;
    write_opp(Compute, 6);
    wait_idle(Compute, 50000);
    budget = longint'(settle_cycles[Compute] + lock_cycles[1] + 200);
    $display("FIGURE compute_raise_cycles %0d %0d", done_at[Compute] - start, budget);
    check(done_at[Compute] - start <= budget, "raise: within settle + lock + 200 cycles");
    check(done_count[Compute] == 1 && err_count[Compute] == 0, "raise: one DVFS_DONE");
    check(last_code[Compute] == spec_vcode(Compute, 6), "raise: code of OPP 6");
    check(ack_at[Compute] < en_rise_at[1], "raise: voltage settled before the spare is enabled");
    check(cfg_at_en[1] == spec_entry(Compute, 6).pll, "raise: spare configured from OPP 6");
    check(en_rise_at[1] < flip_at, "raise: flip after the spare is enabled");
    check(pll_sel == 1'b1 && stat.rail[Compute].active_pll == 1'b1, "raise: PLL1 active");
    check(pll_en[1] && !pll_en[0], "raise: old PLL disabled");
    check(en_fall_at[0] > flip_at, "raise: old PLL disabled after the flip");
    check(stat.rail[Compute].cur == 6, "raise: OPP_STAT cur 6");
    check(pll_lo[1] == spec_entry(Compute, 6).mon_lo && pll_hi[1] == spec_entry(Compute, 6).mon_hi,
          "raise: PLL1 limits from OPP 6");
    check(!src_mask[SRC_PLL1] && src_mask[SRC_PLL0], "raise: masks after the move");
    for (int c = C_CL0_CORE; c < C_NOC; c++) begin
      check(cur_src[c] == SRC_PLL1, $sformatf("raise: slice %0d on PLL1", c));
    end
    check(requests[Noc] == 0 && requests[Soc] == 0, "raise: other rails untouched");
  endtask

  task automatic test_compute_lower();
    clear_counts();
    write_opp(Compute, 2);
    wait_idle(Compute, 50000);
    check(done_count[Compute] == 1 && err_count[Compute] == 0, "lower: one DVFS_DONE");
    check(cfg_at_en[0] == spec_entry(Compute, 2).pll, "lower: PLL0 configured from OPP 2");
    check(flip_at < req_at[Compute], "lower: clocks moved before the regulator request");
    check(en_fall_at[1] < req_at[Compute], "lower: old PLL off before the regulator request");
    check(last_code[Compute] == spec_vcode(Compute, 2), "lower: code of OPP 2");
    check(pll_sel == 1'b0 && stat.rail[Compute].cur == 2, "lower: PLL0 active at OPP 2");
  endtask

  task automatic test_noc_relock();
    longint park_seen;
    clear_counts();
    park_seen = 0;
    write_opp(Noc, 3);
    fork
      begin
        while (park_seen == 0) begin
          @(posedge clk);
          if (park[C_NOC]) park_seen = cycle;
        end
      end
      wait_idle(Noc, 50000);
    join_any
    wait_idle(Noc, 50000);
    disable fork;
    check(done_count[Noc] == 1 && err_count[Noc] == 0, "noc: one DVFS_DONE");
    check(park_seen > ack_at[Noc], "noc: park after the voltage settled");
    check(en_fall_at[2] > park_seen, "noc: PLL2 disabled after the park");
    check(cfg_at_en[2] == spec_entry(Noc, 3).pll, "noc: PLL2 configured from OPP 3");
    check(park == '0, "noc: park released");
    check(cur_src[C_NOC] == SRC_PLL2 && cur_src[C_L2] == SRC_PLL2, "noc: slices back on PLL2");
    check(stat.rail[Noc].cur == 3, "noc: OPP_STAT cur 3");
    check(pll_lo[2] == spec_entry(Noc, 3).mon_lo, "noc: PLL2 limits from OPP 3");
  endtask

  // MEMCTL_PHY on PLL2 refuses a NOC relock while MEMCTL is powered, gated (IDLE) or not
  task automatic test_noc_refused();
    int req_before;
    clear_counts();
    pd_state[D_MEMCTL]  = PD_NORMAL;
    gated[C_MEMCTL_PHY] = 1'b0;
    wait_cycles(20);
    req_before = requests[Noc];
    write_opp(Noc, 5);
    wait_idle(Noc, 5000);
    wait_cycles(200);
    check(err_count[Noc] == 1 && last_err[Noc] == 4'b0001, "refuse: DVFS_ERR with only the refused bit");
    check(requests[Noc] == req_before, "refuse: no regulator request");
    check(stat.rail[Noc].cur == 3 && !stat.rail[Noc].busy, "refuse: rail stays and waits");

    gated[C_MEMCTL_PHY] = 1'b1;
    wait_cycles(20);
    write_opp(Noc, 5);
    wait_idle(Noc, 5000);
    wait_cycles(200);
    check(err_count[Noc] == 2 && last_err[Noc] == 4'b0001 && requests[Noc] == req_before,
          "refuse: refused with MEMCTL_PHY gated and MEMCTL powered");
    check(stat.rail[Noc].cur == 3, "refuse: rail stays with MEMCTL_PHY gated");

    pd_state[D_MEMCTL] = PD_OFF;
    wait_cycles(20);
    write_opp(Noc, 5);
    wait_idle(Noc, 50000);
    check(done_count[Noc] == 1 && stat.rail[Noc].cur == 5, "refuse: accepted with MEMCTL off");
  endtask

  task automatic test_soc_voltage_only();
    longint fall_before;
    clear_counts();
    fall_before = en_fall_at[3];
    write_opp(Soc, 5);
    wait_idle(Soc, 50000);
    check(done_count[Soc] == 1 && stat.rail[Soc].cur == 5, "soc: DVFS_DONE at OPP 5");
    check(last_code[Soc] == spec_vcode(Soc, 5), "soc: code of OPP 5");
    check(en_fall_at[3] == fall_before && pll_en[3], "soc: PLL3 never relocked");
    check(cur_src[C_SYS] == SRC_PLL3, "soc: SYS stays on PLL3");
  endtask

  task automatic test_cap();
    clear_counts();
    write_opp(Compute, 6);
    wait_idle(Compute, 50000);
    cap[Compute] = 3'd3;
    wait_idle(Compute, 50000);
    check(stat.rail[Compute].cur == 3 && stat.rail[Compute].target == 3, "cap: rail at the cap");
    cap[Compute] = 3'd7;
    wait_idle(Compute, 50000);
    check(stat.rail[Compute].cur == 6, "cap: released back to OPP_REQ");
    check(err_count[Compute] == 0 && done_count[Compute] == 3, "cap: three transitions");
  endtask

  task automatic test_newest();
    clear_counts();
    write_opp(Compute, 1);
    wait_cycles(5);
    write_opp(Compute, 4);
    write_opp(Compute, 7);
    wait_cycles(5);
    write_opp(Compute, 5);
    wait_idle(Compute, 50000);
    check(stat.rail[Compute].cur == 5, "newest: ends at the last OPP_REQ");
    check(done_count[Compute] == 2, "newest: intermediate targets skipped");
  endtask

  task automatic test_lock_timeout();
    bit sel_before;
    int code_before;
    clear_counts();
    cfg.lock_timeout_us = 16'd10;
    sel_before = pll_sel;
    code_before = spec_vcode(Compute, stat.rail[Compute].cur);
    never_lock[0] = 1'b1;
    never_lock[1] = 1'b1;
    write_opp(Compute, 7);
    wait_idle(Compute, 50000);
    check(err_count[Compute] == 1 && last_err[Compute].lock_timeout,
          "lock timeout: DVFS_ERR lock_timeout");
    check(stat.rail[Compute].cur == 5 && pll_sel == sel_before, "lock timeout: old OPP and PLL");
    check(!pll_en[~sel_before], "lock timeout: spare disabled");
    check(last_code[Compute] == code_before, "lock timeout: voltage back to the old code");
    wait_cycles(2000);
    check(!stat.rail[Compute].busy && err_count[Compute] == 1,
          "lock timeout: no retry without a request");
    never_lock[0] = 1'b0;
    never_lock[1] = 1'b0;
    write_opp(Compute, 7);
    wait_idle(Compute, 50000);
    check(stat.rail[Compute].cur == 7 && done_count[Compute] == 1, "lock timeout: retry succeeds");
    cfg.lock_timeout_us = PLL_LOCK_TIMEOUT_US_RESET;
  endtask

  task automatic test_lock_lost();
    clear_counts();
    drop_after[~pll_sel] = 5;
    write_opp(Compute, 2);
    wait_idle(Compute, 50000);
    check(err_count[Compute] == 1 && last_err[Compute].lock_lost, "lock lost: DVFS_ERR lock_lost");
    check(stat.rail[Compute].cur == 7, "lock lost: old OPP");
    check(last_code[Compute] == spec_vcode(Compute, 7), "lock lost: no voltage lowered");
    drop_after[0] = 0;
    drop_after[1] = 0;
  endtask

  task automatic test_vreg_timeout();
    longint en_before;
    clear_counts();
    cfg.vreg_timeout_us = 16'd5;
    no_ack[Compute] = 1'b1;
    write_opp(Compute, 1);
    wait_idle(Compute, 50000);
    check(err_count[Compute] == 1 && last_err[Compute].vreg_timeout,
          "vreg lower: DVFS_ERR vreg_timeout");
    check(stat.rail[Compute].cur == 1, "vreg lower: frequency already moved, cur is the new OPP");
    no_ack[Compute] = 1'b0;
    write_opp(Compute, 4);
    wait_idle(Compute, 50000);
    check(stat.rail[Compute].cur == 4, "vreg: recovered");
    clear_counts();
    en_before = en_rise_at[0] > en_rise_at[1] ? en_rise_at[0] : en_rise_at[1];
    no_ack[Compute] = 1'b1;
    write_opp(Compute, 6);
    wait_idle(Compute, 50000);
    check(err_count[Compute] == 1 && last_err[Compute].vreg_timeout,
          "vreg raise: DVFS_ERR vreg_timeout");
    check(stat.rail[Compute].cur == 4, "vreg raise: old OPP");
    check(en_rise_at[0] <= en_before && en_rise_at[1] <= en_before, "vreg raise: no PLL enabled");
    no_ack[Compute] = 1'b0;
    cfg.vreg_timeout_us = VREG_TIMEOUT_US_RESET;
    write_opp(Compute, 4);
    wait_idle(Compute, 50000);
  endtask

  task automatic test_noc_restore();
    clear_counts();
    cfg.lock_timeout_us = 16'd10;
    fail_fbdiv[2] = int'(spec_entry(Noc, 6).pll.fbdiv);
    write_opp(Noc, 6);
    wait_idle(Noc, 80000);
    check(err_count[Noc] == 1 && last_err[Noc].lock_timeout, "noc restore: DVFS_ERR lock_timeout");
    check(stat.rail[Noc].cur == 5, "noc restore: old OPP");
    check(pll_en[2] && pll_cfg[2] == spec_entry(Noc, 5).pll,
          "noc restore: PLL2 back on the old configuration");
    check(park == '0 && cur_src[C_NOC] == SRC_PLL2, "noc restore: slices back on PLL2");
    check(last_code[Noc] == spec_vcode(Noc, 5), "noc restore: voltage back to the old code");
    check(pll_lo[2] == spec_entry(Noc, 5).mon_lo, "noc restore: old limits");
    fail_fbdiv[2] = 0;
    cfg.lock_timeout_us = PLL_LOCK_TIMEOUT_US_RESET;
  endtask

  task automatic test_noc_double_fail();
    clear_counts();
    cfg.lock_timeout_us = 16'd10;
    never_lock[2] = 1'b1;
    write_opp(Noc, 6);
    wait_idle(Noc, 80000);
    check(err_count[Noc] == 1 && last_err[Noc].lock_timeout, "noc double: DVFS_ERR lock_timeout");
    check(stat.rail[Noc].cur == 5 && !pll_en[2], "noc double: old OPP, PLL2 disabled");
    check(park[C_NOC] && cur_src[C_NOC] == SRC_REF,
          "noc double: NOC stays parked on the reference");
    check(last_code[Noc] == spec_vcode(Noc, 5), "noc double: voltage back to the old code");
    never_lock[2] = 1'b0;
    cfg.lock_timeout_us = PLL_LOCK_TIMEOUT_US_RESET;
    write_opp(Noc, 5);
    wait_idle(Noc, 80000);
    check(done_count[Noc] == 1 && stat.rail[Noc].cur == 5, "noc double: same OPP request relocks");
    check(pll_en[2] && pll_cfg[2] == spec_entry(Noc, 5).pll, "noc double: PLL2 running OPP 5");
    check(park == '0 && cur_src[C_NOC] == SRC_PLL2, "noc double: slices back on PLL2");
  endtask

  task automatic test_reset_mid();
    clear_counts();
    write_opp(Compute, 0);
    wait_cycles(settle_cycles[Compute] / 2);
    check(stat.rail[Compute].busy, "reset: transition in flight");
    do_reset();
    check(pll_en == '0 && vreg_req == '0 && pll_sel == 1'b0 && park == '0,
          "reset: outputs cleared");
    for (int r = 0; r < NUM_RAILS; r++) wait_idle(r, 20000);
    check(stat.rail[Compute].cur == 0 && pll_en == 4'b1101, "reset: boot again to OPP 0");
    check(done_count[Compute] == 1 && done_count[Noc] == 1, "reset: boot DVFS_DONE");
  endtask

  function automatic int event_total(input int count[NUM_RAILS]);
    return count[0] + count[1] + count[2];
  endfunction

  function automatic int active_pll_of(int rail);
    if (rail == Compute) return pll_sel ? 1 : 0;
    return rail + 1;
  endfunction

  task automatic wait_parked(input bit level, input int limit);
    int n;
    n = 0;
    while (aon_parked != level && n < limit) begin
      @(posedge clk);
      n++;
    end
    check(aon_parked == level, $sformatf("aon_parked_o not %0d after %0d cycles", level, limit));
  endtask

  task automatic set_park(input bit level);
    @(negedge clk);
    aon_park = level;
  endtask

  // A NOC slice that never reports parked aborts the relock before the PLL is touched
  task automatic test_park_timeout();
    longint fall_before;
    clear_counts();
    place_slices();
    write_opp(Noc, 2);
    wait_idle(Noc, 80000);
    clear_counts();
    fall_before = en_fall_at[2];
    stuck[C_L2] = 1'b1;
    write_opp(Noc, 4);
    wait_idle(Noc, 80000);
    check(err_count[Noc] == 1 && last_err[Noc].switch_timeout && !last_err[Noc].lock_timeout,
          "park timeout: DVFS_ERR switch_timeout");
    check(stat.rail[Noc].cur == 2, "park timeout: old OPP");
    check(en_fall_at[2] == fall_before && pll_en[2] && pll_cfg[2] == spec_entry(Noc, 2).pll,
          "park timeout: PLL2 never relocked");
    check(requests[Noc] == 2 && last_code[Noc] == spec_vcode(Noc, 2),
          "park timeout: voltage back to the old code");
    check(park == '0 && cur_src[C_NOC] == SRC_PLL2, "park timeout: slices returned");
    wait_cycles(2000);
    check(!stat.rail[Noc].busy && err_count[Noc] == 1, "park timeout: no retry without a request");
    stuck[C_L2] = 1'b0;
    write_opp(Noc, 4);
    wait_idle(Noc, 80000);
    check(done_count[Noc] == 1 && stat.rail[Noc].cur == 4, "park timeout: retry succeeds");
  endtask

  // A COMPUTE slice that never leaves the old PLL sends the pair back to it
  task automatic test_move_timeout();
    bit     sel_before;
    longint fall_before;
    int     opp_before;
    clear_counts();
    sel_before  = pll_sel;
    opp_before  = stat.rail[Compute].cur;
    fall_before = en_fall_at[sel_before];
    stuck[C_CL0_CORE+3] = 1'b1;
    write_opp(Compute, opp_before + 3);
    wait_idle(Compute, 80000);
    check(err_count[Compute] == 1 && last_err[Compute].switch_timeout,
          "move timeout: DVFS_ERR switch_timeout");
    check(stat.rail[Compute].cur == opp_before && pll_sel == sel_before,
          "move timeout: old OPP on the old PLL");
    check(pll_en[sel_before] && !pll_en[~sel_before] && en_fall_at[sel_before] == fall_before,
          "move timeout: old PLL kept, new PLL disabled");
    check(last_code[Compute] == spec_vcode(Compute, opp_before),
          "move timeout: voltage back to the old code");
    for (int c = C_CL0_CORE; c < C_NOC; c++) begin
      check(cur_src[c] == (sel_before ? SRC_PLL1 : SRC_PLL0), $sformatf(
            "move timeout: slice %0d on the old PLL", c));
    end
    stuck[C_CL0_CORE+3] = 1'b0;
    write_opp(Compute, opp_before + 3);
    wait_idle(Compute, 80000);
    check(done_count[Compute] == 1 && stat.rail[Compute].cur == opp_before + 3,
          "move timeout: retry succeeds");
  endtask

  // A NOC slice that parks but never returns ends a lower at the new OPP without the voltage step
  task automatic test_return_timeout();
    clear_counts();
    fork
      begin
        while (!park[C_L2]) @(posedge clk);
        while (park[C_L2]) @(posedge clk);
        stuck[C_L2] = 1'b1;
      end
      write_opp(Noc, 3);
    join
    wait_idle(Noc, 80000);
    check(err_count[Noc] == 1 && last_err[Noc].switch_timeout,
          "return timeout: DVFS_ERR switch_timeout");
    check(stat.rail[Noc].cur == 3 && pll_en[2] && pll_cfg[2] == spec_entry(Noc, 3).pll,
          $sformatf("return timeout: new OPP runs on PLL2 (cur %0d en %0d fbdiv %0d)",
                    stat.rail[Noc].cur, pll_en[2], pll_cfg[2].fbdiv));
    check(requests[Noc] == 0 && last_code[Noc] == spec_vcode(Noc, 4),
          "return timeout: voltage left at the higher code");
    check(park == '0, "return timeout: park released");
    stuck[C_L2] = 1'b0;
    wait_cycles(50);
    check(cur_src[C_L2] == SRC_PLL2, "return timeout: slice returns once it answers");
  endtask

  // System OFF entry and exit on every rail
  task automatic test_off_park();
    clk_src_e src_before [NumC];
    pll_cfg_t cfg_before [NUM_RAILS];
    int       opp_before [NUM_RAILS];
    int       code_before[NUM_RAILS];
    bit       sel_before;
    off_test = 1'b1;
    write_opp(Compute, 5);
    write_opp(Soc, 2);
    wait_idle(Compute, 80000);
    wait_idle(Soc, 80000);
    clear_counts();
    sel_before = pll_sel;
    for (int c = 0; c < NumC; c++) src_before[c] = cur_src[c];
    for (int r = 0; r < NUM_RAILS; r++) begin
      opp_before[r]  = stat.rail[r].cur;
      code_before[r] = last_code[r];
      cfg_before[r]  = pll_cfg[active_pll_of(r)];
    end

    set_park(1'b1);
    wait_parked(1'b1, 20000);
    check(pll_en == '0, "off: every PLL disabled");
    check(src_mask[SRC_PLL3:SRC_PLL0] == '1, "off: every PLL meter masked");
    for (int r = 0; r < NUM_RAILS; r++) begin
      int p;
      p = (r == Compute) ? (sel_before ? 1 : 0) : r + 1;
      check(en_fall_at[p] > park_rise_at[r], $sformatf("off: rail %0d parked before its PLL stops", r));
      check(req_at[r] > en_fall_at[p], $sformatf("off: rail %0d voltage after its PLL stops", r));
      check(requests[r] == 1 && last_code[r] == spec_vcode(r, 0), $sformatf(
            "off: rail %0d at the OPP 0 code", r));
      check(stat.rail[r].busy && stat.rail[r].cur == opp_before[r], $sformatf(
            "off: rail %0d busy and keeps its OPP", r));
    end
    for (int c = 0; c < NumC; c++) begin
      if (int'(src_before[c]) >= int'(SRC_PLL0)) begin
        check(park[c] && cur_src[c] == SRC_REF, $sformatf("off: slice %0d parked on REF", c));
      end
    end
    check(cur_src[C_SYS] == SRC_REF, "off: SYS on the reference");
    check(event_total(done_count) == 0 && event_total(err_count) == 0, "off: no DVFS event");

    // An OPP request during OFF waits for the exit
    write_opp(Noc, 5);
    wait_cycles(2000);
    check(aon_parked && requests[Noc] == 1 && stat.rail[Noc].cur == opp_before[Noc],
          "off: request held while parked");

    set_park(1'b0);
    wait_parked(1'b0, 40000);
    wait_cycles(2);
    for (int r = 0; r < NUM_RAILS; r++) begin
      int p;
      p = (r == Compute) ? (sel_before ? 1 : 0) : r + 1;
      check(exit_code[r] == code_before[r], $sformatf("exit: rail %0d back to its old code", r));
      check(exit_ack_at[r] != 0 && exit_ack_at[r] < exit_en_at[p], $sformatf(
            "exit: rail %0d voltage before its PLL", r));
      check(exit_en_at[p] < park_fall_at[r] && park_fall_at[r] <= parked_fall_at, $sformatf(
            "exit: rail %0d unparked after the lock and before the end", r));
      check(cfg_at_en[p] == cfg_before[r], $sformatf("exit: rail %0d PLL at its old setting", r));
    end
    check(pll_sel == sel_before && !pll_en[~sel_before], "exit: same active PLL, spare off");
    wait_cycles(50);
    for (int c = 0; c < NumC; c++) begin
      if (CLK_RAIL[c] != RAIL_NOC) begin
        check(cur_src[c] == src_before[c], $sformatf("exit: slice %0d back on its source", c));
      end
    end
    check(event_total(err_count) == 0 && done_count[Compute] == 0 && done_count[Soc] == 0,
          "exit: no DVFS event on COMPUTE and SOC");
    wait_idle(Noc, 80000);
    check(stat.rail[Noc].cur == 5 && done_count[Noc] == 1, "exit: held NOC request taken after");
    check(cur_src[C_NOC] == SRC_PLL2, "exit: NOC back on PLL2");
    off_test = 1'b0;
  endtask

  // A park request that meets a running transition waits for its end
  task automatic test_off_meets_transition();
    off_test = 1'b1;
    clear_counts();
    write_opp(Compute, 7);
    wait_cycles(20);
    check(stat.rail[Compute].busy && vreg_req[Compute], "meet: transition running");
    set_park(1'b1);
    wait_parked(1'b1, 40000);
    check(done_count[Compute] == 1 && stat.rail[Compute].cur == 7, "meet: transition completed");
    check(park_rise_at[Compute] > done_at[Compute], "meet: park after the transition ends");
    set_park(1'b0);
    wait_parked(1'b0, 40000);
    check(exit_code[Compute] == spec_vcode(Compute, 7), "meet: exit to the new OPP code");
    check(pll_cfg[active_pll_of(Compute)] == spec_entry(Compute, 7).pll,
          "meet: exit relocks the new OPP");
    check(event_total(err_count) == 0, "meet: no DVFS_ERR");
    off_test = 1'b0;
  endtask

  // A lock timeout on the exit leaves that rail on the reference and ends the exit
  task automatic test_off_exit_lock_timeout();
    off_test = 1'b1;
    clear_counts();
    cfg.lock_timeout_us = 16'd10;
    set_park(1'b1);
    wait_parked(1'b1, 40000);
    never_lock[2] = 1'b1;
    set_park(1'b0);
    wait_parked(1'b0, 40000);
    check(err_count[Noc] == 1 && last_err[Noc].lock_timeout && !last_err[Noc].switch_timeout,
          "exit lock: NOC DVFS_ERR lock_timeout");
    check(err_count[Compute] == 0 && err_count[Soc] == 0, "exit lock: other rails clean");
    check(!pll_en[2] && park[C_NOC] && cur_src[C_NOC] == SRC_REF,
          "exit lock: PLL2 off, NOC stays on the reference");
    check(pll_en[3] && cur_src[C_SYS] == SRC_PLL3, "exit lock: SOC restored");
    wait_cycles(2000);
    check(!stat.rail[Noc].busy, "exit lock: NOC waits for a request");
    never_lock[2] = 1'b0;
    cfg.lock_timeout_us = PLL_LOCK_TIMEOUT_US_RESET;
    write_opp(Noc, stat.rail[Noc].cur);
    wait_idle(Noc, 80000);
    check(done_count[Noc] == 1 && pll_en[2] && park == '0 && cur_src[C_NOC] == SRC_PLL2,
          "exit lock: same OPP request relocks and returns the slices");
    off_test = 1'b0;
  endtask

  // The OFF park code is that of the lowest entry that runs at the reference rate or faster
  task automatic test_off_park_code();
    opp_entry_t slow;
    off_test = 1'b1;
    clear_counts();
    for (int e = 0; e < 2; e++) begin
      slow = spec_entry(Soc, e);
      slow.pll.fbdiv = 12'd1;  // 50 MHz, below the reference
      cfg.table_entry[Soc][e] = slow;
    end
    wait_cycles(10);
    set_park(1'b1);
    wait_parked(1'b1, 40000);
    check(requests[Soc] == 1 && last_code[Soc] == spec_vcode(Soc, 2), $sformatf(
          "park code: SOC parks at entry 2's code (%0d)", last_code[Soc]));
    check(last_code[Noc] == spec_vcode(Noc, 0), "park code: NOC entry 0 runs at 100 MHz");
    set_park(1'b0);
    wait_parked(1'b0, 40000);
    for (int e = 0; e < 2; e++) cfg.table_entry[Soc][e] = spec_entry(Soc, e);
    check(event_total(err_count) == 0, "park code: no DVFS_ERR");
    off_test = 1'b0;
  endtask

  // An OFF exit on a rail whose PLL was down returns the slices that the entry parked, and leaves
  // those parked before it on the reference
  task automatic test_off_exit_without_pll();
    off_test = 1'b1;
    clear_counts();
    sel_src[C_DMA_CFG] = SRC_RO;
    wait_cycles(40);
    cfg.lock_timeout_us = 16'd10;
    set_park(1'b1);
    wait_parked(1'b1, 40000);
    never_lock[2] = 1'b1;
    set_park(1'b0);
    wait_parked(1'b0, 40000);
    never_lock[2] = 1'b0;
    cfg.lock_timeout_us = PLL_LOCK_TIMEOUT_US_RESET;
    check(!pll_en[2] && park[C_NOC] && !park[C_DMA_CFG] && cur_src[C_DMA_CFG] == SRC_RO,
          "no PLL: NOC left parked on a dead PLL2, DMA_CFG on RO");
    clear_counts();

    // DMA_CFG is mid-switch when the second entry parks the rail
    stuck[C_DMA_CFG] = 1'b1;
    set_park(1'b1);
    wait_cycles(60);
    stuck[C_DMA_CFG] = 1'b0;
    wait_parked(1'b1, 40000);
    check(park[C_DMA_CFG] && cur_src[C_DMA_CFG] == SRC_REF, "no PLL: DMA_CFG parked by the entry");
    set_park(1'b0);
    wait_parked(1'b0, 40000);
    wait_cycles(50);
    check(!park[C_DMA_CFG] && cur_src[C_DMA_CFG] == SRC_RO, "no PLL: DMA_CFG returned by the exit");
    check(park[C_NOC] && cur_src[C_NOC] == SRC_REF && !pll_en[2],
          "no PLL: NOC stays parked while PLL2 is down");
    check(event_total(err_count) == 0, "no PLL: no DVFS_ERR");

    write_opp(Noc, stat.rail[Noc].cur);
    wait_idle(Noc, 80000);
    check(pll_en[2] && park == '0 && cur_src[C_NOC] == SRC_PLL2, "no PLL: a request relocks PLL2");
    off_test = 1'b0;
  endtask

  // TRIM STEPS
  // Expected codes are table code plus trim, clamped to 0..255, from the section on applying a
  // trim. Slices stay on the RO, so the voltage checks of the slices do not see negative trims.
  function automatic string codes_text(int rail);
    string t;
    t = "";
    for (int i = 0; i < req_codes[rail].size(); i++) t = {t, $sformatf(" %0d", req_codes[rail][i])};
    return t;
  endfunction

  // Values past the expected ones are left at None
  localparam int None = 1000;

  function automatic bit list_is(int got[$], int a, int b = None, int c = None);
    int want[3];
    int size;
    want = '{a, b, c};
    size = (c != None) ? 3 : (b != None) ? 2 : 1;
    if (got.size() != size) return 1'b0;
    for (int i = 0; i < size; i++) if (got[i] != want[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit codes_are(int rail, int a, int b = None, int c = None);
    return list_is(req_codes[rail], a, b, c);
  endfunction

  task automatic wait_step_end(input int rail, input int count, input int limit);
    int n;
    n = 0;
    while (step_ends[rail] < count && n < limit) begin
      @(negedge clk);
      n++;
    end
    check(step_ends[rail] >= count, $sformatf(
          "rail %0d: %0d trim step ends after %0d cycles", rail, step_ends[rail], limit));
    wait_cycles(4);
  endtask

  task automatic set_trim(input int rail, input int value);
    @(negedge clk);
    trim[rail] = trim_t'(value);
  endtask

  // The boot transition carries max(trim, 0) and no trim step runs before it ends
  task automatic test_trim_boot();
    for (int r = 0; r < NUM_RAILS; r++) settle_cycles[r] = 40;
    for (int p = 0; p < NUM_PLLS; p++) lock_cycles[p] = 200;
    trim[Compute] = -6'sd3;
    trim[Noc]     = 6'sd2;
    clear_counts();
    do_reset();
    for (int r = 0; r < NUM_RAILS; r++) wait_idle(r, 20000);
    wait_step_end(Compute, 1, 2000);
    check(codes_are(Compute, 30, 27), {"trim boot: COMPUTE codes", codes_text(Compute)});
    check(req_cycles[Compute][1] > done_at[Compute],
          "trim boot: trim step after the boot DVFS_DONE");
    check(trim_rsp[Compute].applied == -6'sd3 && step_ends[Compute] == 1,
          "trim boot: COMPUTE applied -3 after one step");
    check(codes_are(Noc, 32) && trim_rsp[Noc].applied == 6'sd2 && step_ends[Noc] == 0,
          {"trim boot: NOC boots at code 32 with applied 2, codes", codes_text(Noc)});
    check(codes_are(Soc, 40), "trim boot: SOC untrimmed");
    check(done_count[Compute] == 1 && done_count[Noc] == 1 && err_count[Compute] == 0,
          "trim boot: boot transitions done");
  endtask

  // From a changed trim to the request: code with the request low, then the request
  task automatic test_trim_latency();
    int n;
    clear_counts();
    wait_cycles(10);
    check(!vreg_ack[Compute] && !stat.rail[Compute].busy, "trim latency: rail idle, ack low");
    set_trim(Compute, -1);
    n = 0;
    while (!vreg_req[Compute] && n < 20) begin
      @(negedge clk);
      n++;
      if (n == 1) check(vreg_code[Compute] == 8'd29 && !vreg_req[Compute],
                        "trim latency: code driven with the request low");
    end
    $display("FIGURE trim_request_cycles %0d 2", n);
    check(n == 2, $sformatf("trim latency: request %0d cycles after the trim change", n));
    wait_step_end(Compute, 1, 2000);
    check(trim_rsp[Compute].applied == -6'sd1 && end_applied[Compute][0] == -1,
          "trim latency: applied -1 with the step end");
    check(!stat.rail[Compute].busy && done_count[Compute] == 0, "trim latency: no transition");
  endtask

  task automatic test_trim_clamp();
    clear_counts();
    set_trim(Compute, -31);
    wait_step_end(Compute, 1, 2000);
    cfg.table_entry[Compute][0].vcode = 8'd250;
    set_trim(Compute, 10);
    wait_step_end(Compute, 2, 2000);
    cfg.table_entry[Compute][0] = spec_entry(Compute, 0);
    set_trim(Compute, 0);
    wait_step_end(Compute, 3, 2000);
    check(codes_are(Compute, 0, 255, 30), {"trim clamp: codes", codes_text(Compute)});
    check(list_is(end_applied[Compute], -31, 10, 0), "trim clamp: applied -31, 10, 0");
    check(done_count[Compute] == 0 && err_count[Compute] == 0, "trim clamp: no DVFS event");
  endtask

  // A running trim step ends before the transition, and a higher trim steps ahead of it
  task automatic test_trim_before_transition();
    clear_counts();
    settle_cycles[Compute] = 200;
    set_trim(Compute, -2);
    wait_cycles(20);
    check(vreg_req[Compute] && !stat.rail[Compute].busy, "trim first: trim step running, not busy");
    write_opp(Compute, 2);
    wait_cycles(10);
    check(stat.rail[Compute].busy && requests[Compute] == 1 && vreg_req[Compute],
          "trim first: transition pending behind the step");
    set_trim(Compute, 3);
    wait_idle(Compute, 20000);
    settle_cycles[Compute] = 40;
    check(codes_are(Compute, 28, 33, 43), {"trim first: codes", codes_text(Compute)});
    check(list_is(end_applied[Compute], -2, 3), "trim first: step ends with -2 then 3");
    check(done_count[Compute] == 1 && stat.rail[Compute].cur == 2 && done_applied[Compute] == 3,
          "trim first: raise to OPP 2 with applied 3");
    check(req_cycles[Compute][2] < flip_at, "trim first: raise voltage before the clock move");
  endtask

  // A lower steps to the new code plus max(trim, 0) after the clock falls, a raise before it rises
  task automatic test_trim_lower_raise();
    clear_counts();
    set_trim(Compute, -4);
    wait_step_end(Compute, 1, 2000);
    write_opp(Compute, 1);
    wait_idle(Compute, 20000);
    check(done_applied[Compute] == 0, "trim lower: the lower clears the negative trim");
    wait_step_end(Compute, 2, 2000);
    check(codes_are(Compute, 36, 35, 31), {"trim lower: codes", codes_text(Compute)});
    check(req_cycles[Compute][1] > flip_at, "trim lower: voltage after the clock move");
    check(trim_rsp[Compute].applied == -6'sd4, "trim lower: wanted trim stepped again at OPP 1");

    clear_counts();
    set_trim(Compute, 2);
    wait_step_end(Compute, 1, 2000);
    write_opp(Compute, 3);
    wait_idle(Compute, 20000);
    wait_cycles(50);
    check(codes_are(Compute, 37, 47), {"trim raise: codes", codes_text(Compute)});
    check(req_cycles[Compute][1] < flip_at && done_applied[Compute] == 2,
          "trim raise: voltage before the clock move, applied 2");
    check(step_ends[Compute] == 1 && stat.rail[Compute].cur == 3, "trim raise: no step after it");
  endtask

  // OFF entry parks at the untrimmed code and the exit drops a negative trim
  task automatic test_trim_off();
    clear_counts();
    set_trim(Compute, -3);
    wait_step_end(Compute, 1, 2000);
    off_test = 1'b1;
    clear_counts();
    set_park(1'b1);
    wait_parked(1'b1, 40000);
    check(codes_are(Compute, 30) && codes_are(Noc, 30), "trim off: park codes untrimmed");
    check(trim_rsp[Compute].applied == -6'sd3 && trim_rsp[Noc].applied == 6'sd2,
          "trim off: applied trims kept through the entry");
    trim[Compute] = '0;
    trim[Noc]     = 6'sd4;
    wait_cycles(200);
    check(requests[Compute] == 1 && requests[Noc] == 1, "trim off: no trim step while parked");
    set_park(1'b0);
    wait_parked(1'b0, 40000);
    check(exit_code[Compute] == 45 && exit_code[Noc] == 32, $sformatf(
          "trim off: exit codes %0d %0d, expected 45 32", exit_code[Compute], exit_code[Noc]));
    wait_step_end(Noc, 1, 2000);
    wait_cycles(100);
    check(trim_rsp[Compute].applied == 6'sd0 && requests[Compute] == 2,
          "trim off: COMPUTE exit applied 0, no step after it");
    check(codes_are(Noc, 30, 32, 34) && trim_rsp[Noc].applied == 6'sd4,
          {"trim off: NOC steps to 34 after the exit, codes", codes_text(Noc)});
    check(event_total(err_count) == 0, "trim off: no DVFS_ERR");
    off_test = 1'b0;
  endtask

  // A timed-out trim step reports the lower trim and raises no DVFS error
  task automatic test_trim_timeout();
    clear_counts();
    cfg.vreg_timeout_us = 16'd3;
    no_ack[Compute] = 1'b1;
    avs_follow = 1'b1;
    set_trim(Compute, 1);
    wait_step_end(Compute, 1, 4000);
    check(step_timeouts[Compute] == 1 && end_applied[Compute][0] == 0,
          "trim timeout: up step times out with applied 0");
    check(trim[Compute] == '0, "trim timeout: wanted trim follows the applied trim");
    set_trim(Compute, -2);
    wait_step_end(Compute, 2, 4000);
    check(step_timeouts[Compute] == 2 && end_applied[Compute][1] == -2,
          "trim timeout: down step times out with applied -2");
    wait_cycles(300);
    check(requests[Compute] == 2 && step_ends[Compute] == 2, "trim timeout: no retry");
    check(err_count[Compute] == 0 && !stat.rail[Compute].busy, "trim timeout: no DVFS_ERR");
    no_ack[Compute] = 1'b0;
    avs_follow = 1'b0;
    cfg.vreg_timeout_us = VREG_TIMEOUT_US_RESET;
    set_trim(Compute, 0);
    wait_step_end(Compute, 3, 2000);
    check(codes_are(Compute, 46, 43, 45) && trim_rsp[Compute].applied == 6'sd0,
          {"trim timeout: codes", codes_text(Compute)});
  endtask

  // NOC: a raise clears a negative trim, and a trim step times out on this rail too
  task automatic test_trim_noc();
    clear_counts();
    set_trim(Noc, -2);
    wait_step_end(Noc, 1, 2000);
    write_opp(Noc, 1);
    wait_idle(Noc, 20000);
    check(done_count[Noc] == 1 && done_applied[Noc] == 0, "trim noc: raise applies max(-2, 0)");
    wait_step_end(Noc, 2, 2000);
    check(codes_are(Noc, 28, 35, 33), {"trim noc: codes", codes_text(Noc)});

    clear_counts();
    cfg.vreg_timeout_us = 16'd3;
    no_ack[Noc] = 1'b1;
    avs_follow = 1'b1;
    set_trim(Noc, 0);
    wait_step_end(Noc, 1, 4000);
    check(step_timeouts[Noc] == 1 && trim_rsp[Noc].applied == -6'sd2 && err_count[Noc] == 0,
          "trim noc: timed-out step keeps applied -2 without DVFS_ERR");
    no_ack[Noc] = 1'b0;
    avs_follow = 1'b0;
    cfg.vreg_timeout_us = VREG_TIMEOUT_US_RESET;
    set_trim(Noc, 0);
    wait_step_end(Noc, 2, 2000);
    check(codes_are(Noc, 35, 35) && trim_rsp[Noc].applied == 6'sd0,
          {"trim noc: codes after the timeout", codes_text(Noc)});

    clear_counts();
    settle_cycles[Noc] = 200;
    set_trim(Noc, -1);
    wait_cycles(20);
    write_opp(Noc, 2);
    wait_cycles(10);
    set_trim(Noc, 1);
    wait_idle(Noc, 20000);
    settle_cycles[Noc] = 40;
    check(codes_are(Noc, 34, 36, 41) && done_applied[Noc] == 1 && stat.rail[Noc].cur == 2,
          {"trim noc: up step ahead of the raise, codes", codes_text(Noc)});
  endtask

  // MAIN
  initial begin
    errors      = 0;
    checks      = 0;
    shown_limit = 30;
    cycle = 0;
    tick_count = 0;
    us_tick = 1'b0;
    rst_n = 1'b0;
    cap = '1;
    cfg = '0;
    trim = '0;
    avs_follow = 1'b0;
    expect_code = 0;
    code_falls = 0;
    code_rises = 0;
    cfg.lock_timeout_us = PLL_LOCK_TIMEOUT_US_RESET;
    cfg.vreg_timeout_us = VREG_TIMEOUT_US_RESET;
    for (int r = 0; r < NUM_RAILS; r++) begin
      for (int o = 0; o < NUM_OPPS; o++) cfg.table_entry[r][o] = spec_entry(r, o);
      settle_cycles[r] = 900;
      no_ack[r] = 1'b0;
      floor_code[r] = 0;
    end
    for (int p = 0; p < NUM_PLLS; p++) begin
      lock_cycles[p] = 2250;
      never_lock[p]  = 1'b0;
      fail_fbdiv[p]  = 0;
      drop_after[p]  = 0;
      en_rise_at[p]  = 0;
      en_fall_at[p]  = 0;
    end
    allow_dead_pll = 1'b0;
    off_test = 1'b0;
    // MEMCTL starts off so that NOC relocks are allowed; HOST and PERIPH are powered
    for (int d = 0; d < NUM_DOMAINS; d++) pd_state[d] = PD_NORMAL;
    pd_state[D_MEMCTL] = PD_OFF;
    aon_park = 1'b0;
    for (int c = 0; c < NumC; c++) stuck[c] = 1'b0;

    test_boot();
    test_compute_raise();
    test_compute_lower();
    test_noc_relock();
    test_noc_refused();
    test_soc_voltage_only();
    test_cap();
    test_newest();
    test_lock_timeout();
    test_lock_lost();
    test_vreg_timeout();
    test_noc_restore();
    test_noc_double_fail();
    test_reset_mid();
    test_park_timeout();
    test_move_timeout();
    test_return_timeout();
    test_off_park();
    test_off_meets_transition();
    test_off_exit_lock_timeout();
    test_off_park_code();
    test_off_exit_without_pll();
    test_trim_boot();
    test_trim_latency();
    test_trim_clamp();
    test_trim_before_transition();
    test_trim_lower_raise();
    test_trim_off();
    test_trim_timeout();
    test_trim_noc();

    $display("COMPUTE code: %0d steps lowered it, %0d raised it", code_falls, code_rises);
    check(code_falls >= 10 && code_rises >= 10, "COMPUTE code: lowered and raised by the steps");

    report("shp_dvfs_tb");
    $finish;
  end

  initial begin
    #50ms;
    $display("TEST FAILED shp_dvfs_tb (watchdog)");
    $finish;
  end

endmodule
