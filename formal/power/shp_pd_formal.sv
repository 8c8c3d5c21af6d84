// Formal harness: the power scheduler with four domain controllers.
module shp_pd_formal
  import shp_pkg::*;
(
    input logic           clk_i,
    input pd_req_t        fw_req_i,
    input pd_req_t        aon_req_i,
    input req_src_e       aon_src_i,
    input logic           hot_shutdown_i,
    input logic           mode_busy_i,
    input logic     [2:0] rush_limit_i,
    input logic           us_tick_i,
    input logic     [3:0] trickle_ack_i,
    input logic     [3:0] main_ack_i,
    input logic     [3:0] q_stopped_i,
    input logic     [3:0] q_denied_i,
    input logic     [3:0] q_running_i,
    input logic     [3:0] clk_stopped_i,
    input logic     [3:0] clk_running_i,
    input logic     [3:0] rst_released_i,
    input logic     [3:0] p_done_i,
    input logic     [3:0] p_denied_i,
    input logic     [3:0] ret_en_i,
    input logic     [3:0] sram_off_i,
    input logic     [3:0] trim_hold_i,
    input logic     [3:0] trim_fault_i
);

  localparam int unsigned N = 4;
  localparam int unsigned PwrgoodCycles = 3;

  // D0 root (NOC), D1 and D2 on D0 (memories), D3 on D1 and D0 (a cluster)
  localparam logic [N-1:0][N-1:0] Parents = '{4'b0011, 4'b0001, 4'b0001, 4'b0000};
  localparam logic [N-1:0][LEVEL_W-1:0] Levels = '{2'd2, 2'd1, 2'd1, 2'd0};
  localparam pstate_row_t [2:0] Rows = '{
      '{must_on: dom_vec_t'(0), must_off: dom_vec_t'(4'hF)},
      '{must_on: dom_vec_t'(1), must_off: dom_vec_t'(0)},
      '{must_on: dom_vec_t'(4'hF), must_off: dom_vec_t'(0)}
  };

  // RESET FOR ONE CYCLE
  logic rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  // UNITS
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
  req_src_e [N-1:0] dom_src;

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
  pstate_e [N-1:0] p_req_state;
  logic [N-1:0] done_evt;
  logic [N-1:0] deny_evt;
  logic [N-1:0] timeout_evt;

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
      .mode_busy_i        (mode_busy_i),
      .hot_shutdown_done_o(hot_done),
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
      .dom_src_o          (dom_src)
  );

  for (genvar d = 0; d < N; d++) begin : g_dom
    shp_pd_ctl #(
        .HasRetention(1'b1),
        .HasPChannel (d == 3)
    ) u_ctl (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .us_tick_i       (us_tick_i),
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
        .sw_trickle_ack_i(trickle_ack_i[d]),
        .sw_main_ack_i   (main_ack_i[d]),
        .q_stopped_i     (q_stopped_i[d]),
        .q_denied_i      (q_denied_i[d]),
        .q_running_i     (q_running_i[d]),
        .clk_stopped_i   (clk_stopped_i[d]),
        .clk_running_i   (clk_running_i[d]),
        .rst_released_i  (rst_released_i[d]),
        .p_done_i        (p_done_i[d]),
        .p_denied_i      (p_denied_i[d]),
        .trim_hold_i     (trim_hold_i[d]),
        .trim_fault_i    (trim_fault_i[d]),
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
  end

  // PREVIOUS CYCLE
  logic [N-1:0] main_en_q = '0;
  logic [N-1:0] trickle_en_q = '0;
  logic [N-1:0] iso_en_q = '1;
  logic [N-1:0] soft_rst_hold_q = '1;
  logic [N-1:0] clk_stop_req_q = '1;
  logic [N-1:0] q_stopped_q = '0;
  logic [N-1:0] clk_stopped_q = '0;
  logic [N-1:0] clk_running_q = '0;
  logic [N-1:0] quiesce_q = '0;
  logic [N-1:0] poweroff_q = '0;
  logic [N-1:0] trim_hold_q = '0;
  logic [N-1:0] trim_timeout_q = '0;  // a trim timeout met a power-up waiting in RESET
  logic [N-1:0] unwind_release_q = '0;  // an unwind in RESET with the reset released
  logic [N-1:0] token_q = '0;
  logic [  2:0] limit_q = '0;
  logic [N-1:0] save_q = '0;
  logic [N-1:0] save_q2 = '0;
  logic [N-1:0] restore_q = '0;
  logic [N-1:0] restore_q2 = '0;
  pd_state_e [N-1:0] state_q = '0;
  pd_state_e [N-1:0] state_q2 = '0;
  sram_pm_e [N-1:0] sram_pm_q = {N{SRAM_OFF}};

  always_ff @(posedge clk_i) begin
    main_en_q       <= main_en;
    trickle_en_q    <= trickle_en;
    iso_en_q        <= iso_en;
    soft_rst_hold_q <= soft_rst_hold;
    clk_stop_req_q  <= clk_stop_req;
    q_stopped_q     <= q_stopped_i;
    clk_stopped_q   <= clk_stopped_i;
    clk_running_q   <= clk_running_i;
    token_q         <= token;
    limit_q         <= (rush_limit_i > 3'd4) ? 3'd4 : rush_limit_i;
    trim_hold_q     <= trim_hold_i;
    save_q          <= ret_save;
    save_q2         <= save_q;
    restore_q       <= ret_restore;
    restore_q2      <= restore_q;
    state_q         <= state;
    state_q2        <= state_q;
    sram_pm_q       <= sram_pm;
    for (int unsigned d = 0; d < N; d++) begin
      quiesce_q[d]      <= state[d] == PD_QUIESCE;
      poweroff_q[d]     <= state[d] == PD_POWEROFF;
      trim_timeout_q[d] <= state[d] == PD_RESET && soft_rst_hold[d] && trim_hold_i[d]
                           && trim_fault_i[d];
      unwind_release_q[d] <= state[d] == PD_RESET && !powering_up[d] && rst_released_i[d];
    end
  end

  logic [N-1:0] was_normal = '0;

  always_ff @(posedge clk_i) begin
    for (int unsigned d = 0; d < N; d++) begin
      if (state[d] == PD_NORMAL) begin
        was_normal[d] <= 1'b1;
      end
    end
  end

  // Cycles since the controller saw the main ack with the main switch on
  logic [3:0] good_cycles[N];

  for (genvar d = 0; d < N; d++) begin : g_good
    logic ack_meta = 1'b0;
    logic ack_sync = 1'b0;
    logic seen = 1'b0;
    logic [3:0] count = '0;

    always_ff @(posedge clk_i) begin
      ack_meta <= main_ack_i[d];
      ack_sync <= ack_meta;
      if (!rst_n || !main_en[d]) begin
        seen  <= 1'b0;
        count <= '0;
      end else if (seen || ack_sync) begin
        seen  <= 1'b1;
        count <= (count == 4'hF) ? count : count + 4'd1;
      end
    end

    assign good_cycles[d] = count;
  end

  // PROPERTIES
  logic [  2:0] ramping;
  logic [  2:0] tokens;
  logic [N-1:0] shutdown_ok;
  logic [N-1:0] powerup_ok;
  logic [N-1:0] parent_ok;
  logic [N-1:0] fault_ok;
  logic [N-1:0] trim_ok;
  logic [N-1:0] pulse_ok;

  always_comb begin
    ramping = '0;
    tokens  = '0;
    for (int unsigned d = 0; d < N; d++) begin
      ramping = ramping + 3'(token_hold[d]);
      tokens = tokens + 3'(token[d]);

      // shutdown order: quiesce ack, clock stop, isolation, save, switch off
      shutdown_ok[d] = !(clk_stop_req[d] && !clk_stop_req_q[d] && quiesce_q[d]) || q_stopped_q[d];
      shutdown_ok[d] = shutdown_ok[d]
          && (!(iso_en[d] && !iso_en_q[d] && main_en[d]) || (clk_stop_req[d] && clk_stopped_q[d]));
      shutdown_ok[d] = shutdown_ok[d] && (!ret_save[d] || (iso_en[d] && clk_stop_req[d]));
      shutdown_ok[d] = shutdown_ok[d]
          && (!(!main_en[d] && main_en_q[d]) || (iso_en[d] && soft_rst_hold[d] && clk_stop_req[d]));
      shutdown_ok[d] = shutdown_ok[d] && (!(!trickle_en[d] && trickle_en_q[d]) || !main_en[d]);

      // power-up order: power good before isolation release, reset held
      // until isolation is off and the clocks have run, released with the
      // clocks running or, ahead of a restore, gated again
      powerup_ok[d] = iso_en[d] || (main_en[d] && good_cycles[d] >= 4'(PwrgoodCycles));
      powerup_ok[d] = powerup_ok[d]
          && (!(!soft_rst_hold[d] && soft_rst_hold_q[d] && powering_up[d])
              || (!iso_en[d] && ((clk_running_q[d] && !clk_stop_req[d])
                                 || (clk_stopped_q[d] && clk_stop_req[d]))));
      powerup_ok[d] = powerup_ok[d] && (!ret_restore[d] || (clk_stop_req[d] && !soft_rst_hold[d]));
      powerup_ok[d] = powerup_ok[d] && (!main_en[d] || trickle_en[d]);

      // FAULT only with both switches open, isolated, in reset and with the clocks stopped
      fault_ok[d] = state[d] != PD_FAULT
          || (!trickle_en[d] && !main_en[d] && iso_en[d] && soft_rst_hold[d] && clk_stop_req[d]);

      // no reset release under a trim hold, and a trim timeout ends the wait in RESET
      trim_ok[d] = !(!soft_rst_hold[d] && soft_rst_hold_q[d]) || !trim_hold_q[d];
      trim_ok[d] = trim_ok[d] && (!trim_timeout_q[d] || state[d] == PD_CLK_STOP);

      // an unwind never holds the reset and leaves RESET whatever the trim inputs
      trim_ok[d] = trim_ok[d] && (state[d] != PD_RESET || powering_up[d] || !soft_rst_hold[d]);
      trim_ok[d] = trim_ok[d]
          && (!unwind_release_q[d] || state[d] == PD_RESTORE || state[d] == PD_NORMAL);

      // each retention pulse lasts exactly 2 cycles, SAVE and RESTORE at most 2 and ISO_EN and
      // POWEROFF 1, so no target change shortens them
      pulse_ok[d] = (ret_save[d] || !save_q[d] || save_q2[d])
          && !(ret_save[d] && save_q[d] && save_q2[d]);
      pulse_ok[d] = pulse_ok[d] && (ret_restore[d] || !restore_q[d] || restore_q2[d])
          && !(ret_restore[d] && restore_q[d] && restore_q2[d]);
      pulse_ok[d] = pulse_ok[d] && (!ret_save[d] || state[d] == PD_SAVE)
          && ret_restore[d] == (state[d] == PD_RESTORE);
      pulse_ok[d] = pulse_ok[d]
          && !(state[d] inside {PD_SAVE, PD_RESTORE} && state_q[d] == state[d]
               && state_q2[d] == state[d]);
      pulse_ok[d] = pulse_ok[d]
          && !(state[d] inside {PD_ISO_EN, PD_POWEROFF} && state_q[d] == state[d]);
      // a SAVE of one cycle makes no save, a RESTORE always lasts 2
      pulse_ok[d] = pulse_ok[d]
          && !(state_q[d] == PD_SAVE && state[d] != PD_SAVE && state_q2[d] != PD_SAVE && save_q[d]);
      pulse_ok[d] = pulse_ok[d]
          && !(state_q[d] == PD_RESTORE && state[d] != PD_RESTORE && state_q2[d] != PD_RESTORE);
      // the SRAM pins change only at state entries, and the SRAM is off only while the reset is
      // held, so an unwound power-down keeps its contents
      pulse_ok[d] = pulse_ok[d] && (sram_pm[d] == sram_pm_q[d] || (state[d] != state_q[d]
          && state[d] inside {PD_SAVE, PD_POWEROFF, PD_RESET, PD_FAULT, PD_ISO_OFF}));
      pulse_ok[d] = pulse_ok[d] && (sram_pm[d] != SRAM_OFF || soft_rst_hold[d]);
      // the reset hold is released only in RESET and asserted only where the switches open
      pulse_ok[d] = pulse_ok[d] && (soft_rst_hold[d] || !soft_rst_hold_q[d] || state[d] == PD_RESET)
          && (!soft_rst_hold[d] || soft_rst_hold_q[d]
              || state[d] inside {PD_POWEROFF, PD_OFF, PD_FAULT});

      // no domain out of isolation unless every parent is NORMAL
      parent_ok[d] = 1'b1;
      for (int unsigned p = 0; p < N; p++) begin
        if (Parents[d][p] && !iso_en[d] && state[p] != PD_NORMAL) begin
          parent_ok[d] = 1'b0;
        end
      end
    end
  end

  logic [N-1:0] new_grant;
  logic [  2:0] tokens_before;
  logic         single_grant;
  logic [N-1:0] fw_src;
  logic [  2:0] limit_floor;

  always_comb begin
    new_grant     = token & ~token_q;
    limit_floor   = (limit_q == 3'd0) ? 3'd1 : limit_q;
    for (int unsigned d = 0; d < N; d++) begin
      fw_src[d] = dom_src[d] == REQ_FW;
    end
    single_grant  = (new_grant & (new_grant - 1'b1)) == '0;
    tokens_before = '0;
    for (int unsigned d = 0; d < N; d++) begin
      tokens_before = tokens_before + 3'(token_q[d]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
`ifdef ORDER
      assert (&shutdown_ok);
      assert (&powerup_ok);
      assert (&parent_ok);
      assert (&fault_ok);
      assert (&trim_ok);
      assert (&pulse_ok);
`endif
`ifdef BUDGET
      // one grant a cycle, only below the limit of that cycle (at least 1), every ramp on a
      // token, and at limit 0 none to a domain that firmware turned on
      assert (new_grant == '0 || (single_grant && tokens_before < limit_floor));
      assert (limit_q != 3'd0 || (new_grant & fw_src) == '0);
      assert ((token_hold & ~token) == '0);
`endif
`ifdef FIXED_LIMIT
      assert (ramping <= 3'd2 && tokens <= 3'd2);
`endif
`ifdef REACH
      // the proofs above are not vacuous: these states are reachable
      cover (state[3] == PD_NORMAL);
      cover (state[0] == PD_OFF && was_normal[0]);
      cover (state[1] == PD_FAULT);
      cover (ramping == 3'd3);
      cover (state[0] == PD_FAULT && poweroff_q[0]);
      cover (err_evt && err.trim);
      cover (unwind_release_q[1] && trim_hold_q[1] && state[1] == PD_NORMAL);
      for (int unsigned d = 0; d < N; d++) begin
        cover (state[d] == PD_ISO_OFF && state_q[d] == PD_SAVE && save_q[d] && save_q2[d]);
      end
`endif
    end
  end

`ifdef BOUND
  // Requesters hold a request until it is answered and drop it afterwards
  logic fw_valid_q = 1'b0;
  logic fw_done_q = 1'b0;
  logic aon_valid_q = 1'b0;
  logic aon_done_q = 1'b0;
  logic [4:0] fw_wait = '0;
  logic [4:0] aon_wait = '0;

  always_ff @(posedge clk_i) begin
    fw_valid_q  <= fw_req_i.valid;
    fw_done_q   <= fw_rsp.done;
    aon_valid_q <= aon_req_i.valid;
    aon_done_q  <= aon_rsp.done;
    fw_wait     <= (fw_req_i.valid && !fw_rsp.done && fw_wait != 5'h1F) ? fw_wait + 5'd1 : '0;
    aon_wait    <= (aon_req_i.valid && !aon_rsp.done && aon_wait != 5'h1F) ? aon_wait + 5'd1 : '0;
    if (rst_n) begin
      assume (!(fw_valid_q && !fw_done_q) || fw_req_i.valid);
      assume (!fw_done_q || !fw_req_i.valid);
      assume (!(aon_valid_q && !aon_done_q) || aon_req_i.valid);
      assume (!aon_done_q || !aon_req_i.valid);
      // a held request is answered within 15 cycles: a hot shutdown, the
      // other port and a second hot shutdown may go first, 4 cycles apiece
      assert (fw_wait <= 5'd15 && aon_wait <= 5'd15);
    end
  end
`endif

`ifdef FIXED_LIMIT
  always_comb begin
    assume (rush_limit_i == 3'd2);
  end
`endif

endmodule
