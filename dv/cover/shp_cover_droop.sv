// Cover points of the droop policy: counts, stuck timers, thresholds and meter masks.
`include "shp_assert.svh"

module shp_cover_droop
  import shp_pkg::*;
#(
    parameter int unsigned MaskW = 12
) (
    input logic clk_i,
    input logic rst_ni,
    input cl_vec_t caught_i,  // rising edge of the synchronized detector output
    input cl_vec_t normal_i,
    input cl_vec_t clear_i,
    input logic [NUM_CLUSTERS-1:0][DROOP_CNT_W-1:0] count_i,
    input cl_vec_t stuck_i,
    input cl_vec_t fired_i,  // STUCK raised in the running episode
    input cl_vec_t running_i,
    input logic [VCODE_W-1:0] rail_code_i,
    input logic [NUM_CLUSTERS-1:0][VCODE_W-1:0] margin_i,
    input logic [NUM_CLUSTERS-1:0][VCODE_W-1:0] thresh_d_i,
    input logic [NUM_CLUSTERS-1:0][VCODE_W-1:0] thresh_q_i,
    input logic [NUM_CLUSTERS-1:0][MaskW-1:0] left_i,  // caught-edge mask cycles left
    input cl_vec_t stretch_i
);

  cl_vec_t saturated;
  cl_vec_t thresh_down;
  cl_vec_t thresh_up;
  cl_vec_t thresh_floor;
  cl_vec_t flag_only;

  always_comb begin
    for (int n = 0; n < NUM_CLUSTERS; n++) begin
      saturated[n]    = count_i[n] == '1;
      thresh_down[n]  = thresh_d_i[n] < thresh_q_i[n];
      thresh_up[n]    = thresh_d_i[n] > thresh_q_i[n];
      thresh_floor[n] = rail_code_i < margin_i[n];
      flag_only[n]    = stretch_i[n] && left_i[n] == '0 && !caught_i[n];
    end
  end

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)

  // COUNTS
  `SHP_COVER(DroopCounted_C, |(caught_i & normal_i), clk_i, rst_ni)
  `SHP_COVER(DroopCountSaturated_C, |(caught_i & normal_i & saturated), clk_i, rst_ni)
  `SHP_COVER(DroopIgnored_C, |(caught_i & ~normal_i), clk_i, rst_ni)
  `SHP_COVER(ClearMeetsEvent_C, |(caught_i & normal_i & clear_i), clk_i, rst_ni)

  // STUCK
  `SHP_COVER(StuckSet_C, |stuck_i, clk_i, rst_ni)
  `SHP_COVER(StuckRearm_C, |(fired_i & ~running_i), clk_i, rst_ni)

  // THRESHOLDS
  `SHP_COVER(ThreshDown_C, |thresh_down, clk_i, rst_ni)
  `SHP_COVER(ThreshUp_C, |thresh_up, clk_i, rst_ni)
  `SHP_COVER(ThreshFloor_C, |thresh_floor, clk_i, rst_ni)

  // METER MASKS
  `SHP_COVER(MaskFromEdge_C, |caught_i, clk_i, rst_ni)
  `SHP_COVER(MaskFromFlag_C, |flag_only, clk_i, rst_ni)

endmodule
