// Placeholder body: outputs tied off until the unit is written.
`include "shp_assert.svh"

module shp_clkgen
  import shp_pkg::*;
(
  input  logic                      ro_clk_i,
  input  logic                      ref_clk_i,
  input  logic [NUM_PLLS-1:0]       pll_clk_i,
  input  logic                      aon_rst_ni,
  input  logic                      sys_clk_i,
  input  logic                      core_rst_ni,
  input  logic [RO_DIV_W-1:0]       ro_div_i,
  output logic                      ro_div_reloaded_o,
  output logic                      ro_div_clk_o,
  input  logic                      cold_rst_i,
  output logic                      clk_boot_done_o,
  input  clk_cfg_t                  cfg_i,
  output slice_stat_t [NUM_CLOCKS-1:0] slice_stat_o,
  input  logic [NUM_SRCS-1:0]       src_fail_i,
  input  clk_vec_t                  gen_fail_i,
  input  clk_vec_t                  park_i,
  input  logic                      compute_pll_sel_i,
  input  logic                      throttle_i,
  input  dom_vec_t                  clk_stop_req_i,
  input  dom_vec_t                  clk_stop_arm_i,
  input  dom_vec_t                  dev_qacceptn_i,
  output dom_vec_t                  clk_stopped_o,
  output dom_vec_t                  clk_running_o,
  output clk_vec_t                  mon_mask_o,
  output clk_vec_t                  gen_clk_o
);

  assign ro_div_reloaded_o = '0;
  assign ro_div_clk_o = '0;
  assign clk_boot_done_o = '0;
  assign slice_stat_o = '0;
  assign clk_stopped_o = '0;
  assign clk_running_o = '0;
  assign mon_mask_o = '0;
  assign gen_clk_o = '0;

endmodule
