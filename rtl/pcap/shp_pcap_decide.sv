// Estimate pipeline of a group of clusters and the cap level and release run of each.
`include "shp_assert.svh"

module shp_pcap_decide
  import shp_pkg::*;
#(
    parameter int unsigned Clusters = NUM_CLUSTERS,
    parameter int unsigned CountW   = ACT_CNT_W,
    parameter int unsigned EnergyW  = PCAP_ENERGY_W,
    localparam int unsigned EstW    = CountW + EnergyW,
    localparam int unsigned IndexW  = (Clusters > 1) ? $clog2(Clusters) : 1,
    localparam int unsigned LevelW  = PCAP_LEVEL_W,
    localparam int unsigned RunW    = PCAP_RUN_W,
    localparam int unsigned HystW   = PCAP_HYST_W
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             tick_i,           // sample period tick
    input  logic [Clusters-1:0]              en_i,
    input  logic [Clusters-1:0]              down_i,           // POWEROFF or FAULT since NORMAL
    input  logic [   HystW-1:0]              hyst_i,
    input  logic [    RunW-1:0]              release_count_i,
    input  logic [Clusters-1:0][   EstW-1:0] budget_i,
    input  logic [Clusters-1:0]              pending_i,
    input  logic [Clusters-1:0][ CountW-1:0] cnt_i,
    input  logic [Clusters-1:0][EnergyW-1:0] energy_i,
    input  logic [Clusters-1:0]              judged_i,
    input  logic [Clusters-1:0]              calm_i,
    output logic [Clusters-1:0]              grant_o,
    output logic [Clusters-1:0][ LevelW-1:0] level_o,
    output logic [Clusters-1:0][   RunW-1:0] run_o,
    output logic [Clusters-1:0]              level_change_o,
    output logic [Clusters-1:0][   EstW-1:0] estimate_o,
    output logic [Clusters-1:0]              ceiling_o         // one cycle, over budget at 7
);

  localparam int unsigned ProdW = EstW + 6;  // difference times at most 49
  localparam logic [LevelW-1:0] Deepest = '1;

  typedef struct packed {
    logic              valid;
    logic [IndexW-1:0] cluster;
    logic              judged;
    logic              calm;
    logic [LevelW-1:0] level;
  } entry_t;

  logic   [            Clusters-1:0]             kill;
  logic   [            Clusters-1:0]             grant;
  logic   [              CountW-1:0]             cnt_sel;
  logic   [             EnergyW-1:0]             energy_sel;
  logic   [                EstW-1:0]             budget_sel;
  entry_t                                        entry;
  logic   [                EstW-1:0]             product_sum;
  logic   [                EstW-1:0]             product_carry;

  entry_t                                        s1_q;
  logic   [                EstW-1:0]             s1_sum_q;
  logic   [                EstW-1:0]             s1_carry_q;
  logic   [                EstW-1:0]             s1_budget_q;
  logic   [                EstW-1:0]             s1_band_q;
  entry_t                                        s2_q;
  logic   [                EstW-1:0]             s2_est_q;
  logic   [                EstW-1:0]             s2_budget_q;
  logic   [                EstW-1:0]             s2_bound_q;
  entry_t                                        s3_q;
  logic                                          s3_over_q;
  logic   [                  EstW:0]             s3_margin_q;  // bound - E, sign on top
  logic   [                EstW-1:0]             s3_bound_q;
  entry_t                                        s4_q;
  logic   [               ProdW-1:0]             s4_sum_q;
  logic   [               ProdW-1:0]             s4_carry_q;
  logic   [                EstW-1:0]             s4_bound_q;
  entry_t                                        s5_q;
  logic   [               ProdW-1:0]             s5_scaled_q;
  logic   [                EstW-1:0]             s5_bound_q;
  entry_t                                        s6_q;
  logic                                          s6_pass_q;

  logic   [               ProdW-1:0]             margin;
  logic   [               ProdW-1:0]             term_a;
  logic   [               ProdW-1:0]             term_b;
  logic   [               ProdW-1:0]             term_c;
  logic   [            Clusters-1:0]             deeper;
  logic   [            Clusters-1:0]             judge_release;
  logic   [            Clusters-1:0][LevelW-1:0] level_d;
  logic   [            Clusters-1:0][LevelW-1:0] level_q;
  logic   [            Clusters-1:0][  RunW-1:0] run_d;
  logic   [            Clusters-1:0][  RunW-1:0] run_q;
  logic   [            Clusters-1:0]             ceiling_d;
  logic   [            Clusters-1:0]             ceiling_q;
  logic   [            Clusters-1:0]             moved_d;
  logic   [            Clusters-1:0]             moved_q;  // level changed after the last tick
  logic   [            Clusters-1:0][  EstW-1:0] estimate_q;

  // An entry in flight loses its judgement when its cluster's level moves, when EN clears or
  // when the cluster goes down, so a decision always acts on the level its window ran at.
  assign kill = level_change_o | ~en_i | down_i;

  function automatic entry_t advance(entry_t e, logic [Clusters-1:0] k, logic keep);
    entry_t next;
    next        = e;
    next.judged = e.judged && keep && !k[e.cluster];
    return next;
  endfunction

  // SELECT
  // Lowest index first. Every cluster has at most one answer waiting and a new one only after
  // its next tick, so no answer waits more than Clusters - 1 cycles.
  assign grant = pending_i & ~(pending_i - Clusters'(1));

  always_comb begin
    entry      = '0;
    cnt_sel    = '0;
    energy_sel = '0;
    budget_sel = '0;
    for (int unsigned n = 0; n < Clusters; n++) begin
      // The grant is one-hot, so the multiply operands take an AND-OR mux and no priority chain
      cnt_sel |= cnt_i[n] & {CountW{grant[n]}};
      energy_sel |= energy_i[n] & {EnergyW{grant[n]}};
      if (grant[n]) begin
        entry.valid   = 1'b1;
        entry.cluster = IndexW'(n);
        entry.judged  = judged_i[n] && !kill[n];
        entry.calm    = calm_i[n];
        entry.level   = level_q[n];
        budget_sel    = budget_i[n];
      end
    end
  end

  assign grant_o = grant;

  // PIPELINE
  // The product is reduced to a sum and a carry in stage 1 and added in stage 2, because the
  // operand mux, the partial products and a carry-propagate add do not fit one cycle.
  always_comb begin
    logic [EstW-1:0] row;
    logic [EstW-1:0] sum;
    product_sum   = EstW'(cnt_sel) & {EstW{energy_sel[0]}};
    product_carry = '0;
    for (int unsigned i = 1; i < EnergyW; i++) begin
      row           = (EstW'(cnt_sel) & {EstW{energy_sel[i]}}) << i;
      sum           = product_sum ^ product_carry ^ row;
      product_carry = ((product_sum & product_carry) | (product_sum & row)
                      | (product_carry & row)) << 1;
      product_sum   = sum;
    end
  end

  // The release test E x c < bound x (c - 1) is taken as (bound - E) x c > bound, which needs one
  // constant multiply instead of two. For k of 2 or more c is (9-k)^2 and c - 1 is (10-k)(8-k).
  // Level 1 uses c = 8 because level 0 removes no edge, so the lighter rate is 8/7 and not 64/63.
  // The constant takes up to three shifted copies of the margin. They are reduced to a sum and a
  // carry in stage 4 and added in stage 5, because a three-operand add behind the level mux does
  // not fit one cycle.
  assign margin = s3_margin_q[EstW] ? '0 : ProdW'(s3_margin_q[EstW-1:0]);

  always_comb begin
    term_a = '0;
    term_b = '0;
    term_c = '0;
    unique case (s3_q.level)
      3'd1: term_a = margin << 3;
      3'd2: begin
        term_a = margin << 5;
        term_b = margin << 4;
        term_c = margin;
      end
      3'd3: begin
        term_a = margin << 5;
        term_b = margin << 2;
      end
      3'd4: begin
        term_a = margin << 4;
        term_b = margin << 3;
        term_c = margin;
      end
      3'd5: term_a = margin << 4;
      3'd6: begin
        term_a = margin << 3;
        term_c = margin;
      end
      3'd7: term_a = margin << 2;
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q        <= '0;
      s1_sum_q    <= '0;
      s1_carry_q  <= '0;
      s1_budget_q <= '0;
      s1_band_q   <= '0;
      s2_q        <= '0;
      s2_est_q    <= '0;
      s2_budget_q <= '0;
      s2_bound_q  <= '0;
      s3_q        <= '0;
      s3_over_q   <= 1'b0;
      s3_margin_q <= '0;
      s3_bound_q  <= '0;
      s4_q        <= '0;
      s4_sum_q    <= '0;
      s4_carry_q  <= '0;
      s4_bound_q  <= '0;
      s5_q        <= '0;
      s5_scaled_q <= '0;
      s5_bound_q  <= '0;
      s6_q        <= '0;
      s6_pass_q   <= 1'b0;
      estimate_q  <= '0;
    end else begin
      // Product as sum and carry, and the hysteresis band
      s1_q        <= entry;
      s1_sum_q    <= product_sum;
      s1_carry_q  <= product_carry;
      s1_budget_q <= budget_sel;
      s1_band_q   <= budget_sel >> hyst_i;

      // Estimate and release bound
      s2_q        <= advance(s1_q, kill, 1'b1);
      s2_est_q    <= s1_sum_q + s1_carry_q;
      s2_budget_q <= s1_budget_q;
      s2_bound_q  <= s1_budget_q - s1_band_q;

      // Budget compare and release margin
      s3_q        <= advance(s2_q, kill, 1'b1);
      s3_over_q   <= s2_est_q > s2_budget_q;
      s3_margin_q <= {1'b0, s2_bound_q} - {1'b0, s2_est_q};
      s3_bound_q  <= s2_bound_q;
      if (s2_q.valid) begin
        estimate_q[s2_q.cluster] <= s2_est_q;
      end

      // Scaled margin as sum and carry
      s4_q        <= advance(s3_q, kill, !s3_over_q);
      s4_sum_q    <= term_a ^ term_b ^ term_c;
      s4_carry_q  <= ((term_a & term_b) | (term_a & term_c) | (term_b & term_c)) << 1;
      s4_bound_q  <= s3_bound_q;

      // Scaled margin
      s5_q        <= advance(s4_q, kill, 1'b1);
      s5_scaled_q <= s4_sum_q + s4_carry_q;
      s5_bound_q  <= s4_bound_q;

      // Release test
      s6_q        <= advance(s5_q, kill, 1'b1);
      s6_pass_q   <= s5_scaled_q > ProdW'(s5_bound_q);
    end
  end

  // LEVELS
  always_comb begin
    deeper        = '0;
    judge_release = '0;
    for (int unsigned n = 0; n < Clusters; n++) begin
      deeper[n] = s3_q.valid && s3_q.judged && s3_over_q && (s3_q.cluster == IndexW'(n));
      judge_release[n] = s6_q.valid && s6_q.judged && (s6_q.cluster == IndexW'(n))
          && (level_q[n] != '0);
    end
  end

  always_comb begin
    for (int unsigned n = 0; n < Clusters; n++) begin
      level_d[n]   = level_q[n];
      run_d[n]     = run_q[n];
      ceiling_d[n] = 1'b0;
      if (down_i[n]) begin
        level_d[n] = '0;
        run_d[n]   = '0;
      end else if (!en_i[n]) begin
        run_d[n] = '0;
        // A level that moved after the last tick is held to the next one, because the slices
        // need a level to stay one microsecond before they take the next.
        if (tick_i && level_q[n] != '0 && !moved_q[n]) begin
          level_d[n] = level_q[n] - LevelW'(1);
        end
      end else if (deeper[n]) begin
        run_d[n] = '0;
        if (level_q[n] == Deepest) begin
          ceiling_d[n] = 1'b1;
        end else begin
          level_d[n] = level_q[n] + LevelW'(1);
        end
      end else if (judge_release[n]) begin
        if (s6_pass_q && s6_q.calm) begin
          if (run_q[n] + RunW'(1) >= release_count_i) begin
            level_d[n] = level_q[n] - LevelW'(1);
            run_d[n]   = '0;
          end else begin
            run_d[n] = run_q[n] + RunW'(1);
          end
        end else begin
          run_d[n] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q   <= '0;
      run_q     <= '0;
      ceiling_q <= '0;
      moved_q   <= '0;
    end else begin
      level_q   <= level_d;
      run_q     <= run_d;
      ceiling_q <= ceiling_d;
      moved_q   <= moved_d;
    end
  end

  always_comb begin
    for (int unsigned n = 0; n < Clusters; n++) begin
      level_change_o[n] = level_d[n] != level_q[n];
      moved_d[n]        = !tick_i && (moved_q[n] || level_change_o[n]);
    end
  end

  assign level_o    = level_q;
  assign run_o      = run_q;
  assign estimate_o = estimate_q;
  assign ceiling_o  = ceiling_q;

  // ASSERTIONS
  logic [Clusters-1:0] rise;
  logic [Clusters-1:0] fall;
  logic                s3_acts;
  logic                s6_acts;

  always_comb begin
    for (int unsigned n = 0; n < Clusters; n++) begin
      rise[n] = {1'b0, level_d[n]} == {1'b0, level_q[n]} + 1'b1;
      fall[n] = {1'b0, level_d[n]} + 1'b1 == {1'b0, level_q[n]};
    end
  end

  assign s3_acts = s3_q.valid && s3_q.judged && en_i[s3_q.cluster] && !down_i[s3_q.cluster];
  assign s6_acts = s6_q.valid && s6_q.judged && en_i[s6_q.cluster] && !down_i[s6_q.cluster];

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(OneGrant_A, $onehot0(grant), clk_i, rst_ni)
  `SHP_ASSERT(DecisionOnLevel_A, s3_acts |-> s3_q.level == level_q[s3_q.cluster], clk_i, rst_ni)
  `SHP_ASSERT(ReleaseOnLevel_A, s6_acts |-> s6_q.level == level_q[s6_q.cluster], clk_i, rst_ni)
  `SHP_ASSERT(OneDecisionPerCycle_A, !(|(deeper & judge_release)), clk_i, rst_ni)

  for (genvar n = 0; n < Clusters; n++) begin : g_level_checks
    `SHP_ASSERT(LevelOneStep_A, level_change_o[n] |-> rise[n] || fall[n] || down_i[n], clk_i,
                rst_ni)
    `SHP_ASSERT(DeeperFromJudged_A, rise[n] |-> deeper[n] && en_i[n], clk_i, rst_ni)
    `SHP_ASSERT(LighterFromJudgedOrTick_A,
                fall[n] |-> judge_release[n] || down_i[n] || (!en_i[n] && tick_i), clk_i, rst_ni)
    `SHP_ASSERT(RunFromJudged_A, run_d[n] != run_q[n] && run_d[n] != '0 |-> judge_release[n], clk_i,
                rst_ni)
    `SHP_ASSERT(DownAtZero_A, down_i[n] |=> level_q[n] == '0 && run_q[n] == '0, clk_i, rst_ni)
    `SHP_ASSERT(CeilingAtDeepest_A, ceiling_q[n] |-> level_q[n] == Deepest, clk_i, rst_ni)
    `SHP_ASSERT(StepHeldAfterMove_A, !en_i[n] && moved_q[n] && !down_i[n] |-> !level_change_o[n],
                clk_i, rst_ni)
    `SHP_COVER(StepHeld_C, tick_i && !en_i[n] && moved_q[n] && level_q[n] != '0, clk_i, rst_ni)
  end
  `SHP_COVER(Deeper_C, |deeper, clk_i, rst_ni)
  `SHP_COVER(Release_C, |judge_release && s6_pass_q && s6_q.calm, clk_i, rst_ni)
  `SHP_COVER(ReleaseNotCalm_C, |judge_release && s6_pass_q && !s6_q.calm, clk_i, rst_ni)
  `SHP_COVER(Ceiling_C, |ceiling_q, clk_i, rst_ni)
  `SHP_COVER(KilledInFlight_C, s2_q.valid && s2_q.judged && kill[s2_q.cluster], clk_i, rst_ni)

endmodule
