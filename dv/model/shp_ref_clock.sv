// Reference model of the clock-source, OPP and thermal rules of the PRCM.
`timescale 1ns / 1ps

package shp_ref_clock;

  import shp_pkg::*;

  // SOURCE FREQUENCIES
  localparam real REF_MHZ = 100.0;

  // Trim law of the ring oscillator model: one code step is a factor of 1.005 in frequency
  localparam real RO_TRIM_RATIO = 1.005;
  localparam int RO_TRIM_CENTRE = 128;

  function automatic real ro_mhz(real untrimmed_ps, logic [RO_TRIM_W-1:0] trim);
    real exponent;
    exponent = real'(int'(trim)) - real'(RO_TRIM_CENTRE);
    return 1.0e6 / untrimmed_ps * (RO_TRIM_RATIO ** exponent);
  endfunction

  function automatic real pll_mhz(pll_cfg_t cfg);
    if (cfg.refdiv == 0 || cfg.fbdiv == 0 || cfg.postdiv == 0) return 0.0;
    return REF_MHZ * real'(cfg.fbdiv) / real'(cfg.refdiv) / real'(cfg.postdiv);
  endfunction

  // Trim code that brings the RO closest to a target frequency
  function automatic logic [RO_TRIM_W-1:0] ro_trim_for(real untrimmed_ps, real target_mhz);
    int  best;
    real best_err;
    real err;
    best     = RO_TRIM_CENTRE;
    best_err = 1.0e9;
    for (int code = 0; code < 256; code++) begin
      err = ro_mhz(untrimmed_ps, RO_TRIM_W'(code)) - target_mhz;
      if (err < 0.0) err = -err;
      if (err < best_err) begin
        best_err = err;
        best     = code;
      end
    end
    return RO_TRIM_W'(best);
  endfunction

  // CLOCK ENVIRONMENT
  // Everything the frequency of a generated clock depends on outside its own slice
  typedef struct {
    real                  ro_untrimmed_ps;
    logic [RO_TRIM_W-1:0] ro_trim;
    logic [RO_DIV_W-1:0]  ro_div;
    real                  pll[NUM_PLLS];
    bit                   compute_pll_sel;
    bit                   src_failed[NUM_SRCS];
    logic [DIV_W-1:0]     failover_div;
  } clock_env_t;

  function automatic clock_env_t boot_env(real untrimmed_ps);
    clock_env_t env;
    env.ro_untrimmed_ps = untrimmed_ps;
    env.ro_trim         = RO_TRIM_DEFAULT;
    env.ro_div          = RO_DIV_BOOT;
    foreach (env.pll[p]) env.pll[p] = 0.0;
    env.compute_pll_sel = 1'b0;
    foreach (env.src_failed[s]) env.src_failed[s] = 1'b0;
    env.failover_div = FAILOVER_DIV_RESET;
    return env;
  endfunction

  // Source of a slice after the COMPUTE pair has been resolved
  function automatic clk_src_e resolve_src(int unsigned clock, clk_src_e src, clock_env_t env);
    if (clk_rail(clock) == RAIL_COMPUTE && (src == SRC_PLL0 || src == SRC_PLL1)) begin
      return env.compute_pll_sel ? SRC_PLL1 : SRC_PLL0;
    end
    return src;
  endfunction

  function automatic real src_mhz(clk_src_e src, clock_env_t env);
    case (src)
      SRC_RO:   return ro_mhz(env.ro_untrimmed_ps, env.ro_trim) / real'(env.ro_div);
      SRC_REF:  return REF_MHZ;
      SRC_PLL0: return env.pll[0];
      SRC_PLL1: return env.pll[1];
      SRC_PLL2: return env.pll[2];
      default:  return env.pll[3];
    endcase
  endfunction

  // Failover takes a slice on a failed source to the RO, or to the reference if the RO failed
  function automatic real slice_mhz(int unsigned clock, clk_src_e src, logic [DIV_W-1:0] div,
                                    clock_env_t env);
    clk_src_e used;
    used = resolve_src(clock, src, env);
    if (env.src_failed[used]) begin
      used = env.src_failed[SRC_RO] ? SRC_REF : SRC_RO;
      return src_mhz(used, env) / real'(env.failover_div);
    end
    return src_mhz(used, env) / real'(div);
  endfunction

  // Narrowest legal pulse of a slice: half the period of the faster source involved
  function automatic realtime min_pulse_ns(real fastest_mhz);
    if (fastest_mhz <= 0.0) return 0.0;
    return 1000.0 / fastest_mhz / 2.0;
  endfunction

  // Within a relative tolerance
  function automatic bit close(real seen, real expected, real tolerance);
    real diff;
    diff = seen - expected;
    if (diff < 0.0) diff = -diff;
    return diff <= expected * tolerance;
  endfunction

  // CLOCK METERS
  typedef enum int {
    METER_GOOD,
    METER_OUT,   // out of range, fails on the second such window in a row
    METER_LOST   // count of zero, fails at once
  } meter_verdict_e;

  localparam int unsigned METER_WINDOW_FLOOR = 32;
  localparam int unsigned METER_SATURATED    = 65535;

  // Meter 0 watches the pre-divided RO, legal up to 1.5 GHz; the others run at most 450 MHz
  function automatic real meter_fastest_mhz(int unsigned meter);
    return (meter == 0) ? 1500.0 : 450.0;
  endfunction

  // Longest window that a legal clock cannot saturate: f * window / 100 MHz + 1 <= 65534
  function automatic int unsigned meter_window_max(int unsigned meter);
    return (65533 * 100) / int'(meter_fastest_mhz(meter));
  endfunction

  // MON_WINDOW and MON_LIMIT are refused while the meter is enabled
  function automatic bit meter_window_ok(int unsigned meter, logic [31:0] word, bit enabled);
    return !enabled && int'(word[15:0]) <= meter_window_max(meter);
  endfunction

  function automatic int unsigned meter_window(logic [15:0] field);
    return (field < METER_WINDOW_FLOOR) ? METER_WINDOW_FLOOR : int'(field);
  endfunction

  // Count of one window, exact to one edge; 65535 edges or more read saturated
  function automatic int unsigned meter_count(real mhz, int unsigned window);
    real edges;
    edges = mhz * real'(window) / REF_MHZ;
    if (edges >= real'(METER_SATURATED)) return METER_SATURATED;
    if (edges < 0.0) return 0;
    return int'(edges);
  endfunction

  // A clock on a PLL is compared as count times divider with the PLL's limits
  function automatic meter_verdict_e meter_check(int unsigned count, int unsigned div,
                                                 logic [15:0] lo, logic [15:0] hi);
    longint product;
    if (count == 0) return METER_LOST;
    product = longint'(count) * longint'(div);
    if (count >= METER_SATURATED || product < longint'(lo) || product > longint'(hi)) begin
      return METER_OUT;
    end
    return METER_GOOD;
  endfunction

  // Windows after the first unmasked one until the meter fails
  function automatic int unsigned meter_windows_to_fail(meter_verdict_e verdict);
    case (verdict)
      METER_LOST: return 1;
      METER_OUT:  return 2;
      default:    return 0;
    endcase
  endfunction

  // Source a failed-over slice runs on
  function automatic clk_src_e failover_src(clock_env_t env);
    return env.src_failed[SRC_RO] ? SRC_REF : SRC_RO;
  endfunction

  // SYS SOURCE LOSS
  // Source SYS resumes on and the time from the stop to its first edge there, with T_ro the
  // period of the pre-divided RO
  typedef struct {
    clk_src_e resume;
    realtime  bound;
  } sys_loss_t;

  function automatic sys_loss_t sys_source_loss(clk_src_e lost, clock_env_t env);
    sys_loss_t outcome;
    realtime   ref_period;
    realtime   ro_period;
    ref_period = 1000.0 / REF_MHZ * 1ns;
    ro_period  = 1000.0 / src_mhz(SRC_RO, env) * 1ns;
    case (lost)
      SRC_RO: begin
        outcome.resume = SRC_REF;
        outcome.bound  = 116 * ref_period;
      end
      SRC_REF: begin
        outcome.resume = SRC_RO;
        outcome.bound  = 400 * ro_period;
      end
      default: begin
        outcome.resume = SRC_RO;
        outcome.bound  = 112 * ref_period + 4 * ro_period;
      end
    endcase
    return outcome;
  endfunction

  // Reference loss is read after 1024 pre-divided RO periods plus up to 640 ns
  function automatic realtime ref_loss_detect(clock_env_t env);
    return 1024.0 * 1000.0 / src_mhz(SRC_RO, env) * 1ns + 640ns;
  endfunction

  // OPP RULES
  typedef struct {
    logic [VCODE_W-1:0] vcode;
    pll_cfg_t           pll;
  } opp_t;

  function automatic opp_idx_t effective_opp(opp_idx_t request, opp_idx_t cap);
    return (request < cap) ? request : cap;
  endfunction

  // NOC and SOC transitions that need a relock are refused while a fixed-rate clock runs on
  // the rail's PLL and is not gated
  function automatic bit relock_refused(rail_e rail, bit memctl_phy_on_pll,
                                        bit host_pipe_or_uart_on_pll);
    if (rail == RAIL_NOC) return memctl_phy_on_pll;
    if (rail == RAIL_SOC) return host_pipe_or_uart_on_pll;
    return 1'b0;
  endfunction

  // Steps of one rail transition in the order they must be seen at the pins
  typedef enum int {
    STEP_VREG,  // regulator acknowledge with the new code
    STEP_LOCK,  // new PLL locked
    STEP_MOVE   // clocks of the rail at the new frequency
  } dvfs_step_e;

  typedef dvfs_step_e dvfs_order_t[$];

  function automatic dvfs_order_t dvfs_order(opp_idx_t from, opp_idx_t to, bit relock);
    dvfs_order_t order;
    if (to > from) begin
      order.push_back(STEP_VREG);
      if (relock) begin
        order.push_back(STEP_LOCK);
        order.push_back(STEP_MOVE);
      end
    end else if (to < from) begin
      if (relock) begin
        order.push_back(STEP_LOCK);
        order.push_back(STEP_MOVE);
      end
      order.push_back(STEP_VREG);
    end
    return order;
  endfunction

  // THERMAL RULES
  typedef struct packed {
    logic [TEMP_W-1:0] warn;
    logic [TEMP_W-1:0] crit;
    logic [HYST_W-1:0] hyst;
  } trip_cfg_t;

  class therm_model;
    trip_cfg_t                 trip         [NUM_SENSORS];
    bit        [NUM_RAILS-1:0] map          [NUM_SENSORS];
    opp_idx_t                  cap_cfg      [  NUM_RAILS];
    logic      [   TEMP_W-1:0] range_lo;
    logic      [   TEMP_W-1:0] range_hi;
    int                        filter_shift;

    logic      [   TEMP_W-1:0] filtered     [NUM_SENSORS];
    bit                        loaded       [NUM_SENSORS];
    bit                        warn         [NUM_SENSORS];
    bit                        crit         [NUM_SENSORS];
    bit                        range_fault  [NUM_SENSORS];
    bit                        stale        [NUM_SENSORS];
    bit                        hot_shutdown;

    // Register reset values
    function new();
      for (int s = 0; s < NUM_SENSORS; s++) begin
        trip[s].warn = 12'hC00;
        trip[s].crit = 12'hE00;
        trip[s].hyst = 8'h40;
        map[s]       = '1;
      end
      for (int r = 0; r < NUM_RAILS; r++) cap_cfg[r] = 3'd3;
      range_lo     = 12'h000;
      range_hi     = 12'hFFF;
      filter_shift = 2;
      reset();
    endfunction

    function void reset();
      for (int s = 0; s < NUM_SENSORS; s++) begin
        filtered[s]    = '0;
        loaded[s]      = 1'b0;
        warn[s]        = 1'b0;
        crit[s]        = 1'b0;
        range_fault[s] = 1'b0;
        stale[s]       = 1'b0;
      end
      hot_shutdown = 1'b0;
    endfunction

    static function logic [TEMP_W-1:0] clear_level(logic [TEMP_W-1:0] level,
                                                   logic [HYST_W-1:0] hyst);
      if (int'(hyst) > int'(level)) return '0;
      return level - TEMP_W'(hyst);
    endfunction

    // One valid sample of sensor s
    function void sample (int s, logic [TEMP_W-1:0] code);
      int                diff;
      int                step;
      logic [TEMP_W-1:0] warn_clear;
      logic [TEMP_W-1:0] crit_clear;

      stale[s] = 1'b0;
      if (code < range_lo || code > range_hi) begin
        range_fault[s] = 1'b1;
        return;
      end
      range_fault[s] = 1'b0;

      // Filter with an arithmetic shift, which floors towards minus infinity
      if (!loaded[s]) begin
        filtered[s] = code;
        loaded[s]   = 1'b1;
      end else begin
        diff = int'(code) - int'(filtered[s]);
        step = diff >>> filter_shift;
        filtered[s] = TEMP_W'(int'(filtered[s]) + step);
      end

      warn_clear = clear_level(trip[s].warn, trip[s].hyst);
      crit_clear = clear_level(trip[s].crit, trip[s].hyst);
      if (filtered[s] >= trip[s].warn) warn[s] = 1'b1;
      else if (filtered[s] < warn_clear) warn[s] = 1'b0;
      if (code >= trip[s].crit || filtered[s] >= trip[s].crit) crit[s] = 1'b1;
      else if (code < crit_clear && filtered[s] < crit_clear) crit[s] = 1'b0;
      if (crit[s]) hot_shutdown = 1'b1;
    endfunction

    function void set_stale(int s, bit value);
      stale[s] = value;
    endfunction

    function bit hot(int s);
      return warn[s] || crit[s] || range_fault[s] || stale[s];
    endfunction

    function opp_idx_t cap(int r);
      for (int s = 0; s < NUM_SENSORS; s++) begin
        if (hot(s) && map[s][r]) return cap_cfg[r];
      end
      return opp_idx_t'(NUM_OPPS - 1);
    endfunction

    function bit throttle();
      for (int s = 0; s < NUM_SENSORS; s++) if (crit[s]) return 1'b1;
      return 1'b0;
    endfunction
  endclass

endpackage
