// Placeholder body: outputs tied off until the unit is written.
`include "shp_assert.svh"

module shp_rst
  import shp_pkg::*;
(
  input  logic                      ref_clk_i,
  input  logic                      sys_clk_i,
  input  clk_vec_t                  gen_clk_i,
  input  logic                      por_ni,
  input  logic                      brownout_i,
  input  logic                      wdog_req_i,
  input  logic                      dbg_req_i,
  input  logic                      therm_rst_i,
  input  rst_req_e                  sw_rst_req_i,
  input  logic                      sw_rst_req_valid_i,
  input  logic                      wdog_cold_i,
  input  logic                      dbg_cold_i,
  input  logic [7:0]                stage_cycles_i,
  input  logic                      boot_release_i,
  input  logic                      ro_div_reloaded_i,
  input  logic                      clk_boot_done_i,
  input  dom_vec_t                  soft_rst_hold_i,
  input  dom_vec_t                  powering_up_i,
  input  pd_state_e [NUM_DOMAINS-1:0] pd_state_i,
  input  dom_vec_t                  clk_running_i,
  output dom_vec_t                  warm_quiesce_req_o,
  input  logic                      warm_quiesce_done_i,
  output logic                      aon_por_no,
  output logic                      aon_rst_no,
  output logic                      core_rst_no,
  output rst_vec_t                  rst_no,
  output dom_vec_t                  rst_released_o,
  output dom_vec_t                  rst_asserted_o,
  output rst_cause_e                rst_cause_o,
  output logic                      cold_rst_o,
  output logic                      warm_rst_o,
  output logic                      mgmt_released_o
);

  assign warm_quiesce_req_o = '0;
  assign aon_por_no = '0;
  assign aon_rst_no = '0;
  assign core_rst_no = '0;
  assign rst_no = '0;
  assign rst_released_o = '0;
  assign rst_asserted_o = '0;
  assign rst_cause_o = CAUSE_POR;
  assign cold_rst_o = '0;
  assign warm_rst_o = '0;
  assign mgmt_released_o = '0;

endmodule
