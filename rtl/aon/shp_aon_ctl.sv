// Placeholder body: outputs tied off until the unit is written.
`include "shp_assert.svh"

module shp_aon_ctl
  import shp_pkg::*;
(
  input  logic                      ref_clk_i,
  input  logic                      aon_por_ni,
  input  logic                      aon_rst_ni,
  input  logic                      sys_clk_i,
  input  logic                      core_rst_ni,
  input  logic                      wake_pin_i,
  input  logic                      host_wake_i,
  output logic                      otp_req_o,
  output logic [OTP_ADDR_W-1:0]     otp_addr_o,
  input  logic                      otp_ack_i,
  input  logic [31:0]               otp_rdata_i,
  input  logic                      otp_err_i,
  output logic                      ro_en_o,
  output logic [RO_TRIM_W-1:0]      ro_trim_o,
  output logic [RO_DIV_W-1:0]       ro_div_o,
  input  logic                      ro_div_reloaded_i,
  output logic                      us_tick_ref_o,
  output logic                      us_tick_sys_o,
  input  logic                      bus_valid_i,
  input  aon_bus_req_t              bus_req_i,
  output logic                      bus_done_o,
  output aon_bus_rsp_t              bus_rsp_o,
  output logic                      irq_evt_o,
  output logic                      boot_release_o,
  input  logic                      cold_rst_i,
  input  logic                      warm_rst_i,
  input  logic                      mgmt_released_i,
  input  rst_cause_e                rst_cause_i,
  output rst_req_e                  sw_rst_req_o,
  output logic                      sw_rst_req_valid_o,
  output logic                      rst_wdog_cold_o,
  output logic                      rst_dbg_cold_o,
  output logic [7:0]                rst_stage_cycles_o,
  output pd_req_t                   pd_req_o,
  output req_src_e                  pd_src_o,
  input  pd_rsp_t                   pd_rsp_i,
  input  dom_vec_t                  pd_target_i,
  input  pd_state_e [NUM_DOMAINS-1:0] pd_state_i,
  input  dom_vec_t                  lpi_wake_i,
  output dom_vec_t                  idle_req_o,
  input  dom_vec_t                  idle_ack_i,
  output logic                      pll_park_o,
  input  logic                      pll_parked_i,
  input  logic                      hot_shutdown_i,
  input  logic                      hot_shutdown_done_i
);

  assign otp_req_o = '0;
  assign otp_addr_o = '0;
  assign ro_en_o = '0;
  assign ro_trim_o = '0;
  assign ro_div_o = '0;
  assign us_tick_ref_o = '0;
  assign us_tick_sys_o = '0;
  assign bus_done_o = '0;
  assign bus_rsp_o = '0;
  assign irq_evt_o = '0;
  assign boot_release_o = '0;
  assign sw_rst_req_o = RST_REQ_NONE;
  assign sw_rst_req_valid_o = '0;
  assign rst_wdog_cold_o = '0;
  assign rst_dbg_cold_o = '0;
  assign rst_stage_cycles_o = '0;
  assign pd_req_o = '0;
  assign pd_src_o = REQ_BOOT;
  assign idle_req_o = '0;
  assign pll_park_o = '0;

endmodule
