// Activity-based power capping of the COMPUTE clusters.
`include "shp_assert.svh"

module shp_pcap
  import shp_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             us_tick_i,
    input  pcap_cfg_t                                        cfg_i,
    output pcap_stat_t                                       stat_o,
    input  pd_state_e      [ NUM_DOMAINS-1:0]                pd_state_i,
    input  dom_vec_t                                         clk_running_i,
    input  cl_vec_t                                          rst_released_i,
    input  logic           [       OPP_W-1:0]                compute_opp_i,
    input  logic                                             compute_busy_i,
    input  logic                                             throttle_i,
    input  cl_vec_t                                          stretch_i,
    output cl_vec_t                                          act_req_o,
    input  cl_vec_t                                          act_ack_i,       // asynchronous
    input  logic           [NUM_CLUSTERS-1:0][ACT_CNT_W-1:0] act_cnt_i,
    output cap_level_vec_t                                   cap_level_o
);

  localparam int unsigned Lanes = 2;
  localparam int unsigned LaneClusters = NUM_CLUSTERS / Lanes;

  logic    [PCAP_PERIOD_W-1:0]                    us_count_d;
  logic    [PCAP_PERIOD_W-1:0]                    us_count_q;
  logic    [PCAP_PERIOD_W-1:0]                    period_q;
  logic                                           period_change;
  logic                                           tick;
  logic    [PCAP_ENERGY_W-1:0]                    energy_q;

  cl_vec_t                                        normal;
  cl_vec_t                                        running;
  cl_vec_t                                        dropping;  // POWEROFF or FAULT now
  cl_vec_t                                        down;

  cl_vec_t                                        busy;
  cl_vec_t                                        pending;
  cl_vec_t                                        judged;
  cl_vec_t                                        calm;
  cl_vec_t                                        grant;
  cl_vec_t                                        level_change;
  cl_vec_t                                        timeout;
  cl_vec_t                                        overrun;
  cl_vec_t                                        ceiling;
  logic    [ NUM_CLUSTERS-1:0][    ACT_CNT_W-1:0] cnt;
  logic    [ NUM_CLUSTERS-1:0][PCAP_ENERGY_W-1:0] energy;
  logic    [ NUM_CLUSTERS-1:0][ PCAP_LEVEL_W-1:0] level;
  logic    [ NUM_CLUSTERS-1:0][   PCAP_RUN_W-1:0] run;
  logic    [ NUM_CLUSTERS-1:0][   PCAP_EST_W-1:0] estimate;

  // SAMPLE PERIOD
  // One period timer serves every cluster. A PERIOD write makes the open windows of every
  // cluster unjudged, because they no longer last one period.
  always_comb begin
    tick       = 1'b0;
    us_count_d = us_count_q;
    if (us_tick_i) begin
      if (us_count_q + PCAP_PERIOD_W'(1) >= cfg_i.period_us) begin
        tick       = 1'b1;
        us_count_d = '0;
      end else begin
        us_count_d = us_count_q + PCAP_PERIOD_W'(1);
      end
    end
  end

  assign period_change = cfg_i.period_us != period_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      us_count_q <= '0;
      period_q   <= PCAP_PERIOD_RESET;
      energy_q   <= '0;
    end else begin
      us_count_q <= us_count_d;
      period_q   <= cfg_i.period_us;
      energy_q   <= cfg_i.energy[compute_opp_i];
    end
  end

  // CLUSTER STATES
  always_comb begin
    for (int unsigned n = 0; n < NUM_CLUSTERS; n++) begin
      normal[n]   = pd_state_i[D_CL0+n] == PD_NORMAL;
      running[n]  = clk_running_i[D_CL0+n];
      dropping[n] = pd_state_i[D_CL0+n] inside {PD_POWEROFF, PD_FAULT};
    end
  end

  // CLUSTER PORTS
  for (genvar n = 0; n < NUM_CLUSTERS; n++) begin : g_port
    shp_pcap_port u_port (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .us_tick_i      (us_tick_i),
        .tick_i         (tick),
        .timeout_us_i   (cfg_i.timeout_us),
        .energy_i       (energy_q),
        .en_i           (cfg_i.en[n]),
        .normal_i       (normal[n]),
        .running_i      (running[n]),
        .released_i     (rst_released_i[n]),
        .compute_busy_i (compute_busy_i),
        .throttle_i     (throttle_i),
        .stretch_i      (stretch_i[n]),
        .period_change_i(period_change),
        .level_change_i (level_change[n]),
        .dropping_i     (dropping[n]),
        .ack_i          (act_ack_i[n]),
        .cnt_i          (act_cnt_i[n]),
        .grant_i        (grant[n]),
        .req_o          (act_req_o[n]),
        .busy_o         (busy[n]),
        .pending_o      (pending[n]),
        .cnt_o          (cnt[n]),
        .energy_o       (energy[n]),
        .judged_o       (judged[n]),
        .calm_o         (calm[n]),
        .timeout_o      (timeout[n]),
        .overrun_o      (overrun[n]),
        .down_o         (down[n])
    );
  end

  // ESTIMATE AND DECISION
  // Two pipelines, clusters 0 to 3 and 4 to 7, so that an answer waits at most three cycles for
  // its pipeline when every cluster answers at once.
  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    shp_pcap_decide #(
        .Clusters(LaneClusters)
    ) u_decide (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .tick_i         (tick),
        .en_i           (cfg_i.en[l*LaneClusters+:LaneClusters]),
        .down_i         (down[l*LaneClusters+:LaneClusters]),
        .hyst_i         (cfg_i.hyst),
        .release_count_i(cfg_i.release_count),
        .budget_i       (cfg_i.budget[l*LaneClusters+:LaneClusters]),
        .pending_i      (pending[l*LaneClusters+:LaneClusters]),
        .cnt_i          (cnt[l*LaneClusters+:LaneClusters]),
        .energy_i       (energy[l*LaneClusters+:LaneClusters]),
        .judged_i       (judged[l*LaneClusters+:LaneClusters]),
        .calm_i         (calm[l*LaneClusters+:LaneClusters]),
        .grant_o        (grant[l*LaneClusters+:LaneClusters]),
        .level_o        (level[l*LaneClusters+:LaneClusters]),
        .run_o          (run[l*LaneClusters+:LaneClusters]),
        .level_change_o (level_change[l*LaneClusters+:LaneClusters]),
        .estimate_o     (estimate[l*LaneClusters+:LaneClusters]),
        .ceiling_o      (ceiling[l*LaneClusters+:LaneClusters])
    );
  end

  // STATUS
  always_comb begin
    stat_o = '0;
    for (int unsigned n = 0; n < NUM_CLUSTERS; n++) begin
      stat_o.cl[n].level        = level[n];
      stat_o.cl[n].run          = run[n];
      stat_o.cl[n].busy         = busy[n];
      stat_o.estimate[n]        = estimate[n];
      stat_o.err_evt[n].ceiling = ceiling[n];
      stat_o.err_evt[n].timeout = timeout[n];
      stat_o.err_evt[n].overrun = overrun[n];
    end
  end

  assign cap_level_o = level;

  // ASSERTIONS
  cl_vec_t may_sample;

  always_comb begin
    for (int unsigned n = 0; n < NUM_CLUSTERS; n++) begin
      may_sample[n] = tick && cfg_i.en[n] && normal[n] && running[n] && rst_released_i[n];
    end
  end

`ifndef SYNTHESIS
  cl_vec_t level_moved_q;  // level changed since the last microsecond tick

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_moved_q <= '0;
    end else begin
      level_moved_q <= us_tick_i ? '0 : level_moved_q | level_change;
    end
  end
`endif

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  for (genvar n = 0; n < NUM_CLUSTERS; n++) begin : g_checks
    `SHP_ASSERT(LevelZeroWhenDown_A, $past(down[n]) |-> cap_level_o[n] == '0, clk_i, rst_ni)
    `SHP_ASSERT(RequestAtSample_A, $rose(act_req_o[n]) |-> $past(may_sample[n]), clk_i, rst_ni)
    `SHP_ASSERT(DisabledStepAtTick_A,
                !$past(cfg_i.en[n]) && $changed(cap_level_o[n]) |-> $past(tick || down[n]), clk_i,
                rst_ni)
    `SHP_ASSERT(LevelOncePerMicrosecond_A, level_change[n] && !down[n] |-> !level_moved_q[n], clk_i,
                rst_ni)
    `SHP_COVER(DownWhileCapped_C, dropping[n] && cap_level_o[n] != '0, clk_i, rst_ni)
  end
  `SHP_ASSERT_KNOWN(LevelKnown_A, cap_level_o, clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(RequestKnown_A, act_req_o, clk_i, rst_ni)
  `SHP_COVER(PeriodChange_C, period_change, clk_i, rst_ni)

endmodule
