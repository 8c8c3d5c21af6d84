// Per-domain reset release control, staged release chain and warm-reset sequence.
`include "shp_assert.svh"

module shp_rst_chain
  import shp_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic      [            7:0] stage_cycles_i,       // sys_clk copy of RST_STAGE_CYCLES
    input  logic                        warm_req_i,
    input  dom_vec_t                    target_i,
    input  dom_vec_t                    soft_rst_hold_i,
    input  dom_vec_t                    powering_up_i,
    input  dom_vec_t                    ramping_i,            // rush token held
    input  pd_state_e [NUM_DOMAINS-1:0] pd_state_i,
    input  dom_vec_t                    clk_running_i,
    input  rst_vec_t                    released_i,           // rst_no seen in sys_clk
    input  logic                        warm_quiesce_done_i,
    output rst_vec_t                    release_o,
    output dom_vec_t                    warm_quiesce_req_o,
    output logic                        warm_rst_o,
    output dom_vec_t                    rst_released_o,
    output dom_vec_t                    rst_asserted_o,
    output logic                        chain_err_evt_o,
    output logic      [  DOM_IDX_W-1:0] chain_err_dom_o
);

  localparam int unsigned StageCntW = 8;
  localparam int unsigned WaitCntW = 14;
  localparam int unsigned StageSlots = 2 ** STAGE_W;

  // RESET TABLE MASKS
  // The stage tables have an entry for every value of the stage counter, so
  // that no read can pass their end. Entries past the last stage are empty.
  typedef logic [StageSlots-1:0][NUM_RESETS-1:0] stage_rst_t;
  typedef logic [StageSlots-1:0][NUM_DOMAINS-1:0] stage_dom_t;
  typedef logic [NUM_DOMAINS-1:0][NUM_RESETS-1:0] dom_rst_t;

  function automatic stage_rst_t stage_resets();
    stage_rst_t t;
    t = '0;
    for (int unsigned r = 0; r < NUM_RESETS; r++) t[RST_STAGE[r]][r] = 1'b1;
    return t;
  endfunction

  function automatic stage_dom_t stage_domains();
    stage_dom_t t;
    t = '0;
    for (int unsigned r = 0; r < NUM_RESETS; r++) t[RST_STAGE[r]][RST_DOMAIN[r]] = 1'b1;
    return t;
  endfunction

  // Domains whose highest stage is s leave the chain after stage s.
  function automatic stage_dom_t last_stage_domains();
    stage_dom_t t;
    logic [NUM_DOMAINS-1:0][STAGE_W-1:0] last;
    t    = '0;
    last = '0;
    for (int unsigned r = 0; r < NUM_RESETS; r++) begin
      if (RST_STAGE[r] > last[RST_DOMAIN[r]]) last[RST_DOMAIN[r]] = RST_STAGE[r];
    end
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) t[last[d]][d] = 1'b1;
    return t;
  endfunction

  function automatic dom_rst_t domain_resets();
    dom_rst_t t;
    t = '0;
    for (int unsigned r = 0; r < NUM_RESETS; r++) t[RST_DOMAIN[r]][r] = 1'b1;
    return t;
  endfunction

  // Resets of each domain in its lowest stage; a lone domain releases these first.
  function automatic dom_rst_t first_stage_resets();
    dom_rst_t t;
    logic [NUM_DOMAINS-1:0][STAGE_W-1:0] first;
    t     = '0;
    first = '1;
    for (int unsigned r = 0; r < NUM_RESETS; r++) begin
      if (RST_STAGE[r] < first[RST_DOMAIN[r]]) first[RST_DOMAIN[r]] = RST_STAGE[r];
    end
    for (int unsigned r = 0; r < NUM_RESETS; r++) begin
      if (RST_STAGE[r] == first[RST_DOMAIN[r]]) t[RST_DOMAIN[r]][r] = 1'b1;
    end
    return t;
  endfunction

  function automatic dom_vec_t warm_domains();
    dom_vec_t t;
    t = '0;
    for (int unsigned r = 0; r < NUM_RESETS; r++) begin
      if (!RST_COLD_ONLY[r]) t[RST_DOMAIN[r]] = 1'b1;
    end
    return t;
  endfunction

  localparam stage_rst_t STAGE_RST = stage_resets();
  localparam stage_dom_t STAGE_DOM = stage_domains();
  localparam stage_dom_t LAST_STAGE_DOM = last_stage_domains();
  localparam dom_rst_t DOM_RST = domain_resets();
  localparam dom_rst_t DOM_FIRST_RST = first_stage_resets();
  localparam dom_rst_t DOM_LATE_RST = DOM_RST & ~DOM_FIRST_RST;
  localparam dom_vec_t WARM_DOM = warm_domains();
  localparam rst_vec_t WARM_RST = ~RST_COLD_ONLY;
  localparam int unsigned LastStage = NUM_STAGES - 1;
  localparam logic [WaitCntW-1:0] ChainTimeout = '1;

  typedef enum logic [1:0] {
    ChainIdle,
    ChainWait,
    ChainSettle,
    ChainExtend
  } chain_state_e;

  typedef enum logic [2:0] {
    WarmIdle,
    WarmQuiesce,
    WarmAssert,
    WarmHold,
    WarmChain,
    WarmEnd
  } warm_state_e;

  // DOMAIN STATUS
  dom_vec_t                     ready;
  dom_vec_t                     fault;
  dom_vec_t                     normal;
  dom_vec_t                     parent_fault;
  dom_vec_t                     skip;

  chain_state_e                 chain_state_q;
  chain_state_e                 chain_state_d;
  logic         [  STAGE_W-1:0] stage_q;
  logic         [  STAGE_W-1:0] stage_d;
  logic         [StageCntW-1:0] stage_len_q;
  logic         [StageCntW-1:0] stage_len_d;
  logic         [StageCntW-1:0] stage_count_q;
  logic         [StageCntW-1:0] stage_count_d;
  logic                         chain_warm_q;
  logic                         chain_warm_d;
  dom_vec_t                     member_q;
  dom_vec_t                     member_d;
  rst_vec_t                     stage_set_q;
  rst_vec_t                     stage_set_d;
  logic                         noc_up_q;
  logic                         group_pend_q;
  logic                         group_pend_d;
  logic         [ WaitCntW-1:0] wait_count_q;
  logic         [ WaitCntW-1:0] wait_count_d;
  logic                         wait_expired;
  logic                         chain_err_evt_q;
  logic         [DOM_IDX_W-1:0] chain_err_dom_q;
  logic         [DOM_IDX_W-1:0] stage_wait_first;

  warm_state_e                  warm_state_q;
  warm_state_e                  warm_state_d;
  dom_vec_t                     warm_set_q;
  dom_vec_t                     warm_set_d;
  dom_vec_t                     quiesce_req_q;
  dom_vec_t                     quiesce_req_d;
  logic         [          1:0] quiesce_age_q;
  logic         [          1:0] quiesce_age_d;
  logic         [StageCntW-1:0] hold_count_q;
  logic         [StageCntW-1:0] hold_count_d;

  rst_vec_t                     release_q;
  rst_vec_t                     release_d;

  always_comb begin
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      fault[d]  = pd_state_i[d] == PD_FAULT;
      normal[d] = pd_state_i[d] == PD_NORMAL;
    end
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      parent_fault[d] = |(DOM_PARENTS[d] & fault);
    end
  end

  // Every reset asserted by the warm sequence reads asserted in sys_clk.
  logic warm_held_seen;

  always_comb begin
    warm_held_seen = 1'b1;
    for (int unsigned r = 0; r < NUM_RESETS; r++) begin
      if (WARM_RST[r] && warm_set_q[RST_DOMAIN[r]] && released_i[r]) begin
        warm_held_seen = 1'b0;
      end
    end
  end

  // A domain that is powering up may be released with its clocks gated,
  // because the output synchronizers run on the undivided slice clocks. A
  // domain in a warm reset waits for its clocks, so that it leaves IDLE.
  assign ready = ~soft_rst_hold_i & (clk_running_i | powering_up_i);
  assign skip  = ~powering_up_i & (fault | parent_fault | (chain_warm_q ? ~normal : ~target_i));

  // CHAIN STAGE DECODE
  dom_vec_t                 stage_dom;
  rst_vec_t                 stage_rst;
  dom_vec_t                 stage_wait;
  dom_vec_t                 stage_go;
  rst_vec_t                 chain_set;
  logic                     stage_blocked;
  logic                     stage_settled;
  rst_vec_t                 unsettled;
  logic     [DOM_IDX_W-1:0] settle_first;
  logic                     group_start;
  logic                     warm_start;
  logic                     warm_owns;

  assign stage_dom     = STAGE_DOM[stage_q];
  assign stage_rst     = STAGE_RST[stage_q];
  assign stage_wait    = member_q & stage_dom & ~ready & ~skip;
  assign stage_go      = member_q & stage_dom & ready & ~skip;
  assign stage_blocked = |stage_wait;

  // The wait times out only while no domain holds a rush token. A member that
  // is still waiting then has no ramp ahead of it, neither its own nor one
  // that keeps it from its token.
  assign wait_expired  = (wait_count_q == ChainTimeout);

  always_comb begin
    stage_wait_first = '1;
    for (int d = NUM_DOMAINS - 1; d >= 0; d--) begin
      if (stage_wait[d]) stage_wait_first = DOM_IDX_W'(d);
    end
  end
  assign unsettled     = stage_set_q & release_q & ~released_i;
  assign stage_settled = unsettled == '0;

  always_comb begin
    settle_first = '1;
    for (int r = NUM_RESETS - 1; r >= 0; r--) begin
      if (unsettled[r]) settle_first = RST_DOMAIN[r];
    end
  end

  always_comb begin
    chain_set = '0;
    for (int unsigned r = 0; r < NUM_RESETS; r++) begin
      chain_set[r] = stage_rst[r] && stage_go[RST_DOMAIN[r]];
    end
  end

  // While the warm sequence owns the membership a group start waits.
  assign warm_owns   = (warm_state_q == WarmQuiesce) || (warm_state_q == WarmAssert) ||
                       (warm_state_q == WarmHold);
  assign group_start = (chain_state_q == ChainIdle) && group_pend_q && !warm_owns;
  assign warm_start  = (warm_state_q == WarmHold) && warm_held_seen &&
                       (hold_count_q == stage_cycles_i);

  // CHAIN
  always_comb begin
    chain_state_d = chain_state_q;
    stage_d       = stage_q;
    stage_len_d   = stage_len_q;
    stage_count_d = stage_count_q;
    chain_warm_d  = chain_warm_q;
    member_d      = member_q;
    stage_set_d   = stage_set_q;
    group_pend_d  = group_pend_q;
    wait_count_d  = '0;

    if (powering_up_i[D_NOC] && !noc_up_q) begin
      group_pend_d = 1'b1;
    end

    // Warm members are taken at the assert step so that no own extender
    // releases them before the chain reaches their stage.
    if (warm_state_q == WarmAssert) begin
      member_d = member_q | warm_set_q | powering_up_i;
    end

    unique case (chain_state_q)
      ChainIdle: begin
        stage_d       = '0;
        stage_count_d = '0;
        if (group_start) begin
          chain_state_d = ChainWait;
          chain_warm_d  = 1'b0;
          member_d      = DOM_ALL;
          stage_len_d   = stage_cycles_i;
          group_pend_d  = 1'b0;
        end else if (warm_start) begin
          chain_state_d = ChainWait;
          chain_warm_d  = 1'b1;
          stage_len_d   = stage_cycles_i;
        end
      end
      // A member that times out leaves the chain and is released later by
      // its own extender.
      ChainWait: begin
        member_d = member_q & ~(stage_dom & skip);
        if (!stage_blocked) begin
          chain_state_d = ChainSettle;
          stage_set_d   = chain_set;
        end else if (wait_expired) begin
          member_d = member_q & ~(stage_dom & skip) & ~stage_wait;
        end else if (ramping_i == '0) begin
          wait_count_d = wait_count_q + WaitCntW'(1);
        end
      end
      // A reset whose clock has stopped never reports its release, so the
      // settle step times out like the wait and leaves it to its synchronizer.
      ChainSettle: begin
        stage_count_d = '0;
        if (stage_settled || wait_expired) begin
          chain_state_d = ChainExtend;
        end else begin
          wait_count_d = wait_count_q + WaitCntW'(1);
        end
      end
      ChainExtend: begin
        if (stage_count_q >= stage_len_q) begin
          member_d    = member_q & ~LAST_STAGE_DOM[stage_q];
          stage_set_d = '0;
          if (stage_q == STAGE_W'(LastStage)) begin
            chain_state_d = ChainIdle;
            member_d      = '0;
          end else begin
            chain_state_d = ChainWait;
            stage_d       = stage_q + STAGE_W'(1);
          end
        end else begin
          stage_count_d = stage_count_q + StageCntW'(1);
        end
      end
      default: begin
        chain_state_d = ChainIdle;
        member_d      = '0;
      end
    endcase
  end

  // WARM RESET SEQUENCE
  always_comb begin
    warm_state_d  = warm_state_q;
    warm_set_d    = warm_set_q;
    quiesce_req_d = quiesce_req_q;
    quiesce_age_d = quiesce_age_q;
    hold_count_d  = hold_count_q;

    unique case (warm_state_q)
      WarmIdle: begin
        quiesce_age_d = '0;
        hold_count_d  = '0;
        if (warm_req_i && (chain_state_q == ChainIdle) && !group_pend_q) begin
          warm_state_d  = WarmQuiesce;
          warm_set_d    = normal & WARM_DOM;
          quiesce_req_d = normal & WARM_DOM;
        end
      end
      WarmQuiesce: begin
        if (quiesce_age_q != 2'd3) begin
          quiesce_age_d = quiesce_age_q + 2'd1;
        end
        if ((quiesce_age_q >= 2'd2) && warm_quiesce_done_i) begin
          warm_state_d = WarmAssert;
        end
      end
      WarmAssert: begin
        quiesce_req_d = '0;
        warm_state_d  = WarmHold;
      end
      WarmHold: begin
        if (warm_start) begin
          warm_state_d = WarmChain;
        end else if (!warm_held_seen) begin
          hold_count_d = '0;
        end else if (hold_count_q != stage_cycles_i) begin
          hold_count_d = hold_count_q + StageCntW'(1);
        end
      end
      WarmChain: begin
        if (chain_state_q == ChainIdle) begin
          warm_state_d = WarmEnd;
        end
      end
      WarmEnd: begin
        if (!warm_req_i) begin
          warm_state_d = WarmIdle;
          warm_set_d   = '0;
        end
      end
      default: begin
        warm_state_d  = WarmIdle;
        quiesce_req_d = '0;
      end
    endcase
  end

  // RELEASE ENABLES
  rst_vec_t out_released;
  dom_vec_t need_release;
  dom_vec_t single_ok;
  dom_vec_t single_go;
  dom_vec_t late_go;
  rst_vec_t hold_clear;
  rst_vec_t warm_clear;
  rst_vec_t single_set;

  assign out_released = release_q & released_i;

  always_comb begin
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      need_release[d] = |(DOM_RST[d] & ~release_q);
    end
  end

  // A domain outside the chain releases at the first ready sample.
  assign single_ok = ready & ~member_q & ~member_d & need_release;
  assign single_go = single_ok;

  // A domain with resets in two stages (a cluster's fabric and core) releases
  // its later stage more than RST_STAGE_CYCLES after the first, as the chain
  // would. The count starts when the first reads released in sys_clk, which
  // is more than one cycle after it left its synchronizer, and the later
  // reset needs at least one more cycle and a slice edge to leave its own,
  // so the enable is set two cycles before the count ends.
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_late
    if (DOM_LATE_RST[d] != '0) begin : g_ext
      logic                 first_released;
      logic [StageCntW-1:0] late_count_q;

      assign first_released = &(out_released | ~DOM_FIRST_RST[d]);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          late_count_q <= '0;
        end else if (!single_ok[d] || !first_released) begin
          late_count_q <= '0;
        end else if (late_count_q != '1) begin
          late_count_q <= late_count_q + StageCntW'(1);
        end
      end

      assign late_go[d] = single_go[d] && first_released &&
                          ({1'b0, late_count_q} + (StageCntW + 1)'(2) >= {1'b0, stage_cycles_i});
    end else begin : g_none
      assign late_go[d] = 1'b0;
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < NUM_RESETS; r++) begin
      hold_clear[r] = soft_rst_hold_i[RST_DOMAIN[r]];
      warm_clear[r] = (warm_state_q == WarmAssert) && WARM_RST[r] && warm_set_q[RST_DOMAIN[r]];
      single_set[r] = DOM_FIRST_RST[RST_DOMAIN[r]][r] ? single_go[RST_DOMAIN[r]] :
                                                         late_go[RST_DOMAIN[r]];
    end
  end

  // CHAIN TIMEOUT EVENT
  logic wait_timed_out;
  logic settle_timed_out;

  assign wait_timed_out   = (chain_state_q == ChainWait) && stage_blocked && wait_expired;
  assign settle_timed_out = (chain_state_q == ChainSettle) && !stage_settled && wait_expired;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_err_evt_q <= 1'b0;
      chain_err_dom_q <= '0;
    end else begin
      chain_err_evt_q <= wait_timed_out || settle_timed_out;
      if (wait_timed_out) begin
        chain_err_dom_q <= stage_wait_first;
      end else if (settle_timed_out) begin
        chain_err_dom_q <= settle_first;
      end
    end
  end

  assign release_d = (release_q |
                      (((chain_state_q == ChainWait) && !stage_blocked) ? chain_set : '0) |
                      single_set) & ~hold_clear & ~warm_clear;

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_state_q <= ChainIdle;
      stage_q       <= '0;
      stage_len_q   <= '0;
      stage_count_q <= '0;
      chain_warm_q  <= 1'b0;
      member_q      <= '0;
      stage_set_q   <= '0;
      noc_up_q      <= 1'b0;
      group_pend_q  <= 1'b0;
      wait_count_q  <= '0;
      warm_state_q  <= WarmIdle;
      warm_set_q    <= '0;
      quiesce_req_q <= '0;
      quiesce_age_q <= '0;
      hold_count_q  <= '0;
      release_q     <= '0;
    end else begin
      chain_state_q <= chain_state_d;
      stage_q       <= stage_d;
      stage_len_q   <= stage_len_d;
      stage_count_q <= stage_count_d;
      chain_warm_q  <= chain_warm_d;
      member_q      <= member_d;
      stage_set_q   <= stage_set_d;
      noc_up_q      <= powering_up_i[D_NOC];
      group_pend_q  <= group_pend_d;
      wait_count_q  <= wait_count_d;
      warm_state_q  <= warm_state_d;
      warm_set_q    <= warm_set_d;
      quiesce_req_q <= quiesce_req_d;
      quiesce_age_q <= quiesce_age_d;
      hold_count_q  <= hold_count_d;
      release_q     <= release_d;
    end
  end

  // WARM RESET FLAG
  // Registered from the next state, because it is synchronized into ref_clk.
  logic warm_rst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warm_rst_q <= 1'b0;
    end else begin
      warm_rst_q <= warm_state_d != WarmIdle;
    end
  end

  // OUTPUTS
  always_comb begin
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      rst_released_o[d] = &(out_released | ~DOM_RST[d]);
    end
  end

  assign rst_asserted_o     = ~rst_released_o;
  assign release_o          = release_q;
  assign warm_quiesce_req_o = quiesce_req_q;
  assign warm_rst_o         = warm_rst_q;
  assign chain_err_evt_o    = chain_err_evt_q;
  assign chain_err_dom_o    = chain_err_dom_q;

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  for (genvar r = 0; r < NUM_RESETS; r++) begin : g_assert
    `SHP_ASSERT(NoReleaseUnderHold_A, soft_rst_hold_i[RST_DOMAIN[r]] |=> !release_q[r], clk_i,
                rst_ni)
    `SHP_ASSERT(ReleaseOnlyWhenReady_A, $rose(release_q[r]) |-> $past(ready[RST_DOMAIN[r]]), clk_i,
                rst_ni)
  end

  `SHP_ASSERT(WarmKeepsColdOnly_A,
              (warm_state_q == WarmAssert) |=> ((release_q & RST_COLD_ONLY) == $past
              (release_q & RST_COLD_ONLY)) || $past(soft_rst_hold_i[D_HOST]), clk_i, rst_ni)
  `SHP_ASSERT(StageOnlyRises_A, ((chain_state_q != ChainIdle) && ($past(chain_state_q)
                                != ChainIdle)) |-> (stage_q >= $past(stage_q)), clk_i, rst_ni)
  `SHP_ASSERT(WarmFlagMatchesState_A, warm_rst_q == (warm_state_q != WarmIdle), clk_i, rst_ni)
  `SHP_ASSERT(QuiesceOnlyInWarm_A, (quiesce_req_q != '0) |-> warm_rst_o, clk_i, rst_ni)
  `SHP_ASSERT(MembersWaitForTheirStage_A, ($rose(release_q[R_MGMT]) && $past(member_q[D_MGMT])
                                          ) |-> ($past(stage_q) == STAGE_W'(LastStage)), clk_i,
              rst_ni)
  `SHP_ASSERT_KNOWN(ReleaseKnown_A, release_q, clk_i, rst_ni)
  `SHP_COVER(WarmChain_C, (chain_state_q == ChainWait) && chain_warm_q, clk_i, rst_ni)
  `SHP_COVER(SkipInChain_C, (chain_state_q == ChainWait) && |(member_q & stage_dom & skip), clk_i,
             rst_ni)

endmodule
