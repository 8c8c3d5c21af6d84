// Reset sources, cause log and core reset sequence on the reference clock.
`include "shp_assert.svh"

module shp_rst_src
  import shp_pkg::*;
(
    input  logic       clk_i,
    input  logic       por_rst_ni,
    input  logic       rst_ni,
    input  logic       brownout_i,
    input  logic       wdog_req_i,
    input  logic       dbg_req_i,
    input  logic       therm_evt_i,
    input  logic       therm_boot_i,
    input  rst_req_e   sw_rst_req_i,
    input  logic       sw_rst_req_valid_i,
    input  logic       wdog_cold_i,
    input  logic       dbg_cold_i,
    input  logic       boot_release_i,
    input  logic       ro_div_reloaded_i,
    input  logic       clk_boot_done_i,
    input  logic       warm_busy_i,
    output logic       core_release_o,
    output logic       cold_rst_o,
    output logic       warm_req_o,
    output rst_cause_e rst_cause_o
);

  localparam int unsigned CntW = 9;
  localparam int unsigned CoreExtCycles = 8;
  localparam int unsigned ColdHoldCycles = 8;
  localparam int unsigned ClkBootWait = 256;

  typedef enum logic [2:0] {
    CoreBoot,
    CoreExtend,
    CoreRun,
    ColdClocks,
    ColdHold
  } core_state_e;

  core_state_e            state_q;
  core_state_e            state_d;
  logic        [CntW-1:0] count_q;
  logic        [CntW-1:0] count_d;
  logic                   core_release_q;
  logic                   core_release_d;
  logic                   warm_req_q;
  logic                   warm_req_d;
  rst_cause_e             cause_q;
  rst_cause_e             cause_d;

  // PIN CAPTURE
  // A request pin may pulse for less than a ref_clk cycle, so each one is
  // caught asynchronously before it is synchronized.
  logic        [     1:0] pin_sync;
  logic                   wdog_q;
  logic                   dbg_q;
  logic                   sw_valid_q;

  shp_pulse_catch u_catch_wdog (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (wdog_req_i),
      .seen_o(pin_sync[0])
  );

  shp_pulse_catch u_catch_dbg (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (dbg_req_i),
      .seen_o(pin_sync[1])
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdog_q     <= 1'b0;
      dbg_q      <= 1'b0;
      sw_valid_q <= 1'b0;
    end else begin
      wdog_q     <= pin_sync[0];
      dbg_q      <= pin_sync[1];
      sw_valid_q <= sw_rst_req_valid_i;
    end
  end

  // Brownout is caught like the request pins but under the POR-only reset,
  // because a pulse of any width on it clears everything on rst_ni.
  logic brownout_seen;
  logic brownout_q;

  shp_pulse_catch u_catch_brownout (
      .clk_i (clk_i),
      .rst_ni(por_rst_ni),
      .req_i (brownout_i),
      .seen_o(brownout_seen)
  );

  always_ff @(posedge clk_i or negedge por_rst_ni) begin
    if (!por_rst_ni) begin
      brownout_q <= 1'b0;
    end else begin
      brownout_q <= brownout_seen;
    end
  end

  // REQUEST DECODE
  logic wdog_evt;
  logic dbg_evt;
  logic sw_evt;
  logic brownout_evt;
  logic wdog_is_cold;
  logic dbg_is_cold;
  logic sw_is_cold;
  logic cold_evt;
  logic running;
  logic warm_active;
  logic take_wdog;
  logic take_dbg;
  logic take_sw;
  logic take_therm_boot;
  logic take_cold;
  logic take_warm;

  assign wdog_evt = pin_sync[0] && !wdog_q;
  assign dbg_evt = pin_sync[1] && !dbg_q;
  assign sw_evt = sw_rst_req_valid_i && !sw_valid_q && (sw_rst_req_i != RST_REQ_NONE);
  assign brownout_evt = brownout_seen && !brownout_q;

  assign wdog_is_cold = wdog_cold_i;
  assign dbg_is_cold = dbg_cold_i;
  assign sw_is_cold = sw_rst_req_i == RST_REQ_COLD;

  assign cold_evt = (wdog_evt && wdog_is_cold) || (dbg_evt && dbg_is_cold) ||
                    (sw_evt && sw_is_cold) || therm_boot_i;

  assign running = state_q == CoreRun;
  assign warm_active = warm_req_q || warm_busy_i;

  // A cold request is always taken while the core runs. A warm one is taken
  // only when no warm reset is pending or running; otherwise it merges.
  assign take_wdog = running && wdog_evt && (wdog_is_cold || !warm_active);
  assign take_dbg = running && dbg_evt && (dbg_is_cold || !warm_active);
  assign take_sw = running && sw_evt && (sw_is_cold || !warm_active);
  assign take_therm_boot = running && therm_boot_i;
  assign take_cold = running && cold_evt;
  assign take_warm = (take_wdog || take_dbg || take_sw) && !take_cold;

  // CORE RESET SEQUENCE
  always_comb begin
    state_d        = state_q;
    count_d        = count_q;
    core_release_d = core_release_q;

    unique case (state_q)
      CoreBoot: begin
        core_release_d = 1'b0;
        count_d        = '0;
        if (boot_release_i && ro_div_reloaded_i) begin
          state_d = CoreExtend;
        end
      end
      CoreExtend: begin
        if (!(boot_release_i && ro_div_reloaded_i)) begin
          state_d = CoreBoot;
        end else if (count_q == CntW'(CoreExtCycles - 1)) begin
          state_d        = CoreRun;
          core_release_d = 1'b1;
        end else begin
          count_d = count_q + CntW'(1);
        end
      end
      CoreRun: begin
        count_d = '0;
        if (take_cold) begin
          state_d = ColdClocks;
        end
      end
      ColdClocks: begin
        if (clk_boot_done_i || (count_q == CntW'(ClkBootWait - 1))) begin
          state_d        = ColdHold;
          core_release_d = 1'b0;
          count_d        = '0;
        end else begin
          count_d = count_q + CntW'(1);
        end
      end
      ColdHold: begin
        if (count_q == CntW'(ColdHoldCycles - 1)) begin
          state_d = CoreBoot;
          count_d = '0;
        end else begin
          count_d = count_q + CntW'(1);
        end
      end
      default: begin
        state_d        = CoreBoot;
        core_release_d = 1'b0;
        count_d        = '0;
      end
    endcase
  end

  // WARM REQUEST FLAG
  // Held until the sys_clk side reports the warm reset running, so that a
  // request made while the release chain is busy waits instead of being lost.
  always_comb begin
    warm_req_d = warm_req_q;
    if (!running || take_cold) begin
      warm_req_d = 1'b0;
    end else if (take_warm) begin
      warm_req_d = 1'b1;
    end else if (warm_busy_i) begin
      warm_req_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= CoreBoot;
      count_q        <= '0;
      core_release_q <= 1'b0;
      warm_req_q     <= 1'b0;
    end else begin
      state_q        <= state_d;
      count_q        <= count_d;
      core_release_q <= core_release_d;
      warm_req_q     <= warm_req_d;
    end
  end

  // COLD RESET FLAG
  // Registered from the next state, because it is synchronized into sys_clk.
  logic cold_rst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cold_rst_q <= 1'b0;
    end else begin
      cold_rst_q <= (state_d == ColdClocks) || (state_d == ColdHold);
    end
  end

  // CAUSE LOG
  // Priority when several arrive together: brownout, thermal, watchdog,
  // debug, software. POR is the reset value.
  always_comb begin
    cause_d = cause_q;
    if (brownout_evt) begin
      cause_d = CAUSE_BROWNOUT;
    end else if (therm_evt_i || take_therm_boot) begin
      cause_d = CAUSE_THERMAL;
    end else if (take_wdog) begin
      cause_d = CAUSE_WDOG;
    end else if (take_dbg) begin
      cause_d = CAUSE_DEBUG;
    end else if (take_sw) begin
      cause_d = CAUSE_SW;
    end
  end

  always_ff @(posedge clk_i or negedge por_rst_ni) begin
    if (!por_rst_ni) begin
      cause_q <= CAUSE_POR;
    end else begin
      cause_q <= cause_d;
    end
  end

  // OUTPUTS
  assign core_release_o = core_release_q;
  assign cold_rst_o     = cold_rst_q;
  assign warm_req_o     = warm_req_q;
  assign rst_cause_o    = cause_q;

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT_DOMAIN(clk_i, por_rst_ni)
  `SHP_ASSERT(CoreReleaseNeedsBoot_A, $rose(core_release_q) |-> $past
                                      (boot_release_i && ro_div_reloaded_i), clk_i, rst_ni)
  `SHP_ASSERT(CoreHeldInColdHold_A, (state_q == ColdHold) |-> !core_release_q, clk_i, rst_ni)
  `SHP_ASSERT(ColdStartsOnRequest_A, $rose(cold_rst_o) |-> $past(take_cold), clk_i, rst_ni)
  `SHP_ASSERT(WarmReqOnlyWhileRunning_A, warm_req_q |-> (state_q == CoreRun), clk_i, rst_ni)
  `SHP_ASSERT(ColdFlagMatchesState_A,
              cold_rst_q == ((state_q == ColdClocks) || (state_q == ColdHold)), clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(CauseKnown_A, cause_q, clk_i, por_rst_ni)
  `SHP_COVER(ColdReset_C, $rose(cold_rst_o), clk_i, rst_ni)

  // Brownout catch
  `SHP_ASSERT(BrownoutLogged_A, brownout_evt |=> (cause_q == CAUSE_BROWNOUT), clk_i, por_rst_ni)
  `SHP_ASSERT(BrownoutHeldUntilLogged_A, $fell(brownout_seen) |-> (cause_q == CAUSE_BROWNOUT),
              clk_i, por_rst_ni)
  `SHP_ASSERT(BrownoutLoggedWithReset_A, brownout_evt |-> !rst_ni || !$past(rst_ni), clk_i,
              por_rst_ni)
  `SHP_COVER(BrownoutAfterRelease_C, brownout_evt && rst_ni, clk_i, por_rst_ni)

endmodule
