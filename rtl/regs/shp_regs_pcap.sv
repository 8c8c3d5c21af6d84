// Power-capping registers of the register block: settings, energies, budgets, status and errors.
`include "shp_assert.svh"

module shp_regs_pcap
  import shp_pkg::*;
  import shp_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // REGISTER ACCESS
    input  logic                       write_i,  // one cycle, checks passed
    input  reg_kind_e                  kind_i,
    input  logic      [ REG_IDX_W-1:0] index_i,
    input  logic      [APB_DATA_W-1:0] wdata_i,
    output logic      [APB_DATA_W-1:0] rdata_o,  // the register named by kind_i and index_i

    // POWER-CAPPING UNIT
    output pcap_cfg_t  pcap_cfg_o,
    input  pcap_stat_t pcap_stat_i,

    output logic irq_evt_o  // one cycle, registered like the other interrupt events
);

  localparam int unsigned ERR_TIMEOUT_LSB = 8;
  localparam int unsigned ERR_OVERRUN_LSB = 16;
  localparam int unsigned ERR_W = 3 * NUM_CLUSTERS;
  localparam int unsigned STAT_RUN_LSB = 4;
  localparam int unsigned STAT_BUSY_BIT = 8;

  // CONTROL
  cl_vec_t                      en_q;
  logic    [ PCAP_PERIOD_W-1:0] period_q;
  logic    [    PCAP_RUN_W-1:0] release_q;
  logic    [   PCAP_HYST_W-1:0] hyst_q;
  logic    [PCAP_TIMEOUT_W-1:0] timeout_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q      <= '0;
      period_q  <= PCAP_PERIOD_RESET;
      release_q <= PCAP_RELEASE_RESET;
      hyst_q    <= PCAP_HYST_RESET;
      timeout_q <= PCAP_TIMEOUT_RESET;
    end else if (write_i && kind_i == RK_PCAP_CTRL) begin
      en_q      <= wdata_i[NUM_CLUSTERS-1:0];
      period_q  <= wdata_i[PCAP_PERIOD_LSB+:PCAP_PERIOD_W];
      release_q <= wdata_i[PCAP_RELEASE_LSB+:PCAP_RUN_W];
      hyst_q    <= wdata_i[PCAP_HYST_LSB+:PCAP_HYST_W];
      timeout_q <= wdata_i[PCAP_TIMEOUT_LSB+:PCAP_TIMEOUT_W];
    end
  end

  // ENERGIES AND BUDGETS
  logic [PCAP_ENERGY_W-1:0] energy_q[NUM_OPPS];
  logic [   PCAP_EST_W-1:0] budget_q[NUM_CLUSTERS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < NUM_OPPS; e++) energy_q[e] <= PCAP_ENERGY_RESET;
      for (int n = 0; n < NUM_CLUSTERS; n++) budget_q[n] <= PCAP_BUDGET_RESET;
    end else if (write_i) begin
      for (int e = 0; e < NUM_OPPS; e++) begin
        if (kind_i == RK_PCAP_ENERGY && index_i == REG_IDX_W'(e)) begin
          energy_q[e] <= wdata_i[PCAP_ENERGY_W-1:0];
        end
      end
      for (int n = 0; n < NUM_CLUSTERS; n++) begin
        if (kind_i == RK_PCAP_BUDGET && index_i == REG_IDX_W'(n)) begin
          budget_q[n] <= wdata_i[PCAP_EST_W-1:0];
        end
      end
    end
  end

  // ERROR FLAGS AND INTERRUPT EVENT
  logic [ERR_W-1:0] err_evt_q;  // OVERRUN, TIMEOUT, CEILING from the top bit down
  logic [ERR_W-1:0] err_q;
  logic             clear_err;

  assign clear_err = write_i && kind_i == RK_PCAP_ERR;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_evt_q <= '0;
      err_q     <= '0;
    end else begin
      for (int n = 0; n < NUM_CLUSTERS; n++) begin
        err_evt_q[n]                 <= pcap_stat_i.err_evt[n].ceiling;
        err_evt_q[ERR_TIMEOUT_LSB+n] <= pcap_stat_i.err_evt[n].timeout;
        err_evt_q[ERR_OVERRUN_LSB+n] <= pcap_stat_i.err_evt[n].overrun;
      end
      err_q <= (err_q & ~(clear_err ? wdata_i[ERR_W-1:0] : '0)) | err_evt_q;
    end
  end

  assign irq_evt_o = |err_evt_q;

  // READ
  always_comb begin
    rdata_o = '0;
    case (kind_i)
      RK_PCAP_CTRL: begin
        rdata_o[NUM_CLUSTERS-1:0]                 = en_q;
        rdata_o[PCAP_PERIOD_LSB+:PCAP_PERIOD_W]   = period_q;
        rdata_o[PCAP_RELEASE_LSB+:PCAP_RUN_W]     = release_q;
        rdata_o[PCAP_HYST_LSB+:PCAP_HYST_W]       = hyst_q;
        rdata_o[PCAP_TIMEOUT_LSB+:PCAP_TIMEOUT_W] = timeout_q;
      end
      RK_PCAP_ERR: rdata_o[ERR_W-1:0] = err_q;
      RK_PCAP_ENERGY: begin
        for (int e = 0; e < NUM_OPPS; e++) begin
          if (index_i == REG_IDX_W'(e)) rdata_o[PCAP_ENERGY_W-1:0] = energy_q[e];
        end
      end
      RK_PCAP_BUDGET, RK_PCAP_STAT, RK_PCAP_EST: begin
        for (int n = 0; n < NUM_CLUSTERS; n++) begin
          if (index_i == REG_IDX_W'(n)) begin
            case (kind_i)
              RK_PCAP_BUDGET: rdata_o[PCAP_EST_W-1:0] = budget_q[n];
              RK_PCAP_STAT: begin
                rdata_o[PCAP_LEVEL_W-1:0]         = pcap_stat_i.cl[n].level;
                rdata_o[STAT_RUN_LSB+:PCAP_RUN_W] = pcap_stat_i.cl[n].run;
                rdata_o[STAT_BUSY_BIT]            = pcap_stat_i.cl[n].busy;
              end
              default:        rdata_o[PCAP_EST_W-1:0] = pcap_stat_i.estimate[n];
            endcase
          end
        end
      end
      default:     rdata_o = '0;
    endcase
  end

  // UNIT OUTPUTS
  always_comb begin
    pcap_cfg_o.en            = en_q;
    pcap_cfg_o.period_us     = period_q;
    pcap_cfg_o.release_count = release_q;
    pcap_cfg_o.hyst          = hyst_q;
    pcap_cfg_o.timeout_us    = timeout_q;
    for (int e = 0; e < NUM_OPPS; e++) pcap_cfg_o.energy[e] = energy_q[e];
    for (int n = 0; n < NUM_CLUSTERS; n++) pcap_cfg_o.budget[n] = budget_q[n];
  end

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(PeriodLegal_A, pcap_cfg_o.period_us != '0, clk_i, rst_ni)
  `SHP_ASSERT(ReleaseLegal_A, pcap_cfg_o.release_count != '0, clk_i, rst_ni)
  `SHP_ASSERT(HystLegal_A, pcap_cfg_o.hyst != '0, clk_i, rst_ni)
  `SHP_ASSERT(TimeoutLegal_A, pcap_cfg_o.timeout_us != '0, clk_i, rst_ni)
  `SHP_ASSERT(ErrSetWins_A, (|err_evt_q) |=> (err_q & $past(err_evt_q)) == $past(err_evt_q), clk_i,
              rst_ni)
  `SHP_ASSERT(ErrOnlyByEventOrClear_A, (err_q & ~$past(err_q)) == ($past(err_evt_q) & ~$past(err_q)
              ), clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(IrqEvtKnown_A, irq_evt_o, clk_i, rst_ni)

endmodule
