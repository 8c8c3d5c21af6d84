// Q-Channel controllers of the 24 power domains and P-Channel controllers of the 8 clusters.
`include "shp_assert.svh"

module shp_lpi
  import shp_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       us_tick_i,
    input  logic     [       CNT_W-1:0]                lpi_timeout_us_i,
    input  dom_vec_t                                   q_stop_req_i,
    input  dom_vec_t                                   idle_req_i,
    input  dom_vec_t                                   warm_quiesce_req_i,
    input  dom_vec_t                                   force_i,
    input  dom_vec_t                                   rst_asserted_i,
    input  pstate_e  [NUM_CLUSTERS-1:0]                p_req_state_i,
    output logic     [NUM_CLUSTERS-1:0]                p_done_o,
    output logic     [NUM_CLUSTERS-1:0]                p_denied_o,
    output dom_vec_t                                   q_stopped_o,
    output dom_vec_t                                   q_denied_o,
    output dom_vec_t                                   q_running_o,
    output dom_vec_t                                   idle_ack_o,
    output logic                                       warm_quiesce_done_o,
    output dom_vec_t                                   wake_o,
    output dom_vec_t                                   timeout_evt_o,
    output dom_vec_t                                   forced_evt_o,
    output dom_vec_t                                   qreqn_o,
    input  dom_vec_t                                   qacceptn_i,
    input  dom_vec_t                                   qdeny_i,
    input  dom_vec_t                                   qactive_i,
    output logic     [NUM_CLUSTERS-1:0]                preq_o,
    output pstate_e  [NUM_CLUSTERS-1:0]                pstate_o,
    input  logic     [NUM_CLUSTERS-1:0]                paccept_i,
    input  logic     [NUM_CLUSTERS-1:0]                pdeny_i,
    input  logic     [NUM_CLUSTERS-1:0][PACTIVE_W-1:0] pactive_i
);

  // Q-CHANNELS
  dom_vec_t q_wake;
  dom_vec_t q_timeout_evt;
  dom_vec_t q_forced_evt;

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_qch
    shp_qch_ctl u_qch (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .us_tick_i         (us_tick_i),
        .timeout_us_i      (lpi_timeout_us_i),
        .stop_req_i        (q_stop_req_i[d]),
        .idle_req_i        (idle_req_i[d]),
        .warm_quiesce_req_i(warm_quiesce_req_i[d]),
        .force_i           (force_i[d]),
        .rst_asserted_i    (rst_asserted_i[d]),
        .stopped_o         (q_stopped_o[d]),
        .denied_o          (q_denied_o[d]),
        .running_o         (q_running_o[d]),
        .idle_ack_o        (idle_ack_o[d]),
        .wake_o            (q_wake[d]),
        .timeout_evt_o     (q_timeout_evt[d]),
        .forced_evt_o      (q_forced_evt[d]),
        .qreqn_o           (qreqn_o[d]),
        .qacceptn_i        (qacceptn_i[d]),
        .qdeny_i           (qdeny_i[d]),
        .qactive_i         (qactive_i[d])
    );
  end

  assign warm_quiesce_done_o = &(~warm_quiesce_req_i | q_stopped_o);

  // P-CHANNELS
  dom_vec_t p_wake;
  dom_vec_t p_timeout_evt;
  dom_vec_t p_forced_evt;

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_pch
    shp_pch_ctl u_pch (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .us_tick_i     (us_tick_i),
        .timeout_us_i  (lpi_timeout_us_i),
        .req_state_i   (p_req_state_i[c]),
        .force_i       (force_i[c] | warm_quiesce_req_i[c]),
        .rst_asserted_i(rst_asserted_i[c]),
        .done_o        (p_done_o[c]),
        .denied_o      (p_denied_o[c]),
        .wake_o        (p_wake[c]),
        .timeout_evt_o (p_timeout_evt[c]),
        .forced_evt_o  (p_forced_evt[c]),
        .preq_o        (preq_o[c]),
        .pstate_o      (pstate_o[c]),
        .paccept_i     (paccept_i[c]),
        .pdeny_i       (pdeny_i[c]),
        .pactive_i     (pactive_i[c])
    );
  end

  for (genvar d = NUM_CLUSTERS; d < NUM_DOMAINS; d++) begin : g_no_pch
    assign p_wake[d]        = 1'b0;
    assign p_timeout_evt[d] = 1'b0;
    assign p_forced_evt[d]  = 1'b0;
  end

  // CLUSTER EVENTS
  assign timeout_evt_o = q_timeout_evt | p_timeout_evt;
  assign forced_evt_o  = q_forced_evt | p_forced_evt;

  // WAKE LEVEL
  // The wake level crosses into ref_clk in the always-on controller, so it
  // leaves a flop. The controllers decode it from several state bits, which
  // can glitch while they settle.
  dom_vec_t wake_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_q <= '0;
    end else begin
      wake_q <= q_wake | p_wake;
    end
  end

  assign wake_o = wake_q;

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(StoppedAndRunningExclusive_A, (q_stopped_o & q_running_o) == '0, clk_i, rst_ni)
  `SHP_ASSERT(PreqLowInClusterReset_A, (preq_o & $past(rst_asserted_i[NUM_CLUSTERS-1:0])) == '0,
              clk_i, rst_ni)
  `SHP_ASSERT(WakeRegistered_A, wake_o == $past(q_wake | p_wake), clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(QreqnKnown_A, qreqn_o, clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(WakeKnown_A, wake_o, clk_i, rst_ni)

endmodule
