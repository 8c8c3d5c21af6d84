// Transaction-level model of the system modes, the cluster P-Channels and the retention contents.
`timescale 1ns / 1ps

package shp_ref_modes;

  import shp_pkg::*;
  import shp_tb_pkg::*;
  import shp_ref_model::*;

  localparam int unsigned WAKE_PIN    = 0;
  localparam int unsigned WAKE_HOST   = 1;
  localparam int unsigned WAKE_TIMER  = 2;
  localparam int unsigned WAKE_DEVICE = 3;

  localparam int unsigned ABORT_NONE    = 0;
  localparam int unsigned ABORT_WAKE    = 1;
  localparam int unsigned ABORT_DENY    = 2;
  localparam int unsigned ABORT_REFUSED = 3;
  localparam int unsigned ABORT_WARM    = 4;

  localparam logic [31:0] RET_RESET_VALUE = 32'h0;

  // IRQ_STATUS bits the model decides after a mode step; the others depend on the clocks,
  // rails and sensors and are left to their own tests
  localparam logic [9:0] IRQ_DECIDED = 10'((1 << IRQ_PD_DONE) | (1 << IRQ_PD_ERR) | (1 << IRQ_LPI_ERR)
                                           | (1 << IRQ_CLK_FAIL) | (1 << IRQ_DVFS_ERR)
                                           | (1 << IRQ_SYS_MODE));

  // How far a power-down had got when its request was overtaken
  typedef struct {
    int unsigned main_steps;   // power events of the predicted power-down seen, in order
    int unsigned p_steps;      // P-Channel events of the predicted move seen, in order
  } reach_t;

  // ABORT SOURCES AT THE PINS
  // Edges that can abort an entry, logged by shp_ref_abort_watch from time zero
  typedef enum int {
    SRC_WAKE_PIN,
    SRC_HOST_WAKE,
    SRC_QDENY,
    SRC_QACTIVE,
    SRC_PACTIVE
  } abort_src_e;

  typedef struct {
    abort_src_e  kind;
    int unsigned index;
    logic [3:0]  level;
    realtime     time_ns;
    longint      sys_cycle;
  } abort_src_t;

  abort_src_t source_log[$];

  function automatic void log_source(abort_src_e kind, int unsigned index, logic [3:0] level);
    abort_src_t entry;
    entry.kind      = kind;
    entry.index     = index;
    entry.level     = level;
    entry.time_ns   = $realtime;
    entry.sys_cycle = sys_cycles;
    source_log.push_back(entry);
  endfunction

  // Level of an activity input at a time, from its last logged change
  function automatic logic [3:0] source_level(abort_src_e kind, int unsigned index, realtime at);
    logic [3:0] level;
    level = '0;
    foreach (source_log[i]) begin
      if (source_log[i].time_ns > at) break;
      if (source_log[i].kind == kind && source_log[i].index == index) level = source_log[i].level;
    end
    return level;
  endfunction

  // ABORT WINDOW
  // The exit target of an aborted SLEEP or OFF entry reaches the domain controllers between
  // these bounds after the abort's source edge at the pins (see the model notes)
  localparam int unsigned ABORT_MIN_REF = 1;
  localparam int unsigned ABORT_MIN_SYS = 7;
  localparam int unsigned ABORT_MAX_REF = 8;
  localparam int unsigned ABORT_MAX_SYS = 48;
  localparam real         REF_PERIOD_NS = 10.0;

  // QREQn and the P-Channel pins follow the controller's state through shp_lpi
  localparam int unsigned LPI_PIN_SYS = 3;

  // Latest time a controller may still take a forward step, earliest a step back
  typedef struct {
    realtime source;
    realtime earliest;
    realtime latest;
    real     sys_ns;
    string   cause;
  } abort_window_t;

  class shp_mode_model;

    shp_power_model power;

    // SYS_MODE, SYS_STAT and the always-on window
    sys_mode_e   mode;
    sys_mode_e   requested;
    bit          entry;
    bit          exit_busy;
    bit          boot_done;
    bit          hot;
    int unsigned abort_cause;
    int unsigned abort_domain;
    logic [3:0]  wake_en;
    logic [3:0]  wake_cause;
    dom_vec_t    idle_mask;
    dom_vec_t    sleep_mask;
    rst_cause_e  cause;

    // Power registers read at the start of a power-down
    dom_vec_t    sram_off;

    // Mode entry snapshot
    dom_vec_t    pre_target;
    dom_vec_t    set;
    sys_mode_e   entered;      // mode of the entry in progress or last entered
    realtime     entry_time;   // acceptance of the entry write
    longint      entry_cycle;

    // Abort stop points checked against the window, for the summary
    int unsigned windows_checked;

    // IRQ_STATUS bits raised since the test last cleared them
    logic [9:0]  irq;

    // P-Channel pins and the state each device accepted
    pstate_e     pin     [NUM_CLUSTERS];
    pstate_e     accepted[NUM_CLUSTERS];
    pstate_e     request [NUM_CLUSTERS];   // p_req_state of the domain controller

    // Retention flops, balloon latches and SRAM of each domain
    logic [31:0] live        [NUM_DOMAINS];
    logic [31:0] shadow      [NUM_DOMAINS];
    logic [31:0] sram        [NUM_DOMAINS];
    bit          sram_valid  [NUM_DOMAINS];
    bit          save_valid  [NUM_DOMAINS];
    sram_pm_e    sram_pins   [NUM_DOMAINS];
    int unsigned saves       [NUM_DOMAINS];
    int unsigned restores    [NUM_DOMAINS];
    logic [31:0] last_saved  [NUM_DOMAINS];
    logic [31:0] last_restored[NUM_DOMAINS];

    // Predicted pin events since the last clear
    event_list_t events      [NUM_DOMAINS];

    function new(shp_power_model power_model);
      power = power_model;
      cause = CAUSE_POR;
      windows_checked = 0;
      reset_always_on();
      reset_cold();
    endfunction

    // POR or brownout: the always-on window returns to its reset values
    function void reset_always_on();
      wake_en      = 4'b0001;
      wake_cause   = '0;
      idle_mask    = '0;
      sleep_mask   = '0;
      abort_cause  = ABORT_NONE;
      abort_domain = 0;
    endfunction

    // A cold reset keeps ABORT, WAKE_CAUSE and the masks, and every domain controller is OFF
    // with its SRAM pins at off, so no save survives it
    function void reset_cold();
      mode      = MODE_ACTIVE;
      requested = MODE_ACTIVE;
      entered   = MODE_ACTIVE;
      entry     = 1'b0;
      exit_busy = 1'b0;
      boot_done = 1'b0;
      hot       = 1'b0;
      sram_off  = '0;
      irq       = '0;
      pre_target = '0;
      set        = '0;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        pin[c]      = PST_OFF;
        accepted[c] = PST_OFF;
        request[c]  = PST_OFF;
      end
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        live[d]       = 'x;
        shadow[d]     = 'x;
        sram[d]       = 'x;
        sram_valid[d] = 1'b0;
        save_valid[d] = 1'b0;
        sram_pins[d]  = SRAM_OFF;
      end
      clear_counts();
      clear_events();
    endfunction

    function void clear_events();
      for (int d = 0; d < NUM_DOMAINS; d++) events[d].delete();
    endfunction

    function void clear_counts();
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        saves[d]         = 0;
        restores[d]      = 0;
        last_saved[d]    = 'x;
        last_restored[d] = 'x;
      end
    endfunction

    // The chip has booted and the power model holds its targets; domains on hold reset values
    function void booted();
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (power.target[d]) begin
          live[d]      = RET_RESET_VALUE;
          sram_pins[d] = SRAM_NORMAL;
          if (d < NUM_CLUSTERS) begin
            pin[d]      = PST_ON;
            accepted[d] = PST_ON;
            request[d]  = PST_ON;
          end
        end
      end
      boot_done = 1'b1;
      irq       = '0;
      clear_events();
    endfunction

    // BOOT
    // ALL_ON from the reset state, then the OTP list; the power model holds the targets
    function void boot(dom_vec_t otp_list);
      void'(power.boot('0));
      for (int d = 0; d < NUM_DOMAINS; d++) up(d);
      if (otp_list != '0) begin
        dom_vec_t listed;
        listed = power.target;
        void'(power.apply(1'b1, otp_list));
        down_mask(listed & ~power.target, 1'b0);
      end
      boot_done = 1'b1;
      irq[IRQ_PD_DONE] = 1'b1;
    endfunction

    // DOMAIN STATE
    function void write_state(int d, logic [31:0] flops, logic [31:0] memory);
      live[d]       = flops;
      sram[d]       = memory;
      sram_valid[d] = 1'b1;
    endfunction

    function void add(int d, pin_event_e kind);
      events[d].push_back(kind);
    endfunction

    function void set_pstate(int c, pstate_e value);
      if (pin[c] != value) begin
        add(D_CL0 + c, pstate_event(value));
        pin[c] = value;
      end
    endfunction

    // One P-Channel handshake that the device accepts
    function void p_move(int c, pstate_e value);
      request[c] = value;
      if (accepted[c] == value) return;
      set_pstate(c, value);
      add(D_CL0 + c, EV_PREQ_HI);
      add(D_CL0 + c, EV_PACCEPT);
      add(D_CL0 + c, EV_PREQ_LO);
      accepted[c] = value;
    endfunction

    // A handshake the device denies leaves PSTATE at the denied value and the state accepted
    function void p_denied(int c, pstate_e value);
      request[c] = value;
      set_pstate(c, value);
      add(D_CL0 + c, EV_PREQ_HI);
      add(D_CL0 + c, EV_PDENY);
      add(D_CL0 + c, EV_PREQ_LO);
    endfunction

    // A quiesce the device denies: the request is released and the domain stays NORMAL
    function void q_denied(int d);
      add(d, EV_QREQ_LO);
      add(d, EV_QREQ_HI);
    endfunction

    // The cluster reset puts PSTATE and the accepted state to OFF
    function void p_reset(int c);
      set_pstate(c, PST_OFF);
      accepted[c] = PST_OFF;
    endfunction

    // Whole power-down of one domain; retention is RET_EN or the SLEEP set. A forced
    // power-down starts from a channel that IDLE left stopped without moving QREQn.
    function void down(int d, bit retention, bit q_stopped = 1'b0);
      bit       cluster;
      sram_pm_e pins;
      cluster = d < NUM_CLUSTERS;
      if (cluster) p_move(d, retention ? PST_RET : PST_OFF);
      if (!q_stopped) begin
        add(d, EV_QREQ_LO);
        add(d, EV_QACCEPT);
      end
      add(d, EV_ISO_ON);
      if (retention) begin
        add(d, EV_SAVE);
        shadow[d]     = live[d];
        last_saved[d] = live[d];
        save_valid[d] = 1'b1;
        saves[d]++;
      end else begin
        save_valid[d] = 1'b0;
      end
      pins         = sram_off[d] ? SRAM_OFF : SRAM_RET;
      sram_pins[d] = pins;
      if (pins == SRAM_OFF) sram_valid[d] = 1'b0;
      add(d, EV_MAIN_OFF);
      add(d, EV_TRICKLE_OFF);
      if (cluster) p_reset(d);
      live[d] = 'x;
    endfunction

    // Whole power-up of one domain, with the restore of a valid save
    function void up(int d);
      add(d, EV_TRICKLE_ON);
      add(d, EV_TRICKLE_ACK);
      add(d, EV_MAIN_ON);
      add(d, EV_MAIN_ACK);
      add(d, EV_ISO_OFF);
      sram_pins[d] = SRAM_NORMAL;
      if (save_valid[d]) begin
        add(d, EV_RESTORE);
        live[d]          = shadow[d];
        last_restored[d] = shadow[d];
        restores[d]++;
        save_valid[d] = 1'b0;
      end else begin
        live[d] = RET_RESET_VALUE;
      end
      // The reset is released while the request still names the state of the power-down, so
      // a request for RET moves PSTATE there for the cycle before the request returns to ON
      if (d < NUM_CLUSTERS) begin
        if (request[d] != accepted[d]) set_pstate(d, request[d]);
        p_move(d, PST_ON);
      end
      add(d, EV_QREQ_HI);
    endfunction

    // Domains of a mask go down children first; only the order inside each log matters here
    function void down_mask(dom_vec_t mask, bit retention);
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (mask[d]) down(d, retention || power.ret_en[d]);
      end
      if (mask != '0) irq[IRQ_PD_DONE] = 1'b1;
    endfunction

    function void up_mask(dom_vec_t mask);
      for (int d = 0; d < NUM_DOMAINS; d++) if (mask[d]) up(d);
      if (mask != '0) irq[IRQ_PD_DONE] = 1'b1;
    endfunction

    // SYS_MODE WRITES
    // Returns 1 when the write is accepted; an accepted entry takes the snapshot at once
    function bit sys_mode_write(sys_mode_e value);
      if (!boot_done || hot || entry || exit_busy) return 1'b0;
      if (mode == MODE_ACTIVE) begin
        if (value == MODE_ACTIVE) begin
          irq[IRQ_SYS_MODE] = 1'b1;
          return 1'b1;
        end
        abort_cause  = ABORT_NONE;
        abort_domain = 0;
        pre_target   = power.target;
        entered      = value;
        case (value)
          MODE_IDLE:  set = idle_mask & pre_target;
          MODE_SLEEP: set = sleep_mask & pre_target;
          default:    set = pre_target;
        endcase
        requested   = value;
        entry       = 1'b1;
        entry_time  = $realtime;
        entry_cycle = sys_cycles;
        return 1'b1;
      end
      if (value != MODE_ACTIVE) return 1'b0;
      // a firmware wake: the exit starts, with no WAKE_CAUSE bit
      exit_busy = 1'b1;
      requested = MODE_ACTIVE;
      return 1'b1;
    endfunction

    // FIRMWARE POWER REQUESTS
    // From the acceptance of a SYS_MODE write that starts an entry until the FSM is back in
    // ACTIVE, and during a hot shutdown, PD_REQ_SET and PD_REQ_CLR are refused with PD_ERR
    // STATE. Otherwise the power rules decide, and an accepted request moves the domains whose
    // target changed.
    function verdict_e fw_request(bit power_off, dom_vec_t mask);
      dom_vec_t previous;
      verdict_e verdict;
      if (entry || exit_busy || mode != MODE_ACTIVE || hot) begin
        irq[IRQ_PD_ERR] = 1'b1;
        return VERDICT_STATE;
      end
      previous = power.target;
      verdict = power.apply(power_off, mask);
      if (verdict != VERDICT_ACCEPT) irq[IRQ_PD_ERR] = 1'b1;
      if (power_off) down_mask(previous & ~power.target, 1'b0);
      else up_mask(power.target & ~previous);
      return verdict;
    endfunction

    // ENTRY
    // The set reaches the mode; the SLEEP set saves with its SRAM pins at retention
    function void entry_done();
      case (entered)
        MODE_IDLE: begin
          for (int d = 0; d < NUM_DOMAINS; d++) begin
            if (set[d]) begin
              add(d, EV_QREQ_LO);
              add(d, EV_QACCEPT);
            end
          end
        end
        MODE_SLEEP: begin
          sram_off &= ~set;
          power.target = pre_target & ~set;
          down_mask(set, 1'b1);
        end
        default: begin
          power.target = '0;
          down_mask(pre_target, 1'b0);
        end
      endcase
      mode  = entered;
      entry = 1'b0;
      irq[IRQ_SYS_MODE] = 1'b1;
    endfunction

    // EXIT
    // A counted wake sets its WAKE_CAUSE bit in every state but ACTIVE; returns 1 when it
    // starts an exit, which exit_done ends
    function bit wake(int unsigned source);
      if (!wake_en[source]) return 1'b0;
      if (mode == MODE_ACTIVE && !entry && !hot) return 1'b0;
      wake_cause[source] = 1'b1;
      if (hot || entry || exit_busy) return 1'b0;
      exit_busy = 1'b1;
      requested = MODE_ACTIVE;
      return 1'b1;
    endfunction

    // started names the domains that moved a pin; in an OFF exit it must hold every domain
    // that was off before the entry
    function void exit_done(dom_vec_t started = DOM_ALL);
      case (mode)
        MODE_IDLE: begin
          for (int d = 0; d < NUM_DOMAINS; d++) if (set[d]) add(d, EV_QREQ_HI);
        end
        MODE_SLEEP: begin
          power.target = pre_target;
          up_mask(set);
        end
        MODE_OFF: begin
          // NOC powers up, so the release chain runs and waits for every domain with its
          // target on. Each one ramps before MGMT is released and OFF_RESTORE is sent.
          check((started & ~pre_target) == (DOM_ALL & ~pre_target),
                $sformatf("OFF exit: domains off before the entry that ramped 'h%06h, expected 'h%06h",
                          started & ~pre_target, DOM_ALL & ~pre_target));
          power.target = DOM_ALL;
          up_mask(DOM_ALL);
          power.target = pre_target;
          down_mask(~pre_target, 1'b0);
        end
        default: ;
      endcase
      mode      = MODE_ACTIVE;
      requested = MODE_ACTIVE;
      exit_busy = 1'b0;
      irq[IRQ_SYS_MODE] = 1'b1;
    endfunction

    // ABORT WINDOW
    function realtime first_event(int d, pin_event_e kind, realtime after);
      for (int i = 0; i < event_log[d].size(); i++) begin
        if (event_log[d][i].kind == kind && event_log[d][i].time_ns >= after) return event_log[d][i].time_ns;
      end
      return -1.0;
    endfunction

    // Source edge of an abort at the pins: the first wake edge after the entry write, or the
    // first channel that stopped with its device active; for a deny, the device's answer.
    // Returns 0 when no edge explains the abort.
    function bit abort_source(int unsigned why, int unsigned domain, bit p_deny, output realtime at,
                              output string cause);
      realtime    stopped;
      logic [3:0] active;
      at    = -1.0;
      cause = "";
      if (why == ABORT_DENY) begin
        if (p_deny) begin
          at    = first_event(domain, EV_PDENY, entry_time);
          cause = $sformatf("PDENY of CL%0d", domain);
        end else begin
          foreach (source_log[i]) begin
            if (source_log[i].kind == SRC_QDENY && source_log[i].index == domain
                && source_log[i].level != 0 && source_log[i].time_ns >= entry_time) begin
              at    = source_log[i].time_ns;
              cause = $sformatf("QDENY of %s", dom_name(domain));
              break;
            end
          end
        end
        return at >= 0.0;
      end
      foreach (source_log[i]) begin
        if ((source_log[i].kind == SRC_WAKE_PIN || source_log[i].kind == SRC_HOST_WAKE)
            && source_log[i].level != 0 && source_log[i].time_ns >= entry_time) begin
          at    = source_log[i].time_ns;
          cause = source_log[i].kind.name();
          break;
        end
      end

      // Device activity counts once the domain's channel has stopped
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (!set[d]) continue;
        stopped = first_event(d, EV_QACCEPT, entry_time);
        if (stopped >= 0.0) begin
          foreach (source_log[i]) begin
            if (source_log[i].kind == SRC_QACTIVE && source_log[i].index == d && source_log[i].level != 0
                && source_log[i].time_ns > stopped) begin
              if (at < 0.0 || source_log[i].time_ns < at) begin
                at    = source_log[i].time_ns;
                cause = $sformatf("QACTIVE of %s", dom_name(d));
              end
              break;
            end
          end
          if (source_level(SRC_QACTIVE, d, stopped) != 0 && (at < 0.0 || stopped < at)) begin
            at    = stopped;
            cause = $sformatf("QACCEPT of %s with QACTIVE high", dom_name(d));
          end
        end
        if (d < NUM_CLUSTERS) begin
          stopped = first_event(d, EV_PACCEPT, entry_time);
          active  = source_level(SRC_PACTIVE, d, stopped);
          if (stopped >= 0.0 && active[3] && (at < 0.0 || stopped < at)) begin
            at    = stopped;
            cause = $sformatf("PACCEPT of CL%0d with PACTIVE high", d);
          end
        end
      end
      return at >= 0.0;
    endfunction

    function abort_window_t window_from(realtime source, string cause);
      abort_window_t window;
      window.source   = source;
      window.cause    = cause;
      window.sys_ns   = ($realtime - entry_time) / real'(sys_cycles - entry_cycle);
      window.earliest = source + (ABORT_MIN_REF * REF_PERIOD_NS + ABORT_MIN_SYS * window.sys_ns) * 1ns;
      window.latest   = source + (ABORT_MAX_REF * REF_PERIOD_NS + ABORT_MAX_SYS * window.sys_ns) * 1ns;
      return window;
    endfunction

    static function bit quiesce_kind(pin_event_e kind);
      return kind == EV_QREQ_LO || kind == EV_PSTATE_OFF || kind == EV_PSTATE_RET || kind == EV_PREQ_HI;
    endfunction

    static function bit back_kind(pin_event_e kind);
      return kind == EV_ISO_OFF || kind == EV_TRICKLE_ON || kind == EV_QREQ_HI || kind == EV_PSTATE_ON;
    endfunction

    // Stop points of the domains of an aborted SLEEP or OFF entry. A controller takes a
    // forward step only before the exit target reaches it and a step back only after, and one
    // that stopped in ISO_EN or SAVE must still have been there when the target came, since
    // both states last a fixed number of cycles.
    function bit check_stop_points(int unsigned why, int unsigned domain, bit p_deny,
                                   output abort_window_t window);
      realtime       at;
      string         cause;
      string         what;
      realtime       quiesce_t;
      realtime       iso_t;
      realtime       save_t;
      realtime       off_t;
      realtime       back_t;
      pin_event_e    back;
      int unsigned   save_cycles;
      realtime       slack;
      if (entered == MODE_IDLE || (why != ABORT_WAKE && why != ABORT_DENY)) return 1'b0;
      if (!abort_source(why, domain, p_deny, at, cause)) begin
        check(1'b0, $sformatf("%s entry aborted (ABORT %0d): no source edge at the pins explains it",
                              entered.name(), why));
        return 1'b0;
      end
      window = window_from(at, cause);
      slack  = 0.5 * window.sys_ns * 1ns;
      windows_checked = 0;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (!set[d] || (why == ABORT_DENY && d == domain)) continue;
        what      = $sformatf("%s entry aborted by %s at %0t: %s", entered.name(), cause, at, dom_name(d));
        quiesce_t = -1.0;
        iso_t     = -1.0;
        save_t    = -1.0;
        off_t     = -1.0;
        back_t    = -1.0;
        for (int i = 0; i < event_log[d].size() && back_t < 0.0; i++) begin
          pin_event_e kind;
          realtime    t;
          kind = event_log[d][i].kind;
          t    = event_log[d][i].time_ns;
          if (quiesce_t < 0.0 && quiesce_kind(kind)) quiesce_t = t;
          else if (quiesce_t >= 0.0 && back_kind(kind)) begin
            back_t = t;
            back   = kind;
          end else if (kind == EV_ISO_ON && iso_t < 0.0) iso_t = t;
          else if (kind == EV_SAVE && save_t < 0.0) save_t = t;
          else if (kind == EV_MAIN_OFF && off_t < 0.0) off_t = t;
        end
        if (quiesce_t < 0.0) continue;
        windows_checked++;

        // Forward steps
        check(quiesce_t <= window.latest + LPI_PIN_SYS * window.sys_ns * 1ns + slack,
              $sformatf("%s: quiesce started at %0t, after the exit target had reached it by %0t", what,
                        quiesce_t, window.latest));
        if (iso_t >= 0.0) begin
          check(iso_t <= window.latest + slack,
                $sformatf("%s: ISO_EN at %0t, after the exit target had reached it by %0t", what, iso_t,
                          window.latest));
        end
        if (save_t >= 0.0) begin
          check(save_t <= window.latest + slack,
                $sformatf("%s: SAVE at %0t, after the exit target had reached it by %0t", what, save_t,
                          window.latest));
        end
        if (off_t >= 0.0) begin
          check(off_t <= window.latest + slack,
                $sformatf("%s: POWEROFF at %0t, after the exit target had reached it by %0t", what, off_t,
                          window.latest));
        end

        // Step back
        if (back_t >= 0.0) begin
          check(back_t + slack >= window.earliest,
                $sformatf("%s: %s at %0t, before the exit target could reach it at %0t", what, back.name(),
                          back_t, window.earliest));
        end

        // Fixed-length states
        if (iso_t >= 0.0 && off_t < 0.0) begin
          save_cycles = (entered == MODE_SLEEP || power.ret_en[d]) ? 2 : 1;
          check(iso_t + (1 + save_cycles) * window.sys_ns * 1ns + slack >= window.earliest,
                $sformatf("%s: unwound from ISO_EN or SAVE entered at %0t, but it reaches POWEROFF %0d cycles later, before the exit target could reach it at %0t",
                          what, iso_t, 1 + save_cycles, window.earliest));
        end
      end
      info($sformatf("%s entry aborted by %s at %0t: exit target due between %0t and %0t, %0d stop points checked",
                     entered.name(), cause, at, window.earliest, window.latest, windows_checked));
      return 1'b1;
    endfunction

    // ABORT
    // The power-down a domain of the entry would make, as a list
    function event_list_t planned_down(int d, bit retention);
      shp_mode_model trial;
      trial = new(power);
      trial.pin[d % NUM_CLUSTERS]      = pin[d % NUM_CLUSTERS];
      trial.accepted[d % NUM_CLUSTERS] = accepted[d % NUM_CLUSTERS];
      trial.request[d % NUM_CLUSTERS]  = request[d % NUM_CLUSTERS];
      trial.sram_off = sram_off;
      trial.down(d, retention);
      return trial.events[d];
    endfunction

    // How far the planned power-down of a domain has gone in a seen log
    function reach_t measure_reach(int d, bit retention);
      event_list_t plan;
      event_list_t plan_main;
      event_list_t plan_p;
      event_list_t seen_main;
      event_list_t seen_p;
      reach_t      reach;
      plan = planned_down(d, retention);
      foreach (plan[i]) begin
        if (p_event(plan[i])) plan_p.push_back(plan[i]);
        else plan_main.push_back(plan[i]);
      end
      for (int i = 0; i < event_log[d].size(); i++) begin
        if (p_event(event_log[d][i].kind)) seen_p.push_back(event_log[d][i].kind);
        else if (ordered_kind(event_log[d][i].kind)) seen_main.push_back(event_log[d][i].kind);
      end
      reach.main_steps = 0;
      while (reach.main_steps < plan_main.size() && reach.main_steps < seen_main.size()
             && seen_main[reach.main_steps] == plan_main[reach.main_steps]) begin
        reach.main_steps++;
      end
      reach.p_steps = 0;
      while (reach.p_steps < plan_p.size() && reach.p_steps < seen_p.size()
             && seen_p[reach.p_steps] == plan_p[reach.p_steps]) begin
        reach.p_steps++;
      end
      return reach;
    endfunction

    // The target of a domain turns on again while its power-down runs. The cancel rules give
    // the rest from the step reached: in QUIESCE the channels return to running, between
    // CLK_STOP and SAVE the domain unwinds through ISO_OFF, and after POWEROFF it powers up.
    function void cancelled_down(int d, bit retention, reach_t reach);
      event_list_t plan;
      event_list_t plan_main;
      event_list_t plan_p;
      int          main_seen;
      bit          preq_seen;
      bit          cluster;
      int          c;
      cluster = d < NUM_CLUSTERS;
      c       = d % NUM_CLUSTERS;
      plan    = planned_down(d, retention);
      if (reach.main_steps > 0 || reach.p_steps > 0) irq[IRQ_PD_DONE] = 1'b1;
      foreach (plan[i]) begin
        if (p_event(plan[i])) plan_p.push_back(plan[i]);
        else plan_main.push_back(plan[i]);
      end
      preq_seen = 1'b0;
      for (int i = 0; i < reach.p_steps && i < plan_p.size(); i++) begin
        if (plan_p[i] == EV_PREQ_HI) preq_seen = 1'b1;
      end

      // POWEROFF reached: the power-down ends in OFF and a whole power-up follows
      if (reach.main_steps >= plan_main.size() - 1) begin
        down(d, retention);
        up(d);
        return;
      end

      // P step of a cluster, and the part of the Q step seen
      if (cluster) begin
        pstate_e goal;
        goal = retention ? PST_RET : PST_OFF;
        if (reach.main_steps > 0 || preq_seen) begin
          // PREQ was up, so the handshake ends in the new state before it can return
          p_move(c, goal);
        end else if (reach.p_steps > 0) begin
          set_pstate(c, goal);
        end
        request[c] = goal;
      end
      main_seen = 0;
      foreach (plan_main[i]) begin
        if (main_seen < reach.main_steps) begin
          add(d, plan_main[i]);
          if (plan_main[i] == EV_SAVE) begin
            saves[d]++;
            last_saved[d] = live[d];
          end
        end
        main_seen++;
      end
      if (reach.main_steps == 0) begin
        if (cluster) p_move(c, PST_ON);
        return;
      end
      if (reach.main_steps > 2) begin
        add(d, EV_ISO_OFF);
        sram_pins[d] = SRAM_NORMAL;
        save_valid[d] = 1'b0;
      end
      if (cluster) p_move(c, PST_ON);
      add(d, EV_QREQ_HI);
    endfunction

    // Domains off before an aborted OFF entry. ALL_ON gives each a token in arrival order,
    // level then index among those in OFF, until OFF_RESTORE turns its target off again. So
    // the domains that ramp are the first ones in that order, and the first RUSH_LIMIT
    // domains in OFF when the target comes back always do, because OFF_RESTORE cannot be
    // written within RUSH_LIMIT cycles of ALL_ON. Each one that ramps follows a cancel path
    // of a power-up overtaken by a power-down.
    function dom_vec_t pre_off_after_abort(bit timed, abort_window_t window);
      dom_vec_t    ramped_set;
      bit          entry_moved;
      int unsigned order[$];
      int unsigned ahead;
      bit          stopped_ramps;
      realtime     off_time;
      shp_cancel_path path;
      event_list_t seen;
      bit          ramped;
      bit          fits;
      for (int level = 0; level < NUM_LEVELS; level++) begin
        for (int d = 0; d < NUM_DOMAINS; d++) if (dom_level(d) == level && !set[d]) order.push_back(d);
      end
      // An entry aborted before its request was raised writes no exit target, so nothing is
      // sure to ramp unless a domain of the set had moved
      entry_moved = 1'b0;
      for (int d = 0; d < NUM_DOMAINS; d++) if (set[d] && event_log[d].size() != 0) entry_moved = 1'b1;
      stopped_ramps = 1'b0;
      ramped_set    = '0;
      foreach (order[k]) begin
        int unsigned d;
        d = order[k];
        seen.delete();
        for (int i = 0; i < event_log[d].size(); i++) begin
          if (ordered_kind(event_log[d][i].kind)) seen.push_back(event_log[d][i].kind);
        end
        path = new(1'b0, 1'b1, power.ret_en[d], save_valid[d], 0);
        path.overtake(1'b0);
        fits   = path.fits(seen);
        ramped = seen.size() != 0;
        check(fits, $sformatf("aborted OFF entry: %s, off before the entry, events [%s ] fit no path of the cancel rules",
                              dom_name(d), log_string(d)));
        check(!ramped || !stopped_ramps,
              $sformatf("aborted OFF entry: %s ramped after a domain ahead of it in the token order did not",
                        dom_name(d)));
        if (!ramped) stopped_ramps = 1'b1;
        ramped_set[d] = ramped;

        // Domains that may already be in OFF when the target comes back, ahead in the order
        if (timed && entry_moved) begin
          ahead = 0;
          for (int e = 0; e < NUM_DOMAINS; e++) begin
            if (e == d || !(dom_level(e) < dom_level(d) || (dom_level(e) == dom_level(d) && e < d))) continue;
            off_time = first_event(e, EV_TRICKLE_OFF, entry_time);
            if (!set[e] || (off_time >= 0.0 && off_time <= window.latest)) ahead++;
          end
          check(ramped || ahead >= power.rush_limit,
                $sformatf("aborted OFF entry: %s did not ramp with %0d domains ahead of it for a token", dom_name(d),
                          ahead));
        end

        if (!fits || first_event(d, EV_ISO_OFF, entry_time) >= 0.0) begin
          up(d);
          down(d, power.ret_en[d]);
          irq[IRQ_PD_DONE] = 1'b1;
        end else if (ramped) begin
          foreach (seen[i]) add(d, seen[i]);
          irq[IRQ_PD_DONE] = 1'b1;
        end
      end
      return ramped_set;
    endfunction

    // An entry aborted by a wake, a deny or a warm reset. reach gives, per domain of the
    // set, how far its power-down had got when the pre-entry targets returned, which the
    // window of the abort bounds. started names the domains outside the set that moved a pin.
    function void abort(int unsigned why, int unsigned domain, reach_t reach[NUM_DOMAINS],
                        dom_vec_t started, bit p_deny = 1'b0);
      abort_window_t window;
      bit            timed;
      dom_vec_t      ramped;
      timed = check_stop_points(why, domain, p_deny, window);
      if (why == ABORT_REFUSED) begin
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          check(reach[d].main_steps == 0 && reach[d].p_steps == 0,
                $sformatf("refused %s entry: %s moved", entered.name(), dom_name(d)));
        end
      end
      if (abort_cause == ABORT_NONE) begin
        abort_cause  = why;
        abort_domain = why == ABORT_DENY ? domain : 0;
      end
      case (entered)
        MODE_IDLE: begin
          for (int d = 0; d < NUM_DOMAINS; d++) begin
            if (set[d] && reach[d].main_steps > 0) begin
              add(d, EV_QREQ_LO);
              if (reach[d].main_steps > 1) add(d, EV_QACCEPT);
              add(d, EV_QREQ_HI);
            end
          end
        end
        MODE_SLEEP: begin
          sram_off &= ~set;
          for (int d = 0; d < NUM_DOMAINS; d++) begin
            if (why == ABORT_DENY && d == domain && p_deny) begin
              p_denied(d, PST_RET);
              request[d] = PST_ON;
            end else if (why == ABORT_DENY && d == domain) begin
              q_denied(d);
            end else if (set[d]) begin
              cancelled_down(d, 1'b1, reach[d]);
            end
          end
        end
        default: begin
          for (int d = 0; d < NUM_DOMAINS; d++) begin
            if (why == ABORT_DENY && d == domain) begin
              q_denied(d);
            end else if (set[d]) begin
              cancelled_down(d, power.ret_en[d], reach[d]);
            end
          end
          ramped = pre_off_after_abort(timed, window);
          check((started & ~set) == ramped,
                $sformatf("aborted OFF entry: domains off before it that moved a pin 'h%06h, that ramped 'h%06h",
                          started & ~set, ramped));
        end
      endcase
      power.target = pre_target;
      mode      = MODE_ACTIVE;
      requested = MODE_ACTIVE;
      entry     = 1'b0;
      exit_busy = 1'b0;
      irq[IRQ_SYS_MODE] = 1'b1;
      // A deny in the IDLE entry comes from the Q-Channel alone, not from a domain controller
      if (why == ABORT_DENY && entered != MODE_IDLE) irq[IRQ_PD_ERR] = 1'b1;
      if (why == ABORT_REFUSED) irq[IRQ_PD_ERR] = 1'b1;
    endfunction

    // WARM RESET
    // The warm set, every domain NORMAL at the start but HOST, is quiesced and reset, and its
    // channels leave through Q_EXIT after the release chain; a domain of the IDLE set is
    // already stopped. A cluster reset puts PSTATE to OFF, and the request, still ON, moves it
    // back after the release.
    function dom_vec_t warm_set(dom_vec_t normal);
      dom_vec_t members;
      members = normal;
      members[D_HOST] = 1'b0;
      return members;
    endfunction

    function void warm_reset(dom_vec_t members, dom_vec_t stopped, rst_cause_e source);
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (!members[d]) continue;
        if (!stopped[d]) begin
          add(d, EV_QREQ_LO);
          add(d, EV_QACCEPT);
        end
        live[d] = RET_RESET_VALUE;
        if (d < NUM_CLUSTERS) begin
          p_reset(d);
          p_move(d, PST_ON);
        end
        add(d, EV_QREQ_HI);
      end
      if (mode != MODE_ACTIVE) begin
        mode      = MODE_ACTIVE;
        requested = MODE_ACTIVE;
        irq[IRQ_SYS_MODE] = 1'b1;
      end
      cause = source;
    endfunction

    // HOT SHUTDOWN
    // Every domain on goes down, forced where a device never answers; the chip waits in
    // HOT_OFF with MODE OFF and REQUESTED OFF
    function void hot_shutdown(dom_vec_t stalled_p, dom_vec_t q_stopped = '0);
      dom_vec_t previous;
      previous = power.target;
      hot       = 1'b1;
      requested = MODE_OFF;
      mode      = MODE_OFF;
      entry     = 1'b0;
      exit_busy = 1'b0;
      power.target = '0;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (!previous[d]) continue;
        if (d < NUM_CLUSTERS && stalled_p[d]) begin
          // PREQ stays up past the forced timeout until the cluster reset takes it down
          set_pstate(d, power.ret_en[d] ? PST_RET : PST_OFF);
          add(d, EV_PREQ_HI);
          add(d, EV_QREQ_LO);
          add(d, EV_QACCEPT);
          add(d, EV_ISO_ON);
          if (power.ret_en[d]) begin
            add(d, EV_SAVE);
            shadow[d]     = live[d];
            last_saved[d] = live[d];
            save_valid[d] = 1'b1;
            saves[d]++;
          end
          sram_pins[d] = sram_off[d] ? SRAM_OFF : SRAM_RET;
          if (sram_off[d]) sram_valid[d] = 1'b0;
          add(d, EV_MAIN_OFF);
          add(d, EV_TRICKLE_OFF);
          add(d, EV_PREQ_LO);
          p_reset(d);
          live[d] = 'x;
          irq[IRQ_LPI_ERR] = 1'b1;
        end else begin
          down(d, power.ret_en[d], q_stopped[d]);
        end
      end
      if (previous != '0) irq[IRQ_PD_DONE] = 1'b1;
    endfunction

    // Cool-down and a wake: a cold reset with cause thermal and the boot from ALL_ON
    function void thermal_boot();
      cause = CAUSE_THERMAL;
      reset_cold();
      power.reset_cold();
      boot('0);
    endfunction

    // REGISTER PREDICTIONS
    function logic [31:0] sys_stat();
      logic [31:0] word;
      word        = '0;
      word[1:0]   = mode;
      word[3:2]   = requested;
      word[4]     = entry;
      word[5]     = exit_busy;
      word[8]     = boot_done;
      word[9]     = hot;
      word[14:12] = 3'(abort_cause);
      word[20:16] = 5'(abort_domain);
      return word;
    endfunction

    // ABORT_DOMAIN holds a value only with ABORT deny
    function logic [31:0] sys_stat_mask();
      return abort_cause == ABORT_DENY ? 32'h001F_733F : 32'h0000_733F;
    endfunction

    function logic [31:0] wake_en_word();
      return {20'd0, wake_cause, 4'd0, wake_en};
    endfunction

    function logic [31:0] pd_stat(int d);
      pd_state_e state;
      state = power.target[d] ? PD_NORMAL : PD_OFF;
      return {23'd0, power.target[d], 4'd0, 4'(state)};
    endfunction

  endclass

endpackage

// Logs the pin edges that can abort a mode entry, for the mode model's abort window
module shp_ref_abort_watch
  import shp_pkg::*;
(
  input logic                                   wake_pin_i,
  input logic                                   host_wake_i,
  input dom_vec_t                               qdeny_i,
  input dom_vec_t                               qactive_i,
  input logic [NUM_CLUSTERS-1:0][PACTIVE_W-1:0] pactive_i
);

  always @(posedge wake_pin_i) shp_ref_modes::log_source(shp_ref_modes::SRC_WAKE_PIN, 0, 4'd1);
  always @(posedge host_wake_i) shp_ref_modes::log_source(shp_ref_modes::SRC_HOST_WAKE, 0, 4'd1);

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
    always @(posedge qdeny_i[d]) shp_ref_modes::log_source(shp_ref_modes::SRC_QDENY, d, 4'd1);
    always @(qactive_i[d]) shp_ref_modes::log_source(shp_ref_modes::SRC_QACTIVE, d, {3'd0, qactive_i[d] === 1'b1});
  end

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
    always @(pactive_i[c]) shp_ref_modes::log_source(shp_ref_modes::SRC_PACTIVE, c, pactive_i[c]);
  end

endmodule

bind shp_tb shp_ref_abort_watch u_abort_watch (
    .wake_pin_i (wake_pin),
    .host_wake_i(host_wake),
    .qdeny_i    (qdeny),
    .qactive_i  (qactive),
    .pactive_i  (pactive)
);
