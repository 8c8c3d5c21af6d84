Results of release 1.3.1
========================

The figures below were measured with sys_clk on PLL3 at 450 MHz unless a
row says otherwise. Synthesis, the gate-level runs, the layout and the CI
time were measured on the RTL of release 1.3.1. The target figures were
measured on release 1.3, and the Verilator runs of the target, AVS, droop
and capping lists on release 1.3.1 gave the same worst figure for every
row of the README table. The limits are the
specification's, and overheads and latencies are in sys_clk cycles. The
README gives the summary, and ``doc/known_issues.rst`` lists the failing
runs, the missed aims and the weaknesses.

Targets
-------

These figures come from the Verilator runs of the target list in the
eight-core CI run described under CI time (``make test``). Each test prints
its figures as ``FIGURE`` lines, and the target matrix keeps every point in
its log. The overhead points sweep the request across the divided domain
clock (every sys_clk cycle of a period, or nine spread offsets in a longer
one) and give the worst phase.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Limit
     - Test
   * - 24 domains on together: ramp waves
     - 6
     - 6
     - ``pd_all_on_waves``, ``boot_blank``
   * - Power-up overhead, worst phase at every point of the matrix (CL3,
       CL3_MEM, MEMCTL on their PLL, the reference and the RO, dividers 1,
       2, 3, 7, 64, with and without retention)
     - 39 (CL3 on the reference); 28 on the PLL, 31 on the RO
     - 48
     - ``tgt_ovh_*``
   * - Power-down overhead, worst phase at every point of the same matrix,
       timed with nothing else pending (after the devices have finished the
       exits of the power-up before it)
     - 32 (CL3 on the reference); 21 on the PLL, 24 on the RO
     - 32
     - ``tgt_ovh_*``
   * - Power-up overhead of CL3 alone, worst of 12 source phases at each
       point (PLL and reference, dividers 1, 2, 3, 7, 64, with and without a
       restore)
     - 41 (the reference with a restore), 39 without; 30 on the PLL
     - 48
     - unit bench ``pdbench``
   * - COMPUTE raise beyond regulator settle and PLL lock (OPP 2 to 6, 0 to
       7, and with the cluster clocks divided by 3)
     - 66, 78, 66
     - 200
     - ``tgt_compute_raise_450``, ``_0_7``, ``_div3``
   * - Longest cluster clock stop during those raises
     - 3.5 ns, 1.2 ns, 3.5 ns
     - 4 slow-clock periods (20, 40, 60 ns)
     - same
   * - Critical sample to throttle applied (the last cluster edge that
       escapes the throttled pattern), highest COMPUTE OPP, dividers 1, 2,
       3, 7, 16, 64, worst crit phase
     - 3 at every divider
     - 16
     - ``tgt_crit_opp7_div*``
   * - Same, lowest COMPUTE OPP (100 MHz cluster clock)
     - 10 at every divider
     - 16
     - ``tgt_crit_opp0_div*``
   * - Critical sample to the first swallowed pulse, highest and lowest OPP,
       same dividers
     - 4, 5, 6, 10, 19, 67; 15, 19, 24, 42, 82, 298
     - none
     - same
   * - SYS resumes after PLL3, the reference or the RO stops under it
     - 1110, 1520, 1113 ns
     - 1136, 1604, 1160 ns (specification bound)
     - ``rob_pll3_stop_sys``, ``rob_ref_stop_sys``, ``rob_ro_stop_boot``

With adaptive voltage scaling, from the Verilator runs of ``avs.list`` in
the same CI run. AVS runs with a period of 1 or 2 us on a trimmed rail in
each of these.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Limit
     - Test
   * - Reading below CRIT to the rail's regulator request, one monitor
       hung, worst of four ack phases
     - 6
     - 8
     - ``avs_crit_latency``
   * - Same, after the end of a regulator step already running
     - 6
     - 8
     - ``avs_crit_latency``
   * - Same, beside a thermal cap that lowers COMPUTE (12 and 3 cycles
       ahead of the warn sample)
     - 6, 6
     - 8
     - ``avs_crit_therm_cap``
   * - Power-up and power-down overhead of CL3 on the PLL, COMPUTE trimmed
       below nominal
     - 26 and 20
     - 48 and 32
     - ``avs_tgt_power``
   * - Domains on together with both rails trimmed: ramp waves
     - 6
     - 6
     - ``avs_tgt_all_on_waves``
   * - COMPUTE raise from OPP 2 to 6 beyond regulator settle and PLL lock,
       rail trimmed; longest cluster clock stop
     - 66; 4.0 ns
     - 200; 20 ns
     - ``avs_tgt_compute_raise``
   * - Critical sample to throttle applied at OPP 7, COMPUTE trimmed
     - 3
     - 16
     - ``avs_tgt_crit_throttle``

With AVS disabled, the figures above are those of the target list, which
runs with AVS at its reset state (disabled).

Crit to throttle is counted, as ``doc/interface.rst`` defines it, to the
first sys_clk cycle from which every rising edge of each COMPUTE cluster
clock follows the throttled pattern. The time to the first swallowed pulse
is given as a second row without a limit, because it grows with the divided
period only in that no pulse can be removed before it is due. The clock generator's unit bench checks
the same bound on all 16 COMPUTE clocks at 450 and 100 MHz with 8 crit
phases at each divider (``make test-unit-clkgen-sim``): no edge escapes.

The power-up and power-down overheads, the ramp waves and crit to throttle
are the same as in releases 1.0 and 1.1. The COMPUTE raise takes 9 to 18
cycles more than in release 1.1 (57, 60, 57), because each COMPUTE slice
now holds a new source until its divider confirms that it removes no edge
(the switch hold of the droop work). The first swallowed pulse at OPP 0 and
divider 1 comes one cycle later (14 in release 1.1). The SYS gaps moved with
the phase at which the robust tests stop the source (1094, 1534 and 1131 ns
in release 1.1).

The earlier tests at about 250 MHz (sys_clk on RO/4) stay as extra cases
(``therm_crit_throttle_opp0``, ``_opp7``, ``review_9_throttle_div16``,
``dvfs_compute_raise``).

With droop-triggered clock stretching, from the Verilator runs of
``droop.list`` in the same CI run. Every COMPUTE slice is scored edge by
edge against the reference model, and a period checker on every COMPUTE
clock judges each period against the critical-path delay at the modeled
supply of that moment. It never fired in these tests and fired in the
negative control (``droop_negative_control``, detectors high with EN
clear).

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Limit
     - Test
   * - Latest start of two passed divided edges in a row after droop_i
       rises, every phase and release level, dividers 1, 2, 3, 16, 64
       (negative: none after the droop rose)
     - 1.9, -0.3, -2.5, -32.2, -138.9 ns
     - D + 2 undivided periods (6.7, 8.9, 11.1, 40.0, 146.7 ns)
     - ``droop_attack_low``, ``droop_attack_high``
   * - Error of each release level's length and of the hold against
       STEP and HOLD, dividers 1 and 16
     - 0 divided periods
     - 1 (the synchronizer)
     - ``droop_release``
   * - Edges removed with EN clear, and with no droop and no throttle
     - 0, 0
     - 0
     - ``droop_negative_control``
   * - Longest COMPUTE clock stop in a pair move with droops in the switch
       (400 to 450 MHz and back, divider 1)
     - 6.1 ns
     - 10 ns (4 periods at 400 MHz)
     - ``droop_raise_switch``
   * - Critical sample to throttle applied at OPP 7 with every detector
       enabled
     - 3
     - 16
     - ``droop_throttle``

The target and AVS lists above ran in the same run with the droop logic in
the design and DROOP_CTRL at its reset value, so with stretching disabled.
The target list was also run once with every detector enabled and idle, on
the RTL of release 1.2 (below).

Targets with droop enabled and idle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make test-droop-idle`` runs the target list with every detector enabled
from the end of the boot. It ran once, outside CI, on the RTL of this
release, and all 33 tests pass:

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Limit
   * - Power-up overhead on the reference, the PLL and the RO
     - 39, 30, 31
     - 48
   * - Power-down overhead on the reference, the PLL and the RO
     - 32, 22, 24
     - 32
   * - COMPUTE raise beyond settle and lock (OPP 2 to 6, 0 to 7, and the
       cluster clocks divided by 3)
     - 66, 77, 66
     - 200
   * - Longest cluster clock stop during those raises
     - 3.5 ns, 0.7 ns, 3.5 ns
     - 20, 40, 60 ns
   * - Critical sample to throttle applied
     - 3 and 10
     - 16

The PLL overheads are one and two cycles above the run with droop disabled
(28 and 21). We did not look for the cause.


Power capping
-------------

From the Verilator runs of ``pcap.list`` in the eight-core CI run. The
over-budget figure is the first pattern decision of the latest run of
passed edges that only the lighter level allows, counted from the ack edge
at the port plus 4 undivided periods, so a negative figure means that the
slices already ran the deeper level before that point. Its limit is the 16
sys_clk cycles of the target (35.6 ns at 450 MHz).

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Limit
     - Test
   * - Over-budget answer to the deeper level at both slices of the
       cluster, dividers 1, 2, 3, 16, 64
     - 12.2, 3.3, 5.6, -27.8, -147.8 ns
     - 35.6 ns
     - ``pcap_target_div*``
   * - Closed loop after a step of activity above budget: sample periods
       past 2 x levels needed + 2 before the estimate is within budget, and
       then on one level or two adjacent ones
     - 0, settled
     - 0
     - ``pcap_step_converge``, ``pcap_budget_levels``
   * - Edges removed by the cap with EN clear, and with every estimate
       under budget
     - 0, 0
     - 0
     - ``pcap_negative_control``
   * - Droop attack with a cap level running, divider 2 (latest start of
       two passed edges after the droop)
     - -0.05 ns
     - 8.9 ns (D + 2)
     - ``pcap_droop``
   * - Longest COMPUTE clock stop in a pair move while capped
     - 5.1 ns
     - 10 ns
     - ``pcap_compute_move``
   * - Crit to throttle with cap levels running
     - the deepest pattern over the cap level from 16 cycles after the crit
       sample, on every capped slice
     - 16
     - ``pcap_throttle``

In the unit testbench the level leaves shp_pcap 6.5 cycles after the ack
edge when one cluster answers and 9.5 when all eight answer in one cycle
(limits 8 and 11). ``make test-pcap-idle`` runs the target list with every
cluster sampled every 2 us and under budget. All 33 runs pass, and every
figure is within its limit: power-up overhead 39 (the reference), 30 (the
PLL) and 31 (the RO), power-down 32, 22 and 24, the COMPUTE raise at most
74 cycles beyond settle and lock with the longest cluster clock stop
4.5 ns, crit to throttle 10 and 3. The PLL figures are one cycle above the
run with capping disabled (28 and 21); we did not look for the cause.

CI time
-------

Each part of ``.ci/run`` prints its wall and CPU time on a ``cpu-time``
line, and the run ends with its total CPU time and the disk its build used.
We ran it on clean clones of this release with an empty HOME and nothing
else running on the machine:

- On all eight cores, on the tree of release 1.3.1 before its last
  commits (which changed only the README, ``doc/results.rst`` and
  ``doc/known_issues.rst``): 856 s (14 minutes) of wall time and 106.8 CPU
  minutes (6,201 s user, 208 s system). 357 tests passed and none failed,
  one known issue failed as listed, 27 of 27 proofs passed, 42 mutants were
  killed and two proved equivalent, coverage passed with 98.7% of lines,
  97.9% of branches and 272 of 272 cover points, and ``.ci/run`` exited 0.
  The test part took 5,806 CPU seconds, formal 423 and the Verilator build
  of the top-level testbench 646 within the test part.
- The two-core run was not repeated for release 1.3.1. Release 1.3 took
  3,136 s (52 minutes) of wall time and 103.8 CPU minutes pinned to two
  cores. Release 1.3.1 adds 1.5 CPU minutes of eight-core CPU time, so we
  expect about 54 minutes, within the limit of 90, but that is an estimate.

The table below gives the parts of the eight-core run of release 1.3, in
seconds, from the ``cpu-time`` lines and the test runner's lines, beside the
eight-core run of release 1.2 (which ran with the gate-level runs and the
layout beside it). It was not measured again part by part for 1.3.1.

.. list-table::
   :header-rows: 1

   * - Part
     - Release 1.3
     - Release 1.2
   * - Verilator, every top-level list (260 runs, 33 of them capping)
     - 3,470
     - 5,126
   * - Verilator, random-start set (18 runs)
     - 141
     - 244
   * - Simulator, random and gate lists (15 runs)
     - 408
     - 612
   * - Simulator, random-start set (18 runs)
     - 170
     - 248
   * - Verilator build of the top-level testbench
     - 511
     - 658
   * - Unit testbenches and the rest of ``make test``
     - 935
     - 1,304
   * - ``make mutants`` (45 rows)
     - 161
     - 204
   * - ``make formal`` (27 jobs)
     - 491
     - 545
   * - ``make coverage``
     - 9
     - 12
   * - ``make lint`` and ``make elab``
     - 19
     - 22

The capping list takes 518 CPU seconds under Verilator (measured on its
own on eight cores). The room it needed came from these cuts, which take
no check out of CI:

- The top-level Verilator model is compiled at -O1 instead of -Os. Its runs
  take about 30% less CPU and its build about 13% less.
- The clkgen unit model is compiled at -O1 instead of -Os, and the clkdiv,
  clkmon and rst unit models at -O1 instead of -O0, because their runs are
  the longest of the unit testbenches.
- The clkgen unit testbench runs under Verilator only in CI. Its simulator
  run moved to ``make test-full``. None of its properties uses a sequence
  operator that Verilator accepts without checking.
- ``pd_rush_lower`` was the same test as ``review_11_rush_lower`` (the same
  task, byte-identical coverage), so it runs once, under the review name.

The compile settings do not change what is checked: the coverage files of
five top-level tests and of the clkgen, clkdiv, clkmon and rst unit runs
are identical at -Os and -O1. We found no simulated wait that no check
needs. The long tests (the meter-window tests, the overhead phase sweeps
and the change-back windows of the clkgen unit testbench) spend their time
in judged meter windows, device handshakes on slow divided clocks and
periods of the wrong divider that their checks depend on.

Cuts made for CI time
~~~~~~~~~~~~~~~~~~~~~

These cuts were made before release 1.1, from a clean-clone run that took
246 CPU minutes and 40 minutes of wall time on eight cores:

- The checks of a module share one reset-seen flag per clock and reset,
  which removed about 3,300 processes and a third of the line counters from
  the top-level model.
- The top-level Verilator build compiles each generated file on its own
  (``--output-groups 0``) and splits long evaluation functions, so no single
  compile job takes minutes. Before, one merged file took about 16 minutes
  on its own core.
- The unit testbenches other than ``clkgen`` compile their model without
  optimization, since each runs for seconds.
- A mutant's run ends at its first failed check or simulator error.
- The random test meters a stopped source on a short window and settles a
  sensor ramp for 32 samples instead of 48.

Full test run
-------------

``make test-full`` runs every list in both simulators, the random runs at 60
operations, the random-start set on all four seeds in both and every unit
testbench in both. We ran it once on the RTL of this release, on six cores
beside the two-core CI run: 2,683 s of wall time and 10,792 CPU seconds. Of
its 632 runs, 623 passed, one failed as listed (``random_mix_pcap`` seed 5
under Verilator) and eight failed: ``random_mix`` seed 3 under Verilator at
60 operations and in the Verilator random-start set, ``random_mix_pcap``
seed 1 at 60 operations in both simulators and seed 5 in the simulator,
``random_timeout`` seed 21 in the simulator at 60 operations,
``droop_reset_mid`` in the simulator, and ``random_mix`` seed 1 of the
simulator's random-start set. Every unit testbench passed in both
simulators. ``doc/known_issues.rst`` lists the failures.

Formal
------

``make formal`` runs in CI. Its 27 jobs run side by side up to ``JOBS``,
each under a CPU and a wall-clock limit, and each prints its result and
depth. An undecided, timed-out or missing result fails it. Every property
also runs as a concurrent assertion in a simulation bench of ``make test``
(units ``pdformal``, ``progress``, ``lpi``, ``clkgen``, ``clkdiv``,
``avsformal``, ``pcapformal``).
``doc/test_plan.rst`` gives the argument of the progress proof. In the
eight-core run under CI time it took 216 s of wall time and 491 s of CPU
time with eight jobs beside the tests.

.. list-table::
   :header-rows: 1

   * - Property
     - Result
   * - Shutdown and power-up order, no domain out of isolation under a
       parent that is not NORMAL, at most RUSH_LIMIT ramping (4 domains)
     - proved, unbounded (PDR)
   * - Scheduler answers a held request within 15 cycles
     - proved, unbounded (PDR)
   * - Mux and divider pulse width, two sources that stop and resume
     - proved, unbounded (PDR); every cover reached within 72 steps
   * - Q-Channel and P-Channel pin order, forced handshakes only in hot
       shutdown or warm reset (4 Q and 2 P controllers)
     - proved, unbounded (PDR)
   * - A rush token is held at most 24 consecutive cycles
     - proved, unbounded: facts of every reachable state by PDR, then a
       26-step check from every state that satisfies them
   * - Every domain at its target 182 cycles after the last target change,
       models answering within 4 cycles, with one of the four domains a
       cluster that takes its P-Channel step
     - proved, unbounded: the same facts, then five windows of 32, 60, 22,
       22 and 46 cycles (depths 34, 62, 24, 24 and 48), each checked from
       every state that satisfies the facts and the previous milestone.
       The windows also close at 164 cycles. Random simulation of the
       harness waits at most 88 cycles.
   * - AVS on the NOC rail with two monitors and the whole rail controller:
       one regulator owner, no negative trim after a transition or power-up
       start until a sample at the new state, one trim step outstanding
     - proved, unbounded (PDR)
   * - Domain controller: FAULT only with the switches open, isolation on
       and the reset held; a trim fault leaves RESET only by the safe path;
       the unwind of a cancelled power-down leaves RESET without waiting for
       the trim
     - proved, unbounded (PDR), in the shutdown and power-up order job
   * - Droop stretching on the slice harness (divider 1 to 3, HOLD 0 to 3,
       STEP 8 to 11, droop, throttle, stop, switch and configuration free):
       never two removed edges in a row, none without a droop, throttle or
       level, the first edge after a stop passes, every level removes on
       time and no early, at most one level lighter per STEP, no removal
       inside a mux switch, and the pulse width of the mux and divider
     - proved, unbounded (PDR), with helper assertions that are proved
       themselves; every cover reached within 54 steps
   * - The same slice harness with the cap level free at every sequencer
       edge: every property above holds, the pattern never runs lighter than
       the cap level taken, and a droop release ends at the cap level
     - proved, unbounded (PDR)
   * - Power capping unit at full width (eight cluster ports and both
       estimate pipelines): a level steps only after a judged answer since
       the last change, at most once per sample tick but for the drop to 0,
       level 0 while the cluster is down, one request open per cluster
     - proved, unbounded (PDR); every cover reached within 22 steps

Coverage
--------

``make coverage`` merges the data of the Verilator runs of the last ``make
test`` (top-level lists, random-start set and unit testbenches) and runs no
simulation. It fails on a missing data file, a unit without data, a line it
cannot parse, an exclusion that matches nothing or covers code that ran, a
figure under 90%, or a cover point never hit that is not listed in
``dv/cover/known_unhit.txt``. Exclusions are in ``dv/cover/exclusions.txt``,
each with its reason. The table is from the first eight-core run under CI
time.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - aon
     - 642 of 681 (94.3%)
     - 288 of 305 (94.4%)
   * - avs
     - 215 of 221 (97.3%)
     - 86 of 88 (97.7%)
   * - cells
     - 136 of 136 (100%)
     - 67 of 67 (100%)
   * - clk
     - 731 of 733 (99.7%)
     - 285 of 287 (99.3%)
   * - droop
     - 78 of 78 (100%)
     - 25 of 25 (100%)
   * - dvfs
     - 442 of 451 (98.0%)
     - 270 of 278 (97.1%)
   * - lpi
     - 194 of 194 (100%)
     - 68 of 69 (98.6%)
   * - pcap
     - 247 of 247 (100%)
     - 51 of 51 (100%)
   * - power
     - 502 of 502 (100%)
     - 199 of 200 (99.5%)
   * - regs
     - 793 of 793 (100%)
     - 288 of 288 (100%)
   * - rst
     - 276 of 278 (99.3%)
     - 96 of 100 (96.0%)
   * - therm
     - 94 of 94 (100%)
     - 35 of 37 (94.6%)
   * - top
     - 10 of 10 (100%)
     - no branch
   * - design
     - 4360 of 4418 (98.7%)
     - 1758 of 1795 (97.9%)

All 265 cover points were hit, the capping points among them, so
``dv/cover/known_unhit.txt`` lists none. The data file of the run that fails
as a known issue is left out of the merge.

Mutants
-------

``make mutants`` runs the 44 rows of ``dv/mutants/mutants.csv``
(one-line RTL faults, each applied to a copy of the tree, never to the
product): the 30 drawn for release 1.0 (two have left because their lines
are gone, the second with the RO pre-divider's bypass), three drawn for the
AVS unit, three for the droop unit, three for the slice's stretch block and
switch hold, three for the power-capping unit and three for the slice's cap
path, each drawn by the same script and committed before its first run. Each row rebuilds and runs only the unit testbench
that kills it, and that run ends at its first failed check or simulator
error. In the eight-core CI run, 42 are killed by their unit testbench and
two are proved equivalent: one on a simulation-only line, and one on the
cap path that turns a compare inside a maximum of two levels from ``>`` to
``>=``, which gives the same level where the two are equal. Rows whose
lines moved were moved to the lines that now hold their text.

Synthesis
---------

``make synth`` (ASAP7 RVT libraries at the slow corner, ``syn/shp_prcm.sdc``)
on this tree gives 133,629 cells, of which 31,426 are registers, and
21,282 um2 of cell area (release 1.3: 133,184 cells and 21,162 um2). Worst
setup slack per clock, on estimated wires and ideal clocks before
placement:

.. list-table::
   :header-rows: 1

   * - Clock
     - Period (ps)
     - Worst slack (ps)
     - Release 1.3
   * - sys_clk
     - 2222
     - 129
     - 47
   * - ref_clk
     - 10000
     - 121
     - 182
   * - PLL0 to PLL3
     - 2222
     - 468 to 482
     - 475 to 488
   * - pre-divided RO (RO/4 of 1.5 GHz)
     - 2668
     - 977
     - 1032
   * - slice clocks (40, at their rail's PLL)
     - 2222
     - 149
     - 169
   * - generated clocks (40, divider at 1)
     - 2222
     - 1078
     - 1058
   * - ro_clk (1.5 GHz, pre-divider only)
     - 667
     - 217
     - 68

The worst sys_clk path is in the capping unit's decision pipeline. The
clock monitor's count scaling, which was the worst sys_clk path of release
1.3 and missed sys_clk by 17 ps in one synthesis run of this release's
RTL before it, now takes four 3-bit partial products and a carry-save sum.
The divider bus into the RO pre-divider is bounded at 500 ps and meets it
with 313 ps of slack before placement. Removing the pre-divider's bypass
moved the ro_clk worst path from the bypass decision to the counter.

Every clock meets its period. The SDC cuts no clock group. Each crossing is
constrained at its wrapper, and each remaining exception carries its reason.
A boot divider or RO_DIV below 4 is refused, so the pre-divided RO never
runs above the 375 MHz that synthesis times. The synthesis lint (``make
elab``) and the synthesis run report races where a register-derived clock
feeds logic that reads registers on the same edge, and places where one
change of the reference clock reaches a register's clock and data pins by
opposing paths. Synthesis lists only 20 of the latter, so a script links
the design once per file to list all of them. Each one seen has a line with
its reason in the waiver file (see ``tools/README.rst``), and both runs
fail on any that has none. The 43 places, grouped by cause, are rows S3 to
S5 of ``doc/design_review.rst``. None needed an RTL change.

Gate level
----------

``make gate`` runs the synthesized netlist in the simulator from unknown
register state, with the kit's cell models at zero delay. Both tests pass on
the RTL of this release: ``gate_x_start`` finds every control output known
while POR is held, after its release, at the end of the staged release and
after boot, with every generated clock toggling at known values, and
``gate_boot_ret_clk`` boots at 450 MHz, powers CL3 down and up with
retention and moves NOC to PLL2/3, checked by the models as on the RTL.
``gate_x_start`` also checks the monitor requests, the droop detector
enables and thresholds and the activity requests ``act_req_o``. The two
runs took 184 and 220 s of CPU time on the netlist of this release.

Layout
------

``make pnr`` (outside CI) lays out the whole design for ASAP7 with the stock
OpenROAD flow scripts, starting from the synthesized netlist, at the clocks
of synthesis, and proves the routed netlist equal to the RTL. One whole run
on the RTL of this release passed every criterion. Its figures, the
settings and what they leave out are in ``doc/layout.rst``.
