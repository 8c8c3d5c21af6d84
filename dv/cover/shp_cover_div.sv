// Cover points of a slice divider: each class of divider change and the throttle.
`include "shp_assert.svh"

module shp_cover_div
  import shp_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic [DIV_W-1:0] div_q_i,
    input logic [DIV_W-1:0] div_d_i,
    input logic             stop_i,
    input logic             throttle_i
);

  localparam logic [DIV_W-1:0] One = DIV_W'(1);

  logic change;

  assign change = div_d_i != div_q_i;

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_COVER(DivIntoBypass_C, change && !stop_i && div_d_i == One, clk_i, rst_ni)
  `SHP_COVER(DivOutOfBypass_C, change && !stop_i && div_q_i == One, clk_i, rst_ni)
  `SHP_COVER(DivUp_C, change && !stop_i && div_q_i != One && div_d_i > div_q_i, clk_i, rst_ni)
  `SHP_COVER(DivDown_C, change && !stop_i && div_d_i != One && div_d_i < div_q_i, clk_i, rst_ni)
  `SHP_COVER(DivWhileStopped_C, change && stop_i, clk_i, rst_ni)
  `SHP_COVER(DivThrottled_C, throttle_i, clk_i, rst_ni)

endmodule
