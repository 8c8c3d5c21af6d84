// Placeholder body: outputs tied off until the unit is written.
`include "shp_assert.svh"

module shp_dvfs
  import shp_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      us_tick_i,
  input  dvfs_cfg_t                 cfg_i,
  output dvfs_stat_t                stat_o,
  input  logic [NUM_RAILS-1:0][OPP_W-1:0] therm_cap_i,
  input  slice_stat_t [NUM_CLOCKS-1:0] slice_stat_i,
  output clk_vec_t                  park_o,
  output logic                      compute_pll_sel_o,
  output logic [NUM_SRCS-1:0]       src_mask_o,
  output logic [NUM_PLLS-1:0][METER_CNT_W-1:0] pll_lo_o,
  output logic [NUM_PLLS-1:0][METER_CNT_W-1:0] pll_hi_o,
  input  logic                      aon_park_i,
  output logic                      aon_parked_o,
  output logic [NUM_PLLS-1:0]       pll_en_o,
  output pll_cfg_t [NUM_PLLS-1:0]   pll_cfg_o,
  input  logic [NUM_PLLS-1:0]       pll_lock_i,
  output logic [NUM_RAILS-1:0][VCODE_W-1:0] vreg_code_o,
  output logic [NUM_RAILS-1:0]      vreg_req_o,
  input  logic [NUM_RAILS-1:0]      vreg_ack_i
);

  assign stat_o = '0;
  assign park_o = '0;
  assign compute_pll_sel_o = '0;
  assign src_mask_o = '0;
  assign pll_lo_o = '0;
  assign pll_hi_o = '0;
  assign aon_parked_o = '0;
  assign pll_en_o = '0;
  assign pll_cfg_o = '0;
  assign vreg_code_o = '0;
  assign vreg_req_o = '0;

endmodule
