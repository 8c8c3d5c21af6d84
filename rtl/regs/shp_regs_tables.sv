// OPP tables, DVFS timeouts, thermal and AVS configuration of the register block.
`include "shp_assert.svh"

module shp_regs_tables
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

    // UNITS
    input  therm_stat_t                                   therm_stat_i,
    output opp_entry_t  [    NUM_RAILS-1:0][NUM_OPPS-1:0] opp_table_o,
    output logic        [        CNT_W-1:0]               lock_timeout_o,
    output logic        [        CNT_W-1:0]               vreg_timeout_o,
    output therm_cfg_t                                    therm_cfg_o,
    input  avs_stat_t                                     avs_stat_i,
    input  trim_t       [NUM_AVS_RAILS-1:0]               avs_trim_i,
    output avs_cfg_t                                      avs_cfg_o
);

  // FIELD LAYOUTS AND RESET VALUES
  localparam int unsigned LIMIT_HI_LSB = 16;
  localparam int unsigned OPP_PLL_FBDIV_LSB = 8;
  localparam int unsigned OPP_PLL_POST_LSB = 24;
  localparam int unsigned FBDIV_W = 12;
  localparam int unsigned REFDIV_W = 6;
  localparam int unsigned POSTDIV_W = 3;
  localparam int unsigned TRIP_CRIT_LSB = 12;
  localparam int unsigned TRIP_HYST_LSB = 24;
  localparam int unsigned CAP_STRIDE = 4;
  localparam int unsigned RANGE_HI_LSB = 16;
  localparam int unsigned STAT_CRIT_LSB = 8;
  localparam int unsigned STAT_FAULT_LSB = 16;
  localparam int unsigned MAP_W = NUM_SENSORS * NUM_RAILS;
  localparam int unsigned AVS_MAX_UP_LSB = 8;
  localparam int unsigned AVS_MARGIN_LSB = 8;
  localparam int unsigned AVS_LIVE_LSB = 16;
  localparam int unsigned AVS_BUSY_BIT = 28;
  localparam int unsigned AVS_HOLD_BIT = 29;

  localparam logic [TEMP_W-1:0] TRIP_WARN_RESET = 12'hC00;
  localparam logic [TEMP_W-1:0] TRIP_CRIT_RESET = 12'hE00;
  localparam logic [HYST_W-1:0] TRIP_HYST_RESET = 8'h40;
  localparam logic [OPP_W-1:0] THERM_CAP_RESET = 3'd3;
  localparam logic [TEMP_W-1:0] RANGE_LO_RESET = 12'h000;
  localparam logic [TEMP_W-1:0] RANGE_HI_RESET = 12'hFFF;
  localparam logic [CNT_W-1:0] STALE_US_RESET = 16'd1000;
  localparam logic [1:0] FILTER_SHIFT_RESET = 2'd2;

  // DVFS REGISTERS
  logic     [      CNT_W-1:0] lock_timeout_q;
  logic     [      CNT_W-1:0] vreg_timeout_q;
  logic     [    VCODE_W-1:0] opp_vcode_q    [OPP_TABLE_WORDS];
  pll_cfg_t                   opp_pll_q      [OPP_TABLE_WORDS];
  logic     [METER_CNT_W-1:0] opp_lo_q       [OPP_TABLE_WORDS];
  logic     [METER_CNT_W-1:0] opp_hi_q       [OPP_TABLE_WORDS];

  // Reset contents come from the DVFS table constant, entry e of rail r at word 8 r + e.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_timeout_q <= PLL_LOCK_TIMEOUT_US_RESET;
      vreg_timeout_q <= VREG_TIMEOUT_US_RESET;
      for (int w = 0; w < OPP_TABLE_WORDS; w++) begin
        opp_vcode_q[w] <= shp_dvfs_pkg::OPP_TABLE_RESET[w/NUM_OPPS][w%NUM_OPPS].vcode;
        opp_pll_q[w]   <= shp_dvfs_pkg::OPP_TABLE_RESET[w/NUM_OPPS][w%NUM_OPPS].pll;
        opp_lo_q[w]    <= shp_dvfs_pkg::OPP_TABLE_RESET[w/NUM_OPPS][w%NUM_OPPS].mon_lo;
        opp_hi_q[w]    <= shp_dvfs_pkg::OPP_TABLE_RESET[w/NUM_OPPS][w%NUM_OPPS].mon_hi;
      end
    end else if (write_i) begin
      if (kind_i == RK_PLL_LOCK_TIMEOUT) lock_timeout_q <= wdata_i[CNT_W-1:0];
      if (kind_i == RK_VREG_TIMEOUT) vreg_timeout_q <= wdata_i[CNT_W-1:0];
      for (int w = 0; w < OPP_TABLE_WORDS; w++) begin
        if (index_i == REG_IDX_W'(w)) begin
          if (kind_i == RK_OPP_VCODE) opp_vcode_q[w] <= wdata_i[VCODE_W-1:0];
          if (kind_i == RK_OPP_PLL) begin
            opp_pll_q[w].refdiv  <= wdata_i[REFDIV_W-1:0];
            opp_pll_q[w].fbdiv   <= wdata_i[OPP_PLL_FBDIV_LSB+:FBDIV_W];
            opp_pll_q[w].postdiv <= wdata_i[OPP_PLL_POST_LSB+:POSTDIV_W];
          end
          if (kind_i == RK_OPP_LIMIT) begin
            opp_lo_q[w] <= wdata_i[METER_CNT_W-1:0];
            opp_hi_q[w] <= wdata_i[LIMIT_HI_LSB+:METER_CNT_W];
          end
        end
      end
    end
  end

  // THERMAL REGISTERS
  trip_t              trip_q         [NUM_SENSORS];
  logic  [ MAP_W-1:0] therm_map_q;
  logic  [ OPP_W-1:0] therm_cap_q    [  NUM_RAILS];
  logic  [TEMP_W-1:0] range_lo_q;
  logic  [TEMP_W-1:0] range_hi_q;
  logic  [ CNT_W-1:0] stale_us_q;
  logic  [       1:0] filter_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NUM_SENSORS; s++) begin
        trip_q[s].warn <= TRIP_WARN_RESET;
        trip_q[s].crit <= TRIP_CRIT_RESET;
        trip_q[s].hyst <= TRIP_HYST_RESET;
      end
      therm_map_q <= '1;
      for (int r = 0; r < NUM_RAILS; r++) therm_cap_q[r] <= THERM_CAP_RESET;
      range_lo_q     <= RANGE_LO_RESET;
      range_hi_q     <= RANGE_HI_RESET;
      stale_us_q     <= STALE_US_RESET;
      filter_shift_q <= FILTER_SHIFT_RESET;
    end else if (write_i) begin
      for (int s = 0; s < NUM_SENSORS; s++) begin
        if (kind_i == RK_THERM_TRIP && index_i == REG_IDX_W'(s)) begin
          trip_q[s].warn <= wdata_i[TEMP_W-1:0];
          trip_q[s].crit <= wdata_i[TRIP_CRIT_LSB+:TEMP_W];
          trip_q[s].hyst <= wdata_i[TRIP_HYST_LSB+:HYST_W];
        end
      end
      case (kind_i)
        RK_THERM_MAP: therm_map_q <= wdata_i[MAP_W-1:0];
        RK_THERM_CAP: begin
          for (int r = 0; r < NUM_RAILS; r++) therm_cap_q[r] <= wdata_i[r*CAP_STRIDE+:OPP_W];
        end
        RK_THERM_RANGE: begin
          range_lo_q <= wdata_i[TEMP_W-1:0];
          range_hi_q <= wdata_i[RANGE_HI_LSB+:TEMP_W];
        end
        RK_THERM_STALE: stale_us_q <= wdata_i[CNT_W-1:0];
        RK_THERM_CFG: filter_shift_q <= wdata_i[1:0];
        default: ;
      endcase
    end
  end

  // AVS REGISTERS
  avs_rail_cfg_t                     avs_rail_q    [NUM_AVS_RAILS];
  logic          [     NUM_CPMS-1:0] cpm_mask_q;
  logic          [        CNT_W-1:0] cpm_timeout_q;
  logic          [NUM_AVS_RAILS-1:0] ctrl_we_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < NUM_AVS_RAILS; r++) begin
        avs_rail_q[r] <= '{
            en: 1'b0,
            period_us: AVS_PERIOD_RESET,
            down_count: AVS_DOWN_COUNT_RESET,
            step_up: AVS_STEP_UP_RESET,
            crit: AVS_CRIT_RESET,
            lo: AVS_LO_RESET,
            hi: AVS_HI_RESET,
            max_down: AVS_MAX_DOWN_RESET,
            max_up: AVS_MAX_UP_RESET
        };
      end
      cpm_mask_q    <= '0;
      cpm_timeout_q <= CPM_TIMEOUT_US_RESET;
    end else if (write_i) begin
      for (int r = 0; r < NUM_AVS_RAILS; r++) begin
        if (index_i == REG_IDX_W'(r)) begin
          case (kind_i)
            RK_AVS_CTRL: begin
              avs_rail_q[r].en         <= wdata_i[AVS_EN_BIT];
              avs_rail_q[r].period_us  <= wdata_i[AVS_PERIOD_LSB+:AVS_PERIOD_W];
              avs_rail_q[r].down_count <= wdata_i[AVS_DOWN_COUNT_LSB+:AVS_COUNT_W];
              avs_rail_q[r].step_up    <= wdata_i[AVS_STEP_UP_LSB+:AVS_STEP_W];
            end
            RK_AVS_WIN: begin
              avs_rail_q[r].crit <= wdata_i[CPM_CODE_W-1:0];
              avs_rail_q[r].lo   <= wdata_i[AVS_LO_LSB+:CPM_CODE_W];
              avs_rail_q[r].hi   <= wdata_i[AVS_HI_LSB+:CPM_CODE_W];
            end
            RK_AVS_LIMIT: begin
              avs_rail_q[r].max_down <= wdata_i[TRIM_LIMIT_W-1:0];
              avs_rail_q[r].max_up   <= wdata_i[AVS_MAX_UP_LSB+:TRIM_LIMIT_W];
            end
            default: ;
          endcase
        end
      end
      if (kind_i == RK_CPM_MASK) cpm_mask_q <= wdata_i[NUM_CPMS-1:0];
      if (kind_i == RK_CPM_TIMEOUT) cpm_timeout_q <= wdata_i[CNT_W-1:0];
    end
  end

  // The pulse leaves with the new AVS_CTRL value, so the loop restarts on the written settings.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_we_q <= '0;
    end else begin
      for (int r = 0; r < NUM_AVS_RAILS; r++) begin
        ctrl_we_q[r] <= write_i && kind_i == RK_AVS_CTRL && index_i == REG_IDX_W'(r);
      end
    end
  end

  // READ
  always_comb begin
    rdata_o = '0;
    case (kind_i)
      RK_PLL_LOCK_TIMEOUT: rdata_o[CNT_W-1:0] = lock_timeout_q;
      RK_VREG_TIMEOUT:     rdata_o[CNT_W-1:0] = vreg_timeout_q;
      RK_THERM_MAP:        rdata_o[MAP_W-1:0] = therm_map_q;
      RK_THERM_CAP: begin
        for (int r = 0; r < NUM_RAILS; r++) rdata_o[r*CAP_STRIDE+:OPP_W] = therm_cap_q[r];
      end
      RK_THERM_STAT: begin
        rdata_o[NUM_SENSORS-1:0]             = therm_stat_i.warn;
        rdata_o[STAT_CRIT_LSB+:NUM_SENSORS]  = therm_stat_i.crit;
        rdata_o[STAT_FAULT_LSB+:NUM_SENSORS] = therm_stat_i.fault;
      end
      RK_THERM_CFG:        rdata_o[1:0] = filter_shift_q;
      RK_THERM_RANGE: begin
        rdata_o[TEMP_W-1:0]           = range_lo_q;
        rdata_o[RANGE_HI_LSB+:TEMP_W] = range_hi_q;
      end
      RK_THERM_STALE:      rdata_o[CNT_W-1:0] = stale_us_q;
      RK_OPP_VCODE, RK_OPP_PLL, RK_OPP_LIMIT: begin
        for (int w = 0; w < OPP_TABLE_WORDS; w++) begin
          if (index_i == REG_IDX_W'(w)) begin
            if (kind_i == RK_OPP_VCODE) begin
              rdata_o[VCODE_W-1:0] = opp_vcode_q[w];
            end else if (kind_i == RK_OPP_PLL) begin
              rdata_o[REFDIV_W-1:0]                = opp_pll_q[w].refdiv;
              rdata_o[OPP_PLL_FBDIV_LSB+:FBDIV_W]  = opp_pll_q[w].fbdiv;
              rdata_o[OPP_PLL_POST_LSB+:POSTDIV_W] = opp_pll_q[w].postdiv;
            end else begin
              rdata_o[METER_CNT_W-1:0]           = opp_lo_q[w];
              rdata_o[LIMIT_HI_LSB+:METER_CNT_W] = opp_hi_q[w];
            end
          end
        end
      end
      RK_THERM_TRIP, RK_THERM_TEMP: begin
        for (int s = 0; s < NUM_SENSORS; s++) begin
          if (index_i == REG_IDX_W'(s)) begin
            if (kind_i == RK_THERM_TRIP) begin
              rdata_o[TEMP_W-1:0]            = trip_q[s].warn;
              rdata_o[TRIP_CRIT_LSB+:TEMP_W] = trip_q[s].crit;
              rdata_o[TRIP_HYST_LSB+:HYST_W] = trip_q[s].hyst;
            end else begin
              rdata_o[TEMP_W-1:0] = therm_stat_i.temp[s];
            end
          end
        end
      end
      RK_CPM_MASK:         rdata_o[NUM_CPMS-1:0] = cpm_mask_q;
      RK_CPM_TIMEOUT:      rdata_o[CNT_W-1:0] = cpm_timeout_q;
      RK_AVS_CTRL, RK_AVS_WIN, RK_AVS_LIMIT, RK_AVS_STAT: begin
        for (int r = 0; r < NUM_AVS_RAILS; r++) begin
          if (index_i == REG_IDX_W'(r)) begin
            case (kind_i)
              RK_AVS_CTRL: begin
                rdata_o[AVS_EN_BIT]                      = avs_rail_q[r].en;
                rdata_o[AVS_PERIOD_LSB+:AVS_PERIOD_W]    = avs_rail_q[r].period_us;
                rdata_o[AVS_DOWN_COUNT_LSB+:AVS_COUNT_W] = avs_rail_q[r].down_count;
                rdata_o[AVS_STEP_UP_LSB+:AVS_STEP_W]     = avs_rail_q[r].step_up;
              end
              RK_AVS_WIN: begin
                rdata_o[CPM_CODE_W-1:0]         = avs_rail_q[r].crit;
                rdata_o[AVS_LO_LSB+:CPM_CODE_W] = avs_rail_q[r].lo;
                rdata_o[AVS_HI_LSB+:CPM_CODE_W] = avs_rail_q[r].hi;
              end
              RK_AVS_LIMIT: begin
                rdata_o[TRIM_LIMIT_W-1:0]             = avs_rail_q[r].max_down;
                rdata_o[AVS_MAX_UP_LSB+:TRIM_LIMIT_W] = avs_rail_q[r].max_up;
              end
              default: begin
                rdata_o[TRIM_W-1:0]                 = avs_trim_i[r];
                rdata_o[AVS_MARGIN_LSB+:CPM_CODE_W] = avs_stat_i.rail[r].margin;
                rdata_o[AVS_LIVE_LSB+:NUM_CPMS]     = avs_stat_i.rail[r].live;
                rdata_o[AVS_BUSY_BIT]               = avs_stat_i.rail[r].busy;
                rdata_o[AVS_HOLD_BIT]               = avs_stat_i.rail[r].hold;
              end
            endcase
          end
        end
      end
      default:             rdata_o = '0;
    endcase
  end

  // UNIT OUTPUTS
  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      for (int e = 0; e < NUM_OPPS; e++) begin
        opp_table_o[r][e].vcode  = opp_vcode_q[r*NUM_OPPS+e];
        opp_table_o[r][e].pll    = opp_pll_q[r*NUM_OPPS+e];
        opp_table_o[r][e].mon_lo = opp_lo_q[r*NUM_OPPS+e];
        opp_table_o[r][e].mon_hi = opp_hi_q[r*NUM_OPPS+e];
      end
    end

    for (int s = 0; s < NUM_SENSORS; s++) begin
      therm_cfg_o.trip[s] = trip_q[s];
      for (int r = 0; r < NUM_RAILS; r++) begin
        therm_cfg_o.map[s][r] = therm_map_q[s*NUM_RAILS+r];
      end
    end
    for (int r = 0; r < NUM_RAILS; r++) therm_cfg_o.cap[r] = therm_cap_q[r];
    therm_cfg_o.range_lo     = range_lo_q;
    therm_cfg_o.range_hi     = range_hi_q;
    therm_cfg_o.stale_us     = stale_us_q;
    therm_cfg_o.filter_shift = filter_shift_q;

    for (int r = 0; r < NUM_AVS_RAILS; r++) avs_cfg_o.rail[r] = avs_rail_q[r];
    avs_cfg_o.ctrl_we        = ctrl_we_q;
    avs_cfg_o.cpm_mask       = cpm_mask_q;
    avs_cfg_o.cpm_timeout_us = cpm_timeout_q;
  end

  assign lock_timeout_o = lock_timeout_q;
  assign vreg_timeout_o = vreg_timeout_q;

  // The sensor event pulses go to the interrupt logic, not to a register of this block.
  logic unused_events;
  assign unused_events = ^{therm_stat_i.warn_evt, therm_stat_i.crit_evt, therm_stat_i.fault_evt,
                           avs_stat_i.err_evt};

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(WriteOnlyOwnKinds_A, write_i |-> kind_i != RK_NONE && kind_i != RK_AON, clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(CapKnown_A, therm_cfg_o.cap, clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(AvsCtrlWeKnown_A, avs_cfg_o.ctrl_we, clk_i, rst_ni)
  for (genvar r = 0; r < NUM_AVS_RAILS; r++) begin : g_avs_assert
    `SHP_ASSERT(AvsCtrlLegal_A,
                avs_rail_q[r].period_us != '0 && avs_rail_q[r].down_count != '0
                && avs_rail_q[r].step_up != '0,
                clk_i, rst_ni)
    `SHP_ASSERT(AvsWinOrdered_A,
                avs_rail_q[r].crit < avs_rail_q[r].lo && avs_rail_q[r].lo < avs_rail_q[r].hi, clk_i,
                rst_ni)
  end
  `SHP_ASSERT(AvsCtrlWeOneCycle_A, avs_cfg_o.ctrl_we != '0 |=> avs_cfg_o.ctrl_we == '0, clk_i,
              rst_ni)

endmodule
