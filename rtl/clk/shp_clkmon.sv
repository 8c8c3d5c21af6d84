// Placeholder body: outputs tied off until the unit is written.
`include "shp_assert.svh"

module shp_clkmon
  import shp_pkg::*;
(
  input  logic                      ref_clk_i,
  input  logic                      aon_rst_ni,
  input  logic                      sys_clk_i,
  input  logic                      core_rst_ni,
  input  logic                      ro_div_clk_i,
  input  logic [NUM_PLLS-1:0]       pll_clk_i,
  input  clk_vec_t                  gen_clk_i,
  input  mon_cfg_t                  cfg_i,
  output mon_stat_t                 stat_o,
  input  slice_stat_t [NUM_CLOCKS-1:0] slice_stat_i,
  input  clk_vec_t                  gen_mask_i,
  input  logic [NUM_SRCS-1:0]       src_mask_i,
  input  logic [NUM_PLLS-1:0][METER_CNT_W-1:0] pll_lo_i,
  input  logic [NUM_PLLS-1:0][METER_CNT_W-1:0] pll_hi_i,
  output logic [NUM_SRCS-1:0]       src_fail_o,
  output clk_vec_t                  gen_fail_o
);

  assign stat_o = '0;
  assign src_fail_o = '0;
  assign gen_fail_o = '0;

endmodule
