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
        requested = value;
        entry     = 1'b1;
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

    // A domain off before an OFF entry ramps for ALL_ON only if it gets a rush token before
    // the pre-entry targets turn it off again, which the specification leaves to timing, so
    // the test says which ones started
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
          // ALL_ON, then the pre-entry targets as a power-down request once MGMT is out
          power.target = DOM_ALL;
          up_mask(pre_target | started);
          power.target = pre_target;
          down_mask(~pre_target & started, 1'b0);
        end
        default: ;
      endcase
      mode      = MODE_ACTIVE;
      requested = MODE_ACTIVE;
      exit_busy = 1'b0;
      irq[IRQ_SYS_MODE] = 1'b1;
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

    // An entry aborted by a wake, a deny or a warm reset. reach gives, per domain of the
    // set, how far its power-down had got when the pre-entry targets returned. A domain off
    // before an OFF entry powers up and down again when the OFF exit path has time to
    // start it, which started says.
    function void abort(int unsigned why, int unsigned domain, reach_t reach[NUM_DOMAINS],
                        dom_vec_t started, bit p_deny = 1'b0);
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
            end else if (started[d]) begin
              up(d);
              down(d, power.ret_en[d]);
              irq[IRQ_PD_DONE] = 1'b1;
            end
          end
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
