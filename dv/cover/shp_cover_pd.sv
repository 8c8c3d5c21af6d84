// Cover points of one domain controller: every state, every cancel point and a target met in SAVE.
`include "shp_assert.svh"

module shp_cover_pd
  import shp_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input pd_state_e state_q,
    input pd_state_e state_d,
    input logic      live_q,
    input logic      target_on_i
);

  pd_state_e state_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_prev_q <= PD_OFF;
    end else begin
      state_prev_q <= state_q;
    end
  end

  // STATES
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_COVER(StateOff_C, state_q == PD_OFF, clk_i, rst_ni)
  `SHP_COVER(StateTrickle_C, state_q == PD_TRICKLE, clk_i, rst_ni)
  `SHP_COVER(StateMain_C, state_q == PD_MAIN, clk_i, rst_ni)
  `SHP_COVER(StateWtgood_C, state_q == PD_WTGOOD, clk_i, rst_ni)
  `SHP_COVER(StateIsoOff_C, state_q == PD_ISO_OFF, clk_i, rst_ni)
  `SHP_COVER(StateReset_C, state_q == PD_RESET, clk_i, rst_ni)
  `SHP_COVER(StateRestore_C, state_q == PD_RESTORE, clk_i, rst_ni)
  `SHP_COVER(StateNormal_C, state_q == PD_NORMAL, clk_i, rst_ni)
  `SHP_COVER(StateQuiesce_C, state_q == PD_QUIESCE, clk_i, rst_ni)
  `SHP_COVER(StateClkStop_C, state_q == PD_CLK_STOP, clk_i, rst_ni)
  `SHP_COVER(StateIsoEn_C, state_q == PD_ISO_EN, clk_i, rst_ni)
  `SHP_COVER(StateSave_C, state_q == PD_SAVE, clk_i, rst_ni)
  `SHP_COVER(StatePoweroff_C, state_q == PD_POWEROFF, clk_i, rst_ni)
  `SHP_COVER(StateFault_C, state_q == PD_FAULT, clk_i, rst_ni)

  // CANCEL POINTS
  `SHP_COVER(CancelTrickle_C, state_q == PD_TRICKLE && state_d == PD_POWEROFF, clk_i, rst_ni)
  `SHP_COVER(CancelMain_C, state_q == PD_MAIN && state_d == PD_POWEROFF, clk_i, rst_ni)
  `SHP_COVER(CancelWtgood_C, state_q == PD_WTGOOD && state_d == PD_CLK_STOP, clk_i, rst_ni)
  `SHP_COVER(CancelQuiesce_C, state_q == PD_QUIESCE && state_d == PD_NORMAL && target_on_i,
             clk_i, rst_ni)
  `SHP_COVER(CancelClkStop_C, state_q == PD_CLK_STOP && state_d == PD_ISO_OFF, clk_i, rst_ni)
  `SHP_COVER(CancelIsoEn_C, state_q == PD_ISO_EN && state_d == PD_ISO_OFF, clk_i, rst_ni)
  `SHP_COVER(CancelSave_C, state_q == PD_SAVE && state_d == PD_ISO_OFF, clk_i, rst_ni)
  `SHP_COVER(CancelFault_C, state_q == PD_FAULT && state_d == PD_OFF, clk_i, rst_ni)
  `SHP_COVER(SaveTargetOn_C, state_q == PD_SAVE && live_q && target_on_i, clk_i, rst_ni)
  `SHP_COVER(SaveFirstTargetOn_C, state_q == PD_SAVE && state_prev_q != PD_SAVE && live_q && target_on_i,
             clk_i, rst_ni)
  `SHP_COVER(CancelledUpStopped_C, state_q == PD_CLK_STOP && !live_q && state_d == PD_ISO_EN, clk_i,
             rst_ni)

endmodule
