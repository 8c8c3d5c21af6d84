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

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``rob_pll3_stop_sys``, ``rob_ref_stop_sys``, ``rob_ro_stop_boot``
     - a source stops under SYS in mid APB traffic; SYS resumes within the
       specification's bound, CLK_FAIL and the interrupt are set, the next
       transfers complete
   * - ``rob_wdog_short_pulse``, ``rob_dbg_short_pulse``
     - watchdog and debug pulses shorter than two ref_clk cycles are taken
   * - ``rob_chain_target_off``, ``rob_chain_wait_timeout``, ``rob_chain_stall_timeout``
     - a member turned off during a group power-up is skipped; a stalled
       wait or settle step times out with PD_ERR.CHAIN and MGMT is released
   * - ``rob_dvfs_switch_timeout``
     - a slice report that never comes aborts the transition with
       DVFS_ERR.SWITCH_TIMEOUT
   * - ``rob_meter_window_too_long``
     - a meter window too long for its clock is refused; counts saturate
   * - ``rob_pd_err_src``
     - a domain controller's switch timeout and deny set PD_ERR.SRC and
       DOMAIN
   * - ``rob_cluster_core_after_fabric``
     - a cluster powered up alone releases its core after its fabric by more
       than RST_STAGE_CYCLES

Random mixed traffic
--------------------

``random_mix``, ``random_crit`` and ``random_timeout`` run 60 operations
each (16 under Verilator) on the seeds named in ``random.list``. They mix
power requests with valid and invalid masks, OPP requests on all rails,
legal and illegal CLK_CFG writes, sensor ramps through warn (and crit in
``random_crit``), THERM_TRIP writes, PLL stops, RUSH_LIMIT, FAILOVER_DIV and
LOCK writes, and warm, watchdog, debug, cold and brownout resets in
mid-traffic. ``random_timeout`` pushes switch acks, PLL lock and regulator
answers past their timeouts. Registers and event logs are compared with the
model every eight operations.

The model does not yet predict the system modes or the P-Channel events; the
mode tests check those from the device models' logs and the cancel rules.
