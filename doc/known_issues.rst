Known issues
============

This is the one list of the known issues of release 1.3.1: the runs that fail,
the aims that were missed, the features not built, and the weaknesses of
the design and of its tests and flows. None of them corrupts data or hangs
the block.

Failing runs
------------

The test runner reads ``dv/tests/known_issues.list``, which holds one line
per failing run with its reason, and a listed run that fails does not fail
``make test``.

.. list-table::
   :header-rows: 1

   * - Run
     - Label
     - Reason
   * - ``random_mix_pcap seed=5``
     - verilator
     - Stops at a checkpoint where CLK_FAIL reads the PLL0 meter's bit set
       after a metered stop of PLL0 and its clear, which the random model
       does not expect. The capping model reports no mismatch in the run,
       and ``random_mix`` and ``random_mix_droop`` pass on seed 5. The cause
       is not yet found, so it is not known whether the design or the
       model is at fault.
   * - ``random_mix seed=3``
     - verilator-random-start (``make test-full`` only)
     - From the start state that this seed draws, the mux's own one-hot
       check on slice 39 reports two legs on at 35 ns, before the test
       applies POR, and after operation 23 CLK_FAIL reads the PLL2 meter's
       bit set where the random model expects 0. CI runs seeds 1 and 2 of
       the set under Verilator, and this seed ran for the first time in the
       ``make test-full`` of release 1.3. The CLK_FAIL read looks like that
       of ``random_mix_pcap`` seed 5, and neither cause is found yet.

``make test-full`` (outside CI) failed eight more runs, each of them only
at 60 operations, in the simulator or on a random-start seed that CI does
not run: ``random_mix seed=3`` (Verilator at 60 operations),
``random_mix_pcap seed=1`` (both simulators at 60 operations),
``random_mix_pcap seed=5`` (the simulator), ``random_timeout seed=21`` (the
simulator at 60 operations), ``droop_reset_mid`` (the simulator; CI runs the
droop list under Verilator), and ``random_mix seed=1`` of the simulator's
random-start set. Their causes have not been looked for. They are not in
``dv/tests/known_issues.list``, because the same run names pass in CI and a
line there would hide a failure of CI's shorter runs.

Until release 1.3 the list held 14 runs. Five runs of ``random_overtake``
(seeds 31 and 38 under Verilator, 32, 37 and 38 in the simulator) missed
the test's own check that some domain is overtaken once, some twice and
some after a deny, because the test waited for its random stream to reach
those cases. The test now steers them from the domain pins and passes on
every seed in both simulators. The nine random-start runs of seed 4 in the
simulator stopped on the one-hot checks of the mux gate and clock OR cells
before POR. Those checks now start at the first reset of their inputs, as
every other check does.

Missed and unmeasured aims
--------------------------

- ``make test-full`` failed eight runs on release 1.3 that CI does not run
  in that form (above), so its aim of no failure is missed. It was not run
  on release 1.3.1.
- The CI time on eight cores (106.8 CPU minutes and 14 minutes) is within
  its limits. The two-core wall time was not measured on release 1.3.1. It
  was 52 minutes on release 1.3, and about 54 minutes are expected.
- ``make test-pcap-idle`` and ``make test-droop-idle`` were not run on
  release 1.3.1.

Features not built
------------------

Release 1.3.1 has every feature of the README. Hardware idle entry and exit
from core wait-for-interrupt and DDR self-refresh coordination with the
memory controller are later work and are not built.

Limits of the tests and flows
-----------------------------

- Only the target list was run with every droop detector enabled and idle
  (``make test-droop-idle``, outside CI). The other lists were not run with
  droop enabled.
- A known issue that fails stops at its first error and writes no coverage
  data, so it is left out of the merge.
- The gate-level runs are at zero delay, and no timed (SDF) run was made.
  ``make gate`` reuses an existing netlist, so ``make synth`` must be run
  again after an RTL change.

Weaknesses
----------

- The synchronizer input check of ``make lint`` waives 288 inputs, each
  group with its reason in ``scripts/sync_inputs_waivers.txt``: the
  cross-coupled requests of the glitch-free mux legs (242), the read-back
  of each leg's flags (41) and the request of the four-phase handshake
  ANDed with its own reset (5). That these cannot pulse is argued, not
  proved. The check looks one driver back and accepts any flop, even one
  whose asynchronous set or reset comes through logic.
- The random tests do not let the P-Channel devices deny PST_ON. The
  retry is checked by the four directed tests and the pin check of every
  test, and its bound of 1 us plus 4 cycles was measured only with the
  microsecond tick of the testbench, which has no jitter.
- A brownout pulse too short to set the catch flop could still reset part
  of the always-on logic in silicon, or the reverse. The RTL cannot show
  this, and no minimum brownout width is specified.
- The bound of 500 ps on the RO divider bus keeps two agreeing samples
  from taking a mix of old and new bits. If the bits arrived a whole RO
  period apart, a legal divider that RO_DIV never held could run for one
  output period before the new value. No simulation has skew, and the
  pre-divider unit testbench models it with per-bit delays and reads two
  internal signals.
- The clock monitor text on the RO meter still derives its margins for a
  divider of 1, which is now refused, so those margins are conservative.

- After an aborted OFF entry, which of the domains that were off before the
  entry ramp is left to timing by the specification. The mode model checks
  that set against the token rules and the cancel paths instead of
  predicting it, and it checks the point where each domain stopped against
  the window of the abort's source edge. The model predicts the order of
  events, not their cycle times.
- The progress bound is proved on the 4-domain harness with PWRGOOD_CNT 3,
  no deny and no timeout. The check that some domain controller changes
  state within 16 cycles stays bounded (depth 45) and runs only by hand
  (``quiet_bmc``).
- The synthesis lint's race search gives up on the whole design and on the
  clock generator alone. The other units, the slice, the SYS sequencer
  clock and the pre-divider were linted alone and complete, so a race that
  only the whole design shows can be missing.
- From a random start, simulation relies on the reset synchronizers giving
  every flop behind them an edge (simulation-only code in
  ``shp_rst_sync`` and ``shp_rst_sync_en``), because an asynchronous reset
  acts in simulation only on an edge. Silicon resets on the level.
- Losing both the reference and the RO leaves SYS stopped.
- The clock monitors cannot move SYS off a stopped source, because their
  reports need sys_clk; the clock generator's own watch does.
- Abandoning a switch to a dead source waits the first timeout of the dead
  source timer before the leg is cleared, up to 8.2 us for a dead reference
  at the boot RO divider.
- A power-down requested while the device is still finishing the Q-Channel
  or P-Channel exit of the power-up before it waits for that exit. Every
  power-up restarts the clocks at NORMAL, so at a slow divided device clock
  the exit takes one or two device periods (593 cycles at the reference
  divided by 64). The target matrix times the power-down once the exits
  have ended.
- The power-down overhead on the reference is 31 to 32 of its 32 cycles,
  because the device's QACCEPTn reaches the slice gate through two reference
  flops and the gated flag comes back a third reference edge later.
- A forced Q_STOPPED of a Q-Channel controller returns to Q_REQUEST when no
  stop is wanted; the power-down and hot-shutdown paths keep a stop request
  up to avoid this.
- With RUSH_LIMIT 0 a mode or boot power-up runs one domain at a time.
- ``cool_o`` needs every sensor to keep sampling while the chip is off; a
  stale sensor blocks the thermal cold boot.
- The DVFS slice-report timeout is a fixed 10 microseconds. A regulator
  timeout on the OFF exit leaves that rail without a running PLL until the
  next OPP request.
- A domain of the random test whose movement is overtaken after a switch
  fault is still checked only for its final state.
- The reference model does not predict a lock lost before the switch, a
  slice-report timeout in the NOC and SOC return, DVFS failures during boot
  or an OFF episode, the regulator code after a regulator timeout, or meter
  results while masked (``doc/test_plan.rst`` lists these). PD_ERR DOMAIN
  and SRC are predicted exactly only when one event was reported since the
  last clear.
- The meter results cross to sys_clk as held data beside a synchronized
  toggle inside the clock monitor, not through a wrapper; the constraints
  bound that path.
- Adaptive voltage scaling: the earlier targets were measured once each
  with AVS running (CL3 on the PLL at divider 1 in two phases, the crit
  throttle at OPP 7 and divider 1, the COMPUTE raise from OPP 2 to 6, the
  all-on waves with 21 domains, because NOC, HOST and MGMT cannot be off
  while the chip runs and AVS is disabled during the boot ramp), not over
  the sweeps of the target list. No test has a regulator that settles after
  the switch ramp, where the clearing step adds to a power-up.
- A write that lowers the VCODE of the running entry while AVS has a
  negative trim applied takes effect at the next trim step, so the measured
  trim is added to the new, lower code until the next sample corrects it.
  The rail controller's check accepts that code, as it accepts a lower entry
  on the running clock. Firmware should change the running entry only with
  AVS disabled on the rail. No test writes the running entry with AVS on.
- For a domain without a monitor, a sample that began during its power-up
  can decide down once the domain is NORMAL, because the hold ends at
  NORMAL. The proof checks the rule as the specification states it.
- The AVS scoreboard sees only the pins and the bus. It cannot see a
  power-up, a failover, a thermal cap or a hot shutdown, so it keeps the
  trim as a range that the next step's code narrows, and after a cold reset
  it checks nothing until the boot step. The tests of the AVS rules tell it
  of freezes and holds, the other AVS tests run it in its lenient mode.
- The AVS proof harness names the rail controller's states by their
  encodings, because the proof tool cannot resolve an enumeration through
  the hierarchy. A reordered state type would go unnoticed there.
- The AVS proof harness builds the loop without shp_avs, so it repeats
  shp_avs's decode of the domain states in front of it.
- A power-down cancelled before POWEROFF unwinds through RESET without
  waiting for a negative trim, because the domain ran at that trim when its
  power-down started. The AVS loop can still step the rail down on the
  other monitors while such a domain is between QUIESCE and SAVE, so the
  unwound domain can run on a trim measured without it until its next
  sample (a domain without a monitor has none).
- The scheduler tells a trim fault from a switch timeout by the path into
  FAULT (from POWEROFF), which only the trim fault takes; an assertion
  checks that. SRC of a trim report is read one cycle before the report,
  and after a trim fault the rail runs one more clearing step, because the
  hold is still on when the failed step ends. Both are in the
  specification. No top-level test has a trim fault on the NOC rail, a
  request arriving on the way to FAULT, or a trim fault in the random test.
- The DVFS rail sequence is at 600 lines of logic after the split, so
  later additions belong in its parts.
- Droop: the meter mask starts 2 to 3 sys_clk cycles after the droop, so a
  slice on a 450 MHz source can remove an edge or two before it. One
  window out of range cannot fail a meter, so no CLK_FAIL follows. Every
  caught droop masks the meters of its cluster, also with EN clear or
  outside NORMAL, and a detector already high when the core reset ends
  counts as one droop.
- Droop: the threshold is an 8-bit code with no protection against skew
  between its bits when it changes. A detector pulse that the skew causes
  is a droop like any other, caught, counted and stretched, which costs
  rate but is safe (``droop_threshold_skew``).
- Droop: the mask length of 2,048 cycles covers the attack at divider 64 of
  the slowest trimmed RO (RO/64 of 1 GHz). An untrimmed RO slower than
  1 GHz at the largest pre-divider and divider would need more.
- Droop tests: the model judges NORMAL from the pins, so during a warm
  reset or IDLE it keeps counts as a range unless the test states the
  cluster's state. The random run with droops does not score the slices.
  ``droop_stop`` scores the pattern after a restart but cannot see the
  restart itself at the pins, so it does not judge the first pulse. At
  divider 64 each phase is tried from one release level (every level at
  eight phases), and MEM slices are aimed at each phase from the deepest
  level only. The model's synchronizer window (1 to 4 undivided periods)
  and its STUCK window (from the limit less 1.2 us) are looser than the
  specification, a HOLD or STEP write in mid-stretch allows either value
  for the whole release, and the release with the reset HOLD and STEP
  after a cold reset is not checked. The guard band of the period checker
  (60 mV) and the load slope are the testbench's own choices, and at OPP 0
  an 80 mV droop never fails the checker, so the negative control runs at
  OPP 7 only. No test lands a droop inside a failover switch.
- Droop tests: DROOP_CNT is checked as a range where a pulse lands near
  the separation rule of the shp_droop subsection.
- The saturated-meter test needs a clock above every legal rate, and with
  dividers below 4 refused it trims the RO model to 2.4 GHz, outside the
  RO's range.
- Power capping: no test upsets the divider or the mux of a capped clock,
  which is the case of review row P4. ``pcap_range_capped`` runs the PLL of
  a capped CL7 25 percent fast instead.
- Power capping: the clock monitor masks the window in which a cap level
  change is seen, the two after it, and the first result after the change,
  one window more than the two the plan names, because the first result
  can come from a window that ended before the change arrived.
- Power capping: the plan asks for no removed edge with EN clear, and also
  for a step-down of one level per period after EN is cleared. The design
  follows the step-down, so edges are removed for up to 7 periods after a
  clear, and none after that.
- Power capping: at cap level 7 a droop cannot be deeper than the cap, so
  it does not raise the stretching flag and DROOP_STAT reads 0 during it.
  The droop unit's caught-edge meter mask still covers its attack.
- Power capping: the lock refuses every PCAP_CTRL write, clearing an EN bit
  included, unlike the droop and AVS locks. Firmware that locks the group
  cannot give a cluster its rate back, and lowers the COMPUTE OPP instead.
- Power capping: the level reaches the slices 11 cycles after the ack edge
  at most (eight answers in one cycle), and the slices take it within 4
  undivided periods of their first sampling edge after it. The target tests
  measure this on PLL sources, not on the reference, where the sampling
  phase costs up to 4.5 cycles more.
- Power capping tests: the model leaves open whether a window saw the
  stretching flag when a droop rose up to 12 us before it, whether a window
  that met a quiesce, P-Channel or regulator step was judged (until a
  PCAP_STAT read settles it), and the release run after EN is set again
  during a step-down.
- ``rtl/regs/shp_regs.sv`` holds 623 lines of logic with the power-capping
  registers, over the guide of about 600.
