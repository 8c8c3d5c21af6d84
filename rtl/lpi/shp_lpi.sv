// Placeholder body: outputs tied off until the unit is written.
`include "shp_assert.svh"

module shp_lpi
  import shp_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      us_tick_i,
  input  logic [CNT_W-1:0]          lpi_timeout_us_i,
  input  dom_vec_t                  q_stop_req_i,
  input  dom_vec_t                  idle_req_i,
  input  dom_vec_t                  warm_quiesce_req_i,
  input  dom_vec_t                  force_i,
  input  dom_vec_t                  rst_asserted_i,
  output dom_vec_t                  q_stopped_o,
  output dom_vec_t                  q_denied_o,
  output dom_vec_t                  q_running_o,
  output dom_vec_t                  idle_ack_o,
  output logic                      warm_quiesce_done_o,
  output dom_vec_t                  wake_o,
  output dom_vec_t                  timeout_evt_o,
  output dom_vec_t                  forced_evt_o,
  output dom_vec_t                  qreqn_o,
  input  dom_vec_t                  qacceptn_i,
  input  dom_vec_t                  qdeny_i,
  input  dom_vec_t                  qactive_i,
  output logic [NUM_CLUSTERS-1:0]   preq_o,
  output logic [NUM_CLUSTERS-1:0][PSTATE_W-1:0] pstate_o,
  input  logic [NUM_CLUSTERS-1:0]   paccept_i,
  input  logic [NUM_CLUSTERS-1:0]   pdeny_i,
  input  logic [NUM_CLUSTERS-1:0][PACTIVE_W-1:0] pactive_i
);

  assign q_stopped_o = '0;
  assign q_denied_o = '0;
  assign q_running_o = '0;
  assign idle_ack_o = '0;
  assign warm_quiesce_done_o = '0;
  assign wake_o = '0;
  assign timeout_evt_o = '0;
  assign forced_evt_o = '0;
  assign qreqn_o = '0;
  assign preq_o = '0;
  assign pstate_o = '0;

endmodule
