Test plan
=========

The top-level testbench (``dv/tb/shp_tb.sv``) drives the pins of
``shp_prcm_top`` through behavioural switch chains, PLLs, regulators,
sensors, OTP, the RO, and Q-Channel and P-Channel device models. The device
models flag bus traffic while their domain is quiesced or isolated. The
reference model in ``dv/model`` predicts each domain's ordered pin events and
the register outcomes, and a clock checker on all 40 generated clocks fails
any pulse narrower than half the period of the fastest legal source. Every
``ret_save_o`` and ``ret_restore_o`` pulse must last exactly 2 sys_clk
cycles, and after a denied PST_ON the cluster's PREQ must rise again, with
PSTATE still PST_ON, at most 1 us plus 4 sys_clk cycles after PDENY falls.
Both pin checks run in every test. Every test has a cycle watchdog. The lists below say where each one runs. In CI
the random-start set runs seeds 1 and 2 under Verilator and seeds 3 and 4 in
the simulator, and ``make test-full`` runs all four in both.

Expected values come from the specification and the model, never from the
design. A test that fails on the design as it stands is listed with its
reason in ``dv/tests/known_issues.list`` and in ``doc/known_issues.rst``.

Lists
-----

.. list-table::
   :header-rows: 1

   * - List
     - What it covers
   * - ``power.list``
     - Registers (reset values, read-back, PSLVERR cases, locks, access in
       and after reset), boot from OTP with its defaults, power requests
       and rejections, cancel rules, deny, switch timeouts, rush tokens,
       every reset source alone in mid-traffic, the plan-review cases
       (``review_*``, ``review2_*``), a denied PST_ON and a target that turns
       on in SAVE
   * - ``clock.list``
     - Boot clock, source and divider changes, cross-rail refusals, clock
       stop in a power cycle, leaving a stopped source, source loss and
       failover, DVFS raise, relock, aborts and new requests, thermal caps,
       crit throttle at 250 MHz, meters through planned changes
   * - ``modes.list``
     - System modes, wake sources, entry aborts, hot shutdown and the
       P-Channels (below)
   * - ``targets.list``
     - The requirements' targets with sys_clk at 450 MHz (below)
   * - ``meet.list``
     - PD_REQ writes that follow a SYS_MODE write (below)
   * - ``robust.list``
     - Clock and reset robustness (below)
   * - ``reset.list``
     - POR, brownout and cold resets in mid-transfer and the first access
       after each, and brownouts of every width after a warm reset (below)
   * - ``corner.list``
     - Corner cases of the mode, domain controller and scheduler rules
       (below)
   * - ``avs_rules.list``
     - Adaptive voltage scaling rules, errors, resets and registers (below)
   * - ``random.list``
     - The random mixed-traffic test on fixed seeds (below)
   * - ``avs.list``
     - Adaptive voltage scaling: convergence, limits, CRIT latency, the
       design review's AVS cases, the targets with AVS running and the
       random mix with AVS on (below)
   * - ``droop.list``
     - Droop-triggered clock stretching: attack, release, detector faults,
       the cases where a droop meets a throttle, stop, switch, failover,
       power cycle or reset, registers, the targets with droop enabled and
       the random mix with droops (below)
   * - ``pcap.list``
     - Activity-based power capping: the closed loop, release, the design
       review's capping cases, the cases where a cap meets a droop, the
       throttle, a COMPUTE move, a thermal cap, AVS, a mode change, a
       reset or a fault, the port errors, registers, the target over
       dividers and levels, and the random mix with capping (below)
   * - ``gate.list``
     - Outputs known from an unknown start, and a boot, retention and
       clock-change run, both also run on the synthesized netlist (below).
       In the simulator only

Every top-level test runs at least once in CI, and a list that runs under
Verilator does not also run in the simulator there. Every list but the gate
list runs under Verilator (``VERILATOR_LISTS``), which also writes the
coverage data. The gate list checks unknown values, which Verilator does not
have, so it runs in the simulator only (``SIM_ONLY_LISTS``). In CI the
simulator runs:

- the unit testbenches, which also run under Verilator;
- the gate list;
- the random list, which also runs under Verilator;
- the random-start set on seeds 3 and 4, which runs under Verilator on
  seeds 1 and 2;
- the tests of ``SIM_TESTS``.

``SIM_TESTS`` names the top-level tests of every property that uses a
sequence operator that Verilator accepts without checking (``or``,
``within`` and ``[->N]``). No property in ``rtl/`` or ``dv/`` uses one, so it
is empty. A property that uses one later must bring a test that exercises
it into ``SIM_TESTS``. Unknown values are checked only in the simulator, so
at the top level the gate list, the random list and the random-start set
cover them in CI, and every unit testbench runs in the simulator.

``make test-full`` runs every list in the simulator as well, outside CI, and
the random runs at their full length.

System modes and P-Channels
---------------------------

The mode model (``dv/model/shp_ref_modes.sv``) follows SYS_MODE writes,
wakes, aborts, warm resets and the hot shutdown at the transaction level.
From the pre-entry targets and the IDLE and SLEEP masks it predicts:

- each domain's ordered pin log, with the cluster P-Channel pins (PSTATE
  moves, PREQ rise and fall, PACCEPT, PDENY) as a second ordered stream;
- where the two streams meet, the order the specification fixes: a move off
  or to retention is accepted before QREQn falls, and a move on comes after
  isolation is released;
- SYS_STAT (MODE, REQUESTED, ENTRY, EXIT, BOOT_DONE, HOT, ABORT and, with a
  deny, ABORT_DOMAIN), SYS_MODE, WAKE_EN with WAKE_CAUSE, and the PD_DONE,
  PD_ERR, LPI_ERR, CLK_FAIL, DVFS_ERR and SYS_MODE bits of IRQ_STATUS;
- PD_TARGET and every PD_STAT, PSTATE and the state each P-Channel device
  accepted, the SRAM pins, RST_CAUSE after a reset;
- the retention model's save and restore counts, the values saved and
  restored, the flops of every domain that is on and the SRAM contents.

In an aborted SLEEP or OFF entry the point that each domain's power-down
had reached is taken from its own log, because the specification leaves it
to timing, and the model gives the rest of the log from that point by the
cancel rules. After an abort by a wake or a deny the model checks each stop
point against the abort window of the specification (System mode, Aborts). It finds the source edge of the
abort in the pin logs (the wake edge, the stopped channel with its device
active, or the deny) and fails a domain that took a forward step of its
power-down after the latest bound, a step back before the earliest bound,
or stopped in ISO_EN or SAVE when it had entered ISO_EN too early to still
be there. Every mode test compares all of the above once the entry, the
exit or the abort has settled.

An OFF exit powers NOC up from OFF, so the release chain runs as a group
power-up. The chain waits at each stage for every member whose target is
on, including a member still in OFF waiting for its rush token, and MGMT is
released in the last stage. OFF_RESTORE is sent only after that release, so
every domain ramps to NORMAL for ALL_ON and the domains that were off
before the entry then power down. The model predicts exactly that, and a
domain off before the entry that moved no pin fails the test.

After an aborted OFF entry NOC is usually still NORMAL, so no chain runs
and OFF_RESTORE can come while domains that were off before the entry
still wait for a token or ramp. The specification leaves that set free,
and the model checks it against the token rules:

- the domains off before the entry arrive in the same cycle, so the ones
  that ramp come first in the order of level and then index;
- a domain with fewer than RUSH_LIMIT domains ahead of it that may be in
  OFF when the target comes back always ramps, because OFF_RESTORE cannot
  be written within RUSH_LIMIT cycles of ALL_ON;
- each one that ramps follows a path of the cancel rules for a power-up
  overtaken by a power-down, from a switch opened in TRICKLE to a full
  power-up and power-down.

.. list-table::
   :header-rows: 1

   * - Test
     - Case and what the model predicts
   * - ``mode_idle_wake_pin``, ``_host``, ``_timer``, ``_device``
     - IDLE entered and left by each wake source. QREQn falls and is
       accepted on the IDLE set and rises at the exit, no power or P-Channel
       event, the set's clocks stopped, a firmware PD_REQ refused with
       PD_ERR.STATE, flops kept, WAKE_CAUSE of the source only
   * - ``mode_sleep_wake_pin``, ``_host``, ``_timer``
     - SLEEP entered and left. The set powers down with a save, the clusters
       move to PST_RET first, SRAM pins at retention, then the set powers up
       with its restore. PSTATE passes PST_RET at the reset release and
       returns to PST_ON. Flops and SRAM back as written
   * - ``mode_idle_entry_wake``, ``mode_idle_deny``
     - DMA answers its IDLE quiesce late and a pin wake comes, or DMA denies
       it: ABORT wake or deny with DMA, every channel of the set back to
       running, no PD_ERR for the Q-Channel deny
   * - ``mode_sleep_device_in_sleep``
     - a host wake with its WAKE_EN bit clear, then QACTIVE and PACTIVE of
       devices of the set while SLEEP holds: the devices are down, so SLEEP
       stays and no WAKE_CAUSE bit is set; a pin wake then ends it
   * - ``mode_off_wake_pin``, ``_host``, ``_timer``
     - OFF entered and left. Every domain down (PERIPH with retention),
       PLLs off, OPP 0 regulator codes, SYS on the reference; then every
       domain up and those off before the entry down again, PLLs,
       configurations and codes as before, SYS at 450 MHz, COMPUTE clocks
       at the rail's rate, SRAM kept through the pins at retention. Each
       rail reaches its pre-entry code before its PLL is enabled, and the
       pre-entry power-downs start after every ALL_ON ramp and after MGMT
       leaves reset. SYS_STAT is read during the entry and the exit, where a
       SYS_MODE write is refused and a second wake only sets its WAKE_CAUSE
       bit. In every mode a second mode is refused, and ACTIVE written in
       ACTIVE raises the SYS_MODE interrupt
   * - ``mode_off_apb_traffic``
     - the OFF cycle with APB traffic throughout, and a PD_REQ_SET accepted
       as the first access after SYS_STAT reads ACTIVE
   * - ``mode_off_bootrom_off``
     - BOOTROM powered down by PD_REQ_SET after the boot, then OFF entered and
       left by a pin wake. BOOTROM stays down through the entry, ramps with
       every other domain at the exit and leaves reset before MGMT, and its
       power-down starts only after MGMT leaves reset. The exit ends with
       BOOTROM OFF and every other domain NORMAL, PD_TARGET, PD_STAT,
       SYS_STAT, WAKE_CAUSE and the interrupts as the model predicts, PD_ERR
       clear, and the PLLs and regulator codes as before the entry
   * - ``mode_off_wake_before_poweroff``, ``_at_poweroff``, ``_after_poweroff``
     - a pin wake at three points of the OFF entry: ABORT wake, each
       domain's log completed by the cancel rules, the pre-entry targets
       through the OFF exit path
   * - ``mode_sleep_device_abort``, ``lpi_p_pactive_wake``
     - QACTIVE of L2, or PACTIVE of CL4 once it has moved to retention,
       aborts a SLEEP entry: ABORT wake, WAKE_CAUSE device, logs by the
       cancel rules, targets and flops back
   * - ``mode_off_deny``
     - L2 denies its quiesce in an OFF entry: ABORT deny with L2, PD_ERR.DENY
       from the mode source, the return through the OFF exit path
   * - ``mode_sleep_deny``, ``mode_sleep_p_deny``
     - L2 denies its quiesce, or CL4 its move to retention, in a SLEEP entry:
       ABORT deny with the domain, PD_ERR.DENY from the mode source, and for
       CL4 PSTATE left at the denied PST_RET with the device at PST_ON
   * - ``mode_sleep_refused``
     - SLEEP_MASK holding MGMT alone leaves no valid power state: the entry
       request is refused, PD_ERR.STATE from the mode source, ABORT
       refused, nothing moves
   * - ``mode_sleep_warm_abort``
     - a software warm reset while L2 holds the SLEEP entry: ABORT warm,
       the warm set quiesced and reset, the rest of the set back up with
       its restore, RST_CAUSE software
   * - ``mode_ret_power_cycle``
     - firmware power cycle of CL3 and L2 with retention (L2 with its SRAM
       off) and of CL5 without: saved and restored values, SRAM kept or lost
       as the pins say, CL3 through PST_RET
   * - ``mode_hot_shutdown_boot``, ``mode_crit_in_off_entry``
     - crit, hot shutdown (HOT, MODE and REQUESTED OFF, every domain down,
       PLLs parked), a wake and the cool-down in either order, then the cold
       boot: RST_CAUSE thermal, ALL_ON logs, no restore, WAKE_CAUSE kept
       through the reset, no SYS_MODE interrupt
   * - ``mode_crit_in_idle``
     - a crit in IDLE: the IDLE set's clocks restart and its domains go down
       forced from the channels IDLE stopped, with no new QREQn edge, the
       clusters through their P-Channel move first; then the cold boot as
       above
   * - ``lpi_p_forced_hot``
     - a cluster that never answers its P-Channel in a hot shutdown: PREQ
       stays high through the power-down and falls with the cluster reset,
       LPI_FORCED
   * - ``mode_wdog_in_idle``
     - a watchdog warm reset in IDLE: every NORMAL domain but HOST quiesced,
       reset and released, clusters back to PST_ON, IDLE left without a
       WAKE_CAUSE bit, RST_CAUSE watchdog
   * - ``mode_brownout_sleep_entry``
     - a brownout in a SLEEP entry: the always-on window at its reset values,
       RST_CAUSE brownout, an ordinary boot with no restore
   * - ``lpi_p_deny``, ``lpi_p_timeout``
     - P-Channel denies retried after the backoff (PSTATE kept, only PREQ
       again), then the move, power-down and power-up; a P-Channel timeout
       with LPI_ERR and PREQ held until the late accept

Denied PST_ON and a target met in SAVE
--------------------------------------

SYS runs at 450 MHz. The P-Channel device model denies a set number of
PST_ON requests, or each one by a set chance, and the model predicts the
cluster's P-Channel stream with one handshake for every deny. Each step
has a time limit, so a hang fails the test. ``+PON_DENIES=0`` runs the
first three tests with a device that accepts, as a control of their
checks.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``lpi_p_on_deny_power_up``
     - CL5 down, up with its PST_ON denied once, NORMAL, then down again:
       PST_ON asked again within the bound and accepted, OFF with
       PD_DONE, no LPI_ERR, LPI_FORCED or PD_ERR.DENY
   * - ``lpi_p_on_deny_warm``
     - software warm reset with every cluster NORMAL, CL5 denying its
       PST_ON after the release: every cluster back at PST_ON, PD_STAT
       NORMAL throughout, then CL5 down to OFF
   * - ``lpi_p_on_deny_sleep_exit``
     - SLEEP with CL5 alone, left by the wake pin, CL5 denying its PST_ON
       after the restore: the retry, then CL5 down to OFF
   * - ``lpi_p_on_deny_timeout``
     - CL5 denies PST_ON for three LPI_TIMEOUT periods (4 us) with a
       power-down asked meanwhile: one LPI_ERR inside the timeout window,
       a retry every microsecond, the domain NORMAL with no quiesce while
       the device denies, and OFF with PD_DONE once it accepts
   * - ``pd_save_cancel_sweep``
     - L2 with RET_EN on a 450 MHz PLL. PD_REQ_CLR follows PD_REQ_SET at
       every cycle of a window around the SAVE entry. A target met in
       either SAVE cycle gives the whole 2-cycle save, then ISO_OFF at
       its end, RESET and NORMAL with no restore and the SRAM pins at
       normal. The other runs follow the cancel path. The test fails
       unless the sweep meets both SAVE cycles and runs before and after
       SAVE

Targets at 450 MHz
------------------

SYS runs on PLL3 at 450 MHz, and its frequency is checked before each
measurement. Each figure is printed as a ``FIGURE`` line with its limit, and
a figure without a limit prints ``none``. Each test boots once and sweeps
its phases without a new reset.

.. list-table::
   :header-rows: 1

   * - Test
     - Figure
   * - ``tgt_ovh_{cl3,cl3mem,memctl}_{pll,ref,ro}``, with ``_ret``
     - power-down overhead (from the PD_REQ_SET setup cycle to the
       trickle-enable fall, less the Q-Channel and P-Channel device time)
       against 32, and power-up overhead (PD_REQ_CLR setup cycle to NORMAL,
       less chain acks and PWRGOOD_CNT) against 48, at dividers 1, 2, 3, 7
       and 64, without and with retention; the worst of a phase sweep at
       each point
   * - ``tgt_compute_raise_450``, ``_0_7``, ``_div3``
     - COMPUTE raise beyond regulator settle and PLL lock against 200
       cycles, and the longest stop of each of the 16 cluster clocks
       against 4 periods of the slower clock
   * - ``tgt_crit_opp{0,7}_div{1,2,3,7,16,64}``
     - crit sample to throttle applied on every COMPUTE slice against 16
       cycles, as defined in the thermal throttle notes of the interface
       specification, and crit sample to the first removed pulse without a
       limit; the worst of a phase sweep

The power-overhead tests sweep the request's setup cycle across one divided
period of the domain clock at each point. The offsets are every sys_clk
cycle of the period, and nine evenly spread offsets where the period is
longer than nine cycles. REF/2 (nine cycles) is therefore swept at every
cycle, which is where the cluster budget in the interface specification
puts the worst case. A power-down request follows a rising edge of the
running domain clock. The domain clock is gated while the domain is off,
so a power-up request follows a rising edge of the undivided source
instead. The switch acks are shortened to 20 ns for the sweep, because the
figures exclude them. Each phase also checks the pin log against the model,
the P-Channel order of a cluster, the retention save and restore, and the
SRAM pins.

The throttle tests place each crit sample by setting the sensor model's
sample interval, so that a cluster edge falls in a cycle of the window
(cycles 0 to 16 after the sample) that no earlier sample covered. The sweep
ends when every cycle of the window has held an edge of a COMPUTE clock. In
each phase the crit is held until the first removed pulse and the kept
pulse after it are seen, then a cool sample ends it, and the next crit
waits until the pattern has stopped. An edge that follows the one before it
by one divided period passed unthrottled, and every interval after the
first removed pulse must be two divided periods. The thermal model predicts
the throttle from each sample. Sensor 0 maps to no rail, so the crit caps
no OPP during the sweep.

Target results
~~~~~~~~~~~~~~

These are the figures of the targets list in the simulator (``make
test-top-sim``), each the worst phase of its point. The power-down limit is
32 cycles and the power-up limit 48. CL3 on REF with retention misses the
power-down limit by one cycle at dividers 2 to 64 and is a known issue.
Every other point meets both limits.

.. list-table:: Power overhead, worst phase, down / up (cycles)
   :header-rows: 1

   * - Domain, source
     - div 1
     - div 2
     - div 3
     - div 7
     - div 64
   * - CL3, PLL
     - 21 / 28
     - 21 / 29
     - 21 / 29
     - 21 / 28
     - 21 / 28
   * - CL3, REF
     - 31 / 39
     - 32 / 47
     - 32 / 42
     - 32 / 37
     - 32 / 38
   * - CL3, RO
     - 23 / 30
     - 24 / 32
     - 24 / 31
     - 24 / 31
     - 24 / 31
   * - CL3, PLL, retention
     - 22 / 30
     - 22 / 30
     - 22 / 30
     - 22 / 30
     - 22 / 30
   * - CL3, REF, retention
     - 32 / 39
     - 33 (over) / 41
     - 33 (over) / 40
     - 33 (over) / 40
     - 33 (over) / 41
   * - CL3, RO, retention
     - 24 / 32
     - 25 / 33
     - 25 / 33
     - 25 / 33
     - 25 / 33
   * - CL3_MEM, PLL
     - 20 / 18
     - 20 / 19
     - 20 / 18
     - 20 / 18
     - 20 / 18
   * - CL3_MEM, REF
     - 31 / 25
     - 31 / 28
     - 31 / 29
     - 31 / 25
     - 31 / 25
   * - CL3_MEM, RO
     - 22 / 19
     - 23 / 22
     - 23 / 21
     - 23 / 20
     - 23 / 20
   * - CL3_MEM, PLL, retention
     - 21 / 20
     - 21 / 20
     - 21 / 20
     - 21 / 20
     - 21 / 20
   * - CL3_MEM, REF, retention
     - 32 / 26
     - 32 / 27
     - 32 / 27
     - 32 / 27
     - 32 / 27
   * - CL3_MEM, RO, retention
     - 24 / 22
     - 24 / 22
     - 24 / 22
     - 24 / 22
     - 24 / 22
   * - MEMCTL, PLL
     - 20 / 18
     - 20 / 19
     - 20 / 18
     - 20 / 18
     - 20 / 18
   * - MEMCTL, REF
     - 31 / 24
     - 31 / 28
     - 31 / 29
     - 31 / 24
     - 31 / 25
   * - MEMCTL, RO
     - 22 / 20
     - 23 / 22
     - 22 / 21
     - 23 / 20
     - 23 / 20
   * - MEMCTL, PLL, retention
     - 21 / 20
     - 21 / 20
     - 21 / 20
     - 21 / 20
     - 21 / 20
   * - MEMCTL, REF, retention
     - 32 / 27
     - 32 / 27
     - 32 / 27
     - 32 / 27
     - 32 / 27
   * - MEMCTL, RO, retention
     - 23 / 22
     - 24 / 22
     - 24 / 22
     - 24 / 22
     - 24 / 22

Crit sample to throttle applied meets the 16-cycle limit at every point.
The first removed pulse has no limit.

.. list-table:: Crit sample to throttle, worst phase (cycles)
   :header-rows: 1

   * - COMPUTE OPP, figure
     - div 1
     - div 2
     - div 3
     - div 7
     - div 16
     - div 64
   * - OPP 0 (100 MHz), throttle applied
     - 10
     - 10
     - 10
     - 10
     - 10
     - 10
   * - OPP 0, first removed pulse
     - 15
     - 19
     - 23
     - 41
     - 82
     - 298
   * - OPP 7 (450 MHz), throttle applied
     - 3
     - 3
     - 3
     - 3
     - 3
     - 3
   * - OPP 7, first removed pulse
     - 4
     - 5
     - 6
     - 10
     - 19
     - 67

PD_REQ after a SYS_MODE write
-----------------------------

A PD_REQ_SET or PD_REQ_CLR write follows a SYS_MODE write after 0 to 4 idle
cycles, where 0 is a setup phase in the first cycle after the SYS_MODE
access phase ends. The mode model (``fw_request``) predicts the outcome:
once an entry is accepted, every firmware request is refused with
PD_ERR.STATE, SRC firmware and DOMAIN 31 until the FSM is back in ACTIVE,
and otherwise the power rules decide. Each case compares PD_ERR, then
SYS_STAT, IRQ_STATUS, PD_TARGET, every PD_STAT and the pin logs of every
domain once the step has settled. The requests name BOOTROM (on) and CL6
(off), so an accepted request would move a domain.

The APB master of the testbench makes the follow-on write itself, because a
caller could not start a transfer within 0 idle cycles of the one before. A
process of the testbench that makes nonblocking assignments waits only on
plain clock edges. Verilator 5.052 commits the nonblocking assignments of a
process that waits with ``@(posedge clk iff condition)`` only in time steps
where that event fires. The follow-on write runs while the master's request
flag is already low, so its PENABLE was never committed under Verilator and
the run stopped advancing. The simulator did not show this.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``meet_idle``, ``meet_sleep``, ``meet_off``
     - an accepted entry with each request at each offset, the mode left
       by a firmware write of ACTIVE, and in the entered mode a refused
       second mode with the opposite request after it
   * - ``meet_active``
     - ACTIVE written in ACTIVE with each request at each offset; the
       request is taken, and a second one undoes it
   * - ``meet_refused``
     - IDLE written with PSTRB 4'h1, refused on the bus; the requests are
       taken as in ACTIVE

Clock and reset robustness
--------------------------

The robustness tests take their expected values from the system model
(``shp_ref_system``) and the clock rules (``shp_ref_clock``). Each test tells
the model what it programmed and which pin model it made late or stopped,
and then compares the registers, the rail and slice state and the measured
clock frequencies with the model's prediction.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``rob_pll3_stop_sys``, ``rob_ref_stop_sys``, ``rob_ro_stop_boot``
     - a source stops under SYS in mid APB traffic; SYS resumes on the
       source the model names within the specification's bound for that
       loss, CLK_FAIL, CLK_STAT of SYS (and of MGMT_CPU after the RO loss),
       the SYS frequency and the interrupt match the model, and the next
       transfers complete
   * - ``rob_wdog_short_pulse``, ``rob_dbg_short_pulse``
     - watchdog and debug pulses shorter than two ref_clk cycles are taken
   * - ``rob_chain_target_off``, ``rob_chain_wait_timeout``, ``rob_chain_stall_timeout``
     - a member turned off during a group power-up is skipped without a
       chain error; a stalled wait or settle step times out with
       PD_ERR.CHAIN, DOMAIN L2 and the SRC of the request that last changed
       L2's target (boot, or the mode source after an OFF exit), and MGMT is
       released; the warm reset's forced quiesce of L2 sets LPI_ERR and
       LPI_FORCED
   * - ``rob_dvfs_switch_timeout``
     - a COMPUTE slice report that never comes aborts the raise with
       DVFS_ERR.SWITCH_TIMEOUT, the old OPP on the old PLL and the regulator
       stepped back to the old code
   * - ``rob_compute_lock_timeout``, ``rob_noc_lock_timeout``, ``rob_soc_lock_timeout``
     - a raise to an entry whose PLL setting locks after PLL_LOCK_TIMEOUT
       aborts with LOCK_TIMEOUT; the rail keeps its OPP and PLL, the
       regulator steps back, the slice on the rail's PLL runs at the old
       frequency, the rail waits without a new request, and the next
       request to a reset entry completes
   * - ``rob_noc_relock_back_fails``
     - the relock to the old setting fails too; NOC and L2 stay parked on
       the reference until an OPP_REQ write of the same OPP relocks PLL2
   * - ``rob_vreg_timeout``
     - a regulator timeout in a raise keeps the old OPP and frequency, one
       in a lower keeps the new OPP and frequency
   * - ``rob_meter_window_too_long``
     - MON_WINDOW above the longest window of meters 0, 4, 5, 8 and 12 and
       settings of an enabled meter are refused; the longest window counts
       MGMT_CPU within two edges of the model, and two such windows in a
       row leave CLK_FAIL clear; a window of 320 reference cycles (ten times
       the floor) under limits for 32 fails the meter and MGMT_CPU over
   * - ``rob_meter_saturated``
     - a 500 MHz clock over the longest window reads 0xFFFF and fails its
       meter even under HI 0xFFFF; the clear returns the slice
   * - ``rob_meter_lost_failover``
     - no CLK_FAIL over two judged windows of the running PLL2 (the fewest
       in which an out-of-range count fails); PLL2 stops under its meter:
       CLK_FAIL, MON_COUNT.LOST, the interrupt, NOC and L2 on the RO with
       FAILOVER_DIV, held over two windows after the PLL resumes and
       released by the clear
   * - ``rob_lpi_timeout``
     - a device that holds its quiesce past LPI_TIMEOUT raises LPI_ERR and
       the interrupt no sooner than LPI_TIMEOUT - 1 microseconds; QREQn
       stays low, nothing is forced, and the power-down completes after the
       late accept
   * - ``rob_lpi_forced_warm``
     - a warm reset forces a stalled quiesce after LPI_TIMEOUT, with LPI_ERR
       and LPI_FORCED, and the reset completes
   * - ``rob_lpi_forced_hot``
     - a hot shutdown forces a stalled quiesce and a device that denies for
       ever, each after LPI_TIMEOUT, with LPI_ERR and LPI_FORCED; PD_ERR
       reports the deny with the hot-shutdown source
   * - ``rob_deny_backoff``
     - a denied quiesce is retried no sooner than DENY_BACKOFF cycles later;
       PD_ERR reports DENY with the domain and the firmware source
   * - ``rob_pd_err_src``
     - a switch timeout in the boot's power-up and a deny of a firmware
       request set PD_ERR.SRC and DOMAIN as the model predicts
   * - ``rob_cluster_core_after_fabric``
     - a cluster powered up alone releases its core after its fabric by more
       than RST_STAGE_CYCLES

Resets in traffic
-----------------

Each reset of a clock domain is asserted while a register access is in
flight, and an access is made in the first cycle after each reset ends. The
tests keep PSEL and PENABLE high across the reset, as the specification's
master does, and take their expected values from the mode model and a small
model of the window registers that the mode model does not hold (RST_CFG,
RST_STAGE_CYCLES, AON_TIMER, RO_TRIM, RO_DIV, OTP_STAT, OTP_PDLIST). Every
window register is first written with a value that differs from its reset
value and from the value the point writes. After each point the test reads
every window register while the boot powers the domains up, AON_TIMER
within a tick of its count from the load, and reads SYS_STAT once BOOT_DONE
is set. ``ro_trim_o`` is watched for the whole point and may only take the
old value, the written value and, after POR or brownout, the reset and OTP
value.

A point checks that the transfer ends without PSLVERR, that an abandoned
transfer does not complete before the core can leave reset (16 ``ref_clk``
cycles after a cold reset, 10 after the POR or brownout pin is released),
that it completes within 200 us, and that a read returns the model's value.
A write that completed before the reset is lost to POR or brownout and to a
cold reset in the register file, and kept by the window after a cold reset.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``rtr_por_aon_sweep``
     - POR half a sys_clk cycle into the setup phase, into three wait states
       of the window crossing and into the cycle of PREADY, one point each,
       on writes of IDLE_MASK, AON_TIMER, RO_TRIM and SLEEP_MASK and a read
       of RO_TRIM
   * - ``rtr_brownout_aon_sweep``
     - the same five phases under a brownout, on writes of
       RST_STAGE_CYCLES, WAKE_EN, AON_TIMER and RO_TRIM and a read of
       IDLE_MASK; RST_CAUSE reads brownout
   * - ``rtr_core_sweep_ends``
     - a cold reset (watchdog with RST_CFG.WDOG_COLD) in the setup phase of
       a DENY_BACKOFF write and of an IDLE_MASK write, and in the cycle of
       PREADY of a DENY_BACKOFF write; DENY_BACKOFF reads the written value
       after a held write and its reset value after a write completed
       before the reset
   * - ``rtr_core_sweep_wait``
     - a cold reset in four wait states of window accesses (writes of
       RO_TRIM, AON_TIMER and SLEEP_MASK, a read of SLEEP_MASK), the last
       a few cycles before the end of the transfer
   * - ``rtr_aon_first_access``
     - a window write set up on the first sys_clk edge after ``aon_rst_n``
       ends (the second ``ref_clk`` edge after POR is released), and a read
       of RST_CAUSE set up the same way after a brownout
   * - ``rtr_core_first_access``
     - after cold resets, a window write set up three edges before, one
       edge before, on and one edge after the core release edge. The
       release edge is learned from a DENY_BACKOFF read held across a cold
       reset, which completes five edges after it
   * - ``rtr_brownout_narrow``
     - with RST_CFG at 0, a 20 ns watchdog pulse, then a brownout that
       rises 0.5, 1.25 or 2 ns after a ``ref_clk`` edge and is 2, 4 or 6 ns
       wide, so no edge sees it (nine points)
   * - ``rtr_brownout_narrow_sw_debug``
     - the same after a software and after a debug warm reset
   * - ``rtr_brownout_wide``
     - brownouts of 35 and 81 ns after a watchdog and a software warm
       reset

In both cold-reset sweeps the reset time is learned from the cold reset
before, and a point that misses its phase is run again, up to four times in
all. Each test boots once from POR.

In the three brownout tests the warm reset must keep HOST out of reset,
read no OTP word and keep every window register, and RST_CAUSE must read
the warm source in a read set up on the first ``sys_clk`` edge after the
MGMT reset is released. The brownout must then assert every reset while it
is high, and the boot that follows reads OTP word 0 once and leaves the
window at its reset values. RST_CAUSE must read brownout in a window read
set up on the first ``sys_clk`` edge after ``aon_rst_n`` ends, which waits
for the core release, and again in a read set up on the first edge after
the MGMT release.

The tests are meant to hit the four reset points of ``shp_cover_reset``.
``CoreResetInTraffic_C`` and ``CoreAccessAfterReset_C`` watch PSEL at the
fall and the rise of ``core_rst_n``. The window request of shp_regs
(``aon_valid_o``) is a sys_clk flop under ``core_rst_n``, which
``aon_rst_n`` clears at once, so ``AonResetInTraffic_C`` takes the window
request from the reference edge before the POR or brownout. No window
access can cross while the core is held after ``aon_rst_n``, so
``AonAccessAfterReset_C`` is the first window request after the always-on
reset of a transfer that was presented at the core release.
``BrownoutNarrow_C`` counts a brownout that no ``ref_clk`` edge saw high.
The brownout pin is not bound into the cover module, so the point reads
``aon_rst_n``, which then stays low for exactly two reference samples
while POR is high.

Corner cases
------------

The corner tests (``dv/tests/shp_tests_corner.svh``) take cases where the
mode, domain controller and scheduler rules meet, each checked against the
mode model and the cancel rules. Each test boots once with SYS at 450 MHz.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``corner_warm_entry``
     - a software warm reset while DMA holds its quiesce in an IDLE entry
       (IDLE_QUIESCE), and while it holds it in an OFF entry, where every
       other domain is OFF and NOC, its parent, stays NORMAL: ABORT warm,
       no accept from DMA before the abort, the warm set quiesced, reset
       and released, RST_CAUSE software, pin logs and flops as the model
       predicts
   * - ``corner_cancel``
     - PERIPH with retention. A power-up cancelled while the main stage
       waits for its ack opens its switches and ends in OFF with no reset
       release and no clock run, and the next power-up restores the save.
       A power-down overtaken in the one cycle of ISO_EN unwinds through
       ISO_OFF with no save and isolation high for exactly one cycle. The
       cancel is placed from a timed power-down and power-up and moved a
       cycle at a time, up to 16 tries, each try checked against the
       cancel path
   * - ``corner_held_off``
     - CL3_MEM's main stage never acks while CL3 waits in WTGOOD for it:
       CL3_MEM in FAULT, CL3 back to OFF with its target on and no reset
       release, PD_ERR DEP and TIMEOUT with SRC firmware and DOMAIN 3,
       PD_STAT of CL3 OFF with TARGET, its PD_DONE bit, PD_FAULT, PD_TARGET
       unchanged, and no second report; a retry of CL3_MEM brings both up
   * - ``corner_held_off_shared``
     - MEMCTL faults while CL2 and CL3 wait for it: both held off and
       reported once each, lowest index first, so PD_ERR ends with DOMAIN
       3; a retry of MEMCTL brings all three up
   * - ``corner_hot_requests``
     - PD_REQ_SET and PD_REQ_CLR while the domains go down in a hot
       shutdown, in HOT_OFF while the sensor is hot, and after it has
       cooled with no wake: each refused with PD_ERR.STATE, SRC firmware
       and DOMAIN 31 and the PD_ERR interrupt, PD_TARGET unchanged, no pin
       moves and no boot without a wake
   * - ``corner_mode_hold``
     - from IDLE with an empty IDLE_MASK, an exit written by firmware and,
       after a delay, an IDLE entry (or ACTIVE and then the entry) with a
       PD_REQ_CLR of NOC in the first cycle after the access. Each family
       finds the delay of its first accepted entry by halving and steps
       four cycles past it, so that the SYS_MODE event of the exit or of
       ACTIVE in ACTIVE comes just before or after the entry's
       acknowledge. Once the entry is accepted the request must be refused
   * - ``corner_hot_after_off``
     - a system OFF cycle left by the wake pin, then a thermal trip with
       warning and crit: the OFF exit relocks PLL3 at the SOC entry it
       returns to, the warning lowers SOC to an entry with the same PLL
       configuration (a regulator step alone), and the hot shutdown and
       the cold boot after it follow as the mode model predicts, with no
       DVFS assertion firing

``corner_mode_hold`` prints how many entries were accepted, how many had
the exit's SYS_MODE event after their acknowledge and how many requests
were taken, and fails when no entry was accepted. The register unit bench
``test_mode_requests`` holds the stale-event cases of the same rule
(interface specification, System mode, SYS_MODE writes): an event of an
earlier transition 0 to 2 cycles after the acknowledge, with the busy level
6 cycles late. They fail on a hold that any SYS_MODE event ends.
``corner_mode_hold`` passes in both simulators.

Adaptive voltage scaling
------------------------

Each of the ten critical-path monitors is a model in
``dv/models/shp_tb_cpm_model.sv``. It runs on its rail's PLL model clock
(the active PLL of the COMPUTE pair for monitors 0 to 7, PLL2 for 8 and 9),
synchronizes the request on two flops and answers after a random delay of
2 to 6 of its own cycles, drawn from the run's seed. The code is held while
the ack is high. The ack and the code are clamped to 0 while the monitor's
domain is isolated or its main switch is open, and the model loses its state
with the switch. A test can force a monitor's code, hang it, or change its
delay.

The code comes from a silicon model. One tap is one millivolt of slack:

.. list-table::
   :header-rows: 1

   * - term
     - value
   * - rail voltage
     - 400 mV + 5 mV per regulator code, the lower of the old and the new
       code while a step is in flight
   * - nominal voltage of a frequency
     - 500 mV + 0.5 mV per MHz (the reset table's codes)
   * - guard band at the hottest die
     - 24 taps at 100 MHz, falling linearly to 0 at 450 MHz
   * - cooling
     - 1 tap per 256 sensor codes below 'hC00 (hottest sensor)
   * - part speed
     - a process offset per monitor domain, in taps (0 by default)
   * - slack
     - voltage - nominal + guard + cooling + offset, floored

The code is the slack clamped to 0 to 255. So the reset table covers a part
with offset 0 at the hottest die at every OPP, a fast part or a cool die
reads above the AVS window and an aged part below it. Because the need rises
a little faster with frequency than the table, a trim measured at a low OPP
can fail at a high one, which is what the down-then-raise test needs to see.

The voltage checker in ``shp_tb.sv`` evaluates the same model on every
change of a regulator level, a PLL setting, a sensor code or a domain's
isolation or reset. For COMPUTE and NOC it takes the fastest running PLL of
the rail and the lowest offset among the domains on the rail that are out
of reset (a cluster memory counts as its cluster, L2 and DMA as NOC), and
fails when the slack is below 0. Slices on the RO or the reference are not
scaled with the rail and are left out. The checker is on in every test, so
the earlier lists run it too with AVS disabled. The convergence test ends
with a negative control: every COMPUTE monitor is forced to read 200, the
loop walks the rail to -MAX_DOWN, and the checker must see the rail fall
below the silicon's need.

Every AVS test also runs the AVS scoreboard (``dv/model/shp_ref_avs.sv``),
which predicts each trim decision and regulator code from the monitor
answers and the bus. The tests check their own end points against the
silicon model: the trim each loop settles at, its MARGIN and LIVE, and the
AVS_ERR bits on the way.

.. list-table::
   :header-rows: 1

   * - test
     - case
   * - ``avs_converge``
     - COMPUTE on fast parts settles inside the window, NOC on faster ones
       at -MAX_DOWN (6), then the checker's negative control
   * - ``avs_aged_ceiling``
     - aged parts: COMPUTE rises above nominal, NOC needs more than a
       MAX_UP of 1 and raises CEILING once
   * - ``avs_crit_latency``
     - SYS at 450 MHz, monitor 5 hung: a CRIT answer during the clearing
       step of a power-up, then four CRIT answers at random ack phases.
       Figures: request within 8 cycles of the ack edge, or of the fall of
       the running step's request
   * - ``avs_crit_therm_cap``
     - CRIT answer 12 and 3 cycles before and 8 cycles after a warn sample
       that caps COMPUTE from OPP 5 to 3 (design review A5)
   * - ``avs_down_then_raise``
     - the last down step at OPP 1 settles on a slow regulator when OPP 7 is
       requested, and the raise must step to the nominal code (A3)
   * - ``avs_slow_regulator``
     - 5 us regulator settle against a 1 us period: exactly four up steps,
       no ceiling, no CRIT (A4)
   * - ``avs_tgt_power``
     - CL3 power-down and power-up figures on the pair at 450 MHz with
       COMPUTE trimmed below nominal, and the clearing step ahead of the
       reset release
   * - ``avs_tgt_all_on_waves``
     - 21 domains on together with both rails trimmed. The other three
       cannot be off while the chip runs, and at boot AVS is disabled.
   * - ``avs_tgt_compute_raise``
     - COMPUTE raise from OPP 2 to 6 with the rail trimmed, time and cluster
       clock stops
   * - ``avs_tgt_crit_throttle``
     - crit sample to throttle at OPP 7 with COMPUTE trimmed
   * - ``random_mix_avs``
     - the random mix with both loops on and part offsets from the seed,
       seeds 1 and 2. Its register check takes the applied trim into the
       expected regulator code.

The periods are 1 or 2 us and the regulator settles in 0.2 to 0.5 us except
where slowness is the point, to keep each test short.

We ran the list once under Verilator and once in the simulator. The whole
list costs 311 CPU seconds under Verilator and 166 in the simulator.

.. list-table:: AVS results (CPU seconds; figures with their limits)
   :header-rows: 1

   * - test
     - Verilator
     - simulator
     - figures
   * - ``avs_converge``
     - pass, 25
     - pass, 9
     - COMPUTE at -3, NOC at -6; the negative control fired
   * - ``avs_aged_ceiling``
     - pass, 13
     - pass, 6
     - COMPUTE at +2, NOC at +1 with CEILING
   * - ``avs_crit_latency``
     - pass, 20
     - pass, 11
     - 6 cycles from the ack edge, 6 from the end of the running step (8)
   * - ``avs_crit_therm_cap``
     - pass, 34
     - pass, 12
     - 6 cycles at 12 and 3 cycles ahead of the sample
   * - ``avs_down_then_raise``
     - pass, 26
     - pass, 10
     - raise to the nominal code of OPP 7
   * - ``avs_slow_regulator``
     - pass, 23
     - pass, 10
     - four steps of one code, no flag
   * - ``avs_tgt_power``
     - pass, 19
     - pass, 11
     - power-down 20 (32), power-up 26 and 28 (48)
   * - ``avs_tgt_all_on_waves``
     - pass, 32
     - pass, 13
     - 6 waves (6), at most 4 ramping
   * - ``avs_tgt_compute_raise``
     - pass, 19
     - pass, 9
     - 57 and 55 cycles beyond settle and lock (200), longest clock stop
       2.5 and 2.7 ns (20 ns)
   * - ``avs_tgt_crit_throttle``
     - pass, 12
     - pass, 9
     - 3 cycles (16)
   * - ``random_mix_avs`` seed 1
     - pass, 48
     - pass, 30
     -
   * - ``random_mix_avs`` seed 2
     - pass, 41
     - pass, 36
     -

Two runs failed at first on their own expectations and were corrected. The
power figure had requested the power-up while the main switch chain of the
power-down was still closed, so the domain controller waited in OFF for its
ack to fall. The CRIT beside a cap read the trim before the last sample ahead
of the held one had decided. The voltage checker did not fire in any run but
the negative control. Seeds 3 to 9 of ``random_mix_avs`` also pass under
Verilator.

Power-capping registers in the register unit testbench
-------------------------------------------------------

The register unit testbench (``dv/unit/regs``) checks shp_regs alone
against a map written from the interface specification (Registers). The
power-capping registers are in that map, so the common walks cover their
reset values, read-back, the refused writes to PCAP_STAT and PCAP_EST and
the locked writes of LOCK bit 6. The stand-in for shp_pcap is a status
struct that the testbench drives. The tasks below add the rest.

.. list-table::
   :header-rows: 1

   * - Task
     - What it checks
   * - ``test_reset_values``
     - PCAP_CTRL reads 0x14440A00, PCAP_ENERGY 0x10, PCAP_BUDGET 0xFFFFFFFF,
       PCAP_ERR 0, and ``pcap_cfg_o`` holds the same values
   * - ``test_read_write``
     - three writes of each RW register, PCAP_CTRL with a random word, its
       complement and a word with every field legal; PSLVERR and the
       read-back as the map's refusal rule says
   * - ``test_pcap_outputs``
     - the PCAP_CTRL fields on ``pcap_cfg_o`` at their largest and at 1;
       a 0 in each of PERIOD, RELEASE_COUNT, HYST and TIMEOUT refused with
       the others legal, and the register and the output unchanged after it;
       every PCAP_ENERGY and PCAP_BUDGET element on its own output, 0
       accepted in both; partial strobes refused
   * - ``test_pcap_status``
     - PCAP_STAT (LEVEL, RUN, BUSY) and PCAP_EST of every cluster from
       random status, and writes to both refused
   * - ``test_pcap_errors``
     - each of CEILING, TIMEOUT and OVERRUN of each cluster sets its own
       PCAP_ERR bit and IRQ cause 12 alone; W1C clears only the bits
       written, a write of 0 clears nothing, and clearing PCAP_ERR keeps
       IRQ_STATUS; ``irq_o`` rises in the third cycle after the event and
       only while the cause is enabled; a set that meets the W1C of its bit
       in the same cycle, swept over 8 offsets, leaves the bit set
   * - ``test_pcap_lock``
     - with LOCK bit 6 alone, every write of PCAP_CTRL (the same value, an
       EN clear and random words), PCAP_ENERGY and PCAP_BUDGET refused and
       ``pcap_cfg_o`` unchanged; PCAP_ERR still cleared; DROOP_MARGIN still
       written; with every other LOCK bit set, the PCAP registers still
       written
   * - ``test_lock``
     - every group locked (LOCK reads 0x7F) refuses every locked register,
       the PCAP ones included

``make test-unit-regs`` passes in the simulator (5595 checks) and under
Verilator (5601 checks, because the random draws differ). With the HYST check removed from the refusal logic, or
the TIMEOUT event wired to the OVERRUN bit, the simulator run fails.

Coverage
--------

Every Verilator run of ``make test`` counts the lines, branches and cover
points of the design and writes a data file of its own under
``build/coverage/``: ``verilator/`` and ``verilator-random-start/`` hold one
file per top-level run, named after the test and its seed, and ``unit/`` one
per unit testbench. One build of the top-level testbench serves both the
tests and the coverage. ``make coverage`` runs no simulation. It merges the
files of the last ``make test`` with ``verilator_coverage`` and
``scripts/coverage.py`` prints a table of lines and branches per unit (the
folders under ``rtl/``), the design total, the exclusions applied with the
points each removed, and every cover point with its hit count. It fails if
a data file that a list names is missing, if a unit has no points, if a line
of the data cannot be parsed, if an exclusion matches nothing, if the design
is under 90% of its lines or of its branches, or if a cover point is not hit
and is not listed in ``dv/cover/known_unhit.txt``.

Verilator's data has a point for each block of statements and one for each
arm of an if, an else, a case item and a ``?:``. An if without an else has an
arm for the missing else too. A line is covered once a point that spans it
has been hit, and each arm is a branch. We read the data file itself rather
than Verilator's lcov export, because the export names as branches only the
arms that share a line and counts cover properties as lines. The counts of
one source line are summed over every instance of its module, in the unit
testbenches and the top level alike.

Exclusions
~~~~~~~~~~

``dv/cover/exclusions.txt`` lists each exclusion with its reason. A rule
names the lines of an assertion or cover macro, a region that synthesis does
not read, a single line checked against its text, or a file without
statements. Code that can be reached is covered by a test, not excluded.

.. list-table::
   :header-rows: 1

   * - Rule
     - Reason
   * - the ``SHP_ASSERT``, ``SHP_ASSERT_NEG``, ``SHP_ASSERT_KNOWN`` and
       ``SHP_COVER`` macro lines
     - the process that waits for the first reset runs in simulation only;
       the cover points are reported as cover points
   * - ```ifndef SYNTHESIS`` regions
     - checks and their helper registers, which synthesis never sees
   * - ``rtl/pkg/shp_pkg.sv``
     - types, constants and constant functions, evaluated at elaboration
   * - the constant functions of ``shp_pd_sched`` (the parent, ancestor and
       rank tables), ``shp_dvfs_rail`` (the rail and fixed-rate masks) and
       ``shp_rst_chain`` (the stage and domain tables)
     - they compute localparams, so only elaboration evaluates them; the
       report fails if one of them runs
   * - the ``default`` arm of the release chain state in ``shp_rst_chain``
     - its enum uses all four codes of the register and each has an arm.
       The other state machines reach their default arms from the random
       start state before the first reset, so those arms are counted
   * - the simulation side (```else``) of ```ifdef SYNTHESIS`` in the reset
       wrappers
     - it models the reset edge at time zero and on a fall to X
   * - the arm of an ``if`` that returns from a function (9 arms)
     - Verilator 5.052 never counts it. On a small example the arm read 0
       while the function returned through it. Its else arm is counted
       correctly and stays in. The report fails if one of them counts

Cover points
~~~~~~~~~~~~

The cover points are SVA cover properties in bind modules under
``dv/cover/``, compiled into the top-level testbench by ``dv/shp_tb.f``. No
RTL file is edited for them. The design's own ``SHP_COVER`` points are
reported with them, from the unit testbenches as well. Each point is named
by its file and label, for example ``shp_cover_pd.CancelSave_C``, and counts
the cycles in which it held, summed over every instance.

.. list-table::
   :header-rows: 1

   * - Module (bound into)
     - Points
   * - ``shp_cover_pd`` (every ``shp_pd_ctl``)
     - each of the 14 controller states, and each cancel point: TRICKLE and
       MAIN to POWEROFF, WTGOOD to CLK_STOP, QUIESCE back to NORMAL on a
       new target, CLK_STOP, ISO_EN and SAVE to ISO_OFF, FAULT to OFF, and
       the cancelled power-up passing from CLK_STOP to ISO_EN. A target on
       in SAVE of a power-down, and in its first cycle
   * - ``shp_cover_sched`` (``shp_pd_sched``)
     - a firmware request while the mode FSM owns the targets, any request
       in a hot shutdown, a parent check failed on the firmware and on the
       always-on port, no valid power state on either port, and the report
       of a domain held off by a faulted parent, in the cycle it is sent
   * - ``shp_cover_mode`` (``shp_aon_mode``)
     - entry to and exit from IDLE, SLEEP and OFF, each abort cause of each
       mode (wake, deny and warm reset for all three, refused for SLEEP),
       and the hot shutdown from IDLE, in OFF and at its boot; the assertion
       ``OffNeverRefused_A``
   * - ``shp_cover_reset`` (``shp_prcm_top``)
     - each RST_CAUSE value taken, a cold and a warm reset, a brownout
       that no ``ref_clk`` edge sees, each wake source
       counted while the mode FSM records, and for the always-on and
       sys_clk domains a reset asserted while a transfer is in flight and
       the first access after the reset (see Resets in traffic)
   * - ``shp_cover_dvfs`` (``shp_dvfs_rail``)
     - a completed raise and lower of each rail, each DVFS_ERR cause, a trim
       step and an up trim step taken ahead of a waiting transition; the
       assertion ``ErrorHasFlag_A``
   * - ``shp_cover_avs`` (``shp_avs``)
     - each decision of a rail loop (up, down, hold, clear of a negative
       trim, CRIT), each cause of a freeze starting with the loop enabled
       (rail busy, mode busy, hot shutdown, failover), a power-up hold of a
       domain with and without a watched monitor, the stop on a regulator
       timeout, EN cleared with a trim other than 0, each AVS_ERR cause, an
       up or CRIT decision at MAX_UP and a down decision at -MAX_DOWN, and a
       requested monitor whose domain leaves NORMAL
   * - ``shp_cover_clk`` (``shp_clk_switch_ctl``)
     - switches between the source classes RO, REF and PLL in both
       directions and from one PLL to another, a lingering leg cleared by
       its failed meter, by the timeout of a stopped RO, REF or PLL, and a
       leg killed after the second timeout
   * - ``shp_cover_div`` (``shp_clk_div``)
     - a divider change into divide 1, out of it, up, down and while the
       slice is stopped, and a throttled cycle
   * - ``shp_cover_therm`` (``shp_therm``)
     - warn and crit set and cleared, a sensor fault, an OPP cap, the
       throttle and the cool-down after a hot shutdown
   * - ``shp_cover_lpi`` (``shp_qch_ctl``, ``shp_pch_ctl``, and each
       cluster's pins in the testbench)
     - deny, wake request, timeout and forced handshake of the Q-Channel
       and of the P-Channel. At the pins, a denied PST_ON and its retry
   * - ``shp_cover_meter`` (``shp_clkmon_eval``)
     - each verdict of a window: in range, out of range once, out of range
       twice (failed), saturated, lost and masked, and a failure raised and
       cleared

Mux source pairs are counted by class because the four PLL legs differ
only in their clock.

``shp_cover_avs`` is bound by its own file, which both the top-level
testbench and the ``avs`` unit testbench compile, so the unit testbench
counts its points too. Its points sum over the COMPUTE and NOC loops. The
two trim-step points of ``shp_cover_dvfs`` come from the top-level tests
only, because the ``dvfs`` unit testbench compiles no cover module.

An OFF entry refused has no cover point. The OFF request asks for every
domain off from the mode source, so no parent check can fail and the
SYSTEM_OFF row accepts it. The scheduler refuses it only under a hot
shutdown, whose flag reaches the mode FSM no later than the answer and
takes it to the hot path first. The refusal arm of the FSM could therefore
never run and was removed. ``OffRequestAccepted_A`` in shp_aon_mode and
``OffNeverRefused_A`` in the bind take the point's place, so a later change
to the scheduler that makes the refusal possible fails at once.

The DVFS rail's own ``Refused_C`` reads ``err_evt_o && err_o.refused``. A
refused relock sets REFUSED, and every other error event comes with its
cause, so no error event has every flag clear. ``dvfs_noc_relock_memctl``
is expected to hit it. The held-off report points
(``shp_cover_sched.HeldOffReport_C`` and the scheduler's own
``HeldOffReported_C``) fire in the cycle the report is sent
(``|held_send``). They read the pending bit before, which is already clear
in that cycle, so a single report was missed. ``corner_held_off`` and
``corner_held_off_shared`` are expected to hit them.

Results
~~~~~~~

We ran the six top-level lists and the random-start set in Verilator with
``JOBS=3`` (``make test-top-verilator test-top-verilator-start``, with every
list in ``VERILATOR_LISTS``), the Verilator unit testbenches
(``make test-unit-<name>-verilator``), and then ``make coverage``. The
simulator runs were not made, because the simulator counts no coverage. The
top-level lists gave 153 passes and 7 known issues, the random-start set 36
passes. The 7 known issues and the ``pdbench`` unit stop at their first
failure and write no data, so 201 data files were merged.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - aon
     - 642 of 686 (93.6%)
     - 288 of 308 (93.5%)
   * - cells
     - 98 of 98 (100%)
     - 43 of 43 (100%)
   * - clk
     - 582 of 582 (100%)
     - 214 of 214 (100%)
   * - dvfs
     - 346 of 356 (97.2%)
     - 182 of 195 (93.3%)
   * - lpi
     - 194 of 194 (100%)
     - 68 of 69 (98.6%)
   * - pkg
     - no statements
     - no statements
   * - power
     - 467 of 474 (98.5%)
     - 187 of 190 (98.4%)
   * - regs
     - 536 of 536 (100%)
     - 194 of 194 (100%)
   * - rst
     - 276 of 278 (99.3%)
     - 96 of 100 (96.0%)
   * - therm
     - 94 of 94 (100%)
     - 35 of 37 (94.6%)
   * - top
     - 10 of 10 (100%)
     - none
   * - design
     - 3245 of 3308 (98.1%)
     - 1307 of 1350 (96.8%)

Of 147 cover points, 135 were hit. The 12 others are listed with their
reasons in ``dv/cover/known_unhit.txt``. Two of them cannot be hit as
written (an OFF entry refused, and the DVFS rail's own point for an error
event without a flag), and the rest wait for tests: a warm reset in an IDLE
or OFF entry, a cancel in MAIN or SAVE, a reset of the always-on or sys_clk
domain with a transfer in flight, an always-on access in the first cycle
after its reset, a held-off report and a PD_REQ write during a hot
shutdown. Most of the uncovered lines are in the hot-shutdown arms of the
mode FSM (``shp_aon_mode``).

Since that run the OFF-refused point has been removed, the DVFS rail's
point and the held-off report points have been corrected (see Cover
points), and the reset and corner lists have been added for the points
that waited for tests. The counts above are those of the run before these
changes.

Coverage costs CPU time in every Verilator run. Four top-level tests
(``pd_cl3_down_up``, ``clock_noc_pll2_div3``, ``dvfs_compute_raise`` and
``mode_off_wake_pin``) took 31 CPU seconds without it and 49 with it, about
3.5 seconds more per run and a further third on the longer ones. The C++
build of three unit testbenches took 19% to 57% more CPU time, and their
runs changed little. The 160 top-level list runs took 72 CPU minutes and the
random-start set 12, both with coverage. ``make coverage`` took 28 CPU
seconds. The build of the top-level testbench without coverage took 14 CPU
minutes on one job; the same build with coverage was not timed. Toggle
coverage is not collected.

Gate level
----------

``make gate`` runs the tests of ``gate.list`` on the netlist of ``make
synth`` in place of the RTL, under the same testbench, models and checks.
It runs outside CI, beside ``make pnr``, and builds the netlist first when
it is missing. The netlist runs four-state at zero delay with the kit's
ASAP7 cell models, without their timing paths and checks. No register gets
a random start value, so every flop and latch is X until POR. The top has no
parameters, so the instance in the testbench is the one synthesis built.
The testbench reads the top's ports only, because internal nets do not
survive synthesis.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``gate_x_start``
     - Boot with a blank OTP. ``rst_no`` and ``iso_en_o`` must read X
       before the first POR (netlist runs only), which shows that the run
       started from X. Every control output must then read 0 or 1, checked
       with ``$isunknown`` on each port group and reported by port name:
       while POR is held, once it is released, when the MGMT reset is
       released at the end of the staged release, and once every domain is
       up. The groups are the switch enables, isolation, retention, SRAM
       pins, resets, Q-Channel and P-Channel requests and PSTATE, PLL enables
       and configuration, regulator codes and requests, the generated
       clocks, the OTP request, the RO enable and trim, and the interrupt.
       For 2 us after boot each of the 40 generated clocks must rise at
       least twice and never change to X or Z.
   * - ``gate_boot_ret_clk``
     - Boot at 450 MHz (SOC at OPP 7, SYS on PLL3), then CL3 powered down
       and up with RET_EN set after a value was written into the retention
       state of every domain. The mode model checks PD_STAT, PSTATE, the
       SRAM pins, the ordered pin events, the save and restore counts and
       values, and IRQ_STATUS, and the device models check bus traffic.
       Then CLK_CFG[NOC] moves NOC to PLL2/3 on the fly. CLK_STAT, the
       read-back and the frequencies of NOC and NOC_CFG are checked against
       the clock rules.

A missing cell model, a netlist that synthesis cannot build, a failed
compile, an unknown output or any failed check fails the target. Both tests
also run on the RTL in the simulator under ``make test``. Verilator has no
unknown values, so the list is left out of its runs.

We ran ``make gate`` on the netlist of 106,518 cells with two jobs, on the
shared build machine under a load of about 30, starting with an empty
compile cache. Both tests passed, and the whole target took 5 minutes 16
seconds after the 4 minutes of synthesis. Each time below includes the
compile of the netlist and testbench.

.. list-table::
   :header-rows: 1

   * - Test
     - Wall time (s)
     - CPU time (s)
   * - ``gate_x_start``
     - 245
     - 172
   * - ``gate_boot_ret_clk``
     - 316
     - 242

To see that the unknown-start check can fail, we tied the reset of one flop
of the COMPUTE PLL enable high in a copy of the netlist. ``gate_x_start``
then failed with ``pll_en_o`` unknown while POR was held, and with the X
spread into ``pll_cfg_o``, ``vreg_req_o`` and ``vreg_code_o`` after boot.

Formal proofs
-------------

``make formal`` runs the SymbiYosys jobs of ``FORMAL_JOBS`` under
``formal/`` at 4 domains and 2 sources. The jobs run side by side, up to
``JOBS`` at a time, through ``formal/run_jobs.py``. Each job has its own
log and sby folder in ``build/formal``, and the target prints one line per
job as it ends and a summary in job order at the end (also written to
``build/formal/summary.txt``). A line gives the result and the depth:
``unbounded`` for a PDR proof, the depth in steps for a bounded check, and
for a cover job its depth and the last step at which a cover was reached.

A job passes only when sby reports PASS. A failed, undecided or erroring
job fails the target, and so does a job whose log holds no result or whose
bounded task names no depth. Every process of a job may use
``FORMAL_CPU_LIMIT`` seconds of CPU (600 by default) and the job
``FORMAL_WALL_LIMIT`` seconds in all (1800). The first limit is on CPU time
because the jobs share the machine with the tests in CI, where the wall
time depends on the load. A job past either limit is reported as TIMEOUT
and fails.

``make formal JOBS=2`` took 5 minutes 21 seconds of wall time and 8
minutes 28 seconds of CPU time on the shared 8-core build machine, with
every job passing. The longest jobs were ``stage2`` (128 seconds of CPU)
and the clock cover (103).

The harness of each unit and its assumptions are described with the unit
in ``doc/interface.rst``. A bounded depth below is the sby depth in steps.
Clocked assertions report a violation one step after the cycle they check,
so a window of W cycles is run to depth W + 2.

.. list-table::
   :header-rows: 1

   * - Property
     - Job
     - Engine
     - Result
   * - shutdown order, power-up order, no domain out of isolation unless
       every parent is NORMAL
     - ``power/pd_order.sby:prove``
     - PDR
     - proved, unbounded
   * - one grant a cycle, only below the limit, every ramping domain holds
       a token (RUSH_LIMIT free)
     - ``power/pd_budget.sby:prove``
     - PDR
     - proved, unbounded
   * - at most 2 tokens and 2 domains ramping with RUSH_LIMIT held at 2
     - ``power/pd_budget.sby:fixed``
     - PDR
     - proved, unbounded
   * - a held request is answered within 15 cycles
     - ``power/pd_bound.sby``
     - PDR
     - proved, unbounded
   * - reachability of the power states
     - ``power/pd_reach.sby``
     - smtbmc cover, 40
     - reached
   * - mux and divider pulse width, two sources that stop and resume
     - ``clk/clk_pulse.sby:prove``, ``:cover``
     - PDR, smtbmc cover
     - proved, unbounded; reached
   * - droop stretching in the divider: no two removed edges in a row,
       none without a droop, throttle or level, the first edge after a stop
       passes, each level on time, at most one level lighter per STEP, the
       release ending at the cap level, never lighter than the cap level
       taken (cap level free)
     - ``clk/clk_pulse.sby:stretch``
     - PDR
     - proved, unbounded
   * - no edge removed inside a mux switch, from the switch request to the
       first edge on the new source
     - ``clk/clk_pulse.sby:switch``
     - PDR
     - proved, unbounded
   * - Q-Channel and P-Channel pin order
     - ``lpi/lpi_order.sby:prove``, ``:cover``
     - PDR, smtbmc cover
     - proved, unbounded; reached
   * - facts of every reachable state of the progress harness (below)
     - ``progress/pd_progress.sby:facts``
     - PDR
     - proved, unbounded
   * - every domain at its target 182 cycles after the last target change,
       models answering within 4 cycles, and kept there while the target
       is held
     - ``progress/pd_progress.sby:stage1`` to ``stage5``
     - bmc3 from every state that satisfies the facts, 34, 62, 24, 24 and
       48 steps
     - proved, unbounded (with the facts)
   * - a rush token held for at most 24 consecutive cycles
     - ``progress/pd_progress.sby:ramp``
     - bmc3 from every state that satisfies the facts, 26 steps
     - proved, unbounded (with the facts)
   * - reachability of every domain NORMAL
     - ``progress/pd_progress.sby:cover``
     - smtbmc cover, 60
     - reached
   * - power capping: a step by decision only after a judged answer since
       the last one, one level at a time, with EN clear only at a period
       tick; level and run 0 from POWEROFF or FAULT to the next NORMAL; a
       request rises only with the synchronized ack low, falls only after
       it was seen high and is held until then
     - ``pcap/pcap_formal.sby:step``, ``:down``, ``:request``
     - PDR
     - proved, unbounded
   * - reachability of a deeper step, a release, a request over a waiting
       answer and a capped cluster powering down
     - ``pcap/pcap_formal.sby:cover``
     - smtbmc cover, 50
     - reached

Each property also runs as a concurrent assertion in a testbench of
``make test``:

.. list-table::
   :header-rows: 1

   * - Jobs
     - Concurrent assertions
     - Unit
   * - ``power/*``
     - ``formal/power/shp_pd_formal_sva.sv``, bound into the power harness,
       besides the assertions of ``shp_pd_ctl`` and ``shp_pd_sched``
     - ``pdformal``, and ``power`` for the RTL assertions
   * - ``clk/*``
     - pulse-width assertions on every generated clock, every undivided
       slice clock and the divider output
     - ``clkgen``, ``clkdiv``
   * - ``lpi/*``
     - pin-order assertions of ``shp_qch_ctl`` and ``shp_pch_ctl``, and
       ``DoneMatchesDevice_A`` of the LPI testbench
     - ``lpi``
   * - ``progress/*``
     - ``formal/progress/shp_progress_sva.sv``, bound into the progress
       harness
     - ``progress``
   * - ``pcap/*``
     - ``formal/pcap/shp_pcap_formal_sva.sv``, bound into the power capping
       harness, besides the assertions of ``shp_pcap_port``,
       ``shp_pcap_decide`` and ``shp_req_ack_capture``
     - ``pcapformal``, and ``pcap`` for the RTL assertions

The ``pdformal`` bench drives the power harness with random requests on
both ports, hot shutdown, MODE_BUSY, microsecond ticks and RUSH_LIMIT,
which stays at 2 for the first half of the run, where the fixed-limit
assertion applies. Every answer of the harness is free in the proofs, so
the bench's models follow the controller outputs after a random delay and
now and then take any value. The file list is
``formal/power/pd_formal_sim.f``. The bench counts the events that start
the assertions (the cluster in NORMAL, the root OFF again, a FAULT, three
ramps, switch-off, isolation, reset release, restore) and fails when one
never occurs. On seed 1 it ran 100,000 cycles in the simulator and in
Verilator with no failed assertion. A copy with the power-good count in
the assertions raised from 3 to 4, and one with the fixed limit lowered to
one ramp, each fail in the simulator within 20,000 cycles.

How the progress bound is proved
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness in ``formal/progress`` holds the scheduler and four domain
controllers: the root D0, two level-1 domains D1 and D2 and the cluster D3
on D0 and D1. D3 has its P-Channel controller, so its power-down moves the
P-Channel to OFF or RET before the Q-Channel quiesce, and after a power-up
it waits in NORMAL until the P-Channel reports ON before it can go down
again. Every model answers within 4 cycles: the switch chains, the clock
and reset models, the Q-Channel device and the P-Channel device, which
follows PREQ with PACCEPT, never denies and keeps PACTIVE low.

On the harness without the P-Channel, PDR gave no result on the bound
stated directly in 25 minutes, and one check of the whole 144-cycle window
from the facts below gave none in 13 minutes, so we split the proof into
windows.

The ``facts`` job proves with PDR, from reset, a set of facts that hold in
every reachable state of the harness. The devices never deny and the
microsecond tick is held low, so no controller times out, sees a deny or
forces a handshake, and FAULT, the deny backoff and the forced Q-Channel
and P-Channel states are never reached. The registered outputs of each
domain controller (switch enables, Q-Channel stop request, token hold,
clock stop request, soft reset hold) follow its state, the Q-Channel stop
request staying low in QUIESCE while the cluster's P-Channel step runs.
The Q-Channel is in Q_STOPPED outside NORMAL and QUIESCE, and the domain
reset is released whenever the soft reset hold is low outside RESET. The
cluster's P-Channel controller has legal PSTATE values, raises PREQ only
in P_REQUEST, requests a state other than the accepted one, has the
accepted state current in P_COMPLETE, and sees PACCEPT low at the pin and
in its synchronizer in P_STABLE out of reset. The domain controller asks
for ON in NORMAL and RESTORE. A token is held by a ramping domain or is
about to be, the targets and a checked candidate keep every parent edge, a
live domain has its parents NORMAL, and the scheduler's age order is
strict among the waiting domains.

Each ``stage`` job then starts the harness from any state that satisfies
the facts and the milestone of the window before it. Every other register
is free, which only adds behaviour. The target is held for the window, the
facts are assumed in every cycle, and the job checks the next milestone
after the window's length. A domain that is to be on has finished its ramp
once it is past its power-good count. It is ready once it has finished its
ramp, is ramping past OFF, or waits in OFF with both switch chains open and
their synchronizers clear. A domain that is to be off is ready once it is
on its way down or OFF, in QUIESCE only with its Q-Channel not in Q_EXIT,
and in NORMAL only with its Q-Channel running and its clocks on.

.. list-table::
   :header-rows: 1

   * - Window
     - Cycles
     - Depth
     - Milestone at its end
   * - 1
     - 32
     - 34
     - every domain ready, at most 3 ramps left
   * - 2
     - 60
     - 62
     - every domain ready, at most 2 ramps left, the cluster OFF if it is
       to be off
   * - 3
     - 22
     - 24
     - every domain ready, at most 1 ramp left, every level-1 and level-2
       domain that is to be off OFF
   * - 4
     - 22
     - 24
     - no ramp left, every domain that is to be off OFF
   * - 5
     - 46
     - 48
     - every domain at its target

The bound is the sum of the windows, 182 cycles. The windows cover every
reachable state. Take the last cycle t0 at which the target changed. The
state at t0 is reachable, so it satisfies the facts, and window 1 gives its
milestone at t0 + 32. That state is reachable as well, so window 2 applies
from it, and so on, up to every domain at its target at t0 + 182. Window 5
also checks that every domain stays at its target while the target is
held, from every state that satisfies the facts and milestone 4. A state
with every domain at its target is one of them, so this carries the result
past t0 + 182.

Window 2 holds the cluster's power-down. The traces that fail it at
shorter lengths start with the cluster in NORMAL after a power-down was
cancelled in its P-Channel step:
the P-Channel first finishes the move to OFF, then returns to ON, and only
then can the power-down start and move it to OFF again before the
Q-Channel quiesce. The window fails at 56 cycles and passes at 58, and
60 gives two cycles of margin. The other windows fail when shortened
(window 1 at 30 cycles, windows 3 and 4 at 19, window 5 at 34) and
pass at 31, 20, 20 and 35 cycles, so none of them holds vacuously. With
window 2 at 58 the same proof closes at 164 cycles, and the stated bound
stays at 182. The rush-token hold bound uses the same facts with
one 26-step window from a hold count of zero.

Before the cluster had its P-Channel, the same windows were 32, 22, 22, 22
and 46 cycles, and the bound was 144 cycles.

The earlier check that some domain controller changes state within 16
cycles while a domain is off its target remains as the task ``quiet_bmc``
(bmc3 from reset, depth 45). ``make formal`` does not run it, because the
bound above covers the wait, and it was not run on the harness with the
P-Channel. On the harness without it, and from states that satisfy the
facts, it failed at 17 cycles, on a forced power-down that starts while
the Q-Channel is still leaving Q_STOPPED. Its cover of a 10-cycle quiet
window is left to simulation, because on a variant of the power-up
sequence the solver had not reached it after 9 minutes.

Re-tuning a window
~~~~~~~~~~~~~~~~~~

A change of a controller's timing moves the windows that hold its steps.
The power-down of the cluster is in window 2, that of the level-1 domains
in window 3 and that of the root in window 4. The ramps are spread over
windows 1 to 4, and the last ramp with the power-good count, the reset
release and the restore is in window 5. To re-tune after such a change:

- Run ``make formal``. A stage job that fails names its window, and its
  trace is ``engine_0/trace.vcd`` in the job's folder under
  ``build/formal``. A failing ``facts`` job means that a new state or
  register breaks a fact, which is then fixed first.
- Find the shortest window that passes. Change ``windows`` at the top of
  ``formal/progress/pd_progress.sby`` and ``Windows`` in
  ``shp_progress_formal.sv`` together, because a stage job stops at
  elaboration while the two differ, and run the stage alone
  (``sby -f pd_progress.sby stage2`` in ``formal/progress``). The depth
  follows the window.
- Keep two cycles of margin over the shortest passing window, and record
  that one cycle less than the shortest passing window fails, so that the
  window is shown not to hold vacuously.
- The bound is the new sum. Update it here, in the table above and in
  the progress section of the specification, and run unit ``progress``,
  whose assertions take the windows from the harness.

Simulation of the progress properties
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``formal/progress/shp_progress_sva.sv`` holds the properties of the
progress jobs as concurrent assertions, bound into the harness: the facts,
each milestone at the end of its window counted from the last target
change, the bound, the target kept after it is reached, the rush-token
hold bound and the harness's assumptions on its requesters and
RUSH_LIMIT. The cover of the cover job and the 10-cycle quiet window are
cover properties there.
``shp_progress_sim`` drives the harness with random requests on both ports,
hot shutdown pulses, RUSH_LIMIT, retention and model delays, the P-Channel
device's included, with phases in which every model answers on the fourth
cycle. The file list is ``formal/progress/progress_sim.f``. The bench
prints the longest wait and the number of P-Channel requests of the
cluster as ``FIGURE`` lines, fails when either is zero, and runs with the
unit testbenches in ``make test`` (unit ``progress``).

We ran it in the simulator on seeds 1 to 4 for 200,000 cycles each and in
Verilator on seed 1. No assertion failed. The longest wait was 88 cycles
in the simulator (seeds 1 and 3) and 67 in Verilator, and the cluster
made 107 to 136 P-Channel requests per seed. A copy with every window
lowered to 10 cycles fails ``MilestoneOnTime_A`` and ``ProgressBound_A``
in the simulator.

Power capping unit
~~~~~~~~~~~~~~~~~~

The harness in ``formal/pcap`` builds the eight cluster ports and the two
estimate pipelines of four clusters each at full width (24-bit counts,
8-bit energies and timeouts). The period tick, the acks, the counts, the cluster states and
every setting are free in every cycle, and the only assumption is that a
domain is never NORMAL and POWEROFF or FAULT at once. The properties do not
depend on the estimate, so the proofs stay small: the four jobs took 20 CPU
seconds together. An observer arms a cluster when an answer enters the port
with its window judged and disarms it at the next step by decision (EN set,
not down). A step without the arm is a second step from one judged window.

The step job also proves that a level never changes twice without a sample
tick in between, in the cycle of the first change or later and before the
cycle of the second, except for the drop to 0 of a cluster that is down.
An observer flags a cluster whose level changed since the last tick. With
the ``EN`` step-down taken at every tick, as it was before the hold was
added, this assertion fails at depth 18.

The first run of the step job failed on a fault of the port. A request of
the next tick could rise while the previous answer of the same cluster still
waited for the pipeline, and that answer was then taken with the judgement
and energy entry of the new request. The port now keeps them with the
answer. The unit testbench case ``late answers`` below was added for it and
fails on the old port.

``shp_pcap_formal_sim`` (``formal/pcap/pcap_formal_sim.f``, unit
``pcapformal``) drives the harness with random answers, ticks every 40 to
80 cycles, short state and setting changes and rare ack glitches, and fails
when a deeper step, a release, a drop to 0, an EN-clear step, a judged
answer or an OVERRUN never occurs. On seed 1 it ran 400,000 cycles in the
simulator and in Verilator with no failed assertion.

The unit testbench ``dv/unit/pcap`` checks ``shp_pcap`` every cycle
against a cycle model written from the rules: the period tick, the
synchronized ack, the request and its skip, the timeout counted only with
clocks running and reset released, the window flags, the judgement kept
with each answer, one answer a cycle into each of the two pipelines,
lowest cluster first, the estimate, the ``EN`` step-down held after a
level change, the deeper step at the compare stage and the release
test at the last stage, computed as E x c(k) against
(BUDGET - (BUDGET >> HYST)) x (c(k) - 1) in 64-bit arithmetic, with c(1) = 8
and c(k) = (9 - k)^2 above. It
compares the requests, the levels, RUN, BUSY, EST and the three error events
of every cluster. The cluster models answer after a programmable delay with
a programmable count, drive a random count while their ack is low, freeze
while their clocks are stopped or their reset is held, read 0 while
isolated, and can stay mute.

.. list-table::
   :header-rows: 1

   * - Case
     - Checks beyond the model
   * - step
     - the first answer after EN opens a window, the window in which a new
       level lands is not judged (levels 0, 1, 1, 2, 2, 3 after six
       periods), an estimate equal to the budget holds
   * - ceiling
     - level 7 after 14 periods, then CEILING on every judged window
   * - release
     - the two sides of the test equal at level 3 (no release), one count
       lower releases after RELEASE_COUNT windows, a window over the bound
       restarts the run, HYST 1 holds above the band and releases below it
   * - throttle and stretching
     - a pulse in every window keeps the level, a throttled window over
       budget still steps deeper, quiet windows release
   * - overrun
     - answers slower than the period are never judged and set OVERRUN, an
       ack still high at the tick does too
   * - timeout
     - TIMEOUT once between 2 and 3 microseconds with a limit of 3, the
       request kept up, later ticks skipped, the timer held with the clocks
       stopped or the reset held
   * - windows not judged
     - first after EN, a COMPUTE transition, a clock restart, a cluster
       reset, a QUIESCE, a PERIOD write
   * - EN clear
     - one level lighter per period from 5 to 0, no request
   * - EN clear after a step
     - EN cleared in the cycle after a deeper step, with a sample tick in
       that cycle: the level holds through that tick and then steps once
       per tick (``PERIOD`` 1)
   * - modes
     - QUIESCE and CLK_STOP keep the level, POWEROFF and FAULT drop it in
       the next cycle, no step on the first answer after power-up
   * - eight at once
     - every cluster answering in the same cycle
   * - late answers
     - answers of every cluster just before the next tick, so that a request
       rises over a waiting answer
   * - reset
     - reset values, a reset in mid-traffic, the first cycle after it
   * - random
     - 200,000 cycles of random delays, counts, budgets, settings, states,
       clock stops, resets, throttle and stretching pulses

On seed 1 the bench passed in the simulator and in Verilator with
15,404,547 checks. The latency figures, in sys_clk cycles from the ack edge
at the port to the deeper level at ``cap_level_o``, are:

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
     - Limit
   * - ``pcap_latency_alone``
     - 6.52
     - 8
   * - ``pcap_latency_met`` (eight answers in one cycle)
     - 9.52
     - 11
   * - ``pcap_latency_random`` (random case, from the latest ack rise)
     - 9.52 (simulator), 8.52 (Verilator)
     - 11

The path is two synchronizer stages, the capture, the select and first
partial products, their sum, the budget compare and the level register.
An answer waits at most three cycles for its pipeline, behind the lower
clusters of the same four.

Three mutant rows were drawn for the unit (rows 41 to 43). Each was killed
by ``test-unit-pcap-sim``.

Random mixed traffic
--------------------

``random_mix``, ``random_crit``, ``random_timeout`` and ``random_overtake``
run 16 operations in both simulators in CI and 60 in ``make test-full``
(``RN_OPS`` and ``RN_OPS_FULL`` in the Makefile), on the seeds named in
``random.list``. They mix power requests with valid and invalid masks, OPP
requests on all rails, legal and illegal CLK_CFG writes, sensor ramps
through warn (and crit in ``random_crit``), THERM_TRIP writes, PLL stops
with and without their meter, RUSH_LIMIT, FAILOVER_DIV and LOCK writes, and
warm, watchdog, debug, cold and brownout resets in mid-traffic. Registers
and event logs are compared with the model every eight operations.

``random_timeout`` shortens SW_TIMEOUT, PLL_LOCK_TIMEOUT and VREG_TIMEOUT
after boot and makes one cluster's switch ack, every COMPUTE relock (on
some seeds), the NOC relocks to a random entry and above, and one rail's
regulator answer later than their timeouts. Now and then a device holds its
quiesce past LPI_TIMEOUT. The model predicts the FAULT states and PD_ERR,
the aborted rails with their OPP, active PLL and regulator code, DVFS_ERR
and the interrupts, and LPI_ERR of the held quiesces.

At each checkpoint the model predicts:

- PD_TARGET, PD_FAULT, PD_STAT, PD_DONE, RST_CAUSE and the PD_ERR flags;
  DOMAIN and SRC must be those of one of the events since the last clear;
- OPP_STAT, DVFS_ERR, DVFS_DONE and the code each regulator settled at;
- CLK_STAT of every slice (source, divider, failover, park and gate),
  CLK_FAIL, LOCK and FAILOVER_DIV, and two clocks measured at the model's
  frequency;
- LPI_ERR, LPI_FORCED, THERM_STAT and IRQ_STATUS;
- the ordered pin events of every domain.

A quarter of the power requests overtake the one before. ``random_overtake``
makes three quarters of its operations power requests, most of them
overtaking, and in three in five domains that a request which overtakes
nothing takes down the device denies first. Half of its
power operations are bursts: a request on a mask that the power rules
accept, its reverse before it settles, and then a second reverse of part of
the mask, so that some domains are overtaken once and some twice.

While one of the three cases (a domain overtaken once, one overtaken twice
and one overtaken after a deny) is missing from the matched logs and the
open paths of the window, the bursts are steered from the pin log of one
watched domain:

- The watched domain is one that the request can move alone, that is at
  rest at its pins and that has no open path in the window. While no
  domain is overtaken once, and at random otherwise, a second domain joins
  the first request if the power rules accept both. It stays out of the
  second reverse, so it ends overtaken once.
- Without a deny so far the first request is a power-down, and the watched
  device denies one to three times before it accepts.
- The reverse of the request is written once the pins of the watched domain
  show the deny (QREQn back high) or, when no deny is wanted, the first
  event of its move.
- While no domain is overtaken twice, and at random otherwise when a second
  domain was moved, a second reverse on the watched domain alone is written
  once its pins turn back (QREQn high, ISO_OFF or trickle on after a
  power-down, QREQn low, main or trickle off after a power-up) or show it at
  rest.
- Each wait ends after 10 us, whatever the pins show.

Before the last checkpoint up to three more steered bursts replace cases
that a reset or a later request took away. The rest of the run is drawn as
before.

The log of an overtaken domain is matched against every path of the cancel
rules, for any number of overtaking requests and with the device's deny
handshakes in between. The checker keeps each pin-level step the
controller could be at and lets each target change land between any two
events, so it accepts exactly the logs that the cancel rules, the deny rule
and the device's remaining denies allow. A deny that the overtaking request
came before is withdrawn from the model's PD_ERR prediction. A domain with
a switch fault, one whose log a reset made timing dependent, and one with a
second overtaken movement between two checkpoints are checked only for
their final state. Each run prints the number of domains overtaken once,
twice or more and after a deny, counted from the logs that matched a path,
and ``random_overtake`` fails when any of the three is zero. We ran seeds
31, 32, 34, 37 and 38 in both simulators at 16 operations and in the
simulator at 60, and every run reached all three cases. Verilator
5.052 passes a negated bit-select given to a ``bit`` argument of a
constructor without masking it to one bit, which had started overtaken
domains from the wrong rest state, so the random test hands such flags to
``new()`` through variables of their own. No other constructor call in the
testbench passes such an expression.

A metered source stop runs its meter on a window of 200 reference cycles
and writes the reset window back once the meter is off, because the random
test checks the failover, not the window. A sensor ramp settles for 32
samples, in which the reset filter brings a step of the full code range to
within 4 codes, and every trip level is kept more than 16 codes away.

Adaptive voltage scaling rules
------------------------------

The AVS scoreboard (``shp_ref_avs_sb``) watches the monitor handshakes, the
COMPUTE and NOC regulator ports and the accepted APB writes. From the AVS
registers, the VCODE column of the OPP tables and OPP_REQ it predicts each
rail's wanted trim: up and CRIT decisions with their ceiling, down after
DOWN_COUNT samples above HI, hold, and the clear of a sample with no
answer. Every regulator request on the two rails must then be one of:

- a trim step, clamp(VCODE[cur] + wanted, 0, 255);
- a transition step, VCODE[b] + max(wanted, 0);
- the boot step after a cold reset, VCODE[0] with no trim;
- a system OFF park, untrimmed, or the exit, VCODE[cur] + max(trim at
  entry, 0);
- the step back of an aborted raise, to the code settled before it.

A code that fits none of them fails the test. The scoreboard also fails a
sample that starts while AVS_CTRL.EN is clear, after a regulator timeout
has stopped the loop, while a rail is parked or while a step is still
outstanding, a masked monitor that is requested, and a request raised
while the monitor's ack is high. Tests read the predicted trim, the
AVS_ERR bits that must and may be set, and the number of samples and
checked steps, so that a test fails when nothing was scored.

Some events do not show at these pins: a domain power-up (clear and hold),
a failover, a thermal cap, a hot shutdown, and whether a request that fell
without an answer was dropped or timed out. We keep the wanted and applied
trims as intervals, which a step's code narrows again. A request that falls
without an answer may set CPM_TIMEOUT. The AVS rule tests run the
scoreboard in strict mode and announce each power-up hold, freeze and cold
reset, so only what they announce widens the prediction. Without strict
mode a down decision, a sample cut short and a clear at any step are
possible outcomes, while up, CRIT, ceiling and every step code are still
checked. Cold resets from RST_REQ and RST_CFG writes, POR, brownout and the
reset request pins are taken without an announcement.

Each test sets a period of 1 us, DOWN_COUNT 1 and STEP_UP 2, and forces
the monitor codes (60 above HI, 24 inside the window, 12 below LO).

The system model (``dv/model/shp_ref_system.sv``) follows the AVS lock.
Under LOCK.AVS it accepts an AVS_CTRL write only when PERIOD, DOWN_COUNT
and STEP_UP are unchanged and EN is not set from 0, and it refuses every
other write of the group. It also predicts the trim fault. A domain with a
clock on a rail whose applied trim is below 0 waits in PD_RESET at its
power-up, and when the rail's regulator does not answer the clearing step
the model gives FAULT, PD_ERR.TRIM without PD_DONE, and the pins of the
power-up up to ISO_OFF followed by ISO_ON, MAIN_OFF and TRICKLE_OFF. The
regulator model can go dead part of the way into its next step, so a test
picks the step that times out.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Review row
   * - ``avs_cluster_powerup``
     - CL3 powered up on COMPUTE trimmed to -4: the clearing step settles
       before CL3's reset release, no code below nominal at the release, no
       hang, and the loop trims down again with CL3 sampled
     - A1
   * - ``avs_unmonitored_powerup``
     - L2 on NOC and CL2_MEM on COMPUTE, both rails at -5: the clearing
       step settles before the reset release
     - A2
   * - ``avs_no_live_clear``
     - every cluster off with CLn_MEM on: the sample with no answer clears
       the trim, LIVE reads 0 and no monitor is requested
     - A2
   * - ``avs_cpm_timeout_mask``
     - a hung monitor sets CPM_TIMEOUT and the AVS interrupt, a masked one
       is never requested, LIVE and MARGIN
     -
   * - ``avs_monitor_drop``
     - CL5 powered down while its monitor is requested: the request falls,
       no error, no new request while CL5 is off
     -
   * - ``avs_vreg_timeout``
     - a trim step without an ack: VREG_TIMEOUT, no DVFS error, trim
       unchanged, HOLD and no request until an AVS_CTRL write, then the
       step again
     -
   * - ``avs_failover_hold``
     - a CL0_CORE meter failure on COMPUTE at -3: trim back to 0, HOLD and
       no request until CLK_FAIL is cleared, then down again
     -
   * - ``avs_sys_off``
     - system OFF with COMPUTE at -2 and NOC at +2: untrimmed park, NOC
       exit at +2, both loops back
     -
   * - ``avs_hot_shutdown``
     - a crit trip with NOC at +2: untrimmed park, and the cold boot after
       the wake leaves AVS at reset
     -
   * - ``avs_warm_mid_step``
     - a software warm reset during a 3 us trim step: the step ends, the
       registers keep their values and the loop goes on
     -
   * - ``avs_cold_reset``
     - a software cold reset with both rails trimmed and LOCK.AVS set:
       trims, codes, registers and LOCK back to reset, no request
     -
   * - ``avs_first_access``
     - AVS registers read in the first cycle after POR, and after a
       software cold reset
     -
   * - ``avs_registers``
     - reset values, read-back through the field masks, refused AVS_CTRL,
       AVS_WIN and AVS_STAT writes, IRQ_ENABLE 12 bits wide, AVS_ERR W1C,
       the AVS cause and ``irq_o``, and lock group 4
     -
   * - ``avs_lock_restart``
     - LOCK.AVS set, then a COMPUTE up step whose regulator stops answering
       halfway: VREG_TIMEOUT and no request. Each AVS_CTRL write that
       changes PERIOD, DOWN_COUNT or STEP_UP or sets EN, and every AVS_WIN,
       AVS_LIMIT, CPM_MASK and CPM_TIMEOUT write, ends with PSLVERR and
       changes nothing. The unchanged value with EN set restarts the loop
       (a sample and its step follow), AVS_ERR clears, and clearing EN is
       taken and stops the loop at trim 0
     -
   * - ``avs_hold_vreg_fault``
     - CL3 and CL4 powered up on COMPUTE at -4 with a regulator that stops
       answering in the clearing step: both held in PD_RESET go to FAULT
       without a quiesce (isolated, switches open, reset held, no pin or
       clock moves), PD_ERR.TRIM, PD_FAULT and the interrupt, and the
       model's event logs. With the regulator back, a retry of CL3 reaches
       NORMAL behind a settled clearing step and a power-down request takes
       CL4 to OFF without a pin
     -

Droop-triggered clock stretching
--------------------------------

Each cluster has a detector model (``dv/models/shp_tb_droop_model.sv``) on
a supply of its own. The supply is the COMPUTE rail, which ramps linearly
from its level to the new code over the regulator model's settle time and
arrives with the ack, less the load steps a test applies. A load step falls
to its depth, holds, recovers and rings around the rail with a swing halved
every half period. The detector compares the supply with the threshold code
on the regulator's scale (400 mV + 5 mV per code), gated by
``droop_en_o``, and drives ``droop_i`` 1 ns later. The isolation clamp holds
it at 0. A test can also force the output high, give pulses shorter than a
clock period, chatter or stick, all past the comparator and its enable. It
can also pulse the output once at the next move of the threshold, as a
detector does when the threshold bits reach it at different times.

A period checker (``dv/models/shp_tb_period_checker.sv``) on each COMPUTE
clock judges every period at the lowest supply it saw, with the silicon
model of the AVS tests plus a guard band for supply noise:

.. list-table::
   :header-rows: 1

   * - term
     - value
   * - slack of a period
     - supply - nominal(f) + guard(f) + cooling + part speed + 60 mV, with f
       the rate of that period
   * - nominal, guard, cooling, part speed
     - as in the AVS silicon model
   * - droop guard band
     - 60 mV, so a droop up to 60 mV needs no stretching at full rate; the
       reset margin of 8 codes (40 mV) sits inside it

A period with negative slack fires the checker. The droop tests arm it on
the 16 COMPUTE clocks once they run on the pair (a slice on the RO or the
reference is not scaled with the rail), and it must stay silent.
The load steps fall at 1.33 mV/ns to 80 mV. At divide 1 and 450 MHz that
leaves 15 ns from the threshold to a failing period, longer than D + 3
undivided periods plus the detector delay. ``droop_negative_control`` runs
the same steps with ``DROOP_CTRL.EN`` clear and passes only if the checker
fires.

The droop model (``dv/model/shp_ref_droop.sv``) watches the detector, the
COMPUTE regulator port, the APB bus and the 16 COMPUTE clocks. It predicts:

- ``droop_thresh_o`` from the rail's lowest code (a step down from its
  request, a step up from its ack) and the margins, and ``droop_en_o``,
  each checked every cycle outside the 2-cycle window of a change;
- PSLVERR of every access to 0xA00 to 0xAFF, and the read value of every
  droop register: DROOP_CNT as a range of events counted while the pins
  show the cluster NORMAL (or the test says so), DROOP_ERR from the stuck
  rule with the tick's one-microsecond window, DROOP_STAT.LEVEL where the
  detector has been steady, STRETCHING where the slices' levels are sure,
  and the DROOP cause of IRQ_STATUS;
- for every armed slice, the range of levels each divided edge is decided
  at, from the detector edges, EN, HOLD, STEP and the throttle windows the
  test declares. The range allows the catcher and synchronizer (one to four
  undivided periods), one divided period for the registered lighter level
  and a write's way to the slice.

Each divided edge of an armed slice is scored as passed or removed: never
two removed in a row, none removed when no droop, EN or throttle can act,
and every window of N slots that lies inside one sure level holds exactly
one removed edge. From D + 2 undivided periods after a rise, while the
deepest level is due, no two edges in a row may pass. The model records for
each rise the phase in the divided period (and the quarter of the undivided
period), the level the slice was at and the latest pair of passing edges.
For a release it searches the hold and step values that explain the
removed edges of every slice.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Review row
   * - ``droop_attack_low``
     - dividers 1, 2 and 3, every phase and quarter of the undivided period,
       each from all eight levels (0, 7 to 1), on all 16 COMPUTE slices at
       450 MHz. Figure: latest passing pair after a rise
     - D4
   * - ``droop_attack_high``
     - dividers 16 (every phase from every level) and 64 (every phase, each
       from one level, every level at eight phases)
     - D4
   * - ``droop_short_pulse``
     - 1 ns pulses at eight points of the undivided period at divide 1 and
       every phase of divide 4, each stretched and counted, with CL0_CORE
       and CL7_CORE metered at limits eight counts either side; no CLK_FAIL
     - D3
   * - ``droop_meter_windows``
     - 16 level droops of 20 ns to 3 us and load steps on CL0 and CL7
       walked through the parts of 2 us meter windows at tight limits; no
       CLK_FAIL
     - D3
   * - ``droop_release``
     - HOLD 12 and STEP 20 at dividers 1 and 16, and a droop at level 4 of a
       release. Figures: the step and hold that explain the removed edges
     - D6
   * - ``droop_throttle``
     - crit sample to throttle at OPP 7 with every detector enabled, then a
       throttle during a release and droops that outlast the throttle
     -
   * - ``droop_stop``
     - CL2 stopped by IDLE with a detector high, and the deepest pattern
       after the restart; the first edge after QREQn rises is timed with
       and without the droop but not judged (see the weaknesses below)
     -
   * - ``droop_raise_switch``
     - COMPUTE 400 to 450 MHz and back at divide 1, droops from 20 ns ahead
       of the switch gap to 10 ns after it, 32 points on the raises and 32
       on the lowers. Figure: longest clock stop against 4 slow periods
     - D2
   * - ``droop_failover``
     - CL0_CORE failed over to RO/4 by its meter, then droops stretch it
     -
   * - ``droop_power_cycle``
     - a droop while NORMAL, one in the P-Channel step of a power-down (not
       counted), a stuck detector while off (clamped) and through the
       power-up (not counted before NORMAL, STUCK after it)
     -
   * - ``droop_opp_threshold``
     - OPP raises and lowers, a warn cap and AVS trim steps down and up with
       every detector enabled and no load: no detector rise. A real 80 mV
       droop is seen at OPP 7 and OPP 0
     - D1
   * - ``droop_threshold_skew``
     - COMPUTE OPP 6 to 7 with the meters of the pair, CL0_CORE and CL7_CORE
       on: every detector pulses once (1 to 2.75 ns) at its threshold move,
       before the switch. Each pulse is counted once, stretched on all 16
       slices within the attack bound, and the raise ends at OPP 7 with no
       CLK_FAIL, failover or DVFS_ERR. Figure: latest passing pair after the
       pulse
     -
   * - ``droop_stuck_chatter``
     - STUCK and the interrupt between the limit and one microsecond after,
       not again after a clear in the same high period; chatter at 16 ns
       counted edge for edge, at 4 ns within the catcher's merge
     -
   * - ``droop_stuck_lock``
     - lock group 5 set at boot, a stuck detector: clearing EN, DROOP_ERR
       and DROOP_CNT are taken, the rate comes back, setting EN and writes
       of HOLD, MARGIN and LIMIT are refused
     - D5
   * - ``droop_midstretch``
     - EN cleared and set again while a detector is high, HOLD and STEP
       written in the deepest and a lighter level, margins moved during a
       load step
     -
   * - ``droop_reset_mid``
     - a warm reset in mid-stretch (stretch, counts and registers go on, a
       read in the first cycle after it) and a cold reset in mid-stretch
       (a read held through it completes first with reset values, EN
       clear, nothing removed)
     -
   * - ``droop_registers``
     - reset values, read-back, STEP below 8 and LIMIT 0 refused, DROOP_STAT
       read-only, unmapped and misaligned addresses, partial strobes,
       counts and their clear, a count write swept over a droop edge, the
       DROOP cause and ``irq_o``, and the lock group's rules
     -
   * - ``droop_negative_control``
     - EN clear: 80 mV droops fire the period checker and forced detector
       highs remove nothing; EN set with no droop removes nothing; the same
       droops with EN set pass. Figures: edges removed in each case
     -
   * - ``random_mix_droop``
     - the random mix on seed 1 with every detector enabled after each boot
       and droops drawn by a process of their own; the model scores the
       registers, thresholds and enables
     -

The droop list was first built and run under Verilator against a top level
that did not yet carry the detector port, with the droop inputs left open.
Every test then failed on the droop registers and thresholds that were
missing, which shows that the model scores them, and the negative control's
checker fired 832 times. The model's slice scoring was also run beside a
behavioural slice written from this section at dividers 1, 3, 4 and 16, with
no mismatch, and with that slice's STEP three periods long it failed as it
should.

On the wired top level the first run passed 13 of the 18 runs. The five
failures were faults of the testbench, and we fixed them as follows:

- ``droop_short_pulse`` expected 24 counts where it sends 16 pulses. It now
  counts the pulses it sends and checks the detector rises and DROOP_CNT
  against that number.
- ``droop_stuck_chatter``: the model set STUCK again after firmware had
  cleared it, when the clear came between the earliest and the latest time
  of the set. A STUCK bit read set inside its window now counts as the set of
  that high period, and a clear inside the window leaves the bit open
  instead of required.
- ``droop_attack_high``: after a divider change the model replayed a release
  that had ended on the old divider against the new grid. A release that has
  surely ended before a slice is disarmed no longer counts on its new grid.
- ``droop_attack_low``: at divide 1 the sweep started while the model still
  allowed the old HOLD and STEP, so three levels were never sure at a rise.
  The sweep now waits until the new values are sure to be in force.
- ``droop_failover``: CL0_CORE was still scored on the PLL grid when the
  failover switch landed. It is now taken out of scoring before the meter is
  enabled and scored again on RO/4 once the failover is done.

After these fixes all 18 runs pass with no design fault found, in 479 CPU
seconds with ``RN_OPS`` at 16. The CPU times of ``dv/tests/cpu_verilator.txt``
come from that run. The figures are:

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
     - Limit
   * - ``droop_attack_div1_ps``
     - 1945
     - 6666
   * - ``droop_attack_div2_ps``
     - -277
     - 8888
   * - ``droop_attack_div3_ps``
     - -2500
     - 11110
   * - ``droop_attack_div16_ps``
     - -32222
     - 39999
   * - ``droop_attack_div64_ps``
     - -138889
     - 146666
   * - ``droop_compute_switch_clock_stop_ps``
     - 6077
     - 10000
   * - ``droop_crit_throttle_opp7_div1_cycles``
     - 3
     - 16
   * - ``droop_release_*_step_error_periods`` and ``*_hold_error_periods``
       (div1, div16, each twice)
     - 0
     - 1
   * - ``droop_removed_with_en_clear``, ``droop_removed_idle``
     - 0
     - 0
   * - ``droop_threshold_skew_attack_ps``
     - 944 (Verilator), 2021 (simulator)
     - 7499

A negative attack figure means that no two edges in a row passed after the
rise, so the latest passing pair began before it.

``droop_threshold_skew`` came later. It passes under Verilator, where the
other 18 droop runs passed beside it, and in the simulator, in about 22 us
of simulated time. Its pulses land 513 ns after the OPP request, at the
regulator's ack. We planted two faults in a copy of shp_droop to see it
fail in the simulator. A count that ignores detector edges for 15 cycles
after a threshold change left DROOP_CNT at 0, which the model and the test
both reported. Slices that never see ``EN`` removed no edge, which the model
reported as missing removals at level 7.

The droop tests have no bound cover module, because ``dv/cover`` binds into
the units and the droop tests were written from the ports. Their cover
points are checked inside the tests instead: every phase and level of the
attack sweeps, a pattern window scored on each armed slice, and the
detector rises each test needs.

Activity-based power capping
----------------------------

Each cluster has an activity model (``dv/models/shp_tb_act_model.sv``) on
its CLn_CORE clock. It adds a programmed number of units (0 to 16) on every
edge that passes the slice gate, either steady, stepped by the test, ramped
by one unit every so many edges, or in bursts of a high and a low rate. It
synchronizes ``act_req_o`` on two flops of its clock, closes its window at
the edge that sees the request rise (that edge's units go to the next
window), and answers after a programmed delay of its own cycles with the
count held while the ack is high. It can hang. Its reset is the CLn_CORE
reset, so a cluster reset restarts the window, and a request that is still
up at the release is taken as a new edge. Power off or isolation clamps
the ack and the count to 0.

The capping model (``dv/model/shp_ref_pcap.sv``) watches the activity port,
the cluster state at the pins (isolation, resets, PSTATE, PREQ and QREQn,
as the droop model reads them), the main switch enables, the detectors,
the COMPUTE regulator request, the pair's PLL enables and the APB bus. It
takes the counts from the port and predicts:

- which answers are judged: the request edges one period apart on the
  microsecond grid, the cluster NORMAL from the earlier request to the
  capture, no COMPUTE move (both PLLs of the pair enabled for sure, a
  regulator step or an OPP change the test declares maybe), no level change
  of its own up to the capture, and EN set;
- the estimate of each answer from the count, PCAP_ENERGY of the OPP and
  the values taken at the tick, and from it the decision, the level and the
  release run, with a throttle the test declares or a droop rise as a window
  that restarts the run;
- OVERRUN at a tick that finds the handshake open, a missing request at a
  tick that finds it closed, TIMEOUT within a microsecond of its limit of
  eligible time, CEILING, and the PCAP cause of IRQ_STATUS;
- the one-level-per-period step-down after EN is cleared, the drop to 0 when
  the cluster's switch opens, and level 0 after a cold reset;
- PSLVERR of every access to 0xB00 to 0xBFF, and the read value of every
  capping register. PCAP_STAT.LEVEL is checked against the level range of
  the read's time, RUN where the level is settled, BUSY away from a
  handshake edge, and PCAP_EST against the estimates the capture may have
  used.

Where the pins leave a window's outcome open (an event at its edge, an OPP
in mid-move) the model keeps every outcome as a candidate, and a settled
PCAP_STAT read keeps the candidates it matches. A level change is allowed
at the registers from the ack edge to 14 ``sys_clk`` cycles after it, and at
the slices to 16 cycles plus 4 undivided periods after it. The model hands
the level range of each cluster to the droop model, which scores every
armed COMPUTE slice at the deepest of the throttle, its droop level and the
cap level: never two removed edges in a row, none removed where no droop,
throttle or cap level can act, and one removed edge in every window of a
sure level. Its DROOP_STAT.STRETCHING prediction is the droop level against
the cap level, and is left open while a throttle may run.

Each test boots with SYS at 450 MHz and COMPUTE on the pair, every droop
enable clear and every COMPUTE slice scored, and sets a period of 1 or 2 us,
RELEASE_COUNT 2 and HYST 4 unless its row says otherwise. The budgets are placed between the estimates of
two levels, with level k keeping 8 - k edges of every 9 - k.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Review row
   * - ``pcap_step_converge``
     - activity steps from a quarter to full rate with the budget of
       cluster n between the estimates of levels n and n - 1. Each estimate
       is within budget after at most 2 x n + 2 periods and the polled
       levels then take at most two adjacent values. Figure: periods over
       the limit
     -
   * - ``pcap_release``
     - every cluster capped at level 3, DROOP_STAT reads no stretching,
       then the activity falls to a third and, with RELEASE_COUNT 1, each
       releases level by level to 0 with no edge removed after
     - P1
   * - ``pcap_lost_capped``
     - CL0 capped at level 3 with its meter on, no CLK_FAIL; its PLL
       stops and CL0_CORE fails over to the RO
     - P1
   * - ``pcap_mode_kept``
     - CL4 at level 5 through a denied power-down, a cancelled power-down
       and a SLEEP entry aborted by its deny, each back in NORMAL at 5
     - P2
   * - ``pcap_slow_cluster``
     - CL6_CORE on REF/32 with a 2 us period: OVERRUN and no ratchet. EN
       set after a long busy time, an IDLE exit and a deny return take no
       decision on their first answer
     - P3
   * - ``pcap_range_capped``
     - CL7 capped at level 2 with its meter at limits eight counts either
       side, no CLK_FAIL; its PLL made 25 percent fast by the testbench, and
       the CL7_CORE meter alone fails it over
     - P4
   * - ``pcap_budget_levels``
     - every cluster at 450/8 with HYST 6 and the budget 3 percent of the
       gap above a level's estimate or below the lighter level's, for levels
       1 to 4: each settles on one level or two adjacent ones, and one
       just below the lighter level's estimate on exactly its level
     - P5
   * - ``pcap_droop``
     - every cluster capped at level 3 at divide 2, droops on all of them:
       the attack bound holds and the release ends at the cap level. Figure:
       latest passing pair after a rise
     -
   * - ``pcap_throttle``
     - capped clusters held in the hot shutdown's quiesce: the deepest
       pattern over the cap level from 16 cycles after the crit sample, the
       level kept
     -
   * - ``pcap_compute_move``
     - COMPUTE 400 to 450 MHz and back while capped, different energies at
       OPP 6 and 7: the move's windows not judged and the estimate on the
       new energy. Figure: longest clock stop against 4 slow periods
     -
   * - ``pcap_thermal_cap``
     - a warn caps COMPUTE from OPP 7 to 3 with a third of the energy, and
       the levels come down
     -
   * - ``pcap_avs``
     - AVS trim steps on COMPUTE beside capping, the levels hold
     -
   * - ``pcap_idle``
     - CL1 and CL2 capped through two IDLE entries and exits: level kept,
       the first answer after the exit not judged
     -
   * - ``pcap_power_cycle``
     - CL3 capped powered down (level 0 in OFF) and up, capped again
     -
   * - ``pcap_fault``
     - CL3's power-up faults on a main switch that never acks: level 0 and
       no request in FAULT, then a retry caps it again
     -
   * - ``pcap_warm_reset``
     - a warm reset with CL0's request outstanding: capping goes on and a
       read in the first cycle after the reset returns PCAP_CTRL
     -
   * - ``pcap_cold_reset``
     - a cold reset with every cluster capped: reads held through it
       complete with reset values, no request after it
     -
   * - ``pcap_timeout``
     - CL5 hangs: TIMEOUT and OVERRUN, the interrupt, and the loop back once
       it answers
     -
   * - ``pcap_ceiling``
     - a budget under level 7's estimate: level 7, CEILING again after a
       clear, the interrupt
     -
   * - ``pcap_overrun``
     - CL1 answers after more than a period: OVERRUN, its late answers
       never judged
     - P3
   * - ``pcap_en_clear``
     - EN cleared at level 5: one level lighter every period down to 0
     -
   * - ``pcap_lock``
     - lock group 6 under a running cap: PCAP_CTRL, PCAP_BUDGET and
       PCAP_ENERGY writes refused, PCAP_ERR writable, the cap goes on
     -
   * - ``pcap_registers``
     - reset values, read-back through the field masks, a 0 in each
       PCAP_CTRL field refused, PCAP_STAT and PCAP_EST read-only, unmapped
       and misaligned addresses, partial strobes
     -
   * - ``pcap_first_access``
     - capping registers read in the first cycles after POR, with no
       request, and after a software cold reset
     -
   * - ``pcap_negative_control``
     - EN clear over budget and EN set under budget remove no edge; a wrong
       estimate planted in the model (``+PCAP_PERTURB=<n>`` does the same in
       any test) makes its scoreboard report. Figures: edges removed
     -
   * - ``pcap_target_div1`` to ``pcap_target_div64``
     - dividers 1, 2, 3, 16 and 64, budget 1 on every cluster so that every
       judged answer steps one level deeper from 0 to 7. For each step and
       slice, the latest run of passed edges that only the lighter level
       allows must start by 16 ``sys_clk`` cycles plus 4 undivided periods
       after the ack edge, less the passes that the new pattern may begin
       with. Figure: that start
     -
   * - ``random_mix_pcap``
     - the random mix on seeds 1 and 2 with droops and with capping on every
       cluster after each boot, the activity drawn by a process of its own
       and every PCAP_ENERGY equal so that the estimate does not depend on
       the OPP; the model scores the port and the registers
     -

``make test-pcap-idle`` runs the target list with every cluster sampled
every 2 us at 8 units an edge and the reset budgets, like
``make test-droop-idle``.

The cover points of ``dv/cover/shp_cover_pcap.sv`` are taken at the ports of
shp_pcap: each level entered and left, a release, a step-down after an EN
clear, a drop to 0, CEILING, OVERRUN and TIMEOUT, and answers that are not
judged because they were the first, followed a skipped tick, or met a
cluster out of NORMAL, stopped clocks, a COMPUTE move, a level change or EN
clear, and a window with the throttle or the stretching flag.

The capping list was run under Verilator on the top level with shp_pcap
wired to the activity ports, the slices, the clock monitor and the
registers. The first runs failed on faults of the testbench, and we fixed
them as follows:

- The tests placed their budgets as if level 0 kept 8 edges of every 9.
  Level 0 keeps every edge, so a budget meant to need no cap needed level 1.
- The model decided an answer some cycles after the design's new level had
  reached the slices, so the droop model scored those edges at the old
  level. Each answer is now decided in the cycle after its ack is seen.
- A candidate whose level had changed inside a window was dropped instead of
  taking the outcome of an answer that is not judged.
- ``pcap_idle`` scored the slices that IDLE had stopped. They now leave the
  scoring at the entry and come back, first edge passing, at the exit.
- The model took QREQn low as the cluster leaving NORMAL. The controller
  samples until the clock has stopped, so a quiesce step now leaves a
  window's outcome open, and only isolation or a cluster reset spoils it.
- ``pcap_range_capped`` ran a PLL 25 percent fast under the pulse checker's
  450 MHz limit. The limit now follows the faster clock.
- The droop model expected DROOP_STAT.STRETCHING under the throttle. The
  flag is the droop level against the cap level, so it is left open while a
  throttle may run.

- The model kept the handshake state of the time before a cold reset while
  it rested, and took the requests that fell in the reset for withdrawn
  ones once it resumed (``random_mix_pcap`` seed 2). It now follows the
  pins while it rests.

After these fixes all 32 runs of ``pcap.list`` pass with no design fault
found, in 732 CPU seconds with ``RN_OPS`` at 16, and every cover point of
``shp_cover_pcap`` was hit. The capped random mix was also run on seeds 3
to 6. Seeds 3, 4 and 6 pass. Seed 5 fails at a checkpoint where CLK_FAIL
reads the PLL0 meter's bit set, after a metered stop of PLL0 and its clear,
which the random model does not expect. The capping model reports no
mismatch in that run, ``random_mix`` and ``random_mix_droop`` pass on seed
5, and the cause is not yet found. ``make test-pcap-idle`` ran
the 33 runs of ``targets.list`` with capping enabled and under budget, and
all passed with every figure within its limit. ``pcap_droop`` run with
``+PCAP_PERTURB=50000`` fails, with 2744 errors from the slice scoring.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
     - Limit
   * - ``pcap_target_div1_ps``
     - 21111
     - 35556
   * - ``pcap_target_div2_ps``
     - 3334
     - 35556
   * - ``pcap_target_div3_ps``
     - 5555
     - 35556
   * - ``pcap_target_div16_ps``
     - -27779
     - 35556
   * - ``pcap_target_div64_ps``
     - -147778
     - 35556
   * - ``pcap_converge_periods_over_limit``
     - 0
     - 0
   * - ``pcap_compute_switch_clock_stop_ps``
     - 5105
     - 10000
   * - ``pcap_droop_attack_div2_ps``
     - -53
     - 8888
   * - ``pcap_removed_with_en_clear``, ``pcap_removed_under_budget``
     - 0
     - 0

The target figure is the first pattern decision of the latest run of
passed edges that only the lighter level allows, from the ack edge less 4
undivided periods, so a negative figure means the slices ran the deeper
level before the ack edge plus 4 undivided periods.

The release from level 1 scales the estimate by 8/7, because level 0 keeps
every edge. In ``pcap_budget_levels`` CL1, whose budget is just below the
level 0 estimate, holds level 1 in every sample once the loop has
converged, and the test requires it. The same holds for every cluster
whose budget is just below the lighter level's estimate. A cluster whose
budget is just above its level's estimate can be taken one level deeper
by the jitter of one edge, and is allowed two adjacent levels.

The model leaves open:

- whether a window saw the stretching flag, when a droop rose up to 12 us
  before it (the model does not follow the release against the cap level);
- whether a window that met a quiesce step, a P-Channel step or a regulator
  step was judged, until a PCAP_STAT read settles it;
- the release run after EN is set again during a step-down.

Rules the model does not predict
--------------------------------

- In a system mode entry that is aborted, how far each domain's power-down
  had got, and which domains that were off before an aborted OFF entry
  ramp. The specification leaves both to timing, so the mode model reads
  them from the pin logs, checks the stop points against the abort window
  and the ramps against the token rules, and predicts the rest. The ramp
  set of an OFF exit is predicted.
- The falls of PACCEPT and PDENY, and IRQ_STATUS bits DVFS_DONE and the
  thermal bits in the mode tests.
- A lock lost before the switch, a switch timeout in the NOC and SOC return
  or in a wait that puts the rail back, and the regulator code after a
  regulator timeout (the specification places it between the two codes).
- DVFS failures of the boot transition and of a system OFF episode.
- The DVFS slice-report timeout appears only in ``rob_dvfs_switch_timeout``,
  because the random test has no way to stop a slice's report alone.
- The cycle in which a timeout or a failure lands. The model gives the
  outcome and the bounds that the specification states. DOMAIN and SRC of
  PD_ERR are predicted exactly only when one event has been reported since
  the last clear.
- Meter results while a meter is masked, a generated-clock meter and its
  source's meter failing in the same window, and reference loss detected
  while SYS is not on the reference.
