// Placeholder body: outputs tied off until the unit is written.
`include "shp_assert.svh"

module shp_pd_sched
  import shp_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  pd_req_t                   fw_req_i,
  output pd_rsp_t                   fw_rsp_o,
  input  pd_req_t                   aon_req_i,
  input  req_src_e                  aon_src_i,
  output pd_rsp_t                   aon_rsp_o,
  input  logic                      hot_shutdown_i,
  output logic                      hot_shutdown_done_o,
  input  logic [2:0]                rush_limit_i,
  input  pd_state_e [NUM_DOMAINS-1:0] state_i,
  input  dom_vec_t                  token_hold_i,
  output dom_vec_t                  target_o,
  output dom_vec_t                  token_o,
  output dom_vec_t                  children_off_o,
  output dom_vec_t                  parents_normal_o,
  output dom_vec_t                  hold_off_o,
  output dom_vec_t                  force_o,
  output logic                      err_evt_o,
  output pd_err_evt_t               err_o
);

  assign fw_rsp_o = '0;
  assign aon_rsp_o = '0;
  assign hot_shutdown_done_o = '0;
  assign target_o = '0;
  assign token_o = '0;
  assign children_off_o = '0;
  assign parents_normal_o = '0;
  assign hold_off_o = '0;
  assign force_o = '0;
  assign err_evt_o = '0;
  assign err_o = '0;

endmodule
