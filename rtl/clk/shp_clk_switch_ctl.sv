// Source-switch sequencer of one slice: leg requests, and clear and kill of dead legs.
`include "shp_assert.svh"

module shp_clk_switch_ctl #(
  parameter int unsigned NumSrc  = 6,
  parameter int unsigned RefIdx  = 1,  // leg timed on the RO timer
  parameter int unsigned BootIdx = 0   // leg requested from reset
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic [NumSrc-1:0] tgt_i,        // one-hot
  input  logic [NumSrc-1:0] up_i,         // leg synchronizer output, synchronized
  input  logic [NumSrc-1:0] on_i,         // leg up or still held, synchronized
  input  logic [NumSrc-1:0] src_fail_i,
  input  logic [       2:0] ref_timer_i,  // {second, first, running}, synchronized
  input  logic [       2:0] ro_timer_i,   // {second, first, running}, synchronized
  output logic              ref_start_o,
  output logic              ro_start_o,
  output logic [NumSrc-1:0] req_o,
  output logic [NumSrc-1:0] clear_o,
  output logic [NumSrc-1:0] kill_o,
  output logic              busy_o
);

  localparam logic [NumSrc-1:0] RefLeg = NumSrc'(1) << RefIdx;
  localparam logic [NumSrc-1:0] BootLeg = NumSrc'(1) << BootIdx;

  logic [NumSrc-1:0] req_q;
  logic [NumSrc-1:0] clear_q;
  // Synthesis lint reports kill_q as a register that clocks logic reading registers of the same
  // edge. A kill only holds a leg's clock low, and it drops only once the leg's gate holds a 0,
  // so it never makes a rising edge on the mux output.
  logic [NumSrc-1:0] kill_q;
  logic [NumSrc-1:0] watched_prev_q;
  logic              switching_q;
  logic              ref_start_q;
  logic              ro_start_q;

  logic [NumSrc-1:0] linger;
  logic              any_linger;
  logic              pending_watch;
  logic [NumSrc-1:0] watched;
  logic              watching;
  logic              restart;
  logic              ref_only;
  logic              ref_valid;
  logic              ro_valid;
  logic              timeout_first;
  logic              timeout_second;
  logic              new_target;
  logic              target_idle;
  logic              pending_up;
  logic              may_leave;
  logic              start_switch;
  logic              abort;
  logic              done;

  // LINGERING AND PENDING LEGS
  // The timer runs for the legs that linger, or else for a requested leg that has not come up
  // although no other leg holds it back. Only a first timeout on that leg reads its source as
  // stopped, because every legal source drains or raises its synchronizer well within it.
  assign linger         = ~req_q & on_i & ~kill_q;
  assign any_linger     = |linger;
  assign pending_up     = !(|(req_q & up_i));
  assign pending_watch  = pending_up && !any_linger;
  assign watched        = any_linger ? linger : (pending_watch ? req_q : '0);
  assign watching       = any_linger || pending_watch;
  assign restart        = |(watched & ~watched_prev_q);
  assign ref_only       = watched == RefLeg;

  // TIMERS
  // A start only rises once the timer has reported idle, so old results are never taken.
  assign ref_valid      = ref_start_q && ref_timer_i[0];
  assign ro_valid       = ro_start_q && ro_timer_i[0];

  assign timeout_first  = ref_only ? (ro_valid && ro_timer_i[1]) : (ref_valid && ref_timer_i[1]);
  assign timeout_second = ref_only ? (ro_valid && ro_timer_i[2]) : (ref_valid && ref_timer_i[2]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_start_q    <= 1'b0;
      ro_start_q     <= 1'b0;
      watched_prev_q <= '0;
    end else begin
      ref_start_q    <= watching && !restart && (ref_start_q || !ref_timer_i[0]);
      ro_start_q     <= watching && !restart && (ro_start_q || !ro_timer_i[0]);
      watched_prev_q <= watched;
    end
  end

  // SWITCH
  // A leg is requested again only once it has drained or while it is cleared, because a leg
  // dropped and raised again in quick succession can leave a hole in its synchronizer. A leg
  // that has not come up is left only once its source reads stopped. A live one comes up and is
  // then dropped through its synchronizer like any other.
  assign new_target   = tgt_i != req_q;
  assign target_idle  = |(tgt_i & (~on_i | clear_q));
  assign may_leave    = !pending_up || (pending_watch && timeout_first);
  assign start_switch = !switching_q && new_target && target_idle && !any_linger && may_leave;
  assign abort        = switching_q && new_target && target_idle && pending_watch && timeout_first;
  assign done         = switching_q && !pending_up && !any_linger && !(|(req_q & clear_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q       <= BootLeg;
      switching_q <= 1'b0;
    end else begin
      if (start_switch || abort) begin
        req_q       <= tgt_i;
        switching_q <= 1'b1;
      end else if (done) begin
        switching_q <= 1'b0;
      end
    end
  end

  // CLEAR AND KILL
  for (genvar s = 0; s < NumSrc; s++) begin : g_leg
    logic others_quiet;
    logic release_leg;

    assign others_quiet = &(~on_i | kill_q | (NumSrc'(1) << s));
    // A cleared leg is released only once it reads down, so that a later up is not stale.
    assign release_leg  = (clear_q[s] || kill_q[s]) && !up_i[s]
                        && ((!req_q[s] && !on_i[s]) || (req_q[s] && others_quiet));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        clear_q[s] <= 1'b0;
        kill_q[s]  <= 1'b0;
      end else if ((start_switch || abort) && req_q[s] && !up_i[s]) begin
        // A leg dropped before it is seen up may hold a half-synchronized request, which could
        // rise after the next leg has checked it, so its synchronizer is drained at once. Its
        // source has read stopped for the first timeout, so the clear meets no edge.
        clear_q[s] <= 1'b1;
      end else if (release_leg) begin
        clear_q[s] <= 1'b0;
        kill_q[s]  <= 1'b0;
      end else if (linger[s]) begin
        if (timeout_first) begin
          clear_q[s] <= 1'b1;
        end
        if (clear_q[s] && timeout_second) begin
          kill_q[s] <= 1'b1;
        end
      end
    end
  end

  // The boot leg is requested straight from the reset as well, because the sequencer's own clock
  // may be this slice's output and does not run before that leg is up.
  assign req_o       = rst_ni ? req_q : BootLeg;
  assign clear_o     = rst_ni ? clear_q : '0;
  assign kill_o      = rst_ni ? kill_q : '0;
  assign ref_start_o = ref_start_q;
  assign ro_start_o  = ro_start_q;
  assign busy_o      = switching_q || any_linger || new_target;

  // A loss flag clears no leg, because the monitors also flag a source that still toggles out of
  // range. The timers alone read a source as stopped.
  logic unused_src_fail;
  assign unused_src_fail = ^src_fail_i;

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(OneRequest_A, $onehot(req_q), clk_i, rst_ni)
  `SHP_ASSERT(KillOnlyCleared_A, &(~kill_q | clear_q), clk_i, rst_ni)
  `SHP_ASSERT(TargetOneHot_A, $onehot(tgt_i), clk_i, rst_ni)
  `SHP_ASSERT(ClearOnlyTimedOut_A, |(clear_q & ~$past(clear_q)) |-> $past(timeout_first), clk_i,
              rst_ni)
  `SHP_COVER(AbortSeen_C, abort, clk_i, rst_ni)
  `SHP_COVER(KillSeen_C, |kill_q, clk_i, rst_ni)

endmodule
