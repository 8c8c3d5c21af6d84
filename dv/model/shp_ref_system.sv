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

  localparam int unsigned DVFS_ERR_LOCK_TIMEOUT = 0;
  localparam int unsigned DVFS_ERR_LOCK_LOST    = 1;
  localparam int unsigned DVFS_ERR_VREG_TIMEOUT = 2;
  localparam int unsigned DVFS_ERR_REFUSED      = 3;

  // Reset OPP table: 50 MHz times fbdiv on COMPUTE and NOC, PLL3 fixed at 450 MHz
  function automatic real opp_mhz(rail_e rail, int opp);
    if (rail == RAIL_SOC) return 450.0;
    return 50.0 * real'(2 + opp);
  endfunction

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
    logic [9:0]       irq_status;
    logic [3:0]       lock;
    rst_cause_e       cause;
    bit               hot;                   // hot shutdown held until a cold reset
    logic [DIV_W-1:0] failover_div;
    dom_vec_t         faulted;               // domains left in FAULT by a switch timeout

    // Pin latencies past their timeouts, set by the test
    int               fault_stage[NUM_DOMAINS];  // 0 none, 1 trickle ack late, 2 main ack late
    bit               lock_slow  [NUM_RAILS];    // every relock on the rail times out
    bit               vreg_slow  [NUM_RAILS];    // every regulator step on the rail times out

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
    logic [9:0]       irq_unsure;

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
      for (int r = 0; r < NUM_RAILS; r++) begin
        lock_slow[r] = 1'b0;
        vreg_slow[r] = 1'b0;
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
    endfunction

    // Boot: every domain on and each rail's boot transition done, then the OTP list as an
    // ordinary power-down request from the boot source
    function verdict_e boot(dom_vec_t otp_list);
      verdict_e verdict;
      pd_done = '0;
      void'(power.boot('0));
      for (int d = 0; d < NUM_DOMAINS; d++) power_up_outcome(d);
      dvfs_done = 3'b111;
      irq_status[IRQ_DVFS_DONE] = 1'b1;
      verdict = VERDICT_ACCEPT;
      if (otp_list != '0) verdict = pd_request(1'b1, otp_list);
      return verdict;
    endfunction

    // A power-up ends in NORMAL, or in FAULT when a switch ack comes after its timeout
    function void power_up_outcome(int d);
      if (fault_stage[d] != 0) begin
        faults++;
        faulted[d] = 1'b1;
        pd_err     = (pd_err & 32'hF) | PD_ERR_TIMEOUT;
        irq_status[IRQ_PD_ERR] = 1'b1;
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

    // Pins of a power-up, or of one that faults on a late switch ack
    function event_list_t up_events(int d);
      event_list_t events;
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
      pd_done |= previous;
      if (previous != '0) irq_status[IRQ_PD_DONE] = 1'b1;
      faulted = '0;
      hot     = 1'b1;
      cause   = CAUSE_THERMAL;
      return previous;
    endfunction

    // POWER REQUESTS
    function verdict_e pd_request(bit power_off, dom_vec_t mask);
      dom_vec_t previous;
      verdict_e verdict;
      previous  = power.target;
      if (hot) begin
        rejected++;
        pd_err = (pd_err & 32'hF) | PD_ERR_STATE;
        irq_status[IRQ_PD_ERR] = 1'b1;
        return VERDICT_STATE;
      end
      verdict = power.apply(power_off, mask);
      if (verdict == VERDICT_ACCEPT) accepted++;
      else rejected++;
      if (verdict == VERDICT_DEP) begin
        pd_err = (pd_err & 32'hF) | PD_ERR_DEP;
        irq_status[IRQ_PD_ERR] = 1'b1;
      end else if (verdict == VERDICT_STATE) begin
        pd_err = (pd_err & 32'hF) | PD_ERR_STATE;
        irq_status[IRQ_PD_ERR] = 1'b1;
      end else begin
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
    function void denied(int d);
      pd_err = (pd_err & 32'hF) | PD_ERR_DENY;
      irq_status[IRQ_PD_ERR] = 1'b1;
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
      goal = effective(r);
      if (waiting[r] && !new_request) return;
      waiting[r] = 1'b0;
      if (goal == opp_cur[r]) return;
      if (refused(r)) begin
        refusals++;
        dvfs_err[4 * r + DVFS_ERR_REFUSED] = 1'b1;
        irq_status[IRQ_DVFS_ERR] = 1'b1;
        waiting[r] = 1'b1;
        return;
      end
      if (goal > opp_cur[r]) begin
        // Raise: voltage, then frequency
        if (vreg_slow[r]) begin
          abort(r, DVFS_ERR_VREG_TIMEOUT);
          return;
        end
        if (relock(r) && lock_slow[r]) begin
          abort(r, DVFS_ERR_LOCK_TIMEOUT);
          return;
        end
      end else begin
        // Lower: frequency, then voltage; a regulator timeout leaves the new frequency running
        if (relock(r) && lock_slow[r]) begin
          abort(r, DVFS_ERR_LOCK_TIMEOUT);
          return;
        end
        if (vreg_slow[r]) begin
          opp_cur[r] = goal;
          if (r == RAIL_COMPUTE) active_pll = !active_pll;
          abort(r, DVFS_ERR_VREG_TIMEOUT);
          return;
        end
      end
      transitions++;
      opp_cur[r]   = goal;
      dvfs_done[r] = 1'b1;
      irq_status[IRQ_DVFS_DONE] = 1'b1;
      if (r == RAIL_COMPUTE) active_pll = !active_pll;
    endfunction

    // Every entry of the reset tables has its own PLL setting on COMPUTE and NOC, one on SOC
    function bit relock(int r);
      return r != RAIL_SOC;
    endfunction

    function void abort(int r, int unsigned cause_bit);
      aborts++;
      dvfs_err[4 * r + cause_bit] = 1'b1;
      irq_status[IRQ_DVFS_ERR] = 1'b1;
      waiting[r] = 1'b1;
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

    // Source that CLK_STAT reports, with the COMPUTE pair resolved
    function clk_src_e stat_src(int unsigned clock);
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
        SRC_PLL2: source = opp_mhz(RAIL_NOC, opp_cur[RAIL_NOC]);
        SRC_PLL3: source = opp_mhz(RAIL_SOC, opp_cur[RAIL_SOC]);
        default:  source = opp_mhz(RAIL_COMPUTE, opp_cur[RAIL_COMPUTE]);
      endcase
      if (therm.throttle() && clk_rail(clock) == RAIL_COMPUTE) source = source / 2.0;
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

    // W1C CLEARS
    function void clear_irq(logic [9:0] bits);
      irq_status &= ~bits;
      irq_unsure &= ~bits;
    endfunction

  endclass

endpackage
