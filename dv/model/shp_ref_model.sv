// Transaction-level model of the power, dependency and reset rules, and the event scoreboard.
`timescale 1ns / 1ps

package shp_ref_model;

  import shp_pkg::*;
  import shp_tb_pkg::*;

  typedef enum int {
    VERDICT_ACCEPT,
    VERDICT_DEP,
    VERDICT_STATE
  } verdict_e;

  typedef pin_event_e event_list_t[$];

  // PIN RULES
  // A retention save or restore pulse lasts exactly this many sys_clk cycles, a SAVE cut by a
  // new target included
  localparam int unsigned RET_PULSE_CYCLES = 2;

  // After the device drops PDENY of a denied PST_ON, PREQ rises again with PSTATE still PST_ON
  // by the next microsecond tick and a few cycles of synchronizer and state machine
  localparam real         P_ON_RETRY_NS     = 1000.0;
  localparam int unsigned P_ON_RETRY_CYCLES = 4;

  function automatic real p_on_retry_bound_ns(real sys_period_ns);
    return P_ON_RETRY_NS + real'(P_ON_RETRY_CYCLES) * sys_period_ns;
  endfunction

  // An LPI wait times out on the LPI_TIMEOUT-th tick after it began, between LPI_TIMEOUT - 1 and
  // LPI_TIMEOUT microseconds in, with 0 taken as 1. The retries of a denied PST_ON are one wait
  // and give one report at most.
  function automatic real lpi_timeout_earliest_ns(int unsigned timeout_us);
    return timeout_us <= 1 ? 0.0 : 1000.0 * real'(timeout_us - 1);
  endfunction

  function automatic real lpi_timeout_latest_ns(int unsigned timeout_us);
    return timeout_us <= 1 ? 1000.0 : 1000.0 * real'(timeout_us);
  endfunction

  // Events that the scoreboard compares in order; reset edges are checked on their own, and the
  // P-Channel pins of a cluster form a second ordered stream (compare_full)
  function automatic bit ordered_kind(pin_event_e kind);
    return kind != EV_RST_ON && kind != EV_RST_OFF && kind != EV_CLK_ON && !p_event(kind);
  endfunction

  class shp_power_model;

    dom_vec_t target;
    dom_vec_t saved;        // domain holds a valid retention save
    dom_vec_t ret_en;
    int unsigned rush_limit;

    // Cluster P-Channels: PSTATE at the pins, the state shp_pd_ctl asks for and the state the
    // device last accepted
    pstate_e p_pin[NUM_CLUSTERS];
    pstate_e p_request[NUM_CLUSTERS];
    pstate_e p_accepted[NUM_CLUSTERS];

    function new();
      reset_cold();
    endfunction

    // Every domain is off at a cold reset and the boot asks for ALL_ON
    function void reset_cold();
      target     = '0;
      saved      = '0;
      ret_en     = '0;
      rush_limit = RUSH_LIMIT_MAX;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        p_pin[c]      = PST_OFF;
        p_request[c]  = PST_OFF;
        p_accepted[c] = PST_OFF;
      end
    endfunction

    // VALIDITY
    function bit parents_ok(dom_vec_t candidate);
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (candidate[d] && ((candidate & dom_parents(d)) != dom_parents(d))) return 1'b0;
      end
      return 1'b1;
    endfunction

    // PD_REQ never reaches SYSTEM_OFF
    function bit row_ok(dom_vec_t candidate, bit allow_system_off);
      for (int r = 0; r < NUM_PSTATE_ROWS; r++) begin
        if (r == ROW_SYSTEM_OFF && !allow_system_off) continue;
        if ((candidate & PSTATE_ROWS[r].must_on) == PSTATE_ROWS[r].must_on
            && (candidate & PSTATE_ROWS[r].must_off) == '0) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function verdict_e judge(dom_vec_t candidate);
      if (!parents_ok(candidate)) return VERDICT_DEP;
      if (!row_ok(candidate, 1'b0)) return VERDICT_STATE;
      return VERDICT_ACCEPT;
    endfunction

    // PD_REQ_SET powers the mask down, PD_REQ_CLR powers it up
    function verdict_e request(bit power_off, dom_vec_t mask, output dom_vec_t next_target);
      dom_vec_t candidate;
      verdict_e verdict;
      candidate = power_off ? (target & ~mask) : (target | mask);
      verdict   = judge(candidate);
      next_target = verdict == VERDICT_ACCEPT ? candidate : target;
      return verdict;
    endfunction

    function verdict_e apply(bit power_off, dom_vec_t mask);
      dom_vec_t next_target;
      verdict_e verdict;
      verdict = request(power_off, mask, next_target);
      target  = next_target;
      return verdict;
    endfunction

    // Boot: ALL_ON, then the OTP list as an ordinary power-down request
    function verdict_e boot(dom_vec_t otp_list);
      verdict_e verdict;
      target  = DOM_ALL;
      verdict = otp_list == '0 ? VERDICT_ACCEPT : apply(1'b1, otp_list);
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        p_pin[c]      = target[c] ? PST_ON : PST_OFF;
        p_request[c]  = p_pin[c];
        p_accepted[c] = p_pin[c];
      end
      return verdict;
    endfunction

    // EVENT PREDICTION
    function event_list_t power_down(int d, bit sleep = 1'b0);
      event_list_t events;
      events.push_back(EV_QREQ_LO);
      events.push_back(EV_QACCEPT);
      events.push_back(EV_ISO_ON);
      if (ret_en[d] || sleep) events.push_back(EV_SAVE);
      events.push_back(EV_MAIN_OFF);
      events.push_back(EV_TRICKLE_OFF);
      return events;
    endfunction

    // Call when the power-down has ended; the save is kept for the next power-up
    function void power_down_done(int d);
      saved[d] = ret_en[d];
    endfunction

    function event_list_t power_up(int d);
      event_list_t events;
      events.push_back(EV_TRICKLE_ON);
      events.push_back(EV_TRICKLE_ACK);
      events.push_back(EV_MAIN_ON);
      events.push_back(EV_MAIN_ACK);
      events.push_back(EV_ISO_OFF);
      if (saved[d]) events.push_back(EV_RESTORE);
      events.push_back(EV_QREQ_HI);
      return events;
    endfunction

    function void power_up_done(int d);
      saved[d] = 1'b0;
    endfunction

    // Power-up at boot from the reset state: no save exists
    function event_list_t boot_up(int d);
      return power_up(d);
    endfunction

    // A domain that denies: request, deny, back to running
    function event_list_t denied(int d);
      event_list_t events;
      events.push_back(EV_QREQ_LO);
      events.push_back(EV_QREQ_HI);
      return events;
    endfunction

    // A power-down whose target turns on again in SAVE: the save pulse runs its two cycles,
    // then ISO_OFF, RESET and NORMAL. The save is dropped, so the unwind gives no restore.
    function event_list_t save_unwind(int d);
      event_list_t events;
      events.push_back(EV_QREQ_LO);
      events.push_back(EV_QACCEPT);
      events.push_back(EV_ISO_ON);
      if (ret_en[d]) events.push_back(EV_SAVE);
      events.push_back(EV_ISO_OFF);
      events.push_back(EV_QREQ_HI);
      return events;
    endfunction

    function void save_unwind_done(int d);
      saved[d] = 1'b0;
    endfunction

    // P-CHANNEL PREDICTION
    // One handshake of a cluster. PSTATE moves first where it differs, and a denied request
    // leaves it at the requested value. A denied PST_ON is asked again (at the next microsecond
    // tick) until the device accepts, so every deny adds one handshake to the stream.
    function void p_handshake(int c, pstate_e value, int unsigned denies, ref event_list_t events);
      p_request[c] = value;
      if (p_accepted[c] == value) return;
      if (p_pin[c] != value) begin
        events.push_back(pstate_event(value));
        p_pin[c] = value;
      end
      repeat (denies) begin
        events.push_back(EV_PREQ_HI);
        events.push_back(EV_PDENY);
        events.push_back(EV_PREQ_LO);
      end
      events.push_back(EV_PREQ_HI);
      events.push_back(EV_PACCEPT);
      events.push_back(EV_PREQ_LO);
      p_accepted[c] = value;
    endfunction

    // The cluster reset puts PSTATE and the accepted state to OFF; the request stays
    function void p_reset(int c, ref event_list_t events);
      if (p_pin[c] != PST_OFF) events.push_back(EV_PSTATE_OFF);
      p_pin[c]      = PST_OFF;
      p_accepted[c] = PST_OFF;
    endfunction

    // After the reset release the request still names the state of the power-down for a cycle,
    // so PSTATE passes through RET on the way back from a retention power-down
    function void p_back_on(int c, int unsigned on_denies, ref event_list_t events);
      if (p_request[c] != p_accepted[c] && p_pin[c] != p_request[c]) begin
        events.push_back(pstate_event(p_request[c]));
        p_pin[c] = p_request[c];
      end
      p_handshake(c, PST_ON, on_denies, events);
    endfunction

    // Power-down with the P-Channel stream of a cluster: the move to OFF or RET is accepted
    // before QREQn falls, and the cluster reset follows the main switch
    function event_list_t power_down_full(int d, bit sleep = 1'b0);
      event_list_t events;
      event_list_t main;
      if (d < NUM_CLUSTERS) p_handshake(d, ret_en[d] || sleep ? PST_RET : PST_OFF, 0, events);
      main = power_down(d, sleep);
      foreach (main[i]) events.push_back(main[i]);
      if (d < NUM_CLUSTERS) p_reset(d, events);
      return events;
    endfunction

    function void power_down_full_done(int d, bit sleep = 1'b0);
      saved[d] = ret_en[d] || sleep;
    endfunction

    // Power-up with the return of a cluster to PST_ON after isolation is released, which the
    // device denies on_denies times before it accepts
    function event_list_t power_up_full(int d, int unsigned on_denies = 0);
      event_list_t events;
      events = power_up(d);
      if (d < NUM_CLUSTERS) p_back_on(d, on_denies, events);
      return events;
    endfunction

    // Warm reset of a domain that stays NORMAL: forced quiesce, the domain reset, the exit, and
    // for a cluster the handshake back to PST_ON after the release
    function event_list_t warm_reset(int d, int unsigned on_denies = 0);
      event_list_t events;
      events.push_back(EV_QREQ_LO);
      events.push_back(EV_QACCEPT);
      if (d < NUM_CLUSTERS) p_reset(d, events);
      events.push_back(EV_QREQ_HI);
      if (d < NUM_CLUSTERS) p_back_on(d, on_denies, events);
      return events;
    endfunction

    // Order in which domains of a power-down mask leave NORMAL: children first
    function int unsigned down_level(int d);
      return NUM_LEVELS - 1 - dom_level(d);
    endfunction

    // Ramp slots needed by a group of power-ups that all start together
    function int unsigned ramp_waves(int unsigned domains);
      return (domains + rush_limit - 1) / rush_limit;
    endfunction

  endclass

  // SCOREBOARD
  // Compares the ordered pin events of one domain with the prediction and reports both.
  // A switch timeout in MAIN opens both switches in one cycle, so those two edges have no order
  function automatic bit free_pair(event_list_t expected, int i);
    return i > 0 && expected[i - 1] == EV_MAIN_ON && expected[i] == EV_MAIN_OFF
           && expected[i + 1] == EV_TRICKLE_OFF;
  endfunction

  function automatic bit compare_log(int d, event_list_t expected, string what);
    event_list_t seen;
    realtime     seen_time[$];
    string       seen_text;
    string       expected_text;
    bit          same;
    pin_event_e  kind;
    for (int i = 0; i < event_log[d].size(); i++) begin
      if (ordered_kind(event_log[d][i].kind)) begin
        seen.push_back(event_log[d][i].kind);
        seen_time.push_back(event_log[d][i].time_ns);
      end
    end
    for (int i = 0; i + 1 < seen.size() && i + 1 < expected.size(); i++) begin
      if (free_pair(expected, i) && seen[i] != expected[i] && seen_time[i] == seen_time[i + 1]
          && seen[i + 1] == expected[i] && seen[i] == expected[i + 1]) begin
        kind            = seen[i];
        seen[i]         = seen[i + 1];
        seen[i + 1]     = kind;
      end
    end
    seen_text     = "";
    expected_text = "";
    foreach (seen[i]) seen_text = {seen_text, " ", seen[i].name()};
    foreach (expected[i]) expected_text = {expected_text, " ", expected[i].name()};
    same = seen.size() == expected.size();
    if (same) foreach (seen[i]) if (seen[i] != expected[i]) same = 1'b0;
    check(same, $sformatf("%s %s: events [%s ] expected [%s ]", dom_name(d), what, seen_text,
                          expected_text));
    return same;
  endfunction

  // P-Channel events are compared as their own stream, because the controller moves them a
  // cycle or two after the domain state and several can fall in one time step with a power
  // event. Their order against the power stream is checked at the points the specification
  // fixes: a P event predicted after an ISO_OFF or a MAIN_OFF is seen after it, and one
  // predicted before a QREQ_LO is seen before it.
  class shp_scoreboard;
    static function bit lower_anchor(pin_event_e kind);
      return kind == EV_ISO_OFF || kind == EV_MAIN_OFF;
    endfunction

    static function bit compare_full(int d, event_list_t expected, string what);
      event_list_t expected_main;
      event_list_t expected_p;
      int          seen_main_at[$];   // event_log index of each ordered power event
      int          seen_p_at[$];
      event_list_t seen_p;
      string       seen_text;
      string       expected_text;
      bit          same;
      int          main_count;
      int          p_count;
      int          low;
      int          high;
      int          ahead;
      foreach (expected[i]) begin
        if (p_event(expected[i])) expected_p.push_back(expected[i]);
        else if (ordered_kind(expected[i])) expected_main.push_back(expected[i]);
      end
      same = compare_log(d, expected_main, what);
      for (int i = 0; i < event_log[d].size(); i++) begin
        if (p_event(event_log[d][i].kind)) begin
          seen_p.push_back(event_log[d][i].kind);
          seen_p_at.push_back(i);
        end else if (ordered_kind(event_log[d][i].kind)) begin
          seen_main_at.push_back(i);
        end
      end

      // P stream
      seen_text     = "";
      expected_text = "";
      foreach (seen_p[i]) seen_text = {seen_text, " ", seen_p[i].name()};
      foreach (expected_p[i]) expected_text = {expected_text, " ", expected_p[i].name()};
      if (seen_p.size() != expected_p.size()) begin
        check(1'b0, $sformatf("%s %s: P-Channel events [%s ] expected [%s ]", dom_name(d), what,
                              seen_text, expected_text));
        return 1'b0;
      end
      foreach (seen_p[i]) begin
        if (seen_p[i] != expected_p[i]) begin
          check(1'b0, $sformatf("%s %s: P-Channel events [%s ] expected [%s ]", dom_name(d), what,
                                seen_text, expected_text));
          return 1'b0;
        end
      end
      check(1'b1, "P-Channel stream");
      if (!same) return 1'b0;

      // Anchors between the two streams
      main_count = 0;
      p_count    = 0;
      low        = -1;
      foreach (expected[i]) begin
        if (p_event(expected[i])) begin
          high  = -1;
          ahead = main_count;
          for (int j = i + 1; j < expected.size() && high < 0; j++) begin
            if (ordered_kind(expected[j])) begin
              if (expected[j] == EV_QREQ_LO) high = ahead;
              ahead++;
            end
          end
          if (low >= 0 && seen_p_at[p_count] < seen_main_at[low]) begin
            check(1'b0, $sformatf("%s %s: %s seen before %s [%s ]", dom_name(d), what,
                                  expected[i].name(), expected_main[low].name(), log_string(d)));
            return 1'b0;
          end
          if (high >= 0 && seen_p_at[p_count] > seen_main_at[high]) begin
            check(1'b0, $sformatf("%s %s: %s seen after %s [%s ]", dom_name(d), what,
                                  expected[i].name(), expected_main[high].name(), log_string(d)));
            return 1'b0;
          end
          p_count++;
        end else if (ordered_kind(expected[i])) begin
          if (lower_anchor(expected[i])) low = main_count;
          main_count++;
        end
      end
      return 1'b1;
    endfunction

  endclass

  // CANCEL PATHS
  // Pin-level steps of one domain controller. A movement starts from rest and each later
  // target change may land at any point of the sequence running then, so the checker keeps
  // every step the controller could be at and lets a target change happen between any two
  // events. A step names the last ordered pin event seen.
  typedef enum int {
    PATH_NORMAL,
    PATH_QREQ,        // QREQn low, waiting for the device
    PATH_QSTOP,       // accepted: CLK_STOP, or back to NORMAL once the exit is asked for
    PATH_ISO,         // ISO_EN or SAVE without a save
    PATH_SAVED,       // SAVE with a save
    PATH_POWEROFF,    // main switch open, OFF follows
    PATH_OFF,
    PATH_TRICKLE,
    PATH_TRICKLE_ACK,
    PATH_MAIN,
    PATH_MAIN_ACK,
    PATH_UNWIND,      // ISO_OFF of an unwound power-down
    PATH_UP,          // ISO_OFF of a power-up, RESET
    PATH_RESTORED
  } path_step_e;

  typedef struct packed {
    path_step_e  step;
    logic [7:0]  change;   // target changes applied so far, less one
    logic [7:0]  budget;   // denies the device still gives
    logic        saved;    // a valid retention save
    logic [7:0]  denies;
  } path_config_t;

  class shp_cancel_path;

    bit          start_on;      // domain at rest in NORMAL (1) or OFF (0) before the movement
    bit          targets[$];    // target after the movement and after each overtaking request
    bit          ret_en;
    bit          saved;         // a save is valid at the start
    int unsigned deny_budget;   // denies the device gives before it accepts

    int unsigned denies;        // deny handshakes on the matched path

    function new(bit start, bit target, bit retention, bit save_valid, int unsigned budget);
      start_on    = start;
      targets     = '{target};
      ret_en      = retention;
      saved       = save_valid;
      deny_budget = budget;
      denies      = 0;
    endfunction

    function void overtake(bit target);
      targets.push_back(target);
    endfunction

    function int unsigned overtakes();
      return targets.size() - 1;
    endfunction

    // Steps reached from one configuration by one event under the current target
    function void advance(path_config_t from, pin_event_e kind, ref path_config_t next[$]);
      path_config_t to;
      bit           on;
      on = targets[from.change];
      to = from;
      case (from.step)
        PATH_NORMAL: begin
          if (!on && kind == EV_QREQ_LO) begin
            to.step = PATH_QREQ;
            next.push_back(to);
          end
        end
        PATH_QREQ: begin
          // The device answers whatever the target, because a request is never withdrawn
          if (from.budget != 0 && kind == EV_QREQ_HI) begin
            to.step   = PATH_NORMAL;
            to.budget = from.budget - 1;
            to.denies = from.denies + 1;
            next.push_back(to);
          end else if (from.budget == 0 && kind == EV_QACCEPT) begin
            to.step = PATH_QSTOP;
            next.push_back(to);
          end
        end
        PATH_QSTOP: begin
          if (on && kind == EV_QREQ_HI) begin
            to.step = PATH_NORMAL;
            next.push_back(to);
          end else if (!on && kind == EV_ISO_ON) begin
            to.step = PATH_ISO;
            next.push_back(to);
          end
        end
        PATH_ISO, PATH_SAVED: begin
          if (on && kind == EV_ISO_OFF) begin
            to.step  = PATH_UNWIND;
            to.saved = 1'b0;
            next.push_back(to);
          end else if (!on && from.step == PATH_ISO && ret_en && kind == EV_SAVE) begin
            to.step  = PATH_SAVED;
            to.saved = 1'b1;
            next.push_back(to);
          end else if (!on && (from.step == PATH_SAVED || !ret_en) && kind == EV_MAIN_OFF) begin
            to.step  = PATH_POWEROFF;
            to.saved = from.step == PATH_SAVED;
            next.push_back(to);
          end
        end
        PATH_POWEROFF: begin
          if (kind == EV_TRICKLE_OFF) begin
            to.step = PATH_OFF;
            next.push_back(to);
          end
        end
        PATH_OFF: begin
          if (on && kind == EV_TRICKLE_ON) begin
            to.step = PATH_TRICKLE;
            next.push_back(to);
          end
        end
        PATH_TRICKLE, PATH_TRICKLE_ACK: begin
          // An ack already on its way may still be logged after the cancel opens the switch
          if (from.step == PATH_TRICKLE && kind == EV_TRICKLE_ACK) begin
            to.step = PATH_TRICKLE_ACK;
            next.push_back(to);
          end else if (on && from.step == PATH_TRICKLE_ACK && kind == EV_MAIN_ON) begin
            to.step = PATH_MAIN;
            next.push_back(to);
          end else if (!on && kind == EV_TRICKLE_OFF) begin
            to.step = PATH_OFF;
            next.push_back(to);
          end
        end
        PATH_MAIN, PATH_MAIN_ACK: begin
          if (from.step == PATH_MAIN && kind == EV_MAIN_ACK) begin
            to.step = PATH_MAIN_ACK;
            next.push_back(to);
          end else if (on && from.step == PATH_MAIN_ACK && kind == EV_ISO_OFF) begin
            to.step = PATH_UP;
            next.push_back(to);
          end else if (!on && kind == EV_MAIN_OFF) begin
            // a cancelled power-up keeps an earlier save
            to.step = PATH_POWEROFF;
            next.push_back(to);
          end
        end
        PATH_UNWIND: begin
          if (kind == EV_QREQ_HI) begin
            to.step = PATH_NORMAL;
            next.push_back(to);
          end
        end
        PATH_UP, PATH_RESTORED: begin
          // past ISO_OFF the power-up completes whatever the target
          if (from.step == PATH_UP && from.saved && kind == EV_RESTORE) begin
            to.step  = PATH_RESTORED;
            to.saved = 1'b0;
            next.push_back(to);
          end else if ((from.step == PATH_RESTORED || !from.saved) && kind == EV_QREQ_HI) begin
            to.step = PATH_NORMAL;
            next.push_back(to);
          end
        end
        default: ;
      endcase
    endfunction

    // Every later target change can come before the next event
    function void close_changes(ref path_config_t set[$]);
      path_config_t more;
      int unsigned  n;
      n = set.size();
      for (int i = 0; i < n; i++) begin
        more = set[i];
        while (int'(more.change) + 1 < targets.size()) begin
          more.change++;
          set.push_back(more);
        end
      end
    endfunction

    function void dedupe(ref path_config_t set[$]);
      bit           seen_key[path_config_t];
      path_config_t kept[$];
      foreach (set[i]) begin
        if (!seen_key.exists(set[i])) begin
          seen_key[set[i]] = 1'b1;
          kept.push_back(set[i]);
        end
      end
      set = kept;
    endfunction

    // Returns 1 when the events are one path of the cancel rules that ends at rest for the
    // last target; denies then holds the deny handshakes of that path
    function bit fits(event_list_t seen);
      path_config_t set[$];
      path_config_t next[$];
      path_config_t start;
      start.step   = start_on ? PATH_NORMAL : PATH_OFF;
      start.change = '0;
      start.budget = 8'(deny_budget);
      start.saved  = saved;
      start.denies = '0;
      set.push_back(start);
      close_changes(set);
      foreach (seen[i]) begin
        next.delete();
        foreach (set[j]) advance(set[j], seen[i], next);
        close_changes(next);
        dedupe(next);
        set = next;
        if (set.size() == 0) return 1'b0;
      end
      foreach (set[j]) begin
        if (int'(set[j].change) == targets.size() - 1
            && set[j].step == (targets[targets.size() - 1] ? PATH_NORMAL : PATH_OFF)) begin
          denies = set[j].denies;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function string describe();
      string text;
      text = $sformatf("from %s, targets", start_on ? "NORMAL" : "OFF");
      foreach (targets[i]) text = {text, targets[i] ? " on" : " off"};
      return $sformatf("%s, %0d denies, retention %0d", text, deny_budget, ret_en);
    endfunction

  endclass

  // Ordered pin events of a domain as logged, for the cancel-path checker
  function automatic event_list_t seen_events(int d);
    event_list_t seen;
    for (int i = 0; i < event_log[d].size(); i++) begin
      if (ordered_kind(event_log[d][i].kind)) seen.push_back(event_log[d][i].kind);
    end
    return seen;
  endfunction

  function automatic int unsigned count_events(int d, pin_event_e kind);
    int unsigned count;
    count = 0;
    for (int i = 0; i < event_log[d].size(); i++) if (event_log[d][i].kind == kind) count++;
    return count;
  endfunction

  // Time between two logged events in sys cycles, or -1 when either is missing
  function automatic longint cycles_between(int d, pin_event_e first, pin_event_e last);
    longint a;
    longint b;
    a = event_cycle(d, first);
    b = event_cycle(d, last);
    if (a < 0 || b < 0) return -1;
    return b - a;
  endfunction

endpackage
