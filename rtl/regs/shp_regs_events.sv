// Event flags, interrupt status and the interrupt line of the register block.
`include "shp_assert.svh"

module shp_regs_events
  import shp_pkg::*;
  import shp_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // UNIT EVENTS
    input dom_vec_t                        pd_done_evt_i,
    input logic                            pd_err_evt_i,
    input pd_err_evt_t                     pd_err_i,
    input dom_vec_t                        pd_deny_evt_i,
    input dom_vec_t                        pd_timeout_evt_i,
    input req_src_e    [  NUM_DOMAINS-1:0] pd_dom_src_i,
    input logic                            chain_err_evt_i,
    input logic        [    DOM_IDX_W-1:0] chain_err_dom_i,
    input dom_vec_t                        lpi_timeout_evt_i,
    input dom_vec_t                        lpi_forced_evt_i,
    input logic        [NUM_FAIL_BITS-1:0] mon_fail_evt_i,
    input logic        [    NUM_RAILS-1:0] dvfs_done_evt_i,
    input logic        [    NUM_RAILS-1:0] dvfs_err_evt_i,
    input dvfs_err_t   [    NUM_RAILS-1:0] dvfs_err_i,
    input logic                            therm_warn_evt_i,
    input logic                            therm_crit_evt_i,
    input logic                            therm_fault_evt_i,
    input logic                            aon_irq_evt_i,
    input avs_err_t    [NUM_AVS_RAILS-1:0] avs_err_evt_i,
    input logic                            droop_evt_i,
    input logic                            pcap_evt_i,

    // REGISTER WRITE
    input logic                       write_i,  // one cycle
    input reg_kind_e                  kind_i,
    input logic      [APB_DATA_W-1:0] wdata_i,

    // READ BACK
    output logic     [ NUM_IRQ-1:0] irq_status_o,
    output logic     [ NUM_IRQ-1:0] irq_enable_o,
    output dom_vec_t                     pd_done_o,
    output logic     [   APB_DATA_W-1:0] pd_err_o,
    output dom_vec_t                     lpi_err_o,
    output dom_vec_t                     lpi_forced_o,
    output logic     [NUM_FAIL_BITS-1:0] clk_fail_o,
    output logic     [   APB_DATA_W-1:0] dvfs_err_o,
    output logic     [    NUM_RAILS-1:0] dvfs_done_o,
    output logic     [   APB_DATA_W-1:0] avs_err_o,

    output logic [NUM_FAIL_BITS-1:0] fail_clr_o,
    output logic                     irq_o
);

  localparam int unsigned DVFS_ERR_STRIDE = 4;
  localparam int unsigned DVFS_ERR_SWITCH = 12;  // SWITCH_TIMEOUT of rail r at 12 + r
  localparam int unsigned AVS_ERR_STRIDE = 4;
  localparam int unsigned AVS_ERR_W = NUM_AVS_RAILS * AVS_ERR_STRIDE;

  // PD_ERR word layout
  localparam int unsigned PD_ERR_DEP = 0;
  localparam int unsigned PD_ERR_STATE = 1;
  localparam int unsigned PD_ERR_DENY = 2;
  localparam int unsigned PD_ERR_TIMEOUT = 3;
  localparam int unsigned PD_ERR_CHAIN = 4;
  localparam int unsigned PD_ERR_TRIM = 5;
  localparam int unsigned PD_ERR_FLAGS = 6;
  localparam int unsigned PD_ERR_SRC = 8;
  localparam int unsigned PD_ERR_DOMAIN = 16;

  // INPUT STAGE
  logic                            sched_evt_q;
  pd_err_evt_t                     sched_err_q;
  dom_vec_t                        deny_evt_q;
  dom_vec_t                        timeout_evt_q;
  req_src_e    [  NUM_DOMAINS-1:0] dom_src_q;
  logic                            chain_evt_q;
  logic        [    DOM_IDX_W-1:0] chain_dom_q;
  dom_vec_t                        done_evt_q;
  dom_vec_t                        lpi_timeout_evt_q;
  dom_vec_t                        lpi_forced_evt_q;
  logic        [NUM_FAIL_BITS-1:0] mon_fail_evt_q;
  logic        [    NUM_RAILS-1:0] dvfs_done_evt_q;
  logic        [    NUM_RAILS-1:0] dvfs_err_evt_q;
  dvfs_err_t   [    NUM_RAILS-1:0] dvfs_err_q;
  logic                            warn_evt_q;
  logic                            crit_evt_q;
  logic                            fault_evt_q;
  logic                            aon_evt_q;
  avs_err_t    [NUM_AVS_RAILS-1:0] avs_evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_evt_q       <= 1'b0;
      sched_err_q       <= '0;
      deny_evt_q        <= '0;
      timeout_evt_q     <= '0;
      dom_src_q         <= '0;
      chain_evt_q       <= 1'b0;
      chain_dom_q       <= '0;
      done_evt_q        <= '0;
      lpi_timeout_evt_q <= '0;
      lpi_forced_evt_q  <= '0;
      mon_fail_evt_q    <= '0;
      dvfs_done_evt_q   <= '0;
      dvfs_err_evt_q    <= '0;
      dvfs_err_q        <= '0;
      warn_evt_q        <= 1'b0;
      crit_evt_q        <= 1'b0;
      fault_evt_q       <= 1'b0;
      aon_evt_q         <= 1'b0;
      avs_evt_q         <= '0;
    end else begin
      sched_evt_q       <= pd_err_evt_i;
      sched_err_q       <= pd_err_i;
      deny_evt_q        <= pd_deny_evt_i;
      timeout_evt_q     <= pd_timeout_evt_i;
      dom_src_q         <= pd_dom_src_i;
      chain_evt_q       <= chain_err_evt_i;
      chain_dom_q       <= chain_err_dom_i;
      done_evt_q        <= pd_done_evt_i;
      lpi_timeout_evt_q <= lpi_timeout_evt_i;
      lpi_forced_evt_q  <= lpi_forced_evt_i;
      mon_fail_evt_q    <= mon_fail_evt_i;
      dvfs_done_evt_q   <= dvfs_done_evt_i;
      dvfs_err_evt_q    <= dvfs_err_evt_i;
      dvfs_err_q        <= dvfs_err_i;
      warn_evt_q        <= therm_warn_evt_i;
      crit_evt_q        <= therm_crit_evt_i;
      fault_evt_q       <= therm_fault_evt_i;
      aon_evt_q         <= aon_irq_evt_i;
      avs_evt_q         <= avs_err_evt_i;
    end
  end

  // WRITE STROBES
  logic clear_irq;
  logic write_enable;
  logic clear_pd_done;
  logic clear_pd_err;
  logic clear_lpi_err;
  logic clear_lpi_forced;
  logic clear_clk_fail;
  logic clear_dvfs_err;
  logic clear_dvfs_done;
  logic clear_avs_err;

  assign clear_irq        = write_i && (kind_i == RK_IRQ_STATUS);
  assign write_enable     = write_i && (kind_i == RK_IRQ_ENABLE);
  assign clear_pd_done    = write_i && (kind_i == RK_PD_DONE);
  assign clear_pd_err     = write_i && (kind_i == RK_PD_ERR);
  assign clear_lpi_err    = write_i && (kind_i == RK_LPI_ERR);
  assign clear_lpi_forced = write_i && (kind_i == RK_LPI_FORCED);
  assign clear_clk_fail   = write_i && (kind_i == RK_CLK_FAIL);
  assign clear_dvfs_err   = write_i && (kind_i == RK_DVFS_ERR);
  assign clear_dvfs_done  = write_i && (kind_i == RK_DVFS_DONE);
  assign clear_avs_err    = write_i && (kind_i == RK_AVS_ERR);

  // PD_ERR
  dom_vec_t                 ctl_evt;
  logic     [DOM_IDX_W-1:0] ctl_domain;
  req_src_e                 ctl_src;
  req_src_e                 chain_src;

  assign ctl_evt = deny_evt_q | timeout_evt_q;

  // Lowest domain with an event, and the source that last moved its target
  always_comb begin
    ctl_domain = '0;
    ctl_src    = REQ_FW;
    for (int d = NUM_DOMAINS - 1; d >= 0; d--) begin
      if (ctl_evt[d]) begin
        ctl_domain = DOM_IDX_W'(d);
        ctl_src    = dom_src_q[d];
      end
    end
  end

  always_comb begin
    chain_src = REQ_FW;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (chain_dom_q == DOM_IDX_W'(d)) chain_src = dom_src_q[d];
    end
  end

  logic     [PD_ERR_FLAGS-1:0] pd_err_flags_d;
  logic     [PD_ERR_FLAGS-1:0] pd_err_flags_q;
  logic     [PD_ERR_FLAGS-1:0] pd_err_set;
  req_src_e                    pd_err_src_q;
  logic     [   DOM_IDX_W-1:0] pd_err_domain_q;

  always_comb begin
    pd_err_set = '0;
    if (sched_evt_q) begin
      pd_err_set[PD_ERR_DEP]     = sched_err_q.dep;
      pd_err_set[PD_ERR_STATE]   = sched_err_q.state;
      pd_err_set[PD_ERR_DENY]    = sched_err_q.deny;
      pd_err_set[PD_ERR_TIMEOUT] = sched_err_q.timeout;
      pd_err_set[PD_ERR_TRIM]    = sched_err_q.trim;
    end
    pd_err_set[PD_ERR_DENY]    = pd_err_set[PD_ERR_DENY] | (|deny_evt_q);
    pd_err_set[PD_ERR_TIMEOUT] = pd_err_set[PD_ERR_TIMEOUT] | (|timeout_evt_q);
    pd_err_set[PD_ERR_CHAIN]   = chain_evt_q;

    pd_err_flags_d = pd_err_flags_q;
    if (clear_pd_err) pd_err_flags_d = pd_err_flags_d & ~wdata_i[PD_ERR_FLAGS-1:0];
    pd_err_flags_d = pd_err_flags_d | pd_err_set;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pd_err_flags_q  <= '0;
      pd_err_src_q    <= REQ_FW;
      pd_err_domain_q <= '0;
    end else begin
      pd_err_flags_q <= pd_err_flags_d;
      if (sched_evt_q) begin
        pd_err_src_q    <= sched_err_q.src;
        pd_err_domain_q <= sched_err_q.domain;
      end else if (|ctl_evt) begin
        pd_err_src_q    <= ctl_src;
        pd_err_domain_q <= ctl_domain;
      end else if (chain_evt_q) begin
        pd_err_src_q    <= chain_src;
        pd_err_domain_q <= chain_dom_q;
      end
    end
  end

  always_comb begin
    pd_err_o = '0;
    pd_err_o[PD_ERR_FLAGS-1:0] = pd_err_flags_q;
    pd_err_o[PD_ERR_SRC+:2] = pd_err_src_q;
    pd_err_o[PD_ERR_DOMAIN+:DOM_IDX_W] = pd_err_domain_q;
  end

  // PER-UNIT FLAGS
  dom_vec_t                     pd_done_q;
  dom_vec_t                     lpi_err_q;
  dom_vec_t                     lpi_forced_q;
  logic     [NUM_FAIL_BITS-1:0] clk_fail_q;
  logic     [    NUM_RAILS-1:0] dvfs_done_q;
  logic     [   APB_DATA_W-1:0] dvfs_err_set;
  logic     [   APB_DATA_W-1:0] dvfs_err_mask;

  always_comb begin
    dvfs_err_set  = '0;
    dvfs_err_mask = '0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      dvfs_err_mask[r*DVFS_ERR_STRIDE+:4] = 4'b1111;
      dvfs_err_mask[DVFS_ERR_SWITCH+r]    = 1'b1;
      if (dvfs_err_evt_q[r]) begin
        dvfs_err_set[DVFS_ERR_SWITCH+r]   = dvfs_err_q[r].switch_timeout;
        dvfs_err_set[r*DVFS_ERR_STRIDE+0] = dvfs_err_q[r].lock_timeout;
        dvfs_err_set[r*DVFS_ERR_STRIDE+1] = dvfs_err_q[r].lock_lost;
        dvfs_err_set[r*DVFS_ERR_STRIDE+2] = dvfs_err_q[r].vreg_timeout;
        dvfs_err_set[r*DVFS_ERR_STRIDE+3] = dvfs_err_q[r].refused;
      end
    end
  end

  logic [APB_DATA_W-1:0] dvfs_err_flags_q;

  // AVS_ERR keeps the order CRIT, CEILING, CPM_TIMEOUT, VREG_TIMEOUT from bit 4 r up
  logic [ AVS_ERR_W-1:0] avs_err_set;
  logic [ AVS_ERR_W-1:0] avs_err_q;

  always_comb begin
    for (int r = 0; r < NUM_AVS_RAILS; r++) begin
      avs_err_set[r*AVS_ERR_STRIDE+0] = avs_evt_q[r].crit;
      avs_err_set[r*AVS_ERR_STRIDE+1] = avs_evt_q[r].ceiling;
      avs_err_set[r*AVS_ERR_STRIDE+2] = avs_evt_q[r].cpm_timeout;
      avs_err_set[r*AVS_ERR_STRIDE+3] = avs_evt_q[r].vreg_timeout;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pd_done_q        <= '0;
      lpi_err_q        <= '0;
      lpi_forced_q     <= '0;
      clk_fail_q       <= '0;
      dvfs_done_q      <= '0;
      dvfs_err_flags_q <= '0;
      avs_err_q        <= '0;
    end else begin
      pd_done_q <= (pd_done_q & ~(clear_pd_done ? wdata_i[NUM_DOMAINS-1:0] : '0)) | done_evt_q;
      lpi_err_q <= (lpi_err_q & ~(clear_lpi_err ? wdata_i[NUM_DOMAINS-1:0] : '0))
                   | lpi_timeout_evt_q;
      lpi_forced_q <= (lpi_forced_q & ~(clear_lpi_forced ? wdata_i[NUM_DOMAINS-1:0] : '0))
                      | lpi_forced_evt_q;
      clk_fail_q <= (clk_fail_q & ~(clear_clk_fail ? wdata_i[NUM_FAIL_BITS-1:0] : '0))
                    | mon_fail_evt_q;
      dvfs_done_q <= (dvfs_done_q & ~(clear_dvfs_done ? wdata_i[NUM_RAILS-1:0] : '0))
                     | dvfs_done_evt_q;
      dvfs_err_flags_q <= ((dvfs_err_flags_q & ~(clear_dvfs_err ? wdata_i : '0))
                           | dvfs_err_set) & dvfs_err_mask;
      avs_err_q <= (avs_err_q & ~(clear_avs_err ? wdata_i[AVS_ERR_W-1:0] : '0)) | avs_err_set;
    end
  end

  // INTERRUPT STATUS
  logic [NUM_IRQ-1:0] irq_set;
  logic [NUM_IRQ-1:0] irq_status_q;
  logic [NUM_IRQ-1:0] irq_enable_q;
  logic                    irq_q;

  always_comb begin
    irq_set                  = '0;
    irq_set[IRQ_PD_DONE]     = |done_evt_q;
    irq_set[IRQ_PD_ERR]      = sched_evt_q | (|ctl_evt) | chain_evt_q;
    irq_set[IRQ_LPI_ERR]     = |lpi_timeout_evt_q;
    irq_set[IRQ_CLK_FAIL]    = |mon_fail_evt_q;
    irq_set[IRQ_DVFS_DONE]   = |dvfs_done_evt_q;
    irq_set[IRQ_DVFS_ERR]    = |dvfs_err_evt_q;
    irq_set[IRQ_THERM_WARN]  = warn_evt_q;
    irq_set[IRQ_THERM_CRIT]  = crit_evt_q;
    irq_set[IRQ_THERM_FAULT] = fault_evt_q;
    irq_set[IRQ_SYS_MODE]    = aon_evt_q;
    irq_set[IRQ_AVS]         = |avs_err_set;
    irq_set[IRQ_DROOP]       = droop_evt_i;
    irq_set[IRQ_PCAP]        = pcap_evt_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~(clear_irq ? wdata_i[NUM_IRQ-1:0] : '0)) | irq_set;
      if (write_enable) irq_enable_q <= wdata_i[NUM_IRQ-1:0];
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  // METER FAILURE CLEAR
  logic [NUM_FAIL_BITS-1:0] fail_clr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_clr_q <= '0;
    end else begin
      fail_clr_q <= clear_clk_fail ? wdata_i[NUM_FAIL_BITS-1:0] : '0;
    end
  end

  // OUTPUTS
  assign irq_status_o = irq_status_q;
  assign irq_enable_o = irq_enable_q;
  assign pd_done_o    = pd_done_q;
  assign lpi_err_o    = lpi_err_q;
  assign lpi_forced_o = lpi_forced_q;
  assign clk_fail_o   = clk_fail_q;
  assign dvfs_err_o   = dvfs_err_flags_q;
  assign dvfs_done_o  = dvfs_done_q;
  assign avs_err_o    = APB_DATA_W'(avs_err_q);
  assign fail_clr_o   = fail_clr_q;
  assign irq_o        = irq_q;

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(IrqFollowsStatus_A, irq_o == $past(|(irq_status_q & irq_enable_q)), clk_i, rst_ni)
  `SHP_ASSERT(FailClrOnlyOnWrite_A, |fail_clr_o |-> $past(clear_clk_fail), clk_i, rst_ni)
  `SHP_ASSERT(EventSetsStatus_A,
              (|irq_set) |=> ((irq_status_q & $past(irq_set)) == $past(irq_set)), clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(IrqKnown_A, irq_o, clk_i, rst_ni)
  `SHP_ASSERT(AvsErrSetWins_A, (|avs_err_set) |=> ((avs_err_q & $past(avs_err_set)) == $past
                               (avs_err_set)), clk_i, rst_ni)

endmodule
