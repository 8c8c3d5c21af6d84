// Droop registers of the register block: stretch settings, margins, counts and stuck flags.
`include "shp_assert.svh"

module shp_regs_droop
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

    // DROOP UNIT
    output droop_cfg_t  droop_cfg_o,
    input  droop_stat_t droop_stat_i,

    output logic irq_evt_o  // one cycle, registered like the other interrupt events
);

  localparam int unsigned STAT_LEVEL_LSB = 8;

  // CONTROL, LIMIT AND MARGINS
  cl_vec_t                    en_q;
  logic                       evt_irq_en_q;
  logic    [DROOP_HOLD_W-1:0] hold_q;
  logic    [DROOP_STEP_W-1:0] step_q;
  logic    [       CNT_W-1:0] limit_q;
  logic    [     VCODE_W-1:0] margin_q     [NUM_CLUSTERS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q         <= '0;
      evt_irq_en_q <= 1'b0;
      hold_q       <= DROOP_HOLD_RESET;
      step_q       <= DROOP_STEP_RESET;
      limit_q      <= DROOP_LIMIT_US_RESET;
      for (int n = 0; n < NUM_CLUSTERS; n++) margin_q[n] <= DROOP_MARGIN_RESET;
    end else if (write_i) begin
      if (kind_i == RK_DROOP_CTRL) begin
        en_q         <= wdata_i[NUM_CLUSTERS-1:0];
        evt_irq_en_q <= wdata_i[DROOP_EVT_IE_BIT];
        hold_q       <= wdata_i[DROOP_HOLD_LSB+:DROOP_HOLD_W];
        step_q       <= wdata_i[DROOP_STEP_LSB+:DROOP_STEP_W];
      end
      if (kind_i == RK_DROOP_LIMIT) limit_q <= wdata_i[CNT_W-1:0];
      for (int n = 0; n < NUM_CLUSTERS; n++) begin
        if (kind_i == RK_DROOP_MARGIN && index_i == REG_IDX_W'(n)) begin
          margin_q[n] <= wdata_i[VCODE_W-1:0];
        end
      end
    end
  end

  // COUNT CLEARS
  // Any write of DROOP_CNT[n] clears the count in the droop unit, whatever the data.
  cl_vec_t cnt_clr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_clr_q <= '0;
    end else begin
      for (int n = 0; n < NUM_CLUSTERS; n++) begin
        cnt_clr_q[n] <= write_i && kind_i == RK_DROOP_CNT && index_i == REG_IDX_W'(n);
      end
    end
  end

  // STUCK FLAGS AND INTERRUPT EVENT
  cl_vec_t stuck_evt_q;
  logic    irq_evt_q;
  cl_vec_t err_q;
  logic    clear_err;

  assign clear_err = write_i && kind_i == RK_DROOP_ERR;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stuck_evt_q <= '0;
      irq_evt_q   <= 1'b0;
      err_q       <= '0;
    end else begin
      stuck_evt_q <= droop_stat_i.stuck_evt;
      irq_evt_q   <= droop_stat_i.irq_evt;
      err_q       <= (err_q & ~(clear_err ? wdata_i[NUM_CLUSTERS-1:0] : '0)) | stuck_evt_q;
    end
  end

  assign irq_evt_o = (|stuck_evt_q) | irq_evt_q;

  // READ
  always_comb begin
    rdata_o = '0;
    case (kind_i)
      RK_DROOP_CTRL: begin
        rdata_o[NUM_CLUSTERS-1:0]             = en_q;
        rdata_o[DROOP_EVT_IE_BIT]             = evt_irq_en_q;
        rdata_o[DROOP_HOLD_LSB+:DROOP_HOLD_W] = hold_q;
        rdata_o[DROOP_STEP_LSB+:DROOP_STEP_W] = step_q;
      end
      RK_DROOP_LIMIT: rdata_o[CNT_W-1:0] = limit_q;
      RK_DROOP_STAT: begin
        rdata_o[NUM_CLUSTERS-1:0]             = droop_stat_i.stretching;
        rdata_o[STAT_LEVEL_LSB+:NUM_CLUSTERS] = droop_stat_i.level;
      end
      RK_DROOP_ERR:   rdata_o[NUM_CLUSTERS-1:0] = err_q;
      RK_DROOP_MARGIN, RK_DROOP_CNT: begin
        for (int n = 0; n < NUM_CLUSTERS; n++) begin
          if (index_i == REG_IDX_W'(n)) begin
            if (kind_i == RK_DROOP_MARGIN) rdata_o[VCODE_W-1:0] = margin_q[n];
            else rdata_o[DROOP_CNT_W-1:0] = droop_stat_i.count[n];
          end
        end
      end
      default:        rdata_o = '0;
    endcase
  end

  // UNIT OUTPUTS
  always_comb begin
    droop_cfg_o.en         = en_q;
    droop_cfg_o.evt_irq_en = evt_irq_en_q;
    droop_cfg_o.hold       = hold_q;
    droop_cfg_o.step       = step_q;
    for (int n = 0; n < NUM_CLUSTERS; n++) droop_cfg_o.margin[n] = margin_q[n];
    droop_cfg_o.limit_us = limit_q;
    droop_cfg_o.cnt_clr  = cnt_clr_q;
  end

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(StepLegal_A, droop_cfg_o.step >= DROOP_STEP_MIN, clk_i, rst_ni)
  `SHP_ASSERT(LimitLegal_A, droop_cfg_o.limit_us != '0, clk_i, rst_ni)
  `SHP_ASSERT(CntClrOneCycle_A, droop_cfg_o.cnt_clr != '0 |=> droop_cfg_o.cnt_clr == '0, clk_i,
              rst_ni)
  `SHP_ASSERT(CntClrOneCluster_A, $onehot0(droop_cfg_o.cnt_clr), clk_i, rst_ni)
  `SHP_ASSERT(StuckSetWins_A,
              (|stuck_evt_q) |=> (err_q & $past(stuck_evt_q)) == $past(stuck_evt_q), clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(IrqEvtKnown_A, irq_evt_o, clk_i, rst_ni)

endmodule
