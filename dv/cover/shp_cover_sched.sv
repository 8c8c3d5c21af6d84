// Cover points of the power scheduler: each refusal and the held-off report.
`include "shp_assert.svh"

module shp_cover_sched (
    input logic clk_i,
    input logic rst_ni,
    input logic fw_picked_i,
    input logic any_picked_i,
    input logic mode_busy_i,
    input logic hot_shutdown_i,
    input logic reject_i,
    input logic refuse_i,
    input logic dep_fail_i,
    input logic aon_port_i,
    input logic held_report_i
);

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_COVER(RefuseModeBusy_C, fw_picked_i && mode_busy_i && !hot_shutdown_i, clk_i, rst_ni)
  `SHP_COVER(RefuseHotShutdown_C, any_picked_i && hot_shutdown_i, clk_i, rst_ni)
  `SHP_COVER(RefuseParent_C, reject_i && !refuse_i && dep_fail_i && !aon_port_i, clk_i, rst_ni)
  `SHP_COVER(RefuseParentBoot_C, reject_i && !refuse_i && dep_fail_i && aon_port_i, clk_i, rst_ni)
  `SHP_COVER(RefuseState_C, reject_i && !refuse_i && !dep_fail_i && !aon_port_i, clk_i, rst_ni)
  `SHP_COVER(RefuseStateMode_C, reject_i && !refuse_i && !dep_fail_i && aon_port_i, clk_i, rst_ni)
  `SHP_COVER(HeldOffReport_C, held_report_i, clk_i, rst_ni)

endmodule
