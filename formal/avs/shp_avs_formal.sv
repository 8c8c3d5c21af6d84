// Formal harness: the NOC rail's AVS loop and its two monitors with the NOC rail controller.
module shp_avs_formal
  import shp_pkg::*;
(
    input logic clk_i,
    input logic us_tick_i,
    input logic en_i,
    input logic ctrl_we_i,
    input logic [1:0] period_i,
    input logic [1:0] down_count_i,
    input logic [AVS_STEP_W-1:0] step_up_i,
    input logic [CPM_CODE_W-1:0] crit_i,
    input logic [CPM_CODE_W-1:0] lo_i,
    input logic [CPM_CODE_W-1:0] hi_i,
    input logic [1:0] max_down_i,
    input logic [1:0] max_up_i,
    input logic [1:0] cpm_mask_i,
    input logic [1:0] cpm_timeout_i,
    input pd_state_e [2:0] dom_state_i,  // NOC, MEMCTL, L2
    input logic mode_busy_i,
    input logic hot_shutdown_i,
    input logic opp_we_i,
    input opp_idx_t opp_req_i,
    input logic off_i,
    input logic pll_lock_i,
    input logic phy_powered_i,
    input clk_src_e [1:0] slice_src_i,  // NOC and MEMCTL_PHY slices
    input logic [1:0] slice_busy_i,
    input logic [1:0] slice_parked_i,
    input logic [1:0] slice_failover_i,
    input logic vreg_ack_i,
    input logic [1:0] cpm_ack_i,
    input logic [1:0][CPM_CODE_W-1:0] cpm_code_i
);

  localparam int unsigned NumMon = 2;
  localparam int unsigned Rail = 1;  // loop index of NOC
  localparam logic [VCODE_W-1:0] BaseCode = 8'd100;
  localparam logic [VCODE_W-1:0] CodeStep = 8'd8;

  // Monitor and domain of each harness monitor
  localparam int unsigned MonIndex[NumMon] = '{8, 9};
  localparam int unsigned DomIndex[3] = '{D_NOC, D_MEMCTL, D_L2};

  // Codes and PLL rates rise with the entry. The limits are at most 3, so every trim is within
  // -3..3, and the trim in a request code is its distance to the nearest code of the table.
  function automatic opp_entry_t [NUM_OPPS-1:0] opp_table();
    opp_entry_t [NUM_OPPS-1:0] t;
    for (int unsigned e = 0; e < NUM_OPPS; e++) begin
      t[e]             = '0;
      t[e].vcode       = BaseCode + VCODE_W'(e) * CodeStep;
      t[e].pll.refdiv  = 6'd1;
      t[e].pll.fbdiv   = 12'(16 + e);
      t[e].pll.postdiv = 3'd1;
    end
    return t;
  endfunction

  function automatic logic negative_code(logic [VCODE_W-1:0] code);
    return 3'(code - BaseCode) >= 3'd5;
  endfunction

  localparam opp_entry_t [NUM_OPPS-1:0] Table = opp_table();

  // RESET FOR ONE CYCLE
  logic rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  // DOMAINS AND CONFIGURATION
  pd_state_e     [NUM_DOMAINS-1:0] pd_state;
  dom_vec_t                        dom_normal;
  dom_vec_t                        dom_unpowered;
  dom_vec_t                        dom_normal_q;
  dom_vec_t                        dom_unpowered_q;
  avs_rail_cfg_t                   cfg;
  logic          [   NUM_CPMS-1:0] cpm_mask;
  logic          [   NUM_CPMS-1:0] normal;
  logic          [   NUM_CPMS-1:0] live;

  always_comb begin
    pd_state = {NUM_DOMAINS{PD_OFF}};
    for (int unsigned d = 0; d < 3; d++) begin
      pd_state[DomIndex[d]] = dom_state_i[d];
    end
  end

  // Decoded and registered as in shp_avs
  always_comb begin
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      dom_normal[d]    = pd_state[d] == PD_NORMAL;
      dom_unpowered[d] = pd_state[d] inside {PD_OFF, PD_FAULT};
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      dom_normal_q    <= '1;
      dom_unpowered_q <= '0;
    end else begin
      dom_normal_q    <= dom_normal;
      dom_unpowered_q <= dom_unpowered;
    end
  end

  always_comb begin
    cfg            = '0;
    cfg.en         = en_i;
    cfg.period_us  = AVS_PERIOD_W'(period_i);
    cfg.down_count = AVS_COUNT_W'(down_count_i);
    cfg.step_up    = step_up_i;
    cfg.crit       = crit_i;
    cfg.lo         = lo_i;
    cfg.hi         = hi_i;
    cfg.max_down   = TRIM_LIMIT_W'(max_down_i);
    cfg.max_up     = TRIM_LIMIT_W'(max_up_i);
  end

  always_comb begin
    cpm_mask = '1;
    normal   = '0;
    for (int unsigned m = 0; m < NumMon; m++) begin
      cpm_mask[MonIndex[m]] = cpm_mask_i[m];
      normal[MonIndex[m]]   = dom_normal[CPM_DOMAIN[MonIndex[m]]];
    end
  end

  assign live = normal & ~cpm_mask;

  // SLICES
  slice_stat_t [NUM_CLOCKS-1:0] slice_stat;
  dom_vec_t                     powered;

  always_comb begin
    slice_stat                        = '0;
    slice_stat[C_NOC].src             = slice_src_i[0];
    slice_stat[C_NOC].busy            = slice_busy_i[0];
    slice_stat[C_NOC].parked          = slice_parked_i[0];
    slice_stat[C_NOC].failover        = slice_failover_i[0];
    slice_stat[C_MEMCTL_PHY].src      = slice_src_i[1];
    slice_stat[C_MEMCTL_PHY].busy     = slice_busy_i[1];
    slice_stat[C_MEMCTL_PHY].parked   = slice_parked_i[1];
    slice_stat[C_MEMCTL_PHY].failover = slice_failover_i[1];
    powered                           = '0;
    powered[D_MEMCTL]                 = phy_powered_i;
  end

  // RAIL CONTROLLER
  logic                         vreg_ack_sync;
  logic       [    VCODE_W-1:0] vreg_code;
  logic                         vreg_req;
  rail_stat_t                   rail_stat;
  trim_t                        trim;
  trim_rsp_t                    trim_rsp;

  logic                         unused_off;
  logic                         unused_done;
  logic                         unused_err_evt;
  dvfs_err_t                    unused_err;
  clk_vec_t                     unused_park;
  logic                         unused_sel;
  logic                         unused_pll_en;
  pll_cfg_t                     unused_pll_cfg;
  logic                         unused_pll_mask;
  logic       [METER_CNT_W-1:0] unused_pll_lo;
  logic       [METER_CNT_W-1:0] unused_pll_hi;

  shp_sync_2ff u_ack_sync (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .d_i   (vreg_ack_i),
      .q_o   (vreg_ack_sync)
  );

  shp_dvfs_rail #(
      .Rail(RAIL_NOC)
  ) u_rail (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .us_tick_i        (us_tick_i),
      .opp_we_i         (opp_we_i),
      .opp_req_i        (opp_req_i),
      .cap_i            ('1),
      .table_i          (Table),
      .lock_timeout_us_i(CNT_W'(2)),
      .vreg_timeout_us_i(CNT_W'(2)),
      .slice_stat_i     (slice_stat),
      .powered_i        (powered),
      .pll_lock_i       (pll_lock_i),
      .vreg_ack_i       (vreg_ack_sync),
      .off_i            (off_i),
      .off_o            (unused_off),
      .stat_o           (rail_stat),
      .done_evt_o       (unused_done),
      .err_evt_o        (unused_err_evt),
      .err_o            (unused_err),
      .park_o           (unused_park),
      .pll_sel_o        (unused_sel),
      .pll_en_o         (unused_pll_en),
      .pll_cfg_o        (unused_pll_cfg),
      .pll_mask_o       (unused_pll_mask),
      .pll_lo_o         (unused_pll_lo),
      .pll_hi_o         (unused_pll_hi),
      .vreg_code_o      (vreg_code),
      .vreg_req_o       (vreg_req),
      .trim_i           (trim),
      .trim_rsp_o       (trim_rsp)
  );

  // FREEZE
  logic failover_q;
  logic freeze;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      failover_q <= 1'b0;
    end else begin
      failover_q <= |slice_failover_i;
    end
  end

  assign freeze = rail_stat.busy || failover_q || mode_busy_i || hot_shutdown_i;

  // MONITORS
  logic                                  start;
  logic                                  abort;
  logic [CPM_CODE_W-1:0]                 crit;
  logic [  NUM_CPMS-1:0]                 cpm_busy;
  logic [  NUM_CPMS-1:0]                 cpm_valid;
  logic [  NUM_CPMS-1:0][CPM_CODE_W-1:0] cpm_code;
  logic [  NUM_CPMS-1:0]                 cpm_crit;
  logic [  NUM_CPMS-1:0]                 cpm_timeout;
  logic [    NumMon-1:0]                 cpm_req;

  for (genvar m = 0; m < NumMon; m++) begin : g_cpm
    shp_avs_cpm u_cpm (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .us_tick_i   (us_tick_i),
        .timeout_us_i(CNT_W'(cpm_timeout_i)),
        .crit_i      (crit),
        .start_i     (start),
        .select_i    (live[MonIndex[m]]),
        .abort_i     (abort),
        .normal_i    (normal[MonIndex[m]]),
        .ack_i       (cpm_ack_i[m]),
        .code_i      (cpm_code_i[m]),
        .req_o       (cpm_req[m]),
        .busy_o      (cpm_busy[MonIndex[m]]),
        .valid_o     (cpm_valid[MonIndex[m]]),
        .code_o      (cpm_code[MonIndex[m]]),
        .crit_o      (cpm_crit[MonIndex[m]]),
        .timeout_o   (cpm_timeout[MonIndex[m]])
    );
  end

  // Monitors of the other rail never answer
  for (genvar m = 0; m < NUM_CPMS; m++) begin : g_idle
    if (m != MonIndex[0] && m != MonIndex[1]) begin : g_tie
      assign cpm_busy[m]    = 1'b0;
      assign cpm_valid[m]   = 1'b0;
      assign cpm_code[m]    = '0;
      assign cpm_crit[m]    = 1'b0;
      assign cpm_timeout[m] = 1'b0;
    end
  end

  // LOOP
  avs_rail_stat_t loop_stat;
  avs_err_t       err_evt;

  shp_avs_loop #(
      .Rail(Rail)
  ) u_loop (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .us_tick_i    (us_tick_i),
      .cfg_i        (cfg),
      .ctrl_we_i    (ctrl_we_i),
      .cpm_mask_i   (cpm_mask),
      .dom_normal_i       (dom_normal),
      .dom_was_normal_i   (dom_normal_q),
      .dom_unpowered_i    (dom_unpowered),
      .dom_was_unpowered_i(dom_unpowered_q),
      .live_i       (live),
      .freeze_i     (freeze),
      .trim_rsp_i   (trim_rsp),
      .cpm_busy_i   (cpm_busy),
      .cpm_valid_i  (cpm_valid),
      .cpm_code_i   (cpm_code),
      .cpm_crit_i   (cpm_crit),
      .cpm_timeout_i(cpm_timeout),
      .start_o      (start),
      .abort_o      (abort),
      .crit_o       (crit),
      .trim_o       (trim),
      .stat_o       (loop_stat),
      .err_evt_o    (err_evt)
  );

  // CONTROLLER STATE
  // The controller's state is read by name and compared with the encodings of its enum, in the
  // enum's order. A trim step owns the regulator in the two trim states, and a transition or OFF
  // step in the two regulator states.
  localparam logic [4:0] StateIdle = 5'd0;
  localparam logic [4:0] StateVregCode = 5'd2;
  localparam logic [4:0] StateVregReq = 5'd3;
  localparam logic [4:0] StateTrimCode = 5'd17;
  localparam logic [4:0] StateTrimReq = 5'd18;

  logic rail_idle;
  logic rail_booted;
  logic trim_owner;
  logic step_owner;
  logic leave_idle;
  logic trim_leave;
  logic decide;

  assign rail_idle   = u_rail.state_q == StateIdle;
  assign rail_booted = u_rail.booted_q;
  assign trim_owner  = u_rail.trim_step;
  assign step_owner  = u_rail.state_q inside {StateVregCode, StateVregReq};
  assign leave_idle  = rail_idle && u_rail.state_d != StateIdle;
  assign trim_leave  = leave_idle && u_rail.state_d inside {StateTrimCode, StateTrimReq};
  assign decide      = u_loop.decide;

  // ENVIRONMENT
  // Each answer follows the four-phase protocol at the port: an ack rises only after a request
  // was seen since the last rise, and falls only after the request was seen low. An answer may
  // come after a dropped request, and none ever has to come. A monitor code is held while its
  // ack is high. System OFF comes only after the boot transition has requested a table code,
  // because the system mode controller enters OFF only from ACTIVE. Before that request the
  // controller holds its reset code, which an OFF exit would return to. For the same reason no
  // slice runs on the rail's PLL before that request, as every slice boots on the ring
  // oscillator.
  logic                              started_q = 1'b0;
  logic                              vreg_req_q = 1'b0;
  logic                              vreg_ack_q = 1'b0;
  logic                              vreg_seen_q = 1'b0;
  logic [NumMon-1:0]                 cpm_req_q = '0;
  logic [NumMon-1:0]                 cpm_ack_q = '0;
  logic [NumMon-1:0]                 cpm_seen_q = '0;
  logic [NumMon-1:0][CPM_CODE_W-1:0] cpm_code_q = '0;

  always_ff @(posedge clk_i) begin
    started_q   <= started_q || vreg_req;
    vreg_req_q  <= vreg_req;
    vreg_ack_q  <= vreg_ack_i;
    vreg_seen_q <= (vreg_ack_i && !vreg_ack_q) ? 1'b0 : (vreg_seen_q || vreg_req);
    cpm_req_q   <= cpm_req;
    cpm_ack_q   <= cpm_ack_i;
    cpm_code_q  <= cpm_code_i;
    for (int unsigned m = 0; m < NumMon; m++) begin
      cpm_seen_q[m] <= (cpm_ack_i[m] && !cpm_ack_q[m]) ? 1'b0 : (cpm_seen_q[m] || cpm_req[m]);
    end
  end

`ifdef FORMAL
  always_comb begin
    assume (!off_i || started_q);
    assume (started_q || slice_src_i == {2{SRC_RO}});
    assume (!vreg_ack_i || vreg_ack_q || vreg_seen_q);
    assume (vreg_ack_i || !vreg_ack_q || !vreg_req_q);
    for (int unsigned m = 0; m < NumMon; m++) begin
      assume (!cpm_ack_i[m] || cpm_ack_q[m] || cpm_seen_q[m]);
      assume (cpm_ack_i[m] || !cpm_ack_q[m] || !cpm_req_q[m]);
      assume (!(cpm_ack_i[m] && cpm_ack_q[m]) || cpm_code_i[m] == cpm_code_q[m]);
    end
  end
`endif

  // ONE REGULATOR OWNER
  logic [VCODE_W-1:0] vreg_code_q = '0;
  logic               ack_sync_q = 1'b0;
  logic               trim_owner_q = 1'b0;
  logic               owner_ok;
  logic               code_ok;
  logic               rise_ok;

  always_ff @(posedge clk_i) begin
    vreg_code_q  <= vreg_code;
    ack_sync_q   <= vreg_ack_sync;
    trim_owner_q <= trim_owner;
  end

  assign owner_ok = !(trim_owner && step_owner) && (!vreg_req || trim_owner || step_owner)
                 && (!(vreg_req && vreg_req_q) || trim_owner == trim_owner_q);
  assign code_ok = vreg_code == vreg_code_q || (!vreg_req && !vreg_req_q && !ack_sync_q);
  assign rise_ok = !vreg_req || vreg_req_q || !ack_sync_q;

  // NO NEGATIVE TRIM AFTER A CHANGE
  // A transition start or a power-up start of a rail domain (it leaves OFF or FAULT) opens a
  // guard. The guard of a transition closes when a sample started after the transition has ended.
  // The guard of a domain closes when the domain is OFF or FAULT again, or when it is NORMAL and,
  // if it has a watched monitor, a sample started while it was NORMAL has ended. A step that the
  // controller starts while a guard is open must carry no negative trim. The controller reads the
  // wanted trim when it leaves idle, so a guard opened in that same cycle does not count. Steps
  // that start before the boot transition has ended are left out, because their codes come from
  // reset, not from the table.
  logic [2:0] is_down;  // OFF or FAULT
  logic [2:0] is_normal;
  logic [2:0] watched;
  logic [2:0] was_down_q = '0;  // as in shp_avs, no domain counts as OFF out of reset
  logic [2:0] dom_guard_q = '0;
  logic [2:0] dom_sample_q = '0;
  logic       rail_guard_q = 1'b0;
  logic       rail_sample_q = 1'b0;
  logic       guard_q;
  logic       step_guard_q = 1'b0;
  logic       guard_ok;

  always_comb begin
    for (int unsigned d = 0; d < 3; d++) begin
      is_down[d]   = dom_state_i[d] inside {PD_OFF, PD_FAULT};
      is_normal[d] = dom_state_i[d] == PD_NORMAL;
      watched[d]   = (d < NumMon) ? !cpm_mask_i[d] : 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    was_down_q <= rst_n ? is_down : '0;
    for (int unsigned d = 0; d < 3; d++) begin
      if (!rst_n || is_down[d]) begin
        dom_guard_q[d]  <= 1'b0;
        dom_sample_q[d] <= 1'b0;
      end else if (was_down_q[d]) begin
        dom_guard_q[d]  <= 1'b1;
        dom_sample_q[d] <= start && is_normal[d];
      end else begin
        if (start) dom_sample_q[d] <= is_normal[d];
        if ((decide && dom_sample_q[d]) || (is_normal[d] && !watched[d])) dom_guard_q[d] <= 1'b0;
      end
    end

    if (!rst_n) begin
      rail_guard_q  <= 1'b0;
      rail_sample_q <= 1'b0;
    end else if (rail_stat.busy) begin
      rail_guard_q  <= 1'b1;
      rail_sample_q <= 1'b0;
    end else begin
      if (start) rail_sample_q <= rail_guard_q;
      if (decide && rail_sample_q) rail_guard_q <= 1'b0;
    end

    if (leave_idle) step_guard_q <= (guard_q || !trim_leave) && rail_booted;
  end

  assign guard_q  = rail_guard_q || ((dom_guard_q & ~is_down) != '0);
  assign guard_ok = !(vreg_req && !vreg_req_q && step_guard_q) || !negative_code(vreg_code);

  // ONE STEP OUTSTANDING
  logic step_ok;

  assign step_ok = !start || (trim == trim_rsp.applied && rail_idle);

  // PROPERTIES
`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
`ifdef ONE_OWNER
      assert (owner_ok);
      assert (code_ok);
      assert (rise_ok);
`endif
`ifdef NO_NEGATIVE
      assert (guard_ok);
`endif
`ifdef ONE_STEP
      assert (step_ok);
`endif
`ifdef REACH
      cover (trim_owner && vreg_req && negative_code(vreg_code));
      cover (step_owner && vreg_req && u_rail.raise_q);
      cover (start && rail_sample_q);
      cover (trim_leave && dom_guard_q[0] && trim > 0);
      cover (decide && dom_sample_q[2]);
      cover (u_loop.decide_down && rail_sample_q);
`endif
    end
  end
`endif

endmodule
