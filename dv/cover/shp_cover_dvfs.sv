// Cover points of one DVFS rail: raise and lower of each rail, each abort cause and trim steps.
`include "shp_assert.svh"

module shp_cover_dvfs
  import shp_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input rail_e     rail_i,
    input logic      finish_i,      // a transition ends without an error
    input opp_idx_t  dst_i,
    input opp_idx_t  cur_i,
    input logic      err_evt_i,
    input dvfs_err_t err_i,
    input logic      trim_start_i,  // a trim step starts
    input logic      pending_i      // a transition waits
);

  logic raise;
  logic lower;

  assign raise = finish_i && dst_i > cur_i;
  assign lower = finish_i && dst_i < cur_i;

  // RAISE AND LOWER
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_COVER(ComputeRaise_C, raise && rail_i == RAIL_COMPUTE, clk_i, rst_ni)
  `SHP_COVER(ComputeLower_C, lower && rail_i == RAIL_COMPUTE, clk_i, rst_ni)
  `SHP_COVER(NocRaise_C, raise && rail_i == RAIL_NOC, clk_i, rst_ni)
  `SHP_COVER(NocLower_C, lower && rail_i == RAIL_NOC, clk_i, rst_ni)
  `SHP_COVER(SocRaise_C, raise && rail_i == RAIL_SOC, clk_i, rst_ni)
  `SHP_COVER(SocLower_C, lower && rail_i == RAIL_SOC, clk_i, rst_ni)

  // ABORTS
  `SHP_COVER(AbortSwitchTimeout_C, err_evt_i && err_i.switch_timeout, clk_i, rst_ni)
  `SHP_COVER(AbortLockTimeout_C, err_evt_i && err_i.lock_timeout, clk_i, rst_ni)
  `SHP_COVER(AbortLockLost_C, err_evt_i && err_i.lock_lost, clk_i, rst_ni)
  `SHP_COVER(AbortVregTimeout_C, err_evt_i && err_i.vreg_timeout, clk_i, rst_ni)
  `SHP_COVER(AbortRefused_C, err_evt_i && err_i.refused, clk_i, rst_ni)

  // TRIM STEPS
  `SHP_COVER(TrimStep_C, trim_start_i, clk_i, rst_ni)
  `SHP_COVER(TrimUpAhead_C, trim_start_i && pending_i, clk_i, rst_ni)

  // A refusal raises REFUSED and every abort raises its cause, so no error event is empty
  `SHP_ASSERT(ErrorHasFlag_A, err_evt_i |-> err_i != '0, clk_i, rst_ni)

endmodule
