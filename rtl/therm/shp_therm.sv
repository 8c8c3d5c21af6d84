// Thermal sensor channels, OPP cap policy, throttle and hot-shutdown trigger.
`include "shp_assert.svh"

module shp_therm
  import shp_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      us_tick_i,
    input  therm_cfg_t                                cfg_i,
    output therm_stat_t                               stat_o,
    input  logic        [NUM_SENSORS-1:0][TEMP_W-1:0] tsens_code_i,
    input  logic        [NUM_SENSORS-1:0]             tsens_valid_i,
    output logic        [  NUM_RAILS-1:0][ OPP_W-1:0] cap_o,
    output logic                                      throttle_o,
    output logic                                      cool_o,
    output logic                                      hot_shutdown_o,
    output logic                                      therm_rst_o
);

  localparam logic [OPP_W-1:0] NoCap = '1;

  logic [NUM_SENSORS-1:0][TEMP_W-1:0] temp;
  logic [NUM_SENSORS-1:0]             warn;
  logic [NUM_SENSORS-1:0]             crit;
  logic [NUM_SENSORS-1:0]             crit_next;
  logic [NUM_SENSORS-1:0]             crit_raw;
  logic [NUM_SENSORS-1:0]             cool;
  logic [NUM_SENSORS-1:0]             fault;
  logic [NUM_SENSORS-1:0]             warn_rise;
  logic [NUM_SENSORS-1:0]             crit_rise;
  logic [NUM_SENSORS-1:0]             fault_rise;

  logic [NUM_SENSORS-1:0]             hot;
  logic [  NUM_RAILS-1:0][ OPP_W-1:0] cap_d;
  logic [  NUM_RAILS-1:0][ OPP_W-1:0] cap_q;
  logic                               any_crit;
  logic                               throttle_q;
  logic                               cool_q;
  logic                               hot_shutdown_q;
  logic                               therm_rst_q;

  // CHANNELS
  for (genvar s = 0; s < NUM_SENSORS; s++) begin : g_chan
    shp_therm_chan u_chan (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .us_tick_i     (us_tick_i),
        .code_i        (tsens_code_i[s]),
        .valid_i       (tsens_valid_i[s]),
        .trip_i        (cfg_i.trip[s]),
        .range_lo_i    (cfg_i.range_lo),
        .range_hi_i    (cfg_i.range_hi),
        .stale_us_i    (cfg_i.stale_us),
        .filter_shift_i(cfg_i.filter_shift),
        .temp_o        (temp[s]),
        .warn_o        (warn[s]),
        .crit_o        (crit[s]),
        .crit_next_o   (crit_next[s]),
        .crit_raw_o    (crit_raw[s]),
        .cool_o        (cool[s]),
        .fault_o       (fault[s]),
        .warn_rise_o   (warn_rise[s]),
        .crit_rise_o   (crit_rise[s]),
        .fault_rise_o  (fault_rise[s])
    );
  end

  // THROTTLE AND HOT SHUTDOWN
  // Taken from the channels' next crit so that both leave on the trip edge. The throttle also
  // takes a raw sample at crit straight from the filter stage, one edge ahead of the trip state.
  assign any_crit = |crit_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      throttle_q     <= 1'b0;
      cool_q         <= 1'b0;
      hot_shutdown_q <= 1'b0;
      therm_rst_q    <= 1'b0;
    end else begin
      throttle_q     <= any_crit || (|crit_raw);
      cool_q         <= (&cool) && !(|crit_raw);
      hot_shutdown_q <= hot_shutdown_q || any_crit;
      therm_rst_q    <= any_crit && !hot_shutdown_q;
    end
  end

  // OPP CAP
  assign hot = warn | crit | fault;

  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      cap_d[r] = NoCap;
      for (int s = 0; s < NUM_SENSORS; s++) begin
        if (hot[s] && cfg_i.map[s][r]) begin
          cap_d[r] = cfg_i.cap[r];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_q <= {NUM_RAILS{NoCap}};
    end else begin
      cap_q <= cap_d;
    end
  end

  // OUTPUTS
  assign cap_o            = cap_q;
  assign throttle_o       = throttle_q;
  assign cool_o           = cool_q;
  assign hot_shutdown_o   = hot_shutdown_q;
  assign therm_rst_o      = therm_rst_q;

  assign stat_o.temp      = temp;
  assign stat_o.warn      = warn;
  assign stat_o.crit      = crit;
  assign stat_o.fault     = fault;
  assign stat_o.warn_evt  = |warn_rise;
  assign stat_o.crit_evt  = |crit_rise;
  assign stat_o.fault_evt = |fault_rise;

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(CritThrottles_A, (|crit) |-> throttle_q, clk_i, rst_ni)
  `SHP_ASSERT(ThrottleLeadsCrit_A, throttle_q && !(|crit) |-> (|crit_next), clk_i, rst_ni)
  `SHP_ASSERT(CoolNotCrit_A, cool_q |-> !(|crit) && !throttle_q, clk_i, rst_ni)
  `SHP_ASSERT(HotShutdownHeld_A, hot_shutdown_q |=> hot_shutdown_q, clk_i, rst_ni)
  `SHP_ASSERT(ThermRstOnRise_A, therm_rst_q == $rose(hot_shutdown_q), clk_i, rst_ni)
  `SHP_ASSERT(CritStartsShutdown_A, (|crit) |-> hot_shutdown_q, clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(OutputsKnown_A, {cap_q, throttle_q, cool_q, hot_shutdown_q, therm_rst_q},
                    clk_i, rst_ni)

endmodule
