// Transaction-level model of the register outcomes of power, OPP, clock and thermal requests.
`timescale 1ns / 1ps

package shp_ref_system;

  import shp_pkg::*;
  import shp_tb_pkg::*;
  import shp_ref_model::*;
  import shp_ref_clock::*;

  // REGISTER FIELDS
  localparam logic [31:0] ID_VALUE = 32'h5348_0100;

  localparam logic [31:0] PD_ERR_DEP     = 32'h1;
  localparam logic [31:0] PD_ERR_STATE   = 32'h2;
  localparam logic [31:0] PD_ERR_DENY    = 32'h4;
  localparam logic [31:0] PD_ERR_TIMEOUT = 32'h8;
  localparam logic [31:0] PD_ERR_CHAIN   = 32'h10;
  localparam logic [31:0] PD_ERR_TRIM    = 32'h20;
  localparam logic [31:0] PD_ERR_FLAG_MASK = 32'h3F;

  localparam int unsigned DVFS_ERR_LOCK_TIMEOUT = 0;
  localparam int unsigned DVFS_ERR_LOCK_LOST    = 1;
  localparam int unsigned DVFS_ERR_VREG_TIMEOUT = 2;
  localparam int unsigned DVFS_ERR_REFUSED      = 3;
  localparam int unsigned DVFS_ERR_SWITCH_BASE  = 12;  // SWITCH_TIMEOUT of rail r at 12 + r

  // CLOCK RULES
  // A slice takes RO, REF or its own rail's PLL; COMPUTE names either PLL of the pair
  function automatic bit src_legal(int unsigned clock, int src);
    rail_e rail;
    rail = clk_rail(clock);
    if (src == SRC_RO || src == SRC_REF) return 1'b1;
    case (rail)
      RAIL_COMPUTE: return src == SRC_PLL0 || src == SRC_PLL1;
      RAIL_NOC:     return src == SRC_PLL2;
      default:      return src == SRC_PLL3;
    endcase
  endfunction

  function automatic bit clk_cfg_legal(int unsigned clock, logic [31:0] word);
    return src_legal(clock, int'(word[2:0])) && word[14:8] >= 1 && word[14:8] <= 64;
  endfunction

  function automatic bit rail_pll_src(int src);
    return src >= SRC_PLL0;
  endfunction

  // Reset OPP table: COMPUTE and NOC at 50 MHz times (2 + e), SOC fixed at 450 MHz with its
  // code held at 65 from entry 5
  function automatic opp_t reset_entry(int r, int e);
    opp_t entry;
    entry.pll.refdiv  = 6'd1;
    entry.pll.postdiv = 3'd2;
    entry.pll.fbdiv   = (r == RAIL_SOC) ? 12'd9 : 12'(2 + e);
    entry.vcode       = VCODE_W'(((r == RAIL_SOC) ? 40 : 30) + 5 * e);
    if (r == RAIL_SOC && e > 5) entry.vcode = VCODE_W'(65);
    return entry;
  endfunction

  // Generated clock of meters 5 to 12
  function automatic int unsigned meter_clock(int unsigned meter);
    return int'(MON_CLK[meter - 5]);
  endfunction

  typedef struct {
    logic [31:0] flag;
    int unsigned domain;
    req_src_e    src;
  } pd_err_event_t;

  localparam int unsigned CLK_FAIL_REF = NUM_METERS;  // CLK_FAIL bit of the reference loss

  // AVS REGISTERS
  localparam int unsigned AVS_ERR_CRIT         = 0;
  localparam int unsigned AVS_ERR_CEILING      = 1;
  localparam int unsigned AVS_ERR_CPM_TIMEOUT  = 2;
  localparam int unsigned AVS_ERR_VREG_TIMEOUT = 3;
  localparam logic [31:0] AVS_ERR_MASK         = 32'hFF;

  // Element index of a two-rail register array, when the address is one of its words
  function automatic bit avs_reg_rail(logic [APB_ADDR_W-1:0] addr, logic [APB_ADDR_W-1:0] base,
                                      output int unsigned rail);
    rail = 0;
    if (addr == base) return 1'b1;
    if (addr == base + 12'h4) begin
      rail = 1;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit avs_reg_mapped(logic [APB_ADDR_W-1:0] addr);
    int unsigned r;
    return avs_reg_rail(addr, REG_AVS_CTRL0, r) || avs_reg_rail(addr, REG_AVS_WIN0, r)
        || avs_reg_rail(addr, REG_AVS_LIMIT0, r) || avs_reg_rail(addr, REG_AVS_STAT0, r)
        || addr == REG_CPM_MASK || addr == REG_CPM_TIMEOUT || addr == REG_AVS_ERR;
  endfunction

  function automatic logic [31:0] avs_reg_reset(logic [APB_ADDR_W-1:0] addr);
    int unsigned r;
    if (avs_reg_rail(addr, REG_AVS_CTRL0, r)) begin
      return (32'(AVS_STEP_UP_RESET) << 24) | (32'(AVS_DOWN_COUNT_RESET) << 16)
           | (32'(AVS_PERIOD_RESET) << 8);
    end
    if (avs_reg_rail(addr, REG_AVS_WIN0, r)) begin
      return (32'(AVS_HI_RESET) << 16) | (32'(AVS_LO_RESET) << 8) | 32'(AVS_CRIT_RESET);
    end
    if (avs_reg_rail(addr, REG_AVS_LIMIT0, r)) return (32'(AVS_MAX_UP_RESET) << 8) | 32'(AVS_MAX_DOWN_RESET);
    if (addr == REG_CPM_TIMEOUT) return 32'(CPM_TIMEOUT_US_RESET);
    return '0;
  endfunction

  // Bits that an RW register keeps
  function automatic logic [31:0] avs_reg_mask(logic [APB_ADDR_W-1:0] addr);
    int unsigned r;
    if (avs_reg_rail(addr, REG_AVS_CTRL0, r)) return 32'h070F_FF01;
    if (avs_reg_rail(addr, REG_AVS_WIN0, r)) return 32'h00FF_FFFF;
    if (avs_reg_rail(addr, REG_AVS_LIMIT0, r)) return 32'h0000_1F1F;
    if (addr == REG_CPM_MASK) return 32'h3FF;
    if (addr == REG_CPM_TIMEOUT) return 32'hFFFF;
    return '0;
  endfunction

  // Domains with a clock on an AVS rail, from the rail column of the clock table
  function automatic bit on_avs_rail(int d, int r);
    if (r == RAIL_COMPUTE) return d >= D_CL0 && d < D_CL0_MEM + NUM_CLUSTERS;
    return d == D_NOC || d == D_MEMCTL || d == D_L2 || d == D_DMA;
  endfunction

  // AVS_CTRL needs PERIOD, DOWN_COUNT and STEP_UP above 0, AVS_WIN needs CRIT < LO < HI
  function automatic bit avs_value_legal(logic [APB_ADDR_W-1:0] addr, logic [31:0] word);
    int unsigned r;
    if (avs_reg_rail(addr, REG_AVS_CTRL0, r)) return word[15:8] != 0 && word[19:16] != 0 && word[26:24] != 0;
    if (avs_reg_rail(addr, REG_AVS_WIN0, r)) return word[7:0] < word[15:8] && word[15:8] < word[23:16];
    return 1'b1;
  endfunction

  class shp_system_model;

    shp_power_model power;
    therm_model     therm;

    // Register state
    opp_idx_t         opp_req  [NUM_RAILS];
    opp_idx_t         opp_cur  [NUM_RAILS];
    bit               waiting  [NUM_RAILS];  // after an abort or a refusal
    bit               active_pll;            // COMPUTE pair
    clk_src_e         clk_src  [NUM_CLOCKS];
    logic [DIV_W-1:0] clk_div  [NUM_CLOCKS];
    logic [31:0]      pd_err;
    logic [31:0]      dvfs_err;
    logic [2:0]       dvfs_done;
    dom_vec_t         pd_done;
    logic [NUM_IRQ-1:0] irq_status;
    logic [LOCK_AVS:0]  lock;
    rst_cause_e       cause;
    bit               hot;                   // hot shutdown held until a cold reset
    logic [DIV_W-1:0] failover_div;
    dom_vec_t         faulted;               // domains left in FAULT by a switch timeout
    req_src_e         dom_src  [NUM_DOMAINS];  // source that last changed each target bit
    pd_err_event_t    pd_err_log[$];         // PD_ERR events since the last clear
    dom_vec_t         lpi_err;
    dom_vec_t         lpi_forced;

    // DVFS tables and the state of each rail's PLL
    opp_t             opp_table[NUM_RAILS][NUM_OPPS];
    pll_cfg_t         running  [NUM_RAILS];  // configuration of the rail's running PLL
    bit               no_pll   [NUM_RAILS];  // a failed relock left the rail without one
    logic [VCODE_W-1:0] vcode  [NUM_RAILS];  // code the regulator last settled at
    bit               vcode_sure[NUM_RAILS]; // 0 after a regulator timeout

    // Clock meters
    logic [15:0]      mon_window[NUM_METERS];
    logic [31:0]      mon_limit [NUM_METERS];
    logic [NUM_METERS-1:0] mon_en;
    logic [NUM_FAIL_BITS-1:0] clk_fail;
    bit               src_failed [NUM_SRCS];

    // Pin latencies past their timeouts, set by the test
    int               fault_stage[NUM_DOMAINS];  // 0 none, 1 trickle ack late, 2 main ack late
    int               avs_applied[NUM_AVS_RAILS]; // applied trim as the test has driven it
    bit               lock_slow  [NUM_RAILS];    // every relock on the rail times out
    bit               vreg_slow  [NUM_RAILS];    // every regulator step on the rail times out
    int               lock_late_from[NUM_RAILS]; // relocks to this entry and above time out
    bit               switch_slow[NUM_RAILS];    // slices never report the move or the park

    // Outcome counts for the run summary
    int unsigned      accepted;
    int unsigned      rejected;
    int unsigned      faults;
    int unsigned      aborts;
    int unsigned      refusals;
    int unsigned      transitions;

    // Outcomes that depend on timing the model does not follow are masked until the next clear
    dom_vec_t         pd_done_unsure;
    logic [2:0]       dvfs_done_unsure;
    logic [NUM_IRQ-1:0] irq_unsure;

    // Adaptive voltage scaling registers
    logic [31:0]      avs_ctrl [NUM_AVS_RAILS];
    logic [31:0]      avs_win  [NUM_AVS_RAILS];
    logic [31:0]      avs_limit[NUM_AVS_RAILS];
    logic [31:0]      cpm_mask;
    logic [31:0]      cpm_timeout;
    logic [31:0]      avs_err;

    function new();
      power = new();
      therm = new();
      accepted    = 0;
      rejected    = 0;
      faults      = 0;
      aborts      = 0;
      refusals    = 0;
      transitions = 0;
      for (int d = 0; d < NUM_DOMAINS; d++) fault_stage[d] = 0;
      for (int r = 0; r < NUM_AVS_RAILS; r++) avs_applied[r] = 0;
      for (int r = 0; r < NUM_RAILS; r++) begin
        lock_slow[r]      = 1'b0;
        vreg_slow[r]      = 1'b0;
        lock_late_from[r] = NUM_OPPS;
        switch_slow[r]    = 1'b0;
      end
      reset_cold();
      cause = CAUSE_POR;
    endfunction

    // A cold reset returns every register outside the always-on window to its reset value
    function void reset_cold();
      power.reset_cold();
      therm = new();
      for (int r = 0; r < NUM_RAILS; r++) begin
        opp_req[r] = '0;
        opp_cur[r] = '0;
        waiting[r] = 1'b0;
      end
      active_pll = 1'b0;
      for (int c = 0; c < NUM_CLOCKS; c++) begin
        clk_src[c] = SRC_RO;
        clk_div[c] = DIV_W'(1);
      end
      for (int r = 0; r < NUM_RAILS; r++) begin
        for (int e = 0; e < NUM_OPPS; e++) opp_table[r][e] = reset_entry(r, e);
        running[r]    = opp_table[r][0].pll;
        no_pll[r]     = 1'b0;
        vcode[r]      = opp_table[r][0].vcode;
        vcode_sure[r] = 1'b1;
      end
      for (int m = 0; m < NUM_METERS; m++) begin
        mon_window[m] = 16'd2000;
        mon_limit[m]  = 32'hFFFF_0000;
      end
      foreach (src_failed[s]) src_failed[s] = 1'b0;
      mon_en     = '0;
      clk_fail   = '0;
      foreach (dom_src[d]) dom_src[d] = REQ_FW;
      pd_err_log.delete();
      lpi_err    = '0;
      lpi_forced = '0;
      pd_err           = '0;
      dvfs_err         = '0;
      dvfs_done        = '0;
      pd_done          = '0;
      irq_status       = '0;
      lock             = '0;
      failover_div     = FAILOVER_DIV_RESET;
      hot              = 1'b0;
      faulted          = '0;
      pd_done_unsure   = '0;
      dvfs_done_unsure = '0;
      irq_unsure       = '0;
      for (int r = 0; r < NUM_AVS_RAILS; r++) begin
        avs_ctrl[r]  = avs_reg_reset(REG_AVS_CTRL0);
        avs_win[r]   = avs_reg_reset(REG_AVS_WIN0);
        avs_limit[r] = avs_reg_reset(REG_AVS_LIMIT0);
      end
      cpm_mask    = avs_reg_reset(REG_CPM_MASK);
      cpm_timeout = avs_reg_reset(REG_CPM_TIMEOUT);
      avs_err     = '0;
      for (int r = 0; r < NUM_AVS_RAILS; r++) avs_applied[r] = 0;
    endfunction

    // Boot: every domain on and each rail's boot transition done, then the OTP list as an
    // ordinary power-down request from the boot source
    function verdict_e boot(dom_vec_t otp_list);
      verdict_e verdict;
      pd_done = '0;
      void'(power.boot('0));
      foreach (dom_src[d]) dom_src[d] = REQ_BOOT;
      for (int d = 0; d < NUM_DOMAINS; d++) power_up_outcome(d);
      dvfs_done = 3'b111;
      irq_status[IRQ_DVFS_DONE] = 1'b1;
      verdict = VERDICT_ACCEPT;
      if (otp_list != '0) verdict = pd_request(1'b1, otp_list, REQ_BOOT);
      return verdict;
    endfunction

    // A power-up on a rail with a negative applied trim is held in PD_RESET until its clearing
    // step settles. A clearing step that times out faults the held domain.
    function bit trim_fault_due(int d);
      for (int r = 0; r < NUM_AVS_RAILS; r++) begin
        if (on_avs_rail(d, r) && avs_applied[r] < 0 && vreg_slow[r]) return 1'b1;
      end
      return 1'b0;
    endfunction

    // A power-up ends in NORMAL, or in FAULT when a switch ack comes after its timeout or the
    // clearing step of a held reset release times out
    function void power_up_outcome(int d);
      if (fault_stage[d] != 0) begin
        faults++;
        faulted[d] = 1'b1;
        pd_error(PD_ERR_TIMEOUT, d, dom_src[d]);
      end else if (trim_fault_due(d)) begin
        faults++;
        faulted[d] = 1'b1;
        pd_error(PD_ERR_TRIM, d, dom_src[d]);
      end else begin
        faulted[d] = 1'b0;
        pd_done[d] = 1'b1;
        irq_status[IRQ_PD_DONE] = 1'b1;
      end
    endfunction

    function pd_state_e final_state(int d);
      if (faulted[d]) return PD_FAULT;
      return power.target[d] ? PD_NORMAL : PD_OFF;
    endfunction

    // Pins of a power-up, or of one that faults on a late switch ack or a dead clearing step
    function event_list_t up_events(int d);
      event_list_t events;
      if (fault_stage[d] == 0 && trim_fault_due(d)) return trim_fault_events(d);
      if (fault_stage[d] == 0) return power.power_up(d);
      events.push_back(EV_TRICKLE_ON);
      if (fault_stage[d] == 2) begin
        events.push_back(EV_TRICKLE_ACK);
        events.push_back(EV_MAIN_ON);
        events.push_back(EV_MAIN_OFF);
      end
      events.push_back(EV_TRICKLE_OFF);
      return events;
    endfunction

    // The held domain leaves RESET by the path of a cancelled power-up, one pin a cycle
    function event_list_t trim_fault_events(int d);
      event_list_t events;
      events.push_back(EV_TRICKLE_ON);
      events.push_back(EV_TRICKLE_ACK);
      events.push_back(EV_MAIN_ON);
      events.push_back(EV_MAIN_ACK);
      events.push_back(EV_ISO_OFF);
      events.push_back(EV_ISO_ON);
      events.push_back(EV_MAIN_OFF);
      events.push_back(EV_TRICKLE_OFF);
      return events;
    endfunction

    // A domain in FAULT leaves it for OFF without moving a pin
    function event_list_t down_events(int d);
      event_list_t events;
      if (faulted[d]) return events;
      return power.power_down(d);
    endfunction

    // Every on domain goes down and firmware requests are refused until a cold reset
    function dom_vec_t hot_shutdown();
      dom_vec_t previous;
      previous = power.target;
      power.target = '0;
      for (int d = 0; d < NUM_DOMAINS; d++) if (previous[d]) dom_src[d] = REQ_HOT;
      pd_done |= previous;
      if (previous != '0) irq_status[IRQ_PD_DONE] = 1'b1;
      faulted = '0;
      hot     = 1'b1;
      cause   = CAUSE_THERMAL;
      return previous;
    endfunction

    // POWER REQUESTS
    function verdict_e pd_request(bit power_off, dom_vec_t mask, req_src_e src = REQ_FW);
      dom_vec_t previous;
      dom_vec_t candidate;
      verdict_e verdict;
      previous  = power.target;
      candidate = power_off ? previous & ~mask : previous | mask;
      if (hot) begin
        rejected++;
        pd_error(PD_ERR_STATE, 31, src);
        return VERDICT_STATE;
      end
      verdict = power.apply(power_off, mask);
      if (verdict == VERDICT_ACCEPT) accepted++;
      else rejected++;
      if (verdict == VERDICT_DEP) begin
        pd_error(PD_ERR_DEP, error_domain(verdict, candidate), src);
      end else if (verdict == VERDICT_STATE) begin
        pd_error(PD_ERR_STATE, 31, src);
      end else begin
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          if (power.target[d] != previous[d]) dom_src[d] = src;
        end
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          if (power.target[d] && (!previous[d] || (faulted[d] && !power_off && mask[d]))) begin
            power_up_outcome(d);
          end else if (!power.target[d] && previous[d]) begin
            faulted[d] = 1'b0;
            pd_done[d] = 1'b1;
            irq_status[IRQ_PD_DONE] = 1'b1;
          end
        end
      end
      return verdict;
    endfunction

    // PD_ERR.DOMAIN of a rejected request: the lowest domain on with a parent off, or 31
    function int unsigned error_domain(verdict_e verdict, dom_vec_t candidate);
      if (verdict == VERDICT_STATE) return 31;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (candidate[d] && (candidate & dom_parents(d)) != dom_parents(d)) return d;
      end
      return 31;
    endfunction

    // A device that denies its quiesce returns the domain to NORMAL; the power-down is retried
    // after DENY_BACKOFF cycles in NORMAL
    function void denied(int d);
      pd_error(PD_ERR_DENY, d, dom_src[d]);
    endfunction

    // A request that overtook a denying power-down may come before some of its denies
    function void withdraw_denies(int d, int unsigned count);
      pd_err_event_t kept[$];
      foreach (pd_err_log[i]) begin
        if (count != 0 && pd_err_log[i].flag == PD_ERR_DENY && pd_err_log[i].domain == d) count--;
        else kept.push_back(pd_err_log[i]);
      end
      pd_err_log = kept;
      pd_err     = '0;
      foreach (pd_err_log[i]) pd_err |= pd_err_log[i].flag;
      irq_status[IRQ_PD_ERR] = pd_err_log.size() != 0;
    endfunction

    // PD_ERR EVENTS
    // Each event sets its flag and writes DOMAIN and SRC; a domain controller event and a chain
    // timeout take the source that last changed the domain's target bit
    function void pd_error(logic [31:0] flag, int unsigned domain, req_src_e src);
      pd_err_event_t entry;
      entry.flag   = flag;
      entry.domain = domain;
      entry.src    = src;
      pd_err_log.push_back(entry);
      pd_err = (pd_err & PD_ERR_FLAG_MASK) | flag;
      irq_status[IRQ_PD_ERR] = 1'b1;
    endfunction

    // The release chain stopped waiting for a domain
    function void chain_timeout(int d);
      pd_error(PD_ERR_CHAIN, d, dom_src[d]);
    endfunction

    // SYS_MODE exit and wake: every domain on from the mode source
    function void mode_all_on();
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (!power.target[d]) dom_src[d] = REQ_MODE;
      end
      power.target = DOM_ALL;
    endfunction

    // SYS_MODE entry to OFF: every domain off from the mode source
    function void mode_all_off();
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (power.target[d]) dom_src[d] = REQ_MODE;
      end
      power.target = '0;
    endfunction

    // DOMAIN and SRC come from one of the events since the clear; exactly when only one
    // domain and source were reported. Returns 1 when the word fits.
    function bit pd_err_fields_fit(logic [31:0] word);
      if (pd_err_log.size() == 0) return 1'b1;
      foreach (pd_err_log[i]) begin
        if (word[20:16] == 5'(pd_err_log[i].domain) && word[9:8] == 2'(pd_err_log[i].src)) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function bit pd_err_fields_exact();
      if (pd_err_log.size() == 0) return 1'b0;
      foreach (pd_err_log[i]) begin
        if (pd_err_log[i].domain != pd_err_log[0].domain || pd_err_log[i].src != pd_err_log[0].src) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    function string pd_err_expected();
      string text;
      text = "";
      foreach (pd_err_log[i]) begin
        text = {text, $sformatf(" {flag 'h%0h DOMAIN %0d SRC %0d}", pd_err_log[i].flag,
                                pd_err_log[i].domain, pd_err_log[i].src)};
      end
      return text;
    endfunction

    function void clear_pd_err(logic [31:0] bits);
      pd_err &= ~bits;
      pd_err_log.delete();
    endfunction

    // LPI HANDSHAKES
    // An unforced handshake past LPI_TIMEOUT is reported and keeps waiting
    function void lpi_timeout(int d);
      lpi_err[d] = 1'b1;
      irq_status[IRQ_LPI_ERR] = 1'b1;
    endfunction

    // Hot shutdown and warm reset move past a timeout and log it as forced
    function void lpi_force(int d);
      lpi_forced[d] = 1'b1;
    endfunction

    // Wait of a handshake before it is reported, between LPI_TIMEOUT - 1 and LPI_TIMEOUT
    // microseconds, with 0 acting as 1
    function void lpi_timeout_window(int unsigned value, output realtime earliest,
                                     output realtime latest);
      if (value == 0) value = 1;
      earliest = (value - 1) * 1us;
      latest   = value * 1us;
    endfunction

    // OPP RULES
    function opp_idx_t effective(int r);
      return effective_opp(opp_req[r], therm.cap(r));
    endfunction

    // NOC relock is refused while MEMCTL_PHY runs ungated on PLL2
    function bit refused(int r);
      if (r != RAIL_NOC) return 1'b0;
      return clk_src[C_MEMCTL_PHY] == SRC_PLL2 && power.target[D_MEMCTL];
    endfunction

    // The rail is idle at opp_cur when its effective target may have changed
    function void rail_update(int r, bit new_request);
      opp_idx_t goal;
      opp_idx_t from;
      bit       relock;
      goal = effective(r);
      if (waiting[r] && !new_request) return;
      waiting[r] = 1'b0;
      if (goal == opp_cur[r] && !(no_pll[r] && new_request)) return;
      if (refused(r)) begin
        refusals++;
        dvfs_err[4 * r + DVFS_ERR_REFUSED] = 1'b1;
        irq_status[IRQ_DVFS_ERR] = 1'b1;
        waiting[r] = 1'b1;
        return;
      end
      from   = opp_cur[r];
      relock = relock_needed(r, goal);

      // Raise: voltage, then frequency
      if (goal > from) begin
        if (vreg_slow[r]) begin
          vcode_sure[r] = 1'b0;
          abort(r, DVFS_ERR_VREG_TIMEOUT);
          return;
        end
        vcode[r]      = opp_table[r][goal].vcode;
        vcode_sure[r] = 1'b1;
      end

      // PLL step, put back on a failure
      if (relock) begin
        if (lock_late(r, goal)) begin
          relock_failed(r, goal > from);
          abort(r, DVFS_ERR_LOCK_TIMEOUT);
          return;
        end
        if (switch_slow[r]) begin
          switch_failed(r, goal > from);
          abort_at(r, DVFS_ERR_SWITCH_BASE + r);
          return;
        end
        running[r] = opp_table[r][goal].pll;
        no_pll[r]  = 1'b0;
        if (r == RAIL_COMPUTE) active_pll = !active_pll;
      end

      // Lower: voltage after the frequency; a regulator timeout leaves the new frequency
      opp_cur[r] = goal;
      if (goal < from) begin
        if (vreg_slow[r]) begin
          vcode_sure[r] = 1'b0;
          abort(r, DVFS_ERR_VREG_TIMEOUT);
          return;
        end
        vcode[r]      = opp_table[r][goal].vcode;
        vcode_sure[r] = 1'b1;
      end
      transitions++;
      dvfs_done[r] = 1'b1;
      irq_status[IRQ_DVFS_DONE] = 1'b1;
    endfunction

    // A relock is needed when the entry's PLL setting differs from the running one, or the
    // rail has no running PLL
    function bit relock_needed(int r, opp_idx_t goal);
      return no_pll[r] || opp_table[r][goal].pll != running[r];
    endfunction

    function bit lock_late(int r, opp_idx_t entry);
      return lock_slow[r] || int'(entry) >= lock_late_from[r];
    endfunction

    // COMPUTE disables the spare. NOC and SOC relock the old setting, and when that fails too
    // the rail is left with its slices parked on the reference. A raise steps the regulator back.
    function void relock_failed(int r, bit raise);
      if (r != RAIL_COMPUTE && lock_late(r, opp_cur[r])) no_pll[r] = 1'b1;
      if (raise) step_back(r);
    endfunction

    // Slices that never report: the move or park is undone without touching the old PLL
    function void switch_failed(int r, bit raise);
      if (raise) step_back(r);
    endfunction

    function void step_back(int r);
      if (vreg_slow[r]) begin
        vcode_sure[r] = 1'b0;
        dvfs_err[4 * r + DVFS_ERR_VREG_TIMEOUT] = 1'b1;
      end else begin
        vcode[r]      = opp_table[r][opp_cur[r]].vcode;
        vcode_sure[r] = 1'b1;
      end
    endfunction

    function void abort(int r, int unsigned cause_bit);
      abort_at(r, 4 * r + cause_bit);
    endfunction

    function void abort_at(int r, int unsigned index);
      aborts++;
      dvfs_err[index] = 1'b1;
      irq_status[IRQ_DVFS_ERR] = 1'b1;
      waiting[r] = 1'b1;
    endfunction

    function void opp_entry_written(int r, int e, opp_t entry);
      opp_table[r][e] = entry;
    endfunction

    function real rail_mhz(int r);
      if (no_pll[r]) return REF_MHZ;
      return pll_mhz(running[r]);
    endfunction

    function bit opp_request(int r, logic [31:0] word);
      if (word > 32'd7) return 1'b0;
      opp_req[r] = opp_idx_t'(word);
      rail_update(r, 1'b1);
      return 1'b1;
    endfunction

    // Rails whose cap moved start again, even after an abort
    function void caps_changed(opp_idx_t previous[NUM_RAILS]);
      for (int r = 0; r < NUM_RAILS; r++) begin
        if (therm.cap(r) != previous[r]) rail_update(r, 1'b1);
      end
    endfunction

    function void caps(output opp_idx_t value[NUM_RAILS]);
      for (int r = 0; r < NUM_RAILS; r++) value[r] = therm.cap(r);
    endfunction

    // CLOCK CONFIGURATION
    function bit clk_cfg(int unsigned clock, logic [31:0] word);
      if (lock[0] || !clk_cfg_legal(clock, word)) return 1'b0;
      clk_src[clock] = clk_src_e'(word[2:0]);
      clk_div[clock] = word[14:8];
      return 1'b1;
    endfunction

    // Registers of a locked group refuse every write
    function bit locked(int unsigned group);
      return lock[group];
    endfunction

    function bit failover_div_write(logic [31:0] word);
      if (lock[0] || word[6:0] < 1 || word[6:0] > 64) return 1'b0;
      failover_div = word[6:0];
      return 1'b1;
    endfunction

    // Source that CLK_STAT reports, with the COMPUTE pair resolved, a failover and a park on
    // the reference of a rail left without its PLL
    function clk_src_e stat_src(int unsigned clock);
      if (failed_over(clock)) return src_failed[SRC_RO] ? SRC_REF : SRC_RO;
      if (clk_rail(clock) == RAIL_COMPUTE && (clk_src[clock] == SRC_PLL0 || clk_src[clock] == SRC_PLL1)) begin
        return active_pll ? SRC_PLL1 : SRC_PLL0;
      end
      if (rail_pll_src(clk_src[clock]) && no_pll[clk_rail(clock)]) return SRC_REF;
      return clk_src[clock];
    endfunction

    function bit parked(int unsigned clock);
      return !failed_over(clock) && rail_pll_src(clk_src[clock]) && no_pll[clk_rail(clock)];
    endfunction

    // CLK_STAT of a slice at rest: SRC, DIV, FAILOVER, PARKED and GATED
    function logic [31:0] clk_stat(int unsigned clock);
      logic [31:0] word;
      word        = '0;
      word[2:0]   = stat_src(clock);
      word[14:8]  = failed_over(clock) ? failover_div : clk_div[clock];
      word[17]    = failed_over(clock);
      word[18]    = parked(clock);
      word[19]    = gated(clock);
      return word;
    endfunction

    // CLOCK METERS
    function bit mon_window_write(int unsigned meter, logic [31:0] word);
      if (lock[0] || !meter_window_ok(meter, word, mon_en[meter])) return 1'b0;
      mon_window[meter] = word[15:0];
      return 1'b1;
    endfunction

    function bit mon_limit_write(int unsigned meter, logic [31:0] word);
      if (lock[0] || mon_en[meter]) return 1'b0;
      mon_limit[meter] = word;
      return 1'b1;
    endfunction

    function bit clkmon_en_write(logic [31:0] word);
      if (lock[0]) return 1'b0;
      mon_en = word[NUM_METERS-1:0];
      return 1'b1;
    endfunction

    // Limits a meter's count is checked against: a PLL's come with its rail's running entry,
    // a generated clock on a PLL takes that PLL's, one on RO or REF its own
    function logic [31:0] meter_limits(int unsigned meter, output int unsigned div);
      clk_src_e src;
      div = 1;
      if (meter == 0) return mon_limit[0];
      if (meter <= 4) return pll_limits(clk_src_e'(int'(SRC_PLL0) + meter - 1));
      src = stat_src(meter_clock(meter));
      if (!rail_pll_src(src)) return mon_limit[meter];
      div = failed_over(meter_clock(meter)) ? failover_div : clk_div[meter_clock(meter)];
      return pll_limits(src);
    endfunction

    // Limits of the reset table's running entry, 5 % either side of a 2000-cycle count
    function logic [31:0] pll_limits(clk_src_e src);
      int unsigned nominal;
      int unsigned r;
      r = (src == SRC_PLL2) ? RAIL_NOC : (src == SRC_PLL3) ? RAIL_SOC : RAIL_COMPUTE;
      nominal = int'(pll_mhz(running[r]) * 20.0);
      return {16'(nominal + nominal / 20), 16'(nominal - nominal / 20)};
    endfunction

    // Verdict of one window of an enabled meter, with the clock at a given frequency
    function meter_verdict_e meter_verdict(int unsigned meter, real mhz);
      logic [31:0] limits;
      int unsigned div;
      limits = meter_limits(meter, div);
      return meter_check(meter_count(mhz, meter_window(mon_window[meter])), div, limits[15:0],
                         limits[31:16]);
    endfunction

    // A meter fails: CLK_FAIL and the interrupt. Every slice on the failed source, or the one
    // monitored clock, runs on the RO with FAILOVER_DIV (the reference if the RO failed).
    function void meter_failed(int unsigned meter);
      if (meter == 0) src_failed[SRC_RO] = 1'b1;
      else if (meter < 5) src_failed[int'(SRC_PLL0) + meter - 1] = 1'b1;
      clk_fail[meter] = 1'b1;
      irq_status[IRQ_CLK_FAIL] = 1'b1;
    endfunction

    // Reference loss: CLK_FAIL bit 13, and slices on REF move to the RO
    function void ref_lost();
      src_failed[SRC_REF] = 1'b1;
      clk_fail[CLK_FAIL_REF] = 1'b1;
      irq_status[IRQ_CLK_FAIL] = 1'b1;
    endfunction

    // Failover is sticky until the meter's CLK_FAIL bit is cleared
    function void clk_fail_clear(logic [31:0] bits);
      for (int m = 0; m < 5; m++) begin
        if (bits[m]) src_failed[(m == 0) ? int'(SRC_RO) : int'(SRC_PLL0) + m - 1] = 1'b0;
      end
      if (bits[CLK_FAIL_REF]) src_failed[SRC_REF] = 1'b0;
      clk_fail &= ~bits[NUM_FAIL_BITS-1:0];
    endfunction

    function bit failed_over(int unsigned clock);
      if (src_failed[resolve_own(clock)]) return 1'b1;
      for (int m = 5; m < NUM_METERS; m++) if (clk_fail[m] && meter_clock(m) == clock) return 1'b1;
      return 1'b0;
    endfunction

    // Source a slice would run on without a failover
    function clk_src_e resolve_own(int unsigned clock);
      if (clk_rail(clock) == RAIL_COMPUTE && (clk_src[clock] == SRC_PLL0 || clk_src[clock] == SRC_PLL1)) begin
        return active_pll ? SRC_PLL1 : SRC_PLL0;
      end
      return clk_src[clock];
    endfunction

    function bit gated(int unsigned clock);
      int unsigned d;
      d = clk_domain(clock);
      if (d >= NUM_DOMAINS) return 1'b0;
      return !power.target[d] || faulted[d];
    endfunction

    function real clock_mhz(int unsigned clock, real ro_mhz);
      real source;
      case (stat_src(clock))
        SRC_RO:   source = ro_mhz;
        SRC_REF:  source = REF_MHZ;
        SRC_PLL2: source = rail_mhz(RAIL_NOC);
        SRC_PLL3: source = rail_mhz(RAIL_SOC);
        default:  source = rail_mhz(RAIL_COMPUTE);
      endcase
      if (therm.throttle() && clk_rail(clock) == RAIL_COMPUTE) source = source / 2.0;
      if (failed_over(clock)) return source / real'(failover_div);
      return source / real'(clk_div[clock]);
    endfunction

    // THERMAL
    function void trip_written(int s, logic [31:0] word);
      therm.trip[s].warn = word[11:0];
      therm.trip[s].crit = word[23:12];
      therm.trip[s].hyst = word[31:24];
    endfunction

    // A sensor whose code is held long enough for the filter to settle within its floor
    // Returns 1 when the sensor starts a hot shutdown
    function bit sensor_settled(int s, logic [TEMP_W-1:0] code);
      bit was_warn;
      bit was_crit;
      was_warn = therm.warn[s];
      was_crit = therm.crit[s];
      for (int i = 0; i < 64; i++) therm.sample(s, code);
      if (therm.warn[s] && !was_warn) irq_status[IRQ_THERM_WARN] = 1'b1;
      if (therm.crit[s] && !was_crit) irq_status[IRQ_THERM_CRIT] = 1'b1;
      return therm.crit[s] && !hot;
    endfunction

    function logic [31:0] therm_stat();
      logic [31:0] word;
      word = '0;
      for (int s = 0; s < NUM_SENSORS; s++) begin
        word[s]      = therm.warn[s];
        word[8 + s]  = therm.crit[s];
        word[16 + s] = therm.range_fault[s] || therm.stale[s];
      end
      return word;
    endfunction

    // ADAPTIVE VOLTAGE SCALING REGISTERS
    // Returns 0 when the write is refused with PSLVERR
    function bit avs_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] word);
      int unsigned r;
      if (!avs_reg_mapped(addr)) return 1'b0;
      if (addr == REG_AVS_ERR) begin
        avs_err &= ~(word & AVS_ERR_MASK);
        return 1'b1;
      end
      if (avs_reg_rail(addr, REG_AVS_STAT0, r)) return 1'b0;
      if (lock[LOCK_AVS] && !avs_locked_ctrl_ok(addr, word)) return 1'b0;
      if (!avs_value_legal(addr, word)) return 1'b0;
      word &= avs_reg_mask(addr);
      if (avs_reg_rail(addr, REG_AVS_CTRL0, r)) avs_ctrl[r] = word;
      if (avs_reg_rail(addr, REG_AVS_WIN0, r)) avs_win[r] = word;
      if (avs_reg_rail(addr, REG_AVS_LIMIT0, r)) avs_limit[r] = word;
      if (addr == REG_CPM_MASK) cpm_mask = word;
      if (addr == REG_CPM_TIMEOUT) cpm_timeout = word;
      return 1'b1;
    endfunction

    // Under the AVS lock an AVS_CTRL write is taken only when it keeps PERIOD, DOWN_COUNT and
    // STEP_UP and does not set EN, so firmware can still stop a loop or restart a stopped one
    function bit avs_locked_ctrl_ok(logic [APB_ADDR_W-1:0] addr, logic [31:0] word);
      int unsigned r;
      logic [31:0] fields;
      if (!avs_reg_rail(addr, REG_AVS_CTRL0, r)) return 1'b0;
      fields = avs_reg_mask(addr) & ~32'h1;
      if ((word & fields) != (avs_ctrl[r] & fields)) return 1'b0;
      return !(word[0] && !avs_ctrl[r][0]);
    endfunction

    // Value a read returns, for every AVS register but AVS_STAT
    function logic [31:0] avs_read(logic [APB_ADDR_W-1:0] addr);
      int unsigned r;
      if (avs_reg_rail(addr, REG_AVS_CTRL0, r)) return avs_ctrl[r];
      if (avs_reg_rail(addr, REG_AVS_WIN0, r)) return avs_win[r];
      if (avs_reg_rail(addr, REG_AVS_LIMIT0, r)) return avs_limit[r];
      if (addr == REG_CPM_MASK) return cpm_mask;
      if (addr == REG_CPM_TIMEOUT) return cpm_timeout;
      if (addr == REG_AVS_ERR) return avs_err;
      return '0;
    endfunction

    // An AVS error sets its AVS_ERR bit and the AVS interrupt cause
    function void avs_error(int unsigned rail, int unsigned cause);
      avs_err[4 * rail + cause] = 1'b1;
      irq_status[IRQ_AVS] = 1'b1;
    endfunction

    // W1C CLEARS
    function void clear_irq(logic [NUM_IRQ-1:0] bits);
      irq_status &= ~bits;
      irq_unsure &= ~bits;
    endfunction

  endclass

endpackage
