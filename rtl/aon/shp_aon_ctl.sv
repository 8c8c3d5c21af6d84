// Always-on controller: boot, register window, microsecond tick and system mode.
`include "shp_assert.svh"

module shp_aon_ctl
  import shp_pkg::*;
(
    input  logic                           ref_clk_i,
    input  logic                           aon_por_ni,
    input  logic                           aon_rst_ni,
    input  logic                           sys_clk_i,
    input  logic                           core_rst_ni,
    input  logic                           wake_pin_i,
    input  logic                           host_wake_i,
    output logic                           otp_req_o,
    output logic         [ OTP_ADDR_W-1:0] otp_addr_o,
    input  logic                           otp_ack_i,
    input  logic         [           31:0] otp_rdata_i,
    input  logic                           otp_err_i,
    output logic                           ro_en_o,
    output logic         [  RO_TRIM_W-1:0] ro_trim_o,
    output logic         [   RO_DIV_W-1:0] ro_div_o,
    input  logic                           ro_div_reloaded_i,
    output logic                           us_tick_ref_o,
    output logic                           us_tick_sys_o,
    input  logic                           bus_valid_i,
    input  aon_bus_req_t                   bus_req_i,
    output logic                           bus_done_o,
    output aon_bus_rsp_t                   bus_rsp_o,
    output logic                           irq_evt_o,
    output logic                           boot_release_o,
    input  logic                           cold_rst_i,
    input  logic                           warm_rst_i,
    input  logic                           mgmt_released_i,
    input  rst_cause_e                     rst_cause_i,
    output rst_req_e                       sw_rst_req_o,
    output logic                           sw_rst_req_valid_o,
    output logic                           rst_wdog_cold_o,
    output logic                           rst_dbg_cold_o,
    output logic         [            7:0] rst_stage_cycles_o,
    output pd_req_t                        pd_req_o,
    output req_src_e                       pd_src_o,
    input  pd_rsp_t                        pd_rsp_i,
    input  dom_vec_t                       pd_target_i,
    input  pd_state_e    [NUM_DOMAINS-1:0] pd_state_i,
    input  dom_vec_t                       pd_deny_evt_i,
    input  dom_vec_t                       lpi_denied_i,
    input  dom_vec_t                       lpi_wake_i,
    output dom_vec_t                       idle_req_o,
    input  dom_vec_t                       idle_ack_i,
    output dom_vec_t                       idle_clk_stop_o,
    input  dom_vec_t                       clk_stopped_i,
    input  dom_vec_t                       clk_running_i,
    output dom_vec_t                       sleep_ret_o,
    output logic                           pll_park_o,
    input  logic                           pll_parked_i,
    output logic                           mode_busy_o,
    input  logic                           hot_shutdown_i,
    input  logic                           hot_shutdown_done_i,
    input  logic                           therm_cool_i,
    output logic                           therm_boot_req_o
);

  localparam int unsigned TICK_W = 7;
  localparam int unsigned RST_DELAY = 32;
  localparam int unsigned RST_DELAY_W = 5;
  localparam logic [WAKE_SRC_NUM-1:0] WAKE_EN_RESET = 4'b0001;
  localparam int unsigned WAKE_CAUSE_LSB = 8;
  // Pre-divided RO at most 375 MHz (RO at 1.5 GHz, divided by 4)
  localparam logic [RO_DIV_W-1:0] DIV_MIN = 7'd4;
  localparam logic [RO_DIV_W-1:0] DIV_MAX = 7'd64;

  // SYS_STAT bits
  localparam int unsigned STAT_REQUESTED = 2;
  localparam int unsigned STAT_ENTRY = 4;
  localparam int unsigned STAT_EXIT = 5;
  localparam int unsigned STAT_BOOT_DONE = 8;
  localparam int unsigned STAT_HOT = 9;
  localparam int unsigned STAT_ABORT = 12;
  localparam int unsigned STAT_ABORT_DOMAIN = 16;

  // MICROSECOND TICK
  logic [TICK_W-1:0] tick_count_q;
  logic              tick_q;
  logic              tick_busy;

  always_ff @(posedge ref_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      tick_count_q <= '0;
      tick_q       <= 1'b0;
    end else begin
      tick_q <= tick_count_q == TICK_W'(REF_CYCLES_PER_US - 1);
      if (tick_count_q == TICK_W'(REF_CYCLES_PER_US - 1)) begin
        tick_count_q <= '0;
      end else begin
        tick_count_q <= tick_count_q + TICK_W'(1);
      end
    end
  end

  // A tick is dropped while the sys_clk side is still in reset and has not echoed the last one.
  shp_pulse_sync u_tick_sync (
      .src_clk_i  (ref_clk_i),
      .src_rst_ni (aon_rst_ni),
      .src_pulse_i(tick_q && !tick_busy),
      .src_busy_o (tick_busy),
      .dst_clk_i  (sys_clk_i),
      .dst_rst_ni (core_rst_ni),
      .dst_pulse_o(us_tick_sys_o)
  );

  assign us_tick_ref_o = tick_q;

  // BOOT SEQUENCE
  logic                     boot_apply;
  logic     [RO_TRIM_W-1:0] boot_trim;
  logic     [ RO_DIV_W-1:0] boot_div;
  logic                     boot_req_valid;
  pd_req_t                  boot_req;
  logic                     boot_req_done;
  logic                     boot_req_accepted;
  logic     [          7:0] otp_stat;
  dom_vec_t                 otp_list;
  logic                     boot_done;

  shp_aon_boot u_boot (
      .clk_i            (ref_clk_i),
      .rst_ni           (aon_rst_ni),
      .otp_req_o        (otp_req_o),
      .otp_addr_o       (otp_addr_o),
      .otp_ack_i        (otp_ack_i),
      .otp_rdata_i      (otp_rdata_i),
      .otp_err_i        (otp_err_i),
      .ro_apply_o       (boot_apply),
      .ro_trim_o        (boot_trim),
      .ro_div_o         (boot_div),
      .ro_div_reloaded_i(ro_div_reloaded_i),
      .boot_release_o   (boot_release_o),
      .cold_rst_i       (cold_rst_i),
      .mgmt_released_i  (mgmt_released_i),
      .req_valid_o      (boot_req_valid),
      .req_o            (boot_req),
      .req_done_i       (boot_req_done),
      .req_accepted_i   (boot_req_accepted),
      .otp_stat_o       (otp_stat),
      .otp_list_o       (otp_list),
      .boot_done_o      (boot_done)
  );

  // POWER REQUEST CROSSING INTO SYS_CLK
  // Boot and mode requests share the crossing. The owner keeps it until its request is
  // answered, and boot wins when both wait.
  localparam int unsigned PD_REQ_W = $bits(pd_req_t) - 1 + $bits(req_src_e);

  typedef enum logic [1:0] {
    OwnerNone,
    OwnerBoot,
    OwnerMode
  } owner_e;

  owner_e                 owner_q;
  logic                   mode_req_valid;
  pd_req_t                mode_req;
  logic                   req_done;
  logic                   req_accepted;
  logic    [PD_REQ_W-1:0] req_data;
  logic    [PD_REQ_W-1:0] pd_req_data;
  logic                   pd_req_valid;

  always_ff @(posedge ref_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      owner_q <= OwnerNone;
    end else if (owner_q == OwnerNone) begin
      if (boot_req_valid) owner_q <= OwnerBoot;
      else if (mode_req_valid) owner_q <= OwnerMode;
    end else if (req_done) begin
      owner_q <= OwnerNone;
    end
  end

  always_comb begin
    if (owner_q == OwnerMode) begin
      req_data = {REQ_MODE, mode_req.power_off, mode_req.exact, mode_req.mask};
    end else begin
      req_data = {REQ_BOOT, boot_req.power_off, boot_req.exact, boot_req.mask};
    end
  end

  assign boot_req_done     = req_done && owner_q == OwnerBoot;
  assign boot_req_accepted = req_accepted;

  shp_cdc_handshake #(
      .ReqWidth(PD_REQ_W),
      .RspWidth(1)
  ) u_pd_req_cdc (
      .src_clk_i  (ref_clk_i),
      .src_rst_ni (aon_rst_ni),
      .src_valid_i(owner_q != OwnerNone),
      .src_data_i (req_data),
      .src_done_o (req_done),
      .src_rsp_o  (req_accepted),
      .dst_clk_i  (sys_clk_i),
      .dst_rst_ni (core_rst_ni),
      .dst_valid_o(pd_req_valid),
      .dst_data_o (pd_req_data),
      .dst_ready_i(pd_rsp_i.done),
      .dst_rsp_i  (pd_rsp_i.accepted)
  );

  always_comb begin
    {pd_src_o, pd_req_o.power_off, pd_req_o.exact, pd_req_o.mask} = pd_req_data;
    pd_req_o.valid = pd_req_valid;
  end

  // REGISTER WINDOW CROSSING FROM SYS_CLK
  logic         win_valid;
  aon_bus_req_t win_req;
  aon_bus_rsp_t win_rsp;

  shp_cdc_handshake #(
      .ReqWidth($bits(aon_bus_req_t)),
      .RspWidth($bits(aon_bus_rsp_t))
  ) u_bus_cdc (
      .src_clk_i  (sys_clk_i),
      .src_rst_ni (core_rst_ni),
      .src_valid_i(bus_valid_i),
      .src_data_i (bus_req_i),
      .src_done_o (bus_done_o),
      .src_rsp_o  (bus_rsp_o),
      .dst_clk_i  (ref_clk_i),
      .dst_rst_ni (aon_rst_ni),
      .dst_valid_o(win_valid),
      .dst_data_o (win_req),
      .dst_ready_i(win_valid),
      .dst_rsp_i  (win_rsp)
  );

  // WINDOW DECODE
  logic win_write;
  logic win_err;
  logic win_ro;
  logic win_mapped;
  logic value_bad;
  logic mode_write_ok;

  always_comb begin
    win_mapped = 1'b1;
    win_ro     = 1'b0;
    value_bad  = 1'b0;
    case (win_req.addr)
      REG_RST_REQ: value_bad = win_req.wdata[1:0] == 2'd3;
      REG_RO_DIV:
      value_bad = (win_req.wdata < APB_DATA_W'(DIV_MIN)) || (win_req.wdata > APB_DATA_W'(DIV_MAX));
      REG_SYS_MODE: value_bad = !mode_write_ok;
      REG_RST_CFG,
      REG_RST_STAGE_CYCLES,
      REG_IDLE_MASK,
      REG_SLEEP_MASK,
      REG_WAKE_EN,
      REG_AON_TIMER,
      REG_RO_TRIM:
      value_bad = 1'b0;
      REG_RST_CAUSE, REG_SYS_STAT, REG_OTP_STAT, REG_OTP_PDLIST: win_ro = 1'b1;
      default: win_mapped = 1'b0;
    endcase
    win_err   = !win_mapped || (win_req.write && (win_ro || value_bad));
    win_write = win_valid && win_req.write && !win_err;
  end

  // WINDOW REGISTERS
  logic     [             1:0] rst_cfg_q;
  logic     [             7:0] stage_cycles_q;
  dom_vec_t                    idle_mask_q;
  dom_vec_t                    sleep_mask_q;
  logic     [WAKE_SRC_NUM-1:0] wake_en_q;
  logic     [            31:0] aon_timer_q;
  logic     [   RO_TRIM_W-1:0] ro_trim_q;
  logic     [    RO_DIV_W-1:0] ro_div_q;
  logic                        warm_rst;

  shp_sync_2ff u_warm_sync (
      .clk_i (ref_clk_i),
      .rst_ni(aon_rst_ni),
      .d_i   (warm_rst_i),
      .q_o   (warm_rst)
  );

  always_ff @(posedge ref_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      rst_cfg_q      <= '0;
      stage_cycles_q <= RST_STAGE_CYCLES_RESET;
      idle_mask_q    <= '0;
      sleep_mask_q   <= '0;
      wake_en_q      <= WAKE_EN_RESET;
      aon_timer_q    <= '0;
      ro_trim_q      <= RO_TRIM_DEFAULT;
      ro_div_q       <= RO_DIV_BOOT;
    end else begin
      if (us_tick_ref_o && aon_timer_q != '0) aon_timer_q <= aon_timer_q - 32'd1;
      if (boot_apply) begin
        ro_trim_q <= boot_trim;
        ro_div_q  <= boot_div;
      end
      if (win_write) begin
        case (win_req.addr)
          REG_RST_CFG:          rst_cfg_q <= win_req.wdata[1:0];
          REG_RST_STAGE_CYCLES: stage_cycles_q <= win_req.wdata[7:0];
          REG_IDLE_MASK:        idle_mask_q <= win_req.wdata[NUM_DOMAINS-1:0];
          REG_SLEEP_MASK:       sleep_mask_q <= win_req.wdata[NUM_DOMAINS-1:0];
          REG_WAKE_EN:          wake_en_q <= win_req.wdata[WAKE_SRC_NUM-1:0];
          REG_AON_TIMER:        aon_timer_q <= win_req.wdata;
          REG_RO_TRIM:          ro_trim_q <= win_req.wdata[RO_TRIM_W-1:0];
          REG_RO_DIV:           ro_div_q <= win_req.wdata[RO_DIV_W-1:0];
          default:              ;
        endcase
      end
    end
  end

  // SOFTWARE RESET REQUEST
  // The request reaches shp_rst RST_DELAY cycles after the write is answered, so that a cold
  // reset does not cut off the APB transfer that asked for it.
  logic                       rst_pending_q;
  rst_req_e                   rst_code_q;
  logic     [RST_DELAY_W-1:0] rst_delay_q;
  logic                       rst_valid_q;

  always_ff @(posedge ref_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      rst_pending_q <= 1'b0;
      rst_code_q    <= RST_REQ_NONE;
      rst_delay_q   <= '0;
      rst_valid_q   <= 1'b0;
    end else begin
      rst_valid_q <= 1'b0;
      if (win_write && win_req.addr == REG_RST_REQ && win_req.wdata[1:0] != RST_REQ_NONE) begin
        rst_pending_q <= 1'b1;
        rst_code_q    <= rst_req_e'(win_req.wdata[1:0]);
        rst_delay_q   <= '0;
      end else if (rst_pending_q) begin
        rst_delay_q <= rst_delay_q + RST_DELAY_W'(1);
        if (rst_delay_q == RST_DELAY_W'(RST_DELAY - 1)) begin
          rst_pending_q <= 1'b0;
          rst_valid_q   <= 1'b1;
        end
      end
    end
  end

  assign sw_rst_req_o       = rst_valid_q ? rst_code_q : RST_REQ_NONE;
  assign sw_rst_req_valid_o = rst_valid_q;

  // WAKE SOURCES
  logic                        timer_evt;
  logic                        wake;
  logic     [WAKE_SRC_NUM-1:0] wake_cause;
  logic     [WAKE_SRC_NUM-1:0] wake_cause_clr;
  dom_vec_t                    device_mask;
  logic                        record;

  assign timer_evt = us_tick_ref_o && aon_timer_q == 32'd1
                     && !(win_write && win_req.addr == REG_AON_TIMER);
  assign wake_cause_clr = win_write && win_req.addr == REG_WAKE_EN ?
                          win_req.wdata[WAKE_CAUSE_LSB+:WAKE_SRC_NUM] : '0;

  shp_aon_wake u_wake (
      .clk_i        (ref_clk_i),
      .rst_ni       (aon_rst_ni),
      .wake_pin_i   (wake_pin_i),
      .host_wake_i  (host_wake_i),
      .timer_evt_i  (timer_evt),
      .device_i     (lpi_wake_i),
      .device_mask_i(device_mask),
      .enable_i     (wake_en_q),
      .record_i     (record),
      .cause_clr_i  (wake_cause_clr),
      .wake_o       (wake),
      .cause_o      (wake_cause)
  );

  // SYSTEM MODE
  logic                      entry_write;
  logic                      snap_want;
  logic                      snap_launch;
  logic                      snap_done;
  dom_vec_t                  snap_target;
  dom_vec_t                  snap_normal;
  dom_vec_t                  snap_down;
  dom_vec_t                  snap_up;
  dom_vec_t                  snap_idle_ack;
  dom_vec_t                  snap_clk_stopped;
  dom_vec_t                  snap_clk_running;
  logic                      deny_valid;
  dom_vec_t                  deny;
  logic                      parked;
  logic                      hot;
  logic                      hot_done;
  logic                      cool;
  logic                      idle_req;
  logic                      idle_clk_stop;
  dom_vec_t                  mode_set;
  dom_vec_t                  sleep_ret;
  logic                      pll_park;
  sys_mode_e                 mode;
  sys_mode_e                 requested;
  logic                      entry;
  logic                      exit_busy;
  logic                      hot_busy;
  logic      [          2:0] abort;
  logic      [DOM_IDX_W-1:0] abort_domain;
  logic                      mode_evt;

  shp_aon_mode u_mode (
      .clk_i             (ref_clk_i),
      .rst_ni            (aon_rst_ni),
      .boot_done_i       (boot_done),
      .write_i           (win_write && win_req.addr == REG_SYS_MODE),
      .write_mode_i      (sys_mode_e'(win_req.wdata[1:0])),
      .write_ok_o        (mode_write_ok),
      .idle_mask_i       (idle_mask_q),
      .sleep_mask_i      (sleep_mask_q),
      .wake_i            (wake),
      .warm_rst_i        (warm_rst),
      .cold_rst_i        (cold_rst_i),
      .mgmt_released_i   (mgmt_released_i),
      .snap_want_o       (snap_want),
      .snap_launch_i     (snap_launch),
      .snap_done_i       (snap_done),
      .snap_target_i     (snap_target),
      .snap_normal_i     (snap_normal),
      .snap_down_i       (snap_down),
      .snap_up_i         (snap_up),
      .snap_idle_ack_i   (snap_idle_ack),
      .snap_clk_stopped_i(snap_clk_stopped),
      .snap_clk_running_i(snap_clk_running),
      .deny_valid_i      (deny_valid),
      .deny_i            (deny),
      .parked_i          (parked),
      .hot_i             (hot),
      .hot_done_i        (hot_done),
      .cool_i            (cool),
      .req_valid_o       (mode_req_valid),
      .req_o             (mode_req),
      .req_done_i        (req_done && owner_q == OwnerMode),
      .req_accepted_i    (req_accepted),
      .idle_req_o        (idle_req),
      .idle_clk_stop_o   (idle_clk_stop),
      .set_o             (mode_set),
      .sleep_ret_o       (sleep_ret),
      .pll_park_o        (pll_park),
      .therm_boot_req_o  (therm_boot_req_o),
      .device_mask_o     (device_mask),
      .record_o          (record),
      .mode_o            (mode),
      .requested_o       (requested),
      .entry_o           (entry),
      .exit_o            (exit_busy),
      .hot_o             (hot_busy),
      .abort_o           (abort),
      .abort_domain_o    (abort_domain),
      .evt_o             (mode_evt)
  );

  // The busy level rises with the acknowledge of an accepted entry write, one cycle ahead of
  // the FSM, so it reaches sys_clk with the answer and never drops between an exit and the
  // next entry.
  assign entry_write = win_write && win_req.addr == REG_SYS_MODE
                       && sys_mode_e'(win_req.wdata[1:0]) != MODE_ACTIVE;

  shp_aon_mode_cdc u_mode_cdc (
      .ref_clk_i          (ref_clk_i),
      .aon_rst_ni         (aon_rst_ni),
      .sys_clk_i          (sys_clk_i),
      .core_rst_ni        (core_rst_ni),
      .snap_want_i        (snap_want),
      .snap_launch_o      (snap_launch),
      .snap_done_o        (snap_done),
      .snap_target_o      (snap_target),
      .snap_normal_o      (snap_normal),
      .snap_down_o        (snap_down),
      .snap_up_o          (snap_up),
      .snap_idle_ack_o    (snap_idle_ack),
      .snap_clk_stopped_o (snap_clk_stopped),
      .snap_clk_running_o (snap_clk_running),
      .deny_valid_o       (deny_valid),
      .deny_o             (deny),
      .parked_o           (parked),
      .hot_o              (hot),
      .hot_done_o         (hot_done),
      .cool_o             (cool),
      .idle_req_i         (idle_req),
      .idle_set_i         (mode_set),
      .idle_clk_stop_i    (idle_clk_stop),
      .sleep_ret_i        (sleep_ret),
      .pll_park_i         (pll_park),
      .mode_busy_i        (record || entry_write),
      .idle_req_o         (idle_req_o),
      .idle_clk_stop_o    (idle_clk_stop_o),
      .sleep_ret_o        (sleep_ret_o),
      .pll_park_o         (pll_park_o),
      .mode_busy_o        (mode_busy_o),
      .pd_target_i        (pd_target_i),
      .pd_state_i         (pd_state_i),
      .idle_ack_i         (idle_ack_i),
      .clk_stopped_i      (clk_stopped_i),
      .clk_running_i      (clk_running_i),
      .pd_deny_evt_i      (pd_deny_evt_i),
      .lpi_denied_i       (lpi_denied_i),
      .pll_parked_i       (pll_parked_i),
      .hot_shutdown_i     (hot_shutdown_i),
      .hot_shutdown_done_i(hot_shutdown_done_i),
      .therm_cool_i       (therm_cool_i)
  );

  // SYS_MODE EVENT
  // The sys_clk side of this crossing is reset with the always-on side and not with the core.
  // A cold reset that cleared only the sys_clk side would leave the two toggles apart after an
  // odd number of events, and the core release would then raise a SYS_MODE event of its own.
  logic evt_pending_q;
  logic evt_busy;
  logic evt_dst_rst_n;

  shp_rst_sync u_evt_rst (
      .clk_i (sys_clk_i),
      .rst_ni(aon_rst_ni),
      .rst_no(evt_dst_rst_n)
  );

  always_ff @(posedge ref_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      evt_pending_q <= 1'b0;
    end else if (mode_evt) begin
      evt_pending_q <= 1'b1;
    end else if (evt_pending_q && !evt_busy) begin
      evt_pending_q <= 1'b0;
    end
  end

  shp_pulse_sync u_evt_sync (
      .src_clk_i  (ref_clk_i),
      .src_rst_ni (aon_rst_ni),
      .src_pulse_i(evt_pending_q && !evt_busy),
      .src_busy_o (evt_busy),
      .dst_clk_i  (sys_clk_i),
      .dst_rst_ni (evt_dst_rst_n),
      .dst_pulse_o(irq_evt_o)
  );

  // WINDOW READ
  always_comb begin
    win_rsp.err   = win_err;
    win_rsp.rdata = '0;
    if (!win_req.write) begin
      case (win_req.addr)
        REG_RST_CAUSE:        win_rsp.rdata[2:0] = rst_cause_i;
        REG_RST_CFG:          win_rsp.rdata[1:0] = rst_cfg_q;
        REG_RST_STAGE_CYCLES: win_rsp.rdata[7:0] = stage_cycles_q;
        REG_SYS_MODE:         win_rsp.rdata[1:0] = requested;
        REG_SYS_STAT: begin
          win_rsp.rdata[1:0]                          = mode;
          win_rsp.rdata[STAT_REQUESTED+:2]            = requested;
          win_rsp.rdata[STAT_ENTRY]                   = entry;
          win_rsp.rdata[STAT_EXIT]                    = exit_busy;
          win_rsp.rdata[STAT_BOOT_DONE]               = boot_done;
          win_rsp.rdata[STAT_HOT]                     = hot_busy;
          win_rsp.rdata[STAT_ABORT+:3]                = abort;
          win_rsp.rdata[STAT_ABORT_DOMAIN+:DOM_IDX_W] = abort_domain;
        end
        REG_IDLE_MASK:        win_rsp.rdata[NUM_DOMAINS-1:0] = idle_mask_q;
        REG_SLEEP_MASK:       win_rsp.rdata[NUM_DOMAINS-1:0] = sleep_mask_q;
        REG_WAKE_EN: begin
          win_rsp.rdata[WAKE_SRC_NUM-1:0]             = wake_en_q;
          win_rsp.rdata[WAKE_CAUSE_LSB+:WAKE_SRC_NUM] = wake_cause;
        end
        REG_AON_TIMER:        win_rsp.rdata = aon_timer_q;
        REG_OTP_STAT:         win_rsp.rdata[7:0] = otp_stat;
        REG_OTP_PDLIST:       win_rsp.rdata[NUM_DOMAINS-1:0] = otp_list;
        REG_RO_TRIM:          win_rsp.rdata[RO_TRIM_W-1:0] = ro_trim_q;
        REG_RO_DIV:           win_rsp.rdata[RO_DIV_W-1:0] = ro_div_q;
        default:              ;
      endcase
    end
  end

  // OUTPUTS
  assign ro_en_o            = 1'b1;
  assign ro_trim_o          = ro_trim_q;
  assign ro_div_o           = ro_div_q;
  assign rst_wdog_cold_o    = rst_cfg_q[0];
  assign rst_dbg_cold_o     = rst_cfg_q[1];
  assign rst_stage_cycles_o = stage_cycles_q;

  logic unused_inputs;
  assign unused_inputs = ^{aon_por_ni, boot_req.valid, mode_req.valid};

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(ref_clk_i, aon_rst_ni)
  `SHP_ASSERT_DOMAIN(sys_clk_i, core_rst_ni)
  `SHP_ASSERT(RoDivLegal_A, ro_div_o >= DIV_MIN && ro_div_o <= DIV_MAX, ref_clk_i, aon_rst_ni)
  `SHP_ASSERT(SwResetOneCycle_A, sw_rst_req_valid_o |=> !sw_rst_req_valid_o, ref_clk_i, aon_rst_ni)
  `SHP_ASSERT(SwResetCodeLegal_A,
              sw_rst_req_valid_o |-> sw_rst_req_o inside {RST_REQ_COLD, RST_REQ_WARM}, ref_clk_i,
              aon_rst_ni)
  `SHP_ASSERT(PdReqHeld_A, pd_req_o.valid && !pd_rsp_i.done |=> pd_req_o.valid && $stable(pd_req_o),
              sys_clk_i, core_rst_ni)
  `SHP_ASSERT(BusDoneOnlyWhenValid_A, bus_done_o |-> bus_valid_i, sys_clk_i, core_rst_ni)
  `SHP_ASSERT_KNOWN(BootReleaseKnown_A, boot_release_o, ref_clk_i, aon_rst_ni)
  `SHP_ASSERT_KNOWN(UsTickKnown_A, us_tick_sys_o, sys_clk_i, core_rst_ni)

endmodule
