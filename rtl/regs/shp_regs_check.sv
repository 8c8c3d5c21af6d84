// Refusal of a captured APB transfer: map, strobes, access, lock groups and written values.
`include "shp_assert.svh"

module shp_regs_check
  import shp_pkg::*;
  import shp_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // CAPTURED TRANSFER
    input reg_dec_t                  dec_i,
    input logic                      write_i,
    input logic                      strobe_ok_i,
    input logic     [APB_DATA_W-1:0] wdata_i,

    // STATE THE CHECKS READ
    input logic       [ NUM_LOCKS-1:0] lock_i,
    input logic       [NUM_METERS-1:0] meter_en_i,
    input avs_cfg_t                    avs_cfg_i,
    input droop_cfg_t                  droop_cfg_i,
    input pcap_cfg_t                   pcap_cfg_i,

    output logic err_o  // the transfer ends with PSLVERR
);

  // Longest windows whose count stays below the saturated value for the fastest legal clock
  // of the meter: the pre-divided RO at 1.5 GHz, every other clock at 450 MHz
  localparam logic [METER_CNT_W-1:0] MON_WINDOW_MAX_RO = 16'd4368;
  localparam logic [METER_CNT_W-1:0] MON_WINDOW_MAX = 16'd14562;
  localparam int unsigned METER_RO = 0;

  // CLOCK SELECTS
  logic                 index_clk_ok;
  rail_e                slice_rail;
  clk_src_e             wr_src;
  logic     [DIV_W-1:0] wr_div;
  logic                 div_bad;
  logic                 src_bad;

  assign wr_src = clk_src_e'(wdata_i[SRC_W-1:0]);
  assign wr_div = wdata_i[CLK_CFG_DIV_LSB+:DIV_W];

  always_comb begin
    index_clk_ok = dec_i.index < REG_IDX_W'(NUM_CLOCKS);
    slice_rail   = index_clk_ok ? rail_e'(CLK_RAIL[dec_i.index]) : RAIL_SOC;
    div_bad      = (wr_div == '0) || (wr_div > DIV_MAX);
    src_bad      = !rail_owns_src(slice_rail, wr_src);
  end

  // METER SETTINGS
  logic meter_on;
  logic window_bad;

  always_comb begin
    meter_on   = 1'b0;
    window_bad = 1'b0;
    for (int m = 0; m < NUM_METERS; m++) begin
      if (dec_i.index == REG_IDX_W'(m)) begin
        meter_on = meter_en_i[m];
        if (m == METER_RO) begin
          window_bad = wdata_i[METER_CNT_W-1:0] > MON_WINDOW_MAX_RO;
        end else begin
          window_bad = wdata_i[METER_CNT_W-1:0] > MON_WINDOW_MAX;
        end
      end
    end
  end

  // LOCK GROUPS
  logic locked;
  logic avs_ctrl_kept;
  logic droop_ctrl_kept;
  logic lock_bad;

  // A locked AVS_CTRL still takes a write that keeps PERIOD, DOWN_COUNT and STEP_UP and sets no
  // clear EN, so firmware can stop the loop or restart one that a regulator timeout stopped.
  always_comb begin
    avs_ctrl_kept = 1'b0;
    for (int r = 0; r < NUM_AVS_RAILS; r++) begin
      if (dec_i.index == REG_IDX_W'(r)) begin
        avs_ctrl_kept = wdata_i[AVS_PERIOD_LSB+:AVS_PERIOD_W] == avs_cfg_i.rail[r].period_us
                        && wdata_i[AVS_DOWN_COUNT_LSB+:AVS_COUNT_W] == avs_cfg_i.rail[r].down_count
                        && wdata_i[AVS_STEP_UP_LSB+:AVS_STEP_W] == avs_cfg_i.rail[r].step_up
                        && (avs_cfg_i.rail[r].en || !wdata_i[AVS_EN_BIT]);
      end
    end

    // Likewise a locked DROOP_CTRL takes a write that keeps HOLD and STEP and sets no clear EN
    // bit, so firmware can always give the rate back from a stuck detector.
    droop_ctrl_kept = wdata_i[DROOP_HOLD_LSB+:DROOP_HOLD_W] == droop_cfg_i.hold
                      && wdata_i[DROOP_STEP_LSB+:DROOP_STEP_W] == droop_cfg_i.step
                      && (wdata_i[NUM_CLUSTERS-1:0] & ~droop_cfg_i.en) == '0;

    locked = |(dec_i.lock_group & lock_i);
    case (dec_i.kind)
      RK_AVS_CTRL: lock_bad = locked && !avs_ctrl_kept;
      RK_DROOP_CTRL: lock_bad = locked && !droop_ctrl_kept;
      default: lock_bad = locked;
    endcase
  end

  // REFUSED VALUES
  logic avs_ctrl_bad;
  logic avs_win_bad;
  logic pcap_ctrl_bad;
  logic value_bad;

  always_comb begin
    avs_ctrl_bad = wdata_i[AVS_PERIOD_LSB+:AVS_PERIOD_W] == '0
                   || wdata_i[AVS_DOWN_COUNT_LSB+:AVS_COUNT_W] == '0
                   || wdata_i[AVS_STEP_UP_LSB+:AVS_STEP_W] == '0;
    avs_win_bad  = wdata_i[CPM_CODE_W-1:0] >= wdata_i[AVS_LO_LSB+:CPM_CODE_W]
                   || wdata_i[AVS_LO_LSB+:CPM_CODE_W] >= wdata_i[AVS_HI_LSB+:CPM_CODE_W];
    pcap_ctrl_bad = wdata_i[PCAP_PERIOD_LSB+:PCAP_PERIOD_W] == '0
                    || wdata_i[PCAP_RELEASE_LSB+:PCAP_RUN_W] == '0
                    || wdata_i[PCAP_HYST_LSB+:PCAP_HYST_W] == '0
                    || wdata_i[PCAP_TIMEOUT_LSB+:PCAP_TIMEOUT_W] == '0;

    value_bad = 1'b0;
    case (dec_i.kind)
      RK_CLK_CFG: value_bad = div_bad || src_bad;
      RK_FAILOVER_DIV: value_bad = (wdata_i[DIV_W-1:0] == '0) || (wdata_i > APB_DATA_W'(DIV_MAX));
      RK_RUSH_LIMIT: value_bad = wdata_i > APB_DATA_W'(RUSH_LIMIT_MAX);
      RK_OPP_REQ: value_bad = wdata_i > APB_DATA_W'(NUM_OPPS - 1);
      RK_MON_WINDOW: value_bad = meter_on || window_bad;
      RK_MON_LIMIT: value_bad = meter_on;
      RK_AVS_CTRL: value_bad = avs_ctrl_bad;
      RK_AVS_WIN: value_bad = avs_win_bad;
      RK_DROOP_CTRL: value_bad = wdata_i[DROOP_STEP_LSB+:DROOP_STEP_W] < DROOP_STEP_MIN;
      RK_DROOP_LIMIT: value_bad = wdata_i[CNT_W-1:0] == '0;
      RK_PCAP_CTRL: value_bad = pcap_ctrl_bad;
      default: value_bad = 1'b0;
    endcase
  end

  // VERDICT
  always_comb begin
    err_o = 1'b0;
    if (dec_i.kind == RK_NONE) begin
      err_o = 1'b1;
    end else if (write_i) begin
      err_o = !strobe_ok_i || dec_i.read_only || lock_bad || value_bad;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Settings that the AVS and droop locks hold: everything but the EN bits, which may still be
  // cleared, and the one-cycle pulses
  avs_cfg_t                       avs_held;
  logic       [NUM_AVS_RAILS-1:0] avs_en;
  droop_cfg_t                     droop_held;

  always_comb begin
    avs_held         = avs_cfg_i;
    avs_held.ctrl_we = '0;
    for (int r = 0; r < NUM_AVS_RAILS; r++) begin
      avs_en[r]           = avs_cfg_i.rail[r].en;
      avs_held.rail[r].en = 1'b0;
    end
    droop_held            = droop_cfg_i;
    droop_held.en         = '0;
    droop_held.evt_irq_en = 1'b0;
    droop_held.cnt_clr    = '0;
  end
`endif

  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(UnmappedRefused_A, dec_i.kind == RK_NONE |-> err_o, clk_i, rst_ni)
  `SHP_ASSERT(ReadNeverLocked_A, !write_i && dec_i.kind != RK_NONE |-> !err_o, clk_i, rst_ni)
  `SHP_ASSERT(AvsLockHolds_A, lock_i[LOCK_AVS] |=> $stable(avs_held) && (avs_en & ~$past(avs_en)
                              ) == '0, clk_i, rst_ni)
  `SHP_ASSERT(DroopLockHolds_A, lock_i[LOCK_DROOP] |=> $stable(droop_held)
                                && (droop_cfg_i.en & ~$past(droop_cfg_i.en)) == '0, clk_i, rst_ni)
  `SHP_ASSERT(PcapLockHolds_A, lock_i[LOCK_PCAP] |=> $stable(pcap_cfg_i), clk_i, rst_ni)

endmodule
