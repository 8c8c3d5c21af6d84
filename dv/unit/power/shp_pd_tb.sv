// Unit testbench of the power scheduler with all 24 domain controllers.
`timescale 1ns / 1ps

module shp_pd_tb;

  import shp_pkg::*;
  import shp_unit_pkg::*;

  localparam int N = NUM_DOMAINS;
  localparam int UsTickCycles = 20;
  localparam int PwrgoodCount = 64;
  localparam int ApbCycles = 3;  // setup to request valid in the register block
  localparam int UpBudget = 48;
  localparam int DownBudget = 32;

  // CLOCK AND RESET
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #1.1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // MICROSECOND TICK (shortened)
  logic us_tick;
  int   tick_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      us_tick    <= 1'b0;
      tick_count <= 0;
    end else begin
      us_tick    <= tick_count == UsTickCycles - 1;
      tick_count <= (tick_count == UsTickCycles - 1) ? 0 : tick_count + 1;
    end
  end

  // DUT
  pd_req_t fw_req;
  pd_req_t aon_req;
  req_src_e aon_src;
  pd_rsp_t fw_rsp;
  pd_rsp_t aon_rsp;
  logic hot;
  logic hot_done;
  logic mode_busy;
  logic [2:0] rush_limit;
  pd_state_e [N-1:0] state;
  dom_vec_t token_hold;
  dom_vec_t target;
  dom_vec_t token;
  dom_vec_t children_off;
  dom_vec_t parents_normal;
  dom_vec_t hold_off;
  dom_vec_t force_on;
  logic err_evt;
  pd_err_evt_t err;
  req_src_e [N-1:0] dom_src;

  logic [CNT_W-1:0] pwrgood_cnt;
  logic [CNT_W-1:0] sw_timeout_us;
  logic [CNT_W-1:0] deny_backoff;
  dom_vec_t ret_en;
  dom_vec_t sram_off;

  dom_vec_t powering_up;
  dom_vec_t trickle_en;
  dom_vec_t main_en;
  dom_vec_t iso_en;
  dom_vec_t ret_save;
  dom_vec_t ret_restore;
  sram_pm_e [N-1:0] sram_pm;
  dom_vec_t q_stop_req;
  dom_vec_t clk_stop_req;
  dom_vec_t clk_stop_arm;
  dom_vec_t soft_rst_hold;
  dom_vec_t done_evt;
  dom_vec_t deny_evt;
  dom_vec_t timeout_evt;
  pstate_e [N-1:0] p_req_state;
  dom_vec_t p_done;
  dom_vec_t p_denied;
  dom_vec_t trim_hold;
  dom_vec_t trim_fault;

  dom_vec_t trickle_ack;
  dom_vec_t main_ack;
  dom_vec_t q_stopped;
  dom_vec_t q_denied;
  dom_vec_t q_running;
  dom_vec_t clk_stopped;
  dom_vec_t clk_running;
  dom_vec_t rst_released;
  dom_vec_t device_running;
  dom_vec_t device_accepted;
  int denies_given[N];
  int p_denies_given[N];
  int p_moves[N];
  int p_time[N];
  int p_deny_limit[N];

  // STAND-IN SETTINGS
  int sw_trickle_delay[N];
  int sw_main_delay[N];
  logic [N-1:0] sw_trickle_dead;
  logic [N-1:0] sw_main_dead;
  logic [N-1:0] q_held;
  int quiesce_time[N];
  int deny_limit[N];
  int clk_delay;
  int rst_delay;
  bit last_from_aon;

  shp_pd_sched u_sched (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .fw_req_i           (fw_req),
      .fw_rsp_o           (fw_rsp),
      .aon_req_i          (aon_req),
      .aon_src_i          (aon_src),
      .aon_rsp_o          (aon_rsp),
      .hot_shutdown_i     (hot),
      .hot_shutdown_done_o(hot_done),
      .mode_busy_i        (mode_busy),
      .rush_limit_i       (rush_limit),
      .state_i            (state),
      .token_hold_i       (token_hold),
      .target_o           (target),
      .token_o            (token),
      .children_off_o     (children_off),
      .parents_normal_o   (parents_normal),
      .hold_off_o         (hold_off),
      .force_o            (force_on),
      .err_evt_o          (err_evt),
      .err_o              (err),
      .dom_src_o          (dom_src)
  );

  for (genvar d = 0; d < N; d++) begin : g_dom
    shp_pd_ctl #(
        .HasRetention(1'b1),
        .HasPChannel (d < NUM_CLUSTERS)
    ) u_ctl (
        .clk_i           (clk),
        .rst_ni          (rst_n),
        .us_tick_i       (us_tick),
        .target_on_i     (target[d]),
        .token_i         (token[d]),
        .children_off_i  (children_off[d]),
        .parents_normal_i(parents_normal[d]),
        .hold_off_i      (hold_off[d]),
        .force_i         (force_on[d]),
        .pwrgood_cnt_i   (pwrgood_cnt),
        .sw_timeout_us_i (sw_timeout_us),
        .deny_backoff_i  (deny_backoff),
        .ret_en_i        (ret_en[d]),
        .sram_off_i      (sram_off[d]),
        .sw_trickle_ack_i(trickle_ack[d]),
        .sw_main_ack_i   (main_ack[d]),
        .q_stopped_i     (q_stopped[d]),
        .q_denied_i      (q_denied[d]),
        .q_running_i     (q_running[d]),
        .clk_stopped_i   (clk_stopped[d]),
        .clk_running_i   (clk_running[d]),
        .rst_released_i  (rst_released[d]),
        .p_done_i        (p_done[d]),
        .p_denied_i      (p_denied[d]),
        .trim_hold_i     (trim_hold[d]),
        .trim_fault_i    (trim_fault[d]),
        .state_o         (state[d]),
        .token_hold_o    (token_hold[d]),
        .powering_up_o   (powering_up[d]),
        .sw_trickle_en_o (trickle_en[d]),
        .sw_main_en_o    (main_en[d]),
        .iso_en_o        (iso_en[d]),
        .ret_save_o      (ret_save[d]),
        .ret_restore_o   (ret_restore[d]),
        .sram_pm_o       (sram_pm[d]),
        .q_stop_req_o    (q_stop_req[d]),
        .clk_stop_req_o  (clk_stop_req[d]),
        .clk_stop_arm_o  (clk_stop_arm[d]),
        .soft_rst_hold_o (soft_rst_hold[d]),
        .p_req_state_o   (p_req_state[d]),
        .done_evt_o      (done_evt[d]),
        .deny_evt_o      (deny_evt[d]),
        .timeout_evt_o   (timeout_evt[d])
    );

    shp_pd_stub u_stub (
        .clk_i            (clk),
        .rst_ni           (rst_n),
        .trickle_en_i     (trickle_en[d]),
        .main_en_i        (main_en[d]),
        .trickle_ack_o    (trickle_ack[d]),
        .main_ack_o       (main_ack[d]),
        .q_stop_req_i     (q_stop_req[d]),
        .force_i          (force_on[d]),
        .q_stopped_o      (q_stopped[d]),
        .q_denied_o       (q_denied[d]),
        .q_running_o      (q_running[d]),
        .clk_stop_req_i   (clk_stop_req[d]),
        .clk_stop_arm_i   (clk_stop_arm[d]),
        .clk_stopped_o    (clk_stopped[d]),
        .clk_running_o    (clk_running[d]),
        .soft_rst_hold_i  (soft_rst_hold[d]),
        .rst_released_o   (rst_released[d]),
        .p_req_state_i    (p_req_state[d]),
        .p_done_o         (p_done[d]),
        .p_denied_o       (p_denied[d]),
        .trickle_delay    (sw_trickle_delay[d]),
        .main_delay       (sw_main_delay[d]),
        .trickle_dead     (sw_trickle_dead[d]),
        .main_dead        (sw_main_dead[d]),
        .quiesce_time     (quiesce_time[d]),
        .deny_limit       (deny_limit[d]),
        .clk_delay        (clk_delay),
        .rst_delay        (rst_delay),
        .p_time           (p_time[d]),
        .p_deny_limit     (p_deny_limit[d]),
        .q_held           (q_held[d]),
        .denies_given_o   (denies_given[d]),
        .p_denies_given_o (p_denies_given[d]),
        .p_moves_o        (p_moves[d]),
        .device_running_o (device_running[d]),
        .device_accepted_o(device_accepted[d])
    );
  end

  // REFERENCE TABLES
  // Domain graph and valid power states, typed in from the architecture tables.
  function automatic dom_vec_t ref_parents(int d);
    dom_vec_t p;
    p = '0;
    if (d < 8) begin
      p[8+d] = 1'b1;
      p[17]  = 1'b1;
      p[16]  = 1'b1;
    end else if (d != 16) begin
      p[16] = 1'b1;
    end
    return p;
  endfunction

  function automatic int ref_level(int d);
    if (d < 8) return 2;
    if (d == 16) return 0;
    return 1;
  endfunction

  // Rows: ALL_ON, CLUSTERS_PARTIAL, MGMT_OFF, MEMCTL_OFF, SYSTEM_OFF
  function automatic bit ref_row_ok(dom_vec_t t, req_src_e src);
    bit clusters_off;
    clusters_off = t[7:0] == 8'h00;
    if (t == '1) return 1'b1;
    if (t[16] && t[19] && t[20]) return 1'b1;
    if (t[16] && t[19] && !t[20] && clusters_off) return 1'b1;
    if (t[16] && t[19] && !t[17] && clusters_off) return 1'b1;
    // every domain off only from the mode FSM (the hot port is not a request)
    if (t == '0 && src == REQ_MODE) return 1'b1;
    return 1'b0;
  endfunction

  typedef struct {
    bit       accepted;
    dom_vec_t next;
    bit       dep;
    bit       state;
    int       domain;
  } outcome_t;

  function automatic outcome_t ref_request(dom_vec_t cur, bit power_off, bit exact, dom_vec_t mask,
                                           req_src_e src, bit hot_active);
    outcome_t o;
    dom_vec_t cand;
    if (exact) cand = power_off ? ~mask : mask;
    else cand = power_off ? (cur & ~mask) : (cur | mask);
    o.accepted = 1'b0;
    o.next     = cur;
    o.dep      = 1'b0;
    o.state    = 1'b0;
    o.domain   = 31;
    if (hot_active) begin
      o.state = 1'b1;
      return o;
    end
    for (int d = 0; d < N; d++) begin
      if (cand[d] && (ref_parents(d) & ~cand) != '0) begin
        o.dep    = 1'b1;
        o.domain = d;
        return o;
      end
    end
    if (!ref_row_ok(cand, src)) begin
      o.state = 1'b1;
      return o;
    end
    o.accepted = 1'b1;
    o.next     = cand;
    return o;
  endfunction

  // PIN ORDER CHECKS
  // Every rule below is taken from the power-up and power-down orders of the
  // specification and watched on every domain at every cycle.
  dom_vec_t trickle_en_q;
  dom_vec_t main_en_q;
  dom_vec_t iso_en_q;
  dom_vec_t soft_rst_hold_q;
  dom_vec_t q_stop_req_q;
  dom_vec_t clk_stop_req_q;
  dom_vec_t main_ack_q;
  dom_vec_t q_stopped_q;
  pd_state_e [N-1:0] state_q;
  longint main_ack_rise[N];
  bit gated_release[N];
  int restarts[N];
  int max_ramping;
  int max_tokens;

  always @(negedge clk) begin
    if (rst_n) begin
      int ramping;
      ramping = 0;
      for (int d = 0; d < N; d++) begin
        if (main_ack[d] && !main_ack_q[d]) main_ack_rise[d] = cycle;
        if (trickle_en[d] && !trickle_en_q[d]) begin
          check(iso_en[d] && soft_rst_hold[d] && clk_stop_req[d], $sformatf(
                "domain %0d: trickle on while not isolated, reset or clocks", d));
          check(token[d], $sformatf("domain %0d: ramp without a token", d));
        end
        if (main_en[d] && !main_en_q[d]) begin
          check(trickle_ack[d], $sformatf("domain %0d: main enable before the trickle ack", d));
        end
        if (!iso_en[d] && iso_en_q[d] && soft_rst_hold_q[d]) begin
          check(main_ack[d] && cycle - main_ack_rise[d] >= longint'(pwrgood_cnt), $sformatf(
                "domain %0d: isolation off before power good", d));
        end
        if (!iso_en[d]) begin
          for (int p = 0; p < N; p++) begin
            if (ref_parents(d) [p]) begin
              check(state[p] == PD_NORMAL, $sformatf(
                    "domain %0d out of isolation with parent %0d in %s", d, p, state[p].name()));
            end
          end
        end
        // A power-up releases its reset with the clocks gated again after
        // their run under reset, and restarts them exactly once before NORMAL,
        // after the restore when there is one.
        if (!soft_rst_hold[d] && soft_rst_hold_q[d]) begin
          check(!iso_en[d] && clk_stopped[d] && clk_stop_req[d], $sformatf(
                "domain %0d: reset released while isolated or with the clocks not gated", d));
          gated_release[d] = 1'b1;
          restarts[d]      = 0;
        end
        if (gated_release[d] && !clk_stop_req[d] && clk_stop_req_q[d]) restarts[d]++;
        if (ret_restore[d]) begin
          check(restarts[d] == 0, $sformatf("domain %0d: restore after the clock restart", d));
        end
        if (state[d] == PD_NORMAL && state_q[d] != PD_NORMAL) begin
          if (gated_release[d]) begin
            check(restarts[d] == 1, $sformatf(
                  "domain %0d: %0d clock restarts after the release", d, restarts[d]));
          end
          gated_release[d] = 1'b0;
        end
        // A cluster quiesces its Q-Channel only with its P-Channel out of ON
        if (d < NUM_CLUSTERS && q_stop_req[d] && !q_stop_req_q[d] && state[d] == PD_QUIESCE) begin
          check(p_req_state[d] != PST_ON && p_done[d], $sformatf(
                "domain %0d: Q-Channel quiesce before the P-Channel move", d));
        end
        if (d < NUM_CLUSTERS && state[d] == PD_NORMAL) begin
          check(p_req_state[d] == PST_ON, $sformatf("domain %0d: NORMAL with P-Channel off", d));
        end
        if (d >= NUM_CLUSTERS) begin
          check(p_req_state[d] == PST_ON, $sformatf("domain %0d: P-Channel moved", d));
        end
        if (!q_stop_req[d] && q_stop_req_q[d]) begin
          check(rst_released[d] && !iso_en[d], $sformatf(
                "domain %0d: Q-Channel exit before reset release", d));
        end
        if (state[d] == PD_CLK_STOP && state_q[d] == PD_QUIESCE) begin
          check(q_stopped_q[d], $sformatf("domain %0d: clock stop before the quiesce", d));
        end
        if (iso_en[d] && !iso_en_q[d] && main_en[d]) begin
          check(clk_stopped[d], $sformatf("domain %0d: isolation before the clocks stopped", d));
        end
        if (!main_en[d] && main_en_q[d]) begin
          check(iso_en[d] && clk_stopped[d] && soft_rst_hold[d], $sformatf(
                "domain %0d: main switch off while live", d));
        end
        if (!trickle_en[d] && trickle_en_q[d]) begin
          check(!main_en[d], $sformatf("domain %0d: trickle off before main", d));
        end
        if (ret_save[d]) begin
          check(iso_en[d] && clk_stopped[d] && main_en[d], $sformatf(
                "domain %0d: retention save while live", d));
        end
        if (ret_restore[d]) begin
          check(!iso_en[d] && rst_released[d] && clk_stopped[d], $sformatf(
                "domain %0d: restore outside its window", d));
        end
        if (device_running[d]) begin
          check(!iso_en[d] && !soft_rst_hold[d] && main_en[d], $sformatf(
                "domain %0d: device runs while isolated or in reset", d));
        end
        if (token_hold[d]) ramping++;
      end
      if (ramping > max_ramping) max_ramping = ramping;
      if ($countones(token) > max_tokens) max_tokens = $countones(token);
      check(ramping <= 4, $sformatf("%0d domains ramping", ramping));
      check($countones(token) <= 4, "more than four tokens out");
    end
    trickle_en_q    <= trickle_en;
    main_en_q       <= main_en;
    iso_en_q        <= iso_en;
    soft_rst_hold_q <= soft_rst_hold;
    q_stop_req_q    <= q_stop_req;
    clk_stop_req_q  <= clk_stop_req;
    main_ack_q      <= main_ack;
    q_stopped_q     <= q_stopped;
    state_q         <= state;
  end

  // TRACE (+trace=<domain>)
  int trace_domain;

  initial begin
    if (!$value$plusargs("trace=%d", trace_domain)) trace_domain = -1;
  end

  always @(negedge clk) begin
    if (trace_domain >= 0 && rst_n && state[trace_domain] != state_q[trace_domain]) begin
      $display("%0d: domain %0d %s -> %s token %0b hold %0b target %0b", cycle, trace_domain,
               state_q[trace_domain].name(), state[trace_domain].name(), token[trace_domain],
               token_hold[trace_domain], target[trace_domain]);
    end
  end

  // EVENT COUNTERS
  int done_count[N];
  int deny_count[N];
  int timeout_count[N];
  pd_err_evt_t err_log[$];
  longint err_cycle[$];

  always @(negedge clk) begin
    if (rst_n) begin
      for (int d = 0; d < N; d++) begin
        if (done_evt[d]) done_count[d]++;
        if (deny_evt[d]) deny_count[d]++;
        if (timeout_evt[d]) timeout_count[d]++;
      end
      if (err_evt) begin
        err_log.push_back(err);
        err_cycle.push_back(cycle);
      end
    end
  end

  // STIMULUS HELPERS
  task automatic settle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Sends a request from one port and checks the outcome against the model
  task automatic request(input bit from_aon, input req_src_e src, input bit power_off,
                         input bit exact, input dom_vec_t mask, input string what);
    outcome_t want;
    pd_req_t req;
    bit got_accept;
    int waited;
    int errs_before;
    want          = ref_request(target, power_off, exact, mask, src, hot || (!from_aon && mode_busy));
    req.valid     = 1'b1;
    req.power_off = power_off;
    req.exact     = exact;
    req.mask      = mask;
    errs_before   = err_log.size();
    if (from_aon) begin
      aon_req = req;
      aon_src = src;
    end else begin
      fw_req = req;
    end
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!(from_aon ? aon_rsp.done : fw_rsp.done) && waited < 100);
    check(waited < 100, {what, ": no answer"});
    check(waited == 3, $sformatf("%s: answered after %0d cycles, expected 3", what, waited));
    last_from_aon = from_aon;
    got_accept = from_aon ? aon_rsp.accepted : fw_rsp.accepted;
    check(got_accept == want.accepted, {what, ": accept differs from the model"});
    check(target == want.next, $sformatf("%s: target %h, model %h", what, target, want.next));
    @(negedge clk);
    if (from_aon) aon_req = '0;
    else fw_req = '0;
    @(negedge clk);
    if (!want.accepted) begin
      check(err_log.size() > errs_before, {what, ": no error event"});
      if (err_log.size() > errs_before) begin
        pd_err_evt_t e;
        e = err_log[errs_before];
        check(
            e.dep == want.dep && e.state == want.state, $sformatf(
            "%s: error dep %0b state %0b, model %0b %0b", what, e.dep, e.state, want.dep, want.state
            ));
        check(e.src == src, {what, ": error source"});
        check(int'(e.domain) == want.domain, $sformatf(
              "%s: error domain %0d, model %0d", what, e.domain, want.domain));
      end
    end
  endtask

  task automatic fw_set(input dom_vec_t mask, input string what);
    request(1'b0, REQ_FW, 1'b1, 1'b0, mask, what);
  endtask

  task automatic fw_clr(input dom_vec_t mask, input string what);
    request(1'b0, REQ_FW, 1'b0, 1'b0, mask, what);
  endtask

  task automatic wait_state(input dom_vec_t mask, input pd_state_e want, input int limit,
                            input string what);
    int waited;
    bit all;
    waited = 0;
    do begin
      all = 1'b1;
      for (int d = 0; d < N; d++) begin
        if (mask[d] && state[d] != want) all = 1'b0;
      end
      if (!all) @(negedge clk);
      waited++;
    end while (!all && waited < limit);
    check(all, $sformatf("%s: not all in %s after %0d cycles", what, want.name(), limit));
  endtask

  function automatic dom_vec_t normal_mask();
    dom_vec_t m;
    for (int d = 0; d < N; d++) m[d] = state[d] == PD_NORMAL;
    return m;
  endfunction

  function automatic dom_vec_t bit_of(int d);
    return dom_vec_t'(1) << d;
  endfunction

  task automatic set_latency(int clk_cycles, int rst_cycles);
    clk_delay = clk_cycles;
    rst_delay = rst_cycles;
  endtask

  task automatic add_denies(int d, int count);
    deny_limit[d] = denies_given[d] + count;
  endtask

  // TESTS
  task automatic test_boot();
    longint grant_cycle[N];
    int bursts;
    longint last_grant;
    dom_vec_t granted;
    int first[$];
    $display("TEST boot: every domain on together");
    granted = '0;
    fork
      request(1'b1, REQ_BOOT, 1'b0, 1'b1, '1, "boot ALL_ON");
      begin
        while (granted != '1) begin
          @(negedge clk);
          for (int d = 0; d < N; d++) begin
            if (token[d] && !granted[d]) begin
              granted[d]     = 1'b1;
              grant_cycle[d] = cycle;
              first.push_back(d);
            end
          end
          if (cycle > 20000) break;
        end
      end
    join
    wait_state('1, PD_NORMAL, 5000, "boot");
    settle(2);
    check(first.size() >= 4 && first[0] == 16 && first[1] == 8 && first[2] == 9 && first[3] == 10,
          "first grants are NOC, CL0_MEM, CL1_MEM, CL2_MEM");
    check(grant_cycle[8] == grant_cycle[16] + 1 && grant_cycle[10] == grant_cycle[16] + 3,
          "first four grants in consecutive cycles");
    bursts = 0;
    last_grant = -1000;
    for (int i = 0; i < first.size(); i++) begin
      if (grant_cycle[first[i]] - last_grant > 20) bursts++;
      last_grant = grant_cycle[first[i]];
    end
    check(bursts == 6, $sformatf("ramp waves %0d, expected 6", bursts));
    check(max_ramping == 4, $sformatf("most ramping at once %0d", max_ramping));
    for (int d = 0; d < N; d++) begin
      check(done_count[d] == 1, $sformatf("domain %0d: PD_DONE count %0d", d, done_count[d]));
    end
  endtask

  task automatic test_boot_list();
    dom_vec_t list;
    longint   cl7_off;
    $display("TEST boot list: power-down list from the boot source");
    list = bit_of(5) | bit_of(6) | bit_of(7) | bit_of(14) | bit_of(15);
    request(1'b1, REQ_BOOT, 1'b1, 1'b0, list, "boot list");
    cl7_off = 0;
    while (state[15] == PD_NORMAL) begin
      if (state[7] == PD_OFF && cl7_off == 0) cl7_off = cycle;
      @(negedge clk);
      if (cycle > 100000) break;
    end
    check(cl7_off != 0 || state[7] == PD_OFF, "CL7 off before CL7_MEM left NORMAL");
    wait_state(list, PD_OFF, 2000, "boot list");
    request(1'b1, REQ_BOOT, 1'b1, 1'b0, bit_of(16), "list with NOC");
  endtask

  task automatic test_invalid();
    pd_state_e [N-1:0] state_before;
    $display("TEST invalid requests");
    state_before = state;
    fw_set(bit_of(D_MEMCTL), "MEMCTL off under CL0");
    fw_set(bit_of(D_HOST), "HOST off");
    fw_set('1, "everything off from firmware");
    fw_clr(bit_of(7), "CL7 on with CL7_MEM off");
    settle(40);
    check(state == state_before, "nothing moved after rejected requests");
  endtask

  task automatic measure_cycle(input int clk_cycles, input int rst_cycles, input string label);
    longint start;
    longint stop;
    int trickle_time;
    int main_time;
    int quiesce;
    set_latency(clk_cycles, rst_cycles);
    quiesce = quiesce_time[3] + p_time[3];

    // power-down
    settle(30);
    start = cycle;
    fw_set(bit_of(3), "CL3 off");
    wait_state(bit_of(3), PD_OFF, 2000, "CL3 off");
    stop = cycle;
    $display("FIGURE power_down_%s %0d %0d", label, stop - start + ApbCycles, quiesce + DownBudget);
    check(stop - start + ApbCycles <= quiesce + DownBudget, $sformatf(
          "power-down overhead %0d over budget", stop - start + ApbCycles - quiesce));

    // power-up
    settle(30);
    start = cycle;
    fork
      fw_clr(bit_of(3), "CL3 on");
      begin
        longint t0;
        @(posedge trickle_en[3]);
        t0 = cycle;
        @(posedge trickle_ack[3]);
        trickle_time = int'(cycle - t0);
        @(posedge main_en[3]);
        t0 = cycle;
        @(posedge main_ack[3]);
        main_time = int'(cycle - t0);
      end
    join
    wait_state(bit_of(3), PD_NORMAL, 2000, "CL3 on");
    stop = cycle;
    $display("FIGURE power_up_%s %0d %0d", label, stop - start + ApbCycles,
             trickle_time + main_time + PwrgoodCount + UpBudget);
    check(stop - start + ApbCycles <= trickle_time + main_time + PwrgoodCount + UpBudget, $sformatf(
          "power-up overhead %0d over budget",
          stop - start + ApbCycles - trickle_time - main_time - PwrgoodCount
          ));
  endtask

  task automatic test_budgets();
    $display("TEST budgets with domain clocks on the PLL and on the reference");
    measure_cycle(6, 6, "pll");
    measure_cycle(17, 13, "ref");
    set_latency(6, 6);
  endtask

  task automatic test_deny();
    longint deny_at;
    longint retry_at;
    $display("TEST deny and backoff");
    add_denies(2, 1);
    fw_set(bit_of(2), "CL2 off, denied once");
    @(posedge deny_evt[2]);
    @(negedge clk);
    deny_at = cycle;
    wait_state(bit_of(2), PD_NORMAL, 100, "back to NORMAL after deny");
    check(target[2] == 1'b0, "target kept off after deny");
    check(q_stop_req[2] == 1'b0, "quiesce withdrawn after deny");
    @(posedge q_stop_req[2]);
    @(negedge clk);
    retry_at = cycle;
    check(retry_at - deny_at >= longint'(deny_backoff), $sformatf(
          "retry after %0d cycles, backoff %0d", retry_at - deny_at, deny_backoff));
    wait_state(bit_of(2), PD_OFF, 1000, "CL2 off after retry");
    check(deny_count[2] == 1, "one deny event");
  endtask

  task automatic test_cancel();
    $display("TEST cancel rules");
    // power-down cancelled in QUIESCE
    quiesce_time[1] = 200;
    fw_set(bit_of(1), "CL1 off, slow device");
    wait_state(bit_of(1), PD_QUIESCE, 50, "CL1 quiescing");
    fw_clr(bit_of(1), "CL1 back on");
    wait_state(bit_of(1), PD_NORMAL, 300, "CL1 unwound to NORMAL");
    check(!iso_en[1] && main_en[1], "CL1 never isolated by a cancelled quiesce");
    quiesce_time[1] = 5;
    settle(20);

    // power-down cancelled in CLK_STOP: unwinds without a reset
    set_latency(40, 6);
    fw_set(bit_of(1), "CL1 off, slow clocks");
    wait_state(bit_of(1), PD_CLK_STOP, 100, "CL1 in CLK_STOP");
    fw_clr(bit_of(1), "CL1 back on from CLK_STOP");
    wait_state(bit_of(1), PD_NORMAL, 300, "CL1 unwound from CLK_STOP");
    check(soft_rst_hold[1] == 1'b0, "no reset on an unwind");
    set_latency(6, 6);
    settle(20);

    // power-down cancelled after POWEROFF: full power-up
    fork
      fw_set(bit_of(1), "CL1 off");
      begin
        wait (state[1] == PD_POWEROFF);
      end
    join
    wait_state(bit_of(1), PD_OFF, 200, "CL1 off");
    fw_clr(bit_of(1), "CL1 on after POWEROFF");
    wait_state(bit_of(1), PD_TRICKLE, 50, "CL1 ramps again");
    wait_state(bit_of(1), PD_NORMAL, 500, "CL1 full power-up");

    // power-up cancelled before ISO_OFF
    fw_set(bit_of(1), "CL1 off again");
    wait_state(bit_of(1), PD_OFF, 200, "CL1 off again");
    fw_clr(bit_of(1), "CL1 on, to be cancelled");
    wait_state(bit_of(1), PD_MAIN, 100, "CL1 in MAIN");
    fw_set(bit_of(1), "CL1 cancelled in MAIN");
    wait_state(bit_of(1), PD_OFF, 100, "CL1 back to OFF");
    check(iso_en[1] && !trickle_en[1] && !main_en[1], "CL1 switches open and isolated");

    // power-up cancelled in WTGOOD: clocks stopped again before the switches open
    fw_clr(bit_of(1), "CL1 on, cancel in WTGOOD");
    wait_state(bit_of(1), PD_WTGOOD, 100, "CL1 in WTGOOD");
    settle(20);
    fw_set(bit_of(1), "CL1 cancelled in WTGOOD");
    wait_state(bit_of(1), PD_OFF, 200, "CL1 off after WTGOOD cancel");

    // power-up cancelled after ISO_OFF: completes, then powers down
    set_latency(6, 40);
    fw_clr(bit_of(1), "CL1 on, cancel in RESET");
    wait_state(bit_of(1), PD_RESET, 300, "CL1 in RESET");
    fw_set(bit_of(1), "CL1 cancelled in RESET");
    wait_state(bit_of(1), PD_NORMAL, 100, "CL1 completes to NORMAL");
    wait_state(bit_of(1), PD_OFF, 300, "CL1 then powers down");
    set_latency(6, 6);
    fw_clr(bit_of(1), "CL1 on");
    wait_state(bit_of(1), PD_NORMAL, 500, "CL1 on");
  endtask

  task automatic test_fault();
    $display("TEST switch timeout, fault and retry");
    fw_set(bit_of(4), "CL4 off");
    wait_state(bit_of(4), PD_OFF, 200, "CL4 off");
    sw_main_dead[4] = 1'b1;
    fw_clr(bit_of(4), "CL4 on, main switch dead");
    wait_state(bit_of(4), PD_FAULT, 20 * UsTickCycles * int'(sw_timeout_us) + 200, "CL4 faults");
    settle(1);
    check(timeout_count[4] == 1, "one timeout event");
    check(!trickle_en[4] && !main_en[4] && iso_en[4] && soft_rst_hold[4], "CL4 parked safe");
    settle(2);
    check(token[4] == 1'b0, "token returned on fault");
    settle(200);
    check(state[4] == PD_FAULT, "no retry without a request");
    fw_set(bit_of(4), "CL4 off acknowledges the fault");
    wait_state(bit_of(4), PD_OFF, 20, "CL4 fault acknowledged");
    fw_clr(bit_of(4), "CL4 on, fails again");
    wait_state(bit_of(4), PD_FAULT, 20 * UsTickCycles * int'(sw_timeout_us) + 200,
               "CL4 faults again");
    sw_main_dead[4] = 1'b0;
    fw_clr(bit_of(4), "CL4 retry");
    wait_state(bit_of(4), PD_NORMAL, 1000, "CL4 retried to NORMAL");
  endtask

  task automatic test_parent_fault();
    int errs_before;
    bit dep_seen;
    $display("TEST parent fault holds the child off");
    // CL6 and CL6_MEM (14) are off from the boot list test
    sw_trickle_dead[14] = 1'b1;
    errs_before = err_log.size();
    fw_clr(bit_of(6) | bit_of(14), "CL6 and CL6_MEM on, CL6_MEM switch dead");
    wait_state(bit_of(14), PD_FAULT, 20 * UsTickCycles * int'(sw_timeout_us) + 400,
               "CL6_MEM faults");
    settle(10);
    check(hold_off[6], "CL6 held off");
    wait_state(bit_of(6), PD_OFF, 100, "CL6 returned to OFF");
    check(!trickle_en[6], "CL6 switches open");
    dep_seen = 1'b0;
    for (int i = errs_before; i < err_log.size(); i++) begin
      if (err_log[i].dep && err_log[i].domain == 6) dep_seen = 1'b1;
    end
    check(dep_seen, "PD_ERR.dep reported for CL6");
    check(state[D_MGMT] == PD_NORMAL, "MGMT unaffected");
    settle(300);
    check(state[6] == PD_OFF, "CL6 stays off while its parent is in FAULT");
    sw_trickle_dead[14] = 1'b0;
    fw_clr(bit_of(14), "CL6_MEM retry");
    wait_state(bit_of(14) | bit_of(6), PD_NORMAL, 2000, "CL6_MEM and CL6 on");
  endtask

  task automatic test_retention();
    longint released_at;
    $display("TEST retention save and restore");
    request(1'b0, REQ_FW, 1'b0, 1'b0, bit_of(5) | bit_of(13), "CL5 on");
    if (state[13] != PD_NORMAL) wait_state(bit_of(5) | bit_of(13), PD_NORMAL, 2000, "CL5 on");
    wait_state(bit_of(5), PD_NORMAL, 2000, "CL5 on");
    ret_en[5] = 1'b1;
    fork
      fw_set(bit_of(5), "CL5 off with retention");
      begin
        int width;
        @(posedge ret_save[5]);
        check(sram_pm[5] == SRAM_RET, "SRAM to retention in SAVE");
        width = 0;
        @(negedge clk);
        while (ret_save[5]) begin
          width++;
          @(negedge clk);
        end
        check(width == 2, $sformatf("save pulse %0d cycles", width));
      end
    join
    wait_state(bit_of(5), PD_OFF, 300, "CL5 off");
    check(sram_pm[5] == SRAM_RET, "SRAM held in retention while OFF");
    ret_en[5] = 1'b0;
    fork
      fw_clr(bit_of(5), "CL5 on with restore");
      begin
        int width;
        @(posedge rst_released[5]);
        released_at = cycle;
        @(posedge ret_restore[5]);
        check(cycle > released_at, "restore after reset release");
        width = 0;
        @(negedge clk);
        while (ret_restore[5]) begin
          width++;
          @(negedge clk);
        end
        check(width == 2, $sformatf("restore pulse %0d cycles", width));
      end
    join
    wait_state(bit_of(5), PD_NORMAL, 500, "CL5 restored");
    check(sram_pm[5] == SRAM_NORMAL, "SRAM normal after power-up");
    fw_set(bit_of(5), "CL5 off without retention");
    wait_state(bit_of(5), PD_OFF, 300, "CL5 off");
    check(sram_pm[5] == SRAM_RET && !ret_save[5], "no save without RET_EN");
    fw_clr(bit_of(5), "CL5 on without restore");
    fork
      wait_state(bit_of(5), PD_NORMAL, 500, "CL5 on");
      begin
        repeat (500) begin
          @(negedge clk);
          check(!ret_restore[5], "no restore without a valid save");
          if (state[5] == PD_NORMAL) break;
        end
      end
    join
  endtask

  // RETENTION SAVE MET BY A CANCEL
  // Result of one power-down with RET_EN whose target may turn on again on the way
  typedef struct {
    pd_state_e seen;         // state in which the controller first saw the target on
    int        seen_cycle;   // cycle of that state, from 1
    int        save_at;      // cycles from the request to the first cycle of SAVE
    int        clk_stop_at;
    int        off_at;
  } cancel_result_t;

  // The states of the power-down, in order, and the path the cancel rules give from each
  function automatic int down_index(pd_state_e s);
    pd_state_e down[7] = '{PD_NORMAL, PD_QUIESCE, PD_CLK_STOP, PD_ISO_EN, PD_SAVE, PD_POWEROFF,
                           PD_OFF};
    foreach (down[i]) if (down[i] == s) return i;
    return -1;
  endfunction

  function automatic void cancel_path(input pd_state_e seen, output pd_state_e path[$]);
    pd_state_e down[7] = '{PD_NORMAL, PD_QUIESCE, PD_CLK_STOP, PD_ISO_EN, PD_SAVE, PD_POWEROFF,
                           PD_OFF};
    path = {};
    for (int i = 0; i <= down_index(seen); i++) path.push_back(down[i]);
    if (seen == PD_POWEROFF) path.push_back(PD_OFF);
    unique case (seen)
      PD_QUIESCE: path.push_back(PD_NORMAL);
      PD_CLK_STOP, PD_ISO_EN, PD_SAVE: path = {path, PD_ISO_OFF, PD_RESET, PD_NORMAL};
      default: path = {path, PD_TRICKLE, PD_MAIN, PD_WTGOOD, PD_RESET, PD_RESTORE, PD_NORMAL};
    endcase
  endfunction

  function automatic bit same_path(input pd_state_e a[$], input pd_state_e b[$]);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] != b[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic string path_text(input pd_state_e path[$]);
    string text;
    text = "";
    foreach (path[i]) text = {text, (i == 0) ? "" : " ", path[i].name()};
    return text;
  endfunction

  // Powers domain d down with RET_EN. With on_at > 0 the target turns on again so that the
  // controller first sees it on_at cycles after the request starts, and the run ends back in
  // NORMAL. With on_at 0 the run ends in OFF.
  task automatic save_cancel(input int d, input int on_at, input bit drop_sram,
                             output cancel_result_t result);
    pd_state_e path[$];
    pd_state_e want[$];
    longint entry[$];
    int dwell[$];
    longint start;
    longint done_at[$];
    longint want_done[$];
    int save_widths[$];
    int restore_widths[$];
    int save_run;
    int restore_run;
    int others;
    bit sram_dropped;
    bit reset_held;
    bit off_seen;
    bit on_seen;
    string what;
    what               = $sformatf("save cancel %0d at %0d", d, on_at);
    ret_en[d]          = 1'b1;
    sram_off[d]        = drop_sram;
    result.seen        = PD_NORMAL;
    result.seen_cycle  = 0;
    result.save_at     = 0;
    result.clk_stop_at = 0;
    result.off_at      = 0;
    path.push_back(state[d]);
    entry.push_back(cycle);
    dwell.push_back(1);
    save_run     = 0;
    restore_run  = 0;
    others       = 0;
    sram_dropped = 1'b0;
    reset_held   = 1'b0;
    off_seen     = 1'b0;
    on_seen      = 1'b0;
    start        = cycle;
    check(state[d] == PD_NORMAL && target[d], {what, ": domain not on at the start"});
    check(on_at == 0 || on_at >= 8, {what, ": the target cannot turn on again that soon"});
    fork
      fw_set(bit_of(d), {what, ": off"});
      if (on_at > 0) begin
        repeat (on_at - 3) @(negedge clk);
        fw_clr(bit_of(d), {what, ": on again"});
      end
      begin
        repeat (3000) begin
          @(negedge clk);
          if (state[d] != path[$]) begin
            path.push_back(state[d]);
            entry.push_back(cycle);
            dwell.push_back(1);
            if (state[d] == PD_SAVE && result.save_at == 0) result.save_at = int'(cycle - start);
            if (state[d] == PD_CLK_STOP) result.clk_stop_at = int'(cycle - start);
            if (state[d] == PD_OFF) result.off_at = int'(cycle - start);
          end else begin
            dwell[$]++;
          end
          if (!target[d]) off_seen = 1'b1;
          if (off_seen && target[d] && !on_seen) begin
            on_seen           = 1'b1;
            result.seen       = state[d];
            result.seen_cycle = dwell[$];
            check(int'(cycle - start) == on_at, $sformatf(
                  "%s: target on after %0d cycles", what, cycle - start));
          end

          // pulse widths
          if (ret_save[d]) save_run++;
          else if (save_run != 0) begin
            save_widths.push_back(save_run);
            save_run = 0;
          end
          if (ret_restore[d]) restore_run++;
          else if (restore_run != 0) begin
            restore_widths.push_back(restore_run);
            restore_run = 0;
          end
          if (done_evt[d]) done_at.push_back(cycle);
          if (deny_evt[d] || timeout_evt[d]) others++;
          if (sram_pm[d] == SRAM_OFF) sram_dropped = 1'b1;
          if (soft_rst_hold[d]) reset_held = 1'b1;

          // pins of each state on this path
          check(ret_save[d] == (state[d] == PD_SAVE), $sformatf(
                "%s: save pin %0b in %s", what, ret_save[d], state[d].name()));
          check(ret_restore[d] == (state[d] == PD_RESTORE), $sformatf(
                "%s: restore pin %0b in %s", what, ret_restore[d], state[d].name()));
          // SRAM contents are dropped only once the power-down can no longer be unwound
          if (state[d] == PD_SAVE) begin
            check(iso_en[d] && sram_pm[d] == (drop_sram ? SRAM_NORMAL : SRAM_RET), $sformatf(
                  "%s: isolation %0b, SRAM pins %s in SAVE", what, iso_en[d], sram_pm[d].name()));
          end
          if (state[d] inside {PD_POWEROFF, PD_OFF}) begin
            check(sram_pm[d] == (drop_sram ? SRAM_OFF : SRAM_RET), $sformatf(
                  "%s: SRAM pins %s in %s", what, sram_pm[d].name(), state[d].name()));
          end
          if (state[d] inside {PD_ISO_OFF, PD_RESET, PD_NORMAL}) begin
            check(!iso_en[d] && sram_pm[d] == SRAM_NORMAL, $sformatf(
                  "%s: isolation %0b, SRAM pins %s in %s", what, iso_en[d], sram_pm[d].name(),
                  state[d].name()));
          end
          if (state[d] == PD_ISO_OFF && dwell[$] == 1) begin
            check(!clk_stop_req[d], {what, ": clocks held at the unwind after a dropped save"});
          end
          if (on_at > 0 && state[d] == PD_NORMAL && on_seen && path.size() > 1) break;
          if (on_at == 0 && state[d] == PD_OFF) break;
        end
      end
    join
    if (save_run != 0) save_widths.push_back(save_run);

    // The states against the cancel rules
    if (on_at == 0) begin
      want = {PD_NORMAL, PD_QUIESCE, PD_CLK_STOP, PD_ISO_EN, PD_SAVE, PD_POWEROFF, PD_OFF};
    end else begin
      check(on_seen, {what, ": target never seen on"});
      cancel_path(result.seen, want);
    end
    check(same_path(path, want), $sformatf("%s: seen in %s cycle %0d, path %s, expected %s", what,
                                  result.seen.name(), result.seen_cycle, path_text(path),
                                  path_text(want)));
    foreach (path[i]) begin
      if (path[i] inside {PD_SAVE, PD_RESTORE}) begin
        check(dwell[i] == 2, $sformatf("%s: %s lasted %0d cycles", what, path[i].name(), dwell[i]));
      end
      if (path[i] inside {PD_ISO_EN, PD_POWEROFF}) begin
        check(dwell[i] == 1, $sformatf("%s: %s lasted %0d cycles", what, path[i].name(), dwell[i]));
      end
    end

    // One save pulse of 2 cycles once SAVE is reached, a restore only after a full power-up
    check(save_widths.size() == (down_index(result.seen) >= 4 || on_at == 0), $sformatf(
          "%s: %0d save pulses", what, save_widths.size()));
    foreach (save_widths[i]) begin
      check(save_widths[i] == 2, $sformatf("%s: save pulse %0d cycles", what, save_widths[i]));
    end
    check(restore_widths.size() == (on_at > 0 && down_index(result.seen) >= 5), $sformatf(
          "%s: %0d restore pulses", what, restore_widths.size()));
    foreach (restore_widths[i]) begin
      check(restore_widths[i] == 2, $sformatf("%s: restore pulse %0d cycles", what,
                                              restore_widths[i]));
    end

    // PD_DONE at each entry to NORMAL or OFF, and no other event
    for (int i = 1; i < path.size(); i++) begin
      if (path[i] inside {PD_NORMAL, PD_OFF}) want_done.push_back(entry[i]);
    end
    check(done_at.size() == want_done.size(), $sformatf(
          "%s: %0d done events, expected %0d", what, done_at.size(), want_done.size()));
    foreach (done_at[i]) begin
      if (i < want_done.size()) begin
        check(done_at[i] == want_done[i], $sformatf(
              "%s: done event %0d in cycle %0d, state entered in %0d", what, i, done_at[i],
              want_done[i]));
      end
    end
    check(others == 0, {what, ": deny or timeout event"});
    check(!sram_dropped || reset_held, {what, ": SRAM contents dropped on an unwind without reset"});
    ret_en[d]   = 1'b0;
    sram_off[d] = 1'b0;
    settle(30);
  endtask

  // A save dropped by an unwind is never restored: power the domain down without RET_EN and up
  task automatic check_save_dropped(input int d, input string what);
    int restores;
    restores = 0;
    fw_set(bit_of(d), {what, ": off without retention"});
    wait_state(bit_of(d), PD_OFF, 500, {what, ": off without retention"});
    fork
      fw_clr(bit_of(d), {what, ": on"});
      repeat (1000) begin
        @(negedge clk);
        if (ret_restore[d]) restores++;
        if (state[d] == PD_NORMAL) break;
      end
    join
    wait_state(bit_of(d), PD_NORMAL, 500, {what, ": on"});
    check(restores == 0, {what, ": restore of a dropped save"});
    settle(30);
  endtask

  // A target that turns on in the first cycle of SAVE, and a sweep from the quiesce to OFF
  task automatic sweep_save_cancel(input int d, input bit drop_sram);
    cancel_result_t calib;
    cancel_result_t run;
    bit covered[16];
    bit save_covered[3];
    string what;
    string seen_text;
    what = $sformatf("save cancel %0d", d);
    covered = '{default: 1'b0};
    save_covered = '{default: 1'b0};
    seen_text = "";
    save_cancel(d, 0, drop_sram, calib);
    fw_clr(bit_of(d), {what, ": on after the uncancelled run"});
    wait_state(bit_of(d), PD_NORMAL, 1000, {what, ": on after the uncancelled run"});
    settle(30);

    // first cycle of SAVE
    save_cancel(d, calib.save_at, drop_sram, run);
    check(run.seen == PD_SAVE && run.seen_cycle == 1, $sformatf(
          "%s: target reached the controller in %s cycle %0d, not in the first cycle of SAVE", what,
          run.seen.name(), run.seen_cycle));
    check_save_dropped(d, what);

    for (int at = calib.clk_stop_at - 2; at <= calib.off_at + 1; at++) begin
      save_cancel(d, at, drop_sram, run);
      covered[run.seen] = 1'b1;
      seen_text = {seen_text, $sformatf(" %s/%0d", run.seen.name(), run.seen_cycle)};
      if (run.seen == PD_SAVE && run.seen_cycle <= 2) save_covered[run.seen_cycle] = 1'b1;
      wait_state(bit_of(d), PD_NORMAL, 1000, {what, ": back on"});
      settle(10);
    end
    $display("domain %0d: target seen on in%s", d, seen_text);
    check(covered[PD_QUIESCE] && covered[PD_CLK_STOP] && covered[PD_ISO_EN]
          && covered[PD_POWEROFF] && covered[PD_OFF], {what, ": sweep missed a state"});
    check(save_covered[1] && save_covered[2], {what, ": sweep missed a cycle of SAVE"});
  endtask

  task automatic test_save_cancel();
    $display("TEST retention save met by a target that turns on");
    sweep_save_cancel(D_L2, 1'b0);
    sweep_save_cancel(5, 1'b1);
  endtask

  // A negative trim on the rail holds the reset in PD_RESET until it is cleared
  task automatic test_trim_hold();
    int held;
    $display("TEST reset held on a trimmed rail");
    fw_set(bit_of(5), "CL5 off before the trim hold");
    wait_state(bit_of(5), PD_OFF, 300, "CL5 off");
    trim_hold[5] = 1'b1;
    fw_clr(bit_of(5), "CL5 on under a trim hold");
    wait_state(bit_of(5), PD_RESET, 2000, "CL5 reaches RESET");
    held = 0;
    repeat (300) begin
      @(negedge clk);
      if (state[5] == PD_RESET && soft_rst_hold[5] && !rst_released[5]) held++;
    end
    check(held == 300, $sformatf("trim hold: reset held %0d of 300 cycles", held));
    trim_hold[5] = 1'b0;
    @(negedge clk);
    check(!soft_rst_hold[5], "trim hold: reset hold drops in the cycle after the trim hold");
    wait_state(bit_of(5), PD_NORMAL, 200, "CL5 NORMAL after the trim hold");

    // A cancelled power-down never asserts the reset, so its unwind does not wait for the trim.
    // RESET then lasts one cycle, as rst_released_i has read 1 throughout.
    wait_state(bit_of(1), PD_NORMAL, 10, "CL1 on before the unwind");
    set_latency(40, 6);
    fw_set(bit_of(1), "CL1 off, slow clocks");
    wait_state(bit_of(1), PD_CLK_STOP, 100, "CL1 in CLK_STOP");
    trim_hold[1] = 1'b1;
    fw_clr(bit_of(1), "CL1 back on under a trim hold");
    wait_state(bit_of(1), PD_RESET, 300, "CL1 unwinds to RESET");
    held = 0;
    while (state[1] == PD_RESET && held < 100) begin
      check(!soft_rst_hold[1] && rst_released[1], "trim hold: reset asserted on the unwind");
      @(negedge clk);
      held++;
    end
    check(held == 1, $sformatf("trim hold: unwind stayed %0d cycles in RESET, expected 1", held));
    check(state[1] == PD_NORMAL, $sformatf("trim hold: unwind left RESET for %s", state[1].name()));
    trim_hold[1] = 1'b0;
    set_latency(6, 6);
    settle(20);
  endtask

  // One cycle of trim_fault_i for the domains in mask, as a rail's timed-out trim step gives it
  task automatic trim_timeout(input dom_vec_t mask);
    trim_fault = mask;
    @(negedge clk);
    trim_fault = '0;
  endtask

  // The states and pins of the trim fault path, one row a cycle after the timeout
  task automatic check_trim_path(input int d, input req_src_e src, input string what);
    pd_state_e want[5] = '{PD_CLK_STOP, PD_ISO_EN, PD_SAVE, PD_POWEROFF, PD_FAULT};
    int errs_before;
    int dones_before;
    longint fault_cycle;
    errs_before  = err_log.size();
    dones_before = done_count[d];
    trim_fault   = bit_of(d) | (trim_fault & ~bit_of(d));
    @(negedge clk);
    trim_fault = '0;
    foreach (want[i]) begin
      check(state[d] == want[i], $sformatf(
            "%s: cycle %0d after the timeout in %s, expected %s", what, i + 1, state[d].name(),
            want[i].name()));
      check(soft_rst_hold[d] && clk_stop_req[d] && q_stop_req[d] && !clk_stop_arm[d], $sformatf(
            "%s: reset, clock stop or Q-Channel released in %s", what, want[i].name()));
      check(!powering_up[d], $sformatf("%s: still powering up in %s", what, want[i].name()));
      check(!ret_save[d] && !ret_restore[d], $sformatf(
            "%s: retention pulse in %s", what, want[i].name()));
      check(iso_en[d] == (i >= 1), $sformatf("%s: isolation %0b in %s", what, iso_en[d],
                                               want[i].name()));
      check(main_en[d] == (i < 3), $sformatf("%s: main switch %0b in %s", what, main_en[d],
                                               want[i].name()));
      check(trickle_en[d] == (i < 4), $sformatf("%s: trickle switch %0b in %s", what,
                                                  trickle_en[d], want[i].name()));
      if (i >= 2) begin
        check(sram_pm[d] == SRAM_OFF, $sformatf("%s: SRAM pins %s in %s", what,
                                                sram_pm[d].name(), want[i].name()));
      end
      if (want[i] == PD_FAULT) begin
        check(done_count[d] == dones_before, {what, ": PD_DONE on the way to FAULT"});
        fault_cycle = cycle;
      end
      @(negedge clk);
    end
    settle(3);
    check(err_log.size() == errs_before + 1, $sformatf(
          "%s: %0d error events, expected one", what, err_log.size() - errs_before));
    if (err_log.size() > errs_before) begin
      pd_err_evt_t e;
      e = err_log[errs_before];
      check(e.trim && !e.dep && !e.state && !e.deny && !e.timeout, {what, ": error flags"});
      check(int'(e.domain) == d, $sformatf("%s: error domain %0d", what, e.domain));
      check(e.src == src, $sformatf("%s: error source %s, expected %s", what, e.src.name(),
                                    src.name()));
      check(err_cycle[errs_before] == fault_cycle + 2, $sformatf(
            "%s: error event %0d cycles after the entry to FAULT, expected 2", what,
            err_cycle[errs_before] - fault_cycle));
    end
  endtask

  // A trim step that times out while a power-up waits in RESET for the trim ends it in FAULT
  task automatic test_trim_fault();
    int errs_before;
    int timeouts_before;
    bit trim_seen;
    bit dep_seen;
    $display("TEST trim step timeout during the reset hold");
    // CL2 is off since the deny test
    fw_clr(bit_of(2), "CL2 on before the trim fault");
    wait_state(bit_of(2) | bit_of(10), PD_NORMAL, 2000, "CL2 and CL2_MEM on");

    // A domain that is not waiting in RESET with its reset held ignores the timeout
    trim_timeout(bit_of(2));
    settle(4);
    check(state[2] == PD_NORMAL, "trim fault: NORMAL domain moved");

    // CL2 with a valid save is held in RESET, then the timeout ends the power-up in FAULT
    ret_en[2] = 1'b1;
    fw_set(bit_of(2), "CL2 off with retention");
    wait_state(bit_of(2), PD_OFF, 300, "CL2 off");
    ret_en[2] = 1'b0;
    trim_hold[2] = 1'b1;
    request(1'b1, REQ_MODE, 1'b0, 1'b0, bit_of(2), "CL2 on from the mode port under a trim hold");
    wait_state(bit_of(2), PD_RESET, 2000, "CL2 reaches RESET");
    settle(50);
    check(state[2] == PD_RESET && soft_rst_hold[2], "trim fault: CL2 not held in RESET");
    timeouts_before = timeout_count[2];
    check_trim_path(2, REQ_MODE, "CL2 trim fault");
    check(state[2] == PD_FAULT, "trim fault: CL2 left FAULT without a request");
    check(timeout_count[2] == timeouts_before, "trim fault: switch timeout event");
    settle(200);
    check(state[2] == PD_FAULT && !trickle_en[2] && iso_en[2], "trim fault: CL2 not parked");
    check(token[2] == 1'b0, "trim fault: token without a retry");

    // A retry powers up from FAULT; the save was dropped, so no restore
    trim_hold[2] = 1'b0;
    fork
      fw_clr(bit_of(2), "CL2 retry after the trim fault");
      begin
        repeat (2000) begin
          @(negedge clk);
          check(!ret_restore[2], "trim fault: restore after the save was dropped");
          if (state[2] == PD_NORMAL) break;
        end
      end
    join
    wait_state(bit_of(2), PD_NORMAL, 2000, "CL2 retried to NORMAL");

    // A power-down request acknowledges the fault to OFF
    fw_set(bit_of(2), "CL2 off again");
    wait_state(bit_of(2), PD_OFF, 300, "CL2 off again");
    trim_hold[2] = 1'b1;
    fw_clr(bit_of(2), "CL2 on under a trim hold again");
    wait_state(bit_of(2), PD_RESET, 2000, "CL2 in RESET again");
    check_trim_path(2, REQ_FW, "CL2 second trim fault");
    fw_set(bit_of(2), "CL2 off acknowledges the trim fault");
    wait_state(bit_of(2), PD_OFF, 20, "CL2 trim fault acknowledged");
    trim_hold[2] = 1'b0;

    // A power-down that arrives on the way still reaches FAULT, then OFF in the next cycle
    trim_hold[2] = 1'b1;
    fw_clr(bit_of(2), "CL2 on under a trim hold, third time");
    wait_state(bit_of(2), PD_RESET, 2000, "CL2 in RESET a third time");
    fork
      check_trim_path(2, REQ_FW, "CL2 trim fault with a power-down on the way");
      begin
        @(negedge clk);
        fw_set(bit_of(2), "CL2 off during the trim fault path");
      end
    join
    wait_state(bit_of(2), PD_OFF, 10, "CL2 OFF after the trim fault path");
    trim_hold[2] = 1'b0;

    // The memory faults while CL2 waits for it in WTGOOD: CL2 is held off and returns to OFF,
    // and the trim report comes ahead of the held-off report
    fw_set(bit_of(10), "CL2_MEM off");
    wait_state(bit_of(10), PD_OFF, 300, "CL2_MEM off");
    trim_hold[2]  = 1'b1;
    trim_hold[10] = 1'b1;
    errs_before   = err_log.size();
    fw_clr(bit_of(2) | bit_of(10), "CL2 and CL2_MEM on under a trim hold");
    wait_state(bit_of(10), PD_RESET, 2000, "CL2_MEM reaches RESET");
    settle(20);
    check(state[2] == PD_WTGOOD, "trim fault: CL2 not waiting for its parent");
    trim_timeout(bit_of(2) | bit_of(10));
    wait_state(bit_of(10), PD_FAULT, 10, "CL2_MEM faults");
    wait_state(bit_of(2), PD_OFF, 100, "CL2 held off to OFF");
    settle(4);
    trim_seen = 1'b0;
    dep_seen  = 1'b0;
    for (int i = errs_before; i < err_log.size(); i++) begin
      if (err_log[i].trim && err_log[i].domain == 10) trim_seen = 1'b1;
      if (err_log[i].dep && err_log[i].domain == 2) begin
        check(trim_seen, "trim fault: held-off report ahead of the parent's trim report");
        dep_seen = 1'b1;
      end
    end
    check(trim_seen && dep_seen, "trim fault: trim and held-off reports");
    trim_hold[2]  = 1'b0;
    trim_hold[10] = 1'b0;
    fw_clr(bit_of(10), "CL2_MEM retry");
    wait_state(bit_of(2) | bit_of(10), PD_NORMAL, 3000, "CL2_MEM and CL2 on");

    // The unwind of a power-down passes RESET with its reset released and ignores a timeout there
    set_latency(40, 6);
    fw_set(bit_of(2), "CL2 off, slow clocks");
    wait_state(bit_of(2), PD_CLK_STOP, 100, "CL2 in CLK_STOP");
    trim_hold[2] = 1'b1;
    fw_clr(bit_of(2), "CL2 back on under a trim hold");
    wait_state(bit_of(2), PD_RESET, 300, "CL2 unwinds to RESET");
    errs_before     = err_log.size();
    timeouts_before = timeout_count[2];
    trim_timeout(bit_of(2));
    check(state[2] == PD_NORMAL && !soft_rst_hold[2], $sformatf(
          "trim fault: unwind in %s after a timeout in RESET, expected NORMAL", state[2].name()));
    settle(10);
    check(state[2] == PD_NORMAL, "trim fault: unwind left NORMAL after the timeout");
    check(err_log.size() == errs_before && timeout_count[2] == timeouts_before,
          "trim fault: error event from a timeout on the unwind");
    trim_hold[2] = 1'b0;
    set_latency(6, 6);
    settle(20);
  endtask

  task automatic test_two_sources();
    outcome_t fw_first;
    outcome_t aon_second;
    outcome_t aon_first;
    outcome_t fw_second;
    dom_vec_t mode_target;
    dom_vec_t expected;
    bit aon_wins;
    $display("TEST firmware and system mode in the same cycle");
    // The port served last loses a tie
    aon_wins    = !last_from_aon;
    mode_target = '1;
    fw_first    = ref_request(target, 1'b1, 1'b0, bit_of(0), REQ_FW, 1'b0);
    aon_second  = ref_request(fw_first.next, 1'b0, 1'b1, mode_target, REQ_MODE, 1'b0);
    aon_first   = ref_request(target, 1'b0, 1'b1, mode_target, REQ_MODE, 1'b0);
    fw_second   = ref_request(aon_first.next, 1'b1, 1'b0, bit_of(0), REQ_FW, 1'b0);
    fw_req      = '{valid: 1'b1, power_off: 1'b1, exact: 1'b0, mask: bit_of(0)};
    aon_req     = '{valid: 1'b1, power_off: 1'b0, exact: 1'b1, mask: mode_target};
    aon_src     = REQ_MODE;
    repeat (3) @(negedge clk);
    check(aon_wins ? (aon_rsp.done && !fw_rsp.done) : (fw_rsp.done && !aon_rsp.done),
          "tie goes to the port not served last");
    check(target == (aon_wins ? aon_first.next : fw_first.next), "first target applied");
    @(negedge clk);
    if (aon_wins) aon_req = '0;
    else fw_req = '0;
    repeat (3) @(negedge clk);
    check(aon_wins ? fw_rsp.done : aon_rsp.done, "second request answered");
    expected = aon_wins ? fw_second.next : aon_second.next;
    check(target == expected, "second request checked against the new target");
    @(negedge clk);
    fw_req = '0;
    aon_req = '0;
    last_from_aon = !aon_wins;
    if (!expected[0]) fw_clr(bit_of(0), "CL0 back on");
    wait_state('1, PD_NORMAL, 3000, "all on after the mode request");
  endtask

  task automatic test_lowered_limit();
    dom_vec_t clusters;
    $display("TEST rush limit lowered mid-ramp");
    clusters = dom_vec_t'(24'h0000FF);
    fw_set(clusters, "clusters off");
    wait_state(clusters, PD_OFF, 1000, "clusters off");
    fork
      fw_clr(clusters, "clusters on");
      begin
        dom_vec_t token_before;
        wait ($countones(token) == 4);
        @(negedge clk);
        rush_limit   = 3'd2;
        token_before = token;
        repeat (3000) begin
          @(negedge clk);
          if ((token & ~token_before) != '0) begin
            check($countones(token_before) < 2, $sformatf(
                  "grant with %0d tokens out at limit 2", $countones(token_before)));
          end
          token_before = token;
          if ((target & ~normal_mask()) == '0) break;
        end
      end
    join
    wait_state(clusters, PD_NORMAL, 3000, "clusters on at limit 2");
    rush_limit = 3'd4;
  endtask

  // While the mode FSM is outside ACTIVE a firmware request is refused and the mode port is not
  task automatic test_mode_busy();
    $display("TEST firmware requests refused while the mode FSM is busy");
    mode_busy = 1'b1;
    settle(4);
    fw_set(bit_of(7), "firmware CL7 off during a mode entry");
    check(target[7] && err_log.size() > 0 && err_log[$].state && err_log[$].src == REQ_FW,
          "firmware request refused with PD_ERR state, source firmware");
    request(1'b1, REQ_MODE, 1'b1, 1'b0, bit_of(7), "mode CL7 off while busy");
    wait_state(bit_of(7), PD_OFF, 1000, "CL7 off by the mode port");
    fw_clr(bit_of(7), "firmware CL7 on during a mode exit");
    settle(200);
    check(state[7] == PD_OFF, "CL7 stays off");
    request(1'b1, REQ_MODE, 1'b0, 1'b0, bit_of(7), "mode CL7 on while busy");
    wait_state(bit_of(7), PD_NORMAL, 1000, "CL7 on by the mode port");
    mode_busy = 1'b0;
    settle(4);
    fw_set(bit_of(7), "firmware CL7 off in ACTIVE");
    wait_state(bit_of(7), PD_OFF, 1000, "CL7 off by firmware");
    fw_clr(bit_of(7), "firmware CL7 on in ACTIVE");
    wait_state(bit_of(7), PD_NORMAL, 1000, "CL7 on by firmware");
  endtask

  // RUSH_LIMIT 0 holds firmware power-ups, but a mode exit still powers up one domain at a time.
  task automatic test_zero_limit();
    int most;
    $display("TEST rush limit 0 during a mode exit");
    request(1'b1, REQ_MODE, 1'b1, 1'b1, '1, "system OFF from the mode FSM");
    wait_state('1, PD_OFF, 3000, "every domain off");
    rush_limit = 3'd0;
    most = 0;
    fork
      request(1'b1, REQ_MODE, 1'b0, 1'b1, '1, "mode exit at limit 0");
      begin
        repeat (8000) begin
          @(negedge clk);
          if ($countones(token) > most) most = $countones(token);
          if (normal_mask() == '1) break;
        end
      end
    join
    wait_state('1, PD_NORMAL, 100, "every domain on after the mode exit at limit 0");
    check(most == 1, $sformatf("%0d tokens out at limit 0", most));

    fw_set(bit_of(7), "CL7 off");
    wait_state(bit_of(7), PD_OFF, 1000, "CL7 off");
    fw_clr(bit_of(7), "CL7 on at limit 0");
    settle(500);
    check(state[7] == PD_OFF && token == '0, "firmware power-up held at limit 0");
    rush_limit = 3'd4;
    wait_state(bit_of(7), PD_NORMAL, 1000, "CL7 on once the limit is raised");
  endtask

  task automatic test_hot_shutdown();
    $display("TEST hot shutdown");
    add_denies(0, 3);
    p_deny_limit[1] = p_denies_given[1] + 2;
    hot = 1'b1;
    settle(2);
    check(force_on == '1, "force on every domain");
    settle(6);
    fw_clr(bit_of(3), "firmware request during hot shutdown");
    wait (hot_done);
    @(negedge clk);
    for (int d = 0; d < N; d++) begin
      check(state[d] inside {PD_OFF, PD_FAULT}, $sformatf("domain %0d down", d));
    end
    check(target == '0, "target all off");
    check(deny_count[0] >= 1, "forced deny seen and retried");
    check(p_denies_given[1] >= 1 && deny_count[1] >= 1, "forced P-Channel deny on CL1 seen");
    for (int d = 0; d < N; d++) begin
      if (dom_src[d] != REQ_HOT) check(1'b0, $sformatf("domain %0d: source after hot shutdown", d));
    end
    hot = 1'b0;
    settle(4);
    check(!hot_done && force_on == '0, "hot shutdown flags clear");
    deny_limit[0] = denies_given[0];
  endtask

  // A channel that shp_lpi stopped by force after a withdrawn request: the forced power-down
  // starts from it instead of waiting for Q_RUN.
  task automatic test_hot_from_forced_stop();
    int waited;
    $display("TEST hot shutdown with a channel already stopped by force");
    request(1'b1, REQ_BOOT, 1'b0, 1'b1, '1, "every domain on");
    wait_state('1, PD_NORMAL, 6000, "every domain on");
    settle(20);
    q_held[D_PERIPH] = 1'b1;
    settle(4);
    check(state[D_PERIPH] == PD_NORMAL && q_stopped[D_PERIPH] && !q_running[D_PERIPH],
          "PERIPH NORMAL with its channel stopped");
    hot = 1'b1;
    waited = 0;
    while (!hot_done && waited < 6000) begin
      @(negedge clk);
      waited++;
    end
    check(hot_done, "hot shutdown done with PERIPH's channel stopped by force");
    check(state[D_PERIPH] == PD_OFF, $sformatf("PERIPH in %s", state[D_PERIPH].name()));
    hot = 1'b0;
    q_held = '0;
    settle(4);
  endtask

  task automatic test_reset_mid_traffic();
    $display("TEST reset in mid power-up");
    fork
      request(1'b1, REQ_BOOT, 1'b0, 1'b1, '1, "boot before reset");
    join
    settle(40);
    rst_n = 1'b0;
    settle(1);
    check(target == '0 && token == '0, "scheduler in reset");
    for (int d = 0; d < N; d++) begin
      check(
          state[d] == PD_OFF && !trickle_en[d] && !main_en[d] && iso_en[d] && soft_rst_hold[d]
            && q_stop_req[d] && clk_stop_req[d],
          $sformatf("domain %0d at reset values", d));
    end
    settle(3);
    rst_n = 1'b1;
    request(1'b1, REQ_BOOT, 1'b0, 1'b1, '1, "boot in the first cycle after reset");
    wait_state('1, PD_NORMAL, 6000, "second boot");
  endtask

  task automatic test_pchannel();
    longint q_rise;
    int denies_before;
    $display("TEST cluster P-Channel: move before the quiesce, deny, cancel, return to ON");
    // ordinary power-down: P-Channel to OFF, then the Q-Channel
    fork
      fw_set(bit_of(2), "CL2 off");
      begin
        @(posedge q_stop_req[2]);
        q_rise = cycle;
        check(p_req_state[2] == PST_OFF && p_done[2], "CL2 P-Channel off before QREQ");
      end
    join
    wait_state(bit_of(2), PD_OFF, 500, "CL2 off");
    check(p_req_state[2] == PST_OFF, "CL2 P-Channel stays OFF while the domain is off");
    fw_clr(bit_of(2), "CL2 on");
    wait_state(bit_of(2), PD_RESET, 500, "CL2 in RESET");
    check(p_req_state[2] == PST_OFF, "P-Channel still off before the reset release");
    wait_state(bit_of(2), PD_NORMAL, 200, "CL2 on");
    check(p_req_state[2] == PST_ON, "P-Channel back to ON at the release");

    // retention moves the P-Channel to RET
    ret_en[2] = 1'b1;
    settle(20);
    fork
      fw_set(bit_of(2), "CL2 off with retention");
      begin
        @(posedge q_stop_req[2]);
        check(p_req_state[2] == PST_RET, "CL2 P-Channel to RET with retention");
      end
    join
    wait_state(bit_of(2), PD_OFF, 500, "CL2 off");
    ret_en[2] = 1'b0;
    fw_clr(bit_of(2), "CL2 on with restore");
    wait_state(bit_of(2), PD_NORMAL, 500, "CL2 restored");
    settle(20);

    // a P deny is handled as a Q deny: NORMAL, deny event, backoff, retry
    p_deny_limit[2] = p_denies_given[2] + 1;
    denies_before   = deny_count[2];
    fork
      fw_set(bit_of(2), "CL2 off, P-Channel denies once");
      begin
        @(posedge deny_evt[2]);
        repeat (2) @(negedge clk);
        check(deny_count[2] == denies_before + 1, "one deny event from the P-Channel");
      end
    join
    wait_state(bit_of(2), PD_NORMAL, 100, "CL2 back in NORMAL after the P deny");
    check(!q_stop_req[2], "no Q-Channel request after a P deny");
    check(target[2] == 1'b0, "target kept off after the P deny");
    settle(2);
    check(p_req_state[2] == PST_ON, "P-Channel back to ON after the deny");
    wait_state(bit_of(2), PD_QUIESCE, int'(deny_backoff) + 50, "CL2 retries after the backoff");
    wait_state(bit_of(2), PD_OFF, 500, "CL2 off after the retry");
    check(deny_count[2] == denies_before + 1, "no second deny event");

    // a power-down cancelled while the P-Channel moves returns to NORMAL
    fw_clr(bit_of(2), "CL2 on");
    wait_state(bit_of(2), PD_NORMAL, 500, "CL2 on");
    settle(20);
    p_time[2] = 200;
    fw_set(bit_of(2), "CL2 off, slow P-Channel");
    wait_state(bit_of(2), PD_QUIESCE, 50, "CL2 moving its P-Channel");
    fw_clr(bit_of(2), "CL2 back on during the P-Channel move");
    wait_state(bit_of(2), PD_NORMAL, 50, "CL2 unwound from the P-Channel move");
    check(!q_stop_req[2] && p_req_state[2] == PST_ON, "CL2 P-Channel back to ON");
    p_time[2] = 4;
    settle(300);
  endtask

  task automatic test_system_off_sources();
    dom_vec_t list;
    $display("TEST SYSTEM_OFF only from the mode FSM and hot shutdown; mode exit requests");
    request(1'b1, REQ_BOOT, 1'b1, 1'b1, '1, "every domain off from boot");
    request(1'b1, REQ_HOT, 1'b1, 1'b1, '1, "always-on port naming the hot source");
    request(1'b1, REQ_FW, 1'b1, 1'b1, '1, "always-on port naming firmware");
    fw_set('1, "every domain off from firmware");
    check(target == '1, "target unchanged by the refused requests");
    request(1'b1, REQ_MODE, 1'b1, 1'b1, '1, "system OFF from the mode FSM");
    wait_state('1, PD_OFF, 3000, "every domain off");
    for (int d = 0; d < N; d++) begin
      check(dom_src[d] == REQ_MODE, $sformatf("domain %0d: source %s", d, dom_src[d].name()));
    end
    request(1'b1, REQ_MODE, 1'b0, 1'b1, '1, "mode exit: every domain on");
    wait_state('1, PD_NORMAL, 5000, "every domain on after the mode exit");
    list = bit_of(7) | bit_of(15);
    request(1'b1, REQ_MODE, 1'b1, 1'b0, list, "mode exit: pre-entry targets as a power-down");
    wait_state(list, PD_OFF, 2000, "CL7 and CL7_MEM off again");
    check(dom_src[7] == REQ_MODE && dom_src[6] == REQ_MODE, "sources after the mode exit");
    fw_clr(list, "CL7 and CL7_MEM on");
    wait_state(list, PD_NORMAL, 2000, "CL7 and CL7_MEM on");
    check(dom_src[7] == REQ_FW && dom_src[15] == REQ_FW && dom_src[6] == REQ_MODE,
          "firmware source only on the domains it changed");
  endtask

  // SEQUENCE
  initial begin
    errors          = 0;
    checks          = 0;
    cycle           = 0;
    max_ramping     = 0;
    max_tokens      = 0;
    rst_n           = 1'b0;
    fw_req          = '0;
    aon_req         = '0;
    aon_src         = REQ_BOOT;
    hot             = 1'b0;
    mode_busy       = 1'b0;
    rush_limit      = 3'd4;
    pwrgood_cnt     = CNT_W'(PwrgoodCount);
    sw_timeout_us   = CNT_W'(4);
    deny_backoff    = CNT_W'(100);
    ret_en          = '0;
    sram_off        = '0;
    last_from_aon   = 1'b0;
    clk_delay       = 6;
    rst_delay       = 6;
    sw_trickle_dead = '0;
    sw_main_dead    = '0;
    q_held          = '0;
    trim_hold       = '0;
    trim_fault      = '0;
    for (int d = 0; d < N; d++) begin
      sw_trickle_delay[d] = 8 + d % 3;
      sw_main_delay[d]    = 12 + d % 5;
      quiesce_time[d]     = 5;
      deny_limit[d]       = 0;
      p_time[d]           = 4;
      p_deny_limit[d]     = 0;
      done_count[d]       = 0;
      deny_count[d]       = 0;
      timeout_count[d]    = 0;
    end
    settle(5);
    rst_n = 1'b1;
    @(negedge clk);

    test_boot();
    test_boot_list();
    test_invalid();
    test_budgets();
    test_deny();
    test_cancel();
    test_fault();
    test_parent_fault();
    test_retention();
    test_save_cancel();
    test_trim_hold();
    test_trim_fault();
    test_two_sources();
    test_pchannel();
    test_system_off_sources();
    test_mode_busy();
    test_lowered_limit();
    test_zero_limit();
    test_hot_shutdown();
    test_hot_from_forced_stop();
    test_reset_mid_traffic();

    report("shp_pd_tb");
    $finish;
  end

  initial begin
    #2ms;
    $display("TEST FAILED shp_pd_tb (watchdog)");
    $finish;
  end

endmodule
