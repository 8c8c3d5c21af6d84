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

  logic capture;
  logic drop;
  logic ack_sync;
  logic valid_q;
  logic crit_q;

  // HANDSHAKE
  assign drop = abort_i || !normal_i;

  shp_req_ack_capture #(
      .Width   (CPM_CODE_W),
      .TimerW  (CNT_W),
      .Withdraw(1'b1)
  ) u_handshake (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .us_tick_i   (us_tick_i),
      .count_i     (1'b1),
      .timeout_us_i(timeout_us_i),
      .start_i     (start_i && select_i && normal_i && !abort_i),
      .drop_i      (drop),
      .hold_i      (1'b0),
      .ack_i       (ack_i),
      .data_i      (code_i),
      .req_o       (req_o),
      .busy_o      (busy_o),
      .ack_sync_o  (ack_sync),
      .capture_o   (capture),
      .data_o      (code_o),
      .timeout_o   (timeout_o)
  );

  // SAMPLE RESULT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      crit_q  <= 1'b0;
    end else begin
      if (start_i && !busy_o) begin
        valid_q <= 1'b0;
      end else if (capture) begin
        valid_q <= 1'b1;
      end
      crit_q <= capture && (code_i < crit_i);
    end
  end

  assign valid_o = valid_q;
  assign crit_o  = crit_q;

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(ReqRiseAckLow_A, $rose(req_o) |-> !$past(ack_sync), clk_i, rst_ni)
  `SHP_ASSERT(ReqFallAfterCapture_A, capture |=> !req_o, clk_i, rst_ni)
  `SHP_ASSERT(NoCaptureWithoutReq_A, $rose(valid_o) |-> $past(req_o && ack_sync), clk_i, rst_ni)
  `SHP_ASSERT(CritIsCapture_A, crit_o |-> $past(capture), clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(ReqKnown_A, req_o, clk_i, rst_ni)
  `SHP_COVER(CaptureBelowCrit_C, crit_o, clk_i, rst_ni)
  `SHP_COVER(Timeout_C, timeout_o, clk_i, rst_ni)

endmodule
