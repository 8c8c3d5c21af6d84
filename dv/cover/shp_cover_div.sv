// Cover points of a slice divider: divider changes, the throttle, droop stretching and the cap.
`include "shp_assert.svh"

module shp_cover_div
  import shp_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic [        DIV_W-1:0] div_q_i,
    input logic [        DIV_W-1:0] div_d_i,
    input logic                     stop_i,
    input logic                     throttle_i,
    input logic                     droop_i,       // asynchronous pin
    input logic                     en_i,          // sys_clk
    input logic                     droop_seen_i,  // caught and synchronized
    input logic [DROOP_LEVEL_W-1:0] level_i,
    input logic [ PCAP_LEVEL_W-1:0] cap_i,         // sys_clk
    input logic                     stretch_i,
    input logic                     hush_ack_i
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

  // LEVELS
  `SHP_COVER(Level1_C, level_i == 3'd1, clk_i, rst_ni)
  `SHP_COVER(Level2_C, level_i == 3'd2, clk_i, rst_ni)
  `SHP_COVER(Level3_C, level_i == 3'd3, clk_i, rst_ni)
  `SHP_COVER(Level4_C, level_i == 3'd4, clk_i, rst_ni)
  `SHP_COVER(Level5_C, level_i == 3'd5, clk_i, rst_ni)
  `SHP_COVER(Level6_C, level_i == 3'd6, clk_i, rst_ni)
  `SHP_COVER(Level7_C, level_i == 3'd7, clk_i, rst_ni)

  // RELEASE STEPS
  `SHP_COVER(Release7To6_C, level_i == 3'd6 && $past(level_i) == 3'd7, clk_i, rst_ni)
  `SHP_COVER(Release6To5_C, level_i == 3'd5 && $past(level_i) == 3'd6, clk_i, rst_ni)
  `SHP_COVER(Release5To4_C, level_i == 3'd4 && $past(level_i) == 3'd5, clk_i, rst_ni)
  `SHP_COVER(Release4To3_C, level_i == 3'd3 && $past(level_i) == 3'd4, clk_i, rst_ni)
  `SHP_COVER(Release3To2_C, level_i == 3'd2 && $past(level_i) == 3'd3, clk_i, rst_ni)
  `SHP_COVER(Release2To1_C, level_i == 3'd1 && $past(level_i) == 3'd2, clk_i, rst_ni)
  `SHP_COVER(Release1ToNone_C, level_i == 3'd0 && $past(level_i) == 3'd1, clk_i, rst_ni)
  `SHP_COVER(DroopInRelease_C, droop_seen_i && en_i && level_i != 3'd0 && level_i != 3'd7,
             clk_i, rst_ni)

  // DROOP BESIDE OTHER CAUSES
  `SHP_COVER(DroopWithThrottle_C, droop_seen_i && en_i && throttle_i, clk_i, rst_ni)
  `SHP_COVER(DroopAtStop_C, droop_seen_i && en_i && stop_i, clk_i, rst_ni)
  `SHP_COVER(DroopInSwitch_C, droop_seen_i && en_i && hush_ack_i, clk_i, rst_ni)
  `SHP_COVER(ShortDroop_C, $rose(droop_seen_i) && !$past(droop_i) && !$past(droop_i, 2), clk_i,
             rst_ni)
  `SHP_COVER(EnClearedInStretch_C, $fell(en_i) && level_i != 3'd0, clk_i, rst_ni)

  // CAP
  `SHP_COVER(CapDeepest_C, cap_i == 3'd7 && !stretch_i, clk_i, rst_ni)
  `SHP_COVER(CapLightest_C, cap_i == 3'd1 && !stretch_i, clk_i, rst_ni)
  `SHP_COVER(ReleaseEndsAtCap_C, $fell(stretch_i) && cap_i != 3'd0, clk_i, rst_ni)
  `SHP_COVER(DroopUnderCap_C, droop_seen_i && en_i && cap_i != 3'd0, clk_i, rst_ni)
  `SHP_COVER(CapWithThrottle_C, cap_i != 3'd0 && throttle_i, clk_i, rst_ni)
  `SHP_COVER(CapInSwitch_C, cap_i != 3'd0 && hush_ack_i, clk_i, rst_ni)
  `SHP_COVER(CapAtStop_C, cap_i != 3'd0 && stop_i, clk_i, rst_ni)

endmodule
