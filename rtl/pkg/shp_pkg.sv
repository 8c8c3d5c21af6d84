// Shared tables, types and register map of the Shepparton PRCM.
package shp_pkg;

  // COUNTS
  localparam int unsigned NUM_DOMAINS = 24;
  localparam int unsigned NUM_CLOCKS = 40;
  localparam int unsigned NUM_RESETS = 32;
  localparam int unsigned NUM_PLLS = 4;
  localparam int unsigned NUM_RAILS = 3;
  localparam int unsigned NUM_SENSORS = 8;
  localparam int unsigned NUM_CLUSTERS = 8;
  localparam int unsigned NUM_SRCS = 6;
  localparam int unsigned NUM_OPPS = 8;
  localparam int unsigned NUM_GEN_MON = 8;
  localparam int unsigned NUM_METERS = 5 + NUM_GEN_MON;
  localparam int unsigned NUM_FAIL_BITS = NUM_METERS + 1;  // CLK_FAIL, reference loss on top
  localparam int unsigned NUM_LEVELS = 3;

  // WIDTHS
  localparam int unsigned DOM_IDX_W = 5;
  localparam int unsigned CLK_IDX_W = 6;
  localparam int unsigned SRC_W = 3;
  localparam int unsigned DIV_W = 7;  // 1..64
  localparam int unsigned OPP_W = 3;
  localparam int unsigned RAIL_W = 2;
  localparam int unsigned LEVEL_W = 2;
  localparam int unsigned STAGE_W = 3;
  localparam int unsigned VCODE_W = 8;
  localparam int unsigned TEMP_W = 12;
  localparam int unsigned HYST_W = 8;
  localparam int unsigned RO_TRIM_W = 8;
  localparam int unsigned RO_DIV_W = 7;  // 1..64
  localparam int unsigned PSTATE_W = 4;
  localparam int unsigned PACTIVE_W = 4;
  localparam int unsigned OTP_ADDR_W = 4;
  localparam int unsigned CNT_W = 16;
  localparam int unsigned METER_CNT_W = 16;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  typedef logic [NUM_DOMAINS-1:0] dom_vec_t;
  typedef logic [NUM_CLOCKS-1:0] clk_vec_t;
  typedef logic [NUM_RESETS-1:0] rst_vec_t;

  // DOMAIN INDICES
  localparam int unsigned D_CL0 = 0;
  localparam int unsigned D_CL0_MEM = 8;
  localparam int unsigned D_NOC = 16;
  localparam int unsigned D_MEMCTL = 17;
  localparam int unsigned D_L2 = 18;
  localparam int unsigned D_HOST = 19;
  localparam int unsigned D_MGMT = 20;
  localparam int unsigned D_BOOTROM = 21;
  localparam int unsigned D_DMA = 22;
  localparam int unsigned D_PERIPH = 23;
  localparam int unsigned D_AON = 31;  // clock or reset outside every switchable domain

  localparam dom_vec_t DOM_ALL = '1;
  localparam dom_vec_t DOM_CLUSTERS = dom_vec_t'(24'h0000FF);
  localparam dom_vec_t DOM_CL_MEMS = dom_vec_t'(24'h00FF00);

  // CLOCK INDICES
  localparam int unsigned C_SYS = 0;
  localparam int unsigned C_CL0_CORE = 1;
  localparam int unsigned C_CL0_MEM = 9;
  localparam int unsigned C_NOC = 17;
  localparam int unsigned C_NOC_CFG = 18;
  localparam int unsigned C_MEMCTL = 19;
  localparam int unsigned C_MEMCTL_PHY = 20;
  localparam int unsigned C_MEMCTL_CFG = 21;
  localparam int unsigned C_L2 = 22;
  localparam int unsigned C_DMA = 23;
  localparam int unsigned C_DMA_CFG = 24;
  localparam int unsigned C_HOST = 25;
  localparam int unsigned C_HOST_AUX = 26;
  localparam int unsigned C_HOST_PIPE = 27;
  localparam int unsigned C_MGMT_CPU = 28;
  localparam int unsigned C_MGMT_BUS = 29;
  localparam int unsigned C_DBG = 30;
  localparam int unsigned C_TRACE = 31;
  localparam int unsigned C_BOOTROM = 32;
  localparam int unsigned C_PERIPH = 33;
  localparam int unsigned C_UART = 34;
  localparam int unsigned C_I2C = 35;
  localparam int unsigned C_QSPI = 36;
  localparam int unsigned C_TIMER = 37;
  localparam int unsigned C_GPIO = 38;
  localparam int unsigned C_OBS = 39;

  // RESET INDICES
  localparam int unsigned R_CL0_FABRIC = 0;
  localparam int unsigned R_CL0_MEM = 8;
  localparam int unsigned R_NOC = 16;
  localparam int unsigned R_MEMCTL = 17;
  localparam int unsigned R_L2 = 18;
  localparam int unsigned R_HOST = 19;
  localparam int unsigned R_MGMT = 20;
  localparam int unsigned R_BOOTROM = 21;
  localparam int unsigned R_DMA = 22;
  localparam int unsigned R_PERIPH = 23;
  localparam int unsigned R_CL0_CORE = 24;

  // ENUMS
  typedef enum logic [3:0] {
    PD_OFF      = 4'd0,
    PD_TRICKLE  = 4'd1,
    PD_MAIN     = 4'd2,
    PD_WTGOOD   = 4'd3,
    PD_ISO_OFF  = 4'd4,
    PD_RESET    = 4'd5,
    PD_RESTORE  = 4'd6,
    PD_QEXIT    = 4'd7,
    PD_NORMAL   = 4'd8,
    PD_QUIESCE  = 4'd9,
    PD_CLK_STOP = 4'd10,
    PD_ISO_EN   = 4'd11,
    PD_SAVE     = 4'd12,
    PD_POWEROFF = 4'd13,
    PD_FAULT    = 4'd14
  } pd_state_e;

  typedef enum logic [1:0] {
    MODE_ACTIVE = 2'd0,
    MODE_IDLE   = 2'd1,
    MODE_SLEEP  = 2'd2,
    MODE_OFF    = 2'd3
  } sys_mode_e;

  // Wake sources, in the bit order of WAKE_EN and WAKE_CAUSE
  localparam int unsigned WAKE_SRC_NUM = 4;
  localparam int unsigned WAKE_SRC_PIN = 0;
  localparam int unsigned WAKE_SRC_HOST = 1;
  localparam int unsigned WAKE_SRC_TIMER = 2;
  localparam int unsigned WAKE_SRC_DEVICE = 3;

  typedef enum logic [2:0] {
    CAUSE_POR      = 3'd0,
    CAUSE_BROWNOUT = 3'd1,
    CAUSE_WDOG     = 3'd2,
    CAUSE_SW       = 3'd3,
    CAUSE_DEBUG    = 3'd4,
    CAUSE_THERMAL  = 3'd5
  } rst_cause_e;

  typedef enum logic [SRC_W-1:0] {
    SRC_RO   = 3'd0,
    SRC_REF  = 3'd1,
    SRC_PLL0 = 3'd2,
    SRC_PLL1 = 3'd3,
    SRC_PLL2 = 3'd4,
    SRC_PLL3 = 3'd5
  } clk_src_e;

  typedef enum logic [RAIL_W-1:0] {
    RAIL_COMPUTE = 2'd0,
    RAIL_NOC     = 2'd1,
    RAIL_SOC     = 2'd2
  } rail_e;

  typedef logic [OPP_W-1:0] opp_idx_t;

  typedef enum logic [1:0] {
    REQ_FW   = 2'd0,
    REQ_BOOT = 2'd1,
    REQ_MODE = 2'd2,
    REQ_HOT  = 2'd3
  } req_src_e;

  typedef enum logic [1:0] {
    SRAM_NORMAL = 2'd0,
    SRAM_RET    = 2'd1,
    SRAM_OFF    = 2'd2
  } sram_pm_e;

  typedef enum logic [1:0] {
    RST_REQ_NONE = 2'd0,
    RST_REQ_COLD = 2'd1,
    RST_REQ_WARM = 2'd2
  } rst_req_e;

  // Cluster P-Channel states, PSTATE encoding
  typedef enum logic [PSTATE_W-1:0] {
    PST_OFF = 4'h0,
    PST_RET = 4'h1,
    PST_ON  = 4'h8
  } pstate_e;

  // DOMAIN TABLE
  function automatic dom_vec_t dom_parents(int unsigned d);
    dom_vec_t p;
    p = '0;
    if (d < 8) begin
      p[D_CL0_MEM+d] = 1'b1;
      p[D_MEMCTL]    = 1'b1;
      p[D_NOC]       = 1'b1;
    end else if (d != D_NOC) begin
      p[D_NOC] = 1'b1;
    end
    return p;
  endfunction

  function automatic logic [LEVEL_W-1:0] dom_level(int unsigned d);
    if (d < 8) return 2'd2;
    if (d == D_NOC) return 2'd0;
    return 2'd1;
  endfunction

  function automatic logic [NUM_DOMAINS-1:0][NUM_DOMAINS-1:0] parent_table();
    logic [NUM_DOMAINS-1:0][NUM_DOMAINS-1:0] t;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) t[d] = dom_parents(d);
    return t;
  endfunction

  function automatic logic [NUM_DOMAINS-1:0][LEVEL_W-1:0] level_table();
    logic [NUM_DOMAINS-1:0][LEVEL_W-1:0] t;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) t[d] = dom_level(d);
    return t;
  endfunction

  localparam logic [NUM_DOMAINS-1:0][NUM_DOMAINS-1:0] DOM_PARENTS = parent_table();
  localparam logic [NUM_DOMAINS-1:0][LEVEL_W-1:0] DOM_LEVEL = level_table();

  // VALID POWER STATES
  // A target matches a row when every must_on bit is 1 and every must_off bit is 0.
  localparam int unsigned NUM_PSTATE_ROWS = 5;
  localparam int unsigned ROW_SYSTEM_OFF = 4;

  typedef struct packed {
    dom_vec_t must_on;
    dom_vec_t must_off;
  } pstate_row_t;

  localparam dom_vec_t DOM_NOC_HOST = dom_vec_t'((1 << D_NOC) | (1 << D_HOST));

  localparam pstate_row_t [NUM_PSTATE_ROWS-1:0] PSTATE_ROWS = '{
      // SYSTEM_OFF
      '{
          must_on: '0,
          must_off: DOM_ALL
      },
      // MEMCTL_OFF
      '{
          must_on: DOM_NOC_HOST,
          must_off: DOM_CLUSTERS | dom_vec_t'(1 << D_MEMCTL)
      },
      // MGMT_OFF
      '{
          must_on: DOM_NOC_HOST,
          must_off: DOM_CLUSTERS | dom_vec_t'(1 << D_MGMT)
      },
      // CLUSTERS_PARTIAL
      '{
          must_on: DOM_NOC_HOST | dom_vec_t'(1 << D_MGMT),
          must_off: '0
      },
      // ALL_ON
      '{
          must_on: DOM_ALL,
          must_off: '0
      }
  };

  // CLOCK TABLE
  function automatic int unsigned clk_domain(int unsigned c);
    if (c == C_SYS || c == C_OBS) return D_AON;
    if (c >= C_CL0_CORE && c < C_CL0_CORE + 8) return D_CL0 + (c - C_CL0_CORE);
    if (c >= C_CL0_MEM && c < C_CL0_MEM + 8) return D_CL0_MEM + (c - C_CL0_MEM);
    if (c == C_NOC || c == C_NOC_CFG) return D_NOC;
    if (c >= C_MEMCTL && c <= C_MEMCTL_CFG) return D_MEMCTL;
    if (c == C_L2) return D_L2;
    if (c == C_DMA || c == C_DMA_CFG) return D_DMA;
    if (c >= C_HOST && c <= C_HOST_PIPE) return D_HOST;
    if (c >= C_MGMT_CPU && c <= C_TRACE) return D_MGMT;
    if (c == C_BOOTROM) return D_BOOTROM;
    return D_PERIPH;
  endfunction

  function automatic rail_e clk_rail(int unsigned c);
    if (c >= C_CL0_CORE && c < C_NOC) return RAIL_COMPUTE;
    if (c >= C_NOC && c <= C_DMA_CFG) return RAIL_NOC;
    return RAIL_SOC;
  endfunction

  // Meter index of a monitored generated clock, or 0 when unmonitored.
  function automatic int unsigned clk_meter(int unsigned c);
    case (c)
      C_SYS:          return 5;
      C_CL0_CORE:     return 6;
      C_CL0_CORE + 7: return 7;
      C_NOC:          return 8;
      C_MEMCTL:       return 9;
      C_L2:           return 10;
      C_HOST:         return 11;
      C_MGMT_CPU:     return 12;
      default:        return 0;
    endcase
  endfunction

  function automatic logic [NUM_CLOCKS-1:0][DOM_IDX_W-1:0] clk_domain_table();
    logic [NUM_CLOCKS-1:0][DOM_IDX_W-1:0] t;
    for (int unsigned c = 0; c < NUM_CLOCKS; c++) t[c] = DOM_IDX_W'(clk_domain(c));
    return t;
  endfunction

  function automatic logic [NUM_CLOCKS-1:0][RAIL_W-1:0] clk_rail_table();
    logic [NUM_CLOCKS-1:0][RAIL_W-1:0] t;
    for (int unsigned c = 0; c < NUM_CLOCKS; c++) t[c] = clk_rail(c);
    return t;
  endfunction

  localparam logic [NUM_CLOCKS-1:0][DOM_IDX_W-1:0] CLK_DOMAIN = clk_domain_table();
  localparam logic [NUM_CLOCKS-1:0][RAIL_W-1:0] CLK_RAIL = clk_rail_table();

  // Generated clock of each generated-clock meter, meters 5..12
  localparam logic [NUM_GEN_MON-1:0][CLK_IDX_W-1:0] MON_CLK = '{
      CLK_IDX_W'(C_MGMT_CPU),
      CLK_IDX_W'(C_HOST),
      CLK_IDX_W'(C_L2),
      CLK_IDX_W'(C_MEMCTL),
      CLK_IDX_W'(C_NOC),
      CLK_IDX_W'(C_CL0_CORE + 7),
      CLK_IDX_W'(C_CL0_CORE),
      CLK_IDX_W'(C_SYS)
  };

  // PLL of each rail; COMPUTE owns the pair PLL0 and PLL1
  function automatic logic rail_owns_src(rail_e r, clk_src_e s);
    case (s)
      SRC_RO, SRC_REF:    return 1'b1;
      SRC_PLL0, SRC_PLL1: return r == RAIL_COMPUTE;
      SRC_PLL2:           return r == RAIL_NOC;
      SRC_PLL3:           return r == RAIL_SOC;
      default:            return 1'b0;
    endcase
  endfunction

  // RESET TABLE
  function automatic int unsigned rst_domain(int unsigned r);
    if (r >= R_CL0_CORE) return r - R_CL0_CORE;
    return r;
  endfunction

  function automatic int unsigned rst_clock(int unsigned r);
    if (r < 8) return C_CL0_CORE + r;
    if (r < 16) return C_CL0_MEM + (r - 8);
    if (r >= R_CL0_CORE) return C_CL0_CORE + (r - R_CL0_CORE);
    case (r)
      R_NOC:     return C_NOC;
      R_MEMCTL:  return C_MEMCTL;
      R_L2:      return C_L2;
      R_HOST:    return C_HOST;
      R_MGMT:    return C_MGMT_CPU;
      R_BOOTROM: return C_BOOTROM;
      R_DMA:     return C_DMA;
      default:   return C_PERIPH;
    endcase
  endfunction

  function automatic int unsigned rst_stage(int unsigned r);
    if (r == R_NOC) return 0;
    if (r < 8) return 2;
    if (r == R_HOST || r == R_DMA || r >= R_CL0_CORE) return 3;
    if (r == R_MGMT) return 4;
    return 1;
  endfunction

  localparam int unsigned NUM_STAGES = 5;

  function automatic logic [NUM_RESETS-1:0][DOM_IDX_W-1:0] rst_domain_table();
    logic [NUM_RESETS-1:0][DOM_IDX_W-1:0] t;
    for (int unsigned r = 0; r < NUM_RESETS; r++) t[r] = DOM_IDX_W'(rst_domain(r));
    return t;
  endfunction

  function automatic logic [NUM_RESETS-1:0][CLK_IDX_W-1:0] rst_clock_table();
    logic [NUM_RESETS-1:0][CLK_IDX_W-1:0] t;
    for (int unsigned r = 0; r < NUM_RESETS; r++) t[r] = CLK_IDX_W'(rst_clock(r));
    return t;
  endfunction

  function automatic logic [NUM_RESETS-1:0][STAGE_W-1:0] rst_stage_table();
    logic [NUM_RESETS-1:0][STAGE_W-1:0] t;
    for (int unsigned r = 0; r < NUM_RESETS; r++) t[r] = STAGE_W'(rst_stage(r));
    return t;
  endfunction

  localparam logic [NUM_RESETS-1:0][DOM_IDX_W-1:0] RST_DOMAIN = rst_domain_table();
  localparam logic [NUM_RESETS-1:0][CLK_IDX_W-1:0] RST_CLOCK = rst_clock_table();
  localparam logic [NUM_RESETS-1:0][STAGE_W-1:0] RST_STAGE = rst_stage_table();
  localparam rst_vec_t RST_COLD_ONLY = rst_vec_t'(1 << R_HOST);

  // RESET VALUES AND FIXED NUMBERS
  localparam logic [2:0] RUSH_LIMIT_MAX = 3'd4;
  localparam logic [CNT_W-1:0] PWRGOOD_CNT_RESET = 16'd64;
  localparam logic [CNT_W-1:0] SW_TIMEOUT_US_RESET = 16'd50;
  localparam logic [CNT_W-1:0] DENY_BACKOFF_RESET = 16'd256;
  localparam logic [CNT_W-1:0] LPI_TIMEOUT_US_RESET = 16'd20;
  localparam logic [7:0] RST_STAGE_CYCLES_RESET = 8'd8;
  localparam logic [RO_DIV_W-1:0] RO_DIV_BOOT = 7'd32;
  localparam logic [RO_DIV_W-1:0] RO_DIV_DEFAULT = 7'd4;
  localparam logic [RO_TRIM_W-1:0] RO_TRIM_DEFAULT = 8'h80;
  localparam logic [DIV_W-1:0] FAILOVER_DIV_RESET = 7'd4;
  localparam logic [CNT_W-1:0] PLL_LOCK_TIMEOUT_US_RESET = 16'd100;
  localparam logic [CNT_W-1:0] VREG_TIMEOUT_US_RESET = 16'd200;
  localparam int unsigned REF_CYCLES_PER_US = 100;

  // PLL CONFIGURE PORT
  // Output frequency is the reference times fbdiv, divided by refdiv and by postdiv.
  typedef struct packed {
    logic [5:0]  refdiv;
    logic [11:0] fbdiv;
    logic [2:0]  postdiv;
  } pll_cfg_t;

  localparam int unsigned PLL_CFG_W = $bits(pll_cfg_t);

  // OTP WORDS
  localparam logic [OTP_ADDR_W-1:0] OTP_WORD_CLOCK = 4'd0;
  localparam logic [OTP_ADDR_W-1:0] OTP_WORD_PDLIST = 4'd1;
  localparam int unsigned OTP_PROGRAMMED_BIT = 31;

  // UNIT CROSSINGS

  // Power-state request into the scheduler, held until answered
  typedef struct packed {
    logic     valid;
    logic     power_off;  // 1: mask domains off, 0: mask domains on
    logic     exact;      // 1: mask is the whole target (mode entry and exit)
    dom_vec_t mask;
  } pd_req_t;

  typedef struct packed {
    logic done;
    logic accepted;
  } pd_rsp_t;

  typedef struct packed {
    logic                 dep;
    logic                 state;
    logic                 deny;
    logic                 timeout;
    logic                 trim;     // power-up ended in FAULT by a trim step timeout
    req_src_e             src;
    logic [DOM_IDX_W-1:0] domain;
  } pd_err_evt_t;

  // Register block to the power units (sys_clk)
  typedef struct packed {
    pd_req_t          req;
    logic [2:0]       rush_limit;
    logic [CNT_W-1:0] pwrgood_cnt;
    logic [CNT_W-1:0] sw_timeout_us;
    logic [CNT_W-1:0] deny_backoff;
    logic [CNT_W-1:0] lpi_timeout_us;
    dom_vec_t         ret_en;          // save to retention on power-down
    dom_vec_t         sram_off;        // SRAM pins to off rather than retention
  } pd_cfg_t;

  typedef struct packed {
    pd_rsp_t                     rsp;
    dom_vec_t                    target;
    logic [NUM_DOMAINS-1:0][3:0] state;
    dom_vec_t                    done_evt;
    logic                        err_evt;
    pd_err_evt_t                 err;
    dom_vec_t                    lpi_timeout_evt;
    dom_vec_t                    lpi_forced_evt;
  } pd_stat_t;

  // Register block to the clock generator (sys_clk)
  typedef struct packed {
    logic                 cfg_we;        // one cycle, slice in cfg_idx
    logic [CLK_IDX_W-1:0] cfg_idx;
    clk_src_e             cfg_src;
    logic [DIV_W-1:0]     cfg_div;
    logic [DIV_W-1:0]     failover_div;
  } clk_cfg_t;

  typedef struct packed {
    clk_src_e         src;
    logic [DIV_W-1:0] div;
    logic             busy;
    logic             failover;
    logic             parked;
    logic             gated;
  } slice_stat_t;

  // Register block to the clock monitor (written only while the meter is disabled)
  typedef struct packed {
    logic [METER_CNT_W-1:0] window;  // ref_clk cycles
    logic [METER_CNT_W-1:0] lo;
    logic [METER_CNT_W-1:0] hi;
  } meter_cfg_t;

  typedef struct packed {
    logic [NUM_METERS-1:0]       enable;
    meter_cfg_t [NUM_METERS-1:0] meter;
    logic [NUM_METERS-1:0]       fail_clr;  // one cycle
    logic ref_fail_clr;  // one cycle
  } mon_cfg_t;

  typedef struct packed {
    logic [NUM_METERS-1:0]                  fail;
    logic [NUM_METERS-1:0]                  fail_evt;
    logic [NUM_METERS-1:0]                  lost;
    logic [NUM_METERS-1:0][METER_CNT_W-1:0] count;
    logic ref_fail;
    logic ref_fail_evt;
  } mon_stat_t;

  // Register block to DVFS (sys_clk)
  typedef struct packed {
    logic [VCODE_W-1:0]     vcode;
    pll_cfg_t               pll;
    logic [METER_CNT_W-1:0] mon_lo;
    logic [METER_CNT_W-1:0] mon_hi;
  } opp_entry_t;

  typedef struct packed {
    logic [NUM_RAILS-1:0]                     opp_we;           // one cycle
    logic [NUM_RAILS-1:0][OPP_W-1:0]          opp_req;
    opp_entry_t [NUM_RAILS-1:0][NUM_OPPS-1:0] table_entry;
    logic [CNT_W-1:0]                         lock_timeout_us;
    logic [CNT_W-1:0]                         vreg_timeout_us;
  } dvfs_cfg_t;

  typedef struct packed {
    logic [OPP_W-1:0] cur;
    logic [OPP_W-1:0] target;
    logic             busy;
    logic             active_pll;  // COMPUTE only: 0 PLL0, 1 PLL1
  } rail_stat_t;

  typedef struct packed {
    logic switch_timeout;  // slices did not report a park, move or return in time
    logic lock_timeout;
    logic lock_lost;
    logic vreg_timeout;
    logic refused;       // relock refused while a fixed-rate clock runs on the PLL
  } dvfs_err_t;

  typedef struct packed {
    rail_stat_t [NUM_RAILS-1:0] rail;
    logic [NUM_RAILS-1:0]       done_evt;
    logic [NUM_RAILS-1:0]       err_evt;
    dvfs_err_t [NUM_RAILS-1:0]  err;
  } dvfs_stat_t;

  // Register block to thermal (sys_clk)
  typedef struct packed {
    logic [TEMP_W-1:0] warn;
    logic [TEMP_W-1:0] crit;
    logic [HYST_W-1:0] hyst;
  } trip_t;

  typedef struct packed {
    trip_t [NUM_SENSORS-1:0]               trip;
    logic [NUM_SENSORS-1:0][NUM_RAILS-1:0] map;
    logic [NUM_RAILS-1:0][OPP_W-1:0]       cap;
    logic [TEMP_W-1:0]                     range_lo;
    logic [TEMP_W-1:0]                     range_hi;
    logic [CNT_W-1:0]                      stale_us;
    logic [1:0]                            filter_shift;
  } therm_cfg_t;

  typedef struct packed {
    logic [NUM_SENSORS-1:0][TEMP_W-1:0] temp;
    logic [NUM_SENSORS-1:0]             warn;
    logic [NUM_SENSORS-1:0]             crit;
    logic [NUM_SENSORS-1:0]             fault;
    logic                               warn_evt;
    logic                               crit_evt;
    logic                               fault_evt;
  } therm_stat_t;

  // Register block to the always-on registers (four-phase, held data)
  typedef struct packed {
    logic                  write;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] wdata;
  } aon_bus_req_t;

  typedef struct packed {
    logic [APB_DATA_W-1:0] rdata;
    logic                  err;
  } aon_bus_rsp_t;

  // ADAPTIVE VOLTAGE SCALING
  localparam int unsigned NUM_CPMS = 10;
  localparam int unsigned NUM_AVS_RAILS = 2;  // COMPUTE and NOC
  localparam int unsigned CPM_CODE_W = 8;
  localparam int unsigned TRIM_W = 6;  // signed, -31..+31
  localparam int unsigned TRIM_LIMIT_W = 5;
  localparam int unsigned AVS_PERIOD_W = 8;
  localparam int unsigned AVS_COUNT_W = 4;
  localparam int unsigned AVS_STEP_W = 3;

  localparam logic [AVS_PERIOD_W-1:0] AVS_PERIOD_RESET = 8'd10;
  localparam logic [AVS_COUNT_W-1:0] AVS_DOWN_COUNT_RESET = 4'd4;
  localparam logic [AVS_STEP_W-1:0] AVS_STEP_UP_RESET = 3'd2;
  localparam logic [CPM_CODE_W-1:0] AVS_CRIT_RESET = 8'd8;
  localparam logic [CPM_CODE_W-1:0] AVS_LO_RESET = 8'd16;
  localparam logic [CPM_CODE_W-1:0] AVS_HI_RESET = 8'd32;
  localparam logic [TRIM_LIMIT_W-1:0] AVS_MAX_DOWN_RESET = 5'd8;
  localparam logic [TRIM_LIMIT_W-1:0] AVS_MAX_UP_RESET = 5'd8;
  localparam logic [CNT_W-1:0] CPM_TIMEOUT_US_RESET = 16'd4;

  typedef logic signed [TRIM_W-1:0] trim_t;

  // Monitors 0..7 sit in CL0..CL7, 8 in NOC and 9 in MEMCTL
  function automatic int unsigned cpm_domain(int unsigned m);
    if (m < NUM_CLUSTERS) return D_CL0 + m;
    if (m == NUM_CLUSTERS) return D_NOC;
    return D_MEMCTL;
  endfunction

  function automatic rail_e cpm_rail(int unsigned m);
    return (m < NUM_CLUSTERS) ? RAIL_COMPUTE : RAIL_NOC;
  endfunction

  // Domains with a clock on rail r (COMPUTE or NOC)
  function automatic dom_vec_t rail_domains(rail_e r);
    dom_vec_t v;
    v = '0;
    for (int unsigned c = 0; c < NUM_CLOCKS; c++) begin
      if (clk_domain(c) < NUM_DOMAINS && clk_rail(c) == r) v[clk_domain(c)] = 1'b1;
    end
    return v;
  endfunction

  function automatic logic [NUM_CPMS-1:0][DOM_IDX_W-1:0] cpm_domain_table();
    logic [NUM_CPMS-1:0][DOM_IDX_W-1:0] t;
    for (int unsigned m = 0; m < NUM_CPMS; m++) t[m] = DOM_IDX_W'(cpm_domain(m));
    return t;
  endfunction

  function automatic logic [NUM_CPMS-1:0] cpm_rail_table(rail_e r);
    logic [NUM_CPMS-1:0] t;
    for (int unsigned m = 0; m < NUM_CPMS; m++) t[m] = (cpm_rail(m) == r);
    return t;
  endfunction

  localparam logic [NUM_CPMS-1:0][DOM_IDX_W-1:0] CPM_DOMAIN = cpm_domain_table();
  localparam logic [NUM_AVS_RAILS-1:0][NUM_CPMS-1:0] CPM_OF_RAIL = '{
      cpm_rail_table(RAIL_NOC),
      cpm_rail_table(RAIL_COMPUTE)
  };
  localparam dom_vec_t [NUM_AVS_RAILS-1:0] RAIL_DOMAINS = '{
      rail_domains(RAIL_NOC),
      rail_domains(RAIL_COMPUTE)
  };

  typedef struct packed {
    logic                    en;
    logic [AVS_PERIOD_W-1:0] period_us;
    logic [AVS_COUNT_W-1:0]  down_count;
    logic [AVS_STEP_W-1:0]   step_up;
    logic [CPM_CODE_W-1:0]   crit;
    logic [CPM_CODE_W-1:0]   lo;
    logic [CPM_CODE_W-1:0]   hi;
    logic [TRIM_LIMIT_W-1:0] max_down;
    logic [TRIM_LIMIT_W-1:0] max_up;
  } avs_rail_cfg_t;

  typedef struct packed {
    avs_rail_cfg_t [NUM_AVS_RAILS-1:0] rail;
    logic [NUM_AVS_RAILS-1:0]          ctrl_we;     // one cycle, accepted AVS_CTRL write
    logic [NUM_CPMS-1:0]               cpm_mask;    // 1: monitor left out
    logic [CNT_W-1:0]                  cpm_timeout_us;
  } avs_cfg_t;

  typedef struct packed {
    logic crit;
    logic ceiling;
    logic cpm_timeout;
    logic vreg_timeout;
  } avs_err_t;

  typedef struct packed {
    logic [CPM_CODE_W-1:0] margin;  // minimum of the last sample with an answer
    logic [NUM_CPMS-1:0]   live;    // monitors requested by the last sample
    logic                  busy;    // sample running or step outstanding
    logic                  hold;    // frozen, held or stopped
  } avs_rail_stat_t;

  typedef struct packed {
    avs_rail_stat_t [NUM_AVS_RAILS-1:0] rail;
    avs_err_t [NUM_AVS_RAILS-1:0]       err_evt;  // one cycle per cause
  } avs_stat_t;

  // Rail controller side of a trimmed rail
  typedef struct packed {
    trim_t applied;   // trim in the code the regulator last settled to
    logic  step_end;  // one cycle, a trim step ended (settled or timed out)
    logic  timeout;   // with step_end, the step timed out
    logic  busy;      // a trim step runs, or starts in this cycle
  } trim_rsp_t;

  // DROOP-TRIGGERED CLOCK STRETCHING
  localparam int unsigned DROOP_HOLD_W = 8;
  localparam int unsigned DROOP_STEP_W = 8;
  localparam int unsigned DROOP_CNT_W = 16;
  localparam int unsigned DROOP_LEVEL_W = 3;  // 0 none, 1..7 removes one edge of every 9 - level

  localparam logic [DROOP_STEP_W-1:0] DROOP_STEP_MIN = 8'd8;
  localparam logic [DROOP_HOLD_W-1:0] DROOP_HOLD_RESET = 8'd16;
  localparam logic [DROOP_STEP_W-1:0] DROOP_STEP_RESET = 8'd16;
  localparam logic [VCODE_W-1:0] DROOP_MARGIN_RESET = 8'd8;
  localparam logic [CNT_W-1:0] DROOP_LIMIT_US_RESET = 16'd50;

  typedef logic [NUM_CLUSTERS-1:0] cl_vec_t;

  // Register block to shp_droop (sys_clk)
  typedef struct packed {
    cl_vec_t                              en;
    logic                                 evt_irq_en;
    logic [DROOP_HOLD_W-1:0]              hold;
    logic [DROOP_STEP_W-1:0]              step;
    logic [NUM_CLUSTERS-1:0][VCODE_W-1:0] margin;
    logic [CNT_W-1:0]                     limit_us;
    cl_vec_t                              cnt_clr;  // one cycle, DROOP_CNT write
  } droop_cfg_t;

  typedef struct packed {
    cl_vec_t                                  stretching;
    cl_vec_t                                  level;      // synchronized detector outputs
    logic [NUM_CLUSTERS-1:0][DROOP_CNT_W-1:0] count;
    cl_vec_t                                  stuck_evt;  // one cycle
    logic                                     irq_evt;    // one cycle
  } droop_stat_t;

  // shp_droop to the COMPUTE slices, static while a slice runs a stretch
  typedef struct packed {
    cl_vec_t                 en;
    logic [DROOP_HOLD_W-1:0] hold;
    logic [DROOP_STEP_W-1:0] step;
  } droop_slice_cfg_t;

  // ACTIVITY-BASED POWER CAPPING
  localparam int unsigned ACT_CNT_W = 24;  // activity units in one window, saturating
  localparam int unsigned PCAP_LEVEL_W = 3;  // 0 none, k removes one edge of every 9 - k
  localparam int unsigned PCAP_PERIOD_W = 8;
  localparam int unsigned PCAP_RUN_W = 4;
  localparam int unsigned PCAP_HYST_W = 4;
  localparam int unsigned PCAP_TIMEOUT_W = 8;
  localparam int unsigned PCAP_ENERGY_W = 8;
  localparam int unsigned PCAP_EST_W = ACT_CNT_W + PCAP_ENERGY_W;

  localparam logic [PCAP_PERIOD_W-1:0] PCAP_PERIOD_RESET = 8'd10;
  localparam logic [PCAP_RUN_W-1:0] PCAP_RELEASE_RESET = 4'd4;
  localparam logic [PCAP_HYST_W-1:0] PCAP_HYST_RESET = 4'd4;
  localparam logic [PCAP_TIMEOUT_W-1:0] PCAP_TIMEOUT_RESET = 8'd20;
  localparam logic [PCAP_ENERGY_W-1:0] PCAP_ENERGY_RESET = 8'd16;
  localparam logic [PCAP_EST_W-1:0] PCAP_BUDGET_RESET = '1;

  typedef logic [NUM_CLUSTERS-1:0][PCAP_LEVEL_W-1:0] cap_level_vec_t;

  // Register block to shp_pcap (sys_clk)
  typedef struct packed {
    cl_vec_t                                     en;
    logic [PCAP_PERIOD_W-1:0]                    period_us;
    logic [PCAP_RUN_W-1:0]                       release_count;
    logic [PCAP_HYST_W-1:0]                      hyst;
    logic [PCAP_TIMEOUT_W-1:0]                   timeout_us;
    logic [NUM_OPPS-1:0][PCAP_ENERGY_W-1:0]      energy;
    logic [NUM_CLUSTERS-1:0][PCAP_EST_W-1:0]     budget;
  } pcap_cfg_t;

  typedef struct packed {
    logic ceiling;
    logic timeout;
    logic overrun;
  } pcap_err_t;

  typedef struct packed {
    logic [PCAP_LEVEL_W-1:0] level;
    logic [PCAP_RUN_W-1:0]   run;   // judged windows toward a release
    logic                    busy;  // request up or answer outstanding
  } pcap_cl_stat_t;

  // shp_pcap to the register block (sys_clk)
  typedef struct packed {
    pcap_cl_stat_t [NUM_CLUSTERS-1:0]        cl;
    logic [NUM_CLUSTERS-1:0][PCAP_EST_W-1:0] estimate;
    pcap_err_t [NUM_CLUSTERS-1:0]            err_evt;  // one cycle per cause
  } pcap_stat_t;

  // Interrupt causes, bit positions in IRQ_STATUS
  localparam int unsigned IRQ_PD_DONE = 0;
  localparam int unsigned IRQ_PD_ERR = 1;
  localparam int unsigned IRQ_LPI_ERR = 2;
  localparam int unsigned IRQ_CLK_FAIL = 3;
  localparam int unsigned IRQ_DVFS_DONE = 4;
  localparam int unsigned IRQ_DVFS_ERR = 5;
  localparam int unsigned IRQ_THERM_WARN = 6;
  localparam int unsigned IRQ_THERM_CRIT = 7;
  localparam int unsigned IRQ_THERM_FAULT = 8;
  localparam int unsigned IRQ_SYS_MODE = 9;
  localparam int unsigned IRQ_AVS = 10;
  localparam int unsigned IRQ_DROOP = 11;
  localparam int unsigned IRQ_PCAP = 12;
  localparam int unsigned NUM_IRQ = 13;

  // REGISTER MAP
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_LOCK = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h00C;

  localparam logic [APB_ADDR_W-1:0] REG_PD_REQ_SET = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_PD_REQ_CLR = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_PD_TARGET = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_PD_ERR = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_PD_DONE = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_PD_FAULT = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_RUSH_LIMIT = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_PWRGOOD_CNT = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] REG_SW_TIMEOUT = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_DENY_BACKOFF = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_LPI_TIMEOUT = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_LPI_ERR = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] REG_LPI_FORCED = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_RET_EN = 12'h074;
  localparam logic [APB_ADDR_W-1:0] REG_SRAM_OFF = 12'h078;
  localparam logic [APB_ADDR_W-1:0] REG_PD_STAT0 = 12'h080;  // 24 words

  localparam logic [APB_ADDR_W-1:0] REG_RST_REQ = 12'h100;  // always-on window
  localparam logic [APB_ADDR_W-1:0] REG_RST_CAUSE = 12'h104;
  localparam logic [APB_ADDR_W-1:0] REG_RST_CFG = 12'h108;
  localparam logic [APB_ADDR_W-1:0] REG_RST_STAGE_CYCLES = 12'h10C;
  localparam logic [APB_ADDR_W-1:0] REG_SYS_MODE = 12'h140;
  localparam logic [APB_ADDR_W-1:0] REG_SYS_STAT = 12'h144;
  localparam logic [APB_ADDR_W-1:0] REG_IDLE_MASK = 12'h148;
  localparam logic [APB_ADDR_W-1:0] REG_SLEEP_MASK = 12'h14C;
  localparam logic [APB_ADDR_W-1:0] REG_WAKE_EN = 12'h150;
  localparam logic [APB_ADDR_W-1:0] REG_AON_TIMER = 12'h154;
  localparam logic [APB_ADDR_W-1:0] REG_OTP_STAT = 12'h158;
  localparam logic [APB_ADDR_W-1:0] REG_OTP_PDLIST = 12'h15C;
  localparam logic [APB_ADDR_W-1:0] REG_RO_TRIM = 12'h160;
  localparam logic [APB_ADDR_W-1:0] REG_RO_DIV = 12'h164;
  localparam logic [APB_ADDR_W-1:0] AON_WINDOW_LO = 12'h100;
  localparam logic [APB_ADDR_W-1:0] AON_WINDOW_HI = 12'h17F;

  localparam logic [APB_ADDR_W-1:0] REG_CLK_CFG0 = 12'h200;  // 40 words
  localparam logic [APB_ADDR_W-1:0] REG_CLK_STAT0 = 12'h2A0;  // 40 words
  localparam logic [APB_ADDR_W-1:0] REG_FAILOVER_DIV = 12'h340;
  localparam logic [APB_ADDR_W-1:0] REG_CLK_FAIL = 12'h344;
  localparam logic [APB_ADDR_W-1:0] REG_CLKMON_EN = 12'h348;
  localparam logic [APB_ADDR_W-1:0] REG_MON_WINDOW0 = 12'h380;  // 13 meters, 16 bytes each
  localparam logic [APB_ADDR_W-1:0] REG_MON_LIMIT0 = 12'h384;
  localparam logic [APB_ADDR_W-1:0] REG_MON_COUNT0 = 12'h388;

  localparam logic [APB_ADDR_W-1:0] REG_OPP_REQ0 = 12'h500;  // 3 words
  localparam logic [APB_ADDR_W-1:0] REG_OPP_STAT0 = 12'h510;  // 3 words
  localparam logic [APB_ADDR_W-1:0] REG_DVFS_ERR = 12'h520;
  localparam logic [APB_ADDR_W-1:0] REG_DVFS_DONE = 12'h524;
  localparam logic [APB_ADDR_W-1:0] REG_PLL_LOCK_TIMEOUT = 12'h528;
  localparam logic [APB_ADDR_W-1:0] REG_VREG_TIMEOUT = 12'h52C;
  localparam logic [APB_ADDR_W-1:0] REG_OPP_TABLE0 = 12'h600;  // rail*0x80 + entry*0x10
  localparam logic [APB_ADDR_W-1:0] OPP_ENTRY_VCODE = 12'h000;
  localparam logic [APB_ADDR_W-1:0] OPP_ENTRY_PLL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] OPP_ENTRY_LIMIT = 12'h008;

  localparam logic [APB_ADDR_W-1:0] REG_THERM_TRIP0 = 12'h800;  // 8 words
  localparam logic [APB_ADDR_W-1:0] REG_THERM_MAP = 12'h820;
  localparam logic [APB_ADDR_W-1:0] REG_THERM_CAP = 12'h824;
  localparam logic [APB_ADDR_W-1:0] REG_THERM_STAT = 12'h828;
  localparam logic [APB_ADDR_W-1:0] REG_THERM_CFG = 12'h82C;
  localparam logic [APB_ADDR_W-1:0] REG_THERM_RANGE = 12'h830;
  localparam logic [APB_ADDR_W-1:0] REG_THERM_STALE = 12'h834;
  localparam logic [APB_ADDR_W-1:0] REG_THERM_TEMP0 = 12'h840;  // 8 words

  localparam logic [APB_ADDR_W-1:0] REG_AVS_CTRL0 = 12'h900;  // 2 words
  localparam logic [APB_ADDR_W-1:0] REG_AVS_WIN0 = 12'h910;  // 2 words
  localparam logic [APB_ADDR_W-1:0] REG_AVS_LIMIT0 = 12'h920;  // 2 words
  localparam logic [APB_ADDR_W-1:0] REG_CPM_MASK = 12'h930;
  localparam logic [APB_ADDR_W-1:0] REG_CPM_TIMEOUT = 12'h934;
  localparam logic [APB_ADDR_W-1:0] REG_AVS_STAT0 = 12'h940;  // 2 words
  localparam logic [APB_ADDR_W-1:0] REG_AVS_ERR = 12'h950;

  localparam logic [APB_ADDR_W-1:0] REG_DROOP_CTRL = 12'hA00;
  localparam logic [APB_ADDR_W-1:0] REG_DROOP_LIMIT = 12'hA04;
  localparam logic [APB_ADDR_W-1:0] REG_DROOP_STAT = 12'hA08;
  localparam logic [APB_ADDR_W-1:0] REG_DROOP_ERR = 12'hA0C;
  localparam logic [APB_ADDR_W-1:0] REG_DROOP_MARGIN0 = 12'hA20;  // 8 words
  localparam logic [APB_ADDR_W-1:0] REG_DROOP_CNT0 = 12'hA40;  // 8 words

  localparam logic [APB_ADDR_W-1:0] REG_PCAP_CTRL = 12'hB00;
  localparam logic [APB_ADDR_W-1:0] REG_PCAP_ERR = 12'hB04;
  localparam logic [APB_ADDR_W-1:0] REG_PCAP_ENERGY0 = 12'hB20;  // 8 words, one per COMPUTE OPP
  localparam logic [APB_ADDR_W-1:0] REG_PCAP_BUDGET0 = 12'hB40;  // 8 words
  localparam logic [APB_ADDR_W-1:0] REG_PCAP_STAT0 = 12'hB60;  // 8 words
  localparam logic [APB_ADDR_W-1:0] REG_PCAP_EST0 = 12'hB80;  // 8 words

  // Lock groups, bit positions in LOCK
  localparam int unsigned LOCK_CLK = 0;
  localparam int unsigned LOCK_DVFS = 1;
  localparam int unsigned LOCK_THERM = 2;
  localparam int unsigned LOCK_RST = 3;
  localparam int unsigned LOCK_AVS = 4;
  localparam int unsigned LOCK_DROOP = 5;
  localparam int unsigned LOCK_PCAP = 6;

  localparam logic [31:0] PRCM_ID = 32'h5348_0100;

endpackage
