// Address decode of the PRCM register map.
package shp_regs_pkg;

  import shp_pkg::*;

  typedef enum logic [6:0] {
    RK_NONE,
    RK_ID,
    RK_LOCK,
    RK_IRQ_STATUS,
    RK_IRQ_ENABLE,
    RK_PD_REQ_SET,
    RK_PD_REQ_CLR,
    RK_PD_TARGET,
    RK_PD_ERR,
    RK_PD_DONE,
    RK_PD_FAULT,
    RK_RUSH_LIMIT,
    RK_PWRGOOD_CNT,
    RK_SW_TIMEOUT,
    RK_DENY_BACKOFF,
    RK_LPI_TIMEOUT,
    RK_LPI_ERR,
    RK_LPI_FORCED,
    RK_RET_EN,
    RK_SRAM_OFF,
    RK_PD_STAT,
    RK_AON,
    RK_CLK_CFG,
    RK_CLK_STAT,
    RK_FAILOVER_DIV,
    RK_CLK_FAIL,
    RK_CLKMON_EN,
    RK_MON_WINDOW,
    RK_MON_LIMIT,
    RK_MON_COUNT,
    RK_OPP_REQ,
    RK_OPP_STAT,
    RK_DVFS_ERR,
    RK_DVFS_DONE,
    RK_PLL_LOCK_TIMEOUT,
    RK_VREG_TIMEOUT,
    RK_OPP_VCODE,
    RK_OPP_PLL,
    RK_OPP_LIMIT,
    RK_THERM_TRIP,
    RK_THERM_MAP,
    RK_THERM_CAP,
    RK_THERM_STAT,
    RK_THERM_CFG,
    RK_THERM_RANGE,
    RK_THERM_STALE,
    RK_THERM_TEMP,
    RK_AVS_CTRL,
    RK_AVS_WIN,
    RK_AVS_LIMIT,
    RK_CPM_MASK,
    RK_CPM_TIMEOUT,
    RK_AVS_STAT,
    RK_AVS_ERR,
    RK_DROOP_CTRL,
    RK_DROOP_LIMIT,
    RK_DROOP_STAT,
    RK_DROOP_ERR,
    RK_DROOP_MARGIN,
    RK_DROOP_CNT,
    RK_PCAP_CTRL,
    RK_PCAP_ERR,
    RK_PCAP_ENERGY,
    RK_PCAP_BUDGET,
    RK_PCAP_STAT,
    RK_PCAP_EST
  } reg_kind_e;

  localparam int unsigned REG_IDX_W = 6;
  localparam int unsigned NUM_LOCKS = 7;

  // CLK_CFG divider field, read by the refusal checks and the clock registers
  localparam int unsigned CLK_CFG_DIV_LSB = 8;
  localparam logic [DIV_W-1:0] DIV_MAX = 7'd64;

  // AVS_CTRL and AVS_WIN fields, read by the refusal checks and the AVS registers
  localparam int unsigned AVS_EN_BIT = 0;
  localparam int unsigned AVS_PERIOD_LSB = 8;
  localparam int unsigned AVS_DOWN_COUNT_LSB = 16;
  localparam int unsigned AVS_STEP_UP_LSB = 24;
  localparam int unsigned AVS_LO_LSB = 8;
  localparam int unsigned AVS_HI_LSB = 16;

  // DROOP_CTRL fields, EN per cluster from bit 0
  localparam int unsigned DROOP_EVT_IE_BIT = 8;
  localparam int unsigned DROOP_HOLD_LSB = 16;
  localparam int unsigned DROOP_STEP_LSB = 24;

  // PCAP_CTRL fields, EN per cluster from bit 0
  localparam int unsigned PCAP_PERIOD_LSB = 8;
  localparam int unsigned PCAP_RELEASE_LSB = 16;
  localparam int unsigned PCAP_HYST_LSB = 20;
  localparam int unsigned PCAP_TIMEOUT_LSB = 24;

  typedef struct packed {
    reg_kind_e            kind;
    logic [REG_IDX_W-1:0] index;       // element of an array register
    logic                 read_only;
    logic [NUM_LOCKS-1:0] lock_group;  // one-hot LOCK bit, 0 when never locked
  } reg_dec_t;

  // ARRAY SIZES
  localparam int unsigned OPP_TABLE_WORDS = NUM_RAILS * NUM_OPPS;
  localparam int unsigned MON_STRIDE = 16;
  localparam int unsigned OPP_ENTRY_STRIDE = 16;

  // Offset of addr from base in words, or -1 when outside count words.
  function automatic int array_word(logic [APB_ADDR_W-1:0] addr, logic [APB_ADDR_W-1:0] base,
                                    int unsigned count);
    if (addr < base || int'(addr) >= int'(base) + 4 * int'(count)) return -1;
    return (int'(addr) - int'(base)) >>> 2;
  endfunction

  function automatic reg_dec_t reg_decode(logic [APB_ADDR_W-1:0] addr);
    reg_dec_t dec;
    int word;

    dec = '{kind: RK_NONE, index: '0, read_only: 1'b0, lock_group: '0};
    if (addr[1:0] != 2'b00) return dec;

    // SINGLE REGISTERS
    case (addr)
      REG_ID: dec.kind = RK_ID;
      REG_LOCK: dec.kind = RK_LOCK;
      REG_IRQ_STATUS: dec.kind = RK_IRQ_STATUS;
      REG_IRQ_ENABLE: dec.kind = RK_IRQ_ENABLE;
      REG_PD_REQ_SET: dec.kind = RK_PD_REQ_SET;
      REG_PD_REQ_CLR: dec.kind = RK_PD_REQ_CLR;
      REG_PD_TARGET: dec.kind = RK_PD_TARGET;
      REG_PD_ERR: dec.kind = RK_PD_ERR;
      REG_PD_DONE: dec.kind = RK_PD_DONE;
      REG_PD_FAULT: dec.kind = RK_PD_FAULT;
      REG_RUSH_LIMIT: dec.kind = RK_RUSH_LIMIT;
      REG_PWRGOOD_CNT: dec.kind = RK_PWRGOOD_CNT;
      REG_SW_TIMEOUT: dec.kind = RK_SW_TIMEOUT;
      REG_DENY_BACKOFF: dec.kind = RK_DENY_BACKOFF;
      REG_LPI_TIMEOUT: dec.kind = RK_LPI_TIMEOUT;
      REG_LPI_ERR: dec.kind = RK_LPI_ERR;
      REG_LPI_FORCED: dec.kind = RK_LPI_FORCED;
      REG_RET_EN: dec.kind = RK_RET_EN;
      REG_SRAM_OFF: dec.kind = RK_SRAM_OFF;
      REG_FAILOVER_DIV: dec.kind = RK_FAILOVER_DIV;
      REG_CLK_FAIL: dec.kind = RK_CLK_FAIL;
      REG_CLKMON_EN: dec.kind = RK_CLKMON_EN;
      REG_DVFS_ERR: dec.kind = RK_DVFS_ERR;
      REG_DVFS_DONE: dec.kind = RK_DVFS_DONE;
      REG_PLL_LOCK_TIMEOUT: dec.kind = RK_PLL_LOCK_TIMEOUT;
      REG_VREG_TIMEOUT: dec.kind = RK_VREG_TIMEOUT;
      REG_THERM_MAP: dec.kind = RK_THERM_MAP;
      REG_THERM_CAP: dec.kind = RK_THERM_CAP;
      REG_THERM_STAT: dec.kind = RK_THERM_STAT;
      REG_THERM_CFG: dec.kind = RK_THERM_CFG;
      REG_THERM_RANGE: dec.kind = RK_THERM_RANGE;
      REG_THERM_STALE: dec.kind = RK_THERM_STALE;
      REG_CPM_MASK: dec.kind = RK_CPM_MASK;
      REG_CPM_TIMEOUT: dec.kind = RK_CPM_TIMEOUT;
      REG_AVS_ERR: dec.kind = RK_AVS_ERR;
      REG_DROOP_CTRL: dec.kind = RK_DROOP_CTRL;
      REG_DROOP_LIMIT: dec.kind = RK_DROOP_LIMIT;
      REG_DROOP_STAT: dec.kind = RK_DROOP_STAT;
      REG_DROOP_ERR: dec.kind = RK_DROOP_ERR;
      REG_PCAP_CTRL: dec.kind = RK_PCAP_CTRL;
      REG_PCAP_ERR: dec.kind = RK_PCAP_ERR;
      // always-on window
      REG_RST_REQ, REG_SYS_MODE, REG_IDLE_MASK, REG_SLEEP_MASK, REG_WAKE_EN, REG_AON_TIMER:
      dec.kind = RK_AON;
      REG_RST_CAUSE, REG_SYS_STAT, REG_OTP_STAT, REG_OTP_PDLIST: begin
        dec.kind      = RK_AON;
        dec.read_only = 1'b1;
      end
      REG_RST_CFG, REG_RST_STAGE_CYCLES: begin
        dec.kind       = RK_AON;
        dec.lock_group = NUM_LOCKS'(1 << LOCK_RST);
      end
      REG_RO_TRIM, REG_RO_DIV: begin
        dec.kind       = RK_AON;
        dec.lock_group = NUM_LOCKS'(1 << LOCK_CLK);
      end
      default: ;
    endcase

    // ARRAYS
    word = array_word(addr, REG_PD_STAT0, NUM_DOMAINS);
    if (word >= 0) begin
      dec.kind  = RK_PD_STAT;
      dec.index = REG_IDX_W'(word);
    end

    word = array_word(addr, REG_CLK_CFG0, NUM_CLOCKS);
    if (word >= 0) begin
      dec.kind  = RK_CLK_CFG;
      dec.index = REG_IDX_W'(word);
    end

    word = array_word(addr, REG_CLK_STAT0, NUM_CLOCKS);
    if (word >= 0) begin
      dec.kind  = RK_CLK_STAT;
      dec.index = REG_IDX_W'(word);
    end

    word = array_word(addr, REG_MON_WINDOW0, NUM_METERS * MON_STRIDE / 4);
    if (word >= 0) begin
      dec.index = REG_IDX_W'(word >> 2);
      case (word[1:0])
        2'd0:    dec.kind = RK_MON_WINDOW;
        2'd1:    dec.kind = RK_MON_LIMIT;
        2'd2:    dec.kind = RK_MON_COUNT;
        default: dec.kind = RK_NONE;
      endcase
    end

    word = array_word(addr, REG_OPP_REQ0, NUM_RAILS);
    if (word >= 0) begin
      dec.kind  = RK_OPP_REQ;
      dec.index = REG_IDX_W'(word);
    end

    word = array_word(addr, REG_OPP_STAT0, NUM_RAILS);
    if (word >= 0) begin
      dec.kind  = RK_OPP_STAT;
      dec.index = REG_IDX_W'(word);
    end

    word = array_word(addr, REG_OPP_TABLE0, OPP_TABLE_WORDS * OPP_ENTRY_STRIDE / 4);
    if (word >= 0) begin
      dec.index = REG_IDX_W'(word >> 2);
      case (word[1:0])
        2'd0:    dec.kind = RK_OPP_VCODE;
        2'd1:    dec.kind = RK_OPP_PLL;
        2'd2:    dec.kind = RK_OPP_LIMIT;
        default: dec.kind = RK_NONE;
      endcase
    end

    word = array_word(addr, REG_THERM_TRIP0, NUM_SENSORS);
    if (word >= 0) begin
      dec.kind  = RK_THERM_TRIP;
      dec.index = REG_IDX_W'(word);
    end

    word = array_word(addr, REG_THERM_TEMP0, NUM_SENSORS);
    if (word >= 0) begin
      dec.kind  = RK_THERM_TEMP;
      dec.index = REG_IDX_W'(word);
    end

    word = array_word(addr, REG_AVS_CTRL0, NUM_AVS_RAILS);
    if (word >= 0) begin
      dec.kind  = RK_AVS_CTRL;
      dec.index = REG_IDX_W'(word);
    end

    word = array_word(addr, REG_AVS_WIN0, NUM_AVS_RAILS);
    if (word >= 0) begin
      dec.kind  = RK_AVS_WIN;
      dec.index = REG_IDX_W'(word);
    end

    word = array_word(addr, REG_AVS_LIMIT0, NUM_AVS_RAILS);
    if (word >= 0) begin
      dec.kind  = RK_AVS_LIMIT;
      dec.index = REG_IDX_W'(word);
    end

    word = array_word(addr, REG_AVS_STAT0, NUM_AVS_RAILS);
    if (word >= 0) begin
      dec.kind  = RK_AVS_STAT;
      dec.index = REG_IDX_W'(word);
    end

    word = array_word(addr, REG_DROOP_MARGIN0, NUM_CLUSTERS);
    if (word >= 0) begin
      dec.kind  = RK_DROOP_MARGIN;
      dec.index = REG_IDX_W'(word);
    end

    word = array_word(addr, REG_DROOP_CNT0, NUM_CLUSTERS);
    if (word >= 0) begin
      dec.kind  = RK_DROOP_CNT;
      dec.index = REG_IDX_W'(word);
    end
    word = array_word(addr, REG_PCAP_ENERGY0, NUM_OPPS);
    if (word >= 0) begin
      dec.kind  = RK_PCAP_ENERGY;
      dec.index = REG_IDX_W'(word);
    end
    word = array_word(addr, REG_PCAP_BUDGET0, NUM_CLUSTERS);
    if (word >= 0) begin
      dec.kind  = RK_PCAP_BUDGET;
      dec.index = REG_IDX_W'(word);
    end
    word = array_word(addr, REG_PCAP_STAT0, NUM_CLUSTERS);
    if (word >= 0) begin
      dec.kind  = RK_PCAP_STAT;
      dec.index = REG_IDX_W'(word);
    end
    word = array_word(addr, REG_PCAP_EST0, NUM_CLUSTERS);
    if (word >= 0) begin
      dec.kind  = RK_PCAP_EST;
      dec.index = REG_IDX_W'(word);
    end

    // ACCESS AND LOCK ATTRIBUTES
    case (dec.kind)
      RK_ID,
      RK_PD_TARGET,
      RK_PD_FAULT,
      RK_PD_STAT,
      RK_CLK_STAT,
      RK_MON_COUNT,
      RK_OPP_STAT,
      RK_THERM_STAT,
      RK_THERM_TEMP,
      RK_AVS_STAT,
      RK_DROOP_STAT,
      RK_PCAP_STAT,
      RK_PCAP_EST:
      dec.read_only = 1'b1;
      RK_CLK_CFG, RK_FAILOVER_DIV, RK_CLKMON_EN, RK_MON_WINDOW, RK_MON_LIMIT:
      dec.lock_group = NUM_LOCKS'(1 << LOCK_CLK);
      RK_OPP_VCODE, RK_OPP_PLL, RK_OPP_LIMIT, RK_PLL_LOCK_TIMEOUT, RK_VREG_TIMEOUT:
      dec.lock_group = NUM_LOCKS'(1 << LOCK_DVFS);
      RK_THERM_TRIP, RK_THERM_MAP, RK_THERM_CAP, RK_THERM_CFG, RK_THERM_RANGE, RK_THERM_STALE:
      dec.lock_group = NUM_LOCKS'(1 << LOCK_THERM);
      RK_AVS_CTRL, RK_AVS_WIN, RK_AVS_LIMIT, RK_CPM_MASK, RK_CPM_TIMEOUT:
      dec.lock_group = NUM_LOCKS'(1 << LOCK_AVS);
      RK_DROOP_CTRL, RK_DROOP_LIMIT, RK_DROOP_MARGIN: dec.lock_group = NUM_LOCKS'(1 << LOCK_DROOP);
      RK_PCAP_CTRL, RK_PCAP_ENERGY, RK_PCAP_BUDGET: dec.lock_group = NUM_LOCKS'(1 << LOCK_PCAP);
      default: ;
    endcase
    return dec;
  endfunction

endpackage
