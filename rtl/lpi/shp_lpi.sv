// Q-Channel controllers of the 24 power domains and the cluster P-Channel ports.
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
    output logic     [NUM_CLUSTERS-1:0][ PSTATE_W-1:0] pstate_o,
    input  logic     [NUM_CLUSTERS-1:0]                paccept_i,
    input  logic     [NUM_CLUSTERS-1:0]                pdeny_i,
    input  logic     [NUM_CLUSTERS-1:0][PACTIVE_W-1:0] pactive_i
);

  // Q-CHANNELS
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
        .wake_o            (wake_o[d]),
        .timeout_evt_o     (timeout_evt_o[d]),
        .forced_evt_o      (forced_evt_o[d]),
        .qreqn_o           (qreqn_o[d]),
        .qacceptn_i        (qacceptn_i[d]),
        .qdeny_i           (qdeny_i[d]),
        .qactive_i         (qactive_i[d])
    );
  end

  assign warm_quiesce_done_o = &(~warm_quiesce_req_i | q_stopped_o);

  // P-CHANNELS
  // Held in the protocol-idle state until the P-Channel controllers are built.
  assign preq_o = '0;
  assign pstate_o = '0;

  logic unused_pchannel;
  assign unused_pchannel = ^{paccept_i, pdeny_i, pactive_i};

  // ASSERTIONS
  `SHP_ASSERT(StoppedAndRunningExclusive_A, (q_stopped_o & q_running_o) == '0, clk_i, rst_ni)
  `SHP_ASSERT(PreqIdle_A, preq_o == '0, clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(QreqnKnown_A, qreqn_o, clk_i, rst_ni)

endmodule
