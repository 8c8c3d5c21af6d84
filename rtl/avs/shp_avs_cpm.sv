// Request, capture and timeout of one critical-path monitor.
`include "shp_assert.svh"

module shp_avs_cpm
  import shp_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  us_tick_i,
    input  logic [     CNT_W-1:0] timeout_us_i,
    input  logic [CPM_CODE_W-1:0] crit_i,
    input  logic                  start_i,       // one cycle, the rail starts a sample
    input  logic                  select_i,      // with start_i, monitor is live
    input  logic                  abort_i,       // sample abandoned
    input  logic                  normal_i,      // domain of the monitor is NORMAL
    input  logic                  ack_i,
    input  logic [CPM_CODE_W-1:0] code_i,
    output logic                  req_o,
    output logic                  busy_o,        // requested and not yet answered
    output logic                  valid_o,       // answered in the current sample
    output logic [CPM_CODE_W-1:0] code_o,
    output logic                  crit_o,        // one cycle, after a capture below CRIT
    output logic                  timeout_o      // one cycle, answer overdue
);

  typedef enum logic [1:0] {
    CpmIdle    = 2'd0,
    CpmWaitLow = 2'd1,  // requested, old ack still high
    CpmReq     = 2'd2
  } cpm_state_e;

  cpm_state_e                  state_d;
  cpm_state_e                  state_q;
  logic                        ack_sync;
  logic                        capture;
  logic                        drop;
  logic                        expire;
  logic       [     CNT_W-1:0] timer_next;
  logic       [     CNT_W-1:0] timer_d;
  logic       [     CNT_W-1:0] timer_q;
  logic                        valid_d;
  logic                        valid_q;
  logic       [CPM_CODE_W-1:0] code_q;
  logic                        crit_q;
  logic                        timeout_q;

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
  assign busy_o = state_q != CpmIdle;
  assign drop = busy_o && (abort_i || !normal_i);
  assign capture = (state_q == CpmReq) && ack_sync && !drop;

  // The timer counts the ticks of the wait and expires on the tick that brings it to the limit,
  // so a limit of 0 behaves as 1.
  assign timer_next = timer_q + CNT_W'(1);
  assign expire = busy_o && !drop && !capture && us_tick_i && (timer_next >= timeout_us_i);

  always_comb begin
    state_d = state_q;
    timer_d = timer_q;
    valid_d = valid_q;
    if (us_tick_i && busy_o && (timer_q != '1)) begin
      timer_d = timer_next;
    end

    unique case (state_q)
      CpmIdle: begin
        if (start_i) begin
          valid_d = 1'b0;
        end
        if (start_i && select_i && normal_i && !abort_i) begin
          state_d = ack_sync ? CpmWaitLow : CpmReq;
          timer_d = '0;
        end
      end
      CpmWaitLow: begin
        if (!ack_sync) begin
          state_d = CpmReq;
        end
      end
      CpmReq: begin
        if (capture) begin
          state_d = CpmIdle;
          valid_d = 1'b1;
        end
      end
      default: state_d = CpmIdle;
    endcase

    if (drop || expire) begin
      state_d = CpmIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= CpmIdle;
      timer_q   <= '0;
      valid_q   <= 1'b0;
      code_q    <= '0;
      crit_q    <= 1'b0;
      timeout_q <= 1'b0;
    end else begin
      state_q   <= state_d;
      timer_q   <= timer_d;
      valid_q   <= valid_d;
      crit_q    <= capture && (code_i < crit_i);
      timeout_q <= expire;
      if (capture) begin
        code_q <= code_i;
      end
    end
  end

  // The request rises from the synchronized ack reading 0 and falls in the cycle after capture
  assign req_o     = state_q == CpmReq;
  assign valid_o   = valid_q;
  assign code_o    = code_q;
  assign crit_o    = crit_q;
  assign timeout_o = timeout_q;

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(ReqRiseAckLow_A, $rose(req_o) |-> !$past(ack_sync), clk_i, rst_ni)
  `SHP_ASSERT(ReqFallAfterCapture_A, capture |=> !req_o, clk_i, rst_ni)
  `SHP_ASSERT(ReqHeldUntilAnswer_A, (req_o && !ack_sync && !drop && !expire) |=> req_o, clk_i,
              rst_ni)
  `SHP_ASSERT(NoCaptureWithoutReq_A, $rose(valid_o) |-> $past(req_o && ack_sync), clk_i, rst_ni)
  `SHP_ASSERT(CritIsCapture_A, crit_o |-> $past(capture), clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(ReqKnown_A, req_o, clk_i, rst_ni)
  `SHP_COVER(CaptureBelowCrit_C, crit_o, clk_i, rst_ni)
  `SHP_COVER(Timeout_C, timeout_o, clk_i, rst_ni)
  `SHP_COVER(WaitLow_C, state_q == CpmWaitLow, clk_i, rst_ni)

endmodule
