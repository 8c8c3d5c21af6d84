// Self-checking unit testbench of shp_avs with monitor models, a rail responder and a loop model.
`timescale 1ns / 1ps

module shp_avs_tb;

  import shp_pkg::*;
  import shp_unit_pkg::*;

  localparam int Compute = 0;
  localparam int Noc = 1;
  localparam int TickCycles = 20;  // short microsecond, to keep the run small
  localparam int Grace = 10;  // cycles a model update may lead the design
  localparam int CritBudget = 5;  // cycles from the ack edge to the wanted trim

  // CLOCKS, RESET, MICROSECOND TICK
  logic clk;
  logic mon_clk;
  logic rst_n;
  logic us_tick;
  int tick_count;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #1.111 clk = ~clk;
  end

  initial begin
    mon_clk = 1'b0;
    forever #1.437 mon_clk = ~mon_clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (tick_count >= TickCycles - 1) begin
      tick_count <= 0;
      us_tick    <= 1'b1;
    end else begin
      tick_count <= tick_count + 1;
      us_tick    <= 1'b0;
    end
  end

  // DESIGN
  avs_cfg_t cfg;
  avs_stat_t stat;
  pd_state_e [NUM_DOMAINS-1:0] pd_state;
  slice_stat_t [NUM_CLOCKS-1:0] slice_stat;
  logic [NUM_AVS_RAILS-1:0] rail_busy;
  logic mode_busy;
  logic hot_shutdown;
  trim_t [NUM_AVS_RAILS-1:0] trim;
  trim_rsp_t [NUM_AVS_RAILS-1:0] trim_rsp;
  trim_rsp_t [NUM_AVS_RAILS-1:0] trim_rsp_dut;
  dom_vec_t trim_hold;
  dom_vec_t trim_fault;
  logic [NUM_CPMS-1:0] cpm_req;
  logic [NUM_CPMS-1:0] cpm_ack;
  logic [NUM_CPMS-1:0][CPM_CODE_W-1:0] cpm_code;

  shp_avs dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .us_tick_i     (us_tick),
      .cfg_i         (cfg),
      .stat_o        (stat),
      .pd_state_i    (pd_state),
      .slice_stat_i  (slice_stat),
      .rail_busy_i   (rail_busy),
      .mode_busy_i   (mode_busy),
      .hot_shutdown_i(hot_shutdown),
      .trim_o        (trim),
      .trim_rsp_i    (trim_rsp_dut),
      .trim_hold_o   (trim_hold),
      .trim_fault_o  (trim_fault),
      .cpm_req_o     (cpm_req),
      .cpm_ack_i     (cpm_ack),
      .cpm_code_i    (cpm_code)
  );

  function automatic int rail_of(int m);
    return (m < NUM_CLUSTERS) ? Compute : Noc;
  endfunction

  function automatic int domain_of(int m);
    if (m < NUM_CLUSTERS) return D_CL0 + m;
    return (m == NUM_CLUSTERS) ? D_NOC : D_MEMCTL;
  endfunction

  // MONITOR MODELS
  // The code of a monitor is its base plus gain times the applied trim of its rail, plus jitter,
  // and garbage while the ack is low.
  int                                     base      [NUM_CPMS];
  int                                     gain;
  int                                     jitter;
  int                                     delay_max;
  bit                                     hang      [NUM_CPMS];
  bit                                     model_ack [NUM_CPMS];
  int                                     delay_cnt [NUM_CPMS];
  int                                     held_code [NUM_CPMS];
  realtime                                ack_time  [NUM_CPMS];
  logic    [NUM_CPMS-1:0][CPM_CODE_W-1:0] garbage;

  function automatic int margin_of(int m);
    int v;
    v = base[m] + gain * int'(trim_rsp[rail_of(m)].applied);
    if (jitter != 0) v += $urandom_range(2 * jitter) - jitter;
    if (v < 0) v = 0;
    if (v > 255) v = 255;
    return v;
  endfunction

  always @(posedge mon_clk) begin
    for (int m = 0; m < NUM_CPMS; m++) begin
      garbage[m] <= CPM_CODE_W'($urandom);
      if (pd_state[domain_of(m)] != PD_NORMAL) begin
        model_ack[m] <= 1'b0;
        delay_cnt[m] <= 0;
      end else if (!model_ack[m] && cpm_req[m] && !hang[m]) begin
        if (delay_cnt[m] == 0) delay_cnt[m] <= 1 + $urandom_range(delay_max);
        else if (delay_cnt[m] == 1) begin
          held_code[m] = margin_of(m);
          model_ack[m] <= 1'b1;
          ack_time[m] = $realtime;
          delay_cnt[m] <= 0;
        end else delay_cnt[m] <= delay_cnt[m] - 1;
      end else if (model_ack[m] && !cpm_req[m]) begin
        if ($urandom_range(2) == 0) model_ack[m] <= 1'b0;
      end
    end
  end

  // The isolation clamp holds the ack of a domain that is not NORMAL at 0
  always_comb begin
    for (int m = 0; m < NUM_CPMS; m++) begin
      cpm_ack[m]  = model_ack[m] && (pd_state[domain_of(m)] == PD_NORMAL);
      cpm_code[m] = cpm_ack[m] ? CPM_CODE_W'(held_code[m]) : garbage[m];
    end
  end

  // RAIL RESPONDER
  // Reads the wanted trim when it starts a step, as the rail controller does, and reports the
  // applied trim with step_end after a delay. A transition applies max(wanted, 0) at its end.
  int    step_delay_min;
  int    step_delay_max;
  bit    step_fail      [NUM_AVS_RAILS];
  bit    stepping       [NUM_AVS_RAILS];
  int    step_cnt       [NUM_AVS_RAILS];
  trim_t step_target    [NUM_AVS_RAILS];
  int    steps_started  [NUM_AVS_RAILS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < NUM_AVS_RAILS; r++) begin
        trim_rsp[r] <= '0;
        stepping[r] = 1'b0;
      end
    end else begin
      for (int r = 0; r < NUM_AVS_RAILS; r++) begin
        trim_rsp[r].step_end <= 1'b0;
        trim_rsp[r].timeout  <= 1'b0;
        if (stepping[r]) begin
          if (step_cnt[r] == 0) begin
            stepping[r] = 1'b0;
            trim_rsp[r].step_end <= 1'b1;
            if (step_fail[r]) begin
              trim_rsp[r].timeout <= 1'b1;
              if (step_target[r] < trim_rsp[r].applied) trim_rsp[r].applied <= step_target[r];
            end else begin
              trim_rsp[r].applied <= step_target[r];
            end
          end else step_cnt[r]--;
        end else if (rail_busy[r]) begin
          trim_rsp[r].applied <= (trim[r] < 0) ? trim_t'(0) : trim[r];
        end else if (trim[r] != trim_rsp[r].applied && !trim_rsp[r].step_end) begin
          stepping[r] = 1'b1;
          step_target[r] = trim[r];
          step_cnt[r] = $urandom_range(step_delay_max, step_delay_min);
          steps_started[r]++;
        end
      end
    end
  end

  // The rail controller reports a step from the cycle in which it starts it
  always_comb begin
    trim_rsp_dut = trim_rsp;
    for (int r = 0; r < NUM_AVS_RAILS; r++) begin
      trim_rsp_dut[r].busy = stepping[r]
                           || (!rail_busy[r] && trim[r] != trim_rsp[r].applied && !trim_rsp[r].step_end);
    end
  end

  // LOOP MODEL
  // Follows each rail from what it sees at the ports on the falling edge: sample starts and
  // answers from the requests, the causes from the inputs, decisions from the interface rules.
  int m_trim[NUM_AVS_RAILS];
  int m_run[NUM_AVS_RAILS];
  bit m_stop[NUM_AVS_RAILS];
  bit m_open[NUM_AVS_RAILS];
  bit m_crit_taken[NUM_AVS_RAILS];
  bit m_set[NUM_CPMS];  // requested by the open sample
  bit m_done[NUM_CPMS];
  bit m_answered[NUM_CPMS];
  int m_code[NUM_CPMS];
  int m_pending[NUM_AVS_RAILS];  // falling edges until the decision, 0 for none
  int m_min[NUM_AVS_RAILS];
  bit m_any[NUM_AVS_RAILS];
  int m_margin[NUM_AVS_RAILS];
  bit m_hold[NUM_DOMAINS];
  bit m_seen[NUM_DOMAINS];
  int m_since[NUM_AVS_RAILS];
  int m_msince[NUM_AVS_RAILS];
  bit m_quiet[NUM_AVS_RAILS];  // the test checks this rail itself
  avs_rail_cfg_t m_cfg[NUM_AVS_RAILS];  // latched at the sample start
  bit m_failover_q[NUM_AVS_RAILS];
  bit m_abort_q[NUM_AVS_RAILS];
  bit hold_last[NUM_AVS_RAILS];
  int hold_age[NUM_AVS_RAILS];  // a cause seen on the last falling edge
  int exp_err[NUM_AVS_RAILS][4];
  int got_err[NUM_AVS_RAILS][4];
  int samples[NUM_AVS_RAILS];
  int crit_latency_max;
  int crit_seen;

  logic [NUM_CPMS-1:0] req_q;
  pd_state_e [NUM_DOMAINS-1:0] state_q;
  bit live_q[NUM_CPMS];
  bit ack_q[NUM_CPMS];

  function automatic bit rail_domain(int r, int d);
    return RAIL_DOMAINS[r][d];
  endfunction

  function automatic bit unpowered(pd_state_e s);
    return s == PD_OFF || s == PD_FAULT;
  endfunction

  function automatic int monitor_of(int d);
    for (int m = 0; m < NUM_CPMS; m++) if (domain_of(m) == d) return m;
    return -1;
  endfunction

  function automatic bit m_failover(int r);
    for (int c = 0; c < NUM_CLOCKS; c++) begin
      if (CLK_RAIL[c] == RAIL_W'(r) && slice_stat[c].failover) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit m_frozen(int r);
    return rail_busy[r] || mode_busy || hot_shutdown || m_failover_q[r];
  endfunction

  function automatic bit m_held(int r);
    for (int d = 0; d < NUM_DOMAINS; d++) if (rail_domain(r, d) && m_hold[d]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int bound(int r, int v);
    if (v > int'(m_cfg[r].max_up)) return int'(m_cfg[r].max_up);
    if (v < -int'(m_cfg[r].max_down)) return -int'(m_cfg[r].max_down);
    return v;
  endfunction

  function automatic void set_trim(int r, int v);
    if (v != m_trim[r]) m_since[r] = 0;
    m_trim[r] = v;
  endfunction

  function automatic void close_sample(int r);
    m_open[r]    = 1'b0;
    m_pending[r] = 0;
    for (int m = 0; m < NUM_CPMS; m++) if (rail_of(m) == r) m_set[m] = 1'b0;
  endfunction

  function automatic void model_reset();
    for (int r = 0; r < NUM_AVS_RAILS; r++) begin
      m_trim[r] = 0;
      m_run[r] = 0;
      m_stop[r] = 1'b0;
      m_crit_taken[r] = 1'b0;
      m_failover_q[r] = 1'b0;
      m_since[r] = Grace + 1;
      m_margin[r] = 0;
      m_msince[r] = Grace + 1;
      close_sample(r);
      m_cfg[r].max_up   = AVS_MAX_UP_RESET;
      m_cfg[r].max_down = AVS_MAX_DOWN_RESET;
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      m_hold[d] = 1'b0;
      m_seen[d] = 1'b0;
    end
  endfunction

  // Sample end: the decision of the interface table, on the minimum of the answers
  function automatic void decide(int r);
    int t;
    int sum;
    t = m_trim[r];
    if (m_crit_taken[r]) begin
    end else if (!m_any[r]) begin
      set_trim(r, (t < 0) ? 0 : t);
      m_run[r] = 0;
    end else if (m_min[r] < int'(m_cfg[r].lo)) begin
      sum = t + int'(m_cfg[r].step_up);
      if (sum > int'(m_cfg[r].max_up)) exp_err[r][1]++;
      set_trim(r, bound(r, sum));
      m_run[r] = 0;
    end else if (m_min[r] > int'(m_cfg[r].hi) && !m_held(r)) begin
      if (m_run[r] + 1 >= int'(m_cfg[r].down_count)) begin
        set_trim(r, bound(r, t - 1));
        m_run[r] = 0;
      end else m_run[r]++;
    end else m_run[r] = 0;
    if (m_any[r]) begin
      m_margin[r] = m_min[r];
      m_msince[r] = 0;
    end
    for (int m = 0; m < NUM_CPMS; m++) begin
      if (rail_of(m) == r && m_answered[m]) m_seen[domain_of(m)] = 1'b1;
    end
    samples[r]++;
    if ($test$plusargs("TRACE"))
      $display(
          "%t model rail %0d decide: any %0d min %0d crit %0d trim %0d run %0d",
          $realtime,
          r,
          m_any[r],
          m_min[r],
          m_crit_taken[r],
          m_trim[r],
          m_run[r]
      );
  endfunction

  always @(negedge clk) begin
    if (rst_n !== 1'b1) begin
      model_reset();
      req_q   = cpm_req;
      state_q = pd_state;
      for (int m = 0; m < NUM_CPMS; m++) ack_q[m] = 1'b0;
    end else begin
      for (int r = 0; r < NUM_AVS_RAILS; r++) begin
        bit abort;
        bit timed_out;
        bit hold_now;
        timed_out = 1'b0;
        if (m_since[r] <= Grace) m_since[r]++;
        if (m_msince[r] <= Grace) m_msince[r]++;

        // Answers, timeouts and drops, from the falling requests
        for (int m = 0; m < NUM_CPMS; m++) begin
          if (rail_of(m) != r) continue;
          if (cpm_req[m] && !req_q[m]) begin
            if (!m_open[r]) begin
              if (m_abort_q[r]) begin
                fail($sformatf("rail %0d: sample started while frozen, stopped or off", r));
              end
              if (trim_rsp[r].applied != trim_t'(m_trim[r])) begin
                fail($sformatf("rail %0d: sample started with a step outstanding", r));
              end
              m_open[r] = 1'b1;
              m_crit_taken[r] = 1'b0;
              m_any[r] = 1'b0;
              m_min[r] = 255;
              m_cfg[r] = cfg.rail[r];
              for (int k = 0; k < NUM_CPMS; k++) begin
                if (rail_of(k) == r) begin
                  m_set[k] = live_q[k];
                  m_done[k] = 1'b0;
                  m_answered[k] = 1'b0;
                end
              end
            end
            if (!m_set[m] || m_done[m])
              fail($sformatf("monitor %0d requested out of its sample", m));
          end
          if ($test$plusargs("TRACE") && (cpm_req[m] != req_q[m]))
            $display(
                "%t req %0d -> %0d ack %0d open %0d set %0d done %0d",
                $realtime,
                m,
                cpm_req[m],
                cpm_ack[m],
                m_open[r],
                m_set[m],
                m_done[m]
            );
          if (!cpm_req[m] && req_q[m] && m_open[r] && m_set[m] && !m_done[m]) begin
            m_done[m] = 1'b1;
            // The monitor may drop its ack as soon as the request falls, so the answer is read
            // from the ack one falling edge earlier.
            if (ack_q[m]) begin
              m_answered[m] = 1'b1;
              m_code[m] = held_code[m];
              m_any[r] = 1'b1;
              if (held_code[m] < m_min[r]) m_min[r] = held_code[m];
              if (held_code[m] < int'(m_cfg[r].crit) && !m_crit_taken[r]) begin
                int t;
                int sum;
                m_crit_taken[r] = 1'b1;
                t = (m_trim[r] < 0) ? 0 : m_trim[r];
                sum = t + int'(m_cfg[r].step_up);
                exp_err[r][0]++;
                if (sum > int'(m_cfg[r].max_up)) exp_err[r][1]++;
                set_trim(r, bound(r, sum));
                m_run[r] = 0;
                crit_seen++;
                fork
                  automatic int rail = r;
                  automatic int mon = m;
                  automatic int want = bound(r, sum);
                  automatic realtime ack_edge = ack_time[m];
                  begin
                    int n;
                    n = 0;
                    while (trim[rail] != trim_t'(want) && n < 40) begin
                      @(posedge clk);
                      #0.1;
                      n++;
                    end
                    n = int'($ceil(($realtime - 0.1 - ack_edge) / 2.222 - 0.001));
                    if (n > crit_latency_max) crit_latency_max = n;
                    check(n <= CritBudget, $sformatf(
                          "monitor %0d: CRIT trim %0d cycles after the ack edge", mon, n));
                  end
                join_none
              end
            end else if (pd_state[domain_of(m)] == PD_NORMAL) begin
              timed_out = 1'b1;
            end
          end
        end

        // A monitor that waits for its old ack to fall is dropped without a request
        for (int m = 0; m < NUM_CPMS; m++) begin
          if (rail_of(
                  m
              ) == r && m_open[r] && m_set[m] && !m_done[m] && !cpm_req[m] && !req_q[m] &&
                  pd_state[domain_of(
                  m
              )] != PD_NORMAL) begin
            m_done[m] = 1'b1;
          end
        end

        // Timeouts of one cycle make one event
        if (timed_out) exp_err[r][2]++;

        // Regulator timeout stops the loop, a control write restarts it
        if (trim_rsp[r].step_end) begin
          m_run[r] = 0;
          if (trim_rsp[r].timeout) begin
            exp_err[r][3]++;
            m_stop[r] = 1'b1;
            set_trim(r, int'(trim_rsp[r].applied));
          end
        end
        if (cfg.ctrl_we[r] && !(trim_rsp[r].step_end && trim_rsp[r].timeout)) m_stop[r] = 1'b0;

        // Freeze, stop and disable abandon the sample
        abort = m_frozen(r) || m_stop[r] || !cfg.rail[r].en;
        m_abort_q[r] = abort;
        if (abort) begin
          close_sample(r);
          m_run[r] = 0;
        end
        if ((m_frozen(r) || m_held(r)) && m_trim[r] < 0) set_trim(r, 0);
        if (!cfg.rail[r].en) set_trim(r, 0);

        // Sample end and the decision after the minimum stages
        if (m_open[r]) begin
          bit all_done;
          all_done = 1'b1;
          for (int m = 0; m < NUM_CPMS; m++) begin
            if (rail_of(m) == r && m_set[m] && !m_done[m]) all_done = 1'b0;
          end
          if (all_done) begin
            m_open[r] = 1'b0;
            m_pending[r] = 6;
          end
        end
        if (m_pending[r] > 0) begin
          m_pending[r]--;
          if (m_pending[r] == 0) begin
            decide(r);
            if ((m_frozen(r) || m_held(r)) && m_trim[r] < 0) set_trim(r, 0);
          end
        end

        // Power-up clear and hold of the rail's domains, after the decision, which sees the hold
        // of the last cycle
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          if (!rail_domain(r, d)) continue;
          if (unpowered(state_q[d]) && !unpowered(pd_state[d])) begin
            m_hold[d] = 1'b1;
            m_seen[d] = 1'b0;
            if (m_trim[r] < 0) set_trim(r, 0);
          end else if (unpowered(pd_state[d])) begin
            m_hold[d] = 1'b0;
          end else if (pd_state[d] == PD_NORMAL) begin
            int m;
            m = monitor_of(d);
            if (m < 0 || cfg.cpm_mask[m] || m_seen[d]) m_hold[d] = 1'b0;
          end
        end

        if ((m_frozen(r) || m_held(r)) && m_trim[r] < 0) set_trim(r, 0);

        // The wanted trim follows the model once its updates have had time to pass
        if (!m_quiet[r] && m_since[r] > Grace && trim[r] != trim_t'(m_trim[r])) begin
          fail($sformatf("rail %0d: wanted trim %0d, model %0d", r, trim[r], m_trim[r]));
          m_since[r] = 0;
        end
        if (!m_quiet[r] && m_msince[r] > 2 && stat.rail[r].margin != CPM_CODE_W'(m_margin[r])) begin
          fail($sformatf("rail %0d: margin %0d, model %0d", r, stat.rail[r].margin, m_margin[r]));
        end
        if ((m_open[r] || trim[r] != trim_rsp[r].applied) && !stat.rail[r].busy) begin
          fail($sformatf("rail %0d: BUSY low with a sample or step outstanding", r));
        end
        // The end of a power-up hold reaches HOLD two cycles after the model sees it
        hold_now = m_frozen(r) || m_held(r) || m_stop[r];
        hold_age[r] = (hold_now == hold_last[r]) ? hold_age[r] + 1 : 0;
        if (hold_age[r] >= 3 && stat.rail[r].hold != hold_now) begin
          fail($sformatf("rail %0d: HOLD %0d, model %0d", r, stat.rail[r].hold, hold_now));
        end
        hold_last[r] = hold_now;
        m_failover_q[r] = m_failover(r);
      end

      for (int m = 0; m < NUM_CPMS; m++) begin
        live_q[m] = pd_state[domain_of(m)] == PD_NORMAL && !cfg.cpm_mask[m];
        ack_q[m]  = cpm_ack[m];
      end
      req_q   = cpm_req;
      state_q = pd_state;
    end
  end

  // RESET-RELEASE HOLD
  // Every domain with a clock on a rail whose applied trim is below 0 is held, and a trim step of
  // that rail that times out leaving it there faults a power-up waiting for it.
  int trim_faults[NUM_DOMAINS];

  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      dom_vec_t want_hold;
      dom_vec_t want_fault;
      want_hold  = '0;
      want_fault = '0;
      for (int r = 0; r < NUM_AVS_RAILS; r++) begin
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          if (rail_domain(r, d) && trim_rsp[r].applied < 0) begin
            want_hold[d]  = 1'b1;
            want_fault[d] = trim_rsp[r].step_end && trim_rsp[r].timeout;
          end
        end
      end
      if (failed(trim_hold == want_hold)) begin
        fail($sformatf("trim hold %h, expected %h", trim_hold, want_hold));
      end
      if (failed(trim_fault == want_fault)) begin
        fail($sformatf("trim fault %h, expected %h", trim_fault, want_fault));
      end
      for (int d = 0; d < NUM_DOMAINS; d++) trim_faults[d] += int'(trim_fault[d]);
    end
  end

  // Error events, counted per cause
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      for (int r = 0; r < NUM_AVS_RAILS; r++) begin
        if (stat.err_evt[r].crit) got_err[r][0]++;
        if (stat.err_evt[r].ceiling) got_err[r][1]++;
        if (stat.err_evt[r].cpm_timeout) got_err[r][2]++;
        if (stat.err_evt[r].vreg_timeout) got_err[r][3]++;
      end
    end
  end

  // HELPERS
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_us(input int n);
    repeat (n * TickCycles) @(posedge clk);
  endtask

  task automatic drive(input bit dummy);
    @(posedge clk);
    #0.2;
  endtask

  task automatic check_errors(input string name);
    string cause[4] = '{"CRIT", "CEILING", "CPM_TIMEOUT", "VREG_TIMEOUT"};
    bit same;
    wait_cycles(12);

    // An event the model has just counted reaches the port within a few cycles
    for (int i = 0; i < 6; i++) begin
      same = 1'b1;
      for (int r = 0; r < NUM_AVS_RAILS; r++) begin
        for (int e = 0; e < 4; e++) if (got_err[r][e] != exp_err[r][e]) same = 1'b0;
      end
      if (same) break;
      @(negedge clk);
    end
    for (int r = 0; r < NUM_AVS_RAILS; r++) begin
      for (int e = 0; e < 4; e++) begin
        check(
            got_err[r][e] == exp_err[r][e], $sformatf(
            "%s: rail %0d %s events %0d, model %0d", name, r, cause[e], got_err[r][e], exp_err[r][e]
            ));
        got_err[r][e] = 0;
        exp_err[r][e] = 0;
      end
    end
  endtask

  // A hung monitor starts to answer only between requests, so that no answer meets a timeout
  task automatic release_hang(input int m);
    while (cpm_req[m]) @(posedge clk);
    drive(0);
    hang[m] = 1'b0;
  endtask

  task automatic ctrl_write(input int r);
    drive(0);
    cfg.ctrl_we[r] = 1'b1;
    drive(0);
    cfg.ctrl_we = '0;
  endtask

  task automatic set_state(input int d, input pd_state_e s);
    drive(0);
    pd_state[d] = s;
  endtask

  // Up the sequence of a power-up, a few cycles a state
  task automatic power_up(input int d, input int dwell);
    pd_state_e seq[7] = '{
        PD_TRICKLE,
        PD_MAIN,
        PD_WTGOOD,
        PD_ISO_OFF,
        PD_RESET,
        PD_RESTORE,
        PD_NORMAL
    };
    foreach (seq[i]) begin
      set_state(d, seq[i]);
      wait_cycles(dwell);
    end
  endtask

  task automatic power_down(input int d, input int dwell);
    pd_state_e seq[6] = '{PD_QUIESCE, PD_CLK_STOP, PD_ISO_EN, PD_SAVE, PD_POWEROFF, PD_OFF};
    foreach (seq[i]) begin
      set_state(d, seq[i]);
      wait_cycles(dwell);
    end
  endtask

  task automatic do_reset();
    drive(0);
    rst_n = 1'b0;
    cfg   = '0;
    for (int r = 0; r < NUM_AVS_RAILS; r++) begin
      cfg.rail[r].en = 1'b0;
      cfg.rail[r].period_us = 8'd2;
      cfg.rail[r].down_count = 4'd1;
      cfg.rail[r].step_up = 3'd2;
      cfg.rail[r].crit = 8'd8;
      cfg.rail[r].lo = 8'd16;
      cfg.rail[r].hi = 8'd32;
      cfg.rail[r].max_down = 5'd8;
      cfg.rail[r].max_up = 5'd8;
      step_fail[r] = 1'b0;
      m_quiet[r] = 1'b0;
    end
    cfg.cpm_timeout_us = 16'd6;
    for (int d = 0; d < NUM_DOMAINS; d++) pd_state[d] = PD_NORMAL;
    slice_stat = '0;
    rail_busy = '0;
    mode_busy = 1'b0;
    hot_shutdown = 1'b0;
    for (int m = 0; m < NUM_CPMS; m++) begin
      base[m] = 40;
      hang[m] = 1'b0;
    end
    gain = 4;
    jitter = 0;
    delay_max = 12;
    step_delay_min = 10;
    step_delay_max = 60;
    wait_cycles(4);
    drive(0);
    rst_n = 1'b1;
    wait_cycles(2);
  endtask

  task automatic begin_test(input string name);
    $display("%t test: %s", $realtime, name);
    do_reset();

    // Events after the last test's own check are dropped with the reset
    for (int r = 0; r < NUM_AVS_RAILS; r++) begin
      for (int e = 0; e < 4; e++) begin
        exp_err[r][e] = 0;
        got_err[r][e] = 0;
      end
    end
  endtask

  task automatic enable(input int r);
    drive(0);
    cfg.rail[r].en = 1'b1;
    cfg.ctrl_we[r] = 1'b1;
    drive(0);
    cfg.ctrl_we = '0;
  endtask

  task automatic wait_settled(input int r, input int limit_us);
    int n;
    n = 0;
    while (n < limit_us * TickCycles && !(trim_rsp[r].applied == trim[r] && !stat.rail[r].busy)) begin
      @(posedge clk);
      n++;
    end
  endtask

  // TESTS
  // Codes fall with the trim at 4 a step: base 50 settles where 50 + 4t is not above HI 32
  task automatic test_converge_down();
    begin_test("converge down");
    for (int m = 0; m < NUM_CPMS; m++) base[m] = (rail_of(m) == Compute) ? 50 + 3 * m : 60;
    enable(Compute);
    enable(Noc);
    wait_us(400);
    check(trim[Compute] == -5, $sformatf(
          "converge down: COMPUTE trim %0d, expected -5", trim[Compute]));
    check(trim[Noc] == -7, $sformatf("converge down: NOC trim %0d, expected -7", trim[Noc]));
    check(trim_rsp[Compute].applied == -5, "converge down: COMPUTE applied trim");
    check(stat.rail[Compute].live == CPM_OF_RAIL[Compute], "converge down: COMPUTE live set");
    check_errors("converge down");
  endtask

  // Base 10 is below LO 16 and above CRIT 8: up by STEP_UP to 2, where 18 is inside the window
  task automatic test_converge_up();
    begin_test("converge up");
    for (int m = 0; m < NUM_CPMS; m++) base[m] = 10 + m;
    enable(Compute);
    enable(Noc);
    wait_us(200);
    check(trim[Compute] == 2, $sformatf("up below LO: COMPUTE trim %0d, expected 2", trim[Compute]
          ));

    // With the trim settled, samples follow each other by PERIOD ticks
    drive(0);
    cfg.rail[Compute].period_us = 8'd8;
    wait_us(12);
    for (int i = 0; i < 4; i++) begin
      int waited;
      while (cpm_req[0]) @(posedge clk);
      while (!cpm_req[0]) @(posedge clk);
      waited = 0;
      while (cpm_req[0]) begin
        @(posedge clk);
        waited++;
      end
      while (!cpm_req[0]) begin
        @(posedge clk);
        waited++;
      end
      check(waited > 7 * TickCycles && waited <= 8 * TickCycles + 4, $sformatf(
            "period: samples %0d cycles apart with PERIOD 8", waited));
    end
    check(trim[Noc] == 0, $sformatf("up below LO: NOC trim %0d, expected 0", trim[Noc]));
    check_errors("up below LO");
  endtask

  // MAX_DOWN 3 with codes far above HI
  task automatic test_max_down();
    begin_test("max down");
    for (int m = 0; m < NUM_CPMS; m++) base[m] = 200;
    cfg.rail[Noc].max_down = 5'd3;
    enable(Noc);
    wait_us(200);
    check(trim[Noc] == -3, $sformatf("MAX_DOWN: trim %0d, expected -3", trim[Noc]));
    check_errors("MAX_DOWN");
  endtask

  // One monitor below CRIT and one hung: the step comes from the answer, not the sample end
  task automatic test_crit_hung();
    int crit_before;
    begin_test("crit hung");
    for (int m = 0; m < NUM_CPMS; m++) base[m] = 30;
    gain = 0;
    hang[5] = 1'b1;
    cfg.cpm_timeout_us = 16'd40;
    enable(Compute);
    wait_us(2);
    base[2] = 3;
    base[3] = 5;
    crit_before = crit_seen;
    wait_us(60);
    check(crit_seen > crit_before, "CRIT with a hung monitor: no answer below CRIT was taken");
    check(trim[Compute] >= 2, $sformatf("CRIT with a hung monitor: trim %0d", trim[Compute]));
    release_hang(5);
    base[2] = 30;
    base[3] = 30;
    wait_us(100);
    check_errors("CRIT with a hung monitor");
  endtask

  // Codes stay below LO, and MAX_UP 3 is reached with CEILING
  task automatic test_ceiling();
    begin_test("ceiling");
    for (int m = 0; m < NUM_CPMS; m++) base[m] = 12;
    gain = 0;
    cfg.rail[Compute].max_up = 5'd3;
    cfg.rail[Compute].step_up = 3'd2;
    cfg.rail[Noc].max_up = 5'd4;
    cfg.rail[Noc].step_up = 3'd2;
    enable(Compute);
    while (trim[Compute] != 3) @(posedge clk);
    wait_cycles(12);
    check(got_err[Compute][1] == 1, "CEILING: first step past MAX_UP");
    enable(Noc);
    wait_us(80);
    check(trim[Compute] == 3, $sformatf("CEILING: trim %0d, expected 3", trim[Compute]));
    check(trim[Noc] == 4, $sformatf("CEILING: NOC trim %0d, expected 4", trim[Noc]));
    check(got_err[Compute][1] >= 2, "CEILING: no repeated ceiling event");
    check_errors("CEILING");
  endtask

  // Codes around HI with DOWN_COUNT 3: the run restarts on every sample not above HI
  task automatic test_down_count();
    begin_test("down count");
    for (int m = 0; m < NUM_CPMS; m++) base[m] = 38;
    gain = 1;
    jitter = 6;
    cfg.rail[Compute].down_count = 4'd3;
    cfg.rail[Noc].down_count = 4'd2;
    enable(Compute);
    enable(Noc);
    wait_us(600);
    check(samples[Compute] > 20, "DOWN_COUNT: too few samples");
    check_errors("DOWN_COUNT");
  endtask

  // Every NOC monitor hangs on a trimmed rail: the sample has no answer and clears the negative
  // part. With every NOC monitor masked, no monitor is live and the trim also returns to 0.
  task automatic test_no_answer();
    begin_test("no answer");
    for (int m = 0; m < NUM_CPMS; m++) base[m] = 60;
    cfg.cpm_timeout_us = 16'd3;
    enable(Noc);
    wait_us(150);
    check(trim[Noc] < 0, "no answer: NOC did not trim down first");
    hang[8] = 1'b1;
    hang[9] = 1'b1;
    wait_us(40);
    check(trim[Noc] == 0, $sformatf("no answer: trim %0d after timeouts, expected 0", trim[Noc]));
    release_hang(8);
    release_hang(9);
    wait_us(150);
    check(trim[Noc] < 0, "no answer: NOC did not trim down again");
    m_quiet[Noc] = 1'b1;
    drive(0);
    cfg.cpm_mask[9:8] = 2'b11;
    wait_us(20);
    check(trim[Noc] == 0, $sformatf("no live monitor: trim %0d, expected 0", trim[Noc]));
    check(cpm_req[9:8] == '0, "no live monitor: masked monitor requested");
    m_trim[Noc]  = 0;
    m_since[Noc] = 0;
    m_quiet[Noc] = 1'b0;
    wait_us(10);
    check_errors("no answer");
  endtask

  // A hung COMPUTE monitor times out in every sample; masked, it is left out with no error
  task automatic test_mask_timeout();
    int waited;
    begin_test("mask timeout");
    for (int m = 0; m < NUM_CPMS; m++) base[m] = 40;
    base[1] = 2;  // would be CRIT if it were sampled
    hang[6] = 1'b1;
    cfg.cpm_mask[1] = 1'b1;
    enable(Compute);
    while (!cpm_req[6]) @(posedge clk);
    waited = 0;
    while (cpm_req[6]) begin
      @(posedge clk);
      waited++;
    end
    check(waited > 5 * TickCycles && waited <= 6 * TickCycles + 2, $sformatf(
          "CPM_TIMEOUT: request of a hung monitor fell after %0d cycles", waited));
    wait_us(120);
    check(exp_err[Compute][2] > 2, "CPM_TIMEOUT: the hung monitor did not time out");
    check(exp_err[Compute][0] == 0, "mask: masked monitor was taken");
    check_errors("CPM_TIMEOUT");
    drive(0);
    cfg.cpm_mask[6] = 1'b1;
    wait_us(60);
    check(exp_err[Compute][2] <= 1, "mask: masked monitor timed out");
    check_errors("mask");
  endtask

  // A requested monitor whose domain leaves NORMAL is dropped without an error
  task automatic test_drop();
    int waited;
    begin_test("drop");
    for (int m = 0; m < NUM_CPMS; m++) base[m] = 40;
    gain = 0;
    hang[4] = 1'b1;
    enable(Compute);
    waited = 0;
    while (!cpm_req[4] && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    check(cpm_req[4], "drop: monitor 4 never requested");
    wait_cycles(5);
    set_state(D_CL0 + 4, PD_QUIESCE);
    wait_cycles(3);
    check(!cpm_req[4], "drop: request still high after the domain left NORMAL");
    wait_us(30);
    check(got_err[Compute][2] == 0, "drop: a dropped monitor set CPM_TIMEOUT");
    hang[4] = 1'b0;
    set_state(D_CL0 + 4, PD_NORMAL);
    wait_us(20);
    check_errors("drop");
  endtask

  // Power-up of a domain without a monitor and one with a monitor on a trimmed rail
  task automatic test_power_up();
    begin_test("power up");
    for (int m = 0; m < NUM_CPMS; m++) base[m] = 56;
    pd_state[D_CL0_MEM+2] = PD_OFF;
    pd_state[D_CL0+5] = PD_OFF;
    pd_state[D_L2] = PD_OFF;
    enable(Compute);
    enable(Noc);
    wait_us(200);
    check(trim[Compute] < -2, "power-up: COMPUTE did not trim down first");

    // No monitor: cleared at the power-up start, no down decision until NORMAL
    set_state(D_CL0_MEM + 2, PD_TRICKLE);
    @(posedge clk);
    #0.1;
    check(trim[Compute] >= 0, "power-up: negative part not cleared in the first cycle");
    set_state(D_CL0_MEM + 2, PD_OFF);
    wait_us(60);
    check(trim[Compute] < -2, "power-up: COMPUTE did not trim down after a cancelled power-up");
    fork
      power_up(D_CL0_MEM + 2, 40);
      begin
        wait_cycles(4);
        while (pd_state[D_CL0_MEM+2] != PD_NORMAL) begin
          check(trim[Compute] >= 0, "power-up: negative trim during a power-up");
          @(posedge clk);
        end
      end
    join
    check(stat.rail[Compute].hold == 1'b0, "power-up: hold left after NORMAL");
    wait_us(200);
    check(trim[Compute] < -2, "power-up: COMPUTE did not trim down again");

    // With a monitor: the hold lasts until a sample with its answer has ended, and the domain
    // is sampled as soon as it is NORMAL, well ahead of the long period
    base[5] = 56;
    drive(0);
    cfg.rail[Compute].period_us = 8'd60;
    fork
      begin
        power_up(D_CL0 + 5, 30);
      end
      begin
        int waited;
        while (pd_state[D_CL0+5] != PD_NORMAL) @(posedge clk);
        waited = 0;
        while (!cpm_req[5] && waited < 200) begin
          @(posedge clk);
          waited++;
        end
        check(cpm_req[5], "power-up with monitor: no sample at NORMAL");
      end
      begin
        wait_cycles(4);
        while (!(pd_state[D_CL0+5] == PD_NORMAL && m_seen[D_CL0+5])) begin
          check(trim[Compute] >= 0, "power-up with monitor: negative trim during the hold");
          @(posedge clk);
        end
      end
    join
    check(samples[Compute] > 0, "power-up with monitor: no sample");
    drive(0);
    cfg.rail[Compute].period_us = 8'd2;

    // A cancelled power-up ends its hold when the domain is OFF again
    wait_us(150);
    set_state(D_L2, PD_TRICKLE);
    wait_cycles(30);
    check(stat.rail[Noc].hold, "cancelled power-up: NOC not held");
    set_state(D_L2, PD_OFF);
    wait_cycles(4);
    check(!stat.rail[Noc].hold, "cancelled power-up: NOC still held");
    wait_us(100);
    check_errors("power-up");
  endtask

  // A held loop takes no down decision from a positive trim. The monitor of CL5 hangs, so its
  // power-up hold lasts while the other monitors read far above HI.
  task automatic test_hold_positive();
    begin_test("hold positive");
    for (int m = 0; m < NUM_CPMS; m++) base[m] = 10;
    cfg.rail[Compute].down_count = 4'd15;
    enable(Compute);
    wait_us(40);
    check(trim[Compute] == 2, $sformatf("hold positive: trim %0d, expected 2", trim[Compute]));
    power_down(D_CL0 + 5, 4);
    hang[5] = 1'b1;
    power_up(D_CL0 + 5, 4);
    for (int m = 0; m < NUM_CPMS; m++) base[m] = 90;
    wait_us(60);
    check(stat.rail[Compute].hold, "hold positive: loop not held");
    check(trim[Compute] == 2, $sformatf(
          "hold positive: trim %0d while held, expected 2", trim[Compute]));
    release_hang(5);
    wait_us(100);
    check(trim[Compute] < 2, "hold positive: no down decision after the hold");
    check_errors("hold positive");
  endtask

  // Quick power cycles of a domain without a monitor under DOWN_COUNT 3 and slow steps: the
  // clearing step ends after NORMAL, and its end restarts the run of samples above HI
  task automatic test_run_restart();
    begin_test("run restart");
    for (int m = 0; m < NUM_CPMS; m++) base[m] = 70;
    cfg.rail[Compute].down_count = 4'd3;
    step_delay_min = 80;
    step_delay_max = 120;
    enable(Compute);
    wait_us(60);
    for (int i = 0; i < 8; i++) begin
      power_down(D_CL0_MEM + 1, 2);
      power_up(D_CL0_MEM + 1, 2);
      wait_us(4 + $urandom_range(12));
    end
    check_errors("run restart");
  endtask

  // Freeze by rail busy, system mode and hot shutdown, and by a failover of a slice
  task automatic test_freeze();
    int c_compute;
    begin_test("freeze");
    for (int m = 0; m < NUM_CPMS; m++) base[m] = 60;
    delay_max = 30;
    enable(Compute);
    enable(Noc);
    wait_us(150);
    check(trim[Compute] < 0 && trim[Noc] < 0, "freeze: rails did not trim down first");

    // Rail busy freezes only its own rail
    drive(0);
    rail_busy[Compute] = 1'b1;
    wait_cycles(3);
    for (int i = 0; i < 40 * TickCycles; i++) begin
      if (cpm_req[NUM_CLUSTERS-1:0] != '0) begin
        fail("freeze: COMPUTE monitor requested while the rail is busy");
        break;
      end
      @(posedge clk);
    end
    check(trim[Compute] == 0, "freeze: negative part not cleared by rail busy");
    check(stat.rail[Compute].hold, "freeze: HOLD not set by rail busy");
    drive(0);
    rail_busy[Compute] = 1'b0;
    wait_us(150);

    // System mode busy and hot shutdown freeze both rails
    drive(0);
    mode_busy = 1'b1;
    wait_us(20);
    check(cpm_req == '0 && trim[Compute] >= 0 && trim[Noc] >= 0, "freeze: mode busy");
    drive(0);
    mode_busy = 1'b0;
    wait_us(100);
    drive(0);
    hot_shutdown = 1'b1;
    wait_us(20);
    check(cpm_req == '0 && trim[Noc] == 0, "freeze: hot shutdown");
    drive(0);
    hot_shutdown = 1'b0;
    wait_us(100);

    // A failover of a COMPUTE slice freezes COMPUTE only
    c_compute = 0;
    for (int c = 0; c < NUM_CLOCKS; c++) if (CLK_RAIL[c] == RAIL_COMPUTE) c_compute = c;
    drive(0);
    slice_stat[c_compute].failover = 1'b1;
    wait_us(40);
    check(cpm_req[NUM_CLUSTERS-1:0] == '0, "failover: COMPUTE requested");
    check(trim[Compute] == 0, "failover: COMPUTE trim not cleared");
    drive(0);
    slice_stat[c_compute].failover = 1'b0;
    wait_us(100);
    check_errors("freeze");
  endtask

  // A regulator timeout stops the loop with the applied trim until AVS_CTRL is written
  task automatic test_vreg_timeout();
    trim_t stopped;
    begin_test("vreg timeout");
    for (int m = 0; m < NUM_CPMS; m++) base[m] = 200;
    enable(Noc);
    wait_us(20);
    drive(0);
    step_fail[Noc] = 1'b1;
    wait_us(40);
    check(exp_err[Noc][3] > 0, "VREG timeout: no step timed out");
    check(stat.rail[Noc].hold, "VREG timeout: loop not stopped");
    stopped = trim[Noc];
    check(trim[Noc] == trim_rsp[Noc].applied, "VREG timeout: wanted trim is not the applied trim");
    wait_us(30);
    check(cpm_req[9:8] == '0 && trim[Noc] == stopped, "VREG timeout: loop ran while stopped");

    // Codes below CRIT after the restart must raise the trim
    drive(0);
    step_fail[Noc] = 1'b0;
    base[8] = 0;
    base[9] = 0;
    ctrl_write(Noc);
    for (int i = 0; i < 4 * TickCycles; i++) begin
      if (cpm_req[9:8] != '0) begin
        check(i >= TickCycles, $sformatf("VREG timeout: sample %0d cycles after the restart", i));
        break;
      end
      @(posedge clk);
    end
    for (int i = 0; i < 60 * TickCycles && trim_rsp[Noc].applied <= stopped; i++) @(posedge clk);
    check(trim_rsp[Noc].applied > stopped,
          "VREG timeout: loop did not restart after the control write");

    // An up step that times out leaves the lower, old trim applied and wanted
    drive(0);
    step_fail[Noc] = 1'b1;
    wait_us(20);
    check(exp_err[Noc][3] > 1, "VREG timeout: up step did not time out");
    check(trim[Noc] == trim_rsp[Noc].applied, "VREG timeout: wanted trim after an up step timeout");
    drive(0);
    step_fail[Noc] = 1'b0;
    check_errors("VREG timeout");
  endtask

  // The clearing step of a power-up times out: the wanted trim stays at 0, so the step is
  // retried and the applied trim reaches 0 once the regulator answers
  task automatic test_vreg_timeout_held();
    begin_test("vreg timeout held");
    for (int m = 0; m < NUM_CPMS; m++) base[m] = 60;
    pd_state[D_L2] = PD_OFF;
    enable(Noc);
    wait_us(60);
    check(trim_rsp[Noc].applied < 0, "timeout in hold: NOC did not trim down first");
    drive(0);
    step_fail[Noc] = 1'b1;
    set_state(D_L2, PD_TRICKLE);
    wait_us(10);
    check(exp_err[Noc][3] > 0, "timeout in hold: no step timed out");
    check(trim[Noc] == 0, $sformatf("timeout in hold: wanted trim %0d, expected 0", trim[Noc]));
    drive(0);
    step_fail[Noc] = 1'b0;
    wait_us(5);
    check(trim_rsp[Noc].applied == 0, "timeout in hold: applied trim did not reach 0");
    power_up(D_L2, 10);
    ctrl_write(Noc);
    wait_us(60);
    check(trim[Noc] < 0, "timeout in hold: loop did not restart");
    check_errors("timeout in hold");
  endtask

  // The regulator stops answering while L2 powers up on a negative NOC trim. A clearing step that
  // times out while L2 waits in RESET faults the power-up, the hold ends when L2 is in FAULT, and a
  // retry from FAULT clears the negative part again.
  task automatic test_trim_fault();
    pd_state_e seq[5] = '{PD_TRICKLE, PD_MAIN, PD_WTGOOD, PD_ISO_OFF, PD_RESET};
    int faults;
    int steps;
    int waited;
    begin_test("trim fault");
    for (int m = 0; m < NUM_CPMS; m++) base[m] = 60;
    pd_state[D_L2] = PD_OFF;
    enable(Noc);
    wait_us(60);
    check(trim_rsp[Noc].applied < 0, "trim fault: NOC did not trim down first");
    check(trim_hold[D_L2] && trim_hold[D_MEMCTL] && trim_hold[D_DMA] && !trim_hold[D_CL0]
          && !trim_hold[D_HOST], $sformatf("trim fault: hold vector %h", trim_hold));
    drive(0);
    step_fail[Noc] = 1'b1;
    foreach (seq[i]) begin
      set_state(D_L2, seq[i]);
      wait_cycles(2);
    end

    // A timed-out step leaves the rail below 0 and faults the waiting power-up
    faults = trim_faults[D_L2];
    waited = 0;
    while (trim_faults[D_L2] == faults && waited < 20 * TickCycles) begin
      @(posedge clk);
      waited++;
    end
    check(trim_faults[D_L2] > faults, "trim fault: no fault from a timed-out clearing step");
    check(trim_faults[D_CL0] == 0, "trim fault: COMPUTE domain faulted by a NOC step");
    check(trim[Noc] == 0, $sformatf("trim fault: wanted trim %0d while held, expected 0",
                                    trim[Noc]));

    // The controller parks L2 in FAULT. The step already started for the held wanted trim times
    // out too, and then the rail stops stepping.
    set_state(D_L2, PD_FAULT);
    wait_cycles(4);
    wait_us(10);
    steps = steps_started[Noc];
    wait_us(20);
    check(steps_started[Noc] == steps, "trim fault: trim steps go on after the FAULT");
    check(trim[Noc] == trim_rsp[Noc].applied && trim[Noc] < 0, $sformatf(
          "trim fault: wanted %0d applied %0d after the FAULT", trim[Noc],
          trim_rsp[Noc].applied));

    // A retry from FAULT is a power-up start: negative part cleared at once, a new step
    drive(0);
    step_fail[Noc] = 1'b0;
    set_state(D_L2, PD_TRICKLE);
    @(posedge clk);
    #0.1;
    check(trim[Noc] >= 0, "trim fault: retry from FAULT did not clear the negative part");
    wait_us(5);
    check(steps_started[Noc] > steps, "trim fault: no clearing step on the retry");
    check(trim_rsp[Noc].applied == 0 && !trim_hold[D_L2], "trim fault: rail not back at 0");
    for (int i = 1; i < 5; i++) begin
      set_state(D_L2, seq[i]);
      wait_cycles(2);
    end
    set_state(D_L2, PD_NORMAL);
    ctrl_write(Noc);
    wait_us(60);
    check(trim[Noc] < 0, "trim fault: loop did not restart after the control write");
    check_errors("trim fault");
  endtask

  // EN cleared: the trim returns to 0 and no sample starts
  task automatic test_disable();
    begin_test("disable");
    for (int m = 0; m < NUM_CPMS; m++) base[m] = 60;
    enable(Compute);
    wait_us(100);
    check(trim[Compute] < 0, "EN clear: COMPUTE did not trim down first");
    drive(0);
    cfg.rail[Compute].en = 1'b0;
    wait_cycles(2);
    check(trim[Compute] == 0, "EN clear: trim not 0");
    wait_us(20);
    check(cpm_req == '0, "EN clear: monitor requested");
    check_errors("EN clear");
  endtask

  // Reset in the middle of a sample, then a sample right after
  task automatic test_reset_mid();
    int waited;
    begin_test("reset mid");
    for (int m = 0; m < NUM_CPMS; m++) base[m] = 60;
    delay_max = 40;
    enable(Compute);
    wait_us(60);
    waited = 0;
    while (cpm_req[NUM_CLUSTERS-1:0] == '0 && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(6);
    drive(0);
    rst_n = 1'b0;
    #0.5;
    check(cpm_req == '0 && trim == '0, "reset: outputs not cleared");
    wait_cycles(3);
    drive(0);
    rst_n = 1'b1;
    enable(Compute);
    wait_us(100);
    check(trim[Compute] < 0, "reset: loop did not run after reset");
    check_errors("reset");
  endtask

  // Random answers, delays and causes on both rails
  task automatic test_random();
    int domains[4] = '{D_CL0 + 3, D_CL0_MEM + 6, D_L2, D_MEMCTL};
    begin_test("random");
    for (int m = 0; m < NUM_CPMS; m++) base[m] = 20 + $urandom_range(40);
    gain = 3;
    jitter = 8;
    delay_max = 20;
    cfg.rail[Compute].down_count = 4'd2;
    enable(Compute);
    enable(Noc);
    for (int i = 0; i < 30; i++) begin
      wait_us(10 + $urandom_range(20));
      drive(0);
      case ($urandom_range(
          5
      ))
        0: rail_busy[$urandom_range(1)] = 1'b1;
        1: base[$urandom_range(NUM_CPMS-1)] = 4 + $urandom_range(60);
        2: begin
          int m;
          m = $urandom_range(NUM_CPMS - 1);
          if (!cpm_req[m]) hang[m] = $urandom_range(1);
        end
        3: cfg.rail[$urandom_range(1)].step_up = 3'(1 + $urandom_range(6));
        4: begin
          int d;
          d = domains[$urandom_range(3)];
          if (pd_state[d] == PD_NORMAL) power_down(d, 1 + $urandom_range(8));
          else power_up(d, 1 + $urandom_range(8));
        end
        default: ;
      endcase
      wait_us(2);
      drive(0);
      rail_busy = '0;
    end
    for (int m = 0; m < NUM_CPMS; m++) release_hang(m);
    wait_us(60);
    check_errors("random");
  endtask

  initial begin
    run_on = 1'b1;
    cycle = 0;
    tick_count = 0;
    us_tick = 1'b0;
    rst_n = 1'b0;
    crit_latency_max = 0;
    crit_seen = 0;
    for (int m = 0; m < NUM_CPMS; m++) begin
      model_ack[m] = 1'b0;
      delay_cnt[m] = 0;
      held_code[m] = 0;
    end
    for (int r = 0; r < NUM_AVS_RAILS; r++) begin
      steps_started[r] = 0;
      samples[r] = 0;
      for (int e = 0; e < 4; e++) begin
        exp_err[r][e] = 0;
        got_err[r][e] = 0;
      end
    end

    test_converge_down();
    test_converge_up();
    test_max_down();
    test_crit_hung();
    test_ceiling();
    test_down_count();
    test_no_answer();
    test_mask_timeout();
    test_drop();
    test_power_up();
    test_hold_positive();
    test_run_restart();
    test_freeze();
    test_vreg_timeout();
    test_vreg_timeout_held();
    test_trim_fault();
    test_disable();
    test_reset_mid();
    test_random();

    check(crit_seen > 0, "no CRIT latency was measured");
    $display("CRIT latency: at most %0d cycles from the ack edge to the wanted trim",
             crit_latency_max);
    report("shp_avs_tb");
    $finish;
  end

  initial begin
    #5ms;
    $display("TEST FAILED shp_avs_tb (watchdog)");
    $finish;
  end

endmodule
