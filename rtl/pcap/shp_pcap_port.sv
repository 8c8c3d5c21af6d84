// Activity handshake and sample window of one cluster.
`include "shp_assert.svh"

module shp_pcap_port
  import shp_pkg::*;
#(
    parameter int unsigned CountW  = ACT_CNT_W,
    parameter int unsigned EnergyW = PCAP_ENERGY_W,
    parameter int unsigned TimerW  = PCAP_TIMEOUT_W
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               us_tick_i,
    input  logic               tick_i,           // sample period tick
    input  logic [ TimerW-1:0] timeout_us_i,
    input  logic [EnergyW-1:0] energy_i,         // energy entry of the running COMPUTE OPP
    input  logic               en_i,
    input  logic               normal_i,
    input  logic               running_i,
    input  logic               released_i,
    input  logic               compute_busy_i,
    input  logic               throttle_i,
    input  logic               stretch_i,
    input  logic               period_change_i,
    input  logic               level_change_i,
    input  logic               dropping_i,       // POWEROFF or FAULT
    input  logic               ack_i,            // asynchronous
    input  logic [ CountW-1:0] cnt_i,
    input  logic               grant_i,          // answer taken into the estimate pipeline
    output logic               req_o,
    output logic               busy_o,           // handshake open or answer waiting
    output logic               pending_o,
    output logic [ CountW-1:0] cnt_o,
    output logic [EnergyW-1:0] energy_o,
    output logic               judged_o,
    output logic               calm_o,           // no throttle or stretching in the window
    output logic               timeout_o,
    output logic               overrun_o,
    output logic               down_o            // POWEROFF or FAULT since the last NORMAL
);

  logic               hs_busy;
  logic               ack_sync;
  logic               capture;
  logic               live;
  logic               sample;
  logic               open;
  logic               start;
  logic               clean_now;
  logic               quiet_now;
  logic               kill;

  logic               window_d;
  logic               window_q;  // opened by the request of the last tick
  logic               clean_d;
  logic               clean_q;
  logic               quiet_d;
  logic               quiet_q;
  logic               judge_d;
  logic               judge_q;
  logic               calm_d;
  logic               calm_q;
  logic               answer_judge_d;
  logic               answer_judge_q;
  logic               answer_calm_q;
  logic [EnergyW-1:0] answer_energy_q;
  logic               pending_d;
  logic               pending_q;
  logic [EnergyW-1:0] energy_q;
  logic               overrun_q;
  logic               down_q;
  logic               down;

  // HANDSHAKE
  // A request is never withdrawn: it stays up through a clock stop, a reset of the cluster and
  // its own timeout, because the cluster may still be closing its window on it. An answer that
  // comes while the last one still waits for the estimate pipeline is held at the port until
  // that one is taken, at most Clusters - 1 cycles.
  shp_req_ack_capture #(
      .Width   (CountW),
      .TimerW  (TimerW),
      .Withdraw(1'b0)
  ) u_handshake (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .us_tick_i   (us_tick_i),
      .count_i     (running_i && released_i),
      .timeout_us_i(timeout_us_i),
      .start_i     (start),
      .drop_i      (1'b0),
      .hold_i      (pending_q),
      .ack_i       (ack_i),
      .data_i      (cnt_i),
      .req_o       (req_o),
      .busy_o      (hs_busy),
      .ack_sync_o  (ack_sync),
      .capture_o   (capture),
      .data_o      (cnt_o),
      .timeout_o   (timeout_o)
  );

  // SAMPLE
  assign live      = normal_i && running_i && released_i;
  assign sample    = tick_i && en_i && live;
  assign open      = hs_busy || ack_sync;
  assign start     = sample && !open;

  // POWER-DOWN
  assign down      = down_q || dropping_i;

  // WINDOW
  assign clean_now = live && en_i && !compute_busy_i && !level_change_i && !period_change_i;
  assign quiet_now = !throttle_i && !stretch_i;
  assign kill      = (req_o && !live) || level_change_i || !en_i || down;

  always_comb begin
    window_d       = window_q;
    clean_d        = clean_q && clean_now;
    quiet_d        = quiet_q && quiet_now;
    judge_d        = judge_q;
    calm_d         = calm_q;
    answer_judge_d = answer_judge_q;
    pending_d      = pending_q;

    // The tick cycle belongs to both windows
    if (start) begin
      judge_d  = window_q && clean_q && clean_now;
      calm_d   = quiet_q && quiet_now;
      window_d = 1'b1;
      clean_d  = clean_now;
      quiet_d  = quiet_now;
    end else if (tick_i) begin
      window_d = 1'b0;
    end

    // The answer keeps the judgement of its own request, because the next request can rise
    // while the answer still waits for the estimate pipeline.
    if (capture) begin
      pending_d      = 1'b1;
      answer_judge_d = judge_q;
    end else if (grant_i) begin
      pending_d = 1'b0;
    end

    if (kill) begin
      judge_d        = 1'b0;
      answer_judge_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q  <= 1'b0;
      clean_q   <= 1'b0;
      quiet_q   <= 1'b0;
      judge_q   <= 1'b0;
      calm_q    <= 1'b0;
      answer_judge_q  <= 1'b0;
      answer_calm_q   <= 1'b0;
      answer_energy_q <= '0;
      pending_q <= 1'b0;
      energy_q  <= '0;
      overrun_q <= 1'b0;
      down_q    <= 1'b0;
    end else begin
      window_q  <= window_d;
      clean_q   <= clean_d;
      quiet_q   <= quiet_d;
      judge_q   <= judge_d;
      calm_q    <= calm_d;
      answer_judge_q <= answer_judge_d;
      pending_q <= pending_d;
      overrun_q <= sample && open;
      down_q    <= down && !normal_i;
      if (start) begin
        energy_q <= energy_i;
      end
      if (capture) begin
        answer_calm_q   <= calm_q;
        answer_energy_q <= energy_q;
      end
    end
  end

  assign busy_o    = open;
  assign pending_o = pending_q;
  assign energy_o  = answer_energy_q;
  assign judged_o  = answer_judge_q;
  assign calm_o    = answer_calm_q;
  assign overrun_o = overrun_q;
  assign down_o    = down;

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(ReqRiseAtTick_A, $rose(req_o) |-> $past(sample), clk_i, rst_ni)
  `SHP_ASSERT(ReqRiseAckLow_A, $rose(req_o) |-> !$past(ack_sync), clk_i, rst_ni)
  `SHP_ASSERT(ReqHeldUntilAck_A, req_o && !ack_sync |=> req_o, clk_i, rst_ni)
  `SHP_ASSERT(ReqFallsAfterAck_A, $fell(req_o) |-> $past(ack_sync), clk_i, rst_ni)
  `SHP_ASSERT(OneOutstanding_A, $rose(req_o) |-> $past(!req_o && !ack_sync), clk_i, rst_ni)
  `SHP_ASSERT(CaptureNeedsSlot_A, capture |-> !pending_q, clk_i, rst_ni)
  `SHP_ASSERT(GrantPending_A, grant_i |-> pending_q, clk_i, rst_ni)
  `SHP_ASSERT(OverrunAtTick_A, overrun_o |-> $past(tick_i && en_i), clk_i, rst_ni)
  `SHP_ASSERT(JudgedCleanWindow_A, $rose(req_o) && judge_q |-> $past(window_q && clean_q), clk_i,
              rst_ni)
  `SHP_ASSERT(NoJudgeWithoutEnable_A, judge_q |-> $past(en_i && !down), clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(ReqKnown_A, req_o, clk_i, rst_ni)
  `SHP_COVER(Overrun_C, overrun_o, clk_i, rst_ni)
  `SHP_ASSERT(AnswerJudgedOnce_A, $rose(answer_judge_q) |-> $past(capture), clk_i, rst_ni)
  `SHP_COVER(RequestOverWaitingAnswer_C, req_o && pending_q, clk_i, rst_ni)
  `SHP_COVER(JudgedAnswer_C, capture && judge_q, clk_i, rst_ni)
  `SHP_COVER(UnjudgedAnswer_C, capture && !judge_q, clk_i, rst_ni)
  `SHP_COVER(ReqThroughStop_C, req_o && !running_i, clk_i, rst_ni)

endmodule
