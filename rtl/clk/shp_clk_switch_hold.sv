// Holds a new target of a COMPUTE slice back until its divider has stopped removing edges.
`include "shp_assert.svh"

module shp_clk_switch_hold #(
  parameter int unsigned NumSrc  = 6,
  parameter int unsigned BootIdx = 0,
  parameter int unsigned WaitW   = 8   // a target waits 2**WaitW - 1 cycles at most
) (
  input  logic              clk_i,     // sequencer clock
  input  logic              rst_ni,
  input  logic [NumSrc-1:0] tgt_i,     // one-hot
  input  logic              urgent_i,  // failover target, passed on at once
  input  logic              busy_i,    // switch sequencer busy
  output logic [NumSrc-1:0] tgt_o,     // to the switch sequencer
  output logic              hush_o,    // to the divider
  input  logic              ack_i,     // divider clock
  output logic              busy_o     // a target is held back
);

  localparam logic [NumSrc-1:0] BootLeg = NumSrc'(1) << BootIdx;

  logic              ack;
  logic [NumSrc-1:0] tgt_q;
  logic              hush_q;
  logic [ WaitW-1:0] wait_q;
  logic              late;
  logic              pending;
  logic              hushed;
  logic              waiting;

  shp_sync_2ff u_ack_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (ack_i),
    .q_o   (ack)
  );

  // HANDSHAKE
  // Four phases: the hush rises only once the acknowledge reads low and falls only once it reads
  // high, so an acknowledge left over from the last switch is never taken for the next one. The
  // hush never moves without its acknowledge, also when a target has gone out on the timeout, or
  // a late acknowledge could be taken for a new one.
  assign pending = tgt_i != tgt_q;
  assign hushed  = hush_q && ack;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hush_q <= 1'b0;
    end else if (!hush_q && !ack && (pending || busy_i)) begin
      hush_q <= 1'b1;
    end else if (hushed && !pending && !busy_i) begin
      hush_q <= 1'b0;
    end
  end

  // TIMEOUT
  // A divider whose source has stopped never answers, so a target goes out anyway after the
  // timeout. It covers two round trips through the slowest legal source, one for the last drop
  // of the hush and one for the new rise.
  assign waiting = pending && !urgent_i && !hushed;
  assign late    = &wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!waiting) begin
      wait_q <= '0;
    end else if (!late) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // TARGET
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tgt_q <= BootLeg;
    end else if (pending && (urgent_i || hushed || late)) begin
      tgt_q <= tgt_i;
    end
  end

  // A failover target goes out in the cycle it arrives, as it did without the hold, because its
  // old source may have stopped. The hush then reaches the divider a few edges after the switch
  // has started.
  assign tgt_o  = urgent_i ? tgt_i : tgt_q;
  assign hush_o = hush_q;
  assign busy_o = pending && !urgent_i;

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(TargetOneHot_A, $onehot(tgt_q), clk_i, rst_ni)
  `SHP_ASSERT(PassedHushed_A, $changed(tgt_q) |-> $past(urgent_i || hushed || late), clk_i,
              rst_ni)
  `SHP_ASSERT(HushRisesAfterLowAck_A, $rose(hush_q) |-> $past(!ack), clk_i, rst_ni)
  `SHP_ASSERT(HushFallsAfterHighAck_A, $fell(hush_q) |-> $past(ack), clk_i, rst_ni)
  `SHP_ASSERT(HushHeldWhileBusy_A, $fell(hush_q) |-> $past(!busy_i && !pending), clk_i, rst_ni)

endmodule
