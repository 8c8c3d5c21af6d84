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

    function new();
      reset_cold();
    endfunction

    // Every domain is off at a cold reset and the boot asks for ALL_ON
    function void reset_cold();
      target     = '0;
      saved      = '0;
      ret_en     = '0;
      rush_limit = RUSH_LIMIT_MAX;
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
      target = DOM_ALL;
      if (otp_list == '0) return VERDICT_ACCEPT;
      return apply(1'b1, otp_list);
    endfunction

    // EVENT PREDICTION
    function event_list_t power_down(int d);
      event_list_t events;
      events.push_back(EV_QREQ_LO);
      events.push_back(EV_QACCEPT);
      events.push_back(EV_ISO_ON);
      if (ret_en[d]) events.push_back(EV_SAVE);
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
