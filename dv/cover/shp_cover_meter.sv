// Cover points of one frequency meter: each verdict of a window.
`include "shp_assert.svh"

module shp_cover_meter (
    input logic clk_i,
    input logic rst_ni,
    input logic result_i,        // a window result reaches the check
    input logic enable_i,
    input logic masked_i,
    input logic zero_i,
    input logic saturated_i,
    input logic out_of_range_i,
    input logic range_prev_i,
    input logic fail_evt_i,
    input logic fail_clr_i
);

  logic checked;

  assign checked = result_i && enable_i && !masked_i;

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_COVER(MeterInRange_C, checked && !zero_i && !out_of_range_i, clk_i, rst_ni)
  `SHP_COVER(MeterOutOfRangeOnce_C, checked && !zero_i && out_of_range_i && !range_prev_i, clk_i,
             rst_ni)
  `SHP_COVER(MeterOutOfRangeFail_C, checked && !zero_i && out_of_range_i && range_prev_i, clk_i,
             rst_ni)
  `SHP_COVER(MeterSaturated_C, checked && saturated_i, clk_i, rst_ni)
  `SHP_COVER(MeterLost_C, checked && zero_i, clk_i, rst_ni)
  `SHP_COVER(MeterMasked_C, result_i && enable_i && masked_i, clk_i, rst_ni)
  `SHP_COVER(MeterFailEvent_C, fail_evt_i, clk_i, rst_ni)
  `SHP_COVER(MeterFailCleared_C, fail_clr_i, clk_i, rst_ni)

endmodule
