// Concurrent assertions of the progress bound, bound into the progress harness.
`include "shp_assert.svh"

module shp_progress_sva #(
    parameter int unsigned N          = 4,
    parameter int unsigned Stages     = 5,
    parameter int unsigned Windows[5] = '{32, 60, 22, 22, 46},
    parameter int unsigned HoldLimit  = 24
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] target_i,
    input logic [N-1:0] at_target_i,
    input logic [N-1:0] token_hold_i,
    input logic [Stages:0] mark_i,
    input logic         facts_i,
    input logic [  4:0] quiet_i,
    input logic         fw_valid_i,
    input logic         fw_done_i,
    input logic         aon_valid_i,
    input logic         aon_done_i,
    input logic [  2:0] rush_limit_i
);

  // Cycle at which each window ends, counted from the last target change
  typedef int unsigned ends_t[Stages+1];

  function automatic ends_t window_ends();
    ends_t ends;
    ends[0] = 0;
    for (int unsigned m = 1; m <= Stages; m++) begin
      ends[m] = ends[m-1] + Windows[m-1];
    end
    return ends;
  endfunction

  localparam ends_t Ends = window_ends();
  localparam int unsigned Bound = Ends[Stages];
  localparam int unsigned SettleW = $clog2(Bound + 1);
  localparam int unsigned HeldW = $clog2(HoldLimit + 1);

  // TARGET AGE
  logic [N-1:0] target_q;
  logic [SettleW-1:0] settle_q;
  logic done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_q <= '0;
      settle_q <= '0;
      done_q   <= 1'b0;
    end else begin
      target_q <= target_i;
      done_q   <= &at_target_i;
      if (target_i != target_q) begin
        settle_q <= '0;
      end else if (settle_q != SettleW'(Bound)) begin
        settle_q <= settle_q + 1'b1;
      end
    end
  end

  // TOKEN HOLD LENGTH
  logic [N-1:0][HeldW-1:0] held_q;

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  for (genvar d = 0; d < N; d++) begin : g_held
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q[d] <= '0;
      end else if (!token_hold_i[d]) begin
        held_q[d] <= '0;
      end else if (held_q[d] != HeldW'(HoldLimit)) begin
        held_q[d] <= held_q[d] + 1'b1;
      end
    end

    `SHP_ASSERT(TokenHoldBound_A, held_q[d] < HeldW'(HoldLimit), clk_i, rst_ni)
  end

  // Each milestone holds at the end of its window, as the stage proofs chain them
  for (genvar m = 1; m < Stages; m++) begin : g_milestone
    `SHP_ASSERT(MilestoneOnTime_A, settle_q == SettleW'(Ends[m]) && target_i == target_q |-> mark_i[m],
                clk_i, rst_ni)
  end

  `SHP_ASSERT(ReachableFacts_A, facts_i, clk_i, rst_ni)
  `SHP_ASSERT(ProgressBound_A, settle_q == SettleW'(Bound) && target_i == target_q |-> &at_target_i,
              clk_i, rst_ni)
  `SHP_ASSERT(TargetKept_A, done_q && target_i == target_q |-> &at_target_i, clk_i, rst_ni)
  // ENVIRONMENT
  // The formal harness assumes these.
  `SHP_ASSERT(FwDropAfterDone_A, fw_done_i |=> !fw_valid_i, clk_i, rst_ni)
  `SHP_ASSERT(AonDropAfterDone_A, aon_done_i |=> !aon_valid_i, clk_i, rst_ni)
  `SHP_ASSERT(RushLimitSet_A, rush_limit_i != 3'd0, clk_i, rst_ni)

  `SHP_COVER(AllNormal_C, &at_target_i && target_i == '1 && settle_q > 0, clk_i, rst_ni)
  `SHP_COVER(QuietWindow_C, quiet_i == 5'd10, clk_i, rst_ni)
  `SHP_COVER(LongWait_C, settle_q == SettleW'(Bound / 2) && target_i == target_q && !(&at_target_i),
             clk_i, rst_ni)

endmodule

bind shp_progress_formal shp_progress_sva #(
    .N        (4),
    .Windows  (Windows),
    .HoldLimit(HoldLimit)
) u_progress_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .target_i    (target),
    .at_target_i (at_target),
    .token_hold_i(token_hold),
    .mark_i      (mark),
    .facts_i     (facts_hold),
    .quiet_i     (quiet),
    .fw_valid_i  (fw_req_i.valid),
    .fw_done_i   (fw_rsp.done),
    .aon_valid_i (aon_req_i.valid),
    .aon_done_i  (aon_rsp.done),
    .rush_limit_i(rush_limit_i)
);
