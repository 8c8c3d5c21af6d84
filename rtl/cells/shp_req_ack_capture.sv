// Four-phase request with held answer data, its ack synchronizer and an answer timeout.
`include "shp_assert.svh"

module shp_req_ack_capture #(
    parameter int unsigned Width    = 8,
    parameter int unsigned TimerW   = 16,
    parameter bit          Withdraw = 1'b1  // an expired request falls without its answer
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              us_tick_i,
    input  logic              count_i,       // timeout counts the ticks of this level only
    input  logic [TimerW-1:0] timeout_us_i,
    input  logic              start_i,       // taken only while idle
    input  logic              drop_i,        // abandon the open request
    input  logic              hold_i,        // leave the answer unclaimed for now
    input  logic              ack_i,         // asynchronous
    input  logic [ Width-1:0] data_i,        // held while ack is high
    output logic              req_o,
    output logic              busy_o,        // requested and not yet answered
    output logic              ack_sync_o,
    output logic              capture_o,     // the cycle the answer is taken
    output logic [ Width-1:0] data_o,
    output logic              timeout_o      // one cycle, answer overdue
);

  typedef enum logic [1:0] {
    HsIdle    = 2'd0,
    HsWaitLow = 2'd1,  // requested, old ack still high
    HsReq     = 2'd2
  } hs_state_e;

  hs_state_e              state_d;
  hs_state_e              state_q;
  logic                   ack_sync;
  logic                   answered;
  logic                   capture;
  logic                   drop;
  logic                   tick;
  logic                   expire;
  logic                   overdue_d;
  logic                   overdue_q;
  logic                   overdue;
  logic      [TimerW-1:0] timer_next;
  logic      [TimerW-1:0] timer_d;
  logic      [TimerW-1:0] timer_q;
  logic      [ Width-1:0] data_q;
  logic                   timeout_q;

  // ACK SYNCHRONIZER
  shp_sync_2ff #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_ack_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (ack_i),
      .q_o   (ack_sync)
  );

  // HANDSHAKE
  assign busy_o = state_q != HsIdle;
  assign drop = busy_o && drop_i;
  assign answered = (state_q == HsReq) && ack_sync;
  assign capture = answered && !drop && !hold_i;

  // The timer counts the ticks of the wait and expires on the tick that brings it to the limit,
  // so a limit of 0 behaves as 1. A request that stays up past its limit expires once.
  assign tick = us_tick_i && count_i;
  assign overdue = Withdraw ? 1'b0 : overdue_q;
  assign timer_next = timer_q + TimerW'(1);
  assign expire = busy_o && !drop && !capture && !overdue && tick && (timer_next >= timeout_us_i);

  always_comb begin
    state_d   = state_q;
    timer_d   = timer_q;
    overdue_d = overdue_q;
    if (tick && busy_o && (timer_q != '1)) begin
      timer_d = timer_next;
    end

    unique case (state_q)
      HsIdle: begin
        if (start_i) begin
          state_d   = ack_sync ? HsWaitLow : HsReq;
          timer_d   = '0;
          overdue_d = 1'b0;
        end
      end
      HsWaitLow: begin
        if (!ack_sync) begin
          state_d = HsReq;
        end
      end
      HsReq: begin
        if (capture) begin
          state_d = HsIdle;
        end
      end
      default: state_d = HsIdle;
    endcase

    if (expire) begin
      overdue_d = 1'b1;
    end
    if (drop || (expire && Withdraw)) begin
      state_d = HsIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= HsIdle;
      timer_q   <= '0;
      overdue_q <= 1'b0;
      data_q    <= '0;
      timeout_q <= 1'b0;
    end else begin
      state_q   <= state_d;
      timer_q   <= timer_d;
      overdue_q <= overdue_d;
      timeout_q <= expire;
      if (capture) begin
        data_q <= data_i;
      end
    end
  end

  // The request rises from the synchronized ack reading 0 and falls in the cycle after capture
  assign req_o      = state_q == HsReq;
  assign ack_sync_o = ack_sync;
  assign capture_o  = capture;
  assign data_o     = data_q;
  assign timeout_o  = timeout_q;

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(ReqRiseAckLow_A, $rose(req_o) |-> !$past(ack_sync), clk_i, rst_ni)
  `SHP_ASSERT(ReqFallAfterCapture_A, capture |=> !req_o, clk_i, rst_ni)
  `SHP_ASSERT(CaptureWithReq_A, capture |-> req_o && ack_sync, clk_i, rst_ni)
  `SHP_ASSERT(ReqHeldUntilAnswer_A,
              (req_o && !ack_sync && !drop && !(expire && Withdraw)) |=> req_o, clk_i, rst_ni)
  `SHP_ASSERT(ExpireOnce_A, timeout_o |=> !timeout_o, clk_i, rst_ni)
  `SHP_ASSERT(StartWhileIdle_A, busy_o && !$past(busy_o) |-> $past(start_i), clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(ReqKnown_A, req_o, clk_i, rst_ni)
  `SHP_COVER(WaitLow_C, state_q == HsWaitLow, clk_i, rst_ni)
  `SHP_COVER(Expire_C, expire, clk_i, rst_ni)

endmodule
