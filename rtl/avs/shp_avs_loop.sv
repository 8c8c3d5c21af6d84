// Trim loop of one rail: samples, decisions, bounds, freeze, hold and stop.
`include "shp_assert.svh"

module shp_avs_loop
  import shp_pkg::*;
#(
    parameter int unsigned Rail = 0
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             us_tick_i,
    input  avs_rail_cfg_t                                    cfg_i,
    input  logic                                             ctrl_we_i,
    input  logic           [   NUM_CPMS-1:0]                 cpm_mask_i,
    input  dom_vec_t                                         dom_normal_i,
    input  dom_vec_t                                         dom_was_normal_i,
    input  dom_vec_t                                         dom_unpowered_i,
    input  dom_vec_t                                         dom_was_unpowered_i,
    input  logic           [   NUM_CPMS-1:0]                 live_i,
    input  logic                                             freeze_i,
    input  trim_rsp_t                                        trim_rsp_i,
    input  logic           [   NUM_CPMS-1:0]                 cpm_busy_i,
    input  logic           [   NUM_CPMS-1:0]                 cpm_valid_i,
    input  logic           [   NUM_CPMS-1:0][CPM_CODE_W-1:0] cpm_code_i,
    input  logic           [   NUM_CPMS-1:0]                 cpm_crit_i,
    input  logic           [   NUM_CPMS-1:0]                 cpm_timeout_i,
    output logic                                             start_o,
    output logic                                             abort_o,
    output logic           [ CPM_CODE_W-1:0]                 crit_o,
    output trim_t                                            trim_o,
    output avs_rail_stat_t                                   stat_o,
    output avs_err_t                                         err_evt_o
);

  localparam logic [NUM_CPMS-1:0] RailCpms = CPM_OF_RAIL[Rail];
  localparam dom_vec_t RailDoms = RAIL_DOMAINS[Rail];

  // Minimum tree, one registered level per pair stage, then a registered window compare
  localparam int unsigned TreeLevels = 4;
  localparam int unsigned TreeLeaves = 16;
  localparam int unsigned KeyW = CPM_CODE_W + 1;  // {no answer, code}
  localparam logic [2:0] FlushCycles = 3'(TreeLevels + 1);

  localparam int unsigned SumW = TRIM_W + 2;

  // Monitor of each domain of the rail
  function automatic logic [NUM_DOMAINS-1:0][NUM_CPMS-1:0] domain_cpm_table();
    logic [NUM_DOMAINS-1:0][NUM_CPMS-1:0] t;
    t = '0;
    for (int unsigned m = 0; m < NUM_CPMS; m++) begin
      if (RailCpms[m]) t[CPM_DOMAIN[m]][m] = 1'b1;
    end
    return t;
  endfunction

  localparam logic [NUM_DOMAINS-1:0][NUM_CPMS-1:0] DomainCpm = domain_cpm_table();

  // Sample control
  logic                                     running_d;
  logic                                     running_q;
  logic        [             2:0]           flush_d;
  logic        [             2:0]           flush_q;
  logic        [AVS_PERIOD_W-1:0]           period_cnt_d;
  logic        [AVS_PERIOD_W-1:0]           period_cnt_q;
  logic                                     early_d;
  logic                                     early_q;
  logic        [             1:0]           ready_q;
  logic                                     stop_d;
  logic                                     stop_q;
  logic                                     crit_done_d;
  logic                                     crit_done_q;
  logic        [  CPM_CODE_W-1:0]           crit_q;  // window and steps of the running sample
  logic        [  CPM_CODE_W-1:0]           lo_q;
  logic        [  CPM_CODE_W-1:0]           hi_q;
  logic        [ AVS_COUNT_W-1:0]           down_count_q;
  logic        [  AVS_STEP_W-1:0]           step_up_q;
  logic        [TRIM_LIMIT_W-1:0]           max_down_q;
  logic        [TRIM_LIMIT_W-1:0]           max_up_q;
  logic                                     settled;
  logic                                     abort;
  logic                                     sample_due;
  logic                                     start;
  logic                                     sample_end;
  logic                                     decide;
  logic                                     step_timeout;

  // Minimum tree
  logic        [  TreeLeaves-1:0][KeyW-1:0] leaf;
  logic        [TreeLeaves/2-1:0][KeyW-1:0] level1_q;
  logic        [TreeLeaves/4-1:0][KeyW-1:0] level2_q;
  logic        [TreeLeaves/8-1:0][KeyW-1:0] level3_q;
  logic        [        KeyW-1:0]           root_q;
  logic                                     none_q;
  logic                                     below_lo_q;
  logic                                     above_hi_q;

  // Power-up hold
  logic        [ NUM_DOMAINS-1:0]           leave_off;  // leaves OFF or FAULT for a power-up
  logic        [ NUM_DOMAINS-1:0]           watched;
  logic        [ NUM_DOMAINS-1:0]           measured;
  logic        [ NUM_DOMAINS-1:0]           hold_d;
  logic        [ NUM_DOMAINS-1:0]           hold_q;
  logic        [ NUM_DOMAINS-1:0]           seen_d;
  logic        [ NUM_DOMAINS-1:0]           seen_q;
  logic        [ NUM_DOMAINS-1:0]           asked_d;  // requested by a sample since the power-up start
  logic        [ NUM_DOMAINS-1:0]           asked_q;
  logic                                     held;
  logic                                     powerup;
  logic                                     monitored_up;

  // Decisions
  logic                                     crit_hit;
  logic                                     decide_up;
  logic                                     decide_down;
  logic                                     decide_clear;
  logic                                     run_full;
  logic        [ AVS_COUNT_W-1:0]           run_d;
  logic        [ AVS_COUNT_W-1:0]           run_q;
  logic signed [        SumW-1:0]           trim_wide;
  logic signed [        SumW-1:0]           trim_pos;
  logic signed [        SumW-1:0]           step_wide;
  logic signed [        SumW-1:0]           max_up_wide;
  logic signed [        SumW-1:0]           min_down_wide;
  logic signed [        SumW-1:0]           crit_sum;
  logic signed [        SumW-1:0]           up_sum;
  logic signed [        SumW-1:0]           down_sum;
  logic signed [        SumW-1:0]           new_wide;
  logic                                     ceiling;
  trim_t                                    trim_d;
  trim_t                                    trim_q;

  // Status and events
  logic        [  CPM_CODE_W-1:0]           margin_q;
  logic        [    NUM_CPMS-1:0]           live_q;
  avs_err_t                                 err_d;
  avs_err_t                                 err_q;

  // POWER-UP HOLD
  assign leave_off = RailDoms & dom_was_unpowered_i & ~dom_unpowered_i;

  // A domain whose monitor is masked counts as a domain without one, so its hold ends at NORMAL
  always_comb begin
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      watched[d] = (DomainCpm[d] & ~cpm_mask_i) != '0;
    end
  end

  always_comb begin
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      measured[d] = !watched[d] || seen_q[d];
      seen_d[d]   = seen_q[d];
      asked_d[d]  = asked_q[d];
      if (leave_off[d]) begin
        seen_d[d]  = 1'b0;
        asked_d[d] = 1'b0;
      end else begin
        // An answer captured before the power-up start does not end the hold
        if (decide && asked_q[d] && |(DomainCpm[d] & cpm_valid_i)) begin
          seen_d[d] = 1'b1;
        end
        if (start && |(DomainCpm[d] & live_i)) begin
          asked_d[d] = 1'b1;
        end
      end
      hold_d[d] = hold_q[d];
      if (leave_off[d]) begin
        hold_d[d] = 1'b1;
      end else if (dom_unpowered_i[d] || (dom_normal_i[d] && measured[d])) begin
        hold_d[d] = 1'b0;
      end
    end
  end

  assign held = |hold_q;
  assign powerup = |leave_off;
  assign monitored_up = |(watched & ~dom_was_normal_i & dom_normal_i);

  // SAMPLE CONTROL
  // No sample starts in the first two cycles after reset, while the ack synchronizers still read
  // their reset value and a monitor may hold the ack of a request that the reset withdrew.
  assign settled = trim_q == trim_rsp_i.applied;
  assign abort = !cfg_i.en || stop_q || step_timeout || freeze_i;
  assign step_timeout = trim_rsp_i.step_end && trim_rsp_i.timeout;
  assign sample_due = (period_cnt_q >= cfg_i.period_us) || early_q;
  assign start        = !abort && ready_q[1] && !running_q && (flush_q == '0) && settled
                      && !trim_rsp_i.busy && !powerup && !crit_hit && sample_due;
  assign sample_end = running_q && ((cpm_busy_i & RailCpms) == '0);
  assign decide = (flush_q == 3'd1) && !abort;

  always_comb begin
    running_d    = running_q;
    flush_d      = flush_q;
    period_cnt_d = period_cnt_q;
    early_d      = early_q || monitored_up;
    crit_done_d  = crit_done_q;

    if (us_tick_i && (period_cnt_q != '1)) begin
      period_cnt_d = period_cnt_q + AVS_PERIOD_W'(1);
    end
    if (flush_q != '0) begin
      flush_d = flush_q - 3'd1;
    end

    if (start) begin
      running_d    = 1'b1;
      period_cnt_d = '0;
      early_d      = 1'b0;
      crit_done_d  = 1'b0;
    end
    if (sample_end) begin
      running_d = 1'b0;
      flush_d   = FlushCycles;
    end
    if (crit_hit) begin
      crit_done_d = 1'b1;
    end

    if (abort) begin
      running_d = 1'b0;
      flush_d   = '0;
    end
    if (!cfg_i.en || stop_q) begin
      period_cnt_d = '0;
      early_d      = 1'b0;
    end
  end

  always_comb begin
    stop_d = stop_q;
    if (ctrl_we_i) begin
      stop_d = 1'b0;
    end
    if (step_timeout) begin
      stop_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q        <= '0;
      running_q      <= 1'b0;
      flush_q        <= '0;
      period_cnt_q   <= '0;
      early_q        <= 1'b0;
      stop_q         <= 1'b0;
      crit_done_q    <= 1'b0;
      crit_q         <= AVS_CRIT_RESET;
      lo_q           <= AVS_LO_RESET;
      hi_q           <= AVS_HI_RESET;
      down_count_q   <= AVS_DOWN_COUNT_RESET;
      step_up_q      <= AVS_STEP_UP_RESET;
      max_down_q     <= AVS_MAX_DOWN_RESET;
      max_up_q       <= AVS_MAX_UP_RESET;
      live_q         <= '0;
      hold_q         <= '0;
      seen_q         <= '0;
      asked_q        <= '0;
    end else begin
      ready_q        <= {ready_q[0], 1'b1};
      running_q      <= running_d;
      flush_q        <= flush_d;
      period_cnt_q   <= period_cnt_d;
      early_q        <= early_d;
      stop_q         <= stop_d;
      crit_done_q    <= crit_done_d;
      hold_q         <= hold_d & RailDoms;
      seen_q         <= seen_d & RailDoms;
      asked_q        <= asked_d & RailDoms;
      if (start) begin
        crit_q       <= cfg_i.crit;
        lo_q         <= cfg_i.lo;
        hi_q         <= cfg_i.hi;
        down_count_q <= cfg_i.down_count;
        step_up_q    <= cfg_i.step_up;
        max_down_q   <= cfg_i.max_down;
        max_up_q     <= cfg_i.max_up;
        live_q       <= live_i & RailCpms;
      end
    end
  end

  // MINIMUM TREE
  always_comb begin
    leaf = '1;
    for (int unsigned m = 0; m < NUM_CPMS; m++) begin
      if (RailCpms[m] && cpm_valid_i[m]) leaf[m] = {1'b0, cpm_code_i[m]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level1_q   <= '1;
      level2_q   <= '1;
      level3_q   <= '1;
      root_q     <= '1;
      none_q     <= 1'b1;
      below_lo_q <= 1'b0;
      above_hi_q <= 1'b0;
    end else begin
      for (int unsigned i = 0; i < TreeLeaves / 2; i++) begin
        level1_q[i] <= (leaf[2*i] < leaf[2*i+1]) ? leaf[2*i] : leaf[2*i+1];
      end
      for (int unsigned i = 0; i < TreeLeaves / 4; i++) begin
        level2_q[i] <= (level1_q[2*i] < level1_q[2*i+1]) ? level1_q[2*i] : level1_q[2*i+1];
      end
      for (int unsigned i = 0; i < TreeLeaves / 8; i++) begin
        level3_q[i] <= (level2_q[2*i] < level2_q[2*i+1]) ? level2_q[2*i] : level2_q[2*i+1];
      end
      root_q     <= (level3_q[0] < level3_q[1]) ? level3_q[0] : level3_q[1];
      none_q     <= root_q[KeyW-1];
      below_lo_q <= root_q[CPM_CODE_W-1:0] < lo_q;
      above_hi_q <= root_q[CPM_CODE_W-1:0] > hi_q;
    end
  end

  // DECISIONS
  assign crit_hit = |(cpm_crit_i & RailCpms) && !crit_done_q && cfg_i.en && !stop_q;
  assign decide_clear = decide && !crit_done_q && none_q;
  assign decide_up = decide && !crit_done_q && !none_q && below_lo_q;
  assign run_full = (run_q + AVS_COUNT_W'(1)) >= down_count_q;
  assign decide_down   = decide && !crit_done_q && !none_q && !below_lo_q && above_hi_q && run_full
                       && !held;

  always_comb begin
    run_d = run_q;
    if (decide && !crit_done_q) begin
      run_d = (!none_q && !below_lo_q && above_hi_q && !run_full && !held)
            ? run_q + AVS_COUNT_W'(1) : '0;
    end
    if (crit_hit || trim_rsp_i.step_end || abort) begin
      run_d = '0;
    end
  end

  assign trim_wide     = SumW'(trim_q);
  assign trim_pos      = (trim_q < 0) ? '0 : trim_wide;
  assign step_wide     = SumW'(step_up_q);
  assign max_up_wide   = SumW'(max_up_q);
  assign min_down_wide = -SumW'(max_down_q);
  assign crit_sum      = trim_pos + step_wide;
  assign up_sum        = trim_wide + step_wide;
  assign down_sum      = trim_wide - SumW'(1);

  always_comb begin
    new_wide = trim_wide;
    ceiling  = 1'b0;
    if (crit_hit) begin
      new_wide = crit_sum;
      ceiling  = crit_sum > max_up_wide;
    end else if (decide_up) begin
      new_wide = up_sum;
      ceiling  = up_sum > max_up_wide;
    end else if (decide_down) begin
      new_wide = down_sum;
    end else if (decide_clear) begin
      new_wide = trim_pos;
    end

    if (new_wide > max_up_wide) begin
      new_wide = max_up_wide;
    end else if (new_wide < min_down_wide) begin
      new_wide = min_down_wide;
    end
  end

  // A decision and the bound apply only on a cycle with a decision, so a limit written between
  // samples moves the trim only at the next decision.
  always_comb begin
    trim_d = trim_q;
    if (crit_hit || decide_up || decide_down || decide_clear) begin
      trim_d = trim_t'(new_wide);
    end
    if (step_timeout) begin
      trim_d = trim_rsp_i.applied;
    end
    if ((freeze_i || held || powerup) && (trim_d < 0)) begin
      trim_d = '0;
    end
    if (!cfg_i.en) begin
      trim_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trim_q <= '0;
      run_q  <= '0;
    end else begin
      trim_q <= trim_d;
      run_q  <= run_d;
    end
  end

  // STATUS AND EVENTS
  always_comb begin
    err_d              = '0;
    err_d.crit         = crit_hit;
    err_d.ceiling      = (crit_hit || decide_up) && ceiling;
    err_d.cpm_timeout  = |(cpm_timeout_i & RailCpms);
    err_d.vreg_timeout = step_timeout;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      margin_q <= '0;
      err_q    <= '0;
    end else begin
      err_q <= err_d;
      if (decide && !none_q) begin
        margin_q <= root_q[CPM_CODE_W-1:0];
      end
    end
  end

  assign start_o       = start;
  assign abort_o       = abort;
  assign crit_o        = crit_q;
  assign trim_o        = trim_q;
  assign stat_o.margin = margin_q;
  assign stat_o.live   = live_q;
  assign stat_o.busy   = running_q || (flush_q != '0) || !settled || trim_rsp_i.busy;
  assign stat_o.hold   = freeze_i || held || stop_q;
  assign err_evt_o     = err_q;

  // ASSERTIONS
  logic decision;
  logic in_bounds;
  assign decision  = crit_hit || decide_up || decide_down || decide_clear;
  assign in_bounds = (trim_wide <= max_up_wide) && (trim_wide >= min_down_wide);

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(OneStepOutstanding_A, start |-> (settled && !trim_rsp_i.busy), clk_i, rst_ni)
  `SHP_ASSERT(NoSampleFrozen_A, start |-> (cfg_i.en && !freeze_i && !stop_q), clk_i, rst_ni)
  `SHP_ASSERT(NoStartWhileRunning_A, start |-> (!running_q && flush_q == '0), clk_i, rst_ni)
  `SHP_ASSERT(TrimBounded_A, (cfg_i.en && !step_timeout && decision) |=> in_bounds, clk_i, rst_ni)
  `SHP_ASSERT(NoNegativeFrozen_A, (freeze_i || held) |=> (trim_q >= 0), clk_i, rst_ni)
  `SHP_ASSERT(NoDownHeld_A, held |-> !decide_down, clk_i, rst_ni)
  `SHP_ASSERT(DisabledZero_A, !cfg_i.en |=> (trim_q == '0), clk_i, rst_ni)
  `SHP_ASSERT(OneCritPerSample_A, crit_done_q |-> !crit_hit, clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(TrimKnown_A, trim_o, clk_i, rst_ni)
  `SHP_COVER(DecideDown_C, decide_down, clk_i, rst_ni)
  `SHP_COVER(DecideUp_C, decide_up, clk_i, rst_ni)
  `SHP_COVER(DecideClear_C, decide_clear && trim_q < 0, clk_i, rst_ni)
  `SHP_COVER(Ceiling_C, err_d.ceiling, clk_i, rst_ni)
  `SHP_COVER(EarlySample_C, start && early_q, clk_i, rst_ni)

endmodule
