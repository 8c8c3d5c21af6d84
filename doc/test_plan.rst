Test plan
=========

The top-level testbench (``dv/tb/shp_tb.sv``) drives the pins of
``shp_prcm_top`` through behavioural switch chains, PLLs, regulators,
sensors, OTP, the RO, and Q-Channel and P-Channel device models. The device
models flag bus traffic while their domain is quiesced or isolated. The
reference model in ``dv/model`` predicts each domain's ordered pin events and
the register outcomes, and a clock checker on all 40 generated clocks fails
any pulse narrower than half the period of the fastest legal source. Every
test has a cycle watchdog. Each list runs in the simulator and in Verilator
under ``make test``; the random-start set runs on four seeds in both.

Expected values come from the specification and the model, never from the
design. A test that fails on the design as it stands is listed with its
reason in ``dv/tests/known_issues.list`` and in the README.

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
       every reset source alone in mid-traffic, and the plan-review cases
       (``review_*``, ``review2_*``)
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
   * - ``robust.list``
     - Clock and reset robustness (below)
   * - ``random.list``
     - The random mixed-traffic test on fixed seeds (below)

System modes and P-Channels
---------------------------

Each mode test checks every domain's event log against the model, the
P-Channel order and PSTATE, the retention contents saved and restored, the
pre-entry targets, WAKE_CAUSE and the SYS_MODE interrupt.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``mode_idle_wake_pin``, ``_host``, ``_timer``, ``_device``
     - IDLE entered and left by each wake source; a firmware PD_REQ during
       IDLE is refused
   * - ``mode_sleep_wake_pin``, ``_host``, ``_timer``
     - SLEEP with retention entered and left by each wake source
   * - ``mode_off_wake_pin``, ``_host``, ``_timer``
     - OFF entered and left; PLLs off and regulator codes at their park
       entry during OFF, back afterwards, SYS at 450 MHz
   * - ``mode_off_apb_traffic``
     - APB traffic through the OFF entry and exit, in the first cycle the
       core allows
   * - ``mode_off_wake_before_poweroff``, ``_at_poweroff``, ``_after_poweroff``
     - a wake at three points of the OFF entry, against the cancel rules
   * - ``mode_sleep_device_abort``, ``mode_sleep_deny``
     - device activity or a deny aborts a SLEEP entry; ABORT and
       ABORT_DOMAIN
   * - ``mode_hot_shutdown_boot``, ``mode_crit_in_off_entry``
     - crit, hot shutdown, cool-down, wake and the cold boot with RST_CAUSE
       thermal
   * - ``mode_wdog_in_idle``, ``review2_4_wdog_in_idle``
     - a watchdog warm reset in IDLE restarts the clocks and returns to
       ACTIVE
   * - ``mode_brownout_sleep_entry``
     - a brownout during a SLEEP entry boots normally
   * - ``lpi_p_deny``, ``lpi_p_pactive_wake``, ``lpi_p_timeout``, ``lpi_p_forced_hot``
     - P-Channel deny, PACTIVE wake, timeout with LPI_ERR, and the forced
       handshake of a hot shutdown

Targets at 450 MHz
------------------

SYS runs on PLL3 at 450 MHz, and its frequency is checked before each
measurement. Each figure is printed as a ``FIGURE`` line.

.. list-table::
   :header-rows: 1

   * - Test
     - Figure
   * - ``tgt_ovh_{cl3,cl3mem,memctl}_{pll,ref,ro}``, with ``_ret``
     - power-down overhead (from the PD_REQ_SET setup cycle to the
       trickle-enable fall, less the Q-Channel and P-Channel device time)
       against 32, and power-up overhead (PD_REQ_CLR setup cycle to NORMAL,
       less chain acks and PWRGOOD_CNT) against 48, at dividers 1, 2, 3, 7
       and 64, without and with retention
   * - ``tgt_compute_raise_450``, ``_0_7``, ``_div3``
     - COMPUTE raise beyond regulator settle and PLL lock against 200
       cycles, and the longest stop of each of the 16 cluster clocks
       against 4 periods of the slower clock
   * - ``tgt_crit_opp{0,7}_div{1,2,3,7,16,64}``
     - crit sampling edge to the first swallowed pulse on every COMPUTE
       slice, against 16 cycles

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
       MGMT_CPU within two edges of the model; a window ten times longer
       than its limits fails the meter and MGMT_CPU over
   * - ``rob_meter_saturated``
     - a 500 MHz clock over the longest window reads 0xFFFF and fails its
       meter even under HI 0xFFFF; the clear returns the slice
   * - ``rob_meter_lost_failover``
     - PLL2 stops under its meter: CLK_FAIL, MON_COUNT.LOST, the interrupt,
       NOC and L2 on the RO with FAILOVER_DIV, held after the PLL resumes
       and released by the clear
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

Random mixed traffic
--------------------

``random_mix``, ``random_crit``, ``random_timeout`` and ``random_overtake``
run 60 operations each (16 under Verilator) on the seeds named in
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

A quarter of the power requests overtake the one before, and four in five
in ``random_overtake``. The events of a domain whose movement was overtaken
once must follow one of the paths of the cancel rules: a power-down unwound
from QUIESCE or from isolation, or completed and followed by a power-up, or
a power-up whose switches open from TRICKLE or MAIN, or completed and
followed by a power-down. A domain overtaken twice, or overtaken after a
deny, is checked only for its final state.

Rules the model does not predict
--------------------------------

- The system modes and the P-Channel events. The mode tests check those
  from the device models' logs and the cancel rules.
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
