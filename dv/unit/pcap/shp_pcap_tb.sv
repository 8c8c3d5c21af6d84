// Self-checking testbench of the power capping unit against a cycle model of its rules.
`timescale 1ns / 1ps

module shp_pcap_tb;

  import shp_pkg::*;
  import shp_unit_pkg::*;

  localparam realtime Period = 2.222;  // 450 MHz
  localparam realtime Half = Period / 2.0;
  localparam int Clusters = NUM_CLUSTERS;
  localparam int Deepest = 7;
  localparam int Stages = 6;  // estimate pipeline, select to release test
  localparam int Lanes = 2;  // estimate pipelines, each for a group of clusters
  localparam int LaneClusters = Clusters / Lanes;
  localparam int LatencyAlone = 8;  // sys_clk cycles, ack edge to a deeper level, one answer
  // Every cluster answering at once: 16 cycles less 4.5 undivided periods (100 MHz reference)
  localparam int LatencyMet = 11;

  // CLOCK AND MICROSECOND TICK
  logic clk = 1'b0;
  always #(Half) clk = ~clk;

  int     tick_cycles = 10;  // a short microsecond keeps the run small
  int     tick_phase = 0;
  logic   us_tick = 1'b0;
  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial begin
    forever begin
      @(posedge clk);
      #0.2;
      us_tick = 1'b0;
      if (tick_cycles != 0) begin
        tick_phase++;
        if (tick_phase >= tick_cycles) begin
          tick_phase = 0;
          us_tick    = 1'b1;
        end
      end
    end
  end

  // DUT
  logic                                             rst_n;
  pcap_cfg_t                                        cfg;
  pcap_stat_t                                       stat;
  pd_state_e      [ NUM_DOMAINS-1:0]                pd_state;
  dom_vec_t                                         clk_running;
  cl_vec_t                                          rst_released;
  logic           [       OPP_W-1:0]                compute_opp;
  logic                                             compute_busy;
  logic                                             throttle;
  cl_vec_t                                          stretch;
  cl_vec_t                                          act_req;
  cl_vec_t                                          act_ack;
  logic           [NUM_CLUSTERS-1:0][ACT_CNT_W-1:0] act_cnt;
  cap_level_vec_t                                   cap_level;

  shp_pcap u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .us_tick_i     (us_tick),
      .cfg_i         (cfg),
      .stat_o        (stat),
      .pd_state_i    (pd_state),
      .clk_running_i (clk_running),
      .rst_released_i(rst_released),
      .compute_opp_i (compute_opp),
      .compute_busy_i(compute_busy),
      .throttle_i    (throttle),
      .stretch_i     (stretch),
      .act_req_o     (act_req),
      .act_ack_i     (act_ack),
      .act_cnt_i     (act_cnt),
      .cap_level_o   (cap_level)
  );

  // CLUSTER MODELS
  // Each cluster answers a request it sees high after up_delay cycles and drops its ack
  // down_delay cycles after it sees the request low. Its ack moves on the falling sys_clk edge,
  // half a cycle from the sampling edge. A cluster whose clocks stop or whose reset is held
  // freezes, an isolated one (clamp) reads 0, and a mute one never answers.
  int      up_delay   [Clusters];
  int      down_delay [Clusters];
  int      count_value[Clusters];
  bit      mute       [Clusters];
  cl_vec_t clamp;
  cl_vec_t ack_int;
  int      answers    [Clusters];
  int      wait_left  [Clusters];
  realtime ack_time   [Clusters];  // time of the last ack rise

  function automatic bit cluster_runs(int n);
    return clk_running[D_CL0+n] && rst_released[n];
  endfunction

  for (genvar g = 0; g < Clusters; g++) begin : g_cluster
    initial begin
      ack_int[g]   = 1'b0;
      wait_left[g] = -1;
      act_cnt[g]   = '0;
      forever begin
        @(negedge clk);
        if (clamp[g]) begin
          ack_int[g]   = 1'b0;
          wait_left[g] = -1;
        end else if (cluster_runs(g)) begin
          if (!ack_int[g]) begin
            if (!act_req[g] || mute[g]) begin
              wait_left[g] = -1;
              act_cnt[g]   = ACT_CNT_W'($urandom());  // only held while ack is high
            end else if (wait_left[g] < 0) begin
              wait_left[g] = up_delay[g];
            end
            if (wait_left[g] == 0) begin
              act_cnt[g]   = ACT_CNT_W'(count_value[g]);
              ack_int[g]   = 1'b1;
              ack_time[g]  = $realtime;
              wait_left[g] = -1;
              answers[g]++;
            end else if (wait_left[g] > 0) begin
              wait_left[g]--;
            end
          end else begin
            if (act_req[g]) begin
              wait_left[g] = -1;
            end else if (wait_left[g] < 0) begin
              wait_left[g] = down_delay[g];
            end
            if (wait_left[g] == 0) begin
              ack_int[g]   = 1'b0;
              wait_left[g] = -1;
            end else if (wait_left[g] > 0) begin
              wait_left[g]--;
            end
          end
        end
      end
    end
  end

  assign act_ack = ack_int & ~clamp;

  // MODEL
  // Written from the rules of the unit: a sample per PERIOD, requests and the synchronized ack,
  // the judged window, the estimate and the decisions, and one answer a cycle into each of two
  // pipelines (clusters 0 to 3 and 4 to 7) of select, multiply, multiply, compare (deeper step),
  // scale, add, test (release step).
  int m_us_count;
  int m_period_q;
  int m_energy_q;
  bit m_tick;
  int m_ticks;
  bit m_meta[Clusters];
  bit m_sync[Clusters];
  bit m_req[Clusters];
  int m_timer[Clusters];
  bit m_overdue[Clusters];
  bit m_window[Clusters];
  bit m_clean[Clusters];
  bit m_quiet[Clusters];
  bit m_judge[Clusters];
  bit m_calm[Clusters];
  bit m_wait[Clusters];
  bit m_answer_judge[Clusters];  // judgement, window flag and energy kept with the answer
  bit m_answer_calm[Clusters];
  int m_answer_energy[Clusters];
  longint m_cnt[Clusters];
  int m_energy[Clusters];
  bit m_down_q[Clusters];
  int m_level[Clusters];
  int m_run[Clusters];
  bit m_moved[Clusters];  // level changed after the last sample tick
  longint m_est[Clusters];
  bit m_ceiling[Clusters];
  bit m_timeout[Clusters];
  bit m_overrun[Clusters];

  // Pipeline stages 1 to Stages of each lane, one answer each
  bit f_valid[Lanes][1:Stages];
  int f_cl[Lanes][1:Stages];
  bit f_judged[Lanes][1:Stages];
  bit f_calm[Lanes][1:Stages];
  int f_level[Lanes][1:Stages];
  longint f_est[Lanes][1:Stages];
  longint f_budget[Lanes][1:Stages];
  int f_hyst[Lanes][1:Stages];

  // Events the model predicts, counted for the scenario checks
  int requests[Clusters];
  int judged_count[Clusters];
  int unjudged[Clusters];
  int deepers[Clusters];
  int releases[Clusters];
  int en_steps[Clusters];
  int ceilings[Clusters];
  int timeouts[Clusters];
  int overruns[Clusters];
  int calm_lost[Clusters];  // judged passing windows that could not count

  function automatic bit over_budget(longint est, longint budget);
    return est > budget;
  endfunction

  // Rate factor c of the release from a level, c(1) = 8 and (9 - k)^2 above
  function automatic longint release_factor(int level);
    if (level == 1) return 8;
    return longint'((9 - level) * (9 - level));
  endfunction

  // The release test as the rule states it, in wide arithmetic
  function automatic bit release_test(longint est, longint budget, int hyst, int level);
    longint bound;
    longint lhs;
    longint rhs;
    bound = budget - (budget >> hyst);
    lhs   = est * release_factor(level);
    rhs   = bound * (release_factor(level) - 1);
    return lhs < rhs;
  endfunction

  function automatic void model_reset();
    m_us_count = 0;
    m_period_q = int'(PCAP_PERIOD_RESET);
    m_energy_q = 0;
    for (int n = 0; n < Clusters; n++) begin
      m_meta[n]          = 1'b0;
      m_sync[n]          = 1'b0;
      m_req[n]           = 1'b0;
      m_timer[n]         = 0;
      m_overdue[n]       = 1'b0;
      m_window[n]        = 1'b0;
      m_clean[n]         = 1'b0;
      m_quiet[n]         = 1'b0;
      m_judge[n]         = 1'b0;
      m_calm[n]          = 1'b0;
      m_wait[n]          = 1'b0;
      m_answer_judge[n]  = 1'b0;
      m_answer_calm[n]   = 1'b0;
      m_answer_energy[n] = 0;
      m_cnt[n]           = 0;
      m_energy[n]        = 0;
      m_down_q[n]        = 1'b0;
      m_level[n]         = 0;
      m_run[n]           = 0;
      m_moved[n]         = 1'b0;
      m_est[n]           = 0;
      m_ceiling[n]       = 1'b0;
      m_timeout[n]       = 1'b0;
      m_overrun[n]       = 1'b0;
    end
    for (int l = 0; l < Lanes; l++) for (int s = 1; s <= Stages; s++) f_valid[l][s] = 1'b0;
  endfunction

  function automatic void model_edge();
    bit tick;
    bit period_change;
    int next_count;
    bit live          [Clusters];
    bit normal        [Clusters];
    bit down          [Clusters];
    bit dropping      [Clusters];
    bit deeper        [Clusters];
    bit release_hit   [Clusters];
    bit release_ok    [Clusters];
    bit kill          [Clusters];
    bit level_change  [Clusters];
    int level_d       [Clusters];
    int run_d         [Clusters];
    int grant         [   Lanes];

    // Sample period
    tick       = 1'b0;
    next_count = m_us_count;
    if (us_tick) begin
      if (m_us_count + 1 >= int'(cfg.period_us)) begin
        tick       = 1'b1;
        next_count = 0;
      end else begin
        next_count = m_us_count + 1;
      end
    end
    period_change = int'(cfg.period_us) != m_period_q;
    m_tick        = tick;
    if (tick) m_ticks++;

    for (int n = 0; n < Clusters; n++) begin
      normal[n]      = pd_state[D_CL0+n] == PD_NORMAL;
      live[n]        = normal[n] && clk_running[D_CL0+n] && rst_released[n];
      dropping[n]    = pd_state[D_CL0+n] == PD_POWEROFF || pd_state[D_CL0+n] == PD_FAULT;
      down[n]        = m_down_q[n] || dropping[n];
      deeper[n]      = 1'b0;
      release_hit[n] = 1'b0;
      release_ok[n]  = 1'b0;
    end

    // Decisions of the answers at the compare and release stages
    for (int l = 0; l < Lanes; l++) begin
      if (f_valid[l][3] && f_judged[l][3] && over_budget(f_est[l][3], f_budget[l][3]))
        deeper[f_cl[l][3]] = 1'b1;
      if (f_valid[l][Stages] && f_judged[l][Stages] && m_level[f_cl[l][Stages]] != 0) begin
        bit pass;
        pass = release_test(f_est[l][Stages], f_budget[l][Stages], f_hyst[l][Stages],
                            f_level[l][Stages]);
        release_hit[f_cl[l][Stages]] = 1'b1;
        release_ok[f_cl[l][Stages]] = f_calm[l][Stages] && pass;
        if (!f_calm[l][Stages] && pass) calm_lost[f_cl[l][Stages]]++;
      end
    end

    // Levels and runs
    for (int n = 0; n < Clusters; n++) begin
      level_d[n]   = m_level[n];
      run_d[n]     = m_run[n];
      m_ceiling[n] = 1'b0;
      if (down[n]) begin
        level_d[n] = 0;
        run_d[n]   = 0;
      end else if (!cfg.en[n]) begin
        run_d[n] = 0;
        if (tick && m_level[n] > 0 && !m_moved[n]) begin
          level_d[n] = m_level[n] - 1;
          en_steps[n]++;
        end
      end else if (deeper[n]) begin
        run_d[n] = 0;
        deepers[n]++;
        if (m_level[n] == Deepest) begin
          m_ceiling[n] = 1'b1;
          ceilings[n]++;
        end else begin
          level_d[n] = m_level[n] + 1;
        end
      end else if (release_hit[n]) begin
        if (release_ok[n]) begin
          if (m_run[n] + 1 >= int'(cfg.release_count)) begin
            level_d[n] = m_level[n] - 1;
            run_d[n]   = 0;
            releases[n]++;
          end else begin
            run_d[n] = m_run[n] + 1;
          end
        end else begin
          run_d[n] = 0;
        end
      end
      level_change[n] = level_d[n] != m_level[n];
      kill[n] = (m_req[n] && !live[n]) || level_change[n] || !cfg.en[n] || down[n];
    end

    // Pipeline advance, from the last stage back
    for (int l = 0; l < Lanes; l++) begin
      if (f_valid[l][2]) m_est[f_cl[l][2]] = f_est[l][2];
      for (int s = Stages; s > 1; s--) begin
        f_valid[l][s]  = f_valid[l][s-1];
        f_cl[l][s]     = f_cl[l][s-1];
        f_judged[l][s] = f_judged[l][s-1] && !kill[f_cl[l][s-1]];
        if (s - 1 == 3)
          f_judged[l][s] = f_judged[l][s] && !over_budget(f_est[l][s-1], f_budget[l][s-1]);
        f_calm[l][s]   = f_calm[l][s-1];
        f_level[l][s]  = f_level[l][s-1];
        f_est[l][s]    = f_est[l][s-1];
        f_budget[l][s] = f_budget[l][s-1];
        f_hyst[l][s]   = f_hyst[l][s-1];
      end
    end

    // Lowest waiting cluster of each lane enters its pipeline
    for (int l = 0; l < Lanes; l++) begin
      int g;
      g             = -1;
      f_valid[l][1] = 1'b0;
      for (int n = (l + 1) * LaneClusters - 1; n >= l * LaneClusters; n--) if (m_wait[n]) g = n;
      grant[l] = g;
      if (g >= 0) begin
        f_valid[l][1]  = 1'b1;
        f_cl[l][1]     = g;
        f_judged[l][1] = m_answer_judge[g] && !kill[g];
        f_calm[l][1]   = m_answer_calm[g];
        f_level[l][1]  = m_level[g];
        f_est[l][1]    = m_cnt[g] * longint'(m_answer_energy[g]);
        f_budget[l][1] = longint'(cfg.budget[g]);
        f_hyst[l][1]   = int'(cfg.hyst);
      end
    end

    // Cluster ports
    for (int n = 0; n < Clusters; n++) begin
      bit answered;
      bit capture;
      bit sample;
      bit open;
      bit start;
      bit counting;
      bit expire;
      bit clean_now;
      bit quiet_now;
      answered = m_req[n] && m_sync[n];
      capture = answered && !m_wait[n];
      sample = tick && cfg.en[n] && live[n];
      open = m_req[n] || m_sync[n];
      start = sample && !open;
      counting = us_tick && clk_running[D_CL0+n] && rst_released[n];
      expire    = m_req[n] && !answered && !m_overdue[n] && counting && (m_timer[n] + 1 >= int'(cfg.timeout_us));
      clean_now = live[n] && cfg.en[n] && !compute_busy && !level_change[n] && !period_change;
      quiet_now = !throttle && !stretch[n];

      m_overrun[n] = sample && open;
      if (m_overrun[n]) overruns[n]++;
      m_timeout[n] = expire;
      if (expire) begin
        timeouts[n]++;
        m_overdue[n] = 1'b1;
      end
      if (counting && m_req[n] && m_timer[n] < 255) m_timer[n]++;

      // Answer, taken with the judgement of its own request
      if (capture) begin
        m_wait[n]          = 1'b1;
        m_cnt[n]           = longint'(act_cnt[n]);
        m_answer_judge[n]  = m_judge[n] && !kill[n];
        m_answer_calm[n]   = m_calm[n];
        m_answer_energy[n] = m_energy[n];
        if (m_answer_judge[n]) judged_count[n]++;
        else unjudged[n]++;
      end else if (grant[n/LaneClusters] == n) begin
        m_wait[n] = 1'b0;
      end
      if (kill[n]) m_answer_judge[n] = 1'b0;

      // Window and judgement of the request
      if (start) begin
        m_judge[n] = m_window[n] && m_clean[n] && clean_now;
        m_calm[n] = m_quiet[n] && quiet_now;
        m_window[n] = 1'b1;
        m_clean[n] = clean_now;
        m_quiet[n] = quiet_now;
        m_energy[n] = m_energy_q;
        m_timer[n] = 0;
        m_overdue[n] = 1'b0;
        requests[n]++;
      end else begin
        if (tick) m_window[n] = 1'b0;
        m_clean[n] = m_clean[n] && clean_now;
        m_quiet[n] = m_quiet[n] && quiet_now;
      end
      if (kill[n]) m_judge[n] = 1'b0;

      if (start) m_req[n] = 1'b1;
      else if (capture) m_req[n] = 1'b0;

      m_sync[n]   = m_meta[n];
      m_meta[n]   = act_ack[n];
      m_down_q[n] = (m_down_q[n] || dropping[n]) && !normal[n];
      m_moved[n]  = !tick && (m_moved[n] || level_change[n]);
      m_level[n]  = level_d[n];
      m_run[n]    = run_d[n];
    end

    m_us_count = next_count;
    m_period_q = int'(cfg.period_us);
    m_energy_q = int'(cfg.energy[compute_opp]);
  endfunction

  always @(negedge rst_n) model_reset();

  always @(posedge clk) begin
    if (rst_n) model_edge();
  end

  // CYCLE CHECK
  bit checking = 1'b0;

  always @(negedge clk) begin
    if (checking && rst_n) begin
      for (int n = 0; n < Clusters; n++) begin
        if (failed(act_req[n] == m_req[n]))
          fail($sformatf("cluster %0d request %0b, model %0b", n, act_req[n], m_req[n]));
        if (failed(int'(cap_level[n]) == m_level[n]))
          fail($sformatf("cluster %0d level %0d, model %0d", n, cap_level[n], m_level[n]));
        if (failed(stat.cl[n].level == cap_level[n]))
          fail($sformatf("cluster %0d LEVEL %0d, output %0d", n, stat.cl[n].level, cap_level[n]));
        if (failed(int'(stat.cl[n].run) == m_run[n]))
          fail($sformatf("cluster %0d RUN %0d, model %0d", n, stat.cl[n].run, m_run[n]));
        if (failed(stat.cl[n].busy == (m_req[n] || m_sync[n])))
          fail($sformatf(
               "cluster %0d BUSY %0b, model %0b", n, stat.cl[n].busy, m_req[n] || m_sync[n]));
        if (failed(longint'(stat.estimate[n]) == m_est[n]))
          fail($sformatf("cluster %0d EST %0d, model %0d", n, stat.estimate[n], m_est[n]));
        if (failed(stat.err_evt[n].ceiling == m_ceiling[n]))
          fail($sformatf(
               "cluster %0d CEILING event %0b, model %0b", n, stat.err_evt[n].ceiling, m_ceiling[n]
               ));
        if (failed(stat.err_evt[n].timeout == m_timeout[n]))
          fail($sformatf(
               "cluster %0d TIMEOUT event %0b, model %0b", n, stat.err_evt[n].timeout, m_timeout[n]
               ));
        if (failed(stat.err_evt[n].overrun == m_overrun[n]))
          fail($sformatf(
               "cluster %0d OVERRUN event %0b, model %0b", n, stat.err_evt[n].overrun, m_overrun[n]
               ));
      end
    end
  end

  // LATENCY FROM THE ACK EDGE
  // Every deeper step is timed from the rise of the ack that carried its answer.
  realtime latency_worst = 0.0;
  int      level_before        [Clusters];

  for (genvar g = 0; g < Clusters; g++) begin : g_latency
    initial level_before[g] = 0;

    always @(posedge clk) begin
      #0.05;
      if (checking && rst_n && int'(cap_level[g]) == level_before[g] + 1) begin
        realtime taken;
        taken = ($realtime - ack_time[g]) / Period;
        if (taken > latency_worst) latency_worst = taken;
      end
      level_before[g] = int'(cap_level[g]);
    end
  end

  // STIMULUS HELPERS
  task automatic cycles(int count);
    repeat (count) @(posedge clk);
    #0.2;
  endtask

  // Waits for the given number of model ticks, then a quarter period for the answers
  task automatic periods(int count);
    int target;
    target = m_ticks + count;
    while (m_ticks < target) cycles(1);
    cycles(tick_cycles * int'(cfg.period_us) / 4 + 20);
  endtask

  task automatic set_cluster_state(int n, pd_state_e state);
    pd_state[D_CL0+n] = state;
  endtask

  function automatic void clear_records();
    for (int n = 0; n < Clusters; n++) begin
      requests[n]     = 0;
      judged_count[n] = 0;
      unjudged[n]     = 0;
      deepers[n]      = 0;
      releases[n]     = 0;
      en_steps[n]     = 0;
      ceilings[n]     = 0;
      timeouts[n]     = 0;
      overruns[n]     = 0;
      calm_lost[n]    = 0;
      answers[n]      = 0;
    end
  endfunction

  task automatic restart();
    checking = 1'b0;
    #(Half / 2.0);
    rst_n             = 1'b0;
    cfg               = '0;
    cfg.period_us     = 8'd4;
    cfg.release_count = 4'd2;
    cfg.hyst          = 4'd4;
    cfg.timeout_us    = 8'd8;
    for (int e = 0; e < NUM_OPPS; e++) cfg.energy[e] = PCAP_ENERGY_W'(16 + e);
    for (int n = 0; n < Clusters; n++) cfg.budget[n] = '1;
    for (int d = 0; d < NUM_DOMAINS; d++) pd_state[d] = PD_NORMAL;
    clk_running  = '1;
    rst_released = '1;
    compute_opp  = 3'd3;
    compute_busy = 1'b0;
    throttle     = 1'b0;
    stretch      = '0;
    clamp        = '0;
    tick_cycles  = 10;
    for (int n = 0; n < Clusters; n++) begin
      up_delay[n]    = 2;
      down_delay[n]  = 1;
      count_value[n] = 100;
      mute[n]        = 1'b0;
    end
    cycles(4);
    checking = 1'b1;
    rst_n    = 1'b1;
    cycles(2);
    clear_records();
  endtask

  // Energy entry 1 at the running OPP makes the estimate the count itself
  task automatic unit_energy();
    cfg.energy[compute_opp] = 8'd1;
  endtask

  // Drives cluster n to the given level with an over-budget count, then sets the budget
  task automatic capture_level(int n, int level, longint budget);
    cfg.budget[n]  = 32'd1000;
    count_value[n] = 2000;
    cfg.en[n]      = 1'b1;
    while (int'(cap_level[n]) < level) cycles(1);
    cfg.budget[n] = budget;
  endtask

  // SCENARIOS
  task automatic test_reset_values();
    restart();
    rst_n  = 1'b0;
    cfg.en = '1;
    #0.1;
    check(act_req == '0 && cap_level == '0, "reset: requests and levels low");
    check(stat == '0, "reset: status cleared");
    cycles(3);
    rst_n = 1'b1;
    cycles(1);
    check(act_req == '0 && cap_level == '0, "reset: first cycle after the release");
  endtask

  task automatic test_step();
    int levels[6];
    restart();
    unit_energy();
    cfg.budget[0]  = 32'd1000;
    count_value[0] = 1001;
    cycles(13);
    cfg.en[0] = 1'b1;
    for (int k = 0; k < 6; k++) begin
      periods(1);
      levels[k] = int'(cap_level[0]);
    end
    // The first answer after EN opens a window, and every new level makes one window unjudged
    check(
        levels[0] == 0 && levels[1] == 1 && levels[2] == 1 && levels[3] == 2
          && levels[4] == 2 && levels[5] == 3,
        $sformatf(
        "step: levels %0d %0d %0d %0d %0d %0d after periods 1 to 6",
        levels[0],
        levels[1],
        levels[2],
        levels[3],
        levels[4],
        levels[5]
        ));
    check(unjudged[0] == 3 && judged_count[0] == 3, $sformatf(
          "step: %0d judged and %0d unjudged answers", judged_count[0], unjudged[0]));
    check(stat.estimate[0] == 32'd1001, "step: EST holds the last estimate");

    // At the budget exactly nothing moves, and the run stays 0 below the release bound
    count_value[0] = 1000;
    periods(4);
    check(cap_level[0] == 3'd3 && stat.cl[0].run == '0, "step: an estimate at the budget holds");
    check(cap_level[7:1] == '0 && act_req[7:1] == '0, "step: other clusters untouched");
    $display("FIGURE pcap_latency_alone %0.2f %0d", latency_worst, LatencyAlone);
    check(latency_worst > 0.0 && latency_worst <= real'(LatencyAlone), $sformatf(
          "step: ack edge to level %0.2f cycles", latency_worst));
  endtask

  task automatic test_ceiling();
    restart();
    cfg.budget[4]  = 32'd1000;
    count_value[4] = 100;  // 100 x 19
    cfg.en[4]      = 1'b1;
    periods(2 * Deepest);
    check(cap_level[4] == 3'd7, $sformatf("ceiling: level %0d", cap_level[4]));
    check(ceilings[4] == 0, "ceiling: none on the way to 7");
    periods(5);
    check(cap_level[4] == 3'd7 && ceilings[4] >= 2, $sformatf(
          "ceiling: %0d CEILING events at level 7", ceilings[4]));
  endtask

  task automatic test_release();
    restart();
    unit_energy();
    cfg.release_count = 4'd3;

    // Bound 2160 at HYST 4 and level 3: 2100 x 36 equals 2160 x 35, which is no release
    capture_level(1, 3, 32'd2304);
    count_value[1] = 2100;
    periods(8);
    check(cap_level[1] == 3'd3 && releases[1] == 0, "release: equal sides keep the level");
    count_value[1] = 2099;
    periods(2);
    check(cap_level[1] == 3'd3 && stat.cl[1].run == 4'd2, $sformatf(
          "release: run %0d counting below the bound", stat.cl[1].run));
    periods(1);
    check(cap_level[1] == 3'd2, $sformatf(
          "release: level %0d after RELEASE_COUNT windows", cap_level[1]));

    // One window over the bound restarts the run
    count_value[1] = 2150;  // 2150 x 49 = 105350 > 2160 x 48
    periods(3);
    check(cap_level[1] == 3'd2 && stat.cl[1].run == '0, "release: run restarted over the bound");
    count_value[1] = 1000;
    periods(4 * 5 + 2);
    check(cap_level[1] == 3'd0, $sformatf("release: down to %0d", cap_level[1]));

    // HYST 1 halves the bound, and level 1 scales by 8/7
    cfg.hyst = 4'd1;
    capture_level(1, 1, 32'd4000);
    count_value[1] = 1750;  // 1750 x 8 equals 2000 x 7, and would pass at 64/63
    periods(10);
    check(cap_level[1] == 3'd1, "release: HYST 1 holds at level 1 on equal sides");
    count_value[1] = 1749;  // 13992 < 14000
    periods(5);
    check(cap_level[1] == 3'd0, "release: HYST 1 releases below the band");
  endtask

  task automatic test_calm();
    restart();
    unit_energy();
    cfg.release_count = 4'd2;
    capture_level(2, 2, 32'd100000);
    count_value[2] = 100;

    // A throttle pulse in every window: judged windows that cannot count
    for (int k = 0; k < 6; k++) begin
      cycles(5);
      throttle = 1'b1;
      cycles(1);
      throttle = 1'b0;
      periods(1);
    end
    check(cap_level[2] == 3'd2 && calm_lost[2] >= 3, $sformatf(
          "calm: throttle kept level %0d, %0d windows lost", cap_level[2], calm_lost[2]));

    // Stretching in every window does the same
    for (int k = 0; k < 6; k++) begin
      cycles(2);
      stretch[2] = 1'b1;
      cycles(3);
      stretch[2] = 1'b0;
      periods(1);
    end
    check(cap_level[2] == 3'd2, "calm: stretching kept the level");

    // Over budget with the throttle running still steps deeper
    cfg.budget[2] = 32'd50;
    throttle = 1'b1;
    periods(2);
    check(cap_level[2] == 3'd3, $sformatf("calm: deeper under throttle, level %0d", cap_level[2]));
    throttle = 1'b0;
    cfg.budget[2] = 32'd100000;
    periods(4);
    check(cap_level[2] == 3'd2, $sformatf("calm: quiet windows release, level %0d", cap_level[2]));
  endtask

  task automatic test_overrun();
    restart();
    cfg.budget[3] = 32'd10;
    cfg.en[3]     = 1'b1;
    up_delay[3]   = 50;  // past the 40-cycle period
    periods(12);
    check(overruns[3] >= 4, $sformatf("overrun: %0d skipped ticks", overruns[3]));
    check(cap_level[3] == '0 && judged_count[3] == 0 && answers[3] >= 4, $sformatf(
          "overrun: %0d answers over budget, none judged", answers[3]));

    // Back within the period: judged again
    up_delay[3] = 3;
    periods(4);
    check(cap_level[3] != '0, "overrun: judged after the answers come in time");

    // A tick that finds the ack still high is skipped too
    cfg.en[3]     = 1'b0;
    cfg.budget[3] = '1;
    periods(8);
    down_delay[3] = 45;
    cfg.en[3]     = 1'b1;
    overruns[3]   = 0;
    periods(6);
    check(overruns[3] >= 2, "overrun: ack still high at the tick");
  endtask

  task automatic test_timeout();
    int fired_at;
    restart();
    cfg.timeout_us = 8'd3;
    cfg.period_us  = 8'd20;
    cfg.en[5]      = 1'b1;
    mute[5]        = 1'b1;
    while (!act_req[5]) cycles(1);
    fired_at = 0;
    while (timeouts[5] == 0 && fired_at < 100) begin
      cycles(1);
      fired_at++;
    end
    check(fired_at > 2 * tick_cycles && fired_at <= 3 * tick_cycles + 2, $sformatf(
          "timeout: raised %0d cycles after the request", fired_at));
    cycles(200);
    check(timeouts[5] == 1 && act_req[5], "timeout: raised once, the request stays up");
    check(overruns[5] >= 1, "timeout: later ticks are skipped");

    // An answer after the timeout closes the handshake
    mute[5] = 1'b0;
    answers[5] = 0;
    periods(3);
    check(answers[5] >= 2, "timeout: late answer taken and sampling goes on");

    // Counted only while the clocks run and the reset is released
    mute[5] = 1'b1;
    timeouts[5] = 0;
    while (!act_req[5]) cycles(1);
    cycles(1);
    clk_running[D_CL0+5] = 1'b0;
    cycles(10 * tick_cycles);
    check(timeouts[5] == 0, "timeout: not counted with the clocks stopped");
    clk_running[D_CL0+5] = 1'b1;
    rst_released[5] = 1'b0;
    cycles(10 * tick_cycles);
    check(timeouts[5] == 0, "timeout: not counted with the reset held");
    rst_released[5] = 1'b1;
    cycles(4 * tick_cycles);
    check(timeouts[5] == 1, "timeout: counted once the clocks run again");
    mute[5] = 1'b0;
    cycles(100);
  endtask

  task automatic test_unjudged();
    int start;
    restart();
    unit_energy();
    cfg.budget[6] = 32'd100;
    count_value[6] = 200;

    // First answer after EN
    cfg.en[6] = 1'b1;
    periods(1);
    check(cap_level[6] == '0 && unjudged[6] == 1, "unjudged: first answer after EN");
    periods(1);
    check(cap_level[6] == 3'd1, "unjudged: second answer steps");

    // A COMPUTE transition in the window
    periods(1);
    start = judged_count[6];
    cycles(5);
    compute_busy = 1'b1;
    cycles(2);
    compute_busy = 1'b0;
    periods(1);
    check(cap_level[6] == 3'd1 && judged_count[6] == start, "unjudged: COMPUTE transition");
    periods(1);
    check(cap_level[6] == 3'd2, "unjudged: clean window after the transition steps");

    // Clocks stopped and restarted
    periods(1);
    clk_running[D_CL0+6] = 1'b0;
    periods(2);
    clk_running[D_CL0+6] = 1'b1;
    periods(1);
    check(cap_level[6] == 3'd2, "unjudged: first answer after a clock restart");
    periods(1);
    check(cap_level[6] == 3'd3, "unjudged: second answer after a clock restart steps");

    // Reset of the cluster and a mode change inside a window
    periods(1);
    cycles(7);
    rst_released[6] = 1'b0;
    cycles(3);
    rst_released[6] = 1'b1;
    periods(1);
    check(cap_level[6] == 3'd3, "unjudged: window with a cluster reset");
    periods(1);
    check(cap_level[6] == 3'd4, "unjudged: clean window after the reset steps");
    periods(1);
    cycles(9);
    set_cluster_state(6, PD_QUIESCE);
    cycles(4);
    set_cluster_state(6, PD_NORMAL);
    periods(1);
    check(cap_level[6] == 3'd4, "unjudged: window with a QUIESCE");

    // A PERIOD write
    periods(1);
    check(cap_level[6] == 3'd5, "unjudged: clean window after QUIESCE steps");
    periods(1);
    cfg.period_us = 8'd5;
    periods(1);
    check(cap_level[6] == 3'd5, "unjudged: window with a PERIOD write");
    periods(1);
    check(cap_level[6] == 3'd6, "unjudged: clean window after the PERIOD write steps");
  endtask

  task automatic test_enable_clear();
    int seen[8];
    restart();
    capture_level(0, 5, 32'd1000);

    // Cleared after the next sample tick, so that level 5 has lasted past a tick
    do cycles(1); while (!m_tick);
    cfg.en[0] = 1'b0;
    for (int k = 0; k < 7; k++) begin
      periods(1);
      seen[k] = int'(cap_level[0]);
    end
    check(
        seen[0] == 4 && seen[1] == 3 && seen[2] == 2 && seen[3] == 1 && seen[4] == 0
          && seen[6] == 0,
        $sformatf(
        "enable: levels %0d %0d %0d %0d %0d after EN clear",
        seen[0],
        seen[1],
        seen[2],
        seen[3],
        seen[4]
        ));
    check(en_steps[0] == 5, "enable: one step a period");
    requests[0] = 0;
    periods(3);
    check(requests[0] == 0 && !act_req[0], "enable: no sample with EN clear");
  endtask

  // EN cleared in the cycle after a deeper step, with a sample tick in that cycle: the new level
  // stays until the next tick, and the step-down starts there.
  task automatic test_enable_after_step();
    int n;
    n = 1;
    restart();
    unit_energy();
    tick_cycles    = 30;
    cfg.period_us  = 8'd1;
    cfg.budget[n]  = 32'd1000;
    count_value[n] = 2000;
    cfg.en[n]      = 1'b1;
    do begin
      @(posedge clk);
      #0.05;
    end while (cap_level[n] != 3'd2);
    tick_phase = tick_cycles - 1;
    cfg.en[n]  = 1'b0;
    cycles(1);
    check(m_tick, "enable after step: sample tick in the cycle after the step");
    cycles(1);
    check(cap_level[n] == 3'd2 && en_steps[n] == 0, $sformatf(
          "enable after step: level %0d after the first tick", cap_level[n]));
    cycles(tick_cycles);
    check(cap_level[n] == 3'd1 && en_steps[n] == 1, $sformatf(
          "enable after step: level %0d after the second tick", cap_level[n]));
    cycles(tick_cycles);
    check(cap_level[n] == 3'd0 && en_steps[n] == 2, $sformatf(
          "enable after step: level %0d after the third tick", cap_level[n]));
  endtask

  task automatic test_modes();
    restart();
    // 2000 x 19 is under a budget of 40000 and fails the release test at level 3
    for (int n = 0; n < 4; n++) capture_level(n, 3, 32'd40000);
    cycles(20);

    // QUIESCE and CLK_STOP keep the level, POWEROFF and FAULT drop it
    set_cluster_state(0, PD_QUIESCE);
    set_cluster_state(1, PD_QUIESCE);
    cycles(10);
    set_cluster_state(1, PD_CLK_STOP);
    clk_running[D_CL0+1] = 1'b0;
    periods(3);
    check(cap_level[0] == 3'd3 && cap_level[1] == 3'd3,
          "modes: QUIESCE and CLK_STOP keep the level");
    set_cluster_state(0, PD_NORMAL);
    set_cluster_state(1, PD_NORMAL);
    clk_running[D_CL0+1] = 1'b1;
    periods(2);
    check(cap_level[0] == 3'd3 && cap_level[1] == 3'd3, "modes: back in NORMAL, still capped");

    set_cluster_state(2, PD_ISO_EN);
    clamp[2] = 1'b1;
    clk_running[D_CL0+2] = 1'b0;
    cycles(10);
    set_cluster_state(2, PD_POWEROFF);
    cycles(1);
    #(Half);
    check(cap_level[2] == '0 && stat.cl[2].run == '0, "modes: POWEROFF drops the level at once");
    set_cluster_state(3, PD_FAULT);
    cycles(1);
    #(Half);
    check(cap_level[3] == '0, "modes: FAULT drops the level at once");
    cfg.budget[2] = 32'd1000;
    cfg.budget[3] = 32'd1000;
    set_cluster_state(2, PD_OFF);
    cycles(30);
    set_cluster_state(2, PD_WTGOOD);
    cycles(30);
    clamp[2] = 1'b0;
    set_cluster_state(2, PD_NORMAL);
    clk_running[D_CL0+2] = 1'b1;
    set_cluster_state(3, PD_NORMAL);
    periods(1);
    check(cap_level[2] == '0 && cap_level[3] == '0,
          "modes: first answer after power-up takes no step");
    periods(2);
    check(cap_level[2] == 3'd1 && cap_level[3] == 3'd1, "modes: capping resumes after NORMAL");
  endtask

  task automatic test_met();
    restart();
    for (int n = 0; n < Clusters; n++) begin
      cfg.budget[n] = 32'd10;
      up_delay[n]   = 4;
      cfg.en[n]     = 1'b1;
    end
    latency_worst = 0.0;
    periods(4);
    for (int n = 0; n < Clusters; n++) begin
      check(cap_level[n] == 3'd2, $sformatf("met: cluster %0d level %0d", n, cap_level[n]));
    end
    $display("FIGURE pcap_latency_met %0.2f %0d", latency_worst, LatencyMet);
    check(latency_worst > real'(LatencyAlone) && latency_worst <= real'(LatencyMet), $sformatf(
          "met: eight answers at once, worst %0.2f cycles", latency_worst));
  endtask

  // Answers that come just before the next tick, all at once: a new request can rise while the
  // last answer of the same cluster still waits for the estimate pipeline.
  int overlap_cycles = 0;

  always @(negedge clk) begin
    for (int n = 0; n < Clusters; n++) if (checking && act_req[n] && m_wait[n]) overlap_cycles++;
  end

  task automatic test_late_answers();
    restart();
    overlap_cycles = 0;
    for (int delay = 28; delay <= 38; delay++) begin
      cfg.en = '0;
      periods(2);
      for (int n = 0; n < Clusters; n++) begin
        cfg.budget[n] = 32'd10;
        up_delay[n]   = delay;
        down_delay[n] = 0;
      end
      cfg.en = '1;
      periods(4);
    end
    check(overlap_cycles > 0, "late: a request rose over a waiting answer");
    check(deepers[7] > 0, "late: late answers of the last cluster were judged");
  endtask

  task automatic test_reset_mid();
    restart();
    for (int n = 0; n < Clusters; n++) begin
      cfg.budget[n] = 32'd10;
      cfg.en[n]     = 1'b1;
      up_delay[n]   = n;
    end
    periods(5);
    while (act_req == '0) cycles(1);
    cycles(2);
    #(Half - 0.4);
    rst_n = 1'b0;
    #0.1;
    check(act_req == '0 && cap_level == '0 && stat == '0, "reset: cleared at once in mid-traffic");
    cycles(3);
    #0.3;
    rst_n = 1'b1;
    cycles(1);
    check(act_req == '0 && cap_level == '0, "reset: first cycle after the release");
    periods(6);
    check(cap_level[0] != '0, "reset: sampling resumes");
  endtask

  // Random traffic on every input, checked by the model every cycle
  task automatic test_random(int rounds);
    pd_state_e others[$];
    others = '{PD_QUIESCE, PD_CLK_STOP, PD_ISO_EN, PD_POWEROFF, PD_OFF, PD_FAULT, PD_RESET};
    restart();
    cfg.release_count = 4'd2;
    cfg.hyst          = 4'd3;
    cfg.timeout_us    = 8'd6;
    cfg.period_us     = 8'd4;
    latency_worst     = 0.0;
    for (int n = 0; n < Clusters; n++) begin
      cfg.budget[n]  = 32'd1500 + 32'(n * 50);
      cfg.en[n]      = 1'b1;
      up_delay[n]    = $urandom_range(0, 8);
      down_delay[n]  = $urandom_range(0, 6);
      count_value[n] = $urandom_range(40, 120);
    end
    // Disturbances are short pulses, so that most windows are judged and releases happen
    for (int c = 0; c < rounds; c++) begin
      cycles(1);
      for (int n = 0; n < Clusters; n++) begin
        if ($urandom_range(0, 299) == 0) count_value[n] = $urandom_range(20, 140);
        if ($urandom_range(0, 1999) == 0)
          up_delay[n] = ($urandom_range(0, 9) == 0) ? $urandom_range(20, 70) : $urandom_range(0, 8);
        if ($urandom_range(0, 1999) == 0)
          down_delay[n] = ($urandom_range(
              0, 9
          ) == 0) ? $urandom_range(
              20, 60
          ) : $urandom_range(
              0, 6
          );
        if ($urandom_range(0, 9999) == 0) mute[n] = 1'b1;
        else if (mute[n] && $urandom_range(0, 299) == 0) mute[n] = 1'b0;
        if ($urandom_range(0, 9999) == 0) cfg.en[n] = 1'b0;
        else if (!cfg.en[n] && $urandom_range(0, 499) == 0) cfg.en[n] = 1'b1;
        if ($urandom_range(0, 4999) == 0) clk_running[D_CL0+n] = 1'b0;
        else if (!clk_running[D_CL0+n] && $urandom_range(0, 99) == 0) clk_running[D_CL0+n] = 1'b1;
        if ($urandom_range(0, 9999) == 0) rst_released[n] = 1'b0;
        else if (!rst_released[n] && $urandom_range(0, 49) == 0) rst_released[n] = 1'b1;
        if ($urandom_range(0, 1999) == 0) stretch[n] = 1'b1;
        else if (stretch[n] && $urandom_range(0, 9) == 0) stretch[n] = 1'b0;
        if ($urandom_range(0, 9999) == 0) cfg.budget[n] = 32'd1000 + 32'($urandom_range(0, 1500));
        if (pd_state[D_CL0+n] != PD_NORMAL) begin
          if ($urandom_range(0, 199) == 0) begin
            pd_state[D_CL0+n] = PD_NORMAL;
            clamp[n] = 1'b0;
          end
        end else if ($urandom_range(0, 9999) == 0) begin
          pd_state[D_CL0+n] = others[$urandom_range(0, others.size()-1)];
          clamp[n] = pd_state[D_CL0+n] inside {PD_ISO_EN, PD_POWEROFF, PD_OFF, PD_FAULT};
        end
      end
      if ($urandom_range(0, 2999) == 0) throttle = 1'b1;
      else if (throttle && $urandom_range(0, 19) == 0) throttle = 1'b0;
      if ($urandom_range(0, 4999) == 0) compute_busy = 1'b1;
      else if (compute_busy && $urandom_range(0, 49) == 0) compute_busy = 1'b0;
      if ($urandom_range(0, 4999) == 0) compute_opp = OPP_W'($urandom_range(0, 7));
      if ($urandom_range(0, 19999) == 0) cfg.period_us = 8'($urandom_range(3, 8));
      if ($urandom_range(0, 4999) == 0) cfg.hyst = 4'($urandom_range(1, 6));
      if ($urandom_range(0, 4999) == 0) cfg.release_count = 4'($urandom_range(1, 4));
      if ($urandom_range(0, 9999) == 0) cfg.timeout_us = 8'($urandom_range(1, 8));
      if ($urandom_range(0, 2999) == 0)
        cfg.energy[$urandom_range(0, 7)] = 8'($urandom_range(8, 30));
    end
    $display("FIGURE pcap_latency_random %0.2f %0d", latency_worst, LatencyMet);
    check(latency_worst <= real'(LatencyMet), $sformatf(
          "random: ack edge to a deeper level at most %0.2f cycles", latency_worst));
    begin
      int all_deeper;
      int all_release;
      int all_judged;
      int all_unjudged;
      int all_overrun;
      int all_timeout;
      int all_ceiling;
      all_deeper   = 0;
      all_release  = 0;
      all_judged   = 0;
      all_unjudged = 0;
      all_overrun  = 0;
      all_timeout  = 0;
      all_ceiling  = 0;
      for (int n = 0; n < Clusters; n++) begin
        all_deeper += deepers[n];
        all_release += releases[n];
        all_judged += judged_count[n];
        all_unjudged += unjudged[n];
        all_overrun += overruns[n];
        all_timeout += timeouts[n];
        all_ceiling += ceilings[n];
      end
      $display(
          "random: %0d judged, %0d unjudged, %0d deeper, %0d released, %0d ceiling, %0d overrun, %0d timeout",
          all_judged, all_unjudged, all_deeper, all_release, all_ceiling, all_overrun, all_timeout);
      check(
          all_deeper > 20 && all_release > 20 && all_unjudged > 20 && all_overrun > 0
            && all_timeout > 0,
          "random: the run stepped, released, skipped and timed out");
    end
  endtask

  initial begin
    run_on      = 1'b1;
    shown_limit = 30;
    rst_n       = 1'b1;
    cfg         = '0;
    clamp       = '0;
    for (int n = 0; n < Clusters; n++) begin
      mute[n]        = 1'b1;
      up_delay[n]    = 1;
      down_delay[n]  = 1;
      count_value[n] = 0;
      answers[n]     = 0;
    end
    test_reset_values();
    test_step();
    test_ceiling();
    test_release();
    test_calm();
    test_overrun();
    test_timeout();
    test_unjudged();
    test_enable_clear();
    test_enable_after_step();
    test_modes();
    test_met();
    test_late_answers();
    test_reset_mid();
    test_random(200000);
    report("shp_pcap_tb");
    if (!passed()) $fatal(1);
    $finish;
  end

  initial begin
    #20ms;
    $display("TEST FAILED shp_pcap_tb (watchdog)");
    $fatal(1);
  end

endmodule
