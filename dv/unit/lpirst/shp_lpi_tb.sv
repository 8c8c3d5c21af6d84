// Self-checking testbench of the Q-Channel and P-Channel controllers.
`timescale 1ns / 1ps

module shp_lpi_tb;
  import shp_pkg::*;
  import shp_unit_pkg::*;

  // CLOCKS AND TICK
  localparam int unsigned TickCycles = 40;

  logic clk;
  logic dev_clk;
  logic rst_n;
  logic us_tick;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #1.1 clk = ~clk;
  end

  initial begin
    dev_clk = 1'b0;
    forever #1.5 dev_clk = ~dev_clk;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle   <= 0;
      us_tick <= 1'b0;
    end else begin
      cycle   <= cycle + 1;
      us_tick <= (cycle % TickCycles) == (TickCycles - 1);
    end
  end

  // DUT
  logic     [       CNT_W-1:0]               timeout_us;
  dom_vec_t                                  stop_req;
  dom_vec_t                                  idle_req;
  dom_vec_t                                  warm_req;
  dom_vec_t                                  force_req;
  dom_vec_t                                  rst_asserted;
  dom_vec_t                                  stopped;
  dom_vec_t                                  denied;
  dom_vec_t                                  running;
  dom_vec_t                                  idle_ack;
  logic                                      warm_done;
  dom_vec_t                                  wake;
  dom_vec_t                                  timeout_evt;
  dom_vec_t                                  forced_evt;
  dom_vec_t                                  qreqn;
  dom_vec_t                                  qacceptn;
  dom_vec_t                                  qdeny;
  dom_vec_t                                  qactive;
  pstate_e  [NUM_CLUSTERS-1:0]                p_req_state;
  logic     [NUM_CLUSTERS-1:0]                p_done;
  logic     [NUM_CLUSTERS-1:0]                p_denied;
  logic     [NUM_CLUSTERS-1:0]                preq;
  pstate_e  [NUM_CLUSTERS-1:0]                pstate;
  logic     [NUM_CLUSTERS-1:0]                paccept;
  logic     [NUM_CLUSTERS-1:0]                pdeny;
  logic     [NUM_CLUSTERS-1:0][PACTIVE_W-1:0] pactive;

  shp_lpi u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .us_tick_i          (us_tick),
      .lpi_timeout_us_i   (timeout_us),
      .q_stop_req_i       (stop_req),
      .idle_req_i         (idle_req),
      .warm_quiesce_req_i (warm_req),
      .force_i            (force_req),
      .rst_asserted_i     (rst_asserted),
      .p_req_state_i      (p_req_state),
      .p_done_o           (p_done),
      .p_denied_o         (p_denied),
      .q_stopped_o        (stopped),
      .q_denied_o         (denied),
      .q_running_o        (running),
      .idle_ack_o         (idle_ack),
      .warm_quiesce_done_o(warm_done),
      .wake_o             (wake),
      .timeout_evt_o      (timeout_evt),
      .forced_evt_o       (forced_evt),
      .qreqn_o            (qreqn),
      .qacceptn_i         (qacceptn),
      .qdeny_i            (qdeny),
      .qactive_i          (qactive),
      .preq_o             (preq),
      .pstate_o           (pstate),
      .paccept_i          (paccept),
      .pdeny_i            (pdeny),
      .pactive_i          (pactive)
  );

  // DEVICES, each in reset while its domain reset is asserted
  localparam int ModeAccept = 0;
  localparam int ModeDeny = 1;
  localparam int ModeStall = 2;

  int dev_mode[NUM_DOMAINS];
  int dev_deny_limit[NUM_DOMAINS];
  int dev_denies[NUM_DOMAINS];
  int dev_accepts[NUM_DOMAINS];
  int dev_violations[NUM_DOMAINS];

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_dev
    shp_lpi_dev u_dev (
        .clk_i         (dev_clk),
        .rst_ni        (!rst_asserted[d]),
        .mode_i        (dev_mode[d]),
        .deny_limit_i  (dev_deny_limit[d]),
        .qreqn_i       (qreqn[d]),
        .qacceptn_o    (qacceptn[d]),
        .qdeny_o       (qdeny[d]),
        .deny_count_o  (dev_denies[d]),
        .accept_count_o(dev_accepts[d]),
        .violations_o  (dev_violations[d])
    );
  end

  // P-CHANNEL DEVICES, each in reset while its cluster reset is asserted
  int      pdev_mode[NUM_CLUSTERS];
  int      pdev_deny_limit[NUM_CLUSTERS];
  int      pdev_denies[NUM_CLUSTERS];
  int      pdev_accepts[NUM_CLUSTERS];
  int      pdev_violations[NUM_CLUSTERS];
  pstate_e pdev_state[NUM_CLUSTERS];

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_pdev
    shp_lpi_pdev u_pdev (
        .clk_i         (dev_clk),
        .rst_ni        (!rst_asserted[c]),
        .mode_i        (pdev_mode[c]),
        .deny_limit_i  (pdev_deny_limit[c]),
        .preq_i        (preq[c]),
        .pstate_i      (pstate[c]),
        .paccept_o     (paccept[c]),
        .pdeny_o       (pdeny[c]),
        .state_o       (pdev_state[c]),
        .deny_count_o  (pdev_denies[c]),
        .accept_count_o(pdev_accepts[c]),
        .violations_o  (pdev_violations[c])
    );
  end

  // P-CHANNEL DONE AGAINST THE DEVICE, as in the formal harness
  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_pdone_check
    DoneMatchesDevice_A :
    assert property (@(posedge clk) disable iff (!rst_n)
        p_done[c] && !rst_asserted[c] && !$past(rst_asserted[c])
        && !u_dut.g_pch[c].u_pch.forced_q |-> pdev_state[c] == p_req_state[c])
    else begin
      errors++;
      $error("cluster %0d: p_done with the device in another state", c);
    end
  end

  // EVENT COUNTERS
  int denied_pulses[NUM_DOMAINS];
  int timeout_pulses[NUM_DOMAINS];
  int forced_pulses[NUM_DOMAINS];
  int denied_len[NUM_DOMAINS];

  always @(posedge clk) begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (rst_n && denied[d]) begin
        denied_len[d] <= denied_len[d] + 1;
        if (denied_len[d] == 0) denied_pulses[d] <= denied_pulses[d] + 1;
      end else begin
        denied_len[d] <= 0;
      end
      if (rst_n && timeout_evt[d]) timeout_pulses[d] <= timeout_pulses[d] + 1;
      if (rst_n && forced_evt[d]) forced_pulses[d] <= forced_pulses[d] + 1;
      if (denied_len[d] > 1) begin
        errors++;
        $error("q_denied_o of domain %0d longer than one cycle", d);
      end
    end
  end

  // A deny of PST_ON is never reported, because the controller retries it.
  // A failure is counted once per run of cycles.
  logic [NUM_CLUSTERS-1:0] on_denied_q = '0;

  always @(negedge clk) begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (rst_n && failed(!(p_denied[c] && p_req_state[c] == PST_ON)) && !on_denied_q[c]) begin
        fail($sformatf("c%0d p_denied_o while PST_ON is requested", c));
      end
      on_denied_q[c] <= rst_n && p_denied[c] && p_req_state[c] == PST_ON;
    end
  end

  // HELPERS
  // Steps are static methods of a class, because Verilator copies a module task into every call
  // and compiles a method once
  localparam int SelQreqn = 0;
  localparam int SelRunning = 1;
  localparam int SelStopped = 2;
  localparam int SelDenied = 3;
  localparam int SelAcceptn = 4;
  localparam int SelForced = 5;
  localparam int SelIdleAck = 6;
  localparam int SelPreq = 7;
  localparam int SelPdeny = 8;

  class lpi_steps;
    static task step(input int n);
      repeat (n) @(posedge clk);
      @(negedge clk);
    endtask

    static function bit pick(input int sel, input int d);
      case (sel)
        SelQreqn:   return qreqn[d];
        SelRunning: return running[d];
        SelStopped: return stopped[d];
        SelDenied:  return denied[d];
        SelAcceptn: return qacceptn[d];
        SelForced:  return forced_evt[d];
        SelPreq:    return preq[d];
        SelPdeny:   return pdeny[d];
        default:    return idle_ack[d];
      endcase
    endfunction

    // Cycles until cond(d) holds, or -1 after limit cycles.
    static task wait_bit(input int sel, input int d, input bit value, input int limit,
                         output int took);
      took = -1;
      for (int i = 0; i <= limit; i++) begin
        if (pick(sel, d) == value) begin
          took = i;
          return;
        end
        step(1);
      end
    endtask

    // Time from a device pin change to the report, in sys_clk edges
    static task exit_to_run(input int d);
      int took;
      stop_req[d] = 1'b0;
      rst_asserted[d] = 1'b0;
      wait_bit(SelQreqn, d, 1'b1, 2, took);
      check(took >= 0 && took <= 1, $sformatf("d%0d qreqn rises one edge after release", d));
      wait_bit(SelRunning, d, 1'b1, 40, took);
      check(took >= 0, $sformatf("d%0d reaches Q_RUN after exit", d));
    endtask

    // Cycles until p_done of cluster c is 1, or -1 after limit cycles.
    static task wait_p_done(input int c, input int limit, output int took);
      took = -1;
      for (int i = 0; i <= limit; i++) begin
        if (p_done[c]) begin
          took = i;
          return;
        end
        step(1);
      end
    endtask

    static task p_move(input int c, input pstate_e target, input string what);
      int took;
      int preq_edges;
      int expected;
      expected = (pstate[c] == target) ? 1 : 2;
      p_req_state[c] = target;
      #0.01;
      check(!p_done[c], $sformatf("c%0d p_done drops with a new target (%s)", c, what));
      preq_edges = 0;
      while (!preq[c] && preq_edges < 5) begin
        @(posedge clk);
        preq_edges++;
        #0.01;
      end
      check(preq_edges == expected, $sformatf("c%0d PREQ rises %0d edges after the target (%s)", c,
                                               preq_edges, what));
      check(pstate[c] == target, $sformatf("c%0d PSTATE carries the target (%s)", c, what));
      @(negedge clk);
      wait_p_done(c, 60, took);
      check(took > 0, $sformatf("c%0d handshake done (%s)", c, what));
      check(!preq[c] && !p_denied[c], $sformatf("c%0d PREQ low and no deny when done (%s)", c, what));
      check(pdev_state[c] == target, $sformatf("c%0d device in %s", c, what));
      took = 0;
      while (paccept[c] && took < 40) begin
        step(1);
        took++;
      end
      step(3);
    endtask

    // One denied PST_ON: the device denies, drops PDENY, and PREQ rises again
    // at the edge after the next tick, at most 1 us plus 4 cycles later.
    static task on_retry(input int c, input string what);
      int took;
      int edges;
      bit tick_before;
      wait_bit(SelPdeny, c, 1'b1, 4 * TickCycles, took);
      check(took >= 0, $sformatf("c%0d device denies PST_ON (%s)", c, what));
      check(pstate[c] == PST_ON, $sformatf("c%0d denied request names PST_ON (%s)", c, what));
      wait_bit(SelPdeny, c, 1'b0, 40, took);
      check(took >= 0, $sformatf("c%0d device drops PDENY (%s)", c, what));
      edges = 0;
      tick_before = 1'b0;
      while (!preq[c] && edges < 3 * TickCycles) begin
        tick_before = us_tick;
        step(1);
        edges++;
      end
      check(preq[c] && edges <= TickCycles + 4, $sformatf(
            "c%0d PREQ asked again %0d cycles after PDENY fell (%s)", c, edges, what));
      check(tick_before, $sformatf("c%0d the retry follows a microsecond tick (%s)", c, what));
      check(pstate[c] == PST_ON, $sformatf("c%0d retry names PST_ON (%s)", c, what));
    endtask

    // After the last deny the device accepts and the channel settles in PST_ON
    static task on_reached(input int c, input string what);
      int took;
      wait_p_done(c, 4 * TickCycles, took);
      check(took >= 0 && pdev_state[c] == PST_ON, $sformatf("c%0d reaches PST_ON (%s)", c, what));
      check(!preq[c] && !p_denied[c], $sformatf("c%0d settled without a deny (%s)", c, what));
    endtask
  endclass

  task automatic step(input int n);
    lpi_steps::step(n);
  endtask

  task automatic wait_bit(input int sel, input int d, input bit value, input int limit,
                          output int took);
    lpi_steps::wait_bit(sel, d, value, limit, took);
  endtask

  task automatic exit_to_run(input int d);
    lpi_steps::exit_to_run(d);
  endtask

  task automatic wait_p_done(input int c, input int limit, output int took);
    lpi_steps::wait_p_done(c, limit, took);
  endtask

  task automatic p_move(input int c, input pstate_e target, input string what);
    lpi_steps::p_move(c, target, what);
  endtask

  // The wake level leaves a flop: 2 synchronizer edges to the controller's
  // decode, and one more to wake_o
  task automatic wake_rise(input int d, input string what);
    int edges;
    int decode_edge;
    edges = 0;
    decode_edge = -1;
    while (!wake[d] && edges < 10) begin
      @(posedge clk);
      edges++;
      #0.01;
      if (decode_edge < 0 && (u_dut.q_wake[d] || u_dut.p_wake[d])) decode_edge = edges;
    end
    @(negedge clk);
    check(wake[d] && edges == 3, $sformatf("%s: wake_o %0d edges after the device pin", what, edges));
    check(decode_edge == 2, $sformatf("%s: decoded %0d edges after the device pin", what,
                                      decode_edge));
  endtask

  task automatic on_retry(input int c, input string what);
    lpi_steps::on_retry(c, what);
  endtask

  task automatic on_reached(input int c, input string what);
    lpi_steps::on_reached(c, what);
  endtask

  // P-CHANNEL TESTS
  task automatic run_pchannel_tests();
    int took;
    int edges;

    // Reset state and the device state taken at its reset
    check(preq == '0, "PREQ low after reset");
    check(pstate == {NUM_CLUSTERS{PST_OFF}}, "PSTATE at PST_OFF after reset");
    check(p_done == '1 && p_denied == '0, "every P-Channel settled at its target after reset");
    rst_asserted[6] = 1'b0;
    rst_asserted[7] = 1'b0;
    step(4);
    check(pdev_state[6] == PST_OFF && pdev_state[7] == PST_OFF, "devices start in PST_OFF");

    // Power-up to ON, power-down to OFF, SLEEP to retention and back
    p_move(6, PST_ON, "ON");
    p_move(6, PST_OFF, "OFF");
    p_move(6, PST_ON, "ON again");
    p_move(6, PST_RET, "RET");
    p_move(6, PST_ON, "ON from RET");
    check(pdev_accepts[6] == 5, "c6 five accepts");

    // Unforced deny: held until the target changes, no retry of its own
    pdev_mode[6] = ModeDeny;
    p_req_state[6] = PST_OFF;
    edges = 0;
    while (!p_denied[6] && edges < 60) begin
      step(1);
      edges++;
    end
    check(p_denied[6], "c6 reports the deny");
    check(!p_done[6], "c6 not done after a deny");
    step(60);
    check(p_denied[6] && !preq[6], "c6 deny held, PREQ low");
    check(pdev_denies[6] == 1, "c6 denied exactly once while the target is held");
    check(pdev_state[6] == PST_ON, "c6 device stays ON after the deny");
    p_req_state[6] = PST_ON;
    #0.01;
    check(!p_denied[6] && p_done[6], "c6 deny cleared and done when the target returns to ON");
    step(2);
    pdev_mode[6] = ModeAccept;
    p_move(6, PST_OFF, "OFF after deny");

    // PACTIVE wake of an idle cluster
    pactive[6] = 4'b1000;
    wake_rise(6, "PACTIVE ON wakes a cluster in PST_OFF");
    pactive[6] = 4'b0000;
    step(4);
    pactive[6] = 4'b0001;
    wake_rise(6, "PACTIVE RET wakes a cluster in PST_OFF");
    pactive[6] = 4'b0110;
    step(4);
    check(!wake[6], "reserved PACTIVE bits are no wake");
    pactive[6] = 4'b0000;
    step(4);
    check(!wake[6], "wake drops with PACTIVE");
    p_move(6, PST_RET, "RET for wake");
    pactive[6] = 4'b0001;
    step(4);
    check(!wake[6], "PACTIVE RET is no wake in PST_RET");
    pactive[6] = 4'b1000;
    step(4);
    check(wake[6], "PACTIVE ON wakes a cluster in PST_RET");
    p_req_state[6] = PST_ON;
    step(3);
    check(!wake[6], "no wake while the handshake to ON runs");
    wait_p_done(6, 60, took);
    check(took >= 0 && !wake[6], "no wake once the cluster is ON");
    pactive[6] = 4'b0000;

    // Unforced stall: timeout once, PREQ held high
    pdev_mode[7] = ModeStall;
    p_req_state[7] = PST_ON;
    step(2);
    took = 0;
    while (timeout_pulses[7] == 0 && took < 10 * TickCycles) begin
      step(1);
      took++;
    end
    check(took >= (timeout_us - 1) * TickCycles - 2 && took <= timeout_us * TickCycles + 2,
          $sformatf("c7 timeout after %0d cycles", took));
    step(5 * TickCycles);
    check(timeout_pulses[7] == 1, "c7 P timeout reported once");
    check(preq[7] && !p_done[7], "c7 keeps waiting with PREQ high");
    check(forced_pulses[7] == 0, "c7 not forced without force");

    // Hot shutdown force after expiry: done at once, PREQ still high
    force_req[7] = 1'b1;
    step(2);
    check(p_done[7] && preq[7], "c7 forced to done with PREQ held high");
    check(forced_pulses[7] == 1, "c7 forced once");
    step(20);
    check(forced_pulses[7] == 1, "c7 forced event not repeated");

    // The late accept completes the open handshake
    pdev_mode[7] = ModeAccept;
    wait_bit(SelPreq, 7, 1'b0, 40, took);
    check(took > 0, "c7 PREQ falls on the late accept");
    step(10);
    check(p_done[7] && pdev_state[7] == PST_ON, "c7 ON after the late accept");
    force_req[7] = 1'b0;
    check(pdev_violations[7] == 0, "c7 late accept followed the protocol");

    // Warm reset with a device that denies for ever: retried, then forced
    pdev_mode[7] = ModeDeny;
    pdev_deny_limit[7] = -1;
    warm_req[7] = 1'b1;
    p_req_state[7] = PST_OFF;
    edges = 0;
    while (forced_pulses[7] == 1 && edges < 10 * TickCycles) begin
      step(1);
      edges++;
    end
    check(forced_pulses[7] == 2, "c7 forced under warm reset");
    check(edges <= timeout_us * TickCycles + 40, $sformatf("c7 forced after %0d cycles", edges));
    check(pdev_denies[7] > 1, "c7 denies retried under warm reset");
    step(2);
    check(p_done[7], "c7 reported done after the forced timeout");
    check(!p_denied[7], "a forced deny is not reported as denied");
    check(timeout_pulses[7] == 2, "c7 timeout reported once for the forced wait");

    // Cluster reset in mid-handshake
    rst_asserted[7] = 1'b1;
    step(1);
    check(!preq[7] && pstate[7] == PST_OFF, "c7 PREQ low and PSTATE OFF in the cluster reset");
    warm_req[7] = 1'b0;
    pdev_mode[7] = ModeAccept;
    step(4);
    check(p_done[7], "c7 done in reset with target OFF");
    p_req_state[7] = PST_ON;
    step(10);
    check(!preq[7] && !p_done[7], "c7 no request while its reset is asserted");
    rst_asserted[7] = 1'b0;
    wait_p_done(7, 60, took);
    check(took > 0 && pdev_state[7] == PST_ON, "c7 reaches ON after the reset");

    // Stall, reset while PREQ is high
    pdev_mode[7] = ModeStall;
    p_req_state[7] = PST_OFF;
    wait_bit(SelPreq, 7, 1'b1, 40, took);
    check(took > 0, "c7 PREQ high for the stalled request");
    step(8);
    rst_asserted[7] = 1'b1;
    step(1);
    check(!preq[7], "c7 PREQ dropped by the cluster reset");
    rst_asserted[7] = 1'b0;
    pdev_mode[7] = ModeAccept;
    step(4);
    check(p_done[7] && !preq[7], "c7 target OFF met by the reset state");
    p_move(7, PST_ON, "ON after reset in mid-handshake");
    check(forced_pulses[7] == 2, "c7 no further forced event");

    run_on_deny_tests();

    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      check(pdev_violations[c] == 0, $sformatf("P device %0d saw no protocol error", c));
    end
  endtask

  // DENIED PST_ON
  // Clusters 4 and 5 are used here and left in reset with PST_OFF requested,
  // as the Q-Channel tests expect.
  task automatic run_on_deny_tests();
    int took;
    int denies;
    int timeouts;

    // Power-up: the reset release and the request for PST_ON at one edge
    pdev_mode[4] = ModeDeny;
    pdev_deny_limit[4] = 2;
    timeouts = timeout_pulses[4];
    rst_asserted[4] = 1'b0;
    p_req_state[4] = PST_ON;
    on_retry(4, "power-up, first deny");
    on_retry(4, "power-up, second deny");
    on_reached(4, "power-up");
    check(pdev_denies[4] == 2 && pdev_accepts[4] == 1, "c4 two denies, then one accept");
    step(10);

    // Warm reset of a cluster that stays ON: back to PST_OFF, then PST_ON denied once
    pdev_deny_limit[4] = 1;
    rst_asserted[4] = 1'b1;
    step(6);
    check(!preq[4] && pstate[4] == PST_OFF, "c4 PST_OFF in the cluster reset");
    rst_asserted[4] = 1'b0;
    on_retry(4, "warm reset");
    on_reached(4, "warm reset");
    check(pdev_denies[4] == 3 && pdev_accepts[4] == 2, "c4 one more deny and accept");
    check(forced_pulses[4] == 0, "c4 no forced event");
    step(10);

    // A device that denies PST_ON for longer than LPI_TIMEOUT: one timeout, retries go on
    pdev_mode[5] = ModeDeny;
    pdev_deny_limit[5] = -1;
    timeouts = timeout_pulses[5];
    rst_asserted[5] = 1'b0;
    p_req_state[5] = PST_ON;
    took = 0;
    while (timeout_pulses[5] == timeouts && took < 10 * TickCycles) begin
      step(1);
      took++;
    end
    check(took >= (timeout_us - 1) * TickCycles - 2 && took <= timeout_us * TickCycles + 2,
          $sformatf("c5 timeout %0d cycles after the PST_ON request", took));
    check(pdev_denies[5] >= 2, $sformatf("c5 retried before the timeout (%0d denies)", pdev_denies[5]));
    denies = pdev_denies[5];
    on_retry(5, "after the timeout");
    step(4 * TickCycles);
    check(pdev_denies[5] >= denies + 4, $sformatf(
          "c5 retries go on after the timeout (%0d denies)", pdev_denies[5]));
    check(timeout_pulses[5] == timeouts + 1, "c5 exactly one timeout across the retries");
    check(!p_done[5] && !p_denied[5], "c5 not done and no deny reported while denied");
    check(forced_pulses[5] == 0, "c5 no forced event without force");
    pdev_mode[5] = ModeAccept;
    on_reached(5, "late accept");
    check(timeout_pulses[5] == timeouts + 1, "c5 no second timeout");

    // Leave both clusters in reset with PST_OFF requested
    rst_asserted[4] = 1'b1;
    rst_asserted[5] = 1'b1;
    p_req_state[4] = PST_OFF;
    p_req_state[5] = PST_OFF;
    pdev_mode[4] = ModeAccept;
    step(4);
    check(p_done[4] && p_done[5] && !preq[4] && !preq[5], "c4 and c5 settled in reset");
  endtask

  // TESTS
  initial begin
    int took;
    int edges;
    errors       = 0;
    checks       = 0;
    rst_n        = 1'b0;
    timeout_us   = 16'd3;
    stop_req     = '1;
    idle_req     = '0;
    warm_req     = '0;
    force_req    = '0;
    rst_asserted = '1;
    qactive      = '0;
    pactive      = '0;
    p_req_state  = {NUM_CLUSTERS{PST_OFF}};
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      denied_pulses[d]  = 0;
      timeout_pulses[d] = 0;
      forced_pulses[d]  = 0;
      denied_len[d]     = 0;
      dev_mode[d]       = ModeAccept;
      dev_deny_limit[d] = -1;
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      pdev_mode[c]       = ModeAccept;
      pdev_deny_limit[c] = -1;
    end
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    step(2);

    // Reset state
    check(stopped == '1, "every controller in Q_STOPPED after reset");
    check(qreqn == '0, "QREQn low after reset");
    check(running == '0, "no controller in Q_RUN after reset");
    run_pchannel_tests();

    // Domain reset holds the controller stopped even with no stop wanted
    stop_req[0] = 1'b0;
    step(10);
    check(stopped[0] && !qreqn[0], "d0 stays stopped while its reset is asserted");

    // Exit for domains 0..5
    for (int d = 0; d < 6; d++) exit_to_run(d);
    check(warm_done, "warm quiesce done with no domain requested");

    // Accept: QREQn falls one edge after the request, stopped 2-3 edges after QACCEPTn
    stop_req[0] = 1'b1;
    wait_bit(SelQreqn, 0, 1'b0, 2, took);
    check(took == 1, $sformatf("d0 QREQn falls one edge after q_stop_req (%0d)", took));
    wait_bit(SelAcceptn, 0, 1'b0, 40, took);
    check(took >= 0, "device 0 accepts");
    edges = 0;
    while (!stopped[0] && edges < 10) begin
      @(posedge clk);
      edges++;
      #0.01;
    end
    @(negedge clk);
    check(stopped[0] && edges >= 2 && edges <= 3, $sformatf(
          "d0 Q_STOPPED %0d edges after QACCEPTn fell", edges));
    check(dev_accepts[0] == 1, "device 0 accepted once");
    check(!running[0], "d0 not running while stopped");

    // Exit again
    stop_req[0] = 1'b0;
    wait_bit(SelRunning, 0, 1'b1, 40, took);
    check(took > 0 && qreqn[0], "d0 back in Q_RUN");

    // Unforced deny: one-cycle pulse, back to run, no new request while held
    dev_mode[1] = ModeDeny;
    stop_req[1] = 1'b1;
    wait_bit(SelDenied, 1, 1'b1, 40, took);
    check(took > 0, "d1 denied");
    wait_bit(SelRunning, 1, 1'b1, 40, took);
    check(took > 0 && qreqn[1], "d1 back in Q_RUN after deny");
    step(60);
    check(qreqn[1] && running[1], "d1 does not request again while q_stop_req stays high");
    check(denied_pulses[1] == 1 && dev_denies[1] == 1, "d1 exactly one deny");
    stop_req[1] = 1'b0;
    step(2);
    dev_mode[1] = ModeAccept;
    stop_req[1] = 1'b1;
    wait_bit(SelStopped, 1, 1'b1, 40, took);
    check(took > 0, "d1 stops after the request is dropped and raised again");

    // Forced deny: retried at once until the device accepts
    dev_mode[2] = ModeDeny;
    dev_deny_limit[2] = 3;
    force_req[2] = 1'b1;
    stop_req[2] = 1'b1;
    wait_bit(SelStopped, 2, 1'b1, 400, took);
    check(took > 0, "d2 stops under force after repeated denies");
    check(dev_denies[2] == 3, "d2 denied three times");
    check(denied_pulses[2] == 3, "three q_denied_o pulses on d2");
    check(forced_pulses[2] == 0, "d2 not forced: the device accepted");

    // Unforced stall: timeout reported once, request kept
    dev_mode[3] = ModeStall;
    stop_req[3] = 1'b1;
    step(2);
    took = 0;
    while (timeout_pulses[3] == 0 && took < 10 * TickCycles) begin
      step(1);
      took++;
    end
    check(took >= (timeout_us - 1) * TickCycles - 2 && took <= timeout_us * TickCycles + 2,
          $sformatf(
          "d3 timeout after %0d cycles, between %0d and %0d ticks", took, timeout_us - 1, timeout_us
          ));
    step(5 * TickCycles);
    check(timeout_pulses[3] == 1, "d3 timeout reported once");
    check(!qreqn[3] && !stopped[3], "d3 keeps waiting with QREQn low");
    check(forced_pulses[3] == 0, "d3 not forced without force");

    // Force after expiry stops at once
    force_req[3] = 1'b1;
    step(2);
    check(stopped[3] && !qreqn[3], "d3 forced to Q_STOPPED when force arrives after expiry");
    check(forced_pulses[3] == 1, "d3 forced once");

    // Domain reset clears the forced flag; exit after release
    rst_asserted[3] = 1'b1;
    step(3);
    force_req[3] = 1'b0;
    stop_req[3]  = 1'b0;
    dev_mode[3]  = ModeAccept;
    step(3);
    check(stopped[3], "d3 stays stopped in reset");
    exit_to_run(3);

    // Forced stop withdrawn without a reset goes back to waiting with QREQn low
    dev_mode[4]  = ModeStall;
    force_req[4] = 1'b1;
    stop_req[4]  = 1'b1;
    wait_bit(SelForced, 4, 1'b1, 10 * TickCycles, took);
    check(took > 0, "d4 forced after timeout");
    step(1);
    check(stopped[4], "d4 stopped after force");
    force_req[4] = 1'b0;
    stop_req[4]  = 1'b0;
    step(4);
    check(!stopped[4] && !qreqn[4], "d4 returns to Q_REQUEST with QREQn low");
    dev_mode[4] = ModeAccept;
    wait_bit(SelRunning, 4, 1'b1, 100, took);
    check(took > 0, "d4 completes accept and exit");

    // Device that denies for ever under force: one timer across retries
    dev_mode[5] = ModeDeny;
    dev_deny_limit[5] = -1;
    force_req[5] = 1'b1;
    stop_req[5] = 1'b1;
    wait_bit(SelStopped, 5, 1'b1, 10 * TickCycles, took);
    check(took > 0 && took <= timeout_us * TickCycles + 40, "d5 forced despite endless denies");
    step(2);
    check(forced_pulses[5] == 1, $sformatf("d5 logged as forced once (%0d)", forced_pulses[5]));
    check(dev_denies[5] > 1, "d5 retried its denies");
    rst_asserted[5] = 1'b1;
    force_req[5] = 1'b0;
    stop_req[5] = 1'b0;
    step(4);

    // Warm quiesce on running domains 0, 1 and 4, domain 4 stalls
    for (int d = 0; d < 2; d++) begin
      stop_req[d] = 1'b0;
    end
    wait_bit(SelRunning, 1, 1'b1, 100, took);
    dev_mode[4] = ModeStall;
    warm_req[0] = 1'b1;
    warm_req[1] = 1'b1;
    warm_req[4] = 1'b1;
    #0.01;
    check(!warm_done, "warm done low in the cycle the request rises");
    took = 0;
    while (!warm_done && took < 10 * TickCycles) begin
      step(1);
      took++;
    end
    check(warm_done, "warm quiesce done after a forced stop");
    step(2);
    check(forced_pulses[4] == 2, "d4 forced under warm quiesce");
    check(stopped[0] && stopped[1] && stopped[4], "warm domains stopped");
    rst_asserted[0] = 1'b1;
    rst_asserted[1] = 1'b1;
    rst_asserted[4] = 1'b1;
    step(1);
    warm_req = '0;
    step(3);
    check(stopped[0] && stopped[1] && stopped[4], "warm domains stay stopped in reset");

    // Wake and IDLE on domain 2
    qactive[2] = 1'b1;
    wake_rise(2, "QACTIVE on a stopped domain is a wake");
    check(stopped[2], "QACTIVE alone does not leave Q_STOPPED");
    qactive[2] = 1'b0;
    step(4);
    check(!wake[2], "wake drops with QACTIVE");
    force_req[2] = 1'b0;
    dev_mode[2]  = ModeAccept;
    idle_req[2]  = 1'b1;
    stop_req[2]  = 1'b0;
    step(3);
    check(idle_ack[2], "idle ack while stopped under idle_req");
    idle_req[2] = 1'b0;
    wait_bit(SelRunning, 2, 1'b1, 100, took);
    check(took > 0, "d2 exits when IDLE ends");
    idle_req[2] = 1'b1;
    wait_bit(SelIdleAck, 2, 1'b1, 100, took);
    check(took > 0, "d2 IDLE quiesce acknowledged");
    qactive[2] = 1'b1;
    rst_asserted[2] = 1'b1;
    step(3);
    check(!wake[2], "no wake from a domain in reset");

    // Violations counted by the device models
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      check(dev_violations[d] == 0, $sformatf("device %0d saw no protocol error", d));
    end

    report("shp_lpi_tb");
    $finish;
  end

  initial begin
    #2ms;
    $display("TEST FAILED shp_lpi_tb (watchdog)");
    $finish;
  end

endmodule
