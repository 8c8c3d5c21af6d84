// Self-checking testbench of the thermal unit against a cycle model of its specification.
`timescale 1ns / 1ps

module shp_therm_tb;

  import shp_pkg::*;
  import shp_unit_pkg::*;

  localparam int NumS = NUM_SENSORS;
  localparam int NumR = NUM_RAILS;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  logic us_tick;

  initial begin
    clk = 1'b0;
    forever #1.111 clk = ~clk;
  end

  // DUT
  therm_cfg_t                         cfg;
  therm_stat_t                        stat;
  logic        [NumS-1:0][TEMP_W-1:0] code;
  logic        [NumS-1:0]             valid;
  logic        [NumR-1:0][ OPP_W-1:0] cap;
  logic                               throttle;
  logic                               cool;
  logic                               hot_shutdown;
  logic                               therm_rst;

  shp_therm u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .us_tick_i     (us_tick),
      .cfg_i         (cfg),
      .stat_o        (stat),
      .tsens_code_i  (code),
      .tsens_valid_i (valid),
      .cap_o         (cap),
      .throttle_o    (throttle),
      .cool_o        (cool),
      .hot_shutdown_o(hot_shutdown),
      .therm_rst_o   (therm_rst)
  );

  // REFERENCE MODEL
  // Inputs sampled at edge t reach the filter at t+1 and the trip state at t+2.
  bit [NumS-1:0] hist_valid   [   3];
  int            hist_code    [   3] [NumS];
  int            m_y          [NumS];
  int            m_y_prev     [NumS];
  bit            m_seeded     [NumS];
  bit            m_warn       [NumS];
  bit            m_crit       [NumS];
  bit            m_range_fault[NumS];
  int            m_stale_cnt  [NumS];
  bit            m_fault      [NumS];
  bit            m_warn_evt;
  bit            m_crit_evt;
  bit            m_fault_evt;
  bit            m_throttle;
  bit            m_cool;
  bit            m_raw_cool   [NumS];  // last accepted sample below the crit clear level
  bit            m_hot;
  bit            m_therm_rst;
  int            m_cap        [NumR];
  bit            m_model_on;

  function automatic int clr_level(int trip, int hyst);
    return (trip >= hyst) ? trip - hyst : 0;
  endfunction

  function automatic int floor_shift(int value, int shift);
    // arithmetic shift of a signed difference
    return value >>> shift;
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < NumS; s++) begin
      m_y[s] = 0;
      m_y_prev[s] = 0;
      m_seeded[s] = 0;
      m_warn[s] = 0;
      m_crit[s] = 0;
      m_range_fault[s] = 0;
      m_stale_cnt[s] = 0;
      m_fault[s] = 0;
      m_raw_cool[s] = 0;
    end
    m_cool = 0;
    for (int i = 0; i < 3; i++) hist_valid[i] = '0;
    m_warn_evt = 0;
    m_crit_evt = 0;
    m_fault_evt = 0;
    m_throttle = 0;
    m_hot = 0;
    m_therm_rst = 0;
    for (int r = 0; r < NumR; r++) m_cap[r] = 7;
  endfunction

  function automatic void model_step(bit tick);
    bit any_crit;
    bit any_raw_crit;
    bit all_cool;
    bit hot_s[NumS];
    int next_cap[NumR];

    // cap uses the state before this edge
    for (int s = 0; s < NumS; s++) hot_s[s] = m_warn[s] || m_crit[s] || m_fault[s];
    for (int r = 0; r < NumR; r++) begin
      next_cap[r] = 7;
      for (int s = 0; s < NumS; s++) if (hot_s[s] && cfg.map[s][r]) next_cap[r] = cfg.cap[r];
    end

    m_warn_evt = 0;
    m_crit_evt = 0;
    m_fault_evt = 0;
    any_crit = 0;
    any_raw_crit = 0;
    all_cool = 1;

    for (int s = 0; s < NumS; s++) begin
      int x1;
      int x2;
      bit in1;
      bit in2;
      bit warn_n;
      bit crit_n;
      bit fault_n;

      // trip stage: sample taken two edges ago, filter value after it
      x2 = hist_code[1][s];
      in2 = x2 >= cfg.range_lo && x2 <= cfg.range_hi;
      warn_n = m_warn[s];
      crit_n = m_crit[s];
      if (hist_valid[1][s]) begin
        m_range_fault[s] = !in2;
        m_stale_cnt[s]   = 0;
        if (in2) begin
          int y;
          y = m_y[s];
          if (y >= cfg.trip[s].warn) warn_n = 1;
          else if (y < clr_level(cfg.trip[s].warn, cfg.trip[s].hyst)) warn_n = 0;
          if (x2 >= cfg.trip[s].crit || y >= cfg.trip[s].crit) crit_n = 1;
          else if (x2 < clr_level(
                  cfg.trip[s].crit, cfg.trip[s].hyst
              ) && y < clr_level(
                  cfg.trip[s].crit, cfg.trip[s].hyst
              ))
            crit_n = 0;
        end
      end else if (tick && m_stale_cnt[s] < 65535) begin
        m_stale_cnt[s]++;
      end
      fault_n = m_range_fault[s] || (cfg.stale_us != 0 && m_stale_cnt[s] >= int'(cfg.stale_us));
      if (warn_n && !m_warn[s]) m_warn_evt = 1;
      if (crit_n && !m_crit[s]) m_crit_evt = 1;
      if (fault_n && !m_fault[s]) m_fault_evt = 1;
      m_warn[s]  = warn_n;
      m_crit[s]  = crit_n;
      m_fault[s] = fault_n;
      any_crit |= crit_n;
      // cool: seeded, no fault, no crit, last raw sample and filtered value below the clear level
      if (!m_seeded[s] || fault_n || crit_n || !m_raw_cool[s]
          || m_y[s] >= clr_level(cfg.trip[s].crit, cfg.trip[s].hyst))
        all_cool = 0;

      // filter stage: sample taken one edge ago
      x1  = hist_code[0][s];
      in1 = x1 >= cfg.range_lo && x1 <= cfg.range_hi;
      if (hist_valid[0][s] && in1) begin
        if (x1 >= cfg.trip[s].crit) any_raw_crit = 1;
        m_raw_cool[s] = x1 < clr_level(cfg.trip[s].crit, cfg.trip[s].hyst);
        if (!m_seeded[s]) m_y[s] = x1;
        else m_y[s] = m_y[s] + floor_shift(x1 - m_y[s], cfg.filter_shift);
        m_seeded[s] = 1;
      end
    end

    m_throttle = any_crit || any_raw_crit;
    m_cool = all_cool && !any_raw_crit;
    m_therm_rst = any_crit && !m_hot;
    m_hot = m_hot || any_crit;
    for (int r = 0; r < NumR; r++) m_cap[r] = next_cap[r];
  endfunction

  function automatic void model_shift(bit [NumS-1:0] v, logic [NumS-1:0][TEMP_W-1:0] c);
    hist_valid[1] = hist_valid[0];
    hist_code[1]  = hist_code[0];
    hist_valid[0] = v;
    for (int s = 0; s < NumS; s++) hist_code[0][s] = c[s];
  endfunction

  // Compare after each edge with the model advanced by the same edge
  int cycle;
  always @(posedge clk) begin
    bit [NumS-1:0] v_now;
    logic [NumS-1:0][TEMP_W-1:0] c_now;
    bit tick_now;
    v_now = valid;
    c_now = code;
    tick_now = us_tick;
    if (!rst_n) begin
      model_reset();
    end else if (m_model_on) begin
      model_step(tick_now);
      model_shift(v_now, c_now);
      #0.1;
      cycle++;
      // an asynchronous reset driven on this edge wins over the step
      if (!rst_n) model_reset();
      else
        for (int s = 0; s < NumS; s++) begin
          if (failed(stat.temp[s] == TEMP_W'(m_y[s]))) begin
            fail($sformatf("c%0d temp[%0d] %0d model %0d", cycle, s, stat.temp[s], m_y[s]));
          end
          if (failed(stat.warn[s] == m_warn[s])) fail($sformatf("c%0d warn[%0d]", cycle, s));
          if (failed(stat.crit[s] == m_crit[s])) fail($sformatf("c%0d crit[%0d]", cycle, s));
          if (failed(stat.fault[s] == m_fault[s])) begin
            fail($sformatf("c%0d fault[%0d] model %0d", cycle, s, m_fault[s]));
          end
        end
      if (rst_n && failed(stat.warn_evt == m_warn_evt)) fail($sformatf("c%0d warn_evt", cycle));
      if (rst_n && failed(stat.crit_evt == m_crit_evt)) fail($sformatf("c%0d crit_evt", cycle));
      if (rst_n && failed(stat.fault_evt == m_fault_evt)) fail($sformatf("c%0d fault_evt", cycle));
      if (rst_n && failed(throttle == m_throttle)) fail($sformatf("c%0d throttle", cycle));
      if (rst_n && failed(cool == m_cool)) fail($sformatf("c%0d cool", cycle));
      if (rst_n && failed(hot_shutdown == m_hot)) fail($sformatf("c%0d hot_shutdown", cycle));
      if (rst_n && failed(therm_rst == m_therm_rst)) fail($sformatf("c%0d therm_rst", cycle));
      if (rst_n)
        for (int r = 0; r < NumR; r++) begin
          if (failed(cap[r] == OPP_W'(m_cap[r]))) begin
            fail($sformatf("c%0d cap[%0d] %0d model %0d", cycle, r, cap[r], m_cap[r]));
          end
        end
    end
  end

  // STIMULUS
  int seed;

  task automatic idle(int n);
    valid <= '0;
    repeat (n) @(posedge clk);
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    valid <= '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic default_cfg();
    for (int s = 0; s < NumS; s++) begin
      cfg.trip[s].warn = 12'd2000;
      cfg.trip[s].crit = 12'd3000;
      cfg.trip[s].hyst = 8'd100;
    end
    cfg.map = '0;
    cfg.map[0] = 3'b001;
    cfg.map[1] = 3'b011;
    cfg.map[5] = 3'b100;
    cfg.cap[0] = 3'd2;
    cfg.cap[1] = 3'd4;
    cfg.cap[2] = 3'd5;
    cfg.range_lo = 12'd100;
    cfg.range_hi = 12'd4000;
    cfg.stale_us = 16'd0;
    cfg.filter_shift = 2'd0;
  endtask

  // One sensor sample, all others idle
  task automatic sample (int s, int value);
    code[s] <= TEMP_W'(value);
    valid <= '0;
    valid[s] <= 1'b1;
    @(posedge clk);
    valid <= '0;
  endtask

  // Every sensor sampled on the same edge
  task automatic sample_all(int value);
    logic [NumS-1:0][TEMP_W-1:0] codes;
    for (int s = 0; s < NumS; s++) codes[s] = TEMP_W'(value);
    code  <= codes;
    valid <= '1;
    @(posedge clk);
    valid <= '0;
  endtask

  // Crit latency measured from the sampling edge to throttle_o high
  task automatic crit_latency(int s, int value);
    int edges;
    code[s]  <= TEMP_W'(value);
    valid[s] <= 1'b1;
    @(posedge clk);  // sampling edge
    valid <= '0;
    edges = 0;
    while (!throttle && edges < 32) begin
      @(posedge clk);
      edges++;
      #0.2;
    end
    $display("FIGURE therm_crit_to_throttle_cycles %0d 16", edges);
    check(edges <= 1, $sformatf("crit to throttle %0d edges, specified 1", edges));
    check(edges <= 16, "crit to throttle within the 16-cycle budget");
  endtask

  task automatic directed();
    // No trip before the first sample after a reset, even at a zero threshold
    default_cfg();
    cfg.trip[3].warn = 12'd0;
    cfg.trip[3].hyst = 8'd0;
    apply_reset();
    idle(6);
    check(stat.warn == '0 && stat.crit == '0 && cap == {NUM_RAILS{3'd7}},
          "no warn, crit or cap before the first sample after reset");

    default_cfg();
    apply_reset();
    m_model_on = 1;
    idle(4);

    // warn set and hysteresis release
    sample (0, 1500);
    idle(3);
    sample (0, 2000);
    idle(4);
    check(stat.warn[0] && cap[0] == 3'd2, "warn at the trip point caps rail 0");
    sample (0, 1950);
    idle(4);
    check(stat.warn[0], "warn held inside the hysteresis");
    sample (0, 1900);
    idle(4);
    check(stat.warn[0], "warn held at exactly warn - hyst");
    sample (0, 1899);
    idle(4);
    check(!stat.warn[0] && cap[0] == 3'd7, "warn released below warn - hyst");

    // range fault and recovery
    sample (1, 50);
    idle(4);
    check(stat.fault[1] && cap[0] == 3'd2 && cap[1] == 3'd4, "range fault applies the cap");
    sample (1, 500);
    idle(4);
    check(!stat.fault[1], "in-range sample clears the range fault");

    // staleness on the microsecond tick
    cfg.stale_us = 16'd3;
    idle(2);
    for (int i = 0; i < 4; i++) begin
      us_tick <= 1'b1;
      @(posedge clk);
      us_tick <= 1'b0;
      idle(5);
    end
    check(stat.fault[5] && cap[2] == 3'd5, "stale sensor faults and caps rail 2");
    sample (5, 600);
    idle(4);
    check(!stat.fault[5], "a sample clears the stale state");
    cfg.stale_us = 16'd0;
    idle(3);

    // filter with shift 2
    cfg.filter_shift = 2'd2;
    idle(2);
    for (int i = 0; i < 6; i++) begin
      sample (2, 1000);
      idle(1);
    end
    for (int i = 0; i < 6; i++) begin
      sample (2, 1800);
    end
    idle(4);

    // crit on one raw sample despite the filter, then hot shutdown
    crit_latency(3, 3000);
    idle(4);
    check(hot_shutdown && stat.crit[3], "crit starts the hot shutdown");
    sample (3, 200);
    idle(4);
    check(!throttle && hot_shutdown, "crit clears, hot shutdown holds");

    // cool needs every sensor sampled, in range and below crit - hyst on both values
    check(!cool, "not cool while sensors 4, 6 and 7 have no sample");
    sample_all(500);
    idle(6);
    check(cool, "cool once every sensor reads below crit - hyst");
    sample (6, 50);
    idle(4);
    check(!cool, "a range fault is not cool");
    sample (6, 500);
    idle(4);
    check(cool, "cool again after the fault clears");
    sample (4, 2950);
    idle(4);
    check(!cool && !stat.crit[4], "a raw sample inside the crit hysteresis is not cool");
    sample (4, 2899);
    idle(4);
    check(cool, "cool below the clear level");
    sample (7, 3100);
    @(posedge clk);
    #0.2;
    check(!cool && throttle, "a crit sample drops cool as it raises the throttle");
    idle(4);
    sample (7, 500);
    idle(4);
    check(cool, "cool after the crit clears");
    m_model_on = 0;
  endtask

  task automatic random_run(int cycles);
    default_cfg();
    for (int s = 0; s < NumS; s++) begin
      cfg.trip[s].warn = TEMP_W'(1500 + $urandom_range(0, 1000));
      cfg.trip[s].crit = TEMP_W'(cfg.trip[s].warn + $urandom_range(0, 800));
      cfg.trip[s].hyst = HYST_W'($urandom_range(0, 255));
    end
    cfg.map = ($urandom() & 24'hFFFFFF);
    cfg.filter_shift = 2'($urandom_range(0, 3));
    cfg.stale_us = 16'($urandom_range(0, 6));
    apply_reset();
    m_model_on = 1;
    for (int i = 0; i < cycles; i++) begin
      us_tick <= ($urandom_range(0, 15) == 0);
      for (int s = 0; s < NumS; s++) begin
        valid[s] <= ($urandom_range(0, 5) == 0);
        code[s] <= TEMP_W'(($urandom_range(
            0, 9
        ) == 0) ? $urandom_range(
            0, 4095
        ) : 1200 + $urandom_range(
            0, 1900
        ));
      end
      // reset in mid-traffic
      if ($urandom_range(0, 999) == 0) begin
        rst_n <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
      end else begin
        @(posedge clk);
      end
    end
    us_tick <= 1'b0;
    valid   <= '0;
    idle(4);
    m_model_on = 0;
  endtask

  initial begin
    run_on      = 1'b1;
    shown_limit = 20;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    us_tick = 1'b0;
    valid = '0;
    code = '0;
    m_model_on = 0;
    default_cfg();
    directed();
    for (int run = 0; run < 6; run++) random_run(4000);
    report("shp_therm_tb");
    if (!passed()) $fatal(1);
    $finish;
  end

  initial begin
    #2ms;
    $display("TEST FAILED shp_therm_tb (watchdog)");
    $fatal(1);
  end

endmodule
