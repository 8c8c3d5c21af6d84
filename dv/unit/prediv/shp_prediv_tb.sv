// Self-checking testbench of the RO pre-divider with skew between the bits of its divider bus.
`timescale 1ns / 1ps

module shp_prediv_tb;
  import shp_pkg::*;
  import shp_unit_pkg::*;

  // Times are whole picoseconds. RO edges fall on even picoseconds and every change of the
  // divider bus on an odd one, so no bit changes in the time step of an RO edge.
  localparam longint RoHalf = 334;  // RO at 1.497 GHz, just below its fastest
  localparam longint RoPeriod = 2 * RoHalf;
  localparam longint RefPeriod = 10000;
  localparam longint MinPhase = 2 * RoPeriod;  // one phase of RO/4
  localparam longint LaunchDelay = 2;  // clock to output of the launching flop
  localparam longint NewBound = 500;  // bound of the divider bus into the RO
  localparam longint OldBound = 2222;  // bound of the other first synchronizer stages
  localparam int unsigned DivMin = 4;
  localparam int unsigned DivMax = 64;
  localparam int unsigned SettlePeriods = 3;  // output periods at the new value that end a change
  localparam int unsigned ReadBackEdges = 4;  // reference edges from a new divider to reloaded

  // Skew classes: within the new bound, and within the old one
  localparam int unsigned NumClasses = 2;
  localparam longint ClassBound[NumClasses] = '{NewBound, OldBound};
  localparam int unsigned ClassPhases[NumClasses] = '{9, 25};

  // Changes, each run both ways. Their mixed values include 1, 2 and 3 and values above 64.
  localparam int unsigned NumPairs = 5;
  localparam int unsigned PairA[NumPairs] = '{32, 5, 7, 33, 64};
  localparam int unsigned PairB[NumPairs] = '{6, 8, 8, 30, 4};

  function automatic string class_name(input int unsigned cls);
    return cls == 0 ? "new bound" : "old bound";
  endfunction

  function automatic longint now_ps();
    return longint'($realtime * 1000.0);
  endfunction

  task automatic wait_ps(input longint ps);
    #(real'(ps) / 1000.0);
  endtask

  // CLOCKS
  // The reference can hold one low phase longer, so that its next rising edge, which launches a
  // new divider, lands at a chosen time.
  logic   ro_clk;
  logic   ref_clk;
  longint ref_hold_until;

  initial begin
    ro_clk = 1'b0;
    wait_ps(2000);
    forever begin
      wait_ps(RoHalf);
      ro_clk = ~ro_clk;
    end
  end

  initial begin
    ref_clk        = 1'b0;
    ref_hold_until = 0;
    wait_ps(1);
    forever begin
      wait_ps(RefPeriod / 2);
      ref_clk = 1'b1;
      wait_ps(RefPeriod / 2);
      ref_clk = 1'b0;
      if (ref_hold_until > now_ps()) wait_ps(ref_hold_until - now_ps());
    end
  end

  // DUT
  logic                rst_n;
  logic [RO_DIV_W-1:0] ro_div;
  logic                reloaded;
  logic                ro_div_clk;

  shp_ro_prediv u_dut (
    .ro_clk_i         (ro_clk),
    .ref_clk_i        (ref_clk),
    .aon_rst_ni       (rst_n),
    .ro_div_i         (ro_div),
    .ro_div_reloaded_o(reloaded),
    .ro_div_clk_o     (ro_div_clk)
  );

  // CHANGE IN PROGRESS
  logic        [RO_DIV_W-1:0] case_from;
  logic        [RO_DIV_W-1:0] case_to;
  int unsigned                case_class;

  // OUTPUT PHASES
  // Every high and low phase is held to two RO periods. The rising edges, and the high phase
  // that follows each, are kept for the checks of each change.
  bit                         watch;
  bit                         rise_seen;
  bit                         fall_seen;
  longint                     out_rise;
  longint                     out_fall;
  longint                     rises        [$];
  longint                     highs        [int];  // by index into rises
  int                         short_phases;

  always @(posedge ro_div_clk) begin
    longint t;
    t = now_ps();
    if (watch && fall_seen && failed(t - out_fall >= MinPhase)) begin
      short_phases++;
      fail($sformatf("low for %0d ps at %0d ps (%0d to %0d)", t - out_fall, t, case_from, case_to));
    end
    out_rise  = t;
    rise_seen = 1'b1;
    rises.push_back(t);
  end

  always @(negedge ro_div_clk) begin
    longint t;
    t = now_ps();
    if (watch && rise_seen && failed(t - out_rise >= MinPhase)) begin
      short_phases++;
      fail($sformatf("high for %0d ps at %0d ps (%0d to %0d)", t - out_rise, t, case_from, case_to
           ));
    end
    if (rises.size() != 0) highs[rises.size()-1] = t - out_rise;
    out_fall  = t;
    fall_seen = 1'b1;
  end

  // MIXED VALUES THAT PASS THE AGREEMENT
  // Counts the RO cycles in which two samples of the synchronized bus agree on a value that is
  // neither end of the change in progress. Sampled between RO edges, where both are steady.
  int unsigned agreed_mixed[NumClasses];
  int unsigned agreed_low  [NumClasses];

  always @(negedge ro_clk) begin
    if (watch && u_dut.div_sync == u_dut.div_prev_q && u_dut.div_sync != case_from
        && u_dut.div_sync != case_to) begin
      agreed_mixed[case_class]++;
      if (u_dut.div_sync < RO_DIV_W'(DivMin)) agreed_low[case_class]++;
    end
  end

  // HELPERS
  function automatic void forget_edges();
    rises.delete();
    highs.delete();
  endfunction

  // High for floor(N/2) RO periods in each of the last settled periods at divider N
  function automatic bit duty_ok(input int unsigned value);
    int n;
    n = rises.size();
    for (int i = n - SettlePeriods - 1; i < n - 1; i++) begin
      if (!highs.exists(i) || highs[i] != longint'(value / 2) * RoPeriod) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_reloaded(input longint limit);
    while (reloaded !== 1'b1 && now_ps() < limit) wait_ps(RoPeriod);
  endtask

  // Whole RO periods between the kept rising edges, -1 for a period that is not whole
  function automatic void periods(output int values[$]);
    values = {};
    for (int i = 0; i + 1 < rises.size(); i++) begin
      longint length;
      length = rises[i+1] - rises[i];
      values.push_back(length % RoPeriod == 0 ? int'(length / RoPeriod) : -1);
    end
  endfunction

  function automatic bit settled(input int unsigned value);
    int n;
    n = rises.size();
    if (n < SettlePeriods + 1) return 1'b0;
    for (int i = n - SettlePeriods; i < n; i++) begin
      if (rises[i] - rises[i-1] != longint'(value) * RoPeriod) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic string show(input int values[$]);
    string text;
    text = "";
    foreach (values[i]) text = {text, $sformatf(" %0d", values[i])};
    return text;
  endfunction

  // ONE CHANGE
  // The new value leaves a reference edge placed at the given phase of the old output period,
  // and each bit reaches the pre-divider after its own delay. Pattern 0 draws every delay, the
  // next ones hold one changed bit back to the bound, and the last ones let one bit through
  // first with the others at the bound.
  int unsigned cases       [NumClasses];
  int unsigned transitions [NumClasses];
  longint      worst_settle[NumClasses];

  // Within the new bound at most one RO sample sees a mixed value, so the patterns that let one
  // bit through first add nothing there.
  function automatic int unsigned num_patterns(input int unsigned from, input int unsigned to,
                                               input int unsigned cls);
    return (cls == 0 ? 1 : 2) * $countones(RO_DIV_W'(from ^ to)) + 1;
  endfunction

  task automatic change(input int unsigned from, input int unsigned to, input int unsigned cls,
                        input longint bound, input int unsigned pattern, input int unsigned phase,
                        input int unsigned phases);
    logic        [RO_DIV_W-1:0] target;
    int unsigned                changed   [       $];
    longint                     delay     [RO_DIV_W];
    longint                     launch;
    longint                     first_in;
    longint                     last_in;
    longint                     limit;
    longint                     first_new;
    int                         values    [       $];
    int                         index;
    int                         mixed;
    int unsigned                slowest;
    string                      what;

    target = RO_DIV_W'(to);
    for (int b = 0; b < RO_DIV_W; b++) begin
      if (target[b] != ro_div[b]) changed.push_back(b);
    end
    foreach (changed[i]) begin
      if (pattern == 0) begin
        delay[changed[i]] = LaunchDelay +
          2 * longint'($urandom_range(int'((bound - LaunchDelay) / 2)));
      end else if (pattern <= changed.size()) begin
        delay[changed[i]] = i == pattern - 1 ? bound : LaunchDelay;
      end else begin
        delay[changed[i]] = i == pattern - 1 - changed.size() ? LaunchDelay : bound;
      end
    end
    first_in = bound;
    last_in  = 0;
    foreach (changed[i]) begin
      if (delay[changed[i]] < first_in) first_in = delay[changed[i]];
      if (delay[changed[i]] > last_in) last_in = delay[changed[i]];
    end
    what   = $sformatf("%0d to %0d, %s, pattern %0d", from, to, class_name(cls), pattern);
    what   = $sformatf("%s, phase %0d/%0d", what, phase, phases);

    // Launch edge at the phase, at least two reference periods ahead
    launch = out_rise + (((longint'(phase) * from * RoPeriod) / phases) | 1);
    while (launch < now_ps() + 2 * RefPeriod) launch += from * RoPeriod;
    ref_hold_until = launch - RefPeriod / 2;
    while (now_ps() < launch) @(posedge ref_clk);
    check(now_ps() == launch, $sformatf("%s: launched at %0d ps", what, now_ps()));
    case_from  = RO_DIV_W'(from);
    case_to    = target;
    case_class = cls;
    forget_edges();
    foreach (changed[i]) begin
      fork
        automatic int unsigned b = changed[i];
        automatic longint wait_time = delay[changed[i]];
        automatic logic level = target[changed[i]];
        begin
          wait_ps(wait_time);
          ro_div[b] = level;
        end
      join_none
    end
    first_in += launch;
    last_in += launch;

    // The running value no longer matches from the first reference edge after the change.
    wait_ps(RefPeriod + 1);
    check(reloaded === 1'b0, $sformatf("%s: reloaded still 1 after the change", what));

    // Old periods, at most one period at a mixed value, then the new value
    limit = last_in + longint'(from + DivMax + 6 + (SettlePeriods + 1) * to) * RoPeriod;
    while (!settled(to) && now_ps() < limit) wait_ps(RoPeriod);
    periods(values);
    index = 0;
    while (index < values.size() && values[index] == int'(from)) index++;
    mixed = 0;
    if (index < values.size() && values[index] != int'(to)) begin
      mixed = values[index];
      index++;
    end
    if (failed(index < values.size() && settled(to))) begin
      fail($sformatf("%s: periods%s do not settle on %0d", what, show(values), to));
      wait_reloaded(now_ps() + 20 * RefPeriod);
      return;
    end
    first_new = rises[index];
    check(duty_ok(to), $sformatf("%s: high phases at %0d not %0d RO periods", what, to, to / 2));
    for (int i = index; i < values.size(); i++) begin
      check(values[i] == int'(to), $sformatf("%s: periods%s leave %0d", what, show(values), to));
    end

    // A mixed value can pass two samples only with the bits more than an RO period apart, and is
    // then a legal divider whose bits come from one end of the change or the other.
    if (mixed != 0) begin
      transitions[cls]++;
      check(last_in - first_in > RoPeriod, $sformatf(
            "%s: a period at %0d with the bits %0d ps apart", what, mixed, last_in - first_in));
      check(
        mixed >= int'(DivMin) && mixed <= int'(DivMax)
                && ((RO_DIV_W'(mixed) ^ RO_DIV_W'(from)) & ~RO_DIV_W'(from ^ to)) == '0,
        $sformatf("%s: a period at %0d, not a legal mix of both ends", what, mixed));
    end

    // The new value runs from the first reload at least five RO cycles after its last bit
    // arrived, so within the longer of the periods before it plus five RO cycles.
    slowest = int'(from) > mixed ? from : mixed;
    check(first_new < last_in + longint'(slowest + 5) * RoPeriod, $sformatf(
          "%s: new value runs %0d ps after its last bit", what, first_new - last_in));
    if (first_new - last_in > worst_settle[cls]) worst_settle[cls] = first_new - last_in;

    wait_reloaded(first_new + ReadBackEdges * RefPeriod + 1);
    check(reloaded === 1'b1, $sformatf(
          "%s: reloaded not back %0d reference edges after the reload", what, ReadBackEdges));
    cases[cls]++;
  endtask

  // REFUSED VALUES
  // The present divider keeps running, and reloaded stays 0 while the refused value is offered.
  task automatic refuse(input int unsigned from, input int unsigned value);
    int     values[$];
    longint hold;

    @(posedge ref_clk);
    wait_ps(LaunchDelay);
    case_from = RO_DIV_W'(from);
    case_to   = RO_DIV_W'(value);
    forget_edges();
    ro_div = RO_DIV_W'(value);
    hold   = longint'(3 * from + 8) * RoPeriod;
    wait_ps(hold > 6 * RefPeriod ? hold : 6 * RefPeriod);
    periods(values);
    check(values.size() >= 2, $sformatf("refused %0d: output stopped", value));
    foreach (values[i]) begin
      check(values[i] == int'(from), $sformatf(
            "refused %0d: periods%s leave %0d", value, show(values), from));
    end
    check(reloaded === 1'b0, $sformatf("refused %0d: reloaded 1", value));

    @(posedge ref_clk);
    wait_ps(LaunchDelay);
    case_from = RO_DIV_W'(value);
    case_to   = RO_DIV_W'(from);
    ro_div    = RO_DIV_W'(from);
    wait_reloaded(now_ps() + 8 * RefPeriod);
    check(reloaded === 1'b1, $sformatf("refused %0d: reloaded not back at %0d", value, from));
  endtask

  // RUN
  int unsigned refused     [7] = '{0, 1, 2, 3, 65, 100, 127};
  int          boot_periods[$];

  initial begin
    shown_limit = 20;
    run_on      = 1'b1;
    watch       = 1'b0;
    rst_n       = 1'b0;
    ro_div      = RO_DIV_BOOT;
    case_from   = RO_DIV_BOOT;
    case_to     = RO_DIV_BOOT;
    case_class  = 0;
    wait_ps(4 * RefPeriod);
    @(posedge ref_clk);
    wait_ps(LaunchDelay);
    rst_n = 1'b1;

    // Boot divider
    wait_reloaded(now_ps() + 20 * RefPeriod);
    check(reloaded === 1'b1, "reset: boot divider not read back");
    forget_edges();
    wait_ps(3 * int'(RO_DIV_BOOT) * RoPeriod);
    periods(boot_periods);
    check(boot_periods.size() >= 2 && boot_periods[boot_periods.size()-1] == int'(RO_DIV_BOOT),
          $sformatf("reset: periods%s, not the boot divider", show(boot_periods)));
    check(highs.exists(0) && highs[0] == longint'(RO_DIV_BOOT / 2) * RoPeriod,
          "reset: boot divider not high for half its period");
    watch = 1'b1;

    foreach (refused[i]) refuse(RO_DIV_BOOT, refused[i]);
    change(RO_DIV_BOOT, 5, 0, LaunchDelay, 0, 0, 1);
    foreach (refused[i]) refuse(5, refused[i]);

    for (int cls = 0; cls < NumClasses; cls++) begin
      for (int p = 0; p < NumPairs; p++) begin
        if (ro_div != RO_DIV_W'(PairA[p])) change(ro_div, PairA[p], cls, LaunchDelay, 0, 0, 1);
        for (int pattern = 0; pattern < num_patterns(PairA[p], PairB[p], cls); pattern++) begin
          for (int phase = 0; phase < ClassPhases[cls]; phase++) begin
            change(PairA[p], PairB[p], cls, ClassBound[cls], pattern, phase, ClassPhases[cls]);
            change(PairB[p], PairA[p], cls, ClassBound[cls], pattern, phase, ClassPhases[cls]);
          end
        end
      end
    end

    // Within the new bound no mixed value passes two samples. Within the old one the sweep must
    // have reached a mixed value below the floor, or the refusal was never tried.
    check(agreed_mixed[0] == 0, $sformatf(
          "%0d mixed values agreed within the new bound", agreed_mixed[0]));
    check(agreed_low[1] != 0, "no mixed value below the floor agreed within the old bound");
    for (int cls = 0; cls < NumClasses; cls++) begin
      $display("FIGURE %s: %0d changes, %0d with a period at a mixed value", class_name(cls),
               cases[cls], transitions[cls]);
      $display("FIGURE %s: %0d RO cycles of an agreed mixed value, %0d of them below %0d",
               class_name(cls), agreed_mixed[cls], agreed_low[cls], DivMin);
      $display("FIGURE %s: new value running at most %0d ps after its last bit", class_name(cls),
               worst_settle[cls]);
    end
    $display("FIGURE output phases shorter than %0d ps: %0d", MinPhase, short_phases);
    report("prediv");
    $finish;
  end

endmodule
