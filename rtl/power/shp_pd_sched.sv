// Power target owner: request check, dependency order and rush tokens.
`include "shp_assert.svh"

module shp_pd_sched
  import shp_pkg::*;
#(
    parameter int unsigned                                  NumDomains   = NUM_DOMAINS,
    parameter logic        [NumDomains-1:0][NumDomains-1:0] Parents      = DOM_PARENTS,
    parameter logic        [NumDomains-1:0][   LEVEL_W-1:0] Levels       = DOM_LEVEL,
    parameter int unsigned                                  NumRows      = NUM_PSTATE_ROWS,
    parameter pstate_row_t [   NumRows-1:0]                 Rows         = PSTATE_ROWS,
    parameter int unsigned                                  SystemOffRow = ROW_SYSTEM_OFF
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  pd_req_t                      fw_req_i,
    output pd_rsp_t                      fw_rsp_o,
    input  pd_req_t                      aon_req_i,
    input  req_src_e                     aon_src_i,
    output pd_rsp_t                      aon_rsp_o,
    input  logic                         hot_shutdown_i,
    output logic                         hot_shutdown_done_o,
    input  logic                         mode_busy_i,
    input  logic        [           2:0] rush_limit_i,
    input  pd_state_e   [NumDomains-1:0] state_i,
    input  logic        [NumDomains-1:0] token_hold_i,
    output logic        [NumDomains-1:0] target_o,
    output logic        [NumDomains-1:0] token_o,
    output logic        [NumDomains-1:0] children_off_o,
    output logic        [NumDomains-1:0] parents_normal_o,
    output logic        [NumDomains-1:0] hold_off_o,
    output logic        [NumDomains-1:0] force_o,
    output logic                         err_evt_o,
    output pd_err_evt_t                  err_o,
    output req_src_e    [NumDomains-1:0] dom_src_o
);

  typedef logic [NumDomains-1:0] vec_t;
  typedef logic [NumDomains-1:0][NumDomains-1:0] matrix_t;
  typedef logic [DOM_IDX_W-1:0] dom_idx_t;

  localparam int unsigned CountW = $clog2(NumDomains + 1);
  localparam dom_idx_t NoDomain = dom_idx_t'(D_AON);

  typedef enum logic [1:0] {
    PORT_FW  = 2'd0,
    PORT_AON = 2'd1,
    PORT_HOT = 2'd2
  } port_e;

  // TABLES
  function automatic matrix_t child_table();
    matrix_t t;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned c = 0; c < NumDomains; c++) begin
        t[d][c] = Parents[c][d];
      end
    end
    return t;
  endfunction

  function automatic matrix_t ancestor_table();
    matrix_t t;
    t = Parents;
    for (int unsigned k = 0; k < NumDomains; k++) begin
      for (int unsigned d = 0; d < NumDomains; d++) begin
        for (int unsigned p = 0; p < NumDomains; p++) begin
          if (t[d][p]) begin
            t[d] = t[d] | t[p];
          end
        end
      end
    end
    return t;
  endfunction

  // Same-cycle order: lower level first, then lower index
  function automatic matrix_t rank_table();
    matrix_t t;
    for (int unsigned i = 0; i < NumDomains; i++) begin
      for (int unsigned j = 0; j < NumDomains; j++) begin
        t[i][j] = (Levels[i] < Levels[j]) || (Levels[i] == Levels[j] && i <= j);
      end
    end
    return t;
  endfunction

  localparam matrix_t Children = child_table();
  localparam matrix_t Ancestors = ancestor_table();
  localparam matrix_t Rank = rank_table();

  function automatic dom_idx_t lowest_index(vec_t v);
    dom_idx_t idx;
    idx = NoDomain;
    for (int d = int'(NumDomains) - 1; d >= 0; d--) begin
      if (v[d]) begin
        idx = dom_idx_t'(d);
      end
    end
    return idx;
  endfunction

  function automatic logic [CountW-1:0] count_ones(vec_t v);
    logic [CountW-1:0] n;
    n = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      n = n + CountW'(v[d]);
    end
    return n;
  endfunction

  // DOMAIN STATUS
  vec_t off_or_fault;
  vec_t is_normal;
  vec_t is_fault;
  vec_t children_off_q;
  vec_t parents_normal_q;
  vec_t hold_off_q;
  vec_t force_q;
  vec_t poweroff_q;

  always_comb begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      off_or_fault[d] = state_i[d] inside {PD_OFF, PD_FAULT};
      is_normal[d]    = state_i[d] == PD_NORMAL;
      is_fault[d]     = state_i[d] == PD_FAULT;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      children_off_q   <= '1;
      parents_normal_q <= '0;
      hold_off_q       <= '0;
      force_q          <= '0;
      poweroff_q       <= '0;
    end else begin
      for (int unsigned d = 0; d < NumDomains; d++) begin
        children_off_q[d]   <= &(off_or_fault | ~Children[d]);
        parents_normal_q[d] <= &(is_normal | ~Parents[d]);
        hold_off_q[d]       <= |(is_fault & Ancestors[d]);
        poweroff_q[d]       <= state_i[d] == PD_POWEROFF;
      end
      force_q <= {NumDomains{hot_shutdown_i}};
    end
  end

  // REQUEST PICK
  logic hot_seen_q;
  logic hot_pend_q;
  logic rr_aon_q;
  logic last_hot_q;
  logic hot_first;
  logic busy;
  logic pick_hot;
  logic pick_fw;
  logic pick_aon;
  logic picked_exact;
  logic picked_off;
  vec_t picked_mask;
  vec_t cand;
  vec_t named;

  logic s1_valid_q;
  port_e s1_port_q;
  req_src_e s1_src_q;
  logic s1_refuse_q;
  vec_t s1_cand_q;
  vec_t s1_named_q;

  logic s2_valid_q;
  port_e s2_port_q;
  req_src_e s2_src_q;
  logic s2_refuse_q;
  vec_t s2_cand_q;
  vec_t s2_named_q;
  logic s2_dep_fail_q;
  dom_idx_t s2_dep_domain_q;

  pd_rsp_t fw_rsp_q;
  pd_rsp_t aon_rsp_q;
  logic hot_rsp_q;

  assign busy      = s1_valid_q || s2_valid_q || fw_rsp_q.done || aon_rsp_q.done || hot_rsp_q;
  // A hot request does not go twice in a row while another request waits,
  // so a hot shutdown input that toggles cannot starve the other ports.
  assign hot_first = hot_pend_q && !(last_hot_q && (fw_req_i.valid || aon_req_i.valid));
  assign pick_hot  = !busy && hot_first;
  assign pick_fw   = !busy && !hot_first && fw_req_i.valid && (!aon_req_i.valid || !rr_aon_q);
  assign pick_aon  = !busy && !hot_first && aon_req_i.valid && (!fw_req_i.valid || rr_aon_q);

  vec_t target_q;

  always_comb begin
    picked_exact = pick_aon ? aon_req_i.exact : fw_req_i.exact;
    picked_off   = pick_aon ? aon_req_i.power_off : fw_req_i.power_off;
    picked_mask  = pick_aon ? aon_req_i.mask[NumDomains-1:0] : fw_req_i.mask[NumDomains-1:0];
    if (pick_hot) begin
      cand  = '0;
      named = '0;
    end else if (picked_exact) begin
      cand  = picked_off ? ~picked_mask : picked_mask;
      named = '1;
    end else begin
      cand  = picked_off ? (target_q & ~picked_mask) : (target_q | picked_mask);
      named = picked_off ? '0 : picked_mask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hot_seen_q  <= 1'b0;
      hot_pend_q  <= 1'b0;
      rr_aon_q    <= 1'b0;
      last_hot_q  <= 1'b0;
      s1_valid_q  <= 1'b0;
      s1_port_q   <= PORT_FW;
      s1_src_q    <= REQ_FW;
      s1_refuse_q <= 1'b0;
      s1_cand_q   <= '0;
      s1_named_q  <= '0;
    end else begin
      hot_seen_q <= hot_shutdown_i;
      if (hot_shutdown_i && !hot_seen_q) begin
        hot_pend_q <= 1'b1;
      end else if (pick_hot) begin
        hot_pend_q <= 1'b0;
      end
      if (pick_fw) begin
        rr_aon_q <= 1'b1;
      end else if (pick_aon) begin
        rr_aon_q <= 1'b0;
      end
      if (pick_hot || pick_fw || pick_aon) begin
        last_hot_q <= pick_hot;
      end
      s1_valid_q <= pick_hot || pick_fw || pick_aon;
      if (pick_hot || pick_fw || pick_aon) begin
        s1_port_q   <= pick_hot ? PORT_HOT : (pick_aon ? PORT_AON : PORT_FW);
        s1_src_q    <= pick_hot ? REQ_HOT : (pick_aon ? aon_src_i : REQ_FW);
        // Firmware may not move targets while the mode FSM owns them
        s1_refuse_q <= !pick_hot && (hot_shutdown_i || (pick_fw && mode_busy_i));
        s1_cand_q   <= cand;
        s1_named_q  <= named;
      end
    end
  end

  // PARENT CHECK
  vec_t dep_bad;

  always_comb begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      dep_bad[d] = s1_cand_q[d] && |(Parents[d] & ~s1_cand_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q      <= 1'b0;
      s2_port_q       <= PORT_FW;
      s2_src_q        <= REQ_FW;
      s2_refuse_q     <= 1'b0;
      s2_cand_q       <= '0;
      s2_named_q      <= '0;
      s2_dep_fail_q   <= 1'b0;
      s2_dep_domain_q <= NoDomain;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_port_q       <= s1_port_q;
        s2_src_q        <= s1_src_q;
        s2_refuse_q     <= s1_refuse_q;
        s2_cand_q       <= s1_cand_q;
        s2_named_q      <= s1_named_q;
        s2_dep_fail_q   <= |dep_bad;
        s2_dep_domain_q <= lowest_index(dep_bad);
      end
    end
  end

  // VALID STATE MATCH
  // Every domain off is taken only from the hot shutdown port and from the
  // system mode FSM on the always-on port. It is keyed on the port as well as
  // on the source, and on the candidate as well as on the row, so neither a
  // boot request nor a table without the SYSTEM_OFF row can reach it.
  logic [NumRows-1:0] row_match;
  vec_t row_on;
  vec_t row_off;
  logic system_off_allowed;
  logic state_ok;
  logic accept;
  logic reject;

  assign system_off_allowed = (s2_port_q == PORT_HOT) ||
                              (s2_port_q == PORT_AON && s2_src_q == REQ_MODE);

  always_comb begin
    for (int unsigned r = 0; r < NumRows; r++) begin
      row_on = Rows[r].must_on[NumDomains-1:0];
      row_off = Rows[r].must_off[NumDomains-1:0];
      row_match[r] = ((s2_cand_q & row_on) == row_on) && ((s2_cand_q & row_off) == '0)
                     && (r != SystemOffRow || system_off_allowed);
    end
    state_ok = |row_match && (s2_cand_q != '0 || system_off_allowed);
    accept   = s2_valid_q && !s2_refuse_q && !s2_dep_fail_q && state_ok;
    reject   = s2_valid_q && !accept;
  end

  // TARGET AND RESPONSES
  // The token arbiter reads the target and retry flags that this cycle's
  // accept writes, so a domain can win its token in the cycle its target
  // turns on.
  vec_t retry_q;
  vec_t target_next;
  vec_t retry_next;
  vec_t grant;
  req_src_e last_src_q;
  req_src_e [NumDomains-1:0] dom_src_q;
  logic hot_applied_q;

  assign target_next = accept ? s2_cand_q : target_q;
  assign retry_next  = accept ? ((retry_q | (s2_cand_q & s2_named_q)) & s2_cand_q)
                              : (retry_q & target_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_q      <= '0;
      retry_q       <= '0;
      last_src_q    <= REQ_FW;
      dom_src_q     <= '{default: REQ_FW};
      hot_applied_q <= 1'b0;
      fw_rsp_q      <= '0;
      aon_rsp_q     <= '0;
      hot_rsp_q     <= 1'b0;
    end else begin
      retry_q <= retry_next & ~grant;
      if (accept) begin
        target_q   <= s2_cand_q;
        last_src_q <= s2_src_q;
        for (int unsigned d = 0; d < NumDomains; d++) begin
          if (s2_cand_q[d] != target_q[d]) begin
            dom_src_q[d] <= s2_src_q;
          end
        end
      end
      if (!hot_shutdown_i) begin
        hot_applied_q <= 1'b0;
      end else if (accept && s2_port_q == PORT_HOT) begin
        hot_applied_q <= 1'b1;
      end
      fw_rsp_q.done      <= s2_valid_q && s2_port_q == PORT_FW;
      fw_rsp_q.accepted  <= accept;
      aon_rsp_q.done     <= s2_valid_q && s2_port_q == PORT_AON;
      aon_rsp_q.accepted <= accept;
      hot_rsp_q          <= s2_valid_q && s2_port_q == PORT_HOT;
    end
  end

  // ERROR EVENTS
  // A rejected request is reported at once. Trim faults go next, then the held-off reports, so a
  // parent's trim fault is always reported ahead of its held children. A controller enters FAULT
  // from POWEROFF only at the end of a trim fault.
  vec_t trim_fault;
  vec_t held;
  vec_t held_q;
  vec_t held_pend_q;
  vec_t held_send;
  vec_t trim_pend_q;
  vec_t trim_first;
  vec_t trim_send;
  logic [$bits(req_src_e)-1:0] trim_src;  // source of the domain in trim_first
  pd_err_evt_t err_d;
  pd_err_evt_t err_q;
  logic err_evt_d;
  logic err_evt_q;

  assign held = hold_off_q & target_q;
  assign trim_fault = is_fault & poweroff_q;
  assign trim_first = trim_pend_q & ~(trim_pend_q - vec_t'(1));

  always_comb begin
    trim_src = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (trim_first[d]) begin
        trim_src = trim_src | dom_src_q[d];
      end
    end
  end

  always_comb begin
    err_evt_d = 1'b0;
    err_d     = '0;
    held_send = '0;
    trim_send = '0;
    if (reject) begin
      err_evt_d    = 1'b1;
      err_d.dep    = !s2_refuse_q && s2_dep_fail_q;
      err_d.state  = s2_refuse_q || !s2_dep_fail_q;
      err_d.src    = s2_src_q;
      err_d.domain = (!s2_refuse_q && s2_dep_fail_q) ? s2_dep_domain_q : NoDomain;
    end else if (|trim_pend_q) begin
      err_evt_d    = 1'b1;
      err_d.trim   = 1'b1;
      err_d.src    = req_src_e'(trim_src);
      err_d.domain = lowest_index(trim_pend_q);
      trim_send    = trim_first;
    end else if (|held_pend_q) begin
      err_evt_d    = 1'b1;
      err_d.dep    = 1'b1;
      err_d.src    = last_src_q;
      err_d.domain = lowest_index(held_pend_q);
      held_send    = held_pend_q & ~(held_pend_q - vec_t'(1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q      <= '0;
      held_pend_q <= '0;
      trim_pend_q <= '0;
      err_evt_q   <= 1'b0;
      err_q       <= '0;
    end else begin
      held_q      <= held;
      held_pend_q <= (held_pend_q & ~held_send) | (held & ~held_q);
      trim_pend_q <= (trim_pend_q & ~trim_send) | trim_fault;
      err_evt_q   <= err_evt_d;
      err_q       <= err_d;
    end
  end

  // RUSH TOKENS
  // Arrival order is kept in an age matrix over the waiting domains. A domain
  // that starts waiting this cycle ranks behind every older one, and among
  // newcomers by level and index, so it can win in its first cycle.
  logic [2:0] limit;
  logic [2:0] limit_floor;
  logic [CountW-1:0] tokens_in_use;
  logic grant_allowed;
  vec_t need;
  vec_t waiting;
  vec_t fw_next;  // target bit last changed by firmware, this cycle's accept included
  vec_t eligible;
  vec_t waiting_q;
  vec_t release_token;
  vec_t token_d;
  vec_t token_q;
  vec_t hold_seen_q;
  matrix_t ahead;
  matrix_t age_q;

  // A limit of 0 holds back only the power-ups that firmware asked for. Domains turned on by a
  // boot, mode or hot request still get one token at a time, because no one may be left to
  // raise the limit once a mode exit has started.
  assign limit         = (rush_limit_i > RUSH_LIMIT_MAX) ? RUSH_LIMIT_MAX : rush_limit_i;
  assign limit_floor   = (limit == 3'd0) ? 3'd1 : limit;
  assign tokens_in_use = count_ones(token_q);
  assign grant_allowed = tokens_in_use < CountW'(limit_floor);

  always_comb begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      need[d] = target_next[d] && !hold_off_q[d]
                && (state_i[d] == PD_OFF || (state_i[d] == PD_FAULT && retry_next[d]));
    end
    waiting = need & ~token_q;

    for (int unsigned d = 0; d < NumDomains; d++) begin
      fw_next[d] = (accept && s2_cand_q[d] != target_q[d]) ? (s2_src_q == REQ_FW)
                                                            : (dom_src_q[d] == REQ_FW);
    end
    eligible = (limit == 3'd0) ? (waiting & ~fw_next) : waiting;

    for (int unsigned i = 0; i < NumDomains; i++) begin
      for (int unsigned j = 0; j < NumDomains; j++) begin
        if (i == j) begin
          ahead[i][j] = 1'b1;
        end else if (waiting_q[i] && waiting_q[j]) begin
          ahead[i][j] = age_q[i][j];
        end else if (waiting_q[i] || waiting_q[j]) begin
          ahead[i][j] = waiting_q[i];
        end else begin
          ahead[i][j] = Rank[i][j];
        end
      end
    end

    for (int unsigned i = 0; i < NumDomains; i++) begin
      grant[i] = grant_allowed && eligible[i] && &(ahead[i] | ~eligible);
    end

    for (int unsigned d = 0; d < NumDomains; d++) begin
      release_token[d] = token_q[d] && !token_hold_i[d]
                         && (hold_seen_q[d] || !target_q[d] || hold_off_q[d]);
    end
    token_d = (token_q & ~release_token) | grant;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q     <= '0;
      hold_seen_q <= '0;
      waiting_q   <= '0;
      age_q       <= '0;
    end else begin
      token_q     <= token_d;
      hold_seen_q <= token_d & (hold_seen_q | (token_q & token_hold_i));
      waiting_q   <= waiting & ~grant;
      age_q       <= ahead;
    end
  end

  // HOT SHUTDOWN DONE
  logic hot_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hot_done_q <= 1'b0;
    end else begin
      hot_done_q <= hot_shutdown_i && hot_applied_q && &off_or_fault;
    end
  end

  // OUTPUTS
  assign fw_rsp_o            = fw_rsp_q;
  assign aon_rsp_o           = aon_rsp_q;
  assign hot_shutdown_done_o = hot_done_q;
  assign target_o            = target_q;
  assign token_o             = token_q;
  assign children_off_o      = children_off_q;
  assign parents_normal_o    = parents_normal_q;
  assign hold_off_o          = hold_off_q;
  assign force_o             = force_q;
  assign err_evt_o           = err_evt_q;
  assign err_o               = err_q;
  assign dom_src_o           = dom_src_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Cycles a held request has waited for its answer
  logic [4:0] fw_wait_q;
  logic [4:0] aon_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_wait_q  <= '0;
      aon_wait_q <= '0;
    end else begin
      fw_wait_q  <= '0;
      aon_wait_q <= '0;
      if (fw_req_i.valid && !fw_rsp_q.done && fw_wait_q != '1) begin
        fw_wait_q <= fw_wait_q + 5'd1;
      end
      if (aon_req_i.valid && !aon_rsp_q.done && aon_wait_q != '1) begin
        aon_wait_q <= aon_wait_q + 5'd1;
      end
    end
  end
`endif

  vec_t target_dep_bad;
  vec_t live_child_bad;
  vec_t live;

  always_comb begin
    for (int unsigned d = 0; d < NumDomains; d++) begin
      live[d] = state_i[d] inside {PD_ISO_OFF, PD_RESET, PD_RESTORE, PD_NORMAL, PD_QUIESCE};
      target_dep_bad[d] = target_q[d] && |(Parents[d] & ~target_q);
      live_child_bad[d] = live[d] && |(Parents[d] & ~is_normal);
    end
  end

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(TokenBudget_A, count_ones(token_q) <= CountW'(RUSH_LIMIT_MAX), clk_i, rst_ni)
  `SHP_ASSERT(OneGrantPerCycle_A, $onehot0(grant), clk_i, rst_ni)
  `SHP_ASSERT(GrantUnderLimit_A, |grant |-> tokens_in_use < CountW'(limit_floor), clk_i, rst_ni)
  `SHP_ASSERT(NoFirmwareGrantAtZero_A, limit == 3'd0 |-> (grant & fw_next) == '0, clk_i, rst_ni)
  `SHP_ASSERT(RampHoldsToken_A, (token_hold_i & ~token_q) == '0, clk_i, rst_ni)
  `SHP_ASSERT(TargetKeepsParents_A, target_dep_bad == '0, clk_i, rst_ni)
  `SHP_ASSERT(SystemOffOnlyFromModeOrHot_A, accept && s2_cand_q == '0 |-> system_off_allowed,
              clk_i, rst_ni)
  `SHP_ASSERT(ParentsNormalUnderLiveChild_A, live_child_bad == '0, clk_i, rst_ni)
  `SHP_ASSERT(FwDoneOnlyForRequest_A, fw_rsp_o.done |-> fw_req_i.valid, clk_i, rst_ni)
  `SHP_ASSERT(AonDoneOnlyForRequest_A, aon_rsp_o.done |-> aon_req_i.valid, clk_i, rst_ni)
  `SHP_ASSERT(FwHeldUntilDone_A, fw_req_i.valid && !fw_rsp_o.done |=> fw_req_i.valid, clk_i, rst_ni)
  `SHP_ASSERT(AonHeldUntilDone_A, aon_req_i.valid && !aon_rsp_o.done |=> aon_req_i.valid, clk_i,
              rst_ni)
  `SHP_ASSERT(RequestAnswered_A, fw_wait_q <= 5'd15 && aon_wait_q <= 5'd15, clk_i, rst_ni)
  `SHP_ASSERT(TrimReportedFromFault_A, err_evt_o && err_o.trim |-> $past(|trim_send)
                                       && !err_o.dep && !err_o.state, clk_i, rst_ni)
  `SHP_ASSERT(TrimBeforeHeld_A, |held_send |-> trim_pend_q == '0, clk_i, rst_ni)
  `SHP_ASSERT(OneRequestInFlight_A, $onehot0({s1_valid_q, s2_valid_q, fw_rsp_q.done,
                                              aon_rsp_q.done, hot_rsp_q}), clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(TargetKnown_A, target_o, clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(TokenKnown_A, token_o, clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(ResponseKnown_A, {fw_rsp_o, aon_rsp_o, err_evt_o}, clk_i, rst_ni)
  `SHP_COVER(FullBudget_C, count_ones(token_q) == CountW'(RUSH_LIMIT_MAX), clk_i, rst_ni)
  `SHP_COVER(RequestRejected_C, reject, clk_i, rst_ni)
  `SHP_COVER(HeldOffReported_C, |held_send, clk_i, rst_ni)
  `SHP_COVER(TrimReported_C, |trim_send, clk_i, rst_ni)

endmodule
