// Self-checking testbench of the droop policy unit against a cycle model of its rules.
`timescale 1ns / 1ps

module shp_droop_tb;

  import shp_pkg::*;
  import shp_unit_pkg::*;

  localparam realtime Period = 2.222;  // 450 MHz
  localparam realtime Half = Period / 2.0;
  localparam int Clusters = NUM_CLUSTERS;
  localparam int MaskCycles = 2048;
  localparam int CountEdges = 3;  // sys_clk edges from a droop rise to its count
  localparam int CountMax = 65535;

  // CLOCK AND MICROSECOND TICK
  logic clk = 1'b0;
  always #(Half) clk = ~clk;

  int   tick_cycles = 0;  // cycles per tick, 0 for none
  int   tick_phase = 0;
  logic us_tick = 1'b0;

  initial begin
    forever begin
      @(posedge clk);
      #0.2;
      us_tick = 1'b0;
      if (tick_cycles != 0) begin
        tick_phase++;
        if (tick_phase >= tick_cycles) begin
          tick_phase = 0;
          us_tick = 1'b1;
        end
      end
    end
  end

  // DUT
  logic                                             rst_n;
  droop_cfg_t                                       cfg;
  droop_stat_t                                      stat;
  pd_state_e        [ NUM_DOMAINS-1:0]              pd_state;
  logic             [     VCODE_W-1:0]              rail_code;
  cl_vec_t                                          droop;
  cl_vec_t                                          droop_en;
  logic             [NUM_CLUSTERS-1:0][VCODE_W-1:0] thresh;
  droop_slice_cfg_t                                 slice_cfg;
  cl_vec_t                                          stretch;
  clk_vec_t                                         mon_mask;

  shp_droop u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .us_tick_i     (us_tick),
      .cfg_i         (cfg),
      .stat_o        (stat),
      .pd_state_i    (pd_state),
      .rail_code_i   (rail_code),
      .droop_i       (droop),
      .droop_en_o    (droop_en),
      .droop_thresh_o(thresh),
      .slice_cfg_o   (slice_cfg),
      .stretch_i     (stretch),
      .mon_mask_o    (mon_mask)
  );

  // MODEL
  // The pulse catcher is modelled as the cell is described: the detector sets a flag at once,
  // two flops carry it into sys_clk, and the flag clears once the synchronized copy has been seen
  // for a cycle with the detector low.
  bit               m_held      [Clusters];
  bit               m_meta      [Clusters];
  bit               m_level     [Clusters];
  bit               m_level_prev[Clusters];
  bit               m_clear     [Clusters];
  int               m_count     [Clusters];
  int               m_ticks     [Clusters];
  bit               m_fired     [Clusters];
  bit               m_stuck     [Clusters];
  int               m_left      [Clusters];
  bit               m_mask      [Clusters];
  int               m_thresh    [Clusters];
  bit               m_irq;
  cl_vec_t          m_en;
  droop_slice_cfg_t m_slice;

  // Events the model predicts, counted for the scenario checks
  int               events      [Clusters];
  int               ignored     [Clusters];
  int               stucks      [Clusters];
  int               irqs;
  bit               met_clear;

  for (genvar n = 0; n < Clusters; n++) begin : g_catch_model
    always @(posedge droop[n]) m_held[n] = 1'b1;
  end

  function automatic int sat_sub(int a, int b);
    return (a > b) ? a - b : 0;
  endfunction

  function automatic void model_reset();
    for (int n = 0; n < Clusters; n++) begin
      m_meta[n]       = 1'b0;
      m_level[n]      = 1'b0;
      m_level_prev[n] = 1'b0;
      m_clear[n]      = 1'b1;
      m_count[n]      = 0;
      m_ticks[n]      = 0;
      m_fired[n]      = 1'b0;
      m_stuck[n]      = 1'b0;
      m_left[n]       = 0;
      m_mask[n]       = 1'b0;
      m_thresh[n]     = 0;
    end
    m_irq   = 1'b0;
    m_en    = '0;
    m_slice = '{en: '0, hold: 8'd16, step: 8'd16};
  endfunction

  function automatic void model_edge();
    bit any_counted;
    any_counted = 1'b0;
    for (int n = 0; n < Clusters; n++) begin
      bit normal;
      bit caught;
      bit running;
      normal  = pd_state[D_CL0+n] == PD_NORMAL;
      caught  = m_level[n] && !m_level_prev[n];
      running = m_level[n] && normal;

      // Count and event interrupt
      if (caught && normal) begin
        events[n]++;
        any_counted = 1'b1;
        if (cfg.cnt_clr[n]) met_clear = 1'b1;
      end
      if (caught && !normal) ignored[n]++;
      if (cfg.cnt_clr[n]) begin
        m_count[n] = int'(caught && normal);
      end else if (caught && normal && m_count[n] < CountMax) begin
        m_count[n]++;
      end

      // Stuck: the tick that finds more than LIMIT ticks behind it in the episode
      m_stuck[n] = 1'b0;
      if (!running) begin
        m_ticks[n] = 0;
        m_fired[n] = 1'b0;
      end else if (us_tick) begin
        if (m_ticks[n] >= int'(cfg.limit_us) && !m_fired[n]) begin
          m_stuck[n] = 1'b1;
          m_fired[n] = 1'b1;
          stucks[n]++;
        end
        m_ticks[n]++;
      end

      // Meter mask
      if (caught) m_left[n] = MaskCycles;
      else if (m_left[n] > 0) m_left[n]--;
      m_mask[n]       = m_left[n] > 0 || stretch[n];

      // Catcher, from the values before the edge
      m_level_prev[n] = m_level[n];
      m_level[n]      = m_meta[n];
      m_meta[n]       = m_held[n];
      if (droop[n]) m_held[n] = 1'b1;
      else if (m_clear[n]) m_held[n] = 1'b0;
      m_clear[n]  = m_level_prev[n];

      m_thresh[n] = sat_sub(int'(rail_code), int'(cfg.margin[n]));
    end
    m_irq = cfg.evt_irq_en && any_counted;
    if (m_irq) irqs++;
    m_en    = cfg.en;
    m_slice = '{en: cfg.en, hold: cfg.hold, step: cfg.step};
  endfunction

  always @(negedge rst_n) model_reset();

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int n = 0; n < Clusters; n++) m_held[n] = droop[n];
    end else begin
      model_edge();
    end
  end

  // CYCLE CHECK
  bit checking = 1'b0;

  always @(negedge clk) begin
    if (checking) begin
      for (int n = 0; n < Clusters; n++) begin
        if (failed(stat.level[n] == m_level[n]))
          fail($sformatf("cluster %0d level %0b, model %0b", n, stat.level[n], m_level[n]));
        if (failed(int'(stat.count[n]) == m_count[n]))
          fail($sformatf("cluster %0d count %0d, model %0d", n, stat.count[n], m_count[n]));
        if (failed(stat.stuck_evt[n] == m_stuck[n]))
          fail($sformatf("cluster %0d stuck event %0b, model %0b", n, stat.stuck_evt[n], m_stuck[n]
               ));
        if (failed(int'(thresh[n]) == m_thresh[n]))
          fail($sformatf("cluster %0d threshold %0d, model %0d", n, thresh[n], m_thresh[n]));
        if (failed(mon_mask[C_CL0_CORE+n] == m_mask[n] && mon_mask[C_CL0_MEM+n] == m_mask[n]))
          fail($sformatf(
               "cluster %0d meter mask %0b%0b, model %0b",
               n,
               mon_mask[C_CL0_CORE+n],
               mon_mask[C_CL0_MEM+n],
               m_mask[n]
               ));
      end
      if (failed(mon_mask[NUM_CLOCKS-1:C_NOC] == '0 && mon_mask[C_SYS] == 1'b0))
        fail($sformatf("meter mask outside the COMPUTE clocks: %h", mon_mask));
      if (failed(stat.irq_evt == m_irq))
        fail($sformatf("event interrupt %0b, model %0b", stat.irq_evt, m_irq));
      if (failed(droop_en == m_en))
        fail($sformatf("detector enables %h, model %h", droop_en, m_en));
      if (failed(slice_cfg == m_slice))
        fail($sformatf("slice configuration %h, model %h", slice_cfg, m_slice));
      if (failed(stat.stretching == stretch))
        fail($sformatf("stretching %h, flags %h", stat.stretching, stretch));
    end
  end

  // STIMULUS HELPERS
  // Every input changes 0.2 ns after a rising edge, except the detector outputs, which change at
  // any time at least 0.1 ns away from an edge.
  task automatic cycles(int count);
    repeat (count) @(posedge clk);
    #0.2;
  endtask

  realtime last_edge = 0.0;
  always @(posedge clk) last_edge = $realtime;

  // Waits until the given time after a rising edge
  task automatic to_phase(realtime phase);
    realtime target;
    target = last_edge + phase;
    while (target <= $realtime) target += Period;
    #(target - $realtime);
  endtask

  // A phase at least 0.1 ns from either edge, with room for a pulse of the given width
  function automatic realtime any_phase(realtime room = 0.0);
    return 0.1 + ($urandom_range(0, 1000) / 1000.0) * (Period - 0.2 - room);
  endfunction

  // The time itself, or 0.12 ns later where it lies within 0.06 ns of a rising edge
  function automatic realtime clear_of_edges(realtime t);
    realtime phase;
    phase = t - Half - Period * $floor((t - Half) / Period);
    return (phase < 0.06 || phase > Period - 0.06) ? t + 0.12 : t;
  endfunction

  function automatic void clear_records();
    for (int n = 0; n < Clusters; n++) begin
      events[n]  = 0;
      ignored[n] = 0;
      stucks[n]  = 0;
    end
    irqs      = 0;
    met_clear = 1'b0;
  endfunction

  task automatic set_all_states(pd_state_e state);
    for (int d = 0; d < NUM_DOMAINS; d++) pd_state[d] = state;
  endtask

  task automatic restart();
    checking    = 1'b0;
    tick_cycles = 0;
    droop       = '0;
    stretch     = '0;
    #(Half / 2.0);
    rst_n          = 1'b0;
    cfg            = '0;
    cfg.en         = '1;
    cfg.evt_irq_en = 1'b1;
    cfg.hold       = DROOP_HOLD_RESET;
    cfg.step       = DROOP_STEP_RESET;
    cfg.limit_us   = DROOP_LIMIT_US_RESET;
    for (int n = 0; n < Clusters; n++) cfg.margin[n] = DROOP_MARGIN_RESET;
    rail_code = 8'd120;
    set_all_states(PD_NORMAL);
    checking = 1'b1;
    cycles(4);
    rst_n = 1'b1;
    cycles(2);
    clear_records();
  endtask

  // A pulse between two edges, width ns long
  task automatic pulse(int n, realtime width);
    to_phase(any_phase(width + 0.05));
    droop[n] = 1'b1;
    #(width);
    droop[n] = 1'b0;
  endtask

  // A droop of whole cycles that rises and falls inside a cycle
  task automatic droop_cycles(int n, int high_cycles);
    to_phase(any_phase());
    droop[n] = 1'b1;
    repeat (high_cycles) @(posedge clk);
    to_phase(any_phase());
    droop[n] = 1'b0;
  endtask

  task automatic clear_count(cl_vec_t which);
    cfg.cnt_clr = which;
    cycles(1);
    cfg.cnt_clr = '0;
  endtask

  // SCENARIOS
  task automatic test_reset_values();
    restart();
    rst_n = 1'b0;
    cfg.hold = 8'd3;
    cfg.step = 8'd99;
    #0.1;
    check(stat.count == '0 && stat.level == '0 && stat.stuck_evt == '0 && !stat.irq_evt,
          "reset: status cleared");
    check(droop_en == '0 && thresh == '0 && mon_mask == '0, "reset: detector port and masks low");
    check(
        slice_cfg.en == '0 && slice_cfg.hold == DROOP_HOLD_RESET
          && slice_cfg.step == DROOP_STEP_RESET,
        "reset: slice configuration at its reset values");
    cycles(3);
    rst_n = 1'b1;
    cycles(1);
    #(Half);
    check(droop_en == '1 && slice_cfg.hold == 8'd3 && slice_cfg.step == 8'd99,
          "reset: configuration taken on the first edge after the release");
    check(thresh[0] == 8'd112, $sformatf("reset: threshold %0d after the release", thresh[0]));
  endtask

  task automatic test_latency();
    int edges;
    int high;
    restart();
    cycles(4);
    #0.5;
    droop[2] = 1'b1;
    edges = 0;
    do begin
      @(posedge clk);
      edges++;
      #0.1;
    end while (stat.count[2] == '0 && edges < 10);
    $display("FIGURE droop_count_edges %0d %0d", edges, CountEdges);
    check(edges == CountEdges, $sformatf("latency: count after %0d edges", edges));
    check(stat.irq_evt, "latency: event interrupt with the count");
    check(mon_mask[C_CL0_CORE+2] && mon_mask[C_CL0_MEM+2], "latency: mask with the count");
    check(stat.level[2], "latency: level high with the count");
    repeat (6) @(posedge clk);
    #0.3;
    droop[2] = 1'b0;

    // The caught-edge mask lasts MaskCycles cycles from the count edge
    high = 7;
    while (mon_mask[C_CL0_CORE+2] && high < 4 * MaskCycles) begin
      @(posedge clk);
      #0.1;
      if (mon_mask[C_CL0_CORE+2]) high++;
    end
    $display("FIGURE droop_mask_cycles %0d %0d", high, MaskCycles);
    check(high == MaskCycles, $sformatf("latency: caught-edge mask lasts %0d cycles", high));
    check(irqs == 1 && events[2] == 1, "latency: one event and one interrupt");
  endtask

  task automatic test_counts();
    restart();

    // Short, one-cycle and long droops on every cluster, spaced as the catcher needs
    for (int k = 0; k < 12; k++) begin
      for (int n = 0; n < Clusters; n++) begin
        fork
          automatic int c = n;
          automatic int kind = (k + n) % 3;
          begin
            if (kind == 0) pulse(c, 0.05 + 0.1 * c);
            else if (kind == 1) droop_cycles(c, 1);
            else droop_cycles(c, 5 + c);
          end
        join_none
      end
      wait fork;
      cycles(8);
    end
    cycles(8);
    for (int n = 0; n < Clusters; n++) begin
      check(int'(stat.count[n]) == 12, $sformatf(
            "counts: cluster %0d counted %0d of 12", n, stat.count[n]));
    end
    // Clusters that count in one cycle share one interrupt pulse
    check(irqs >= 12 && irqs <= 12 * Clusters, $sformatf(
          "counts: %0d event interrupts for 12 rounds", irqs));

    // Two droops just far enough apart are two events
    clear_count('1);
    cycles(2);
    #0.3;
    droop[6] = 1'b1;
    #(Period * 3.0);
    droop[6] = 1'b0;
    #(Period * 2.0 + 0.1);
    droop[6] = 1'b1;
    #0.3;
    droop[6] = 1'b0;
    cycles(10);
    #0.3;
    droop[6] = 1'b1;
    #0.1;
    droop[6] = 1'b0;
    #(Period * 5.0 + 0.1);
    droop[6] = 1'b1;
    #0.1;
    droop[6] = 1'b0;
    cycles(10);
    check(stat.count[6] == 16'd4, $sformatf("counts: spaced droops give %0d of 4", stat.count[6]));

    // Rises just past the separation rule are two events
    for (int k = 0; k < 48; k++) begin
      realtime rise;
      realtime fall;
      realtime width;
      int start_count;
      start_count = int'(stat.count[6]);
      cycles(10);
      to_phase(any_phase());
      rise     = $realtime;
      droop[6] = 1'b1;
      case (k % 4)
        0: width = 0.1;
        1: width = 1.5 * Period;
        2: width = 3.3 * Period;
        default: width = 9.7 * Period;
      endcase
      fall = clear_of_edges(rise + width);
      #(fall - $realtime);
      droop[6] = 1'b0;
      rise = (rise + 5.0 * Period > fall + 2.0 * Period) ? rise + 5.0 * Period : fall + 2.0 * Period;
      rise = clear_of_edges(rise + 0.05 + ($urandom_range(0, 100) / 100.0) * 0.3);
      #(rise - $realtime);
      droop[6] = 1'b1;
      #(clear_of_edges($realtime + 0.3) - $realtime);
      droop[6] = 1'b0;
      cycles(12);
      check(int'(stat.count[6]) == start_count + 2, $sformatf(
            "counts: droop of %0.2f ns and a rise just past the rule give %0d events",
            width,
            int'(stat.count[6]) - start_count
            ));
    end

    // Without EVT_IE a counted droop raises no interrupt
    cfg.evt_irq_en = 1'b0;
    irqs = 0;
    pulse(0, 0.4);
    cycles(8);
    check(irqs == 0 && stat.count[0] == 16'd1, "counts: no interrupt without EVT_IE");
    cfg.evt_irq_en = 1'b1;
  endtask

  task automatic test_clear();
    logic [DROOP_CNT_W-1:0] seen[6];
    restart();
    for (int k = 0; k < 7; k++) begin
      pulse(3, 0.5);
      cycles(7);
    end
    check(stat.count[3] == 16'd7, "clear: seven droops counted");
    clear_count(cl_vec_t'(1) << 3);
    #(Half);
    check(stat.count[3] == '0, "clear: a clear alone leaves 0");

    // The clear one cycle before, with and one after the counting edge
    for (int offset = -1; offset <= 1; offset++) begin
      for (int k = 0; k < 5; k++) begin
        pulse(3, 0.5);
        cycles(7);
      end
      cycles(1);
      #0.5;
      droop[3] = 1'b1;
      #0.3;
      droop[3] = 1'b0;
      for (int e = 1; e <= 5; e++) begin
        @(posedge clk);
        #0.2;
        cfg.cnt_clr[3] = (e == CountEdges - 1 + offset);
        #(Half);
        seen[e] = stat.count[3];
      end
      cfg.cnt_clr = '0;
      if (offset == 0) begin
        check(seen[2] == 16'd5 && seen[3] == 16'd1 && seen[4] == 16'd1, $sformatf(
              "clear: with the event leaves 1 (%0d %0d %0d)", seen[2], seen[3], seen[4]));
      end else if (offset < 0) begin
        check(seen[2] == 16'd0 && seen[3] == 16'd1, "clear: before the event, then the event");
      end else begin
        check(seen[3] == 16'd6 && seen[4] == 16'd0, "clear: after the event leaves 0");
      end
      cycles(4);
      clear_count('1);
    end
    check(met_clear, "clear: the model saw a clear meet an event");
  endtask

  task automatic test_saturation();
    restart();
    for (int k = 0; k < CountMax + 2; k++) begin
      droop[4] = 1'b1;
      #0.4;
      droop[4] = 1'b0;
      cycles(6);
      if (k == CountMax - 1) check(stat.count[4] == 16'hFFFF, "saturation: 65535 reached");
    end
    cycles(4);
    check(stat.count[4] == 16'hFFFF, $sformatf("saturation: count %h after 65537", stat.count[4]));
    check(irqs == CountMax + 2, $sformatf("saturation: %0d interrupts for 65537", irqs));
    check(stat.count[3] == '0 && stat.count[5] == '0, "saturation: other counts unchanged");
  endtask

  task automatic test_states();
    int masked;
    restart();
    for (int s = 0; s < 15; s++) begin
      pd_state_e state;
      state = pd_state_e'(s);
      if (state == PD_NORMAL) continue;
      pd_state[D_CL0+1] = state;
      irqs = 0;
      pulse(1, 0.6);
      masked = 0;
      repeat (10) begin
        cycles(1);
        if (mon_mask[C_CL0_CORE+1]) masked++;
      end
      check(stat.count[1] == '0 && irqs == 0, $sformatf("states: droop in %s ignored", state.name()
            ));
      check(masked > 0, $sformatf("states: droop in %s masks the meters", state.name()));
      cycles(MaskCycles);
    end
    check(ignored[1] == 14, $sformatf("states: %0d ignored droops of 14", ignored[1]));

    // The domain state of another cluster or domain does not matter
    set_all_states(PD_OFF);
    pd_state[D_CL0+1] = PD_NORMAL;
    pulse(1, 0.6);
    cycles(8);
    check(stat.count[1] == 16'd1, "states: NORMAL counts while every other domain is off");
  endtask

  task automatic test_stuck();
    int rise_cycle;
    int cycle;
    int fire_cycle;
    restart();
    tick_cycles  = 20;
    cfg.limit_us = 16'd3;
    cycles(1);

    // Held high: one event between LIMIT and LIMIT + 1 ticks after the level rose
    fire_cycle = -1;
    rise_cycle = 0;
    cycle = 0;
    #0.5;
    droop[5] = 1'b1;
    repeat (200) begin
      @(posedge clk);
      #0.1;
      cycle++;
      if (stat.stuck_evt[5]) begin
        check(fire_cycle < 0, "stuck: raised once per episode");
        fire_cycle = cycle;
      end
    end
    check(fire_cycle > 3 * 20 && fire_cycle <= 4 * 20 + CountEdges + 1, $sformatf(
          "stuck: raised %0d cycles after the rise, ticks every 20", fire_cycle));
    check(stat.level[5], "stuck: level still high, stretching goes on");
    check(stucks[5] == 1, "stuck: model predicts one event");

    // Rearmed by a fall
    droop[5] = 1'b0;
    cycles(6);
    droop_cycles(5, 150);
    cycles(6);
    check(stucks[5] == 2, "stuck: a new episode raises STUCK again");

    // Restarted by leaving NORMAL, never raised outside it
    #0.5;
    droop[5] = 1'b1;
    cycles(50);
    pd_state[D_CL0+5] = PD_QUIESCE;
    cycles(200);
    check(stucks[5] == 2, "stuck: not raised outside NORMAL");
    pd_state[D_CL0+5] = PD_NORMAL;
    cycles(59);
    check(stucks[5] == 2, "stuck: restarted by the return to NORMAL");
    cycles(30);
    check(stucks[5] == 3, "stuck: raised after the limit counted from the return to NORMAL");
    droop[5] = 1'b0;
    cycles(6);

    // LIMIT 0 fires on the first tick of an episode
    cfg.limit_us = 16'd0;
    droop_cycles(5, 30);
    cycles(6);
    check(stucks[5] == 4, "stuck: LIMIT 0 fires on the first tick");
  endtask

  task automatic test_stuck_longest();
    int ticks;
    restart();
    tick_cycles  = 2;
    cfg.limit_us = 16'hFFFF;
    cycles(1);
    #0.5;
    droop[7] = 1'b1;
    ticks = 0;
    while (stucks[7] == 0 && ticks < 70000) begin
      @(posedge clk);
      #0.1;
      if (us_tick) ticks++;
    end
    check(stucks[7] == 1 && ticks >= 65536 && ticks <= 65537, $sformatf(
          "stuck: LIMIT 0xFFFF fires after %0d ticks", ticks));
    cycles(200);
    check(stucks[7] == 1, "stuck: the saturated timer fires once");
    droop[7] = 1'b0;
    cycles(6);
  endtask

  task automatic test_threshold();
    int expected[Clusters];
    restart();
    for (int k = 0; k < 400; k++) begin
      int pick;
      pick = $urandom_range(0, 9);
      if (pick == 0) rail_code = 8'd0;
      else if (pick == 1) rail_code = 8'd255;
      else rail_code = 8'($urandom_range(0, 255));
      for (int n = 0; n < Clusters; n++) begin
        pick = $urandom_range(0, 5);
        if (pick == 0) cfg.margin[n] = rail_code;
        else if (pick == 1) cfg.margin[n] = 8'($urandom_range(0, 255));
        else cfg.margin[n] = 8'($urandom_range(0, 32));
        expected[n] = (int'(rail_code) > int'(cfg.margin[n])) ? int'(rail_code) - int'(cfg.margin[n]) : 0;
      end
      cycles(1);
      for (int n = 0; n < Clusters; n++) begin
        check(int'(thresh[n]) == expected[n], $sformatf(
              "threshold: cluster %0d reads %0d, rail %0d margin %0d",
              n,
              thresh[n],
              rail_code,
              cfg.margin[n]
              ));
      end
    end
  endtask

  task automatic test_mask();
    int high;
    restart();

    // A second droop restarts the mask
    pulse(0, 0.5);
    cycles(1000);
    pulse(0, 0.5);
    high = 0;
    cycles(1);
    while (mon_mask[C_CL0_CORE] && high < 3 * MaskCycles) begin
      cycles(1);
      high++;
    end
    check(high >= MaskCycles && high <= MaskCycles + 3, $sformatf(
          "mask: restarted mask lasts %0d more cycles", high));

    // The flag alone holds the mask, one cycle behind
    stretch[5] = 1'b1;
    cycles(1);
    check(mon_mask[C_CL0_CORE+5] && mon_mask[C_CL0_MEM+5], "mask: raised by the flag");
    cycles(3000);
    check(mon_mask[C_CL0_CORE+5], "mask: held by the flag");
    stretch[5] = 1'b0;
    cycles(1);
    check(!mon_mask[C_CL0_CORE+5] && !mon_mask[C_CL0_MEM+5], "mask: ends with the flag");

    // A droop under a long flag, then the flag falls before the droop mask ends
    stretch[6] = 1'b1;
    cycles(100);
    pulse(6, 1.0);
    cycles(10);
    stretch[6] = 1'b0;
    cycles(100);
    check(mon_mask[C_CL0_CORE+6], "mask: the caught edge outlasts a short flag");
    cycles(MaskCycles);
    check(!mon_mask[C_CL0_CORE+6], "mask: ends after the caught-edge time");
    check(mon_mask[NUM_CLOCKS-1:C_NOC] == '0, "mask: no other clock masked");
  endtask

  task automatic test_reset_mid();
    restart();
    tick_cycles  = 7;
    cfg.limit_us = 16'd2;
    fork
      droop_cycles(0, 400);
      pulse(1, 0.3);
      droop_cycles(2, 3);
    join
    stretch = 8'h0F;
    cycles(3);
    #(Half - 0.4);
    rst_n = 1'b0;
    #0.1;
    check(
        stat.count == '0 && stat.level == '0 && mon_mask == '0 && !stat.irq_evt
          && stat.stuck_evt == '0 && thresh == '0 && droop_en == '0,
        "reset: outputs cleared at once in mid-traffic");
    droop[3] = 1'b1;  // high across the release
    cycles(3);
    #0.3;
    rst_n = 1'b1;
    cycles(1);
    check(stat.count == '0, "reset: first cycle after the release");
    cycles(6);
    check(stat.count[3] == 16'd1, "reset: a detector high across the release is counted once");
    droop[3] = 1'b0;
    stretch  = '0;
    cycles(10);
  endtask

  // Random traffic on every input, checked by the model every cycle
  task automatic random_cluster(int n, int rounds);
    for (int k = 0; k < rounds; k++) begin
      int kind;
      cycles($urandom_range(0, 60));
      kind = $urandom_range(0, 9);
      if (kind < 3) pulse(n, 0.05 + ($urandom_range(0, 100) / 100.0) * 1.8);
      else if (kind < 8) droop_cycles(n, $urandom_range(1, 30));
      else droop_cycles(n, $urandom_range(100, 1500));
    end
  endtask

  task automatic random_controls(int cycles_total);
    pd_state_e others[$];
    for (int s = 0; s < 15; s++) if (s != int'(PD_NORMAL)) others.push_back(pd_state_e'(s));
    for (int c = 0; c < cycles_total; c++) begin
      cycles(1);
      cfg.cnt_clr = '0;
      for (int n = 0; n < Clusters; n++) begin
        if ($urandom_range(0, 199) == 0) begin
          pd_state[D_CL0+n] = ($urandom_range(0, 3) != 0) ? PD_NORMAL :
              others[$urandom_range(0, others.size()-1)];
        end
        if ($urandom_range(0, 249) == 0) cfg.cnt_clr[n] = 1'b1;
        if ($urandom_range(0, 149) == 0) stretch[n] = !stretch[n];
        if ($urandom_range(0, 499) == 0) cfg.margin[n] = 8'($urandom_range(0, 40));
      end
      if ($urandom_range(0, 99) == 0) rail_code = 8'($urandom_range(0, 255));
      if ($urandom_range(0, 999) == 0) cfg.limit_us = 16'($urandom_range(0, 12));
      if ($urandom_range(0, 999) == 0) cfg.evt_irq_en = !cfg.evt_irq_en;
      if ($urandom_range(0, 999) == 0) begin
        cfg.en   = cl_vec_t'($urandom());
        cfg.hold = 8'($urandom());
        cfg.step = 8'($urandom_range(8, 255));
      end
    end
    cfg.cnt_clr = '0;
  endtask

  task automatic test_random();
    restart();
    tick_cycles  = 16;
    cfg.limit_us = 16'd4;
    for (int n = 0; n < Clusters; n++) begin
      fork
        automatic int c = n;
        random_cluster(c, 1000000);
      join_none
    end
    random_controls(60000);
    disable fork;
    droop = '0;
    cycles(20);
    $display("random: %0d %0d %0d %0d events, %0d ignored, %0d stuck, %0d interrupts", events[0],
             events[1], events[2], events[3], ignored[0] + ignored[1],
             stucks[0] + stucks[1] + stucks[2], irqs);
    check(events[0] > 20 && ignored[0] + ignored[1] + ignored[2] > 0 && irqs > 20,
          "random: the run counted and ignored droops");
  endtask

  initial begin
    run_on      = 1'b1;
    shown_limit = 30;
    rst_n       = 1'b1;
    droop       = '0;
    stretch     = '0;
    cfg         = '0;
    rail_code   = '0;
    set_all_states(PD_OFF);
    test_reset_values();
    test_latency();
    test_counts();
    test_clear();
    test_states();
    test_stuck();
    test_threshold();
    test_mask();
    test_reset_mid();
    test_random();
    test_stuck_longest();
    test_saturation();
    report("shp_droop_tb");
    if (!passed()) $fatal(1);
    $finish;
  end

  initial begin
    #20ms;
    $display("TEST FAILED shp_droop_tb (watchdog)");
    $fatal(1);
  end

endmodule
