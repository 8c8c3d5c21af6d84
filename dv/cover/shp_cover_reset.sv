// Cover points of the reset sources, the wake sources and the resets of the two clock domains.
`include "shp_assert.svh"

module shp_cover_reset
  import shp_pkg::*;
(
    input logic       ref_clk_i,
    input logic       sys_clk_i,
    input logic       por_ni,
    input logic       aon_rst_ni,
    input logic       core_rst_ni,
    input rst_cause_e cause_q_i,
    input rst_cause_e cause_d_i,
    input logic       core_release_i,
    input logic       cold_rst_i,
    input logic       warm_req_i,
    input logic [WAKE_SRC_NUM-1:0] wake_counted_i,
    input logic       wake_record_i,
    input logic       apb_sel_i,
    input logic       aon_bus_valid_i
);

  // RESET CAUSES
  logic release_q;
  logic cause_load;

  always_ff @(posedge ref_clk_i) release_q <= core_release_i;

  assign cause_load = cause_d_i != cause_q_i;

  `SHP_ASSERT_DOMAIN(ref_clk_i, por_ni)
  `SHP_ASSERT_DOMAIN(ref_clk_i, aon_rst_ni)
  `SHP_ASSERT_DOMAIN(sys_clk_i, aon_rst_ni)
  `SHP_COVER(CausePor_C, !release_q && core_release_i && cause_q_i == CAUSE_POR, ref_clk_i, por_ni)
  `SHP_COVER(CauseBrownout_C, cause_load && cause_d_i == CAUSE_BROWNOUT, ref_clk_i, por_ni)
  `SHP_COVER(CauseWatchdog_C, cause_load && cause_d_i == CAUSE_WDOG, ref_clk_i, por_ni)
  `SHP_COVER(CauseSoftware_C, cause_load && cause_d_i == CAUSE_SW, ref_clk_i, por_ni)
  `SHP_COVER(CauseDebug_C, cause_load && cause_d_i == CAUSE_DEBUG, ref_clk_i, por_ni)
  `SHP_COVER(CauseThermal_C, cause_load && cause_d_i == CAUSE_THERMAL, ref_clk_i, por_ni)
  `SHP_COVER(ColdReset_C, cold_rst_i, ref_clk_i, por_ni)
  `SHP_COVER(WarmReset_C, warm_req_i, ref_clk_i, por_ni)

  // BROWNOUT NARROWER THAN A REFERENCE PERIOD
  // The brownout pin is not bound here, so the pulse is read from the always-on reset. That
  // reset releases at the second ref edge after the pin falls, so a brownout that no ref edge
  // saw high holds it for exactly two samples, and one that spans an edge for three or more.
  // POR is told apart by its own pin at the fall.
  logic       aon_by_brownout_q;
  logic [1:0] aon_low_samples_q;

  always_ff @(negedge aon_rst_ni) aon_by_brownout_q <= por_ni;

  always_ff @(posedge ref_clk_i) begin
    if (aon_rst_ni) aon_low_samples_q <= '0;
    else if (aon_low_samples_q != 2'd3) aon_low_samples_q <= aon_low_samples_q + 2'd1;
  end

  `SHP_COVER(BrownoutNarrow_C, aon_rst_ni && aon_low_samples_q == 2'd2 && aon_by_brownout_q,
             ref_clk_i, por_ni)

  // WAKE SOURCES
  `SHP_COVER(WakePin_C, wake_record_i && wake_counted_i[WAKE_SRC_PIN], ref_clk_i, aon_rst_ni)
  `SHP_COVER(WakeHost_C, wake_record_i && wake_counted_i[WAKE_SRC_HOST], ref_clk_i, aon_rst_ni)
  `SHP_COVER(WakeTimer_C, wake_record_i && wake_counted_i[WAKE_SRC_TIMER], ref_clk_i, aon_rst_ni)
  `SHP_COVER(WakeDevice_C, wake_record_i && wake_counted_i[WAKE_SRC_DEVICE], ref_clk_i,
             aon_rst_ni)

  // CLOCK DOMAIN RESETS IN TRAFFIC
  // The always-on domain is watched from the POR pin, the sys_clk domain from the always-on reset.
  // The window request is a sys_clk flop under the core reset, which the always-on reset clears
  // at once, so the request is taken from the reference edge before the reset.
  logic aon_rst_q;
  logic core_rst_q;
  logic aon_valid_q;

  always_ff @(posedge ref_clk_i) aon_rst_q <= aon_rst_ni;
  always_ff @(posedge ref_clk_i) aon_valid_q <= aon_bus_valid_i;
  always_ff @(posedge sys_clk_i) core_rst_q <= core_rst_ni;

  // No window access can cross while the core is held after the always-on reset, so the first
  // access after it is the first window request of a transfer presented at the core release.
  logic aon_first_q;
  logic sel_at_release_q;

  always_ff @(posedge sys_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      aon_first_q      <= 1'b1;
      sel_at_release_q <= 1'b0;
    end else begin
      if (!core_rst_q && core_rst_ni) sel_at_release_q <= apb_sel_i;
      if (aon_bus_valid_i) aon_first_q <= 1'b0;
    end
  end

  `SHP_COVER(AonResetInTraffic_C, aon_rst_q && !aon_rst_ni && aon_valid_q, ref_clk_i, por_ni)
  `SHP_COVER(AonAccessAfterReset_C, aon_first_q && sel_at_release_q && aon_bus_valid_i, sys_clk_i,
             aon_rst_ni)
  `SHP_COVER(CoreResetInTraffic_C, core_rst_q && !core_rst_ni && apb_sel_i, sys_clk_i, aon_rst_ni)
  `SHP_COVER(CoreAccessAfterReset_C, !core_rst_q && core_rst_ni && apb_sel_i, sys_clk_i,
             aon_rst_ni)

endmodule
