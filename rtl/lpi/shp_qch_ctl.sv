// Q-Channel controller of one power domain.
`include "shp_assert.svh"

module shp_qch_ctl
  import shp_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             us_tick_i,
    input  logic [CNT_W-1:0] timeout_us_i,
    input  logic             stop_req_i,
    input  logic             idle_req_i,
    input  logic             warm_quiesce_req_i,
    input  logic             force_i,
    input  logic             rst_asserted_i,
    output logic             stopped_o,
    output logic             denied_o,
    output logic             running_o,
    output logic             idle_ack_o,
    output logic             wake_o,
    output logic             timeout_evt_o,
    output logic             forced_evt_o,
    output logic             qreqn_o,
    input  logic             qacceptn_i,
    input  logic             qdeny_i,
    input  logic             qactive_i
);

  typedef enum logic [2:0] {
    QRun,
    QRequest,
    QStopped,
    QExit,
    QDenied,
    QContinue
  } q_state_e;

  localparam int unsigned DevInW = 3;

  q_state_e              state_q;
  q_state_e              state_d;
  logic                  qreqn_q;
  logic                  qreqn_d;
  logic                  forced_q;
  logic                  forced_d;
  logic                  deny_block_q;
  logic                  deny_block_d;
  logic     [ CNT_W-1:0] timer_q;
  logic     [ CNT_W-1:0] timer_d;
  logic                  expired_q;
  logic                  expired_d;
  logic                  timeout_evt_q;
  logic                  timeout_evt_d;
  logic                  forced_evt_q;
  logic                  forced_evt_d;

  logic                  accept;
  logic                  deny;
  logic                  active;
  logic                  stop_wanted;
  logic                  forced_req;
  logic                  pending;
  logic                  waiting;
  logic                  force_now;

  // DEVICE INPUT SYNCHRONIZERS
  // A domain starts OFF with its device in reset, which reads as Q_STOPPED.
  logic     [DevInW-1:0] dev_async;
  logic     [DevInW-1:0] dev_sync;

  assign dev_async = {qactive_i, qdeny_i, qacceptn_i};

  shp_sync_2ff #(
      .Width     (DevInW),
      .ResetValue('0)
  ) u_sync_dev (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (dev_async),
      .q_o   (dev_sync)
  );

  assign accept      = !dev_sync[0];
  assign deny        = dev_sync[1];
  assign active      = dev_sync[2];

  // REQUEST SOURCES
  assign stop_wanted = stop_req_i | idle_req_i | warm_quiesce_req_i;
  assign forced_req  = force_i | warm_quiesce_req_i;
  assign pending     = stop_wanted && (forced_req || !deny_block_q);
  assign force_now   = forced_req && expired_q;

  // STATE MACHINE
  always_comb begin
    state_d      = state_q;
    qreqn_d      = qreqn_q;
    forced_d     = forced_q;
    forced_evt_d = 1'b0;
    deny_block_d = deny_block_q;

    if (!stop_wanted) begin
      deny_block_d = 1'b0;
    end

    if (rst_asserted_i) begin
      state_d  = QStopped;
      qreqn_d  = 1'b0;
      forced_d = 1'b0;
    end else begin
      unique case (state_q)
        QRun: begin
          if (pending) begin
            state_d = QRequest;
            qreqn_d = 1'b0;
          end
        end
        QRequest: begin
          if (accept) begin
            state_d = QStopped;
          end else if (deny) begin
            state_d = QDenied;
            if (!forced_req) begin
              deny_block_d = 1'b1;
            end
          end else if (force_now) begin
            state_d      = QStopped;
            forced_d     = 1'b1;
            forced_evt_d = 1'b1;
          end
        end
        QDenied: begin
          state_d = QContinue;
          qreqn_d = 1'b1;
        end
        QContinue: begin
          if (!deny) begin
            state_d = QRun;
          end else if (force_now) begin
            state_d      = QStopped;
            forced_d     = 1'b1;
            forced_evt_d = 1'b1;
          end
        end
        // A forced stop that is withdrawn goes back to the wait it left, with
        // QREQn as it was, because the device has not answered that step.
        QStopped: begin
          if (!stop_wanted) begin
            if (forced_q) begin
              state_d  = qreqn_q ? QContinue : QRequest;
              forced_d = 1'b0;
            end else begin
              state_d = QExit;
              qreqn_d = 1'b1;
            end
          end
        end
        QExit: begin
          if (!accept) begin
            state_d = QRun;
          end
        end
        default: begin
          state_d = QStopped;
          qreqn_d = 1'b0;
        end
      endcase
    end
  end

  // HANDSHAKE TIMER
  // Forced retries after a deny pass through Q_RUN with the request still
  // pending, so the timer keeps running there and a device that denies for
  // ever is still forced.
  assign waiting = (state_q == QRequest) || (state_q == QDenied) ||
                   (state_q == QContinue) || (state_q == QExit) ||
                   ((state_q == QRun) && pending);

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
      state_q       <= QStopped;
      qreqn_q       <= 1'b0;
      forced_q      <= 1'b0;
      deny_block_q  <= 1'b0;
      timer_q       <= '0;
      expired_q     <= 1'b0;
      timeout_evt_q <= 1'b0;
      forced_evt_q  <= 1'b0;
    end else begin
      state_q       <= state_d;
      qreqn_q       <= qreqn_d;
      forced_q      <= forced_d;
      deny_block_q  <= deny_block_d;
      timer_q       <= timer_d;
      expired_q     <= expired_d;
      timeout_evt_q <= timeout_evt_d;
      forced_evt_q  <= forced_evt_d;
    end
  end

  // OUTPUTS
  assign qreqn_o       = qreqn_q;
  assign stopped_o     = state_q == QStopped;
  assign running_o     = state_q == QRun;
  assign denied_o      = state_q == QDenied;
  assign idle_ack_o    = idle_req_i && (state_q == QStopped);
  assign wake_o        = active && (state_q == QStopped) && !rst_asserted_i;
  assign timeout_evt_o = timeout_evt_q;
  assign forced_evt_o  = forced_evt_q;

  // ASSERTIONS
  logic     requesting;
  logic     stop_entry_ok;
  logic     fall_ok;
  logic     rise_ok;
  q_state_e state_prev_q;
  logic     force_prev_q;
  logic     forced_prev_q;
  logic     accept_prev_q;
  logic     rst_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_prev_q  <= QStopped;
      force_prev_q  <= 1'b0;
      forced_prev_q <= 1'b0;
      accept_prev_q <= 1'b1;
      rst_prev_q    <= 1'b1;
    end else begin
      state_prev_q  <= state_q;
      force_prev_q  <= force_now;
      forced_prev_q <= forced_q;
      accept_prev_q <= accept;
      rst_prev_q    <= rst_asserted_i;
    end
  end

  assign requesting = (state_q == QRequest) || (state_q == QDenied) ||
                      ((state_q == QStopped) && !forced_q);
  assign fall_ok = (state_prev_q == QRun) || force_prev_q || rst_prev_q;
  assign rise_ok = ((state_prev_q == QStopped) && !forced_prev_q) || (state_prev_q == QDenied);
  assign stop_entry_ok = accept_prev_q || force_prev_q || rst_prev_q;

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(QreqnHighInRun_A, (state_q == QRun) |-> qreqn_q, clk_i, rst_ni)
  `SHP_ASSERT(QreqnLowWhenRequesting_A, requesting |-> !qreqn_q, clk_i, rst_ni)
  `SHP_ASSERT(QreqnFallsFromRun_A, $fell(qreqn_q) |-> fall_ok, clk_i, rst_ni)
  `SHP_ASSERT(QreqnRisesAfterAcceptOrDeny_A, $rose(qreqn_q) |-> rise_ok, clk_i, rst_ni)
  `SHP_ASSERT(StoppedOnAccept_A,
              ((state_q == QStopped) && (state_prev_q != QStopped)) |-> stop_entry_ok, clk_i,
              rst_ni)
  `SHP_ASSERT(RunAfterExitNeedsAccept_A,
              ((state_q == QRun) && (state_prev_q == QExit)) |-> !accept_prev_q, clk_i, rst_ni)
  `SHP_ASSERT(DeniedOneCycle_A, denied_o |=> !denied_o, clk_i, rst_ni)

  // Pin order, as proved by the formal harness
  `SHP_ASSERT(QreqnFallsInQRun_A, $fell(qreqn_q) |-> $past(qacceptn_i && !qdeny_i) || $past
                                  (rst_asserted_i), clk_i, rst_ni)
  `SHP_ASSERT(QreqnRisesInStoppedOrDenied_A, $rose(qreqn_q) |-> $past(qacceptn_i == qdeny_i),
              clk_i, rst_ni)
  `SHP_ASSERT(StoppedPinsAccepted_A,
              stopped_o |-> !qacceptn_i || forced_q || rst_asserted_i || $past(rst_asserted_i),
              clk_i, rst_ni)
  `SHP_ASSERT(ForcedOnlyUnderForce_A, forced_evt_q |-> $past(forced_req), clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(QreqnKnown_A, qreqn_o, clk_i, rst_ni)
  `SHP_COVER(ForcedStop_C, forced_evt_q, clk_i, rst_ni)
  `SHP_COVER(Deny_C, denied_o, clk_i, rst_ni)

endmodule
