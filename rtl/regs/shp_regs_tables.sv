// OPP tables, DVFS timeouts and thermal configuration of the register block.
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
    input  therm_stat_t                               therm_stat_i,
    output opp_entry_t  [NUM_RAILS-1:0][NUM_OPPS-1:0] opp_table_o,
    output logic        [    CNT_W-1:0]               lock_timeout_o,
    output logic        [    CNT_W-1:0]               vreg_timeout_o,
    output therm_cfg_t                                therm_cfg_o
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
  end

  assign lock_timeout_o = lock_timeout_q;
  assign vreg_timeout_o = vreg_timeout_q;

  // The sensor event pulses go to the interrupt logic, not to a register of this block.
  logic unused_events;
  assign unused_events = ^{therm_stat_i.warn_evt, therm_stat_i.crit_evt, therm_stat_i.fault_evt};

  // ASSERTIONS
  `SHP_ASSERT_DOMAIN(clk_i, rst_ni)
  `SHP_ASSERT(WriteOnlyOwnKinds_A, write_i |-> kind_i != RK_NONE && kind_i != RK_AON, clk_i, rst_ni)
  `SHP_ASSERT_KNOWN(CapKnown_A, therm_cfg_o.cap, clk_i, rst_ni)

endmodule
