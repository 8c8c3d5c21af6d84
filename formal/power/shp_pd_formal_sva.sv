// Concurrent assertions of the power harness properties, bound into the power harness.
`include "shp_assert.svh"

module shp_pd_formal_sva
  import shp_pkg::*;
#(
    parameter int unsigned                     N             = 4,
    parameter int unsigned                     PwrgoodCycles = 3,
    parameter logic        [N-1:0][N-1:0] Parents       = '0
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input pd_state_e [N-1:0]    state_i,
    input logic      [N-1:0]    trickle_en_i,
    input logic      [N-1:0]    main_en_i,
    input logic      [N-1:0]    iso_en_i,
    input logic      [N-1:0]    soft_rst_hold_i,
    input logic      [N-1:0]    clk_stop_req_i,
    input logic      [N-1:0]    ret_save_i,
    input logic      [N-1:0]    ret_restore_i,
    input sram_pm_e  [N-1:0]    sram_pm_i,
    input logic      [N-1:0]    powering_up_i,
    input logic      [N-1:0]    trim_hold_i,
    input logic      [N-1:0]    trim_fault_i,
    input logic      [N-1:0]    main_ack_i,
    input logic      [N-1:0]    q_stopped_i,
    input logic      [N-1:0]    clk_stopped_i,
    input logic      [N-1:0]    clk_running_i,
    input logic      [N-1:0]    rst_released_i,
    input logic      [N-1:0]    token_i,
    input logic      [N-1:0]    token_hold_i,
    input req_src_e  [N-1:0]    dom_src_i,
    input logic      [    2:0]  rush_limit_i,
    input logic                 fw_valid_i,
    input logic                 fw_done_i,
    input logic                 aon_valid_i,
    input logic                 aon_done_i
);

  function automatic logic [2:0] ones(logic [N-1:0] vec);
    logic [2:0] count;
    count = '0;
    for (int unsigned d = 0; d < N; d++) begin
      count = count + 3'(vec[d]);
    end
    return count;
  endfunction

  // SHUTDOWN AND POWER-UP ORDER
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  for (genvar d = 0; d < N; d++) begin : g_dom
    // Cycles since the main ack, through a copy of the controller's synchronizer, reached the
    // controller with the main switch on
    logic       ack_meta_q;
    logic       ack_sync_q;
    logic       seen_q;
    logic [3:0] good_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ack_meta_q <= 1'b0;
        ack_sync_q <= 1'b0;
        seen_q     <= 1'b0;
        good_q     <= '0;
      end else begin
        ack_meta_q <= main_ack_i[d];
        ack_sync_q <= ack_meta_q;
        if (!main_en_i[d]) begin
          seen_q <= 1'b0;
          good_q <= '0;
        end else if (seen_q || ack_sync_q) begin
          seen_q <= 1'b1;
          good_q <= (good_q == 4'hF) ? good_q : good_q + 4'd1;
        end
      end
    end

    logic parents_normal;

    always_comb begin
      parents_normal = 1'b1;
      for (int unsigned p = 0; p < N; p++) begin
        if (Parents[d][p] && state_i[p] != PD_NORMAL) begin
          parents_normal = 1'b0;
        end
      end
    end

    `SHP_ASSERT(ClockStopAfterQuiesceAck_A,
                $rose(clk_stop_req_i[d]) && $past(state_i[d] == PD_QUIESCE) |-> $past(q_stopped_i[d]),
                clk_i, rst_ni)
    `SHP_ASSERT(IsolateAfterClockStopped_A,
                $rose(iso_en_i[d]) && main_en_i[d] |-> clk_stop_req_i[d] && $past(clk_stopped_i[d]),
                clk_i, rst_ni)
    `SHP_ASSERT(SaveIsolatedAndStopped_A, ret_save_i[d] |-> iso_en_i[d] && clk_stop_req_i[d], clk_i,
                rst_ni)
    `SHP_ASSERT(SwitchOffLast_A,
                $fell(main_en_i[d]) |-> iso_en_i[d] && soft_rst_hold_i[d] && clk_stop_req_i[d],
                clk_i, rst_ni)
    `SHP_ASSERT(TrickleOffAfterMain_A, $fell(trickle_en_i[d]) |-> !main_en_i[d], clk_i, rst_ni)
    `SHP_ASSERT(IsolatedUntilPowerGood_A,
                !iso_en_i[d] |-> main_en_i[d] && good_q >= 4'(PwrgoodCycles), clk_i, rst_ni)
    `SHP_ASSERT(ReleaseAfterIsolationAndClocks_A,
                $fell(soft_rst_hold_i[d]) && powering_up_i[d]
                |-> !iso_en_i[d] && (($past(clk_running_i[d]) && !clk_stop_req_i[d])
                                     || ($past(clk_stopped_i[d]) && clk_stop_req_i[d])),
                clk_i, rst_ni)
    `SHP_ASSERT(RestoreGatedOutOfReset_A,
                ret_restore_i[d] |-> clk_stop_req_i[d] && !soft_rst_hold_i[d], clk_i, rst_ni)
    `SHP_ASSERT(MainAfterTrickle_A, main_en_i[d] |-> trickle_en_i[d], clk_i, rst_ni)
    `SHP_ASSERT(IsolatedUnlessParentsNormal_A, !iso_en_i[d] |-> parents_normal, clk_i, rst_ni)
    `SHP_ASSERT(FaultParkedSafe_A,
                state_i[d] == PD_FAULT |-> !trickle_en_i[d] && !main_en_i[d] && iso_en_i[d]
                                           && soft_rst_hold_i[d] && clk_stop_req_i[d],
                clk_i, rst_ni)
    `SHP_ASSERT(NoReleaseUnderTrimHold_A, $fell(soft_rst_hold_i[d]) |-> !$past(trim_hold_i[d]),
                clk_i, rst_ni)
    `SHP_ASSERT(TrimTimeoutEndsWait_A,
                state_i[d] == PD_RESET && soft_rst_hold_i[d] && trim_hold_i[d] && trim_fault_i[d]
                |=> state_i[d] == PD_CLK_STOP,
                clk_i, rst_ni)
    `SHP_ASSERT(UnwindNotHeld_A,
                state_i[d] == PD_RESET && !powering_up_i[d] |-> !soft_rst_hold_i[d], clk_i, rst_ni)
    `SHP_ASSERT(SavePulseTwoCycles_A, $fell(ret_save_i[d]) |-> $past(ret_save_i[d], 2), clk_i,
                rst_ni)
    `SHP_ASSERT(SavePulseEnds_A, ret_save_i[d] && $past(ret_save_i[d]) |-> !$past(ret_save_i[d], 2),
                clk_i, rst_ni)
    `SHP_ASSERT(RestorePulseTwoCycles_A, $fell(ret_restore_i[d]) |-> $past(ret_restore_i[d], 2),
                clk_i, rst_ni)
    `SHP_ASSERT(RestorePulseEnds_A,
                ret_restore_i[d] && $past(ret_restore_i[d]) |-> !$past(ret_restore_i[d], 2), clk_i,
                rst_ni)
    `SHP_ASSERT(SaveOnlyInSave_A, ret_save_i[d] |-> state_i[d] == PD_SAVE, clk_i, rst_ni)
    `SHP_ASSERT(RestoreIsRestoreState_A, ret_restore_i[d] == (state_i[d] == PD_RESTORE), clk_i,
                rst_ni)
    `SHP_ASSERT(SaveRestoreAtMostTwo_A,
                state_i[d] inside {PD_SAVE, PD_RESTORE} && $past(state_i[d]) == state_i[d]
                |-> $past(state_i[d], 2) != state_i[d], clk_i, rst_ni)
    `SHP_ASSERT(IsoEnPoweroffOneCycle_A,
                state_i[d] inside {PD_ISO_EN, PD_POWEROFF} |-> $past(state_i[d]) != state_i[d],
                clk_i, rst_ni)
    `SHP_ASSERT(ShortSaveMakesNoSave_A,
                $past(state_i[d]) == PD_SAVE && state_i[d] != PD_SAVE && $past(state_i[d], 2) != PD_SAVE
                |-> !$past(ret_save_i[d]), clk_i, rst_ni)
    `SHP_ASSERT(RestoreTwoCycles_A,
                $past(state_i[d]) == PD_RESTORE && state_i[d] != PD_RESTORE
                |-> $past(state_i[d], 2) == PD_RESTORE, clk_i, rst_ni)
    `SHP_ASSERT(SramPinsAtEntries_A,
                sram_pm_i[d] != $past(sram_pm_i[d])
                |-> state_i[d] != $past(state_i[d])
                    && state_i[d] inside {PD_SAVE, PD_POWEROFF, PD_RESET, PD_FAULT, PD_ISO_OFF},
                clk_i, rst_ni)
    `SHP_ASSERT(HoldReleasedInReset_A, $fell(soft_rst_hold_i[d]) |-> state_i[d] == PD_RESET, clk_i,
                rst_ni)
    `SHP_ASSERT(HoldAssertedAtSwitchOff_A,
                $rose(soft_rst_hold_i[d]) |-> state_i[d] inside {PD_POWEROFF, PD_OFF, PD_FAULT},
                clk_i, rst_ni)
    `SHP_ASSERT(SramOffOnlyInReset_A, sram_pm_i[d] == SRAM_OFF |-> soft_rst_hold_i[d], clk_i,
                rst_ni)
    `SHP_ASSERT(UnwindLeavesReset_A,
                state_i[d] == PD_RESET && !powering_up_i[d] && rst_released_i[d]
                |=> state_i[d] == PD_RESTORE || state_i[d] == PD_NORMAL,
                clk_i, rst_ni)
  end

  // RUSH BUDGET
  logic [N-1:0] fw_src;
  logic [N-1:0] new_grant;
  logic [N-1:0] token_q;
  logic [  2:0] limit_q;  // limit of the previous cycle, at least 1 and at most 4

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q <= '0;
      limit_q <= 3'd1;
    end else begin
      token_q <= token_i;
      limit_q <= (rush_limit_i == 3'd0) ? 3'd1 : (rush_limit_i > 3'd4) ? 3'd4 : rush_limit_i;
    end
  end

  always_comb begin
    for (int unsigned d = 0; d < N; d++) begin
      fw_src[d] = dom_src_i[d] == REQ_FW;
    end
  end

  assign new_grant = token_i & ~token_q;

  `SHP_ASSERT(OneGrantPerCycle_A, $onehot0(new_grant), clk_i, rst_ni)
  `SHP_ASSERT(GrantBelowLimit_A,
              new_grant != '0 |-> ones(token_q) < limit_q, clk_i, rst_ni)
  `SHP_ASSERT(NoFirmwareGrantAtZero_A, $past(rush_limit_i) == 3'd0 |-> (new_grant & fw_src) == '0,
              clk_i, rst_ni)
  `SHP_ASSERT(RampOnToken_A, (token_hold_i & ~token_i) == '0, clk_i, rst_ni)

  // RUSH_LIMIT held at 2 since reset
  logic limit_two_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_two_q <= 1'b1;
    end else if (rush_limit_i != 3'd2) begin
      limit_two_q <= 1'b0;
    end
  end

  `SHP_ASSERT(TwoRampsAtLimitTwo_A,
              limit_two_q && rush_limit_i == 3'd2 |-> ones(token_hold_i) <= 3'd2 && ones(token_i) <= 3'd2,
              clk_i, rst_ni)

  // REQUEST ANSWERED
  logic [4:0] fw_wait_q;
  logic [4:0] aon_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_wait_q  <= '0;
      aon_wait_q <= '0;
    end else begin
      fw_wait_q  <= (fw_valid_i && !fw_done_i && fw_wait_q != 5'h1F) ? fw_wait_q + 5'd1 : '0;
      aon_wait_q <= (aon_valid_i && !aon_done_i && aon_wait_q != 5'h1F) ? aon_wait_q + 5'd1 : '0;
    end
  end

  `SHP_ASSERT(RequestAnsweredIn15_A, fw_wait_q <= 5'd15 && aon_wait_q <= 5'd15, clk_i, rst_ni)
  // The formal harness assumes these of its requesters.
  `SHP_ASSERT(FwDropAfterDone_A, fw_done_i |=> !fw_valid_i, clk_i, rst_ni)
  `SHP_ASSERT(AonDropAfterDone_A, aon_done_i |=> !aon_valid_i, clk_i, rst_ni)

  // REACHABILITY
  logic was_normal_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      was_normal_q <= 1'b0;
    end else if (state_i[0] == PD_NORMAL) begin
      was_normal_q <= 1'b1;
    end
  end

  `SHP_COVER(ClusterNormal_C, state_i[3] == PD_NORMAL, clk_i, rst_ni)
  `SHP_COVER(RootOffAgain_C, state_i[0] == PD_OFF && was_normal_q, clk_i, rst_ni)
  `SHP_COVER(MemoryFault_C, state_i[1] == PD_FAULT, clk_i, rst_ni)
  `SHP_COVER(ThreeRamping_C, ones(token_hold_i) == 3'd3, clk_i, rst_ni)
  `SHP_COVER(RootTrimFault_C, state_i[0] == PD_FAULT && $past(state_i[0] == PD_POWEROFF), clk_i,
             rst_ni)
  for (genvar d = 0; d < N; d++) begin : g_save_unwind
    `SHP_COVER(SaveUnwound_C, state_i[d] == PD_ISO_OFF && $past(state_i[d]) == PD_SAVE
                              && $past(ret_save_i[d]) && $past(ret_save_i[d], 2), clk_i, rst_ni)
  end
  `SHP_COVER(UnwindPastTrimHold_C,
             state_i[1] == PD_NORMAL && $past(state_i[1] == PD_RESET && !powering_up_i[1]
                                              && rst_released_i[1] && trim_hold_i[1]),
             clk_i, rst_ni)

endmodule

bind shp_pd_formal shp_pd_formal_sva #(
    .N            (N),
    .PwrgoodCycles(PwrgoodCycles),
    .Parents      (Parents)
) u_pd_formal_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .state_i        (state),
    .trickle_en_i   (trickle_en),
    .main_en_i      (main_en),
    .iso_en_i       (iso_en),
    .soft_rst_hold_i(soft_rst_hold),
    .clk_stop_req_i (clk_stop_req),
    .ret_save_i     (ret_save),
    .ret_restore_i  (ret_restore),
    .sram_pm_i      (sram_pm),
    .powering_up_i  (powering_up),
    .trim_hold_i    (trim_hold_i),
    .trim_fault_i   (trim_fault_i),
    .main_ack_i     (main_ack_i),
    .q_stopped_i    (q_stopped_i),
    .clk_stopped_i  (clk_stopped_i),
    .clk_running_i  (clk_running_i),
    .rst_released_i (rst_released_i),
    .token_i        (token),
    .token_hold_i   (token_hold),
    .dom_src_i      (dom_src),
    .rush_limit_i   (rush_limit_i),
    .fw_valid_i     (fw_req_i.valid),
    .fw_done_i      (fw_rsp.done),
    .aon_valid_i    (aon_req_i.valid),
    .aon_done_i     (aon_rsp.done)
);
