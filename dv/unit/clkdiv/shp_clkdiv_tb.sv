// Self-checking testbench of the slice divider's reset-release enable, clock stop, throttle, droop and cap.
`timescale 1ns / 1ps

module shp_clkdiv_tb;
  import shp_pkg::*;
  import shp_unit_pkg::*;

  localparam realtime SysPeriod = 2.222;  // 450 MHz
  localparam realtime RefPeriod = 10.0;  // sys_clk on the reference
  localparam realtime RoBootPeriod = 32.0;  // sys_clk on the trimmed RO divided by 32
  localparam realtime FastSrc = 2.222;  // COMPUTE PLL at its highest OPP
  localparam realtime SlowSrc = 10.0;  // COMPUTE PLL at its lowest OPP
  localparam int unsigned SampleToThrottle = 2;  // sys_clk stages from the crit sample
  localparam int unsigned ThrottleLimit = 16;

  // CLOCKS
  // The sys_clk phase is moved between cases by sys_shift, which never lands a sys_clk edge on a
  // source edge.
  realtime src_period;
  realtime sys_period = SysPeriod;
  realtime sys_shift;
  logic    src_clk;
  logic    sys_clk;

  // The source starts after the reset has been asserted.
  initial begin
    src_clk = 1'b0;
    #2;
    forever begin
      #(src_period / 2.0);
      src_clk = ~src_clk;
    end
  end

  initial begin
    sys_clk = 1'b0;
    forever begin
      #(sys_period / 2.0);
      sys_clk = ~sys_clk;
      if (!sys_clk && sys_shift > 0.0) begin
        #(sys_shift);
        sys_shift = 0.0;
      end
    end
  end

  // DUT
  logic             rst_n;
  logic [DIV_W-1:0] div;
  logic             div_tag;
  logic [DIV_W-1:0] div_run;
  logic             tag_run;
  logic             stop_req;
  logic             throttle;
  logic             droop;
  logic             droop_en;
  logic [DROOP_HOLD_W-1:0] droop_hold;
  logic [DROOP_STEP_W-1:0] droop_step;
  logic [PCAP_LEVEL_W-1:0] cap;
  logic             hush;
  logic             hush_ack;
  logic             stretch;
  logic             gated;
  logic             rst_safe;
  logic             clk_out;

  shp_clk_div #(
    .Gateable (1'b1),
    .Throttled(1'b1)
  ) u_dut (
    .clk_i       (src_clk),
    .rst_ni      (rst_n),
    .div_i       (div),
    .div_tag_i   (div_tag),
    .div_o       (div_run),
    .div_tag_o   (tag_run),
    .stop_req_i  (stop_req),
    .stop_arm_i  (1'b0),
    .qacceptn_i  (1'b1),
    .throttle_i  (throttle),
    .droop_i     (droop),
    .droop_en_i  (droop_en),
    .droop_hold_i(droop_hold),
    .droop_step_i(droop_step),
    .cap_level_i (cap),
    .hush_i      (hush),
    .hush_ack_o  (hush_ack),
    .stretch_o   (stretch),
    .gated_o     (gated),
    .rst_safe_o  (rst_safe),
    .clk_o       (clk_out)
  );

  // SOURCE EDGES AND OUTPUT PULSES
  // Every output pulse is classed by its high time: a divided pulse is high for at least one
  // source period, a pulse of divide 1 for half of one. A divided pulse must start on an edge
  // where rst_safe was 0, and a pulse of divide 1 on an edge where it was 1.
  realtime edge_time     [4];
  bit      edge_safe     [4];
  int      edge_ptr;
  realtime rise_time;
  bit      count_en;
  int      unsafe_edges;
  int      divided_pulses;
  int      bypass_pulses;
  realtime rises         [$];
  bit      record_rises;

  always @(posedge src_clk) begin
    edge_ptr            = (edge_ptr + 1) % 4;
    edge_time[edge_ptr] = $realtime;
    edge_safe[edge_ptr] = rst_safe;
    if (count_en && rst_safe === 1'b0) unsafe_edges++;
  end

  // The source edge block runs in the same time step as the output rise, so the lookup waits 1 ps.
  bit rise_found;
  bit rise_safe;

  always @(posedge clk_out) begin
    rise_time = $realtime;
    if (record_rises) rises.push_back($realtime);
    #(0.001);
    rise_found = 1'b0;
    for (int i = 0; i < 4; i++) begin
      if (edge_time[i] > rise_time - 0.002 && edge_time[i] < rise_time + 0.002) begin
        rise_found = 1'b1;
        rise_safe  = edge_safe[i];
      end
    end
  end

  always @(negedge clk_out) begin
    realtime high;
    high = $realtime - rise_time;
    if (rst_n === 1'b1 && rise_found) begin
      if (high > 0.75 * src_period) begin
        if (count_en) divided_pulses++;
        check(rise_safe == 1'b0, $sformatf(
              "divided pulse at %0.3f ns starts on an edge with rst_safe 1 (divider %0d)",
              rise_time, div_run));
      end else begin
        if (count_en) bypass_pulses++;
        check(rise_safe == 1'b1, $sformatf(
              "divide-1 pulse at %0.3f ns starts on an edge with rst_safe 0", rise_time));
      end
    end
  end

  // PULSE WIDTH
  // The property of the formal pulse-width harness as concurrent assertions: no level of the
  // output is shorter than half a source period. The edge times are nonblocking, so each
  // assertion sees the time of the previous opposite edge.
  realtime out_rise_q;
  realtime out_fall_q;

  always @(posedge clk_out) out_rise_q <= $realtime;
  always @(negedge clk_out) out_fall_q <= $realtime;

  OutHigh_A :
  assert property (@(negedge clk_out) disable iff (rst_n !== 1'b1)
                   $realtime - out_rise_q >= src_period / 2.0 - 0.002)
  else $error("output high for %0.3f ns", $realtime - out_rise_q);

  OutLow_A :
  assert property (@(posedge clk_out) disable iff (rst_n !== 1'b1)
                   $realtime - out_fall_q >= src_period / 2.0 - 0.002)
  else $error("output low for %0.3f ns", $realtime - out_fall_q);

  // RESET RELEASE MODEL
  // Two flops on the undivided clock whose output releases only on an edge where rst_safe is 1,
  // as the reset outputs use it.
  logic model_rst_n;
  logic model_meta_q;
  logic model_out_q;

  always_ff @(posedge src_clk or negedge model_rst_n) begin
    if (!model_rst_n) begin
      model_meta_q <= 1'b0;
      model_out_q  <= 1'b0;
    end else begin
      model_meta_q <= 1'b1;
      if (rst_safe) model_out_q <= model_meta_q;
    end
  end

  // HELPERS
  task automatic sys_cycles(input int n);
    repeat (n) @(posedge sys_clk);
  endtask

  task automatic src_cycles(input int n);
    repeat (n) @(posedge src_clk);
  endtask

  task automatic set_div(input int n);
    @(posedge sys_clk);
    div     <= DIV_W'(n);
    div_tag <= ~div_tag;
    src_cycles(4);
    while (div_run != DIV_W'(n) || tag_run != div_tag) @(posedge src_clk);
    src_cycles(2 * n + 4);
  endtask

  task automatic set_source(input realtime period);
    src_period = period;
    src_cycles(4);
  endtask

  // RST_SAFE IN STEADY STATE
  // Exactly one unsafe edge per divided pulse, and none at divide 1.
  task automatic steady_window(input int n, input string what);
    unsafe_edges   = 0;
    divided_pulses = 0;
    bypass_pulses  = 0;
    @(negedge clk_out);
    #(0.01);
    count_en = 1'b1;
    src_cycles(8 * n + 16);
    @(negedge clk_out);
    #(0.01);
    count_en = 1'b0;
    if (n == 1) begin
      check(unsafe_edges == 0 && bypass_pulses > 0, $sformatf(
            "%s: divide 1 has %0d unsafe edges over %0d pulses", what, unsafe_edges,
            bypass_pulses));
    end else begin
      check(unsafe_edges == divided_pulses && divided_pulses >= 8, $sformatf(
            "%s: divide %0d has %0d unsafe edges for %0d pulses", what, n, unsafe_edges,
            divided_pulses));
    end
  endtask

  // Reset release cost in source periods, from the deassertion to the model's output
  task automatic release_cost(input string what, output realtime cost);
    realtime t0;
    @(posedge sys_clk);
    model_rst_n = 1'b0;
    #(0.3);
    @(posedge sys_clk);
    #(0.5);
    model_rst_n = 1'b1;
    t0 = $realtime;
    wait (model_out_q === 1'b1);
    cost = ($realtime - t0) / src_period;
    check(cost <= 3.0, $sformatf("%s: reset release took %0.2f source periods", what, cost));
  endtask

  task automatic test_rst_safe();
    int      dividers[5] = '{1, 2, 3, 7, 64};
    realtime cost;
    realtime worst;
    set_source(FastSrc);
    worst = 0.0;
    foreach (dividers[i]) begin
      set_div(dividers[i]);
      steady_window(dividers[i], "steady");
      repeat (8) begin
        release_cost($sformatf("divider %0d", dividers[i]), cost);
        if (cost > worst) worst = cost;
        src_cycles($urandom_range(dividers[i]));
      end
    end

    // Divider changes on the fly, each checked by the pulse monitor, and a release during each
    @(posedge sys_clk);
    div <= DIV_W'(7);
    src_cycles(3);
    release_cost("divider 1 to 7", cost);
    if (cost > worst) worst = cost;
    set_div(7);
    @(posedge sys_clk);
    div <= DIV_W'(64);
    src_cycles(9);
    release_cost("divider 7 to 64", cost);
    if (cost > worst) worst = cost;
    set_div(64);
    @(posedge sys_clk);
    div <= DIV_W'(2);
    set_div(2);
    steady_window(2, "after 64 to 2");
    set_div(1);
    steady_window(1, "after 2 to 1");
    set_div(3);
    steady_window(3, "after 1 to 3");

    // Gated: every edge is safe once the gate has closed, and the release needs no pulse
    foreach (dividers[i]) begin
      set_div(dividers[i]);
      @(posedge sys_clk);
      stop_req <= 1'b1;
      wait (gated === 1'b1);
      src_cycles(2);
      count_en     = 1'b1;
      unsafe_edges = 0;
      rise_time    = 0.0;
      release_cost($sformatf("gated at divider %0d", dividers[i]), cost);
      if (cost > worst) worst = cost;
      src_cycles(3 * dividers[i] + 8);
      count_en = 1'b0;
      check(unsafe_edges == 0 && rise_time == 0.0, $sformatf(
            "gated at divider %0d: %0d unsafe edges, last rise %0.3f ns", dividers[i],
            unsafe_edges, rise_time));
      @(posedge sys_clk);
      stop_req <= 1'b0;
      wait (gated === 1'b0);
      src_cycles(2 * dividers[i] + 4);
    end
    $display("FIGURE reset_release_source_periods %0.2f 3", worst);
  endtask

  // STOP AT EVERY PHASE
  // A stop raised in every undivided cycle of the divided period must read gated within three
  // source periods of the stop_req edge. No pulse may start later than two source periods after
  // it, and the output must be low once gated reads 1.
  task automatic test_stop_phase();
    int      dividers[2] = '{7, 64};
    realtime start;
    realtime cost;
    realtime worst;
    realtime last_rise;
    set_source(SlowSrc);
    worst = 0.0;
    foreach (dividers[i]) begin
      set_div(dividers[i]);
      for (int phase = 0; phase < dividers[i]; phase++) begin
        @(posedge clk_out);
        src_cycles(phase);
        @(posedge sys_clk);
        stop_req <= 1'b1;
        start = $realtime;
        wait (gated === 1'b1);
        cost      = ($realtime - start) / src_period;
        last_rise = out_rise_q;
        if (cost > worst) worst = cost;
        check(cost <= 3.0, $sformatf("stop at divider %0d, phase %0d: gated after %0.2f periods",
                                     dividers[i], phase, cost));
        #(0.01);
        check(clk_out === 1'b0, $sformatf("stop at divider %0d, phase %0d: output high when gated",
                                          dividers[i], phase));
        src_cycles(2 * dividers[i] + 4);
        check(out_rise_q == last_rise && last_rise <= start + 2.0 * src_period + 0.002,
              $sformatf("stop at divider %0d, phase %0d: rise at %0.3f ns, stop_req at %0.3f ns",
                        dividers[i], phase, out_rise_q, start));
        @(posedge sys_clk);
        stop_req <= 1'b0;
        wait (gated === 1'b0);
        src_cycles(4);
      end
    end
    $display("FIGURE stop_source_periods %0.2f 3", worst);
    set_source(FastSrc);
  endtask

  // SHORT RUN
  // A run that is stopped again as soon as the slice reads running, as in a clock run under reset
  // during the power-good count, still delivers at least one whole pulse.
  task automatic test_short_run(input bit throttled);
    int dividers[5] = '{1, 2, 3, 7, 64};
    set_source(SlowSrc);
    @(posedge sys_clk);
    throttle <= throttled;
    foreach (dividers[i]) begin
      set_div(dividers[i]);
      @(posedge sys_clk);
      stop_req <= 1'b1;
      wait (gated === 1'b1);
      src_cycles(4);
      rises.delete();
      record_rises = 1'b1;
      @(posedge sys_clk);
      stop_req <= 1'b0;
      wait (gated === 1'b0);
      @(posedge sys_clk);
      stop_req <= 1'b1;
      wait (gated === 1'b1);
      src_cycles(2 * dividers[i] + 4);
      record_rises = 1'b0;
      check(rises.size() >= 1, $sformatf("short run at divider %0d, throttle %0b: %0d pulses",
                                         dividers[i], throttled, rises.size()));
      @(posedge sys_clk);
      stop_req <= 1'b0;
      wait (gated === 1'b0);
      src_cycles(2 * dividers[i] + 4);
    end
    @(posedge sys_clk);
    throttle <= 1'b0;
    src_cycles(4 * 64 + 8);
    set_source(FastSrc);
  endtask

  // THROTTLE
  // The throttle flop rises on a sys_clk edge S. The first synchronizer flop takes it on the next
  // source edge E1, so the divider must remove the first nominal pulse that rises at or after
  // E1 + 2 source periods, pass the next one and remove the one after.
  task automatic throttle_case(input int n, input int offset_cycles, output realtime latency,
                               output realtime applied);
    realtime period;
    realtime ref_rise;
    realtime start;
    realtime sys_edge;
    realtime first_edge;
    realtime swallowed;
    realtime expected[$];
    int      k;
    bit      same;
    period = src_period * real'(n);
    @(posedge clk_out);
    model_check = 1'b1;
    ref_rise = $realtime;
    #(period - src_period * real'(n - offset_cycles) + 0.05);
    rises.delete();
    record_rises = 1'b1;
    start        = $realtime;
    @(posedge sys_clk);
    sys_edge = $realtime;
    throttle <= 1'b1;
    #(0.001);
    @(posedge src_clk);
    first_edge = $realtime;

    k = 1;
    while (ref_rise + real'(k) * period < first_edge + 2.0 * src_period - 0.01) k++;
    swallowed = ref_rise + real'(k) * period;
    for (int i = 1; i < k; i++) begin
      if (ref_rise + real'(i) * period > start) expected.push_back(ref_rise + real'(i) * period);
    end
    expected.push_back(swallowed + period);
    expected.push_back(swallowed + 3.0 * period);
    #(swallowed + 3.5 * period - $realtime);
    record_rises = 1'b0;
    while (rises.size() > expected.size()) void'(rises.pop_back());
    same = rises.size() == expected.size();
    foreach (expected[i]) begin
      if (same && (rises[i] < expected[i] - 0.01 || rises[i] > expected[i] + 0.01)) same = 1'b0;
    end
    check(same, $sformatf(
          "throttle at divider %0d, offset %0d: %0d rises, the first at %0.3f ns, expected %0d from %0.3f ns",
          n, offset_cycles, rises.size(), (rises.size() > 0) ? rises[0] : 0.0, expected.size(),
          expected.size() > 0 ? expected[0] : 0.0));
    latency = swallowed - sys_edge;
    // The throttle is applied once the last rise that passes before the first removed one is over
    applied = swallowed - period - sys_edge;
    if (applied < 0.0) applied = 0.0;

    @(posedge sys_clk);
    throttle <= 1'b0;
    src_cycles(4 * n + 8);
    model_check = 1'b0;
  endtask

  task automatic test_throttle(input realtime source, input string opp);
    int      dividers[6] = '{1, 2, 3, 7, 16, 64};
    realtime shifts[3] = '{0.371, 0.741, 1.113};
    realtime latency;
    realtime worst;
    realtime applied;
    realtime worst_applied;
    int      figure;
    set_source(source);
    foreach (dividers[i]) begin
      set_div(dividers[i]);
      worst         = 0.0;
      worst_applied = 0.0;
      foreach (shifts[s]) begin
        sys_shift = shifts[s];
        sys_cycles(2);
        for (int offset = 0; offset < dividers[i]; offset++) begin
          throttle_case(dividers[i], offset, latency, applied);
          if (latency > worst) worst = latency;
          if (applied > worst_applied) worst_applied = applied;
        end
      end
      figure = int'($floor(worst_applied / SysPeriod)) + 1 + SampleToThrottle;
      $display("FIGURE throttle_applied_%s_div%0d_cycles %0d %0d", opp, dividers[i], figure,
               ThrottleLimit);
      check(figure <= ThrottleLimit, $sformatf(
            "throttle at divider %0d: applied %0d sys_clk cycles after the crit sample",
            dividers[i], figure));
      figure = int'($ceil(worst / SysPeriod - 0.0001)) + SampleToThrottle;
      $display("FIGURE crit_to_first_removed_%s_div%0d_cycles %0d -", opp, dividers[i], figure);
      check(worst <= src_period * real'(dividers[i] + 2) + SysPeriod, $sformatf(
            "throttle at divider %0d: first swallowed pulse %0.3f ns after throttle_i", dividers[i],
            worst));
    end
  endtask

  // TARGET THAT CHANGES AND CHANGES BACK
  // The slice's half of the divider handshake as the specification states it. A new target goes
  // out with the tag flipped once the value held out has been echoed. The echo passes two sys_clk
  // flops and counts once it reads the same on two cycles, and the slice is idle while the settled
  // echo equals the value held out and that value is the target. From the first idle cycle on,
  // every divided period must be the target's.
  bit               model_en;
  logic [DIV_W-1:0] target;
  logic [DIV_W-1:0] echo_meta_q;
  logic [DIV_W-1:0] echo_q;
  logic [DIV_W-1:0] echo_prev_q;
  logic             echo_tag_meta_q;
  logic             echo_tag_q;
  logic             echo_tag_prev_q;
  logic             echo_match;
  logic             slice_idle;

  always @(posedge sys_clk) begin
    echo_meta_q     <= div_run;
    echo_q          <= echo_meta_q;
    echo_prev_q     <= echo_q;
    echo_tag_meta_q <= tag_run;
    echo_tag_q      <= echo_tag_meta_q;
    echo_tag_prev_q <= echo_tag_q;
    if (model_en && echo_match && target != div) begin
      div     <= target;
      div_tag <= ~div_tag;
    end
  end

  assign echo_match = echo_q == echo_prev_q && echo_tag_q == echo_tag_prev_q && echo_q == div
                    && echo_tag_q == div_tag;
  assign slice_idle = echo_match && div == target;

  bit      period_check_en;
  int      period_errors;
  realtime period_expected;
  realtime period_last_rise;

  always @(posedge clk_out) begin
    if (period_check_en && ($realtime - period_last_rise < period_expected - 0.01
                            || $realtime - period_last_rise > period_expected + 0.01)) begin
      period_errors++;
    end
    period_last_rise = $realtime;
  end

  task automatic test_change_back(input realtime source, input realtime sys, input int other);
    localparam int Base = 2;
    int      longest;
    int      cases;
    int      failures;
    // The clocks change while the gate is closed, so that no pulse is classed by the wrong period
    @(posedge sys_clk);
    stop_req <= 1'b1;
    wait (gated === 1'b1);
    src_cycles(4);
    sys_period = sys;
    set_source(source);
    @(posedge sys_clk);
    stop_req <= 1'b0;
    wait (gated === 1'b0);
    set_div(Base);
    target   = DIV_W'(Base);
    model_en = 1'b1;
    // The excursion lasts from one sys_clk cycle to past two undivided periods and the echo
    longest  = int'($ceil(3.0 * source / sys)) + 4;
    cases    = 0;
    failures = 0;
    for (int cycles = 1; cycles <= longest; cycles++) begin
      for (int phase = 0; phase < 24; phase++) begin
        @(posedge clk_out);
        #(0.05 + real'(phase) * 2.0 * real'(Base) * source / 24.0);
        @(posedge sys_clk);
        target <= DIV_W'(other);
        sys_cycles(cycles);
        target <= DIV_W'(Base);
        @(posedge sys_clk);
        while (!slice_idle) @(posedge sys_clk);
        period_errors    = 0;
        period_expected  = real'(Base) * source;
        period_check_en  = 1'b1;
        src_cycles(3 * other + 4 * Base + 16);
        period_check_en = 1'b0;
        cases++;
        if (period_errors != 0) begin
          failures++;
          $error("change back after %0d sys_clk cycles, phase %0d: %0d periods off divide %0d after the slice read idle",
                 cycles, phase, period_errors, Base);
        end
      end
    end
    check(failures == 0, $sformatf(
          "change back at a %0.3f ns source, %0.3f ns sys_clk: %0d of %0d cases ran another divider after idle",
          source, sys, failures, cases));
    model_en = 1'b0;
    @(posedge sys_clk);
    stop_req <= 1'b1;
    wait (gated === 1'b1);
    src_cycles(4);
    sys_period = SysPeriod;
    @(posedge sys_clk);
    stop_req <= 1'b0;
    wait (gated === 1'b0);
  endtask

  // DROOP STRETCHING
  // Every edge of the divided clock is checked against the reference model while a droop case
  // runs, and each case adds the bounds of the specification that the model does not state.
  bit model_check;

  shp_stretch_model u_model (
    .clk_i     (src_clk),
    .rst_ni    (rst_n),
    .out_i     (clk_out),
    .rst_safe_i(rst_safe),
    .gated_i   (gated),
    .div_i     (div_run),
    .droop_i   (droop),
    .en_i      (droop_en),
    .hold_i    (droop_hold),
    .step_i    (droop_step),
    .cap_i     (cap),
    .throttle_i(throttle),
    .stop_i    (stop_req),
    .hush_i    (hush),
    .stretch_i (stretch),
    .check_i   (model_check),
    .record_i  (model_check),
    .level_o   (),
    .cap_o     (),
    .stretch_o (),
    .seen_o    (),
    .passes_o  (),
    .errors_o  (),
    .decided_o ()
  );

  localparam int DroopLevels[8] = '{0, 7, 6, 5, 4, 3, 2, 1};
  localparam int DroopDividers[5] = '{1, 2, 3, 16, 64};

  task automatic set_droop(input bit en, input int hold, input int step);
    @(posedge sys_clk);
    droop_en   <= en;
    droop_hold <= DROOP_HOLD_W'(hold);
    droop_step <= DROOP_STEP_W'(step);
    src_cycles(6);
  endtask

  // The model's state is read only between edges, where it is settled. A release level counts
  // once the caught droop is gone, an idle slice once 7 edges have passed.
  task automatic wait_model(input int level, input bit idle, input string what);
    realtime t0;
    bit      reached;
    t0 = $realtime;
    do begin
      @(negedge src_clk);
      reached = u_model.level == level && (level == 0 || !u_model.seen)
              && (!idle || u_model.passes == 7);
    end while (!reached && $realtime - t0 < 40000.0);
    check(reached, $sformatf("%s: level %0d reached", what, level));
  endtask

  task automatic droop_pulse(input realtime width);
    droop = 1'b1;
    #(width);
    droop = 1'b0;
  endtask

  // Brings the stretch to a level: 0 idle, 7 the hold after a droop, or a release level
  task automatic reach_level(input int n, input int level, input string what);
    if (level == 0) begin
      wait_model(0, 1'b1, what);
    end else begin
      if (u_model.level < level || u_model.seen) begin
        @(posedge clk_out);
        #(0.29 * src_period);
        droop_pulse(real'(2 * n + 3) * src_period);
      end
      wait_model(level, 1'b0, what);
    end
  endtask

  // Edges that pass two in a row with the first at or after from_t and the second by to_t
  function automatic int passed_pairs(input realtime from_t, input realtime to_t,
                                      output realtime last_start);
    int pairs;
    pairs      = 0;
    last_start = -1.0;
    for (int i = 1; i < u_model.edge_time.size(); i++) begin
      if (u_model.edge_passed[i-1] && u_model.edge_passed[i]) begin
        if (u_model.edge_time[i-1] > last_start) last_start = u_model.edge_time[i-1];
        if (u_model.edge_time[i-1] >= from_t && u_model.edge_time[i] <= to_t) pairs++;
      end
    end
    return pairs;
  endfunction

  function automatic int removed_between(input realtime from_t, input realtime to_t);
    int removed;
    removed = 0;
    foreach (u_model.edge_time[i]) begin
      if (u_model.edge_time[i] >= from_t && u_model.edge_time[i] <= to_t && !u_model.edge_passed[i])
        removed++;
    end
    return removed;
  endfunction

  task automatic model_verdict(input string what);
    check(u_model.mismatches == 0 && u_model.flag_errors == 0 && u_model.decided > 0, $sformatf(
          "%s: %0d edges differ from the model, %0d stretching flag errors", what,
          u_model.mismatches, u_model.flag_errors));
    u_model.mismatches  = 0;
    u_model.flag_errors = 0;
    u_model.decided     = 0;
  endtask

  // ATTACK
  // From every level and at every undivided cycle of the divided period the droop rises at a
  // fraction of a cycle that moves from case to case. From D + 2 undivided periods after it
  // rises until it falls no two edges in a row may pass.
  task automatic test_attack(input int n);
    realtime t0;
    realtime t1;
    realtime start;
    realtime worst;
    int      bad;
    int      cases;
    set_div(n);
    set_droop(1'b1, 4, 8);
    u_model.clear_results();
    model_check = 1'b1;
    worst = 0.0;
    bad   = 0;
    cases = 0;
    foreach (DroopLevels[l]) begin
      for (int phase = 0; phase < n || phase < 3; phase++) begin
        real frac;
        frac = 0.11 + 0.1 * real'((phase * 7 + l * 3) % 8);
        reach_level(n, DroopLevels[l], $sformatf("attack at divider %0d", n));
        @(posedge clk_out);
        #((real'(phase % n) + frac) * src_period);
        u_model.clear_results();
        droop = 1'b1;
        t0    = $realtime;
        #(real'(3 * n + 6) * src_period);
        droop = 1'b0;
        t1    = $realtime;
        @(negedge src_clk);
        while (u_model.seen) @(negedge src_clk);
        src_cycles(2 * n);
        if (passed_pairs(t0 + real'(n + 2) * src_period, t1, start) != 0) begin
          bad++;
          $error("attack at divider %0d from level %0d, phase %0d: two edges passed from %0.3f ns, droop at %0.3f ns",
                 n, DroopLevels[l], phase, start, t0);
        end
        if (start >= t0 && (start - t0) / src_period > worst) worst = (start - t0) / src_period;
        cases++;
      end
    end
    model_check = 1'b0;
    check(bad == 0, $sformatf("attack at divider %0d: %0d of %0d cases let two edges pass", n,
                              bad, cases));
    model_verdict($sformatf("attack at divider %0d", n));
    $display("FIGURE droop_last_pass_pair_div%0d_periods %0.2f %0d", n, worst, n + 2);
    wait_model(0, 1'b1, "attack done");
  endtask

  // SHORT DROOPS
  // A droop shorter than an undivided period is caught at every phase.
  task automatic test_short_droop(input int n);
    realtime t0;
    realtime start;
    int      bad;
    int      missed;
    set_div(n);
    set_droop(1'b1, 8, 8);
    u_model.clear_results();
    model_check = 1'b1;
    bad    = 0;
    missed = 0;
    for (int phase = 0; phase < n || phase < 4; phase++) begin
      for (int w = 0; w < 2; w++) begin
        wait_model(0, 1'b1, "short droop");
        @(posedge clk_out);
        #((real'(phase % n) + 0.13 + 0.21 * real'(phase % 4)) * src_period);
        u_model.clear_results();
        t0 = $realtime;
        droop_pulse((w == 0 ? 0.3 : 0.8) * src_period);
        #(real'(8 * n) * src_period);
        if (removed_between(t0, $realtime) == 0) missed++;
        if (passed_pairs(t0 + real'(n + 2) * src_period, $realtime, start) != 0) bad++;
      end
    end
    model_check = 1'b0;
    check(missed == 0 && bad == 0, $sformatf(
          "short droops at divider %0d: %0d missed, %0d let two edges pass", n, missed, bad));
    model_verdict($sformatf("short droops at divider %0d", n));
    wait_model(0, 1'b1, "short droops done");
  endtask

  // RELEASE
  // After the droop falls the deepest level holds HOLD edges and each of the six lighter levels
  // STEP edges. The gaps between removed edges grow from 2 to 8 without a skip, and the
  // stretching flag falls HOLD + 6 STEP edges after the caught droop falls, which is up to three
  // undivided edges after the pin.
  task automatic test_release(input int n, input int hold, input int step);
    realtime t1;
    realtime flag_fall;
    int      last_removed;
    int      gap;
    int      prev_gap;
    int      seen_gaps[9];
    int      after;
    int      per_level[8];
    int      order_errors;
    int      spread;
    set_div(n);
    set_droop(1'b1, hold, step);
    wait_model(0, 1'b1, "release");
    u_model.clear_results();
    model_check = 1'b1;
    @(posedge clk_out);
    #(0.41 * src_period);
    droop_pulse(real'(5 * n) * src_period);
    t1 = $realtime;
    @(negedge stretch);
    flag_fall = $realtime;
    src_cycles(16 * n);
    model_check = 1'b0;

    // Gaps between removals, and the edges after the droop fell
    last_removed = -1;
    prev_gap     = 2;
    order_errors = 0;
    after        = 0;
    foreach (seen_gaps[i]) seen_gaps[i] = 0;
    foreach (per_level[i]) per_level[i] = 0;
    foreach (u_model.edge_time[i]) begin
      if (u_model.edge_time[i] > t1 && u_model.edge_time[i] <= flag_fall) after++;
      if (u_model.edge_time[i] > t1) per_level[u_model.edge_level[i]]++;
      if (!u_model.edge_passed[i]) begin
        if (last_removed >= 0) begin
          gap = i - last_removed;
          if (gap < 2 || gap > 8 || gap < prev_gap || gap > prev_gap + 1) order_errors++;
          else seen_gaps[gap]++;
          prev_gap = gap;
        end
        last_removed = i;
      end
    end
    for (int g = 2; g <= 8; g++) if (seen_gaps[g] == 0) order_errors++;
    spread = (3 + n - 1) / n;
    check(order_errors == 0, $sformatf(
          "release at divider %0d, HOLD %0d, STEP %0d: removal gaps out of order or skipped (%0d)",
          n, hold, step, order_errors));
    check(after >= hold + 6 * step && after <= hold + 6 * step + spread, $sformatf(
          "release at divider %0d, HOLD %0d, STEP %0d: flag fell %0d edges after the droop, expected %0d to %0d",
          n, hold, step, after, hold + 6 * step, hold + 6 * step + spread));
    check(per_level[7] >= hold && per_level[7] <= hold + spread, $sformatf(
          "release at divider %0d: the deepest level ran %0d edges after the droop, HOLD %0d", n,
          per_level[7], hold));
    $display("FIGURE droop_level7_div%0d_edges %0d %0d", n, per_level[7], hold);
    for (int k = 1; k <= 6; k++) begin
      check(per_level[k] == step, $sformatf("release at divider %0d: level %0d ran %0d edges, STEP %0d",
                                            n, k, per_level[k], step));
      $display("FIGURE droop_level%0d_div%0d_edges %0d %0d", k, n, per_level[k], step);
    end
    $display("FIGURE droop_release_div%0d_edges %0d %0d", n, after, hold + 6 * step);
    model_verdict($sformatf("release at divider %0d", n));
  endtask

  // THROTTLE, STOP AND EN
  task automatic test_droop_mix(input int n);
    realtime t0;
    set_div(n);
    set_droop(1'b1, 3, 8);
    u_model.clear_results();
    model_check = 1'b1;

    // Throttle under a droop, dropped during the droop and raised again in the release
    wait_model(0, 1'b1, "throttle mix");
    @(posedge sys_clk);
    throttle <= 1'b1;
    src_cycles(6 * n);
    #(0.37 * src_period);
    droop = 1'b1;
    src_cycles(6 * n);
    @(posedge sys_clk);
    throttle <= 1'b0;
    src_cycles(6 * n);
    #(0.61 * src_period);
    droop = 1'b0;
    wait_model(4, 1'b0, "throttle mix");
    @(posedge sys_clk);
    throttle <= 1'b1;
    src_cycles(6 * n);
    @(posedge sys_clk);
    throttle <= 1'b0;
    wait_model(0, 1'b1, "throttle mix");

    // A droop during a stop, and a stop in the middle of a release level
    @(posedge sys_clk);
    stop_req <= 1'b1;
    wait (gated === 1'b1);
    #(0.43 * src_period);
    droop_pulse(0.6 * src_period);
    src_cycles(10);
    u_model.clear_results();
    @(posedge sys_clk);
    stop_req <= 1'b0;
    wait (gated === 1'b0);
    src_cycles(4 * n + 4);
    check(u_model.edge_passed.size() >= 2 && u_model.edge_passed[0] && !u_model.edge_passed[1],
          $sformatf("droop during a stop at divider %0d: the first edge passes, the second is removed", n));
    wait_model(3, 1'b0, "stop in a release");
    @(posedge sys_clk);
    stop_req <= 1'b1;
    wait (gated === 1'b1);
    src_cycles(20);
    @(posedge sys_clk);
    stop_req <= 1'b0;
    wait (gated === 1'b0);
    wait_model(0, 1'b1, "stop in a release");

    // EN cleared in a droop that stays high: the stretch releases and then nothing is removed
    #(0.19 * src_period);
    droop = 1'b1;
    src_cycles(8 * n);
    set_droop(1'b0, 3, 8);
    wait_model(0, 1'b1, "EN cleared");
    u_model.clear_results();
    t0 = $realtime;
    src_cycles(24 * n);
    check(removed_between(t0, $realtime) == 0 && stretch === 1'b0,
          $sformatf("EN cleared at divider %0d: an edge removed or the flag set while the droop stays high", n));
    droop = 1'b0;

    // No removal with EN clear, whatever the droop does
    for (int i = 0; i < 8; i++) begin
      #((0.23 + real'(i)) * src_period);
      droop_pulse((i % 2 == 0 ? 0.4 : 3.0 * real'(n)) * src_period);
    end
    src_cycles(8 * n);
    check(removed_between(t0, $realtime) == 0, $sformatf(
          "droops with EN clear at divider %0d: an edge was removed", n));

    // HOLD and STEP written in the middle of a stretch take effect at the next level change
    set_droop(1'b1, 3, 8);
    #(0.29 * src_period);
    droop = 1'b1;
    src_cycles(4 * n);
    @(posedge sys_clk);
    droop_hold <= DROOP_HOLD_W'(9);
    src_cycles(6 * n);
    droop = 1'b0;
    wait_model(5, 1'b0, "STEP written");
    @(posedge sys_clk);
    droop_step <= DROOP_STEP_W'(12);
    wait_model(2, 1'b0, "STEP written");
    @(posedge sys_clk);
    droop_step <= DROOP_STEP_W'(3);  // below the minimum, acts as 8
    wait_model(0, 1'b1, "STEP written");
    model_check = 1'b0;
    model_verdict($sformatf("throttle, stop and EN at divider %0d", n));
    set_droop(1'b1, 3, 8);
  endtask

  // SWITCH HUSH
  // The slice raises the hush before a switch and starts it once the acknowledge is back in
  // sys_clk. From then until the hush has dropped and an edge has passed, none is removed, and
  // the pattern restarts with that pass. Every other case runs under the throttle instead of the
  // droop.
  task automatic test_hush(input int n);
    realtime t_start;
    realtime t_drop;
    realtime t_end;
    int      removed;
    int      restart_bad;
    set_div(n);
    set_droop(1'b1, 3, 8);
    u_model.clear_results();
    model_check = 1'b1;
    removed     = 0;
    restart_bad = 0;
    for (int phase = 0; phase < n || phase < 4; phase++) begin
      @(posedge sys_clk);
      throttle <= phase % 2 == 1;
      #(0.31 * src_period);
      droop = phase % 2 == 0;
      src_cycles(3 * n);
      @(posedge clk_out);
      #((real'(phase % n) + 0.2) * src_period);
      @(posedge sys_clk);
      hush <= 1'b1;
      while (hush_ack !== 1'b1) @(posedge sys_clk);
      sys_cycles(2);
      t_start = $realtime;
      src_cycles(4 * n + phase % 5);
      @(posedge sys_clk);
      hush <= 1'b0;
      t_drop = $realtime;
      while (hush_ack !== 1'b0) @(posedge sys_clk);
      sys_cycles(2);
      src_cycles(2 * n + 2);
      t_end = $realtime;
      removed += removed_between(t_start, t_drop);
      // After the hush the deepest pattern restarts with a pass: the edges decided while the drop
      // crosses the synchronizer pass, one more passes, and then every other one is removed.
      begin
        int  run;
        bit  removing;
        run      = 0;
        removing = 1'b0;
        foreach (u_model.edge_time[i]) begin
          if (u_model.edge_time[i] <= t_drop || u_model.edge_time[i] > t_end) continue;
          if (!removing) begin
            if (u_model.edge_passed[i]) run++;
            else removing = 1'b1;
          end else if (u_model.edge_passed[i] && u_model.edge_passed[i-1]) begin
            restart_bad++;
          end
        end
        if (!removing || run > (3 + n - 1) / n + 1) restart_bad++;
      end
      u_model.clear_results();
    end
    droop = 1'b0;
    @(posedge sys_clk);
    throttle <= 1'b0;
    wait_model(0, 1'b1, "hush");
    model_check = 1'b0;
    check(removed == 0 && restart_bad == 0, $sformatf(
          "hush at divider %0d: %0d edges removed inside the switch, %0d bad restarts", n, removed,
          restart_bad));
    model_verdict($sformatf("hush at divider %0d", n));
  endtask

  // POWER CAPPING
  // A cap level k removes one divided edge of every 9 - k. Each case is checked edge by edge
  // against the model, and the pattern, the latency and the flag against the specification.
  localparam int CapDividers[5] = '{1, 2, 3, 16, 64};

  task automatic set_cap(input int level);
    @(posedge sys_clk);
    cap <= PCAP_LEVEL_W'(level);
  endtask

  // Removals among the recorded edges from from_t to to_t: their count, the shortest and longest
  // number of edges from one removal to the next, and removals that follow a removal
  task automatic removal_gaps(input realtime from_t, input realtime to_t, output int removals,
                              output int shortest, output int longest, output int doubles);
    int last;
    removals = 0;
    shortest = 1000;
    longest  = 0;
    doubles  = 0;
    last     = -1;
    foreach (u_model.edge_time[i]) begin
      if (u_model.edge_time[i] < from_t || u_model.edge_time[i] > to_t) continue;
      if (!u_model.edge_passed[i]) begin
        removals++;
        if (last >= 0) begin
          if (i - last < shortest) shortest = i - last;
          if (i - last > longest) longest = i - last;
        end
        if (i > 0 && !u_model.edge_passed[i-1]) doubles++;
        last = i;
      end
    end
  endtask

  // EVERY LEVEL
  // Once a level is taken the gaps between removals are all 9 - k, and the stretching flag never
  // rises under a cap alone.
  task automatic test_cap_levels(input int n);
    int      levels[8] = '{1, 2, 3, 4, 5, 6, 7, 0};
    realtime t0;
    int      removals;
    int      shortest;
    int      longest;
    int      doubles;
    int      bad;
    set_div(n);
    set_droop(1'b1, 3, 8);
    wait_model(0, 1'b1, "cap levels");
    model_check = 1'b1;
    bad = 0;
    foreach (levels[l]) begin
      int k;
      k = levels[l];
      set_cap(k);
      src_cycles(8 + 9 * n);
      u_model.clear_results();
      t0 = $realtime;
      fork
        begin
          src_cycles((4 * 9 + 2) * n);
        end
        begin
          @(posedge stretch);
          bad++;
          $error("cap %0d at divider %0d: stretching flag raised by the cap alone", k, n);
        end
      join_any
      disable fork;
      removal_gaps(t0, $realtime, removals, shortest, longest, doubles);
      if (k == 0) begin
        if (removals != 0) begin
          bad++;
          $error("cap 0 at divider %0d: %0d edges removed", n, removals);
        end
      end else if (removals < 4 || shortest != 9 - k || longest != 9 - k || doubles != 0) begin
        bad++;
        $error("cap %0d at divider %0d: %0d removals, gaps %0d to %0d, expected %0d",
               k, n, removals, shortest, longest, 9 - k);
      end
    end
    model_check = 1'b0;
    check(bad == 0, $sformatf("cap levels at divider %0d: %0d levels wrong", n, bad));
    model_verdict($sformatf("cap levels at divider %0d", n));
  endtask

  // LATENCY
  // The cap register changes on a sys_clk edge S and the first synchronizer flop takes it on the
  // next source edge E1. The first divided edge at or after E1 + 4 source periods runs the new
  // level, and every edge before it the old one. From none to 7 that edge is removed, because
  // seven edges have passed, and from 7 to none every edge from it on passes.
  task automatic cap_change_case(input int n, input int offset, output realtime latency);
    realtime first_edge;
    realtime due;
    realtime sys_edge;
    realtime first_removed;
    bit      early;
    bit      late;
    bit      removed_after;
    set_cap(0);
    wait_model(0, 1'b1, "cap change");
    @(posedge clk_out);
    #((real'(offset) + 0.3) * src_period);
    u_model.clear_results();
    @(posedge sys_clk);
    sys_edge = $realtime;
    cap <= PCAP_LEVEL_W'(7);
    #(0.001);
    @(posedge src_clk);
    first_edge = $realtime;
    due        = first_edge + 4.0 * src_period - 0.01;
    src_cycles(4 + 3 * n);
    first_removed = -1.0;
    early         = 1'b0;
    foreach (u_model.edge_time[i]) begin
      if (u_model.edge_time[i] <= sys_edge) continue;
      if (u_model.edge_time[i] < due && !u_model.edge_passed[i]) early = 1'b1;
      if (u_model.edge_time[i] >= due && first_removed < 0.0) begin
        first_removed = u_model.edge_passed[i] ? 0.0 : u_model.edge_time[i];
      end
    end
    check(!early && first_removed > 0.0, $sformatf(
          "cap none to 7 at divider %0d, offset %0d: the first edge from E1 + 4 periods %s",
          n, offset, early ? "came after an earlier removal" : "was not removed"));
    latency = (first_removed > 0.0) ? (first_removed - first_edge) / src_period : 99.0;

    // And back to none from the pattern of level 7, which must still remove an edge among the
    // last two divided edges before E1 + 4 periods
    u_model.clear_results();
    src_cycles(2 * n + 2);
    @(posedge sys_clk);
    cap <= PCAP_LEVEL_W'(0);
    #(0.001);
    @(posedge src_clk);
    first_edge    = $realtime;
    due           = first_edge + 4.0 * src_period - 0.01;
    src_cycles(8 + 4 * n);
    removed_after = 1'b0;
    late          = 1'b1;
    foreach (u_model.edge_time[i]) begin
      if (u_model.edge_time[i] >= due && !u_model.edge_passed[i]) removed_after = 1'b1;
      if (u_model.edge_time[i] < due && u_model.edge_time[i] >= due - real'(2 * n) * src_period
          && !u_model.edge_passed[i]) late = 1'b0;
    end
    check(!removed_after && !late, $sformatf(
          "cap 7 to none at divider %0d, offset %0d: %s", n, offset,
          removed_after ? "an edge was removed from E1 + 4 periods on"
                        : "level 7 ended before E1 + 4 periods"));
  endtask

  task automatic test_cap_latency(input realtime source, input string opp);
    realtime shifts[3] = '{0.371, 0.741, 1.113};
    realtime latency;
    realtime worst;
    set_source(source);
    foreach (CapDividers[d]) begin
      int n;
      n = CapDividers[d];
      set_div(n);
      set_droop(1'b0, 3, 8);
      model_check = 1'b1;
      worst = 0.0;
      foreach (shifts[s]) begin
        sys_shift = shifts[s];
        sys_cycles(2);
        for (int offset = 0; offset < n && offset < 8; offset++) begin
          cap_change_case(n, offset, latency);
          if (latency > worst) worst = latency;
        end
      end
      model_check = 1'b0;
      $display("FIGURE cap_change_%s_div%0d_periods %0.2f %0d", opp, n, worst, n + 3);
      model_verdict($sformatf("cap change at divider %0d, %s", n, opp));
    end
    set_cap(0);
    set_source(FastSrc);
  endtask

  // CAP AND DROOP
  // The attack bound holds under every cap level. After the droop the release steps from 7 down
  // to the cap level and stays there: gaps grow from 2 to 9 - k without a skip and then hold,
  // and the flag falls HOLD + (6 - k) STEP edges after the droop. At cap 7 the droop changes no
  // edge and the flag stays low.
  task automatic test_cap_droop(input int n, input int hold, input int step);
    int      caps[4] = '{2, 5, 6, 7};
    realtime t0;
    realtime t1;
    realtime start;
    realtime flag_fall;
    int      after;
    int      spread;
    int      last_removed;
    int      gap;
    int      prev_gap;
    int      order_errors;
    bit      flag_rose;
    set_div(n);
    set_droop(1'b1, hold, step);
    spread = (3 + n - 1) / n;
    foreach (caps[c]) begin
      int k;
      k = caps[c];
      set_cap(k);
      wait_model(0, 1'b0, "cap and droop");
      src_cycles(8 + 9 * n);
      u_model.clear_results();
      model_check = 1'b1;
      @(posedge clk_out);
      #(0.37 * src_period);
      droop = 1'b1;
      t0    = $realtime;
      flag_rose = 1'b0;
      fork
        begin
          src_cycles(5 * n + 3);
        end
        begin
          @(posedge stretch);
          flag_rose = 1'b1;
        end
      join_any
      disable fork;
      droop = 1'b0;
      t1    = $realtime;
      if (passed_pairs(t0 + real'(n + 2) * src_period, t1, start) != 0) begin
        check(1'b0, $sformatf("cap %0d and droop at divider %0d: two edges passed at %0.3f ns", k,
                              n, start));
      end
      if (k == 7) begin
        src_cycles((hold + 6 * step + 8) * n);
        check(!flag_rose && stretch === 1'b0, $sformatf(
              "cap 7 and droop at divider %0d: the stretching flag rose", n));
        flag_fall = t1;
      end else begin
        check(flag_rose || stretch === 1'b1, $sformatf(
              "cap %0d and droop at divider %0d: the stretching flag did not rise", k, n));
        if (stretch === 1'b1) @(negedge stretch);
        flag_fall = $realtime;
        src_cycles(3 * (9 - k) * n);
      end
      model_check = 1'b0;

      // Gaps after the droop fell, and edges from the droop to the flag
      after        = 0;
      last_removed = -1;
      prev_gap     = 2;
      order_errors = 0;
      foreach (u_model.edge_time[i]) begin
        if (u_model.edge_time[i] > t1 && u_model.edge_time[i] <= flag_fall) after++;
        if (u_model.edge_time[i] <= t0 + real'(n + 2) * src_period) continue;
        if (!u_model.edge_passed[i]) begin
          if (last_removed >= 0) begin
            gap = i - last_removed;
            if (gap < 2 || gap > 9 - k || gap < prev_gap || gap > prev_gap + 1) order_errors++;
            prev_gap = gap;
          end
          last_removed = i;
        end
      end
      if (prev_gap != 9 - k) order_errors++;
      check(order_errors == 0, $sformatf(
            "cap %0d and droop at divider %0d: removal gaps out of order, skipped or past 9 - k (%0d)",
            k, n, order_errors));
      if (k != 7) begin
        check(after >= hold + (6 - k) * step && after <= hold + (6 - k) * step + spread, $sformatf(
              "cap %0d and droop at divider %0d: flag fell %0d edges after the droop, expected %0d to %0d",
              k, n, after, hold + (6 - k) * step, hold + (6 - k) * step + spread));
        $display("FIGURE cap%0d_droop_release_div%0d_edges %0d %0d", k, n, after,
                 hold + (6 - k) * step);
      end
    end
    model_verdict($sformatf("cap and droop at divider %0d", n));
    set_cap(0);
    wait_model(0, 1'b1, "cap and droop done");
  endtask

  // A cap level raised during a release above the running level takes over at once, and one
  // lowered during a release lets it run on to the new level.
  task automatic test_cap_in_release(input int n);
    set_div(n);
    set_droop(1'b1, 2, 8);
    set_cap(1);
    wait_model(0, 1'b0, "cap in a release");
    model_check = 1'b1;
    @(posedge clk_out);
    #(0.23 * src_period);
    droop_pulse(real'(3 * n) * src_period);
    wait_model(4, 1'b0, "cap in a release");
    set_cap(5);
    src_cycles(8);
    check(stretch === 1'b0 && u_model.level == 0, $sformatf(
          "cap raised to 5 over release level 4 at divider %0d: flag %0b, model level %0d", n,
          stretch, u_model.level));
    src_cycles(4 * 9 * n);
    set_cap(0);
    @(posedge clk_out);
    #(0.23 * src_period);
    droop_pulse(real'(3 * n) * src_period);
    wait_model(5, 1'b0, "cap in a release");
    set_cap(3);
    wait_model(4, 1'b0, "cap in a release");
    src_cycles(2 * n);
    check(stretch === 1'b1, $sformatf("cap lowered in a release at divider %0d: flag dropped", n));
    @(negedge stretch);
    @(negedge src_clk);
    @(negedge src_clk);
    check(u_model.level == 0 && u_model.cap == 3, $sformatf(
          "cap lowered in a release at divider %0d: release ended at level %0d, cap %0d", n,
          u_model.level, u_model.cap));
    src_cycles(4 * 6 * n);
    model_check = 1'b0;
    model_verdict($sformatf("cap changed in a release at divider %0d", n));
    set_cap(0);
    wait_model(0, 1'b1, "cap in a release done");
  endtask

  // CAP AND THROTTLE
  // The throttle removes every other edge whatever the cap, and the cap pattern comes back when
  // it drops, never with two removals in a row.
  task automatic test_cap_throttle(input int n);
    int      caps[3] = '{1, 4, 7};
    realtime t0;
    realtime t1;
    int      removals;
    int      shortest;
    int      longest;
    int      doubles;
    set_div(n);
    set_droop(1'b0, 3, 8);
    foreach (caps[c]) begin
      set_cap(caps[c]);
      src_cycles(8 + 9 * n);
      u_model.clear_results();
      model_check = 1'b1;
      @(posedge sys_clk);
      throttle <= 1'b1;
      src_cycles(4 + 2 * n);
      t0 = $realtime;
      src_cycles(12 * n);
      t1 = $realtime;
      removal_gaps(t0, t1, removals, shortest, longest, doubles);
      check(removals >= 5 && shortest == 2 && longest == 2 && doubles == 0, $sformatf(
            "throttle under cap %0d at divider %0d: %0d removals, gaps %0d to %0d", caps[c], n,
            removals, shortest, longest));
      @(posedge sys_clk);
      throttle <= 1'b0;
      src_cycles(4 + 9 * n);
      t0 = $realtime;
      src_cycles(3 * 9 * n);
      removal_gaps(t0, $realtime, removals, shortest, longest, doubles);
      check(removals >= 2 && shortest == 9 - caps[c] && longest == 9 - caps[c] && doubles == 0,
            $sformatf("cap %0d after the throttle at divider %0d: gaps %0d to %0d", caps[c], n,
                      shortest, longest));
      removal_gaps(0.0, $realtime, removals, shortest, longest, doubles);
      check(doubles == 0, $sformatf("cap %0d and throttle at divider %0d: two removals in a row",
                                    caps[c], n));
      model_check = 1'b0;
    end
    model_verdict($sformatf("cap and throttle at divider %0d", n));
    set_cap(0);
  endtask

  // DIVIDER CHANGES UNDER A CAP
  // The pattern runs on across a divider change, into and out of divide 1, edge for edge with
  // the model and never with two removals in a row.
  task automatic test_cap_div_change();
    int      dividers[6] = '{3, 1, 2, 1, 16, 3};
    int      removals;
    int      shortest;
    int      longest;
    int      doubles;
    set_div(5);
    set_droop(1'b0, 3, 8);
    set_cap(4);
    src_cycles(8 + 9 * 5);
    u_model.clear_results();
    model_check = 1'b1;
    foreach (dividers[i]) begin
      set_div(dividers[i]);
      src_cycles(4 * 9 * dividers[i]);
    end
    model_check = 1'b0;
    removal_gaps(0.0, $realtime, removals, shortest, longest, doubles);
    check(removals >= 20 && doubles == 0 && shortest == 5 && longest == 5, $sformatf(
          "divider changes under cap 4: %0d removals, %0d in a row, gaps %0d to %0d", removals,
          doubles, shortest, longest));
    model_verdict("divider changes under a cap");
    set_cap(0);
  endtask

  // CAP ACROSS A SWITCH
  // No edge is removed from the acknowledge of the hush until it drops, and the pattern restarts
  // with a pass. A stop under a cap lets the first edge after the restart pass.
  task automatic test_cap_hush(input int n);
    int      caps[2] = '{7, 4};
    realtime t_start;
    realtime t_drop;
    int      removed;
    set_div(n);
    set_droop(1'b0, 3, 8);
    removed = 0;
    foreach (caps[c]) begin
      set_cap(caps[c]);
      src_cycles(8 + 9 * n);
      u_model.clear_results();
      model_check = 1'b1;
      for (int phase = 0; phase < n || phase < 4; phase++) begin
        @(posedge clk_out);
        #((real'(phase % n) + 0.2) * src_period);
        @(posedge sys_clk);
        hush <= 1'b1;
        while (hush_ack !== 1'b1) @(posedge sys_clk);
        sys_cycles(2);
        t_start = $realtime;
        src_cycles(10 * n + phase % 5);
        @(posedge sys_clk);
        hush <= 1'b0;
        t_drop = $realtime;
        while (hush_ack !== 1'b0) @(posedge sys_clk);
        src_cycles(2 * 9 * n);
        removed += removed_between(t_start, t_drop);
      end

      // Stop and restart under the cap
      @(posedge sys_clk);
      stop_req <= 1'b1;
      wait (gated === 1'b1);
      src_cycles(6);
      u_model.clear_results();
      @(posedge sys_clk);
      stop_req <= 1'b0;
      wait (gated === 1'b0);
      src_cycles(2 * 9 * n);
      check(u_model.edge_passed.size() > 9 && u_model.edge_passed[0], $sformatf(
            "cap %0d at divider %0d: the first edge after a restart was removed", caps[c], n));
      model_check = 1'b0;
    end
    check(removed == 0, $sformatf("cap across a switch at divider %0d: %0d edges removed", n,
                                  removed));
    model_verdict($sformatf("cap across a switch at divider %0d", n));
    set_cap(0);
  endtask

  // SEQUENCE
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    errors       = 0;
    checks       = 0;
    src_period   = FastSrc;
    sys_shift    = 0.5;
    edge_ptr     = 0;
    count_en     = 1'b0;
    record_rises = 1'b0;
    period_check_en = 1'b0;
    model_check  = 1'b0;
    rise_time    = 0.0;
    foreach (edge_time[i]) edge_time[i] = -1.0;
    out_rise_q   = 0.0;
    out_fall_q   = 0.0;
    div          = DIV_W'(1);
    div_tag      = 1'b0;
    target       = DIV_W'(1);
    model_en     = 1'b0;
    stop_req     = 1'b1;
    throttle     = 1'b0;
    droop        = 1'b0;
    droop_en     = 1'b0;
    droop_hold   = DROOP_HOLD_RESET;
    droop_step   = DROOP_STEP_RESET;
    cap          = '0;
    hush         = 1'b0;
    model_rst_n  = 1'b1;
`ifdef VERILATOR
    rst_n        = 1'b1;
`else
    rst_n        = 1'bx;
`endif
    #1;
    rst_n       = 1'b0;
    model_rst_n = 1'b0;
    #20;
    @(posedge src_clk);
    #0.2;
    rst_n       = 1'b1;
    model_rst_n = 1'b1;
    sys_cycles(4);
    check(gated === 1'b1 && rst_safe === 1'b1, "reset: gated, every edge safe");
    @(posedge sys_clk);
    stop_req <= 1'b0;
    wait (gated === 1'b0);
    src_cycles(4);

    $display("%0.1f ns: rst_safe", $realtime);
    test_rst_safe();
    $display("%0.1f ns: stop at every phase", $realtime);
    test_stop_phase();
    $display("%0.1f ns: short run", $realtime);
    test_short_run(1'b0);
    test_short_run(1'b1);
    $display("%0.1f ns: divider target changed and changed back", $realtime);
    test_change_back(FastSrc, SysPeriod, 5);
    test_change_back(SlowSrc, SysPeriod, 5);
    test_change_back(FastSrc, RefPeriod, 33);
    test_change_back(FastSrc, RoBootPeriod, 64);
    $display("%0.1f ns: throttle at the highest OPP", $realtime);
    test_throttle(FastSrc, "opp7");
    $display("%0.1f ns: throttle at the lowest OPP", $realtime);
    test_throttle(SlowSrc, "opp0");
    model_verdict("throttle cases against the stretch model");
    set_source(FastSrc);
    $display("%0.1f ns: droop attack", $realtime);
    foreach (DroopDividers[i]) test_attack(DroopDividers[i]);
    $display("%0.1f ns: short droops", $realtime);
    foreach (DroopDividers[i]) test_short_droop(DroopDividers[i]);
    $display("%0.1f ns: release levels", $realtime);
    test_release(1, 6, 8);
    test_release(1, 0, 13);
    test_release(16, 6, 8);
    test_release(16, 1, 9);
    $display("%0.1f ns: throttle, stop, EN, HOLD and STEP", $realtime);
    foreach (DroopDividers[i]) test_droop_mix(DroopDividers[i]);
    $display("%0.1f ns: switch hush", $realtime);
    foreach (DroopDividers[i]) test_hush(DroopDividers[i]);
    $display("%0.1f ns: switch hush and mix with sys_clk faster than the source", $realtime);
    set_source(SlowSrc);
    test_hush(1);
    test_hush(3);
    test_droop_mix(2);
    set_source(FastSrc);
    $display("%0.1f ns: cap levels", $realtime);
    foreach (CapDividers[i]) test_cap_levels(CapDividers[i]);
    $display("%0.1f ns: cap level change latency", $realtime);
    test_cap_latency(FastSrc, "opp7");
    test_cap_latency(SlowSrc, "opp0");
    $display("%0.1f ns: cap and droop", $realtime);
    test_cap_droop(1, 6, 8);
    test_cap_droop(3, 0, 9);
    test_cap_droop(16, 4, 8);
    test_cap_in_release(1);
    test_cap_in_release(16);
    $display("%0.1f ns: cap and throttle", $realtime);
    foreach (CapDividers[i]) test_cap_throttle(CapDividers[i]);
    $display("%0.1f ns: cap across a switch", $realtime);
    foreach (CapDividers[i]) test_cap_hush(CapDividers[i]);
    $display("%0.1f ns: divider changes under a cap", $realtime);
    test_cap_div_change();

    report("clkdiv");
    $finish;
  end

  // WATCHDOG
  initial begin
    #20ms;
    $error("watchdog: the test did not finish");
    $display("TEST FAILED clkdiv (watchdog)");
    $finish;
  end

endmodule
