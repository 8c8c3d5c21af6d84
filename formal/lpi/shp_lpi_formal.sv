// Formal harness: Q-Channel and P-Channel controllers against protocol-following devices.
module shp_lpi_formal
  import shp_pkg::*;
#(
    parameter int unsigned NumQ = 4,
    parameter int unsigned NumP = 2
) (
    input logic                           clk_i,
    input logic                           us_tick_i,
    input logic    [     CNT_W-1:0]       timeout_us_i,
    input logic    [      NumQ-1:0]       stop_req_i,
    input logic    [      NumQ-1:0]       idle_req_i,
    input logic    [      NumQ-1:0]       warm_req_i,
    input logic    [      NumQ-1:0]       force_i,
    input logic    [      NumQ-1:0]       rst_asserted_i,
    input logic    [      NumQ-1:0]       qactive_i,
    input logic    [      NumQ-1:0]       q_move_i,      // device answers this cycle
    input logic    [      NumQ-1:0]       q_deny_i,      // and denies rather than accepts
    input pstate_e [      NumP-1:0]       p_req_state_i,
    input logic    [      NumP-1:0][PACTIVE_W-1:0] pactive_i,
    input logic    [      NumP-1:0]       p_move_i,
    input logic    [      NumP-1:0]       p_deny_i
);

  // RESET FOR ONE CYCLE
  logic rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  // Q-CHANNEL CONTROLLERS AND DEVICES
  // A device is in Q_STOPPED while its domain reset is asserted, as after
  // power-on, and may take any number of cycles to answer.
  logic [NumQ-1:0] qreqn;
  logic [NumQ-1:0] qacceptn;
  logic [NumQ-1:0] qdeny;
  logic [NumQ-1:0] stopped;
  logic [NumQ-1:0] q_forced_evt;

  for (genvar d = 0; d < NumQ; d++) begin : g_q
    logic unused_denied;
    logic unused_running;
    logic unused_idle_ack;
    logic unused_wake;
    logic unused_timeout;
    logic acceptn_q = 1'b0;
    logic deny_q = 1'b0;

    shp_qch_ctl u_qch (
        .clk_i             (clk_i),
        .rst_ni            (rst_n),
        .us_tick_i         (us_tick_i),
        .timeout_us_i      (timeout_us_i),
        .stop_req_i        (stop_req_i[d]),
        .idle_req_i        (idle_req_i[d]),
        .warm_quiesce_req_i(warm_req_i[d]),
        .force_i           (force_i[d]),
        .rst_asserted_i    (rst_asserted_i[d]),
        .stopped_o         (stopped[d]),
        .denied_o          (unused_denied),
        .running_o         (unused_running),
        .idle_ack_o        (unused_idle_ack),
        .wake_o            (unused_wake),
        .timeout_evt_o     (unused_timeout),
        .forced_evt_o      (q_forced_evt[d]),
        .qreqn_o           (qreqn[d]),
        .qacceptn_i        (qacceptn[d]),
        .qdeny_i           (qdeny[d]),
        .qactive_i         (qactive_i[d])
    );

    always_ff @(posedge clk_i) begin
      if (!rst_n || rst_asserted_i[d]) begin
        acceptn_q <= 1'b0;
        deny_q    <= 1'b0;
      end else if (q_move_i[d]) begin
        if (acceptn_q && !deny_q && !qreqn[d]) begin
          if (q_deny_i[d]) begin
            deny_q <= 1'b1;
          end else begin
            acceptn_q <= 1'b0;
          end
        end else if (!acceptn_q && qreqn[d]) begin
          acceptn_q <= 1'b1;
        end else if (deny_q && qreqn[d]) begin
          deny_q <= 1'b0;
        end
      end
    end

    assign qacceptn[d] = acceptn_q;
    assign qdeny[d]    = deny_q;
  end

  // P-CHANNEL CONTROLLERS AND DEVICES
  // A device takes PSTATE as its state while held in reset.
  logic    [NumP-1:0] preq;
  pstate_e [NumP-1:0] pstate;
  logic    [NumP-1:0] paccept;
  logic    [NumP-1:0] pdeny;
  logic    [NumP-1:0] p_done;
  logic    [NumP-1:0] p_denied;
  logic    [NumP-1:0] p_timeout_evt;
  logic    [NumP-1:0] p_forced_evt;
  logic    [NumP-1:0] p_waiting;
  pstate_e [NumP-1:0] dev_state;
  logic    [NumP-1:0] p_force;

  for (genvar c = 0; c < NumP; c++) begin : g_p
    logic unused_wake;
    logic accept_q = 1'b0;
    logic deny_q = 1'b0;
    pstate_e state_q = PST_OFF;

    assign p_force[c] = force_i[c] | warm_req_i[c];

    shp_pch_ctl u_pch (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .us_tick_i     (us_tick_i),
        .timeout_us_i  (timeout_us_i),
        .req_state_i   (p_req_state_i[c]),
        .force_i       (p_force[c]),
        .rst_asserted_i(rst_asserted_i[c]),
        .done_o        (p_done[c]),
        .denied_o      (p_denied[c]),
        .wake_o        (unused_wake),
        .timeout_evt_o (p_timeout_evt[c]),
        .forced_evt_o  (p_forced_evt[c]),
        .preq_o        (preq[c]),
        .pstate_o      (pstate[c]),
        .paccept_i     (paccept[c]),
        .pdeny_i       (pdeny[c]),
        .pactive_i     (pactive_i[c])
    );

    always_ff @(posedge clk_i) begin
      if (!rst_n || rst_asserted_i[c]) begin
        accept_q <= 1'b0;
        deny_q   <= 1'b0;
        state_q  <= pstate[c];
      end else if (p_move_i[c]) begin
        if (preq[c] && !accept_q && !deny_q) begin
          if (p_deny_i[c]) begin
            deny_q <= 1'b1;
          end else begin
            accept_q <= 1'b1;
            state_q  <= pstate[c];
          end
        end else if (!preq[c]) begin
          accept_q <= 1'b0;
          deny_q   <= 1'b0;
        end
      end
    end

    assign paccept[c]   = accept_q;
    assign pdeny[c]     = deny_q;
    assign dev_state[c] = state_q;
    assign p_waiting[c] = u_pch.waiting;
  end

  // PREVIOUS CYCLE
  logic    [NumQ-1:0] qreqn_q = '0;
  logic    [NumQ-1:0] qacceptn_q = '0;
  logic    [NumQ-1:0] qdeny_q = '0;
  logic    [NumQ-1:0] q_force_q = '0;
  logic    [NumQ-1:0] rst_q = '1;
  logic    [NumQ-1:0] q_forced_seen = '0;
  logic    [NumP-1:0] preq_q = '0;
  pstate_e [NumP-1:0] pstate_q = {NumP{PST_OFF}};
  logic    [NumP-1:0] paccept_q = '0;
  logic    [NumP-1:0] pdeny_q = '0;
  logic    [NumP-1:0] p_force_q = '0;
  logic    [NumP-1:0] p_forced_seen = '0;
  logic    [NumP-1:0][1:0] p_quiet = '0;
  logic    [NumP-1:0] p_on_due_q = '0;
  logic    [NumP-1:0] p_on_denied_seen = '0;
  logic    [NumP-1:0] p_on_wanted;
  logic    [NumP-1:0] p_on_due;

  // PST_ON wanted, and a tick after the pins have been quiet for 3 cycles,
  // long enough for the input synchronizer to show them
  always_comb begin
    for (int unsigned c = 0; c < NumP; c++) begin
      p_on_wanted[c] = p_req_state_i[c] == PST_ON && dev_state[c] != PST_ON && !rst_asserted_i[c];
      p_on_due[c] = p_on_wanted[c] && us_tick_i && pstate[c] == PST_ON && p_quiet[c] == 2'd3;
    end
  end

  always_ff @(posedge clk_i) begin
    qreqn_q       <= qreqn;
    qacceptn_q    <= qacceptn;
    qdeny_q       <= qdeny;
    q_force_q     <= force_i | warm_req_i;
    rst_q         <= rst_asserted_i;
    q_forced_seen <= (q_forced_seen | q_forced_evt) & stopped;
    preq_q        <= preq;
    pstate_q      <= pstate;
    paccept_q     <= paccept;
    pdeny_q       <= pdeny;
    p_force_q     <= p_force;
    p_forced_seen <= (p_forced_seen | p_forced_evt) & p_force;
    p_on_due_q    <= p_on_due;
    for (int unsigned c = 0; c < NumP; c++) begin
      if (preq[c] || paccept[c] || pdeny[c] || rst_asserted_i[c]) begin
        p_quiet[c] <= '0;
      end else if (p_quiet[c] != 2'd3) begin
        p_quiet[c] <= p_quiet[c] + 2'd1;
      end
      if (rst_asserted_i[c]) begin
        p_on_denied_seen[c] <= 1'b0;
      end else if (pdeny[c] && pstate[c] == PST_ON) begin
        p_on_denied_seen[c] <= 1'b1;
      end
    end
  end

  // PROPERTIES
  // Each line is also a concurrent assertion in shp_qch_ctl or shp_pch_ctl.
  logic [NumQ-1:0] q_fall_ok;
  logic [NumQ-1:0] q_rise_ok;
  logic [NumQ-1:0] q_stop_ok;
  logic [NumQ-1:0] q_force_ok;
  logic [NumP-1:0] p_rise_ok;
  logic [NumP-1:0] p_fall_ok;
  logic [NumP-1:0] p_state_ok;
  logic [NumP-1:0] p_legal_ok;
  logic [NumP-1:0] p_done_ok;
  logic [NumP-1:0] p_force_ok;
  logic [NumP-1:0] p_on_ask_ok;
  logic [NumP-1:0] p_on_deny_ok;
  logic [NumP-1:0] p_on_timed_ok;

  always_comb begin
    for (int unsigned d = 0; d < NumQ; d++) begin
      // QREQn falls from Q_RUN or in the domain reset, a forced stop included
      q_fall_ok[d] = !(qreqn_q[d] && !qreqn[d]) || (qacceptn_q[d] && !qdeny_q[d]) || rst_q[d];
      // QREQn rises from Q_STOPPED or Q_DENIED
      q_rise_ok[d] = !(!qreqn_q[d] && qreqn[d]) || (qacceptn_q[d] == qdeny_q[d]);
      // stopped is reported on an accept, a forced stop or a domain reset
      q_stop_ok[d] = !stopped[d] || !qacceptn[d] || q_forced_evt[d] || q_forced_seen[d]
                     || rst_asserted_i[d] || rst_q[d];
      q_force_ok[d] = !q_forced_evt[d] || q_force_q[d];
    end
    for (int unsigned c = 0; c < NumP; c++) begin
      p_rise_ok[c] = !(!preq_q[c] && preq[c]) || (!paccept_q[c] && !pdeny_q[c]);
      p_fall_ok[c] = !(preq_q[c] && !preq[c]) || paccept_q[c] || pdeny_q[c] || rst_q[c];
      p_state_ok[c] = (pstate[c] == pstate_q[c]) || rst_q[c]
                      || (!preq_q[c] && !preq[c] && !paccept_q[c] && !pdeny_q[c]);
      p_legal_ok[c] = pstate[c] inside {PST_OFF, PST_RET, PST_ON};
      p_done_ok[c] = !p_done[c] || dev_state[c] == p_req_state_i[c] || p_forced_evt[c] || p_forced_seen[c]
                     || rst_asserted_i[c] || rst_q[c];
      p_force_ok[c] = !p_forced_evt[c] || p_force_q[c];
      // PST_ON is asked for at the first tick once the pins are quiet, a
      // denied one included
      p_on_ask_ok[c] = !p_on_due_q[c] || preq[c];
      // a deny of PST_ON is never reported, and its wait stays timed
      p_on_deny_ok[c] = !(p_denied[c] && pstate[c] == PST_ON);
      p_on_timed_ok[c] = !p_on_wanted[c] || p_waiting[c];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
`ifdef ORDER
      assert (&q_fall_ok);
      assert (&q_rise_ok);
      assert (&q_stop_ok);
      assert (&q_force_ok);
      assert (&p_rise_ok);
      assert (&p_fall_ok);
      assert (&p_state_ok);
      assert (&p_legal_ok);
      assert (&p_done_ok);
      assert (&p_force_ok);
      assert (&p_on_ask_ok);
      assert (&p_on_deny_ok);
      assert (&p_on_timed_ok);
`endif
`ifdef REACH
      // the proof is not vacuous: these events are reachable
      cover (q_forced_evt[0]);
      cover (stopped[1] && !qacceptn[1] && qreqn_q[1] == 1'b0 && !rst_asserted_i[1]);
      cover (qreqn[2] && qdeny_q[2]);
      cover (p_done[0] && dev_state[0] == PST_ON && !rst_asserted_i[0]);
      cover (p_forced_evt[1]);
      cover (preq_q[1] && !preq[1] && pdeny_q[1]);
      cover (!preq_q[0] && preq[0] && pstate[0] == PST_ON && p_on_denied_seen[0]);
      cover (p_done[0] && dev_state[0] == PST_ON && p_on_denied_seen[0] && !rst_asserted_i[0]);
      cover (p_timeout_evt[1] && p_on_denied_seen[1] && !p_force[1]);
`endif
    end
  end

  // DOMAIN CONTROLLER SIDE
  // p_req_state_i holds a cluster state, as shp_pd_ctl drives it. A domain
  // reset lasts at least three cycles, longer than the device input
  // synchronizer, as every reset from shp_rst does.
  logic [NumQ-1:0][1:0] rst_len = '0;

  always_ff @(posedge clk_i) begin
    for (int unsigned d = 0; d < NumQ; d++) begin
      if (!rst_asserted_i[d]) begin
        rst_len[d] <= '0;
      end else if (rst_len[d] != 2'd3) begin
        rst_len[d] <= rst_len[d] + 2'd1;
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumP; c++) begin
      assume (p_req_state_i[c] inside {PST_OFF, PST_RET, PST_ON});
    end
    for (int unsigned d = 0; d < NumQ; d++) begin
      assume (!(rst_q[d] && !rst_asserted_i[d]) || rst_len[d] == 2'd3);
    end
  end

endmodule
