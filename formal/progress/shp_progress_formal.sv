// Formal harness: every domain reaches its target within a bound when the models answer within 4 cycles.
module shp_progress_formal
  import shp_pkg::*;
#(
    parameter int unsigned Windows[5] = '{32, 60, 22, 22, 46},
    parameter int unsigned Window    = 32,   // window of a stage job, as pd_progress.sby gives it
    parameter int unsigned HoldLimit = 24,
    parameter int unsigned Quiet     = 16,
    parameter int unsigned Stage     = 1
) (
    input logic           clk_i,
    input pd_req_t        fw_req_i,
    input pd_req_t        aon_req_i,
    input req_src_e       aon_src_i,
    input logic           hot_shutdown_i,
    input logic     [2:0] rush_limit_i,
    input logic     [3:0] ret_en_i,
    input logic     [3:0] sram_off_i,
    input logic     [3:0] trickle_move_i,  // a model answers early when its move input is 1
    input logic     [3:0] main_move_i,
    input logic     [3:0] clk_move_i,
    input logic     [3:0] rst_move_i,
    input logic     [3:0] dev_move_i,
    input logic           p_move_i
);

  localparam int unsigned N = 4;
  localparam int unsigned Cluster = 3;
  localparam int unsigned PwrgoodCycles = 3;
  localparam int unsigned Stages = 5;

  function automatic int unsigned window_sum();
    int unsigned sum;
    sum = 0;
    for (int unsigned m = 0; m < Stages; m++) begin
      sum += Windows[m];
    end
    return sum;
  endfunction

  localparam int unsigned Bound = window_sum();
  localparam int unsigned CountW = $clog2(Bound + 1);

`ifdef STAGE
  if (Stage < 1 || Stage > Stages || Window != Windows[Stage-1]) begin : g_window_check
    $error("stage %0d runs a window of %0d cycles, the harness table has another", Stage, Window);
  end
`endif

  // D0 root (NOC), D1 and D2 on D0 (memories), D3 on D1 and D0 (a cluster with its P-Channel)
  localparam logic [N-1:0][N-1:0] Parents = '{4'b0011, 4'b0001, 4'b0001, 4'b0000};
  localparam logic [N-1:0][LEVEL_W-1:0] Levels = '{2'd2, 2'd1, 2'd1, 2'd0};
  localparam pstate_row_t [2:0] Rows = '{
      '{must_on: dom_vec_t'(0), must_off: dom_vec_t'(4'hF)},
      '{must_on: dom_vec_t'(1), must_off: dom_vec_t'(0)},
      '{must_on: dom_vec_t'(4'hF), must_off: dom_vec_t'(0)}
  };

  // RESET FOR ONE CYCLE
  // A window check starts after reset from any state, so no register here
  // other than the window's own counters (settle, quiet, done_q, window_q and
  // the hold counts) may be given an initial value. One would hide states.
`ifdef WINDOW
  logic rst_n;

  assign rst_n = 1'b1;
`else
  logic rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end
`endif

  // SCHEDULER AND DOMAIN CONTROLLERS
  // The microsecond tick is held low: with every model answering within 4
  // cycles no switch or LPI timeout is needed, and none can fire.
  pd_rsp_t fw_rsp;
  pd_rsp_t aon_rsp;
  logic hot_done;
  pd_state_e [N-1:0] state;
  logic [N-1:0] token_hold;
  logic [N-1:0] target;
  logic [N-1:0] token;
  logic [N-1:0] children_off;
  logic [N-1:0] parents_normal;
  logic [N-1:0] hold_off;
  logic [N-1:0] force_on;
  logic err_evt;
  pd_err_evt_t err;

  logic [N-1:0] powering_up;
  logic [N-1:0] trickle_en;
  logic [N-1:0] main_en;
  logic [N-1:0] iso_en;
  logic [N-1:0] ret_save;
  logic [N-1:0] ret_restore;
  sram_pm_e [N-1:0] sram_pm;
  logic [N-1:0] q_stop_req;
  logic [N-1:0] clk_stop_req;
  logic [N-1:0] clk_stop_arm;
  logic [N-1:0] soft_rst_hold;
  logic [N-1:0] done_evt;
  logic [N-1:0] deny_evt;
  logic [N-1:0] timeout_evt;

  logic [N-1:0] trickle_ack;
  logic [N-1:0] main_ack;
  logic [N-1:0] clk_gated;
  logic [N-1:0] rst_released;
  logic [N-1:0] q_stopped;
  logic [N-1:0] q_denied;
  logic [N-1:0] q_running;
  pstate_e [N-1:0] p_req_state;
  logic [N-1:0] p_done;
  logic [N-1:0] p_denied;

  shp_pd_sched #(
      .NumDomains  (N),
      .Parents     (Parents),
      .Levels      (Levels),
      .NumRows     (3),
      .Rows        (Rows),
      .SystemOffRow(2)
  ) u_sched (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .fw_req_i           (fw_req_i),
      .fw_rsp_o           (fw_rsp),
      .aon_req_i          (aon_req_i),
      .aon_src_i          (aon_src_i),
      .aon_rsp_o          (aon_rsp),
      .hot_shutdown_i     (hot_shutdown_i),
      .hot_shutdown_done_o(hot_done),
      .mode_busy_i        (1'b0),
      .rush_limit_i       (rush_limit_i),
      .state_i            (state),
      .token_hold_i       (token_hold),
      .target_o           (target),
      .token_o            (token),
      .children_off_o     (children_off),
      .parents_normal_o   (parents_normal),
      .hold_off_o         (hold_off),
      .force_o            (force_on),
      .err_evt_o          (err_evt),
      .err_o              (err),
      .dom_src_o          ()
  );

  logic [N-1:0][4:0] dom_fact;
  logic [N-1:0] chains_open;
  logic [N-1:0] device_running;
  logic [N-1:0] q_exiting;

  for (genvar d = 0; d < N; d++) begin : g_dom
    shp_pd_ctl #(
        .HasRetention(1'b1),
        .HasPChannel (d == Cluster)
    ) u_ctl (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .us_tick_i       (1'b0),
        .target_on_i     (target[d]),
        .token_i         (token[d]),
        .children_off_i  (children_off[d]),
        .parents_normal_i(parents_normal[d]),
        .hold_off_i      (hold_off[d]),
        .force_i         (force_on[d]),
        .pwrgood_cnt_i   (CNT_W'(PwrgoodCycles)),
        .sw_timeout_us_i (CNT_W'(2)),
        .deny_backoff_i  (CNT_W'(2)),
        .ret_en_i        (ret_en_i[d]),
        .sram_off_i      (sram_off_i[d]),
        .sw_trickle_ack_i(trickle_ack[d]),
        .sw_main_ack_i   (main_ack[d]),
        .q_stopped_i     (q_stopped[d]),
        .q_denied_i      (q_denied[d]),
        .q_running_i     (q_running[d]),
        .clk_stopped_i   (clk_gated[d]),
        .clk_running_i   (!clk_gated[d]),
        .rst_released_i  (rst_released[d]),
        .p_done_i        (p_done[d]),
        .p_denied_i      (p_denied[d]),
        .trim_hold_i     (1'b0),
        .trim_fault_i    (1'b0),
        .state_o         (state[d]),
        .token_hold_o    (token_hold[d]),
        .powering_up_o   (powering_up[d]),
        .sw_trickle_en_o (trickle_en[d]),
        .sw_main_en_o    (main_en[d]),
        .iso_en_o        (iso_en[d]),
        .ret_save_o      (ret_save[d]),
        .ret_restore_o   (ret_restore[d]),
        .sram_pm_o       (sram_pm[d]),
        .q_stop_req_o    (q_stop_req[d]),
        .clk_stop_req_o  (clk_stop_req[d]),
        .clk_stop_arm_o  (clk_stop_arm[d]),
        .soft_rst_hold_o (soft_rst_hold[d]),
        .p_req_state_o   (p_req_state[d]),
        .done_evt_o      (done_evt[d]),
        .deny_evt_o      (deny_evt[d]),
        .timeout_evt_o   (timeout_evt[d])
    );

    // Q-CHANNEL AND ITS DEVICE
    // The device follows QREQn with QACCEPTn and never denies. It is held in
    // Q_STOPPED while the domain reset is asserted.
    logic qreqn;
    logic qacceptn;
    logic unused_idle_ack;
    logic unused_wake;
    logic unused_timeout;
    logic unused_forced;

    shp_qch_ctl u_qch (
        .clk_i             (clk_i),
        .rst_ni            (rst_n),
        .us_tick_i         (1'b0),
        .timeout_us_i      (CNT_W'(2)),
        .stop_req_i        (q_stop_req[d]),
        .idle_req_i        (1'b0),
        .warm_quiesce_req_i(1'b0),
        .force_i           (force_on[d]),
        .rst_asserted_i    (!rst_released[d]),
        .stopped_o         (q_stopped[d]),
        .denied_o          (q_denied[d]),
        .running_o         (q_running[d]),
        .idle_ack_o        (unused_idle_ack),
        .wake_o            (unused_wake),
        .timeout_evt_o     (unused_timeout),
        .forced_evt_o      (unused_forced),
        .qreqn_o           (qreqn),
        .qacceptn_i        (qacceptn),
        .qdeny_i           (1'b0),
        .qactive_i         (1'b0)
    );

    shp_progress_follower u_device (
        .clk_i (clk_i),
        .rst_ni(rst_n && rst_released[d]),
        .move_i(dev_move_i[d]),
        .d_i   (qreqn),
        .q_o   (qacceptn)
    );

    // P-CHANNEL AND ITS DEVICE
    // The cluster device follows PREQ with PACCEPT, never denies and keeps
    // PACTIVE low. It is held with PACCEPT low while the domain reset is
    // asserted.
    logic p_fact;

    if (d == Cluster) begin : g_pch
      logic preq;
      logic paccept;
      pstate_e pstate;
      logic unused_wake;
      logic unused_timeout;
      logic unused_forced;

      shp_pch_ctl u_pch (
          .clk_i         (clk_i),
          .rst_ni        (rst_n),
          .us_tick_i     (1'b0),
          .timeout_us_i  (CNT_W'(2)),
          .req_state_i   (p_req_state[d]),
          .force_i       (force_on[d]),
          .rst_asserted_i(!rst_released[d]),
          .done_o        (p_done[d]),
          .denied_o      (p_denied[d]),
          .wake_o        (unused_wake),
          .timeout_evt_o (unused_timeout),
          .forced_evt_o  (unused_forced),
          .preq_o        (preq),
          .pstate_o      (pstate),
          .paccept_i     (paccept),
          .pdeny_i       (1'b0),
          .pactive_i     ('0)
      );

      shp_progress_follower u_p_device (
          .clk_i (clk_i),
          .rst_ni(rst_n && rst_released[d]),
          .move_i(p_move_i),
          .d_i   (preq),
          .q_o   (paccept)
      );

      // no deny, timeout or force, legal states, PREQ only in P_REQUEST, a
      // request that moves the state, an accepted state that is current, the
      // accept low and synchronized in P_STABLE out of reset, and ON asked
      // for in NORMAL
      // P_STABLE, P_REQUEST, P_COMPLETE and P_CONTINUE are encoded 0 to 3
      logic p_stable_idle;

      assign p_stable_idle = !paccept && !u_pch.dev_sync[0] && !u_pch.u_sync_dev.meta_q[0];
      assign p_fact = !u_pch.forced_q && !u_pch.expired_q && !u_pch.deny_block_q
                      && u_pch.state_q != 2'd3 && preq == (u_pch.state_q == 2'd1)
                      && u_pch.dev_sync[5:1] == '0 && u_pch.u_sync_dev.meta_q[5:1] == '0
                      && (pstate inside {PST_OFF, PST_RET, PST_ON})
                      && (u_pch.current_q inside {PST_OFF, PST_RET, PST_ON})
                      && (p_req_state[d] inside {PST_OFF, PST_RET, PST_ON})
                      && (u_pch.state_q != 2'd1 || pstate != u_pch.current_q)
                      && (u_pch.state_q != 2'd2 || pstate == u_pch.current_q)
                      && (u_pch.state_q != 2'd0 || !rst_released[d] || p_stable_idle)
                      && (!(u_ctl.state_q inside {PD_NORMAL, PD_RESTORE}) || p_req_state[d] == PST_ON)
                      && !u_ctl.p_denied_q;
    end else begin : g_no_pch
      assign p_done[d]   = 1'b1;
      assign p_denied[d] = 1'b0;
      assign p_fact      = 1'b1;
    end

    // SWITCH CHAIN, CLOCK AND RESET MODELS
    shp_progress_follower u_trickle (
        .clk_i (clk_i),
        .rst_ni(rst_n),
        .move_i(trickle_move_i[d]),
        .d_i   (trickle_en[d]),
        .q_o   (trickle_ack[d])
    );

    shp_progress_follower u_main (
        .clk_i (clk_i),
        .rst_ni(rst_n),
        .move_i(main_move_i[d]),
        .d_i   (main_en[d]),
        .q_o   (main_ack[d])
    );

    shp_progress_follower #(
        .ResetValue(1'b1)
    ) u_clock (
        .clk_i (clk_i),
        .rst_ni(rst_n),
        .move_i(clk_move_i[d]),
        .d_i   (clk_stop_req[d]),
        .q_o   (clk_gated[d])
    );

    shp_progress_follower u_reset (
        .clk_i (clk_i),
        .rst_ni(rst_n),
        .move_i(rst_move_i[d]),
        .d_i   (!soft_rst_hold[d]),
        .q_o   (rst_released[d])
    );

    // FACTS OF EVERY REACHABLE STATE
    pd_state_e ctl_state;
    logic ctl_live;
    logic ctl_ramp;
    logic ctl_hold_reset;
    logic ctl_clock_stop;
    logic [4:0] fact;

    assign ctl_state = u_ctl.state_q;
    assign ctl_live = u_ctl.live_q;
    assign ctl_ramp = (ctl_state inside {PD_TRICKLE, PD_MAIN}) ||
                      (ctl_state == PD_WTGOOD && !u_ctl.good_q) ||
                      (ctl_state == PD_OFF && u_ctl.drain_q);
    assign ctl_hold_reset = (ctl_state inside {PD_OFF, PD_TRICKLE, PD_MAIN, PD_WTGOOD,
                                               PD_POWEROFF}) ||
                            (ctl_state inside {PD_CLK_STOP, PD_ISO_EN, PD_SAVE} && !ctl_live);

    always_comb begin
      unique case (ctl_state)
        PD_WTGOOD: ctl_clock_stop = u_ctl.rerun_stop_q;
        PD_ISO_OFF: ctl_clock_stop = u_ctl.save_valid_q;
        PD_RESET: ctl_clock_stop = u_ctl.save_valid_q || u_ctl.rerun_stop_q;
        PD_NORMAL, PD_QUIESCE: ctl_clock_stop = 1'b0;
        default: ctl_clock_stop = 1'b1;
      endcase
    end

    // no fault, deny or backoff, retention flags in step
    assign fact[0] = !(ctl_state inside {PD_QEXIT, PD_FAULT, 4'd15})
                     && u_ctl.count_q <= CNT_W'(2) && !u_ctl.backoff_q
                     && (!u_ctl.p_step_q || (d == Cluster && ctl_state == PD_QUIESCE))
                     && (!u_ctl.drain_q || ctl_state == PD_OFF)
                     && !(u_ctl.save_valid_q && (ctl_state inside {PD_ISO_OFF, PD_NORMAL,
                                                                   PD_QUIESCE}));
    // registered outputs follow the state
    assign fact[1] = trickle_en[d] == !(ctl_state == PD_OFF)
                     && main_en[d] == !(ctl_state inside {PD_OFF, PD_TRICKLE, PD_POWEROFF})
                     && q_stop_req[d] == !(ctl_state == PD_NORMAL
                                           || (ctl_state == PD_QUIESCE && u_ctl.p_step_q))
                     && token_hold[d] == ctl_ramp
                     && clk_stop_req[d] == ctl_clock_stop
                     && soft_rst_hold[d] == ctl_hold_reset;
    // Q-Channel without deny, timeout or force
    // Q_RUN, Q_REQUEST, Q_STOPPED and Q_EXIT are encoded 0 to 3
    assign fact[2] = u_qch.state_q < 3'd4
                     && qreqn == (u_qch.state_q == 3'd0 || u_qch.state_q == 3'd3)
                     && !u_qch.forced_q && !u_qch.expired_q && !u_qch.deny_block_q
                     && u_qch.dev_sync[2:1] == 2'b00 && u_qch.u_sync_dev.meta_q[2:1] == 2'b00
                     && (ctl_state inside {PD_NORMAL, PD_QUIESCE} || u_qch.state_q == 3'd2);
    // reset released past RESET, tokens only around a ramp
    assign fact[3] = (soft_rst_hold[d] || ctl_state == PD_RESET || rst_released[d])
                     && (!token_hold[d] || token[d]) && (!u_sched.hold_seen_q[d] || token[d])
                     && !(token[d] && u_sched.hold_seen_q[d] && !token_hold[d]
                          && ctl_state == PD_OFF && target[d])
                     && (!token[d] || u_sched.hold_seen_q[d] || token_hold[d]
                         || ctl_state == PD_OFF || !target[d]);
    assign fact[4] = p_fact;
    assign dom_fact[d] = fact;

    // switch chains open and their synchronizers clear, Q-Channel running
    assign chains_open[d] = !trickle_ack[d] && !main_ack[d] && u_ctl.u_ack_sync.meta_q == '0
                            && u_ctl.u_ack_sync.sync_q == '0;
    assign device_running[d] = q_running[d] && !clk_gated[d] && !clk_stop_req[d];
    assign q_exiting[d] = u_qch.state_q == 3'd3;
  end

  // REQUESTERS
  // A requester holds a request until it is answered and drops it afterwards.
  logic fw_valid_q;
  logic fw_done_q;
  logic aon_valid_q;
  logic aon_done_q;

  always_ff @(posedge clk_i) begin
    fw_valid_q  <= fw_req_i.valid;
    fw_done_q   <= fw_rsp.done;
    aon_valid_q <= aon_req_i.valid;
    aon_done_q  <= aon_rsp.done;
  end

  // The simulator checks these as concurrent assertions instead, because an
  // immediate check here sees the inputs of the previous cycle at each edge.
`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assume (!(fw_valid_q && !fw_done_q) || fw_req_i.valid);
      assume (!fw_done_q || !fw_req_i.valid);
      assume (!(aon_valid_q && !aon_done_q) || aon_req_i.valid);
      assume (!aon_done_q || !aon_req_i.valid);
    end
    assume (rush_limit_i != 3'd0);
  end
`endif

  // SCHEDULER FACTS
  logic [N-1:0] live;
  logic [N-1:0] live_bad;
  logic [N-1:0] target_bad;
  logic [N-1:0] cand_bad;
  logic [N-1:0][N-1:0] age_bad;
  logic [3:0] sched_fact;

  always_comb begin
    for (int unsigned d = 0; d < N; d++) begin
      live[d] = state[d] inside {PD_ISO_OFF, PD_RESET, PD_RESTORE, PD_NORMAL, PD_QUIESCE};
    end
    for (int unsigned d = 0; d < N; d++) begin
      live_bad[d] = live[d] && |(Parents[d] & ~{state[3] == PD_NORMAL, state[2] == PD_NORMAL,
                                                 state[1] == PD_NORMAL, state[0] == PD_NORMAL});
      target_bad[d] = target[d] && |(Parents[d] & ~target);
      cand_bad[d] = u_sched.s2_cand_q[d] && |(Parents[d] & ~u_sched.s2_cand_q);
    end
    // waiting domains are ranked by a strict order
    for (int unsigned i = 0; i < N; i++) begin
      for (int unsigned j = 0; j < N; j++) begin
        age_bad[i][j] = 1'b0;
        if (i != j && u_sched.waiting_q[i] && u_sched.waiting_q[j]) begin
          age_bad[i][j] = u_sched.age_q[i][j] == u_sched.age_q[j][i];
          for (int unsigned k = 0; k < N; k++) begin
            if (k != i && k != j && u_sched.waiting_q[k] && u_sched.age_q[i][j]
                && u_sched.age_q[j][k] && !u_sched.age_q[i][k]) begin
              age_bad[i][j] = 1'b1;
            end
          end
        end
      end
    end
  end

  assign sched_fact[0] = live_bad == '0 && target_bad == '0;
  assign sched_fact[1] = !(u_sched.s2_valid_q && !u_sched.s2_dep_fail_q) || cand_bad == '0;
  assign sched_fact[2] = age_bad == '0;
  assign sched_fact[3] = hold_off == '0;

  logic facts_hold;
  logic window_q = 1'b0;

  always_ff @(posedge clk_i) begin
    window_q <= 1'b1;
  end

  always_comb begin
    facts_hold = &sched_fact;
    for (int unsigned d = 0; d < N; d++) begin
      facts_hold = facts_hold && &dom_fact[d];
    end
`ifdef WINDOW
    assume (facts_hold);
`endif
  end

  // PROGRESS
  // Cycles since the target vector last changed, saturating at the bound
  logic [N-1:0] target_q;
  logic [CountW-1:0] settle = '0;
  logic [N-1:0] at_target;

  logic done_q = 1'b0;

  always_ff @(posedge clk_i) begin
    target_q <= target;
    done_q   <= &at_target;
    if (!rst_n || target != target_q) begin
      settle <= '0;
    end else if (settle != CountW'(Bound)) begin
      settle <= settle + 1'b1;
    end
  end

`ifdef STAGE
  // A window ends at the next change of the target, where the next one starts.
  always_comb begin
    assume (!window_q || target == target_q);
  end
`endif

  always_comb begin
    for (int unsigned d = 0; d < N; d++) begin
      at_target[d] = target[d] ? (state[d] == PD_NORMAL) : (state[d] == PD_OFF);
    end
  end

  // MILESTONES
  // The bound is split into windows, each checked from every state that
  // satisfies the facts and the milestone that ends the window before it. A
  // domain to be on has finished its ramp once it is past the power-good
  // count. It is ready once it has finished its ramp, is ramping past OFF, or
  // is in OFF with both chains open. A domain to be off is ready once it is on
  // its way down or OFF, and in NORMAL only with its Q-Channel running and its
  // clocks on.
  localparam logic [N-1:0] LevelTwo = 4'b1000;
  localparam logic [N-1:0] LevelOne = 4'b0110;

  logic [N-1:0] ramp_done;
  logic [N-1:0] is_off;
  logic [N-1:0] up_ready;
  logic [N-1:0] down_ready;
  logic [N-1:0] down_left;
  logic all_ready;
  logic [2:0] ramps_left;
  logic [Stages:0] mark;

  always_comb begin
    ramps_left = '0;
    for (int unsigned d = 0; d < N; d++) begin
      ramp_done[d] = (state[d] inside {PD_RESET, PD_RESTORE, PD_NORMAL, PD_ISO_OFF, PD_QUIESCE})
                     || (state[d] == PD_WTGOOD && !token_hold[d])
                     || (state[d] inside {PD_CLK_STOP, PD_ISO_EN, PD_SAVE} && !soft_rst_hold[d]);
      is_off[d] = state[d] == PD_OFF;
      up_ready[d] = ramp_done[d] || (token_hold[d] && !is_off[d]) || (is_off[d] && chains_open[d]);
      down_ready[d] = (state[d] inside {PD_OFF, PD_TRICKLE, PD_MAIN, PD_WTGOOD, PD_CLK_STOP,
                                        PD_ISO_EN, PD_SAVE, PD_POWEROFF})
                      || (state[d] == PD_QUIESCE && !q_exiting[d])
                      || (state[d] == PD_NORMAL && device_running[d]);
      ramps_left = ramps_left + 3'(target[d] && !ramp_done[d]);
    end
    all_ready = ((target & ~up_ready) | (~target & ~down_ready)) == '0;
    down_left = ~target & ~is_off;
    mark[0] = 1'b1;
    mark[1] = all_ready && ramps_left <= 3'd3;
    mark[2] = all_ready && ramps_left <= 3'd2 && (down_left & LevelTwo) == '0;
    mark[3] = all_ready && ramps_left <= 3'd1 && (down_left & (LevelTwo | LevelOne)) == '0;
    mark[4] = ramps_left == '0 && down_left == '0;
    mark[5] = &at_target;
  end

`ifdef STAGE
  always_comb begin
    assume (window_q || mark[Stage-1]);
  end
`endif

  // Cycles in which the target is held, some domain is off its target and
  // no domain controller changes state
  pd_state_e [N-1:0] state_q;
  logic [4:0] quiet = '0;

  always_ff @(posedge clk_i) begin
    state_q <= state;
    if (!rst_n || target != target_q || state != state_q || &at_target) begin
      quiet <= '0;
    end else if (quiet != 5'(Quiet)) begin
      quiet <= quiet + 5'd1;
    end
  end

  // Consecutive cycles each domain holds its rush token
  logic [N-1:0][4:0] held;

  for (genvar d = 0; d < N; d++) begin : g_held
    logic [4:0] count = '0;

    always_ff @(posedge clk_i) begin
      if (!rst_n || !token_hold[d]) begin
        count <= '0;
      end else if (count != 5'd31) begin
        count <= count + 5'd1;
      end
    end

    assign held[d] = count;
  end

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
`ifdef RAMP
      for (int unsigned d = 0; d < N; d++) begin
        assert (held[d] < 5'(HoldLimit));
      end
`endif
`ifdef QUIET
      assert (quiet < 5'(Quiet));
`endif
`ifdef STAGE
      assert (target != target_q || settle < CountW'(Window) || mark[Stage]);
      assert (!done_q || target != target_q || &at_target);
`endif
`ifdef FACTS
      assert (facts_hold);
`endif
`ifdef REACH
      // The bound is not vacuous: every domain reaches NORMAL. The 10-cycle
      // quiet window of quiet_bmc is covered in simulation only, because the
      // solver can take minutes on it and make formal does not run quiet_bmc.
      cover (&at_target && target == 4'hF && settle > 0);
`endif
    end
  end

endmodule
