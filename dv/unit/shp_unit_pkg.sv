// Check counters, result line and random power requests shared by the unit testbenches.
`timescale 1ns / 1ps

package shp_unit_pkg;

  import shp_pkg::*;

  // CHECKS
  int errors = 0;
  int checks = 0;
  int shown_limit = 0;  // failures printed in full, 0 for every one
  bit run_on = 1'b0;  // print a failure without $error, which stops some simulators

  function automatic void fail(input string msg);
    errors++;
    if (shown_limit != 0 && errors >= shown_limit) return;
    if (run_on) $display("%t ERROR: check failed: %s", $realtime, msg);
    else $error("check failed: %s", msg);

    // A run that only has to show a fault can end at its first one
    if ($test$plusargs("STOP_AT_FIRST_FAIL")) begin
      $display("TEST FAILED at its first failed check");
      $finish;
    end
  endfunction

  function automatic void check(input bit cond, input string msg);
    checks++;
    if (!cond) fail(msg);
  endfunction

  // A check made every cycle counts here and formats its message only on a failure
  function automatic bit failed(input bit cond);
    checks++;
    return !cond;
  endfunction

  function automatic bit passed();
    return errors == 0 && checks > 0;
  endfunction

  // The line the test rules read. A testbench that made no check fails.
  function automatic void report(input string name);
    if (passed()) $display("TEST PASSED %s (%0d checks)", name, checks);
    else $display("TEST FAILED %s (%0d errors)", name, errors + int'(checks == 0));
  endfunction

  // EVENTS OF A RANDOM HARNESS RUN
  // Each event starts at least one of the harness assertions. A run in which one never happens
  // fails, because those assertions were not exercised.
  task automatic report_events(input string name, input string figure, input string names[],
                               input int unsigned seen[], input longint cycles);
    int unsigned missing;
    missing = 0;
    foreach (names[e]) begin
      $display("FIGURE %s %s %0d", figure, names[e], seen[e]);
      if (seen[e] == 0) missing++;
    end
    if (missing != 0) $display("TEST FAILED %s (%0d events never seen)", name, missing);
    else $display("TEST PASSED %s (%0d cycles)", name, cycles);
  endtask

  // RANDOM POWER REQUESTS
  function automatic pd_req_t random_request();
    pd_req_t req;
    req           = '0;
    req.valid     = 1'b1;
    req.power_off = 1'($urandom_range(1));
    req.exact     = $urandom_range(7) == 0;
    req.mask      = dom_vec_t'($urandom_range(15));
    return req;
  endfunction

  // A requester raises a random request now and then and holds it until it is answered. It drops
  // the request in the cycle after the answer and then rests for a cycle.
  class requester;
    pd_req_t     req;
    req_src_e    src;
    int unsigned odds;       // one request in this many idle cycles
    bit          draws_src;  // each request also draws its source
    bit          answered;
    bit          resting;

    function new(input int unsigned odds, input bit draws_src);
      this.req       = '0;
      this.src       = REQ_BOOT;
      this.odds      = odds;
      this.draws_src = draws_src;
      this.answered  = 1'b0;
      this.resting   = 1'b0;
    endfunction

    // One step on the falling edge, with the port's done flag as the harness shows it
    function void step(input bit done);
      if (answered) begin
        req.valid = 1'b0;
        resting   = 1'b1;
      end else if (!req.valid) begin
        if (resting) begin
          resting = 1'b0;
        end else if ($urandom_range(odds - 1) == 0) begin
          req = random_request();
          if (draws_src) src = req_src_e'($urandom_range(3));
        end
      end
      answered = req.valid && done;
    endfunction
  endclass

  // A level that rises now and then and stays high for 1 to longest cycles
  class random_pulse;
    int unsigned odds;  // one rise in this many low cycles
    int unsigned longest;
    int unsigned left;
    logic        level;

    function new(input int unsigned odds, input int unsigned longest);
      this.odds    = odds;
      this.longest = longest;
      this.left    = 0;
      this.level   = 1'b0;
    endfunction

    function void step();
      if (left != 0) begin
        left--;
        level = left != 0;
      end else if ($urandom_range(odds - 1) == 0) begin
        level = 1'b1;
        left  = $urandom_range(1, longest);
      end
    endfunction
  endclass

  // The request side of a power harness: firmware and always-on requesters and the hot shutdown
  class power_requests;
    requester    fw;
    requester    aon;
    random_pulse hot;

    function new(input int unsigned fw_odds, input int unsigned aon_odds,
                 input int unsigned hot_odds, input int unsigned hot_longest);
      fw  = new(fw_odds, 1'b0);
      aon = new(aon_odds, 1'b1);
      hot = new(hot_odds, hot_longest);
    endfunction

    // One step on the falling edge, from the done flags of both ports to the harness inputs
    function void step(input bit fw_done, input bit aon_done, output pd_req_t fw_req,
                       output pd_req_t aon_req, output req_src_e aon_src, output logic hot_level);
      fw.step(fw_done);
      aon.step(aon_done);
      hot.step();
      fw_req    = fw.req;
      aon_req   = aon.req;
      aon_src   = aon.src;
      hot_level = hot.level;
    endfunction
  endclass

endpackage
