// Cover points of the AVS loops: decisions, freeze, hold and stop causes, errors, bounds and drops.
`include "shp_assert.svh"

module shp_cover_avs
  import shp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_AVS_RAILS-1:0] en_i,
    input logic [NUM_AVS_RAILS-1:0] stop_i,
    input trim_t [NUM_AVS_RAILS-1:0] trim_i,
    input logic [NUM_AVS_RAILS-1:0] crit_i,  // CRIT step taken
    input logic [NUM_AVS_RAILS-1:0] decide_i,  // decision cycle of a sample
    input logic [NUM_AVS_RAILS-1:0] decided_i,  // CRIT step already taken in the sample
    input logic [NUM_AVS_RAILS-1:0] none_i,  // sample without an answer
    input logic [NUM_AVS_RAILS-1:0] up_i,
    input logic [NUM_AVS_RAILS-1:0] down_i,
    input logic [NUM_AVS_RAILS-1:0] clear_i,
    input logic [NUM_AVS_RAILS-1:0] at_max_up_i,  // up or CRIT decision with the trim at MAX_UP
    input logic [NUM_AVS_RAILS-1:0] at_max_down_i,  // down decision with the trim at -MAX_DOWN
    input logic [NUM_AVS_RAILS-1:0] rail_busy_i,
    input logic mode_busy_i,
    input logic hot_shutdown_i,
    input logic [NUM_AVS_RAILS-1:0] failover_i,
    input logic [NUM_AVS_RAILS-1:0] powerup_watched_i,
    input logic [NUM_AVS_RAILS-1:0] powerup_unwatched_i,
    input logic [NUM_AVS_RAILS-1:0] step_timeout_i,
    input avs_err_t [NUM_AVS_RAILS-1:0] err_evt_i,
    input logic [NUM_CPMS-1:0] cpm_busy_i,
    input logic [NUM_CPMS-1:0] normal_i
);

  logic [NUM_AVS_RAILS-1:0] en_q;
  logic [NUM_AVS_RAILS-1:0] rail_busy_q;
  logic [NUM_AVS_RAILS-1:0] failover_q;
  logic                     mode_busy_q;
  logic                     hot_shutdown_q;
  logic [NUM_AVS_RAILS-1:0] running;  // enabled and not stopped
  logic [NUM_AVS_RAILS-1:0] hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q           <= '0;
      rail_busy_q    <= '0;
      failover_q     <= '0;
      mode_busy_q    <= 1'b0;
      hot_shutdown_q <= 1'b0;
    end else begin
      en_q           <= en_i;
      rail_busy_q    <= rail_busy_i;
      failover_q     <= failover_i;
      mode_busy_q    <= mode_busy_i;
      hot_shutdown_q <= hot_shutdown_i;
    end
  end

  assign running = en_i & ~stop_i;

  for (genvar r = 0; r < NUM_AVS_RAILS; r++) begin : g_hold
    assign hold[r] = decide_i[r] && !decided_i[r] && !none_i[r] && !up_i[r] && !down_i[r];
  end

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)

  // DECISIONS
  `SHP_COVER(DecideUp_C, |up_i, clk_i, rst_ni)
  `SHP_COVER(DecideDown_C, |down_i, clk_i, rst_ni)
  `SHP_COVER(DecideHold_C, |hold, clk_i, rst_ni)
  `SHP_COVER(DecideClear_C, |(clear_i &{trim_i[1][TRIM_W-1], trim_i[0][TRIM_W-1]}), clk_i, rst_ni)
  `SHP_COVER(DecideCrit_C, |crit_i, clk_i, rst_ni)

  // FREEZE, HOLD AND STOP CAUSES
  `SHP_COVER(FreezeRailBusy_C, |(running & rail_busy_i & ~rail_busy_q), clk_i, rst_ni)
  `SHP_COVER(FreezeModeBusy_C, |running && mode_busy_i && !mode_busy_q, clk_i, rst_ni)
  `SHP_COVER(FreezeHotShutdown_C, |running && hot_shutdown_i && !hot_shutdown_q, clk_i, rst_ni)
  `SHP_COVER(FreezeFailover_C, |(running & failover_i & ~failover_q), clk_i, rst_ni)
  `SHP_COVER(HoldMonitored_C, |(running & powerup_watched_i), clk_i, rst_ni)
  `SHP_COVER(HoldUnmonitored_C, |(running & powerup_unwatched_i), clk_i, rst_ni)
  `SHP_COVER(StopVregTimeout_C, |(en_i & step_timeout_i), clk_i, rst_ni)
  `SHP_COVER(EnClear_C, |(en_q & ~en_i &{trim_i[1] != '0, trim_i[0] != '0}), clk_i, rst_ni)

  // ERRORS
  `SHP_COVER(ErrCrit_C, err_evt_i[0].crit || err_evt_i[1].crit, clk_i, rst_ni)
  `SHP_COVER(ErrCeiling_C, err_evt_i[0].ceiling || err_evt_i[1].ceiling, clk_i, rst_ni)
  `SHP_COVER(ErrCpmTimeout_C, err_evt_i[0].cpm_timeout || err_evt_i[1].cpm_timeout, clk_i, rst_ni)
  `SHP_COVER(ErrVregTimeout_C, err_evt_i[0].vreg_timeout || err_evt_i[1].vreg_timeout, clk_i,
             rst_ni)

  // BOUNDS
  `SHP_COVER(BoundMaxUp_C, |at_max_up_i, clk_i, rst_ni)
  `SHP_COVER(BoundMaxDown_C, |at_max_down_i, clk_i, rst_ni)

  // MONITORS
  `SHP_COVER(MonitorDropped_C, |(cpm_busy_i & ~normal_i), clk_i, rst_ni)

endmodule

bind shp_avs shp_cover_avs u_cover_avs (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .en_i({cfg_i.rail[1].en, cfg_i.rail[0].en}),
    .stop_i({g_loop[1].u_loop.stop_q, g_loop[0].u_loop.stop_q}),
    .trim_i(trim_o),
    .crit_i({g_loop[1].u_loop.crit_hit, g_loop[0].u_loop.crit_hit}),
    .decide_i({g_loop[1].u_loop.decide, g_loop[0].u_loop.decide}),
    .decided_i({g_loop[1].u_loop.crit_done_q, g_loop[0].u_loop.crit_done_q}),
    .none_i({g_loop[1].u_loop.none_q, g_loop[0].u_loop.none_q}),
    .up_i({g_loop[1].u_loop.decide_up, g_loop[0].u_loop.decide_up}),
    .down_i({g_loop[1].u_loop.decide_down, g_loop[0].u_loop.decide_down}),
    .clear_i({g_loop[1].u_loop.decide_clear, g_loop[0].u_loop.decide_clear}),
    .at_max_up_i({
      (g_loop[1].u_loop.crit_hit || g_loop[1].u_loop.decide_up)
          && g_loop[1].u_loop.trim_wide >= g_loop[1].u_loop.max_up_wide,
      (g_loop[0].u_loop.crit_hit || g_loop[0].u_loop.decide_up)
          && g_loop[0].u_loop.trim_wide >= g_loop[0].u_loop.max_up_wide
    }),
    .at_max_down_i({
      g_loop[1].u_loop.decide_down && g_loop[1].u_loop.down_sum < g_loop[1].u_loop.min_down_wide,
      g_loop[0].u_loop.decide_down && g_loop[0].u_loop.down_sum < g_loop[0].u_loop.min_down_wide
    }),
    .rail_busy_i(rail_busy_i),
    .mode_busy_i(mode_busy_i),
    .hot_shutdown_i(hot_shutdown_i),
    .failover_i(failover_q),
    .powerup_watched_i({
      |(g_loop[1].u_loop.leave_off & g_loop[1].u_loop.watched),
      |(g_loop[0].u_loop.leave_off & g_loop[0].u_loop.watched)
    }),
    .powerup_unwatched_i({
      |(g_loop[1].u_loop.leave_off & ~g_loop[1].u_loop.watched),
      |(g_loop[0].u_loop.leave_off & ~g_loop[0].u_loop.watched)
    }),
    .step_timeout_i({g_loop[1].u_loop.step_timeout, g_loop[0].u_loop.step_timeout}),
    .err_evt_i(stat_o.err_evt),
    .cpm_busy_i(cpm_busy),
    .normal_i(normal)
);
