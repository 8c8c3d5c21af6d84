// Placeholder body: outputs tied off until the unit is written.
`include "shp_assert.svh"

module shp_therm
  import shp_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      us_tick_i,
  input  therm_cfg_t                cfg_i,
  output therm_stat_t               stat_o,
  input  logic [NUM_SENSORS-1:0][TEMP_W-1:0] tsens_code_i,
  input  logic [NUM_SENSORS-1:0]    tsens_valid_i,
  output logic [NUM_RAILS-1:0][OPP_W-1:0] cap_o,
  output logic                      throttle_o,
  output logic                      hot_shutdown_o,
  output logic                      therm_rst_o
);

  assign stat_o = '0;
  assign cap_o = '0;
  assign throttle_o = '0;
  assign hot_shutdown_o = '0;
  assign therm_rst_o = '0;

endmodule
