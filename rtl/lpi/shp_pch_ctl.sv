// P-Channel controller of one compute cluster.
`include "shp_assert.svh"

module shp_pch_ctl
  import shp_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    us_tick_i,
    input  logic    [    CNT_W-1:0] timeout_us_i,
    input  pstate_e                 req_state_i,
    input  logic                    force_i,
    input  logic                    rst_asserted_i,
    output logic                    done_o,
    output logic                    denied_o,
    output logic                    wake_o,
    output logic                    timeout_evt_o,
    output logic                    forced_evt_o,
    output logic                    preq_o,
    output pstate_e                 pstate_o,
    input  logic                    paccept_i,
    input  logic                    pdeny_i,
    input  logic    [PACTIVE_W-1:0] pactive_i
);

  typedef enum logic [1:0] {
    PStable,
    PRequest,
    PComplete,
    PContinue
  } p_state_e;

  localparam int unsigned DevInW = PACTIVE_W + 2;
  localparam int unsigned ActiveRet = 0;  // PACTIVE bit asking for retention
  localparam int unsigned ActiveOn = 3;  // PACTIVE bit asking for ON

  p_state_e                 state_q;
  p_state_e                 state_d;
  logic                     preq_q;
  logic                     preq_d;
  pstate_e                  pstate_q;
  pstate_e                  pstate_d;
  pstate_e                  current_q;  // state the device last accepted
  pstate_e                  current_d;
  logic                     forced_q;
  logic                     forced_d;
  logic                     deny_block_q;
  logic                     deny_block_d;
  logic     [    CNT_W-1:0] timer_q;
  logic     [    CNT_W-1:0] timer_d;
  logic                     expired_q;
  logic                     expired_d;
  logic                     timeout_evt_q;
  logic                     timeout_evt_d;
  logic                     forced_evt_q;
  logic                     forced_evt_d;

  logic                     accept;
  logic                     deny;
  logic     [PACTIVE_W-1:0] active;
  logic                     change_wanted;
  logic                     blocked;
  logic                     retrying;
  logic                     pending;
  logic                     waiting;
  logic                     force_now;

  // DEVICE INPUT SYNCHRONIZERS
  logic     [   DevInW-1:0] dev_async;
  logic     [   DevInW-1:0] dev_sync;

  assign dev_async = {pactive_i, pdeny_i, paccept_i};

  shp_sync_2ff #(
      .Width     (DevInW),
      .ResetValue('0)
  ) u_sync_dev (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (dev_async),
      .q_o   (dev_sync)
  );

  assign accept        = dev_sync[0];
  assign deny          = dev_sync[1];
  assign active        = dev_sync[DevInW-1:2];

  // REQUEST
  // PSTATE is set one cycle ahead of PREQ. An unforced deny of PST_OFF or
  // PST_RET blocks the same target until the domain controller asks for
  // another state, so that retry is its decision. A denied PST_ON is asked
  // again at the first microsecond tick in P_STABLE, because the domain
  // controller waits for PST_ON and has no other state to ask for.
  assign change_wanted = req_state_i != current_q;
  assign blocked       = deny_block_q && (req_state_i == pstate_q);
  assign retrying      = blocked && (pstate_q == PST_ON);
  assign pending       = change_wanted && (force_i || !blocked || (retrying && us_tick_i));
  assign force_now     = force_i && expired_q && !forced_q;

  // STATE MACHINE
  always_comb begin
    state_d      = state_q;
    preq_d       = preq_q;
    pstate_d     = pstate_q;
    current_d    = current_q;
    forced_d     = forced_q && force_i;
    forced_evt_d = 1'b0;
    deny_block_d = deny_block_q && (req_state_i == pstate_q);

    if (rst_asserted_i) begin
      state_d      = PStable;
      preq_d       = 1'b0;
      pstate_d     = PST_OFF;
      current_d    = PST_OFF;
      forced_d     = 1'b0;
      deny_block_d = 1'b0;
    end else begin
      unique case (state_q)
        PStable: begin
          forced_d = 1'b0;
          if (pending && !accept && !deny) begin
            if (pstate_q != req_state_i) begin
              pstate_d = req_state_i;
            end else begin
              state_d      = PRequest;
              preq_d       = 1'b1;
              deny_block_d = 1'b0;
            end
          end
        end
        PRequest: begin
          if (accept) begin
            state_d   = PComplete;
            preq_d    = 1'b0;
            current_d = pstate_q;
          end else if (deny) begin
            state_d = PContinue;
            preq_d  = 1'b0;
            if (!force_i) begin
              deny_block_d = 1'b1;
            end
          end
        end
        PComplete: begin
          if (!accept) begin
            state_d = PStable;
          end
        end
        PContinue: begin
          if (!deny) begin
            state_d = PStable;
          end
        end
      endcase

      // The forced state is reported as reached while the handshake stays
      // open, because the protocol does not let PREQ fall before an answer.
      if (force_now && state_q != PStable && state_d != PStable) begin
        forced_d     = 1'b1;
        forced_evt_d = 1'b1;
      end
    end
  end

  // HANDSHAKE TIMER
  // Retries after a deny pass through P_STABLE with the change still pending
  // (forced) or waiting for its tick (PST_ON), so one timer covers every retry.
  assign waiting = (state_q != PStable) || pending || retrying;

  always_comb begin
    timer_d       = timer_q;
    expired_d     = expired_q;
    timeout_evt_d = 1'b0;
    if (!waiting || rst_asserted_i) begin
      timer_d   = timeout_us_i;
      expired_d = 1'b0;
    end else if (us_tick_i && !expired_q) begin
      if (timer_q <= CNT_W'(1)) begin
        expired_d     = 1'b1;
        timeout_evt_d = 1'b1;
      end else begin
        timer_d = timer_q - CNT_W'(1);
      end
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= PStable;
      preq_q        <= 1'b0;
      pstate_q      <= PST_OFF;
      current_q     <= PST_OFF;
      forced_q      <= 1'b0;
      deny_block_q  <= 1'b0;
      timer_q       <= '0;
      expired_q     <= 1'b0;
      timeout_evt_q <= 1'b0;
      forced_evt_q  <= 1'b0;
    end else begin
      state_q       <= state_d;
      preq_q        <= preq_d;
      pstate_q      <= pstate_d;
      current_q     <= current_d;
      forced_q      <= forced_d;
      deny_block_q  <= deny_block_d;
      timer_q       <= timer_d;
      expired_q     <= expired_d;
      timeout_evt_q <= timeout_evt_d;
      forced_evt_q  <= forced_evt_d;
    end
  end

  // OUTPUTS
  logic settled;
  logic idle;

  assign settled = (state_q == PStable) || (state_q == PComplete);
  assign idle = (state_q == PStable) && (current_q != PST_ON) && !rst_asserted_i;

  assign preq_o = preq_q;
  assign pstate_o = pstate_q;
  assign done_o = (settled && !change_wanted) || (forced_q && req_state_i == pstate_q);
  assign denied_o = blocked && (pstate_q != PST_ON);
  assign wake_o = idle && (active[ActiveOn] || (active[ActiveRet] && current_q == PST_OFF));
  assign timeout_evt_o = timeout_evt_q;
  assign forced_evt_o = forced_evt_q;

  logic unused_active;
  assign unused_active = ^active[ActiveOn-1:ActiveRet+1];

  // ASSERTIONS
  p_state_e state_prev_q;
  pstate_e  pstate_prev_q;
  logic     accept_prev_q;
  logic     deny_prev_q;
  logic     rst_prev_q;
  logic     force_prev_q;
  logic     fall_ok;
  logic     rise_ok;
  logic     pstate_ok;
  logic     forced_ok;
  logic     on_wanted;
  logic     on_ask_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_prev_q  <= PStable;
      pstate_prev_q <= PST_OFF;
      accept_prev_q <= 1'b0;
      deny_prev_q   <= 1'b0;
      rst_prev_q    <= 1'b1;
      force_prev_q  <= 1'b0;
    end else begin
      state_prev_q  <= state_q;
      pstate_prev_q <= pstate_q;
      accept_prev_q <= accept;
      deny_prev_q   <= deny;
      rst_prev_q    <= rst_asserted_i;
      force_prev_q  <= force_i;
    end
  end

  assign rise_ok   = (state_prev_q == PStable) && !accept_prev_q && !deny_prev_q && !rst_prev_q;
  assign fall_ok   = accept_prev_q || deny_prev_q || rst_prev_q;
  assign pstate_ok = (pstate_q == pstate_prev_q) || (state_prev_q == PStable) || rst_prev_q;
  assign forced_ok = !forced_evt_q || force_prev_q;

  // PST_ON wanted, and due to be asked at a tick
  assign on_wanted = (req_state_i == PST_ON) && (current_q != PST_ON) && !rst_asserted_i;
  assign on_ask_due = (state_q == PStable) && on_wanted && (pstate_q == PST_ON) && !accept && !deny;

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(PreqRisesFromStable_A, $rose(preq_q) |-> rise_ok, clk_i, rst_ni)
  `SHP_ASSERT(PreqFallsOnAnswer_A, $fell(preq_q) |-> fall_ok, clk_i, rst_ni)
  `SHP_ASSERT(PstateStableInHandshake_A, pstate_ok, clk_i, rst_ni)
  `SHP_ASSERT(PstateSetBeforePreq_A, $rose(preq_q) |-> pstate_q == pstate_prev_q, clk_i, rst_ni)
  `SHP_ASSERT(PreqHighOnlyInRequest_A, preq_q == (state_q == PRequest), clk_i, rst_ni)
  `SHP_ASSERT(ForcedOnlyUnderForce_A, forced_ok, clk_i, rst_ni)

  // Pin order, as proved by the formal harness
  `SHP_ASSERT(PreqRisesInStable_A, $rose(preq_q) |-> $past(!paccept_i && !pdeny_i), clk_i, rst_ni)
  `SHP_ASSERT(PreqFallsOnAnswerPins_A, $fell(preq_q) |-> $past
                                       (paccept_i || pdeny_i || rst_asserted_i), clk_i, rst_ni)
  `SHP_ASSERT(PstateChangesInStable_A,
              (pstate_q != pstate_prev_q) |-> rst_prev_q || (!preq_q && $past
              (!preq_q && !paccept_i && !pdeny_i)), clk_i, rst_ni)
  `SHP_ASSERT(RequestMovesState_A, (state_q == PRequest) |-> pstate_q != current_q, clk_i, rst_ni)
  `SHP_ASSERT(AcceptedIsCurrent_A, (state_q == PComplete) |-> pstate_q == current_q, clk_i, rst_ni)
  `SHP_ASSERT(PstateLegal_A, pstate_q inside {PST_OFF, PST_RET, PST_ON}, clk_i, rst_ni)

  // PST_ON retried at the first tick, never reported denied, timed across retries
  `SHP_ASSERT(OnAskedAtTick_A, on_ask_due && us_tick_i |=> preq_q, clk_i, rst_ni)
  `SHP_ASSERT(OnNeverDenied_A, denied_o |-> pstate_o != PST_ON, clk_i, rst_ni)
  `SHP_ASSERT(OnWaitTimed_A, on_wanted |-> waiting, clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(PreqKnown_A, {preq_o, pstate_o}, clk_i, rst_ni)
  `SHP_COVER(Forced_C, forced_evt_q, clk_i, rst_ni)
  `SHP_COVER(Denied_C, denied_o, clk_i, rst_ni)
  `SHP_COVER(OnRetry_C, $rose(preq_q) && $past(retrying), clk_i, rst_ni)
  `SHP_COVER(Wake_C, wake_o, clk_i, rst_ni)

endmodule
