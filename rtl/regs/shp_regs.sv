// APB4 register block of the PRCM.
`include "shp_assert.svh"

module shp_regs
  import shp_pkg::*;
  import shp_regs_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             psel_i,
    input  logic                             penable_i,
    input  logic                             pwrite_i,
    input  logic         [   APB_ADDR_W-1:0] paddr_i,
    input  logic         [   APB_DATA_W-1:0] pwdata_i,
    input  logic         [              3:0] pstrb_i,
    input  logic         [              2:0] pprot_i,
    output logic                             pready_o,
    output logic         [   APB_DATA_W-1:0] prdata_o,
    output logic                             pslverr_o,
    output pd_cfg_t                          pd_cfg_o,
    input  pd_stat_t                         pd_stat_i,
    input  dom_vec_t                         pd_deny_evt_i,
    input  dom_vec_t                         pd_timeout_evt_i,
    input  req_src_e     [  NUM_DOMAINS-1:0] pd_dom_src_i,
    input  logic                             chain_err_evt_i,
    input  logic         [    DOM_IDX_W-1:0] chain_err_dom_i,
    output clk_cfg_t                         clk_cfg_o,
    input  slice_stat_t  [   NUM_CLOCKS-1:0] slice_stat_i,
    output mon_cfg_t                         mon_cfg_o,
    input  mon_stat_t                        mon_stat_i,
    output dvfs_cfg_t                        dvfs_cfg_o,
    input  dvfs_stat_t                       dvfs_stat_i,
    output therm_cfg_t                       therm_cfg_o,
    input  therm_stat_t                      therm_stat_i,
    output logic                             aon_valid_o,
    output aon_bus_req_t                     aon_req_o,
    input  logic                             aon_done_i,
    input  aon_bus_rsp_t                     aon_rsp_i,
    input  logic                             aon_irq_evt_i,
    input  logic                             mode_busy_i,
    output logic                             mode_busy_o,
    output avs_cfg_t                         avs_cfg_o,
    input  avs_stat_t                        avs_stat_i,
    input  trim_t        [NUM_AVS_RAILS-1:0] avs_trim_i,
    output droop_cfg_t                       droop_cfg_o,
    input  droop_stat_t                      droop_stat_i,
    output pcap_cfg_t                        pcap_cfg_o,
    input  pcap_stat_t                       pcap_stat_i,
    output logic                             irq_o
);

  // FIELD LAYOUTS AND RESET VALUES
  localparam int unsigned PD_STAT_TARGET = 8;
  localparam int unsigned LIMIT_HI_LSB = 16;
  localparam int unsigned MON_COUNT_FAIL = 16;
  localparam int unsigned MON_COUNT_LOST = 17;
  localparam int unsigned OPP_STAT_TARGET = 4;
  localparam int unsigned OPP_STAT_BUSY = 8;
  localparam int unsigned OPP_STAT_PLL = 9;

  localparam logic [METER_CNT_W-1:0] MON_WINDOW_RESET = 16'd2000;
  localparam logic [METER_CNT_W-1:0] LIMIT_HI_RESET = 16'hFFFF;


  // APB TRANSFER STATE
  typedef enum logic [2:0] {
    ApbIdle,
    ApbExec,
    ApbSelect,
    ApbWaitPd,
    ApbWaitAon,
    ApbDone
  } apb_state_e;

  apb_state_e                     apb_state_q;
  reg_dec_t                       dec_q;
  logic                           write_q;
  logic                           strobe_ok_q;
  logic         [ APB_ADDR_W-1:0] addr_q;
  logic         [ APB_DATA_W-1:0] wdata_q;
  logic                           err_q;
  logic                           pready_q;
  logic                           pslverr_q;
  logic         [ APB_DATA_W-1:0] prdata_q;
  logic         [ APB_DATA_W-1:0] aon_rdata_q;
  logic                           aon_err_q;
  logic         [ APB_DATA_W-1:0] read_word;

  // CONFIGURATION REGISTERS
  logic         [  NUM_LOCKS-1:0] lock_q;
  logic         [            2:0] rush_limit_q;
  logic         [      CNT_W-1:0] pwrgood_cnt_q;
  logic         [      CNT_W-1:0] sw_timeout_q;
  logic         [      CNT_W-1:0] deny_backoff_q;
  logic         [      CNT_W-1:0] lpi_timeout_q;
  dom_vec_t                       ret_en_q;
  dom_vec_t                       sram_off_q;

  clk_src_e                       clk_src_q      [NUM_CLOCKS];
  logic         [      DIV_W-1:0] clk_div_q      [NUM_CLOCKS];
  logic         [      DIV_W-1:0] failover_div_q;
  logic         [ NUM_METERS-1:0] clkmon_en_q;
  logic         [METER_CNT_W-1:0] mon_window_q   [NUM_METERS];
  logic         [METER_CNT_W-1:0] mon_lo_q       [NUM_METERS];
  logic         [METER_CNT_W-1:0] mon_hi_q       [NUM_METERS];

  logic         [      OPP_W-1:0] opp_req_q      [ NUM_RAILS];


  // OUTPUT PULSES AND REQUESTS
  logic                           clk_we_q;
  logic         [  CLK_IDX_W-1:0] clk_we_idx_q;
  clk_src_e                       clk_we_src_q;
  logic         [      DIV_W-1:0] clk_we_div_q;
  logic         [  NUM_RAILS-1:0] opp_we_q;
  logic                           pd_req_valid_q;
  logic                           pd_req_off_q;
  dom_vec_t                       pd_req_mask_q;
  logic                           aon_valid_q;
  aon_bus_req_t                   aon_req_q;

  // WRITE CHECKS
  // Evaluated in ApbExec from the captured transfer, so nothing below reads the APB pins.
  clk_src_e                       wr_src;
  logic         [      DIV_W-1:0] wr_div;
  logic                           err;
  logic                           exec;
  logic                           wr_en;

  assign exec   = apb_state_q == ApbExec;
  assign wr_src = clk_src_e'(wdata_q[SRC_W-1:0]);
  assign wr_div = wdata_q[CLK_CFG_DIV_LSB+:DIV_W];

  shp_regs_check u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .dec_i      (dec_q),
      .write_i    (write_q),
      .strobe_ok_i(strobe_ok_q),
      .wdata_i    (wdata_q),
      .lock_i     (lock_q),
      .meter_en_i (clkmon_en_q),
      .avs_cfg_i  (avs_cfg_o),
      .droop_cfg_i(droop_cfg_o),
      .pcap_cfg_i (pcap_cfg_o),
      .err_o      (err)
  );

  assign wr_en = exec && write_q && !err;

  // APB STATE MACHINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_state_q    <= ApbIdle;
      dec_q          <= '{kind: RK_NONE, index: '0, read_only: 1'b0, lock_group: '0};
      write_q        <= 1'b0;
      strobe_ok_q    <= 1'b0;
      addr_q         <= '0;
      wdata_q        <= '0;
      err_q          <= 1'b0;
      pready_q       <= 1'b0;
      pslverr_q      <= 1'b0;
      prdata_q       <= '0;
      aon_rdata_q    <= '0;
      aon_err_q      <= 1'b0;
      pd_req_valid_q <= 1'b0;
      pd_req_off_q   <= 1'b0;
      pd_req_mask_q  <= '0;
      aon_valid_q    <= 1'b0;
      aon_req_q      <= '0;
    end else begin
      case (apb_state_q)
        ApbIdle: begin
          pready_q  <= 1'b0;
          pslverr_q <= 1'b0;
          if (psel_i && penable_i) begin
            dec_q       <= reg_decode(paddr_i);
            write_q     <= pwrite_i;
            strobe_ok_q <= pstrb_i == 4'hF;
            addr_q      <= paddr_i;
            wdata_q     <= pwdata_i;
            apb_state_q <= ApbExec;
          end
        end

        ApbExec: begin
          err_q <= err;
          if (!err && write_q && (dec_q.kind == RK_PD_REQ_SET || dec_q.kind == RK_PD_REQ_CLR)) begin
            pd_req_valid_q <= 1'b1;
            pd_req_off_q   <= dec_q.kind == RK_PD_REQ_SET;
            pd_req_mask_q  <= wdata_q[NUM_DOMAINS-1:0];
            apb_state_q    <= ApbWaitPd;
          end else if (!err && dec_q.kind == RK_AON) begin
            aon_valid_q     <= 1'b1;
            aon_req_q.write <= write_q;
            aon_req_q.addr  <= addr_q;
            aon_req_q.wdata <= write_q ? wdata_q : '0;
            apb_state_q     <= ApbWaitAon;
          end else begin
            apb_state_q <= ApbSelect;
          end
        end

        ApbWaitPd: begin
          if (pd_stat_i.rsp.done) begin
            pd_req_valid_q <= 1'b0;
            apb_state_q    <= ApbSelect;
          end
        end

        ApbWaitAon: begin
          if (aon_done_i) begin
            aon_valid_q <= 1'b0;
            aon_rdata_q <= aon_rsp_i.rdata;
            aon_err_q   <= aon_rsp_i.err;
            apb_state_q <= ApbSelect;
          end
        end

        ApbSelect: begin
          pready_q    <= 1'b1;
          pslverr_q   <= err_q || (dec_q.kind == RK_AON && aon_err_q);
          prdata_q    <= (write_q || err_q) ? '0 : read_word;
          apb_state_q <= ApbDone;
        end

        default: begin
          pready_q    <= 1'b0;
          pslverr_q   <= 1'b0;
          prdata_q    <= '0;
          aon_err_q   <= 1'b0;
          apb_state_q <= ApbIdle;
        end
      endcase
    end
  end

  // MODE HOLD OF FIRMWARE POWER REQUESTS
  logic entry_accepted;

  assign entry_accepted = apb_state_q == ApbWaitAon && aon_done_i && !aon_rsp_i.err
                          && aon_req_q.write && aon_req_q.addr == REG_SYS_MODE
                          && sys_mode_e'(aon_req_q.wdata[1:0]) != MODE_ACTIVE;

  shp_regs_mode_hold u_mode_hold (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .entry_accepted_i(entry_accepted),
      .mode_busy_i     (mode_busy_i),
      .mode_evt_i      (aon_irq_evt_i),
      .mode_busy_o     (mode_busy_o)
  );

  // GLOBAL AND POWER REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q         <= '0;
      rush_limit_q   <= RUSH_LIMIT_MAX;
      pwrgood_cnt_q  <= PWRGOOD_CNT_RESET;
      sw_timeout_q   <= SW_TIMEOUT_US_RESET;
      deny_backoff_q <= DENY_BACKOFF_RESET;
      lpi_timeout_q  <= LPI_TIMEOUT_US_RESET;
      ret_en_q       <= '0;
      sram_off_q     <= '0;
    end else if (wr_en) begin
      case (dec_q.kind)
        RK_LOCK:         lock_q <= lock_q | wdata_q[NUM_LOCKS-1:0];
        RK_RUSH_LIMIT:   rush_limit_q <= wdata_q[2:0];
        RK_PWRGOOD_CNT:  pwrgood_cnt_q <= wdata_q[CNT_W-1:0];
        RK_SW_TIMEOUT:   sw_timeout_q <= wdata_q[CNT_W-1:0];
        RK_DENY_BACKOFF: deny_backoff_q <= wdata_q[CNT_W-1:0];
        RK_LPI_TIMEOUT:  lpi_timeout_q <= wdata_q[CNT_W-1:0];
        RK_RET_EN:       ret_en_q <= wdata_q[NUM_DOMAINS-1:0];
        RK_SRAM_OFF:     sram_off_q <= wdata_q[NUM_DOMAINS-1:0];
        default:         ;
      endcase
    end
  end

  // CLOCK REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NUM_CLOCKS; c++) begin
        clk_src_q[c] <= SRC_RO;
        clk_div_q[c] <= DIV_W'(1);
      end
      failover_div_q <= FAILOVER_DIV_RESET;
      clkmon_en_q    <= '0;
      for (int m = 0; m < NUM_METERS; m++) begin
        mon_window_q[m] <= MON_WINDOW_RESET;
        mon_lo_q[m]     <= '0;
        mon_hi_q[m]     <= LIMIT_HI_RESET;
      end
    end else if (wr_en) begin
      for (int c = 0; c < NUM_CLOCKS; c++) begin
        if (dec_q.kind == RK_CLK_CFG && dec_q.index == REG_IDX_W'(c)) begin
          clk_src_q[c] <= wr_src;
          clk_div_q[c] <= wr_div;
        end
      end
      if (dec_q.kind == RK_FAILOVER_DIV) failover_div_q <= wdata_q[DIV_W-1:0];
      if (dec_q.kind == RK_CLKMON_EN) clkmon_en_q <= wdata_q[NUM_METERS-1:0];
      for (int m = 0; m < NUM_METERS; m++) begin
        if (dec_q.index == REG_IDX_W'(m)) begin
          if (dec_q.kind == RK_MON_WINDOW) mon_window_q[m] <= wdata_q[METER_CNT_W-1:0];
          if (dec_q.kind == RK_MON_LIMIT) begin
            mon_lo_q[m] <= wdata_q[METER_CNT_W-1:0];
            mon_hi_q[m] <= wdata_q[LIMIT_HI_LSB+:METER_CNT_W];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clk_we_q     <= 1'b0;
      clk_we_idx_q <= '0;
      clk_we_src_q <= SRC_RO;
      clk_we_div_q <= DIV_W'(1);
      opp_we_q     <= '0;
    end else begin
      clk_we_q <= wr_en && dec_q.kind == RK_CLK_CFG;
      if (wr_en && dec_q.kind == RK_CLK_CFG) begin
        clk_we_idx_q <= dec_q.index;
        clk_we_src_q <= wr_src;
        clk_we_div_q <= wr_div;
      end
      for (int r = 0; r < NUM_RAILS; r++) begin
        opp_we_q[r] <= wr_en && dec_q.kind == RK_OPP_REQ && dec_q.index == REG_IDX_W'(r);
      end
    end
  end

  // OPP REQUESTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < NUM_RAILS; r++) opp_req_q[r] <= '0;
    end else if (wr_en) begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        if (dec_q.kind == RK_OPP_REQ && dec_q.index == REG_IDX_W'(r)) begin
          opp_req_q[r] <= wdata_q[OPP_W-1:0];
        end
      end
    end
  end

  // OPP TABLES AND THERMAL CONFIGURATION
  logic [APB_DATA_W-1:0] rd_tables;
  logic [APB_DATA_W-1:0] rd_tables_q;
  opp_entry_t [NUM_RAILS-1:0][NUM_OPPS-1:0] opp_table;
  logic [CNT_W-1:0] lock_timeout;
  logic [CNT_W-1:0] vreg_timeout;

  shp_regs_tables u_tables (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .write_i       (wr_en && dec_q.kind inside {RK_PLL_LOCK_TIMEOUT, RK_VREG_TIMEOUT, RK_OPP_VCODE,
                                                  RK_OPP_PLL, RK_OPP_LIMIT, RK_THERM_TRIP,
                                                  RK_THERM_MAP, RK_THERM_CAP, RK_THERM_CFG,
                                                  RK_THERM_RANGE, RK_THERM_STALE, RK_AVS_CTRL,
                                                  RK_AVS_WIN, RK_AVS_LIMIT, RK_CPM_MASK,
                                                  RK_CPM_TIMEOUT}),
      .kind_i(dec_q.kind),
      .index_i(dec_q.index),
      .wdata_i(wdata_q),
      .rdata_o(rd_tables),
      .therm_stat_i(therm_stat_i),
      .opp_table_o(opp_table),
      .lock_timeout_o(lock_timeout),
      .vreg_timeout_o(vreg_timeout),
      .therm_cfg_o(therm_cfg_o),
      .avs_stat_i(avs_stat_i),
      .avs_trim_i(avs_trim_i),
      .avs_cfg_o(avs_cfg_o)
  );

  // DROOP REGISTERS
  logic [APB_DATA_W-1:0] rd_droop;
  logic [APB_DATA_W-1:0] rd_droop_q;
  logic                  droop_write;
  logic                  droop_irq_evt;

  assign droop_write = wr_en && dec_q.kind inside {RK_DROOP_CTRL, RK_DROOP_LIMIT, RK_DROOP_ERR,
                                                   RK_DROOP_MARGIN, RK_DROOP_CNT};

  shp_regs_droop u_droop (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (droop_write),
      .kind_i      (dec_q.kind),
      .index_i     (dec_q.index),
      .wdata_i     (wdata_q),
      .rdata_o     (rd_droop),
      .droop_cfg_o (droop_cfg_o),
      .droop_stat_i(droop_stat_i),
      .irq_evt_o   (droop_irq_evt)
  );

  // POWER-CAPPING REGISTERS
  logic [APB_DATA_W-1:0] rd_pcap;
  logic [APB_DATA_W-1:0] rd_pcap_q;
  logic                  pcap_write;
  logic                  pcap_irq_evt;

  assign pcap_write = wr_en && dec_q.kind inside {RK_PCAP_CTRL, RK_PCAP_ERR, RK_PCAP_ENERGY,
                                                  RK_PCAP_BUDGET};

  shp_regs_pcap u_pcap (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .write_i    (pcap_write),
      .kind_i     (dec_q.kind),
      .index_i    (dec_q.index),
      .wdata_i    (wdata_q),
      .rdata_o    (rd_pcap),
      .pcap_cfg_o (pcap_cfg_o),
      .pcap_stat_i(pcap_stat_i),
      .irq_evt_o  (pcap_irq_evt)
  );

  // EVENTS AND INTERRUPT
  logic     [NUM_IRQ-1:0] irq_status;
  logic     [NUM_IRQ-1:0] irq_enable;
  dom_vec_t                    pd_done;
  logic     [  APB_DATA_W-1:0] pd_err_word;
  dom_vec_t                    lpi_err;
  dom_vec_t                    lpi_forced;
  // The reference-loss level has no register of its own; its rising edge sets CLK_FAIL bit 13.
  logic                        unused_ref_fail;
  assign unused_ref_fail = mon_stat_i.ref_fail;

  logic [NUM_FAIL_BITS-1:0] clk_fail;
  logic [   APB_DATA_W-1:0] dvfs_err_word;
  logic [    NUM_RAILS-1:0] dvfs_done;
  logic [NUM_FAIL_BITS-1:0] fail_clr;
  logic [   APB_DATA_W-1:0] avs_err_word;

  shp_regs_events u_events (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .pd_done_evt_i    (pd_stat_i.done_evt),
      .pd_err_evt_i     (pd_stat_i.err_evt),
      .pd_err_i         (pd_stat_i.err),
      .pd_deny_evt_i    (pd_deny_evt_i),
      .pd_timeout_evt_i (pd_timeout_evt_i),
      .pd_dom_src_i     (pd_dom_src_i),
      .chain_err_evt_i  (chain_err_evt_i),
      .chain_err_dom_i  (chain_err_dom_i),
      .lpi_timeout_evt_i(pd_stat_i.lpi_timeout_evt),
      .lpi_forced_evt_i (pd_stat_i.lpi_forced_evt),
      .mon_fail_evt_i   ({mon_stat_i.ref_fail_evt, mon_stat_i.fail_evt}),
      .dvfs_done_evt_i  (dvfs_stat_i.done_evt),
      .dvfs_err_evt_i   (dvfs_stat_i.err_evt),
      .dvfs_err_i       (dvfs_stat_i.err),
      .therm_warn_evt_i (therm_stat_i.warn_evt),
      .therm_crit_evt_i (therm_stat_i.crit_evt),
      .therm_fault_evt_i(therm_stat_i.fault_evt),
      .aon_irq_evt_i    (aon_irq_evt_i),
      .avs_err_evt_i    (avs_stat_i.err_evt),
      .droop_evt_i      (droop_irq_evt),
      .pcap_evt_i       (pcap_irq_evt),
      .write_i          (wr_en),
      .kind_i           (dec_q.kind),
      .wdata_i          (wdata_q),
      .irq_status_o     (irq_status),
      .irq_enable_o     (irq_enable),
      .pd_done_o        (pd_done),
      .pd_err_o         (pd_err_word),
      .lpi_err_o        (lpi_err),
      .lpi_forced_o     (lpi_forced),
      .clk_fail_o       (clk_fail),
      .dvfs_err_o       (dvfs_err_word),
      .dvfs_done_o      (dvfs_done),
      .avs_err_o        (avs_err_word),
      .fail_clr_o       (fail_clr),
      .irq_o            (irq_o)
  );

  // READ MUX, FIRST LEVEL
  // Each array is indexed in ApbExec and registered, the kind selects among them in ApbSelect.
  logic     [APB_DATA_W-1:0] rd_scalar;
  logic     [APB_DATA_W-1:0] rd_pd_stat;
  logic     [APB_DATA_W-1:0] rd_clk_cfg;
  logic     [APB_DATA_W-1:0] rd_clk_stat;
  logic     [APB_DATA_W-1:0] rd_mon;
  logic     [APB_DATA_W-1:0] rd_opp_rail;

  logic     [APB_DATA_W-1:0] rd_scalar_q;
  logic     [APB_DATA_W-1:0] rd_pd_stat_q;
  logic     [APB_DATA_W-1:0] rd_clk_cfg_q;
  logic     [APB_DATA_W-1:0] rd_clk_stat_q;
  logic     [APB_DATA_W-1:0] rd_mon_q;
  logic     [APB_DATA_W-1:0] rd_opp_rail_q;

  dom_vec_t                  pd_fault;

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      pd_fault[d] = pd_stat_i.state[d] == PD_FAULT;
    end
  end

  always_comb begin
    rd_scalar = '0;
    case (dec_q.kind)
      RK_ID:           rd_scalar = PRCM_ID;
      RK_LOCK:         rd_scalar[NUM_LOCKS-1:0] = lock_q;
      RK_IRQ_STATUS:   rd_scalar[NUM_IRQ-1:0] = irq_status;
      RK_IRQ_ENABLE:   rd_scalar[NUM_IRQ-1:0] = irq_enable;
      RK_PD_TARGET:    rd_scalar[NUM_DOMAINS-1:0] = pd_stat_i.target;
      RK_PD_ERR:       rd_scalar = pd_err_word;
      RK_PD_DONE:      rd_scalar[NUM_DOMAINS-1:0] = pd_done;
      RK_PD_FAULT:     rd_scalar[NUM_DOMAINS-1:0] = pd_fault;
      RK_RUSH_LIMIT:   rd_scalar[2:0] = rush_limit_q;
      RK_PWRGOOD_CNT:  rd_scalar[CNT_W-1:0] = pwrgood_cnt_q;
      RK_SW_TIMEOUT:   rd_scalar[CNT_W-1:0] = sw_timeout_q;
      RK_DENY_BACKOFF: rd_scalar[CNT_W-1:0] = deny_backoff_q;
      RK_LPI_TIMEOUT:  rd_scalar[CNT_W-1:0] = lpi_timeout_q;
      RK_LPI_ERR:      rd_scalar[NUM_DOMAINS-1:0] = lpi_err;
      RK_LPI_FORCED:   rd_scalar[NUM_DOMAINS-1:0] = lpi_forced;
      RK_RET_EN:       rd_scalar[NUM_DOMAINS-1:0] = ret_en_q;
      RK_SRAM_OFF:     rd_scalar[NUM_DOMAINS-1:0] = sram_off_q;
      RK_FAILOVER_DIV: rd_scalar[DIV_W-1:0] = failover_div_q;
      RK_CLK_FAIL:     rd_scalar[NUM_FAIL_BITS-1:0] = clk_fail;
      RK_CLKMON_EN:    rd_scalar[NUM_METERS-1:0] = clkmon_en_q;
      RK_DVFS_ERR:     rd_scalar = dvfs_err_word;
      RK_DVFS_DONE:    rd_scalar[NUM_RAILS-1:0] = dvfs_done;
      RK_AVS_ERR:      rd_scalar = avs_err_word;
      default:         rd_scalar = '0;
    endcase
  end

  always_comb begin
    rd_pd_stat  = '0;
    rd_clk_cfg  = '0;
    rd_clk_stat = '0;
    rd_mon      = '0;
    rd_opp_rail = '0;

    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (dec_q.index == REG_IDX_W'(d)) begin
        rd_pd_stat[3:0]            = pd_stat_i.state[d];
        rd_pd_stat[PD_STAT_TARGET] = pd_stat_i.target[d];
      end
    end

    for (int c = 0; c < NUM_CLOCKS; c++) begin
      if (dec_q.index == REG_IDX_W'(c)) begin
        rd_clk_cfg[SRC_W-1:0]               = clk_src_q[c];
        rd_clk_cfg[CLK_CFG_DIV_LSB+:DIV_W]  = clk_div_q[c];
        rd_clk_stat[SRC_W-1:0]              = slice_stat_i[c].src;
        rd_clk_stat[CLK_CFG_DIV_LSB+:DIV_W] = slice_stat_i[c].div;
        rd_clk_stat[16]                     = slice_stat_i[c].busy;
        rd_clk_stat[17]                     = slice_stat_i[c].failover;
        rd_clk_stat[18]                     = slice_stat_i[c].parked;
        rd_clk_stat[19]                     = slice_stat_i[c].gated;
      end
    end

    for (int m = 0; m < NUM_METERS; m++) begin
      if (dec_q.index == REG_IDX_W'(m)) begin
        case (dec_q.kind)
          RK_MON_WINDOW: rd_mon[METER_CNT_W-1:0] = mon_window_q[m];
          RK_MON_LIMIT: begin
            rd_mon[METER_CNT_W-1:0]           = mon_lo_q[m];
            rd_mon[LIMIT_HI_LSB+:METER_CNT_W] = mon_hi_q[m];
          end
          default: begin
            rd_mon[METER_CNT_W-1:0] = mon_stat_i.count[m];
            rd_mon[MON_COUNT_FAIL]  = mon_stat_i.fail[m];
            rd_mon[MON_COUNT_LOST]  = mon_stat_i.lost[m];
          end
        endcase
      end
    end

    for (int r = 0; r < NUM_RAILS; r++) begin
      if (dec_q.index == REG_IDX_W'(r)) begin
        if (dec_q.kind == RK_OPP_REQ) begin
          rd_opp_rail[OPP_W-1:0] = opp_req_q[r];
        end else begin
          rd_opp_rail[OPP_W-1:0]              = dvfs_stat_i.rail[r].cur;
          rd_opp_rail[OPP_STAT_TARGET+:OPP_W] = dvfs_stat_i.rail[r].target;
          rd_opp_rail[OPP_STAT_BUSY]          = dvfs_stat_i.rail[r].busy;
          rd_opp_rail[OPP_STAT_PLL]           = dvfs_stat_i.rail[r].active_pll;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_scalar_q   <= '0;
      rd_pd_stat_q  <= '0;
      rd_clk_cfg_q  <= '0;
      rd_clk_stat_q <= '0;
      rd_mon_q      <= '0;
      rd_opp_rail_q <= '0;
      rd_tables_q   <= '0;
      rd_droop_q    <= '0;
      rd_pcap_q     <= '0;
    end else if (exec) begin
      rd_scalar_q   <= rd_scalar;
      rd_pd_stat_q  <= rd_pd_stat;
      rd_clk_cfg_q  <= rd_clk_cfg;
      rd_clk_stat_q <= rd_clk_stat;
      rd_mon_q      <= rd_mon;
      rd_opp_rail_q <= rd_opp_rail;
      rd_tables_q   <= rd_tables;
      rd_droop_q    <= rd_droop;
      rd_pcap_q     <= rd_pcap;
    end
  end

  // READ MUX, SECOND LEVEL
  always_comb begin
    case (dec_q.kind)
      RK_PD_STAT: read_word = rd_pd_stat_q;
      RK_CLK_CFG: read_word = rd_clk_cfg_q;
      RK_CLK_STAT: read_word = rd_clk_stat_q;
      RK_MON_WINDOW, RK_MON_LIMIT, RK_MON_COUNT: read_word = rd_mon_q;
      RK_OPP_REQ, RK_OPP_STAT: read_word = rd_opp_rail_q;
      RK_PLL_LOCK_TIMEOUT, RK_VREG_TIMEOUT, RK_OPP_VCODE, RK_OPP_PLL, RK_OPP_LIMIT,
      RK_THERM_TRIP, RK_THERM_MAP, RK_THERM_CAP, RK_THERM_STAT, RK_THERM_CFG,
      RK_THERM_RANGE, RK_THERM_STALE, RK_THERM_TEMP, RK_AVS_CTRL, RK_AVS_WIN, RK_AVS_LIMIT,
      RK_CPM_MASK, RK_CPM_TIMEOUT, RK_AVS_STAT:
      read_word = rd_tables_q;
      RK_DROOP_CTRL, RK_DROOP_LIMIT, RK_DROOP_STAT, RK_DROOP_ERR, RK_DROOP_MARGIN, RK_DROOP_CNT:
      read_word = rd_droop_q;
      RK_PCAP_CTRL, RK_PCAP_ERR, RK_PCAP_ENERGY, RK_PCAP_BUDGET, RK_PCAP_STAT, RK_PCAP_EST:
      read_word = rd_pcap_q;
      RK_AON: read_word = aon_rdata_q;
      default: read_word = rd_scalar_q;
    endcase
  end

  // UNIT OUTPUTS
  always_comb begin
    pd_cfg_o.req.valid      = pd_req_valid_q;
    pd_cfg_o.req.power_off  = pd_req_off_q;
    pd_cfg_o.req.exact      = 1'b0;
    pd_cfg_o.req.mask       = pd_req_mask_q;
    pd_cfg_o.rush_limit     = rush_limit_q;
    pd_cfg_o.pwrgood_cnt    = pwrgood_cnt_q;
    pd_cfg_o.sw_timeout_us  = sw_timeout_q;
    pd_cfg_o.deny_backoff   = deny_backoff_q;
    pd_cfg_o.lpi_timeout_us = lpi_timeout_q;
    pd_cfg_o.ret_en         = ret_en_q;
    pd_cfg_o.sram_off       = sram_off_q;

    clk_cfg_o.cfg_we        = clk_we_q;
    clk_cfg_o.cfg_idx       = clk_we_idx_q;
    clk_cfg_o.cfg_src       = clk_we_src_q;
    clk_cfg_o.cfg_div       = clk_we_div_q;
    clk_cfg_o.failover_div  = failover_div_q;

    mon_cfg_o.enable        = clkmon_en_q;
    mon_cfg_o.fail_clr      = fail_clr[NUM_METERS-1:0];
    mon_cfg_o.ref_fail_clr  = fail_clr[NUM_METERS];
    for (int m = 0; m < NUM_METERS; m++) begin
      mon_cfg_o.meter[m].window = mon_window_q[m];
      mon_cfg_o.meter[m].lo     = mon_lo_q[m];
      mon_cfg_o.meter[m].hi     = mon_hi_q[m];
    end

    dvfs_cfg_o.opp_we          = opp_we_q;
    dvfs_cfg_o.lock_timeout_us = lock_timeout;
    dvfs_cfg_o.vreg_timeout_us = vreg_timeout;
    dvfs_cfg_o.table_entry     = opp_table;
    for (int r = 0; r < NUM_RAILS; r++) dvfs_cfg_o.opp_req[r] = opp_req_q[r];
  end

  assign aon_valid_o = aon_valid_q;
  assign aon_req_o   = aon_req_q;
  assign pready_o    = pready_q;
  assign prdata_o    = prdata_q;
  assign pslverr_o   = pslverr_q;

  // PPROT is not decoded. The scheduler's accept flag is not needed because PD_ERR reports a rejection.
  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, pd_stat_i.rsp.accepted};

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(ReadyOnlyInAccess_A, pready_o |-> psel_i && penable_i, clk_i, rst_ni)
  `SHP_ASSERT(ReadyOneCycle_A, pready_o |=> !pready_o, clk_i, rst_ni)
  `SHP_ASSERT(ErrOnlyWithReady_A, pslverr_o |-> pready_o, clk_i, rst_ni)
  `SHP_ASSERT(PdReqHeld_A,
              pd_cfg_o.req.valid && !pd_stat_i.rsp.done |=> pd_cfg_o.req.valid && $stable
              (pd_cfg_o.req.mask) && $stable(pd_cfg_o.req.power_off), clk_i, rst_ni)
  `SHP_ASSERT(AonReqHeld_A, aon_valid_o && !aon_done_i |=> aon_valid_o && $stable(aon_req_o),
              clk_i, rst_ni)
  `SHP_ASSERT(ClkWeOneCycle_A, clk_cfg_o.cfg_we |=> !clk_cfg_o.cfg_we, clk_i, rst_ni)
  `SHP_ASSERT(
      ClkWeLegal_A,
      clk_cfg_o.cfg_we |-> clk_cfg_o.cfg_div != '0 && clk_cfg_o.cfg_div <= DIV_MAX && rail_owns_src(
      rail_e'(CLK_RAIL[clk_cfg_o.cfg_idx]), clk_cfg_o.cfg_src), clk_i, rst_ni)
  `SHP_ASSERT(RushLimitLegal_A, pd_cfg_o.rush_limit <= RUSH_LIMIT_MAX, clk_i, rst_ni)
  `SHP_ASSERT(LockNeverClears_A, ($past(lock_q) & ~lock_q) == '0, clk_i, rst_ni)
  `SHP_ASSERT(ApbAddrStable_A, psel_i && penable_i && !pready_o |=> $stable(paddr_i) && $stable
                               (pwrite_i), clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(PreadyKnown_A, pready_o, clk_i, rst_ni)

endmodule
