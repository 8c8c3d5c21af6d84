// Concurrent assertions of the power capping harness properties, bound into the harness.
`include "shp_assert.svh"

module shp_pcap_formal_sva
  import shp_pkg::*;
#(
    parameter int unsigned Clusters = NUM_CLUSTERS
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  tick_i,
    input logic [Clusters-1:0]                   en_i,
    input logic [Clusters-1:0]                   ack_i,
    input logic [Clusters-1:0]                   req_i,
    input logic [Clusters-1:0]                   pending_i,
    input logic [Clusters-1:0]                   judged_i,
    input logic [Clusters-1:0]                   down_i,
    input logic [Clusters-1:0]                   level_change_i,
    input logic [Clusters-1:0][PCAP_LEVEL_W-1:0] level_i,
    input logic [Clusters-1:0][  PCAP_RUN_W-1:0] run_i
);

  // OBSERVERS
  // A judged answer arms its cluster for one step by decision. The ack is synchronized here as
  // the port does it.
  logic [Clusters-1:0] judged_answer;
  logic [Clusters-1:0] decision_step;
  logic [Clusters-1:0] armed_q;
  logic [Clusters-1:0] pending_q;
  logic [Clusters-1:0] ack_meta_q;
  logic [Clusters-1:0] ack_sync_q;
  logic [Clusters-1:0] moved_q;  // level changed since the last sample tick

  assign judged_answer = pending_i & ~pending_q & judged_i;
  assign decision_step = level_change_i & en_i & ~down_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q    <= '0;
      pending_q  <= '0;
      ack_meta_q <= '0;
      ack_sync_q <= '0;
      moved_q    <= '0;
    end else begin
      armed_q    <= (armed_q & ~decision_step) | judged_answer;
      pending_q  <= pending_i;
      ack_meta_q <= ack_i;
      ack_sync_q <= ack_meta_q;
      moved_q    <= tick_i ? '0 : moved_q | level_change_i;
    end
  end

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)

  for (genvar n = 0; n < Clusters; n++) begin : g_cluster
    // ONE STEP PER JUDGED WINDOW
    `SHP_ASSERT(StepFromJudgedAnswer_A, decision_step[n] |-> armed_q[n], clk_i, rst_ni)
    `SHP_ASSERT(LevelOneStep_A,
                $changed(
                    level_i[n]
                ) && !$past(
                    down_i[n]
                ) |-> int'(level_i[n]) == int'($past(
                    level_i[n]
                )) + 1 || int'(level_i[n]) + 1 == int'($past(
                    level_i[n]
                )),
                clk_i, rst_ni)
    `SHP_ASSERT(DisabledStepAtTick_A,
                $changed(level_i[n]) && $past(!en_i[n] && !down_i[n]) |-> $past(tick_i), clk_i,
                rst_ni)

    `SHP_ASSERT(LevelOncePerTick_A, level_change_i[n] && !down_i[n] |-> !moved_q[n], clk_i, rst_ni)

    // LEVEL 0 WHILE DOWN
    `SHP_ASSERT(LevelZeroWhileDown_A, down_i[n] |=> level_i[n] == '0 && run_i[n] == '0, clk_i,
                rst_ni)

    // ONE REQUEST OPEN
    `SHP_ASSERT(RequestRisesClosed_A, $rose(req_i[n]) |-> !$past(ack_sync_q[n]), clk_i, rst_ni)
    `SHP_ASSERT(RequestFallsAnswered_A, $fell(req_i[n]) |-> $past(ack_sync_q[n]), clk_i, rst_ni)
    `SHP_ASSERT(RequestHeld_A, req_i[n] && !ack_sync_q[n] |=> req_i[n], clk_i, rst_ni)
  end

endmodule

bind shp_pcap_formal shp_pcap_formal_sva #(
    .Clusters(Clusters)
) u_pcap_formal_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .tick_i        (tick_i),
    .en_i          (en_i),
    .ack_i         (ack_i),
    .req_i         (req),
    .pending_i     (pending),
    .judged_i      (judged),
    .down_i        (down),
    .level_change_i(level_change),
    .level_i       (level),
    .run_i         (run)
);
