// Placeholder body: outputs tied off until the unit is written.
`include "shp_assert.svh"

module shp_regs
  import shp_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      psel_i,
  input  logic                      penable_i,
  input  logic                      pwrite_i,
  input  logic [APB_ADDR_W-1:0]     paddr_i,
  input  logic [APB_DATA_W-1:0]     pwdata_i,
  input  logic [3:0]                pstrb_i,
  input  logic [2:0]                pprot_i,
  output logic                      pready_o,
  output logic [APB_DATA_W-1:0]     prdata_o,
  output logic                      pslverr_o,
  output pd_cfg_t                   pd_cfg_o,
  input  pd_stat_t                  pd_stat_i,
  input  dom_vec_t                  pd_deny_evt_i,
  input  dom_vec_t                  pd_timeout_evt_i,
  output clk_cfg_t                  clk_cfg_o,
  input  slice_stat_t [NUM_CLOCKS-1:0] slice_stat_i,
  output mon_cfg_t                  mon_cfg_o,
  input  mon_stat_t                 mon_stat_i,
  output dvfs_cfg_t                 dvfs_cfg_o,
  input  dvfs_stat_t                dvfs_stat_i,
  output therm_cfg_t                therm_cfg_o,
  input  therm_stat_t               therm_stat_i,
  output logic                      aon_valid_o,
  output aon_bus_req_t              aon_req_o,
  input  logic                      aon_done_i,
  input  aon_bus_rsp_t              aon_rsp_i,
  input  logic                      aon_irq_evt_i,
  output logic                      irq_o
);

  assign pready_o = '0;
  assign prdata_o = '0;
  assign pslverr_o = '0;
  assign pd_cfg_o = '0;
  assign clk_cfg_o = '0;
  assign mon_cfg_o = '0;
  assign dvfs_cfg_o = '0;
  assign therm_cfg_o = '0;
  assign aon_valid_o = '0;
  assign aon_req_o = '0;
  assign irq_o = '0;

endmodule
