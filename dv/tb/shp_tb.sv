// Top-level testbench of the PRCM: clocks, pin models, pin monitors and the test dispatcher.
`timescale 1ns / 1ps

module shp_tb;

  import shp_pkg::*;
  import shp_tb_pkg::*;

  // PIN MONITOR AND WATCHDOG FIGURES
  localparam int unsigned RAMP_MARGIN_CYCLES = 2;
  localparam int unsigned REF_PER_SYS_WORST  = 4;

  // CLOCKS
  logic ref_clk;
  logic ro_clk;
  logic sys_clk;
  logic [NUM_PLLS-1:0] pll_clk;

  initial begin
    ref_clk = 1'b0;
    forever #5ns ref_clk = ~ref_clk;
  end

  // RESET, WAKE AND APB PINS
  logic por_n;
  logic brownout;
  logic wdog_req;
  logic dbg_req;
  logic wake_pin;
  logic host_wake;

  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0]            pstrb;
  logic [2:0]            pprot;
  logic                  pready;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pslverr;

  // DUT PINS
  dom_vec_t                              sw_trickle_en;
  dom_vec_t                              sw_trickle_ack;
  dom_vec_t                              sw_main_en;
  dom_vec_t                              sw_main_ack;
  dom_vec_t                              iso_en;
  dom_vec_t                              ret_save;
  dom_vec_t                              ret_restore;
  sram_pm_e [NUM_DOMAINS-1:0]            sram_pm;
  dom_vec_t                              qreqn;
  dom_vec_t                              qacceptn;
  dom_vec_t                              qdeny;
  dom_vec_t                              qactive;
  logic [NUM_CLUSTERS-1:0]               preq;
  logic [NUM_CLUSTERS-1:0][PSTATE_W-1:0] pstate;
  logic [NUM_CLUSTERS-1:0]               paccept;
  logic [NUM_CLUSTERS-1:0]               pdeny;
  logic [NUM_CLUSTERS-1:0][PACTIVE_W-1:0] pactive;
  clk_vec_t                              gen_clk;
  rst_vec_t                              rst_n;
  logic [NUM_PLLS-1:0]                   pll_en;
  pll_cfg_t [NUM_PLLS-1:0]               pll_cfg;
  logic [NUM_PLLS-1:0]                   pll_lock;
  logic [NUM_RAILS-1:0][VCODE_W-1:0]     vreg_code;
  logic [NUM_RAILS-1:0]                  vreg_req;
  logic [NUM_RAILS-1:0]                  vreg_ack;
  logic [NUM_SENSORS-1:0][TEMP_W-1:0]    tsens_code;
  logic [NUM_SENSORS-1:0]                tsens_valid;
  logic                                  otp_req;
  logic [OTP_ADDR_W-1:0]                 otp_addr;
  logic                                  otp_ack;
  logic [31:0]                           otp_rdata;
  logic                                  otp_err;
  logic                                  ro_en;
  logic [RO_TRIM_W-1:0]                  ro_trim;
  logic                                  irq;
  logic [NUM_CPMS-1:0]                   cpm_req;
  logic [NUM_CPMS-1:0]                   cpm_ack;
  logic [NUM_CPMS-1:0][CPM_CODE_W-1:0]   cpm_code;
  logic [NUM_CLUSTERS-1:0]               droop;
  logic [NUM_CLUSTERS-1:0]               droop_en;
  logic [NUM_CLUSTERS-1:0][VCODE_W-1:0]  droop_thresh;
  logic [NUM_CLUSTERS-1:0]               act_req;
  logic [NUM_CLUSTERS-1:0]               act_ack;
  logic [NUM_CLUSTERS-1:0][ACT_CNT_W-1:0] act_cnt;

  // The chip returns SYS through its clock tree
  assign sys_clk = gen_clk[C_SYS];

  // DUT
  shp_prcm_top u_dut (
    .ref_clk_i        (ref_clk),
    .sys_clk_i        (sys_clk),
    .ro_clk_i         (ro_clk),
    .pll_clk_i        (pll_clk),
    .por_ni           (por_n),
    .brownout_i       (brownout),
    .wdog_rst_req_i   (wdog_req),
    .dbg_rst_req_i    (dbg_req),
    .wake_pin_i       (wake_pin),
    .host_wake_i      (host_wake),
    .psel_i           (psel),
    .penable_i        (penable),
    .pwrite_i         (pwrite),
    .paddr_i          (paddr),
    .pwdata_i         (pwdata),
    .pstrb_i          (pstrb),
    .pprot_i          (pprot),
    .pready_o         (pready),
    .prdata_o         (prdata),
    .pslverr_o        (pslverr),
    .sw_trickle_en_o  (sw_trickle_en),
    .sw_trickle_ack_i (sw_trickle_ack),
    .sw_main_en_o     (sw_main_en),
    .sw_main_ack_i    (sw_main_ack),
    .iso_en_o         (iso_en),
    .ret_save_o       (ret_save),
    .ret_restore_o    (ret_restore),
    .sram_pm_o        (sram_pm),
    .qreqn_o          (qreqn),
    .qacceptn_i       (qacceptn),
    .qdeny_i          (qdeny),
    .qactive_i        (qactive),
    .preq_o           (preq),
    .pstate_o         (pstate),
    .paccept_i        (paccept),
    .pdeny_i          (pdeny),
    .pactive_i        (pactive),
    .gen_clk_o        (gen_clk),
    .rst_no           (rst_n),
    .pll_en_o         (pll_en),
    .pll_cfg_o        (pll_cfg),
    .pll_lock_i       (pll_lock),
    .vreg_code_o      (vreg_code),
    .vreg_req_o       (vreg_req),
    .vreg_ack_i       (vreg_ack),
    .tsens_code_i     (tsens_code),
    .tsens_valid_i    (tsens_valid),
    .otp_req_o        (otp_req),
    .otp_addr_o       (otp_addr),
    .otp_ack_i        (otp_ack),
    .otp_rdata_i      (otp_rdata),
    .otp_err_i        (otp_err),
    .ro_en_o          (ro_en),
    .ro_trim_o        (ro_trim),
    .irq_o            (irq),
    .cpm_req_o        (cpm_req),
    .cpm_ack_i        (cpm_ack),
    .cpm_code_i       (cpm_code),
    .droop_i          (droop),
    .droop_en_o       (droop_en),
    .droop_thresh_o   (droop_thresh),
    .act_req_o        (act_req),
    .act_ack_i        (act_ack),
    .act_cnt_i        (act_cnt)
  );

  // POWER-ON RESET
  // The dispatcher starts with POR released, as power_on_reset expects. Until POR first falls the
  // design holds its random power-up state, which the clock checkers ignore.
  localparam int unsigned POR_RELEASED_REF_CYCLES = 4;
  bit por_applied = 1'b0;

  always @(negedge por_n) por_applied = 1'b1;

  // MONITOR ENABLES
  bit      mon_en = 1'b0;  // pin event log and invariants
  bit      apb_mon_en = 1'b0;
  bit      clk_check_en[NUM_CLOCKS];
  realtime clk_min_pulse[NUM_CLOCKS];

  // A 450 MHz half period rounds to 1.111 ns on the 1 ps grid, so the default limit sits just
  // below it. POR and brownout reset the clock datapath, so the checkers rest during both.
  initial begin
    for (int c = 0; c < NUM_CLOCKS; c++) begin
      clk_check_en[c]  = 1'b1;
      clk_min_pulse[c] = 1.105ns;
    end
  end

  // Errors that the clock-side models report with $error are added to the report
  int unsigned source_model_errors[NUM_PLLS + NUM_RAILS] = '{default: 0};

  // SOURCE MODELS
  shp_tb_ro_model u_ro (
    .en_i   (ro_en),
    .trim_i (ro_trim),
    .clk_o  (ro_clk)
  );

  for (genvar p = 0; p < NUM_PLLS; p++) begin : g_pll
    shp_tb_pll_model #(
      .Index (p)
    ) u_pll (
      .ref_clk_i (ref_clk),
      .en_i      (pll_en[p]),
      .cfg_i     (pll_cfg[p]),
      .clk_o     (pll_clk[p]),
      .lock_o    (pll_lock[p])
    );
    always @(u_pll.cfg_change_errors) source_model_errors[p] = u_pll.cfg_change_errors;
  end

  logic [NUM_RAILS-1:0][VCODE_W-1:0] vreg_level;

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_vreg
    shp_tb_vreg_model #(
      .Index (r)
    ) u_vreg (
      .code_i  (vreg_code[r]),
      .req_i   (vreg_req[r]),
      .ack_o   (vreg_ack[r]),
      .level_o (vreg_level[r])
    );
    always @(u_vreg.protocol_errors) begin
      source_model_errors[NUM_PLLS + r] = u_vreg.protocol_errors;
    end
  end

  for (genvar s = 0; s < NUM_SENSORS; s++) begin : g_tsens
    shp_tb_tsens_model #(
      .Index (s)
    ) u_tsens (
      .clk_i   (sys_clk),
      .code_o  (tsens_code[s]),
      .valid_o (tsens_valid[s])
    );
  end

  for (genvar c = 0; c < NUM_CLOCKS; c++) begin : g_clk_check
    shp_tb_clk_checker #(
      .Index (c)
    ) u_check (
      .clk_i       (gen_clk[c]),
      .enable_i    (clk_check_en[c] && por_applied && por_n === 1'b1 && brownout === 1'b0),
      .min_pulse_i (clk_min_pulse[c])
    );
  end

  // CRITICAL-PATH MONITORS
  // The COMPUTE monitors run on the pair's active PLL. The tracking follows the ping-pong: a PLL
  // enabled alone becomes the active one, and the active one that is disabled while the other
  // runs hands over to it.
  bit                  compute_active = 1'b0;
  logic                cpm_compute_clk;
  int                  avs_offset[NUM_CPMS] = '{default: 0};
  int unsigned         avs_offset_version = 0;
  bit                  cpm_forced[NUM_CPMS] = '{default: 1'b0};
  logic [7:0]          cpm_forced_code[NUM_CPMS] = '{default: '0};
  bit                  cpm_hung[NUM_CPMS] = '{default: 1'b0};
  int unsigned         cpm_delay_min[NUM_CPMS] = '{default: 2};
  int unsigned         cpm_delay_max[NUM_CPMS] = '{default: 6};
  logic [7:0]          cpm_margin[NUM_CPMS];
  int                  die_code;

  always @(posedge pll_en[0]) if (pll_en[1] !== 1'b1) compute_active = 1'b0;
  always @(posedge pll_en[1]) if (pll_en[0] !== 1'b1) compute_active = 1'b1;
  always @(negedge pll_en[0]) if (!compute_active && pll_en[1] === 1'b1) compute_active = 1'b1;
  always @(negedge pll_en[1]) if (compute_active && pll_en[0] === 1'b1) compute_active = 1'b0;

  assign cpm_compute_clk = compute_active ? pll_clk[1] : pll_clk[0];

  function automatic real pll_run_mhz(int p);
    if (pll_en[p] !== 1'b1) return 0.0;
    return shp_ref_clock::pll_mhz(pll_cfg[p]);
  endfunction

  // Fastest PLL running on a trimmed rail
  function automatic real rail_pll_mhz(int r);
    real a;
    real b;
    if (r != RAIL_COMPUTE) return pll_run_mhz(2);
    a = pll_run_mhz(0);
    b = pll_run_mhz(1);
    return a > b ? a : b;
  endfunction

  // Monitor standing for a domain's critical path: its own, its cluster's for a cluster memory,
  // and the NOC monitor for L2 and DMA
  function automatic int cpm_of_domain(int d);
    if (d >= D_CL0 && d < D_CL0 + NUM_CLUSTERS) return d - D_CL0;
    if (d >= D_CL0_MEM && d < D_CL0_MEM + NUM_CLUSTERS) return d - D_CL0_MEM;
    if (d == D_NOC || d == D_L2 || d == D_DMA) return NUM_CLUSTERS;
    if (d == D_MEMCTL) return NUM_CLUSTERS + 1;
    return -1;
  endfunction

  always_comb begin
    die_code = 0;
    for (int s = 0; s < NUM_SENSORS; s++) if (int'(tsens_code[s]) > die_code) die_code = int'(tsens_code[s]);
  end

  always @(vreg_level or pll_en or pll_cfg or die_code or compute_active or avs_offset_version) begin
    for (int m = 0; m < NUM_CPMS; m++) begin
      real mhz;
      int  r;
      r   = int'(cpm_rail(m));
      mhz = r == RAIL_COMPUTE ? pll_run_mhz(compute_active ? 1 : 0) : pll_run_mhz(2);
      cpm_margin[m] = cpm_code_of(int'(vreg_level[r]), mhz, avs_offset[m], die_code);
    end
  end

  for (genvar m = 0; m < NUM_CPMS; m++) begin : g_cpm
    localparam int Domain = cpm_domain(m);
    shp_tb_cpm_model #(
      .Index (m)
    ) u_cpm (
      .clk_i         (m < NUM_CLUSTERS ? cpm_compute_clk : pll_clk[2]),
      .powered_i     (sw_main_ack[Domain]),
      .iso_en_i      (iso_en[Domain]),
      .req_i         (cpm_req[m]),
      .margin_i      (cpm_margin[m]),
      .hang_i        (cpm_hung[m]),
      .forced_i      (cpm_forced[m]),
      .forced_code_i (cpm_forced_code[m]),
      .delay_min_i   (cpm_delay_min[m]),
      .delay_max_i   (cpm_delay_max[m]),
      .ack_o         (cpm_ack[m]),
      .code_o        (cpm_code[m])
    );
  end

  // MONITOR CONTROL FOR TESTS
  function automatic void cpm_set_code(int m, int code);
    cpm_forced_code[m] = 8'(code);
    cpm_forced[m]      = 1'b1;
  endfunction

  function automatic void cpm_release_code(int m);
    cpm_forced[m] = 1'b0;
  endfunction

  function automatic void cpm_hang(int m, bit on);
    cpm_hung[m] = on;
  endfunction

  function automatic void cpm_set_delay(int m, int min_cycles, int max_cycles);
    cpm_delay_min[m] = min_cycles;
    cpm_delay_max[m] = max_cycles < min_cycles ? min_cycles : max_cycles;
  endfunction

  function automatic void avs_set_offset(int m, int taps);
    avs_offset[m] = taps;
    avs_offset_version++;
  endfunction

  // POWER-SIDE MODELS
  shp_tb_apb_master u_apb (
    .pclk_i       (sys_clk),
    .monitor_en_i (apb_mon_en),
    .psel_o       (psel),
    .penable_o    (penable),
    .pwrite_o     (pwrite),
    .paddr_o      (paddr),
    .pwdata_o     (pwdata),
    .pstrb_o      (pstrb),
    .pprot_o      (pprot),
    .pready_i     (pready),
    .prdata_i     (prdata),
    .pslverr_i    (pslverr)
  );

  shp_tb_switch_chain u_switch (
    .trickle_en_i  (sw_trickle_en),
    .trickle_ack_o (sw_trickle_ack),
    .main_en_i     (sw_main_en),
    .main_ack_o    (sw_main_ack)
  );

  shp_tb_otp_model u_otp (
    .clk_i   (ref_clk),
    .req_i   (otp_req),
    .addr_i  (otp_addr),
    .ack_o   (otp_ack),
    .rdata_o (otp_rdata),
    .err_o   (otp_err)
  );

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_qdev
    shp_tb_qdev_model #(
      .Domain (d)
    ) u_dev (
      .clk_i      (gen_clk[rst_clock(d)]),
      .rst_ni     (rst_n[d]),
      .iso_en_i   (iso_en[d]),
      .powered_i  (sw_main_ack[d]),
      .qreqn_i    (qreqn[d]),
      .qacceptn_o (qacceptn[d]),
      .qdeny_o    (qdeny[d]),
      .qactive_o  (qactive[d])
    );
  end

  shp_tb_pdev_model u_pdev (
    .clk_i      (gen_clk[C_CL0_CORE +: NUM_CLUSTERS]),
    .rst_ni     (rst_n[R_CL0_FABRIC +: NUM_CLUSTERS] & rst_n[R_CL0_CORE +: NUM_CLUSTERS]),
    .iso_en_i   (iso_en[D_CL0 +: NUM_CLUSTERS]),
    .powered_i  (sw_main_ack[D_CL0 +: NUM_CLUSTERS]),
    .check_en_i (mon_en),
    .preq_i     (preq),
    .pstate_i   (pstate),
    .paccept_o  (paccept),
    .pdeny_o    (pdeny),
    .pactive_o  (pactive)
  );

  // SYS CYCLE COUNT
  always @(posedge sys_clk) sys_cycles++;

  // PIN EVENT MONITORS
  bit       clk_live[NUM_DOMAINS] = '{default: 1'b0};
  int       clk_isolated_errors = 0;
  dom_vec_t dom_rst_released;

  always_comb begin
    dom_rst_released = '1;
    for (int r = 0; r < NUM_RESETS; r++) begin
      if (rst_n[r] !== 1'b1) dom_rst_released[rst_domain(r)] = 1'b0;
    end
  end

  // AVS VOLTAGE CHECKER
  // A trimmed rail must carry the fastest PLL running on it for the slowest domain out of reset
  // on it, at the present die temperature. Slices on the RO or the reference are not scaled with
  // the rail and are left out.
  bit          avs_check_on = 1'b1;
  bit          avs_check_count_only = 1'b0;  // a negative control counts the checker's fires
  bit          avs_check_failing[NUM_AVS_RAILS] = '{default: 1'b0};
  int unsigned avs_check_fires = 0;
  int          avs_worst_slack[NUM_AVS_RAILS] = '{default: 1000};

  function automatic void avs_check_enable(bit on);
    avs_check_on = on;
  endfunction

  function automatic void avs_check_rails();
    for (int r = 0; r < NUM_AVS_RAILS; r++) begin
      real mhz;
      int  offset;
      int  slack;
      bit  any;
      mhz = rail_pll_mhz(r);
      any = 1'b0;
      offset = 0;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        int m;
        m = cpm_of_domain(d);
        if (m < 0 || int'(cpm_rail(m)) != r || !dom_rst_released[d] || iso_en[d] !== 1'b0) continue;
        if (!any || avs_offset[m] < offset) offset = avs_offset[m];
        any = 1'b1;
      end
      if (!avs_check_on || !models_armed || mhz == 0.0 || !any) begin
        avs_check_failing[r] = 1'b0;
        continue;
      end
      slack = path_slack_taps(int'(vreg_level[r]), mhz, offset, die_code);
      if (slack < avs_worst_slack[r]) avs_worst_slack[r] = slack;
      if (slack < 0 && !avs_check_failing[r]) begin
        avs_check_fires++;
        if (!avs_check_count_only) fail($sformatf("rail %0d too slow for %0.1f MHz: code %0d, slowest offset %0d, sensor 'h%03h, slack %0d taps",
                       r, mhz, vreg_level[r], offset, die_code, slack));
      end
      avs_check_failing[r] = slack < 0;
    end
  endfunction

  always @(vreg_level or pll_en or pll_cfg or die_code or dom_rst_released or iso_en or avs_offset_version
           or avs_check_on or models_armed) begin
    avs_check_rails();
  end

  // RETENTION MODEL
  shp_tb_ret_model u_ret (
    .ret_save_i     (ret_save),
    .ret_restore_i  (ret_restore),
    .sram_pm_i      (sram_pm),
    .powered_i      (sw_main_ack),
    .iso_en_i       (iso_en),
    .rst_released_i (dom_rst_released)
  );

  // Clocks may run under a held reset while isolated (power-up), never with the resets released
  function automatic void clock_edge(int d);
    if (!models_armed) return;
    if (iso_en[d] === 1'b1 && dom_rst_released[d]) begin
      clk_isolated_errors++;
      if (clk_isolated_errors <= 10) fail($sformatf("%s clock runs while isolated out of reset", dom_name(d)));
    end
    if (ret_restore[d] === 1'b1) fail($sformatf("%s clock runs during the restore pulse", dom_name(d)));
    if (!clk_live[d]) begin
      clk_live[d] = 1'b1;
      log_event(d, EV_CLK_ON);
    end
  endfunction

  for (genvar c = 0; c < NUM_CLOCKS; c++) begin : g_clk_mon
    if (clk_domain(c) < NUM_DOMAINS) begin : g_dom
      always @(posedge gen_clk[c]) clock_edge(clk_domain(c));
    end
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_mon
    always @(qreqn[d]) if (mon_en) log_event(d, qreqn[d] === 1'b1 ? EV_QREQ_HI : EV_QREQ_LO);
    always @(negedge qacceptn[d]) if (mon_en && iso_en[d] === 1'b0) log_event(d, EV_QACCEPT);
    always @(iso_en[d]) begin
      if (mon_en) begin
        log_event(d, iso_en[d] === 1'b1 ? EV_ISO_ON : EV_ISO_OFF);
      end
      if (iso_en[d] === 1'b1) clk_live[d] = 1'b0;
    end
    always @(posedge ret_save[d]) if (mon_en) log_event(d, EV_SAVE);
    always @(posedge ret_restore[d]) if (mon_en) log_event(d, EV_RESTORE);
    always @(sw_trickle_en[d]) if (mon_en) log_event(d, sw_trickle_en[d] === 1'b1 ? EV_TRICKLE_ON : EV_TRICKLE_OFF);
    always @(sw_main_en[d]) if (mon_en) log_event(d, sw_main_en[d] === 1'b1 ? EV_MAIN_ON : EV_MAIN_OFF);
    always @(posedge sw_trickle_ack[d]) if (mon_en) log_event(d, EV_TRICKLE_ACK);
    always @(posedge sw_main_ack[d]) if (mon_en) log_event(d, EV_MAIN_ACK);
    always @(dom_rst_released[d]) if (mon_en) log_event(d, dom_rst_released[d] ? EV_RST_OFF : EV_RST_ON);
  end

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_pmon
    always @(pstate[c]) if (mon_en) log_event(D_CL0 + c, pstate_event(pstate[c]));
    always @(preq[c]) if (mon_en) log_event(D_CL0 + c, preq[c] === 1'b1 ? EV_PREQ_HI : EV_PREQ_LO);
    always @(posedge paccept[c]) if (mon_en) log_event(D_CL0 + c, EV_PACCEPT);
    always @(posedge pdeny[c]) if (mon_en) log_event(D_CL0 + c, EV_PDENY);
  end

  // RETENTION PULSE LENGTH
  // Every save and restore pulse must last exactly its fixed number of sys_clk cycles. A POR or
  // brownout that cuts a pulse is not counted.
  longint      ret_save_rise[NUM_DOMAINS] = '{default: -1};
  longint      ret_restore_rise[NUM_DOMAINS] = '{default: -1};
  int unsigned ret_save_cycles[NUM_DOMAINS] = '{default: 0};   // length of the last save pulse
  int unsigned ret_restore_cycles[NUM_DOMAINS] = '{default: 0};

  function automatic bit ret_pulse_checked();
    return mon_en && models_armed && por_n === 1'b1 && brownout === 1'b0;
  endfunction

  always @(negedge por_n or posedge brownout) begin
    ret_save_rise    = '{default: -1};
    ret_restore_rise = '{default: -1};
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_ret_pulse
    always @(posedge ret_save[d]) ret_save_rise[d] = ret_pulse_checked() ? sys_cycles : -1;
    always @(posedge ret_restore[d]) ret_restore_rise[d] = ret_pulse_checked() ? sys_cycles : -1;

    always @(negedge ret_save[d]) begin
      if (ret_save_rise[d] >= 0 && ret_pulse_checked()) begin
        ret_save_cycles[d] = int'(sys_cycles - ret_save_rise[d]);
        check(ret_save_cycles[d] == shp_ref_model::RET_PULSE_CYCLES,
              $sformatf("%s save pulse lasted %0d sys_clk cycles, expected %0d", dom_name(d),
                        ret_save_cycles[d], shp_ref_model::RET_PULSE_CYCLES));
      end
      ret_save_rise[d] = -1;
    end

    always @(negedge ret_restore[d]) begin
      if (ret_restore_rise[d] >= 0 && ret_pulse_checked()) begin
        ret_restore_cycles[d] = int'(sys_cycles - ret_restore_rise[d]);
        check(ret_restore_cycles[d] == shp_ref_model::RET_PULSE_CYCLES,
              $sformatf("%s restore pulse lasted %0d sys_clk cycles, expected %0d", dom_name(d),
                        ret_restore_cycles[d], shp_ref_model::RET_PULSE_CYCLES));
      end
      ret_restore_rise[d] = -1;
    end
  end

  // PST_ON RETRIES
  // After a denied PST_ON the device drops PDENY, and PREQ must rise again with PSTATE still
  // PST_ON within the bound. A cluster reset or a PSTATE move withdraws the request and ends
  // the wait.
  realtime     sys_period_ns = 2.222;
  realtime     sys_last_edge = -1.0;
  realtime     p_on_denied_at[NUM_CLUSTERS] = '{default: -1.0};  // PDENY fall still waiting for PREQ
  realtime     p_on_retry_bound[NUM_CLUSTERS];
  realtime     p_on_retry_worst[NUM_CLUSTERS] = '{default: 0.0};
  int unsigned p_on_retries[NUM_CLUSTERS] = '{default: 0};
  int unsigned p_on_late[NUM_CLUSTERS] = '{default: 0};
  realtime     p_on_requests[NUM_CLUSTERS][$];  // every PREQ rise at PST_ON

  always @(posedge sys_clk) begin
    if (sys_last_edge >= 0.0) sys_period_ns = $realtime - sys_last_edge;
    sys_last_edge = $realtime;
  end

  function automatic void p_on_clear(int c);
    p_on_denied_at[c]   = -1.0;
    p_on_retry_worst[c] = 0.0;
    p_on_retries[c]     = 0;
    p_on_late[c]        = 0;
    p_on_requests[c].delete();
  endfunction

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_pon
    logic released;

    assign released = rst_n[R_CL0_FABRIC + c] === 1'b1 && rst_n[R_CL0_CORE + c] === 1'b1;

    always @(negedge pdeny[c]) begin
      if (mon_en && released && pstate[c] === PST_ON) begin
        p_on_denied_at[c]   = $realtime;
        p_on_retry_bound[c] = shp_ref_model::p_on_retry_bound_ns(sys_period_ns);
      end
    end

    always @(posedge preq[c]) begin
      if (mon_en && pstate[c] === PST_ON) begin
        p_on_requests[c].push_back($realtime);
        if (p_on_denied_at[c] >= 0.0) begin
          realtime latency;
          latency = $realtime - p_on_denied_at[c];
          p_on_retries[c]++;
          if (latency > p_on_retry_worst[c]) p_on_retry_worst[c] = latency;
          check(latency <= p_on_retry_bound[c],
                $sformatf("CL%0d PST_ON asked again %0.1f ns after PDENY fell, bound %0.1f ns", c,
                          latency, p_on_retry_bound[c]));
          p_on_denied_at[c] = -1.0;
        end
      end
    end

    always @(posedge sys_clk) begin
      if (p_on_denied_at[c] >= 0.0) begin
        if (!mon_en || !released || pstate[c] !== PST_ON) begin
          p_on_denied_at[c] = -1.0;
        end else if ($realtime - p_on_denied_at[c] > p_on_retry_bound[c]) begin
          p_on_late[c]++;
          fail($sformatf("CL%0d PST_ON not asked again within %0.1f ns after PDENY fell", c,
                         p_on_retry_bound[c]));
          p_on_denied_at[c] = -1.0;
        end
      end
    end

    shp_cover_lpi u_cover_pins (
      .clk_i          (sys_clk),
      .rst_ni         (released),
      .p_channel_i    (1'b0),
      .denied_i       (1'b0),
      .wake_i         (1'b0),
      .timeout_evt_i  (1'b0),
      .forced_evt_i   (1'b0),
      .pin_preq_i     (preq[c]),
      .pin_pdeny_i    (pdeny[c]),
      .pin_pstate_on_i(pstate[c] == PST_ON)
    );
  end

  // RAMP ACCOUNTING
  // A domain ramps from its trickle enable until PWRGOOD_CNT sys cycles after its main ack.
  // The count starts at the ack pin, ahead of the controller's synchronized copy, so the
  // window here closes a few cycles before the rush token is returned.
  bit          ramp_check_en = 1'b0;
  int unsigned pwrgood_cnt_tb = PWRGOOD_CNT_RESET;
  int unsigned rush_limit_tb = RUSH_LIMIT_MAX;
  dom_vec_t    ramping = '0;
  int unsigned ramp_count[NUM_DOMAINS] = '{default: 0};
  int unsigned ramp_wave[NUM_DOMAINS] = '{default: 0};
  int unsigned completed_wave = 0;
  int unsigned ramping_now;

  always_comb ramping_now = $countones(ramping);

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_ramp
    always @(posedge sw_trickle_en[d]) begin
      if (ramp_check_en) begin
        check(ramping_now < rush_limit_tb,
              $sformatf("%s starts ramping with %0d domains ramping, limit %0d", dom_name(d),
                        ramping_now, rush_limit_tb));
        ramp_wave[d] = completed_wave + 1;
        if (ramp_wave[d] > ramp_waves) ramp_waves = ramp_wave[d];
        ramp_starts++;
      end
      ramping[d]    = 1'b1;
      ramp_count[d] = 0;
      if (ramp_check_en && $countones(ramping) > max_ramping) max_ramping = $countones(ramping);
    end

    always @(negedge sw_trickle_en[d]) ramping[d] = 1'b0;

    always @(posedge sys_clk) begin
      if (ramping[d] && sw_main_ack[d] === 1'b1) begin
        ramp_count[d]++;
        if (ramp_count[d] >= pwrgood_cnt_tb + RAMP_MARGIN_CYCLES) begin
          ramping[d] = 1'b0;
          if (ramp_wave[d] > completed_wave) completed_wave = ramp_wave[d];
        end
      end
    end
  end

  RampBudget_A: assert property (@(posedge sys_clk) disable iff (!ramp_check_en)
                                 ramping_now <= RUSH_LIMIT_MAX)
    else fail($sformatf("%0d domains ramping at once", ramping_now));

  // WATCHDOG
  // The sys limit is the test's budget; the ref limit catches a dead sys_clk. Both count from
  // the last set_watchdog, so a test can also budget each of its steps.
  longint unsigned watchdog_sys_limit = 400_000;
  longint unsigned watchdog_ref_limit = (400_000 + 20_000) * REF_PER_SYS_WORST;
  longint unsigned watchdog_start = 0;
  longint unsigned watchdog_ref_start = 0;
  longint unsigned ref_cycles = 0;
  string           test_name;

  always @(posedge ref_clk) begin
    ref_cycles++;
    if (sys_cycles - watchdog_start > watchdog_sys_limit
        || ref_cycles - watchdog_ref_start > watchdog_ref_limit) begin
      fail($sformatf("watchdog: test ran past %0d sys cycles or %0d ref cycles (%0d sys, %0d ref)",
                     watchdog_sys_limit, watchdog_ref_limit, sys_cycles - watchdog_start,
                     ref_cycles - watchdog_ref_start));
      report();
    end
  end

  // Progress line for hang hunting
  initial begin
    if ($test$plusargs("HEARTBEAT")) begin
      forever begin
        #1us;
        $display("%t heartbeat: %0d sys cycles, resets %h, iso %h, trickle %h, QREQn %h, PREADY %b",
                 $realtime, sys_cycles, rst_n, iso_en, sw_trickle_en, qreqn, pready);
        $fflush();
      end
    end
  end

  // Every clock checker must end a test without a violation
  int unsigned clk_violations[NUM_CLOCKS] = '{default: 0};

  for (genvar c = 0; c < NUM_CLOCKS; c++) begin : g_clk_result
    always @(g_clk_check[c].u_check.violations) clk_violations[c] = g_clk_check[c].u_check.violations;
  end

  // COMMON STEPS FOR TESTS
  // Steps that tests share are static methods of classes. Verilator copies the body of a module
  // task into every call, nested calls included, while it compiles a method once.
  class tb_steps;
    static function void start_ramp_stats();
      clear_ramp_stats();
      completed_wave = 0;
      for (int d = 0; d < NUM_DOMAINS; d++) ramp_wave[d] = 0;
    endfunction

    static task set_watchdog(longint unsigned sys_limit, longint unsigned ref_limit = 0);
      watchdog_sys_limit = sys_limit;
      watchdog_ref_limit = ref_limit != 0 ? ref_limit : (sys_limit + 20_000) * REF_PER_SYS_WORST;
      watchdog_start     = sys_cycles;
      watchdog_ref_start = ref_cycles;
    endtask

    // REPORT
    static function int unsigned model_errors();
      int unsigned total;
      total = 0;
      foreach (source_model_errors[i]) total += source_model_errors[i];
      return total;
    endfunction

    static function void check_clock_checkers();
      for (int c = 0; c < NUM_CLOCKS; c++) begin
        check(clk_violations[c] == 0, $sformatf("clock %0d: %0d pulse violations", c, clk_violations[c]));
      end
    endfunction

    static task report();
      int unsigned errors;
      int unsigned test_checks;
      test_checks = check_count;
      check_clock_checkers();
      errors = error_count + model_errors();
      if (test_checks == 0) begin
        $display("%t ERROR: no checks were made", $realtime);
        errors++;
      end
      $display("checks %0d, errors %0d", check_count, errors);
      // Some simulators run on past $finish to the end of the time step, hence the else
      if (errors == 0) begin
        $display("TEST PASSED %s", test_name);
        $finish;
      end else begin
        $display("TEST FAILED %s (%0d errors)", test_name, errors);
        $fatal(1, "test failed");
      end
    endtask

    static task wait_sys(int unsigned cycles);
      repeat (cycles) @(posedge sys_clk);
    endtask

    static task wait_ref(int unsigned cycles);
      repeat (cycles) @(posedge ref_clk);
    endtask

    static task reg_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
      bit err;
      u_apb.write(addr, data, err);
      check(!err, $sformatf("write 'h%03h = 'h%08h answered PSLVERR", addr, data));
      if (!err && addr == REG_PWRGOOD_CNT) pwrgood_cnt_tb = data[CNT_W-1:0];
      if (!err && addr == REG_RUSH_LIMIT) rush_limit_tb = data[2:0];
    endtask

    static task reg_write_err(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
      bit err;
      u_apb.write(addr, data, err);
      check(err, $sformatf("write 'h%03h = 'h%08h expected PSLVERR", addr, data));
    endtask

    static task reg_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
      bit err;
      u_apb.read(addr, data, err);
      check(!err, $sformatf("read 'h%03h answered PSLVERR", addr));
    endtask

    static task reg_read_check(logic [APB_ADDR_W-1:0] addr, logic [31:0] expected,
                                  logic [31:0] mask = '1);
      logic [31:0] data;
      reg_read(addr, data);
      check((data & mask) === (expected & mask),
            $sformatf("read 'h%03h = 'h%08h, expected 'h%08h under mask 'h%08h", addr, data,
                      expected, mask));
    endtask

    static task reg_read_err(logic [APB_ADDR_W-1:0] addr);
      logic [31:0] data;
      bit          err;
      u_apb.read(addr, data, err);
      check(err, $sformatf("read 'h%03h expected PSLVERR", addr));
    endtask

    // Apply POR for a few reference cycles; the pin monitors start once the reset values settle
    static task power_on_reset(int unsigned ref_cycles = 20, bit count_ramps = 1'b0);
      mon_en        = 1'b0;
      apb_mon_en    = 1'b0;
      ramp_check_en = 1'b0;
      models_armed  = 1'b0;

      // An asynchronous reset fires in simulation only on an edge, and a random start can hold
      // any reset net at 0 already. POR is therefore released first until the reference
      // synchronizers have released, so that its assertion is a falling edge on every reset net.
      por_n = 1'b1;
      wait_ref(POR_RELEASED_REF_CYCLES);
      por_n = 1'b0;
      wait_ref(ref_cycles);
      mon_en        = 1'b1;
      ramping       = '0;
      ramp_check_en = count_ramps;
      clear_all_logs();
      for (int d = 0; d < NUM_DOMAINS; d++) clk_live[d] = 1'b0;
      por_n = 1'b1;
      wait_ref(2);
      apb_mon_en = 1'b1;

      // Flops that started from a two-state value take their reset at the first clock edges,
      // so those settling edges are dropped from the event log
      repeat (4) @(posedge sys_clk);
      clear_all_logs();
      models_armed = 1'b1;
    endtask

    // Boot ends when the MGMT CPU reset is released
    static task wait_mgmt_released(int unsigned ref_limit = 200_000);
      int unsigned waited;
      waited = 0;
      while (rst_n[R_MGMT] !== 1'b1 && waited < ref_limit) begin
        @(posedge ref_clk);
        waited++;
      end
      check(rst_n[R_MGMT] === 1'b1, "MGMT reset not released after boot");
    endtask
  endclass

  // COMMON STEPS BY THEIR MODULE NAMES
  // The mode, robustness and random tests call these
  task automatic set_watchdog(longint unsigned sys_limit, longint unsigned ref_limit = 0);
    tb_steps::set_watchdog(sys_limit, ref_limit);
  endtask

  task automatic report();
    tb_steps::report();
  endtask

  task automatic wait_sys(int unsigned cycles);
    tb_steps::wait_sys(cycles);
  endtask

  task automatic wait_ref(int unsigned cycles);
    tb_steps::wait_ref(cycles);
  endtask

  task automatic reg_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    tb_steps::reg_write(addr, data);
  endtask

  task automatic reg_write_err(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    tb_steps::reg_write_err(addr, data);
  endtask

  task automatic reg_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    tb_steps::reg_read(addr, data);
  endtask

  task automatic reg_read_check(logic [APB_ADDR_W-1:0] addr, logic [31:0] expected, logic [31:0] mask = '1);
    tb_steps::reg_read_check(addr, expected, mask);
  endtask

  task automatic power_on_reset(int unsigned ref_cycles = 20, bit count_ramps = 1'b0);
    tb_steps::power_on_reset(ref_cycles, count_ramps);
  endtask

  task automatic wait_mgmt_released(int unsigned ref_limit = 200_000);
    tb_steps::wait_mgmt_released(ref_limit);
  endtask

  // TESTS
  `include "shp_tests_power.svh"
  `include "shp_tests_clock.svh"
  `include "shp_tests_targets.svh"
  `include "shp_tests_robust.svh"
  `include "shp_tests_modes.svh"
  `include "shp_tests_gate.svh"
  `include "shp_tests_meet.svh"
  `include "shp_tests_reset.svh"
  `include "shp_tests_corner.svh"

  // RANDOM TESTS
  `include "shp_tests_random.svh"

  // ADAPTIVE VOLTAGE SCALING
  shp_ref_avs_sb u_ref_avs (
    .sys_clk_i   (sys_clk),
    .cpm_req_i   (cpm_req),
    .cpm_ack_i   (cpm_ack),
    .cpm_code_i  (cpm_code),
    .vreg_req_i  (vreg_req),
    .vreg_code_i (vreg_code),
    .vreg_ack_i  (vreg_ack),
    .psel_i      (psel),
    .penable_i   (penable),
    .pwrite_i    (pwrite),
    .paddr_i     (paddr),
    .pwdata_i    (pwdata),
    .pready_i    (pready),
    .pslverr_i   (pslverr)
  );

  `include "shp_tests_avs.svh"
  `include "shp_tests_avs_rules.svh"

  // DROOP DETECTORS, PERIOD CHECKS AND THE DROOP MODEL
  // Every cluster has a detector on its own supply, which is the COMPUTE rail less the load
  // steps a test applies. The period checkers judge every COMPUTE clock against that supply
  // once a test arms them, because a slice on the RO or the reference is not scaled with it.
  real                     droop_supply_mv[NUM_CLUSTERS];
  bit                      period_check_en[2 * NUM_CLUSTERS] = '{default: 1'b0};
  logic [NUM_CLUSTERS-1:0] droop_normal;

  for (genvar n = 0; n < NUM_CLUSTERS; n++) begin : g_droop
    shp_tb_droop_model #(
      .Index (n)
    ) u_droop (
      .rail_code_i (vreg_code[RAIL_COMPUTE]),
      .rail_req_i  (vreg_req[RAIL_COMPUTE]),
      .rail_ack_i  (vreg_ack[RAIL_COMPUTE]),
      .ramp_ns_i   (g_vreg[0].u_vreg.settle_ns),
      .en_i        (droop_en[n]),
      .thresh_i    (droop_thresh[n]),
      .iso_en_i    (iso_en[D_CL0 + n]),
      .droop_o     (droop[n]),
      .supply_mv_o (droop_supply_mv[n])
    );

    // NORMAL as far as the pins show it; a warm reset or IDLE reads as not NORMAL here
    assign droop_normal[n] = iso_en[D_CL0 + n] === 1'b0 && rst_n[R_CL0_FABRIC + n] === 1'b1
                             && rst_n[R_CL0_CORE + n] === 1'b1 && pstate[n] === PST_ON
                             && preq[n] === 1'b0 && qreqn[D_CL0 + n] === 1'b1;
  end

  for (genvar s = 0; s < 2 * NUM_CLUSTERS; s++) begin : g_period
    localparam int Clock = C_CL0_CORE + s;
    localparam int Cluster = s % NUM_CLUSTERS;
    shp_tb_period_checker #(
      .Index (Clock)
    ) u_check (
      .clk_i       (gen_clk[Clock]),
      .enable_i    (period_check_en[s] && models_armed && dom_rst_released[clk_domain(Clock)]
                    && iso_en[clk_domain(Clock)] === 1'b0),
      .supply_mv_i (droop_supply_mv[Cluster]),
      .offset_i    (avs_offset[Cluster]),
      .sensor_i    (die_code)
    );
  end

  shp_ref_droop_sb u_ref_droop (
    .sys_clk_i      (sys_clk),
    .droop_i        (droop),
    .droop_en_i     (droop_en),
    .droop_thresh_i (droop_thresh),
    .vreg_req_i     (vreg_req[RAIL_COMPUTE]),
    .vreg_code_i    (vreg_code[RAIL_COMPUTE]),
    .vreg_ack_i     (vreg_ack[RAIL_COMPUTE]),
    .iso_en_i       (iso_en[D_CL0 +: NUM_CLUSTERS]),
    .normal_i       (droop_normal),
    .slice_clk_i    (gen_clk[C_CL0_CORE +: 2 * NUM_CLUSTERS]),
    .psel_i         (psel),
    .penable_i      (penable),
    .pwrite_i       (pwrite),
    .paddr_i        (paddr),
    .pwdata_i       (pwdata),
    .pstrb_i        (pstrb),
    .prdata_i       (prdata),
    .pready_i       (pready),
    .pslverr_i      (pslverr)
  );

  `include "shp_tests_droop.svh"

  // CLUSTER ACTIVITY AND THE CAPPING MODEL
  for (genvar n = 0; n < NUM_CLUSTERS; n++) begin : g_act
    shp_tb_act_model #(
      .Index (n)
    ) u_act (
      .clk_i     (gen_clk[C_CL0_CORE + n]),
      .rst_ni    (rst_n[R_CL0_CORE + n]),
      .powered_i (sw_main_ack[D_CL0 + n]),
      .iso_en_i  (iso_en[D_CL0 + n]),
      .req_i     (act_req[n]),
      .ack_o     (act_ack[n]),
      .cnt_o     (act_cnt[n])
    );
  end

  logic [NUM_CLUSTERS-1:0] cluster_iso;
  logic [NUM_CLUSTERS-1:0] cluster_main_en;
  logic [NUM_CLUSTERS-1:0] cluster_hard_off;

  assign cluster_iso      = iso_en[D_CL0 +: NUM_CLUSTERS];
  assign cluster_main_en  = sw_main_en[D_CL0 +: NUM_CLUSTERS];
  assign cluster_hard_off = iso_en[D_CL0 +: NUM_CLUSTERS] | ~rst_n[R_CL0_FABRIC +: NUM_CLUSTERS]
                            | ~rst_n[R_CL0_CORE +: NUM_CLUSTERS];

  shp_ref_pcap_sb u_ref_pcap (
    .sys_clk_i   (sys_clk),
    .act_req_i   (act_req),
    .act_ack_i   (act_ack),
    .act_cnt_i   (act_cnt),
    .normal_i    (droop_normal),
    .hard_off_i  (cluster_hard_off),
    .iso_en_i    (cluster_iso),
    .main_en_i   (cluster_main_en),
    .droop_i     (droop),
    .droop_en_i  (droop_en),
    .vreg_req_i  (vreg_req[RAIL_COMPUTE]),
    .pair_en_i   (pll_en[1:0]),
    .psel_i      (psel),
    .penable_i   (penable),
    .pwrite_i    (pwrite),
    .paddr_i     (paddr),
    .pwdata_i    (pwdata),
    .pstrb_i     (pstrb),
    .prdata_i    (prdata),
    .pready_i    (pready),
    .pslverr_i   (pslverr)
  );

  // The slices are scored by the droop model with the cap levels the capping model expects
  always @(u_ref_pcap.cap_version) begin
    for (int n = 0; n < NUM_CLUSTERS; n++) begin
      u_ref_droop.cap_load(n, u_ref_pcap.level_lo(n), u_ref_pcap.level_hi(n), u_ref_pcap.windows[n]);
    end
  end

  `include "shp_tests_pcap.svh"

  // DISPATCH
  initial begin
    bit known;
    por_n     = 1'b1;
    brownout  = 1'b0;
    wdog_req  = 1'b0;
    dbg_req   = 1'b0;
    wake_pin  = 1'b0;
    host_wake = 1'b0;
    verbose   = $test$plusargs("VERBOSE");
    $timeformat(-9, 1, " ns", 14);
    switch_defaults();
    otp_blank();
    qdev_defaults();
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "none";
      fail("no +TEST=<name> given");
      tb_steps::report();
    end
    watchdog_start = 0;
    run_power_test(test_name, known);
    if (!known) run_clock_test(test_name, known);
    if (!known) run_random_test(test_name, known);
    if (!known) run_targets_test(test_name, known);
    if (!known) run_robust_test(test_name, known);
    if (!known) run_modes_test(test_name, known);
    if (!known) run_gate_test(test_name, known);
    if (!known) run_reset_test(test_name, known);
    if (!known) run_corner_test(test_name, known);
    if (!known) run_avs_test(test_name, known);
    if (!known) run_avs_rules_test(test_name, known);
    if (!known) run_droop_test(test_name, known);
    if (!known) run_pcap_test(test_name, known);
    if (!known) fail($sformatf("unknown test %s", test_name));
    tb_steps::report();
  end

endmodule
