// Power, clock and reset management subsystem of the eight-cluster inference SoC.
`include "shp_assert.svh"

module shp_prcm_top
  import shp_pkg::*;
(
  // CLOCKS
  input  logic                                 ref_clk_i,
  input  logic                                 sys_clk_i,
  input  logic                                 ro_clk_i,
  input  logic [NUM_PLLS-1:0]                  pll_clk_i,

  // RESET SOURCES
  input  logic                                 por_ni,
  input  logic                                 brownout_i,
  input  logic                                 wdog_rst_req_i,
  input  logic                                 dbg_rst_req_i,

  // WAKE SOURCES
  input  logic                                 wake_pin_i,
  input  logic                                 host_wake_i,

  // APB4 SLAVE (PCLK is sys_clk)
  input  logic                                 psel_i,
  input  logic                                 penable_i,
  input  logic                                 pwrite_i,
  input  logic [APB_ADDR_W-1:0]                paddr_i,
  input  logic [APB_DATA_W-1:0]                pwdata_i,
  input  logic [3:0]                           pstrb_i,
  input  logic [2:0]                           pprot_i,
  output logic                                 pready_o,
  output logic [APB_DATA_W-1:0]                prdata_o,
  output logic                                 pslverr_o,

  // POWER SWITCHES, ISOLATION AND RETENTION
  output dom_vec_t                             sw_trickle_en_o,
  input  dom_vec_t                             sw_trickle_ack_i,
  output dom_vec_t                             sw_main_en_o,
  input  dom_vec_t                             sw_main_ack_i,
  output dom_vec_t                             iso_en_o,
  output dom_vec_t                             ret_save_o,
  output dom_vec_t                             ret_restore_o,
  output sram_pm_e [NUM_DOMAINS-1:0]           sram_pm_o,

  // Q-CHANNELS
  output dom_vec_t                             qreqn_o,
  input  dom_vec_t                             qacceptn_i,
  input  dom_vec_t                             qdeny_i,
  input  dom_vec_t                             qactive_i,

  // P-CHANNELS
  output logic [NUM_CLUSTERS-1:0]              preq_o,
  output logic [NUM_CLUSTERS-1:0][PSTATE_W-1:0] pstate_o,
  input  logic [NUM_CLUSTERS-1:0]              paccept_i,
  input  logic [NUM_CLUSTERS-1:0]              pdeny_i,
  input  logic [NUM_CLUSTERS-1:0][PACTIVE_W-1:0] pactive_i,

  // GENERATED CLOCKS AND RESETS
  output clk_vec_t                             gen_clk_o,
  output rst_vec_t                             rst_no,

  // PLL CONFIGURE AND LOCK
  output logic [NUM_PLLS-1:0]                  pll_en_o,
  output pll_cfg_t [NUM_PLLS-1:0]              pll_cfg_o,
  input  logic [NUM_PLLS-1:0]                  pll_lock_i,

  // REGULATORS
  output logic [NUM_RAILS-1:0][VCODE_W-1:0]    vreg_code_o,
  output logic [NUM_RAILS-1:0]                 vreg_req_o,
  input  logic [NUM_RAILS-1:0]                 vreg_ack_i,

  // CRITICAL-PATH MONITORS
  output logic [NUM_CPMS-1:0]                  cpm_req_o,
  input  logic [NUM_CPMS-1:0]                  cpm_ack_i,
  input  logic [NUM_CPMS-1:0][CPM_CODE_W-1:0]  cpm_code_i,

  // DROOP DETECTORS
  input  cl_vec_t                              droop_i,
  output cl_vec_t                              droop_en_o,
  output logic [NUM_CLUSTERS-1:0][VCODE_W-1:0] droop_thresh_o,

  // CLUSTER ACTIVITY COUNTERS
  output cl_vec_t                              act_req_o,
  input  cl_vec_t                              act_ack_i,
  input  logic [NUM_CLUSTERS-1:0][ACT_CNT_W-1:0] act_cnt_i,

  // TEMPERATURE SENSORS (sys_clk)
  input  logic [NUM_SENSORS-1:0][TEMP_W-1:0]   tsens_code_i,
  input  logic [NUM_SENSORS-1:0]               tsens_valid_i,

  // OTP READ PORT (ref_clk)
  output logic                                 otp_req_o,
  output logic [OTP_ADDR_W-1:0]                otp_addr_o,
  input  logic                                 otp_ack_i,
  input  logic [31:0]                          otp_rdata_i,
  input  logic                                 otp_err_i,

  // RING OSCILLATOR
  output logic                                 ro_en_o,
  output logic [RO_TRIM_W-1:0]                 ro_trim_o,

  // INTERRUPT
  output logic                                 irq_o
);

  // INTERNAL RESETS
  logic aon_por_n;
  logic aon_rst_n;
  logic core_rst_n;

  // TICKS
  logic unused_us_tick_ref;  // the always-on unit uses its ref_clk tick itself
  logic us_tick_sys;

  // REGISTER BLOCK CROSSINGS
  pd_cfg_t      pd_cfg;
  pd_stat_t     pd_stat;
  pd_rsp_t      fw_pd_rsp;
  logic         pd_err_evt;
  pd_err_evt_t  pd_err;
  clk_cfg_t     clk_cfg;
  slice_stat_t [NUM_CLOCKS-1:0] slice_stat;
  mon_cfg_t     mon_cfg;
  mon_stat_t    mon_stat;
  dvfs_cfg_t    dvfs_cfg;
  dvfs_stat_t   dvfs_stat;
  therm_cfg_t   therm_cfg;
  therm_stat_t  therm_stat;
  logic         aon_bus_valid;
  aon_bus_req_t aon_bus_req;
  logic         aon_bus_done;
  aon_bus_rsp_t aon_bus_rsp;
  logic         aon_irq_evt;
  avs_cfg_t     avs_cfg;
  avs_stat_t    avs_stat;

  // PD_ERR sources from the scheduler and the release chain
  req_src_e [NUM_DOMAINS-1:0] pd_dom_src;
  logic                       chain_err_evt;
  logic [DOM_IDX_W-1:0]       chain_err_dom;


  // POWER PATH
  pd_req_t      aon_pd_req;
  req_src_e     aon_pd_src;
  pd_rsp_t      aon_pd_rsp;
  logic         hot_shutdown;
  logic         hot_shutdown_done;
  dom_vec_t     pd_target;
  dom_vec_t     pd_token;
  dom_vec_t     pd_token_hold;
  dom_vec_t     pd_children_off;
  dom_vec_t     pd_parents_normal;
  dom_vec_t     pd_hold_off;
  dom_vec_t     pd_force;
  pd_state_e [NUM_DOMAINS-1:0] pd_state;
  dom_vec_t     pd_done_evt;
  dom_vec_t     pd_deny_evt;
  dom_vec_t     pd_timeout_evt;
  dom_vec_t     pd_q_stop_req;
  dom_vec_t     pd_clk_stop_req;
  dom_vec_t     pd_clk_stop_arm;
  dom_vec_t     pd_soft_rst_hold;
  dom_vec_t     pd_powering_up;
  dom_vec_t     lpi_q_stopped;
  dom_vec_t     lpi_q_denied;
  dom_vec_t     lpi_q_running;
  dom_vec_t     lpi_wake;
  dom_vec_t     lpi_timeout_evt;
  dom_vec_t     lpi_forced_evt;
  dom_vec_t     clk_stopped;
  dom_vec_t     clk_running;
  dom_vec_t     rst_released;
  dom_vec_t     rst_asserted;
  dom_vec_t     warm_quiesce_req;
  logic         warm_quiesce_done;
  dom_vec_t     idle_req;
  dom_vec_t     idle_ack;

  // RESET CONTROL
  logic         boot_release;
  logic         ro_div_reloaded;
  logic         clk_boot_done;
  logic         cold_rst;
  logic         warm_rst;
  logic         mgmt_released;
  rst_req_e     sw_rst_req;
  logic         sw_rst_req_valid;
  logic         rst_wdog_cold;
  logic         rst_dbg_cold;
  logic [7:0]   rst_stage_cycles;
  rst_cause_e   rst_cause;
  logic         therm_rst;
  pstate_e [NUM_CLUSTERS-1:0] pd_p_req_state;
  logic    [NUM_CLUSTERS-1:0] lpi_p_done;
  logic    [NUM_CLUSTERS-1:0] lpi_p_denied;

  // CLOCK PATH
  clk_vec_t             slice_clk;  // undivided, for the reset synchronizers
  clk_vec_t             rst_safe;
  logic [RO_DIV_W-1:0]  ro_div;
  logic                 ro_div_clk;
  logic [NUM_SRCS-1:0]  src_fail;
  clk_vec_t             gen_fail;
  clk_vec_t             gen_mon_mask;
  clk_vec_t             dvfs_park;
  logic                 compute_pll_sel;
  logic                 throttle;
  logic [NUM_SRCS-1:0]  src_mon_mask;
  logic [NUM_PLLS-1:0][METER_CNT_W-1:0] pll_mon_lo;
  logic [NUM_PLLS-1:0][METER_CNT_W-1:0] pll_mon_hi;
  logic [NUM_RAILS-1:0][OPP_W-1:0]      therm_cap;
  logic                 aon_pll_park;
  logic                 aon_pll_parked;
  logic                 aon_mode_busy;
  logic                 pd_mode_busy;

  // ADAPTIVE VOLTAGE SCALING
  trim_t     [NUM_AVS_RAILS-1:0] avs_trim;
  trim_rsp_t [NUM_AVS_RAILS-1:0] avs_trim_rsp;
  trim_t     [NUM_AVS_RAILS-1:0] avs_trim_applied;
  logic      [NUM_AVS_RAILS-1:0] avs_rail_busy;
  dom_vec_t                      pd_trim_hold;
  dom_vec_t                      pd_trim_fault;

  // DROOP
  droop_cfg_t                    droop_cfg;
  droop_stat_t                   droop_stat;
  droop_slice_cfg_t              droop_slice_cfg;
  cl_vec_t                       droop_stretch;
  clk_vec_t                      droop_mon_mask;
  logic [VCODE_W-1:0]            compute_code;

  // POWER CAPPING
  pcap_cfg_t                     pcap_cfg;
  pcap_stat_t                    pcap_stat;
  cap_level_vec_t                cap_level;
  cl_vec_t                       cl_rst_released;

  // SYSTEM MODE
  dom_vec_t             aon_idle_clk_stop;
  dom_vec_t             aon_sleep_ret;
  logic                 therm_cool;
  logic                 therm_boot_req;

  // ALWAYS-ON CONTROL
  shp_aon_ctl u_aon_ctl (
    .ref_clk_i         (ref_clk_i),
    .aon_por_ni        (aon_por_n),
    .aon_rst_ni        (aon_rst_n),
    .sys_clk_i         (sys_clk_i),
    .core_rst_ni       (core_rst_n),
    .wake_pin_i        (wake_pin_i),
    .host_wake_i       (host_wake_i),
    .otp_req_o         (otp_req_o),
    .otp_addr_o        (otp_addr_o),
    .otp_ack_i         (otp_ack_i),
    .otp_rdata_i       (otp_rdata_i),
    .otp_err_i         (otp_err_i),
    .ro_en_o           (ro_en_o),
    .ro_trim_o         (ro_trim_o),
    .ro_div_o          (ro_div),
    .ro_div_reloaded_i (ro_div_reloaded),
    .us_tick_ref_o     (unused_us_tick_ref),
    .us_tick_sys_o     (us_tick_sys),
    .bus_valid_i       (aon_bus_valid),
    .bus_req_i         (aon_bus_req),
    .bus_done_o        (aon_bus_done),
    .bus_rsp_o         (aon_bus_rsp),
    .irq_evt_o         (aon_irq_evt),
    .boot_release_o    (boot_release),
    .cold_rst_i        (cold_rst),
    .warm_rst_i        (warm_rst),
    .mgmt_released_i   (mgmt_released),
    .rst_cause_i       (rst_cause),
    .sw_rst_req_o      (sw_rst_req),
    .sw_rst_req_valid_o(sw_rst_req_valid),
    .rst_wdog_cold_o   (rst_wdog_cold),
    .rst_dbg_cold_o    (rst_dbg_cold),
    .rst_stage_cycles_o(rst_stage_cycles),
    .pd_req_o          (aon_pd_req),
    .pd_src_o          (aon_pd_src),
    .pd_rsp_i          (aon_pd_rsp),
    .pd_target_i       (pd_target),
    .pd_state_i        (pd_state),
    .pd_deny_evt_i     (pd_deny_evt),
    .lpi_denied_i      (lpi_q_denied),
    .lpi_wake_i        (lpi_wake),
    .idle_req_o        (idle_req),
    .idle_ack_i        (idle_ack),
    .idle_clk_stop_o   (aon_idle_clk_stop),
    .clk_stopped_i     (clk_stopped),
    .clk_running_i     (clk_running),
    .sleep_ret_o       (aon_sleep_ret),
    .pll_park_o        (aon_pll_park),
    .pll_parked_i      (aon_pll_parked),
    .mode_busy_o       (aon_mode_busy),
    .hot_shutdown_i    (hot_shutdown),
    .hot_shutdown_done_i(hot_shutdown_done),
    .therm_cool_i      (therm_cool),
    .therm_boot_req_o  (therm_boot_req)
  );

  // RESETS
  shp_rst u_rst (
    .ref_clk_i          (ref_clk_i),
    .sys_clk_i          (sys_clk_i),
    .slice_clk_i        (slice_clk),
    .rst_safe_i         (rst_safe),
    .por_ni             (por_ni),
    .brownout_i         (brownout_i),
    .wdog_req_i         (wdog_rst_req_i),
    .dbg_req_i          (dbg_rst_req_i),
    .therm_rst_i        (therm_rst),
    .therm_boot_req_i   (therm_boot_req),
    .sw_rst_req_i       (sw_rst_req),
    .sw_rst_req_valid_i (sw_rst_req_valid),
    .wdog_cold_i        (rst_wdog_cold),
    .dbg_cold_i         (rst_dbg_cold),
    .stage_cycles_i     (rst_stage_cycles),
    .boot_release_i     (boot_release),
    .ro_div_reloaded_i  (ro_div_reloaded),
    .clk_boot_done_i    (clk_boot_done),
    .target_i           (pd_target),
    .soft_rst_hold_i    (pd_soft_rst_hold),
    .powering_up_i      (pd_powering_up),
    .ramping_i          (pd_token_hold),
    .pd_state_i         (pd_state),
    .clk_running_i      (clk_running),
    .warm_quiesce_req_o (warm_quiesce_req),
    .warm_quiesce_done_i(warm_quiesce_done),
    .aon_por_no         (aon_por_n),
    .aon_rst_no         (aon_rst_n),
    .core_rst_no        (core_rst_n),
    .rst_no             (rst_no),
    .rst_released_o     (rst_released),
    .rst_asserted_o     (rst_asserted),
    .rst_cause_o        (rst_cause),
    .cold_rst_o         (cold_rst),
    .warm_rst_o         (warm_rst),
    .mgmt_released_o    (mgmt_released),
    .chain_err_evt_o    (chain_err_evt),
    .chain_err_dom_o    (chain_err_dom)
  );

  // POWER SCHEDULER
  shp_pd_sched u_pd_sched (
    .clk_i              (sys_clk_i),
    .rst_ni             (core_rst_n),
    .fw_req_i           (pd_cfg.req),
    .fw_rsp_o           (fw_pd_rsp),
    .aon_req_i          (aon_pd_req),
    .aon_src_i          (aon_pd_src),
    .aon_rsp_o          (aon_pd_rsp),
    .hot_shutdown_i     (hot_shutdown),
    .hot_shutdown_done_o(hot_shutdown_done),
    .mode_busy_i        (pd_mode_busy),
    .rush_limit_i       (pd_cfg.rush_limit),
    .state_i            (pd_state),
    .token_hold_i       (pd_token_hold),
    .target_o           (pd_target),
    .token_o            (pd_token),
    .children_off_o     (pd_children_off),
    .parents_normal_o   (pd_parents_normal),
    .hold_off_o         (pd_hold_off),
    .force_o            (pd_force),
    .err_evt_o          (pd_err_evt),
    .err_o              (pd_err),
    .dom_src_o          (pd_dom_src)
  );

  always_comb begin
    pd_stat.rsp             = fw_pd_rsp;
    pd_stat.target          = pd_target;
    pd_stat.done_evt        = pd_done_evt;
    pd_stat.err_evt         = pd_err_evt;
    pd_stat.err             = pd_err;
    pd_stat.lpi_timeout_evt = lpi_timeout_evt;
    pd_stat.lpi_forced_evt  = lpi_forced_evt;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      pd_stat.state[d] = pd_state[d];
    end
  end

  // DOMAIN POWER CONTROLLERS
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_pd
    pstate_e p_req_state;
    logic    p_done;
    logic    p_denied;

    shp_pd_ctl #(
      .HasRetention (1'b1),
      .HasPChannel  (d < NUM_CLUSTERS)
    ) u_pd_ctl (
      .clk_i             (sys_clk_i),
      .rst_ni            (core_rst_n),
      .us_tick_i         (us_tick_sys),
      .target_on_i       (pd_target[d]),
      .token_i           (pd_token[d]),
      .children_off_i    (pd_children_off[d]),
      .parents_normal_i  (pd_parents_normal[d]),
      .hold_off_i        (pd_hold_off[d]),
      .force_i           (pd_force[d]),
      .pwrgood_cnt_i     (pd_cfg.pwrgood_cnt),
      .sw_timeout_us_i   (pd_cfg.sw_timeout_us),
      .deny_backoff_i    (pd_cfg.deny_backoff),
      .ret_en_i          (pd_cfg.ret_en[d] | aon_sleep_ret[d]),
      .sram_off_i        (pd_cfg.sram_off[d] & !aon_sleep_ret[d]),
      .sw_trickle_ack_i  (sw_trickle_ack_i[d]),
      .sw_main_ack_i     (sw_main_ack_i[d]),
      .q_stopped_i       (lpi_q_stopped[d]),
      .q_denied_i        (lpi_q_denied[d]),
      .q_running_i       (lpi_q_running[d]),
      .clk_stopped_i     (clk_stopped[d]),
      .clk_running_i     (clk_running[d]),
      .rst_released_i    (rst_released[d]),
      .trim_hold_i       (pd_trim_hold[d]),
      .trim_fault_i      (pd_trim_fault[d]),
      .p_done_i          (p_done),
      .p_denied_i        (p_denied),
      .state_o           (pd_state[d]),
      .token_hold_o      (pd_token_hold[d]),
      .powering_up_o     (pd_powering_up[d]),
      .sw_trickle_en_o   (sw_trickle_en_o[d]),
      .sw_main_en_o      (sw_main_en_o[d]),
      .iso_en_o          (iso_en_o[d]),
      .ret_save_o        (ret_save_o[d]),
      .ret_restore_o     (ret_restore_o[d]),
      .sram_pm_o         (sram_pm_o[d]),
      .q_stop_req_o      (pd_q_stop_req[d]),
      .clk_stop_req_o    (pd_clk_stop_req[d]),
      .clk_stop_arm_o    (pd_clk_stop_arm[d]),
      .soft_rst_hold_o   (pd_soft_rst_hold[d]),
      .p_req_state_o     (p_req_state),
      .done_evt_o        (pd_done_evt[d]),
      .deny_evt_o        (pd_deny_evt[d]),
      .timeout_evt_o     (pd_timeout_evt[d])
    );

    if (d < NUM_CLUSTERS) begin : g_pch
      assign pd_p_req_state[d] = p_req_state;
      assign p_done            = lpi_p_done[d];
      assign p_denied          = lpi_p_denied[d];
    end else begin : g_no_pch
      pstate_e unused_p_req_state;

      assign unused_p_req_state = p_req_state;
      assign p_done             = 1'b1;
      assign p_denied           = 1'b0;
    end
  end

  // LOW-POWER INTERFACES

  shp_lpi u_lpi (
    .clk_i               (sys_clk_i),
    .rst_ni              (core_rst_n),
    .us_tick_i           (us_tick_sys),
    .lpi_timeout_us_i    (pd_cfg.lpi_timeout_us),
    .q_stop_req_i        (pd_q_stop_req),
    .idle_req_i          (idle_req),
    .warm_quiesce_req_i  (warm_quiesce_req),
    .force_i             (pd_force),
    .rst_asserted_i      (rst_asserted),
    .p_req_state_i       (pd_p_req_state),
    .p_done_o            (lpi_p_done),
    .p_denied_o          (lpi_p_denied),
    .q_stopped_o         (lpi_q_stopped),
    .q_denied_o          (lpi_q_denied),
    .q_running_o         (lpi_q_running),
    .idle_ack_o          (idle_ack),
    .warm_quiesce_done_o (warm_quiesce_done),
    .wake_o              (lpi_wake),
    .timeout_evt_o       (lpi_timeout_evt),
    .forced_evt_o        (lpi_forced_evt),
    .qreqn_o             (qreqn_o),
    .qacceptn_i          (qacceptn_i),
    .qdeny_i             (qdeny_i),
    .qactive_i           (qactive_i),
    .preq_o              (preq_o),
    .pstate_o            (pstate_o),
    .paccept_i           (paccept_i),
    .pdeny_i             (pdeny_i),
    .pactive_i           (pactive_i)
  );

  // CLOCK GENERATION
  shp_clkgen u_clkgen (
    .ro_clk_i          (ro_clk_i),
    .ref_clk_i         (ref_clk_i),
    .pll_clk_i         (pll_clk_i),
    .aon_rst_ni        (aon_rst_n),
    .sys_clk_i         (sys_clk_i),
    .core_rst_ni       (core_rst_n),
    .ro_div_i          (ro_div),
    .ro_div_reloaded_o (ro_div_reloaded),
    .ro_div_clk_o      (ro_div_clk),
    .cold_rst_i        (cold_rst),
    .clk_boot_done_o   (clk_boot_done),
    .cfg_i             (clk_cfg),
    .slice_stat_o      (slice_stat),
    .src_fail_i        (src_fail),
    .gen_fail_i        (gen_fail),
    .park_i            (dvfs_park),
    .compute_pll_sel_i (compute_pll_sel),
    .throttle_i        (throttle),
    .droop_i           (droop_i),
    .droop_cfg_i       (droop_slice_cfg),
    .cap_level_i       (cap_level),
    .stretch_o         (droop_stretch),
    .clk_stop_req_i    (pd_clk_stop_req | aon_idle_clk_stop),
    .clk_stop_arm_i    (pd_clk_stop_arm),
    .dev_qacceptn_i    (qacceptn_i),
    .clk_stopped_o     (clk_stopped),
    .clk_running_o     (clk_running),
    .mon_mask_o        (gen_mon_mask),
    .slice_clk_o       (slice_clk),
    .rst_safe_o        (rst_safe),
    .gen_clk_o         (gen_clk_o)
  );

  // CLOCK MONITORS
  shp_clkmon u_clkmon (
    .ref_clk_i     (ref_clk_i),
    .aon_rst_ni    (aon_rst_n),
    .sys_clk_i     (sys_clk_i),
    .core_rst_ni   (core_rst_n),
    .ro_div_clk_i  (ro_div_clk),
    .pll_clk_i     (pll_clk_i),
    .gen_clk_i     (gen_clk_o),
    .cfg_i         (mon_cfg),
    .stat_o        (mon_stat),
    .slice_stat_i  (slice_stat),
    .gen_mask_i    (gen_mon_mask),
    .droop_mask_i  (droop_mon_mask),
    .cap_level_i   (cap_level),
    .src_mask_i    (src_mon_mask),
    .pll_lo_i      (pll_mon_lo),
    .pll_hi_i      (pll_mon_hi),
    .src_fail_o    (src_fail),
    .gen_fail_o    (gen_fail)
  );

  // DVFS
  shp_dvfs u_dvfs (
    .clk_i             (sys_clk_i),
    .rst_ni            (core_rst_n),
    .us_tick_i         (us_tick_sys),
    .cfg_i             (dvfs_cfg),
    .stat_o            (dvfs_stat),
    .therm_cap_i       (therm_cap),
    .slice_stat_i      (slice_stat),
    .pd_state_i        (pd_state),
    .park_o            (dvfs_park),
    .compute_pll_sel_o (compute_pll_sel),
    .src_mask_o        (src_mon_mask),
    .pll_lo_o          (pll_mon_lo),
    .pll_hi_o          (pll_mon_hi),
    .aon_park_i        (aon_pll_park),
    .aon_parked_o      (aon_pll_parked),
    .pll_en_o          (pll_en_o),
    .pll_cfg_o         (pll_cfg_o),
    .pll_lock_i        (pll_lock_i),
    .vreg_code_o       (vreg_code_o),
    .vreg_req_o        (vreg_req_o),
    .vreg_ack_i        (vreg_ack_i),
    .trim_i            (avs_trim),
    .trim_rsp_o        (avs_trim_rsp),
    .compute_code_o    (compute_code)
  );

  // ADAPTIVE VOLTAGE SCALING
  for (genvar r = 0; r < NUM_AVS_RAILS; r++) begin : g_avs_rail
    assign avs_trim_applied[r] = avs_trim_rsp[r].applied;
    assign avs_rail_busy[r]    = dvfs_stat.rail[r].busy;
  end

  shp_avs u_avs (
    .clk_i          (sys_clk_i),
    .rst_ni         (core_rst_n),
    .us_tick_i      (us_tick_sys),
    .cfg_i          (avs_cfg),
    .stat_o         (avs_stat),
    .pd_state_i     (pd_state),
    .slice_stat_i   (slice_stat),
    .rail_busy_i    (avs_rail_busy),
    .mode_busy_i    (aon_mode_busy),
    .hot_shutdown_i (hot_shutdown),
    .trim_o         (avs_trim),
    .trim_rsp_i     (avs_trim_rsp),
    .trim_hold_o    (pd_trim_hold),
    .trim_fault_o   (pd_trim_fault),
    .cpm_req_o      (cpm_req_o),
    .cpm_ack_i      (cpm_ack_i),
    .cpm_code_i     (cpm_code_i)
  );

  // DROOP
  shp_droop u_droop (
    .clk_i         (sys_clk_i),
    .rst_ni        (core_rst_n),
    .us_tick_i     (us_tick_sys),
    .cfg_i         (droop_cfg),
    .stat_o        (droop_stat),
    .pd_state_i    (pd_state),
    .rail_code_i   (compute_code),
    .droop_i       (droop_i),
    .droop_en_o    (droop_en_o),
    .droop_thresh_o(droop_thresh_o),
    .slice_cfg_o   (droop_slice_cfg),
    .stretch_i     (droop_stretch),
    .mon_mask_o    (droop_mon_mask)
  );

  // POWER CAPPING
  // A cluster's window is judged only while every reset of its domain is released
  for (genvar n = 0; n < NUM_CLUSTERS; n++) begin : g_cl_rst
    assign cl_rst_released[n] = rst_released[D_CL0+n];
  end

  shp_pcap u_pcap (
    .clk_i         (sys_clk_i),
    .rst_ni        (core_rst_n),
    .us_tick_i     (us_tick_sys),
    .cfg_i         (pcap_cfg),
    .stat_o        (pcap_stat),
    .pd_state_i    (pd_state),
    .clk_running_i (clk_running),
    .rst_released_i(cl_rst_released),
    .compute_opp_i (dvfs_stat.rail[RAIL_COMPUTE].cur),
    .compute_busy_i(dvfs_stat.rail[RAIL_COMPUTE].busy),
    .throttle_i    (throttle),
    .stretch_i     (droop_stretch),
    .act_req_o     (act_req_o),
    .act_ack_i     (act_ack_i),
    .act_cnt_i     (act_cnt_i),
    .cap_level_o   (cap_level)
  );

  // THERMAL
  shp_therm u_therm (
    .clk_i          (sys_clk_i),
    .rst_ni         (core_rst_n),
    .us_tick_i      (us_tick_sys),
    .cfg_i          (therm_cfg),
    .stat_o         (therm_stat),
    .tsens_code_i   (tsens_code_i),
    .tsens_valid_i  (tsens_valid_i),
    .cap_o          (therm_cap),
    .throttle_o     (throttle),
    .cool_o         (therm_cool),
    .hot_shutdown_o (hot_shutdown),
    .therm_rst_o    (therm_rst)
  );

  // REGISTERS
  shp_regs u_regs (
    .clk_i        (sys_clk_i),
    .rst_ni       (core_rst_n),
    .psel_i       (psel_i),
    .penable_i    (penable_i),
    .pwrite_i     (pwrite_i),
    .paddr_i      (paddr_i),
    .pwdata_i     (pwdata_i),
    .pstrb_i      (pstrb_i),
    .pprot_i      (pprot_i),
    .pready_o     (pready_o),
    .prdata_o     (prdata_o),
    .pslverr_o    (pslverr_o),
    .pd_cfg_o     (pd_cfg),
    .pd_stat_i    (pd_stat),
    .pd_deny_evt_i(pd_deny_evt),
    .pd_timeout_evt_i(pd_timeout_evt),
    .pd_dom_src_i (pd_dom_src),
    .chain_err_evt_i(chain_err_evt),
    .chain_err_dom_i(chain_err_dom),
    .clk_cfg_o    (clk_cfg),
    .slice_stat_i (slice_stat),
    .mon_cfg_o    (mon_cfg),
    .mon_stat_i   (mon_stat),
    .dvfs_cfg_o   (dvfs_cfg),
    .dvfs_stat_i  (dvfs_stat),
    .therm_cfg_o  (therm_cfg),
    .therm_stat_i (therm_stat),
    .aon_valid_o  (aon_bus_valid),
    .aon_req_o    (aon_bus_req),
    .aon_done_i   (aon_bus_done),
    .aon_rsp_i    (aon_bus_rsp),
    .aon_irq_evt_i(aon_irq_evt),
    .mode_busy_i  (aon_mode_busy),
    .mode_busy_o  (pd_mode_busy),
    .avs_cfg_o    (avs_cfg),
    .avs_stat_i   (avs_stat),
    .avs_trim_i   (avs_trim_applied),
    .droop_cfg_o  (droop_cfg),
    .droop_stat_i (droop_stat),
    .pcap_cfg_o   (pcap_cfg),
    .pcap_stat_i  (pcap_stat),
    .irq_o        (irq_o)
  );

  `SHP_ASSERT_DOMAIN(sys_clk_i, core_rst_n)
  `SHP_ASSERT_DOMAIN(sys_clk_i, aon_rst_n)
  `SHP_ASSERT_KNOWN(IrqKnown_A, irq_o, sys_clk_i, core_rst_n)
  `SHP_ASSERT(NoReadyInReset_A, !core_rst_n |-> !pready_o, sys_clk_i, aon_rst_n)

endmodule
